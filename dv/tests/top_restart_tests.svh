// Trace restart tests

// An event after which the first trace record must restart, or must not
class tb_restart_mark;
  string what;
  int unsigned at;
  bit expect_restart = 1;
  bit commit = 0;
  bit restart = 0;
  bit [7:0] offsets[$];
  bit [31:0] values[$];
  bit applied = 0;
  bit taken = 0;
endclass

class tb_restart_base extends tb_corner_base;
  bit lossless[8];
  int unsigned base[8];
  longint prev_seq[8];
  longint unsigned prev_start[8];
  int prev_hop[8];
  tb_restart_mark marks[8][$];
  int unsigned records[8];
  int unsigned trace_records[8];
  int unsigned gaps[8];
  int unsigned marks_checked = 0;
  int unsigned frames_lost_after_mark = 0;

  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  // Enable a channel, follow its ring by hand and expect the enable's restart
  task automatic enable(int ch, tb_setup s, bit lossless_run);
    tb_restart_mark m = new();
    env.dig.cfg[ch].stamp_mode = TS_CHANNEL;
    env.dig.cfg[ch].stamp_base = 0;
    env.dig.cfg[ch].stamp_step = 1;
    env.configure(ch, s);
    own_ring(ch, s);
    lossless[ch] = lossless_run;
    base[ch] = env.dig.accepted(ch);
    prev_seq[ch] = -1;
    prev_hop[ch] = s.hop;
    prev_start[ch] = longint'(base[ch]) - s.hop;
    records[ch] = 0;
    trace_records[ch] = 0;
    gaps[ch] = 0;
    m.what = "enable";
    m.at = base[ch];
    m.applied = 1;
    marks[ch].delete();
    marks[ch].push_back(m);
  endtask

  // Pause the stream of the given channels before a write
  task automatic pause(int channels[$]);
    foreach (channels[i]) env.dig.stop(channels[i]);
    foreach (channels[i]) env.dig.wait_quiet(channels[i]);

    // Keep every frame start at least 14 edges before the write's PREADY, where the old state is kept
    env.wait_cycles(16);
  endtask

  task automatic resume(int channels[$]);
    env.wait_cycles(4);
    foreach (channels[i]) env.dig.start(channels[i]);
  endtask

  // Write CTRL.RESTART on a paused channel
  task automatic write_restart(int ch, string what);
    tb_restart_mark m = new();
    m.what = what;
    m.at = env.dig.accepted(ch);
    m.restart = 1;
    env.apb.write_check(ch_addr(ch, C_CTRL), 32'h5, 0, "CTRL RESTART");
    marks[ch].push_back(m);
    report_drops(ch, what);
  endtask

  // Write shadowed fields and a commit on a paused channel
  task automatic write_commit(int ch, bit [7:0] offsets[$], bit [31:0] values[$], string what,
                              bit expect_restart = 1);
    tb_restart_mark m = new();
    bit err;
    m.what = what;
    m.at = env.dig.accepted(ch);
    m.commit = 1;
    m.expect_restart = expect_restart;
    foreach (offsets[i]) begin
      env.apb.write_check(ch_addr(ch, offsets[i]), values[i], 0, "shadow field");
      m.offsets.push_back(offsets[i]);
      m.values.push_back(values[i]);
    end
    env.apb.write(ch_addr(ch, C_CTRL), 32'h3, err);
    tb_log::check(!err, $sformatf("ch%0d: %s refused", ch, what));
    marks[ch].push_back(m);
    report_drops(ch, what);
  endtask

  // Apply the events due before a frame that starts at sample start
  function void apply_marks(int ch, longint unsigned start);
    foreach (marks[ch][i]) begin
      tb_restart_mark m = marks[ch][i];
      if (m.applied || longint'(m.at) > start) continue;
      m.applied = 1;
      foreach (m.offsets[k]) hth_m_reg_write(ch, int'(m.offsets[k]), int'(m.values[k]));
      if (m.restart) hth_m_restart(ch);
      if (m.commit) tb_log::check(hth_m_commit(ch) != 0, $sformatf("ch%0d: model refuses %s", ch, m.what));
    end
  endfunction

  function int run_frame(int ch, int unsigned seq, longint unsigned start, int n_points, bit discont);
    apply_marks(ch, start);
    for (int n = 0; n < n_points; n++) hth_m_frame_sample(ch, n, int'(env.dig.data[ch][start+n]));
    return hth_m_frame_run(ch, int'(seq), longint'(start), int'(discont));
  endfunction

  // Check the first trace record after each open event
  function void check_marks(int ch, int unsigned seq, bit [31:0] addr, longint unsigned start);
    bit [15:0] flags = 16'(field(addr, 18, 2));
    int mode = int'(field(addr, 25, 1));
    int shift = int'(field(addr, 26, 1));
    int points = 1 << field(addr, 3, 1);
    foreach (marks[ch][i]) begin
      tb_restart_mark m = marks[ch][i];
      string what = $sformatf("ch%0d seq %0d, first trace record after %s", ch, seq, m.what);
      int unsigned differ = 0;
      int unsigned own = 0;
      if (m.taken || !m.applied) continue;
      m.taken = 1;
      marks_checked++;
      tb_log::check(flags[2] == m.expect_restart, $sformatf(
                    "%s: restart flag %0d, expected %0d", what, flags[2], m.expect_restart));
      tb_log::check(((hth_m_rec_byte(ch, 18) >> 2) & 1) == m.expect_restart, $sformatf(
                    "%s: the model's restart flag is not %0d", what, m.expect_restart));
      for (int j = 0; j < points; j++) begin
        int seen = int'(field(addr, 64 + 2 * j, 2));
        int expected = hth_m_rec_byte(ch, 64 + 2 * j) | hth_m_rec_byte(ch, 65 + 2 * j) << 8;
        if (seen != expected) differ++;
        if (expected != hth_m_frame_point(ch, j)) own++;
        if (j == 0)
          tb_log::info($sformatf(
                       "%s: flags 0x%0h, point 0 %0d, model %0d, own frame %0d",
                       what,
                       flags,
                       seen,
                       expected,
                       hth_m_frame_point(ch, j)
                       ));
      end
      tb_log::check_eq(differ, 0, $sformatf("%s: points that differ from the model", what));

      // A restarted record outside block averaging holds its own frame's values
      if (m.expect_restart && (mode != 2 || shift == 0))
        tb_log::check_eq(own, 0, $sformatf("%s: model points not those of the record's frame", what));
      if (!lossless[ch] && start >= longint'(m.at) + prev_hop[ch]) begin
        frames_lost_after_mark++;
        tb_log::info($sformatf("%s: taken %0d samples after the event, so a frame before it was lost",
                               what, start - m.at));
      end
    end
  endfunction

  // Fail the open events whose first trace record the model does not give
  function void drop_marks(int ch, int unsigned seq);
    foreach (marks[ch][i]) begin
      tb_restart_mark m = marks[ch][i];
      if (m.taken || !m.applied) continue;
      m.taken = 1;
      marks_checked++;
      tb_log::error($sformatf("ch%0d seq %0d, first trace record after %s: the model gives no record here",
                              ch, seq, m.what));
    end
  endfunction

  // Log the drop counters of a channel
  task automatic report_drops(int ch, string what);
    bit [31:0] sample_drops, frame_drops;
    env.read_counter(ch, C_SAMPLE_DROPS, sample_drops);
    env.read_counter(ch, C_FRAME_DROPS, frame_drops);
    tb_log::info($sformatf("ch%0d: %s at sample %0d, SAMPLE_DROPS %0d FRAME_DROPS %0d", ch, what,
                           env.dig.accepted(ch) - base[ch], sample_drops, frame_drops));
  endtask

  // Read every published record of a channel and compare it with the model
  task automatic follow(int ch);
    bit [31:0] addrs[$];
    take_records(ch, addrs);
    foreach (addrs[i]) begin
      bit [31:0] addr = addrs[i];
      longint seq = longint'(field(addr, 4, 4));
      longint unsigned start = field(addr, 8, 8);
      bit [15:0] flags = 16'(field(addr, 18, 2));
      int kind = int'(field(addr, 0, 1));
      int n_points = 1 << field(addr, 2, 1);
      int hop = int'(field(addr, 28, 2));
      string what = $sformatf("ch%0d seq %0d", ch, seq);
      bit on_grid;
      records[ch]++;
      if (start < base[ch] || start + n_points > env.dig.data[ch].size() || seq <= prev_seq[ch]) begin
        tb_log::error($sformatf("%s: stamp %0d after sequence %0d names no frame of the stream", what,
                                start, prev_seq[ch]));
        continue;
      end

      // Run the frames between two records: blocks without a record, or frames lost
      if (lossless[ch]) begin
        for (longint s = prev_seq[ch] + 1; s < seq; s++) begin
          longint unsigned gap_start = prev_start[ch] + (s - prev_seq[ch]) * prev_hop[ch];
          tb_log::check(run_frame(ch, int'(s), gap_start, n_points, 0) == 0, $sformatf(
                        "ch%0d seq %0d: no record, but the model gives one", ch, s));
        end
      end else begin
        gaps[ch] += int'(seq - prev_seq[ch] - 1);
      end

      // A frame off the previous record's grid starts a grid after a drop
      on_grid = start == prev_start[ch] + (seq - prev_seq[ch]) * prev_hop[ch];
      if (lossless[ch]) tb_log::check(on_grid && !flags[0], $sformatf(
                                      "%s: off the grid or discontinuity flag 0x%0h", what, flags));
      else
        tb_log::check(on_grid || flags[0], $sformatf(
                      "%s: starts off the grid of seq %0d without the discontinuity flag", what,
                      prev_seq[ch]));
      if (run_frame(ch, int'(seq), start, n_points, flags[0]) == 0) begin
        tb_log::error($sformatf("%s: the model gives no record for this frame", what));
        if (kind == 1) drop_marks(ch, int'(seq));
      end else begin
        void'(compare_model(ch, addr, 16'h0, what));
        if (kind == 1) begin
          trace_records[ch]++;
          check_marks(ch, int'(seq), addr, start);
        end
      end
      prev_seq[ch] = seq;
      prev_start[ch] = start;
      prev_hop[ch] = hop;
    end
    release_records(ch, addrs);
  endtask

  // Stream for a number of cycles, reading the ring every 1,000 cycles
  task automatic run_for(int channels[$], int unsigned cycles);
    for (int unsigned done = 0; done < cycles; done += 1000) begin
      env.wait_cycles(cycles - done < 1000 ? cycles - done : 1000);
      foreach (channels[i]) follow(channels[i]);
    end
  endtask

  // Stop, let the records settle and read them all
  task automatic settle(int channels[$]);
    pause(channels);
    foreach (channels[i]) wait_settled(channels[i]);
    foreach (channels[i]) follow(channels[i]);
  endtask

  // Check that every event found its record and the counters agree with the records
  task automatic close_channel(int ch, bit expect_drops, int unsigned least_records = 8);
    bit [31:0] sample_drops, frame_drops, record_drops, counted;
    env.read_counter(ch, C_SAMPLE_DROPS, sample_drops);
    env.read_counter(ch, C_FRAME_DROPS, frame_drops);
    env.read_counter(ch, C_RECORD_DROPS, record_drops);
    env.read_counter(ch, C_RECORDS, counted);
    foreach (marks[ch][i])
      tb_log::check(marks[ch][i].taken, $sformatf(
                    "ch%0d: no trace record after %s", ch, marks[ch][i].what));
    tb_log::check_eq(record_drops, 0, $sformatf("ch%0d RECORD_DROPS", ch));
    tb_log::check_eq(counted, records[ch], $sformatf("ch%0d RECORDS against the records read", ch));
    tb_log::check(trace_records[ch] >= least_records, $sformatf(
                  "ch%0d: only %0d trace records", ch, trace_records[ch]));
    if (expect_drops) begin
      tb_log::check(frame_drops > 0 && gaps[ch] > 0, $sformatf(
                    "ch%0d: FRAME_DROPS %0d and %0d frames missing from the records, both expected above 0",
                    ch, frame_drops, gaps[ch]));
    end else begin
      tb_log::check_eq(sample_drops, 0, $sformatf("ch%0d SAMPLE_DROPS", ch));
      tb_log::check_eq(frame_drops, 0, $sformatf("ch%0d FRAME_DROPS", ch));
    end
    tb_log::info($sformatf(
                 "ch%0d: %0d records (%0d trace), %0d events, SAMPLE_DROPS %0d FRAME_DROPS %0d",
                 ch, records[ch], trace_records[ch], marks[ch].size(), sample_drops, frame_drops));
  endtask

  function void tone(int ch, int milli, int amplitude);
    env.dig.cfg[ch].pattern = PAT_TONE;
    env.dig.cfg[ch].tone_milli = milli;
    env.dig.cfg[ch].amplitude = amplitude;
    env.dig.cfg[ch].noise = 4;
  endfunction
endclass

// A 64-point channel at HOP 16 and a sample a cycle in one granule of frame store
function automatic tb_setup restart_small_setup(int ch, int granules, int mode);
  tb_setup s = new(ch);
  s.log2n = 6;
  s.hop = 16;
  s.log2p = 3;
  s.detector = 0;
  s.trace_mode = mode;
  s.fs_count = granules;
  s.slot_log2 = 7;
  s.slot_count = 1024;
  return s;
endfunction

// Commits of DETECTOR on a max-hold channel that drops samples, loud before and quiet after each
class test_restart_commit_drops extends tb_restart_base;
  function new(tb_env env);
    super.new(env, "restart_commit_drops");
    tb_log::watchdog = 200_000;
  endfunction

  task automatic body();
    int ch = 0;
    int chans[$] = '{0};
    int detectors[3] = '{2, 1, 0};
    tb_setup s = restart_small_setup(ch, 1, 3);
    env.load_window(0, 0, 6, 1);
    tone(ch, 125, 30000);
    env.dig.cfg[ch].period = 1;
    enable(ch, s, 0);
    env.dig.start(ch);
    run_for(chans, 5500);
    foreach (detectors[i]) begin
      pause(chans);
      write_commit(ch, '{C_DET_CFG}, '{det_cfg_word(3, detectors[i], 3, 0)}, $sformatf(
                   "commit of DETECTOR %0d", detectors[i]));
      env.dig.cfg[ch].amplitude = 300;
      resume(chans);
      run_for(chans, 2750);
      env.dig.cfg[ch].amplitude = 30000;
      run_for(chans, 2750);
    end
    settle(chans);
    close_channel(ch, 1);
    tb_log::info($sformatf("restart_commit_drops: %0d events checked, %0d taken after a lost frame",
                           marks_checked, frames_lost_after_mark));
    env.disable_channel(ch);
  endtask
endclass

// Writes of CTRL.RESTART on a max-hold and a min-hold channel, the level flipped at each write
class test_restart_ctrl extends tb_restart_base;
  bit drops;

  // Name the test in a function, because the conditional as a base constructor argument
  // builds to C++ that does not compile in the coverage bench
  static function string test_name(bit drops);
    if (drops) return "restart_ctrl_drops";
    return "restart_ctrl";
  endfunction

  function new(tb_env env, bit drops);
    super.new(env, test_name(drops));
    this.drops = drops;
    tb_log::watchdog = 200_000;
  endfunction

  task automatic body();
    int chans[$] = '{2, 3};
    bit loud = 1;
    env.load_window(0, 0, 6, 1);
    foreach (chans[i]) begin
      int ch = chans[i];
      tb_setup s = restart_small_setup(ch, drops ? 1 : 4, i == 0 ? 3 : 4);
      tone(ch, 125 + 250 * i, 30000);
      env.dig.cfg[ch].period = drops ? 1 : 12;
      enable(ch, s, !drops);
    end
    foreach (chans[i]) env.dig.start(chans[i]);
    run_for(chans, 5500);
    for (int w = 0; w < 5; w++) begin
      pause(chans);
      foreach (chans[i]) write_restart(chans[i], $sformatf("restart %0d", w));
      loud = !loud;
      foreach (chans[i]) env.dig.cfg[chans[i]].amplitude = loud ? 30000 : 300;
      resume(chans);
      run_for(chans, 5500);
    end
    settle(chans);
    foreach (chans[i]) close_channel(chans[i], drops);
    tb_log::info($sformatf("%s: %0d events checked, %0d taken after a lost frame", name,
                           marks_checked, frames_lost_after_mark));
    foreach (chans[i]) env.disable_channel(chans[i]);
  endtask
endclass

// Writes of CTRL.RESTART while a full ready queue drops the frames that complete, with no sample dropped
class test_restart_queue_full extends tb_restart_base;
  function new(tb_env env);
    super.new(env, "restart_queue_full");
    tb_log::watchdog = 300_000;
  endfunction

  task automatic body();
    int ch = 5;
    int chans[$] = '{5};
    bit [31:0] sample_drops;
    tb_setup s = restart_small_setup(ch, 24, 3);

    // Size the partition for a full queue, whose 64 frames span about 6,400 samples at this rate
    s.fs_base = 40;
    env.load_window(0, 0, 6, 1);
    tone(ch, 125, 30000);
    env.dig.cfg[ch].period = 1;
    enable(ch, s, 0);
    env.dig.start(ch);
    for (int step = 0; step < 5; step++) begin
      run_for(chans, 1000);
      report_drops(ch, "warm-up");
    end
    for (int w = 0; w < 5; w++) begin
      pause(chans);
      write_restart(ch, $sformatf("restart %0d", w));
      env.dig.cfg[ch].amplitude = 300;
      resume(chans);
      run_for(chans, 2750);
      env.dig.cfg[ch].amplitude = 30000;
      run_for(chans, 2750);
    end
    settle(chans);
    close_channel(ch, 1);
    env.read_counter(ch, C_SAMPLE_DROPS, sample_drops);
    tb_log::check_eq(sample_drops, 0, "restart_queue_full: SAMPLE_DROPS");
    tb_log::check(frames_lost_after_mark > 0, $sformatf(
                  "restart_queue_full: no restart frame was lost at the full queue (%0d events)",
                  marks_checked));
    tb_log::info($sformatf("restart_queue_full: %0d events checked, %0d taken after a lost frame",
                           marks_checked, frames_lost_after_mark));
    env.disable_channel(ch);
  endtask
endclass

// A restart kept pending by raw frames: after an enable, and after a commit that changes P
class test_restart_raw extends tb_restart_base;
  function new(tb_env env);
    super.new(env, "restart_raw");
    tb_log::watchdog = 200_000;
  endfunction

  task automatic body();
    int ch = 1;
    int chans[$] = '{1};
    tb_setup s = new(ch);
    s.log2n = 8;
    s.hop = 256;
    s.log2p = 4;
    s.trace_mode = 3;
    s.slot_log2 = 12;
    s.slot_count = 64;
    env.load_window(0, 0, 8, 1);
    env.dig.cfg[ch].period = 1;

    // Loud trace, then the same set enabled with raw records and a quiet tone
    tb_log::info("restart_raw: trace set, then raw frames after the enable and a commit of RAW 0");
    tone(ch, 70, 30000);
    enable(ch, s, 1);
    env.dig.start(ch);
    run_for(chans, 6000);
    settle(chans);
    close_channel(ch, 0);
    env.disable_channel(ch);
    s.raw = 1;
    env.dig.cfg[ch].amplitude = 1000;
    enable(ch, s, 1);
    env.dig.start(ch);
    run_for(chans, 4000);
    pause(chans);
    write_commit(ch, '{C_FFT_CFG}, '{fft_cfg_word(8, 0, 0, 0)}, "commit of RAW 0 after the enable");
    resume(chans);
    run_for(chans, 4000);

    // A running max hold taken to raw records with a new P and back
    tb_log::info("restart_raw: commit of RAW 1 with LOG2P 5, then RAW 0");
    env.dig.cfg[ch].amplitude = 30000;
    run_for(chans, 3000);
    pause(chans);
    write_commit(ch, '{C_FFT_CFG, C_DET_CFG}, '{fft_cfg_word(8, 1, 0, 0), det_cfg_word(5, 0, 3, 0)},
                 "commit of RAW 1 and LOG2P 5");
    env.dig.cfg[ch].amplitude = 1000;
    resume(chans);
    run_for(chans, 3000);
    pause(chans);
    write_commit(ch, '{C_FFT_CFG}, '{fft_cfg_word(8, 0, 0, 0)}, "commit of RAW 0 after P changed");
    resume(chans);
    run_for(chans, 4000);
    settle(chans);
    close_channel(ch, 0);
    tb_log::check_eq(marks_checked, 5, "restart_raw: events checked");
    env.disable_channel(ch);
  endtask
endclass

// AVG_SHIFT lowered or raised after 9, 10 and 11 frames of blocks of four
class test_restart_avg extends tb_restart_base;
  int new_shift;

  // Name the test in a function, for the reason given in test_restart_ctrl
  static function string test_name(int new_shift);
    if (new_shift < 2) return "restart_avg_lower";
    return "restart_avg_raise";
  endfunction

  function new(tb_env env, int new_shift);
    super.new(env, test_name(new_shift));
    this.new_shift = new_shift;
    tb_log::watchdog = 200_000;
  endfunction

  task automatic body();
    int chans[$] = '{0, 1, 2, 3};
    env.load_window(0, 0, 8, 1);

    // Three block averages and one exponential average, whose AVG_SHIFT change keeps the trace
    foreach (chans[i]) begin
      int ch = chans[i];
      tb_setup s = new(ch);
      s.log2n = 8;
      s.hop = 256;
      s.log2p = 4;
      s.trace_mode = i < 3 ? 2 : 1;
      s.avg_shift = 2;
      s.slot_log2 = 7;
      s.slot_count = 64;
      tone(ch, 40 + 90 * i, 30000);
      env.dig.cfg[ch].period = 4;
      enable(ch, s, 1);
    end
    foreach (chans[i]) env.dig.start(chans[i], (9 + i) * 256);
    foreach (chans[i]) env.dig.wait_quiet(chans[i]);
    run_for(chans, 3000);
    foreach (chans[i]) begin
      int ch = chans[i];
      write_commit(ch, '{C_DET_CFG}, '{det_cfg_word(4, 0, i < 3 ? 2 : 1, new_shift)}, $sformatf(
                   "commit of AVG_SHIFT %0d after %0d frames", new_shift, 9 + i), i < 3);
      env.dig.cfg[ch].amplitude = 3000;
    end
    foreach (chans[i]) env.dig.start(chans[i], 16 * 256);
    foreach (chans[i]) env.dig.wait_quiet(chans[i]);
    settle(chans);
    foreach (chans[i]) close_channel(chans[i], 0, 4);
    tb_log::check_eq(marks_checked, 8, $sformatf("%s: events checked", name));
    foreach (chans[i]) env.disable_channel(chans[i]);
  endtask
endclass
