// Raw unloads under a shared port

import "DPI-C" function int hth_m_unload_in(
  int log2n,
  int raw,
  int log2n_min,
  int share
);

// Unload timing of raw frames against their charged U, and the port traffic beside each unload
class tb_port_base extends tb_8192_base;
  int unsigned unloads_over = 0;
  int unsigned unloads_timed = 0;
  int unsigned unloads_shared = 0;

  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  // Bursts of a channel's ring and of a capture window issued in an interval of memory cycles
  function void port_traffic(longint unsigned first, longint unsigned last, bit [31:0] cap_base,
                             int unsigned cap_size, int other, output int unsigned cap_bursts,
                             output int unsigned other_bursts);
    bit [31:0] other_base = other < 0 ? 0 : cfg[other].ring_base;
    longint unsigned other_size = other < 0 ? 0 :
        longint'(cfg[other].slot_count) << cfg[other].slot_log2;
    cap_bursts = 0;
    other_bursts = 0;
    foreach (env.mem.log[i]) begin
      tb_burst_t b = env.mem.log[i];
      if (b.aw_cycle < first || b.aw_cycle > last) continue;
      if (cap_size != 0 && b.addr >= cap_base && b.addr < cap_base + cap_size) cap_bursts++;
      if (other >= 0 && b.addr >= other_base && b.addr < other_base + other_size) other_bursts++;
    end
  endfunction

  // Print each raw unload of the channels since a cycle beside its charge, and check it. The
  // memory takes every beat at once, so each unload must end within its U.
  function void report_unloads(string what, longint unsigned from, int chans[$], int log2m,
                               bit [31:0] cap_base, int unsigned cap_size);
    longint unsigned offset = env.ctl.cycle - env.mem.cycle;
    foreach (tb_unloads::done[i]) begin
      tb_unload_t u = tb_unloads::done[i];
      int other = -1;
      int unsigned charge, cycles, cap_bursts, other_bursts;
      bit listed = 0;
      foreach (chans[j]) begin
        if (chans[j] == u.ch) listed = 1;
        else if (cfg[chans[j]].raw) other = chans[j];
      end
      if (u.first < from || !u.raw || !listed) continue;
      charge = hth_m_unload_in(u.log2n, 1, log2m, 0);
      cycles = int'(u.last - u.first + 1);
      port_traffic(u.first - offset, u.last - offset, cap_base, cap_size, other, cap_bursts,
                   other_bursts);
      unloads_timed++;
      if (cap_bursts != 0 && other_bursts != 0) unloads_shared++;
      tb_log::info($sformatf(
                   "%s: ch%0d frame %0d, raw %0d points on engine %0d, unload %0d cycles from cycle %0d, charged U %0d, beside %0d capture bursts and %0d bursts of ch%0d",
                   what,
                   u.ch,
                   u.seq,
                   1 << u.log2n,
                   u.eng,
                   cycles,
                   u.first,
                   charge,
                   cap_bursts,
                   other_bursts,
                   other
                   ));
      tb_log::result($sformatf("%s_unload_ch%0d_frame%0d", what, u.ch, u.seq), $sformatf(
                     "%0d", cycles), "cycles", $sformatf(
                     "<= U %0d charged for %0d points beside N_min %0d", charge, 1 << u.log2n,
                     1 << log2m));
      if (cycles > charge) unloads_over++;
      tb_log::check(cycles <= charge, $sformatf(
                    "%s: ch%0d frame %0d unloaded in %0d cycles, over its charged U of %0d",
                    what,
                    u.ch,
                    u.seq,
                    cycles,
                    charge
                    ));
    end
  endfunction
endclass

