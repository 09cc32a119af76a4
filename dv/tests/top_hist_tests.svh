// Persistence histogram tests

// Trial mixes of tb_resv_base evaluated with the histogram share: channels in mask have HIST_EN 1
class tb_hist_trial;
  static function bit eval(tb_resv_base t, bit [7:0] mask);
    hth_m_mix_clear();
    foreach (t.trial_on[ch]) begin
      if (!t.trial_on[ch]) continue;
      hth_m_mix_set(ch, t.trial_log2n[ch], t.trial_raw[ch], t.trial_log2p[ch], t.trial_hop[ch], 0,
                    0, t.trial_granules[ch], t.trial_reserve[ch], t.trial_period[ch]);
      hth_m_mix_quantum(ch, t.trial_quantum[ch]);
      hth_m_mix_hist(ch, int'(mask[ch]));
    end
    return hth_m_mix_eval() != 0;
  endfunction

  // Smallest RESERVE that covers 65536 + B and smallest partition, with the share
  static function bit fit(tb_resv_base t, bit [7:0] mask);
    int total = 0;
    foreach (t.trial_on[ch])
    if (t.trial_on[ch] && t.trial_period[ch] != 0) begin
      t.trial_reserve[ch]  = int'(tb_resv_base::ceil_div(65536, t.trial_period[ch])) + 1;
      t.trial_granules[ch] = 64;
    end
    for (int round = 0; round < 6; round++) begin
      void'(eval(t, mask));
      foreach (t.trial_on[ch])
      if (t.trial_on[ch] && t.trial_period[ch] != 0)
        t.trial_reserve[ch] = int'(tb_resv_base::ceil_div(65536 + hth_m_mix_bound(ch),
                                                          t.trial_period[ch])) + 1;
    end
    void'(eval(t, mask));
    foreach (t.trial_on[ch]) begin
      if (!t.trial_on[ch]) continue;
      if (t.trial_period[ch] != 0) begin
        longint n_points = longint'(1) << t.trial_log2n[ch];
        longint per = t.trial_period[ch];
        t.trial_granules[ch] = int'(tb_resv_base::ceil_div(
            n_points * per + longint'(t.trial_hop[ch]) * (hth_m_mix_bound(ch) + n_points / 8 + 32),
            512 * per));
        if (t.trial_reserve[ch] > 2047) return 0;
      end
      total += t.trial_granules[ch];
    end
    if (total > 64) return 0;
    return eval(t, mask);
  endfunction
endclass

