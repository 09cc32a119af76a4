// Zoom tests

localparam int ZOOM_SETTLE_CYCLES = 400;

// Zoom helpers shared by the tests below
class tb_zoom_base extends tb_test;
  int unsigned zoom_sats_seen[8];

  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  static function int unsigned turn(real cycles);
    longint f = longint'(cycles * 4294967296.0);
    return int'(f[31:0]);
  endfunction

  // Set up a channel for N points with its record in one slot
  function tb_setup zoom_setup(int ch, int log2n, int hop, bit raw, int log2p = 6);
    tb_setup s = new(ch);
    s.log2n = log2n;
    s.hop = hop;
    s.raw = raw;
    s.log2p = log2p > log2n ? log2n : log2p;
    s.detector = ch % 3;
    s.trace_mode = 0;
    s.table_id = 0;
    s.win_base = 0;
    s.slot_log2 = clog2(record_bytes(s)) < 6 ? 6 : clog2(record_bytes(s));
    s.slot_count = 16;
    return s;
  endfunction

  // Write the zoom set into the shadow, then commit and enable with the rest
  task automatic configure_zoom(int ch, tb_setup s, bit [31:0] cfg, bit [31:0] freq);
    env.ch_write(ch, C_ZOOM_CFG, cfg);
    env.ch_write(ch, C_ZOOM_FREQ, freq);
    env.configure(ch, s);
    env.apb.wr(ch_addr(ch, C_EVENTS), 32'hFFFF_FFFF);
    tb_log::info($sformatf("ch%0d: %s, zoom %s", ch, s.describe(), zoom_text(cfg, freq)));
  endtask

  static function string zoom_text(bit [31:0] cfg, bit [31:0] freq);
    if (!cfg[0]) return $sformatf("off (GAIN %0d, FREQ 0x%08h)", cfg[10:8], freq);
    return $sformatf("k=%0d GAIN %0d FREQ 0x%08h", cfg[7:4], cfg[10:8], freq);
  endfunction

  // Stop the channel and let its last inputs leave the chain before a commit
  task automatic settle(int ch);
    env.dig.stop(ch);
    env.dig.wait_quiet(ch);
    env.wait_cycles(ZOOM_SETTLE_CYCLES);
  endtask

  // Commit a new zoom set, with other shadowed fields if given, on a settled channel
  task automatic zoom_commit(int ch, bit [31:0] cfg, bit [31:0] freq, bit [7:0] offsets[$] = {},
                             bit [31:0] values[$] = {});
    settle(ch);

    // Place an earlier restart first, so that the stored count that dates this commit is known
    if (env.sb.track[ch].restart_wait) wait_all_records(ch);
    offsets.push_front(C_ZOOM_FREQ);
    values.push_front(freq);
    offsets.push_front(C_ZOOM_CFG);
    values.push_front(cfg);
    tb_log::info($sformatf(
                 "ch%0d: zoom commit at stored sample %0d: %s",
                 ch,
                 env.sb.track[ch].stream_len(),
                 zoom_text(
                     cfg, freq
                 )
                 ));
    env.commit_running(ch, offsets, values);
  endtask

  // Input samples that give a number of zoomed samples after a restart
  static function int unsigned inputs_for(bit [31:0] cfg, int unsigned zoomed);
    int d = cfg[0] ? 1 << cfg[7:4] : 1;
    if (zoomed == 0) return 0;
    return hth_mz_fill(int'(cfg)) + (zoomed - 1) * d;
  endfunction

  // Wait until every frame of the streamed samples has been matched, placing restarts on the way
  task automatic wait_all_records(int ch, int unsigned limit = 2_000_000);
    int unsigned want;
    for (int round = 0; round < 16; round++) begin
      env.sb.track[ch].advance();
      want = env.sb.track[ch].records_expected;
      env.wait_records(ch, want, limit);
      env.sb.check_ring(ch);
      env.sb.track[ch].advance();
      if (env.sb.track[ch].records_expected == want && !env.sb.track[ch].restart_wait) break;
    end
  endtask

  // Check the counters of a channel that should have lost nothing
  task automatic check_channel(int ch, string what);
    bit [31:0] value;
    tb_track t = env.sb.track[ch];
    expect_counter(ch, C_SAMPLE_DROPS, 0, $sformatf("%s SAMPLE_DROPS", what));
    expect_counter(ch, C_FRAME_DROPS, 0, $sformatf("%s FRAME_DROPS", what));
    expect_counter(ch, C_RECORD_DROPS, 0, $sformatf("%s RECORD_DROPS", what));
    expect_counter(ch, C_DISCARDS, 0, $sformatf("%s DISCARDS", what));
    env.ch_read(ch, C_ZOOM_STATUS, value);
    tb_log::check_eq(value & 32'hFF, t.zoom_count, $sformatf("ch%0d %s ZOOM_STATUS", ch, what));
    env.ch_read(ch, C_ZOOM_SATS, value);
    tb_log::check(value <= t.zoom_sats && value + t.zoom_sats_open >= t.zoom_sats, $sformatf(
                  "ch%0d %s: ZOOM_SATS %0d, expected %0d less at most %0d of ended sets", ch, what,
                  value, t.zoom_sats, t.zoom_sats_open));
    env.ch_read(ch, C_EVENTS, value);
    tb_log::check(value[EV_ZOOM_SAT] == (t.zoom_sats != 0), $sformatf(
                  "ch%0d %s: EVENTS 0x%04h with %0d saturated zoomed samples", ch, what, value,
                  t.zoom_sats));
    tb_log::check(t.restart_wait == 0, $sformatf(
                  "ch%0d %s: no record placed the last zoom restart", ch, what));
    tb_log::check(env.sb.matched[ch] == t.records_expected && env.sb.missing[ch] == 0 &&
                      env.sb.mismatched[ch] == 0, $sformatf(
                  "ch%0d %s: %0d of %0d records matched, %0d missing, %0d differ",
                  ch,
                  what,
                  env.sb.matched[ch],
                  t.records_expected,
                  env.sb.missing[ch],
                  env.sb.mismatched[ch]
                  ));
    foreach (t.restarts[i])
    tb_log::info($sformatf(
                 "ch%0d %s: restart %0d (count %0d) at input %0d, %0d inputs and %0d cycles after the old grid's last input",
                 ch,
                 what,
                 i,
                 t.restarts[i].count,
                 t.restarts[i].first,
                 t.restarts[i].lag,
                 t.restarts[i].lag_cycles
                 ));
    tb_log::info($sformatf(
                 "ch%0d %s: %0d records matched, %0d stored samples, %0d saturated",
                 ch,
                 what,
                 env.sb.matched[ch],
                 t.zdata.size(),
                 t.zoom_sats
                 ));
  endtask

  // A tone near the tuned frequency over a little noise
  function void tone_near(int ch, bit [31:0] cfg, bit [31:0] freq, int amplitude);
    int d = cfg[0] ? 1 << cfg[7:4] : 1;
    real f = real'($signed(freq)) / 4294967296.0 +
        0.3 / real'(d) * real'(int'($urandom_range(0, 200)) - 100) / 100.0;
    int milli = $rtoi(f * 1000.0 + (f < 0.0 ? -0.5 : 0.5));
    if (milli <= 0) milli += 1000;
    if (milli >= 500) milli = 499;
    env.dig.cfg[ch].pattern = PAT_TONE;
    env.dig.cfg[ch].amplitude = amplitude;
    env.dig.cfg[ch].noise = 64;
    env.dig.cfg[ch].tone_milli = milli;
  endfunction
endclass

// One channel at 80 MS/s at each k of a range, every record compared
class test_zoom_k_sweep extends tb_zoom_base;
  int k_first;
  int k_last;

  function new(tb_env env, int k_first, int k_last);
    super.new(env, $sformatf("zoom_k_sweep_%0d_%0d", k_first, k_last));
    this.k_first = k_first;
    this.k_last = k_last;
    tb_log::watchdog = 3_000_000;
  endfunction

  task automatic body();
    int ch = 5;
    env.load_window(0, 0, 10, 1);
    env.load_window(1, 0, 10, 2);
    for (int k = k_first; k <= k_last; k++) begin
      int log2n = k >= 6 ? 7 : 8;
      int frames = k >= 6 ? 4 : 6;
      bit raw = k % 2 == 1;
      tb_setup s = zoom_setup(ch, log2n, 1 << log2n, raw);
      bit [31:0] freq = turn(0.05 + 0.4 * real'($urandom_range(0, 1000)) / 1000.0 - 0.25);
      bit [31:0] cfg = zoom_cfg_word(1, k, k < 3 ? 0 : 1);
      int unsigned inputs = inputs_for(cfg, frames << log2n);
      configure_zoom(ch, s, cfg, freq);
      tone_near(ch, cfg, freq, 12000);
      env.dig.cfg[ch].period = 1;
      env.dig.cfg[ch].gap_pct = 0;
      env.dig.cfg[ch].stamp_mode = TS_GLOBAL;
      tb_log::info($sformatf("zoom_k_sweep: k=%0d, %0d inputs at one a cycle", k, inputs));
      env.stream(ch, inputs);
      wait_all_records(ch);
      tb_log::check(env.sb.matched[ch] >= frames, $sformatf(
                    "zoom_k_sweep: k=%0d gave %0d records, %0d expected", k, env.sb.matched[ch],
                    frames));
      check_channel(ch, $sformatf("k=%0d", k));
      env.disable_channel(ch);
    end
  endtask
endclass

// Eight channels, zoomed and not, at one sample a clock in bursts, round robin and at random
class test_zoom_mix extends tb_zoom_base;
  function new(tb_env env);
    super.new(env, "zoom_mix");
    tb_log::watchdog = 3_000_000;
  endfunction

  task automatic body();
    int ks[8] = '{-1, 1, -1, 3, 5, -1, 8, 2};
    bit [31:0] cfgs[8];
    env.load_window(0, 0, 10, 1);
    env.load_window(1, 0, 10, 3);
    for (int ch = 0; ch < 8; ch++) begin
      int k = ks[ch];
      int log2n = k >= 5 ? 6 : 8;
      tb_setup s = zoom_setup(ch, log2n, (1 << log2n) / (ch % 2 ? 2 : 1), ch % 3 == 1);
      bit [31:0] freq = turn(real'($urandom_range(0, 1000)) / 1000.0 - 0.5);
      cfgs[ch] = k < 0 ? zoom_cfg_word(0, ch % 4, ch % 8) : zoom_cfg_word(1, k, 1);
      configure_zoom(ch, s, cfgs[ch], freq);
      if (ch % 2) tone_near(ch, cfgs[ch], freq, 10000);
      else env.dig.cfg[ch].pattern = PAT_RANDOM;
      env.dig.cfg[ch].amplitude = 9000;
      env.dig.cfg[ch].period = 1;
      env.dig.cfg[ch].gap_pct = 0;
      env.dig.cfg[ch].stamp_mode = ch % 2 ? TS_GLOBAL : TS_CHANNEL;
      env.dig.cfg[ch].stamp_base = 64'(ch) << 40;
    end

    // Round robin at one sample a clock
    tb_log::info("zoom_mix: round robin, eight channels at 10 MS/s each");
    for (int ch = 0; ch < 8; ch++) env.dig.start(ch, 60000);
    for (int ch = 0; ch < 8; ch++) env.dig.wait_quiet(ch);

    // Bursts of one channel at a time
    tb_log::info("zoom_mix: bursts of one channel at 80 MS/s");
    for (int b = 0; b < 40; b++) begin
      int ch = $urandom_range(0, 7);
      env.stream(ch, $urandom_range(1, 6000));
    end

    // Random gaps, so the order of the channels changes from clock to clock
    tb_log::info("zoom_mix: random interleaving");
    for (int ch = 0; ch < 8; ch++) begin
      env.dig.cfg[ch].gap_pct = 20 + 5 * ch;
      env.dig.start(ch, 40000);
    end
    for (int ch = 0; ch < 8; ch++) env.dig.wait_quiet(ch);
    env.wait_cycles(ZOOM_SETTLE_CYCLES);
    for (int ch = 0; ch < 8; ch++) wait_all_records(ch);
    for (int ch = 0; ch < 8; ch++) begin
      string what = $sformatf("k=%0d", ks[ch]);
      tb_log::check(env.sb.matched[ch] >= 2, $sformatf(
                    "zoom_mix: ch%0d gave %0d records", ch, env.sb.matched[ch]));

      // Name the set before the call. With the conditional operator inside the task call,
      // GCC 12 compiled Verilator's coroutine for this body so that it freed the string from
      // a wrong address, and the run ended in a heap corruption.
      if (ks[ch] < 0) what = "pass-through";
      check_channel(ch, what);
    end
    for (int ch = 0; ch < 8; ch++) env.disable_channel(ch);
  endtask
endclass

// Retunes and zoom changes of a channel while other channels stream
class test_zoom_restart extends tb_zoom_base;
  int k_first;
  int k_last;

  function new(tb_env env, int k_first, int k_last);
    super.new(env, $sformatf("zoom_restart_%0d_%0d", k_first, k_last));
    this.k_first = k_first;
    this.k_last = k_last;
    tb_log::watchdog = 6_000_000;
  endfunction

  // Stream what ends the old set's grid after a commit written at stored sample at, and then
  // frames of the new set. Streaming more to the old set would give a set with zoom off that
  // many frames of 64 points, more than the engines take.
  task automatic stream_frames(int ch, bit [31:0] old_cfg, bit [31:0] cfg, int frames,
                               int unsigned at);
    tb_track t = env.sb.track[ch];
    int unsigned n_points = 1 << t.log2n;
    int unsigned origin = t.set_starts[$];
    int unsigned start = origin + (at - origin + t.hop - 1) / t.hop * t.hop;
    int unsigned old_end = t.hop >= n_points ? start + 1 : start - t.hop + n_points;
    int unsigned old_inputs = old_end > at ? (old_end - at) << (old_cfg[0] ? old_cfg[7:4] : 0) : 0;
    env.dig.cfg[ch].period = $urandom_range(1, 2);
    env.stream(ch, old_inputs + inputs_for(cfg, frames * n_points + n_points));
  endtask

  task automatic body();
    int ch = 2;
    int traffic[2] = '{0, 6};
    env.load_window(0, 0, 10, 1);
    env.load_window(1, 0, 10, 2);

    // Traffic: a pass-through channel and a zoomed one
    begin
      tb_setup a = zoom_setup(traffic[0], 9, 256, 0);
      tb_setup b = zoom_setup(traffic[1], 7, 128, 1);
      configure_zoom(traffic[0], a, zoom_cfg_word(0, 0, 0), 0);
      configure_zoom(traffic[1], b, zoom_cfg_word(1, 2, 1), turn(0.1));
      foreach (traffic[i]) begin
        env.dig.cfg[traffic[i]].pattern = PAT_RANDOM;
        env.dig.cfg[traffic[i]].amplitude = 8000;
        env.dig.cfg[traffic[i]].period = 4;
        env.dig.cfg[traffic[i]].gap_pct = 20;
        env.dig.start(traffic[i]);
      end
    end

    for (int k = k_first; k <= k_last; k++) begin
      int log2n = k >= 6 ? 6 : 7;
      tb_setup s = zoom_setup(ch, log2n, 1 << (log2n - 1), k % 2 == 0);
      int k2 = k == 8 ? 7 : k + 1;
      bit [31:0] freq = turn(0.2);
      bit [31:0] cfg = zoom_cfg_word(1, k, 1);
      bit [31:0] steps_cfg[$];
      bit [31:0] steps_freq[$];
      string steps_what[$];

      // Retune twice, change GAIN, LOG2D there and back, zoom off and on again
      steps_cfg = '{cfg, cfg, zoom_cfg_word(1, k, 2), zoom_cfg_word(1, k2, 2),
                    zoom_cfg_word(1, k, 1), zoom_cfg_word(0, k, 1), cfg};
      steps_freq = '{turn(-0.15), turn(0.31), turn(0.31), turn(0.31), turn(0.05), turn(0.05),
                     turn(0.123456)};
      steps_what = '{"retune", "retune", "GAIN", "LOG2D", "LOG2D back", "zoom off", "zoom on"};
      configure_zoom(ch, s, cfg, freq);
      env.dig.cfg[ch].pattern = PAT_RANDOM;
      env.dig.cfg[ch].amplitude = 6000;
      env.dig.cfg[ch].stamp_mode = TS_GLOBAL;
      stream_frames(ch, cfg, cfg, 2, 0);
      foreach (steps_cfg[i]) begin
        int unsigned at;
        bit [31:0] status;
        zoom_commit(ch, steps_cfg[i], steps_freq[i]);
        at = env.sb.track[ch].stream_len();

        // With HOP = N/2 a frame is still open, so no restart is requested yet
        env.ch_read(ch, C_ZOOM_STATUS, status);
        tb_log::check_eq(status & 32'hFF, env.sb.track[ch].zoom_count, $sformatf(
                         "zoom_restart: k=%0d ZOOM_STATUS before the %s restart", k, steps_what[i]));
        tb_log::info($sformatf("zoom_restart: k=%0d, %s", k, steps_what[i]));
        stream_frames(ch, i == 0 ? cfg : steps_cfg[i-1], steps_cfg[i], 3, at);
      end
      wait_all_records(ch);
      tb_log::check_eq(env.sb.track[ch].restarts.size(), steps_cfg.size(), $sformatf(
                       "zoom_restart: k=%0d restarts placed", k));
      check_channel(ch, $sformatf("k=%0d", k));
      env.disable_channel(ch);
    end

    foreach (traffic[i]) begin
      settle(traffic[i]);
      wait_all_records(traffic[i]);
      check_channel(traffic[i], "traffic");
      env.disable_channel(traffic[i]);
    end
  endtask
endclass

// Zoom off and a second zoom change written as soon as the first is taken
class test_zoom_two_commits extends tb_zoom_base;
  function new(tb_env env);
    super.new(env, "zoom_two_commits");
    tb_log::watchdog = 3_000_000;
  endfunction

  task automatic body();
    int ch = 3;
    int ks[4] = '{2, 0, 5, 8};
    env.load_window(0, 0, 10, 1);
    foreach (ks[r]) begin
      int k = ks[r];
      tb_setup s = zoom_setup(ch, 7, 32, r % 2);
      bit [31:0] cfg = zoom_cfg_word(1, k, 1);
      bit [31:0] next = zoom_cfg_word(1, k == 8 ? 3 : k + 1, 2);
      bit [31:0] status;
      int unsigned at, start, waited, count_before;
      configure_zoom(ch, s, cfg, turn(0.3));
      count_before = env.sb.track[ch].zoom_count;
      env.dig.cfg[ch].pattern = PAT_RANDOM;
      env.dig.cfg[ch].amplitude = 7000;
      env.dig.cfg[ch].period = 1;
      env.dig.cfg[ch].stamp_mode = TS_GLOBAL;
      env.stream(ch, inputs_for(cfg, 300));

      // First commit: zoom off; stream up to its frame start and one sample more
      zoom_commit(ch, zoom_cfg_word(0, 0, 0), 0);
      at = env.sb.track[ch].stream_len();
      start = (at + s.hop - 1) / s.hop * s.hop;
      env.stream(ch, (start - at + 1) << k);
      waited = 0;
      do begin
        env.ch_status(ch, status);
        waited++;
      end while (status[ST_COMMIT_PENDING] && waited < 200);
      tb_log::check(!status[ST_COMMIT_PENDING], $sformatf(
                    "zoom_two_commits: k=%0d, first commit not taken at sample %0d", k, start));

      // Second commit at once: zoom on with another k and FREQ
      begin
        bit [7:0] offsets[$] = '{C_ZOOM_CFG, C_ZOOM_FREQ};
        bit [31:0] values[$] = '{next, turn(-0.2)};
        env.commit_running(ch, offsets, values);
      end
      tb_log::info($sformatf(
                   "zoom_two_commits: k=%0d, zoom off taken at stored sample %0d, zoom on written at %0d",
                   k,
                   start,
                   env.sb.track[ch].stream_len()
                   ));
      env.stream(ch, inputs_for(cfg, 1 << s.log2n) + inputs_for(next, 600));
      wait_all_records(ch);
      // The second commit is taken at the first sample of the zoom-off set, so that set has no frame
      tb_log::check_eq(env.sb.track[ch].restarts.size(), 1, $sformatf(
                       "zoom_two_commits: k=%0d restarts placed", k));
      if (env.sb.track[ch].restarts.size() != 0)
        tb_log::check_eq(env.sb.track[ch].restarts[0].count, (count_before + 2) % 256, $sformatf(
                         "zoom_two_commits: k=%0d restart count of the zoom-on set", k));
      check_channel(ch, $sformatf("k=%0d", k));
      env.disable_channel(ch);
    end
  endtask
endclass

// GAIN that saturates the chain's output, the ZOOM_SATS counter and the ZOOM_SAT event
class test_zoom_sat extends tb_zoom_base;
  function new(tb_env env);
    super.new(env, "zoom_sat");
    tb_log::watchdog = 3_000_000;
  endfunction

  task automatic body();
    int ch = 4;
    bit [31:0] value;
    bit [31:0] freq = turn(0.1);
    tb_setup s = zoom_setup(ch, 8, 256, 1);
    env.load_window(1, 0, 10, 2);
    s.table_id = 1;

    // No saturation at GAIN 0
    configure_zoom(ch, s, zoom_cfg_word(1, 2, 0), freq);
    tone_near(ch, zoom_cfg_word(1, 2, 0), freq, 30000);
    env.dig.cfg[ch].period = 1;
    env.stream(ch, inputs_for(zoom_cfg_word(1, 2, 0), 1024));
    wait_all_records(ch);
    check_channel(ch, "GAIN 0");
    tb_log::check_eq(env.sb.track[ch].zoom_sats, 0, "zoom_sat: saturated samples at GAIN 0");

    // Saturate at GAIN 7
    zoom_commit(ch, zoom_cfg_word(1, 2, 7), freq);
    env.stream(ch, inputs_for(zoom_cfg_word(1, 2, 7), 1300));
    settle(ch);
    wait_all_records(ch);
    check_channel(ch, "GAIN 7");
    tb_log::check(env.sb.track[ch].zoom_sats > 100, $sformatf(
                  "zoom_sat: only %0d saturated samples at GAIN 7", env.sb.track[ch].zoom_sats));

    // Back to GAIN 0, whose restart ends the saturation; clear the event, which must stay clear
    zoom_commit(ch, zoom_cfg_word(1, 2, 0), freq);
    env.stream(ch, inputs_for(zoom_cfg_word(1, 2, 7), 256) + inputs_for(zoom_cfg_word(1, 2, 0), 600));
    settle(ch);
    wait_all_records(ch);
    env.apb.wr(ch_addr(ch, C_EVENTS), 32'(1) << EV_ZOOM_SAT);
    expect_event(ch, EV_ZOOM_SAT, 0, "ZOOM_SAT after clearing");
    env.stream(ch, inputs_for(zoom_cfg_word(1, 2, 0), 600));
    settle(ch);
    wait_all_records(ch);
    expect_event(ch, EV_ZOOM_SAT, 0, "ZOOM_SAT with GAIN 0 again");
    env.ch_read(ch, C_ZOOM_SATS, value);
    tb_log::check(value <= env.sb.track[ch].zoom_sats &&
                      value + env.sb.track[ch].zoom_sats_open >= env.sb.track[ch].zoom_sats,
                  $sformatf("zoom_sat: ZOOM_SATS %0d at the end, expected %0d less at most %0d",
                            value, env.sb.track[ch].zoom_sats, env.sb.track[ch].zoom_sats_open));
    tb_log::info($sformatf("zoom_sat: ZOOM_SATS %0d, %0d saturated outputs of the model, %0d of them from ended sets",
                           value, env.sb.track[ch].zoom_sats, env.sb.track[ch].zoom_sats_open));
    env.disable_channel(ch);
  endtask
endclass

// Disable a zoomed channel in the middle of its stream and enable it again
class test_zoom_disable extends tb_zoom_base;
  function new(tb_env env);
    super.new(env, "zoom_disable");
    tb_log::watchdog = 3_000_000;
  endfunction

  task automatic body();
    int ch = 7;
    int ks[4] = '{3, 3, 0, 6};
    env.load_window(0, 0, 10, 1);
    foreach (ks[r]) begin
      tb_setup s = zoom_setup(ch, 7, 64, r % 2);
      bit [31:0] cfg = zoom_cfg_word(1, ks[r], 1);
      bit [31:0] value;
      int unsigned count_before;
      configure_zoom(ch, s, cfg, turn(0.37 - 0.1 * r));
      count_before = env.sb.track[ch].zoom_count;
      tb_log::check_eq(count_before, (r + 1) % 256, "zoom_disable: restart count after the enable");
      env.dig.cfg[ch].pattern = PAT_RANDOM;
      env.dig.cfg[ch].amplitude = 5000;
      env.dig.cfg[ch].period = 1 + r % 2;
      env.dig.cfg[ch].stamp_mode = TS_GLOBAL;
      env.stream(ch, inputs_for(cfg, 700) + $urandom_range(0, 1 << ks[r]));
      wait_all_records(ch);
      check_channel(ch, $sformatf("enable %0d", r));

      // Disable with samples still in the chain
      env.dig.start(ch);
      env.wait_cycles($urandom_range(20, 300));
      env.disable_channel(ch);
      env.ch_read(ch, C_ZOOM_STATUS, value);
      tb_log::info($sformatf("zoom_disable: ZOOM_STATUS 0x%0h after the disable", value));
    end

    // Enable, disable before any sample arrives and enable again; the second enable finds the
    // first one's restart waiting, so the block restarts once more at the first sample
    begin
      tb_setup s = zoom_setup(ch, 7, 64, 1);
      bit [31:0] cfg = zoom_cfg_word(1, 2, 1);
      int unsigned count_before = env.sb.track[ch].zoom_count;
      configure_zoom(ch, s, cfg, turn(-0.3));
      env.disable_channel(ch);
      configure_zoom(ch, s, cfg, turn(-0.3));
      env.sb.track[ch].restart_after_enable();
      env.dig.cfg[ch].period = 1;
      env.stream(ch, inputs_for(cfg, 500));
      wait_all_records(ch);
      tb_log::check_eq(env.sb.track[ch].restarts.size(), 1,
                       "zoom_disable: restart placed after the quick enable");
      tb_log::check_eq(env.sb.track[ch].zoom_count, (count_before + 2) % 256,
                       "zoom_disable: restart count after two enables");
      check_channel(ch, "quick enable");
      env.disable_channel(ch);
    end

    // The same with zoom off, where the second enable takes the waiting restart over
    begin
      tb_setup s = zoom_setup(ch, 7, 64, 0);
      bit [31:0] cfg = zoom_cfg_word(0, 2, 1);
      configure_zoom(ch, s, cfg, turn(0.1));
      env.wait_cycles(20);
      env.disable_channel(ch);
      configure_zoom(ch, s, cfg, turn(0.1));
      env.stream(ch, 500);
      wait_all_records(ch);
      check_channel(ch, "quick enable with zoom off");
      env.disable_channel(ch);
    end
  endtask
endclass

// Runs of stimuli written by the figure script, scored by it from the zoomed samples
class tb_zoom_figure extends tb_zoom_base;
  string dir = "zoom_figures";
  int unsigned failures = 0;

  function new(tb_env env, string name);
    super.new(env, name);
    void'($value$plusargs("zoom_dir=%s", dir));
    void'($system($sformatf("mkdir -p %s", dir)));
  endfunction

  task automatic script(string command, string what);
    int rc;
    tb_log::info($sformatf("%s: %s", name, command));
    $fflush();
    rc = $system(command);
    tb_log::check(rc == 0, $sformatf("%s: %s: '%s' exited with %0d", name, what, command, rc));
  endtask

  function bit read_vector(string path, ref bit [31:0] words[$]);
    int fd = $fopen(path, "r");
    bit [31:0] word;
    words.delete();
    if (fd == 0) return 0;
    while ($fscanf(fd, "%h", word) == 1) words.push_back(word);
    $fclose(fd);
    return words.size() != 0;
  endfunction

  function void write_vector(string path, bit [31:0] words[$]);
    int fd = $fopen(path, "w");
    if (fd == 0) begin
      tb_log::error($sformatf("%s: cannot write %s", name, path));
      return;
    end
    foreach (words[i]) $fdisplay(fd, "%08h", words[i]);
    $fclose(fd);
  endfunction

  // Stream a stimulus file through a zoomed channel, check every record and keep its zoomed samples
  task automatic run_file(int ch, string stim, bit [31:0] cfg, bit [31:0] freq, int log2n,
                          bit raw, ref bit [31:0] zoomed[$]);
    bit [31:0] words[$];
    tb_setup s = zoom_setup(ch, log2n, 1 << log2n, raw);
    zoomed.delete();
    if (!read_vector(stim, words)) begin
      tb_log::error($sformatf("%s: no stimulus in %s", name, stim));
      return;
    end
    s.fs_count = log2n > 12 ? 16 : 8;
    s.table_id = 0;
    configure_zoom(ch, s, cfg, freq);
    env.dig.cfg[ch].pattern = PAT_VECTOR;
    env.dig.cfg[ch].vector = words;
    env.dig.cfg[ch].period = 1;
    env.dig.cfg[ch].gap_pct = 0;
    env.dig.cfg[ch].stamp_mode = TS_GLOBAL;
    env.dig.offered[ch] = 0;
    tb_log::info($sformatf("%s: streaming %0d samples of %s", name, words.size(), stim));
    env.stream(ch, words.size());
    env.wait_cycles(ZOOM_SETTLE_CYCLES);
    tb_log::info($sformatf("%s: %0d samples taken, %0d zoomed, %0d records published", name,
                           env.dig.accepted(ch), env.sb.track[ch].stream_len(),
                           env.sb.published[ch]));
    wait_all_records(ch, 4_000_000);
    check_channel(ch, stim);
    zoomed = env.sb.track[ch].zdata;
    env.disable_channel(ch);
  endtask

  function string stim_command(string kind, int k, bit [31:0] freq, int points, string out,
                               string extra = "");
    return $sformatf(
        "python3 dv/scripts/zoom_figures.py stimulus %s --k %0d --freq 0x%08h --points %0d --out %s %s",
        kind,
        k,
        freq,
        points,
        out,
        extra
    );
  endfunction
endclass

// Chain SQNR at every k and zoomed-frame SQNR at 4096 points
class test_zoom_sqnr extends tb_zoom_figure;
  function new(tb_env env);
    super.new(env, "zoom_sqnr");
    tb_log::watchdog = 4_000_000;
  endfunction

  task automatic body();
    int ch = 0;
    bit [31:0] zoomed[$];
    bit [15:0] half[2048];
    bit [31:0] half_words[$];
    $readmemh("dv/tests/cases/multitone_4096_win.hex", half);
    for (int i = 0; i < 2048; i += 2) begin
      env.apb.wr(TABLE_BASE + 16'(2 * i), {half[i+1], half[i]});
      hth_m_table_write(0, i, int'(half[i]));
      hth_m_table_write(0, i + 1, int'(half[i+1]));
    end
    foreach (half[i]) half_words.push_back(32'(half[i]));
    write_vector($sformatf("%s/window.hex", dir), half_words);
    env.sb.keep_last = 1;

    // Chain SQNR on 1024 zoomed samples of a 40-tone multitone at each k
    for (int k = 0; k <= 8; k++) begin
      bit [31:0] freq = $urandom();
      string stim = $sformatf("%s/multitone_k%0d.hex", dir, k);
      string out = $sformatf("%s/multitone_k%0d.out", dir, k);
      int points = k == 2 ? 4096 : 1024;
      script(stim_command("multitone", k, freq, points, stim, $sformatf("--seed %0d", 10 + k)),
             "stimulus");
      run_file(ch, stim, zoom_cfg_word(1, k, 0), freq, k == 2 ? 12 : 8, 1, zoomed);
      write_vector(out, zoomed);
      script($sformatf("python3 dv/scripts/zoom_figures.py chain %s %s --k %0d", stim, out, k),
             "chain SQNR");

      // Score the raw record of the first 4096 zoomed samples against their own FFT
      if (k == 2) begin
        tb_log::check(env.sb.matched[ch] >= 1, "zoom_sqnr: no 4096-point record matched");
        write_bins(ch, $sformatf("%s/frame_k2.bins", dir));
        script($sformatf(
               "python3 dv/scripts/zoom_figures.py frame %s %s --k 2 --bins %s/frame_k2.bins --window %s/window.hex",
               stim,
               out,
               dir,
               dir
               ), "frame SQNR");
      end
    end
  endtask

  // Bins of the block's last raw record, as read from the ring
  task automatic write_bins(int ch, string path);
    bit [7:0] rec[] = env.sb.last_record[ch];
    int fd;
    if (rec.size() != 64 + 8 * 4096) begin
      tb_log::error($sformatf("zoom_sqnr: last raw record of %0d bytes", rec.size()));
      return;
    end
    fd = $fopen(path, "w");
    if (fd == 0) begin
      tb_log::error($sformatf("zoom_sqnr: cannot write %s", path));
      return;
    end
    $fdisplay(fd, "# raw bins of the block, zoomed multitone");
    $fdisplay(fd, "bexp %0d", $signed({rec[17], rec[16]}));
    for (int k = 0; k < 4096; k++) begin
      int re = {rec[64+8*k+3], rec[64+8*k+2], rec[64+8*k+1], rec[64+8*k]};
      int im = {rec[68+8*k+3], rec[68+8*k+2], rec[68+8*k+1], rec[68+8*k]};
      $fdisplay(fd, "%0d %0d", re, im);
    end
    $fclose(fd);
  endtask
endclass

// Passband ripple at every k and alias rejection from tones in the bands that fold into the usable band
class test_zoom_response extends tb_zoom_figure;
  function new(tb_env env);
    super.new(env, "zoom_response");
    tb_log::watchdog = 6_000_000;
  endfunction

  task automatic body();
    int ch = 1;
    bit [31:0] zoomed[$];
    env.load_window(0, 0, 10, 1);

    // Nine tones from -0.4 to 0.4 of the output rate
    for (int k = 1; k <= 8; k++) begin
      bit [31:0] freq = $urandom();
      string stim = $sformatf("%s/ripple_k%0d.hex", dir, k);
      string out = $sformatf("%s/ripple_k%0d.out", dir, k);
      script(stim_command("ripple", k, freq, 512, stim, $sformatf("--seed %0d", 20 + k)),
             "stimulus");
      run_file(ch, stim, zoom_cfg_word(1, k, 0), freq, 8, k % 2, zoomed);
      write_vector(out, zoomed);
      script($sformatf("python3 dv/scripts/zoom_figures.py ripple %s %s --k %0d", stim, out, k),
             "ripple");
    end

    // Eight places in every folding band at k = 1 to 3, and in the two nearest bands at k = 8
    for (int k = 1; k <= 8; k++) begin
      int groups = k == 1 ? 1 : k == 2 ? 3 : k == 3 ? 7 : k == 8 ? 4 : 0;
      int points = k == 8 ? 1024 : 2048;
      string bands = k == 8 ? "--bands 1 2" : "";
      for (int g = 0; g < groups; g++) begin
        bit [31:0] freq = $urandom();
        string stim = $sformatf("%s/alias_k%0d_%0d.hex", dir, k, g);
        string out = $sformatf("%s/alias_k%0d_%0d.out", dir, k, g);
        script(stim_command("alias", k, freq, points, stim, $sformatf(
               "%s --places 8 --group %0d --seed %0d", bands, g, 40 + 8 * k + g)), "stimulus");
        run_file(ch, stim, zoom_cfg_word(1, k, 0), freq, 8, 1, zoomed);
        write_vector(out, zoomed);
        script($sformatf(
               "python3 dv/scripts/zoom_figures.py alias %s %s --k %0d --name zoom_rejection_k%0d_%0d",
               stim, out, k, k, g), "rejection");
      end
    end
  endtask
endclass

// Oscillator spurs over drawn FREQ values, with the drawn values also run through the block at k = 0
class test_zoom_spurs extends tb_zoom_figure;
  function new(tb_env env);
    super.new(env, "zoom_spurs");
    tb_log::watchdog = 2_000_000;
  endfunction

  task automatic body();
    int ch = 6;
    bit [31:0] zoomed[$];
    string freqs = "";
    env.load_window(0, 0, 10, 1);
    for (int r = 0; r < 6; r++) begin
      bit [31:0] freq = $urandom();
      string stim = $sformatf("%s/constant_%0d.hex", dir, r);
      freqs = {freqs, $sformatf(" 0x%08h", freq)};
      script(stim_command("constant", 0, freq, 4096, stim), "stimulus");
      run_file(ch, stim, zoom_cfg_word(1, 0, 0), freq, 10, r % 2, zoomed);
    end
    script($sformatf("python3 dv/scripts/zoom_figures.py spurs --draws 64 --seed 7 --freq%s",
                     freqs), "spurs");
  endtask
endclass

// Captures cut at the first sample of the firing frame's set and at the last sample of that set
class test_zoom_capture extends tb_zoom_base;
  localparam int PRE = 600;
  localparam int POST = 2000;
  localparam int LEVEL = 6400;

  function new(tb_env env);
    super.new(env, "zoom_capture");
    tb_log::watchdog = 3_000_000;
  endfunction

  function void signal(int ch, bit loud);
    env.dig.cfg[ch].pattern = loud ? PAT_TONE : PAT_RANDOM;
    env.dig.cfg[ch].amplitude = loud ? 20000 : 50;
  endfunction

  // Stream quiet samples until the first frame of the pending set has been queued and placed.
  // With HOP = N the old grid still holds one open frame unless the commit fell on its boundary.
  task automatic quiet_until_placed(int ch, bit [31:0] cfg, int unsigned at);
    bit [31:0] frames_before, frames;
    int unsigned chunks = 0;
    int unsigned open = (at - env.sb.track[ch].set_starts[$]) % 256 != 0;
    signal(ch, 0);
    env.read_counter(ch, C_FRAMES, frames_before);
    frames_before += open;
    do begin
      env.stream(ch, 1 << cfg[7:4]);
      env.wait_cycles(ZOOM_SETTLE_CYCLES);
      env.read_counter(ch, C_FRAMES, frames);
      chunks++;
    end while (frames <= frames_before && chunks < 4000);
    wait_all_records(ch);
    tb_log::check(!env.sb.track[ch].restart_wait, $sformatf(
                  "zoom_capture: ch%0d restart not placed after %0d chunks", ch, chunks));
  endtask

  // Stream quiet frames of the current set up to stored position at, then loud ones
  task automatic loud_frames(int ch, bit [31:0] cfg, int unsigned at, int frames);
    tb_track t = env.sb.track[ch];
    int d = 1 << cfg[7:4];
    int unsigned first = t.restarts.size() == 0 ? t.base : t.restarts[$].first;
    int unsigned quiet_end = first + hth_mz_fill(int'(cfg)) - 1 + (at - t.set_starts[$] - 1) * d;
    signal(ch, 0);
    if (env.dig.accepted(ch) <= quiet_end) env.stream(ch, quiet_end + 1 - env.dig.accepted(ch));
    tb_log::check(env.dig.accepted(ch) <= quiet_end + d, $sformatf(
                  "zoom_capture: %0d inputs taken, the loud frame at %0d starts at input %0d",
                  env.dig.accepted(ch), at, quiet_end + 1));
    signal(ch, 1);
    env.stream(ch, (frames << t.log2n) * d);
    signal(ch, 0);
  endtask

  // Wait for CAP_DONE and compare the capture record with the firing frame's set
  task automatic check_capture(int ch, tb_setup s, string what, bit expect_cut);
    tb_track t = env.sb.track[ch];
    bit [31:0] events;
    int unsigned waited = 0;
    int unsigned fired = t.fired_start;
    int unsigned set_first = 0;
    int unsigned set_end = t.zdata.size();
    longint start = longint'(fired) - PRE;
    longint stop = fired + POST;
    int unsigned offset = 0;
    bit cut = 0;
    int length;
    int unsigned bad = 0;

    // Bounds of the firing frame's set
    foreach (t.set_starts[i]) begin
      if (t.set_starts[i] <= fired) set_first = t.set_starts[i];
      else if (t.set_starts[i] < set_end) set_end = t.set_starts[i];
    end
    if (start < set_first) begin
      offset = set_first - start;
      start = set_first;
      cut = 1;
    end
    if (stop > set_end && set_end < t.zdata.size()) begin
      stop = set_end;
      cut = 1;
    end
    if (t.fired_seq < 0) return;
    tb_log::check(cut == expect_cut, $sformatf(
                  "zoom_capture: %s: the stimulus gave a capture %s", what, cut ? "cut" : "not cut"));
    do begin
      env.wait_cycles(100);
      waited += 100;
      env.ch_read(ch, C_EVENTS, events);
    end while (!events[EV_CAP_DONE] && waited < 200000);
    tb_log::check(events[EV_CAP_DONE] && !events[EV_CAP_SKIPPED], $sformatf(
                  "zoom_capture: %s: EVENTS 0x%04h, CAP_DONE expected", what, events));
    for (longint i = start; i < stop; i++)
      hth_m_capture_sample(ch, int'(i - start), int'(t.zdata[i]));
    if (cut) hth_m_capture_cut(ch, int'(offset));
    length = hth_m_capture_run(ch, int'(stop - start), 0);
    for (int i = 0; i < length; i++) begin
      bit [7:0] seen = env.mem.read_byte(s.cap_base + i);
      bit [7:0] expected = 8'(hth_m_cap_byte(ch, i));
      if (seen != expected) begin
        bad++;
        if (bad <= 8)
          tb_log::info($sformatf("  ch%0d capture byte %0d (%s): 0x%02h, expected 0x%02h", ch, i,
                                 i < 32 ? tb_sb::field_of(i) : i < 36 ? "cut offset" : "payload",
                                 seen, expected));
      end
    end
    tb_log::check(bad == 0, $sformatf(
                  "zoom_capture: %s: %0d of %0d capture bytes differ", what, bad, length));

    // Name a sample past the expected end, to tell the next set's first sample from a dropped one
    begin
      bit [31:0] words = {env.mem.read_byte(s.cap_base + 23), env.mem.read_byte(s.cap_base + 22),
                          env.mem.read_byte(s.cap_base + 21), env.mem.read_byte(s.cap_base + 20)};
      if (words > 4 * (stop - start)) begin
        bit [31:0] extra = {env.mem.read_byte(s.cap_base + length + 3),
                            env.mem.read_byte(s.cap_base + length + 2),
                            env.mem.read_byte(s.cap_base + length + 1),
                            env.mem.read_byte(s.cap_base + length)};
        tb_log::info($sformatf(
                     "  ch%0d capture sample %0d past the set's end: 0x%08h; stored sample %0d is 0x%08h",
                     ch, stop - start, extra, stop, stop < t.zdata.size() ? t.zdata[stop] : 0));
      end
    end
    tb_log::info($sformatf(
                 "zoom_capture: %s: frame %0d at stored sample %0d, set from %0d to %0d, capture of %0d samples from %0d, offset %0d",
                 what, t.fired_seq, fired, set_first, set_end, stop - start, start, offset));
    env.mem.poison(s.cap_base, s.cap_size);
    env.apb.wr(ch_addr(ch, C_EVENTS), 32'h7FF);
  endtask

  // Print the sample that a set would have stored first after its end, from a spare chain
  function void old_sample(int ch, bit [31:0] cfg, bit [31:0] freq, int unsigned first_input,
                           int unsigned set_first, int unsigned set_end);
    int unsigned made = 0;
    int spare = (ch + 1) % 8;
    hth_mz_restart(spare, int'(cfg), int'(freq));
    for (int unsigned i = first_input; i < env.dig.accepted(ch); i++) begin
      if (hth_mz_push(spare, int'(env.dig.data[ch][i])) != 0) begin
        if (made == set_end - set_first) begin
          tb_log::info($sformatf(
                       "zoom_capture: the ended set's output after its last stored sample is 0x%08h, from input %0d",
                       hth_mz_out(spare), i));
          return;
        end
        made++;
      end
    end
  endfunction

  task automatic body();
    int ch = 2;
    bit [31:0] cfg = zoom_cfg_word(1, 1, 0);
    bit [31:0] freq = turn(0.2);
    bit [31:0] value;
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

    // Set A fires on its first frame, whose capture would start before the enable: skipped, not cut
    signal(ch, 1);
    env.stream(ch, inputs_for(cfg, 256));
    signal(ch, 0);
    env.stream(ch, 256 << cfg[7:4]);
    wait_all_records(ch);
    env.wait_cycles(2000);
    tb_log::check_eq(env.sb.track[ch].firings, 1, "zoom_capture: model firings in set A");
    expect_event(ch, EV_CAP_SKIPPED, 1, "CAP_SKIPPED of the capture before the enable");
    expect_event(ch, EV_CAP_DONE, 0, "CAP_DONE of the capture before the enable");
    expect_counter(ch, C_CAP_SKIPS, 1, "CAP_SKIPS");
    env.apb.wr(ch_addr(ch, C_EVENTS), 32'h7FF);

    // Set B fires on its second frame, less than PRE after its first sample
    freq = turn(0.21);
    zoom_commit(ch, cfg, freq);
    quiet_until_placed(ch, cfg, env.sb.track[ch].stream_len());
    loud_frames(ch, cfg, env.sb.track[ch].set_starts[$] + 256, 1);
    env.stream(ch, inputs_for(cfg, 9 * 256));
    wait_all_records(ch);
    tb_log::check_eq(env.sb.track[ch].firings, 2, "zoom_capture: model firings in set B");
    check_capture(ch, s, "cut at the start", 1);

    // Set C fires on its fourth frame; set D starts before the capture has POST samples
    freq = turn(0.19);
    zoom_commit(ch, cfg, freq);
    quiet_until_placed(ch, cfg, env.sb.track[ch].stream_len());
    loud_frames(ch, cfg, env.sb.track[ch].set_starts[$] + 768, 1);
    env.stream(ch, inputs_for(cfg, 256));
    wait_all_records(ch);
    tb_log::check_eq(env.sb.track[ch].firings, 3, "zoom_capture: model firings in set C");
    expect_counter(ch, C_TRIGGERS, 3, "TRIGGERS");
    zoom_commit(ch, cfg, turn(0.22));
    env.stream(ch, inputs_for(cfg, 4 * 256));
    wait_all_records(ch);
    check_capture(ch, s, "cut at the end", 1);
    old_sample(ch, cfg, freq, env.sb.track[ch].restarts[1].first, env.sb.track[ch].set_starts[2],
               env.sb.track[ch].set_starts[3]);
    check_channel(ch, "captures");
    env.disable_channel(ch);
  endtask
endclass

// Inputs whose mixer sums fall exactly halfway, so that the mixer's ties to even show at k = 0
class test_zoom_ties extends tb_zoom_figure;
  function new(tb_env env);
    super.new(env, "zoom_ties");
    tb_log::watchdog = 1_000_000;
  endfunction

  task automatic body();
    int ch = 4;
    bit [31:0] zoomed[$];
    env.load_window(0, 0, 10, 0);
    for (int r = 0; r < 3; r++) begin
      bit [31:0] freq = $urandom();
      string stim = $sformatf("%s/ties_%0d.hex", dir, r);
      script(stim_command("ties", 0, freq, 2048, stim, $sformatf("--seed %0d", 60 + r)), "stimulus");
      run_file(ch, stim, zoom_cfg_word(1, 0, 0), freq, 8, 1, zoomed);
      tb_log::check(env.sb.matched[ch] == 8, $sformatf(
                    "zoom_ties: run %0d matched %0d raw records of 8", r, env.sb.matched[ch]));
    end

    // Impulses that put H_L's sums halfway at k = 1, with GAIN 2 so that every line LSB shows
    begin
      string stim = $sformatf("%s/stage_ties.hex", dir);
      script(stim_command("stage_ties", 1, 32'h0400_0000, 1024, stim, "--seed 63"), "stimulus");
      run_file(ch, stim, zoom_cfg_word(1, 1, 2), 32'h0400_0000, 8, 1, zoomed);
      tb_log::check(env.sb.matched[ch] == 4, $sformatf(
                    "zoom_ties: stage ties matched %0d raw records of 4", env.sb.matched[ch]));
    end
  endtask
endclass
