// IQ capture and draining tests

import "DPI-C" function void hth_m_frame_late(
  int ch,
  int seq
);

localparam bit [7:0] C_CAPTURE_COUNT = 8'hE8;
localparam bit [7:0] C_CAPTURE_SKIPS = 8'hEC;
localparam int CAP_INTERVAL = 32;
localparam int TRIG_LAT = 64;
localparam longint unsigned DRAIN_LIMIT = 32768;

// The specification gives no store latency, so a word counts as complete this
// many cycles after the intake took its last sample from the zoom unit.
localparam int STORE_SLACK = 32;

// A firing frame and the configuration it started with
class tb_firing;
  int ch;
  int unsigned seq;
  int unsigned start;
  bit [63:0] stamp;
  int log2n;
  int hop;
  int pre;
  int post;

  function string describe();
    return $sformatf(
        "ch%0d frame %0d at sample %0d stamped 0x%016h, N=%0d HOP=%0d PRE=%0d POST=%0d",
        ch,
        seq,
        start,
        stamp,
        1 << log2n,
        hop,
        pre,
        post
    );
  endfunction
endclass

// Expected capture records, from the samples the digitizer sent
class tb_capture_ref;
  static function int unsigned window_bytes(int unsigned samples);
    return 64 + 16 * ((samples + 3) / 4);
  endfunction

  // Build the record of a capture that took the given samples, zero padded to whole beats
  static function tb_bytes_t record(tb_firing f, bit [31:0] samples[$], bit truncated);
    tb_bytes_t rec = new[window_bytes(samples.size())];
    bit [63:0] fields[int unsigned];
    int widths[int unsigned];
    foreach (rec[i]) rec[i] = 8'h00;

    // Place the header fields, little-endian
    fields[0]  = 3;
    widths[0]  = 1;
    fields[1]  = f.ch;
    widths[1]  = 1;
    fields[2]  = f.log2n;
    widths[2]  = 1;
    fields[4]  = f.seq;
    widths[4]  = 4;
    fields[8]  = f.stamp;
    widths[8]  = 8;
    fields[18] = truncated ? 16'h0018 : 16'h0008;
    widths[18] = 2;
    fields[20] = 4 * samples.size();
    widths[20] = 4;
    fields[24] = f.pre;
    widths[24] = 2;
    fields[26] = f.post;
    widths[26] = 2;
    fields[28] = f.hop;
    widths[28] = 2;

    // These tests commit no zoom field, so the committed zoom set is the firing frame's
    begin
      bit [31:0] zoom_cfg = hth_m_reg_read(f.ch, 32'hA8);
      fields[30] = {zoom_cfg[10:8], zoom_cfg[7:4], zoom_cfg[0]};
      widths[30] = 1;
      fields[31] = hth_m_zoom_count(f.ch);
      widths[31] = 1;
    end
    foreach (fields[at]) for (int i = 0; i < widths[at]; i++) rec[at+i] = fields[at][8*i+:8];

    // Place the samples in the format of the stream
    foreach (samples[k]) for (int i = 0; i < 4; i++) rec[64+4*k+i] = samples[k][8*i+:8];
    return rec;
  endfunction

  static function string field_of(int unsigned offset);
    if (offset >= 64) return $sformatf("sample %0d", (offset - 64) / 4);
    case (offset)
      0: return "kind";
      1: return "channel";
      2: return "log2N";
      3: return "log2P";
      4, 5, 6, 7: return "sequence";
      8, 9, 10, 11, 12, 13, 14, 15: return "time stamp";
      16, 17: return "block exponent";
      18, 19: return "flags";
      20, 21, 22, 23: return "payload length";
      24, 25: return "PRE";
      26, 27: return "POST";
      28, 29: return "HOP";
      30: return "zoom set";
      31: return "restart count";
      default: return "reserved";
    endcase
  endfunction
endclass

// Helpers shared by the capture and drain tests
class tb_capture_test extends tb_test;
  longint unsigned disable_asked = 0;
  longint unsigned disable_done  = 0;

  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  // Set up an armed trace channel with a capture window that fits exactly
  function tb_setup armed(int ch, int log2n, int hop, int log2p, int pre, int post);
    tb_setup s = new(ch);
    s.log2n = log2n;
    s.hop = hop;
    s.log2p = log2p;
    s.detector = 0;
    s.trace_mode = 0;
    s.tr_size = 1 << log2p;
    s.slot_log2 = clog2(64 + 2 * (1 << log2p));
    if (s.slot_log2 < 6) s.slot_log2 = 6;
    s.slot_count = 16;
    s.arm = 1;
    s.pre = pre;
    s.post = post;
    s.cap_size = tb_capture_ref::window_bytes(pre + post);
    return s;
  endfunction

  task automatic set_mask(int tr_base, int points, int level);
    for (int j = 0; j < points; j += 2) begin
      env.apb.wr(MASK_BASE + 16'(2 * (tr_base + j)), {16'(level), 16'(level)});
      hth_m_mask_write(tr_base + j, level);
      hth_m_mask_write(tr_base + j + 1, level);
    end
  endtask

  static function tb_chan_cfg quiet(int period);
    tb_chan_cfg c = new();
    c.period = period;
    c.pattern = PAT_RANDOM;
    c.amplitude = 50;
    return c;
  endfunction

  static function tb_chan_cfg loud(int period);
    tb_chan_cfg c = new();
    c.period = period;
    c.pattern = PAT_TONE;
    c.amplitude = 20000;
    c.tone_milli = 203;
    return c;
  endfunction

  // Start a quiet stream with a loud span that should fire the trigger
  function void stream_with_tone(int ch, int period, int unsigned total, int unsigned loud_from,
                                 int unsigned loud_count);
    env.dig.cfg[ch] = quiet(period);
    env.dig.burst(ch, loud(period), loud_from, loud_count);
    env.dig.start(ch, total);
  endfunction

  task automatic clear_events(int ch);
    env.apb.wr(ch_addr(ch, C_EVENTS), 32'h7FF);
  endtask

  task automatic expect_status(int ch, int bit_index, bit expected, string what);
    bit [31:0] status;
    env.ch_status(ch, status);
    tb_log::check(
        status[bit_index] == expected, $sformatf(
        "ch%0d STATUS 0x%02h: %s bit %0d should be %0d", ch, status, what, bit_index, expected));
  endtask

  // Wait for one event of one channel through o_irq, which gives its cycle
  task automatic wait_irq(int ch, int event_bit, longint unsigned limit, output bit seen,
                          output longint unsigned at);
    longint unsigned waited = 0;
    env.apb.wr(ch_addr(ch, C_IRQ_EN), 32'h1 << event_bit);
    seen = 0;
    at   = 0;
    while (waited < limit) begin
      @(env.ctl.cb);
      waited++;
      if (env.ctl.cb.irq) begin
        seen = 1;
        at   = env.dig.cycle;
        break;
      end
    end
    env.apb.wr(ch_addr(ch, C_IRQ_EN), 32'h0);
    if (seen) expect_event(ch, event_bit, 1, "event behind o_irq");
  endtask

  // Poll EVENTS until an event is set or a cycle limit passes
  task automatic wait_event(int ch, int event_bit, longint unsigned limit, output bit seen);
    bit [31:0] events;
    longint unsigned waited = 0;
    seen = 0;
    while (waited < limit) begin
      env.ch_read(ch, C_EVENTS, events);
      if (events[event_bit]) begin
        seen = 1;
        break;
      end
      env.wait_cycles(50);
      waited += 50;
    end
  endtask

  // Describe the frame that the model fired on, with the configuration it started with
  function tb_firing firing(int ch, int log2n, int hop, int pre, int post);
    tb_firing f = new();
    tb_track  t = env.sb.track[ch];
    t.advance();
    f.ch = ch;
    f.seq = t.fired_seq < 0 ? 0 : int'(t.fired_seq);
    f.start = t.fired_start;
    f.stamp = t.fired_seq < 0 ? 64'h0 : env.dig.stamp[ch][t.base+t.fired_start];
    f.log2n = log2n;
    f.hop = hop;
    f.pre = pre;
    f.post = post;
    return f;
  endfunction

  // The samples a capture takes, by their count since the enable
  function void capture_samples(tb_firing f, int unsigned count, ref bit [31:0] samples[$]);
    tb_track t = env.sb.track[f.ch];
    samples.delete();
    for (int unsigned k = 0; k < count; k++) begin
      int unsigned index = t.base + f.start - f.pre + k;
      if (index < env.dig.data[f.ch].size()) samples.push_back(env.dig.data[f.ch][index]);
    end
  endfunction

  // Latest cycle for CAP_DONE, with every word served within CAP_INTERVAL of being complete
  function longint unsigned done_bound(tb_firing f, int unsigned count, longint unsigned fired_at,
                                       int b_max);
    tb_track t = env.sb.track[f.ch];
    longint unsigned served = fired_at;
    for (int unsigned w = 0; w < (count + 3) / 4; w++) begin
      int unsigned last = 4 * w + 3 < count ? 4 * w + 3 : count - 1;
      longint unsigned ready =
          env.dig.taken_at[f.ch][t.base+f.start-f.pre+last] + ZOOM_PASS_LAT + 1 + STORE_SLACK;
      served = (ready > served ? ready : served) + CAP_INTERVAL;
    end
    return served + TRIG_LAT + 3 * (b_max + 20);
  endfunction

  // Compare the capture window with the expected record and check its bursts
  function void check_capture(tb_firing f, bit [31:0] cap_base, int unsigned cap_size,
                              int unsigned first_burst, int unsigned count, bit truncated,
                              string what);
    bit [31:0] samples[$];
    tb_bytes_t expected;
    int unsigned bad = 0;
    int unsigned found[$];
    int unsigned header_burst = 0;
    bit header_seen = 0;
    int unsigned stray = 0;
    capture_samples(f, count, samples);
    tb_log::check_eq(samples.size(), count, $sformatf("%s: samples sent for the capture", what));
    expected = tb_capture_ref::record(f, samples, truncated);
    foreach (expected[i]) begin
      bit [7:0] seen = env.mem.read_byte(cap_base + i);
      if (seen != expected[i]) begin
        bad++;
        if (bad <= 8)
          tb_log::info($sformatf(
                       "  %s byte %0d (%s): 0x%02h, expected 0x%02h",
                       what,
                       i,
                       tb_capture_ref::field_of(
                           i
                       ),
                       seen,
                       expected[i]
                       ));
      end
    end
    tb_log::check(bad == 0, $sformatf(
                  "%s: %0d of %0d capture bytes differ (%s, %0d samples%s)",
                  what,
                  bad,
                  expected.size(),
                  f.describe(),
                  count,
                  truncated ? ", truncated" : ""
                  ));

    // Check that the header went last and nothing landed past the record
    env.mem.bursts_in(cap_base, cap_size, first_burst, found);
    foreach (found[i]) begin
      if (env.mem.log[found[i]].addr == cap_base) begin
        header_seen  = 1;
        header_burst = found[i];
      end
    end
    tb_log::check(header_seen, $sformatf("%s: no burst wrote the capture header", what));
    foreach (found[i])
    tb_log::check(found[i] <= header_burst, $sformatf(
                  "%s: burst %0d at 0x%08h issued after the header burst %0d",
                  what,
                  found[i],
                  env.mem.log[found[i]].addr,
                  header_burst
                  ));
    for (
        longint unsigned a = longint'(cap_base) + expected.size();
        a < longint'(cap_base) + cap_size;
        a += 16
    )
    if (env.mem.written(32'(a))) stray++;
    tb_log::check(stray == 0, $sformatf(
                  "%s: %0d beats written in the window past the record's %0d bytes",
                  what,
                  stray,
                  expected.size()
                  ));
    if (bad != 0) show_bursts(found, cap_base);
    tb_log::info($sformatf(
                 "%s: capture of %0d samples in %0d bursts compared, %0d bytes differ (%s)",
                 what,
                 count,
                 found.size(),
                 bad,
                 f.describe()
                 ));
  endfunction

  // Compare the capture window, padding included, with the model's capture record
  function void compare_model_capture(tb_firing f, bit [31:0] cap_base, int unsigned count,
                                      bit truncated, string what);
    tb_track t = env.sb.track[f.ch];
    int unsigned bad = 0;
    int unsigned bytes = tb_capture_ref::window_bytes(count);
    int length;
    for (int unsigned k = 0; k < count; k++)
    hth_m_capture_sample(f.ch, k, int'(env.dig.data[f.ch][t.base+f.start-f.pre+k]));
    length = hth_m_capture_run(f.ch, count, truncated);
    tb_log::check_eq(length, 64 + 4 * count, {what, ": model capture record length"});
    for (int unsigned i = 0; i < bytes; i++) begin
      bit [7:0] seen = env.mem.read_byte(cap_base + i);
      bit [7:0] expected = 8'(hth_m_cap_byte(f.ch, i));
      if (seen != expected) begin
        bad++;
        if (bad <= 8)
          tb_log::info($sformatf(
                       "  %s byte %0d (%s): 0x%02h, model 0x%02h",
                       what,
                       i,
                       tb_capture_ref::field_of(
                           i
                       ),
                       seen,
                       expected
                       ));
      end
    end
    tb_log::check(bad == 0, $sformatf(
                  "%s: %0d of %0d capture bytes differ from the model", what, bad, bytes));
  endfunction

  // Print the bursts of a capture window to locate a mismatch
  function void show_bursts(int unsigned found[$], bit [31:0] cap_base);
    foreach (found[i]) begin
      tb_burst_t b = env.mem.log[found[i]];
      if (i >= 24) break;
      tb_log::info($sformatf(
                   "  burst %0d at +0x%0h, %0d beats, address at cycle %0d, response %0d at cycle %0d%s",
                   found[i],
                   b.addr - cap_base,
                   b.beats,
                   b.aw_cycle,
                   b.resp,
                   b.resp_cycle,
                   b.abandoned ? ", abandoned" : (b.responded ? "" : ", no response")
                   ));
    end
  endfunction

  // Check that a skipped capture wrote nothing into its window
  function void check_window_empty(bit [31:0] cap_base, int unsigned cap_size,
                                   int unsigned first_burst, string what);
    int unsigned found[$];
    env.mem.bursts_in(cap_base, cap_size, first_burst, found);
    tb_log::check(found.size() == 0, $sformatf(
                  "%s: %0d bursts written into the capture window", what, found.size()));
  endfunction

  // Wait for CAP_DONE and check that it follows the last write response of the window
  task automatic wait_capture(int ch, bit [31:0] cap_base, int unsigned cap_size,
                              longint unsigned limit, output bit seen, output longint unsigned at);
    wait_irq(ch, EV_CAP_DONE, limit, seen, at);
    tb_log::check(seen, $sformatf("ch%0d: no CAP_DONE within %0d cycles", ch, limit));
    if (seen)
      tb_log::check_eq(env.mem.pending_in(cap_base, cap_size), 0, $sformatf(
                       "ch%0d: capture bursts without a response at CAP_DONE", ch));
  endtask

  // Clear ENABLE and time the drain against the bound of the specification
  task automatic disable_timed(int ch, output longint unsigned took, output bit over);
    bit [31:0] status;
    longint unsigned start;
    longint unsigned stalls;
    longint unsigned last_busy;
    longint unsigned allowed;
    disable_asked = env.dig.cycle;
    env.apb.wr(ch_addr(ch, C_CTRL), 32'h0);
    start = env.dig.cycle;
    disable_done = start;
    stalls = env.mem.stall_cycles;
    hth_m_disable(ch);
    last_busy = start;
    over = 0;
    forever begin
      longint unsigned asked = env.dig.cycle;
      env.ch_status(ch, status);
      if (!status[ST_DRAINING]) break;
      last_busy = asked;
      allowed   = DRAIN_LIMIT + (env.mem.stall_cycles - stalls);
      if (last_busy - start > allowed) begin
        over = 1;
        break;
      end
    end
    took = last_busy - start;
    tb_log::check(!over, $sformatf(
                  "ch%0d: still draining %0d cycles after the enable fell, bound %0d (%0d stalled)",
                  ch,
                  took,
                  DRAIN_LIMIT + (env.mem.stall_cycles - stalls),
                  env.mem.stall_cycles - stalls
                  ));
    tb_log::check(!status[ST_ENABLED] && !status[ST_CAPTURE_ACTIVE], $sformatf(
                  "ch%0d: STATUS 0x%02h after the drain", ch, status));
    env.apb.read_check(R_CH_STATE, 32'h0, 32'h1_01 << ch, $sformatf(
                       "CH_STATE bits of ch%0d after the drain", ch));
    tb_log::info($sformatf(
                 "ch%0d: drain over at most %0d cycles after the enable fell (%0d stalled)",
                 ch,
                 took,
                 env.mem.stall_cycles - stalls
                 ));
    hth_m_drained(ch);
    env.sb.check_ring(ch);
    env.sb.active[ch] = 0;
    env.mem.remove_regions(ch);
  endtask

  // Stop a channel's stream, disable it and time its drain
  task automatic retire(int ch);
    longint unsigned took;
    bit over;
    env.dig.stop(ch);
    env.dig.wait_quiet(ch);
    disable_timed(ch, took, over);
  endtask

  // Wait until the stream of a channel has been taken
  task automatic wait_stream(int ch, longint unsigned limit = 2_000_000);
    longint unsigned waited = 0;
    while ((env.dig.on[ch] || env.dig.busy(
        ch
    )) && waited < limit) begin
      env.wait_cycles(64);
      waited += 64;
    end
    tb_log::check(!env.dig.on[ch], $sformatf("ch%0d: stream not over after %0d cycles", ch, waited
                  ));
  endtask

  // Check the record counters of a channel that lost nothing
  task automatic expect_lossless(int ch, string what);
    env.sb.track[ch].advance();
    env.wait_records(ch, env.sb.track[ch].records_expected);
    expect_counter(ch, C_SAMPLE_DROPS, 0, {what, " SAMPLE_DROPS"});
    expect_counter(ch, C_FRAME_DROPS, 0, {what, " FRAME_DROPS"});
    expect_counter(ch, C_RECORD_DROPS, 0, {what, " RECORD_DROPS"});
    expect_counter(ch, C_FRAMES, env.sb.track[ch].seq, {what, " FRAMES"});
    tb_log::check(
        env.sb.matched[ch] == env.sb.track[ch].records_expected &&
                      env.sb.missing[ch] == 0 && env.sb.mismatched[ch] == 0 &&
                      env.sb.seq_gaps[ch] == 0,
        $sformatf(
        "%s: %0d of %0d records matched, %0d missing, %0d differ, %0d sequence gaps",
        what,
        env.sb.matched[ch],
        env.sb.track[ch].records_expected,
        env.sb.missing[ch],
        env.sb.mismatched[ch],
        env.sb.seq_gaps[ch]
        ));
  endtask
endclass

// 80 MS/s, 4096 points, PRE and POST, with the capture read bit-exact
class test_capture_rate extends tb_capture_test;
  function new(tb_env env);
    super.new(env, "capture");
    tb_log::watchdog = 600_000;
  endfunction

  // Refuse an enable whose capture window is one byte short
  task automatic refuse_small_window(int ch, tb_setup s);
    bit err;
    tb_setup short_window = armed(ch, s.log2n, s.hop, s.log2p, s.pre, s.post);
    short_window.cap_size = s.cap_size - 1;
    env.ch_write(ch, C_FS_PART, fs_part_word(s.fs_base, s.fs_count));
    env.ch_write(ch, C_TR_PART, tr_part_word(s.tr_base, s.tr_size));
    env.ch_write(ch, C_RING_BASE, s.ring_base);
    env.ch_write(ch, C_RING_CFG, ring_cfg_word(s.slot_log2, s.slot_count));
    env.ch_write(ch, C_CAP_BASE, s.cap_base);
    env.ch_write(ch, C_CAP_SIZE, short_window.cap_size);
    env.ch_write(ch, C_FFT_CFG, s.fft_cfg());
    env.ch_write(ch, C_HOP, s.hop);
    env.ch_write(ch, C_DET_CFG, s.det_cfg());
    env.ch_write(ch, C_TRIG_CFG, 1);
    env.ch_write(ch, C_PRE, s.pre);
    env.ch_write(ch, C_POST, s.post);
    env.apb.write_check(ch_addr(ch, C_CTRL), 32'h2, 0, "commit on the disabled channel");
    env.apb.write(ch_addr(ch, C_CTRL), 32'h1, err);
    tb_log::check(err, "capture: enable with a capture window one byte short was taken");
    expect_event(ch, EV_CFG_ERR, 1, "CFG_ERR after the short window");
    expect_status(ch, ST_ENABLED, 0, "ENABLED after the refused enable");
    if (!err) env.apb.wr(ch_addr(ch, C_CTRL), 32'h0);
    clear_events(ch);
  endtask

  task automatic body();
    int ch = 0;
    int pre = 1000;
    int post = 12000;
    int frames = 16;
    int unsigned total = 4096 + (frames - 1) * 2048;
    tb_setup s = armed(ch, 12, 2048, 8, pre, post);
    tb_firing f;
    bit seen;
    longint unsigned fired_at;
    longint unsigned done_at;
    bit [31:0] status;
    int unsigned first_burst;

    s.fs_base = 0;
    s.fs_count = 64;
    s.tr_base = 0;
    s.slot_count = 64;
    env.load_window(0, 0, 12, 1);
    set_mask(s.tr_base, 256, 6400);
    tb_log::info("capture: an enable with a window one byte short");
    refuse_small_window(ch, s);

    // Reserve a frame every 2048 cycles, as at 80 MS/s and 50% overlap, with the margin of B
    env.ch_write(ch, C_PERIOD, 2048);
    env.ch_write(ch, C_QUANTUM, budget_cost(12));
    env.ch_write(ch, C_RESERVE, 35);
    env.configure(ch, s);
    env.mem.poison(s.cap_base, s.cap_size);
    first_burst = env.mem.bursts;
    expect_status(ch, ST_ARMED, 1, "ARMED after the enable");

    // Stream a sample a cycle with a tone from the middle of frame 5
    tb_log::info($sformatf(
                 "capture: %0d samples at 80 MS/s, a tone from sample %0d", total, 5 * 2048 + 700));
    clear_events(ch);
    stream_with_tone(ch, 1, total, 5 * 2048 + 700, 3000);
    wait_irq(ch, EV_TRIGGER, 200000, seen, fired_at);
    tb_log::check(seen, "capture: the trigger did not fire");
    env.ch_status(ch, status);
    tb_log::check(
        status[ST_FIRED] && status[ST_CAPTURE_ACTIVE] && !status[ST_ARMED], $sformatf(
        "capture: STATUS 0x%02h after the firing, FIRED and CAPTURE_ACTIVE expected", status));
    wait_capture(ch, s.cap_base, s.cap_size, 300000, seen, done_at);
    f = firing(ch, 12, 2048, pre, post);
    tb_log::check_eq(env.sb.track[ch].firings, 1, "capture: model firings");
    if (seen) check_capture(f, s.cap_base, s.cap_size, first_burst, pre + post, 0, "capture");
    tb_log::info($sformatf(
                 "capture: %s, fired at cycle %0d, CAP_DONE at cycle %0d, last sample taken at cycle %0d",
                 f.describe(),
                 fired_at,
                 done_at,
                 env.dig.taken_at[ch][env.sb.track[ch].base+f.start+post-1]
                 ));
    expect_status(ch, ST_CAPTURE_ACTIVE, 0, "CAPTURE_ACTIVE after CAP_DONE");

    // Check that nothing was lost and the counters
    wait_stream(ch);
    expect_lossless(ch, "capture");
    expect_counter(ch, C_TRIGGERS, 1, "TRIGGERS");
    expect_counter(ch, C_CAPTURE_COUNT, 1, "CAPTURES");
    expect_counter(ch, C_CAPTURE_SKIPS, 0, "CAP_SKIPS");
    expect_counter(ch, C_RECORDS, frames, "RECORDS");
    expect_event(ch, EV_CAP_SKIPPED, 0, "CAP_SKIPPED");
    expect_event(ch, EV_SAMPLE_DROP, 0, "SAMPLE_DROP");
    expect_status(ch, ST_FIRED, 1, "FIRED at the end");
    retire(ch);
  endtask
endclass

// A commit pending on a loud frame: it fires with the old set when decided before the next
// frame start, and not at all when decided after it
class test_capture_commit extends tb_capture_test;
  function new(tb_env env);
    super.new(env, "capture_commit");
    tb_log::watchdog = 800_000;
  endfunction

  task automatic body();
    tb_log::info("capture_commit: the firing frame's decision comes before the next frame start");
    commit_on_firing(2, 32, 2048, 1);
    tb_log::info("capture_commit: the next frame start comes before the loud frame's decision");
    commit_on_firing(6, 40, 4096, 0);
  endtask

  // Commit PRE, POST, HOP and DET_CFG inside a loud frame, then fire on the new set
  task automatic commit_on_firing(int ch, int fs_base, int tr_base, bit pause);
    tb_setup s = armed(ch, 8, 256, 5, 300, 500);
    tb_firing f;
    bit seen;
    longint unsigned at;
    bit [31:0] value;
    int unsigned first_burst;
    string what = $sformatf("capture_commit ch%0d", ch);

    s.fs_base   = fs_base;
    s.fs_count  = 4;
    s.tr_base   = tr_base;
    s.tr_size   = 64;
    s.slot_log2 = 8;
    s.cap_size  = 4096;
    s.table_id  = 3;
    s.win_base  = 8;
    env.load_window(3, 8, 8, 1);
    set_mask(s.tr_base, 64, 6400);
    env.configure(ch, s);
    env.mem.poison(s.cap_base, s.cap_size);
    first_burst = env.mem.bursts;
    clear_events(ch);

    // Three quiet frames, then a loud frame with a commit written inside it
    env.dig.cfg[ch] = quiet(2);
    env.stream(ch, 3 * 256);
    env.dig.cfg[ch] = loud(2);
    env.stream(ch, 100);
    env.commit_running(ch, '{C_PRE, C_POST, C_HOP, C_DET_CFG},
                       '{32'd200, 32'd700, 32'd128, det_cfg_word(6, 1, 0, 0)});
    expect_status(ch, ST_COMMIT_PENDING, 1, "COMMIT_PENDING inside the loud frame");

    // Without the pause, frame 4 takes the commit a few cycles after frame 3 ends, before its decision
    if (!pause) hth_m_frame_late(ch, 3);
    env.stream(ch, 156);

    // Either wait for the decision or start the next frame at once
    if (pause) begin
      wait_irq(ch, EV_TRIGGER, 20000, seen, at);
      tb_log::check(seen, {what, ": no firing while the stream paused after the loud frame"});
      expect_status(ch, ST_FIRED, 1, "FIRED before the next frame start");
      expect_status(ch, ST_COMMIT_PENDING, 1, "COMMIT_PENDING before the next frame start");
    end
    env.dig.cfg[ch] = quiet(2);
    env.stream(ch, 700);
    if (pause) begin
      wait_capture(ch, s.cap_base, s.cap_size, 100000, seen, at);
      f = firing(ch, 8, 256, 300, 500);
      tb_log::check_eq(f.seq, 3, {what, ": frame the model fired on"});
      if (seen) check_capture(f, s.cap_base, s.cap_size, first_burst, 800, 0, {what, " first"});
    end else begin
      // A re-arm point lies between frame 3's start and its decision, so nothing fires
      env.sb.track[ch].advance();
      env.wait_records(ch, env.sb.track[ch].records_expected);
      env.wait_cycles(2000);
      tb_log::check_eq(env.sb.track[ch].firings, 0, {what, ": model firings"});
      expect_counter(ch, C_TRIGGERS, 0, "TRIGGERS after a loud frame decided after the re-arm point");
      expect_event(ch, EV_TRIGGER, 0, "TRIGGER after a loud frame decided after the re-arm point");
      expect_event(ch, EV_CAP_DONE, 0, "CAP_DONE after a loud frame decided after the re-arm point");
      check_window_empty(s.cap_base, s.cap_size, first_burst, {what, " first"});
    end
    expect_status(ch, ST_COMMIT_PENDING, 0, "COMMIT_PENDING after the next frame start");
    expect_status(ch, ST_FIRED, 0,
                  pause ? "FIRED cleared by the commit after the decision" :
                      "FIRED after a frame decided after the re-arm point");
    expect_status(ch, ST_ARMED, 1, "ARMED after the commit and the decision");
    env.ch_read(ch, C_COMMITTED + 8'h04, value);
    tb_log::check_eq(value, 128, {what, ": committed HOP after the next frame start"});
    env.ch_read(ch, C_COMMITTED + 8'h10, value);
    tb_log::check_eq(value, 200, {what, ": committed PRE after the next frame start"});
    env.sb.track[ch].advance();
    env.wait_records(ch, env.sb.track[ch].records_expected);

    // Fire again on the new set, which the trigger is armed for in both cases
    env.mem.poison(s.cap_base, s.cap_size);
    first_burst = env.mem.bursts;
    clear_events(ch);
    env.dig.cfg[ch] = loud(2);
    env.stream(ch, 256);
    env.dig.cfg[ch] = quiet(2);
    env.stream(ch, 900);
    wait_capture(ch, s.cap_base, s.cap_size, 100000, seen, at);
    f = firing(ch, 8, 128, 200, 700);
    tb_log::check_eq(env.sb.track[ch].firings, pause ? 2 : 1, {what, ": model firings"});
    if (seen) check_capture(f, s.cap_base, s.cap_size, first_burst, 900, 0, {what, " second"});
    expect_lossless(ch, what);
    expect_counter(ch, C_TRIGGERS, pause ? 2 : 1, "TRIGGERS");
    expect_counter(ch, C_CAPTURE_COUNT, pause ? 2 : 1, "CAPTURES");
    expect_counter(ch, C_CAPTURE_SKIPS, 0, "CAP_SKIPS");
    retire(ch);
  endtask
endclass

// A capture at 1 MS/s waiting for its post-trigger samples beside a reserved 20 MS/s capture
class test_capture_two extends tb_capture_test;
  function new(tb_env env);
    super.new(env, "capture_two");
    tb_log::watchdog = 900_000;
  endfunction

  task automatic body();
    int slow = 1;
    int fast = 4;
    tb_setup a = armed(slow, 8, 256, 5, 256, 2048);
    tb_setup b = armed(fast, 10, 512, 8, 512, 1536);
    tb_firing fa;
    tb_firing fb;
    bit seen;
    longint unsigned a_fired;
    longint unsigned b_fired;
    longint unsigned a_done;
    longint unsigned b_done;
    longint unsigned bound;
    bit [31:0] status;
    int unsigned a_first;
    int unsigned b_first;
    int b_max = 4 + 256 / 8;

    a.fs_base  = 0;
    a.fs_count = 8;
    a.tr_base  = 0;
    b.fs_base  = 16;
    b.fs_count = 8;
    b.tr_base  = 1024;
    env.load_window(0, 0, 8, 1);
    env.load_window(1, 0, 10, 1);
    b.table_id = 1;
    set_mask(a.tr_base, 32, 6400);
    set_mask(b.tr_base, 256, 6400);
    env.configure(slow, a);
    env.ch_write(fast, C_PERIOD, 2048);
    env.ch_write(fast, C_QUANTUM, budget_cost(10));
    env.ch_write(fast, C_RESERVE, 35);
    env.configure(fast, b);
    env.mem.poison(a.cap_base, a.cap_size);
    env.mem.poison(b.cap_base, b.cap_size);
    a_first = env.mem.bursts;
    clear_events(slow);
    clear_events(fast);

    // Fire the slow channel on frame 2; its capture then waits about 160,000 cycles
    tb_log::info("capture_two: ch1 at 1 MS/s fires and waits for 2048 post-trigger samples");
    stream_with_tone(slow, 80, 3072 + 256, 512, 256);
    wait_irq(slow, EV_TRIGGER, 400000, seen, a_fired);
    tb_log::check(seen, "capture_two: ch1 did not fire");

    // Fire the reserved channel while the slow capture waits
    tb_log::info("capture_two: ch4 at 20 MS/s, N=1024, PRE 512, fires during the ch1 capture");
    b_first = env.mem.bursts;
    stream_with_tone(fast, 4, 1024 + 15 * 512, 1024 + 3 * 512, 1024);
    wait_irq(fast, EV_TRIGGER, 200000, seen, b_fired);
    tb_log::check(seen, "capture_two: ch4 did not fire");
    wait_capture(fast, b.cap_base, b.cap_size, 200000, seen, b_done);
    fb = firing(fast, 10, 512, 512, 1536);
    if (seen) begin
      bound = done_bound(fb, 2048, b_fired, b_max);
      tb_log::check(
          b_done <= bound, $sformatf(
          "capture_two: ch4 CAP_DONE at cycle %0d, bound %0d (fired at %0d)", b_done, bound, b_fired
          ));
      tb_log::info(
          $sformatf(
          "capture_two: ch4 fired at cycle %0d, CAP_DONE at %0d, bound %0d", b_fired, b_done, bound
          ));
      check_capture(fb, b.cap_base, b.cap_size, b_first, 2048, 0, "capture_two ch4");
    end
    env.ch_status(slow, status);
    tb_log::check(
        status[ST_CAPTURE_ACTIVE], $sformatf(
        "capture_two: ch1 STATUS 0x%02h when ch4 finished, its capture should wait", status));
    wait_stream(fast);
    expect_lossless(fast, "capture_two ch4");
    expect_counter(fast, C_CAPTURE_COUNT, 1, "CAPTURES");

    // Let the slow capture end
    wait_capture(slow, a.cap_base, a.cap_size, 400000, seen, a_done);
    fa = firing(slow, 8, 256, 256, 2048);
    if (seen) check_capture(fa, a.cap_base, a.cap_size, a_first, 2304, 0, "capture_two ch1");
    tb_log::check(a_done > b_done, "capture_two: ch1 finished before ch4");
    wait_stream(slow);
    expect_lossless(slow, "capture_two ch1");
    expect_counter(slow, C_CAPTURE_COUNT, 1, "CAPTURES");
    expect_counter(slow, C_CAPTURE_SKIPS, 0, "CAP_SKIPS");
    expect_counter(fast, C_CAPTURE_SKIPS, 0, "CAP_SKIPS");
    retire(fast);
    retire(slow);
  endtask
endclass

// Disable during a capture that waits for post-trigger samples
class test_capture_disable extends tb_capture_test;
  function new(tb_env env);
    super.new(env, "capture_disable");
    tb_log::watchdog = 800_000;
  endfunction

  task automatic body();
    int ch = 3;
    int other = 5;
    tb_setup a = armed(ch, 8, 256, 5, 128, 4000);
    tb_setup b = armed(other, 9, 256, 6, 256, 1200);
    tb_firing fa;
    tb_firing fb;
    bit seen;
    longint unsigned at;
    longint unsigned took;
    bit over;
    bit [31:0] value;
    int unsigned a_first;
    int unsigned b_first;
    int unsigned taken;
    int unsigned started;

    a.fs_base  = 8;
    a.fs_count = 4;
    a.tr_base  = 256;
    b.fs_base  = 24;
    b.fs_count = 4;
    b.tr_base  = 512;
    env.load_window(2, 0, 9, 1);
    a.table_id = 2;
    b.table_id = 2;
    set_mask(a.tr_base, 32, 6400);
    set_mask(b.tr_base, 64, 6400);
    env.configure(ch, a);
    env.configure(other, b);
    env.mem.poison(a.cap_base, a.cap_size);
    env.mem.poison(b.cap_base, b.cap_size);
    a_first = env.mem.bursts;
    clear_events(ch);
    clear_events(other);

    // Fire ch3 on frame 2 and stop its stream 1002 samples after the frame start
    tb_log::info("capture_disable: ch3 fires, then its stream stops short of POST");
    stream_with_tone(ch, 8, 512 + 1002, 512, 256);
    wait_irq(ch, EV_TRIGGER, 100000, seen, at);
    tb_log::check(seen, "capture_disable: ch3 did not fire");
    wait_stream(ch);

    // Fire ch5 so that its capture waits too
    b_first = env.mem.bursts;
    stream_with_tone(other, 16, 512 + 11 * 256, 768, 512);
    wait_irq(other, EV_TRIGGER, 200000, seen, at);
    tb_log::check(seen, "capture_disable: ch5 did not fire");
    expect_status(other, ST_CAPTURE_ACTIVE, 1, "ch5 CAPTURE_ACTIVE before the disable");
    expect_status(ch, ST_CAPTURE_ACTIVE, 1, "ch3 CAPTURE_ACTIVE before the disable");

    // Disable ch3 and check the truncated capture
    tb_log::info("capture_disable: disabling ch3 during its capture");
    fa = firing(ch, 8, 256, 128, 4000);
    taken = env.sb.track[ch].stream_len() - (fa.start - fa.pre);
    started = (env.sb.track[ch].stream_len() + 255) / 256;
    disable_timed(ch, took, over);
    expect_event(ch, EV_CAP_DONE, 1, "CAP_DONE of the truncated capture");
    expect_counter(ch, C_CAPTURE_COUNT, 1, "CAPTURES of the truncated capture");
    check_capture(fa, a.cap_base, a.cap_size, a_first, taken, 1, "capture_disable ch3");
    env.read_counter(ch, C_FRAME_DROPS, value);
    tb_log::check_eq(value, started - env.sb.published[ch],
                     "capture_disable: ch3 FRAME_DROPS, frames started less records");
    tb_log::check_eq(env.sb.mismatched[ch], 0, "capture_disable: ch3 records that differ");

    // The other capture goes on to its end
    wait_capture(other, b.cap_base, b.cap_size, 200000, seen, at);
    fb = firing(other, 9, 256, 256, 1200);
    if (seen) check_capture(fb, b.cap_base, b.cap_size, b_first, 1456, 0, "capture_disable ch5");
    wait_stream(other);
    expect_lossless(other, "capture_disable ch5");
    retire(other);
    disable_streaming(ch, a);
  endtask

  // Disable while samples keep arriving; the capture ends at the last one stored
  task automatic disable_streaming(int ch, tb_setup a);
    tb_firing f;
    bit seen;
    longint unsigned at;
    longint unsigned took;
    bit over;
    bit [31:0] discards;
    int unsigned first_burst;
    int unsigned low = 0;
    int unsigned high = 0;
    int unsigned count;
    int unsigned base;
    tb_log::info("capture_disable: ch3 again, disabled while its samples keep arriving");
    env.configure(ch, a);
    env.mem.poison(a.cap_base, a.cap_size);
    first_burst = env.mem.bursts;
    clear_events(ch);
    stream_with_tone(ch, 8, 4000, 512, 256);
    wait_irq(ch, EV_TRIGGER, 100000, seen, at);
    tb_log::check(seen, "capture_disable: ch3 did not fire the second time");
    base = env.sb.track[ch].base;
    while (env.dig.accepted(ch) - base < 1501 && env.dig.on[ch]) env.wait_cycles(1);
    f = firing(ch, 8, 256, 128, 4000);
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
    count = {env.mem.read_byte(a.cap_base + 23), env.mem.read_byte(a.cap_base + 22),
             env.mem.read_byte(a.cap_base + 21), env.mem.read_byte(a.cap_base + 20)} / 4;
    tb_log::check(count + f.start - f.pre >= low && count + f.start - f.pre <= high, $sformatf(
                  "capture_disable: capture ends at sample %0d, the enable fell between samples %0d and %0d",
                  count + f.start - f.pre,
                  low,
                  high
                  ));
    expect_event(ch, EV_CAP_DONE, 1, "CAP_DONE of the capture cut while streaming");
    check_capture(f, a.cap_base, a.cap_size, first_burst, count, 1, "capture_disable streaming");
    env.read_counter(ch, C_DISCARDS, discards);
    tb_log::check(discards != 0, "capture_disable: no sample discarded after the disable");
    tb_log::info($sformatf(
                 "capture_disable: %0d samples in the cut capture, %0d discarded", count, discards
                 ));
  endtask
endclass

// Disable a channel with work in flight and enable another on its resources
class test_drain extends tb_capture_test;
  function new(tb_env env);
    super.new(env, "drain");
    tb_log::watchdog = 800_000;
  endfunction

  task automatic body();
    int a_ch = 3;
    int b_ch = 6;
    tb_setup a = new(a_ch);
    tb_setup b = new(b_ch);
    bit err;
    bit [31:0] status;
    bit [31:0] value;
    longint unsigned took;
    bit over;
    int unsigned started;
    int unsigned stream_len;
    longint unsigned disabled_at;
    longint unsigned stalls_at;
    bit [31:0] adm_used;

    a.log2n = 10;
    a.hop = 512;
    a.log2p = 8;
    a.fs_base = 40;
    a.fs_count = 8;
    a.tr_base = 4096;
    a.tr_size = 256;
    a.slot_log2 = 10;
    a.slot_count = 16;
    env.load_window(1, 4, 10, 2);
    a.table_id = 1;
    a.win_base = 4;

    // Reserve a frame every 512 cycles with the margin of B, so that admission counts the channel
    env.ch_write(a_ch, C_PERIOD, 512);
    env.ch_write(a_ch, C_QUANTUM, budget_cost(10));
    env.ch_write(a_ch, C_RESERVE, 131);
    env.configure(a_ch, a);
    env.apb.rd(R_ADM_USED, adm_used);
    tb_log::check(adm_used != 0, "drain: ADM_USED 0 with ch3 reserved");
    env.sb.auto_poll = 0;

    // Hold the addresses so that records queue, then stop inside an open frame
    tb_log::info("drain: ch3 with records held back and a frame on an engine");
    env.mem.hold_aw = 1;
    env.dig.cfg[a_ch] = quiet(1);
    env.dig.cfg[a_ch].amplitude = 3000;
    env.stream(a_ch, 5 * 512 + 300);
    env.wait_cycles(100);
    stream_len = env.sb.track[a_ch].stream_len();
    started = (stream_len + 511) / 512;
    tb_log::info($sformatf(
                 "drain: %0d samples, %0d frames started, AWVALID %0d",
                 stream_len,
                 started,
                 env.axi_vif.awvalid
                 ));

    // Leave a commit pending; the disable takes it at once
    env.commit_running(a_ch, '{C_DET_CFG}, '{det_cfg_word(8, 1, 0, 0)});
    expect_status(a_ch, ST_COMMIT_PENDING, 1, "ch3 COMMIT_PENDING before the disable");
    env.apb.wr(ch_addr(a_ch, C_CTRL), 32'h0);
    disabled_at = env.dig.cycle;
    stalls_at   = env.mem.stall_cycles;
    hth_m_disable(a_ch);
    env.ch_status(a_ch, status);
    tb_log::check(status[ST_DRAINING] && !status[ST_ENABLED], $sformatf(
                  "drain: ch3 STATUS 0x%02h after the disable, DRAINING expected", status));
    env.apb.read_check(R_CH_STATE, 32'h1 << (8 + a_ch), 32'hFFFF, "CH_STATE while ch3 drains");
    env.apb.read_check(R_ADM_USED, adm_used, '1, "ADM_USED while ch3 drains");
    expect_status(a_ch, ST_COMMIT_PENDING, 0, "ch3 COMMIT_PENDING after the disable");
    env.apb.read_check(ch_addr(a_ch, C_COMMITTED + 8'h08), det_cfg_word(8, 1, 0, 0), '1,
                       "ch3 committed DET_CFG after the disable");

    // The draining channel takes no enable and no static write
    env.apb.write(ch_addr(a_ch, C_CTRL), 32'h1, err);
    tb_log::check(err, "drain: an enable of draining ch3 was taken");
    expect_event(a_ch, EV_CFG_ERR, 1, "ch3 CFG_ERR for the enable while draining");
    env.apb.write(ch_addr(a_ch, C_RING_BASE), a.ring_base + 32'h1000, err);
    tb_log::check(err, "drain: a static write to draining ch3 was taken");
    env.apb.read_check(ch_addr(a_ch, C_RING_BASE), a.ring_base, '1, "ch3 RING_BASE while draining");
    env.apb.write(ch_addr(a_ch, C_RESERVE), 140, err);
    tb_log::check(err, "drain: a RESERVE write to draining ch3 was taken");
    env.apb.read_check(ch_addr(a_ch, C_RESERVE), 131, '1, "ch3 RESERVE while draining");
    env.apb.read_check(R_ADM_USED, adm_used, '1, "ADM_USED after the refused RESERVE write");

    // Enable ch6 on the partitions, trace points and ring of ch3
    b.log2n = 9;
    b.hop = 256;
    b.log2p = 7;
    b.detector = 2;
    b.trace_mode = 1;
    b.avg_shift = 2;
    b.fs_base = a.fs_base;
    b.fs_count = a.fs_count;
    b.tr_base = a.tr_base;
    b.tr_size = a.tr_size;
    b.ring_base = a.ring_base;
    b.slot_log2 = a.slot_log2;
    b.slot_count = a.slot_count;
    env.load_window(2, 0, 9, 1);
    b.table_id = 2;
    env.ch_write(b_ch, C_FS_PART, fs_part_word(b.fs_base, b.fs_count));
    env.ch_write(b_ch, C_TR_PART, tr_part_word(b.tr_base, b.tr_size));
    env.ch_write(b_ch, C_RING_BASE, b.ring_base);
    env.ch_write(b_ch, C_RING_CFG, ring_cfg_word(b.slot_log2, b.slot_count));
    env.ch_write(b_ch, C_FFT_CFG, b.fft_cfg());
    env.ch_write(b_ch, C_HOP, b.hop);
    env.ch_write(b_ch, C_DET_CFG, b.det_cfg());
    env.apb.write_check(ch_addr(b_ch, C_CTRL), 32'h2, 0, "ch6 commit while disabled");
    env.apb.write(ch_addr(b_ch, C_CTRL), 32'h1, err);
    tb_log::check(err, "drain: ch6 enable on the resources of draining ch3 was taken");
    expect_event(b_ch, EV_CFG_ERR, 1, "ch6 CFG_ERR for the refused enable");
    expect_status(b_ch, ST_ENABLED, 0, "ch6 ENABLED after the refused enable");
    env.ch_status(a_ch, status);
    tb_log::check(
        status[ST_DRAINING], $sformatf(
        "drain: ch3 STATUS 0x%02h, no longer draining before the memory was released", status));
    if (!err) begin
      env.apb.wr(ch_addr(b_ch, C_CTRL), 32'h0);
      env.wait_cycles(2000);
    end
    clear_events(b_ch);

    // Release the memory and time the drain from the disable
    env.mem.hold_aw  = 0;
    env.sb.auto_poll = 1;
    begin
      longint unsigned last_busy = disabled_at;
      longint unsigned allowed = 0;
      do begin
        longint unsigned asked = env.dig.cycle;
        env.ch_status(a_ch, status);
        if (status[ST_DRAINING]) last_busy = asked;
        allowed = DRAIN_LIMIT + (env.mem.stall_cycles - stalls_at);
      end while (status[ST_DRAINING] && last_busy - disabled_at <= allowed);
      took = last_busy - disabled_at;
      tb_log::check(took <= allowed, $sformatf(
                    "drain: ch3 still draining %0d cycles after the enable fell, bound %0d (%0d stalled)",
                    took,
                    allowed,
                    env.mem.stall_cycles - stalls_at
                    ));
      tb_log::info($sformatf(
                   "drain: ch3 drained at most %0d cycles after the enable fell, %0d of them stalled",
                   took,
                   env.mem.stall_cycles - stalls_at
                   ));
    end
    tb_log::check(!status[ST_DRAINING] && !status[ST_ENABLED], $sformatf(
                  "drain: ch3 STATUS 0x%02h at the end of the drain", status));
    hth_m_drained(a_ch);
    env.sb.check_ring(a_ch);
    env.sb.active[a_ch] = 0;
    env.mem.remove_regions(a_ch);
    env.apb.read_check(R_ADM_USED, 0, '1, "ADM_USED after ch3 drained");
    env.read_counter(a_ch, C_FRAME_DROPS, value);
    tb_log::check(env.sb.published[a_ch] >= 1 && value >= 2, $sformatf(
                  "drain: ch3 published %0d records and dropped %0d frames, expected a frame from an engine and the open frames dropped",
                  env.sb.published[a_ch],
                  value
                  ));
    tb_log::check_eq(value, started - env.sb.published[a_ch],
                     "drain: ch3 FRAME_DROPS, frames started less records");
    tb_log::info($sformatf(
                 "drain: ch3 published %0d records after the disable, FRAME_DROPS %0d",
                 env.sb.published[a_ch],
                 value
                 ));
    tb_log::check_eq(env.sb.mismatched[a_ch], 0, "drain: ch3 records that differ");

    // Now the enable of ch6 is accepted and its records are its own
    tb_log::info("drain: ch6 on the same resources after the drain");
    env.configure(b_ch, b);
    env.dig.cfg[b_ch] = quiet(2);
    env.dig.cfg[b_ch].pattern = PAT_TONE;
    env.dig.cfg[b_ch].amplitude = 9000;
    env.stream(b_ch, 512 + 9 * 256);
    expect_lossless(b_ch, "drain ch6");
    expect_counter(b_ch, C_RECORDS, 10, "RECORDS");
    retire(b_ch);
    expect_counter(a_ch, C_FRAME_DROPS, value, "FRAME_DROPS after ch6 ran");
  endtask
endclass

// Captures skipped: range before the enable, and previous capture active
class test_capture_skip extends tb_capture_test;
  function new(tb_env env);
    super.new(env, "capture_skip");
    tb_log::watchdog = 1_200_000;
  endfunction

  task automatic body();
    int ch = 6;
    tb_setup s = armed(ch, 8, 256, 5, 600, 2000);
    tb_firing f;
    bit seen;
    longint unsigned at;
    int unsigned first_burst;
    bit [31:0] status;

    s.fs_base  = 48;
    s.fs_count = 4;
    s.tr_base  = 6144;
    env.load_window(0, 0, 8, 1);
    set_mask(s.tr_base, 32, 6400);
    env.configure(ch, s);
    env.mem.poison(s.cap_base, s.cap_size);
    first_burst = env.mem.bursts;
    clear_events(ch);

    // Fire on frame 1, whose first sample 256 is less than PRE
    tb_log::info("capture_skip: the trigger fires on frame 1 with PRE 600");
    env.dig.cfg[ch] = quiet(4);
    env.stream(ch, 256);
    env.dig.cfg[ch] = loud(4);
    env.stream(ch, 256);
    env.dig.cfg[ch] = quiet(4);
    env.stream(ch, 512);
    wait_event(ch, EV_CAP_SKIPPED, 20000, seen);
    tb_log::check(seen, "capture_skip: no CAP_SKIPPED for a range before the enable");
    f = firing(ch, 8, 256, 600, 2000);
    tb_log::check_eq(f.seq, 1, "capture_skip: frame the model fired on");
    expect_counter(ch, C_TRIGGERS, 1, "TRIGGERS");
    expect_counter(ch, C_CAPTURE_SKIPS, 1, "CAP_SKIPS after the first skip");
    expect_counter(ch, C_CAPTURE_COUNT, 0, "CAPTURES after the first skip");
    expect_event(ch, EV_CAP_DONE, 0, "CAP_DONE of a skipped capture");
    expect_status(ch, ST_CAPTURE_ACTIVE, 0, "CAPTURE_ACTIVE after a skip");
    expect_status(ch, ST_FIRED, 1, "FIRED after a skip");
    env.wait_cycles(2000);
    check_window_empty(s.cap_base, s.cap_size, first_burst, "capture_skip first");

    // Re-arm and fire; then re-arm during that capture and fire again
    tb_log::info("capture_skip: a firing while the previous capture is active");
    clear_events(ch);
    env.commit_running(ch, '{C_TRIG_CFG}, '{32'd1});
    env.stream(ch, 256);
    expect_status(ch, ST_ARMED, 1, "ARMED after the commit");
    env.dig.cfg[ch] = loud(4);
    env.stream(ch, 256);
    env.dig.cfg[ch] = quiet(4);
    env.stream(ch, 256);
    wait_event(ch, EV_TRIGGER, 20000, seen);
    tb_log::check(seen, "capture_skip: the second firing was not seen");
    expect_status(ch, ST_CAPTURE_ACTIVE, 1, "CAPTURE_ACTIVE during the second capture");
    f = firing(ch, 8, 256, 600, 2000);
    env.commit_running(ch, '{C_TRIG_CFG}, '{32'd1});
    env.stream(ch, 256);
    env.dig.cfg[ch] = loud(4);
    env.stream(ch, 256);
    env.dig.cfg[ch] = quiet(4);
    env.stream(ch, 256);
    wait_event(ch, EV_CAP_SKIPPED, 20000, seen);
    tb_log::check(seen, "capture_skip: no CAP_SKIPPED for a firing during a capture");
    env.sb.track[ch].advance();
    tb_log::check_eq(env.sb.track[ch].firings, 3, "capture_skip: model firings");
    expect_counter(ch, C_TRIGGERS, 3, "TRIGGERS");
    expect_counter(ch, C_CAPTURE_SKIPS, 2, "CAP_SKIPS after the second skip");
    expect_status(ch, ST_CAPTURE_ACTIVE, 1, "CAPTURE_ACTIVE of the first capture after the skip");

    // The capture that was running ends normally
    env.stream(ch, 2000);
    wait_capture(ch, s.cap_base, s.cap_size, 100000, seen, at);
    if (seen) check_capture(f, s.cap_base, s.cap_size, first_burst, 2600, 0, "capture_skip");
    expect_counter(ch, C_CAPTURE_COUNT, 1, "CAPTURES");
    expect_lossless(ch, "capture_skip");
    retire(ch);

    // After a new enable the count starts again, so the old samples are out of reach
    tb_log::info("capture_skip: the same channel enabled again fires on frame 1");
    env.configure(ch, s);
    env.mem.poison(s.cap_base, s.cap_size);
    first_burst = env.mem.bursts;
    clear_events(ch);
    env.dig.cfg[ch] = quiet(4);
    env.stream(ch, 256);
    env.dig.cfg[ch] = loud(4);
    env.stream(ch, 256);
    env.dig.cfg[ch] = quiet(4);
    env.stream(ch, 512);
    wait_event(ch, EV_CAP_SKIPPED, 20000, seen);
    tb_log::check(seen, "capture_skip: no CAP_SKIPPED for a range before the new enable");
    expect_counter(ch, C_CAPTURE_SKIPS, 1, "CAP_SKIPS after the new enable");
    expect_counter(ch, C_CAPTURE_COUNT, 0, "CAPTURES after the new enable");
    env.wait_cycles(2000);
    check_window_empty(s.cap_base, s.cap_size, first_burst, "capture_skip after the new enable");
    expect_lossless(ch, "capture_skip after the new enable");
    retire(ch);
  endtask
endclass

// A capture whose PRE samples were all dropped on a full partition
class test_capture_overflow extends tb_capture_test;
  function new(tb_env env);
    super.new(env, "capture_overflow");
    tb_log::watchdog = 1_000_000;
  endfunction

  // Fire on the first frame after a run of dropped samples longer than PRE
  task automatic body();
    int ch = 7;
    tb_setup s = armed(ch, 8, 256, 8, 256, 400);
    bit seen;
    bit skipped;
    bit [31:0] drops_before;
    bit [31:0] drops_after;
    bit [31:0] value;
    int unsigned first_burst;
    int unsigned resumed_at;
    s.fs_base = 63;
    s.fs_count = 1;
    s.tr_base = 7168;

    // A ring that never fills, so that held records stall the pipeline
    s.slot_count = 4096;
    env.load_window(0, 0, 8, 1);
    set_mask(s.tr_base, 256, 6400);
    env.configure(ch, s);
    env.sb.active[ch] = 0;
    env.mem.poison(s.cap_base, s.cap_size);
    first_burst = env.mem.bursts;
    clear_events(ch);

    // Hold the port until the pipeline stalls and every sample is dropped
    tb_log::info("capture_overflow: ch7 overflows its 512 samples with the AXI port held");
    env.mem.hold_aw = 1;
    env.mem.hold_w  = 1;
    env.dig.cfg[ch] = quiet(1);
    begin
      bit [31:0] frames;
      bit [31:0] frames_before;
      int chunks = 0;
      env.read_counter(ch, C_FRAMES, frames);
      do begin
        frames_before = frames;
        env.stream(ch, 4000);
        env.read_counter(ch, C_FRAMES, frames);
        chunks++;
      end while (frames != frames_before && chunks < 100);
      tb_log::check(frames == frames_before, $sformatf(
                    "capture_overflow: ch7 still queues frames after %0d samples with the port held",
                    4000 * chunks
                    ));
    end

    // Count the drops of 1000 samples once each has left the zoom unit's pass-through
    env.wait_cycles(ZOOM_PASS_LAT + 1);
    env.read_counter(ch, C_SAMPLE_DROPS, drops_before);
    env.stream(ch, 1000);
    env.wait_cycles(ZOOM_PASS_LAT + 1);
    env.read_counter(ch, C_SAMPLE_DROPS, drops_after);
    begin
      bit [31:0] counts [5];
      bit [ 7:0] offsets[5] = '{C_FRAMES, C_FRAME_DROPS, C_RECORDS, C_RECORD_DROPS, C_SAMPLE_DROPS};
      foreach (offsets[i]) env.read_counter(ch, offsets[i], counts[i]);
      tb_log::info($sformatf(
                   "capture_overflow: ch7 at the pause FRAMES %0d FRAME_DROPS %0d RECORDS %0d RECORD_DROPS %0d SAMPLE_DROPS %0d, %0d bursts, AWVALID %0d",
                   counts[0],
                   counts[1],
                   counts[2],
                   counts[3],
                   counts[4],
                   env.mem.bursts,
                   env.axi_vif.awvalid
                   ));
    end
    tb_log::check_eq(drops_after - drops_before, 1000,
                     "capture_overflow: ch7 samples dropped of the last 1000 before the pause");
    env.mem.hold_aw = 0;
    env.mem.hold_w  = 0;
    env.wait_cycles(20000);
    env.ch_read(ch, C_PROD_IDX, value);
    env.apb.wr(ch_addr(ch, C_CONS_IDX), value);
    expect_counter(ch, C_TRIGGERS, 0, "TRIGGERS before the tone");

    // The first frame of the restarted grid is loud; its PRE samples were all dropped
    resumed_at = env.dig.accepted(ch);
    env.dig.cfg[ch] = loud(1);
    env.stream(ch, 256);
    env.dig.cfg[ch] = quiet(1);
    env.stream(ch, 600);
    wait_event(ch, EV_TRIGGER, 20000, seen);
    tb_log::check(seen, "capture_overflow: ch7 did not fire on the first frame after the pause");
    wait_event(ch, EV_CAP_SKIPPED, 20000, skipped);
    tb_log::check(skipped, $sformatf(
                  "capture_overflow: no CAP_SKIPPED for ch7, whose PRE range (samples %0d to %0d) was dropped",
                  resumed_at - 256,
                  resumed_at - 1
                  ));
    expect_counter(ch, C_TRIGGERS, 1, "TRIGGERS");
    expect_counter(ch, C_CAPTURE_SKIPS, 1, "CAP_SKIPS");
    expect_counter(ch, C_CAPTURE_COUNT, 0, "CAPTURES");
    env.wait_cycles(2000);
    if (!skipped) locate_payload(ch, s.cap_base, resumed_at, s.pre);
    check_window_empty(s.cap_base, s.cap_size, first_burst, "capture_overflow");
    env.apb.wr(ch_addr(ch, C_CTRL), 32'h0);
    hth_m_disable(ch);
    env.wait_cycles(5000);
    hth_m_drained(ch);
  endtask

  // Tell which samples a capture holds that should have been skipped
  function void locate_payload(int ch, bit [31:0] cap_base, int unsigned resumed_at, int pre);
    int unsigned length = {
      env.mem.read_byte(cap_base + 23),
      env.mem.read_byte(cap_base + 22),
      env.mem.read_byte(cap_base + 21),
      env.mem.read_byte(cap_base + 20)
    };
    bit [31:0] payload[$];
    int unsigned start = 0;
    int unsigned runs = 0;
    for (int unsigned k = 0; k < length / 4 && k < 65536; k++)
    payload.push_back({
                      env.mem.read_byte(cap_base + 67 + 4 * k),
                      env.mem.read_byte(cap_base + 66 + 4 * k),
                      env.mem.read_byte(cap_base + 65 + 4 * k),
                      env.mem.read_byte(cap_base + 64 + 4 * k)
                      });

    // Find where the PRE part and the rest come from in the samples sent
    for (int unsigned i = 0; i + pre <= resumed_at; i++) begin
      bit same = 1;
      for (int k = 0; k < pre && k < payload.size() && same; k++)
      if (env.dig.data[ch][i+k] != payload[k]) same = 0;
      if (same) begin
        start = i;
        runs++;
      end
    end
    tb_log::info($sformatf(
                 "capture_overflow: ch7 capture of %0d bytes, flags 0x%02h, PRE part equal to samples %0d to %0d (%0d matches)",
                 length,
                 env.mem.read_byte(
                     cap_base + 18
                 ),
                 start,
                 start + pre - 1,
                 runs
                 ));
    if (payload.size() > pre) begin
      int unsigned same = 0;
      for (int k = pre; k < payload.size(); k++)
      if (env.dig.data[ch][resumed_at+k-pre] == payload[k]) same++;
      tb_log::info($sformatf(
                   "capture_overflow: %0d of the %0d later payload samples equal the samples from %0d on",
                   same,
                   payload.size() - pre,
                   resumed_at
                   ));
    end
  endfunction
endclass

// Short captures at 64 points: no PRE, no POST, POST inside the frame, zero padding
class test_capture_edges extends tb_capture_test;
  function new(tb_env env);
    super.new(env, "capture_edges");
    tb_log::watchdog = 600_000;
  endfunction

  // Stamp samples with a channel count that wraps past 2^64 during the test
  function void use_signal(int ch, tb_chan_cfg c);
    c.stamp_mode = TS_CHANNEL;
    c.stamp_base = 64'hFFFF_FFFF_FFFF_F800;
    c.stamp_step = 3;
    env.dig.cfg[ch] = c;
  endfunction

  // Fire on a loud frame and compare the capture it makes
  task automatic fire_and_check(int ch, tb_setup s, int pre, int post, string what);
    tb_firing f;
    bit seen;
    longint unsigned at;
    int unsigned first_burst;
    env.mem.poison(s.cap_base, s.cap_size);
    first_burst = env.mem.bursts;
    clear_events(ch);
    use_signal(ch, quiet(4));
    env.stream(ch, 64);
    expect_status(ch, ST_ARMED, 1, {what, ": ARMED before the loud frame"});
    use_signal(ch, loud(4));
    env.stream(ch, 64);
    use_signal(ch, quiet(4));
    env.stream(ch, 128);
    wait_capture(ch, s.cap_base, s.cap_size, 20000, seen, at);
    f = firing(ch, 6, 64, pre, post);
    if (seen) check_capture(f, s.cap_base, s.cap_size, first_burst, pre + post, 0, what);
    expect_event(ch, EV_CAP_SKIPPED, 0, {what, ": CAP_SKIPPED"});
  endtask

  task automatic body();
    int ch = 1;
    tb_setup s = armed(ch, 6, 64, 3, 0, 1);
    s.fs_base  = 10;
    s.fs_count = 1;
    s.tr_base  = 512;
    s.cap_size = 512;
    env.load_window(0, 0, 6, 1);
    set_mask(s.tr_base, 8, 6400);
    env.configure(ch, s);

    // One sample, three of padding
    tb_log::info("capture_edges: PRE 0 and POST 1");
    use_signal(ch, quiet(4));
    env.stream(ch, 128);
    fire_and_check(ch, s, 0, 1, "capture_edges PRE 0 POST 1");

    // Only the samples before the firing frame
    tb_log::info("capture_edges: PRE 7 and POST 0");
    env.commit_running(ch, '{C_PRE, C_POST}, '{32'd7, 32'd0});
    fire_and_check(ch, s, 7, 0, "capture_edges PRE 7 POST 0");

    // A capture that ends inside the firing frame
    tb_log::info("capture_edges: PRE 3 and POST 58");
    env.commit_running(ch, '{C_PRE, C_POST}, '{32'd3, 32'd58});
    fire_and_check(ch, s, 3, 58, "capture_edges PRE 3 POST 58");

    // A POST that no longer fits the window is refused and the old set stays
    tb_log::info("capture_edges: a commit whose capture does not fit the window");
    clear_events(ch);
    env.commit_running(ch, '{C_POST}, '{32'd300}, 1);
    expect_event(ch, EV_CFG_ERR, 1, "CFG_ERR for a capture larger than the window");
    expect_status(ch, ST_COMMIT_PENDING, 0, "COMMIT_PENDING after the refused commit");
    env.apb.read_check(ch_addr(ch, C_COMMITTED + 8'h14), 58, '1,
                       "committed POST after the refusal");

    // No samples at all, the header alone
    tb_log::info("capture_edges: PRE 0 and POST 0");
    env.commit_running(ch, '{C_PRE, C_POST}, '{32'd0, 32'd0});
    fire_and_check(ch, s, 0, 0, "capture_edges PRE 0 POST 0");
    expect_lossless(ch, "capture_edges");
    expect_counter(ch, C_CAPTURE_COUNT, 4, "CAPTURES");
    expect_counter(ch, C_CAPTURE_SKIPS, 0, "CAP_SKIPS");
    retire(ch);
  endtask
endclass

// Three captures in a row behind a slow memory, beside a channel that only writes records
class test_capture_stalls extends tb_capture_test;
  function new(tb_env env);
    super.new(env, "capture_stalls");
    tb_log::watchdog = 1_000_000;
  endfunction

  task automatic body();
    int ch = 4;
    int other = 0;
    tb_setup s = armed(ch, 10, 512, 7, 1000, 3000);
    tb_setup t = new(other);
    tb_firing f;
    bit seen;
    longint unsigned at;
    int unsigned first_burst;
    s.fs_base = 16;
    s.fs_count = 16;
    s.tr_base = 2048;
    t.log2n = 8;
    t.hop = 128;
    t.log2p = 8;
    t.fs_base = 0;
    t.fs_count = 8;
    t.tr_base = 0;
    t.tr_size = 256;
    t.slot_log2 = 10;
    t.slot_count = 32;
    env.load_window(0, 0, 10, 2);
    env.load_window(1, 0, 8, 1);
    t.table_id = 1;
    set_mask(s.tr_base, 128, 6400);
    env.configure(ch, s);
    env.configure(other, t);
    env.mem.aw_stall_pct = 40;
    env.mem.w_stall_pct = 40;
    env.mem.b_delay_max = 40;
    env.mem.b_stall_pct = 20;

    // Records of the other channel share the port with every capture
    env.dig.cfg[other] = quiet(3);
    env.dig.cfg[other].pattern = PAT_TONE;
    env.dig.cfg[other].amplitude = 12000;
    env.dig.start(other);
    for (int round = 0; round < 3; round++) begin
      tb_log::info($sformatf(
                   "capture_stalls: capture %0d of 3 behind 40%% address and data stalls", round + 1
                   ));
      env.mem.poison(s.cap_base, s.cap_size);
      first_burst = env.mem.bursts;
      clear_events(ch);
      if (round != 0) env.commit_running(ch, '{C_TRIG_CFG}, '{32'd1});
      stream_with_tone(ch, 4, 512 * 14, 512 * 4 + 100 * round, 700);
      wait_irq(ch, EV_TRIGGER, 200000, seen, at);
      tb_log::check(seen, $sformatf("capture_stalls: no firing in round %0d", round));
      wait_capture(ch, s.cap_base, s.cap_size, 200000, seen, at);
      f = firing(ch, 10, 512, 1000, 3000);
      if (seen)
        check_capture(f, s.cap_base, s.cap_size, first_burst, 4000, 0, $sformatf(
                      "capture_stalls round %0d", round));
      wait_stream(ch);
      expect_counter(ch, C_CAPTURE_COUNT, round + 1, "CAPTURES");
    end
    env.dig.stop(other);
    env.dig.wait_quiet(other);
    tb_log::info(
        $sformatf(
        "capture_stalls: at most %0d bursts without a response", env.mem.max_outstanding_seen));
    expect_lossless(ch, "capture_stalls armed");
    expect_lossless(other, "capture_stalls records");
    expect_counter(ch, C_CAPTURE_SKIPS, 0, "CAP_SKIPS");
    expect_counter(ch, C_TRIGGERS, 3, "TRIGGERS");
    env.mem.aw_stall_pct = 0;
    env.mem.w_stall_pct  = 0;
    env.mem.b_delay_max  = 0;
    env.mem.b_stall_pct  = 0;
    retire(ch);
    retire(other);
  endtask
endclass

// The largest capture the frame store allows at 256 points, with a payload length past 16 bits
class test_capture_long extends tb_capture_test;
  function new(tb_env env);
    super.new(env, "capture_long");
    tb_log::watchdog = 600_000;
  endfunction

  task automatic body();
    int ch = 3;
    int pre = 32768 - 256 - 512;
    int post = 40000;
    tb_setup s = armed(ch, 8, 256, 5, pre, post);
    tb_firing f;
    bit seen;
    longint unsigned at;
    int unsigned first_burst;
    s.fs_base  = 0;
    s.fs_count = 64;
    s.tr_base  = 128;
    env.load_window(2, 1, 8, 2);
    s.table_id = 2;
    s.win_base = 1;
    set_mask(s.tr_base, 32, 6400);
    env.configure(ch, s);
    env.mem.poison(s.cap_base, s.cap_size);
    first_burst = env.mem.bursts;
    clear_events(ch);
    tb_log::info($sformatf(
                 "capture_long: PRE %0d and POST %0d at 40 MS/s, a window of %0d bytes",
                 pre,
                 post,
                 s.cap_size
                 ));
    stream_with_tone(ch, 2, 256 * 127 + post, 256 * 126, 256);
    wait_irq(ch, EV_TRIGGER, 200000, seen, at);
    tb_log::check(seen, "capture_long: the trigger did not fire");
    wait_capture(ch, s.cap_base, s.cap_size, 300000, seen, at);
    f = firing(ch, 8, 256, pre, post);
    tb_log::check(f.start >= pre, $sformatf(
                  "capture_long: model fired at sample %0d, before PRE", f.start));
    if (seen) check_capture(f, s.cap_base, s.cap_size, first_burst, pre + post, 0, "capture_long");
    wait_stream(ch);
    expect_lossless(ch, "capture_long");
    expect_counter(ch, C_CAPTURE_COUNT, 1, "CAPTURES");
    expect_counter(ch, C_CAPTURE_SKIPS, 0, "CAP_SKIPS");
    retire(ch);
  endtask
endclass

// A capture cut short by a sample dropped for lack of space
class test_capture_truncate extends tb_capture_test;
  function new(tb_env env);
    super.new(env, "capture_truncate");
    tb_log::watchdog = 600_000;
  endfunction

  task automatic body();
    int ch = 2;
    tb_setup s = armed(ch, 8, 256, 5, 100, 6000);
    tb_firing f;
    bit seen;
    longint unsigned at;
    longint unsigned drop_seen_at = 0;
    bit [31:0] drops;
    int unsigned first_burst;
    int unsigned base;
    int unsigned held_after;
    int unsigned dropped_by;
    int unsigned count;
    int unsigned end_sample;
    s.fs_base = 12;
    s.fs_count = 2;
    s.tr_base = 64;
    s.slot_count = 4096;
    env.load_window(0, 0, 8, 1);
    set_mask(s.tr_base, 32, 6400);
    env.configure(ch, s);
    env.sb.active[ch] = 0;
    env.mem.poison(s.cap_base, s.cap_size);
    first_burst = env.mem.bursts;
    clear_events(ch);
    base = env.sb.track[ch].base;

    // Fire, then hold the port so that the pinned capture fills the partition
    tb_log::info("capture_truncate: the port is held during a capture at a sample a cycle");
    stream_with_tone(ch, 1, 8000, 512, 256);
    wait_irq(ch, EV_TRIGGER, 100000, seen, at);
    tb_log::check(seen, "capture_truncate: no firing");
    env.read_counter(ch, C_SAMPLE_DROPS, drops);
    tb_log::check_eq(drops, 0, "capture_truncate: SAMPLE_DROPS before the port was held");
    env.mem.hold_aw = 1;
    env.mem.hold_w = 1;
    held_after = env.dig.accepted(ch) - base;
    while (drops == 0 && env.dig.on[ch]) begin
      env.read_counter(ch, C_SAMPLE_DROPS, drops);
      drop_seen_at = env.dig.cycle;
    end
    tb_log::check(drops != 0, "capture_truncate: no sample dropped with the port held");
    // Count only the samples that had passed the zoom unit when the drop was seen
    dropped_by = 0;
    for (int unsigned i = base; i < env.dig.accepted(ch); i++)
      if (env.dig.taken_at[ch][i] + ZOOM_PASS_LAT + 1 <= drop_seen_at) dropped_by = i - base + 1;
    env.wait_cycles(2000);
    env.mem.hold_aw = 0;
    env.mem.hold_w  = 0;
    wait_capture(ch, s.cap_base, s.cap_size, 100000, seen, at);
    f = firing(ch, 8, 256, 100, 6000);

    // The capture must end between the hold and the first drop seen
    count = {env.mem.read_byte(s.cap_base + 23), env.mem.read_byte(s.cap_base + 22),
             env.mem.read_byte(s.cap_base + 21), env.mem.read_byte(s.cap_base + 20)} / 4;
    end_sample = count + f.start - f.pre;
    tb_log::check(end_sample >= held_after && end_sample < dropped_by, $sformatf(
                  "capture_truncate: capture ends at sample %0d, expected from %0d (port held) to below %0d (drop seen)",
                  end_sample,
                  held_after,
                  dropped_by
                  ));
    tb_log::info($sformatf(
                 "capture_truncate: %0d samples taken, port held after sample %0d, drop seen by sample %0d",
                 count,
                 held_after,
                 dropped_by
                 ));
    if (seen) check_capture(f, s.cap_base, s.cap_size, first_burst, count, 1, "capture_truncate");
    expect_counter(ch, C_CAPTURE_COUNT, 1, "CAPTURES");
    expect_event(ch, EV_SAMPLE_DROP, 1, "SAMPLE_DROP");
    wait_stream(ch);
    env.apb.wr(ch_addr(ch, C_CTRL), 32'h0);
    hth_m_disable(ch);
    env.wait_cycles(5000);
    expect_status(ch, ST_DRAINING, 0, "DRAINING 5000 cycles after the disable");
    hth_m_drained(ch);
  endtask
endclass

// Four captures at once, each served within its bound
class test_capture_many extends tb_capture_test;
  function new(tb_env env);
    super.new(env, "capture_many");
    tb_log::watchdog = 800_000;
  endfunction

  task automatic body();
    int chans[4] = '{0, 2, 5, 7};
    int periods[4] = '{4, 5, 6, 8};
    int pres[4] = '{700, 300, 1000, 64};
    int posts[4] = '{2500, 4000, 1500, 3001};
    tb_setup s[4];
    tb_firing f[4];
    longint unsigned fired_at[4];
    longint unsigned done_at[4];
    int unsigned first_burst;
    bit [31:0] events;
    bit [3:0] fired = 0;
    bit [3:0] done = 0;
    longint unsigned waited = 0;
    env.load_window(0, 0, 9, 1);
    foreach (chans[k]) begin
      s[k] = armed(chans[k], 9, 512, 6, pres[k], posts[k]);
      s[k].fs_base = 16 * k;
      s[k].fs_count = 16;
      s[k].tr_base = 512 * k;
      set_mask(s[k].tr_base, 64, 6400);
      env.configure(chans[k], s[k]);
      env.mem.poison(s[k].cap_base, s[k].cap_size);
      clear_events(chans[k]);
    end
    first_burst = env.mem.bursts;

    // Fire every channel on frame 3 and watch TRIGGER and CAP_DONE of all four
    tb_log::info("capture_many: four channels fire on frame 3 and capture at once");
    foreach (chans[k]) stream_with_tone(chans[k], periods[k], 512 * 14, 512 * 3, 512);
    while (done != 4'hF && waited < 400000) begin
      foreach (chans[k]) begin
        if (done[k]) continue;
        env.ch_read(chans[k], C_EVENTS, events);
        if (events[EV_TRIGGER] && !fired[k]) begin
          fired[k] = 1;
          fired_at[k] = env.dig.cycle;
        end
        if (events[EV_CAP_DONE]) begin
          done[k] = 1;
          done_at[k] = env.dig.cycle;
          tb_log::check_eq(env.mem.pending_in(s[k].cap_base, s[k].cap_size), 0, $sformatf(
                           "ch%0d: capture bursts without a response at CAP_DONE", chans[k]));
        end
      end
      waited += 16;
    end
    tb_log::check_eq(done, 4'hF, "capture_many: channels with CAP_DONE");

    // Compare every capture and its time against its bound
    foreach (chans[k]) begin
      longint unsigned bound;
      if (!done[k]) continue;
      f[k]  = firing(chans[k], 9, 512, pres[k], posts[k]);

      // Allow 128 cycles because the events are polled, eight reads a round
      bound = done_bound(f[k], pres[k] + posts[k], fired_at[k], 4 + 64 / 8) + 128;
      tb_log::check(
          done_at[k] <= bound, $sformatf(
          "capture_many: ch%0d CAP_DONE seen at cycle %0d, bound %0d", chans[k], done_at[k], bound
          ));
      tb_log::info($sformatf(
                   "capture_many: ch%0d TRIGGER seen at cycle %0d, CAP_DONE at %0d, bound %0d",
                   chans[k],
                   fired_at[k],
                   done_at[k],
                   bound
                   ));
      check_capture(f[k], s[k].cap_base, s[k].cap_size, first_burst, pres[k] + posts[k], 0,
                    $sformatf("capture_many ch%0d", chans[k]));
    end
    foreach (chans[k]) begin
      wait_stream(chans[k]);
      expect_lossless(chans[k], $sformatf("capture_many ch%0d", chans[k]));
      expect_counter(chans[k], C_CAPTURE_COUNT, 1, "CAPTURES");
    end
    foreach (chans[k]) retire(chans[k]);
  endtask
endclass

// A frame that started while the trigger was disarmed, decided after a re-arming commit
class test_capture_rearm extends tb_capture_test;
  function new(tb_env env);
    super.new(env, "capture_rearm");
    tb_log::watchdog = 400_000;
  endfunction

  // Only frames from the re-arming frame start on may fire
  task automatic body();
    int ch = 7;
    tb_setup s = armed(ch, 8, 128, 5, 100, 300);
    tb_firing f = new();
    bit seen;
    longint unsigned at;
    int unsigned first_burst;
    int unsigned at_commit;
    int unsigned rearm_start;
    bit [31:0] status;
    s.fs_base   = 56;
    s.fs_count  = 4;
    s.tr_base   = 6144;
    s.slot_log2 = 8;
    s.cap_size  = 2048;
    s.table_id  = 3;
    s.win_base  = 8;
    env.load_window(3, 8, 8, 1);
    set_mask(s.tr_base, 32, 6400);
    env.configure(ch, s);
    env.sb.active[ch] = 0;
    clear_events(ch);

    // Fire once and let the capture end, which leaves the trigger disarmed
    env.dig.cfg[ch] = quiet(2);
    env.stream(ch, 512);
    env.dig.cfg[ch] = loud(2);
    env.stream(ch, 256);
    env.dig.cfg[ch] = quiet(2);
    env.stream(ch, 512);
    wait_capture(ch, s.cap_base, s.cap_size, 50000, seen, at);
    expect_status(ch, ST_FIRED, 1, "FIRED after the first capture");

    // Re-arm inside a frame; loud samples start half a hop before the next frame start
    env.stream(ch, 64);
    env.commit_running(ch, '{C_TRIG_CFG}, '{32'd1});
    at_commit   = env.sb.track[ch].stream_len();
    rearm_start = (at_commit + 127) / 128 * 128;
    env.mem.poison(s.cap_base, s.cap_size);
    first_burst = env.mem.bursts;
    clear_events(ch);
    env.stream(ch, rearm_start - 64 - at_commit);
    env.dig.cfg[ch] = loud(2);
    env.stream(ch, 256);
    env.dig.cfg[ch] = quiet(2);
    env.stream(ch, 512);
    wait_capture(ch, s.cap_base, s.cap_size, 50000, seen, at);
    f.ch = ch;
    f.seq = rearm_start / 128;
    f.start = rearm_start;
    f.stamp = env.dig.stamp[ch][env.sb.track[ch].base+rearm_start];
    f.log2n = 8;
    f.hop = 128;
    f.pre = 100;
    f.post = 300;
    if (seen) check_capture(f, s.cap_base, s.cap_size, first_burst, 400, 0, "capture_rearm");
    expect_counter(ch, C_TRIGGERS, 2, "TRIGGERS");
    env.apb.wr(ch_addr(ch, C_CTRL), 32'h0);
    hth_m_disable(ch);
    env.wait_cycles(3000);
    expect_status(ch, ST_DRAINING, 0, "DRAINING 3000 cycles after the disable");
    hth_m_drained(ch);
  endtask
endclass

// A re-arming commit that lands while two loud frames of the channel are on the engines
class test_capture_rearm_busy extends tb_capture_test;
  localparam int LOG2N = 10;
  localparam int HOP = 512;
  localparam int PRE = 256;
  localparam int POST = 768;

  function new(tb_env env);
    super.new(env, "capture_rearm_busy");
    tb_log::watchdog = 400_000;
  endfunction

  task automatic body();
    int ch = 3;
    tb_setup s = armed(ch, LOG2N, HOP, 6, PRE, POST);
    s.fs_base = 16;
    s.fs_count = 16;
    s.tr_base = 3072;
    s.slot_count = 32;
    s.table_id = 2;
    s.win_base = 0;
    env.load_window(2, 0, LOG2N, 1);
    set_mask(s.tr_base, 64, 6400);
    env.configure(ch, s);
    expect_status(ch, ST_ARMED, 1, "ARMED after the enable");

    tb_log::info("capture_rearm_busy: armed and not fired when the re-arm point lands");
    rearm_phase(ch, s, 4, 0);
    tb_log::info("capture_rearm_busy: fired when the re-arm point lands");
    rearm_phase(ch, s, 10, 1);

    wait_stream(ch);
    expect_lossless(ch, "capture_rearm_busy");
    tb_log::check_eq(env.sb.track[ch].firings, 2, "capture_rearm_busy: model firings");
    expect_counter(ch, C_TRIGGERS, 2, "TRIGGERS");
    expect_counter(ch, C_CAPTURE_COUNT, 2, "CAPTURES");
    expect_counter(ch, C_CAPTURE_SKIPS, 0, "CAP_SKIPS");
    tb_log::info("capture_rearm_busy: a commit pending at the disable with two loud frames on the engines");
    disable_phase(ch, s);
  endtask

  // Re-arm, send two loud frames and disable with a commit pending while both are on the engines
  task automatic disable_phase(int ch, tb_setup s);
    string what = "capture_rearm_busy disable";
    int unsigned first_burst;
    int unsigned loud_seq;
    int unsigned published;
    longint unsigned took;
    bit over;
    bit [31:0] value;

    // Re-arm on a frame start and let every frame before the loud ones out
    env.commit_running(ch, '{C_TRIG_CFG}, '{32'd1});
    env.dig.cfg[ch] = quiet(1);
    env.stream(ch, 2 * HOP);
    env.sb.track[ch].advance();
    env.wait_records(ch, env.sb.track[ch].records_expected);
    expect_status(ch, ST_ARMED, 1, {what, ": ARMED after the re-arming commit"});
    expect_status(ch, ST_FIRED, 0, {what, ": FIRED after the re-arming commit"});
    env.mem.poison(s.cap_base, s.cap_size);
    first_burst = env.mem.bursts;
    clear_events(ch);

    // The first loud frame ends about 630 cycles before the disable and is charged 752 engine
    // cycles, the second ends about 100 cycles before it, so both are decided after its re-arm point
    loud_seq = env.sb.track[ch].stream_len() / HOP - 1;
    hth_m_frame_late(ch, loud_seq);
    hth_m_frame_late(ch, loud_seq + 1);
    env.sb.auto_poll = 0;
    env.dig.cfg[ch] = loud(1);
    env.stream(ch, 2 * HOP);
    env.sb.track[ch].advance();
    for (int k = loud_seq; k <= loud_seq + 1; k++)
    tb_log::check(
        env.sb.track[ch].expected.exists(k) && env.sb.track[ch].expected[k][18][1] == 1 &&
                      env.sb.track[ch].expected[k][18][3] == 0,
        $sformatf("%s: model record of frame %0d missing, without a mask hit, or fired", what, k));
    env.wait_cycles(100);
    env.commit_running(ch, '{C_POST}, '{32'd512});
    published = env.sb.published[ch];
    disable_timed(ch, took, over);
    env.sb.auto_poll = 1;

    // Check the two records and that nothing fired
    tb_log::check_eq(env.sb.published[ch] - published, 2, {what, ": records published while draining"});
    tb_log::check_eq(env.sb.mismatched[ch], 0, {what, ": records that differ"});
    tb_log::check_eq(env.sb.track[ch].firings, 2, {what, ": model firings"});
    expect_counter(ch, C_TRIGGERS, 2, {what, ": TRIGGERS"});
    expect_counter(ch, C_CAPTURE_COUNT, 2, {what, ": CAPTURES"});
    expect_counter(ch, C_FRAME_DROPS, 1, {what, ": FRAME_DROPS of the open frame"});
    expect_event(ch, EV_TRIGGER, 0, {what, ": TRIGGER"});
    expect_event(ch, EV_CAP_DONE, 0, {what, ": CAP_DONE"});
    expect_status(ch, ST_FIRED, 0, {what, ": FIRED after the drain"});
    check_window_empty(s.cap_base, s.cap_size, first_burst, what);
    env.ch_read(ch, C_COMMITTED + 8'h14, value);
    tb_log::check_eq(value, 512, {what, ": committed POST after the disable"});
  endtask

  // Loud samples from the start of frame m - 1 to the start of frame m + 2 at 80 MS/s, with a
  // commit half a hop into frame m, so that frame m + 1 starts at the re-arm point
  task automatic rearm_phase(int ch, tb_setup s, int m, bit fired_before);
    int unsigned loud_from = HOP * (m - 1);
    int unsigned commit_at = HOP * m + HOP / 2;
    int unsigned rearm_at = HOP * (m + 1);
    int unsigned loud_until = HOP * (m + 2);
    int unsigned fire_seq = m + 1;
    int unsigned firings = env.sb.track[ch].firings;
    int unsigned triggers = firings;
    string what = $sformatf("capture_rearm_busy frame %0d", fire_seq);
    tb_firing f;
    bit seen;
    longint unsigned done_at;
    int unsigned first_burst;

    // Run quiet frames up to the loud span and let every record out
    env.dig.cfg[ch] = quiet(1);
    env.stream(ch, loud_from - env.sb.track[ch].stream_len());
    env.sb.track[ch].advance();
    env.wait_records(ch, env.sb.track[ch].records_expected);
    expect_status(ch, ST_FIRED, fired_before, {what, ": FIRED before the loud span"});
    expect_status(ch, ST_ARMED, !fired_before, {what, ": ARMED before the loud span"});
    env.mem.poison(s.cap_base, s.cap_size);
    first_burst = env.mem.bursts;
    clear_events(ch);

    // Frame m - 2 ends 257 cycles before the commit and its processing takes over 800 more,
    // frame m - 1 ends at the re-arm point and frame m spans it, so all three are decided after it
    for (int k = m - 2; k <= m; k++) hth_m_frame_late(ch, k);
    env.sb.auto_poll = 0;
    env.dig.cfg[ch] = loud(1);
    env.stream(ch, commit_at - loud_from);
    env.commit_running(ch, '{C_TRIG_CFG}, '{32'd1});
    env.stream(ch, loud_until - commit_at);
    env.dig.cfg[ch] = quiet(1);
    env.stream(ch, 3 * HOP);
    tb_log::info($sformatf(
                 "%s: commit at sample %0d, re-arm point at sample %0d, frames %0d to %0d loud",
                 what,
                 commit_at,
                 rearm_at,
                 m - 2,
                 m + 1
                 ));

    // Check the mask-hit and fired flags the model gives before the records are compared
    env.sb.track[ch].advance();
    for (int k = m - 2; k <= m + 1; k++) begin
      if (!env.sb.track[ch].expected.exists(k)) begin
        tb_log::error($sformatf("%s: no expected record of frame %0d", what, k));
        continue;
      end
      tb_log::check(
          env.sb.track[ch].expected[k][18][1] == 1 &&
                        env.sb.track[ch].expected[k][18][3] == (k == m + 1),
          $sformatf(
          "%s: model flags 0x%02h for frame %0d, mask hit and fired %0d expected",
          what,
          env.sb.track[ch].expected[k][18],
          k,
          k == m + 1
          ));
    end
    env.sb.auto_poll = 1;

    // Compare the capture of the re-arming frame and its events
    wait_capture(ch, s.cap_base, s.cap_size, 100000, seen, done_at);
    f = firing(ch, LOG2N, HOP, PRE, POST);
    tb_log::check_eq(f.seq, fire_seq, {what, ": frame the model fired on"});
    tb_log::check_eq(env.sb.track[ch].firings, firings + 1, {what, ": model firings"});
    if (seen) begin
      check_capture(f, s.cap_base, s.cap_size, first_burst, PRE + POST, 0, what);
      compare_model_capture(f, s.cap_base, PRE + POST, 0, what);
    end
    expect_event(ch, EV_TRIGGER, 1, {what, ": TRIGGER"});
    expect_event(ch, EV_CAP_SKIPPED, 0, {what, ": CAP_SKIPPED"});
    expect_counter(ch, C_TRIGGERS, triggers + 1, {what, ": TRIGGERS"});
    expect_status(ch, ST_FIRED, 1, {what, ": FIRED after the firing"});
    expect_status(ch, ST_CAPTURE_ACTIVE, 0, {what, ": CAPTURE_ACTIVE after CAP_DONE"});
    env.sb.track[ch].advance();
    env.wait_records(ch, env.sb.track[ch].records_expected);
  endtask
endclass

// Captures of four channels fired on both pipelines at once, each channel every other frame
class test_capture_jobs extends tb_capture_test;
  localparam int ROUNDS = 4;
  localparam int FRAME = 256;
  localparam int COUNT = 4;

  int chans[COUNT] = '{1, 6, 2, 5};
  int pres[COUNT] = '{64, 100, 32, 128};
  int posts[COUNT] = '{192, 300, 96, 400};
  tb_setup s[COUNT];

  function new(tb_env env);
    super.new(env, "capture_jobs");
    tb_log::watchdog = 400_000;
  endfunction

  // Stream the channels side by side, so that their frames end within a few cycles
  task automatic stream_all(int unsigned count);
    foreach (chans[k]) env.dig.start(chans[k], count);
    foreach (chans[k]) env.dig.wait_quiet(chans[k]);
  endtask

  // Poll EVENTS of every channel until an event is set on each
  task automatic wait_all(int event_bit, longint unsigned limit, output bit [COUNT-1:0] seen,
                          output longint unsigned at[COUNT]);
    bit [31:0] events;
    longint unsigned start = env.dig.cycle;
    seen = 0;
    while (seen != '1 && env.dig.cycle - start < limit) begin
      foreach (chans[k]) begin
        if (seen[k]) continue;
        env.ch_read(chans[k], C_EVENTS, events);
        if (events[event_bit]) begin
          seen[k] = 1;
          at[k] = env.dig.cycle;
        end
      end
    end
  endtask

  task automatic body();
    int unsigned first_burst;
    bit [COUNT-1:0] seen;
    longint unsigned fired_at[COUNT];
    longint unsigned done_at[COUNT];
    env.load_window(1, 0, 8, 1);
    foreach (chans[k]) begin
      s[k] = armed(chans[k], 8, FRAME, 5, pres[k], posts[k]);
      s[k].fs_base = 40 + 4 * k;
      s[k].fs_count = 2;
      s[k].tr_base = 4096 + 512 * k;
      s[k].table_id = 1;
      s[k].win_base = 0;
      set_mask(s[k].tr_base, 32, 6400);
      env.configure(chans[k], s[k]);
      env.mem.poison(s[k].cap_base, s[k].cap_size);
      clear_events(chans[k]);
    end
    first_burst = env.mem.bursts;

    // Start with two quiet frames so that the first firing finds its PRE samples stored
    foreach (chans[k]) env.dig.cfg[chans[k]] = quiet(4);
    stream_all(2 * FRAME);
    foreach (chans[k]) begin
      env.dig.cfg[chans[k]] = loud(4);
      env.dig.cfg[chans[k]].tone_milli = 203 + 57 * k;
    end

    // Fire on frame 2 r + 2 of every channel, re-armed in frame 2 r + 3 for frame 2 r + 4
    for (int r = 0; r < ROUNDS; r++) begin
      int unsigned fire_seq = 2 * r + 2;
      int unsigned pause_at = FRAME * (fire_seq + 1) + 3 * FRAME / 4;
      string what = $sformatf("capture_jobs round %0d", r);
      stream_all(pause_at - env.sb.track[chans[0]].stream_len());
      wait_all(EV_TRIGGER, 20000, seen, fired_at);
      tb_log::check_eq(seen, {COUNT{1'b1}}, {what, ": channels with TRIGGER"});
      wait_all(EV_CAP_DONE, 20000, seen, done_at);
      tb_log::check_eq(seen, {COUNT{1'b1}}, {what, ": channels with CAP_DONE"});
      foreach (chans[k])
      tb_log::info($sformatf(
                   "%s ch%0d: TRIGGER seen at cycle %0d, CAP_DONE at %0d",
                   what,
                   chans[k],
                   fired_at[k],
                   done_at[k]
                   ));
      foreach (chans[k]) begin
        tb_firing f = firing(chans[k], 8, FRAME, pres[k], posts[k]);
        string who = $sformatf("%s ch%0d", what, chans[k]);
        tb_log::check_eq(f.seq, fire_seq, {who, ": frame the model fired on"});
        tb_log::check_eq(env.sb.track[chans[k]].firings, r + 1, {who, ": model firings"});
        tb_log::check_eq(env.mem.pending_in(s[k].cap_base, s[k].cap_size), 0, {
                         who, ": capture bursts without a response at CAP_DONE"});
        check_capture(f, s[k].cap_base, s[k].cap_size, first_burst, pres[k] + posts[k], 0, who);
        compare_model_capture(f, s[k].cap_base, pres[k] + posts[k], 0, who);
        expect_event(chans[k], EV_CAP_SKIPPED, 0, {who, ": CAP_SKIPPED"});
        expect_counter(chans[k], C_TRIGGERS, r + 1, {who, ": TRIGGERS"});
        expect_counter(chans[k], C_CAPTURE_COUNT, r + 1, {who, ": CAPTURES"});
        expect_status(chans[k], ST_FIRED, 1, {who, ": FIRED"});
        expect_status(chans[k], ST_CAPTURE_ACTIVE, 0, {who, ": CAPTURE_ACTIVE after CAP_DONE"});
      end
      if (r == ROUNDS - 1) break;

      // Re-arm at the start of frame 2 r + 4, which the loud frame 2 r + 3 is decided after
      foreach (chans[k]) begin
        env.mem.poison(s[k].cap_base, s[k].cap_size);
        env.apb.wr(ch_addr(chans[k], C_EVENTS), (32'h1 << EV_TRIGGER) | (32'h1 << EV_CAP_DONE));
        env.commit_running(chans[k], '{C_TRIG_CFG}, '{32'd1});
        hth_m_frame_late(chans[k], fire_seq + 1);
      end
      first_burst = env.mem.bursts;
    end

    // End quietly and check every record and counter
    foreach (chans[k]) env.dig.cfg[chans[k]] = quiet(4);
    stream_all(FRAME / 4 + 2 * FRAME);
    foreach (chans[k]) begin
      string who = $sformatf("capture_jobs ch%0d", chans[k]);
      expect_lossless(chans[k], who);
      expect_counter(chans[k], C_TRIGGERS, ROUNDS, {who, " TRIGGERS"});
      expect_counter(chans[k], C_CAPTURE_COUNT, ROUNDS, {who, " CAPTURES"});
      expect_counter(chans[k], C_CAPTURE_SKIPS, 0, {who, " CAP_SKIPS"});
    end
    foreach (chans[k]) retire(chans[k]);
  endtask
endclass

// Reset in the middle of a capture
class test_capture_reset extends tb_capture_test;
  function new(tb_env env);
    super.new(env, "capture_reset");
    tb_log::watchdog = 800_000;
  endfunction

  task automatic start_capture(int ch, tb_setup s, output bit fired);
    longint unsigned at;
    env.load_window(0, 0, 8, 1);
    set_mask(s.tr_base, 32, 6400);
    env.configure(ch, s);
    env.mem.poison(s.cap_base, s.cap_size);
    clear_events(ch);
    stream_with_tone(ch, 4, 256 * 20, 512, 256);
    wait_irq(ch, EV_TRIGGER, 100000, fired, at);
  endtask

  // Reset, read STATUS in the first cycle after it, and check that nothing runs on
  task automatic reset_with_read(int ch, string what);
    bit done;
    bit err;
    bit [31:0] data;
    int unsigned bursts_at_reset;
    env.ctl.cb.rst_n <= 0;
    repeat (6) @(env.ctl.cb);
    env.dig.abandon();
    env.dig.stop_all();
    for (int k = 0; k < 8; k++) env.dig.end_burst(k);
    hth_m_reset();
    env.sb.reset();
    env.mem.clear_regions();
    env.mem.hold_aw = 0;
    env.mem.hold_w  = 0;
    bursts_at_reset = env.mem.bursts;
    fork
      begin
        @(env.ctl.cb);
        env.ctl.cb.rst_n <= 1;
      end
      env.apb.xfer(0, ch_addr(ch, C_STATUS), '0, 4'h0, data, err, done);
    join
    tb_log::check(
        done && !err && data == 0, $sformatf(
        "%s: first-cycle read of STATUS gave 0x%08h, PSLVERR %0d, done %0d", what, data, err, done
        ));
    env.wait_cycles(3000);
    tb_log::check_eq(env.mem.bursts, bursts_at_reset, {what, ": bursts after the reset"});
    expect_counter(ch, C_CAPTURE_COUNT, 0, "CAPTURES after the reset");
    expect_counter(ch, C_TRIGGERS, 0, "TRIGGERS after the reset");
    env.apb.read_check(ch_addr(ch, C_EVENTS), 0, '1, "EVENTS after the reset");
    env.apb.read_check(R_CH_STATE, 0, '1, "CH_STATE after the reset");
    tb_log::check(env.ctl.cb.irq == 0, {what, ": o_irq high after the reset"});
  endtask

  task automatic body();
    int ch = 0;
    int next = 1;
    tb_setup s = armed(ch, 8, 256, 5, 200, 3000);
    tb_setup t = armed(next, 8, 256, 5, 200, 3000);
    bit fired;
    bit seen;
    longint unsigned at;
    int unsigned found[$];
    int unsigned first_burst;
    int unsigned waited = 0;
    tb_firing f;
    s.fs_base   = 4;
    s.fs_count  = 4;
    first_burst = env.mem.bursts;
    tb_log::info("capture_reset: reset while a capture waits for its samples");
    start_capture(ch, s, fired);
    tb_log::check(fired, "capture_reset: no firing before the reset");

    // Reset once some capture bursts have been written
    do begin
      env.wait_cycles(1);
      waited++;
      env.mem.bursts_in(s.cap_base, s.cap_size, first_burst, found);
    end while (found.size() == 0 && waited < 40000);
    tb_log::check(found.size() != 0, "capture_reset: no capture burst before the reset");
    expect_status(ch, ST_CAPTURE_ACTIVE, 1, "CAPTURE_ACTIVE before the reset");
    reset_with_read(ch, "capture_reset");

    // Capture again from scratch; tables and masks are loaded again
    tb_log::info("capture_reset: a whole capture after the reset");
    first_burst = env.mem.bursts;
    start_capture(ch, s, fired);
    tb_log::check(fired, "capture_reset: no firing after the reset");
    wait_capture(ch, s.cap_base, s.cap_size, 200000, seen, at);
    f = firing(ch, 8, 256, 200, 3000);
    if (seen) check_capture(f, s.cap_base, s.cap_size, first_burst, 3200, 0, "capture_reset");
    wait_stream(ch);
    expect_lossless(ch, "capture_reset");
    expect_counter(ch, C_CAPTURE_COUNT, 1, "CAPTURES");

    // Reset while the channel drains with its capture and the port held
    tb_log::info("capture_reset: reset while the channel drains a capture behind a held port");
    clear_events(ch);
    env.mem.poison(s.cap_base, s.cap_size);
    env.commit_running(ch, '{C_TRIG_CFG}, '{32'd1});
    stream_with_tone(ch, 4, 256 * 20, 512, 256);
    wait_irq(ch, EV_TRIGGER, 100000, fired, at);
    tb_log::check(fired, "capture_reset: no firing before the drain");
    env.mem.hold_aw = 1;
    env.mem.hold_w  = 1;
    env.wait_cycles(500);
    env.dig.stop(ch);
    env.dig.wait_quiet(ch);
    env.apb.wr(ch_addr(ch, C_CTRL), 32'h0);
    hth_m_disable(ch);
    env.wait_cycles(200);
    expect_status(ch, ST_DRAINING, 1, "DRAINING behind the held port");
    reset_with_read(ch, "capture_reset drain");

    // The partitions of the reset channel are free at once
    tb_log::info("capture_reset: ch1 on the partitions of ch0 after the reset");
    t.fs_base   = s.fs_base;
    t.fs_count  = s.fs_count;
    t.tr_base   = s.tr_base;
    first_burst = env.mem.bursts;
    start_capture(next, t, fired);
    tb_log::check(fired, "capture_reset: ch1 did not fire");
    wait_capture(next, t.cap_base, t.cap_size, 200000, seen, at);
    f = firing(next, 8, 256, 200, 3000);
    if (seen) check_capture(f, t.cap_base, t.cap_size, first_burst, 3200, 0, "capture_reset ch1");
    wait_stream(next);
    expect_lossless(next, "capture_reset ch1");
    retire(next);
  endtask
endclass

// Error responses on capture bursts
class test_capture_axi_error extends tb_capture_test;
  function new(tb_env env);
    super.new(env, "capture_axi_error");
    tb_log::watchdog = 800_000;
  endfunction

  task automatic body();
    int ch = 5;
    tb_setup s = armed(ch, 9, 256, 6, 400, 1600);
    tb_firing f;
    bit seen;
    longint unsigned at;
    int unsigned first_burst;
    s.fs_base  = 20;
    s.fs_count = 4;
    s.tr_base  = 1024;
    env.load_window(2, 2, 9, 2);
    s.table_id = 2;
    s.win_base = 2;
    set_mask(s.tr_base, 64, 6400);
    env.configure(ch, s);
    env.mem.aw_stall_pct = 20;
    env.mem.w_stall_pct  = 20;
    env.mem.b_delay_max  = 20;

    // SLVERR on a payload burst, DECERR on the header
    for (int round = 0; round < 2; round++) begin
      bit [31:0] target = round == 0 ? s.cap_base + 64 : s.cap_base;
      longint unsigned span = round == 0 ? s.cap_size - 64 : 16;
      bit [1:0] resp = round == 0 ? 2'b10 : 2'b11;
      env.mem.poison(s.cap_base, s.cap_size);
      first_burst = env.mem.bursts;
      clear_events(ch);
      if (round == 1) env.commit_running(ch, '{C_TRIG_CFG}, '{32'd1});
      env.mem.fail_in(target, span, resp);
      tb_log::info($sformatf(
                   "capture_axi_error: %s on the first capture burst from 0x%08h",
                   resp == 2'b10 ? "SLVERR" : "DECERR",
                   target
                   ));
      stream_with_tone(ch, 2, 512 * 6, 700, 512);
      wait_irq(ch, EV_TRIGGER, 100000, seen, at);
      tb_log::check(seen, $sformatf("capture_axi_error: no firing in round %0d", round));
      wait_capture(ch, s.cap_base, s.cap_size, 100000, seen, at);
      f = firing(ch, 9, 256, 400, 1600);
      if (!seen) begin
        int unsigned found[$];
        bit [31:0] status;
        env.ch_status(ch, status);
        env.mem.bursts_in(s.cap_base, s.cap_size, first_burst, found);
        tb_log::info(
            $sformatf(
            "capture_axi_error: STATUS 0x%02h, %0d bursts into the window", status, found.size()));
        show_bursts(found, s.cap_base);
      end
      if (seen)
        check_capture(f, s.cap_base, s.cap_size, first_burst, 2000, 0, $sformatf(
                      "capture_axi_error round %0d", round));
      wait_stream(ch);
      tb_log::check_eq(env.mem.errors_sent[ch], round + 1, "capture_axi_error: errors sent");
      expect_counter(ch, C_AXI_ERRORS, round + 1, "AXI_ERRORS");
      expect_event(ch, EV_AXI_ERR, 1, "AXI_ERR");
      expect_counter(ch, C_CAPTURE_COUNT, round + 1, "CAPTURES");
    end
    expect_lossless(ch, "capture_axi_error");
    retire(ch);
  endtask
endclass
