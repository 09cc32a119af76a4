// Histogram record scoreboard

typedef class tb_setup;

import "DPI-C" function void hth_mh_reset();
import "DPI-C" function void hth_mh_clear(int ch);
import "DPI-C" function int hth_mh_take_frame(
  int ch,
  int seq,
  int log2p
);
import "DPI-C" function void hth_mh_forget(
  int ch,
  int seq
);
import "DPI-C" function int hth_mh_has(
  int ch,
  int seq
);
import "DPI-C" function int hth_mh_point(
  int ch,
  int seq,
  int j
);
import "DPI-C" function int hth_mh_row(
  int v,
  int floor,
  int step,
  int log2r
);
import "DPI-C" function int hth_mh_build(
  int ch,
  int first,
  int last,
  int skip_lead,
  int skip_tail,
  int log2w,
  int log2r,
  int step,
  int floor
);
import "DPI-C" function int hth_mh_present();
import "DPI-C" function void hth_mh_exclude_clear();
import "DPI-C" function void hth_mh_exclude(int seq);
import "DPI-C" function int hth_mh_cell(
  int r,
  int j
);
import "DPI-C" function int hth_mh_byte(int i);

// Histogram share of the main model
import "DPI-C" function void hth_m_hist_busy(
  int ch,
  int busy
);
import "DPI-C" function int hth_m_adm_share();
import "DPI-C" function void hth_m_mix_hist(
  int ch,
  int on
);
import "DPI-C" function void hth_m_mix_busy(
  int ch,
  int busy
);
import "DPI-C" function int hth_m_mix_share();
import "DPI-C" function int hth_m_unload(
  int log2n,
  int raw
);

// Static histogram fields and the shadowed histogram set of one channel
class tb_hist_set;
  int base;
  int count;
  bit [31:0] ring_base;
  int slot_log2;
  int slot_count;
  bit en;
  int log2r;
  int step;
  int floor;
  int period;

  function new(int ch = 0);
    base = 4 * ch;
    count = 4;
    ring_base = 32'hC000_0000 + 32'h0100_0000 * ch;
    slot_log2 = 14;
    slot_count = 8;
    en = 1;
    log2r = 4;
    step = 8;
    floor = 2048;
    period = 4;
  endfunction

  function bit [31:0] cfg_word();
    return hist_cfg_word(en, log2r, step, floor);
  endfunction

  function string describe();
    return $sformatf(
        "histogram %s R=%0d STEP=%0d FLOOR=%0d PERIOD=%0d granules %0d+%0d",
        en ? "on" : "off",
        1 << log2r,
        step,
        floor,
        period,
        base,
        count
    );
  endfunction
endclass

// One checked histogram record
class tb_hist_rec;
  int unsigned first;
  int unsigned last;
  int unsigned counted;
  int unsigned skipped;
  int unsigned given;
  int page;
  int flags;
  int period;
  int log2w;
  int log2r;
  bit clearing;
  bit matched;
  longint unsigned seen_cycle;
  longint unsigned readout_start;
  longint unsigned readout_cycles;
  int unsigned bursts;
  int unsigned beats;
  longint unsigned stalls;
endclass