// Histogram channels set up, streamed, committed and closed, every record checked by tb_hist
class tb_hist_base extends tb_resv_base;
  int unsigned drops_expected[8];
  bit [7:0] no_offsets[$];
  bit [31:0] no_values[$];

  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  // A histogram set sized for W columns, with a ring slot that holds its record
  function tb_hist_set hist_set(int ch, int log2w, int log2r, int step, int floor, int period,
                                int base, int count);
    tb_hist_set h = new(ch);
    int bytes = 64 + 2 * (1 << log2w) * (1 << log2r);
    h.log2r = log2r;
    h.step = step;
    h.floor = floor;
    h.period = period;
    h.base = base;
    h.count = count;
    h.slot_log2 = clog2(bytes) < 6 ? 6 : clog2(bytes);
    h.slot_count = 8;
    return h;
  endfunction

  // Write the histogram fields, then prepare and enable the channel against the model
  task automatic start_hist(int ch, tb_setup s, tb_hist_set h, int unsigned sp, int unsigned res = 0,
                            int unsigned per = 0, bit expect_ok = 1);
    bit ok;
    env.apb.wr(ch_addr(ch, C_EVENTS), 32'h7FFF);
    env.hist.setup(ch, h);
    set_stream(ch, sp);
    prepare(ch, s, res, per);
    enable(ch, expect_ok, ok);
    tb_log::info($sformatf("ch%0d: %s, %s, one sample every %0d cycles", ch, s.describe(),
                           h.describe(), sp));
  endtask

  // A running commit; histogram fields go with it and the histogram follows at its frame start
  task automatic hist_commit(int ch, bit [7:0] offsets[$], bit [31:0] values[$], bit [31:0] cfg_value,
                             int period_value, bit expect_err = 0);
    bit was_on = env.hist.shadow_cfg[ch][0];
    offsets.push_back(C_HIST_CFG);
    values.push_back(cfg_value);
    offsets.push_back(C_HIST_PERIOD);
    values.push_back(period_value);
    env.commit_running(ch, offsets, values, expect_err);
    if (expect_err) return;
    env.hist.queue_commit(ch, cfg_value, period_value);
    if (was_on && !cfg_value[0]) env.hist.expect_final(ch);
  endtask

  // Stream whole frames: the first call of a channel gives N samples for its first frame
  task automatic stream_frames(int ch, tb_setup s, int frames);
    int unsigned have;
    if (env.sb.track[ch] == null || !env.sb.active[ch]) begin
      tb_log::error($sformatf("ch%0d: no frames streamed into a channel that is not running", ch));
      return;
    end
    have = env.sb.track[ch].stream_len();
    env.stream(ch, have == 0 ? (1 << s.log2n) + (frames - 1) * s.hop : frames * s.hop);
  endtask

  // Wait for the trace records of every streamed frame, so every frame has reached the detectors
  task automatic wait_traces(int ch, int unsigned limit = 400000);
    if (env.sb.track[ch] == null) return;
    env.sb.track[ch].advance();
    env.wait_records(ch, env.sb.track[ch].records_expected, limit);
  endtask

  task automatic wait_hist(int ch, int unsigned count, int unsigned limit = 400000);
    int unsigned waited = 0;
    while (env.hist.records[ch] < count && waited < limit) begin
      env.hist.check_ring(ch);
      env.wait_cycles(100);
      waited += 100;
    end
    tb_log::check(env.hist.records[ch] >= count, $sformatf(
                  "ch%0d: %0d histogram records after %0d cycles, expected %0d",
                  ch,
                  env.hist.records[ch],
                  waited,
                  count
                  ));
  endtask

  // Bursts of a histogram ring that still wait for data or a response
  function int unsigned hist_busy_bursts(int ch);
    tb_hist_set h = env.hist.cfg[ch];
    return env.mem.pending_in(h.ring_base, longint'(h.slot_count) << h.slot_log2);
  endfunction

  // Run past the enable's clearing, then stream one period more and wait for its readout
  task automatic start_readout(int ch, tb_setup s, int period, int frames, output bit seen);
    stream_frames(ch, s, frames);
    wait_traces(ch);
    env.hist.check_ring(ch);
    stream_frames(ch, s, period);
    wait_readout(ch, 200000, seen);
  endtask

  // Wait until a histogram burst of the channel is in flight
  task automatic wait_readout(int ch, int unsigned limit, output bit seen);
    int unsigned waited = 0;
    seen = 0;
    while (waited < limit) begin
      if (hist_busy_bursts(ch) != 0) begin
        seen = 1;
        return;
      end
      env.wait_cycles(1);
      waited++;
    end
  endtask

  // Histogram counters and events against the records read
  task automatic check_hist_counters(int ch, string what);
    int unsigned skipped = 0;
    bit [31:0] events;
    bit [31:0] value;
    foreach (env.hist.recs[ch][i]) skipped += env.hist.recs[ch][i].skipped;
    expect_counter(ch, C_HIST_RECORDS, env.hist.session_records[ch], {what, " HIST_RECORDS"});
    expect_counter(ch, C_HIST_DROPS, drops_expected[ch], {what, " HIST_DROPS"});
    env.read_counter(ch, C_HIST_SKIPS, value);
    tb_log::check(value == skipped || env.hist.gaps_allowed[ch], $sformatf(
                  "%s ch%0d: HIST_SKIPS %0d, records give %0d", what, ch, value, skipped));
    env.ch_read(ch, C_EVENTS, events);
    tb_log::check(events[EV_HIST_DONE] == (env.hist.session_records[ch] != 0), $sformatf(
                  "%s ch%0d: HIST_DONE %0d after %0d records", what, ch, events[EV_HIST_DONE],
                  env.hist.session_records[ch]));
    tb_log::check(events[EV_HIST_SKIP] == (value != 0), $sformatf(
                  "%s ch%0d: HIST_SKIP %0d with HIST_SKIPS %0d", what, ch, events[EV_HIST_SKIP],
                  value));
    tb_log::check(events[EV_HIST_DROP] == (drops_expected[ch] != 0), $sformatf(
                  "%s ch%0d: HIST_DROP %0d", what, ch, events[EV_HIST_DROP]));
  endtask

  // Every frame given to the histogram is in exactly one record, when no frame was dropped
  function void check_all_given(int ch, string what);
    int unsigned given = 0;
    int unsigned frames = 0;
    if (env.hist.drops_ok[ch] || env.hist.gaps_allowed[ch]) return;
    foreach (env.hist.recs[ch][i]) given += env.hist.recs[ch][i].given;
    foreach (env.hist.f_given[ch][s]) if (env.hist.f_given[ch][s]) frames++;
    tb_log::check_eq(given, frames, $sformatf("%s ch%0d: frames in records against frames given",
                                              what, ch));
  endfunction

  // Disable, drain, wait for the final record and HIST_BUSY to clear, then check the counters
  task automatic finish_hist(int ch, string what, int unsigned limit = 300000);
    longint unsigned waited;
    bit [31:0] events;
    env.disable_channel(ch);
    env.hist.wait_final(ch, limit, waited);
    env.ch_read(ch, C_EVENTS, events);
    tb_log::check(events[EV_HIST_FREE], $sformatf("%s ch%0d: no HIST_FREE after the final record",
                                                  what, ch));
    check_hist_counters(ch, what);
    check_all_given(ch, what);
    env.hist.stop(ch);
    tb_log::check(env.hist.records[ch] != 0 && env.hist.mismatched[ch] == 0, $sformatf(
                  "%s ch%0d: %0d histogram records, %0d differ", what, ch, env.hist.records[ch],
                  env.hist.mismatched[ch]));
  endtask

  // The trial mix of tb_resv_base with the histogram share: channels in hist_mask have HIST_EN 1
  bit [7:0] hist_mask = '0;

  function bit hist_trial_fit();
    return tb_hist_trial::fit(this, hist_mask);
  endfunction

  // Smallest sample period, in cycles, at which the model admits a reserved channel alone or
  // beside the trial channels already set
  function int fastest(int ch, int log2n, bit raw, int log2p, int hop, output int granules);
    granules = 64;
    hist_mask[ch] = !raw;
    for (int sp = 1; sp <= 256; sp++) begin
      trial_set(ch, log2n, raw, log2p, hop, 64, sp * hop);
      if (hist_trial_fit()) begin
        granules = trial_granules[ch];
        return sp;
      end
    end
    trial_on[ch] = 0;
    return -1;
  endfunction

  function void hist_results(string tag, int chans[$]);
    int unsigned clear = 0;
    int unsigned other = 0;
    int unsigned count = 0;
    int ext = 0;
    longint unsigned readout = 0;
    longint unsigned latency = 0;
    foreach (chans[i]) begin
      int ch = chans[i];
      clear += env.hist.skipped_clear[ch];
      other += env.hist.skipped_other[ch];
      count += env.hist.records[ch];
      if (env.hist.extension_max[ch] > ext) ext = env.hist.extension_max[ch];
      if (env.hist.readout_max[ch] > readout) readout = env.hist.readout_max[ch];
      if (env.hist.latency_max[ch] > latency) latency = env.hist.latency_max[ch];
    end
    tb_log::result({tag, "_hist_records"}, $sformatf("%0d", count), "records", "all match");
    tb_log::result({tag, "_skipped_after_clearing"}, $sformatf("%0d", other), "frames", "0");
    tb_log::result({tag, "_skipped_in_clearing"}, $sformatf("%0d", clear), "frames",
                   "frames that complete within the clearing");
    tb_log::result({tag, "_period_extension"}, $sformatf("%0d", ext), "frames", "none set");
    tb_log::result({tag, "_readout_max"}, $sformatf("%0d", readout), "cycles", "none set");
    tb_log::result({tag, "_hist_latency_max"}, $sformatf("%0d", latency), "cycles", "none set");
  endfunction
endclass

// Consecutive records over consecutive frames, periods of at least PERIOD frames, exact cells
class test_hist_periods extends tb_hist_base;
  function new(tb_env env);
    super.new(env, "hist_periods");
    tb_log::watchdog = 64'd2_000_000;
  endfunction

  task automatic body();
    tb_setup s0 = make_setup(0, 8, 0, 6, 128, 4, 0);
    tb_setup s1 = make_setup(1, 10, 0, 8, 1024, 8, 8);
    int chans[$] = '{0, 1};
    env.load_window(0, 0, 10, 1);
    s1.detector = 2;
    s1.trace_mode = 3;
    start_hist(0, s0, hist_set(0, 6, 4, 6, 1500, 5, 0, 1), 4);
    start_hist(1, s1, hist_set(1, 8, 5, 7, 1000, 3, 4, 8), 2);

    // Run both, then shorten ch0's PERIOD, which applies from the next decision
    env.dig.start(1, (1 << 10) + 24 * 1024);
    stream_frames(0, s0, 30);
    wait_traces(0);
    hist_commit(0, no_offsets, no_values, hist_cfg_word(1, 4, 6, 1500), 2);
    stream_frames(0, s0, 30);
    env.dig.wait_quiet(1);
    wait_traces(0);
    wait_traces(1);
    finish_hist(0, "hist_periods");
    finish_hist(1, "hist_periods");
    hist_results("hist_periods", chans);
  endtask
endclass

// One 1024-point channel with P = 1024 at its highest admitted rate: no skip after the clearing
class test_hist_rate_1024 extends tb_hist_base;
  int overlap = 50;
  int engine_rate = 0;

  function new(tb_env env);
    super.new(env, "hist_rate_1024");
    tb_log::watchdog = 64'd3_000_000;
    void'($value$plusargs("overlap=%d", overlap));
    void'($value$plusargs("engine_rate=%d", engine_rate));
  endfunction

  // Unreserved at 80 MS/s, the channel brings frames as fast as both engines take them, about
  // 2.7 points a clock, more than any admitted rate and within the four a clock of one channel
  task automatic body_engine_rate();
    int hop = overlap == 75 ? 256 : 512;
    tb_setup s = make_setup(0, 10, 0, 10, hop, 48, 0);
    int chans[$] = '{0};
    string tag = $sformatf("hist_rate_1024_%0d_engine", overlap);
    env.load_window(0, 0, 10, 1);
    start_hist(0, s, hist_set(0, 10, 4, 7, 1200, 16, 0, 16), 1);
    env.hist.drops_ok[0] = 1;
    stream_frames(0, s, 400);

    // Wait until every frame is either published or counted as dropped
    begin
      bit [31:0] drops;
      int unsigned waited = 0;
      env.sb.track[0].advance();
      do begin
        env.sb.check_ring(0);
        env.read_counter(0, C_FRAME_DROPS, drops);
        env.wait_cycles(200);
        waited += 200;
      end while (env.sb.published[0] + drops < env.sb.track[0].frames_run && waited < 400000);
      tb_log::check(env.sb.published[0] + drops == env.sb.track[0].frames_run, $sformatf(
                    "%s: %0d records and %0d drops for %0d frames", tag, env.sb.published[0],
                    drops, env.sb.track[0].frames_run));
      tb_log::result({tag, "_frame_drops"}, $sformatf("%0d", drops), "frames",
                     "dropped before an engine, beyond the admitted rate");
    end
    finish_hist(0, tag);
    tb_log::check_eq(env.hist.skipped_other[0], 0, {tag, ": frames skipped after the clearing"});
    hist_results(tag, chans);
    tb_log::result({tag, "_counted"}, $sformatf("%0d", env.hist.counted_total[0]), "frames",
                   "every frame that reached the detectors after the clearing");
    tb_log::result({tag, "_dropped_inside"}, $sformatf("%0d", env.hist.dropped_inside[0]),
                   "frames", "dropped before an engine, placed in their records");
  endtask

  task automatic body();
    int hop = overlap == 75 ? 256 : 512;
    int granules;
    int sp = fastest(0, 10, 0, 10, hop, granules);
    tb_setup s = make_setup(0, 10, 0, 10, hop, granules, 0);
    int frames = 160;
    int chans[$] = '{0};
    string tag = $sformatf("hist_rate_1024_%0d", overlap);
    if (engine_rate != 0) begin
      body_engine_rate();
      return;
    end
    if (sp < 0) begin
      tb_log::error({tag, ": the model admits no rate"});
      return;
    end
    s.tr_size = 1024;
    s.slot_log2 = 12;
    env.load_window(0, 0, 10, 1);
    tb_log::info($sformatf("%s: RESERVE %0d PERIOD %0d, %0.2f MS/s", tag, trial_reserve[0],
                           trial_period[0], 80.0 / sp));
    start_hist(0, s, hist_set(0, 10, 4, 7, 1200, 16, 0, 16), sp, trial_reserve[0],
               trial_period[0]);
    wait_window();
    stream_frames(0, s, frames);
    wait_traces(0);
    expect_lossless(0, tag);
    measure_latency(0, 1 << 10);
    check_latency_bound(0, tag);
    finish_hist(0, tag);
    tb_log::check_eq(env.hist.skipped_other[0], 0, {tag, ": frames skipped after the clearing"});
    hist_results(tag, chans);
    tb_log::result({tag, "_rate"}, $sformatf("%0.2f", 80.0 / sp), "MS/s", "highest admitted");
  endtask
endclass

// Eight 64-point channels at 75% overlap with histograms: no skip after the clearing
class test_hist_eight_64 extends tb_hist_base;
  function new(tb_env env);
    super.new(env, "hist_eight_64");
    tb_log::watchdog = 64'd3_000_000;
  endfunction

  task automatic body();
    int chans[$];
    int sp = -1;
    int fs = 0;
    env.load_window(0, 0, 10, 1);

    // Find the fastest common rate the model admits for all eight
    for (int try_sp = 1; try_sp <= 256 && sp < 0; try_sp++) begin
      foreach (trial_on[ch]) trial_set(ch, 6, 0, 6, 16, 64, try_sp * 16);
      hist_mask = 8'hFF;
      if (hist_trial_fit()) sp = try_sp;
    end
    if (sp < 0) begin
      tb_log::error("hist_eight_64: the model admits no common rate");
      return;
    end
    for (int ch = 0; ch < 8; ch++) begin
      tb_setup s = make_setup(ch, 6, 0, 6, 16, trial_granules[ch], fs);
      fs += trial_granules[ch];
      start_hist(ch, s, hist_set(ch, 6, 4, 6 + ch % 3, 1000 + 200 * ch, 8, ch, 1), sp,
                 trial_reserve[ch], trial_period[ch]);
      chans.push_back(ch);
    end
    wait_window();
    for (int ch = 0; ch < 8; ch++) env.dig.start(ch, 64 + 199 * 16);
    for (int ch = 0; ch < 8; ch++) env.dig.wait_quiet(ch);
    for (int ch = 0; ch < 8; ch++) begin
      wait_traces(ch);
      expect_lossless(ch, "hist_eight_64");
    end
    for (int ch = 0; ch < 8; ch++) finish_hist(ch, "hist_eight_64");
    foreach (chans[i])
      tb_log::check_eq(env.hist.skipped_other[chans[i]], 0, $sformatf(
                       "hist_eight_64 ch%0d: frames skipped after the clearing", chans[i]));
    hist_results("hist_eight_64", chans);
    tb_log::result("hist_eight_64_rate", $sformatf("%0.2f", 80.0 / sp), "MS/s per channel",
                   "highest admitted");
  endtask
endclass

// The isolation test with a histogram on every channel that can have one
class test_hist_isolation extends test_resv_isolation;
  function new(tb_env env);
    super.new(env);
    name = "hist_isolation";
    env.hist.auto_all = 1;
  endfunction
endclass

// The isolation test's channels with a histogram on each trace channel, their frame period and
// reservations sized with the histogram share, which the isolation test's own sizing leaves out
class test_hist_isolation_share extends test_resv_isolation;
  function new(tb_env env);
    super.new(env);
    name = "hist_isolation_share";
    env.hist.auto_all = 1;
  endfunction

  task automatic body();
    localparam int RUN_CYCLES = 400000;
    int frame_period = 0;
    int a = 0;
    int b = 1;
    int steady[5] = '{2, 3, 4, 5, 6};
    int loose = 7;
    int sizes[8] = '{10, 9, 11, 10, 8, 7, 6, 12};
    int hops[8] = '{512, 512, 1024, 512, 256, 64, 32, 2048};
    int raws[8] = '{0, 0, 0, 1, 0, 0, 0, 0};
    int points[8] = '{8, 7, 8, 10, 6, 5, 4, 8};
    int periods[4] = '{8192, 10240, 12288, 16384};
    int fs = 0;
    int chans[$];
    longint unsigned t0;
    bit [31:0] value;
    bit ok;
    int unsigned limit;
    int unsigned dropped = 0;

    // The smallest of the candidate frame periods that admission gives with the share on
    foreach (periods[p]) begin
      for (int ch = 0; ch < 8; ch++)
        trial_set(ch, sizes[ch], raws[ch], points[ch], hops[ch], 64, ch == loose ? 0 :
                  periods[p]);
      trial_granules[loose] = 16;
      if (tb_hist_trial::fit(this, 8'b1111_0111)) begin
        frame_period = periods[p];
        break;
      end
    end
    if (frame_period == 0) begin
      tb_log::error("hist_isolation_share: no frame period up to 16,384 is admitted with the share");
      return;
    end
    limit = 2 * frame_period + 4000;
    tb_log::info($sformatf("hist_isolation_share: frame period %0d cycles", frame_period));

    env.load_window(0, 0, 12, 1);
    env.load_window(1, 0, 9, 2);
    env.load_window(2, 16, 8, 1);
    for (int ch = 0; ch < 8; ch++) begin
      tb_setup s = make_setup(ch, sizes[ch], raws[ch], points[ch], hops[ch], trial_granules[ch], fs);
      fs += trial_granules[ch];
      if (ch == a) s.slot_count = 2;
      if (ch == b) begin
        s.table_id   = 1;
        s.detector   = 0;
        s.trace_mode = 0;
        s.avg_shift  = 0;
      end
      set_stream(ch, ch == b ? 32 : frame_period / hops[ch]);
      prepare(ch, s, ch == loose ? 0 : trial_reserve[ch], ch == loose ? 0 : frame_period);
      enable(ch, 1, ok);
    end

    env.sb.auto_poll = 0;
    env.sb.active[a] = 0;
    wait_window();
    env.dig.start(a);
    env.dig.start(loose);
    foreach (steady[i]) env.dig.start(steady[i]);
    b_running = live[b];
    b_done = !live[b];
    fork
      if (live[b]) commit_every_frame(b);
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
    begin
      int unsigned none[8] = '{default: 0};
      run_streams(chans, none, 200000, "hist_isolation_share");
    end

    // No reserved frame lost, latency within L and within two periods plus 4000
    foreach (steady[i]) begin
      int ch = steady[i];
      if (!live[ch]) continue;
      expect_lossless(ch, "hist_isolation_share");
      dropped += env.sb.unpublished(ch);
      measure_latency(ch, 1 << sizes[ch]);
      check_latency_bound(ch, "hist_isolation_share");
      tb_log::check(latency_max[ch] <= limit, $sformatf(
                    "hist_isolation_share: ch%0d latency %0d cycles over %0d", ch, latency_max[ch],
                    limit));
      tb_log::result($sformatf("hist_isolation_share_latency_ch%0d", ch), $sformatf(
                     "%0d", latency_max[ch]), "cycles", $sformatf("<= L %0d and <= %0d",
                                                                  hth_m_adm_latency(ch), limit));
    end
    if (live[b]) begin
      expect_lossless(b, "hist_isolation_share");
      dropped += env.sb.unpublished(b);
      measure_latency(b, 0, 1);
      tb_log::check_eq(env.sb.track[b].commits_applied, b_frames,
                       "hist_isolation_share: ch1 commits taken");
      tb_log::check(latency_max[b] <= limit, $sformatf(
                    "hist_isolation_share: ch1 latency %0d cycles over %0d", latency_max[b], limit));
      tb_log::result("hist_isolation_share_latency_ch1", $sformatf("%0d", latency_max[b]),
                     "cycles", $sformatf("<= %0d", limit));
    end
    tb_log::result("hist_isolation_share_dropped_frames", $sformatf("%0d", dropped), "frames", "0");
    if (live[loose])
      tb_log::check_eq(env.sb.mismatched[loose], 0, "hist_isolation_share: ch7 records that differ");

    // The full ring
    if (!live[a]) return;
    env.read_counter(a, C_RECORD_DROPS, value);
    tb_log::check(value > 0, "hist_isolation_share: ch0 dropped no record, so its ring was never full");
    env.read_counter(a, C_FRAME_DROPS, value);
    tb_log::check_eq(value, 0, "hist_isolation_share: ch0 FRAME_DROPS");
    for (int ch = 1; ch < 8; ch++) if (live[ch]) retire(ch);
    env.apb.wr(ch_addr(a, C_CTRL), 32'h0);
    hth_m_disable(a);
    env.wait_cycles(40000);
    env.ch_status(a, value);
    tb_log::check(!value[ST_DRAINING], "hist_isolation_share: ch0 still draining");
    hth_m_drained(a);
  endtask
endclass

// A drawn eight-channel mix with a histogram on every channel that can have one. The mix is
// drawn with the histogram share off, so with the share on admission can refuse its last
// channels, and the test expects each enable as the share-on mix gives it.
class test_hist_mix extends test_resv_mixes;
  function new(tb_env env);
    super.new(env);
    name = "hist_mix";
    env.hist.auto_all = 1;
  endfunction

  // Evaluate the admitted channels and ch with their histograms as a trial mix
  virtual function bit expect_admitted(int ch, int admitted[$]);
    int chans[$] = admitted;
    bit ok;
    chans.push_back(ch);
    hth_m_mix_clear();
    foreach (chans[i]) begin
      int c = chans[i];
      hth_m_mix_set(c, log2n[c], raw[c], log2p[c], hop[c], 0, 0, granules[c], reserves[c],
                    hop[c] * int'(sp[c]));
      hth_m_mix_quantum(c, 2 * budget_cost(log2n[c]));
      hth_m_mix_hist(c, int'(env.hist.cfg[c] != null));
    end
    ok = hth_m_mix_eval() != 0;
    tb_log::info($sformatf("hist_mix: ch%0d beside %0d admitted channels, histogram share %0d: %s",
                           ch, admitted.size(), hth_m_mix_share(),
                           ok ? "admitted" : "refused"));
    return ok;
  endfunction
endclass

// An eight-channel mix drawn near the engine limit with the histogram share on, a histogram on
// every trace channel, every channel reserved and run without loss
class test_hist_mix_share extends tb_hist_base;
  int log2n[8];
  bit raw[8];
  int log2p[8];
  int hop[8];
  int unsigned sp[8];
  int period_cap = 12000;
  int run_cycles = 300000;

  function new(tb_env env);
    super.new(env, "hist_mix_share");
    tb_log::watchdog = 64'd8_000_000;
    env.hist.auto_all = 1;
    void'($value$plusargs("run_cycles=%d", run_cycles));
  endfunction

  // Size the drawn mix with the share on; returns A, or -1 when it is refused
  function longint evaluate();
    longint rate = 0;
    bit [7:0] mask = '0;
    foreach (sp[ch]) rate += 1_000_000 / sp[ch];
    if (rate > 950_000) return -1;
    for (int ch = 0; ch < 8; ch++) begin
      int per = hop[ch] * int'(sp[ch]);
      if (per > period_cap) return -1;
      trial_set(ch, log2n[ch], raw[ch], log2p[ch], hop[ch], 64, per);
      mask[ch] = !raw[ch];
    end
    if (!tb_hist_trial::fit(this, mask)) return -1;
    return hth_m_mix_used();
  endfunction

  // Draw channel shapes, then shorten sample periods while the model admits the mix
  function longint draw_mix(int top_log2n);
    int best_log2n[8], best_log2p[8], best_hop[8];
    bit best_raw[8];
    int unsigned best_sp[8];
    longint best = -1;
    for (int trial = 0; trial < 40 && best < longint'(ADM_LIMIT_VALUE) * 90 / 100; trial++) begin
      longint current;
      for (int ch = 0; ch < 8; ch++) begin
        int n_points;
        log2n[ch] = ch == 0 ? top_log2n : draw(6, top_log2n);
        n_points = 1 << log2n[ch];
        raw[ch] = ch == 1 ? 1 : draw(0, 3) == 0;
        log2p[ch] = draw(3, log2n[ch] < 8 ? log2n[ch] : 8);
        hop[ch] = draw(n_points / 4, n_points);
        sp[ch] = period_cap / hop[ch] < 1 ? 1 : period_cap / hop[ch];
      end
      current = evaluate();
      for (int step = 0; step < 200; step++) begin
        int ch = draw(0, 7);
        int unsigned old = sp[ch];
        int percent[4] = '{70, 85, 95, 110};
        longint seen;
        sp[ch] = old * percent[draw(0, 3)] / 100;
        if (sp[ch] < 1) sp[ch] = 1;
        seen = evaluate();
        if (seen < 0 || seen < current) sp[ch] = old;
        else current = seen;
      end
      current = evaluate();
      if (current > best) begin
        best = current;
        best_log2n = log2n;
        best_raw = raw;
        best_log2p = log2p;
        best_hop = hop;
        best_sp = sp;
      end
    end
    log2n = best_log2n;
    raw = best_raw;
    log2p = best_log2p;
    hop = best_hop;
    sp = best_sp;
    return evaluate();
  endfunction

  task automatic body();
    longint used;
    int chans[$];
    int fs = 0;
    int unsigned none[8] = '{default: 0};
    longint unsigned t0;
    bit ok;
    env.load_window(0, 0, 12, 1);
    seed(32'd4242);
    used = draw_mix(10);
    if (used < 0) begin
      tb_log::error("hist_mix_share: no mix drawn that admission gives with the share on");
      return;
    end
    tb_log::info($sformatf("hist_mix_share: drawn with N up to 1024, A %0d of %0d with the share",
                           used, ADM_LIMIT_VALUE));

    // Set up and enable all eight, each enable checked against the model
    for (int ch = 0; ch < 8; ch++) begin
      tb_setup s = make_setup(ch, log2n[ch], raw[ch], log2p[ch], hop[ch], trial_granules[ch], fs);
      fs += trial_granules[ch];
      set_stream(ch, sp[ch]);
      prepare(ch, s, trial_reserve[ch], trial_period[ch]);
      enable(ch, 1, ok);
      if (ok) chans.push_back(ch);
    end

    // Run every channel for a fixed time, then collect the records still to come
    wait_window();
    t0 = env.dig.cycle;
    env.sb.auto_poll = 0;
    foreach (chans[i]) env.dig.start(chans[i]);
    while (env.dig.cycle - t0 < run_cycles) begin
      longint unsigned sweep_start = env.dig.cycle;
      poll_rings(chans);
      env.wait_cycles(16);
      if (env.dig.cycle - sweep_start > sweep_max) sweep_max = env.dig.cycle - sweep_start;
    end
    foreach (chans[i]) env.dig.stop(chans[i]);
    foreach (chans[i]) env.dig.wait_quiet(chans[i]);
    run_streams(chans, none, 200000, "hist_mix_share");

    // No reserved frame lost, latency within L and two periods plus 4000
    foreach (chans[i]) begin
      int ch = chans[i];
      longint unsigned limit = 2 * longint'(trial_period[ch]) + 4000;
      expect_lossless(ch, "hist_mix_share");
      measure_latency(ch, 1 << log2n[ch]);
      check_latency_bound(ch, "hist_mix_share");
      tb_log::check(latency_max[ch] <= limit, $sformatf(
                    "hist_mix_share: ch%0d latency %0d cycles over %0d", ch, latency_max[ch], limit));
      tb_log::result($sformatf("hist_mix_share_latency_ch%0d", ch), $sformatf(
                     "%0d", latency_max[ch]), "cycles", $sformatf(
                     "<= L %0d and <= %0d", hth_m_adm_latency(ch), limit));
    end
    tb_log::result("hist_mix_share_used", $sformatf("%0d", used), "cycles", "<= 117964");
    foreach (chans[i]) retire(chans[i]);
  endtask
endclass

// The port kept busy by raw records with 20% write stalls: pages swap on time, nothing skipped
class test_hist_port_busy extends tb_hist_base;
  function new(tb_env env);
    super.new(env, "hist_port_busy");
    tb_log::watchdog = 64'd4_000_000;
  endfunction

  task automatic body();
    tb_setup s0, s1, s2;
    int chans[$] = '{1, 2};
    int latency_bound[3];
    int unsigned bound_fail = 0;
    longint unsigned stall_start;
    bit ok;

    // An unreserved raw channel at 75% overlap keeps the port busy beside a reserved histogram
    // channel: its records would need about one beat a cycle
    env.load_window(0, 0, 12, 1);
    trial_set(0, 10, 1, 8, 256, 56, 0);
    trial_set(1, 10, 0, 10, 1024, 16, 4096);
    trial_set(2, 6, 0, 6, 64, 1, 4096);
    hist_mask = 8'b0000_0110;
    if (!hist_trial_fit()) begin
      tb_log::error("hist_port_busy: the model refuses the mix");
      return;
    end
    // The raw channel's partition outlasts its ready queue, so it drops frames, never samples
    s0 = make_setup(0, 10, 1, 8, 256, 56, 0);
    s1 = make_setup(1, 10, 0, 10, 1024, trial_granules[1], 56);
    s2 = make_setup(2, 6, 0, 6, 64, trial_granules[2], 56 + trial_granules[1]);
    set_stream(0, 2);
    prepare(0, s0, 0, 0);
    enable(0, 1, ok);
    start_hist(1, s1, hist_set(1, 10, 4, 7, 1500, 32, 0, 16), 4, trial_reserve[1],
               trial_period[1]);
    start_hist(2, s2, hist_set(2, 6, 4, 6, 1500, 16, 16, 1), 64, trial_reserve[2],
               trial_period[2]);
    env.mem.w_stall_pct = 20;
    wait_window();
    stall_start = env.mem.stall_cycles;
    env.dig.start(0);
    env.dig.start(2, 64 + 64 * 95);
    stream_frames(1, s1, 32 * 3 + 2);
    env.dig.wait_quiet(2);
    env.dig.stop(0);
    env.dig.wait_quiet(0);
    wait_traces(1, 1000000);
    wait_traces(2, 1000000);
    expect_lossless(1, "hist_port_busy");
    expect_lossless(2, "hist_port_busy");
    measure_latency(1, 1 << 10);
    measure_latency(2, 1 << 6);
    tb_log::check(latency_max[2] <= longint'(hth_m_adm_latency(2)) + sweep_max + 400 +
                  (env.mem.stall_cycles - stall_start), $sformatf(
                  "hist_port_busy: ch2 latency %0d over L %0d plus the stalled cycles",
                  latency_max[2], hth_m_adm_latency(2)));
    tb_log::check(latency_max[1] <= longint'(hth_m_adm_latency(1)) + sweep_max + 400 +
                  (env.mem.stall_cycles - stall_start), $sformatf(
                  "hist_port_busy: latency %0d over L %0d plus the stalled cycles",
                  latency_max[1], hth_m_adm_latency(1)));
    tb_log::check(latency_max[1] <= 2 * 4096 + 4000 + (env.mem.stall_cycles - stall_start),
                  $sformatf("hist_port_busy: latency %0d over two periods plus 4000 and stalls",
                            latency_max[1]));
    begin
      bit [31:0] drops0;
      bit [31:0] samples0;
      env.read_counter(0, C_FRAME_DROPS, drops0);
      env.read_counter(0, C_SAMPLE_DROPS, samples0);
      tb_log::info($sformatf(
                   "hist_port_busy: the unreserved raw channel dropped %0d frames and %0d samples, %0d raw records read",
                   drops0, samples0, env.sb.published[0]));
    end

    // Each burst of a readout within the sweep of its 128 cells at two a clock, then 16 grants of
    // the others' 16-beat bursts and its own 16 beats; add the data of the eight bursts that can
    // be ahead of its last one and the stalled cycles
    latency_bound[1] = hth_m_adm_latency(1);
    latency_bound[2] = hth_m_adm_latency(2);
    foreach (chans[c])
    foreach (env.hist.recs[chans[c]][i]) begin
      tb_hist_rec r = env.hist.recs[chans[c]][i];
      longint unsigned bound = longint'(r.bursts) * (64 + 17 * 16) + 8 * 16 + r.stalls + 64;
      if (r.readout_cycles > bound) bound_fail++;
      if (r.readout_cycles > bound || i == 0)
        tb_log::info($sformatf(
                     "hist_port_busy: ch%0d record %0d readout %0d cycles for %0d bursts, bound %0d",
                     chans[c],
                     i,
                     r.readout_cycles,
                     r.bursts,
                     bound
                     ));
      if (!r.flags[6])
        tb_log::check(r.given == r.period, $sformatf(
                      "hist_port_busy: ch%0d record %0d holds %0d frames, PERIOD %0d", chans[c], i,
                      r.given, r.period));
    end
    tb_log::check_eq(bound_fail, 0, "hist_port_busy: readouts over their bound");
    finish_hist(1, "hist_port_busy");
    finish_hist(2, "hist_port_busy");
    env.disable_channel(0);
    tb_log::check_eq(env.hist.skipped_other[1] + env.hist.skipped_other[2], 0,
                     "hist_port_busy: frames skipped");
    hist_results("hist_port_busy", chans);
    tb_log::result("hist_port_busy_stalls", $sformatf("%0d", env.mem.stall_cycles - stall_start),
                   "cycles", "20% of write beats");
    tb_log::result("hist_port_busy_latency_ch1", $sformatf("%0d", latency_max[1]), "cycles",
                   $sformatf("<= L %0d + sweep + stalls", latency_bound[1]));
    tb_log::result("hist_port_busy_latency_ch2", $sformatf("%0d", latency_max[2]), "cycles",
                   $sformatf("<= L %0d + sweep + stalls", latency_bound[2]));
  endtask
endclass

// The largest page at PERIOD 1, and the smallest geometry
class test_hist_pages extends tb_hist_base;
  function new(tb_env env);
    super.new(env, "hist_pages");
    tb_log::watchdog = 64'd2_000_000;
  endfunction

  task automatic body();
    tb_setup s0 = make_setup(0, 10, 0, 10, 1024, 8, 0);
    tb_setup s1 = make_setup(1, 6, 0, 3, 64, 1, 8);
    int chans[$] = '{0, 1};
    env.load_window(0, 0, 10, 1);
    s0.slot_log2 = 12;
    start_hist(0, s0, hist_set(0, 10, 5, 6, 1400, 1, 0, 32), 4);
    stream_frames(0, s0, 10);
    wait_traces(0);
    finish_hist(0, "hist_pages");
    foreach (env.hist.recs[0][i]) begin
      tb_log::check_eq(env.hist.recs[0][i].beats, 4100, $sformatf(
                       "hist_pages: beats of largest record %0d", i));

      // The sweep moves at least two cells a clock while the port takes every beat
      tb_log::check(env.hist.recs[0][i].readout_cycles <= 16384 + 64, $sformatf(
                    "hist_pages: largest record %0d read out in %0d cycles, over 16,384 and 64",
                    i, env.hist.recs[0][i].readout_cycles));
    end

    // The smallest geometry on the granule the largest page has released
    start_hist(1, s1, hist_set(1, 3, 4, 5, 1800, 1, 0, 1), 8);
    stream_frames(1, s1, 40);
    wait_traces(1);
    finish_hist(1, "hist_pages");
    foreach (env.hist.recs[1][i])
      tb_log::check_eq(env.hist.recs[1][i].beats, 20, $sformatf(
                       "hist_pages: beats of smallest record %0d", i));
    hist_results("hist_pages", chans);
  endtask
endclass

// FLOOR and STEP that place points below the first row and above the last
class test_hist_floor_step extends tb_hist_base;
  function new(tb_env env);
    super.new(env, "hist_floor_step");
    tb_log::watchdog = 64'd2_000_000;
  endfunction

  task automatic body();
    tb_setup s0 = make_setup(0, 8, 0, 7, 256, 4, 0);
    tb_setup s1 = make_setup(1, 9, 0, 6, 256, 4, 4);
    tb_setup s2 = make_setup(2, 8, 0, 5, 128, 4, 8);
    int chans[$] = '{0, 1, 2};
    env.load_window(0, 0, 10, 1);
    s0.detector = 1;
    start_hist(0, s0, hist_set(0, 7, 4, 5, 4000, 3, 0, 2), 2);
    start_hist(1, s1, hist_set(1, 6, 8, 15, 65535, 2, 2, 16), 2);
    start_hist(2, s2, hist_set(2, 5, 6, 0, 3500, 4, 18, 2), 2);

    // A tone over low noise gives levels far below and far above the rows
    env.dig.cfg[0].pattern = PAT_TONE;
    env.dig.cfg[2].pattern = PAT_TONE;
    env.dig.cfg[2].amplitude = 12000;
    fork
      stream_frames(0, s0, 24);
      stream_frames(1, s1, 16);
      stream_frames(2, s2, 24);
    join
    for (int ch = 0; ch < 3; ch++) wait_traces(ch);
    for (int ch = 0; ch < 3; ch++) finish_hist(ch, "hist_floor_step");
    for (int ch = 0; ch < 3; ch++)
      tb_log::info($sformatf(
                   "hist_floor_step ch%0d: %0d points below FLOOR, %0d above the last row",
                   ch,
                   env.hist.below_floor[ch],
                   env.hist.above_top[ch]
                   ));
    tb_log::check(env.hist.below_floor[0] != 0 && env.hist.above_top[0] != 0,
                  "hist_floor_step: ch0 has points both below FLOOR and above the last row");
    tb_log::check(env.hist.below_floor[1] != 0, "hist_floor_step: ch1 has points below FLOOR");
    tb_log::check(env.hist.below_floor[2] != 0 && env.hist.above_top[2] != 0,
                  "hist_floor_step: ch2 has points both below FLOOR and above the last row");
    hist_results("hist_floor_step", chans);
  endtask
endclass

// Geometry commits at a period's end and inside one, a PERIOD-only commit, HIST_EN off and on
class test_hist_geometry extends tb_hist_base;
  function new(tb_env env);
    super.new(env, "hist_geometry");
    tb_log::watchdog = 64'd2_000_000;
  endfunction

  task automatic body();
    tb_setup s = make_setup(0, 8, 0, 6, 256, 4, 0);
    int chans[$] = '{0};
    bit [31:0] status;
    bit [31:0] events;
    int n;
    tb_hist_set h = hist_set(0, 6, 4, 6, 1500, 4, 0, 4);
    env.load_window(0, 0, 10, 1);

    // The slot holds the largest geometry of the test, 64 columns of 32 rows
    h.slot_log2 = 13;
    start_hist(0, s, h, 4);

    // Eight frames are two whole periods, so the commit lands on the frame that would swap
    stream_frames(0, s, 8);
    wait_traces(0);
    hist_commit(0, no_offsets, no_values, hist_cfg_word(1, 5, 5, 1400), 4);
    stream_frames(0, s, 6);
    wait_traces(0);
    wait_hist(0, 2);
    n = env.hist.recs[0].size();
    tb_log::check(n >= 2 && env.hist.recs[0][1].last == 7 && !env.hist.recs[0][1].flags[5],
                  "hist_geometry: the page closed on the period's last frame is not ended early");

    // Two frames into a period: ended early
    hist_commit(0, '{C_DET_CFG}, '{det_cfg_word(5, 0, 0, 0)}, hist_cfg_word(1, 5, 5, 1400), 4);
    stream_frames(0, s, 7);
    wait_traces(0);
    wait_hist(0, 4);
    begin
      bit found = 0;
      foreach (env.hist.recs[0][i])
        if (env.hist.recs[0][i].last == 13) begin
          found = 1;
          tb_log::check(env.hist.recs[0][i].flags[5], $sformatf(
                        "hist_geometry: the page closed after %0d frames is not ended early",
                        env.hist.recs[0][i].given));
        end
      tb_log::check(found, "hist_geometry: no record ends at frame 13, the commit's boundary");
    end

    // PERIOD only: no close, no clearing
    hist_commit(0, no_offsets, no_values, hist_cfg_word(1, 5, 5, 1400), 3);
    stream_frames(0, s, 9);
    wait_traces(0);

    // HIST_EN off closes a final record and holds HIST_BUSY until it is written
    hist_commit(0, no_offsets, no_values, hist_cfg_word(0, 5, 5, 1400), 3);
    stream_frames(0, s, 4);
    wait_traces(0);
    begin
      longint unsigned waited;
      env.hist.wait_final(0, 200000, waited);
      env.ch_read(0, C_EVENTS, events);
      tb_log::check(events[EV_HIST_FREE], "hist_geometry: no HIST_FREE after HIST_EN off");
      env.apb.wr(ch_addr(0, C_EVENTS), 32'd1 << EV_HIST_FREE);
    end

    // HIST_EN on again clears both pages and starts on page 0
    hist_commit(0, no_offsets, no_values, hist_cfg_word(1, 4, 6, 1600), 2);
    stream_frames(0, s, 8);
    wait_traces(0);
    finish_hist(0, "hist_geometry");
    hist_results("hist_geometry", chans);
  endtask
endclass

// A second histogram commit held while a geometry change waits for its first frame at the unit
class test_hist_commit_hold extends tb_hist_base;
  function new(tb_env env);
    super.new(env, "hist_commit_hold");
    tb_log::watchdog = 64'd2_000_000;
  endfunction

  task automatic body();
    tb_setup s = make_setup(0, 10, 0, 6, 1024, 8, 0);
    int chans[$] = '{0};
    tb_cfg_event e = new();
    bit [31:0] status;
    bit err;
    int unsigned at;
    env.load_window(0, 0, 10, 1);
    start_hist(0, s, hist_set(0, 6, 4, 6, 1500, 4, 0, 1), 4);
    stream_frames(0, s, 6);
    wait_traces(0);

    // A changes FLOOR; it is taken by the next frame start, frame 6
    hist_commit(0, no_offsets, no_values, hist_cfg_word(1, 4, 6, 1400), 4);
    stream_frames(0, s, 1);

    // Frame 6 has completed but not reached the unit, so B (STEP) waits past frame 7's start
    at = env.sb.track[0].stream_len() + 1024;
    env.apb.write_check(ch_addr(0, C_HIST_CFG), hist_cfg_word(1, 4, 5, 1400), 0, "HIST_CFG");
    e.offsets.push_back(C_HIST_CFG);
    e.values.push_back(hist_cfg_word(1, 4, 5, 1400));
    env.apb.write(ch_addr(0, C_CTRL), 32'h3, err);
    tb_log::check(!err, "hist_commit_hold: the second commit refused");
    e.at = at;
    e.commit = 1;
    env.sb.track[0].events.push_back(e);
    env.hist.queue_commit(0, hist_cfg_word(1, 4, 5, 1400), 4);

    // Frame 7 starts with B still pending
    env.dig.start(0, 1024);
    env.wait_cycles(200);
    env.ch_status(0, status);
    tb_log::check(status[ST_COMMIT_PENDING], $sformatf(
                  "hist_commit_hold: STATUS 0x%0h, the second commit not pending in frame 7", status));
    env.ch_read(0, C_CTRL, status);
    tb_log::check(status[CTRL_COMMIT], "hist_commit_hold: CTRL.COMMIT reads 0 in frame 7");
    env.dig.wait_quiet(0);

    // Frame 8's start takes B, since frame 6 has reached the unit by then
    env.dig.start(0, 1024);
    env.wait_cycles(200);
    env.ch_status(0, status);
    tb_log::check(!status[ST_COMMIT_PENDING], $sformatf(
                  "hist_commit_hold: STATUS 0x%0h, the second commit still pending in frame 8",
                  status));
    env.dig.wait_quiet(0);
    stream_frames(0, s, 8);
    wait_traces(0);
    finish_hist(0, "hist_commit_hold");
    hist_results("hist_commit_hold", chans);
  endtask
endclass

// A geometry commit while the previous page is read out
class test_hist_commit_readout extends tb_hist_base;
  function new(tb_env env);
    super.new(env, "hist_commit_readout");
    tb_log::watchdog = 64'd2_000_000;
  endfunction

  task automatic body();
    tb_setup s = make_setup(0, 10, 0, 10, 1024, 8, 0);
    int chans[$] = '{0};
    bit seen;
    s.slot_log2 = 12;
    env.load_window(0, 0, 10, 1);
    start_hist(0, s, hist_set(0, 10, 5, 6, 1400, 2, 0, 32), 1);
    start_readout(0, s, 2, 24, seen);
    tb_log::check(seen, "hist_commit_readout: no readout began");
    hist_commit(0, no_offsets, no_values, hist_cfg_word(1, 4, 7, 1200), 2);
    tb_log::check(hist_busy_bursts(0) != 0 || env.hist.records[0] == 0,
                  "hist_commit_readout: the readout was over before the commit");
    stream_frames(0, s, 6);
    wait_traces(0);
    finish_hist(0, "hist_commit_readout");
    hist_results("hist_commit_readout", chans);
  endtask
endclass

// Disable during the readout of the largest page: drain in bound, overlapping enables refused
class test_hist_disable_readout extends tb_hist_base;
  function new(tb_env env);
    super.new(env, "hist_disable_readout");
    tb_log::watchdog = 64'd2_000_000;
  endfunction

  task automatic body();
    tb_setup s0 = make_setup(0, 10, 0, 10, 1024, 8, 0);
    tb_setup s1 = make_setup(1, 8, 0, 6, 256, 4, 8);
    int chans[$] = '{0, 1};
    bit seen;
    bit err;
    bit [31:0] status;
    bit [31:0] events;
    longint unsigned t_disable, t_drained = 0, t_free = 0;
    longint unsigned stall_start;
    int unsigned refusals = 0;
    s0.slot_log2 = 12;
    env.load_window(0, 0, 10, 1);
    start_hist(0, s0, hist_set(0, 10, 5, 6, 1400, 1, 0, 32), 2);
    start_readout(0, s0, 1, 12, seen);
    tb_log::check(seen, "hist_disable_readout: no readout began");

    // Channel 1 waits, prepared, with a partition inside channel 0's
    env.hist.setup(1, hist_set(1, 6, 4, 6, 1500, 2, 5, 2));
    set_stream(1, 2);
    prepare(1, s1, 0, 0);

    // Disable during the readout
    env.dig.stop(0);
    env.dig.wait_quiet(0);
    stall_start = env.mem.stall_cycles;
    env.apb.wr(ch_addr(0, C_CTRL), 32'h0);
    t_disable = env.dig.cycle;
    env.hist.expect_final(0);
    hth_m_disable(0);
    forever begin
      env.sb.check_ring(0);
      env.hist.check_ring(0);
      env.ch_status(0, status);
      if (!status[ST_DRAINING] && t_drained == 0) t_drained = env.dig.cycle;
      if (!status[ST_HIST_BUSY]) begin
        t_free = env.dig.cycle;
        break;
      end

      // Both enables are refused while HIST_BUSY holds the partition
      if (!status[ST_DRAINING]) begin
        env.apb.write(ch_addr(0, C_CTRL), 32'h1, err);
        tb_log::check(err, "hist_disable_readout: ch0 enabled while HIST_BUSY");
        env.apb.write(ch_addr(1, C_CTRL), 32'h1, err);
        tb_log::check(err, "hist_disable_readout: ch1 enabled on a held partition");
        env.ch_read(1, C_EVENTS, events);
        tb_log::check(events[EV_CFG_ERR], "hist_disable_readout: ch1 refusal without CFG_ERR");
        env.apb.wr(ch_addr(1, C_EVENTS), 32'd1 << EV_CFG_ERR);
        env.apb.write(ch_addr(0, C_HIST_PART), hist_part_word(0, 32), err);
        tb_log::check(err, "hist_disable_readout: static histogram write while HIST_BUSY");
        refusals++;
      end
      if (env.dig.cycle - t_disable > 400000) break;
      env.wait_cycles(200);
    end
    tb_log::check(t_drained != 0 && t_drained - t_disable <= 32768 + env.mem.stall_cycles -
                  stall_start + 400, $sformatf(
                  "hist_disable_readout: draining took %0d cycles", t_drained - t_disable));
    tb_log::check(t_free != 0, "hist_disable_readout: HIST_BUSY never cleared");
    tb_log::check(refusals != 0, "hist_disable_readout: no enable tried while HIST_BUSY");
    hth_m_drained(0);
    env.sb.active[0] = 0;
    env.hist.check_ring(0);
    tb_log::check(env.hist.final_seen[0], "hist_disable_readout: no final record");
    env.ch_read(0, C_EVENTS, events);
    tb_log::check(events[EV_HIST_FREE], "hist_disable_readout: no HIST_FREE");
    check_hist_counters(0, "hist_disable_readout");
    env.hist.stop(0);

    // Now the overlapping enable passes, and its first record starts from zero
    begin
      bit ok;
      enable(1, 1, ok);
    end
    stream_frames(1, s1, 10);
    wait_traces(1);
    finish_hist(1, "hist_disable_readout");
    tb_log::result("hist_disable_drain", $sformatf("%0d", t_drained - t_disable), "cycles",
                   "<= 32768 + stalled cycles");
    tb_log::result("hist_disable_busy", $sformatf("%0d", t_free - t_disable), "cycles", "none set");
    hist_results("hist_disable_readout", chans);
  endtask
endclass

// A full histogram ring drops whole records and still clears their pages
class test_hist_ring_full extends tb_hist_base;
  function new(tb_env env);
    super.new(env, "hist_ring_full");
    tb_log::watchdog = 64'd2_000_000;
  endfunction

  task automatic body();
    tb_setup s = make_setup(0, 8, 0, 6, 256, 4, 0);
    tb_hist_set h = hist_set(0, 6, 4, 6, 1500, 1, 0, 1);
    int chans[$] = '{0};
    bit [31:0] drops;
    int unsigned given = 0;
    h.slot_count = 2;
    env.load_window(0, 0, 10, 1);
    start_hist(0, s, h, 4);
    env.hist.auto_poll = 0;
    env.hist.gaps_allowed[0] = 1;
    stream_frames(0, s, 12);
    wait_traces(0);
    env.wait_cycles(5000);
    env.read_counter(0, C_HIST_DROPS, drops);
    tb_log::check(drops != 0, "hist_ring_full: no record dropped on a full ring");
    drops_expected[0] = drops;
    env.hist.auto_poll = 1;
    stream_frames(0, s, 10);
    wait_traces(0);

    // Read every record but the active page's, so the final record finds a free slot
    begin
      int unsigned waited = 0;
      while (env.hist.prev_last[0] + 2 < longint'(env.sb.track[0].seq) && waited < 100000) begin
        env.hist.check_ring(0);
        env.wait_cycles(50);
        waited += 50;
      end
    end
    finish_hist(0, "hist_ring_full");
    foreach (env.hist.recs[0][i]) given += env.hist.recs[0][i].given;
    tb_log::info($sformatf("hist_ring_full: %0d records dropped, %0d read with %0d frames, %0d frames in gaps",
                           drops, env.hist.records[0], given, env.hist.gaps[0]));
    tb_log::check(env.hist.gaps[0] != 0, "hist_ring_full: no gap in the frames after the drops");
    hist_results("hist_ring_full", chans);
  endtask
endclass

// SLVERR and DECERR on histogram bursts: counted, and the records still complete
class test_hist_axi_error extends tb_hist_base;
  function new(tb_env env);
    super.new(env, "hist_axi_error");
    tb_log::watchdog = 64'd2_000_000;
  endfunction

  task automatic body();
    tb_setup s = make_setup(0, 8, 0, 6, 256, 4, 0);
    tb_hist_set h = hist_set(0, 6, 5, 6, 1500, 2, 0, 2);
    int chans[$] = '{0};
    bit [31:0] events;
    env.load_window(0, 0, 10, 1);
    start_hist(0, s, h, 4);
    env.mem.fail_in(h.ring_base, longint'(h.slot_count) << h.slot_log2, 2'b10, 1);
    stream_frames(0, s, 8);
    wait_traces(0);
    wait_hist(0, 3);
    env.mem.fail_in(h.ring_base, longint'(h.slot_count) << h.slot_log2, 2'b11, 1);
    stream_frames(0, s, 8);
    wait_traces(0);
    finish_hist(0, "hist_axi_error");
    expect_counter(0, C_AXI_ERRORS, env.mem.errors_sent[0], "AXI_ERRORS");
    tb_log::check_eq(env.mem.errors_sent_total, 2, "hist_axi_error: error responses sent");
    env.ch_read(0, C_EVENTS, events);
    tb_log::check(events[EV_AXI_ERR], "hist_axi_error: no AXI_ERR event");
    hist_results("hist_axi_error", chans);
  endtask
endclass

// Reset during a readout, then enables on those granules start from zero
class test_hist_reset extends tb_hist_base;
  function new(tb_env env);
    super.new(env, "hist_reset");
    tb_log::watchdog = 64'd2_000_000;
  endfunction

  task automatic body();
    tb_setup s0 = make_setup(0, 10, 0, 10, 1024, 8, 0);
    tb_setup s1 = make_setup(1, 8, 0, 6, 256, 4, 8);
    int chans[$] = '{0, 1};
    bit seen;
    s0.slot_log2 = 12;
    env.load_window(0, 0, 10, 1);
    start_hist(0, s0, hist_set(0, 10, 5, 6, 1400, 1, 0, 32), 2);
    start_readout(0, s0, 1, 12, seen);
    tb_log::check(seen, "hist_reset: no readout began");
    env.wait_cycles(300);
    tb_log::info("hist_reset: reset during the readout");
    env.reset();
    env.load_window(0, 0, 10, 1);

    // The same channel and granules after the reset
    s0 = make_setup(0, 10, 0, 10, 1024, 8, 0);
    s0.slot_log2 = 12;
    start_hist(0, s0, hist_set(0, 10, 5, 6, 1400, 1, 0, 32), 2);
    stream_frames(0, s0, 14);
    wait_traces(0);
    finish_hist(0, "hist_reset");
    tb_log::check(env.hist.counted_total[0] != 0, "hist_reset: no frame counted after the reset");

    // Another channel on granules that channel 0 has released
    start_hist(1, s1, hist_set(1, 6, 4, 6, 1500, 2, 3, 1), 4);
    stream_frames(1, s1, 10);
    wait_traces(1);
    finish_hist(1, "hist_reset");
    hist_results("hist_reset", chans);
  endtask
endclass

// Admission with the histogram share: the raw 8192-point limit unchanged with histograms off,
// and a histogram-on commit refused at that limit
class test_hist_admission extends tb_hist_base;
  function new(tb_env env);
    super.new(env, "hist_admission");
    tb_log::watchdog = 64'd1_000_000;
  endfunction

  // Smallest PERIOD, in cycles, that the model admits for the raw channel beside the trial mix
  function int smallest_period(int from, output int res);
    for (int per = from; per <= from + 20000; per++) begin
      trial_set(0, 13, 1, 8, 4096, 64, per);
      if (trial_fit()) begin
        res = trial_reserve[0];
        return per;
      end
    end
    return -1;
  endfunction

  task automatic body();
    tb_setup s0 = make_setup(0, 13, 1, 8, 4096, 32, 0);
    tb_setup s1 = make_setup(1, 13, 0, 10, 8192, 16, 32);
    int per, res;
    bit ok;
    bit err;
    bit [31:0] value;
    bit [31:0] events;
    s0.slot_log2 = 17;
    s1.slot_log2 = 12;

    // Histograms off: a raw 8192-point channel alone at its smallest PERIOD and one below
    per = smallest_period(26000, res);
    tb_log::info($sformatf("hist_admission: raw 8192 alone, smallest PERIOD %0d with RESERVE %0d",
                           per, res));
    tb_log::check_eq(per, 26433, "hist_admission: smallest PERIOD of a raw 8192-point channel");
    tb_log::result("hist_admission_raw8192_period", $sformatf("%0d", per), "cycles", "26433");
    s0.fs_count = trial_granules[0];
    prepare(0, s0, res, per - 1);
    enable(0, 0, ok);
    prepare(0, s0, res, per);
    enable(0, 1, ok);
    env.disable_channel(0);

    // Beside an 8192-point trace channel whose histogram is off, at the pair's smallest PERIOD
    trial_set(1, 13, 0, 10, 8192, 16, 0);
    per = smallest_period(26000, res);
    tb_log::info($sformatf("hist_admission: raw 8192 beside a trace channel, smallest PERIOD %0d",
                           per));
    s0.fs_count = trial_granules[0];
    env.hist.setup(1, hist_set(1, 10, 4, 6, 1500, 2, 0, 16));
    env.ch_write(1, C_HIST_CFG, hist_cfg_word(0, 4, 6, 1500));
    env.hist.shadow_cfg[1] = hist_cfg_word(0, 4, 6, 1500);
    set_stream(1, 2);
    prepare(1, s1, 0, 0);
    enable(1, 1, ok);
    prepare(0, s0, res, per);
    enable(0, 1, ok);

    // The histogram-on commit would put the share on at the raw channel's latency limit
    env.apb.write(ch_addr(1, C_HIST_CFG), hist_cfg_word(1, 4, 6, 1500), err);
    tb_log::check(!err, "hist_admission: shadow HIST_CFG write refused");
    env.apb.write(ch_addr(1, C_CTRL), 32'h3, err);
    env.ch_read(1, C_EVENTS, events);
    tb_log::check(err && events[EV_ADM_REFUSED], $sformatf(
                  "hist_admission: histogram-on commit at the raw limit: PSLVERR %0d ADM_REFUSED %0d",
                  err, events[EV_ADM_REFUSED]));
    env.ch_read(1, C_COMMITTED + 8'h18, value);
    tb_log::check(!value[0], "hist_admission: HIST_EN committed after a refused commit");
    env.ch_status(1, value);
    tb_log::check(!value[ST_COMMIT_PENDING], "hist_admission: commit pending after a refusal");
    env.apb.wr(ch_addr(1, C_EVENTS), 32'h7FFF);
    check_adm_regs("hist_admission: after the refused commit");

    // With the raw channel gone the same commit is admitted
    env.hist.stop(1);
    env.disable_channel(0);
    // The channel streams nothing, so the accepted commit stays pending until its disable
    env.apb.write(ch_addr(1, C_CTRL), 32'h3, err);
    tb_log::check(!err, "hist_admission: histogram-on commit refused with the raw channel gone");
    env.ch_status(1, value);
    tb_log::check(value[ST_COMMIT_PENDING], $sformatf(
                  "hist_admission: ch1 STATUS 0x%0h, no commit pending after an accepted commit",
                  value));
    env.apb.wr(ch_addr(1, C_CTRL), 32'h0);
    env.wait_cycles(40000);
    env.ch_status(1, value);
    tb_log::check(!value[ST_DRAINING], $sformatf(
                  "hist_admission: ch1 STATUS 0x%0h after its disable", value));
  endtask
endclass

// Reset values, field masks, refusals, W1C and IRQ_EN of the histogram registers and events
class test_hist_registers extends tb_hist_base;
  function new(tb_env env);
    super.new(env, "hist_registers");
    tb_log::watchdog = 64'd1_000_000;
  endfunction

  task automatic expect_rw(int ch, bit [7:0] offset, bit [31:0] mask, string what);
    env.apb.write_check(ch_addr(ch, offset), 32'hFFFF_FFFF, 0, what);
    env.apb.read_check(ch_addr(ch, offset), mask, '1, {what, " all ones"});
    env.apb.write_check(ch_addr(ch, offset), 32'h0, 0, what);
    env.apb.read_check(ch_addr(ch, offset), 0, '1, {what, " zero"});
  endtask

  // A commit or enable refused with CFG_ERR, and the event cleared again
  task automatic expect_refused(int ch, bit [31:0] ctrl, string what);
    bit err;
    bit [31:0] events;
    bit [31:0] status;
    env.apb.write(ch_addr(ch, C_CTRL), ctrl, err);
    env.ch_read(ch, C_EVENTS, events);
    env.ch_status(ch, status);
    tb_log::check(err && events[EV_CFG_ERR], $sformatf(
                  "hist_registers ch%0d: %s: PSLVERR %0d CFG_ERR %0d", ch, what, err,
                  events[EV_CFG_ERR]));
    tb_log::check(!status[ST_ENABLED] || ctrl == 32'h3, $sformatf(
                  "hist_registers ch%0d: %s: enabled", ch, what));
    env.apb.wr(ch_addr(ch, C_EVENTS), 32'h7FFF);
  endtask

  // Write a histogram set and commit it on a disabled channel, expecting the outcome
  task automatic commit_set(int ch, bit [31:0] cfg_value, int period_value, bit refuse, string what);
    bit err;
    env.apb.wr(ch_addr(ch, C_HIST_CFG), cfg_value);
    env.apb.wr(ch_addr(ch, C_HIST_PERIOD), period_value);
    if (refuse) expect_refused(ch, 32'h2, what);
    else begin
      env.apb.write(ch_addr(ch, C_CTRL), 32'h2, err);
      tb_log::check(!err, $sformatf("hist_registers ch%0d: %s refused", ch, what));
    end
  endtask

  task automatic body();
    bit [31:0] value;
    bit err;
    tb_setup s = make_setup(2, 8, 0, 6, 256, 4, 0);
    tb_setup s3 = make_setup(3, 8, 0, 6, 256, 4, 8);
    bit [7:0] read_only[4] = '{C_HIST_SKIPS, C_HIST_PROD_IDX, C_HIST_RECORDS, C_HIST_DROPS};
    bit ok;
    env.load_window(0, 0, 10, 1);

    // Reset values
    for (int ch = 0; ch < 8; ch++) begin
      env.apb.read_check(ch_addr(ch, C_HIST_PART), 0, '1, "HIST_PART after reset");
      env.apb.read_check(ch_addr(ch, C_HIST_RING_BASE), 0, '1, "HIST_RING_BASE after reset");
      env.apb.read_check(ch_addr(ch, C_HIST_RING_CFG), 0, '1, "HIST_RING_CFG after reset");
      env.apb.read_check(ch_addr(ch, C_HIST_CFG), HIST_CFG_RESET, '1, "HIST_CFG after reset");
      env.apb.read_check(ch_addr(ch, C_HIST_PERIOD), HIST_PERIOD_RESET, '1,
                         "HIST_PERIOD after reset");
      env.apb.read_check(ch_addr(ch, C_COMMITTED + 8'h18), HIST_CFG_RESET, '1,
                         "committed HIST_CFG after reset");
      env.apb.read_check(ch_addr(ch, C_COMMITTED + 8'h1C), HIST_PERIOD_RESET, '1,
                         "committed HIST_PERIOD after reset");
      env.apb.read_check(ch_addr(ch, C_HIST_SKIPS), 0, '1, "HIST_SKIPS after reset");
      env.apb.read_check(ch_addr(ch, C_HIST_PROD_IDX), 0, '1, "HIST_PROD_IDX after reset");
      env.apb.read_check(ch_addr(ch, C_HIST_CONS_IDX), 0, '1, "HIST_CONS_IDX after reset");
      env.apb.read_check(ch_addr(ch, C_HIST_RECORDS), 0, '1, "HIST_RECORDS after reset");
      env.apb.read_check(ch_addr(ch, C_HIST_DROPS), 0, '1, "HIST_DROPS after reset");
    end

    // Field masks of the read-write registers, and read-only ones left alone
    expect_rw(0, C_HIST_PART, 32'h0000_3F1F, "HIST_PART");
    expect_rw(0, C_HIST_RING_BASE, 32'hFFFF_FFFF, "HIST_RING_BASE");
    expect_rw(0, C_HIST_RING_CFG, 32'hFFFF_001F, "HIST_RING_CFG");
    expect_rw(0, C_HIST_CFG, 32'hFFFF_0FF1, "HIST_CFG");
    expect_rw(0, C_HIST_PERIOD, 32'h0000_FFFF, "HIST_PERIOD");
    expect_rw(0, C_HIST_CONS_IDX, 32'h0000_FFFF, "HIST_CONS_IDX");
    foreach (read_only[i]) begin
      env.apb.write_check(ch_addr(1, read_only[i]), 32'hFFFF_FFFF, 0, "read-only histogram register");
      env.apb.read_check(ch_addr(1, read_only[i]), 0, '1, "read-only histogram register after a write");
    end
    env.apb.read_check(ch_addr(1, C_COMMITTED + 8'h18), HIST_CFG_RESET, '1,
                       "committed HIST_CFG after a write");
    env.apb.wr(ch_addr(0, C_HIST_CFG), HIST_CFG_RESET);
    env.apb.wr(ch_addr(0, C_HIST_PERIOD), 1);

    // Commit checks of a histogram set on a disabled channel
    env.hist.setup(2, hist_set(2, 6, 4, 6, 1500, 2, 0, 1));
    prepare(2, s, 0, 0);
    commit_set(2, hist_cfg_word(1, 3, 6, 1500), 2, 1, "LOG2R 3");
    commit_set(2, hist_cfg_word(1, 9, 6, 1500), 2, 1, "LOG2R 9");
    commit_set(2, hist_cfg_word(1, 4, 6, 1500), 0, 1, "PERIOD 0");
    env.apb.wr(ch_addr(2, C_FFT_CFG), fft_cfg_word(8, 1, 0, 0));
    commit_set(2, hist_cfg_word(1, 4, 6, 1500), 2, 1, "RAW with HIST_EN");
    env.apb.wr(ch_addr(2, C_FFT_CFG), fft_cfg_word(12, 0, 0, 0));
    env.apb.wr(ch_addr(2, C_DET_CFG), det_cfg_word(11, 0, 0, 0));
    commit_set(2, hist_cfg_word(1, 4, 6, 1500), 2, 1, "LOG2P 11 with HIST_EN");
    env.apb.wr(ch_addr(2, C_FFT_CFG), s.fft_cfg());
    env.apb.wr(ch_addr(2, C_DET_CFG), s.det_cfg());
    commit_set(2, hist_cfg_word(1, 4, 6, 1500), 2, 0, "valid set");

    // Enable checks of the static histogram fields
    env.apb.wr(ch_addr(2, C_HIST_PART), hist_part_word(0, 0));
    expect_refused(2, 32'h1, "HIST_PART COUNT 0");
    env.apb.wr(ch_addr(2, C_HIST_PART), hist_part_word(31, 2));
    expect_refused(2, 32'h1, "HIST_PART past granule 32");
    env.apb.wr(ch_addr(2, C_HIST_PART), hist_part_word(0, 1));
    env.apb.wr(ch_addr(2, C_HIST_RING_BASE), 32'hC200_0020);
    expect_refused(2, 32'h1, "HIST_RING_BASE not a multiple of 64");
    env.apb.wr(ch_addr(2, C_HIST_RING_BASE), 32'hC200_0000);
    env.apb.wr(ch_addr(2, C_HIST_RING_CFG), ring_cfg_word(5, 8));
    expect_refused(2, 32'h1, "histogram SLOT_LOG2 5");
    env.apb.wr(ch_addr(2, C_HIST_RING_CFG), ring_cfg_word(21, 8));
    expect_refused(2, 32'h1, "histogram SLOT_LOG2 21");
    env.apb.wr(ch_addr(2, C_HIST_RING_CFG), ring_cfg_word(11, 1));
    expect_refused(2, 32'h1, "histogram SLOT_COUNT 1");
    env.apb.wr(ch_addr(2, C_HIST_RING_CFG), ring_cfg_word(10, 8));
    expect_refused(2, 32'h1, "histogram slot smaller than the record");
    env.apb.wr(ch_addr(2, C_HIST_RING_BASE), 32'hFFFF_C000);
    env.apb.wr(ch_addr(2, C_HIST_RING_CFG), ring_cfg_word(11, 8));
    expect_refused(2, 32'h1, "histogram ring past 2^32");
    env.apb.wr(ch_addr(2, C_HIST_RING_BASE), 32'hC200_0000);
    env.apb.wr(ch_addr(2, C_HIST_RING_CFG), ring_cfg_word(13, 8));
    env.apb.wr(ch_addr(2, C_HIST_CFG), hist_cfg_word(1, 5, 6, 1500));
    env.apb.wr(ch_addr(2, C_CTRL), 32'h2);
    expect_refused(2, 32'h1, "W x R over 1024 x COUNT");
    env.apb.wr(ch_addr(2, C_HIST_CFG), hist_cfg_word(1, 4, 6, 1500));
    env.apb.wr(ch_addr(2, C_CTRL), 32'h2);

    // A valid enable, then static and pending-commit refusals on the enabled channel
    env.hist.setup(2, hist_set(2, 6, 4, 6, 1500, 2, 0, 1));
    enable(2, 1, ok);
    env.apb.write(ch_addr(2, C_HIST_PART), hist_part_word(1, 1), err);
    tb_log::check(err, "hist_registers: HIST_PART written on an enabled channel");
    env.apb.write(ch_addr(2, C_HIST_RING_CFG), ring_cfg_word(12, 8), err);
    tb_log::check(err, "hist_registers: HIST_RING_CFG written on an enabled channel");
    env.apb.write(ch_addr(2, C_HIST_RING_BASE), 32'hC300_0000, err);
    tb_log::check(err, "hist_registers: HIST_RING_BASE written on an enabled channel");
    env.apb.write(ch_addr(2, C_HIST_PERIOD), 3, err);
    tb_log::check(!err, "hist_registers: HIST_PERIOD shadow write refused");
    env.apb.write(ch_addr(2, C_CTRL), 32'h3, err);
    tb_log::check(!err, "hist_registers: PERIOD commit refused");
    env.apb.write(ch_addr(2, C_HIST_CFG), hist_cfg_word(1, 4, 7, 1500), err);
    tb_log::check(err, "hist_registers: HIST_CFG written while a commit is pending");
    env.hist.queue_commit(2, hist_cfg_word(1, 4, 6, 1500), 3);
    begin
      tb_cfg_event e = new();
      e.at = env.sb.track[2].stream_len();
      e.offsets.push_back(C_HIST_PERIOD);
      e.values.push_back(3);
      e.commit = 1;
      env.sb.track[2].events.push_back(e);
    end

    // An overlapping partition is refused beside an enabled histogram and allowed with HIST_EN 0
    env.hist.setup(3, hist_set(3, 6, 4, 6, 1500, 2, 0, 1));
    prepare(3, s3, 0, 0);
    expect_refused(3, 32'h1, "histogram partition overlapping an enabled one");
    env.ch_write(3, C_HIST_CFG, hist_cfg_word(0, 4, 6, 1500));
    void'(hth_m_commit(3));
    env.apb.wr(ch_addr(3, C_CTRL), 32'h2);
    env.hist.shadow_cfg[3] = hist_cfg_word(0, 4, 6, 1500);
    enable(3, 1, ok);
    tb_log::check(ok, "hist_registers: overlapping partition refused with HIST_EN 0");

    // Events: HIST_DONE and the interrupt, W1C, IRQ_EN
    env.apb.wr(ch_addr(2, C_IRQ_EN), 32'h0);
    env.apb.wr(ch_addr(2, C_EVENTS), 32'h7FFF);
    stream_frames(2, s, 8);
    wait_traces(2);
    wait_hist(2, 1);
    env.ch_read(2, C_EVENTS, value);
    tb_log::check(value[EV_HIST_DONE], "hist_registers: HIST_DONE not set by a record");
    tb_log::check(!env.ctl.irq, "hist_registers: o_irq high with IRQ_EN 0");
    env.apb.wr(ch_addr(2, C_IRQ_EN), 32'd1 << EV_HIST_DONE);
    env.wait_cycles(4);
    tb_log::check(env.ctl.irq, "hist_registers: o_irq low with HIST_DONE enabled");
    env.apb.read_check(R_IRQ_STATUS, 32'd1 << 2, 32'h0000_00FF, "IRQ_STATUS with HIST_DONE");
    env.apb.wr(ch_addr(2, C_EVENTS), 32'd1 << EV_HIST_DONE);
    env.ch_read(2, C_EVENTS, value);
    tb_log::check(!value[EV_HIST_DONE], "hist_registers: HIST_DONE not cleared by W1C");
    env.wait_cycles(4);
    tb_log::check(!env.ctl.irq, "hist_registers: o_irq high after W1C");
    env.apb.wr(ch_addr(2, C_IRQ_EN), 32'hFFFF_FFFF);
    env.apb.read_check(ch_addr(2, C_IRQ_EN), 32'h0000_FFFF, '1, "IRQ_EN all ones");
    env.apb.wr(ch_addr(2, C_IRQ_EN), 32'd1 << EV_HIST_FREE);
    env.disable_channel(2);
    begin
      longint unsigned waited;
      env.hist.wait_final(2, 200000, waited);
    end
    env.ch_read(2, C_EVENTS, value);
    tb_log::check(value[EV_HIST_FREE], "hist_registers: HIST_FREE not set");
    env.wait_cycles(4);
    tb_log::check(env.ctl.irq, "hist_registers: o_irq low with HIST_FREE enabled");
    check_hist_counters(2, "hist_registers");
    env.apb.wr(ch_addr(2, C_EVENTS), 32'h7FFF);
    env.apb.wr(ch_addr(2, C_IRQ_EN), 32'h0);
    env.hist.stop(2);
    env.disable_channel(3);

    // A channel disabled before any frame: a final record of no frame, W 0 and no payload
    begin
      tb_setup s4 = make_setup(4, 8, 0, 6, 256, 4, 16);
      longint unsigned waited;
      start_hist(4, s4, hist_set(4, 6, 4, 6, 1500, 2, 8, 1), 4);
      env.disable_channel(4);
      env.hist.wait_final(4, 100000, waited);
      tb_log::check(env.hist.recs[4].size() == 1 && env.hist.recs[4][0].given == 0, $sformatf(
                    "hist_registers: ch4 gave %0d records after a disable before any frame",
                    env.hist.recs[4].size()));
      expect_counter(4, C_HIST_RECORDS, 1, "HIST_RECORDS after a final record of no frame");
      env.hist.stop(4);
    end
  endtask
endclass
