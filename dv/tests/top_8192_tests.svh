// 8192-point frame tests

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
  int log2p,
  int hop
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

  // Check ADM_USED and ADM_BEATS with the old sets still counted
  task automatic check_adm_now(string what);
    bit [31:0] used;
    bit [31:0] beats;
    env.apb.rd(R_ADM_USED, used);
    env.apb.rd(R_ADM_BEATS, beats);
    tb_log::check_eq(used, hth_m_adm_used(), $sformatf("%s: ADM_USED", what));
    tb_log::check_eq(beats, hth_m_adm_beats(), $sformatf("%s: ADM_BEATS", what));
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
    super.new(env, "rate_8192_50");
    if (hop != 4096) name = "rate_8192_75";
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

// Coefficient writes refused into both tables of an 8192-point set, and the commit checks of the
// table and base at 8192 points
class test_tables_8192 extends tb_8192_base;
  function new(tb_env env);
    super.new(env, "tables_8192");
    tb_log::watchdog = 400_000;
  endfunction

  // Commit shadow fields on a disabled channel and check the outcome against the model
  task automatic commit_disabled(int ch, bit [31:0] fft_cfg, bit [31:0] det_cfg, string what);
    bit err;
    int ok;
    env.ch_write(ch, C_FFT_CFG, fft_cfg);
    env.ch_write(ch, C_HOP, 4096);
    env.ch_write(ch, C_DET_CFG, det_cfg);
    ok = hth_m_commit(ch);
    env.apb.write(ch_addr(ch, C_CTRL), 32'h2, err);
    expect_outcome(ch, err, ok != 0 ? 0 : 1, what);
    tb_log::info($sformatf("tables_8192: %s %s", what, ok != 0 ? "accepted" : "refused"));
  endtask

  // Write two coefficients and check that the write is taken or refused on the owning channel
  task automatic table_write(int table_id, int entry, bit refused, int owner, string what);
    bit err;
    bit [15:0] c0 = tb_env::window_coef(table_id < 2 ? 1 : 2, 13, 2048 * (table_id % 2) + entry);
    bit [15:0] c1 = tb_env::window_coef(table_id < 2 ? 1 : 2, 13, 2048 * (table_id % 2) + entry + 1
                                        );
    env.apb.write(TABLE_BASE + 16'(table_id) * 16'h1000 + 16'(2 * entry), {~c1, ~c0}, err);
    tb_log::check(err == refused, $sformatf(
                  "tables_8192: %s, table %0d entry %0d: PSLVERR %0d, expected %0d",
                  what,
                  table_id,
                  entry,
                  err,
                  refused
                  ));
    expect_event(owner, EV_CFG_ERR, refused, $sformatf("%s, CFG_ERR", what));
    env.apb.wr(ch_addr(owner, C_EVENTS), 32'h1 << EV_CFG_ERR);

    // Put the loaded values back after a write that was taken
    if (!err) env.apb.wr(TABLE_BASE + 16'(table_id) * 16'h1000 + 16'(2 * entry), {c1, c0});
  endtask

  task automatic body();
    int ch = 5;
    tb_setup s;
    bit [31:0] value;

    load_window_8192(0, 1);
    load_window_8192(2, 2);
    s = setup_8192(ch, 0, 10, 8192, 32, 8);
    s.slot_log2 = 12;
    s.slot_count = 8;
    cfg[ch] = s;
    env.ch_write(ch, C_FS_PART, fs_part_word(s.fs_base, s.fs_count));
    env.ch_write(ch, C_TR_PART, tr_part_word(s.tr_base, s.tr_size));
    env.ch_write(ch, C_RING_CFG, ring_cfg_word(s.slot_log2, s.slot_count));
    env.ch_write(ch, C_RING_BASE, s.ring_base);

    // Check the commit of the table and base at 8192 points
    commit_disabled(ch, fft_cfg_word(13, 0, 1, 0), det_cfg_word(10, 0, 0, 0), "odd table 1");
    commit_disabled(ch, fft_cfg_word(13, 0, 3, 0), det_cfg_word(10, 0, 0, 0), "odd table 3");
    commit_disabled(ch, fft_cfg_word(13, 0, 2, 1), det_cfg_word(10, 0, 0, 0), "table 2 at base 1");
    commit_disabled(ch, fft_cfg_word(13, 0, 0, 63), det_cfg_word(10, 0, 0, 0), "table 0 at base 63");
    commit_disabled(ch, fft_cfg_word(13, 0, 0, 0), det_cfg_word(13, 0, 0, 0), "P 8192");
    commit_disabled(ch, fft_cfg_word(12, 0, 1, 0), det_cfg_word(12, 0, 0, 0),
                    "4096 points on table 1");
    commit_disabled(ch, fft_cfg_word(13, 0, 2, 0), det_cfg_word(12, 0, 0, 0), "table 2 at base 0");
    env.ch_read(ch, C_COMMITTED, value);
    tb_log::check_eq(value, fft_cfg_word(13, 0, 2, 0), "tables_8192: committed FFT_CFG");

    // A raw 8192-point record of 65,600 bytes needs a slot of 2^17 bytes
    begin
      tb_setup r = setup_8192(ch, 1, 10, 8192, 32, 8);
      r.slot_log2 = 16;
      env.configure(ch, r, 0, 0);
      expect_event(ch, EV_CFG_ERR, 1, "CFG_ERR for a raw 8192-point record in a 64 KB slot");
      env.apb.wr(ch_addr(ch, C_EVENTS), 32'h7FF);
      env.ch_write(ch, C_RING_CFG, ring_cfg_word(s.slot_log2, s.slot_count));
      env.ch_write(ch, C_FFT_CFG, s.fft_cfg());
      env.ch_write(ch, C_DET_CFG, s.det_cfg());
      env.apb.write_check(ch_addr(ch, C_CTRL), 32'h2, 0, "commit of the trace set");
      void'(hth_m_commit(ch));
    end

    // Enable on tables 0 and 1, with room for two frames at 40 MS/s
    env.dig.cfg[ch].period = 2;
    env.configure(ch, s);
    tb_log::info("tables_8192: ch5 enabled at 8192 points on tables 0 and 1");
    table_write(1, 0, 1, ch, "enabled on tables 0 and 1");
    table_write(1, 2046, 1, ch, "enabled on tables 0 and 1");
    table_write(0, 1000, 1, ch, "enabled on tables 0 and 1");
    table_write(2, 0, 0, ch, "enabled on tables 0 and 1");
    table_write(3, 2046, 0, ch, "enabled on tables 0 and 1");
    env.stream(ch, 2 * 8192);
    env.wait_records(ch, 2, 100000);

    // Refuse running commits to an odd table and a base, then take one to tables 2 and 3
    env.commit_running(ch, '{C_FFT_CFG}, '{fft_cfg_word(13, 0, 1, 0)}, 1);
    expect_event(ch, EV_CFG_ERR, 1, "running commit to table 1, CFG_ERR");
    env.apb.wr(ch_addr(ch, C_EVENTS), 32'h1 << EV_CFG_ERR);
    env.commit_running(ch, '{C_FFT_CFG}, '{fft_cfg_word(13, 0, 2, 2)}, 1);
    expect_event(ch, EV_CFG_ERR, 1, "running commit to table 2 at base 2, CFG_ERR");
    env.apb.wr(ch_addr(ch, C_EVENTS), 32'h1 << EV_CFG_ERR);
    env.commit_running(ch, '{C_FFT_CFG}, '{fft_cfg_word(13, 0, 2, 0)}, 0);
    expect_status(ch, ST_COMMIT_PENDING, 1, "pending commit to tables 2 and 3");

    // The pending set holds tables 2 and 3, the committed set tables 0 and 1
    table_write(3, 0, 1, ch, "pending on tables 2 and 3");
    table_write(2, 2046, 1, ch, "pending on tables 2 and 3");
    table_write(1, 10, 1, ch, "pending on tables 2 and 3");
    env.stream(ch, 2 * 8192);
    env.wait_records(ch, 4, 100000);
    env.sb.track[ch].advance();
    tb_log::check_eq(env.sb.track[ch].commits_applied, 1, "tables_8192: commits taken");

    // Tables 0 and 1 are free once the last frame on them is published
    table_write(0, 0, 0, ch, "enabled on tables 2 and 3");
    table_write(1, 2046, 0, ch, "enabled on tables 2 and 3");
    table_write(3, 1024, 1, ch, "enabled on tables 2 and 3");

    // A draining 8192-point channel still holds both of its tables
    env.stream(ch, 8192);
    env.wait_cycles(200);
    env.apb.wr(ch_addr(ch, C_CTRL), 32'h0);
    hth_m_disable(ch);
    expect_status(ch, ST_DRAINING, 1, "DRAINING with a frame on an engine");
    table_write(3, 1024, 1, ch, "draining on tables 2 and 3");
    table_write(2, 100, 1, ch, "draining on tables 2 and 3");
    begin
      int unsigned waited = 0;
      do begin
        env.sb.check_ring(ch);
        env.ch_status(ch, value);
        env.wait_cycles(50);
        waited += 50;
      end while (value[ST_DRAINING] && waited < 40000);
      tb_log::check(!value[ST_DRAINING], $sformatf(
                    "tables_8192: still draining %0d cycles after the enable fell", waited));
    end
    hth_m_drained(ch);
    env.sb.check_ring(ch);
    env.sb.active[ch] = 0;
    table_write(3, 1024, 0, ch, "drained");
    table_write(2, 100, 0, ch, "drained");
    tb_log::check(env.sb.matched[ch] == 5 && env.sb.mismatched[ch] == 0, $sformatf(
                  "tables_8192: %0d of 5 records matched, %0d differ",
                  env.sb.matched[ch],
                  env.sb.mismatched[ch]
                  ));
  endtask

  task automatic expect_status(int ch, int bit_index, bit expected, string what);
    bit [31:0] status;
    env.ch_status(ch, status);
    tb_log::check(
        status[bit_index] == expected, $sformatf(
        "ch%0d STATUS 0x%02h: %s bit %0d should be %0d", ch, status, what, bit_index, expected));
  endtask
endclass

// 8192-point and small raw frames back to back on one channel, timed at the AXI port
class test_b2b_8192 extends tb_8192_base;
  int ch = 1;
  int unsigned slot = 0;
  int pair_index = 0;

  function new(tb_env env);
    super.new(env, "b2b_8192");
    tb_log::watchdog = 600_000;
  endfunction

  function int table_of(int log2n);
    return log2n == 13 ? 0 : 2;
  endfunction

  // Commit a raw size with HOP = N at the current stream position
  task automatic commit_size(int log2n);
    env.commit_running(ch, '{C_FFT_CFG, C_HOP, C_DET_CFG}, '{
                       fft_cfg_word(log2n, 1, table_of(log2n), 0),
                       32'(1 << log2n),
                       det_cfg_word(log2n > 12 ? 12 : log2n, 0, 0, 0)
                       }, 0);
  endtask

  // Time the record of the next slot against the later of the frame's last sample and the end of
  // the channel's previous record, and return the cycle of its last beat
  function longint unsigned time_record(int log2n, int unsigned last_sample,
                                        int unsigned first_burst, int log2n_prev,
                                        longint unsigned prev_done, string what);
    int unsigned bursts;
    int unsigned beats;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    longint unsigned taken = env.dig.taken_at[ch][last_sample];
    longint unsigned ready = prev_done > taken ? prev_done : taken;
    int n_points = 1 << log2n;
    int b = 4 + n_points / 2;
    int log2n_min = log2n_prev >= 0 && log2n_prev < log2n ? log2n_prev : log2n;
    int c = hth_m_cost(log2n, 1, log2n_min);
    int u = hth_m_unload(log2n, 1);
    int transform = stages(log2n) * (n_points / 8 + 16) + 32;
    longint unsigned first_bound;
    longint unsigned last_bound;
    slot_bursts(ch, slot, first_burst, bursts, first_cycle, last_cycle, beats);
    slot = (slot + 1) % cfg[ch].slot_count;
    tb_log::check_eq(beats, b, $sformatf("%s: beats of the %0d-point record", what, n_points));
    if (bursts == 0) return 0;

    // Once the previous record is out, the charged transform and the 64 cycles of L reach the
    // first beat, and the cost, unload and record terms of L the last
    begin
      int b_prev = log2n_prev < 0 ? b : 4 + (1 << log2n_prev) / 2;
      int b_max = b_prev > b ? b_prev : b;
      first_bound = ready - taken + transform + 64;
      last_bound  = ready - taken + c + u + 64 + 3 * (b_max + b);
    end
    tb_log::info($sformatf(
                 "%s: %0d-point record, first address %0d and last beat %0d cycles after the last sample, %0d after the previous record, %0d bursts",
                 what,
                 n_points,
                 first_cycle - taken,
                 last_cycle - taken,
                 ready - taken,
                 bursts
                 ));
    tb_log::check(first_cycle >= taken && first_cycle - taken <= first_bound, $sformatf(
                  "%s: %0d-point record starts %0d cycles after the last sample, over %0d",
                  what,
                  n_points,
                  first_cycle - taken,
                  first_bound
                  ));
    tb_log::check(last_cycle - taken <= last_bound, $sformatf(
                  "%s: %0d-point record ends %0d cycles after the last sample, over %0d",
                  what,
                  n_points,
                  last_cycle - taken,
                  last_bound
                  ));
    if (log2n_prev < 0) begin
      tb_log::result($sformatf("b2b_8192_first_beat_%0d", n_points), $sformatf(
                     "%0d", first_cycle - taken), "cycles", $sformatf(
                     "<= %0d, charged transform %0d plus 64", first_bound, transform));
      tb_log::result($sformatf("b2b_8192_unload_%0d", n_points), $sformatf(
                     "%0d", last_cycle - first_cycle), "cycles", $sformatf(
                     "U %0d, %0d beats", u, b));
    end else begin
      pair_index++;
      tb_log::result($sformatf("b2b_8192_pair%0d_%0d_after_%0d", pair_index, n_points, 1 << log2n_prev),
                     $sformatf("%0d", last_cycle - ready), "cycles", $sformatf(
                     "<= %0d after the previous record", last_bound - (ready - taken)));
    end
    return last_cycle;
  endfunction

  task automatic body();
    int isolated[5] = '{13, 6, 7, 12, 8};
    int paired[9] = '{6, 13, 6, 13, 7, 12, 8, 13, 6};
    int log2n_prev = -1;
    longint unsigned prev_done = 0;
    int unsigned stream_at = 0;
    int unsigned first_burst[$];
    int unsigned last_sample[$];
    tb_setup s;

    load_window_8192(0, 1);
    env.load_window(2, 0, 12, 2);
    s = setup_8192(ch, 1, 12, 8192, 32, 0);
    s.slot_log2 = 17;
    s.slot_count = 32;
    cfg[ch] = s;
    env.configure(ch, s);
    env.sb.auto_poll = 0;

    // Frames alone on idle engines
    foreach (isolated[i]) begin
      int log2n = isolated[i];
      int unsigned mark = env.mem.bursts;
      if (i != 0) commit_size(log2n);
      env.stream(ch, 1 << log2n);
      stream_at += 1 << log2n;
      env.wait_records(ch, i + 1, 100000);
      env.sb.check_ring(ch);
      void'(time_record(log2n, env.sb.track[ch].base + stream_at - 1, mark, -1, 0, "alone"));
    end

    // Frames back to back, each size committed as the previous frame's last sample is taken
    foreach (paired[i]) begin
      first_burst.push_back(env.mem.bursts);
      commit_size(paired[i]);
      env.stream(ch, 1 << paired[i]);
      stream_at += 1 << paired[i];
      last_sample.push_back(env.sb.track[ch].base + stream_at - 1);
    end
    env.wait_records(ch, $size(isolated) + $size(paired), 200000);
    env.sb.check_ring(ch);
    log2n_prev = isolated[$size(isolated)-1];
    foreach (paired[i]) begin
      prev_done = time_record(paired[i], last_sample[i], first_burst[i], log2n_prev, prev_done,
                              "back to back");
      log2n_prev = paired[i];
    end
    env.sb.track[ch].advance();
    expect_counter(ch, C_FRAME_DROPS, 0, "FRAME_DROPS");
    expect_counter(ch, C_RECORD_DROPS, 0, "RECORD_DROPS");
    tb_log::check(env.sb.matched[ch] == $size(isolated) + $size(paired) &&
                      env.sb.mismatched[ch] == 0 && env.sb.missing[ch] == 0, $sformatf(
                  "b2b_8192: %0d of %0d records matched, %0d differ, %0d missing",
                  env.sb.matched[ch],
                  $size(isolated) + $size(paired),
                  env.sb.mismatched[ch],
                  env.sb.missing[ch]
                  ));
    env.sb.auto_poll = 1;
    env.disable_channel(ch);
  endtask
endclass

// Trigger and capture on an 8192-point channel, then a disable in the middle of a frame
class test_capture_8192 extends tb_capture_test;
  int edge_pre[2] = '{24576, 24577};

  function new(tb_env env);
    super.new(env, "capture_8192");
    tb_log::watchdog = 700_000;
  endfunction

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

  // N + PRE of an armed 8192-point set against the whole frame store: 24576 fits, 24577 does not
  task automatic pre_edge(int ch);
    foreach (edge_pre[i]) begin
      tb_setup e = armed(ch, 13, 4096, 12, edge_pre[i], 16);
      e.fs_base = 0;
      e.fs_count = 64;
      e.table_id = 2;
      env.configure(ch, e, 0, i == 0);
      tb_log::info($sformatf("capture_8192: armed enable with PRE %0d in 64 granules %s", edge_pre[i],
                             i == 0 ? "taken" : "refused"));
      if (i == 0) begin
        expect_status(ch, ST_ARMED, 1, "ARMED with PRE 24576");
        retire(ch);
      end else begin
        expect_event(ch, EV_CFG_ERR, 1, "CFG_ERR for PRE 24577");
        clear_events(ch);
      end
    end
  endtask

  task automatic body();
    int ch = 4;
    int pre = 3000;
    int post = 12000;
    int hop = 4096;
    int frames = 12;
    int unsigned total = 8192 + (frames - 1) * hop;
    tb_setup s = armed(ch, 13, hop, 12, pre, post);
    tb_firing f;
    bit seen;
    longint unsigned fired_at;
    longint unsigned done_at;
    bit [31:0] status;
    int unsigned first_burst;

    s.fs_base = 0;
    s.fs_count = 40;
    s.tr_base = 0;
    s.table_id = 2;
    load_window_8192(2, 1);
    set_mask(s.tr_base, 4096, 6400);
    pre_edge(ch);
    env.configure(ch, s);
    env.mem.poison(s.cap_base, s.cap_size);
    first_burst = env.mem.bursts;
    expect_status(ch, ST_ARMED, 1, "ARMED after the enable");

    // Stream at 40 MS/s with a tone from the middle of frame 3
    tb_log::info($sformatf("capture_8192: %0d samples at 40 MS/s, a tone from sample %0d", total,
                           3 * hop + 700));
    clear_events(ch);
    stream_with_tone(ch, 2, total, 3 * hop + 700, 3000);
    wait_irq(ch, EV_TRIGGER, 200000, seen, fired_at);
    tb_log::check(seen, "capture_8192: the trigger did not fire");
    env.ch_status(ch, status);
    tb_log::check(
        status[ST_FIRED] && status[ST_CAPTURE_ACTIVE] && !status[ST_ARMED], $sformatf(
        "capture_8192: STATUS 0x%02h after the firing, FIRED and CAPTURE_ACTIVE expected", status));
    wait_capture(ch, s.cap_base, s.cap_size, 300000, seen, done_at);
    f = firing(ch, 13, hop, pre, post);
    tb_log::check_eq(env.sb.track[ch].firings, 1, "capture_8192: model firings");
    if (seen) begin
      check_capture(f, s.cap_base, s.cap_size, first_burst, pre + post, 0, "capture_8192");
      compare_model_capture(f, s.cap_base, pre + post, 0, "capture_8192");
    end
    tb_log::info($sformatf("capture_8192: %s, fired at cycle %0d, CAP_DONE at cycle %0d", f.describe
                           (), fired_at, done_at));
    wait_stream(ch);
    expect_lossless(ch, "capture_8192");
    expect_counter(ch, C_TRIGGERS, 1, "TRIGGERS");
    expect_counter(ch, C_CAPTURE_COUNT, 1, "CAPTURES");
    expect_counter(ch, C_CAPTURE_SKIPS, 0, "CAP_SKIPS");
    expect_counter(ch, C_RECORDS, frames, "RECORDS");
    retire(ch);
    s = armed(ch, 13, hop, 12, pre, 30000);
    s.fs_base = 0;
    s.fs_count = 40;
    s.tr_base = 0;
    s.table_id = 2;
    disable_in_frame(ch, s);
  endtask

  // Fire again, then clear ENABLE in the middle of a frame while samples keep arriving
  task automatic disable_in_frame(int ch, tb_setup s);
    int hop = s.hop;
    tb_firing f;
    bit seen;
    longint unsigned at;
    longint unsigned took;
    bit over;
    bit [31:0] value;
    int unsigned first_burst;
    int unsigned low = 0;
    int unsigned high = 0;
    int unsigned count;
    int unsigned base;
    int unsigned started_low;
    int unsigned started_high;
    int unsigned dropped;

    tb_log::info("capture_8192: enabled again with POST 30000, disabled in the middle of a frame");
    env.configure(ch, s);
    env.mem.poison(s.cap_base, s.cap_size);
    first_burst = env.mem.bursts;
    clear_events(ch);
    stream_with_tone(ch, 2, 200000, 8192 + 500, 2000);
    wait_irq(ch, EV_TRIGGER, 200000, seen, at);
    tb_log::check(seen, "capture_8192: no firing before the disable");
    base = env.sb.track[ch].base;

    // Wait for the middle of the next frame, inside the capture's POST
    low = env.dig.accepted(ch) - base;
    low = (low / hop + 1) * hop + hop / 2;
    while (env.dig.accepted(ch) - base < low && env.dig.on[ch]) env.wait_cycles(1);
    low = 0;
    f = firing(ch, 13, hop, s.pre, s.post);
    tb_log::check(f.start + s.post > env.dig.accepted(ch) - base, $sformatf(
                  "capture_8192: sample %0d reached before the disable, past the capture's end",
                  env.dig.accepted(ch) - base));
    disable_timed(ch, took, over);
    env.wait_cycles(200);
    env.dig.stop(ch);
    env.dig.wait_quiet(ch);

    // Bound the stored samples by the cycles of the disabling write, with
    // each sample counted at the edge the intake takes it from the zoom unit
    for (int unsigned i = base; i < env.dig.accepted(ch); i++) begin
      longint unsigned at_intake = env.dig.taken_at[ch][i] + ZOOM_PASS_LAT + 1;
      if (at_intake <= disable_asked) low = i - base + 1;
      if (at_intake <= disable_done + 1) high = i - base + 1;
    end
    tb_log::check(low % hop != 0 && (low + hop - 1) / hop == (high + hop - 1) / hop, $sformatf(
                  "capture_8192: the disable fell between samples %0d and %0d, not inside one frame",
                  low,
                  high
                  ));
    count = {env.mem.read_byte(s.cap_base + 23), env.mem.read_byte(s.cap_base + 22),
             env.mem.read_byte(s.cap_base + 21), env.mem.read_byte(s.cap_base + 20)} / 4;
    tb_log::check(count + f.start - f.pre >= low && count + f.start - f.pre <= high, $sformatf(
                  "capture_8192: capture ends at sample %0d, the enable fell between samples %0d and %0d",
                  count + f.start - f.pre,
                  low,
                  high
                  ));
    expect_event(ch, EV_CAP_DONE, 1, "CAP_DONE of the capture cut by the disable");
    check_capture(f, s.cap_base, s.cap_size, first_burst, count, 1, "capture_8192 disabled");

    // Every frame started is published or counted as dropped, and every record matches
    started_low = (low + hop - 1) / hop;
    started_high = (high + hop - 1) / hop;
    env.read_counter(ch, C_FRAME_DROPS, value);
    dropped = value;
    tb_log::check(dropped + env.sb.published[ch] >= started_low &&
                      dropped + env.sb.published[ch] <= started_high, $sformatf(
                  "capture_8192: FRAME_DROPS %0d and %0d records for %0d to %0d frames started",
                  dropped,
                  env.sb.published[ch],
                  started_low,
                  started_high
                  ));
    tb_log::check_eq(env.sb.mismatched[ch], 0, "capture_8192: records that differ after the disable");
    tb_log::info($sformatf(
                 "capture_8192: %0d samples in the cut capture, %0d records, %0d frames dropped, drain %0d cycles",
                 count,
                 env.sb.published[ch],
                 dropped,
                 took
                 ));
  endtask
endclass

// Eight channels with an 8192-point and a 64-point channel at the largest reserved sum found,
// one ring held full and an unreserved channel committing between 8192 and 64 points every frame
class test_mix_8192 extends tb_8192_base;
  localparam int CHANNELS = 8;
  localparam int MOVER_GRANULES = 20;
  int full = 2;
  int mover = 3;
  int steady[6] = '{0, 1, 4, 5, 6, 7};
  int sizes[CHANNELS] = '{13, 6, 10, 13, 8, 11, 9, 7};
  int points[CHANNELS] = '{10, 3, 8, 10, 6, 8, 7, 5};
  int mover_frames = 0;
  int mover_commits = 0;
  bit mover_running = 0;
  bit mover_done = 0;

  function new(tb_env env);
    super.new(env, "mix_8192");
    tb_log::watchdog = 64'd2_500_000;
  endfunction

  // The trial mix at one frame period, every reserved channel at its smallest RESERVE
  function bit base_fit(int per);
    trial_on = '{default: 0};
    for (int ch = 0; ch < CHANNELS; ch++)
    trial_set(ch, sizes[ch], 0, points[ch], hop_of(ch), ch == mover ? MOVER_GRANULES : 16,
              ch == mover ? 0 : per);
    return trial_fit();
  endfunction

  // The moving channel has HOP = N, so each commit meets the next frame start
  function int hop_of(int ch);
    return ch == mover ? 1 << sizes[ch] : (1 << sizes[ch]) / 4;
  endfunction

  // Smallest partition of a reserved channel by the partition rule, from the last evaluation
  function int granules_for(int ch);
    longint n_points = longint'(1) << trial_log2n[ch];
    longint per = trial_period[ch];
    return int'(ceil_div(
        n_points * per + longint'(trial_hop[ch]) * (hth_m_mix_bound(ch) + n_points / 8 + 32),
        512 * per
    ));
  endfunction

  // Raise the reservations, largest cost first, while the model admits the mix and it fits the store
  function void raise_all();
    int order[6] = '{0, 5, 6, 4, 7, 1};
    foreach (order[i]) begin
      int ch = order[i];
      forever begin
        int total = 0;
        trial_reserve[ch]++;
        if (trial_reserve[ch] > 2047 || !trial_eval()) begin
          trial_reserve[ch]--;
          break;
        end
        for (int j = 0; j < CHANNELS; j++) begin
          if (trial_period[j] != 0) trial_granules[j] = granules_for(j);
          total += trial_granules[j];
        end
        if (total > 64 || !trial_eval()) begin
          trial_reserve[ch]--;
          break;
        end
      end
    end
    for (int j = 0; j < CHANNELS; j++) if (trial_period[j] != 0) trial_granules[j] = granules_for(j);
    void'(trial_eval());
  endfunction

  // Stream one frame of the moving channel, then commit the other size, and end on a frame so
  // that the last commit is taken
  task automatic move_every_frame(int ch, int unsigned sample_period);
    int size = 13;
    int want;
    env.dig.cfg[ch].period = sample_period;
    env.stream(ch, 1 << size);
    mover_frames++;
    while (mover_running) begin
      int next = size == 13 ? 6 : 13;
      commit_checked(ch, '{C_FFT_CFG, C_HOP, C_DET_CFG},
                     '{
                         fft_cfg_word(next, 0, 2, next == 13 ? 0 : 16),
                         32'(1 << next),
                         det_cfg_word(next == 13 ? 10 : 3, 0, 0, 0)
                     },
                     $sformatf("N %0d", 1 << next), want);
      tb_log::check(want == 0, $sformatf("mix_8192: the model refuses the commit to N %0d", 1 << next
                    ));
      if (want == 0) begin
        mover_commits++;
        size = next;
      end
      env.dig.cfg[ch].period = sample_period;
      env.stream(ch, 1 << size);
      mover_frames++;
    end
    mover_done = 1;
  endtask

  task automatic body();
    localparam int PERIODS = 9;
    int per = 0;
    longint best = 0;
    int fs = 0;
    int chans[$];
    longint unsigned t0;
    bit [31:0] value;
    bit ok;
    int unsigned limit;
    int unsigned dropped = 0;
    int unsigned none[8] = '{default: 0};

    // Find the frame period with the largest reserved sum after raising every reservation
    for (int p = 16384; p <= 65536; p += 2048) begin
      if (!base_fit(p)) continue;
      raise_all();
      if (hth_m_mix_used() > best) begin
        best = hth_m_mix_used();
        per = p;
      end
    end
    if (per == 0) begin
      tb_log::error("mix_8192: the model admits the mix at no period");
      return;
    end
    void'(base_fit(per));
    raise_all();
    limit = 2 * per + 4000;
    tb_log::info($sformatf("mix_8192: PERIOD %0d, A %0d of %0d, Q %0d", per, hth_m_mix_used(),
                           ADM_LIMIT_VALUE, hth_m_mix_beats()));
    for (int ch = 0; ch < CHANNELS; ch++)
    tb_log::info($sformatf(
                 "mix_8192: ch%0d N %0d RESERVE %0d, %0d granules, c %0d, B %0d, L %0d",
                 ch,
                 1 << sizes[ch],
                 trial_reserve[ch],
                 trial_granules[ch],
                 hth_m_mix_cost(ch),
                 hth_m_mix_bound(ch),
                 hth_m_mix_latency(ch)
                 ));
    tb_log::result("mix_8192_used", $sformatf("%0d", hth_m_mix_used()), "cycles", $sformatf(
                   "largest found, <= %0d", ADM_LIMIT_VALUE));

    // Windows: 8192 points on tables 0 and 1 and on tables 2 and 3, the others on table 2
    load_window_8192(0, 1);
    load_window_8192(2, 2);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      tb_setup s = make_setup(ch, sizes[ch], 0, points[ch], hop_of(ch), trial_granules[ch], fs);
      fs += trial_granules[ch];
      s.table_id = ch == 0 ? 0 : 2;
      s.win_base = 0;
      s.slot_count = ch == full ? 2 : 64;
      if (ch == mover) begin
        s.slot_log2 = 12;
        s.detector = 0;
        s.trace_mode = 0;
        s.avg_shift = 0;
      end
      set_stream(ch, 1);
      prepare(ch, s, trial_reserve[ch], trial_period[ch]);
      enable(ch, 1, ok);
    end
    check_adm_regs("mix_8192: all enabled");
    tb_log::info("mix_8192: ch2 ring never consumed, ch3 commits every frame, the others steady");

    // Run for several periods with paced streams
    env.sb.auto_poll = 0;
    env.sb.active[full] = 0;
    start_paced(full, cfg[full].hop, per);
    foreach (steady[i]) start_paced(steady[i], cfg[steady[i]].hop, per);
    mover_running = live[mover];
    mover_done = !live[mover];
    fork
      if (live[mover]) move_every_frame(mover, 4);
    join_none
    t0 = env.dig.cycle;
    foreach (steady[i]) chans.push_back(steady[i]);
    chans.push_back(mover);
    while (env.dig.cycle - t0 < PERIODS * per) begin
      longint unsigned sweep_start = env.dig.cycle;
      poll_rings(chans);
      env.wait_cycles(16);
      if (env.dig.cycle - sweep_start > sweep_max) sweep_max = env.dig.cycle - sweep_start;
    end
    mover_running = 0;
    env.dig.stop(full);
    foreach (steady[i]) env.dig.stop(steady[i]);
    while (!mover_done) env.wait_cycles(1);
    foreach (chans[i]) env.dig.wait_quiet(chans[i]);
    foreach (steady[i]) stop_pacing(steady[i]);
    stop_pacing(full);
    run_streams(chans, none, 200000, "mix_8192");

    // Every record of the moving channel is out, so its last set alone counts
    if (live[mover]) hth_m_adm_dispatched(mover);

    // Every steady reserved channel keeps its frames within L and two periods plus 4000
    foreach (steady[i]) begin
      int ch = steady[i];
      if (!live[ch]) continue;
      expect_lossless(ch, "mix_8192");
      dropped += env.sb.unpublished(ch);
      measure_latency(ch, 1 << sizes[ch]);
      check_latency_bound(ch, "mix_8192");
      tb_log::check(latency_max[ch] <= limit, $sformatf(
                    "mix_8192: ch%0d latency %0d cycles over %0d", ch, latency_max[ch], limit));
      tb_log::result($sformatf("mix_8192_latency_ch%0d", ch), $sformatf("%0d", latency_max[ch]),
                     "cycles", $sformatf("<= %0d", limit));
    end
    tb_log::result("mix_8192_dropped_frames", $sformatf("%0d", dropped), "frames", "0");

    // The moving channel's records match and every commit was taken
    if (live[mover]) begin
      tb_log::check_eq(env.sb.mismatched[mover], 0, "mix_8192: ch3 records that differ");
      tb_log::check_eq(env.sb.track[mover].commits_applied, mover_commits,
                       "mix_8192: ch3 commits taken");
      env.read_counter(mover, C_FRAME_DROPS, value);
      tb_log::info($sformatf(
                   "mix_8192: ch3 unreserved, %0d frames in %0d commits, %0d records matched, FRAME_DROPS %0d",
                   mover_frames,
                   mover_commits,
                   env.sb.matched[mover],
                   value
                   ));
      tb_log::check(mover_commits >= 4, $sformatf(
                    "mix_8192: only %0d commits of ch3 in the run", mover_commits));
    end

    // The full ring
    if (!live[full]) return;
    env.ch_read(full, C_PROD_IDX, value);
    tb_log::check_eq(value, cfg[full].slot_count - 1, "mix_8192: ch2 PROD_IDX of its full ring");
    env.read_counter(full, C_RECORD_DROPS, value);
    tb_log::check(value > 0, "mix_8192: ch2 dropped no record, so its ring was never full");
    env.read_counter(full, C_FRAME_DROPS, value);
    tb_log::check_eq(value, 0, "mix_8192: ch2 FRAME_DROPS");
    for (int ch = 0; ch < CHANNELS; ch++) if (live[ch] && ch != full) retire(ch);
    env.apb.wr(ch_addr(full, C_CTRL), 32'h0);
    hth_m_disable(full);
    env.wait_cycles(40000);
    env.ch_status(full, value);
    tb_log::check(!value[ST_DRAINING], "mix_8192: ch2 still draining");
    hth_m_drained(full);
    check_adm_regs("mix_8192: all drained");
  endtask
endclass

// A commit from 8192 to 64 points near the engine limit, then a RESERVE raise of another channel
class test_adm_commit_8192 extends tb_8192_base;
  localparam int FAST = 0;
  localparam int NEAR = 1;
  localparam int FAST_RESERVE = 12;
  localparam int FAST_PERIOD = 8192;
  localparam int FAST_HOP = 4096;
  localparam int NEAR_HOP = 512;
  int near_period = 0;
  int near_reserve = 0;
  int raised = 0;
  int fast_granules = 0;
  int near_granules = 0;

  function new(tb_env env);
    super.new(env, "adm_commit_8192");
    tb_log::watchdog = 64'd1_500_000;
  endfunction

  // Trial mix before, during and after the commit: 0 the 8192-point set, 1 both sets, 2 the 64-point set
  function bit trial(int phase, int near_res);
    hth_m_mix_clear();
    if (phase == 0) hth_m_mix_set(FAST, 13, 0, 10, FAST_HOP, 0, 0, fast_granules, FAST_RESERVE, FAST_PERIOD);
    else hth_m_mix_set(FAST, 6, 0, 3, 64, 0, 0, fast_granules, FAST_RESERVE, FAST_PERIOD);
    if (phase == 1) hth_m_mix_old(FAST, 13, 0, 10, FAST_HOP);
    hth_m_mix_set(NEAR, 10, 0, 8, NEAR_HOP, 0, 0, near_granules, near_res, near_period);
    return hth_m_mix_eval() != 0;
  endfunction

  // The smallest partitions of both channels with both sets counted, at a RESERVE of the other
  function void size_partitions(int near_res);
    fast_granules = 64;
    near_granules = 64;
    void'(trial(1, near_res));
    fast_granules = int'(ceil_div(8192 * FAST_PERIOD + FAST_HOP * (hth_m_mix_bound(FAST) + 1024 + 32),
                                  512 * FAST_PERIOD));
    near_granules = int'(ceil_div(1024 * longint'(near_period) +
                                  NEAR_HOP * (hth_m_mix_bound(NEAR) + 128 + 32),
                                  512 * longint'(near_period)));
  endfunction

  // A period and RESERVE of the other channel that the commit admits, with a raise that only the
  // sets in flight refuse
  function bit plan();
    for (int per = 16384; per <= 131072; per += 1024) begin
      near_period = per;
      for (int res = 2; res <= 64; res++) begin
        size_partitions(res);
        if (fast_granules + near_granules > 64) continue;
        if (!trial(0, res) || !trial(1, res)) continue;
        near_reserve = res;
        for (raised = res + 1; raised <= 2047; raised++) if (!trial(1, raised)) break;
        if (raised > 2047 || hth_m_mix_reasons() != 1) continue;
        if (trial(2, raised)) return 1;
      end
    end
    return 0;
  endfunction

  // RESERVE write of an enabled channel while another channel's commit is pending, so that
  // ADM_USED still shows that channel's committed set
  task automatic raise_reserve(int ch, int unsigned value, int pending_ch, output int want);
    bit err;
    bit [31:0] back;
    string what = $sformatf("ch%0d RESERVE write of %0d", ch, value);
    want = hth_m_resv_write(ch, int'(C_RESERVE), int'(value)) != 0 ? 0 : hth_m_refusal(ch);
    env.apb.write(ch_addr(ch, C_RESERVE), value, err);
    expect_outcome(ch, err, want, what, pending_ch);
    env.ch_read(ch, C_RESERVE, back);
    tb_log::check_eq(back, 32'(hth_m_reg_read(ch, int'(C_RESERVE))), $sformatf("%s: read back", what));
    if (err != (want != 0)) hth_m_reg_write(ch, int'(C_RESERVE), int'(back));
    reserve[ch] = back;
    tb_log::info($sformatf("%s: %s by the model, PSLVERR %0d", what, cause_name(want), err));
  endtask

  // Latency of every record of the 8192-point channel, whose frames end at different N
  function void fast_latency(int unsigned last_8192, output longint unsigned worst);
    tb_track t = env.sb.track[FAST];
    longint unsigned seen[int unsigned] = env.sb.seen_at[FAST];
    worst = 0;
    foreach (seen[seq]) begin
      int unsigned last;
      if (!t.frame_start.exists(seq)) continue;
      last = t.frame_start[seq] + (seq <= last_8192 ? 8191 : 63);
      if (last < env.dig.taken_at[FAST].size() && seen[seq] > env.dig.taken_at[FAST][last] &&
          seen[seq] - env.dig.taken_at[FAST][last] > worst)
        worst = seen[seq] - env.dig.taken_at[FAST][last];
    end
  endfunction

  task automatic body();
    localparam int FRAMES_BEFORE = 24;
    int chans[$] = '{FAST, NEAR};
    int unsigned none[8] = '{default: 0};
    tb_setup a;
    tb_setup b;
    bit ok;
    int want;
    int first_raise;
    int second_raise;
    int unsigned head_samples = 8192 + (FRAMES_BEFORE - 1) * FAST_HOP;
    longint unsigned worst;
    longint unsigned t0;

    if (!plan()) begin
      tb_log::error("adm_commit_8192: no RESERVE of the other channel gives the case");
      return;
    end
    void'(trial(1, near_reserve));
    tb_log::info($sformatf(
                 "adm_commit_8192: ch0 8192 points RESERVE %0d PERIOD %0d, ch1 1024 points RESERVE %0d PERIOD %0d, raise to %0d",
                 FAST_RESERVE,
                 FAST_PERIOD,
                 near_reserve,
                 near_period,
                 raised
                 ));
    tb_log::info($sformatf("adm_commit_8192: with both sets A %0d, with the raise %0d", hth_m_mix_used(),
                           hth_m_mix_used() + (raised - near_reserve) * hth_m_mix_cost(NEAR)));

    // Enable both channels and run them
    load_window_8192(0, 1);
    env.load_window(2, 0, 10, 2);
    a = setup_8192(FAST, 0, 10, FAST_HOP, fast_granules, 0);
    a.slot_log2 = 12;
    a.slot_count = 64;
    b = make_setup(NEAR, 10, 0, 8, NEAR_HOP, near_granules, fast_granules);
    b.table_id = 2;
    b.slot_count = 64;
    set_stream(FAST, 1);
    set_stream(NEAR, 1);
    prepare(FAST, a, FAST_RESERVE, FAST_PERIOD);
    enable(FAST, 1, ok);
    prepare(NEAR, b, near_reserve, near_period);
    enable(NEAR, 1, ok);
    if (!live[FAST] || !live[NEAR]) return;
    env.sb.auto_poll = 0;
    start_paced(NEAR, NEAR_HOP, near_period);
    start_paced(FAST, FAST_HOP, FAST_PERIOD, head_samples);
    t0 = env.dig.cycle;
    while (env.dig.on[FAST] || env.dig.busy(FAST)) begin
      poll_rings(chans);
      env.wait_cycles(16);
    end
    env.dig.wait_quiet(FAST);

    // Commit to 64 points with the last 8192-point frame open, then raise the other channel at once
    commit_checked(FAST, '{C_FFT_CFG, C_HOP, C_DET_CFG},
                   '{fft_cfg_word(6, 0, 2, 0), 32'd64, det_cfg_word(3, 0, 0, 0)},
                   "8192 to 64 points", want);
    tb_log::check(want == 0, "adm_commit_8192: the model refuses the commit to 64 points");
    raise_reserve(NEAR, raised, FAST, first_raise);
    tb_log::check(first_raise == 2, $sformatf(
                  "adm_commit_8192: the model %s the raise while both sets count",
                  cause_name(first_raise)));
    tb_log::result("adm_commit_8192_raise_in_flight", reserve[NEAR] == raised ? "accepted" : "refused",
                   "", "refused");

    // Finish the open 8192-point frame and go on at 64 points, a frame every PERIOD
    start_paced(FAST, FAST_HOP, FAST_PERIOD, 4096);
    while (env.dig.on[FAST] || env.dig.busy(FAST)) begin
      poll_rings(chans);
      env.wait_cycles(16);
    end
    repace(FAST, 64, FAST_PERIOD);
    env.dig.start(FAST);
    env.wait_cycles(200);
    check_adm_now("adm_commit_8192: first 64-point frame started");

    // Once a 64-point record is out, its frame was dispatched and only the new set counts
    while (env.sb.last_seq[FAST] <= FRAMES_BEFORE) begin
      poll_rings(chans);
      env.wait_cycles(16);
    end
    hth_m_adm_dispatched(FAST);
    check_adm_regs("adm_commit_8192: a 64-point frame dispatched");
    if (reserve[NEAR] != raised) begin
      resv_write(NEAR, C_RESERVE, raised, second_raise);
      tb_log::check(second_raise == 0, $sformatf(
                    "adm_commit_8192: the model %s the raise once the old frames are gone",
                    cause_name(second_raise)));
    end

    // Run on for four periods of the other channel and collect every record
    poll_for(chans, 4 * near_period);
    env.dig.stop(FAST);
    env.dig.stop(NEAR);
    env.dig.wait_quiet(FAST);
    env.dig.wait_quiet(NEAR);
    stop_pacing(FAST);
    stop_pacing(NEAR);
    run_streams(chans, none, 300000, "adm_commit_8192");

    // No reserved frame lost, and both latencies within two periods plus 4000
    expect_lossless(FAST, "adm_commit_8192");
    expect_lossless(NEAR, "adm_commit_8192");
    measure_latency(NEAR, 1024);
    fast_latency(FRAMES_BEFORE, worst);
    tb_log::check(latency_max[NEAR] <= 2 * near_period + 4000, $sformatf(
                  "adm_commit_8192: ch1 latency %0d over %0d", latency_max[NEAR], 2 * near_period + 4000
                  ));
    tb_log::check(worst <= 2 * FAST_PERIOD + 4000, $sformatf(
                  "adm_commit_8192: ch0 latency %0d over %0d", worst, 2 * FAST_PERIOD + 4000));
    tb_log::result("adm_commit_8192_dropped_frames", $sformatf(
                   "%0d", env.sb.unpublished(FAST) + env.sb.unpublished(NEAR)), "frames", "0");
    tb_log::result("adm_commit_8192_latency_ch1", $sformatf("%0d", latency_max[NEAR]), "cycles",
                   $sformatf("<= %0d", 2 * near_period + 4000));
    tb_log::result("adm_commit_8192_latency_ch0", $sformatf("%0d", worst), "cycles", $sformatf(
                   "<= %0d", 2 * FAST_PERIOD + 4000));
    retire(FAST);
    retire(NEAR);
  endtask
endclass

// Two raw 8192-point channels and a capture share the port beside a reserved channel near the
// engine limit
class test_raw_8192 extends tb_8192_base;
  localparam int RAW_A = 0;
  localparam int RAW_B = 1;
  localparam int CAP = 2;
  localparam int NEAR = 3;
  localparam int RAW_FRAMES = 6;
  localparam int CAP_PRE = 2000;
  localparam int CAP_POST = 12000;
  localparam int CAP_SAMPLE_PERIOD = 8;
  localparam int QUEUE_BEATS = 2048;
  localparam int PORT_SHARE = 3;
  localparam int RAW_HOP = 2048;
  localparam int CAP_GRANULES = 16;

  function new(tb_env env);
    super.new(env, "raw_8192");
    tb_log::watchdog = 64'd2_000_000;
  endfunction

  // Partitions of the reserved channels from the partition rule of the last evaluation
  function int size_partitions(int per);
    int total = 0;
    foreach (trial_on[ch]) begin
      if (!trial_on[ch] || trial_period[ch] == 0) continue;
      trial_granules[ch] = int'(ceil_div(
          (longint'(1) << trial_log2n[ch]) * per + longint'(trial_hop[ch]) * (hth_m_mix_bound(
              ch
          ) + (1 << trial_log2n[ch]) / 8 + 32),
          512 * longint'(per)
      ));
      total += trial_granules[ch];
    end
    return total;
  endfunction

  // The mix at one common PERIOD with the reserved channel raised as far as the rules let it
  function bit fit_at(int per);
    trial_on = '{default: 0};
    trial_set(RAW_A, 13, 1, 10, RAW_HOP, 64, per);
    trial_set(RAW_B, 13, 1, 10, RAW_HOP, 64, per);
    trial_set(NEAR, 8, 0, 6, 128, 64, per);
    trial_set(CAP, 9, 0, 6, 512, CAP_GRANULES, 0);
    if (!trial_fit()) return 0;
    forever begin
      trial_reserve[NEAR]++;
      if (trial_reserve[NEAR] > 2047 || !trial_eval() || size_partitions(per) > 64 - CAP_GRANULES ||
          !trial_eval()) begin
        trial_reserve[NEAR]--;
        break;
      end
    end
    void'(trial_eval());
    return size_partitions(per) <= 64 - CAP_GRANULES && trial_eval();
  endfunction

  // The common PERIOD that gives the largest reserved sum
  function int plan();
    longint best = 0;
    int best_per = 0;
    for (int per = 28672; per <= 262144; per += 2048) begin
      if (!fit_at(per) || hth_m_mix_used() <= best) continue;
      best = hth_m_mix_used();
      best_per = per;
    end
    if (best_per != 0) void'(fit_at(best_per));
    return best_per;
  endfunction

  task automatic body();
    int per;
    int fs = 0;
    int chans[$] = '{RAW_A, RAW_B, NEAR, CAP};
    int unsigned none[8] = '{default: 0};
    int unsigned raw_samples = 8192 + (RAW_FRAMES - 1) * RAW_HOP;
    int unsigned near_samples;
    int unsigned cap_samples;
    int unsigned loud_from;
    int unsigned cap_first;
    int unsigned span_max = 0;
    int unsigned shared_records = 0;
    int unsigned span_bound = hth_m_unload(13, 1) + PORT_SHARE * QUEUE_BEATS + 64;
    tb_capture_test cap = new(env, name);
    tb_setup s[4];
    tb_firing f;
    bit ok;
    bit [31:0] events;

    per = plan();
    if (per == 0) begin
      tb_log::error("raw_8192: the model admits the mix at no period");
      return;
    end
    tb_log::info($sformatf(
                 "raw_8192: PERIOD %0d, RESERVE %0d and %0d raw, %0d for 256 points, A %0d of %0d",
                 per,
                 trial_reserve[RAW_A],
                 trial_reserve[RAW_B],
                 trial_reserve[NEAR],
                 hth_m_mix_used(),
                 ADM_LIMIT_VALUE
                 ));
    tb_log::result("raw_8192_used", $sformatf("%0d", hth_m_mix_used()), "cycles", $sformatf(
                   "largest found, <= %0d", ADM_LIMIT_VALUE));

    // Set up the channels: both raw rings hold every record of the run
    load_window_8192(0, 1);
    env.load_window(2, 0, 9, 2);
    foreach (s[ch]) begin
      if (ch == CAP) begin
        s[ch] = cap.armed(ch, 9, 512, 6, CAP_PRE, CAP_POST);
        s[ch].fs_base = fs;
        s[ch].fs_count = CAP_GRANULES;
        s[ch].tr_base = 1024 * ch;
      end else begin
        s[ch] = make_setup(ch, trial_log2n[ch], trial_raw[ch], trial_log2p[ch], trial_hop[ch],
                           trial_granules[ch], fs);
        s[ch].slot_count = ch == NEAR ? 64 : RAW_FRAMES + 2;
      end
      s[ch].table_id = ch == CAP || ch == NEAR ? 2 : 0;
      fs += s[ch].fs_count;
      set_stream(ch, 1);
      prepare(ch, s[ch], trial_reserve[ch], trial_period[ch]);
      enable(ch, 1, ok);
    end
    cap.set_mask(s[CAP].tr_base, 64, 6400);
    env.mem.poison(s[CAP].cap_base, s[CAP].cap_size);
    cap_first = env.mem.bursts;
    env.apb.wr(ch_addr(CAP, C_EVENTS), 32'h7FF);

    // Start together, with the capture's tone in the frame that waits for the raw transforms
    near_samples = (raw_samples * 128 + RAW_HOP - 1) / RAW_HOP;
    cap_samples = longint'(raw_samples) * per / RAW_HOP / CAP_SAMPLE_PERIOD;
    loud_from = longint'(8192) * per / RAW_HOP / CAP_SAMPLE_PERIOD - 400;
    env.sb.auto_poll = 0;
    start_paced(RAW_A, RAW_HOP, per, raw_samples);
    start_paced(RAW_B, RAW_HOP, per, raw_samples);
    start_paced(NEAR, 128, per, near_samples);
    cap.stream_with_tone(CAP, CAP_SAMPLE_PERIOD, cap_samples, loud_from, 300);
    run_streams(chans, none, 400000, "raw_8192");
    foreach (chans[i]) stop_pacing(chans[i]);

    // Each raw record against its charged unload and the queue's drain at a third of the port
    foreach (chans[i]) begin
      int ch = chans[i];
      if (ch != RAW_A && ch != RAW_B) continue;
      expect_lossless(ch, "raw_8192");
      for (int unsigned slot = 0; slot < env.sb.matched[ch]; slot++) begin
        int unsigned bursts;
        int unsigned beats;
        longint unsigned first_cycle;
        longint unsigned last_cycle;
        slot_bursts(ch, slot, 0, bursts, first_cycle, last_cycle, beats);
        tb_log::check_eq(beats, 4100, $sformatf("raw_8192: ch%0d slot %0d beats", ch, slot));
        if (bursts == 0) continue;
        if (last_cycle - first_cycle > span_max) span_max = last_cycle - first_cycle;

        // Count the capture's bursts and the other raw channel's beats while this record is written
        begin
          int unsigned cap_bursts = 0;
          int unsigned other_beats = 0;
          bit [31:0] other_base = s[ch == RAW_A ? RAW_B : RAW_A].ring_base;
          foreach (env.mem.log[i]) begin
            tb_burst_t b = env.mem.log[i];
            if (b.aw_cycle < first_cycle || b.aw_cycle > last_cycle) continue;
            if (b.addr >= s[CAP].cap_base && b.addr < s[CAP].cap_base + s[CAP].cap_size) cap_bursts++;
            if (b.addr >= other_base && b.addr < other_base + ((RAW_FRAMES + 2) << 17))
              other_beats += b.beats;
          end
          if (cap_bursts != 0 && other_beats != 0) shared_records++;
          tb_log::info($sformatf(
                       "raw_8192: ch%0d record %0d written over %0d cycles in %0d bursts, beside %0d capture bursts and %0d beats of the other raw channel",
                       ch,
                       slot,
                       last_cycle - first_cycle,
                       bursts,
                       cap_bursts,
                       other_beats
                       ));
        end
        tb_log::check(last_cycle - first_cycle <= span_bound, $sformatf(
                      "raw_8192: ch%0d record %0d written over %0d cycles, over U %0d plus %0d to drain its queue",
                      ch,
                      slot,
                      last_cycle - first_cycle,
                      hth_m_unload(
                          13, 1
                      ),
                      span_bound - hth_m_unload(
                          13, 1
                      )
                      ));
      end
    end
    tb_log::result("raw_8192_record_span_max", $sformatf("%0d", span_max), "cycles", $sformatf(
                   "<= U %0d + %0d queue drain + 64", hth_m_unload(13, 1), PORT_SHARE * QUEUE_BEATS));
    tb_log::check(shared_records != 0,
                  "raw_8192: no raw record was written while both the capture and the other raw channel wrote");
    tb_log::result("raw_8192_records_sharing_three_ways", $sformatf("%0d", shared_records), "records",
                   ">= 1");

    // The reserved channel keeps every frame within L and two periods plus 4000
    expect_lossless(NEAR, "raw_8192");
    measure_latency(NEAR, 256);
    check_latency_bound(NEAR, "raw_8192");
    tb_log::check(latency_max[NEAR] <= 2 * per + 4000, $sformatf(
                  "raw_8192: ch3 latency %0d over %0d", latency_max[NEAR], 2 * per + 4000));
    tb_log::result("raw_8192_latency_ch3", $sformatf("%0d", latency_max[NEAR]), "cycles", $sformatf(
                   "<= L %0d, <= %0d", hth_m_adm_latency(NEAR), 2 * per + 4000));
    tb_log::result("raw_8192_dropped_frames", $sformatf(
                   "%0d", env.sb.unpublished(NEAR) + env.sb.unpublished(RAW_A) + env.sb.unpublished(
                   RAW_B)), "frames", "0");

    // The capture that shared the port
    env.ch_read(CAP, C_EVENTS, events);
    tb_log::check(events[EV_TRIGGER] && events[EV_CAP_DONE], $sformatf(
                  "raw_8192: capture channel EVENTS 0x%03h, TRIGGER and CAP_DONE expected", events));
    tb_log::check_eq(env.sb.mismatched[CAP], 0, "raw_8192: capture channel records that differ");
    expect_counter(CAP, C_SAMPLE_DROPS, 0, "SAMPLE_DROPS of the capture channel");
    f = cap.firing(CAP, 9, 512, CAP_PRE, CAP_POST);
    if (events[EV_CAP_DONE])
      cap.check_capture(f, s[CAP].cap_base, s[CAP].cap_size, cap_first, CAP_PRE + CAP_POST, 0,
                        "raw_8192 capture");
    foreach (chans[i]) retire(chans[i]);
  endtask
endclass

// Two commits on an 8192-point channel before its first 64-point frame is dispatched, so that the
// old set becomes the envelope of the earlier sets
class test_adm_chain_8192 extends tb_8192_base;
  localparam int MOVER = 0;
  localparam int OTHER = 1;

  function new(tb_env env);
    super.new(env, "adm_chain_8192");
    tb_log::watchdog = 300_000;
  endfunction

  // Write shadow fields and commit on the stopped stream, checking ADM_USED while it is pending
  task automatic commit_set(int log2n, bit raw, int log2p, string what);
    int want;
    commit_checked(MOVER, '{C_FFT_CFG, C_HOP, C_DET_CFG},
                   '{fft_cfg_word(log2n, raw, log2n == 13 ? 0 : 2, 0), 32'(1 << log2n), det_cfg_word(
                     log2p, 0, 0, 0)}, what, want);
    tb_log::check(want == 0, $sformatf("adm_chain_8192: the model %s the commit to %s",
                                       cause_name(want), what));
  endtask

  task automatic body();
    tb_setup a;
    tb_setup b;
    bit ok;
    longint unsigned done_at;
    longint unsigned last_check;

    load_window_8192(0, 1);
    env.load_window(2, 0, 10, 2);
    a = setup_8192(MOVER, 0, 10, 8192, 32, 0);
    a.slot_log2 = 12;
    a.slot_count = 16;
    b = make_setup(OTHER, 10, 1, 8, 1024, 4, 32);
    b.table_id = 2;
    set_stream(MOVER, 1);
    set_stream(OTHER, 1);
    prepare(MOVER, a, 2, 200000);
    enable(MOVER, 1, ok);
    prepare(OTHER, b, 2, 200000);
    enable(OTHER, 1, ok);
    if (!live[MOVER] || !live[OTHER]) return;
    check_adm_regs("adm_chain_8192: both enabled");
    env.sb.auto_poll = 0;

    // One 8192-point frame, then a commit to 64 points with no frame open
    env.stream(MOVER, 8192);
    done_at = env.dig.taken_at[MOVER][env.dig.accepted(MOVER) - 1];
    commit_set(6, 0, 3, "64 points");

    // The first 64-point frame takes the commit and waits behind the 8192-point unload
    env.stream(MOVER, 64);
    check_adm_now("adm_chain_8192: 64-point frame taken, the 8192-point set in flight");

    // A second commit before that frame is dispatched counts the envelope of both earlier sets
    commit_set(7, 1, 3, "128 points, raw");
    tb_log::check(hth_m_adm_old_sets(MOVER) == 1, "adm_chain_8192: the model counts no old set");
    env.stream(MOVER, 128);
    check_adm_now("adm_chain_8192: 128-point frame taken, the envelope in flight");
    last_check = env.dig.cycle;
    tb_log::check(last_check - done_at < 7000, $sformatf(
                  "adm_chain_8192: the checks ended %0d cycles after the 8192-point frame, which may have been unloaded",
                  last_check - done_at));
    tb_log::result("adm_chain_8192_envelope_used", $sformatf("%0d", hth_m_adm_used()), "cycles",
                   "ADM_USED of the block");

    // Once the 128-point record is out, only the last set counts
    env.wait_records(MOVER, 3, 100000);
    hth_m_adm_dispatched(MOVER);
    check_adm_regs("adm_chain_8192: a 128-point frame dispatched");
    expect_lossless(MOVER, "adm_chain_8192");
    env.sb.auto_poll = 1;
    retire(MOVER);
    retire(OTHER);
  endtask
endclass

// One 8192-point channel at a time over the HOP range, the detectors at every decimation edge,
// the trace modes and raw bins, on both table pairs
class test_one_channel_8192 extends tb_8192_base;
  function new(tb_env env);
    super.new(env, "one_channel_8192");
    tb_log::watchdog = 64'd1_500_000;
  endfunction

  task automatic body();
    int hops[8] = '{8192, 2048, 5001, 4096, 6143, 8192, 3001, 2048};
    bit raws[8] = '{0, 0, 0, 0, 0, 1, 1, 0};
    int tables[8] = '{0, 2, 0, 2, 0, 2, 0, 2};
    int detectors[8] = '{2, 0, 1, 2, 0, 0, 0, 1};
    int points[8] = '{3, 12, 9, 6, 4, 12, 10, 3};
    int modes[8] = '{0, 1, 2, 3, 4, 0, 0, 1};
    int shifts[8] = '{0, 3, 1, 0, 0, 0, 0, 8};
    tb_pattern_e patterns[8] = '{
        PAT_FULL_SCALE, PAT_TONE, PAT_RANDOM, PAT_TONE, PAT_RAMP, PAT_RANDOM, PAT_FULL_SCALE, PAT_TONE
    };
    load_window_8192(0, 1);
    load_window_8192(2, 3);
    foreach (hops[i]) begin
      int ch = (i * 3) % 8;
      tb_setup s = setup_8192(ch, raws[i], points[i], hops[i], 32, 16 * (i % 2));
      s.table_id = tables[i];
      s.detector = detectors[i];
      s.trace_mode = modes[i];
      s.avg_shift = shifts[i];
      s.tr_base = i % 2 ? 8192 - (1 << points[i]) : 0;
      s.slot_log2 = clog2(record_bytes(s));
      s.slot_count = 4;
      cfg[ch] = s;
      env.dig.cfg[ch].pattern = patterns[i];
      env.dig.cfg[ch].tone_milli = 37 + 113 * i;
      env.dig.cfg[ch].amplitude = 32767 - 3000 * i;
      env.dig.cfg[ch].noise = 8 * (i % 3);
      env.dig.cfg[ch].gap_pct = i % 3 == 1 ? 20 : 0;
      env.dig.cfg[ch].stamp_mode = i % 2 ? TS_CHANNEL : TS_GLOBAL;
      env.dig.cfg[ch].stamp_base = 64'hFFFF_FFFF_FFFF_0000;
      env.dig.cfg[ch].stamp_step = 1 + i % 3;
      tb_log::info($sformatf("one_channel_8192: config %0d on ch%0d: %s", i, ch, s.describe()));
      run_frames(ch, s, modes[i] == 2 ? 4 : 3, period_for(13, hops[i], raws[i]));
    end
  endtask