class tb_hist extends tb_frame_watch;
  tb_apb apb;
  tb_axi_mem mem;
  tb_digitizer dig;
  tb_sb sb;

  // Settings written through this class, and the sets in force
  tb_hist_set cfg[8];
  bit [31:0] shadow_cfg[8];
  bit [31:0] cur_cfg[8];
  int cur_period[8];

  // Following of each channel's frames and ring
  bit follow[8];
  tb_track tracked[8];
  int unsigned cons[8];
  int unsigned slot_mark[8][int unsigned];
  longint unsigned enable_cycle[8];
  bit on_at_enable[8];
  bit closing[8];
  bit final_seen[8];
  bit gaps_allowed[8];
  bit drops_ok[8];
  int unsigned dropped_inside[8];
  semaphore ring_lock[8];

  // Frames by sequence number
  bit f_given[8][int unsigned];
  bit [31:0] f_cfg[8][int unsigned];
  int f_period[8][int unsigned];
  int f_log2n[8][int unsigned];
  int f_log2p[8][int unsigned];
  bit [63:0] f_stamp[8][int unsigned];
  longint unsigned f_done[8][int unsigned];
  int clear_kind[8][int unsigned];
  longint unsigned clear_start[8][int unsigned];
  longint unsigned clear_cycles[$];
  int clear_channels[$];
  longint last_given[8];

  // Records and what they showed
  tb_hist_rec recs[8][$];
  longint prev_last[8];
  int prev_page[8];
  bit prev_final[8];
  int unsigned records[8];
  int unsigned session_records[8];
  int unsigned matched[8];
  int unsigned mismatched[8];
  int unsigned skipped_clear[8];
  int unsigned skipped_other[8];
  int unsigned counted_total[8];
  int unsigned gaps[8];
  int extension_max[8];
  longint unsigned latency_max[8];
  longint unsigned readout_max[8];
  int unsigned below_floor[8];
  int unsigned above_top[8];

  // Histograms on every channel that a test enables, for the reruns of other tests
  bit auto_all = 0;
  int auto_next_granule = 0;
  int auto_period = 4;
  int unsigned poll_cycles = 150;
  bit auto_poll = 1;

  function new(tb_apb apb, tb_axi_mem mem, tb_digitizer dig, tb_sb sb);
    this.apb = apb;
    this.mem = mem;
    this.dig = dig;
    this.sb  = sb;
    for (int ch = 0; ch < 8; ch++) begin
      ring_lock[ch] = new(1);
      cfg[ch] = null;
    end
    reset();
  endfunction

  function void reset();
    hth_mh_reset();
    clear_cycles.delete();
    clear_channels.delete();
    auto_next_granule = 0;
    for (int ch = 0; ch < 8; ch++) begin
      follow[ch] = 0;
      tracked[ch] = null;
      cfg[ch] = null;
      closing[ch] = 0;
      final_seen[ch] = 0;
      gaps_allowed[ch] = 0;
      drops_ok[ch] = 0;
      dropped_inside[ch] = 0;
      shadow_cfg[ch] = HIST_CFG_RESET;
      forget_frames(ch);
      slot_mark[ch].delete();
    end
  endfunction

  function void forget_frames(int ch);
    f_given[ch].delete();
    f_cfg[ch].delete();
    f_period[ch].delete();
    f_log2n[ch].delete();
    f_log2p[ch].delete();
    f_stamp[ch].delete();
    f_done[ch].delete();
    clear_kind[ch].delete();
    clear_start[ch].delete();
    last_given[ch] = -1;
    hth_mh_clear(ch);
  endfunction

  // Write the static histogram fields and the shadowed set of a disabled channel
  task automatic setup(int ch, tb_hist_set s);
    cfg[ch] = s;
    write_checked(ch, C_HIST_PART, hist_part_word(s.base, s.count), 0);
    write_checked(ch, C_HIST_RING_BASE, s.ring_base, 0);
    write_checked(ch, C_HIST_RING_CFG, ring_cfg_word(s.slot_log2, s.slot_count), 0);
    write_checked(ch, C_HIST_CFG, s.cfg_word(), 0);
    write_checked(ch, C_HIST_PERIOD, s.period, 0);
    shadow_cfg[ch] = s.cfg_word();
    mem.add_region(s.ring_base, longint'(s.slot_count) << s.slot_log2, ch, "histogram ring");
  endtask

  // Write a histogram field and, when the block takes it, the model's copy
  task automatic write_checked(int ch, bit [7:0] offset, bit [31:0] value, bit expect_err);
    apb.write_check(ch_addr(ch, offset), value, expect_err, $sformatf("ch%0d histogram field", ch));
    if (!expect_err) hth_m_reg_write(ch, int'(offset), int'(value));
  endtask

  // An accepted running commit of histogram fields; the model takes it at its frame start and
  // the frames show it, so only a histogram turned on again starts a new close here
  function void queue_commit(int ch, bit [31:0] cfg_value, int period);
    if (cfg_value[0] && !shadow_cfg[ch][0]) begin
      final_seen[ch] = 0;
      closing[ch] = 0;
    end
    shadow_cfg[ch] = cfg_value;
  endfunction

  static function int clog2(longint value);
    int r = 0;
    while ((64'd1 << r) < value) r++;
    return r;
  endfunction

  // Give a channel that a test prepares a histogram of its own, when it can have one
  task automatic auto_fields(int ch, tb_setup s);
    tb_hist_set h;
    int need;
    if (!auto_all || s == null) return;

    // Wait for the channel's previous final record, which holds its histogram fields
    if (follow[ch]) begin
      longint unsigned waited;
      wait_final(ch, 200000, waited);
      stop(ch);
    end
    if (s.raw || s.log2p > 10) begin
      tb_log::info($sformatf("ch%0d: no histogram beside %s", ch, s.describe()));
      write_checked(ch, C_HIST_CFG, HIST_CFG_RESET, 0);
      shadow_cfg[ch] = HIST_CFG_RESET;
      cfg[ch] = null;
      return;
    end
    h = new(ch);
    need = ((1 << s.log2p) * 16 + 1023) / 1024;
    if (cfg[ch] != null && cfg[ch].count >= need) begin
      h.base  = cfg[ch].base;
      h.count = cfg[ch].count;
    end else if (auto_next_granule + need <= 32) begin
      h.base = auto_next_granule;
      h.count = need;
      auto_next_granule += need;
    end else begin
      tb_log::info($sformatf("ch%0d: no histogram granules left for P=%0d", ch, 1 << s.log2p));
      write_checked(ch, C_HIST_CFG, HIST_CFG_RESET, 0);
      shadow_cfg[ch] = HIST_CFG_RESET;
      cfg[ch] = null;
      return;
    end
    h.log2r = 4;
    h.period = auto_period;
    h.slot_log2 = clog2(64 + 2 * (1 << s.log2p) * 16);
    if (h.slot_log2 < 6) h.slot_log2 = 6;
    setup(ch, h);
    drops_ok[ch] = 1;
    tb_log::info($sformatf("ch%0d: %s", ch, h.describe()));
  endtask

  function bit [7:0] byte_at(bit [31:0] addr);
    return mem.read_byte(addr);
  endfunction

  function bit [31:0] word_at(bit [31:0] addr, int bytes);
    bit [31:0] value = 0;
    for (int i = bytes - 1; i >= 0; i--) value = (value << 8) | 32'(mem.read_byte(addr + i));
    return value;
  endfunction

  function bit [63:0] dword_at(bit [31:0] addr);
    return {word_at(addr + 4, 4), word_at(addr, 4)};
  endfunction

  static function int geometry(bit [31:0] cfg_value, int log2p);
    return (int'(cfg_value[7:4]) << 28) | (int'(cfg_value[11:8]) << 24) |
        (int'(cfg_value[31:16]) << 4) | log2p;
  endfunction

  // Start following a channel that the scoreboard has just started
  function void start_session(int ch, tb_track t);
    tracked[ch] = t;
    t.watch = this;
    follow[ch] = 1;
    closing[ch] = 0;
    final_seen[ch] = 0;
    cur_cfg[ch] = hth_m_reg_read(ch, 32'h98);
    cur_period[ch] = hth_m_reg_read(ch, 32'h9C) & 32'hFFFF;
    on_at_enable[ch] = cur_cfg[ch][0];
    forget_frames(ch);
    prev_last[ch] = -1;
    prev_page[ch] = -1;
    prev_final[ch] = 0;
    session_records[ch] = 0;
    recs[ch].delete();
    cons[ch] = 0;
    slot_mark[ch].delete();
    enable_cycle[ch] = dig.cycle;
    mem.poison(cfg[ch].ring_base, longint'(cfg[ch].slot_count) << cfg[ch].slot_log2);
    for (int i = 0; i < cfg[ch].slot_count; i++) slot_mark[ch][i] = mem.bursts;
  endfunction

  // Run the channel's newly completed frames through the model; frame_run takes their live values
  function void capture(int ch);
    tb_track t = tracked[ch];
    forever begin
      int unsigned s = t.seq;
      t.advance(longint'(t.seq));
      if (t.seq == s) break;
    end
  endfunction

  // Take each frame of a followed channel as its track runs it, also when the scoreboard runs it
  // while it reads a record
  virtual function void frame_run(int ch, int unsigned seq);
    if (follow[ch] && tracked[ch] != null) take_frame(ch, seq);
  endfunction

  // Keep a frame's set, stamps and live values, with the model still holding that frame
  function void take_frame(int ch, int unsigned s);
    tb_track t = tracked[ch];
    int unsigned start;
    int log2n, log2p, geo;
    bit raw, given;
    if (!t.frame_start.exists(s)) begin
      tb_log::error($sformatf("ch%0d: frame %0d ran lazily, its points are lost", ch, s));
      return;
    end
    // Index the stored stream from the enable, not from the digitizer's first input
    start = t.frame_start[s] - t.base;
    log2n = hth_m_reg_read(ch, 32'h80) & 32'hF;
    raw = (hth_m_reg_read(ch, 32'h80) >> 4) & 1;
    log2p = hth_m_reg_read(ch, 32'h88) & 32'hF;

    // The model keeps a commit pending until the frame that takes it runs, so its committed
    // histogram set is frame s's even when the next frame's commit has been handed over
    cur_cfg[ch] = hth_m_reg_read(ch, 32'h98);
    cur_period[ch] = hth_m_reg_read(ch, 32'h9C) & 32'hFFFF;
    given = cur_cfg[ch][0] && !raw;
    f_given[ch][s] = given;
    f_cfg[ch][s] = cur_cfg[ch];
    f_period[ch][s] = cur_period[ch];
    f_log2n[ch][s] = log2n;
    f_log2p[ch][s] = log2p;
    f_stamp[ch][s] = t.zstamp[start];
    f_done[ch][s] = dig.taken_at[ch][t.zsrc[start+(1<<log2n)-1]];
    if (!given) return;
    void'(hth_mh_take_frame(ch, int'(s), log2p));

    // Count the points that the row formula clamps to row 0 and to row R - 1
    for (int j = 0; j < (1 << log2p); j++) begin
      int v = hth_m_frame_point(ch, j);
      if (v < int'(cur_cfg[ch][31:16])) below_floor[ch]++;
      if (longint'(v) >= longint'(cur_cfg[ch][31:16]) +
          (longint'(1 << cur_cfg[ch][7:4]) << cur_cfg[ch][11:8]))
        above_top[ch]++;
    end
    geo = geometry(cur_cfg[ch], log2p);

    // A clearing starts at the session's first frame, at HIST_EN on and at a geometry change
    if (last_given[ch] < 0 || !f_given[ch].exists(s - 1) || !f_given[ch][s-1]) begin
      if (last_given[ch] < 0 || longint'(s) != last_given[ch] + 1) begin
        clear_kind[ch][s] = 1;
        clear_start[ch][s] = last_given[ch] < 0 && on_at_enable[ch] ? enable_cycle[ch] :
            dig.taken_at[ch][t.zsrc[start]];
        clear_cycles.push_back(clear_start[ch][s]);
        clear_channels.push_back(ch);
      end
    end else if (geometry(f_cfg[ch][s-1], f_log2p[ch][s-1]) != geo) begin
      clear_kind[ch][s] = 2;
      clear_cycles.push_back(f_done[ch][s]);
      clear_channels.push_back(ch);
    end
    last_given[ch] = s;
  endfunction

  // A clearing ends within 512 x COUNT + 2 cycles when no other clearing runs or waits, and
  // within 16,400 cycles in every case; one requested up to 16,400 cycles earlier may still run
  function longint unsigned clearing_bound(int ch, longint unsigned start);
    foreach (clear_cycles[i])
      if (clear_channels[i] != ch && clear_cycles[i] <= start && clear_cycles[i] + 16400 > start)
        return 16400;
    return 512 * cfg[ch].count + 2;
  endfunction

  // Find the frames of a record in the AXI log: first address, last response
  function void readout_time(int ch, int slot, bit [31:0] addr, tb_hist_rec r);
    int unsigned found[$];
    longint unsigned first_aw = 0;
    longint unsigned last_resp = 0;
    longint unsigned stall_first = 0;
    longint unsigned stall_last = 0;
    mem.bursts_in(addr, 64'd1 << cfg[ch].slot_log2, slot_mark[ch][slot], found);
    r.bursts = found.size();
    r.beats  = 0;
    foreach (found[i]) begin
      tb_burst_t b = mem.log[found[i]];
      r.beats += b.beats;
      if (i == 0 || b.aw_cycle < first_aw) begin
        first_aw = b.aw_cycle;
        stall_first = b.stalls_at_aw;
      end
      if (b.responded && b.resp_cycle > last_resp) last_resp = b.resp_cycle;
      if (b.responded && b.stalls_at_resp > stall_last) stall_last = b.stalls_at_resp;
    end
    r.stalls = stall_last - stall_first;
    r.readout_start  = first_aw;
    r.readout_cycles = last_resp > first_aw ? last_resp - first_aw : 0;
  endfunction

  function bit cells_zero(bit [31:0] addr, int payload);
    for (int i = 0; i < payload && i < 2 * 32768; i++) if (mem.read_byte(addr + 64 + i) != 0) return 0;
    return 1;
  endfunction

  // Count the cells of a record that differ from the model's last build
  function int cells_differ(string tag, bit [31:0] addr, int payload, int log2w, int log2r,
                            int print);
    int bad = 0;
    for (int i = 0; i < payload && i < 2 * 32768; i += 2) begin
      int seen_cell = word_at(addr + 64 + i, 2);
      int want_cell = hth_mh_byte(i) | (hth_mh_byte(i + 1) << 8);
      if (seen_cell != want_cell) begin
        bad++;
        if (bad <= print) begin
          int position = i / 2;
          tb_log::info($sformatf(
                       "  %s: row %0d column %0d holds %0d, expected %0d",
                       tag,
                       (1 << log2r) - 1 - position / (1 << log2w),
                       position % (1 << log2w),
                       seen_cell,
                       want_cell
                       ));
        end
      end
    end
    return bad;
  endfunction

  // Find the frames dropped before an engine inside a record's range: candidates are the frames
  // whose trace record the scoreboard has not seen, and up to three are tried in every choice
  function bit place_drops(int ch, tb_hist_rec r, bit [31:0] addr, int payload, int count,
                           int lead, int tail, int log2w, int log2r, int step, int floor);
    int unsigned cands[$];
    bit known = sb.track[ch] == tracked[ch] &&
        (sb.last_seq[ch] >= longint'(r.last) || !sb.active[ch]);
    for (int unsigned s = r.first; s <= r.last; s++)
      if (!known || !sb.seen_at[ch].exists(s)) cands.push_back(s);
    if (count > cands.size()) return 0;

    // The frames with no trace record are exactly the dropped ones
    if (known && count == cands.size()) begin
      hth_mh_exclude_clear();
      foreach (cands[a]) hth_mh_exclude(int'(cands[a]));
      if (hth_mh_build(ch, int'(r.first), int'(r.last), lead, tail, log2w, log2r, step, floor) ==
          int'(r.counted) && cells_differ("", addr, payload, log2w, log2r, 0) == 0)
        return 1;
      hth_mh_exclude_clear();
      return 0;
    end
    if (count > 3) return 0;
    foreach (cands[a]) begin
      for (int b = (count > 1 ? a + 1 : cands.size() - 1); b < cands.size(); b++) begin
        for (int c = (count > 2 ? b + 1 : cands.size() - 1); c < cands.size(); c++) begin
          hth_mh_exclude_clear();
          hth_mh_exclude(int'(cands[a]));
          if (count > 1) hth_mh_exclude(int'(cands[b]));
          if (count > 2) hth_mh_exclude(int'(cands[c]));
          if (hth_mh_build(ch, int'(r.first), int'(r.last), lead, tail, log2w, log2r, step, floor) ==
              int'(r.counted) && cells_differ("", addr, payload, log2w, log2r, 0) == 0)
            return 1;
        end
      end
    end
    hth_mh_exclude_clear();
    return 0;
  endfunction

  // Check one record against the frames it names and the model
  function void check_record(int ch, int slot, bit [31:0] addr, longint unsigned seen);
    tb_hist_rec r = new();
    string tag;
    int log2n, log2w, log2r, step, floor, width, rows, period, payload, kind;
    bit [63:0] stamp_first, stamp_last;
    int lead, tail, counted_model, bad, dropped;
    longint expect_first;
    bit next_given, geometry_close, final_flag, early_flag;
    int geo;

    kind = byte_at(addr);
    log2n = byte_at(addr + 2);
    log2w = byte_at(addr + 3);
    r.first = word_at(addr + 4, 4);
    stamp_first = dword_at(addr + 8);
    step = byte_at(addr + 16);
    log2r = byte_at(addr + 17);
    r.flags = word_at(addr + 18, 2);
    payload = word_at(addr + 20, 4);
    r.last = word_at(addr + 24, 4);
    r.counted = word_at(addr + 28, 4);
    stamp_last = dword_at(addr + 32);
    r.skipped = word_at(addr + 40, 4);
    floor = word_at(addr + 44, 2);
    width = word_at(addr + 46, 2);
    rows = word_at(addr + 48, 2);
    period = word_at(addr + 50, 2);
    r.page = byte_at(addr + 52);
    r.period = period;
    r.log2w = log2w;
    r.log2r = log2r;
    r.seen_cycle = seen;
    final_flag = r.flags[6];
    early_flag = r.flags[5];
    tag = $sformatf("ch%0d histogram record %0d (frames %0d to %0d)", ch, records[ch], r.first,
                    r.last);
    records[ch]++;
    session_records[ch]++;

    // A final record of a page that was given no frame: numbers, stamps and log2(N) 0, and W 0
    // with no payload when no frame was given since the enable, zero cells otherwise
    if (r.counted == 0 && r.skipped == 0) begin
      tb_log::check_eq(kind, 4, {tag, ": kind"});
      tb_log::check_eq(byte_at(addr + 1), ch, {tag, ": channel"});
      tb_log::check(final_flag, $sformatf("%s: a record of no frame that is not final", tag));
      tb_log::check(r.first == 0 && r.last == 0 && stamp_first == 0 && stamp_last == 0 &&
                    log2n == 0, $sformatf(
                    "%s: a record of no frame with sequence numbers, time stamps or log2(N)", tag));
      if (width == 0) begin
        tb_log::check(last_given[ch] < 0, $sformatf(
                      "%s: W 0 after frames were given since the enable", tag));
        tb_log::check_eq(payload, 0, {tag, ": payload length of a record of no frame and W 0"});
      end else begin
        tb_log::check_eq(width, 1 << log2w, {tag, ": W"});
        tb_log::check_eq(rows, 1 << log2r, {tag, ": R"});
        tb_log::check_eq(payload, 2 * width * rows, {tag, ": payload length"});
        tb_log::check(cells_zero(addr, payload), $sformatf("%s: a record of no frame with cells",
                                                           tag));
      end
      tb_log::info($sformatf("%s: a final record of no frame, W %0d", tag, width));
      if (final_flag) begin
        final_seen[ch] = 1;
        hth_m_hist_busy(ch, 0);
      end
      prev_final[ch] = final_flag;
      recs[ch].push_back(r);
      matched[ch]++;
      return;
    end

    // Fixed fields
    tb_log::check_eq(kind, 4, {tag, ": kind"});
    tb_log::check_eq(byte_at(addr + 1), ch, {tag, ": channel"});
    tb_log::check(log2w <= 10 && log2r >= 4 && log2r <= 8, $sformatf(
                  "%s: log2(W) %0d and log2(R) %0d out of range", tag, log2w, log2r));
    if (log2w > 10 || log2r < 4 || log2r > 8) log2w = 3;
    tb_log::check_eq(width, 1 << log2w, {tag, ": W"});
    tb_log::check_eq(rows, 1 << log2r, {tag, ": R"});
    tb_log::check_eq(payload, 2 * (1 << log2w) * (1 << log2r), {tag, ": payload length"});
    tb_log::check((r.flags & ~32'h60) == 0, $sformatf("%s: flags 0x%04h", tag, r.flags));
    tb_log::check(r.page <= 1, $sformatf("%s: page %0d", tag, r.page));
    for (int i = 53; i < 64; i++)
      tb_log::check_eq(byte_at(addr + i), 0, $sformatf("%s: reserved byte %0d", tag, i));
    tb_log::check(r.last >= r.first, $sformatf("%s: last frame before first", tag));
    if (r.last < r.first || r.last - r.first > 200000) begin
      mismatched[ch]++;
      return;
    end
    r.given = r.counted + r.skipped;
    dropped = int'(r.last - r.first + 1) - int'(r.given);
    tb_log::check(dropped == 0 || (drops_ok[ch] && dropped > 0), $sformatf(
                  "%s: %0d counted and %0d skipped over %0d frames",
                  tag,
                  r.counted,
                  r.skipped,
                  r.last - r.first + 1
                  ));
    if (dropped < 0) begin
      mismatched[ch]++;
      return;
    end

    // Frames of the range and their sets
    for (int unsigned s = r.first; s <= r.last; s++) begin
      if (!f_given[ch].exists(s) || !f_given[ch][s]) begin
        tb_log::error($sformatf("%s: frame %0d was not given to the histogram", tag, s));
        mismatched[ch]++;
        return;
      end
    end
    // A geometry change that reaches the unit while it clears closes no page, so frames of the
    // old geometry can lead a record, all of them skipped
    geo = geometry(f_cfg[ch][r.last], f_log2p[ch][r.last]);
    for (int unsigned s = r.first; s <= r.last; s++)
      tb_log::check(geometry(f_cfg[ch][s], f_log2p[ch][s]) == geo || s - r.first < r.skipped,
                    $sformatf("%s: frame %0d has another geometry than frame %0d and counts", tag,
                              s, r.last));
    tb_log::check_eq(log2n, f_log2n[ch][r.last], {tag, ": log2(N) of the last frame"});
    tb_log::check_eq(log2w, f_log2p[ch][r.last], {tag, ": log2(W)"});
    tb_log::check_eq(log2r, f_cfg[ch][r.last][7:4], {tag, ": log2(R)"});
    tb_log::check_eq(step, f_cfg[ch][r.last][11:8], {tag, ": STEP"});
    tb_log::check_eq(floor, f_cfg[ch][r.last][31:16], {tag, ": FLOOR"});
    tb_log::check_eq(stamp_first, f_stamp[ch][r.first], {tag, ": time stamp of the first frame"});
    tb_log::check_eq(stamp_last, f_stamp[ch][r.last], {tag, ": time stamp of the last frame"});
    tb_log::check(
        period == f_period[ch][r.last] || period == cur_period[ch] ||
        (f_period[ch].exists(r.last + 1) && period == f_period[ch][r.last+1]), $sformatf(
        "%s: PERIOD %0d, in force were %0d at its last frame and %0d now",
        tag,
        period,
        f_period[ch][r.last],
        cur_period[ch]
        ));

    // Sequence: the next record starts where the previous one ended
    r.clearing = clear_kind[ch].exists(r.first);
    if (prev_last[ch] >= 0 && !prev_final[ch]) expect_first = prev_last[ch] + 1;
    else begin
      expect_first = -1;
      foreach (clear_kind[ch][s]) if (clear_kind[ch][s] == 1 && longint'(s) > prev_last[ch]) begin
        expect_first = s;
        break;
      end
    end
    if ((gaps_allowed[ch] || drops_ok[ch]) && expect_first >= 0 &&
        longint'(r.first) > expect_first) begin
      gaps[ch] += r.first - int'(expect_first);
      if (!gaps_allowed[ch])
        for (longint s = expect_first; s < longint'(r.first); s++)
          tb_log::check(!sb.seen_at[ch].exists(int'(s)), $sformatf(
                        "%s: frame %0d reached the ring but no histogram record", tag, s));
    end else begin
      tb_log::check(longint'(r.first) == expect_first, $sformatf(
                    "%s: first frame %0d, expected %0d", tag, r.first, expect_first));
    end

    // Page: the first after a clearing of the enable is page 0, the others alternate
    if (r.clearing && clear_kind[ch][r.first] == 1)
      tb_log::check_eq(r.page, 0, {tag, ": page after the enable's clearing"});
    else if (prev_page[ch] >= 0 && !r.clearing)
      tb_log::check(r.page != prev_page[ch], $sformatf(
                    "%s: page %0d again after a record of the same page", tag, r.page));

    // Close: a normal swap, a geometry change or a final close
    next_given = f_given[ch].exists(r.last + 1) && f_given[ch][r.last+1];
    geometry_close = next_given && geometry(f_cfg[ch][r.last+1], f_log2p[ch][r.last+1]) != geo;
    if (final_flag) begin
      tb_log::check(closed(ch) || (f_given[ch].exists(r.last + 1) && !f_given[ch][r.last+1]),
                    $sformatf("%s: flagged final with no disable and no HIST_EN off", tag));
      tb_log::check(!early_flag, $sformatf("%s: flagged both final and ended early", tag));
    end else if (geometry_close) begin
      tb_log::check(early_flag == (r.given < period), $sformatf(
                    "%s: closed by a geometry change with %0d frames of PERIOD %0d, ended early %0d",
                    tag,
                    r.given,
                    period,
                    early_flag
                    ));
    end else begin
      tb_log::check(next_given, $sformatf(
                    "%s: closed without final flag while the next frame was not given", tag));
      tb_log::check(!early_flag, $sformatf("%s: flagged ended early with no geometry change", tag));
      tb_log::check(r.given >= period, $sformatf(
                    "%s: %0d frames given, fewer than PERIOD %0d", tag, r.given, period));
      if (int'(r.given) - period > extension_max[ch]) extension_max[ch] = int'(r.given) - period;
    end

    // Skipped frames: leading while the pages are cleared, trailing once the page is full
    lead = 0;
    tail = 0;
    if (r.skipped != 0) begin
      if (r.counted == 65535 && !r.clearing) tail = r.skipped;
      else lead = r.skipped;
      if (r.clearing) skipped_clear[ch] += r.skipped;
      else if (r.counted != 65535) skipped_other[ch] += r.skipped;
    end
    if (r.clearing && clear_kind[ch][r.first] == 1 && lead != 0 && cfg[ch] != null) begin
      longint unsigned limit = clear_start[ch][r.first] + clearing_bound(ch, clear_start[ch][r.first]) +
          200;
      tb_log::check(f_done[ch][r.first+lead-1] <= limit, $sformatf(
                    "%s: frame %0d skipped, completed at cycle %0d after the clearing bound %0d",
                    tag,
                    r.first + lead - 1,
                    f_done[ch][r.first+lead-1],
                    limit
                    ));
    end
    counted_total[ch] += r.counted;

    // Cells against the model, placing frames dropped inside the range when there are some
    hth_mh_exclude_clear();
    if (dropped > 0) begin
      bit placed = place_drops(ch, r, addr, payload, dropped, lead, tail, log2w, log2r, step, floor);
      tb_log::check(placed, $sformatf(
                    "%s: no choice of %0d dropped frames inside the range gives the cells", tag,
                    dropped));
      if (placed) dropped_inside[ch] += dropped;
    end
    counted_model = hth_mh_build(ch, int'(r.first), int'(r.last), lead, tail, log2w, log2r, step,
                                 floor);
    tb_log::check(counted_model == int'(r.counted), $sformatf(
                  "%s: the model counts %0d frames, the record %0d", tag, counted_model, r.counted));
    bad = cells_differ(tag, addr, payload, log2w, log2r, 6);
    r.matched = bad == 0;
    tb_log::check(bad == 0, $sformatf(
                  "%s: %0d of %0d cells differ (%0d counted, %0d skipped)",
                  tag,
                  bad,
                  payload / 2,
                  r.counted,
                  r.skipped
                  ));
    if (bad == 0) matched[ch]++;
    else mismatched[ch]++;

    // Timing of the readout and of the record
    readout_time(ch, slot, addr, r);
    if (r.readout_cycles > readout_max[ch]) readout_max[ch] = r.readout_cycles;
    if (!final_flag && seen > f_done[ch][r.last] && seen - f_done[ch][r.last] > latency_max[ch])
      latency_max[ch] = seen - f_done[ch][r.last];

    tb_log::info($sformatf(
                 "%s: page %0d, %0d counted, %0d skipped, PERIOD %0d, flags 0x%02h, %0d bursts read out in %0d cycles",
                 tag, r.page, r.counted, r.skipped, period, r.flags, r.bursts, r.readout_cycles));
    prev_last[ch] = r.last;
    prev_page[ch] = r.page;
    prev_final[ch] = final_flag;
    if (final_flag) begin
      final_seen[ch] = 1;
      hth_m_hist_busy(ch, 0);
    end
    recs[ch].push_back(r);
    hth_mh_forget(ch, int'(r.last) + 1);
  endfunction

  // Read every published histogram record and hand the slots back
  task automatic check_ring(int ch);
    bit [31:0] prod;
    bit err;
    bit done;
    longint unsigned read_at;
    if (!follow[ch] || cfg[ch] == null) return;

    // Leave HIST_PROD_IDX alone until the enable has reset it
    if (dig.cycle < enable_cycle[ch] + 100) return;
    ring_lock[ch].get();
    capture(ch);
    apb.xfer(0, ch_addr(ch, C_HIST_PROD_IDX), '0, 4'h0, prod, err, done);
    read_at = dig.cycle;
    if (!done || !follow[ch]) begin
      ring_lock[ch].put();
      return;
    end
    if (err || int'(prod[15:0]) >= cfg[ch].slot_count) begin
      tb_log::error($sformatf(
                    "ch%0d: HIST_PROD_IDX %0d outside a ring of %0d slots (PSLVERR %0d)",
                    ch,
                    prod[15:0],
                    cfg[ch].slot_count,
                    err
                    ));
      ring_lock[ch].put();
      return;
    end
    capture(ch);
    while (cons[ch] != prod[15:0] && follow[ch]) begin
      bit [31:0] addr = cfg[ch].ring_base + (cons[ch] << cfg[ch].slot_log2);
      longint last = longint'(word_at(addr + 24, 4));
      longint given = longint'(word_at(addr + 28, 4)) + longint'(word_at(addr + 40, 4));

      // A record with frames dropped inside waits until the trace records of its frames are read
      if (drops_ok[ch] && sb.active[ch] && last - longint'(word_at(addr + 4, 4)) + 1 > given &&
          sb.last_seq[ch] < last) begin
        sb.check_ring(ch);
        if (sb.last_seq[ch] < last) break;
      end
      // A record of a zoomed channel waits until its last frame has run, because the scoreboard
      // places a zoom restart, and runs the frames after it, only once it has read the new set's
      // first trace record
      if (sb.active[ch] && sb.track[ch] != null && sb.track[ch].zoomed &&
          !f_given[ch].exists(int'(last))) begin
        sb.check_ring(ch);
        capture(ch);
        if (!f_given[ch].exists(int'(last))) break;
      end
      check_record(ch, cons[ch], addr, read_at);
      mem.poison(addr, 1 << cfg[ch].slot_log2);
      slot_mark[ch][cons[ch]] = mem.bursts;
      cons[ch] = (cons[ch] + 1) % cfg[ch].slot_count;
      apb.wr(ch_addr(ch, C_HIST_CONS_IDX), cons[ch]);
    end
    ring_lock[ch].put();
  endtask

  // Follow every started channel, capture frames each cycle and poll the rings
  task automatic run();
    fork
      forever begin
        @(apb.vif.cb);
        for (int ch = 0; ch < 8; ch++) begin
          if (sb.active[ch] && sb.track[ch] != null && sb.track[ch] != tracked[ch] &&
              cfg[ch] != null)
            start_session(ch, sb.track[ch]);
          if (follow[ch] && tracked[ch] != null) capture(ch);
        end
      end
      forever begin
        repeat (poll_cycles) @(apb.vif.cb);
        if (auto_poll) for (int ch = 0; ch < 8; ch++) if (follow[ch]) check_ring(ch);
      end
    join_none
  endtask

  // Closed by a disable made through env.disable_channel or told to the model directly
  function bit closed(int ch);
    return closing[ch] || (follow[ch] && cur_cfg[ch][0] && (hth_m_status(ch) & 1) == 0);
  endfunction

  // A disable or a commit that turns the histogram off: a final record will close the page
  function void expect_final(int ch);
    if (follow[ch] && cur_cfg[ch][0]) begin
      closing[ch] = 1;
      hth_m_hist_busy(ch, 1);
    end
  endfunction

  // Poll until the final record is read and STATUS.HIST_BUSY clears
  task automatic wait_final(int ch, int unsigned limit, output longint unsigned waited);
    bit [31:0] status;
    waited = 0;
    if (!follow[ch]) return;
    do begin
      check_ring(ch);
      apb.rd(ch_addr(ch, C_STATUS), status);
      if (final_seen[ch] && !status[ST_HIST_BUSY]) break;
      repeat (20) @(apb.vif.cb);
      waited += 20;
    end while (waited < limit);
    tb_log::check(final_seen[ch] && !status[ST_HIST_BUSY], $sformatf(
                  "ch%0d: final histogram record %0s and HIST_BUSY %0d after %0d cycles",
                  ch,
                  final_seen[ch] ? "read" : "not read",
                  status[ST_HIST_BUSY],
                  waited
                  ));
  endtask

  // Stop following a channel whose final record has been read
  function void stop(int ch);
    follow[ch] = 0;
  endfunction

  // Report what the records showed, and close the channels still waiting for a final record
  task automatic close_all();
    int unsigned total_records = 0;
    int unsigned total_matched = 0;
    int unsigned total_clear = 0;
    int unsigned total_other = 0;
    longint unsigned latency = 0;
    longint unsigned readout = 0;
    for (int ch = 0; ch < 8; ch++) begin
      longint unsigned waited;
      if (follow[ch] && closed(ch) && !final_seen[ch]) wait_final(ch, 200000, waited);
      if (follow[ch] || records[ch] != 0) begin
        check_ring(ch);
        tb_log::info($sformatf(
                     "ch%0d: %0d histogram records, %0d matched, %0d frames counted, %0d skipped in clearing, %0d skipped otherwise, periods longer than PERIOD by up to %0d frames, readout up to %0d cycles",
                     ch,
                     records[ch],
                     matched[ch],
                     counted_total[ch],
                     skipped_clear[ch],
                     skipped_other[ch],
                     extension_max[ch],
                     readout_max[ch]
                     ));
        tb_log::check(mismatched[ch] == 0, $sformatf(
                      "ch%0d: %0d histogram records did not match", ch, mismatched[ch]));
      end
      total_records += records[ch];
      total_matched += matched[ch];
      total_clear += skipped_clear[ch];
      total_other += skipped_other[ch];
      if (latency_max[ch] > latency) latency = latency_max[ch];
      if (readout_max[ch] > readout) readout = readout_max[ch];
    end
    if (total_records != 0) begin
      tb_log::result("hist_records", $sformatf("%0d", total_records), "records", "all matched");
      tb_log::result("hist_matched", $sformatf("%0d", total_matched), "records", "all");
      tb_log::result("hist_skipped_after_clearing", $sformatf("%0d", total_other), "frames", "0");
      tb_log::result("hist_skipped_in_clearing", $sformatf("%0d", total_clear), "frames",
                     "within the clearing");
      tb_log::result("hist_readout_max", $sformatf("%0d", readout), "cycles", "none set");
      tb_log::result("hist_record_latency_max", $sformatf("%0d", latency), "cycles", "none set");
    end
  endtask
endclass
