// Reservation and admission tests

// Admission requests checked against the model, and reserved channels run without loss
class tb_resv_base extends tb_test;
  // Wait for the old sets of earlier commits to end before each commit
  bit settle_commits = 0;
  tb_setup cfg[8];
  bit [31:0] shadow[8][6];
  int unsigned sample_period[8];
  int unsigned reserve[8];
  int unsigned period[8];
  longint unsigned latency_max[8];
  int unsigned latency_count[8];
  longint unsigned first_taken[8];
  bit live[8];
  longint unsigned sweep_max = 0;
  longint unsigned last_admit = 0;
  int unsigned requests = 0;
  int unsigned refusals = 0;
  int unsigned rng_state = 1;

  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  // Draw from a generator of our own, so a seed gives the same mix in any simulator
  function void seed(int unsigned value);
    rng_state = value * 32'd2654435761 + 32'd1;
  endfunction

  function int unsigned next_rand();
    rng_state = rng_state * 32'd1664525 + 32'd1013904223;
    return rng_state >> 8;
  endfunction

  function int draw(int low, int high);
    return low + int'(next_rand() % 32'(high - low + 1));
  endfunction

  static function longint ceil_div(longint num, longint den);
    return num <= 0 ? 0 : (num + den - 1) / den;
  endfunction

  static function string reg_name(bit [7:0] offset);
    case (offset)
      C_RESERVE: return "RESERVE";
      C_PERIOD:  return "PERIOD";
      C_QUANTUM: return "QUANTUM";
      default:   return $sformatf("register 0x%02h", offset);
    endcase
  endfunction

  static function string cause_name(int cause);
    case (cause)
      0: return "accepted";
      1: return "refused with CFG_ERR";
      2: return "refused with ADM_REFUSED";
      default: return "unknown";
    endcase
  endfunction

  // Wait for a window start after the last enable or reservation change. Credit is set only at
  // window starts, so reserved service and its bounds hold from there on.
  task automatic wait_window();
    while (env.dig.cycle < last_admit + 65536 + 16) env.wait_cycles(64);
    tb_log::info($sformatf("window start passed, streams begin at cycle %0d", env.dig.cycle));
  endtask

  // Read ADM_USED and ADM_BEATS
  task automatic read_adm(output int unsigned used, output int unsigned beats);
    bit [31:0] value;
    env.apb.rd(R_ADM_USED, value);
    used = value;
    env.apb.rd(R_ADM_BEATS, value);
    beats = value;
  endtask

  // Compare ADM_USED and ADM_BEATS with the model. They show the committed sets in force, so
  // right after a running commit of channel pending_ch they show that channel's previous set.
  task automatic check_adm_regs(string what, int pending_ch = -1);
    bit [31:0] used;
    bit [31:0] beats;
    env.apb.rd(R_ADM_USED, used);
    env.apb.rd(R_ADM_BEATS, beats);
    if (pending_ch < 0 && old_sets_counted() && used == 32'(hth_m_adm_used_settled()) &&
        beats == 32'(hth_m_adm_beats_settled()))
      end_old_sets(what);
    tb_log::check_eq(used, 32'(hth_m_adm_used_prior(pending_ch)), $sformatf("%s: ADM_USED", what));
    tb_log::check_eq(beats, 32'(hth_m_adm_beats_prior(pending_ch)), $sformatf("%s: ADM_BEATS", what
                     ));
  endtask

  // Count the channels whose old set the model still counts
  function automatic bit old_sets_counted();
    int sets = 0;
    for (int ch = 0; ch < 8; ch++) sets += hth_m_adm_old_sets(ch);
    return sets != 0;
  endfunction

  // End the old sets in the model once the block shows that they have ended
  task automatic end_old_sets(string what);
    tb_log::info($sformatf("%s: the block has dispatched the new sets' first frames", what));
    for (int ch = 0; ch < 8; ch++) if (hth_m_adm_old_sets(ch) != 0) hth_m_adm_dispatched(ch);
  endtask

  // Wait until the old sets of earlier commits have ended in the block. An old set ends when the
  // new set's first frame is dispatched, which the ports do not show, so ADM_USED and ADM_BEATS
  // are polled until both drop from the model's sums with old sets to those without.
  task automatic settle_old_sets(string what);
    bit [31:0] used;
    bit [31:0] beats;
    longint start = env.dig.cycle;
    if (!old_sets_counted()) return;
    forever begin
      env.apb.rd(R_ADM_USED, used);
      env.apb.rd(R_ADM_BEATS, beats);
      if (used == 32'(hth_m_adm_used_settled()) && beats == 32'(hth_m_adm_beats_settled())) begin
        end_old_sets(what);
        return;
      end
      // Keep polling while each register shows one of the two sums, because the block may
      // update the two registers in different cycles when an old set ends
      if ((used != 32'(hth_m_adm_used()) && used != 32'(hth_m_adm_used_settled())) ||
          (beats != 32'(hth_m_adm_beats()) && beats != 32'(hth_m_adm_beats_settled()))) begin
        tb_log::check(0, $sformatf(
                      "%s: ADM_USED %0d ADM_BEATS %0d, the model gives %0d and %0d with the old sets, %0d and %0d without",
                      what, used, beats, hth_m_adm_used(), hth_m_adm_beats(),
                      hth_m_adm_used_settled(), hth_m_adm_beats_settled()));
        return;
      end
      if (env.dig.cycle > start + 200000) begin
        tb_log::check(0, $sformatf("%s: old sets still counted after 200,000 cycles", what));
        return;
      end
      env.wait_cycles(64);
    end
  endtask

  // Check PSLVERR, the cause event and the admission registers after one request
  task automatic expect_outcome(int ch, bit err, int want, string what, int pending_ch = -1);
    bit [31:0] events;
    requests++;
    if (want == 2) refusals++;
    tb_log::check(err == (want != 0), $sformatf(
                  "%s: PSLVERR %0d, the model says %s", what, err, cause_name(want)));
    env.ch_read(ch, C_EVENTS, events);
    tb_log::check(
        events[EV_ADM_REFUSED] == (want == 2), $sformatf(
        "%s: ADM_REFUSED %0d, the model says %s", what, events[EV_ADM_REFUSED], cause_name(want)));
    tb_log::check(events[EV_CFG_ERR] == (want == 1), $sformatf(
                  "%s: CFG_ERR %0d, the model says %s", what, events[EV_CFG_ERR], cause_name(want)
                  ));
    if (events[EV_ADM_REFUSED] || events[EV_CFG_ERR])
      env.apb.wr(ch_addr(ch, C_EVENTS), (32'd1 << EV_ADM_REFUSED) | (32'd1 << EV_CFG_ERR));
    check_adm_regs(what, pending_ch);
  endtask

  // Reservation write, checked by admission on an enabled channel
  task automatic resv_write(int ch, bit [7:0] offset, int unsigned value, output int want);
    bit err;
    bit [31:0] back;
    string what = $sformatf("ch%0d %s write of %0d", ch, reg_name(offset), value);
    bit checked = (hth_m_status(ch) & 1) != 0;
    want = hth_m_resv_write(ch, int'(offset), int'(value)) != 0 ? 0 : hth_m_refusal(ch);
    env.apb.write(ch_addr(ch, offset), value, err);

    // Only a write to an enabled channel runs the check and may take more than 32 cycles
    tb_log::check(checked || env.apb.last_wait <= 32, $sformatf(
                  "%s: %0d cycles on a channel that is not enabled", what, env.apb.last_wait));
    expect_outcome(ch, err, want, what);
    env.ch_read(ch, offset, back);
    tb_log::check_eq(back, 32'(hth_m_reg_read(ch, int'(offset))), $sformatf("%s: read back", what));

    // Follow the block after a different decision, so later checks compare like with like
    if (err != (want != 0)) hth_m_reg_write(ch, int'(offset), int'(back));
    if (offset == C_RESERVE) reserve[ch] = back;
    if (offset == C_PERIOD) period[ch] = back;
    if (checked && !err) last_admit = env.dig.cycle;
    tb_log::info($sformatf("%s: %s, ADM_USED %0d", what, cause_name(want), hth_m_adm_used()));
  endtask

  // Write every field of a disabled channel and commit its set
  task automatic prepare(int ch, tb_setup s, int unsigned res, int unsigned per,
                         int unsigned quantum = 0);
    bit err;
    int ok;
    int want;
    cfg[ch] = s;
    env.setup[ch] = s;
    env.apb.wr(ch_addr(ch, C_EVENTS), 32'h7FF);
    env.ch_write(ch, C_FS_PART, fs_part_word(s.fs_base, s.fs_count));
    env.ch_write(ch, C_TR_PART, tr_part_word(s.tr_base, s.tr_size));
    env.ch_write(ch, C_RING_BASE, s.ring_base);
    env.ch_write(ch, C_RING_CFG, ring_cfg_word(s.slot_log2, s.slot_count));
    env.ch_write(ch, C_CAP_BASE, s.cap_base);
    env.ch_write(ch, C_CAP_SIZE, s.cap_size);
    env.ch_write(ch, C_FFT_CFG, s.fft_cfg());
    env.ch_write(ch, C_HOP, s.hop);
    env.ch_write(ch, C_DET_CFG, s.det_cfg());
    env.ch_write(ch, C_TRIG_CFG, 32'(s.arm));
    env.ch_write(ch, C_PRE, s.pre);
    env.ch_write(ch, C_POST, s.post);
    shadow[ch] = '{s.fft_cfg(), s.hop, s.det_cfg(), 32'(s.arm), s.pre, s.post};
    resv_write(ch, C_RESERVE, res, want);
    resv_write(ch, C_PERIOD, per, want);
    resv_write(ch, C_QUANTUM, quantum, want);
    ok = hth_m_commit(ch);
    env.apb.write(ch_addr(ch, C_CTRL), 32'h2, err);
    expect_outcome(ch, err, ok != 0 ? 0 : 1, $sformatf("ch%0d commit of %s", ch, s.describe()));
  endtask

  // Enable a prepared channel and check that the block decides as the model does
  task automatic enable(int ch, bit expect_ok, output bit ok);
    bit err;
    bit [31:0] status;
    int want;
    bit model_ok;
    tb_setup s = cfg[ch];
    string what = $sformatf(
        "ch%0d enable of %s, RESERVE %0d PERIOD %0d", ch, s.describe(), reserve[ch], period[ch]
    );
    ok = hth_m_enable(ch) != 0;
    model_ok = ok;
    want = ok ? 0 : hth_m_refusal(ch);
    if (ok) begin
      env.mem.add_region(s.ring_base, longint'(s.slot_count) << s.slot_log2, ch, "ring");
      if (s.cap_size != 0) env.mem.add_region(s.cap_base, s.cap_size, ch, "capture window");
      first_taken[ch]   = env.dig.accepted(ch);
      latency_max[ch]   = 0;
      latency_count[ch] = 0;
    end
    env.apb.write(ch_addr(ch, C_CTRL), 32'h1, err);

    if (!err) last_admit = env.dig.cycle;

    // Follow the ring only after the block enables the channel, because PROD_IDX is stale before
    if (ok && !err) env.sb.start_channel(ch, s.ring_base, s.slot_log2, s.slot_count);
    expect_outcome(ch, err, want, what);
    env.ch_status(ch, status);
    tb_log::check(status[ST_ENABLED] == ok, $sformatf(
                  "%s: STATUS 0x%0h, the model says %s", what, status, cause_name(want)));

    // Follow the block after a different decision, so later checks compare like with like
    if (ok && !status[ST_ENABLED]) begin
      hth_m_follow_enable(ch, 0);
      env.sb.active[ch] = 0;
      env.mem.remove_regions(ch);
      ok = 0;
      tb_log::info($sformatf("%s: the block refused it, the model follows", what));
    end else if (!ok && status[ST_ENABLED]) begin
      hth_m_follow_enable(ch, 1);
      env.disable_channel(ch);
      tb_log::info($sformatf("%s: the block enabled it, disabled again", what));
    end
    live[ch] = ok;
    tb_log::check(model_ok == expect_ok, $sformatf(
                  "%s: the model says %s, the test expects it %s",
                  what,
                  cause_name(
                      want
                  ),
                  expect_ok ? "admitted" : "refused"
                  ));
    if (ok && reserve[ch] != 0)
      tb_log::info($sformatf(
                   "%s: admitted, c %0d, B %0d, L %0d against %0d",
                   what,
                   hth_m_adm_cost(
                       ch
                   ),
                   hth_m_adm_bound(
                       ch
                   ),
                   hth_m_adm_latency(
                       ch
                   ),
                   2 * period[ch] + 4000
                   ));
    else
      tb_log::info($sformatf("%s: %s, rules 0x%0h", what, cause_name(want), hth_m_request_rules()));
  endtask

  // Write shadow fields and commit at the current stream position
  task automatic commit_checked(int ch, bit [7:0] offsets[$], bit [31:0] values[$], string what,
                                output int want);
    tb_cfg_event e = new();
    bit err;
    env.dig.wait_quiet(ch);
    e.at = env.sb.track[ch].stream_len();

    // Any earlier commit has met its frame start by now
    if (settle_commits) settle_old_sets($sformatf("ch%0d before the commit (%s)", ch, what));
    check_adm_regs($sformatf("ch%0d before the commit (%s)", ch, what));
    foreach (offsets[i]) begin
      env.apb.write_check(ch_addr(ch, offsets[i]), values[i], 0, "shadow field");
      shadow[ch][(offsets[i]-C_FFT_CFG)/4] = values[i];
      e.offsets.push_back(offsets[i]);
      e.values.push_back(values[i]);
    end
    want = hth_m_commit_request(
        ch,
        int'(shadow[ch][0]),
        int'(shadow[ch][1]),
        int'(shadow[ch][2]),
        int'(shadow[ch][3]),
        int'(shadow[ch][4]),
        int'(shadow[ch][5])
    );
    env.apb.write(ch_addr(ch, C_CTRL), 32'h3, err);
    expect_outcome(ch, err, want, $sformatf("ch%0d running commit (%s)", ch, what),
                   want == 0 ? ch : -1);
    e.commit = 1;
    e.dut_refused = err;
    env.sb.track[ch].events.push_back(e);
    tb_log::info($sformatf("ch%0d running commit (%s): %s", ch, what, cause_name(want)));
  endtask

  // Disable a channel, wait for its drain and check that admission no longer counts it
  task automatic retire(int ch);
    env.disable_channel(ch);
    check_adm_regs($sformatf("ch%0d drained", ch));
  endtask

  task automatic poll_rings(int chans[$]);
    foreach (chans[i]) env.sb.check_ring(chans[i]);
  endtask

  // Worst time from a frame's last sample to the PROD_IDX read that shows its record
  function void measure_latency(int ch, int n_points, bit contiguous = 0);
    tb_track t = env.sb.track[ch];
    longint unsigned seen[int unsigned] = env.sb.seen_at[ch];
    foreach (seen[seq]) begin
      longint unsigned last;
      if (!t.frame_start.exists(seq)) begin
        tb_log::error($sformatf("ch%0d record %0d: no frame start known", ch, seq));
        continue;
      end
      if (contiguous)
        last = t.frame_start.exists(
            seq + 1
        ) ? t.frame_start[seq+1] - 1 : env.dig.taken_at[ch].size() - 1;
      else last = t.frame_start[seq] + n_points - 1;
      if (last < env.dig.taken_at[ch].size() && seen[seq] > env.dig.taken_at[ch][last]) begin
        longint unsigned latency = seen[seq] - env.dig.taken_at[ch][last];
        if (latency > latency_max[ch]) latency_max[ch] = latency;
        latency_count[ch]++;
      end else begin
        tb_log::error($sformatf("ch%0d record %0d seen before its last sample", ch, seq));
      end
    end
  endfunction

  // Check the worst latency against the bound L, allowing one polling sweep for the PROD_IDX read
  function void check_latency_bound(int ch, string what);
    longint unsigned bound = longint'(hth_m_adm_latency(ch)) + sweep_max;
    tb_log::check(latency_max[ch] <= bound, $sformatf(
                  "%s: ch%0d latency %0d over L %0d plus a %0d-cycle polling sweep",
                  what,
                  ch,
                  latency_max[ch],
                  hth_m_adm_latency(
                      ch
                  ),
                  sweep_max
                  ));
  endfunction

  // Every frame queued, no drop of any kind, every record matched
  task automatic expect_lossless(int ch, string what);
    tb_track t = env.sb.track[ch];
    t.advance();
    expect_counter(ch, C_FRAMES, t.frames_run, "FRAMES");
    expect_counter(ch, C_FRAME_DROPS, 0, "FRAME_DROPS");
    expect_counter(ch, C_SAMPLE_DROPS, 0, "SAMPLE_DROPS");
    expect_counter(ch, C_RECORD_DROPS, 0, "RECORD_DROPS");
    tb_log::check_eq(env.sb.missing[ch], 0, $sformatf("%s: ch%0d records missing", what, ch));
    tb_log::check_eq(env.sb.seq_gaps[ch], t.frames_run - t.records_expected, $sformatf(
                     "%s: ch%0d sequence gaps", what, ch));
    tb_log::check_eq(env.sb.matched[ch], t.records_expected, $sformatf(
                     "%s: ch%0d records matched", what, ch));
    tb_log::check_eq(env.sb.mismatched[ch], 0, $sformatf(
                     "%s: ch%0d records that differ from the model", what, ch));
    tb_log::check(t.frames_run > 0, $sformatf("%s: ch%0d ran no frame", what, ch));
  endtask

  // Stream samples into each channel and poll the rings until every record is in.
  // The streams take as long as the digitizer needs, and the records get tail cycles after that.
  task automatic run_streams(int chans[$], int unsigned samples[8], longint unsigned tail,
                             string what);
    longint unsigned t0 = env.dig.cycle;
    longint unsigned ended = 0;
    longint unsigned next_note = t0 + 200000;
    bit pending;
    env.sb.auto_poll = 0;
    foreach (chans[i]) if (samples[chans[i]] != 0) env.dig.start(chans[i], samples[chans[i]]);
    forever begin
      bit streaming = 0;
      longint unsigned sweep_start = env.dig.cycle;
      poll_rings(chans);
      env.wait_cycles(16);
      if (env.dig.cycle - sweep_start > sweep_max) sweep_max = env.dig.cycle - sweep_start;
      foreach (chans[i]) if (env.dig.on[chans[i]] || env.dig.busy(chans[i])) streaming = 1;
      pending = streaming;
      if (!streaming && ended == 0) ended = env.dig.cycle;
      if (!streaming)
        foreach (chans[i]) begin
          env.sb.track[chans[i]].advance();
          if (env.sb.published[chans[i]] < env.sb.track[chans[i]].records_expected) pending = 1;
        end
      if (!pending) break;
      if (ended != 0 && env.dig.cycle - ended > tail) begin
        tb_log::error($sformatf(
                      "%s: records still missing %0d cycles after the streams ended", what, tail));
        break;
      end
      if (env.dig.cycle >= next_note) begin
        string line = $sformatf("%s: cycle %0d,", what, env.dig.cycle - t0);
        foreach (chans[i])
        line = {
          line,
          $sformatf(
              " ch%0d %0d/%0d",
              chans[i],
              env.sb.published[chans[i]],
              env.sb.track[chans[i]].records_expected
          )
        };
        tb_log::info(line);
        next_note += 200000;
      end
    end
    poll_rings(chans);
    env.sb.auto_poll = 1;
  endtask

  // Samples per microsecond of a channel from its accepted samples
  function real measured_rate(int ch);
    int unsigned first = first_taken[ch];
    int unsigned last = env.dig.taken_at[ch].size() - 1;
    if (last <= first) return 0.0;
    return 80.0 * real'(last - first) /
          real'(env.dig.taken_at[ch][last] - env.dig.taken_at[ch][first]);
  endfunction

  // A setup with its ring sized for its records
  function tb_setup make_setup(int ch, int log2n, bit raw, int log2p, int hop, int granules,
                               int fs_base);
    tb_setup s = new(ch);
    s.log2n = log2n;
    s.raw = raw;
    s.log2p = log2p;
    s.hop = hop;
    s.fs_base = fs_base;
    s.fs_count = granules;
    s.tr_base = 1024 * ch;
    s.tr_size = 1024;
    s.slot_log2 = clog2(record_bytes(s)) < 6 ? 6 : clog2(record_bytes(s));
    s.slot_count = 16;
    s.detector = ch % 3;
    s.trace_mode = raw ? 0 : (ch % 2 ? 1 : 0);
    s.avg_shift = s.trace_mode == 1 ? 2 : 0;
    return s;
  endfunction

  function void set_stream(int ch, int unsigned sp);
    sample_period[ch] = sp;
    env.dig.cfg[ch].period = sp;
    env.dig.cfg[ch].gap_pct = 0;
    env.dig.cfg[ch].pattern = ch % 2 ? PAT_TONE : PAT_RANDOM;
    env.dig.cfg[ch].tone_milli = 17 + 57 * ch;
    env.dig.cfg[ch].amplitude = 6000 + 3000 * ch;
    env.dig.cfg[ch].noise = 12;
    env.dig.cfg[ch].stamp_mode = ch % 2 ? TS_CHANNEL : TS_GLOBAL;
    env.dig.cfg[ch].stamp_base = 64'(ch) << 40;
    env.dig.cfg[ch].stamp_step = 1;
  endfunction

  // A trial mix for the model, sized before any register is written
  int trial_log2n[8];
  bit trial_raw[8];
  int trial_log2p[8];
  int trial_hop[8];
  int trial_granules[8];
  int trial_reserve[8];
  int trial_period[8];
  int trial_quantum[8];
  bit trial_on[8];

  // Backlog control of unreserved channels, and what it saw. Of a channel's unread frames at most
  // two are on the engines, one is in a detector and a few were published during the last polling
  // sweep, so a channel with BACKLOG_MIN unread frames still has a head in its ready queue.
  localparam int unsigned BACKLOG_MIN = 12;
  int unsigned hold_high[8];
  int unsigned outstanding_min[8];
  longint unsigned wait_max[8];

  function void trial_set(int ch, int log2n, bit raw, int log2p, int hop, int granules,
                          int period_cycles);
    trial_on[ch] = 1;
    trial_log2n[ch] = log2n;
    trial_raw[ch] = raw;
    trial_log2p[ch] = log2p;
    trial_hop[ch] = hop;
    trial_granules[ch] = granules;
    trial_reserve[ch] = 0;
    trial_period[ch] = period_cycles;
    trial_quantum[ch] = 0;
  endfunction

  function bit trial_eval();
    hth_m_mix_clear();
    foreach (trial_on[ch]) begin
      if (!trial_on[ch]) continue;
      hth_m_mix_set(ch, trial_log2n[ch], trial_raw[ch], trial_log2p[ch], trial_hop[ch], 0, 0,
                    trial_granules[ch], trial_reserve[ch], trial_period[ch]);
      hth_m_mix_quantum(ch, trial_quantum[ch]);
    end
    return hth_m_mix_eval() != 0;
  endfunction

  // Give every channel with a period the smallest RESERVE that covers 65536 + B and the smallest
  // partition of the partition rule. Returns 1 when the model admits the mix and it fits the store.
  function bit trial_fit();
    int total = 0;
    foreach (trial_on[ch])
    if (trial_on[ch] && trial_period[ch] != 0) begin
      trial_reserve[ch]  = int'(ceil_div(65536, trial_period[ch])) + 1;
      trial_granules[ch] = 64;
    end
    for (int round = 0; round < 6; round++) begin
      void'(trial_eval());
      foreach (trial_on[ch])
      if (trial_on[ch] && trial_period[ch] != 0)
        trial_reserve[ch] = int'(ceil_div(65536 + hth_m_mix_bound(ch), trial_period[ch])) + 1;
    end
    void'(trial_eval());
    foreach (trial_on[ch]) begin
      if (!trial_on[ch]) continue;
      if (trial_period[ch] != 0) begin
        longint n_points = longint'(1) << trial_log2n[ch];
        longint per = trial_period[ch];
        trial_granules[ch] = int'(ceil_div(
            n_points * per + longint'(trial_hop[ch]) * (hth_m_mix_bound(
                ch
            ) + n_points / 8 + 32),
            512 * per
        ));
        if (trial_reserve[ch] > 2047) return 0;
      end
      total += trial_granules[ch];
    end
    if (total > 64) return 0;
    return trial_eval();
  endfunction

  // Frames whose last sample has been taken and whose record has not been read yet
  function int unsigned outstanding(int ch);
    tb_track t = env.sb.track[ch];
    int unsigned len = t.stream_len();
    int unsigned n_points = 1 << t.log2n;
    int unsigned complete = len < n_points ? 0 : (len - n_points) / t.hop + 1;
    return complete > env.sb.published[ch] ? complete - env.sb.published[ch] : 0;
  endfunction

  // Keep a channel backlogged without overflowing its ready queue or partition
  function void hold_backlog(int ch, int unsigned high);
    hold_high[ch] = high;
    outstanding_min[ch] = '1;
    wait_max[ch] = 0;
    env.dig.start(ch);
  endfunction

  // Poll the rings for a number of cycles. A backlogged stream pauses while hold_high of its
  // frames are unread, and resumes below that, so its queue never runs dry and never fills.
  task automatic poll_for(int chans[$], longint unsigned cycles, longint unsigned warm = 0);
    longint unsigned t0 = env.dig.cycle;
    env.sb.auto_poll = 0;
    while (env.dig.cycle - t0 < cycles) begin
      longint unsigned sweep_start = env.dig.cycle;
      poll_rings(chans);
      foreach (chans[i]) begin
        int ch = chans[i];
        int unsigned count;
        if (hold_high[ch] == 0) continue;
        count = outstanding(ch);
        if (env.dig.cycle - t0 >= warm && count < outstanding_min[ch]) outstanding_min[ch] = count;
        if (count >= hold_high[ch]) env.dig.stop(ch);
        else if (!env.dig.on[ch]) env.dig.start(ch);
      end
      env.wait_cycles(16);
      if (env.dig.cycle - sweep_start > sweep_max) sweep_max = env.dig.cycle - sweep_start;
    end
  endtask

  // Stop every stream and collect the records still to come
  task automatic settle(int chans[$], string what);
    int unsigned none[8] = '{default: 0};
    foreach (chans[i]) begin
      hold_high[chans[i]] = 0;
      env.dig.stop(chans[i]);
    end
    foreach (chans[i]) env.dig.wait_quiet(chans[i]);
    run_streams(chans, none, 200000, what);
  endtask

  // Records of a channel whose PROD_IDX read fell between two cycles
  function int unsigned records_between(int ch, longint unsigned first, longint unsigned last);
    longint unsigned seen[int unsigned] = env.sb.seen_at[ch];
    int unsigned count = 0;
    foreach (seen[seq]) if (seen[seq] >= first && seen[seq] < last) count++;
    return count;
  endfunction

  // Worst wait of a channel's frames, from the later of the frame's last sample and the read that
  // showed the previous record, to the read that shows its own record
  function void measure_wait(int ch, int n_points);
    tb_track t = env.sb.track[ch];
    longint unsigned seen[int unsigned] = env.sb.seen_at[ch];
    longint unsigned previous = 0;
    foreach (seen[seq]) begin
      longint unsigned ready;
      int unsigned last;
      if (!t.frame_start.exists(seq)) continue;
      last = t.frame_start[seq] + n_points - 1;
      if (last >= env.dig.taken_at[ch].size()) continue;
      ready = env.dig.taken_at[ch][last];
      if (previous > ready) ready = previous;
      if (seen[seq] > ready && seen[seq] - ready > wait_max[ch]) wait_max[ch] = seen[seq] - ready;
      previous = seen[seq];
    end
  endfunction

  function int record_beats(int ch);
    return cfg[ch].raw ? 4 + (1 << cfg[ch].log2n) / 2 : 4 + (1 << cfg[ch].log2p) / 8;
  endfunction

  // Check an unreserved channel's worst wait against V. The wait is read at the ports, so it also
  // holds the frame's own processing, the terms that L adds to B, and one polling sweep. Of those
  // terms, Z is ZOOM_PASS_LAT here, since these channels have zoom off.
  task automatic check_wait_bound(int ch, string what);
    longint bound = hth_m_adm_wait(ch);
    longint allowance;
    int b_max = 0;
    foreach (live[j]) if (live[j] && record_beats(j) > b_max) b_max = record_beats(j);
    allowance = hth_m_adm_cost(ch) + (cfg[ch].raw ? 4 : 1) * (1 << cfg[ch].log2n) / 8 + 64 +
        3 * (b_max + record_beats(ch)) + ZOOM_PASS_LAT + longint'(sweep_max);
    tb_log::info($sformatf(
                 "%s: ch%0d worst wait %0d cycles, V %0d plus %0d for processing and polling",
                 what,
                 ch,
                 wait_max[ch],
                 bound,
                 allowance
                 ));
    tb_log::check(
        bound >= 0 && wait_max[ch] <= bound + allowance, $sformatf(
        "%s: ch%0d waited %0d cycles, over V %0d plus %0d", what, ch, wait_max[ch], bound, allowance
        ));
    tb_log::result($sformatf("%s_wait_ch%0d", what, ch), $sformatf("%0d", wait_max[ch]), "cycles",
                   $sformatf("<= V %0d + %0d", bound, allowance));
    tb_log::result($sformatf("%s_wait_bound_ch%0d", what, ch), $sformatf("%0d", bound), "cycles",
                   $sformatf("V_u, worst wait %0d", wait_max[ch]));
  endtask
endclass

// Eight-channel mixes drawn near the engine limit, each admitted and run without loss
class test_resv_mixes extends tb_resv_base;
  int log2n[8];
  bit raw[8];
  int log2p[8];
  int hop[8];
  int unsigned sp[8];
  int granules[8];
  int reserves[8];
  int frames = 200;
  int period_cap = 12000;
  int seed_base = 1000;
  int unaligned = 0;

  function new(tb_env env);
    super.new(env, "resv_mixes");
    tb_log::watchdog = 64'd60_000_000;
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("period_cap=%d", period_cap));
    void'($value$plusargs("seed_base=%d", seed_base));
    void'($value$plusargs("unaligned=%d", unaligned));
  endfunction

  // Evaluate the drawn mix with the model, sizing reservations and partitions from the bounds
  function longint evaluate();
    longint rate = 0;
    int total = 0;
    foreach (sp[ch]) rate += 1_000_000 / sp[ch];
    if (rate > 950_000) return -1;
    hth_m_mix_clear();
    for (int ch = 0; ch < 8; ch++) begin
      int per = hop[ch] * int'(sp[ch]);
      if (per > period_cap) return -1;
      reserves[ch] = int'(ceil_div(65536, per)) + 1;
      hth_m_mix_set(ch, log2n[ch], raw[ch], log2p[ch], hop[ch], 0, 0, 64, reserves[ch], per);
    end

    // Raise each reservation to cover 65536 + B cycles, B growing with the others
    for (int round = 0; round < 4; round++) begin
      void'(hth_m_mix_eval());
      for (int ch = 0; ch < 8; ch++) begin
        int per = hop[ch] * int'(sp[ch]);
        reserves[ch] = int'(ceil_div(65536 + hth_m_mix_bound(ch), per)) + 1;
        if (reserves[ch] > 2047) return -1;
        hth_m_mix_set(ch, log2n[ch], raw[ch], log2p[ch], hop[ch], 0, 0, 64, reserves[ch], per);
      end
    end
    if (hth_m_mix_eval() == 0) return -1;

    // Smallest partitions from the bounds
    for (int ch = 0; ch < 8; ch++) begin
      longint n_points = longint'(1) << log2n[ch];
      longint per = longint'(hop[ch]) * sp[ch];
      granules[ch] = int'(ceil_div(n_points * per + longint'(hop[ch]) *
                                   (hth_m_mix_bound(ch) + n_points / 8 + 32), 512 * per));
      total += granules[ch];
      hth_m_mix_set(ch, log2n[ch], raw[ch], log2p[ch], hop[ch], 0, 0, granules[ch], reserves[ch],
                    int'(per));
    end
    if (total > 64) return -1;
    if (hth_m_mix_eval() == 0) return -1;
    return hth_m_mix_used();
  endfunction

  // Draw channel shapes, then shorten sample periods while the model admits the mix
  function longint draw_mix(int top_log2n);
    int best_log2n[8], best_log2p[8], best_hop[8];
    bit best_raw[8];
    int unsigned best_sp[8];
    longint best = -1;
    int trials = top_log2n > 10 ? 240 : 80;
    for (
        int trial = 0; trial < trials && best < longint'(ADM_LIMIT_VALUE) * 95 / 100; trial++
    ) begin
      longint current;
      for (int ch = 0; ch < 8; ch++) begin
        int n_points;
        log2n[ch] = ch == 0 ? top_log2n : draw(6, top_log2n);
        n_points = 1 << log2n[ch];
        raw[ch] = ch == 1 ? 1 : draw(0, 3) == 0;
        log2p[ch] = draw(3, log2n[ch] < 10 ? log2n[ch] : 10);
        hop[ch] = draw(n_points / 4, n_points);
        sp[ch] = period_cap / hop[ch] < 1 ? 1 : period_cap / hop[ch];
      end
      current = evaluate();
      for (int step = 0; step < 400; step++) begin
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

  // Whether the enable of ch is to be admitted beside the channels already enabled
  virtual function bit expect_admitted(int ch, int admitted[$]);
    return 1;
  endfunction

  task automatic run_mix(int index, int top_log2n);
    string tag = $sformatf("mix %0d", index);
    int chans[$];
    int unsigned samples[8];
    longint used;
    int unsigned block_used, block_beats;
    longint unsigned span = 0;
    int fs = 0;
    int unsigned dropped = 0;
    int probe = 0;
    int want;
    bit ok;

    // Draw until the model admits a mix near the engine limit
    seed(32'(seed_base + 77 * index));
    used = draw_mix(top_log2n);
    if (used < 0) begin
      tb_log::error($sformatf("%s: no admissible mix drawn", tag));
      return;
    end
    tb_log::info(
        $sformatf(
        "%s: drawn with N up to %0d, A %0d of %0d", tag, 1 << top_log2n, used, ADM_LIMIT_VALUE));

    // Set up and enable all eight, each enable checked against the model
    for (int ch = 0; ch < 8; ch++) begin
      tb_setup s = make_setup(ch, log2n[ch], raw[ch], log2p[ch], hop[ch], granules[ch], fs);
      int per = hop[ch] * int'(sp[ch]);
      s.table_id = ch % 2 ? 0 : 3;
      fs += granules[ch];
      set_stream(ch, sp[ch]);
      prepare(ch, s, reserves[ch], per, 2 * budget_cost(log2n[ch]));
      want = expect_admitted(ch, chans);
      enable(ch, want, ok);
      if (ok) chans.push_back(ch);
      else
        tb_log::check(hth_m_refusal(ch) == 2, $sformatf(
                      "%s: ch%0d enable %s, expected a refusal by admission", tag, ch,
                      cause_name(hth_m_refusal(ch))));
    end
    check_adm_regs($sformatf("%s: all enabled", tag));
    read_adm(block_used, block_beats);

    // One more frame on the costliest channel and a shorter period must both be refused
    if (chans.size() == 0) begin
      tb_log::error($sformatf("%s: no channel admitted", tag));
      return;
    end
    probe = chans[0];
    foreach (chans[i]) if (hth_m_adm_cost(chans[i]) > hth_m_adm_cost(probe)) probe = chans[i];
    begin
      int extra = int'(ceil_div(
          longint'(ADM_LIMIT_VALUE) - hth_m_adm_used() + 1, hth_m_adm_cost(probe)
      ));
      int old_reserve = reserve[probe];
      int raised = reserve[probe] + extra > 2047 ? 2047 : reserve[probe] + extra;
      resv_write(probe, C_RESERVE, raised, want);
      tb_log::check(want == 2, $sformatf("%s: RESERVE past the limit not refused by the model", tag
                    ));
      if (want == 0) resv_write(probe, C_RESERVE, old_reserve, want);
      resv_write(probe, C_PERIOD, period[probe] / 2, want);
      tb_log::check(want == 2, $sformatf(
                    "%s: PERIOD below the reservation not refused by the model", tag));
    end

    // Run every channel for the time of FRAMES frames of the slowest one
    foreach (period[ch]) if (period[ch] > span) span = period[ch];
    span = span * frames;
    for (int ch = 0; ch < 8; ch++) begin
      int count = int'(span / period[ch]);
      samples[ch] = (1 << log2n[ch]) + (count - 1) * hop[ch];
      if (!live[ch]) continue;
      tb_log::info($sformatf(
                   "%s: ch%0d %s, a sample every %0d cycles, PERIOD %0d, RESERVE %0d, %0d granules, %0d frames",
                   tag,
                   ch,
                   cfg[ch].describe(),
                   sp[ch],
                   period[ch],
                   reserve[ch],
                   granules[ch],
                   count
                   ));
    end
    // Start the streams at a window start, or a set number of cycles after the last admitted request
    if (unaligned > 0) begin
      while (env.dig.cycle < last_admit + unaligned) env.wait_cycles(1);
      tb_log::info($sformatf(
                   "%s: streams start at cycle %0d, %0d cycles after the last admitted request",
                   tag,
                   env.dig.cycle,
                   unaligned
                   ));
    end else begin
      wait_window();
    end
    run_streams(chans, samples, 400000, tag);

    // No reserved channel may lose a frame
    foreach (chans[i]) begin
      int ch = chans[i];
      expect_lossless(ch, tag);
      dropped += env.sb.unpublished(ch);
      measure_latency(ch, 1 << log2n[ch]);
      check_latency_bound(ch, tag);
      tb_log::info($sformatf(
                   "%s: ch%0d %0d records, worst latency %0d cycles, bound L %0d, 2 PERIOD + 4000 = %0d",
                   tag,
                   ch,
                   env.sb.matched[ch],
                   latency_max[ch],
                   hth_m_adm_latency(
                       ch
                   ),
                   2 * period[ch] + 4000
                   ));
      tb_log::check(latency_max[ch] <= 2 * period[ch] + 4000, $sformatf(
                    "%s: ch%0d latency %0d over 2 PERIOD + 4000 = %0d",
                    tag,
                    ch,
                    latency_max[ch],
                    2 * period[ch] + 4000
                    ));
    end
    tb_log::result($sformatf("resv_mix%0d_used", index), $sformatf("%0d", block_used), "cycles",
                   $sformatf("<= %0d", ADM_LIMIT_VALUE));
    tb_log::result($sformatf("resv_mix%0d_dropped_frames", index), $sformatf("%0d", dropped),
                   "frames", "0");
    foreach (chans[i]) retire(chans[i]);
  endtask

  task automatic body();
    int tops[5] = '{9, 10, 11, 12, 10};
    int count = 5;
    int first = 0;
    void'($value$plusargs("mixes=%d", count));
    void'($value$plusargs("first_mix=%d", first));
    tb_log::info("resv_mixes: loading windows");
    env.load_window(0, 0, 12, 1);
    env.load_window(3, 0, 12, 0);
    for (int m = first; m < first + count && m < 5; m++) run_mix(m, tops[m]);
    if (frames < 200)
      tb_log::info($sformatf(
                   "resv_mixes: shortened run of %0d frames of the slowest channel", frames));
  endtask
