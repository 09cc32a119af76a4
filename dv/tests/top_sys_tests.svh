// System tests across units

import "DPI-C" function void hth_m_zoom_chain_lat(
  int log2d,
  int cycles
);
import "DPI-C" function int hth_m_zoom_lat_missing();
import "DPI-C" function void hth_m_mix_zoom(
  int ch,
  int zoom_en,
  int log2d
);

// Wait for every record of a channel whose zoom restarts are placed only once their first new
// samples have been stored, as the scoreboard learns them
task automatic wait_zoom_records(tb_env env, int ch, int unsigned limit = 800000);
  for (int round = 0; round < 16; round++) begin
    int unsigned want;
    env.sb.track[ch].advance();
    want = env.sb.track[ch].records_expected;
    env.wait_records(ch, want, limit);
    env.sb.check_ring(ch);
    env.sb.track[ch].advance();
    if (env.sb.track[ch].records_expected == want && !env.sb.track[ch].restart_wait) break;
  end
endtask

// Accesses in the first cycle that each port takes after a reset
class test_reset_first extends tb_test;
  localparam int LAST_EDGE = 40;

  // Edge of each event counted from E0, -1 until seen
  int beat_edge;
  int apb_done_edge;
  int tready_rise;
  int pready_rise;
  bit [31:0] apb_rdata;
  bit apb_err;

  function new(tb_env env);
    super.new(env, "reset_first");
    tb_log::watchdog = 1_000_000;
  endfunction

  // Hold the block in reset and bring the models to their reset state
  task automatic enter_reset();
    env.ctl.cb.rst_n <= 0;
    repeat (6) @(env.ctl.cb);
    env.dig.abandon();
    env.dig.stop_all();
    hth_m_reset();
    env.sb.reset();
    env.hist.reset();
    env.mem.clear_regions();
  endtask

  // Release the reset and step edge by edge from E0. The APB access has its setup phase at
  // edge apb_setup (relative to E0). With beat_mode 1 a stream beat is offered from the reset on,
  // with 2 it is first offered at E2.
  task automatic release_stepped(int beat_ch, int beat_mode, int apb_setup, bit apb_write,
                                 bit [15:0] apb_addr, bit [31:0] apb_wdata);
    longint unsigned dig_e0 = 0;
    int unsigned taken_before;
    bit apb_setup_driven = 0;
    bit apb_access = 0;
    beat_edge = -1;
    apb_done_edge = -1;
    tready_rise = -1;
    pready_rise = -1;
    apb_rdata = '0;
    apb_err = 0;
    if (beat_mode == 1) env.dig.start(beat_ch, 1);
    taken_before = env.dig.accepted(beat_ch);
    env.apb.lock.get();

    for (int k = -1; k <= LAST_EDGE; k++) begin
      @(env.ctl.cb);
      if (k == -1) env.ctl.cb.rst_n <= 1;

      // Sample the ports at this edge
      if (k >= 0) begin
        if (tready_rise < 0 && env.stream_vif.cb.tready) tready_rise = k;
        if (pready_rise < 0 && env.apb_vif.cb.pready) pready_rise = k;
        if (apb_access && env.apb_vif.cb.pready) begin
          apb_done_edge = k;
          apb_rdata = env.apb_vif.cb.prdata;
          apb_err = env.apb_vif.cb.pslverr;
          apb_access = 0;
          env.apb_vif.cb.psel <= 0;
          env.apb_vif.cb.penable <= 0;
        end
      end

      // Drive the APB setup phase for the next edge, then the access phase
      if (apb_setup_driven && k == apb_setup) begin
        env.apb_vif.cb.penable <= 1;
        apb_access = 1;
      end
      if (k == apb_setup - 1) begin
        env.apb_vif.cb.psel <= 1;
        env.apb_vif.cb.penable <= 0;
        env.apb_vif.cb.pwrite <= apb_write;
        env.apb_vif.cb.paddr <= apb_addr;
        env.apb_vif.cb.pwdata <= apb_write ? apb_wdata : 32'hDEAD_BEEF;
        env.apb_vif.cb.pstrb <= apb_write ? 4'hF : 4'h0;
        env.apb_vif.cb.pprot <= 3'($urandom_range(0, 7));
        apb_setup_driven = 1;
      end

      // Read the digitizer once its own step of this edge is done
      #2;
      if (k == 0) begin
        dig_e0 = env.dig.cycle;
        if (beat_mode == 2) env.dig.start(beat_ch, 1);
      end
      if (k >= 0 && beat_edge < 0 && env.dig.accepted(beat_ch) != taken_before)
        beat_edge = int'(env.dig.taken_at[beat_ch][taken_before] - dig_e0);
    end
    if (apb_access) begin
      env.apb_vif.cb.psel <= 0;
      env.apb_vif.cb.penable <= 0;
      @(env.ctl.cb);
    end
    env.apb.lock.put();
    tb_log::info($sformatf(
                 "reset_first: tready high from E%0d, pready first at E%0d, APB access done at E%0d, beat taken at E%0d",
                 tready_rise,
                 pready_rise,
                 apb_done_edge,
                 beat_edge
                 ));
  endtask

  // Expect the beat at E2, discarded on the disabled channel
  task automatic check_beat(int ch, string what);
    tb_log::check(beat_edge == 2, $sformatf(
                  "reset_first: %s: stream beat taken at E%0d, expected E2", what, beat_edge));
    tb_log::check(tready_rise == 2, $sformatf(
                  "reset_first: %s: o_s_tready first high at E%0d, expected E2", what, tready_rise));
    expect_counter(ch, C_DISCARDS, 1, {what, ": DISCARDS of the beat taken at E2"});
    expect_event(ch, EV_DISCARD, 1, {what, ": DISCARD"});
  endtask

  // Expect completion no earlier than E2 and within the 32-cycle limit of any transfer
  task automatic check_apb(int setup, string what);
    int earliest = setup + 1 > 2 ? setup + 1 : 2;
    int done_by = setup + 1 + 32;
    tb_log::check(apb_done_edge >= earliest && apb_done_edge <= done_by, $sformatf(
                  "reset_first: %s: APB access with setup at E%0d completed at E%0d, expected E%0d to E%0d",
                  what,
                  setup,
                  apb_done_edge,
                  earliest,
                  done_by
                  ));
    tb_log::check(!apb_err, $sformatf("reset_first: %s: PSLVERR", what));
  endtask

  task automatic body();
    int ch = 3;
    int unsigned bursts_at;
    bit [31:0] value;

    // Beat held through the reset, ID read with its setup phase at E0
    tb_log::info("reset_first: beat offered in reset, ID read set up at E0");
    enter_reset();
    bursts_at = env.mem.bursts;
    release_stepped(ch, 1, 0, 0, R_ID, '0);
    check_beat(ch, "beat from reset");
    check_apb(0, "ID read set up at E0");
    tb_log::check_eq(apb_rdata, ID_VALUE, "reset_first: ID read set up at E0");
    tb_log::result("reset_first_apb_e0_done", $sformatf("E%0d", apb_done_edge), "edge",
                   "E2 to E33");

    // Beat first offered at E2, IRQ_EN write set up at E0 and read back
    tb_log::info("reset_first: beat first offered at E2, IRQ_EN write set up at E0");
    enter_reset();
    release_stepped(ch, 2, 0, 1, ch_addr(ch, C_IRQ_EN), 32'h0000_5A5);
    check_beat(ch, "beat at E2");
    check_apb(0, "IRQ_EN write set up at E0");
    env.apb.read_check(ch_addr(ch, C_IRQ_EN), 32'h0000_5A5, '1, "IRQ_EN written from E0");

    // Accesses set up at E1 and at E2
    for (int setup = 1; setup <= 2; setup++) begin
      tb_log::info($sformatf("reset_first: ID read set up at E%0d", setup));
      enter_reset();
      release_stepped(ch, 0, setup, 0, R_ID, '0);
      check_apb(setup, $sformatf("ID read set up at E%0d", setup));
      tb_log::check_eq(apb_rdata, ID_VALUE, $sformatf("reset_first: ID read set up at E%0d", setup));
      tb_log::result($sformatf("reset_first_apb_e%0d_done", setup), $sformatf("E%0d", apb_done_edge),
                     "edge", $sformatf("E%0d to E%0d", setup + 1, setup + 33));
    end
    tb_log::check_eq(env.mem.bursts, bursts_at, "reset_first: bursts after the idle resets");

    // Ready high in and out of reset: nothing before E2, then the first burst taken at once
    tb_log::info("reset_first: AWREADY and WREADY high through the reset");
    begin
      tb_setup a = new(0);
      tb_setup s = new(1);
      longint unsigned stalls_at;
      int unsigned first;
      env.load_window(0, 0, 10, 1);
      a.raw = 1;
      a.fs_count = 16;
      a.slot_log2 = 14;
      a.slot_count = 4;
      env.configure(0, a);
      env.dig.cfg[0].period = 2;
      env.dig.start(0);
      for (int waited = 0; waited < 60000 && env.mem.outstanding == 0 &&
           env.mem.w_open.size() == 0; waited++)
        env.wait_cycles(1);
      tb_log::check(env.mem.outstanding != 0 || env.mem.w_open.size() != 0,
                    "reset_first: no burst in flight before the reset");
      env.mem.ready_always = 1;
      enter_reset();
      env.mem.aw_stall_pct = 0;
      env.mem.w_stall_pct = 0;
      bursts_at = env.mem.bursts;
      release_stepped(ch, 0, 0, 0, R_CH_STATE, '0);
      tb_log::check_eq(apb_rdata, 0, "reset_first: CH_STATE read set up at E0");
      env.wait_cycles(500);
      tb_log::check_eq(env.mem.bursts, bursts_at,
                       "reset_first: bursts after a reset with AWREADY high");
      tb_log::check_eq(env.mem.w_open.size(), 0,
                       "reset_first: data beats after a reset with WREADY high");

      // Run a channel and check its first burst and every record
      stalls_at = env.mem.stall_cycles;
      first = env.mem.bursts;
      s.log2n = 6;
      s.hop = 64;
      s.log2p = 6;
      s.slot_log2 = 8;
      env.load_window(1, 0, 6, 2);
      s.table_id = 1;
      run_frames(1, s, 4, 2);
      tb_log::check(env.mem.bursts > first && env.mem.log[first].responded, $sformatf(
                    "reset_first: first burst after the reset not written, %0d bursts",
                    env.mem.bursts - first));
      tb_log::check_eq(env.mem.stall_cycles, stalls_at,
                       "reset_first: cycles with a burst offered and not taken");
      env.mem.ready_always = 0;
    end
  endtask
endclass

// Drains of a raw 8192-point channel while histogram records of two other channels keep the port
// busy, each timed against the draining bound with the histogram bursts of the drain counted
class test_drain_hist extends tb_hist_base;
  localparam longint unsigned DRAIN_BOUND = 32768;
  int rounds = 6;

  function new(tb_env env);
    super.new(env, "drain_hist");
    tb_log::watchdog = 64'd3_000_000;
    void'($value$plusargs("rounds=%d", rounds));
  endfunction

  // Load an 8192-point window into a table and the next one
  task automatic load_window_8192(int table_id, int kind);
    for (int i = 0; i < 4096; i += 2) begin
      bit [15:0] c0 = tb_env::window_coef(kind, 13, i);
      bit [15:0] c1 = tb_env::window_coef(kind, 13, i + 1);
      int t = table_id + i / 2048;
      int entry = i % 2048;
      env.apb.wr(TABLE_BASE + 16'(t) * 16'h1000 + 16'(2 * entry), {c1, c0});
      hth_m_table_write(t, entry, int'(c0));
      hth_m_table_write(t, entry + 1, int'(c1));
    end
  endtask

  // Histogram bursts issued from burst index first on, in the rings of channels 1 and 2
  function int unsigned hist_bursts_since(int unsigned first);
    int unsigned found[$];
    int unsigned count = 0;
    for (int ch = 1; ch <= 2; ch++) begin
      tb_hist_set h = env.hist.cfg[ch];
      env.mem.bursts_in(h.ring_base, longint'(h.slot_count) << h.slot_log2, first, found);
      count += found.size();
    end
    return count;
  endfunction

  task automatic body();
    tb_setup raw = make_setup(0, 13, 1, 10, 4096, 32, 0);
    tb_setup trace1 = make_setup(1, 10, 0, 10, 1024, 4, 32);
    tb_setup trace2 = make_setup(2, 10, 0, 10, 1024, 4, 36);
    int chans[$] = '{1, 2};
    longint unsigned drain_max = 0;
    longint unsigned stalled_max = 0;
    int unsigned hist_min = '1;
    int unsigned hist_total = 0;
    bit ok;

    load_window_8192(0, 1);
    env.load_window(2, 0, 10, 2);
    raw.slot_count = 4;
    trace1.table_id = 2;
    trace2.table_id = 2;
    env.mem.aw_stall_pct = 10;
    env.mem.w_stall_pct  = 10;

    // Two histograms of 16,384 cells, a record every two frames
    start_hist(1, trace1, hist_set(1, 10, 4, 6, 1400, 2, 0, 16), 8);
    start_hist(2, trace2, hist_set(2, 10, 4, 6, 1400, 2, 16, 16), 8);
    set_stream(0, 2);
    prepare(0, raw, 0, 0);
    env.dig.start(1);
    env.dig.start(2);

    for (int round = 0; round < rounds; round++) begin
      longint unsigned start, last_busy, stalls_at, took, allowed;
      int unsigned first_burst, hist_bursts;
      bit [31:0] status;
      bit seen;
      bit over = 0;

      // Run the raw channel until its frames are on the engines, at a phase that moves each round
      enable(0, 1, ok);
      if (!ok) begin
        tb_log::error("drain_hist: the raw channel was not enabled");
        break;
      end
      env.dig.start(0);
      begin
        bit [31:0] frames_at, frames;
        int unsigned waited = 0;
        env.read_counter(0, C_FRAMES, frames_at);
        do begin
          env.wait_cycles(500);
          waited += 500;
          env.read_counter(0, C_FRAMES, frames);
        end while (frames < frames_at + 2 && waited < 200000);
        tb_log::check(frames >= frames_at + 2, $sformatf(
                      "drain_hist: round %0d, %0d raw frames after %0d cycles", round,
                      frames - frames_at, waited));
      end
      env.wait_cycles(1700 * round);
      wait_readout(1 + round % 2, 20000, seen);
      tb_log::check(seen, $sformatf("drain_hist: round %0d, no histogram burst in flight", round));

      // Disable and time the drain
      env.dig.stop(0);
      env.dig.wait_quiet(0);
      begin
        bit [31:0] frames, drops, sample_drops;
        env.read_counter(0, C_FRAMES, frames);
        env.read_counter(0, C_FRAME_DROPS, drops);
        env.read_counter(0, C_SAMPLE_DROPS, sample_drops);
        tb_log::info($sformatf(
                     "drain_hist: round %0d, ch0 has %0d samples, %0d frames, %0d dropped, %0d samples dropped, %0d records",
                     round, env.dig.accepted(0), frames, drops, sample_drops, env.sb.published[0]));
      end
      first_burst = env.mem.bursts;
      stalls_at = env.mem.stall_cycles;
      env.apb.wr(ch_addr(0, C_CTRL), 32'h0);
      start = env.dig.cycle;
      hth_m_disable(0);
      last_busy = start;
      forever begin
        longint unsigned asked = env.dig.cycle;
        env.ch_status(0, status);
        if (!status[ST_DRAINING]) break;
        last_busy = asked;
        allowed = DRAIN_BOUND + (env.mem.stall_cycles - stalls_at);
        if (last_busy - start > allowed) begin
          over = 1;
          break;
        end
        env.sb.check_ring(0);
      end
      took = last_busy - start;
      hist_bursts = hist_bursts_since(first_burst);
      tb_log::check(!over, $sformatf(
                    "drain_hist: round %0d, still draining %0d cycles after the enable fell, bound %0d (%0d stalled)",
                    round, took, DRAIN_BOUND + (env.mem.stall_cycles - stalls_at),
                    env.mem.stall_cycles - stalls_at));
      tb_log::check(hist_bursts != 0, $sformatf(
                    "drain_hist: round %0d, no histogram burst during the drain", round));
      tb_log::info($sformatf(
                   "drain_hist: round %0d, drained in at most %0d cycles, %0d stalled, %0d bursts of which %0d histogram",
                   round, took, env.mem.stall_cycles - stalls_at, env.mem.bursts - first_burst,
                   hist_bursts));
      if (took > drain_max) drain_max = took;
      if (env.mem.stall_cycles - stalls_at > stalled_max) stalled_max = env.mem.stall_cycles - stalls_at;
      if (hist_bursts < hist_min) hist_min = hist_bursts;
      hist_total += hist_bursts;

      // Check the raw records published during the drain, then free the ring
      hth_m_drained(0);
      env.sb.check_ring(0);
      tb_log::check(env.sb.mismatched[0] == 0, $sformatf(
                    "drain_hist: round %0d, %0d raw records differ", round, env.sb.mismatched[0]));
      env.sb.active[0] = 0;
      env.mem.remove_regions(0);
    end

    // Close the histogram channels and check every record
    foreach (chans[i]) env.dig.stop(chans[i]);
    foreach (chans[i]) env.dig.wait_quiet(chans[i]);
    foreach (chans[i]) begin
      wait_traces(chans[i]);
      finish_hist(chans[i], "drain_hist");
    end
    tb_log::result("drain_hist_max", $sformatf("%0d", drain_max), "cycles",
                   $sformatf("<= 32768 + stalled cycles (at most %0d stalled)", stalled_max));
    tb_log::result("drain_hist_hist_bursts", $sformatf("%0d", hist_total), "bursts",
                   $sformatf("at least 1 in every drain (fewest %0d)", hist_min));
    hist_results("drain_hist", chans);
  endtask
endclass

// A chain of 64-point trace records with 64 points in one pipeline's queue, beside a raw
// 8192-point unload in the other and a capture, and a raw 4096-point frame unloaded behind the
// chain. Ring bases are multiples of their slot size up to 4 KB, so no small record splits at a
// 4 KB boundary, and each raw unload must stay within its charged U.
class test_split_queue extends tb_port_base;
  localparam int RAW_A = 0;
  localparam int CAP = 2;
  localparam int RAW_C = 3;
  localparam int SMALL = 5;
  localparam int CAP_PRE = 6000;
  localparam int CAP_POST = 1000;
  localparam int CAP_GRANULES = 26;
  localparam int CAP_SAMPLE_PERIOD = 4;
  localparam int SMALL_HOP = 32;
  localparam int SMALL_FRAMES = 320;
  localparam int C_LATE = 4300;

  function new(tb_env env);
    super.new(env, "split_queue");
    tb_log::watchdog = 64'd2_000_000;
  endfunction

  task automatic body();
    int chans[$] = '{RAW_A, RAW_C, SMALL, CAP};
    int raws[$] = '{RAW_A, RAW_C};
    int unsigned none[8] = '{default: 0};
    int fs = 0;
    int unsigned cap_first, small_first;
    int unsigned found[$];
    int unsigned held_cycles = 0;
    longint unsigned t1;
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
        RAW_A: begin
          s[ch] = setup_8192(ch, 1, 10, 8192, 16, fs);
          s[ch].tr_base = 1024 * ch;
        end
        RAW_C: s[ch] = make_setup(ch, 12, 1, 10, 4096, 8, fs);
        SMALL: s[ch] = make_setup(ch, 6, 0, 6, SMALL_HOP, 6, fs);
        default: begin
          s[ch] = cap.armed(ch, 9, 512, 6, CAP_PRE, CAP_POST);
          s[ch].fs_base = fs;
          s[ch].fs_count = CAP_GRANULES;
          s[ch].tr_base = 1024 * ch;
        end
      endcase
      if (ch != RAW_A) s[ch].table_id = ch == RAW_C ? 2 : 3;
      s[ch].slot_count = ch == SMALL ? 512 : (ch == CAP ? 64 : 8);
      fs += s[ch].fs_count;
      set_stream(ch, 1);
      prepare(ch, s[ch], 0, 0);
      enable(ch, 1, ok);
      if (!ok) begin
        tb_log::error($sformatf("split_queue: ch%0d was not enabled", ch));
        return;
      end
    end
    tb_log::info($sformatf("split_queue: small records of %0d bytes in slots of %0d at 0x%08h",
                           record_bytes(s[SMALL]), 1 << s[SMALL].slot_log2, s[SMALL].ring_base));
    cap.set_mask(s[CAP].tr_base, 64, 6400);
    env.mem.poison(s[CAP].cap_base, s[CAP].cap_size);
    cap_first = env.mem.bursts;
    small_first = env.mem.bursts;
    env.apb.wr(ch_addr(CAP, C_EVENTS), 32'h7FF);
    env.sb.auto_poll = 0;

    // The small chain starts beside A's samples and runs on after A takes an engine. C's frame
    // gets all but its last samples at once and completes C_LATE cycles after A, while A still
    // transforms, so that it takes the engine of the small chain and unloads behind its records
    // while A unloads. The capture channel's loud span comes as A completes.
    env.dig.cfg[CAP] = tb_capture_test::quiet(CAP_SAMPLE_PERIOD);
    env.dig.start(CAP);
    t1 = env.ctl.cycle;
    env.dig.cfg[SMALL].period = 3;
    env.dig.start(RAW_A, 8192);
    env.dig.start(RAW_C, 4096 - 64);
    env.dig.start(SMALL, 64 + SMALL_HOP * (SMALL_FRAMES - 1));
    env.dig.wait_quiet(RAW_A);
    tb_log::info($sformatf("split_queue: A complete at cycle %0d", env.ctl.cycle));
    env.dig.burst(CAP, tb_capture_test::loud(CAP_SAMPLE_PERIOD), 0, 300);
    fork
      begin
        longint unsigned cap_end = env.dig.offered[CAP] + 300 + CAP_POST + 1024;
        while (env.dig.offered[CAP] < cap_end) env.wait_cycles(16);
        env.dig.stop(CAP);
      end
    join_none
    env.wait_cycles(C_LATE);
    env.dig.start(RAW_C, 64);
    env.dig.wait_quiet(RAW_C);
    tb_log::info($sformatf("split_queue: C complete at cycle %0d", env.ctl.cycle));
    run_streams(chans, none, 400000, "split_queue");
    cap.wait_event(CAP, EV_CAP_DONE, 100000, seen);
    expect_counter(CAP, C_FRAME_DROPS, 0, "FRAME_DROPS of the capture channel");
    expect_counter(CAP, C_SAMPLE_DROPS, 0, "SAMPLE_DROPS of the capture channel");

    // Every raw unload against its charge beside a 64-point N_min
    report_unloads("split_queue", t1, raws, 6, s[CAP].cap_base, s[CAP].cap_size);
    foreach (tb_unloads::done[i])
    if (tb_unloads::done[i].first >= t1 && tb_unloads::done[i].ch == RAW_C)
      held_cycles = int'(tb_unloads::done[i].last - tb_unloads::done[i].first + 1);
    tb_log::result("split_queue_raw4096_unload", $sformatf("%0d", held_cycles), "cycles",
                   $sformatf("<= U %0d", hth_m_unload_in(12, 1, 6, 0)));
    tb_log::check(unloads_timed == 2, $sformatf(
                  "split_queue: %0d raw unloads timed, expected 2", unloads_timed));
    tb_log::check(held_cycles != 0, "split_queue: the raw 4096-point unload was not seen");
    tb_log::result("split_queue_unloads_over_charge", $sformatf("%0d", unloads_over),
                   "raw unloads", "0");

    // Each small record is one payload burst and its header
    env.mem.bursts_in(s[SMALL].ring_base, longint'(s[SMALL].slot_count) << s[SMALL].slot_log2,
                      small_first, found);
    tb_log::check_eq(found.size(), 2 * env.sb.published[SMALL],
                     "split_queue: bursts of the small records, two a record");
    tb_log::result("split_queue_small_records", $sformatf("%0d", env.sb.published[SMALL]),
                   "records", $sformatf("%0d bursts", found.size()));

    // Every channel loses nothing and every record matches the model
    foreach (chans[i]) if (chans[i] != CAP) expect_lossless(chans[i], "split_queue");
    env.ch_read(CAP, C_EVENTS, events);
    tb_log::check(events[EV_TRIGGER] && events[EV_CAP_DONE], $sformatf(
                  "split_queue: capture channel EVENTS 0x%03h, TRIGGER and CAP_DONE expected",
                  events));
    tb_log::check_eq(env.sb.mismatched[CAP], 0, "split_queue: capture channel records that differ");
    f = cap.firing(CAP, 9, 512, CAP_PRE, CAP_POST);
    if (events[EV_CAP_DONE])
      cap.check_capture(f, s[CAP].cap_base, s[CAP].cap_size, cap_first, CAP_PRE + CAP_POST, 0,
                        "split_queue capture");
    foreach (chans[i]) retire(chans[i]);
  endtask
endclass

// Enables with ring bases on and off the rule that a base is a multiple of its slot size up to
// 4 KB, for slots of 128 bytes to 1 MB
class test_ring_align extends tb_test;
  function new(tb_env env);
    super.new(env, "ring_align");
    tb_log::watchdog = 2_000_000;
  endfunction

  task automatic try_base(int ch, int slot_log2, bit [31:0] base, string what);
    tb_setup s = new(ch);
    int align = slot_log2 < 12 ? 1 << slot_log2 : 4096;
    bit refused = base % align != 0;
    bit [31:0] events;
    s.log2n = 6;
    s.hop = 64;
    s.log2p = 3;
    s.fs_count = 1;
    s.slot_log2 = slot_log2;
    s.slot_count = 2;
    s.ring_base = base;
    env.apb.wr(ch_addr(ch, C_EVENTS), 32'hFFFF);
    env.configure(ch, s, 0, !refused);
    env.ch_read(ch, C_EVENTS, events);
    tb_log::check(events[EV_CFG_ERR] == refused, $sformatf(
                  "ring_align: %s, slot of %0d bytes at 0x%08h: CFG_ERR %0d, expected %0d", what,
                  1 << slot_log2, base, events[EV_CFG_ERR], refused));
    tb_log::info($sformatf("ring_align: %s, slot of %0d bytes at 0x%08h %s", what, 1 << slot_log2,
                           base, refused ? "refused" : "enabled"));
    if (!refused) begin
      env.dig.cfg[ch].period = 2;
      env.stream(ch, 64);
      env.sb.track[ch].advance();
      env.wait_records(ch, env.sb.track[ch].records_expected, 20000);
      env.disable_channel(ch);
      tb_log::check(env.sb.matched[ch] == 1 && env.sb.mismatched[ch] == 0, $sformatf(
                    "ring_align: %s: %0d records matched, %0d differ", what, env.sb.matched[ch],
                    env.sb.mismatched[ch]));
    end
  endtask

  task automatic body();
    int refused = 0;
    int taken = 0;
    env.load_window(0, 0, 6, 1);
    for (int slot_log2 = 7; slot_log2 <= 20; slot_log2++) begin
      int align = slot_log2 < 12 ? 1 << slot_log2 : 4096;
      bit [31:0] base = 32'h2000_0000;
      try_base(1, slot_log2, base + 64, "64 bytes past the alignment");
      try_base(1, slot_log2, base + align / 2, "half the alignment");
      try_base(1, slot_log2, base + align, "at the alignment");
      if (slot_log2 > 12) try_base(1, slot_log2, base + 4096 * 3, "4 KB aligned, not slot aligned");
      refused += 2;
      taken += slot_log2 > 12 ? 2 : 1;
    end
    tb_log::result("ring_align_refused", $sformatf("%0d", refused), "enables", "all with CFG_ERR");
    tb_log::result("ring_align_enabled", $sformatf("%0d", taken), "enables", "all records match");
  endtask
endclass

// Reserved channels beside a zoomed channel that retunes every frame and a channel whose ring
// stays full
class test_zoom_isolation extends tb_resv_base;
  localparam int RETUNE_K = 2;
  int b_frames = 0;
  bit b_running = 0;
  bit b_done = 0;

  function new(tb_env env);
    super.new(env, "zoom_isolation");
    tb_log::watchdog = 64'd4_000_000;
  endfunction

  // Retune in the middle of every second frame: stream the rest of the open frame, which
  // completes on the old set, then the new set's fill, one frame and half the next. The
  // scoreboard places a zoom restart from the new set's first record, so the commit waits for it.
  // The old set also takes the grid-start sample that ends it (d inputs) and every input that
  // arrives while the request waits for that sample's chain latency, at most one a clock.
  task automatic retune_every_frame(int ch);
    bit [31:0] cfg = zoom_cfg_word(1, RETUNE_K, 1);
    int unsigned n_points = 1 << cfg_log2n(ch);
    int d = 1 << RETUNE_K;
    while (b_running) begin
      bit [31:0] freq = tb_zoom_base::turn(real'((b_frames * 37) % 101) / 126.25 - 0.4);
      int unsigned waited = 0;
      if (b_frames != 0)
        env.stream(ch, n_points / 2 * d + d + zoom_latency_bound(cfg) + ZOOM_REQUEST_CYCLES);
      env.stream(ch, hth_mz_fill(int'(cfg)) + (n_points + n_points / 2 - 1) * d);
      env.wait_cycles(ZOOM_SETTLE_CYCLES);
      while ((env.sb.track[ch].events.size() != 0 || env.sb.track[ch].restart_wait) &&
             waited < 100000) begin
        env.sb.track[ch].advance();
        env.sb.check_ring(ch);
        env.wait_cycles(64);
        waited += 64;
      end
      tb_log::check(!env.sb.track[ch].restart_wait && env.sb.track[ch].events.size() == 0, $sformatf(
                    "zoom_isolation: ch%0d restart %0d not placed after %0d cycles", ch, b_frames,
                    waited));
      env.commit_running(ch, '{C_ZOOM_CFG, C_ZOOM_FREQ}, '{cfg, freq});
      b_frames++;
    end
    env.stream(ch, n_points / 2 * d + d + zoom_latency_bound(cfg) + ZOOM_REQUEST_CYCLES +
               hth_mz_fill(int'(cfg)) + (n_points + n_points / 2 - 1) * d);
    b_done = 1;
  endtask

  function int cfg_log2n(int ch);
    return cfg[ch].log2n;
  endfunction

  task automatic body();
    localparam int RUN_CYCLES = 400000;
    localparam int FRAME_PERIOD = 8192;
    int a = 0;
    int b = 1;
    int steady[5] = '{2, 3, 4, 5, 6};
    int loose = 7;
    int sizes[8] = '{10, 8, 11, 8, 8, 7, 6, 12};
    int hops[8] = '{512, 256, 1024, 256, 256, 64, 32, 2048};
    int raws[8] = '{0, 0, 0, 1, 0, 0, 0, 0};
    int points[8] = '{8, 6, 8, 8, 6, 5, 4, 8};
    int parts[8] = '{6, 5, 12, 6, 3, 1, 1, 16};
    int reserves[8] = '{11, 0, 11, 11, 11, 11, 11, 0};
    int fs = 0;
    int chans[$];
    longint unsigned t0;
    bit [31:0] value;
    bit ok;
    int unsigned limit = 2 * FRAME_PERIOD + 4000;
    int unsigned dropped = 0;

    env.load_window(0, 0, 12, 1);
    env.load_window(1, 0, 9, 2);
    for (int ch = 0; ch < 8; ch++) begin
      tb_setup s = make_setup(ch, sizes[ch], raws[ch], points[ch], hops[ch], parts[ch], fs);
      fs += parts[ch];
      if (ch == a) s.slot_count = 2;
      if (ch == b) begin
        s.table_id = 1;
        env.ch_write(ch, C_ZOOM_CFG, zoom_cfg_word(1, RETUNE_K, 1));
        env.ch_write(ch, C_ZOOM_FREQ, tb_zoom_base::turn(0.1));
      end
      set_stream(ch, ch == b ? 1 : FRAME_PERIOD / hops[ch]);
      prepare(ch, s, reserves[ch], reserves[ch] != 0 ? FRAME_PERIOD : 0);
      enable(ch, 1, ok);
    end
    tb_log::info({"zoom_isolation: ch0 ring never consumed, ch1 zoomed and retuned every frame, ",
                  "ch2 to ch6 steady, ch7 unreserved"});

    env.sb.auto_poll = 0;
    env.sb.active[a] = 0;
    wait_window();
    env.dig.start(a);
    env.dig.start(loose);
    foreach (steady[i]) env.dig.start(steady[i]);
    b_running = live[b];
    b_done = !live[b];
    fork
      if (live[b]) retune_every_frame(b);
    join_none

    // Poll the rings often, so each record is timed close to when it appears
    t0 = env.dig.cycle;
    foreach (steady[i]) chans.push_back(steady[i]);
    chans.push_back(loose);
    chans.push_back(b);
    while (env.dig.cycle - t0 < RUN_CYCLES) begin
      longint unsigned sweep_start = env.dig.cycle;
      poll_rings(chans);
      env.wait_cycles(16);
      if (env.dig.cycle - sweep_start > sweep_max) sweep_max = env.dig.cycle - sweep_start;
    end
    b_running = 0;
    env.dig.stop(a);
    env.dig.stop(loose);
    foreach (steady[i]) env.dig.stop(steady[i]);
    while (!b_done) env.wait_cycles(1);
    foreach (chans[i]) env.dig.wait_quiet(chans[i]);
    env.wait_cycles(ZOOM_SETTLE_CYCLES);
    begin
      int unsigned none[8] = '{default: 0};
      run_streams(chans, none, 200000, "zoom_isolation");
    end
    if (live[b]) wait_zoom_records(env, b);

    // Check the steady reserved channels for loss and for latency within L and two periods plus 4000
    foreach (steady[i]) begin
      int ch = steady[i];
      if (!live[ch]) continue;
      expect_lossless(ch, "zoom_isolation");
      dropped += env.sb.unpublished(ch);
      measure_latency(ch, 1 << sizes[ch]);
      check_latency_bound(ch, "zoom_isolation");
      tb_log::check(latency_count[ch] == env.sb.matched[ch], $sformatf(
                    "zoom_isolation: ch%0d latency measured on %0d of %0d records", ch,
                    latency_count[ch], env.sb.matched[ch]));
      tb_log::check(latency_max[ch] <= limit, $sformatf(
                    "zoom_isolation: ch%0d latency %0d cycles over %0d", ch, latency_max[ch], limit));
      tb_log::result($sformatf("zoom_isolation_latency_ch%0d", ch), $sformatf(
                     "%0d", latency_max[ch]), "cycles", $sformatf(
                     "<= L %0d, <= %0d", hth_m_adm_latency(ch), limit));
    end
    tb_log::result("zoom_isolation_dropped_frames", $sformatf("%0d", dropped), "frames", "0");

    // The retuned channel: every restart placed and every record of its sets matched
    if (live[b]) begin
      tb_track t = env.sb.track[b];
      t.advance();
      tb_log::check(b_frames >= 8, $sformatf("zoom_isolation: only %0d retunes of ch1", b_frames));
      tb_log::check_eq(t.restarts.size(), b_frames, "zoom_isolation: ch1 restarts placed");
      tb_log::check(env.sb.matched[b] != 0 && env.sb.mismatched[b] == 0, $sformatf(
                    "zoom_isolation: ch1 %0d of %0d records matched, %0d missing, %0d differ",
                    env.sb.matched[b], t.records_expected, env.sb.missing[b],
                    env.sb.mismatched[b]));
      env.read_counter(b, C_FRAME_DROPS, value);
      tb_log::info($sformatf("zoom_isolation: ch1 unreserved, %0d records matched, FRAME_DROPS %0d",
                             env.sb.matched[b], value));
      env.ch_read(b, C_ZOOM_STATUS, value);
      tb_log::check_eq(value & 32'hFF, t.zoom_count, "zoom_isolation: ch1 ZOOM_STATUS");
      tb_log::result("zoom_isolation_retunes", $sformatf("%0d", b_frames), "commits",
                     "every record matched");
    end

    // Check the records of the unreserved channel and report its drops
    if (live[loose])
      tb_log::check_eq(env.sb.mismatched[loose], 0, "zoom_isolation: ch7 records that differ");

    // The full ring
    if (!live[a]) return;
    env.ch_read(a, C_PROD_IDX, value);
    tb_log::check_eq(value, cfg[a].slot_count - 1, "zoom_isolation: ch0 PROD_IDX of its full ring");
    env.read_counter(a, C_RECORD_DROPS, value);
    tb_log::check(value > 0, "zoom_isolation: ch0 dropped no record, so its ring was never full");
    env.read_counter(a, C_FRAME_DROPS, value);
    tb_log::check_eq(value, 0, "zoom_isolation: ch0 FRAME_DROPS");

    for (int ch = 1; ch < 8; ch++) if (live[ch]) retire(ch);
    env.apb.wr(ch_addr(a, C_CTRL), 32'h0);
    hth_m_disable(a);
    env.wait_cycles(40000);
    env.ch_status(a, value);
    tb_log::check(!value[ST_DRAINING], "zoom_isolation: ch0 still draining");
    hth_m_drained(a);
    check_adm_regs("zoom_isolation: all drained");
  endtask
endclass

// A zoom commit written while the firing frame is open: the frame and its capture keep the old
// set, the capture is cut at the set's last sample, and the commit clears STATUS.FIRED
class test_zoom_fire_commit extends test_zoom_capture;
  localparam int FIRE_WAIT = 3000;

  function new(tb_env env);
    super.new(env);
    name = "zoom_fire_commit";
  endfunction

  task automatic body();
    int ch = 3;
    bit [31:0] cfg = zoom_cfg_word(1, 1, 0);
    bit [31:0] freq = turn(0.2);
    bit [31:0] value;
    int unsigned at, d;
    tb_setup s = zoom_setup(ch, 8, 256, 0, 5);
    s.tr_base = 256;
    s.tr_size = 64;
    s.detector = 0;
    s.arm = 1;
    s.pre = PRE;
    s.post = POST;
    s.cap_size = 16384;
    env.load_window(0, 0, 10, 1);
    for (int j = 0; j < 32; j += 2) begin
      env.apb.wr(MASK_BASE + 16'(2 * (s.tr_base + j)), {16'(LEVEL), 16'(LEVEL)});
      hth_m_mask_write(s.tr_base + j, LEVEL);
      hth_m_mask_write(s.tr_base + j + 1, LEVEL);
    end
    configure_zoom(ch, s, cfg, freq);
    env.mem.poison(s.cap_base, s.cap_size);
    env.dig.cfg[ch].period = 1;
    env.dig.cfg[ch].stamp_mode = TS_GLOBAL;
    env.dig.cfg[ch].tone_milli = 200;
    d = 1 << cfg[7:4];

    // Quiet frames, then the first half of a loud frame
    signal(ch, 0);
    env.stream(ch, inputs_for(cfg, 4 * 256));
    wait_all_records(ch);
    at = env.sb.track[ch].set_starts[$] + 5 * 256;
    begin
      tb_track t = env.sb.track[ch];
      int unsigned first = t.restarts.size() == 0 ? t.base : t.restarts[$].first;
      int unsigned loud_first = first + hth_mz_fill(int'(cfg)) - 1 + (at - t.set_starts[$] - 1) * d;
      if (env.dig.accepted(ch) <= loud_first) env.stream(ch, loud_first + 1 - env.dig.accepted(ch));
    end
    signal(ch, 1);
    env.stream(ch, 128 * d);
    tb_log::info($sformatf("zoom_fire_commit: loud frame from stored sample %0d half streamed", at));

    // Retune while the firing frame is open, then complete it and run the new set
    zoom_commit(ch, cfg, turn(0.23));
    env.ch_status(ch, value);
    tb_log::check(value[ST_COMMIT_PENDING], $sformatf(
                  "zoom_fire_commit: STATUS 0x%02h, commit not pending in the open frame", value));
    env.stream(ch, 128 * d);
    signal(ch, 0);

    // Hold the stream until the firing frame has been decided, so that the new set's first frame
    // start, which takes the commit and re-arms the trigger, comes after the firing
    env.wait_cycles(FIRE_WAIT);
    env.ch_status(ch, value);
    tb_log::check(value[ST_FIRED] && value[ST_COMMIT_PENDING], $sformatf(
                  "zoom_fire_commit: STATUS 0x%02h, FIRED and COMMIT_PENDING expected before the new set",
                  value));
    env.stream(ch, inputs_for(cfg, 6 * 256));
    wait_all_records(ch);
    tb_log::check_eq(env.sb.track[ch].firings, 1, "zoom_fire_commit: model firings");
    tb_log::check_eq(env.sb.track[ch].fired_start, at, "zoom_fire_commit: firing frame");
    expect_counter(ch, C_TRIGGERS, 1, "TRIGGERS");
    check_capture(ch, s, "commit on the firing frame", 1);

    // The commit took effect and cleared FIRED
    env.ch_status(ch, value);
    tb_log::check(!value[ST_FIRED] && !value[ST_COMMIT_PENDING], $sformatf(
                  "zoom_fire_commit: STATUS 0x%02h after the commit, FIRED and COMMIT_PENDING clear",
                  value));
    env.ch_read(ch, C_ZOOM_COMMITTED + 4, value);
    tb_log::check_eq(value, turn(0.23), "zoom_fire_commit: committed FREQ");
    check_channel(ch, "fire commit");
    env.disable_channel(ch);
  endtask
endclass

// Histograms of zoomed channels beside a pass-through one, with a retune that keeps the geometry
class test_zoom_hist extends tb_hist_base;
  function new(tb_env env);
    super.new(env, "zoom_hist");
    tb_log::watchdog = 64'd4_000_000;
  endfunction

  task automatic body();
    int chans[$] = '{0, 1, 2};
    int ks[3] = '{3, -1, 6};
    int sizes[3] = '{8, 8, 6};
    int hops[3] = '{128, 256, 64};
    int points[3] = '{6, 6, 5};
    bit [31:0] cfgs[3];
    tb_setup s[3];
    tb_hist_set h[3];
    env.load_window(0, 0, 8, 1);
    foreach (chans[i]) begin
      int ch = chans[i];
      s[i] = make_setup(ch, sizes[i], 0, points[i], hops[i], 4, 4 * ch);
      h[i] = hist_set(ch, points[i], 4, 6, 1400, 4, ch, 1);
      cfgs[i] = ks[i] < 0 ? zoom_cfg_word(0, 0, 0) : zoom_cfg_word(1, ks[i], 1);
      env.ch_write(ch, C_ZOOM_CFG, cfgs[i]);
      env.ch_write(ch, C_ZOOM_FREQ, tb_zoom_base::turn(0.05 * (ch + 1)));
      start_hist(ch, s[i], h[i], 1);
      env.dig.cfg[ch].pattern = PAT_TONE;
      env.dig.cfg[ch].tone_milli = 50 * (ch + 1) + 3;
      env.dig.cfg[ch].amplitude = 12000;
      env.dig.cfg[ch].noise = 40;
    end

    // Stream the three channels side by side
    foreach (chans[i])
      env.dig.start(chans[i], tb_zoom_base::inputs_for(cfgs[i], (1 << sizes[i]) + 23 * hops[i]));
    foreach (chans[i]) env.dig.wait_quiet(chans[i]);
    env.wait_cycles(ZOOM_SETTLE_CYCLES);
    foreach (chans[i]) wait_traces(chans[i]);

    // Retune the first zoomed channel with its histogram fields unchanged, then run on
    hist_commit(0, '{C_ZOOM_CFG, C_ZOOM_FREQ}, '{cfgs[0], tb_zoom_base::turn(-0.12)},
                h[0].cfg_word(), h[0].period);
    foreach (chans[i])
      env.dig.start(chans[i], tb_zoom_base::inputs_for(cfgs[i], (1 << sizes[i]) + 15 * hops[i]));
    foreach (chans[i]) env.dig.wait_quiet(chans[i]);
    env.wait_cycles(ZOOM_SETTLE_CYCLES);
    foreach (chans[i]) wait_zoom_records(env, chans[i]);
    tb_log::check_eq(env.sb.track[0].restarts.size(), 1, "zoom_hist: ch0 restarts placed");
    foreach (chans[i]) begin
      tb_log::check(env.sb.mismatched[chans[i]] == 0 && env.sb.missing[chans[i]] == 0, $sformatf(
                    "zoom_hist: ch%0d %0d records differ, %0d missing", chans[i],
                    env.sb.mismatched[chans[i]], env.sb.missing[chans[i]]));
      finish_hist(chans[i], "zoom_hist");
    end
    hist_results("zoom_hist", chans);
  endtask
endclass

// 8192-point frames of zoomed channels, a trace and a raw one, with a retune of the trace channel
class test_zoom_8192 extends tb_8192_base;
  function new(tb_env env);
    super.new(env, "zoom_8192");
    tb_log::watchdog = 64'd4_000_000;
  endfunction

  task automatic body();
    bit [31:0] trace_cfg = zoom_cfg_word(1, 3, 1);
    bit [31:0] raw_cfg = zoom_cfg_word(1, 2, 0);
    tb_setup t = setup_8192(0, 0, 10, 4096, 24, 0);
    tb_setup r = setup_8192(1, 1, 10, 8192, 28, 24);
    bit ok;
    load_window_8192(0, 1);
    r.tr_base = 1024;
    t.slot_count = 8;
    r.slot_count = 4;
    env.ch_write(0, C_ZOOM_CFG, trace_cfg);
    env.ch_write(0, C_ZOOM_FREQ, tb_zoom_base::turn(0.11));
    env.ch_write(1, C_ZOOM_CFG, raw_cfg);
    env.ch_write(1, C_ZOOM_FREQ, tb_zoom_base::turn(-0.2));
    set_stream(0, 1);
    set_stream(1, 1);
    prepare(0, t, 0, 0);
    enable(0, 1, ok);
    prepare(1, r, 0, 0);
    enable(1, 1, ok);

    // Three trace frames and two raw frames, then a retune of the trace channel and two more
    env.dig.start(0, tb_zoom_base::inputs_for(trace_cfg, 8192 + 2 * 4096));
    env.dig.start(1, tb_zoom_base::inputs_for(raw_cfg, 2 * 8192));
    env.dig.wait_quiet(0);
    env.wait_cycles(ZOOM_SETTLE_CYCLES);
    env.commit_running(0, '{C_ZOOM_CFG, C_ZOOM_FREQ}, '{trace_cfg, tb_zoom_base::turn(0.07)});
    env.stream(0, tb_zoom_base::inputs_for(trace_cfg, 4096 + 8192 + 4096));
    env.dig.wait_quiet(1);
    env.wait_cycles(ZOOM_SETTLE_CYCLES);
    for (int ch = 0; ch < 2; ch++) begin
      tb_track k = env.sb.track[ch];
      wait_zoom_records(env, ch);
      tb_log::check(env.sb.matched[ch] == k.records_expected && env.sb.missing[ch] == 0 &&
                    env.sb.mismatched[ch] == 0 && k.records_expected >= 2, $sformatf(
                    "zoom_8192: ch%0d %0d of %0d records matched, %0d missing, %0d differ", ch,
                    env.sb.matched[ch], k.records_expected, env.sb.missing[ch],
                    env.sb.mismatched[ch]));
      expect_counter(ch, C_FRAME_DROPS, 0, "FRAME_DROPS");
      expect_counter(ch, C_SAMPLE_DROPS, 0, "SAMPLE_DROPS");
    end
    tb_log::check_eq(env.sb.track[0].restarts.size(), 1, "zoom_8192: ch0 restarts placed");
    tb_log::result("zoom_8192_records", $sformatf("%0d", env.sb.matched[0] + env.sb.matched[1]),
                   "records", "all match");
    env.disable_channel(0);
    env.disable_channel(1);
  endtask
endclass

// A zoom commit on a raw 8192-point channel at the smallest PERIOD that admission gives it with
// zoom off: ZOOM_EN 1 with LOG2D 8 must be decided as the latency rule gives it, and a commit of
// GAIN and FREQ alone is not checked
class test_zoom_adm_limit extends tb_resv_base;
  function new(tb_env env);
    super.new(env, "zoom_adm_limit");
    tb_log::watchdog = 64'd2_000_000;
  endfunction

  task automatic body();
    tb_setup s = make_setup(0, 13, 1, 10, 4096, 64, 0);
    int per = -1;
    int per_zoom;
    int missing;
    int want;
    bit ok;
    bit [31:0] value;
    s.slot_log2 = 17;
    s.slot_count = 2;
    s.table_id = 0;
    s.tr_base = 0;

    // The smallest PERIOD with zoom off, RESERVE 5
    for (int p = 26000; p <= 27000 && per < 0; p++) begin
      trial_on = '{default: 0};
      trial_set(0, 13, 1, 10, 4096, 64, p);
      trial_reserve[0] = 5;
      if (trial_eval()) per = p;
    end
    tb_log::check_eq(per, 26433, "zoom_adm_limit: smallest PERIOD of a raw 8192-point channel");
    tb_log::result("zoom_adm_limit_period_zoom_off", $sformatf("%0d", per), "cycles", "26433");
    if (per < 0) return;
    prepare(0, s, 5, per);
    enable(0, 1, ok);
    if (!ok) return;
    resv_write(0, C_PERIOD, per - 1, want);
    tb_log::check(want == 2, "zoom_adm_limit: the model admits one cycle less");
    resv_write(0, C_PERIOD, per, want);

    // GAIN and FREQ alone, which admission does not check, taken at the first frame start
    env.ch_write(0, C_ZOOM_CFG, zoom_cfg_word(0, 0, 3));
    env.ch_write(0, C_ZOOM_FREQ, 32'h2000_0000);
    commit_checked(0, no_offsets, no_values, "GAIN and FREQ", want);
    tb_log::check_eq(want, 0, "zoom_adm_limit: GAIN and FREQ commit refused by the model");
    env.stream(0, 64);
    env.wait_cycles(ZOOM_SETTLE_CYCLES);
    env.ch_status(0, value);
    tb_log::check(!value[ST_COMMIT_PENDING], $sformatf(
                  "zoom_adm_limit: STATUS 0x%02h, commit still pending after a frame start", value));

    // ZOOM_EN 1 with LOG2D 8 at that PERIOD
    missing = hth_m_zoom_lat_missing();
    env.ch_write(0, C_ZOOM_CFG, zoom_cfg_word(1, 8, 0));
    env.ch_write(0, C_ZOOM_FREQ, 32'h1000_0000);
    commit_checked(0, no_offsets, no_values, "ZOOM_EN 1, LOG2D 8", want);
    tb_log::check(hth_m_zoom_lat_missing() == missing, {
                  "zoom_adm_limit: the model holds no ZOOM_CHAIN_LAT[8], so it counts ",
                  "ZOOM_PASS_LAT alone and cannot decide the zoom commit"});
    tb_log::check(want == 2, $sformatf("zoom_adm_limit: the model says %s to LOG2D 8 at PERIOD %0d",
                                       cause_name(want), per));
    env.ch_read(0, C_ZOOM_COMMITTED, value);
    tb_log::check_eq(value, zoom_cfg_word(0, 0, 3), "zoom_adm_limit: committed ZOOM_CFG kept");
    tb_log::result("zoom_adm_limit_k8_commit", cause_name(want), "commit",
                   "refused with ADM_REFUSED");

    // The smallest PERIOD with LOG2D 8: the commit is admitted there, and with it pending one
    // cycle less is refused
    per_zoom = -1;
    for (int p = per; p <= per + 4000 && per_zoom < 0; p++) begin
      hth_m_mix_clear();
      hth_m_mix_set(0, 13, 1, 10, 4096, 0, 0, 64, 5, p);
      hth_m_mix_zoom(0, 1, 8);
      if (hth_m_mix_eval() != 0) per_zoom = p;
    end
    tb_log::check(per_zoom > per, $sformatf(
                  "zoom_adm_limit: smallest PERIOD %0d with LOG2D 8, %0d with zoom off", per_zoom,
                  per));
    tb_log::result("zoom_adm_limit_period_k8", $sformatf("%0d", per_zoom), "cycles",
                   "the latency rule with ZOOM_CHAIN_LAT[8]");
    if (per_zoom < 0) return;
    resv_write(0, C_PERIOD, per_zoom, want);
    commit_checked(0, no_offsets, no_values, "ZOOM_EN 1, LOG2D 8 at its PERIOD", want);
    tb_log::check_eq(want, 0, "zoom_adm_limit: LOG2D 8 commit at its own smallest PERIOD refused");
    resv_write(0, C_PERIOD, per_zoom - 1, want);
    tb_log::check(want == 2, "zoom_adm_limit: one cycle less admitted with the LOG2D 8 set pending");

    // The commit is taken at the next grid point
    env.stream(0, 4096 + 64);
    env.wait_cycles(ZOOM_SETTLE_CYCLES);
    env.ch_status(0, value);
    tb_log::check(!value[ST_COMMIT_PENDING], $sformatf(
                  "zoom_adm_limit: STATUS 0x%02h, LOG2D 8 commit still pending after a frame start",
                  value));
    env.ch_read(0, C_ZOOM_COMMITTED, value);
    tb_log::check_eq(value, zoom_cfg_word(1, 8, 0), "zoom_adm_limit: committed ZOOM_CFG");
    retire(0);
  endtask

  bit [7:0] no_offsets[$];
  bit [31:0] no_values[$];
endclass
