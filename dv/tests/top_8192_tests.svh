// 8192-point frame tests

import "DPI-C" function void hth_m_adm_dispatched(int ch);
import "DPI-C" function int hth_m_adm_old_sets(int ch);
import "DPI-C" function int hth_m_adm_used_settled();
import "DPI-C" function int hth_m_adm_beats_settled();
import "DPI-C" function int hth_m_unload(
  int log2n,
  int raw
);
import "DPI-C" function int hth_m_cost(
  int log2n,
  int raw,
  int log2n_min
);
import "DPI-C" function void hth_m_mix_old(
  int ch,
  int log2n,
  int raw,
  int log2p
);

// Helpers of the 8192-point tests
class tb_8192_base extends tb_resv_base;
  // Stream pacing: a channel offers sample n no earlier than pace_start + n * pace_period / pace_hop
  bit pacing[8];
  longint unsigned pace_start[8];
  longint unsigned pace_first[8];
  int unsigned pace_hop[8];
  int unsigned pace_period[8];

  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  // Load a 4096-entry half-window into an even table and the next one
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

  // Hold a channel's stream to HOP samples in every PERIOD cycles, so that its frames complete
  // exactly PERIOD cycles apart. The limit is applied between clock edges, after the digitizer
  // has offered its beat, so no sample goes early.
  task automatic pace(int ch);
    while (pacing[ch]) begin
      longint unsigned n;
      longint unsigned earliest;
      @(negedge env.ctl.clk);
      n = env.dig.offered[ch] - pace_first[ch];
      earliest = pace_start[ch] + (n * pace_period[ch] + pace_hop[ch] - 1) / pace_hop[ch];
      if (env.dig.due[ch] < earliest) env.dig.due[ch] = earliest;
    end
  endtask

  // Start a paced stream of count samples (0 for no end)
  function void start_paced(int ch, int unsigned hop, int unsigned period_cycles,
                            int unsigned count = 0);
    pace_hop[ch] = hop;
    pace_period[ch] = period_cycles;
    pace_first[ch] = env.dig.offered[ch];
    pace_start[ch] = env.dig.cycle + 1;
    env.dig.cfg[ch].period = 1;
    env.dig.cfg[ch].gap_pct = 0;
    if (!pacing[ch]) begin
      pacing[ch] = 1;
      fork
        pace(ch);
      join_none
    end
    env.dig.start(ch, count);
  endfunction

  // Change the pace of a running stream from its next sample on
  function void repace(int ch, int unsigned hop, int unsigned period_cycles);
    pace_hop[ch] = hop;
    pace_period[ch] = period_cycles;
    pace_first[ch] = env.dig.offered[ch];
    pace_start[ch] = env.dig.cycle + 1;
  endfunction

  function void stop_pacing(int ch);
    pacing[ch] = 0;
  endfunction

  // Frame rate in MS/s of HOP samples every PERIOD cycles at 80 MHz
  static function real msps(int hop, int period_cycles);
    return 80.0 * real'(hop) / real'(period_cycles);
  endfunction

  // An 8192-point setup on tables 0 and 1 with a slot for its record
  function tb_setup setup_8192(int ch, bit raw, int log2p, int hop, int granules, int fs_base);
    tb_setup s = make_setup(ch, 13, raw, log2p, hop, granules, fs_base);
    s.table_id = 0;
    s.win_base = 0;
    s.tr_base = 0;
    s.tr_size = 1 << log2p;
    s.slot_count = 32;
    return s;
  endfunction

  // Check ADM_USED and ADM_BEATS against the model while old sets may or may not be dispatched
  task automatic check_adm_either(string what);
    bit [31:0] used;
    bit [31:0] beats;
    int unsigned used_now = hth_m_adm_used();
    int unsigned beats_now = hth_m_adm_beats();
    int unsigned used_done = hth_m_adm_used_settled();
    int unsigned beats_done = hth_m_adm_beats_settled();
    env.apb.rd(R_ADM_USED, used);
    env.apb.rd(R_ADM_BEATS, beats);
    tb_log::check(
        (used == used_now && beats == beats_now) || (used == used_done && beats == beats_done),
        $sformatf(
        "%s: ADM_USED %0d ADM_BEATS %0d, the model gives %0d and %0d with the old sets, %0d and %0d without",
        what,
        used,
        beats,
        used_now,
        beats_now,
        used_done,
        beats_done
        ));
  endtask

  // The bursts of a ring slot issued from a burst index on, with their first and last cycles
  function void slot_bursts(int ch, int unsigned slot, int unsigned first_burst,
                            output int unsigned count, output longint unsigned first_cycle,
                            output longint unsigned last_cycle, output int unsigned beats);
    int unsigned found[$];
    bit [31:0] base = cfg[ch].ring_base + (slot << cfg[ch].slot_log2);
    env.mem.bursts_in(base, longint'(1) << cfg[ch].slot_log2, first_burst, found);
    count = found.size();
    first_cycle = '1;
    last_cycle = 0;
    beats = 0;
    foreach (found[i]) begin
      tb_burst_t b = env.mem.log[found[i]];
      if (b.aw_cycle < first_cycle) first_cycle = b.aw_cycle;
      if (b.data_cycle > last_cycle) last_cycle = b.data_cycle;
      beats += b.beats;
    end
  endfunction
endclass

// One 8192-point channel at the highest frame rate that admission takes
class test_rate_8192 extends tb_8192_base;
  int hop;

  function new(tb_env env, int hop);
    super.new(env, hop == 4096 ? "rate_8192_50" : "rate_8192_75");
    this.hop = hop;
    tb_log::watchdog = 64'd1_400_000;
  endfunction

  // Smallest PERIOD that the model admits with its smallest RESERVE and partition
  function int fastest();
    for (int per = 4096; per <= 16384; per++) begin
      trial_on = '{default: 0};
      trial_set(0, 13, 0, 12, hop, 64, per);
      if (trial_fit()) return per;
    end
    return 0;
  endfunction

  // Enable refused by admission, with the model's reason
  task automatic refuse(int ch, tb_setup s, int res, int per, string what);
    bit ok;
    prepare(ch, s, res, per);
    enable(ch, 0, ok);
    tb_log::info($sformatf("%s: RESERVE %0d PERIOD %0d (%.2f MS/s) refused, rules 0x%0h", name, res,
                           per, msps(hop, per), hth_m_request_rules()));
    if (ok) retire(ch);
  endtask

  task automatic body();
    localparam int FRAMES = 200;
    int ch = 2;
    int per;
    int res;
    int granules;
    int unsigned samples = 8192 + (FRAMES - 1) * hop;
    int unsigned none[8] = '{default: 0};
    int chans[$] = '{ch};
    tb_setup s;
    bit ok;
    int unsigned lost;
    longint unsigned bound;

    // Find the fastest admitted rate from the model's rules
    per = fastest();
    if (per == 0) begin
      tb_log::error($sformatf("%s: the model admits no PERIOD up to 16384", name));
      return;
    end
    res = trial_reserve[0];
    granules = trial_granules[0];
    tb_log::info($sformatf(
                 "%s: fastest admitted frame period %0d cycles (%.3f MS/s), RESERVE %0d, %0d granules, B %0d, L %0d",
                 name,
                 per,
                 msps(hop, per),
                 res,
                 granules,
                 hth_m_mix_bound(0),
                 hth_m_mix_latency(0)
                 ));
    tb_log::result($sformatf("%s_admitted_msps", name), $sformatf("%.3f", msps(hop, per)), "MS/s",
                   "highest rate admission takes");
    load_window_8192(0, 1);
    s = setup_8192(ch, 0, 12, hop, granules, 0);
    s.slot_count = 64;

    // Refuse one cycle less of frame period, and 80 MS/s at 50% overlap
    refuse(ch, s, res, per - 1, "one cycle faster");
    refuse(ch, s, res + 1, per - 1, "one cycle faster with one more frame");
    if (hop == 4096) begin
      refuse(ch, s, 17, 4096, "80 MS/s");
      refuse(ch, s, 18, 4096, "80 MS/s");
      refuse(ch, s, 30, 4096, "80 MS/s");
      tb_log::result("rate_8192_80msps_refused", "1", "", "1, admission refuses it");
    end

    // Enable at the fastest rate and stream the frames paced to PERIOD
    prepare(ch, s, res, per);
    enable(ch, 1, ok);
    if (!ok) return;
    env.dig.cfg[ch].pattern = PAT_TONE;
    env.dig.cfg[ch].tone_milli = 123;
    env.dig.cfg[ch].amplitude = 24000;
    env.dig.cfg[ch].noise = 20;
    tb_log::info($sformatf("%s: streaming %0d samples, %0d every %0d cycles", name, samples, hop,
                           per));
    start_paced(ch, hop, per, samples);
    run_streams(chans, none, 200000, name);
    stop_pacing(ch);

    // Check every frame and the latency against L
    expect_lossless(ch, name);
    lost = FRAMES - env.sb.matched[ch];
    measure_latency(ch, 8192);
    check_latency_bound(ch, name);
    bound = 2 * per + 4000;
    tb_log::check(latency_max[ch] <= bound, $sformatf(
                  "%s: latency %0d cycles over 2 PERIOD + 4000 = %0d", name, latency_max[ch], bound));
    tb_log::check_eq(latency_count[ch], FRAMES, $sformatf("%s: records timed", name));
    tb_log::info($sformatf("%s: measured %.3f MS/s", name, measured_rate(ch)));
    tb_log::result($sformatf("%s_dropped_frames", name), $sformatf("%0d", lost), "frames", "0");
    tb_log::result($sformatf("%s_latency_max", name), $sformatf("%0d", latency_max[ch]), "cycles",
                   $sformatf("<= L %0d + %0d polling", hth_m_adm_latency(ch), sweep_max));
    retire(ch);
  endtask
endclass

// Multitone SQNR of the raw bins at 8192 points, and the records bit-exact
class test_sqnr_8192 extends tb_8192_base;
  function new(tb_env env);
    super.new(env, "sqnr_8192");
    tb_log::watchdog = 200_000;
  endfunction

  task automatic body();
    bit [31:0] samples[8192];
    bit [15:0] half[4096];
    string bins_path = "sqnr_8192_bins.txt";
    string command;
    tb_setup s = new(0);
    int fd;
    int rc;
    bit [7:0] rec[];

    void'($value$plusargs("bins=%s", bins_path));
    foreach (samples[i]) samples[i] = 'x;
    foreach (half[i]) half[i] = 'x;
    $readmemh("dv/tests/cases/multitone_8192_iq.hex", samples);
    $readmemh("dv/tests/cases/multitone_8192_win.hex", half);
    foreach (samples[i])
      if ($isunknown(samples[i])) begin
        tb_log::error($sformatf("sqnr_8192: multitone sample %0d missing from the stimulus file", i));
        return;
      end
    foreach (half[i])
      if ($isunknown(half[i])) begin
        tb_log::error($sformatf("sqnr_8192: window entry %0d missing from the stimulus file", i));
        return;
      end

    // Load the half-window into tables 0 and 1
    tb_log::info("sqnr_8192: loading the window into tables 0 and 1");
    for (int i = 0; i < 4096; i += 2) begin
      int t = i / 2048;
      int entry = i % 2048;
      env.apb.wr(TABLE_BASE + 16'(t) * 16'h1000 + 16'(2 * entry), {half[i+1], half[i]});
      hth_m_table_write(t, entry, int'(half[i]));
      hth_m_table_write(t, entry + 1, int'(half[i+1]));
    end
    env.dig.cfg[0].pattern = PAT_VECTOR;
    foreach (samples[i]) env.dig.cfg[0].vector.push_back(samples[i]);

    // Run one raw frame
    s.log2n = 13;
    s.raw = 1;
    s.hop = 8192;
    s.log2p = 12;
    s.fs_count = 16;
    s.tr_size = 4096;
    s.slot_log2 = 17;
    s.slot_count = 2;
    env.sb.keep_last = 1;
    env.configure(0, s);
    env.stream(0, 8192);
    env.wait_records(0, 1);
    rec = env.sb.last_record[0];
    tb_log::check(env.sb.matched[0] == 1, "sqnr_8192: raw record differs from the model");
    if (rec.size() != 64 + 8 * 8192) begin
      tb_log::error($sformatf("sqnr_8192: raw record of %0d bytes", rec.size()));
      return;
    end

    // Write the bins of the block and score them
    fd = $fopen(bins_path, "w");
    if (fd == 0) begin
      tb_log::error($sformatf("sqnr_8192: cannot write %s", bins_path));
      return;
    end
    $fdisplay(fd, "# raw bins of the block, 8192-point multitone stimulus");
    $fdisplay(fd, "bexp %0d", $signed({rec[17], rec[16]}));
    for (int k = 0; k < 8192; k++) begin
      int re = {rec[64+8*k+3], rec[64+8*k+2], rec[64+8*k+1], rec[64+8*k]};
      int im = {rec[68+8*k+3], rec[68+8*k+2], rec[68+8*k+1], rec[68+8*k]};
      $fdisplay(fd, "%0d %0d", re, im);
    end
    $fclose(fd);
    tb_log::info($sformatf("sqnr_8192: bins written to %s, scoring them", bins_path));
    command = $sformatf("python3 dv/scripts/sqnr.py --points 8192 %s", bins_path);
    $fflush();
    rc = $system(command);
    tb_log::check(rc == 0, $sformatf("sqnr_8192: '%s' exited with %0d", command, rc));
    env.disable_channel(0);
  endtask
endclass
