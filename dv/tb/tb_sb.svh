// Frame grid tracking and record scoreboard

typedef bit [7:0] tb_bytes_t[];

// Register writes and a commit, applied at a stream position
class tb_cfg_event;
  int unsigned at;
  bit [7:0] offsets[$];
  bit [31:0] values[$];
  bit commit = 0;
  bit dut_refused = 0;
  bit restart = 0;
endclass

// Z_k of the chain latency table, or ZOOM_PASS_LAT with zoom off
function automatic int zoom_latency_bound(bit [31:0] zoom_cfg);
  int z[9] = '{9, 145, 184, 255, 422, 749, 1396, 2683, 5250};
  return zoom_cfg[0] && zoom_cfg[7:4] <= 8 ? z[zoom_cfg[7:4]] : 9;
endfunction

// Cycles that a restart request may take to reach the zoom unit, which the specification does
// not give; the enable's takeover rule allows the same four cycles
localparam int ZOOM_REQUEST_CYCLES = 4;

// A zoom restart as placed by the first record of its new set
class tb_zoom_restart;
  int unsigned seq;
  int unsigned lo;
  int unsigned first;
  int unsigned lag;
  longint unsigned lag_cycles;
  int unsigned count;
endclass

// Told of each frame that a track runs, while the model still holds that frame
virtual class tb_frame_watch;
  pure virtual function void frame_run(int ch, int unsigned seq);
endclass