endclass

// Admission sums and products at their widest with raw 8192-point frames: partition products of
// a million-cycle period, reserved sums past 2^16, and RESERVE values whose sums wrap narrower
// fields
class test_adm_widths_8192 extends tb_8192_base;
  localparam int RAW = 0;
  localparam int SMALL = 1;
  localparam int LONG_PERIOD = 1_000_000;

  function new(tb_env env);
    super.new(env, "adm_widths_8192");
    tb_log::watchdog = 200_000;
  endfunction

  // Write RESERVE or PERIOD of an enabled channel and require the model's decision
  task automatic expect_write(int ch, bit [7:0] offset, int unsigned value, int cause);
    int want;
    resv_write(ch, offset, value, want);
    tb_log::check(want == cause, $sformatf(
                  "adm_widths_8192: ch%0d %s of %0d: the model says %s, the test expects %s",
                  ch,
                  reg_name(offset),
                  value,
                  cause_name(want),
                  cause_name(cause)
                  ));
  endtask

  task automatic body();
    tb_setup a;
    tb_setup b;
    bit ok;
    int unsigned used;
    int unsigned beats;

    load_window_8192(0, 1);
    env.load_window(2, 0, 6, 2);

    // The partition rule with products of about 2^34: 16 granules are short, 17 hold the frames
    a = setup_8192(RAW, 1, 10, 8192, 16, 0);
    a.slot_log2 = 17;
    set_stream(RAW, 1);
    prepare(RAW, a, 2, LONG_PERIOD);
    enable(RAW, 0, ok);
    tb_log::check(hth_m_request_rules() == 'h20, $sformatf(
                  "adm_widths_8192: 16 granules refused for rules 0x%0h, the partition rule expected",
                  hth_m_request_rules()));
    a.fs_count = 17;
    prepare(RAW, a, 2, LONG_PERIOD);
    enable(RAW, 1, ok);
    if (!ok) return;

    // Reserved sums past 2^16, and RESERVE values whose sums wrap a 17-bit field below the limit
    expect_write(RAW, C_RESERVE, 8, 0);
    read_adm(used, beats);
    tb_log::check(used == 103872 && beats == 32800, $sformatf(
                  "adm_widths_8192: ADM_USED %0d ADM_BEATS %0d with RESERVE 8, expected 103872 and 32800",
                  used,
                  beats));
    expect_write(RAW, C_RESERVE, 9, 0);
    read_adm(used, beats);
    tb_log::check(used == 116856 && beats == 36900, $sformatf(
                  "adm_widths_8192: ADM_USED %0d ADM_BEATS %0d with RESERVE 9, expected 116856 and 36900",
                  used,
                  beats));
    expect_write(RAW, C_RESERVE, 10, 2);
    expect_write(RAW, C_RESERVE, 1024, 2);
    expect_write(RAW, C_RESERVE, 1025, 2);
    expect_write(RAW, C_RESERVE, 2047, 2);
    tb_log::result("adm_widths_8192_used_max", $sformatf("%0d", used), "cycles", "116856");

    // A 64-point channel raises the raw cost to 17,040 and is refused until RESERVE drops to 6
    b = make_setup(SMALL, 6, 0, 3, 64, 1, 17);
    b.table_id = 2;
    set_stream(SMALL, 1);
    prepare(SMALL, b, 4, 200000);
    enable(SMALL, 0, ok);
    expect_write(RAW, C_RESERVE, 6, 0);
    enable(SMALL, 1, ok);
    if (!ok) return;
    check_adm_regs("adm_widths_8192: raw 8192 points beside 64 points");

    // Bounds past 2^20 at the longest PERIOD, and the latency rule at a short one
    expect_write(SMALL, C_PERIOD, 1048575, hth_m_mix_clear_eval(1048575));
    tb_log::info($sformatf("adm_widths_8192: ch1 at PERIOD 1048575 has B %0d and L %0d",
                           hth_m_adm_bound(SMALL), hth_m_adm_latency(SMALL)));
    expect_write(SMALL, C_RESERVE, 2047, 2);
    expect_write(SMALL, C_PERIOD, 100000, 2);
    retire(SMALL);
    retire(RAW);
  endtask

  // The model's decision on the PERIOD of the 64-point channel in this mix
  function int hth_m_mix_clear_eval(int per);
    hth_m_mix_clear();
    hth_m_mix_set(RAW, 13, 1, 10, 8192, 0, 0, 17, 6, LONG_PERIOD);
    hth_m_mix_set(SMALL, 6, 0, 3, 64, 0, 0, 1, 4, per);
    return hth_m_mix_eval() != 0 ? 0 : 2;
  endfunction