// Raw 8192-point frames of two channels on both engines at once, each followed on its engine by a
// raw 4096-point frame of a third channel that waited for the engines, so that its unload starts
// behind a raw tail, while a capture reads its stored pre-trigger samples and a reserved 256-point
// channel runs at the shortest PERIOD that admission takes beside them
class test_port_chain extends tb_port_base;
  localparam int RAW_A = 0;
  localparam int RAW_B = 1;
  localparam int CAP = 2;
  localparam int NEAR = 3;
  localparam int RAW_C = 4;
  localparam int CAP_PRE = 5000;
  localparam int CAP_POST = 1000;
  localparam int CAP_SAMPLE_PERIOD = 8;
  localparam int CAP_GRANULES = 14;
  localparam int FRAMES = 6;
  localparam int PERIOD_RAW = 32000;
  localparam int PHASE_C = 3000;
  localparam int FIRING_PERIOD = 3;
  localparam int FIRING_PHASE = 2300;

  function new(tb_env env);
    super.new(env, "port_chain");
    tb_log::watchdog = 64'd3_000_000;
  endfunction

  task automatic body();
    int per = 0;
    int fs = 0;
    int chans[$] = '{RAW_A, RAW_B, RAW_C, NEAR, CAP};
    int raws[$] = '{RAW_A, RAW_B, RAW_C};
    int unsigned none[8] = '{default: 0};
    int unsigned near_samples;
    int unsigned cap_samples;
    int unsigned loud_from;
    int unsigned cap_first;
    longint unsigned t0;
    tb_capture_test cap = new(env, name);
    tb_setup s[5];
    tb_firing f;
    bit ok, seen;
    bit [31:0] events;

    // The shortest PERIOD of the reserved channel that the model admits beside the raw channels
    for (int candidate = 4096; candidate <= 65536 && per == 0; candidate += 256) begin
      trial_on = '{default: 0};
      trial_set(RAW_A, 13, 1, 10, 8192, 18, 0);
      trial_set(RAW_B, 13, 1, 10, 8192, 18, 0);
      trial_set(RAW_C, 12, 1, 10, 4096, 10, 0);
      trial_set(CAP, 9, 0, 6, 512, CAP_GRANULES, 0);
      trial_set(NEAR, 8, 0, 6, 256, 64, candidate);
      if (trial_fit()) per = candidate;
    end
    if (per == 0) begin
      tb_log::error("port_chain: the model admits the reserved channel at no period");
      return;
    end
    tb_log::info($sformatf(
                 "port_chain: ch3 PERIOD %0d RESERVE %0d in %0d granules, A %0d, raw frames every %0d cycles",
                 per,
                 trial_reserve[NEAR],
                 trial_granules[NEAR],
                 hth_m_mix_used(),
                 PERIOD_RAW
                 ));

    // Set up the channels, each raw ring holding every record of the run
    load_window_8192(0, 1);
    env.load_window(2, 0, 12, 2);
    env.load_window(3, 0, 9, 2);
    foreach (s[ch]) begin
      if (ch == CAP) begin
        s[ch] = cap.armed(ch, 9, 512, 6, CAP_PRE, CAP_POST);
        s[ch].fs_count = CAP_GRANULES;
        s[ch].tr_base = 1024 * ch;
      end else begin
        s[ch] = make_setup(ch, trial_log2n[ch], trial_raw[ch], trial_log2p[ch], trial_hop[ch],
                           trial_granules[ch], fs);
        s[ch].slot_count = ch == NEAR ? 64 : FRAMES + 2;
      end
      s[ch].fs_base = fs;
      s[ch].table_id = ch == RAW_A || ch == RAW_B ? 0 : (ch == RAW_C ? 2 : 3);
      fs += s[ch].fs_count;
      set_stream(ch, 1);
      prepare(ch, s[ch], trial_reserve[ch], trial_period[ch]);
      enable(ch, 1, ok);
      if (!ok) begin
        tb_log::error($sformatf("port_chain: ch%0d was not enabled", ch));
        return;
      end
    end
    cap.set_mask(s[CAP].tr_base, 64, 6400);
    env.mem.poison(s[CAP].cap_base, s[CAP].cap_size);
    cap_first = env.mem.bursts;
    env.apb.wr(ch_addr(CAP, C_EVENTS), 32'h7FF);

    // Pace A, B and the reserved channel, and C a little later, so that C's frames complete while
    // A and B are on the engines. The capture's trigger frame completes in the same way in one
    // period, and its stream ends a little after its post-trigger samples, so that its pinned
    // samples never fill the partition while the capture waits for the port.
    near_samples = longint'(FRAMES) * PERIOD_RAW / per * 256;
    loud_from = (FIRING_PERIOD * PERIOD_RAW + FIRING_PHASE) / CAP_SAMPLE_PERIOD - 300 - 256;
    cap_samples = loud_from + 300 + CAP_POST + 1024;
    t0 = env.ctl.cycle;
    env.sb.auto_poll = 0;
    start_paced(RAW_A, 8192, PERIOD_RAW, 8192 * FRAMES);
    start_paced(RAW_B, 8192, PERIOD_RAW, 8192 * FRAMES);
    start_paced(NEAR, 256, per, near_samples);
    cap.stream_with_tone(CAP, CAP_SAMPLE_PERIOD, cap_samples, loud_from, 300);
    env.wait_cycles(PHASE_C);
    start_paced(RAW_C, 4096, PERIOD_RAW, 4096 * FRAMES);
    run_streams(chans, none, 400000, "port_chain");
    foreach (chans[i]) stop_pacing(chans[i]);
    cap.wait_event(CAP, EV_CAP_DONE, 100000, seen);

    // Every unload against its charge, with the port traffic beside it
    report_unloads("port_chain", t0, raws, 8, s[CAP].cap_base, s[CAP].cap_size);
    tb_log::result("port_chain_unloads_timed", $sformatf("%0d", unloads_timed), "raw unloads",
                   $sformatf("%0d", 3 * FRAMES));
    tb_log::result("port_chain_unloads_over_charge", $sformatf("%0d", unloads_over), "raw unloads",
                   "0");
    tb_log::result("port_chain_unloads_sharing_three_ways", $sformatf("%0d", unloads_shared),
                   "raw unloads", ">= 1");
    tb_log::check(unloads_timed == 3 * FRAMES, $sformatf(
                  "port_chain: %0d raw unloads timed, expected %0d", unloads_timed, 3 * FRAMES));
    tb_log::check(unloads_shared != 0,
                  "port_chain: no raw unload ran while both the capture and another raw channel wrote");

    // Nothing is lost, and the reserved channel keeps within L and two periods plus 4000
    foreach (raws[i]) expect_lossless(raws[i], "port_chain");
    expect_lossless(NEAR, "port_chain");
    measure_latency(NEAR, 256);
    check_latency_bound(NEAR, "port_chain");
    tb_log::check(latency_max[NEAR] <= 2 * per + 4000, $sformatf(
                  "port_chain: ch3 latency %0d over %0d", latency_max[NEAR], 2 * per + 4000));
    tb_log::result("port_chain_latency_ch3", $sformatf("%0d", latency_max[NEAR]), "cycles",
                   $sformatf("<= L %0d, <= %0d", hth_m_adm_latency(NEAR), 2 * per + 4000));
    tb_log::result("port_chain_reserved_dropped_frames", $sformatf("%0d", env.sb.unpublished(NEAR)
                   ), "frames", "0");

    // The capture that took its share of the port
    env.ch_read(CAP, C_EVENTS, events);
    tb_log::check(events[EV_TRIGGER] && events[EV_CAP_DONE], $sformatf(
                  "port_chain: capture channel EVENTS 0x%03h, TRIGGER and CAP_DONE expected", events));
    tb_log::check_eq(env.sb.mismatched[CAP], 0, "port_chain: capture channel records that differ");
    expect_counter(CAP, C_SAMPLE_DROPS, 0, "SAMPLE_DROPS of the capture channel");
    f = cap.firing(CAP, 9, 512, CAP_PRE, CAP_POST);
    if (events[EV_CAP_DONE])
      cap.check_capture(f, s[CAP].cap_base, s[CAP].cap_size, cap_first, CAP_PRE + CAP_POST, 0,
                        "port_chain capture");
    foreach (chans[i]) retire(chans[i]);
  endtask
endclass

// The DMA's port-hold sequence at the top level. A raw 4096-point frame of channel C is first
// unloaded alone. Then raw 8192-point frames of channels A and B take both engines, 64-point
// frames of channel S come through both detector pipelines behind their tails, and C's next raw
// 4096-point frame completes while A and B are on the engines, so that it takes the first engine
// that ends its transform and unloads behind that engine's raw tail. A capture whose trigger frame
// waits for the engines in the same way reads its stored samples beside them.
class test_port_hold extends tb_port_base;
  localparam int RAW_A = 0;
  localparam int RAW_B = 1;
  localparam int CAP = 2;
  localparam int RAW_C = 3;
  localparam int SMALL = 5;
  localparam int CAP_PRE = 6000;
  localparam int CAP_POST = 1000;
  localparam int CAP_GRANULES = 18;
  localparam int CAP_SAMPLE_PERIOD = 4;

  function new(tb_env env);
    super.new(env, "port_hold");
    tb_log::watchdog = 64'd2_000_000;
  endfunction

  task automatic body();
    int chans[$] = '{RAW_A, RAW_B, RAW_C, SMALL, CAP};
    int raws[$] = '{RAW_A, RAW_B, RAW_C};
    int alone[$] = '{RAW_C};
    int unsigned none[8] = '{default: 0};
    int fs = 0;
    int unsigned alone_cycles = 0;
    int unsigned held_cycles = 0;
    int unsigned cap_first;
    longint unsigned t0, t1, cap_end;
    tb_capture_test cap = new(env, name);
    tb_setup s[8];
    tb_firing f;
    bit ok, seen;
    bit [31:0] events;

    load_window_8192(0, 1);
    env.load_window(2, 0, 12, 2);
    env.load_window(3, 0, 9, 2);
    foreach (chans[i]) begin
      int ch = chans[i];
      case (ch)
        RAW_A, RAW_B: begin
          s[ch] = setup_8192(ch, 1, 10, 8192, 16, fs);
          s[ch].tr_base = 1024 * ch;
        end
        RAW_C: s[ch] = make_setup(ch, 12, 1, 10, 4096, 8, fs);
        SMALL: s[ch] = make_setup(ch, 6, 0, 3, 64, 6, fs);
        default: begin
          s[ch] = cap.armed(ch, 9, 512, 6, CAP_PRE, CAP_POST);
          s[ch].fs_base = fs;
          s[ch].fs_count = CAP_GRANULES;
          s[ch].tr_base = 1024 * ch;
        end
      endcase
      if (ch != RAW_A && ch != RAW_B) s[ch].table_id = ch == RAW_C ? 2 : 3;
      s[ch].slot_count = ch == SMALL ? 64 : 8;
      fs += s[ch].fs_count;
      set_stream(ch, 1);
      prepare(ch, s[ch], 0, 0);
      enable(ch, 1, ok);
      if (!ok) begin
        tb_log::error($sformatf("port_hold: ch%0d was not enabled", ch));
        return;
      end
    end
    cap.set_mask(s[CAP].tr_base, 64, 6400);
    env.mem.poison(s[CAP].cap_base, s[CAP].cap_size);
    cap_first = env.mem.bursts;
    env.apb.wr(ch_addr(CAP, C_EVENTS), 32'h7FF);
    env.sb.auto_poll = 0;

    // One raw 4096-point frame of C while only the capture channel's quiet stream runs, which
    // stores the samples that its capture will reach back to
    env.dig.cfg[CAP] = tb_capture_test::quiet(CAP_SAMPLE_PERIOD);
    env.dig.start(CAP);
    t0 = env.ctl.cycle;
    env.dig.start(RAW_C, 4096);
    run_streams(alone, none, 100000, "port_hold alone");
    foreach (tb_unloads::done[i])
    if (tb_unloads::done[i].first >= t0 && tb_unloads::done[i].ch == RAW_C)
      alone_cycles = int'(tb_unloads::done[i].last - tb_unloads::done[i].first + 1);
    tb_log::result("port_hold_raw4096_unload_alone", $sformatf("%0d", alone_cycles), "cycles",
                   $sformatf("<= U %0d", hth_m_unload_in(12, 1, 6, 0)));

    // A and B fill together with S beside them. Once they are complete, C's frame is streamed and
    // the capture channel's loud span comes, and its stream stops a little after the post-trigger
    // samples, so that its pinned samples never fill the partition.
    t1 = env.ctl.cycle;
    env.dig.start(RAW_A, 8192);
    env.dig.start(RAW_B, 8192);
    env.dig.cfg[SMALL].period = 8;
    env.dig.start(SMALL, 64 * 48);
    env.dig.wait_quiet(RAW_A);
    env.dig.wait_quiet(RAW_B);
    env.dig.start(RAW_C, 4096);
    env.dig.burst(CAP, tb_capture_test::loud(CAP_SAMPLE_PERIOD), 0, 300);
    cap_end = env.dig.offered[CAP] + 300 + CAP_POST + 1024;
    fork
      begin
        while (env.dig.offered[CAP] < cap_end) env.wait_cycles(16);
        env.dig.stop(CAP);
      end
    join_none
    run_streams(chans, none, 400000, "port_hold");
    cap.wait_event(CAP, EV_CAP_DONE, 100000, seen);

    // Every unload of the sequence against its charge beside a 64-point N_min
    report_unloads("port_hold", t1, raws, 6, s[CAP].cap_base, s[CAP].cap_size);
    foreach (tb_unloads::done[i])
    if (tb_unloads::done[i].first >= t1 && tb_unloads::done[i].ch == RAW_C)
      held_cycles = int'(tb_unloads::done[i].last - tb_unloads::done[i].first + 1);
    tb_log::result("port_hold_raw4096_unload_shared", $sformatf("%0d", held_cycles), "cycles",
                   $sformatf("<= U %0d, alone %0d", hth_m_unload_in(12, 1, 6, 0), alone_cycles));
    tb_log::check(unloads_timed == 3, $sformatf(
                  "port_hold: %0d raw unloads timed, expected 3", unloads_timed));
    tb_log::check(held_cycles != 0 && alone_cycles != 0,
                  "port_hold: a raw 4096-point unload of ch3 was not seen");
    tb_log::result("port_hold_unloads_sharing_three_ways", $sformatf("%0d", unloads_shared),
                   "raw unloads", ">= 1");
    tb_log::check(unloads_shared != 0,
                  "port_hold: no raw unload ran while both the capture and another raw channel wrote");

    // Every channel loses nothing and every record matches the model
    foreach (chans[i]) if (chans[i] != CAP) expect_lossless(chans[i], "port_hold");
    env.ch_read(CAP, C_EVENTS, events);
    tb_log::check(events[EV_TRIGGER] && events[EV_CAP_DONE], $sformatf(
                  "port_hold: capture channel EVENTS 0x%03h, TRIGGER and CAP_DONE expected", events));
    tb_log::check_eq(env.sb.mismatched[CAP], 0, "port_hold: capture channel records that differ");
    f = cap.firing(CAP, 9, 512, CAP_PRE, CAP_POST);
    if (events[EV_CAP_DONE])
      cap.check_capture(f, s[CAP].cap_base, s[CAP].cap_size, cap_first, CAP_PRE + CAP_POST, 0,
                        "port_hold capture");
    foreach (chans[i]) retire(chans[i]);
  endtask
endclass