class tb_track;
  int ch;
  tb_digitizer dig;
  int unsigned base;
  int log2n;
  int hop;
  int unsigned next_start = 0;
  int unsigned seq = 0;
  bit lazy = 0;
  tb_cfg_event events[$];
  tb_bytes_t expected[int unsigned];
  int unsigned frame_start[int unsigned];
  int unsigned frames_run = 0;
  int unsigned records_expected = 0;
  int unsigned commits_applied = 0;
  longint fired_seq = -1;
  int unsigned fired_start = 0;
  int unsigned firings = 0;

  // Stream the intake stores: the zoom set's output, cut at each restart
  bit [31:0] zoom_cfg;
  bit [31:0] zoom_freq;
  int unsigned zoom_count;
  int unsigned fed;
  bit [31:0] zdata[$];
  bit [63:0] zstamp[$];
  int unsigned zsrc[$];
  bit zsat[$];
  int unsigned zoom_sats = 0;
  int unsigned zoom_sats_open = 0;
  bit zoomed = 0;
  tb_zoom_restart restarts[$];
  int unsigned set_starts[$];

  // Restart waiting for its first new sample
  bit restart_wait = 0;

  // Histogram scoreboard that takes each frame's points as it runs
  tb_frame_watch watch;
  int unsigned old_end;
  bit old_done;
  int unsigned restart_lo;
  int unsigned first_new_seq;
  bit [31:0] next_cfg;
  bit [31:0] next_freq;
  int unsigned restart_steps;
  int unsigned tail_src[$];
  bit tail_sat[$];

  function new(int ch, tb_digitizer dig);
    this.ch = ch;
    this.dig = dig;
    base = dig.accepted(ch);
    log2n = hth_m_reg_read(ch, 32'h80) & 32'hF;
    hop = hth_m_reg_read(ch, 32'h84) & 32'h3FFF;
    zoom_cfg = hth_m_reg_read(ch, 32'hA8);
    zoom_freq = hth_m_reg_read(ch, 32'hAC);
    zoom_count = hth_m_zoom_count(ch);
    zoomed = zoom_cfg[0];
    fed = base;
    set_starts.push_back(0);
    hth_mz_restart(ch, int'(zoom_cfg), int'(zoom_freq));
  endfunction

  // Hand every accepted input to the chain. Past the end of a set being replaced, keep only
  // what ZOOM_SATS needs until the restart is placed.
  function void pull();
    while (fed < dig.accepted(ch)) begin
      if (hth_mz_push(ch, int'(dig.data[ch][fed])) != 0) begin
        bit sat = hth_mz_out_sat(ch) != 0;
        if (restart_wait && old_done) begin
          tail_src.push_back(fed);
          tail_sat.push_back(sat);
        end else begin
          zoom_sats += sat;
          zdata.push_back(hth_mz_out(ch));
          zstamp.push_back(dig.stamp[ch][fed]);
          zsrc.push_back(fed);
          zsat.push_back(sat);
        end
      end
      fed++;
      if (restart_wait) end_old_set();
    end
  endfunction

  // Drop the old set's samples past the grid's end and note the earliest restart input
  function void end_old_set();
    if (old_done || zdata.size() < old_end) return;
    while (zdata.size() > old_end) begin
      void'(zdata.pop_back());
      void'(zstamp.pop_back());
      tail_src.push_front(zsrc.pop_back());
      tail_sat.push_front(zsat[$]);
      zoom_sats -= zsat.pop_back();
    end
    restart_lo = old_end == 0 ? fed : zsrc[old_end-1] + 1;
    old_done = 1;
  endfunction

  function int unsigned stream_len();
    pull();
    return zdata.size();
  endfunction

  // Stop the old set where its grid ends; the first record of the new set places the restart
  function void begin_restart(bit [31:0] cfg, bit [31:0] freq, bit no_open);
    restart_wait = 1;

    // Taken at a grid start with no open frame, the commit's own sample ends the old set
    if (no_open) next_start++;
    old_end = next_start;
    old_done = 0;
    first_new_seq = seq;
    next_cfg = cfg;
    next_freq = freq;
    restart_steps = 1;
    end_old_set();
    if (!old_done) pull();
  endfunction

  // An enable that found the previous enable's restart still waiting restarts once more after the
  // first sample, so the first record places the set's first input
  function void restart_after_enable();
    restart_wait = 1;
    old_end = 0;
    old_done = 1;
    restart_lo = base + 1;
    first_new_seq = seq;
    next_cfg = zoom_cfg;
    next_freq = zoom_freq;
    restart_steps = 0;
  endfunction

  // Start the new set at the input that the stamp of record seq points to
  function void resolve(int unsigned rec_seq, bit [63:0] rec_stamp);
    tb_zoom_restart r;
    int fill;
    longint found = -1;

    // Take the frames and commits before this record, which may end the old set
    if (!restart_wait) advance(rec_seq);
    if (!restart_wait) return;
    pull();
    if (!old_done || rec_seq < first_new_seq) return;
    fill = hth_mz_fill(int'(next_cfg));
    r = new();
    r.seq = first_new_seq;
    r.lo = restart_lo;
    r.count = (zoom_count + restart_steps) % 256;
    if (rec_seq != first_new_seq) begin
      tb_log::error($sformatf(
                    "ch%0d: first record after the zoom restart has sequence %0d, expected %0d",
                    ch,
                    rec_seq,
                    first_new_seq
                    ));
    end else begin
      for (int unsigned i = restart_lo; i < dig.accepted(ch) && found < 0; i++)
      if (dig.stamp[ch][i] == rec_stamp) found = i;
      tb_log::check(found >= 0, $sformatf(
                    "ch%0d seq %0d: stamp 0x%0h of the first record after the restart is no input's stamp at or after input %0d",
                    ch,
                    rec_seq,
                    rec_stamp,
                    restart_lo
                    ));
    end
    if (found >= 0 && found - (fill - 1) >= restart_lo) r.first = found - (fill - 1);
    else begin
      tb_log::check(found < 0, $sformatf(
                    "ch%0d seq %0d: the first record's stamp puts the new set's first input at %0d, before the earliest restart input %0d",
                    ch,
                    rec_seq,
                    found - (fill - 1),
                    restart_lo
                    ));
      r.first = restart_lo;
    end
    r.lag = r.first - restart_lo;
    r.lag_cycles = (r.first > restart_lo && restart_lo > 0) ?
        dig.taken_at[ch][r.first-1] - dig.taken_at[ch][restart_lo-1] : 0;

    // Every input before the restart was taken by the time the old set's last sample reached
    // the intake and the request reached the zoom unit
    if (restart_steps == 1)
      tb_log::check(r.lag_cycles <= zoom_latency_bound(zoom_cfg) + ZOOM_REQUEST_CYCLES, $sformatf(
                    "ch%0d seq %0d: the new set starts %0d cycles after the old set's last input, bound %0d + %0d",
                    ch, rec_seq, r.lag_cycles, zoom_latency_bound(zoom_cfg), ZOOM_REQUEST_CYCLES));
    restarts.push_back(r);

    // Hold the place of each skipped set's one sample, which no frame or capture of it reads
    while (zdata.size() < next_start) begin
      zdata.push_back('0);
      zstamp.push_back('0);
      zsrc.push_back(r.first);
      zsat.push_back(0);
    end
    set_starts.push_back(next_start);
    zoom_cfg = next_cfg;
    zoom_freq = next_freq;
    zoom_count = r.count;
    zoomed = 1;

    // Count the old set's outputs that the chain gave before the restart
    // Count the old set's outputs that the chain can have given before the restart. Those still
    // inside the chain at the restart are discarded uncounted, so each is counted as open.
    foreach (tail_src[i]) begin
      if (tail_src[i] < r.first) begin
        zoom_sats += tail_sat[i];
        zoom_sats_open += tail_sat[i];
      end
    end
    tail_src.delete();
    tail_sat.delete();
    fed = r.first;
    restart_wait = 0;
    hth_mz_restart(ch, int'(zoom_cfg), int'(zoom_freq));
    pull();
  endfunction

  // Apply the events due before the frame at next_start opens
  function void apply_events();
    while (events.size() != 0 && events[0].at <= next_start) begin
      tb_cfg_event e = events.pop_front();
      foreach (e.offsets[i]) hth_m_reg_write(ch, int'(e.offsets[i]), int'(e.values[i]));
      if (e.restart) hth_m_restart(ch);
      if (e.commit) begin
        int accepted = hth_m_commit(ch);
        int new_log2n = hth_m_reg_read(ch, 32'h40) & 32'hF;
        int new_hop = hth_m_reg_read(ch, 32'h44) & 32'h3FFF;
        bit [31:0] new_zoom_cfg = hth_m_reg_read(ch, 32'h60);
        bit [31:0] new_zoom_freq = hth_m_reg_read(ch, 32'h64);
        bit zoom_change = restart_wait ? new_zoom_cfg != next_cfg || new_zoom_freq != next_freq :
            new_zoom_cfg != zoom_cfg || new_zoom_freq != zoom_freq;
        tb_log::check(accepted == !e.dut_refused, $sformatf(
                      "ch%0d: commit at sample %0d %s by the block, model says %s",
                      ch,
                      e.at,
                      e.dut_refused ? "refused" : "accepted",
                      accepted ? "accept" : "refuse"
                      ));
        if (accepted) begin
          bit no_open = seq == 0 || hop >= (1 << log2n);
          commits_applied++;
          if (new_log2n != log2n || new_hop != hop || zoom_change) begin
            // The new grid starts after the last sample of the last old frame
            if (seq != 0 && !restart_wait) next_start = next_start - hop + (1 << log2n);
            log2n = new_log2n;
            hop   = new_hop;
          end

          // A commit taken at the first sample of a pending set ends that set at this sample
          if (zoom_change && restart_wait) begin
            next_cfg = new_zoom_cfg;
            next_freq = new_zoom_freq;
            restart_steps++;
            next_start++;
          end else if (zoom_change) begin
            begin_restart(new_zoom_cfg, new_zoom_freq, no_open);
          end
        end
      end
    end
  endfunction

  // Run every frame whose samples have all arrived, up to frame last_seq
  function void advance(longint last_seq = -1);
    forever begin
      int n_points;
      int produced;
      apply_events();
      n_points = 1 << log2n;
      if (restart_wait || stream_len() < next_start + n_points) break;
      if (last_seq >= 0 && longint'(seq) > last_seq) break;
      if (!lazy || longint'(seq) == last_seq) begin
        for (int n = 0; n < n_points; n++) hth_m_frame_sample(ch, n, int'(zdata[next_start+n]));
        produced = hth_m_frame_run(ch, int'(seq), longint'(zstamp[next_start]), 0);
        frames_run++;
        frame_start[seq] = base + next_start;
        if (hth_m_frame_fired(ch) != 0) begin
          fired_seq   = seq;
          fired_start = next_start;
          firings++;
        end
        if (produced != 0) begin
          tb_bytes_t rec = new[hth_m_rec_len(ch)];
          foreach (rec[i]) rec[i] = 8'(hth_m_rec_byte(ch, i));
          expected[seq] = rec;
          records_expected++;
        end
        if (watch != null) watch.frame_run(ch, seq);
      end
      seq++;
      next_start += hop;
    end
  endfunction
endclass

class tb_sb;
  tb_apb apb;
  tb_axi_mem mem;
  tb_digitizer dig;
  tb_track track[8];
  bit active[8];
  bit [31:0] ring_base[8];
  int slot_log2[8];
  int slot_count[8];
  int unsigned cons[8];
  longint last_seq[8];
  int unsigned matched[8];
  int unsigned missing[8];
  int unsigned mismatched[8];
  int unsigned seq_gaps[8];
  int unsigned published[8];
  tb_bytes_t last_record[8];
  longint unsigned seen_at[8][int unsigned];
  bit keep_last = 0;
  bit auto_poll = 1;
  int unsigned poll_cycles = 200;
  semaphore ring_lock[8];

  function new(tb_apb apb, tb_axi_mem mem, tb_digitizer dig);
    this.apb = apb;
    this.mem = mem;
    this.dig = dig;
    for (int ch = 0; ch < 8; ch++) begin
      active[ch] = 0;
      ring_lock[ch] = new(1);
    end
  endfunction

  function void reset();
    for (int ch = 0; ch < 8; ch++) active[ch] = 0;
  endfunction

  // Follow a channel from its enable on
  function void start_channel(int ch, bit [31:0] base, int log2_slot, int count, bit lazy = 0);
    track[ch] = new(ch, dig);
    track[ch].lazy = lazy;
    ring_base[ch] = base;
    slot_log2[ch] = log2_slot;
    slot_count[ch] = count;
    cons[ch] = 0;
    last_seq[ch] = -1;
    matched[ch] = 0;
    missing[ch] = 0;
    mismatched[ch] = 0;
    seq_gaps[ch] = 0;
    published[ch] = 0;
    seen_at[ch].delete();
    active[ch] = 1;
    mem.poison(base, longint'(count) << log2_slot);
  endfunction

  static function string field_of(int offset);
    if (offset >= 64) return "payload";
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
      24: return "detector";
      25: return "trace mode";
      26: return "AVG_SHIFT";
      27: return "window table";
      28, 29: return "HOP";
      30: return "zoom set";
      31: return "restart count";
      default: return offset < 32 ? "reserved" : "peaks";
    endcase
  endfunction

  function void compare(int ch, int unsigned seq, bit [31:0] addr);
    tb_bytes_t exp_rec = track[ch].expected[seq];
    int unsigned bad = 0;
    int unsigned seen_len = 64 + {mem.read_byte(
        addr + 23
    ), mem.read_byte(
        addr + 22
    ), mem.read_byte(
        addr + 21
    ), mem.read_byte(
        addr + 20
    )};
    tb_log::check(
        seen_len == exp_rec.size(), $sformatf(
        "ch%0d seq %0d: record of %0d bytes, expected %0d", ch, seq, seen_len, exp_rec.size()));
    for (int i = 0; i < exp_rec.size(); i++) begin
      bit [7:0] seen = mem.read_byte(addr + i);
      if (seen != exp_rec[i]) begin
        bad++;
        if (bad <= 8)
          tb_log::info($sformatf(
                       "  ch%0d seq %0d byte %0d (%s): 0x%02h, expected 0x%02h",
                       ch,
                       seq,
                       i,
                       field_of(
                           i
                       ),
                       seen,
                       exp_rec[i]
                       ));
      end
    end
    tb_log::check(bad == 0, $sformatf(
                  "ch%0d seq %0d: %0d of %0d bytes differ", ch, seq, bad, exp_rec.size()));
    if (bad != 0 && exp_rec[0] == 8'd2) diagnose_raw(ch, seq, addr, exp_rec[2]);
    if (bad == 0) matched[ch]++;
    else mismatched[ch]++;
    if (keep_last) begin
      last_record[ch] = new[exp_rec.size()];
      for (int i = 0; i < exp_rec.size(); i++) last_record[ch][i] = mem.read_byte(addr + i);
    end
  endfunction

  // Find a window table and base that give the raw bins the block wrote
  function void diagnose_raw(int ch, int unsigned seq, bit [31:0] addr, int log2n);
    int unsigned start;
    int n_points = 1 << log2n;
    if (!track[ch].frame_start.exists(seq) || track[ch].zoomed) return;
    start = track[ch].frame_start[seq];
    for (int t = 0; t < 4; t++) begin
      for (int b = 0; 32 * b + n_points / 2 <= 2048; b++) begin
        bit same = 1;
        hth_m_fft_clear();
        for (int n = 0; n < n_points; n++) begin
          bit [31:0] d = dig.data[ch][start+n];
          int w = hth_m_window(t, log2n, b, n);
          hth_m_fft_put(n, int'($signed(d[31:16])) * w, int'($signed(d[15:0])) * w);
        end
        hth_m_fft_run(log2n);
        for (int k = 0; k < n_points && same; k++) begin
          bit [31:0] re = {
            mem.read_byte(addr + 67 + 8 * k),
            mem.read_byte(addr + 66 + 8 * k),
            mem.read_byte(addr + 65 + 8 * k),
            mem.read_byte(addr + 64 + 8 * k)
          };
          bit [31:0] im = {
            mem.read_byte(addr + 71 + 8 * k),
            mem.read_byte(addr + 70 + 8 * k),
            mem.read_byte(addr + 69 + 8 * k),
            mem.read_byte(addr + 68 + 8 * k)
          };
          if (int'(re) != hth_m_fft_re(k) || int'(im) != hth_m_fft_im(k)) same = 0;
        end
        if (same) begin
          tb_log::info(
              $sformatf(
              "  ch%0d seq %0d: the bins are those of window table %0d base %0d", ch, seq, t, b));
          return;
        end
      end
    end
    tb_log::info($sformatf("  ch%0d seq %0d: no window table and base gives these bins", ch, seq));
  endfunction

  // Read every published record of a ring and hand the slots back
  task automatic check_ring(int ch);
    bit [31:0] prod;
    bit err;
    bit done;
    longint unsigned read_at;
    if (!active[ch]) return;
    ring_lock[ch].get();
    apb.xfer(0, ch_addr(ch, C_PROD_IDX), '0, 4'h0, prod, err, done);
    read_at = dig.cycle;
    if (!done || !active[ch]) begin
      ring_lock[ch].put();
      return;
    end
    if (err || int'(prod[15:0]) >= slot_count[ch]) begin
      tb_log::error($sformatf(
                    "ch%0d: PROD_IDX %0d outside a ring of %0d slots (PSLVERR %0d)",
                    ch,
                    prod[15:0],
                    slot_count[ch],
                    err
                    ));
      ring_lock[ch].put();
      return;
    end
    while (cons[ch] != prod[15:0] && active[ch]) begin
      bit [31:0] addr = ring_base[ch] + (cons[ch] << slot_log2[ch]);
      bit [31:0] seq = {
        mem.read_byte(addr + 7),
        mem.read_byte(addr + 6),
        mem.read_byte(addr + 5),
        mem.read_byte(addr + 4)
      };
      published[ch]++;
      seen_at[ch][seq] = read_at;
      tb_log::check(
          mem.read_byte(addr + 1) == 8'(ch), $sformatf(
          "ch%0d slot %0d: record names channel %0d", ch, cons[ch], mem.read_byte(addr + 1)));
      if (longint'(seq) <= last_seq[ch]) begin
        tb_log::error($sformatf(
                      "ch%0d slot %0d: sequence %0d after %0d", ch, cons[ch], seq, last_seq[ch]));
      end else begin
        if (longint'(seq) != last_seq[ch] + 1) seq_gaps[ch] += seq - 32'(last_seq[ch] + 1);
        last_seq[ch] = seq;
        track[ch].resolve(seq, {
                          mem.read_byte(addr + 15),
                          mem.read_byte(addr + 14),
                          mem.read_byte(addr + 13),
                          mem.read_byte(addr + 12),
                          mem.read_byte(addr + 11),
                          mem.read_byte(addr + 10),
                          mem.read_byte(addr + 9),
                          mem.read_byte(addr + 8)
                        });
        track[ch].advance(seq);
        begin
          int unsigned gone[$];
          foreach (track[ch].expected[s]) if (s < seq) gone.push_back(s);
          foreach (gone[i]) track[ch].expected.delete(gone[i]);
          missing[ch] += gone.size();
        end
        if (track[ch].expected.exists(seq)) begin
          compare(ch, seq, addr);
          track[ch].expected.delete(seq);
        end else begin
          tb_log::error(
              $sformatf(
              "ch%0d slot %0d: record with sequence %0d has no expected record", ch, cons[ch], seq
              ));
          mismatched[ch]++;
        end
      end
      mem.poison(addr, 1 << slot_log2[ch]);
      cons[ch] = (cons[ch] + 1) % slot_count[ch];
      apb.wr(ch_addr(ch, C_CONS_IDX), cons[ch]);
    end
    ring_lock[ch].put();
  endtask

  task automatic poll();
    forever begin
      repeat (poll_cycles) @(apb.vif.cb);
      if (auto_poll) for (int ch = 0; ch < 8; ch++) if (active[ch]) check_ring(ch);
    end
  endtask

  // Count the frames that never reached the ring
  function int unsigned unpublished(int ch);
    int unsigned count = missing[ch];
    track[ch].advance();
    foreach (track[ch].expected[s]) if (longint'(s) > last_seq[ch]) count++;
    return count;
  endfunction
endclass