endclass

// Two raw 8192-point channels and a capture behind AXI back-pressure and slow responses
class test_raw_8192_stalls extends tb_8192_base;
  localparam int RAW_A = 0;
  localparam int RAW_B = 1;
  localparam int CAP = 2;
  localparam int FRAMES = 4;
  localparam int CAP_PRE = 2000;
  localparam int CAP_POST = 12000;

  function new(tb_env env);
    super.new(env, "raw_8192_stalls");
    tb_log::watchdog = 64'd1_000_000;
  endfunction

  task automatic body();
    int chans[$] = '{RAW_A, RAW_B, CAP};
    int unsigned samples[8] = '{default: 0};
    tb_capture_test cap = new(env, name);
    tb_setup s[3];
    tb_firing f;
    bit ok;
    bit [31:0] events;
    int unsigned cap_first;

    load_window_8192(0, 1);
    env.load_window(2, 0, 9, 2);
    for (int ch = 0; ch < 3; ch++) begin
      if (ch == CAP) begin
        s[ch] = cap.armed(ch, 9, 512, 6, CAP_PRE, CAP_POST);
        s[ch].fs_base = 48;
        s[ch].fs_count = 16;
        s[ch].tr_base = 1024 * ch;
        s[ch].table_id = 2;
      end else begin
        s[ch] = setup_8192(ch, 1, 10, 8192, 24, 24 * ch);
        s[ch].tr_base = 1024 * ch;
        s[ch].slot_log2 = 17;
        s[ch].slot_count = FRAMES + 2;
        s[ch].table_id = 2 * ch;
        if (ch == RAW_B) load_window_8192(2, 3);
      end
      set_stream(ch, 1);
      prepare(ch, s[ch], 0, 0);
      enable(ch, 1, ok);
    end
    cap.set_mask(s[CAP].tr_base, 64, 6400);
    env.mem.poison(s[CAP].cap_base, s[CAP].cap_size);
    cap_first = env.mem.bursts;
    env.apb.wr(ch_addr(CAP, C_EVENTS), 32'h7FF);

    // Stall the memory's address and data handshakes and delay its responses
    env.mem.aw_stall_pct = 40;
    env.mem.w_stall_pct = 40;
    env.mem.b_delay_max = 30;
    env.mem.b_stall_pct = 20;
    env.dig.cfg[RAW_A].period = 4;
    env.dig.cfg[RAW_B].period = 4;
    env.dig.cfg[RAW_B].pattern = PAT_FULL_SCALE;
    samples[RAW_A] = FRAMES * 8192;
    samples[RAW_B] = FRAMES * 8192;
    cap.stream_with_tone(CAP, 8, FRAMES * 8192 / 2, 8192 / 2 + 300, 300);
    run_streams(chans, samples, 400000, name);

    // Every raw record arrives whole, and the capture matches its samples
    expect_lossless(RAW_A, name);
    expect_lossless(RAW_B, name);
    tb_log::check_eq(env.sb.mismatched[CAP], 0, "raw_8192_stalls: capture channel records that differ");
    env.ch_read(CAP, C_EVENTS, events);
    tb_log::check(events[EV_TRIGGER] && events[EV_CAP_DONE], $sformatf(
                  "raw_8192_stalls: capture channel EVENTS 0x%03h, TRIGGER and CAP_DONE expected",
                  events));
    f = cap.firing(CAP, 9, 512, CAP_PRE, CAP_POST);
    if (events[EV_CAP_DONE])
      cap.check_capture(f, s[CAP].cap_base, s[CAP].cap_size, cap_first, CAP_PRE + CAP_POST, 0,
                        "raw_8192_stalls capture");
    tb_log::info($sformatf(
                 "raw_8192_stalls: %0d bursts, %0d stall cycles, at most %0d bursts without a response",
                 env.mem.bursts,
                 env.mem.stall_cycles,
                 env.mem.max_outstanding_seen
                 ));
    env.mem.aw_stall_pct = 0;
    env.mem.w_stall_pct = 0;
    env.mem.b_delay_max = 0;
    env.mem.b_stall_pct = 0;
    foreach (chans[i]) retire(chans[i]);
  endtask
endclass

// An armed 8192-point channel at the fastest rate admission takes with PRE, in its smallest
// partition, firing a capture while its frames keep arriving
class test_capture_rate_8192 extends tb_8192_base;
  localparam int CH = 6;
  localparam int HOP = 4096;
  localparam int PRE = 4096;
  localparam int POST = 8192;
  localparam int FRAMES = 40;

  function new(tb_env env);
    super.new(env, "capture_rate_8192");
    tb_log::watchdog = 64'd800_000;
  endfunction

  // Smallest RESERVE and partition of the armed channel at one period, 0 when none is admitted
  function int fit(int per, output int res, output int granules);
    res = 1 + int'(ceil_div(65536, per));
    granules = 64;
    for (int round = 0; round < 6; round++) begin
      hth_m_mix_clear();
      hth_m_mix_set(CH, 13, 0, 12, HOP, 1, PRE, granules, res, per);
      void'(hth_m_mix_eval());
      res = int'(ceil_div(65536 + hth_m_mix_bound(CH), per)) + 1;
    end
    hth_m_mix_clear();
    hth_m_mix_set(CH, 13, 0, 12, HOP, 1, PRE, granules, res, per);
    void'(hth_m_mix_eval());
    granules = int'(ceil_div(
        longint'(8192 + PRE) * per + longint'(HOP) * (hth_m_mix_bound(CH) + 1024 + 32 +
                                                      hth_m_mix_cost(CH) + 1024 + 64 + 32),
        512 * longint'(per)
    ));
    if (granules > 64 || res > 2047) return 0;
    hth_m_mix_clear();
    hth_m_mix_set(CH, 13, 0, 12, HOP, 1, PRE, granules, res, per);
    return hth_m_mix_eval();
  endfunction

  task automatic body();
    int per = 0;
    int res;
    int granules;
    int chans[$] = '{CH};
    int unsigned none[8] = '{default: 0};
    int unsigned samples = 8192 + (FRAMES - 1) * HOP;
    tb_capture_test cap = new(env, name);
    tb_setup s;
    tb_firing f;
    bit ok;
    bit [31:0] events;
    int unsigned first_burst;

    for (int p = 4447; p <= 16384 && per == 0; p++) if (fit(p, res, granules)) per = p;
    if (per == 0) begin
      tb_log::error("capture_rate_8192: the model admits no period up to 16384");
      return;
    end
    void'(fit(per, res, granules));
    tb_log::info($sformatf(
                 "capture_rate_8192: PERIOD %0d (%.3f MS/s), RESERVE %0d, %0d granules, B %0d, L %0d",
                 per,
                 msps(HOP, per),
                 res,
                 granules,
                 hth_m_mix_bound(CH),
                 hth_m_mix_latency(CH)
                 ));
    tb_log::result("capture_rate_8192_admitted_msps", $sformatf("%.3f", msps(HOP, per)), "MS/s",
                   "highest armed rate admission takes");

    // An armed channel in its smallest partition, mask between the quiet and the loud signal
    load_window_8192(0, 1);
    s = cap.armed(CH, 13, HOP, 12, PRE, POST);
    s.fs_base = 0;
    s.fs_count = granules;
    s.tr_base = 0;
    s.table_id = 0;
    s.slot_count = 64;
    cap.set_mask(s.tr_base, 4096, 6400);
    prepare(CH, s, res, per);
    enable(CH, 1, ok);
    if (!ok) return;
    env.mem.poison(s.cap_base, s.cap_size);
    first_burst = env.mem.bursts;
    env.apb.wr(ch_addr(CH, C_EVENTS), 32'h7FF);

    // Quiet frames with a loud span in frame 10, paced to PERIOD
    env.dig.cfg[CH] = tb_capture_test::quiet(1);
    env.dig.burst(CH, tb_capture_test::loud(1), 10 * HOP + 5000, 2000);
    start_paced(CH, HOP, per, samples);
    run_streams(chans, none, 200000, name);
    stop_pacing(CH);

    // No frame lost, the latency within L, and the capture whole
    expect_lossless(CH, name);
    measure_latency(CH, 8192);
    check_latency_bound(CH, name);
    env.ch_read(CH, C_EVENTS, events);
    tb_log::check(events[EV_TRIGGER] && events[EV_CAP_DONE] && !events[EV_CAP_SKIPPED], $sformatf(
                  "capture_rate_8192: EVENTS 0x%03h, TRIGGER and CAP_DONE expected", events));
    tb_log::check_eq(env.sb.track[CH].firings, 1, "capture_rate_8192: model firings");
    f = cap.firing(CH, 13, HOP, PRE, POST);
    if (events[EV_CAP_DONE]) begin
      cap.check_capture(f, s.cap_base, s.cap_size, first_burst, PRE + POST, 0, name);
      cap.compare_model_capture(f, s.cap_base, PRE + POST, 0, name);
    end
    expect_counter(CH, C_CAPTURES, 1, "CAPTURES");
    expect_counter(CH, C_CAP_SKIPS, 0, "CAP_SKIPS");
    tb_log::result("capture_rate_8192_dropped_frames", $sformatf("%0d", env.sb.unpublished(CH)),
                   "frames", "0");
    tb_log::result("capture_rate_8192_latency_max", $sformatf("%0d", latency_max[CH]), "cycles",
                   $sformatf("<= L %0d + %0d polling", hth_m_adm_latency(CH), sweep_max));
    retire(CH);
  endtask
endclass

// Full-scale square waves through a rectangular 8192-point window, each raw record bit-exact
class test_square_8192 extends tb_8192_base;
  localparam int CH = 7;
  localparam int CASES = 6;

  function new(tb_env env);
    super.new(env, "square_8192");
    tb_log::watchdog = 400_000;
  endfunction

  // Sample n of case k: DC, a half-frame step, Nyquist, period 4, period 24 and random signs
  static function bit [31:0] square(int k, int n);
    bit high;
    bit low_q;
    case (k)
      0: high = 1;
      1: high = n < 4096;
      2: high = n[0];
      3: high = n % 4 < 2;
      4: high = n % 24 < 12;
      default: high = $urandom_range(0, 1);
    endcase
    low_q = k == 3 ? !high : high;
    return {high ? 16'h7FFF : 16'h8000, low_q ? 16'h7FFF : 16'h8000};
  endfunction

  task automatic body();
    tb_setup s;
    load_window_8192(2, 0);
    s = setup_8192(CH, 1, 10, 8192, 32, 0);
    s.table_id = 2;
    s.slot_log2 = 17;
    s.slot_count = CASES + 2;
    cfg[CH] = s;
    env.dig.cfg[CH].pattern = PAT_VECTOR;
    env.dig.cfg[CH].period = 2;
    for (int k = 0; k < CASES; k++)
    for (int n = 0; n < 8192; n++) env.dig.cfg[CH].vector.push_back(square(k, n));
    env.configure(CH, s);
    env.stream(CH, CASES * 8192);
    env.wait_records(CH, CASES, 200000);
    env.sb.track[CH].advance();
    tb_log::check(env.sb.matched[CH] == CASES && env.sb.mismatched[CH] == 0, $sformatf(
                  "square_8192: %0d of %0d raw records matched, %0d differ",
                  env.sb.matched[CH],
                  CASES,
                  env.sb.mismatched[CH]
                  ));

    // Print each case's block exponent and stage shifts from the model
    for (int k = 0; k < CASES; k++) begin
      string shifts = "";
      hth_m_fft_clear();
      for (int n = 0; n < 8192; n++) begin
        bit [31:0] d = env.dig.cfg[CH].vector[k*8192+n];
        hth_m_fft_put(n, int'($signed(d[31:16])) * 65535, int'($signed(d[15:0])) * 65535);
      end
      hth_m_fft_run(13);
      for (int st = 1; st <= hth_m_fft_stages(); st++)
      shifts = {shifts, $sformatf(" %0d", hth_m_fft_shift(st))};
      tb_log::info($sformatf("square_8192: case %0d, E %0d, shifts%s", k, hth_m_fft_bexp(), shifts));
    end
    expect_counter(CH, C_FRAME_DROPS, 0, "FRAME_DROPS");
    env.disable_channel(CH);
  endtask
endclass