endclass

// Reserved channels beside a full ring and a channel that commits every frame
class test_resv_isolation extends tb_resv_base;
  int b_frames = 0;
  bit b_running = 0;
  bit b_done = 0;

  function new(tb_env env);
    super.new(env, "resv_isolation");
    tb_log::watchdog = 64'd3_000_000;
    settle_commits = 1;
  endfunction

  // Stream one frame of channel B, then commit the other size, window and P
  task automatic commit_every_frame(int ch);
    int size = 9;
    int want;
    while (b_running) begin
      int next = size == 9 ? 8 : 9;
      env.stream(ch, 1 << size);
      b_frames++;
      commit_checked(ch, '{C_FFT_CFG, C_HOP, C_DET_CFG},
                     '{
                         fft_cfg_word(next, 0, next == 9 ? 1 : 2, next == 9 ? 0 : 16),
                         32'(1 << next),
                         det_cfg_word(next - 2, next % 3, 0, 0)
                     },
                     $sformatf("N %0d", 1 << next), want);
      tb_log::check(want == 0, $sformatf(
                    "resv_isolation: the model refuses the commit to N %0d", 1 << next));
      size = next;
    end
    b_done = 1;
  endtask

  task automatic body();
    localparam int RUN_CYCLES = 400000;
    localparam int FRAME_PERIOD = 8192;
    int a = 0;
    int b = 1;
    int steady[5] = '{2, 3, 4, 5, 6};
    int loose = 7;
    // The raw channel has 256 points, because the port-sharing unload of raw 1024-point frames
    // puts its own latency bound past two frame periods plus 4,000 cycles in this mix
    int sizes[8] = '{10, 9, 11, 8, 8, 7, 6, 12};
    int hops[8] = '{512, 512, 1024, 256, 256, 64, 32, 2048};
    int raws[8] = '{0, 0, 0, 1, 0, 0, 0, 0};
    int points[8] = '{8, 7, 8, 8, 6, 5, 4, 8};
    int parts[8] = '{6, 5, 12, 6, 3, 1, 1, 16};
    int reserves[8] = '{11, 11, 11, 11, 11, 11, 11, 0};
    int fs = 0;
    int chans[$];
    longint unsigned t0;
    bit [31:0] value;
    bit ok;
    int unsigned limit = 2 * FRAME_PERIOD + 4000;
    int unsigned dropped = 0;

    env.load_window(0, 0, 12, 1);
    env.load_window(1, 0, 9, 2);
    env.load_window(2, 16, 8, 1);
    for (int ch = 0; ch < 8; ch++) begin
      tb_setup s = make_setup(ch, sizes[ch], raws[ch], points[ch], hops[ch], parts[ch], fs);
      fs += parts[ch];
      if (ch == a) begin
        s.slot_count = 2;
      end
      if (ch == b) begin
        s.table_id   = 1;
        s.detector   = 0;
        s.trace_mode = 0;
        s.avg_shift  = 0;
      end
      set_stream(ch, ch == b ? 32 : FRAME_PERIOD / hops[ch]);
      prepare(ch, s, reserves[ch], reserves[ch] != 0 ? FRAME_PERIOD : 0);
      enable(ch, 1, ok);
    end
    tb_log::info(
        "resv_isolation: ch0 ring never consumed, ch1 commits every frame, ch2 to ch6 steady, ch7 unreserved");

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
      run_streams(chans, none, 200000, "resv_isolation");
    end

    // Check the steady reserved channels for loss and for latency within two periods plus 4000
    foreach (steady[i]) begin
      int ch = steady[i];
      if (!live[ch]) continue;
      expect_lossless(ch, "resv_isolation");
      dropped += env.sb.unpublished(ch);
      measure_latency(ch, 1 << sizes[ch]);
      tb_log::check(latency_count[ch] == env.sb.matched[ch], $sformatf(
                    "resv_isolation: ch%0d latency measured on %0d of %0d records",
                    ch,
                    latency_count[ch],
                    env.sb.matched[ch]
                    ));
      tb_log::check(latency_max[ch] <= limit, $sformatf(
                    "resv_isolation: ch%0d latency %0d cycles over %0d", ch, latency_max[ch], limit
                    ));
      tb_log::result($sformatf("resv_isolation_latency_ch%0d", ch), $sformatf("%0d", latency_max[ch]
                     ), "cycles", $sformatf("<= %0d", limit));
    end

    // The committing channel is reserved too and must keep every frame
    if (live[b]) begin
      expect_lossless(b, "resv_isolation");
      dropped += env.sb.unpublished(b);
      measure_latency(b, 0, 1);
      tb_log::check_eq(env.sb.track[b].commits_applied, b_frames,
                       "resv_isolation: ch1 commits taken");
      tb_log::check(latency_max[b] <= limit, $sformatf(
                    "resv_isolation: ch1 latency %0d cycles over %0d", latency_max[b], limit));
      tb_log::result("resv_isolation_latency_ch1", $sformatf("%0d", latency_max[b]), "cycles",
                     $sformatf("<= %0d", limit));
    end
    tb_log::result("resv_isolation_dropped_frames", $sformatf("%0d", dropped), "frames", "0");

    // Check the records of the unreserved channel and report its drops
    if (live[loose])
      tb_log::check_eq(env.sb.mismatched[loose], 0, "resv_isolation: ch7 records that differ");
    env.read_counter(loose, C_FRAME_DROPS, value);
    tb_log::info($sformatf(
                 "resv_isolation: ch7 unreserved, %0d records matched, FRAME_DROPS %0d",
                 env.sb.matched[loose],
                 value
                 ));

    // The full ring
    if (!live[a]) return;
    env.ch_read(a, C_PROD_IDX, value);
    tb_log::check_eq(value, cfg[a].slot_count - 1, "resv_isolation: ch0 PROD_IDX of its full ring");
    env.read_counter(a, C_RECORD_DROPS, value);
    tb_log::check(value > 0, "resv_isolation: ch0 dropped no record, so its ring was never full");
    env.read_counter(a, C_FRAME_DROPS, value);
    tb_log::check_eq(value, 0, "resv_isolation: ch0 FRAME_DROPS");

    for (int ch = 1; ch < 8; ch++) if (live[ch]) retire(ch);
    env.apb.wr(ch_addr(a, C_CTRL), 32'h0);
    hth_m_disable(a);
    env.wait_cycles(40000);
    env.ch_status(a, value);
    tb_log::check(!value[ST_DRAINING], "resv_isolation: ch0 still draining");
    hth_m_drained(a);
    check_adm_regs("resv_isolation: all drained");
  endtask
endclass

// Admission at its edges
class test_adm_edges extends tb_resv_base;
  function new(tb_env env);
    super.new(env, "adm_edges");
    tb_log::watchdog = 64'd3_000_000;
  endfunction

  // A mix at the largest A a mix can reach, then one more frame
  task automatic engine_limit(int granules);
    tb_setup s0 = make_setup(0, 6, 0, 3, 64, 1, 0);
    tb_setup s1 = make_setup(1, 7, 0, 3, 128, granules, 1);
    int want;
    int unsigned used, beats;
    bit ok;
    tb_log::info($sformatf(
                 "adm_edges: engine limit, the 128-point channel in %0d granules", granules));
    prepare(0, s0, 605, 110);
    prepare(1, s1, 327, 203);
    enable(0, 1, ok);
    enable(1, 1, ok);
    check_adm_regs("engine limit, 605 and 327 frames");
    if (!live[0] || !live[1]) begin
      tb_log::info("engine limit: the mix was not admitted, the rest of the step is skipped");
      foreach (live[ch]) if (live[ch]) retire(ch);
      return;
    end
    resv_write(0, C_RESERVE, 606, want);
    tb_log::check(want == 0 && hth_m_adm_used() == 117960, $sformatf(
                  "engine limit: model A %0d, expected 117960 admitted", hth_m_adm_used()));
    read_adm(used, beats);
    tb_log::result($sformatf("adm_edge_used_at_limit_%0dg", granules), $sformatf("%0d", used),
                   "cycles", $sformatf("<= %0d", ADM_LIMIT_VALUE));
    resv_write(0, C_RESERVE, 607, want);
    tb_log::check(want == 2, "engine limit: one more 64-point frame not refused by the model");
    resv_write(1, C_RESERVE, 328, want);
    tb_log::check(want == 2, "engine limit: one more 128-point frame not refused by the model");
    resv_write(0, C_PERIOD, 109, want);
    tb_log::check(want == 2, "engine limit: a period shorter than the reservation not refused");
    resv_write(0, C_QUANTUM, 500, want);
    tb_log::check(want == 0, "engine limit: QUANTUM write refused by the model");
    retire(0);
    retire(1);
  endtask

  // The most reserved beats of raw 1024-point frames that the model admits, and a refusal past
  // both limits
  task automatic beat_limit(int raw_period);
    tb_setup s0 = make_setup(0, 10, 1, 10, 1024, 8, 0);
    tb_setup s1 = make_setup(1, 12, 1, 10, 4096, 16, 8);
    int want;
    int unsigned used, beats;
    int most = 0;
    bit ok;
    tb_log::info($sformatf(
                 "adm_edges: beat limit, raw 1024-point frames with PERIOD %0d", raw_period));
    trial_on = '{default: 0};
    trial_set(0, 10, 1, 10, 1024, 8, raw_period);
    for (int reserve = 1; reserve <= 2047; reserve++) begin
      trial_reserve[0] = reserve;
      if (!trial_eval()) break;
      most = reserve;
    end
    tb_log::info($sformatf("beat limit: the model admits at most RESERVE %0d", most));
    prepare(0, s0, most, raw_period);
    enable(0, 1, ok);
    read_adm(used, beats);
    if (ok) begin
      tb_log::result($sformatf("adm_edge_beats_max_admitted_p%0d", raw_period), $sformatf(
                     "%0d", beats), "beats", $sformatf("<= %0d", ADM_BEAT_LIMIT));
      resv_write(0, C_RESERVE, most + 1, want);
      tb_log::check(want == 2, "beat limit: one more raw frame not refused by the model");
      retire(0);
    end else begin
      tb_log::info("beat limit: the raw channel was not admitted, one more frame not tried");
    end
    prepare(1, s1, 29, 2260);
    enable(1, 0, ok);
    tb_log::check((hth_m_adm_reasons() & 3) == 0, "beat limit: model state left over the limits");
    prepare(1, s1, 0, 0);
    enable(1, 1, ok);
    resv_write(1, C_PERIOD, 2260, want);
    resv_write(1, C_RESERVE, 29, want);
    tb_log::check(want == 2, "beat limit: 29 raw 4096-point frames not refused by the model");
    retire(1);
  endtask

  // A 64-point channel with a 200-cycle period beside two raw 4096-point channels
  task automatic short_period_beside_raw();
    tb_setup raw0 = make_setup(0, 12, 1, 10, 4096, 24, 0);
    tb_setup raw1 = make_setup(1, 12, 1, 10, 4096, 24, 24);
    tb_setup short_ch = make_setup(2, 6, 0, 3, 32, 1, 48);
    int want;
    int fits = 0;
    bit ok;
    tb_log::info("adm_edges: 64-point channel with a 200-cycle period beside two raw channels");

    // The shortest common PERIOD, in steps of 256 cycles, at which the model admits both
    trial_on = '{default: 0};
    trial_set(0, 12, 1, 10, 4096, 24, 0);
    trial_set(1, 12, 1, 10, 4096, 24, 0);
    for (int per = 16384; per <= 131072 && fits == 0; per += 256) begin
      trial_period[0] = per;
      trial_period[1] = per;
      trial_reserve[0] = 8;
      trial_reserve[1] = 8;
      if (trial_eval()) fits = per;
    end
    tb_log::info($sformatf("two raw channels: the model admits both from PERIOD %0d", fits));
    prepare(0, raw0, 8, fits - 256);
    prepare(1, raw1, 8, fits - 256);
    enable(0, 1, ok);

    // The other raw channel's unload wait in the blocking term puts L past 2 PERIOD + 4000
    enable(1, 0, ok);
    tb_log::check(
        hth_m_request_rules() == 8, $sformatf(
        "two raw channels: rules 0x%0h, the latency rule alone expected", hth_m_request_rules()));

    // At the shortest PERIOD both fit, and the short period beside them does not
    resv_write(0, C_PERIOD, fits, want);
    prepare(1, raw1, 8, fits);
    enable(1, 1, ok);
    prepare(2, short_ch, 328, 200);
    enable(2, 0, ok);
    retire(0);
    retire(1);
  endtask

  // A raw 4096-point channel at 80 MS/s and 50% overlap
  task automatic raw_at_full_rate();
    tb_setup s = make_setup(3, 12, 1, 10, 2048, 64, 0);
    int want;
    bit ok;
    tb_log::info("adm_edges: raw 4096-point channel at 80 MS/s");
    prepare(3, s, 32, 2048);
    enable(3, 0, ok);
    prepare(3, s, 0, 2048);
    enable(3, 1, ok);
    resv_write(3, C_RESERVE, 32, want);
    tb_log::check(want == 2, "raw at 80 MS/s: RESERVE 32 not refused by the model");
    retire(3);
  endtask

  // A reserved 64-point channel at 5 MS/s beside four unreserved 4096-point channels
  task automatic small_beside_large();
    int chans[$];
    int unsigned samples[8] = '{default: 0};
    bit [31:0] value;
    bit ok;
    tb_log::info("adm_edges: reserved 64-point channel at 5 MS/s beside four 4096-point channels");
    for (int i = 0; i < 4; i++) begin
      int ch = 4 + i;
      tb_setup s = make_setup(ch, 12, 0, 8, 2048, 15, 1 + 15 * i);
      set_stream(ch, 8);
      prepare(ch, s, 0, 0);
      enable(ch, 1, ok);
      if (ok) chans.push_back(ch);
      samples[ch] = 4096 + 39 * 2048;
    end
    begin
      tb_setup s = make_setup(0, 6, 0, 3, 32, 1, 0);
      set_stream(0, 16);
      prepare(0, s, 137, 512);
      enable(0, 1, ok);
      samples[0] = 64 + 1599 * 32;
      if (!ok) begin
        foreach (chans[i]) retire(chans[i]);
        return;
      end
      chans.push_back(0);
    end
    wait_window();
    run_streams(chans, samples, 200000, "64-point beside 4096-point");
    expect_lossless(0, "64-point beside 4096-point");
    measure_latency(0, 64);
    check_latency_bound(0, "64-point beside 4096-point");
    tb_log::check(latency_max[0] <= 2 * 512 + 4000, $sformatf(
                  "64-point beside 4096-point: latency %0d over %0d", latency_max[0], 2 * 512 + 4000
                  ));
    tb_log::result("adm_edge_64pt_beside_4096_latency", $sformatf("%0d", latency_max[0]), "cycles",
                   $sformatf("<= %0d", 2 * 512 + 4000));
    tb_log::result("adm_edge_64pt_beside_4096_dropped", $sformatf("%0d", env.sb.unpublished(0)),
                   "frames", "0");
    for (int i = 0; i < 4; i++) begin
      if (!live[4+i]) continue;
      tb_log::check_eq(env.sb.mismatched[4+i], 0, $sformatf(
                       "64-point beside 4096-point: ch%0d records that differ", 4 + i));
      env.read_counter(4 + i, C_FRAME_DROPS, value);
      tb_log::info($sformatf(
                   "64-point beside 4096-point: ch%0d unreserved, %0d records, FRAME_DROPS %0d",
                   4 + i,
                   env.sb.matched[4+i],
                   value
                   ));
    end
    foreach (chans[i]) retire(chans[i]);
  endtask

  // The smallest partition admitted at 80 MS/s, 4096 points and 50% overlap, run for 200 frames
  task automatic smallest_partition();
    localparam int FRAMES = 200;
    localparam int LOG2P = 8;
    int ch = 5;
    int smallest = 0;
    int granules;
    int chans[$] = '{5};
    int unsigned samples[8] = '{default: 0};
    bit ok;
    tb_log::info("adm_edges: smallest partition at 80 MS/s");

    // Find the smallest admitted count with the model alone
    for (int g = 8; g <= 64 && smallest == 0; g++) begin
      hth_m_mix_clear();
      hth_m_mix_set(ch, 12, 0, LOG2P, 2048, 0, 0, g, 34, 2048);
      if (hth_m_mix_eval() != 0) smallest = g;
    end
    tb_log::check(smallest != 0, "smallest partition: no partition admitted");
    if (smallest == 0) return;

    // One granule less is refused, the smallest is admitted
    begin
      tb_setup s = make_setup(ch, 12, 0, LOG2P, 2048, smallest - 1, 0);
      prepare(ch, s, 34, 2048);
      enable(ch, 0, ok);
      s = make_setup(ch, 12, 0, LOG2P, 2048, smallest, 0);
      set_stream(ch, 1);
      prepare(ch, s, 34, 2048);
      enable(ch, 1, ok);
    end
    tb_log::result("adm_edge_smallest_partition_80msps", $sformatf("%0d", smallest), "granules",
                   "the partition rule of Admission");
    granules = smallest;

    // When the block refuses it, probe for the smallest partition the block takes and run that
    for (int g = smallest + 1; g <= 64 && !ok; g++) begin
      tb_setup s = make_setup(ch, 12, 0, LOG2P, 2048, g, 0);
      bit err;
      bit [31:0] status;
      prepare(ch, s, 34, 2048);
      void'(hth_m_enable(ch));
      env.apb.write(ch_addr(ch, C_CTRL), 32'h1, err);
      env.ch_status(ch, status);
      if (err || !status[ST_ENABLED]) begin
        hth_m_follow_enable(ch, 0);
        continue;
      end
      ok = 1;
      live[ch] = 1;
      last_admit = env.dig.cycle;
      granules = g;
      first_taken[ch] = env.dig.accepted(ch);
      env.mem.add_region(s.ring_base, longint'(s.slot_count) << s.slot_log2, ch, "ring");
      env.sb.start_channel(ch, s.ring_base, s.slot_log2, s.slot_count);
      tb_log::info($sformatf("smallest partition: the block takes %0d granules", g));
    end
    if (!ok) begin
      tb_log::info("smallest partition: the block takes no partition, nothing run");
      return;
    end
    if (granules != smallest)
      tb_log::result("adm_edge_block_smallest_partition_80msps", $sformatf("%0d", granules),
                     "granules", "the partition rule of Admission");

    // Run 200 frames at a sample a cycle
    samples[ch] = 4096 + (FRAMES - 1) * 2048;
    wait_window();
    run_streams(chans, samples, 200000, "smallest partition");
    expect_lossless(ch, "smallest partition");
    measure_latency(ch, 4096);
    check_latency_bound(ch, "smallest partition");
    tb_log::result("adm_edge_smallest_partition_dropped", $sformatf("%0d", env.sb.unpublished(ch)),
                   "frames", "0");
    tb_log::info(
        $sformatf(
        "smallest partition: %0d granules, worst latency %0d cycles", granules, latency_max[ch]));
    retire(ch);
  endtask

  // A draining channel keeps its reservation until its last write response
  task automatic draining_counted();
    tb_setup x = make_setup(0, 6, 0, 3, 64, 1, 0);
    tb_setup y = make_setup(1, 6, 0, 3, 64, 1, 1);
    bit [31:0] status;
    bit err;
    int want;
    int unsigned waited = 0;
    bit ok;
    tb_log::info("adm_edges: a draining channel still counts");
    set_stream(0, 2);
    prepare(0, x, 600, 110);
    prepare(1, y, 600, 110);
    enable(0, 1, ok);
    if (!ok) return;

    // Hold the memory so that records stay in flight, then disable
    env.mem.hold_aw = 1;
    env.mem.hold_w  = 1;
    env.stream(0, 64 * 20);
    env.wait_cycles(3000);
    // Clearing ENABLE with COMMIT set disables the channel and refuses the commit
    env.apb.write(ch_addr(0, C_CTRL), 32'h2, err);
    hth_m_disable(0);
    want = hth_m_commit_request(
        0,
        int'(shadow[0][0]),
        int'(shadow[0][1]),
        int'(shadow[0][2]),
        int'(shadow[0][3]),
        int'(shadow[0][4]),
        int'(shadow[0][5])
    );
    expect_outcome(0, err, want, "ch0 CTRL write clearing ENABLE with COMMIT set");
    tb_log::check(want == 1, "draining counted: the model takes a commit on a draining channel");
    env.ch_status(0, status);
    tb_log::check(status[ST_DRAINING], $sformatf(
                  "draining counted: STATUS 0x%0h, ch0 not draining with the memory held", status));
    check_adm_regs("draining counted: ch0 draining");
    resv_write(0, C_RESERVE, 700, want);
    tb_log::check(want == 1,
                  "draining counted: the model takes a reservation write while draining");
    enable(1, 0, ok);
    env.ch_status(0, status);
    tb_log::check(status[ST_DRAINING],
                  "draining counted: ch0 drain ended before the enable was checked");

    // Release the memory, wait for the drain, then the same enable is admitted
    env.mem.hold_aw = 0;
    env.mem.hold_w  = 0;
    do begin
      env.sb.check_ring(0);
      env.wait_cycles(100);
      waited += 100;
      env.ch_status(0, status);
    end while (status[ST_DRAINING] && waited < 100000);
    tb_log::check(!status[ST_DRAINING], "draining counted: ch0 drain did not end");
    hth_m_drained(0);
    env.sb.check_ring(0);
    env.sb.active[0] = 0;
    live[0] = 0;
    check_adm_regs("draining counted: ch0 drained");
    enable(1, 1, ok);
    if (ok) retire(1);
  endtask

  // Arming on a running reserved channel is checked with PRE in the partition rule
  task automatic arming();
    tb_setup s = make_setup(2, 8, 0, 5, 256, 2, 40);
    int want;
    bit ok;
    tb_log::info("adm_edges: arming a running reserved channel");
    s.cap_base = 32'h9000_0000;
    s.cap_size = 65536;
    prepare(2, s, 10, 8192);
    enable(2, 1, ok);
    if (!ok) return;
    commit_checked(2, '{C_TRIG_CFG, C_PRE, C_POST}, '{32'd1, 32'd4096, 32'd100},
                   "ARM with PRE 4096", want);
    tb_log::check(want == 1, "arming: PRE 4096 past two granules not refused by the commit checks");
    commit_checked(2, '{C_PRE}, '{32'd100}, "ARM with PRE 100", want);
    tb_log::check(want == 0, "arming: PRE 100 refused by the model");

    // Masks that no point exceeds, so the armed frames never fire
    for (int i = 0; i < 16; i++) begin
      env.apb.wr(MASK_BASE + 16'(4 * (1024 + i)), 32'hFFFF_FFFF);
      hth_m_mask_write(2048 + 2 * i, 16'hFFFF);
      hth_m_mask_write(2049 + 2 * i, 16'hFFFF);
    end

    // A commit of PRE alone is checked too, and a state that passes takes a QUANTUM write
    set_stream(2, 512);
    env.stream(2, 256);
    commit_checked(2, '{C_PRE}, '{32'd752}, "PRE 752", want);
    tb_log::check(want == 2, "arming: PRE 752 in two granules not refused by the model");
    env.stream(2, 256);
    resv_write(2, C_QUANTUM, 300, want);
    tb_log::check(want == 0, "arming: QUANTUM write refused by the model");
    commit_checked(2, '{C_PRE}, '{32'd700}, "PRE 700", want);
    tb_log::check(want == 0, "arming: PRE 700 refused by the model");
    env.stream(2, 256);
    env.sb.track[2].advance();
    env.wait_records(2, env.sb.track[2].records_expected);
    expect_lossless(2, "arming");
    retire(2);
  endtask

  // A commit pending at the disable takes effect at once, and the next enable checks its set
  task automatic pending_at_disable();
    tb_setup s = make_setup(3, 8, 0, 5, 256, 1, 0);
    bit [31:0] status;
    bit [31:0] value;
    int want;
    bit ok;
    tb_log::info("adm_edges: a commit pending at the disable");
    prepare(3, s, 0, 0);
    enable(3, 1, ok);
    if (!ok) return;
    set_stream(3, 4);
    env.stream(3, 512);

    // N 1024 does not fit a partition of 512 samples, so the commit checks refuse it
    commit_checked(3, '{C_FFT_CFG, C_HOP, C_DET_CFG},
                   '{fft_cfg_word(10, 0, 0, 0), 32'd1024, det_cfg_word(5, 0, 0, 0)},
                   "N 1024 in 512 samples", want);
    tb_log::check(want == 1, "pending at disable: N 1024 in 512 samples not refused by the model");

    // N 512 fits and stays pending while the stream is quiet
    commit_checked(3, '{C_FFT_CFG, C_HOP, C_DET_CFG},
                   '{fft_cfg_word(9, 0, 0, 0), 32'd512, det_cfg_word(5, 0, 0, 0)}, "N 512", want);
    tb_log::check(want == 0, "pending at disable: the model refuses the commit to N 512");
    env.ch_status(3, status);
    tb_log::check(status[ST_COMMIT_PENDING], $sformatf(
                  "pending at disable: STATUS 0x%0h, no commit pending", status));
    env.sb.track[3].advance();
    env.wait_records(3, env.sb.track[3].records_expected);
    retire(3);

    // The committed set is the pending one
    env.ch_read(3, C_COMMITTED, value);
    tb_log::check_eq(value, fft_cfg_word(9, 0, 0, 0), "pending at disable: committed FFT_CFG");
    env.ch_read(3, C_COMMITTED + 8'h04, value);
    tb_log::check_eq(value, 512, "pending at disable: committed HOP");
    tb_log::check_eq(32'(hth_m_reg_read(3, 32'h80)), fft_cfg_word(9, 0, 0, 0),
                     "pending at disable: model committed FFT_CFG");
    env.ch_status(3, status);
    tb_log::check(!status[ST_COMMIT_PENDING], $sformatf(
                  "pending at disable: STATUS 0x%0h after the drain", status));

    // With 300 frames of 240 cycles the old set is admitted and the new one is over the engine
    // limit, so the enable must check the set that the disable committed
    hth_m_mix_clear();
    hth_m_mix_set(3, 8, 0, 5, 256, 0, 0, 1, 300, 240);
    tb_log::check(hth_m_mix_eval() != 0, "pending at disable: the model refuses the old set");
    resv_write(3, C_RESERVE, 300, want);
    resv_write(3, C_PERIOD, 240, want);
    cfg[3].log2n = 9;
    cfg[3].hop   = 512;
    enable(3, 0, ok);
    tb_log::check(
        (hth_m_request_rules() & 1) != 0, $sformatf(
        "pending at disable: rules 0x%0h, the engine limit expected", hth_m_request_rules()));
  endtask

  task automatic body();
    env.load_window(0, 0, 12, 1);
    env.load_window(3, 0, 12, 0);

    // The first of each pair needs the blocking term k_i of the other channels, the second does not
    engine_limit(1);
    engine_limit(2);
    beat_limit(1000);
    beat_limit(1500);
    short_period_beside_raw();
    raw_at_full_rate();
    small_beside_large();
    smallest_partition();
    draining_counted();
    arming();
    pending_at_disable();
    tb_log::info($sformatf(
                 "adm_edges: %0d requests checked, %0d refused by admission", requests, refusals));
    tb_log::result("adm_check_access_max", $sformatf("%0d", env.apb.longest_checked), "cycles",
                   $sformatf("<= %0d", ADM_CHECK_CYCLES));
  endtask
endclass

// Eight 64-point channels at 75% overlap, admitted up to the capacity and run without loss
class test_resv_64pt extends tb_resv_base;
  function new(tb_env env);
    super.new(env, "resv_64pt");
    tb_log::watchdog = 64'd3_000_000;
  endfunction

  int plan_reserve[8];
  int plan_sp[8];

  // Plan eight channels, fast ones first, raising RESERVE until each covers 65536 + B
  function bit plan(int fast, int fast_sp, int slow_sp);
    for (int ch = 0; ch < 8; ch++) begin
      plan_sp[ch] = ch < fast ? fast_sp : slow_sp;
      plan_reserve[ch] = int'(ceil_div(65536, 16 * plan_sp[ch])) + 1;
    end
    for (int round = 0; round < 6; round++) begin
      hth_m_mix_clear();
      for (int ch = 0; ch < 8; ch++)
      hth_m_mix_set(ch, 6, 0, 3, 16, 0, 0, 1, plan_reserve[ch], 16 * plan_sp[ch]);
      void'(hth_m_mix_eval());
      for (int ch = 0; ch < 8; ch++)
      plan_reserve[ch] = int'(ceil_div(65536 + hth_m_mix_bound(ch), 16 * plan_sp[ch])) + 1;
    end
    hth_m_mix_clear();
    for (int ch = 0; ch < 8; ch++)
    hth_m_mix_set(ch, 6, 0, 3, 16, 0, 0, 1, plan_reserve[ch], 16 * plan_sp[ch]);
    return hth_m_mix_eval() != 0;
  endfunction

  task automatic body();
    localparam int FRAMES = 200;
    localparam int FAST = 26;
    int chans[$];
    int unsigned samples[8] = '{default: 0};
    int fast = -1;
    int slow_sp = 0;
    int want;
    bit ok;
    real rate = 0.0;
    real nominal = 0.0;
    longint unsigned span = 0;

    env.load_window(3, 0, 6, 1);

    // The most channels at a sample every 26 cycles that leave room for the rest, slowest rate first
    for (int count = 7; count >= 0 && fast < 0; count--)
      for (int sp = FAST + 1; sp <= 1000 && fast < 0; sp++)
        if (plan(count, FAST, sp)) begin
          fast = count;
          slow_sp = sp;
        end
    tb_log::check(fast >= 0, "resv_64pt: no plan of eight channels admitted");
    if (fast < 0) return;
    void'(plan(fast, FAST, slow_sp));
    tb_log::info($sformatf(
                 "resv_64pt: %0d channels at a sample every %0d cycles, %0d at one every %0d",
                 fast,
                 FAST,
                 8 - fast,
                 slow_sp
                 ));

    // One more fast channel does not fit beside them
    tb_log::check(!plan(fast + 1, FAST, slow_sp), "resv_64pt: one more fast channel fits");
    void'(plan(fast, FAST, slow_sp));

    // Enable all eight, each checked against the model
    for (int ch = 0; ch < 8; ch++) begin
      tb_setup s = make_setup(ch, 6, 0, 3, 16, 1, ch);
      s.table_id  = 3;
      s.slot_log2 = 10;
      set_stream(ch, plan_sp[ch]);
      prepare(ch, s, plan_reserve[ch], 16 * plan_sp[ch]);
      enable(ch, 1, ok);
      if (ok) chans.push_back(ch);
    end

    // No channel can raise its rate or its reservation past the limit
    resv_write(7, C_PERIOD, 16 * FAST, want);
    tb_log::check(want == 2, "resv_64pt: a slow channel sped up without refusal by the model");
    resv_write(0, C_PERIOD, 16 * 20, want);
    tb_log::check(want == 2, "resv_64pt: a shorter PERIOD not refused by the model");
    resv_write(0, C_RESERVE, reserve[0] + int'(ceil_div(
               longint'(ADM_LIMIT_VALUE) - hth_m_adm_used() + 1, 104)), want);
    tb_log::check(want == 2, "resv_64pt: RESERVE past the engine limit not refused by the model");
    check_adm_regs("resv_64pt: admitted mix");

    // A running commit that raises the cost is refused, one that lowers the rate is taken
    begin
      commit_checked(1, '{C_FFT_CFG, C_HOP}, '{fft_cfg_word(7, 0, 3, 0), 32'd32}, "N 128", want);
      tb_log::check(want == 2, "resv_64pt: commit to N 128 not refused by the model");
      commit_checked(1, '{C_FFT_CFG, C_HOP}, '{fft_cfg_word(6, 0, 3, 0), 32'd16}, "N back to 64",
                     want);
      commit_checked(2, '{C_HOP}, '{32'd32}, "HOP 32", want);
      tb_log::check(want == 0, "resv_64pt: commit to HOP 32 refused by the model");

      // Raw bins and a longer trace, decided by the model
      commit_checked(3, '{C_FFT_CFG}, '{fft_cfg_word(6, 1, 3, 0)}, "raw bins", want);
      tb_log::check(want != 1, "resv_64pt: raw commit refused by the commit checks");
      commit_checked(4, '{C_DET_CFG}, '{det_cfg_word(6, 0, 0, 0)}, "P 64", want);
      tb_log::check(want != 1, "resv_64pt: P 64 commit refused by the commit checks");
    end

    // Run 200 frames of the slowest channel and lose nothing
    foreach (chans[i]) if (period[chans[i]] > span) span = period[chans[i]];
    span = span * FRAMES;
    foreach (chans[i]) samples[chans[i]] = 64 + (int'(span / period[chans[i]]) - 1) * 16;
    wait_window();
    run_streams(chans, samples, 200000, "resv_64pt");
    foreach (chans[i]) begin
      int ch = chans[i];
      expect_lossless(ch, "resv_64pt");
      measure_latency(ch, 64);
      check_latency_bound(ch, "resv_64pt");
      tb_log::check(
          latency_max[ch] <= 2 * period[ch] + 4000, $sformatf(
          "resv_64pt: ch%0d latency %0d over %0d", ch, latency_max[ch], 2 * period[ch] + 4000));
      rate += measured_rate(ch);
      nominal += 80.0 / real'(sample_period[ch]);
    end
    tb_log::info($sformatf(
                 "resv_64pt: %0d channels admitted, A %0d, nominal %0.2f MS/s",
                 chans.size(),
                 hth_m_adm_used(),
                 nominal
                 ));
    tb_log::result("resv_64pt_admitted_rate", $sformatf("%0.2f", rate), "MS/s", $sformatf(
                   "reserved cycles <= %0d", ADM_LIMIT_VALUE));
    begin
      int unsigned used, beats;
      read_adm(used, beats);
      tb_log::result("resv_64pt_used", $sformatf("%0d", used), "cycles", $sformatf(
                     "<= %0d", ADM_LIMIT_VALUE));
    end
    reset_in_traffic(chans);
  endtask

  // Reset with every admitted channel streaming, then admit again from a clean state
  task automatic reset_in_traffic(int chans[$]);
    bit ok;
    bit [31:0] value;
    tb_log::info("resv_64pt: reset with the admitted channels streaming");
    foreach (chans[i]) env.dig.start(chans[i]);
    env.wait_cycles(20000);
    env.reset();
    check_adm_regs("resv_64pt: after the reset");
    for (int ch = 0; ch < 8; ch++) begin
      live[ch] = 0;
      reserve[ch] = 0;
      period[ch] = 0;
      env.ch_read(ch, C_STATUS, value);
      tb_log::check_eq(value, 0, $sformatf("resv_64pt: ch%0d STATUS after the reset", ch));
      env.ch_read(ch, C_RESERVE, value);
      tb_log::check_eq(value, 0, $sformatf("resv_64pt: ch%0d RESERVE after the reset", ch));
      env.ch_read(ch, C_PERIOD, value);
      tb_log::check_eq(value, 0, $sformatf("resv_64pt: ch%0d PERIOD after the reset", ch));
    end
    for (int ch = 0; ch < 2; ch++) begin
      tb_setup s = make_setup(ch, 6, 0, 3, 16, 1, ch);
      s.table_id = 3;
      set_stream(ch, plan_sp[ch]);
      prepare(ch, s, plan_reserve[ch], 16 * plan_sp[ch]);
      enable(ch, 1, ok);
    end
    for (int ch = 0; ch < 2; ch++) if (live[ch]) retire(ch);
  endtask
endclass

// Round-robin shares of three backlogged unreserved channels beside a reserved channel
class test_resv_drr_shares extends tb_resv_base;
  function new(tb_env env);
    super.new(env, "resv_drr_shares");
    tb_log::watchdog = 64'd2_000_000;
  endfunction

  // Engine cycles served are counted from the ports: every record read is one frame that went
  // through an engine, and the round robin charges it its cost c from Admission.
  task automatic body();
    localparam int WARM = 65536;
    localparam int MEASURE = 4 * 65536;
    localparam int HOLD = 40;
    int resv = 0;
    int drr[3] = '{1, 2, 3};
    int sizes[4] = '{6, 8, 7, 6};
    int hops[4] = '{16, 64, 32, 16};
    int sps[4] = '{6, 6, 8, 6};
    int quanta[4] = '{0, 64, 128, 256};
    int parts[4] = '{0, 7, 4, 3};
    int chans[$];
    int fs = 0;
    int quantum_sum = 0;
    longint unsigned served[4];
    longint unsigned served_sum = 0;
    int unsigned frames_min = '1;
    longint unsigned t0, t1, t2;
    int smallest_cost = 0;
    bit ok;

    env.load_window(0, 0, 12, 1);

    // Size the reserved channel beside the three unreserved ones
    foreach (sizes[ch])
      trial_set(ch, sizes[ch], 0, 3, hops[ch], parts[ch], ch == resv ? hops[ch] * sps[ch] : 0);
    tb_log::check(trial_fit(), "resv_drr_shares: the model refuses the planned mix");

    foreach (sizes[ch]) begin
      tb_setup s = make_setup(ch, sizes[ch], 0, 3, hops[ch], trial_granules[ch], fs);
      s.slot_count = 64;
      s.trace_mode = 0;
      fs += trial_granules[ch];
      set_stream(ch, sps[ch]);
      prepare(ch, s, trial_reserve[ch], trial_period[ch], quanta[ch]);
      enable(ch, 1, ok);
      if (ok) chans.push_back(ch);
    end
    if (chans.size() != 4) begin
      tb_log::error("resv_drr_shares: not every channel was enabled");
      return;
    end

    // The smallest quantum is below the smallest charged cost
    foreach (sizes[ch])
      if (smallest_cost == 0 || hth_m_adm_cost(ch) < smallest_cost)
        smallest_cost = hth_m_adm_cost(ch);
    foreach (drr[i]) begin
      quantum_sum += quanta[drr[i]];
      tb_log::info($sformatf(
                   "resv_drr_shares: ch%0d unreserved, N %0d, charged cost %0d, QUANTUM %0d",
                   drr[i],
                   1 << sizes[drr[i]],
                   hth_m_adm_cost(
                       drr[i]
                   ),
                   quanta[drr[i]]
                   ));
    end
    tb_log::check(quanta[1] < smallest_cost, $sformatf(
                  "resv_drr_shares: QUANTUM %0d is not below the smallest charged cost %0d",
                  quanta[1],
                  smallest_cost
                  ));

    // Run the reserved stream and keep the others backlogged
    t0 = env.dig.cycle;
    env.dig.start(resv);
    foreach (drr[i]) hold_backlog(drr[i], HOLD);
    poll_for(chans, WARM + MEASURE, WARM);
    t1 = t0 + WARM;
    t2 = t0 + WARM + MEASURE;
    settle(chans, "resv_drr_shares");

    // The reserved channel loses nothing and meets its bounds
    expect_lossless(resv, "resv_drr_shares");
    measure_latency(resv, 1 << sizes[resv]);
    check_latency_bound(resv, "resv_drr_shares");
    tb_log::check(
        latency_max[resv] <= 2 * period[resv] + 4000, $sformatf(
        "resv_drr_shares: ch0 latency %0d over %0d", latency_max[resv], 2 * period[resv] + 4000));
    tb_log::result("resv_drr_shares_reserved_latency", $sformatf("%0d", latency_max[resv]),
                   "cycles", $sformatf("<= %0d", hth_m_adm_latency(resv)));

    // Engine cycles served in the measured windows
    foreach (drr[i]) begin
      int ch = drr[i];
      int unsigned frames = records_between(ch, t1, t2);
      expect_lossless(ch, "resv_drr_shares");
      measure_wait(ch, 1 << sizes[ch]);
      check_wait_bound(ch, "resv_drr_shares");
      served[ch] = longint'(frames) * hth_m_adm_cost(ch);
      served_sum += served[ch];
      if (frames < frames_min) frames_min = frames;
      tb_log::info($sformatf(
                   "resv_drr_shares: ch%0d %0d frames in cycles %0d to %0d, %0d engine cycles, fewest unread frames %0d",
                   ch,
                   frames,
                   t1,
                   t2,
                   served[ch],
                   outstanding_min[ch]
                   ));
      tb_log::check(outstanding_min[ch] >= BACKLOG_MIN, $sformatf(
                    "resv_drr_shares: ch%0d fell to %0d unread frames, so it may not have stayed backlogged",
                    ch,
                    outstanding_min[ch]
                    ));
    end
    tb_log::check(
        frames_min >= 100, $sformatf(
        "resv_drr_shares: %0d frames of the slowest channel measured, fewer than 100", frames_min));

    // Each share against its quantum, within 5%
    foreach (drr[i]) begin
      int  ch = drr[i];
      real share = served_sum == 0 ? 0.0 : real'(served[ch]) / real'(served_sum);
      real target = real'(quanta[ch]) / real'(quantum_sum);
      real ratio = share / target;
      tb_log::result($sformatf("resv_drr_cycles_ch%0d", ch), $sformatf("%0d", served[ch]),
                     "engine cycles", $sformatf("QUANTUM %0d", quanta[ch]));
      tb_log::result($sformatf("resv_drr_share_ch%0d", ch), $sformatf("%0.4f", share),
                     "of the unreserved cycles", $sformatf("%0.4f +- 5%%", target));
      tb_log::check(ratio >= 0.95 && ratio <= 1.05, $sformatf(
                    "resv_drr_shares: ch%0d share %0.4f, %0.1f%% off its quantum's %0.4f",
                    ch,
                    share,
                    100.0 * (ratio - 1.0),
                    target
                    ));
    end
    foreach (chans[i]) retire(chans[i]);
  endtask
endclass

// Leftover capacity: four reserved 4096-point channels at the largest reserved sum that admission
// takes for them, beside two backlogged unreserved 64-point channels
class test_resv_leftover extends tb_resv_base;
  function new(tb_env env);
    super.new(env, "resv_leftover");
    tb_log::watchdog = 64'd3_000_000;
  endfunction

  // Raise each RESERVE one frame at a time while the model still admits the mix
  function longint raise_reserves(int resv[4]);
    for (bit raised = 1; raised;) begin
      raised = 0;
      foreach (resv[i]) begin
        trial_reserve[resv[i]]++;
        if (trial_reserve[resv[i]] <= 2047 && trial_eval()) raised = 1;
        else trial_reserve[resv[i]]--;
      end
    end
    void'(trial_eval());
    return hth_m_mix_used();
  endfunction

  // Largest A over hops and sample periods of four equal channels, each starting from its smallest
  // RESERVE and raised as far as the model admits
  function longint search(int resv[4], int drr[2], int small_parts, output int best_hop,
                          output int best_sp);
    int hops[3] = '{1024, 2048, 4096};
    longint best = -1;
    foreach (drr[i]) trial_set(drr[i], 6, 0, 3, 16, small_parts, 0);
    foreach (hops[h])
    for (int sp = 1; sp <= 64; sp++) begin
      longint used;
      foreach (resv[i]) trial_set(resv[i], 12, 0, 8, hops[h], 0, hops[h] * sp);
      if (!trial_fit()) continue;
      used = raise_reserves(resv);
      if (used > best) begin
        best = used;
        best_hop = hops[h];
        best_sp = sp;
      end
    end
    if (best < 0) return best;
    foreach (resv[i]) trial_set(resv[i], 12, 0, 8, best_hop, 0, best_hop * best_sp);
    void'(trial_fit());
    return raise_reserves(resv);
  endfunction

  task automatic body();
    localparam int FRAMES = 40;
    localparam int HOLD = 40;
    int resv[4] = '{0, 1, 2, 3};
    int drr[2] = '{4, 5};
    int quanta[2];
    int small_parts = 2;
    int chans[$];
    int fs = 0;
    int best_hop, best_sp;
    int want;
    longint used;
    longint unsigned t0, t1, t2;
    longint unsigned served[2];
    longint unsigned span;
    int unsigned samples[8] = '{default: 0};
    int unsigned dropped = 0;
    bit ok;

    env.load_window(0, 0, 12, 1);
    env.load_window(3, 0, 12, 0);

    used = search(resv, drr, small_parts, best_hop, best_sp);
    if (used < 0) begin
      tb_log::error("resv_leftover: the model admits no mix of four 4096-point channels");
      return;
    end

    // Quanta of g and 2g for the small channels, so rho in the wait bound V is 1
    quanta[0] = hth_m_mix_gcost(drr[0]);
    quanta[1] = 2 * quanta[0];
    foreach (drr[i]) trial_quantum[drr[i]] = quanta[i];
    tb_log::info($sformatf(
                 "resv_leftover: HOP %0d, a sample every %0d cycles, A %0d of %0d",
                 best_hop,
                 best_sp,
                 used,
                 ADM_LIMIT_VALUE
                 ));

    // Enable the mix, each request checked against the model
    foreach (trial_on[ch]) begin
      tb_setup s;
      if (!trial_on[ch]) continue;
      s = make_setup(ch, trial_log2n[ch], 0, trial_log2p[ch], trial_hop[ch], trial_granules[ch],
                     fs);
      s.slot_count = 64;
      s.trace_mode = 0;
      s.table_id = ch < 4 ? 0 : 3;
      fs += trial_granules[ch];
      set_stream(ch, ch < 4 ? best_sp : 4);
      prepare(ch, s, trial_reserve[ch], trial_period[ch], trial_quantum[ch]);
      enable(ch, 1, ok);
      if (ok) chans.push_back(ch);
    end
    if (chans.size() != 6) begin
      tb_log::error("resv_leftover: not every channel was enabled");
      return;
    end
    check_adm_regs("resv_leftover: all enabled");
    begin
      int unsigned adm_used, adm_beats;
      read_adm(adm_used, adm_beats);
      tb_log::result("resv_leftover_used", $sformatf("%0d", adm_used), "cycles", $sformatf(
                     "the largest A admitted, <= %0d", ADM_LIMIT_VALUE));
    end

    // One more reserved frame on any of the four is refused
    resv_write(0, C_RESERVE, reserve[0] + 1, want);
    tb_log::check(want == 2, "resv_leftover: one more frame not refused by the model");
    if (want == 0) resv_write(0, C_RESERVE, reserve[0] - 1, want);

    // Run the reserved streams for FRAMES frames and keep the small channels backlogged
    span = longint'(FRAMES) * period[0];
    foreach (resv[i]) samples[resv[i]] = 4096 + (FRAMES - 1) * best_hop;
    foreach (resv[i]) env.dig.start(resv[i], samples[resv[i]]);
    foreach (drr[i]) hold_backlog(drr[i], HOLD);
    t0 = env.dig.cycle;
    poll_for(chans, span, 65536);
    t1 = t0 + 65536;
    t2 = t0 + span;
    settle(chans, "resv_leftover");

    // Reserved channels lose nothing and meet their bounds
    foreach (resv[i]) begin
      int ch = resv[i];
      expect_lossless(ch, "resv_leftover");
      dropped += env.sb.unpublished(ch);
      measure_latency(ch, 4096);
      check_latency_bound(ch, "resv_leftover");
      tb_log::check(
          latency_max[ch] <= 2 * period[ch] + 4000, $sformatf(
          "resv_leftover: ch%0d latency %0d over %0d", ch, latency_max[ch], 2 * period[ch] + 4000));
      tb_log::result($sformatf("resv_leftover_latency_ch%0d", ch), $sformatf("%0d", latency_max[ch]
                     ), "cycles", $sformatf("<= L %0d", hth_m_adm_latency(ch)));
    end
    tb_log::result("resv_leftover_dropped_frames", $sformatf("%0d", dropped), "frames", "0");

    // Unreserved waits, and the shares of the leftover against the quanta
    foreach (drr[i]) begin
      int ch = drr[i];
      int unsigned frames = records_between(ch, t1, t2);
      expect_lossless(ch, "resv_leftover");
      measure_wait(ch, 64);
      served[i] = longint'(frames) * hth_m_adm_cost(ch);
      tb_log::info($sformatf(
                   "resv_leftover: ch%0d %0d frames in cycles %0d to %0d, %0d engine cycles, fewest unread frames %0d",
                   ch,
                   frames,
                   t1,
                   t2,
                   served[i],
                   outstanding_min[ch]
                   ));
      tb_log::check(outstanding_min[ch] >= BACKLOG_MIN, $sformatf(
                    "resv_leftover: ch%0d fell to %0d unread frames, so it may not have stayed backlogged",
                    ch,
                    outstanding_min[ch]
                    ));

      check_wait_bound(ch, "resv_leftover");
    end

    // Report the split against the quanta. While a 4096-point frame holds one engine, a 64-point
    // channel's own dispatch rule caps it below a 2/3 share of what is left, so the split cannot
    // reach 1:2 here and only its direction is checked. The ratio itself is checked in
    // top_resv_drr_shares.
    begin
      real share = served[0] + served[1] == 0 ? 0.0 : real'(served[0]) / real'(served[0] + served[1]);
      real target = real'(quanta[0]) / real'(quanta[0] + quanta[1]);
      tb_log::result("resv_leftover_share_ch4", $sformatf("%0.4f", share),
                     "of the unreserved cycles", $sformatf("%0.4f from the quanta, reported", target
                     ));
      tb_log::check(served[1] * 100 >= served[0] * 95, $sformatf(
                    "resv_leftover: ch5 with the larger quantum served %0d cycles against %0d for ch4",
                    served[1],
                    served[0]
                    ));
    end
    foreach (chans[i]) retire(chans[i]);
  endtask
endclass

// Credit from the enable: a reserved 4096-point channel enabled at several points of a window
// beside a running reserved mix and two backlogged unreserved channels. The new channel has a
// QUANTUM of 0, so the round robin never serves it and every frame it keeps is served on credit.
class test_resv_enable_credit extends tb_resv_base;
  function new(tb_env env);
    super.new(env, "resv_enable_credit");
    tb_log::watchdog = 64'd3_000_000;
  endfunction

  // Poll until a channel's stream has ended and its records are in
  task automatic run_channel(int chans[$], int ch, string what);
    longint unsigned t0 = env.dig.cycle;
    poll_for(chans, 16384, 16384);
    forever begin
      poll_for(chans, 256);
      if (env.dig.on[ch] || env.dig.busy(ch)) continue;
      env.sb.track[ch].advance();
      if (env.sb.published[ch] >= env.sb.track[ch].records_expected) break;
      if (env.dig.cycle - t0 > 2_000_000) begin
        tb_log::error($sformatf("%s: records of ch%0d still missing", what, ch));
        break;
      end
    end
  endtask

  task automatic body();
    localparam int FRAMES = 20;
    localparam int X_HOP = 2048;
    localparam int HOLD = 40;
    int x = 7;
    int drr[2] = '{3, 4};
    int unsigned run_min[2] = '{default: '1};
    int others[3] = '{0, 1, 2};
    int sizes[3] = '{6, 8, 10};
    int hops[3] = '{32, 128, 512};
    int points[3] = '{3, 6, 8};
    int phases[5] = '{3001, 17011, 33013, 47017, 61019};
    int chans[$];
    int fs = 0;
    int other_period = 0;
    int sp_x = 2;
    int faster_reserve = 0;
    bit faster_admitted = 0;
    longint unsigned origin = env.dig.cycle;
    int unsigned dropped = 0;
    bit ok;

    env.load_window(0, 0, 12, 1);
    env.load_window(3, 0, 12, 0);

    // The shortest common frame period of the mix beside the new channel at 40 MS/s
    foreach (drr[i]) trial_set(drr[i], 6, 0, 3, 16, 2, 0);
    for (int per = 512; per <= 65536 && other_period == 0; per += 512) begin
      foreach (others[i]) trial_set(others[i], sizes[i], 0, points[i], hops[i], 0, per);
      trial_set(x, 12, 0, 8, X_HOP, 0, X_HOP * sp_x);
      if (trial_fit()) other_period = per;
    end
    if (other_period == 0) begin
      tb_log::error("resv_enable_credit: the model admits no mix beside the new channel");
      return;
    end

    // The highest sample rate that admission takes for the new channel beside that mix
    for (int sp = 1; sp <= sp_x; sp++) begin
      foreach (others[i]) trial_set(others[i], sizes[i], 0, points[i], hops[i], 0, other_period);
      trial_set(x, 12, 0, 8, X_HOP, 0, X_HOP * sp);
      if (trial_fit()) begin
        sp_x = sp;
        break;
      end
    end

    // The next faster rate, with the smallest RESERVE for it, beside the mix as it is
    if (sp_x > 1) begin
      int keep_reserve = trial_reserve[x];
      trial_period[x]  = X_HOP * (sp_x - 1);
      trial_reserve[x] = int'(ceil_div(65536, trial_period[x])) + 1;
      for (int round = 0; round < 6; round++) begin
        void'(trial_eval());
        trial_reserve[x] = int'(ceil_div(65536 + hth_m_mix_bound(x), trial_period[x])) + 1;
      end
      faster_reserve   = trial_reserve[x];
      faster_admitted  = trial_eval();
      trial_reserve[x] = keep_reserve;
      trial_period[x]  = X_HOP * sp_x;
      void'(trial_eval());
    end
    tb_log::info($sformatf(
                 "resv_enable_credit: mix period %0d, new channel a sample every %0d cycles, A %0d of %0d",
                 other_period,
                 sp_x,
                 hth_m_mix_used(),
                 ADM_LIMIT_VALUE
                 ));
    tb_log::result("resv_enable_credit_used", $sformatf("%0d", hth_m_mix_used()), "cycles",
                   $sformatf("<= %0d", ADM_LIMIT_VALUE));
    tb_log::result("resv_enable_credit_rate", $sformatf("%0.2f", 80.0 / sp_x), "MS/s",
                   "the highest rate admission takes");

    // Start the mix
    foreach (others[i]) begin
      int ch = others[i];
      tb_setup s = make_setup(ch, sizes[i], 0, points[i], hops[i], trial_granules[ch], fs);
      s.slot_count = 64;
      s.table_id   = 3;
      fs += trial_granules[ch];
      set_stream(ch, other_period / hops[i]);
      prepare(ch, s, trial_reserve[ch], trial_period[ch]);
      enable(ch, 1, ok);
      if (ok) begin
        chans.push_back(ch);
        env.dig.start(ch);
      end
    end
    foreach (drr[i]) begin
      int ch = drr[i];
      tb_setup s = make_setup(ch, 6, 0, 3, 16, trial_granules[ch], fs);
      s.slot_count = 64;
      s.table_id   = 3;
      fs += trial_granules[ch];
      set_stream(ch, 6);
      prepare(ch, s, 0, 0, 256);
      enable(ch, 1, ok);
      if (ok) begin
        chans.push_back(ch);
        hold_backlog(ch, HOLD);
      end
    end
    begin
      tb_setup s = make_setup(x, 12, 0, 8, X_HOP, trial_granules[x], fs);
      s.slot_count = 64;
      set_stream(x, sp_x);

      // The block must refuse the next faster rate as the model does
      if (sp_x > 1) begin
        tb_log::check(!faster_admitted, "resv_enable_credit: the model admits a faster rate");
        prepare(x, s, faster_reserve, X_HOP * (sp_x - 1));
        enable(x, 0, ok);
        if (ok) retire(x);
      end
      prepare(x, s, trial_reserve[x], trial_period[x]);
    end

    // Enable the new channel at each phase, counted from the reset, and stream from the enable on
    foreach (phases[k]) begin
      string what = $sformatf("resv_enable_credit: enable %0d", k);
      longint unsigned at;
      int watched[$] = chans;

      // Let a window start pass after the last disable, because a channel that took credit and was
      // disabled earlier in the same window defers the credit of a new enable to the next window.
      // The backlogged streams refill in the first 16384 cycles, which are not counted.
      poll_for(chans, 65536, 16384);
      while (((env.dig.cycle - origin) % 65536) < phases[k] ||
             ((env.dig.cycle - origin) % 65536) >= phases[k] + 512)
      poll_for(chans, 64);
      at = env.dig.cycle;
      enable(x, 1, ok);
      if (!ok) continue;
      env.dig.start(x, 4096 + (FRAMES - 1) * X_HOP);
      tb_log::info($sformatf(
                   "%s at cycle %0d, %0d cycles into a window counted from the reset",
                   what,
                   at,
                   (at - origin) % 65536
                   ));
      watched.push_back(x);
      foreach (drr[i]) outstanding_min[drr[i]] = '1;
      run_channel(watched, x, what);
      foreach (drr[i])
      if (outstanding_min[drr[i]] < run_min[i]) run_min[i] = outstanding_min[drr[i]];
      expect_lossless(x, what);
      dropped += env.sb.unpublished(x);
      measure_latency(x, 4096);
      check_latency_bound(x, what);
      tb_log::check(latency_max[x] <= 2 * period[x] + 4000, $sformatf(
                    "%s: ch%0d latency %0d over %0d", what, x, latency_max[x], 2 * period[x] + 4000
                    ));
      tb_log::result($sformatf("resv_enable_credit_latency_%0d", k), $sformatf("%0d", latency_max[x]
                     ), "cycles", $sformatf("<= L %0d", hth_m_adm_latency(x)));
      // Pause the backlogged streams while the channel drains, the next poll resumes them
      foreach (drr[i]) env.dig.stop(drr[i]);
      env.sb.auto_poll = 1;
      retire(x);
    end
    tb_log::result("resv_enable_credit_dropped_frames", $sformatf("%0d", dropped), "frames", "0");

    // The unreserved channels took every engine cycle left while the new channel ran, after the
    // first 16384 cycles of each run, so the new channel had only its credit
    foreach (drr[i])
      tb_log::check(run_min[i] >= BACKLOG_MIN, $sformatf(
                    "resv_enable_credit: ch%0d fell to %0d unread frames, so it may not have stayed backlogged",
                    drr[i],
                    run_min[i]
                    ));

    // The mix kept every frame throughout
    settle(chans, "resv_enable_credit");
    foreach (chans[i]) begin
      int ch = chans[i];
      expect_lossless(ch, "resv_enable_credit");
      if (ch < 3) begin
        measure_latency(ch, 1 << sizes[ch]);
        check_latency_bound(ch, "resv_enable_credit");
      end
    end
    foreach (chans[i]) retire(chans[i]);
  endtask
endclass

// Reserved channels near the admission limit beside a full ring and a channel that commits
// every frame
class test_resv_isolation_limit extends test_resv_isolation;
  function new(tb_env env);
    super.new(env);
    name = "resv_isolation_limit";
    tb_log::watchdog = 64'd3_000_000;
  endfunction

  task automatic body();
    localparam int RUN_CYCLES = 400000;
    int a = 0;
    int b = 1;
    int steady[5] = '{2, 3, 4, 5, 6};
    int sizes[7] = '{10, 9, 11, 10, 8, 7, 6};
    int hops[7] = '{512, 512, 1024, 512, 256, 64, 32};
    int raws[7] = '{0, 0, 0, 1, 0, 0, 0};
    int points[7] = '{8, 7, 8, 10, 6, 5, 4};
    int fs = 0;
    int chans[$];
    longint best = 0;
    int best_period = 0;
    int frame_period = 0;
    longint used = 0;
    longint unsigned t0;
    bit [31:0] value;
    bit ok;
    int unsigned limit;
    int unsigned dropped = 0;

    env.load_window(0, 0, 12, 1);
    env.load_window(1, 0, 9, 2);
    env.load_window(2, 16, 8, 1);

    // The largest reserved sum of this mix over common frame periods, and the one run here,
    // whose period every hop divides
    for (int per = 1024; per <= 16384; per += 4) begin
      foreach (sizes[ch]) trial_set(ch, sizes[ch], raws[ch], points[ch], hops[ch], 0, per);
      if (trial_fit() && hth_m_mix_used() > best) begin
        best = hth_m_mix_used();
        best_period = per;
      end
    end
    for (int per = 1024; per <= 16384 && frame_period == 0; per += 1024) begin
      foreach (sizes[ch]) trial_set(ch, sizes[ch], raws[ch], points[ch], hops[ch], 0, per);
      if (trial_fit()) begin
        frame_period = per;
        used = hth_m_mix_used();
      end
    end
    if (frame_period == 0) begin
      tb_log::error("resv_isolation_limit: the model admits no period of the mix");
      return;
    end
    limit = 2 * frame_period + 4000;
    tb_log::info($sformatf(
                 "resv_isolation_limit: largest A %0d at PERIOD %0d, run at PERIOD %0d with A %0d",
                 best,
                 best_period,
                 frame_period,
                 used
                 ));
    tb_log::result("resv_isolation_limit_used", $sformatf("%0d", used), "cycles", $sformatf(
                   ">= 85%% of %0d", best));
    tb_log::result("resv_isolation_limit_largest", $sformatf("%0d", best), "cycles", $sformatf(
                   "<= %0d", ADM_LIMIT_VALUE));
    tb_log::check(used * 100 >= best * 85, $sformatf(
                  "resv_isolation_limit: A %0d is below 85%% of the largest, %0d", used, best));

    for (int ch = 0; ch < 7; ch++) begin
      tb_setup s = make_setup(
          ch, sizes[ch], raws[ch], points[ch], hops[ch], trial_granules[ch], fs
      );
      fs += trial_granules[ch];
      if (ch == a) s.slot_count = 2;
      else s.slot_count = 64;
      if (ch == b) begin
        s.table_id   = 1;
        s.detector   = 0;
        s.trace_mode = 0;
        s.avg_shift  = 0;
      end
      set_stream(ch, ch == b ? frame_period / 256 : frame_period / hops[ch]);
      prepare(ch, s, trial_reserve[ch], trial_period[ch]);
      enable(ch, 1, ok);
    end
    check_adm_regs("resv_isolation_limit: all enabled");
    tb_log::info(
        "resv_isolation_limit: ch0 ring never consumed, ch1 commits every frame, ch2 to ch6 steady");

    // Run, with every stream starting right after the enables
    env.sb.auto_poll = 0;
    env.sb.active[a] = 0;
    env.dig.start(a);
    foreach (steady[i]) env.dig.start(steady[i]);
    b_running = live[b];
    b_done = !live[b];
    fork
      if (live[b]) commit_every_frame(b);
    join_none
    t0 = env.dig.cycle;
    foreach (steady[i]) chans.push_back(steady[i]);
    chans.push_back(b);
    while (env.dig.cycle - t0 < RUN_CYCLES) begin
      longint unsigned sweep_start = env.dig.cycle;
      poll_rings(chans);
      env.wait_cycles(16);
      if (env.dig.cycle - sweep_start > sweep_max) sweep_max = env.dig.cycle - sweep_start;
    end
    b_running = 0;
    env.dig.stop(a);
    foreach (steady[i]) env.dig.stop(steady[i]);
    while (!b_done) env.wait_cycles(1);
    foreach (chans[i]) env.dig.wait_quiet(chans[i]);
    begin
      int unsigned none[8] = '{default: 0};
      run_streams(chans, none, 200000, "resv_isolation_limit");
    end

    // Every steady channel keeps its frames, within two frame periods plus 4000
    foreach (steady[i]) begin
      int ch = steady[i];
      if (!live[ch]) continue;
      expect_lossless(ch, "resv_isolation_limit");
      dropped += env.sb.unpublished(ch);
      measure_latency(ch, 1 << sizes[ch]);
      check_latency_bound(ch, "resv_isolation_limit");
      tb_log::check(
          latency_max[ch] <= limit, $sformatf(
          "resv_isolation_limit: ch%0d latency %0d cycles over %0d", ch, latency_max[ch], limit));
      tb_log::result($sformatf("resv_isolation_limit_latency_ch%0d", ch), $sformatf(
                     "%0d", latency_max[ch]), "cycles", $sformatf("<= %0d", limit));
    end

    // So does the committing channel, with every commit taken
    if (live[b]) begin
      expect_lossless(b, "resv_isolation_limit");
      dropped += env.sb.unpublished(b);
      measure_latency(b, 0, 1);
      tb_log::check_eq(env.sb.track[b].commits_applied, b_frames,
                       "resv_isolation_limit: ch1 commits taken");
      tb_log::check(latency_max[b] <= limit, $sformatf(
                    "resv_isolation_limit: ch1 latency %0d cycles over %0d", latency_max[b], limit
                    ));
      tb_log::result("resv_isolation_limit_latency_ch1", $sformatf("%0d", latency_max[b]), "cycles",
                     $sformatf("<= %0d", limit));
    end
    tb_log::result("resv_isolation_limit_dropped_frames", $sformatf("%0d", dropped), "frames", "0");

    // The full ring
    if (!live[a]) return;
    env.ch_read(a, C_PROD_IDX, value);
    tb_log::check_eq(value, cfg[a].slot_count - 1,
                     "resv_isolation_limit: ch0 PROD_IDX of its full ring");
    env.read_counter(a, C_RECORD_DROPS, value);
    tb_log::check(value > 0,
                  "resv_isolation_limit: ch0 dropped no record, so its ring was never full");
    env.read_counter(a, C_FRAME_DROPS, value);
    tb_log::check_eq(value, 0, "resv_isolation_limit: ch0 FRAME_DROPS");
    for (int ch = 1; ch < 7; ch++) if (live[ch]) retire(ch);
    env.apb.wr(ch_addr(a, C_CTRL), 32'h0);
    hth_m_disable(a);
    env.wait_cycles(40000);
    env.ch_status(a, value);
    tb_log::check(!value[ST_DRAINING], "resv_isolation_limit: ch0 still draining");
    hth_m_drained(a);
    check_adm_regs("resv_isolation_limit: all drained");
  endtask
endclass

// Round-robin split beside a held channel: an unreserved 64-point channel whose own frames hold
// its head, two unreserved channels with quanta 1:3 and a reserved channel, run for thousands of
// frames. The two are of 1024 points, or of 1024 and 4096 points with +big.
class test_resv_drr_held extends tb_resv_base;
  bit big;
  string tag;

  function new(tb_env env);
    super.new(env, "resv_drr_held");
    if ($test$plusargs("big")) name = "resv_drr_held_4096";
    big = $test$plusargs("big");
    tag = name;
    tb_log::watchdog = 64'd10_000_000;
  endfunction

  // Engine cycles of a channel in an interval, as records read times the charged cost c
  function longint unsigned served(int ch, longint unsigned first, longint unsigned last);
    return longint'(records_between(ch, first, last)) * hth_m_adm_cost(ch);
  endfunction

  // Check the split of two channels against the ratio of their quanta, within 5%
  function void check_split(int low, int high, int quanta[4], longint unsigned first,
                            longint unsigned last, string what);
    longint unsigned low_cycles = served(low, first, last);
    longint unsigned high_cycles = served(high, first, last);
    real target = real'(quanta[high]) / real'(quanta[low]);
    real ratio = low_cycles == 0 ? 0.0 : real'(high_cycles) / real'(low_cycles);
    tb_log::info($sformatf(
                 "%s: %s, cycles %0d to %0d: ch%0d %0d frames, ch%0d %0d frames, %0d and %0d engine cycles",
                 tag,
                 what,
                 first,
                 last,
                 low,
                 records_between(
                     low, first, last
                 ),
                 high,
                 records_between(
                     high, first, last
                 ),
                 low_cycles,
                 high_cycles
                 ));
    tb_log::result($sformatf("%s_ratio_%s", tag, what), $sformatf("%0.4f", ratio),
                   $sformatf("ch%0d to ch%0d engine cycles", high, low), $sformatf(
                   "%0.4f +- 5%%", target));
    tb_log::check(ratio >= 0.95 * target && ratio <= 1.05 * target, $sformatf(
                  "%s: %s, ch%0d to ch%0d engine cycles %0.4f, %0.1f%% off the quanta's %0.4f",
                  tag,
                  what,
                  high,
                  low,
                  ratio,
                  100.0 * (ratio / target - 1.0),
                  target
                  ));
  endfunction

  task automatic body();
    localparam int CHUNK = 65536;
    localparam int FRAMES_MIN = 640;
    localparam int CHUNKS_MAX = 100;
    int resv = 0;
    int held = 1;
    int low = 2;
    int high = 3;
    int drr[3] = '{1, 2, 3};
    int sizes[4] = '{8, 6, 10, 10};
    int hops[4] = '{256, 16, 256, 256};
    int sps[4] = '{8, 5, 4, 2};
    int quanta[4] = '{0, 4096, 256, 768};
    int parts[4] = '{0, 3, 16, 16};
    int holds[4] = '{0, 40, 24, 24};
    int chans[$];
    int fs = 0;
    int chunks = 0;
    int warm = 65536;
    longint unsigned t0, t1, t2, t3;
    longint unsigned held_cycles, others_cycles;
    real held_share, held_quantum_share;
    bit ok;

    // Give the larger quantum to a 4096-point channel, paused at 16 unread frames to fit the store.
    // Its backlog takes about two windows to build, so the warm-up is two windows.
    if (big) begin
      warm = 2 * 65536;
      sizes[high] = 12;
      hops[high] = 1024;
      parts[high] = 40;
      holds[high] = 16;
      parts[low] = 12;
      holds[low] = 20;
    end
    env.load_window(0, 0, 12, 1);

    // Size the reserved channel beside the three unreserved ones
    foreach (sizes[ch])
      trial_set(ch, sizes[ch], 0, ch == resv ? 3 : 5, hops[ch], parts[ch],
                ch == resv ? hops[ch] * sps[ch] : 0);
    tb_log::check(trial_fit(), $sformatf("%s: the model refuses the planned mix", tag));

    foreach (sizes[ch]) begin
      tb_setup s = make_setup(ch, sizes[ch], 0, trial_log2p[ch], hops[ch], trial_granules[ch], fs);
      s.slot_count = 64;
      s.trace_mode = 0;
      fs += trial_granules[ch];
      set_stream(ch, sps[ch]);
      prepare(ch, s, trial_reserve[ch], trial_period[ch], quanta[ch]);
      enable(ch, 1, ok);
      if (ok) chans.push_back(ch);
    end
    if (chans.size() != 4) begin
      tb_log::error($sformatf("%s: not every channel was enabled", tag));
      return;
    end
    foreach (drr[i])
      tb_log::info($sformatf(
                   "%s: ch%0d unreserved, N %0d, charged cost %0d, QUANTUM %0d",
                   tag,
                   drr[i],
                   1 << sizes[drr[i]],
                   hth_m_adm_cost(
                       drr[i]
                   ),
                   quanta[drr[i]]
                   ));

    // Run the reserved stream, keep the others backlogged, and go on one window at a time until
    // the channel with the smaller quantum has FRAMES_MIN frames in the measured interval
    t0 = env.dig.cycle;
    t1 = t0 + warm;
    env.dig.start(resv);
    foreach (drr[i]) hold_backlog(drr[i], holds[drr[i]]);
    poll_for(chans, warm + CHUNK, warm);
    chunks = 1;
    while (records_between(low, t1, env.dig.cycle) < FRAMES_MIN && chunks < CHUNKS_MAX) begin
      tb_log::info($sformatf(
                   "%s: cycle %0d, %0d, %0d and %0d frames of ch%0d, ch%0d and ch%0d, fewest unread %0d, %0d and %0d",
                   tag,
                   env.dig.cycle - t0,
                   records_between(
                       held, t1, env.dig.cycle
                   ),
                   records_between(
                       low, t1, env.dig.cycle
                   ),
                   records_between(
                       high, t1, env.dig.cycle
                   ),
                   held,
                   low,
                   high,
                   outstanding_min[held],
                   outstanding_min[low],
                   outstanding_min[high]
                   ));
      poll_for(chans, CHUNK);
      chunks++;
    end
    t2 = env.dig.cycle;
    t3 = t2 - (t2 - t1) / 4;
    settle(chans, tag);
    tb_log::check(records_between(low, t1, t2) >= FRAMES_MIN, $sformatf(
                  "%s: ch%0d has %0d frames after %0d windows, fewer than %0d",
                  tag,
                  low,
                  records_between(
                      low, t1, t2
                  ),
                  chunks,
                  FRAMES_MIN
                  ));
    tb_log::result({tag, "_frames"}, $sformatf(
                   "%0d", records_between(low, t1, t2) + records_between(high, t1, t2)), $sformatf(
                   "frames of ch%0d and ch%0d measured", low, high), $sformatf(">= %0d", FRAMES_MIN));

    // The reserved channel loses nothing and meets its bounds
    expect_lossless(resv, tag);
    measure_latency(resv, 1 << sizes[resv]);
    check_latency_bound(resv, tag);
    tb_log::check(
        latency_max[resv] <= 2 * period[resv] + 4000, $sformatf(
        "%s: ch0 latency %0d over %0d", tag, latency_max[resv], 2 * period[resv] + 4000));
    tb_log::result({tag, "_reserved_latency"}, $sformatf("%0d", latency_max[resv]), "cycles",
                   $sformatf("<= L %0d", hth_m_adm_latency(resv)));
    tb_log::result({tag, "_reserved_dropped_frames"}, $sformatf(
                   "%0d", env.sb.unpublished(resv)), "frames", "0");

    // Every unreserved channel stayed backlogged, lost nothing and waited within V
    foreach (drr[i]) begin
      int ch = drr[i];
      expect_lossless(ch, tag);
      measure_wait(ch, 1 << sizes[ch]);
      check_wait_bound(ch, tag);
      tb_log::info($sformatf("%s: ch%0d fewest unread frames %0d", tag, ch, outstanding_min[ch]));
      tb_log::check(outstanding_min[ch] >= BACKLOG_MIN, $sformatf(
                    "%s: ch%0d fell to %0d unread frames, so it may not have stayed backlogged",
                    tag,
                    ch,
                    outstanding_min[ch]
                    ));
    end

    // The 64-point channel takes less than its quantum's share, so it is held and the test
    // reaches the case it is written for
    held_cycles = served(held, t1, t2);
    others_cycles = served(low, t1, t2) + served(high, t1, t2);
    held_share = real'(held_cycles) / real'(held_cycles + others_cycles);
    held_quantum_share = real'(quanta[held]) / real'(quanta[held] + quanta[low] + quanta[high]);
    tb_log::result({tag, "_share_ch1"}, $sformatf("%0.4f", held_share),
                   "of the unreserved cycles", $sformatf(
                   "below %0.4f from the quanta", held_quantum_share));
    tb_log::check(held_share < 0.95 * held_quantum_share, $sformatf(
                  "%s: ch%0d took %0.4f of the unreserved cycles, not below its quantum's %0.4f, so it was not held",
                  tag,
                  held,
                  held_share,
                  held_quantum_share
                  ));

    // The other two follow their quanta over the whole run and over its last quarter
    check_split(low, high, quanta, t1, t2, "whole");
    check_split(low, high, quanta, t3, t2, "last_quarter");
    foreach (chans[i]) retire(chans[i]);
  endtask
endclass

// Turn order: a reserved 1024-point channel beside five backlogged unreserved 256-point channels.
// A 256-point head becomes eligible while its channel's previous frame is still on an engine, so
// several heads wait for an engine at each round-robin pick, and the turn-order checker of the
// testbench sees many picks that pass over a certainly eligible head. The backlogs take about half
// a window to build, so the first window is a warm-up.
class test_resv_turns extends tb_resv_base;
  function new(tb_env env);
    super.new(env, "resv_turns");
    tb_log::watchdog = 64'd1_500_000;
  endfunction

  task automatic body();
    localparam int WARM = 65536;
    localparam int MEASURE = 2 * 65536;
    localparam int HOLD = 28;
    localparam int PASSED_MIN = 200;
    int resv = 0;
    int drr[5] = '{1, 2, 3, 4, 5};
    int sizes[6] = '{10, 8, 8, 8, 8, 8};
    int hops[6] = '{512, 64, 64, 64, 64, 64};
    int sps[6] = '{8, 6, 6, 6, 6, 6};
    int quanta[6] = '{0, 640, 1024, 768, 1024, 1024};
    int parts[6] = '{0, 6, 6, 6, 6, 6};
    int chans[$];
    int fs = 0;
    longint judged_before, passed_before;
    longint unsigned t0;
    bit ok;

    env.load_window(0, 0, 12, 1);

    // Size the reserved channel beside the five unreserved ones
    foreach (sizes[ch])
      trial_set(ch, sizes[ch], 0, 3, hops[ch], parts[ch], ch == resv ? hops[ch] * sps[ch] : 0);
    tb_log::check(trial_fit(), "resv_turns: the model refuses the planned mix");

    foreach (sizes[ch]) begin
      tb_setup s = make_setup(ch, sizes[ch], 0, 3, hops[ch], trial_granules[ch], fs);
      s.slot_count = 64;
      s.trace_mode = 0;
      fs += trial_granules[ch];
      set_stream(ch, sps[ch]);
      prepare(ch, s, trial_reserve[ch], trial_period[ch], quanta[ch]);
      enable(ch, 1, ok);
      if (ok) chans.push_back(ch);
    end
    if (chans.size() != 6) begin
      tb_log::error("resv_turns: not every channel was enabled");
      return;
    end
    foreach (drr[i])
      tb_log::info($sformatf(
                   "resv_turns: ch%0d unreserved, N %0d, charged cost %0d, QUANTUM %0d",
                   drr[i],
                   1 << sizes[drr[i]],
                   hth_m_adm_cost(
                       drr[i]
                   ),
                   quanta[drr[i]]
                   ));

    // Run the reserved stream and keep the others backlogged
    judged_before = hth_m_turn_judged();
    passed_before = hth_m_turn_passed();
    t0 = env.dig.cycle;
    env.dig.start(resv);
    foreach (drr[i]) hold_backlog(drr[i], HOLD);
    poll_for(chans, WARM + MEASURE, WARM);
    settle(chans, "resv_turns");

    // The reserved channel loses nothing and meets its bounds
    expect_lossless(resv, "resv_turns");
    measure_latency(resv, 1 << sizes[resv]);
    check_latency_bound(resv, "resv_turns");
    tb_log::check(
        latency_max[resv] <= 2 * period[resv] + 4000, $sformatf(
        "resv_turns: ch0 latency %0d over %0d", latency_max[resv], 2 * period[resv] + 4000));

    // Every unreserved channel stayed backlogged, lost nothing and waited within V
    foreach (drr[i]) begin
      int ch = drr[i];
      expect_lossless(ch, "resv_turns");
      measure_wait(ch, 1 << sizes[ch]);
      check_wait_bound(ch, "resv_turns");
      tb_log::info($sformatf(
                   "resv_turns: ch%0d %0d frames in cycles %0d to %0d, fewest unread frames %0d",
                   ch,
                   records_between(
                       ch, t0 + WARM, t0 + WARM + MEASURE
                   ),
                   t0 + WARM,
                   t0 + WARM + MEASURE,
                   outstanding_min[ch]
                   ));
      tb_log::check(outstanding_min[ch] >= BACKLOG_MIN, $sformatf(
                    "resv_turns: ch%0d fell to %0d unread frames, so it may not have stayed backlogged",
                    ch,
                    outstanding_min[ch]
                    ));
    end

    // The checker followed the whole run and judged enough picks that passed over a head
    tb_log::result("resv_turns_offers_judged", $sformatf("%0d", hth_m_turn_judged() - judged_before
                   ), "round-robin offers", "every offer of the run");
    tb_log::result("resv_turns_offers_passing", $sformatf(
                   "%0d", hth_m_turn_passed() - passed_before), "round-robin offers", $sformatf(
                   ">= %0d passing over a certainly eligible head", PASSED_MIN));
    tb_log::check(hth_m_turn_following() != 0, $sformatf(
                  "resv_turns: the turn-order checker stopped following (%s)",
                  hth_m_turn_stop_reason()
                  ));
    tb_log::check(hth_m_turn_passed() - passed_before >= PASSED_MIN, $sformatf(
                  "resv_turns: only %0d round-robin offers passed over a certainly eligible head, fewer than %0d",
                  hth_m_turn_passed() - passed_before,
                  PASSED_MIN
                  ));
    foreach (chans[i]) retire(chans[i]);
  endtask
endclass
