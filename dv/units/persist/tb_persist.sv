// Persistence histogram testbench

module tb_persist;
  import hth_pkg::*;

  localparam int unsigned WATCHDOG = 6_000_000;
  localparam int unsigned SKIP_LAT = 2;
  localparam int unsigned CLEAR_ALL = 512 * HS_GRANULES + 256;

  logic                                  clk;
  logic                                  rst_n;
  logic         [ NUM_CH-1:0]            enable;
  logic         [ NUM_CH-1:0]            ch_busy;
  hist_cfg_t    [ NUM_CH-1:0]            hcfg;
  hist_static_t [ NUM_CH-1:0]            hst;
  logic         [ NUM_CH-1:0]            take;
  logic         [ NUM_CH-1:0][SEQ_W-1:0] arm_seq;
  trig_pt_t     [NUM_ENG-1:0]            pt;
  // Each pipeline's beat is driven by one frame sender at a time
  trig_pt_t                              pt_drv  [NUM_ENG];

  always_comb begin
    for (int p = 0; p < NUM_ENG; p++) pt[p] = pt_drv[p];
  end
  logic                   hist_valid;
  logic                   hist_ready;
  rec_beat_t              hist;
  logic      [NUM_CH-1:0] hist_done;
  logic      [NUM_CH-1:0] geom_busy;
  logic      [NUM_CH-1:0] hist_busy;
  hist_evt_t [NUM_CH-1:0] evt;

  hth_persist dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_enable     (enable),
      .i_ch_busy    (ch_busy),
      .i_hist_cfg   (hcfg),
      .i_hist_static(hst),
      .i_hist_take  (take),
      .i_arm_seq    (arm_seq),
      .i_hist_pt    (pt),
      .o_hist_valid (hist_valid),
      .i_hist_ready (hist_ready),
      .o_hist       (hist),
      .i_hist_done  (hist_done),
      .o_geom_busy  (geom_busy),
      .o_hist_busy  (hist_busy),
      .o_evt        (evt)
  );

  // Model the unit's registered reset, which starts a clock after rst_n falls and ends two
  // clocks after it rises
  logic [1:0] reset_lag_r = '0;
  logic       unit_rst_n;
  always @(posedge clk) reset_lag_r <= rst_n ? {reset_lag_r[0], 1'b1} : 2'b00;
  assign unit_rst_n = reset_lag_r[1];

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  int unsigned cycle;
  int unsigned errors;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  task automatic fail(input string msg);
    errors++;
    if (errors < 30) begin
      $display("ERROR cycle %0d: %s", cycle, msg);
    end
  endtask

  function automatic bit seq_ge(logic [31:0] a, logic [31:0] b);
    logic [31:0] d;
    d = a - b;
    return !d[31];
  endfunction

  // Frames as the reference sees them
  class frame_c;
    int unsigned ch;
    int unsigned pipe;
    logic [31:0] seq;
    logic [63:0] ts;
    int unsigned log2n;
    int unsigned log2p;
    int unsigned first_cycle;
    bit final_mark;
    bit given;
    bit skip_seen;
    bit must_skip;
    bit may_skip;
    int unsigned period;
    int unsigned gen;
    int unsigned floor_v;
    int unsigned step;
    int unsigned log2r;
    int unsigned val[];
  endclass

  // Reference state of each channel
  hist_cfg_t          ref_cfg          [ NUM_CH];
  hist_cfg_t          held             [ NUM_CH];
  bit                 ref_pend_valid   [ NUM_CH];
  logic        [31:0] ref_pend_seq     [ NUM_CH];
  hist_cfg_t          ref_pend         [ NUM_CH];
  int unsigned        ref_pend_cycle   [ NUM_CH];
  bit                 ref_live         [ NUM_CH];
  int unsigned        ref_gen          [ NUM_CH];
  bit                 ref_have_last    [ NUM_CH];
  frame_c             ref_last         [ NUM_CH];
  frame_c             given_q          [ NUM_CH] [$];
  int unsigned        must_until       [ NUM_CH];
  int unsigned        clear_busy_until;
  int unsigned        period_from      [ NUM_CH] [$];
  int unsigned        period_val       [ NUM_CH] [$];
  int unsigned        may_until        [ NUM_CH];
  bit                 geo_wait         [ NUM_CH];
  logic        [31:0] geo_wait_seq     [ NUM_CH];
  int unsigned        exp_page         [ NUM_CH];
  int unsigned        prev_rec_end     [ NUM_CH];
  bit                 prev_rec_valid   [ NUM_CH];
  int unsigned        period_prev      [ NUM_CH];
  bit                 exp_busy         [ NUM_CH];
  int unsigned        exp_busy_from    [ NUM_CH];
  int unsigned        n_final_done     [ NUM_CH];
  int unsigned        n_freed          [ NUM_CH];
  int unsigned        n_finals         [ NUM_CH];
  int unsigned        n_records;
  int unsigned        n_frames;
  int unsigned        n_counted;
  int unsigned        n_skipped;
  int unsigned        n_room_skips;
  int unsigned        n_early;
  int unsigned        n_over_period;
  int unsigned        n_clear_changes;
  int unsigned        rec_starts       [ NUM_CH];
  int unsigned        geo_close_starts [ NUM_CH];
  bit                 overload;
  bit                 verbose;
  int unsigned        ready_pct;
  bit                 last_final       [ NUM_CH];

  // Monitor the points: a frame is given a page at its first beat
  frame_c             cur_frame        [NUM_ENG];
  int unsigned        cur_col          [NUM_ENG];

  function automatic bit geo_differs(frame_c a, frame_c b);
    return a.floor_v != b.floor_v || a.step != b.step || a.log2r != b.log2r || a.log2p != b.log2p;
  endfunction

  task automatic take_first(frame_c f);
    int unsigned ch;
    ch = f.ch;
    if (ref_pend_valid[ch] && seq_ge(f.seq, ref_pend_seq[ch])) begin
      if (ref_cfg[ch].en && !ref_pend[ch].en) begin
        frame_c m;
        m = new();
        m.final_mark = 1'b1;
        m.ch = ch;
        given_q[ch].push_back(m);
      end
      if (!ref_cfg[ch].en && ref_pend[ch].en) begin
        ref_have_last[ch] = 1'b0;
        exp_page[ch] = 0;
        prev_rec_valid[ch] = 1'b0;
      end
      ref_cfg[ch] = ref_pend[ch];
      ref_pend_valid[ch] = 1'b0;
      ref_pend_cycle[ch] = cycle;
      if (verbose)
        $display("cycle %0d: channel %0d applies its commit at frame %0d", cycle, ch, f.seq);
    end
    f.period = hcfg[ch].period;
    f.floor_v = ref_cfg[ch].floor;
    f.step = ref_cfg[ch].step;
    f.log2r = ref_cfg[ch].log2r;
    f.given = ref_live[ch] && ref_cfg[ch].en;
    if (!f.given) return;
    if ((1 << (f.log2p + f.log2r)) > 1024 * hst[ch].count) begin
      fail($sformatf("tb: frame of channel %0d does not fit its page", ch));
    end
    n_frames++;
    f.gen = ref_gen[ch];
    if (ref_have_last[ch] && geo_differs(f, ref_last[ch])) begin
      // A change that surely finds the pages being cleared, after an enable or while the page
      // closed by the last change has not started its readout, closes no page
      if (cycle <= must_until[ch] || (geo_wait[ch] && rec_starts[ch] == geo_close_starts[ch]))
      begin
        n_clear_changes++;
        f.must_skip = 1'b1;
      end else if (geo_wait[ch] || cycle <= may_until[ch]) begin
        fail("tb: geometry change while the pages may still be cleared");
      end else begin
        ref_gen[ch]++;
        f.gen = ref_gen[ch];
        f.must_skip = 1'b1;
        geo_wait[ch] = 1'b1;
        geo_wait_seq[ch] = ref_last[ch].seq;
        geo_close_starts[ch] = rec_starts[ch];
      end
    end
    f.may_skip = overload || f.must_skip || geo_wait[ch] || cycle <= may_until[ch];
    if (cycle <= must_until[ch]) begin
      f.must_skip = 1'b1;
    end
    ref_have_last[ch] = 1'b1;
    ref_last[ch] = f;
    given_q[ch].push_back(f);
  endtask

  always @(posedge clk) begin
    if (unit_rst_n) begin
      for (int p = 0; p < NUM_ENG; p++) begin
        if (pt[p].valid) begin
          if (cur_frame[p] == null) begin
            frame_c f;
            f = new();
            f.ch = pt[p].desc.ch;
            f.pipe = p;
            f.seq = pt[p].desc.seq;
            f.ts = pt[p].desc.ts;
            f.log2n = pt[p].desc.cfg.log2n;
            f.log2p = pt[p].desc.cfg.log2p;
            f.first_cycle = cycle;
            f.val = new[1 << f.log2p];
            cur_frame[p] = f;
            cur_col[p] = 0;
            take_first(f);
          end
          for (int i = 0; i < LANES; i++) begin
            if (cur_col[p] < cur_frame[p].val.size()) begin
              cur_frame[p].val[cur_col[p]] = pt[p].value[i];
            end
            cur_col[p]++;
          end
          if (pt[p].last) begin
            if (cur_col[p] != cur_frame[p].val.size()) begin
              fail($sformatf(
                   "tb: frame of %0d points sent with %0d", cur_frame[p].val.size(), cur_col[p]));
            end
            cur_frame[p] = null;
          end
        end
      end
    end
  end

  // Tie each skip event to the frame that started SKIP_LAT cycles before
  always @(posedge clk) begin
    if (unit_rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (evt[c].frame_skip) begin
          if (ref_last[c] == null || ref_last[c].first_cycle + SKIP_LAT != cycle ||
              ref_last[c].skip_seen) begin
            fail($sformatf("skip event of channel %0d with no frame %0d cycles before", c, SKIP_LAT
                 ));
          end else begin
            ref_last[c].skip_seen = 1'b1;
          end
        end
        if (evt[c].record_done || evt[c].record_drop) begin
          fail($sformatf("channel %0d: record events driven by the histogram unit", c));
        end
      end
    end
  end

  // DMA model: random ready, done pulses in record order
  rec_beat_t   rec_beats      [     $];
  int unsigned done_at        [     $];
  int unsigned done_ch        [     $];
  bit          done_fin       [     $];
  bit          rec_fin_pending[NUM_CH];

  always @(negedge clk) begin
    hist_ready <= ($urandom_range(99) < ready_pct);
  end

  always @(posedge clk) begin
    hist_done <= '0;
    if (!unit_rst_n) begin
      rec_beats.delete();
      done_at.delete();
      done_ch.delete();
      done_fin.delete();
    end else begin
      if (done_at.size() != 0 && done_at[0] <= cycle) begin
        hist_done[done_ch[0]] <= 1'b1;
        if (done_fin[0]) begin
          n_final_done[done_ch[0]]++;
        end
        void'(done_at.pop_front());
        void'(done_ch.pop_front());
        void'(done_fin.pop_front());
      end
      if (hist_valid && hist_ready) begin
        if (hist.first) rec_starts[hist.ch]++;
        rec_beats.push_back(hist);
        if (hist.last) begin
          int unsigned t;
          bit fin;
          check_record(fin);
          t = cycle + $urandom_range(1, 24);
          if (done_at.size() != 0 && t < done_at[$]) t = done_at[$];
          done_at.push_back(t);
          done_ch.push_back(hist.ch);
          done_fin.push_back(fin);
          rec_beats.delete();
        end
      end
    end
  end

  // Check a whole record against the reference
  task automatic check_record(output bit fin);
    rec_beat_t b0;
    logic [127:0] h[4];
    int unsigned nb;
    int unsigned ch;
    int unsigned log2w, w, r, log2r, step, floor_v, counted, skipped, page, period, given;
    int unsigned payload_beats;
    logic [31:0] first_seq, last_seq;
    logic [63:0] first_ts, last_ts;
    logic [15:0] flags;
    int unsigned cells[];
    frame_c fr[$];
    frame_c nxt;
    int unsigned n_cnt;
    bit early_exp;
    string id;

    fin = 1'b0;
    nb  = rec_beats.size();
    b0  = rec_beats[0];
    ch  = b0.ch;
    n_records++;
    id = $sformatf("record %0d of channel %0d", n_records, ch);
    if (nb < 4 || b0.beats != nb) begin
      fail($sformatf("%s: %0d beats, field says %0d", id, nb, b0.beats));
      return;
    end
    for (int k = 0; k < nb; k++) begin
      if (rec_beats[k].ch != ch || rec_beats[k].beats != b0.beats ||
          rec_beats[k].first != (k == 0) || rec_beats[k].last != (k == nb - 1)) begin
        fail($sformatf("%s: beat %0d has wrong ch, beats, first or last", id, k));
      end
    end
    for (int k = 0; k < 4; k++) h[k] = rec_beats[nb-4+k].data;
    log2w         = h[0][31:24];
    first_seq     = h[0][63:32];
    first_ts      = h[0][127:64];
    step          = h[1][7:0];
    log2r         = h[1][15:8];
    flags         = h[1][31:16];
    last_seq      = h[1][95:64];
    counted       = h[1][127:96];
    last_ts       = h[2][63:0];
    skipped       = h[2][95:64];
    floor_v       = h[2][111:96];
    w             = h[2][127:112];
    r             = h[3][15:0];
    period        = h[3][31:16];
    page          = h[3][39:32];
    payload_beats = nb - 4;
    given         = counted + skipped;
    if (verbose) begin
      $display(
          "cycle %0d: record of channel %0d page %0d, frames %0d to %0d, counted %0d skipped %0d, flags %0h, W %0d R %0d",
          cycle, ch, h[3][39:32], first_seq, last_seq, counted, skipped, flags, w, r);
    end
    if (h[0][7:0] != 8'd4 || h[0][15:8] != ch) fail($sformatf("%s: kind or channel", id));
    if (h[3][127:40] != '0) fail($sformatf("%s: reserved header bytes not zero", id));
    if (r != (1 << log2r)) fail($sformatf("%s: R %0d with log2(R) %0d", id, r, log2r));
    if (w != 0 && w != (1 << log2w)) fail($sformatf("%s: W %0d with log2(W) %0d", id, w, log2w));
    if (h[1][63:32] != 2 * w * r || payload_beats != w * r / 8) begin
      fail(
          $sformatf(
          "%s: payload %0d bytes in %0d beats for W %0d R %0d", id, h[1][63:32], payload_beats, w, r
          ));
      return;
    end

    // Take the frames given to this page
    for (int k = 0; k < given; k++) begin
      if (given_q[ch].size() == 0 || given_q[ch][0].final_mark) begin
        fail($sformatf("%s: %0d frames given, reference has %0d", id, given, k));
        return;
      end
      fr.push_back(given_q[ch].pop_front());
    end
    if (given != 0) begin
      if (fr[0].seq != first_seq || fr[0].ts != first_ts || fr[$].seq != last_seq ||
          fr[$].ts != last_ts || fr[$].log2n != h[0][23:16]) begin
        fail($sformatf(
             "%s: first %0d or last %0d frame differs from the reference (%0d, %0d)",
             id,
             first_seq,
             last_seq,
             fr[0].seq,
             fr[$].seq
             ));
      end
      if (w != (1 << fr[$].log2p))
        fail($sformatf("%s: W %0d for frames of %0d points", id, w, 1 << fr[$].log2p));
    end else if (first_seq != 0 || last_seq != 0 || first_ts != 0 || last_ts != 0) begin
      fail($sformatf("%s: empty record with nonzero sequence or time stamp", id));
    end

    // Count the frames and check each skip
    cells = new[w * r];
    n_cnt = 0;
    foreach (fr[k]) begin
      frame_c f;
      f = fr[k];
      if (!f.skip_seen) begin
        if (f.must_skip)
          fail($sformatf("%s: frame %0d counted while it must be skipped", id, f.seq));
        if (n_cnt == HFRAMES_MAX)
          fail($sformatf("%s: frame %0d counted past %0d", id, f.seq, HFRAMES_MAX));
        if (f.floor_v != floor_v || f.step != step || f.log2r != log2r || (1 << f.log2p) != w) begin
          fail($sformatf(
               "%s: counted frame %0d of another geometry (%0d %0d %0d %0d, header %0d %0d %0d %0d)",
               id,
               f.seq,
               f.floor_v,
               f.step,
               f.log2r,
               f.log2p,
               floor_v,
               step,
               log2r,
               log2w
               ));
        end else begin
          for (int j = 0; j < w; j++) begin
            int signed   d;
            int unsigned row;
            d   = int'(f.val[j]) - int'(floor_v);
            row = (d < 0) ? 0 : (d >>> step);
            if (row > r - 1) row = r - 1;
            cells[(r-1-row)*w+j]++;
          end
        end
        n_cnt++;
      end else begin
        if (!f.may_skip && n_cnt != HFRAMES_MAX) begin
          fail($sformatf("%s: frame %0d skipped without cause", id, f.seq));
        end
        if (overload) n_room_skips++;
      end
    end
    if (n_cnt != counted || given - n_cnt != skipped) begin
      fail($sformatf(
           "%s: counted %0d skipped %0d, reference %0d and %0d",
           id,
           counted,
           skipped,
           n_cnt,
           given - n_cnt
           ));
    end
    n_counted += counted;
    n_skipped += skipped;

    // Compare every cell
    for (int k = 0; k < payload_beats; k++) begin
      for (int i = 0; i < 8; i++) begin
        int unsigned got;
        got = rec_beats[k].data[16*i+:16];
        if (got != cells[8*k+i]) begin
          fail($sformatf(
               "%s: cell %0d (row %0d column %0d) is %0d, reference %0d",
               id,
               8 * k + i,
               r - 1 - (8 * k + i) / w,
               (8 * k + i) % w,
               got,
               cells[8*k+i]
               ));
        end
      end
    end

    // Find what closed the page
    if (given_q[ch].size() != 0 && given_q[ch][0].final_mark) begin
      fin = 1'b1;
      void'(given_q[ch].pop_front());
      n_finals[ch]++;
      if (!flags[FLAG_HIST_FINAL] || flags[FLAG_HIST_EARLY]) begin
        fail($sformatf("%s: final record flagged %0h", id, flags));
      end
      exp_page[ch] = 0;
    end else begin
      if (flags[FLAG_HIST_FINAL]) fail($sformatf("%s: flagged final", id));
      if (given_q[ch].size() == 0) begin
        fail($sformatf("%s: closed with no later frame", id));
      end else begin
        nxt = given_q[ch][0];
        if (given == 0 || nxt.gen != fr[$].gen) begin
          early_exp = given < period;
          if (flags[FLAG_HIST_EARLY] != early_exp) begin
            fail($sformatf(
                 "%s: early flag %0d after %0d frames of period %0d",
                 id,
                 flags[FLAG_HIST_EARLY],
                 given,
                 period
                 ));
          end
          if (early_exp) n_early++;
        end else begin
          if (flags[FLAG_HIST_EARLY]) fail($sformatf("%s: flagged early at a swap", id));
          if (given < nxt.period) begin
            fail($sformatf("%s: swapped after %0d frames, period %0d", id, given, nxt.period));
          end
          // A frame joins a page that has its period only while the other page is still out
          for (int k = 1; k < given; k++) begin
            if (k >= fr[k].period) begin
              if (k == fr[k].period) n_over_period++;
              if (!fr[k].may_skip && (!prev_rec_valid[ch] || prev_rec_end[ch] < fr[k].first_cycle))
              begin
                fail($sformatf(
                     "%s: frame %0d joined after %0d frames of period %0d while the other page was free",
                     id,
                     fr[k].seq,
                     k,
                     fr[k].period
                     ));
              end
            end
          end
        end
      end
    end
    begin
      bit ok;
      int unsigned since;
      ok = 1'b0;
      since = (given != 0) ? fr[$].first_cycle : 0;
      for (int k = 0; k < period_val[ch].size(); k++) begin
        if (period_val[ch][k] == period &&
            (k + 1 == period_val[ch].size() || period_from[ch][k+1] >= since)) begin
          ok = 1'b1;
        end
      end
      if (!ok) fail($sformatf("%s: period %0d was not in force", id, period));
    end
    if (page != exp_page[ch] && !fin) begin
      fail($sformatf("%s: page %0d, expected %0d", id, page, exp_page[ch]));
    end
    if (!fin) begin
      if (given != 0 && given_q[ch].size() != 0 && given_q[ch][0].gen != fr[$].gen) begin
        exp_page[ch] = 0;
      end else begin
        exp_page[ch] ^= 1;
      end
    end

    // Open the clearing window until the page closed by a geometry change is out
    if (geo_wait[ch] && given != 0 && fr[$].seq == geo_wait_seq[ch]) begin
      geo_wait[ch]  = 1'b0;
      may_until[ch] = cycle + 8;
    end
    prev_rec_valid[ch] = 1'b1;
    prev_rec_end[ch]   = cycle;
  endtask

  // A histogram that turns off ends when the channel has no frame left
  int unsigned quiet_cycles[NUM_CH];
  always @(posedge clk) begin
    if (unit_rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        quiet_cycles[c] = ch_busy[c] ? 0 : quiet_cycles[c] + 1;
        if (ref_pend_valid[c] && !ref_pend[c].en && quiet_cycles[c] >= 3 &&
            cycle > ref_pend_cycle[c]) begin
          if (ref_cfg[c].en) begin
            frame_c m;
            m = new();
            m.final_mark = 1'b1;
            m.ch = c;
            given_q[c].push_back(m);
          end
          ref_cfg[c] = ref_pend[c];
          ref_pend_valid[c] = 1'b0;
          ref_pend_cycle[c] = cycle;
        end
      end
    end
  end

  // Busy checks
  always @(posedge clk) begin
    if (unit_rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (evt[c].freed) begin
          n_freed[c]++;
          if (!exp_busy[c]) fail($sformatf("channel %0d freed while nothing was held", c));
          exp_busy[c] = 1'b0;
        end
        if (exp_busy[c] && cycle > exp_busy_from[c] + 2 && !hist_busy[c] && !evt[c].freed) begin
          fail($sformatf("channel %0d: HIST_BUSY low before its final record", c));
          exp_busy[c] = 1'b0;
        end
        if (!exp_busy[c] && hist_busy[c] && cycle > exp_busy_from[c] + 3) begin
          fail($sformatf("channel %0d: HIST_BUSY high with nothing held", c));
        end
        if (cycle > ref_pend_cycle[c] + 3 && geom_busy[c] != ref_pend_valid[c]) begin
          fail($sformatf(
               "channel %0d: geometry busy %0d, reference %0d", c, geom_busy[c], ref_pend_valid[c]
               ));
          ref_pend_cycle[c] = cycle;
        end
      end
    end
  end

  // Stimulus
  int unsigned        outstanding[ NUM_CH];
  bit                 ch_lock    [ NUM_CH];
  bit                 pipe_lock  [NUM_ENG];
  logic        [31:0] next_seq   [ NUM_CH];
  logic        [63:0] next_ts    [ NUM_CH];
  int unsigned        frame_log2p[ NUM_CH];
  int unsigned        frame_log2n[ NUM_CH];

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) ch_busy[c] = (outstanding[c] != 0);
  end

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // Values around the floor: 0 spread, 1 few rows, 2 extremes
  function automatic int unsigned pick_value(int unsigned ch, int unsigned mode, int unsigned j,
                                             int unsigned seed);
    int unsigned fl, span;
    fl   = ref_cfg[ch].floor;
    span = (1 << ref_cfg[ch].log2r) << ref_cfg[ch].step;
    case (mode)
      0: return (fl + $urandom_range(span + span / 4) - span / 8) & 16'hFFFF;
      1: return (fl + ((seed + j / 64) % 3) * (1 << ref_cfg[ch].step)) & 16'hFFFF;
      default: begin
        case ($urandom_range(
            5
        ))
          0: return 0;
          1: return 16'hFFFF;
          2: return (fl == 0) ? 0 : fl - 1;
          3: return fl;
          4: return (fl + span - 1) & 16'hFFFF;
          default: return (fl + span) & 16'hFFFF;
        endcase
      end
    endcase
  endfunction

  // Send one frame of the channel on a pipeline, with gaps of up to gap_max cycles between beats
  task automatic send_frame(int unsigned p, int unsigned ch, int unsigned mode,
                            int unsigned gap_max);
    int unsigned n;
    int unsigned seed;
    frame_desc_t desc;
    trig_pt_t beat;
    outstanding[ch]++;
    while (ch_lock[ch] || pipe_lock[p]) @(negedge clk);
    ch_lock[ch] = 1'b1;
    pipe_lock[p] = 1'b1;
    desc = '0;
    desc.ch = ch;
    desc.seq = next_seq[ch];
    desc.ts = next_ts[ch];
    desc.cfg.log2n = frame_log2n[ch];
    desc.cfg.log2p = frame_log2p[ch];
    next_seq[ch] += ($urandom_range(9) == 0) ? 2 : 1;
    next_ts[ch] += 64'd1000 + $urandom_range(5000);
    n = 1 << frame_log2p[ch];
    seed = $urandom;
    for (int b = 0; b < n / 8; b++) begin
      @(negedge clk);
      beat = '0;
      beat.valid = 1'b1;
      beat.ch = ch;
      beat.last = (b == n / 8 - 1);
      beat.live = '1;
      beat.desc = desc;
      for (int i = 0; i < LANES; i++) beat.value[i] = pick_value(ch, mode, 8 * b + i, seed);
      pt_drv[p] <= beat;
      if (gap_max != 0 && b != n / 8 - 1) begin
        int unsigned g;
        g = $urandom_range(gap_max);
        if (g != 0) begin
          @(negedge clk);
          pt_drv[p] <= '0;
          repeat (g - 1) @(negedge clk);
        end
      end
    end
    @(negedge clk);
    pt_drv[p] <= '0;
    ch_lock[ch]  = 1'b0;
    pipe_lock[p] = 1'b0;
    repeat (2) @(negedge clk);
    outstanding[ch]--;
  endtask

  // Admitted spacing of a pipeline's frames: S * (N/8 + 16) + 32 cycles from start to start
  function automatic int unsigned admitted_gap(int unsigned ch);
    int unsigned s;
    s = (frame_log2n[ch] + 1) / 2;
    return s * ((1 << frame_log2n[ch]) / 8 + 16) + 32;
  endfunction

  task automatic set_static(int unsigned ch, int unsigned base, int unsigned count);
    hst[ch] = '0;
    hst[ch].base = base;
    hst[ch].count = count;
  endtask

  task automatic enable_ch(int unsigned ch, bit en, int unsigned log2r, int unsigned step,
                           int unsigned floor_v, int unsigned period);
    @(negedge clk);
    hcfg[ch].en = en;
    hcfg[ch].log2r = log2r;
    hcfg[ch].step = step;
    hcfg[ch].floor = floor_v;
    period_prev[ch] = hcfg[ch].period;
    hcfg[ch].period = period;
    enable[ch] = 1'b1;
    next_seq[ch] = 0;
    @(posedge clk);
    ref_cfg[ch] = hcfg[ch];
    held[ch] = hcfg[ch];
    ref_pend_valid[ch] = 1'b0;
    ref_live[ch] = 1'b1;
    ref_have_last[ch] = 1'b0;
    ref_last[ch] = null;
    exp_page[ch] = 0;
    prev_rec_valid[ch] = 1'b0;
    geo_wait[ch] = 1'b0;
    period_from[ch].push_back(cycle);
    period_val[ch].push_back(period);
    if (en) open_clear(ch);
  endtask

  // The clearings run one after another, lowest channel first, so a clearing that still waits
  // can end as late as the last one requested
  task automatic open_clear(int unsigned ch);
    int unsigned start;
    start = (clear_busy_until > cycle) ? clear_busy_until : cycle;
    clear_busy_until = start + 512 * hst[ch].count + 8;
    must_until[ch] = cycle + 512 * hst[ch].count;
    for (int c = 0; c < NUM_CH; c++) begin
      if (c == ch || may_until[c] > cycle) may_until[c] = clear_busy_until + 16;
    end
  endtask

  // Disable, let the in-flight frames drain and expect the final record
  task automatic disable_ch(int unsigned ch);
    @(negedge clk);
    enable[ch] = 1'b0;
    @(posedge clk);
    if (ref_pend_valid[ch] ? ref_pend[ch].en : ref_cfg[ch].en) begin
      if (!exp_busy[ch]) begin
        exp_busy[ch] = 1'b1;
        exp_busy_from[ch] = cycle;
      end
    end
    wait (outstanding[ch] == 0);
    @(posedge clk);
    if (ref_pend_valid[ch] && ref_pend[ch].en && !ref_cfg[ch].en) begin
      ref_cfg[ch] = ref_pend[ch];
    end
    if (ref_cfg[ch].en || (ref_pend_valid[ch] && !ref_pend[ch].en)) begin
      frame_c m;
      m = new();
      m.final_mark = 1'b1;
      m.ch = ch;
      given_q[ch].push_back(m);
    end
    ref_pend_valid[ch] = 1'b0;
    ref_pend_cycle[ch] = cycle;
    ref_live[ch] = 1'b0;
    ref_cfg[ch].en = 1'b0;
  endtask

  // Commit a set whose first frame is the channel's next one, plus ahead frames
  task automatic commit(int unsigned ch, bit en, int unsigned log2r, int unsigned step,
                        int unsigned floor_v, int unsigned period, int unsigned ahead);
    hist_cfg_t n;
    hist_cfg_t r;
    bit changed;
    n = hcfg[ch];
    n.en = en;
    n.log2r = log2r;
    n.step = step;
    n.floor = floor_v;
    n.period = period;
    r = ref_pend_valid[ch] ? ref_pend[ch] : ref_cfg[ch];
    changed = 1'b0;
    // Hold the channel busy around the take, as the frame that takes a commit is open then
    outstanding[ch]++;
    @(negedge clk);
    period_prev[ch] = hcfg[ch].period;
    hcfg[ch] = n;
    take[ch] = 1'b1;
    arm_seq[ch] = next_seq[ch] + ahead;
    @(posedge clk);
    period_from[ch].push_back(cycle);
    period_val[ch].push_back(period);
    if (n.en != held[ch].en || n.log2r != held[ch].log2r || n.step != held[ch].step ||
        n.floor != held[ch].floor) begin
      held[ch] = n;
      changed = 1'b1;
      ref_pend_valid[ch] = 1'b1;
      ref_pend_seq[ch] = arm_seq[ch];
      ref_pend[ch] = n;
      ref_pend_cycle[ch] = cycle;
      if (verbose)
        $display("cycle %0d: channel %0d takes a commit from frame %0d", cycle, ch, arm_seq[ch]);
      if (n.en && !r.en) open_clear(ch);
      if (!n.en && r.en && !exp_busy[ch]) begin
        exp_busy[ch] = 1'b1;
        exp_busy_from[ch] = cycle;
      end
    end else begin
      ref_cfg[ch].period = n.period;
    end
    @(negedge clk);
    take[ch] = 1'b0;
    fork
      begin
        repeat (4) @(negedge clk);
        outstanding[ch]--;
      end
    join_none
    @(posedge clk);
    if (changed && !geom_busy[ch])
      fail($sformatf("channel %0d: geometry busy not raised after a take", ch));
  endtask

  task automatic wait_idle(int unsigned limit);
    int unsigned t0;
    t0 = cycle;
    forever begin
      bit idle;
      @(posedge clk);
      idle = (done_at.size() == 0) && !hist_valid;
      for (int c = 0; c < NUM_CH; c++) begin
        if (outstanding[c] != 0 || exp_busy[c]) idle = 0;
      end
      if (idle) begin
        wait_cycles(200);
        if (!hist_valid && done_at.size() == 0) break;
      end
      if (cycle - t0 > limit) begin
        fail($sformatf("not idle after %0d cycles", limit));
        break;
      end
    end
  endtask

  task automatic check_quiet_end();
    for (int c = 0; c < NUM_CH; c++) begin
      for (int k = 0; k < given_q[c].size(); k++) begin
        if (given_q[c][k].final_mark) fail($sformatf("channel %0d: final record missing", c));
      end
      if (n_freed[c] != n_finals[c]) begin
        fail($sformatf(
             "channel %0d: %0d finals and %0d HIST_FREE events", c, n_finals[c], n_freed[c]));
      end
    end
  endtask

  task automatic reset_all();
    rst_n  = 1'b0;
    enable = '0;
    take   = '0;
    for (int p = 0; p < NUM_ENG; p++) pt_drv[p] = '0;
    wait_cycles(4);
    for (int c = 0; c < NUM_CH; c++) begin
      given_q[c].delete();
      ref_live[c] = 1'b0;
      ref_cfg[c] = '0;
      ref_pend_valid[c] = 1'b0;
      ref_last[c] = null;
      ref_have_last[c] = 1'b0;
      exp_busy[c] = 1'b0;
      n_freed[c] = 0;
      n_finals[c] = 0;
      ref_pend_cycle[c] = cycle + 4;
      exp_busy_from[c] = cycle + 4;
    end
    for (int p = 0; p < NUM_ENG; p++) cur_frame[p] = null;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  // Directed cases
  task automatic test_one_ch();
    $display("case one_ch: one channel on one pipeline, period 4, final record");
    set_static(3, 4, 2);
    frame_log2p[3] = 6;
    frame_log2n[3] = 9;
    enable_ch(3, 1, 4, 4, 1000, 4);
    wait_cycles(600);
    for (int k = 0; k < 18; k++) begin
      send_frame(0, 3, k % 3, 0);
      wait_cycles((k < 6) ? 40 : 300);
    end
    disable_ch(3);
    wait_idle(20000);
  endtask

  // Count the clocks in which both pipelines update cells
  int unsigned both_updating;
  always @(posedge clk) begin
    if (unit_rst_n && |dut.upd_rd_en[1:0] && |dut.upd_rd_en[3:2]) both_updating++;
  end

  task automatic test_b2b();
    int unsigned both0;
    $display("case b2b: frames of one channel alternate pipelines and update together");
    both0 = both_updating;
    set_static(5, 0, 16);
    frame_log2p[5] = 10;
    frame_log2n[5] = 10;
    enable_ch(5, 1, 4, 2, 2000, 5);
    wait_cycles(512 * 16 + 100);
    for (int k = 0; k < 24; k++) begin
      fork
        send_frame(k % 2, 5, 1, 0);
      join_none
      wait_cycles(admitted_gap(5) / 2);
    end
    wait (outstanding[5] == 0);
    if (both_updating - both0 < 1000) begin
      fail($sformatf(
           "b2b: both pipelines updated together in only %0d clocks", both_updating - both0));
    end
    $display("b2b: both pipelines updated together in %0d clocks", both_updating - both0);
    frame_log2p[5] = 8;
    send_frame(0, 5, 1, 0);
    wait_cycles(18000);
    for (int k = 0; k < 24; k++) begin
      fork
        send_frame(k % 2, 5, 1, 0);
      join_none
      wait_cycles(60);
    end
    wait (outstanding[5] == 0);
    disable_ch(5);
    wait_idle(60000);
  endtask

  task automatic test_all_ch(int unsigned frames);
    $display("case all_ch: eight channels with their own geometry on both pipelines");
    for (int c = 0; c < NUM_CH; c++) begin
      int unsigned log2r, log2p;
      set_static(c, 4 * c, 4);
      log2r = $urandom_range(4, 8);
      log2p = $urandom_range(3, 10);
      while (log2p + log2r > 12) log2p--;
      frame_log2p[c] = log2p;
      frame_log2n[c] = (log2p < 6) ? 6 : log2p;
      enable_ch(c, 1, log2r, $urandom_range(0, 6), $urandom_range(0, 40000), $urandom_range(1, 6));
    end
    for (int k = 0; k < frames; k++) begin
      int unsigned c, p;
      c = $urandom_range(NUM_CH - 1);
      p = $urandom_range(NUM_ENG - 1);
      fork
        send_frame(p, c, $urandom_range(2), $urandom_range(1) ? 0 : 2);
      join_none
      wait_cycles(admitted_gap(c) / 2 + $urandom_range(30));
    end
    for (int c = 0; c < NUM_CH; c++) begin
      wait (outstanding[c] == 0);
      disable_ch(c);
    end
    wait_idle(200000);
  endtask

  task automatic test_period();
    $display("case period: slow DMA, pages held, and a commit of PERIOD alone");
    set_static(1, 10, 1);
    frame_log2p[1] = 6;
    frame_log2n[1] = 8;
    enable_ch(1, 1, 4, 3, 500, 2);
    wait_cycles(700);
    ready_pct = 3;
    for (int k = 0; k < 30; k++) begin
      send_frame($urandom_range(1), 1, 0, 1);
      wait_cycles(20);
    end
    ready_pct = 80;
    commit(1, 1, 4, 3, 500, 5, 0);
    for (int k = 0; k < 30; k++) begin
      send_frame($urandom_range(1), 1, 0, 1);
      wait_cycles(40);
    end
    disable_ch(1);
    wait_idle(40000);
  endtask

  task automatic test_page_full();
    $display("case page_full: frames back to back beyond the buffers, skipped whole");
    overload = 1'b1;
    for (int c = 0; c < 4; c++) begin
      set_static(c, 8 * c, 8);
      frame_log2p[c] = 9;
      frame_log2n[c] = 10;
      enable_ch(c, 1, 4, 4, 3000, 3);
    end
    wait_cycles(CLEAR_ALL);
    for (int k = 0; k < 40; k++) begin
      fork
        send_frame(k % 2, (k / 2) % 4, 0, 0);
      join_none
      wait_cycles(64);
    end
    for (int c = 0; c < 4; c++) begin
      wait (outstanding[c] == 0);
      disable_ch(c);
    end
    wait_idle(100000);
    if (n_room_skips == 0) fail("page_full: no frame was skipped for room");
    overload = 1'b0;
  endtask

  task automatic test_geom();
    $display("case geom: geometry commits, LOG2P change, histogram off and on");
    set_static(2, 12, 16);
    frame_log2p[2] = 7;
    frame_log2n[2] = 9;
    enable_ch(2, 1, 5, 3, 4000, 6);
    wait_cycles(512 * 16 + 100);
    for (int k = 0; k < 9; k++) begin
      send_frame(k % 2, 2, 0, 0);
      wait_cycles(30);
    end
    commit(2, 1, 5, 4, 4100, 6, 2);
    for (int k = 0; k < 4; k++) begin
      send_frame(k % 2, 2, 0, 0);
      wait_cycles(30);
    end
    wait_cycles(6000);
    for (int k = 0; k < 8; k++) begin
      send_frame(k % 2, 2, 0, 0);
      wait_cycles(30);
    end
    frame_log2p[2] = 8;
    for (int k = 0; k < 3; k++) begin
      send_frame(k % 2, 2, 0, 0);
      wait_cycles(30);
    end
    wait_cycles(6000);
    for (int k = 0; k < 14; k++) begin
      send_frame(k % 2, 2, 2, 0);
      wait_cycles(30);
    end
    commit(2, 0, 5, 4, 4100, 6, 1);
    for (int k = 0; k < 4; k++) begin
      send_frame(k % 2, 2, 0, 0);
      wait_cycles(30);
    end
    wait_cycles(3000);
    commit(2, 0, 5, 5, 4200, 6, 0);
    wait_cycles(20);
    if (geom_busy[2]) fail("geom: geometry busy held for a histogram that stays off");
    wait (!exp_busy[2]);
    commit(2, 1, 6, 2, 3900, 3, 1);
    for (int k = 0; k < 12; k++) begin
      send_frame(k % 2, 2, 0, 0);
      wait_cycles(900);
    end
    commit(2, 0, 6, 2, 3900, 3, 0);
    wait_cycles(3000);
    disable_ch(2);
    wait_idle(40000);
  endtask

  task automatic test_enable_clear();
    $display("case enable_clear: frames during the clearing, re-enable over old counts");
    set_static(0, 16, 16);
    frame_log2p[0] = 6;
    frame_log2n[0] = 9;
    for (int rep = 0; rep < 3; rep++) begin
      enable_ch(0, 1, 6 + rep, 1, 1000 + 200 * rep, 3);
      for (int k = 0; k < 20; k++) begin
        send_frame(k % 2, 0, 0, 0);
        wait_cycles(300);
      end
      disable_ch(0);
      wait (!exp_busy[0]);
      wait_cycles(5);
    end
    wait_idle(40000);
  endtask

  // Change the geometry while the pages are cleared after the enable, and change W while they
  // are cleared after a geometry change, before the closed page's readout starts. Neither
  // change closes a page, and the frames that follow count with the newest geometry.
  task automatic test_geom_clear();
    int unsigned changes0;
    int unsigned records0;
    $display("case geom_clear: geometry changes while the pages are being cleared");
    changes0 = n_clear_changes;
    set_static(1, 40, 8);
    frame_log2p[1] = 7;
    frame_log2n[1] = 9;
    enable_ch(1, 1, 5, 3, 4000, 4);
    for (int k = 0; k < 3; k++) begin
      send_frame(k % 2, 1, 0, 0);
      wait_cycles(100);
    end
    commit(1, 1, 6, 2, 3900, 4, 0);
    for (int k = 0; k < 4; k++) begin
      send_frame(k % 2, 1, 0, 0);
      wait_cycles(100);
    end
    if (n_clear_changes == changes0) fail("geom_clear: no change reached the clearing");
    wait_cycles(512 * 8 + 100);
    records0 = n_records;
    for (int k = 0; k < 10; k++) begin
      send_frame(k % 2, 1, 1, 0);
      wait_cycles(600);
    end
    if (n_records == records0) fail("geom_clear: no record of the new geometry");

    // Close a page with a new geometry, then change W before its readout starts
    wait_idle(40000);
    ready_pct = 30;
    changes0 = n_clear_changes;
    commit(1, 1, 5, 4, 4100, 4, 0);
    send_frame(0, 1, 0, 0);
    frame_log2p[1] = 8;
    send_frame(1, 1, 0, 0);
    if (n_clear_changes == changes0) fail("geom_clear: no W change reached the clearing");
    ready_pct = 90;
    wait_cycles(6000);
    for (int k = 0; k < 10; k++) begin
      send_frame(k % 2, 1, 2, 0);
      wait_cycles(900);
    end
    disable_ch(1);
    wait_idle(60000);
  endtask

  task automatic test_reset_mid();
    $display("case reset_mid: reset during a readout, then a clean histogram");
    set_static(4, 0, 32);
    frame_log2p[4] = 10;
    frame_log2n[4] = 10;
    enable_ch(4, 1, 5, 5, 0, 2);
    wait_cycles(512 * 32 + 50);
    ready_pct = 20;
    for (int k = 0; k < 3; k++) begin
      send_frame(k % 2, 4, 0, 0);
      wait_cycles(900);
    end
    wait (hist_valid);
    wait_cycles(300);
    reset_all();
    ready_pct = 90;
    enable_ch(4, 1, 5, 5, 0, 2);
    for (int k = 0; k < 8; k++) begin
      send_frame(k % 2, 4, 0, 0);
      wait_cycles(900);
    end
    disable_ch(4);
    wait_idle(80000);
  endtask

  // Count the clocks in which channel 6 closes a page as its other page's readout ends
  int unsigned close_at_done;
  always @(posedge clk) begin
    if (unit_rst_n && dut.g_ch[6].u_chan.close && dut.job_done[6]) close_at_done++;
  end

  // Close the page being filled by a geometry change in the cycle in which the other page's
  // sweep ends. The frame's arrival is swept over the last cycles of the sweep, one cycle a round.
  task automatic test_close_at_done();
    int unsigned met0;
    int unsigned records0;
    $display("case close_at_done: a geometry change closes a page as the other page's sweep ends");
    met0 = close_at_done;
    ready_pct = 100;
    set_static(6, 0, 1);
    frame_log2p[6] = 4;
    frame_log2n[6] = 6;
    for (int d = 0; d < 16; d++) begin
      records0 = n_records;
      enable_ch(6, 1, 4, 2, 1000, 2);
      wait_cycles(512 + 100);

      // Read both pages once, then close page 0 again
      for (int k = 0; k < 6; k++) begin
        send_frame(0, 6, 0, 0);
        wait_cycles(400);
      end
      send_frame(0, 6, 0, 0);
      commit(6, 1, 5, 2, 1000, 2, 0);

      // Send the first frame of the new geometry d cycles into the last revolution
      wait (dut.u_rdout.run_r && dut.u_rdout.left_r == 1 && dut.u_rdout.ch_r == 6);
      repeat (d) @(posedge clk);
      send_frame(1, 6, 0, 0);
      wait_cycles(400);
      disable_ch(6);
      wait_idle(20000);

      // Expect every given frame in a record: three by period, the closed page and the final
      if (given_q[6].size() != 0) begin
        fail($sformatf(
             "close_at_done: round %0d left %0d frames out of every record", d, given_q[6].size()));
        given_q[6].delete();
      end
      if (n_records - records0 != 5) begin
        fail($sformatf(
             "close_at_done: round %0d gave %0d records, expected 5", d, n_records - records0));
      end
    end
    $display("close_at_done: %0d rounds met the close at the end of a sweep", close_at_done - met0);
    if (close_at_done == met0) begin
      fail("close_at_done: no round closed a page in the cycle in which a sweep ended");
    end
    ready_pct = 80;
  endtask

  task automatic test_ready_stall();
    $display("case ready_stall: long ready stalls on large records");
    set_static(6, 0, 16);
    frame_log2p[6] = 10;
    frame_log2n[6] = 11;
    enable_ch(6, 1, 4, 6, 200, 1);
    wait_cycles(512 * 16 + 50);
    fork
      begin
        repeat (60) begin
          ready_pct = 0;
          wait_cycles($urandom_range(50, 400));
          ready_pct = 100;
          wait_cycles($urandom_range(1, 30));
        end
        ready_pct = 100;
      end
      for (int k = 0; k < 10; k++) begin
        send_frame(k % 2, 6, 2, 3);
        wait_cycles(admitted_gap(6) / 2);
      end
    join
    disable_ch(6);
    wait_idle(100000);
  endtask

  // A page that reaches 65,535 counted frames while the other page is held skips the rest
  task automatic test_cap();
    $display("case cap: 65,535 counted frames on a page while the other page is held");
    set_static(3, 30, 1);
    frame_log2p[3] = 3;
    frame_log2n[3] = 6;
    enable_ch(3, 1, 4, 0, 100, HFRAMES_MAX);
    wait_cycles(600);
    for (int k = 0; k < HFRAMES_MAX; k++) begin
      send_frame(k % 2, 3, 1, 0);
      wait_cycles(6);
    end
    ready_pct = 0;
    for (int k = 0; k < HFRAMES_MAX + 3; k++) begin
      send_frame(k % 2, 3, 1, 0);
      wait_cycles(6);
      if (k % 16384 == 0) $display("cycle %0d: %0d frames on the second page", cycle, k);
    end
    if (!hist_busy[3] && dut.g_ch[3].u_chan.page_busy_r != 2'b01) begin
      fail("cap: first page not held by the stalled readout");
    end
    ready_pct = 100;
    wait_cycles(2000);
    send_frame(0, 3, 1, 0);
    wait_cycles(200);
    disable_ch(3);
    wait_idle(40000);
  endtask

  // Throughput of the update lanes, the readout and the clearing
  int unsigned rate_cycles;
  int unsigned rate_points;
  task automatic test_rate();
    int unsigned t0, t1, d0, d1, cells, beats0, beats1;
    $display("case rate: points a clock per pipeline, sweep and clearing rates");
    set_static(7, 0, 32);
    frame_log2p[7] = 10;
    frame_log2n[7] = 10;
    overload = 1'b1;
    ready_pct = 100;
    enable_ch(7, 1, 5, 2, 0, 8);
    wait (dut.u_clear.o_busy);
    t0 = cycle;
    wait (!dut.u_clear.o_busy);
    t1 = cycle;
    $display(
        "RESULT persist_clear_rate %0.2f cells a clock, 65536 cells in %0d cycles (target at least 4)",
        65536.0 / (t1 - t0), t1 - t0);
    if (65536.0 / (t1 - t0) < 4.0) fail("clearing below four cells a clock");
    wait_cycles(10);
    fork
      for (int k = 0; k < 8; k++) send_frame(0, 7, 0, 0);
    join_none
    wait_cycles(200);
    d0 = dut.g_pipe[0].g_lane[0].u_lane.o_done_ent + dut.g_pipe[0].g_lane[1].u_lane.o_done_ent;
    t0 = cycle;
    wait_cycles(1000);
    d1 = dut.g_pipe[0].g_lane[0].u_lane.o_done_ent + dut.g_pipe[0].g_lane[1].u_lane.o_done_ent;
    t1 = cycle;
    $display("RESULT persist_update_rate %0.2f points a clock on one pipeline (target at least 2)",
             real'((d1 - d0) % 4096) / (t1 - t0));
    if (real'((d1 - d0) % 4096) / (t1 - t0) < 2.0) fail("update below two points a clock");
    wait (outstanding[7] == 0);
    disable_ch(7);
    // Time the sweep of the last record from its first payload beat
    cells = 0;
    beats0 = 0;
    t0 = 0;
    t1 = 0;
    forever begin
      @(posedge clk);
      if (hist_valid && hist_ready) begin
        cells++;
        if (hist.first) begin
          t0 = cycle;
          beats0 = hist.beats;
          cells = 1;
        end
        if (cells == beats0 - 4) t1 = cycle;
        if (hist.last && beats0 > 1000) break;
      end
    end
    $display(
        "RESULT persist_sweep_rate %0.2f cells a clock over the payload of a record of %0d beats (target at least 2)",
        real'(8 * (beats0 - 5)) / (t1 - t0), beats0);
    if (real'(8 * (beats0 - 5)) / (t1 - t0) < 2.0) fail("sweep below two cells a clock");
    wait_idle(100000);
    overload = 1'b0;
  endtask

  // Random traffic with mode changes on every channel
  task automatic test_random(int unsigned rounds);
    $display("case random: %0d rounds of frames, commits, disables and enables", rounds);
    for (int c = 0; c < NUM_CH; c++) begin
      set_static(c, 4 * c, 4);
    end
    for (int rnd = 0; rnd < rounds; rnd++) begin
      int unsigned nch;
      bit [NUM_CH-1:0] act;
      act = '0;
      nch = $urandom_range(1, NUM_CH);
      for (int c = 0; c < NUM_CH; c++) begin
        if ($urandom_range(NUM_CH - 1) < nch) begin
          int unsigned log2r, log2p;
          act[c] = 1'b1;
          log2r  = $urandom_range(4, 8);
          log2p  = $urandom_range(3, 10);
          while (log2p + log2r > 12) log2p--;
          frame_log2p[c] = log2p;
          frame_log2n[c] = $urandom_range((log2p < 6) ? 6 : log2p, 11);
          ready_pct = $urandom_range(20, 100);
          enable_ch(c, $urandom_range(3) != 0, log2r, $urandom_range(0, 8), $urandom_range(0, 65535
                    ), $urandom_range(1, 5));
        end
      end
      wait_cycles($urandom_range(0, 3000));
      for (int k = 0; k < 150; k++) begin
        int unsigned c;
        c = $urandom_range(NUM_CH - 1);
        if (act[c]) begin
          fork
            send_frame($urandom_range(1), c, $urandom_range(2), $urandom_range(1) ? 0 : 3);
          join_none
          wait_cycles(admitted_gap(c) / 2 + $urandom_range(20));
          if ($urandom_range(
                  15
              ) == 0 && !geom_busy[c] && !geo_wait[c] && cycle > may_until[c] && !exp_busy[c] &&
                  (ref_pend_valid[c] ? ref_pend[c].en : ref_cfg[c].en)) begin
            commit(c, 1, ref_cfg[c].log2r, ref_cfg[c].step, $urandom_range(0, 65535),
                   $urandom_range(1, 5), $urandom_range(0, 2));
          end else if ($urandom_range(15) == 0 && !geom_busy[c] && !exp_busy[c]) begin
            commit(c, !ref_cfg[c].en, ref_cfg[c].log2r, ref_cfg[c].step, ref_cfg[c].floor,
                   ref_cfg[c].period, $urandom_range(0, 2));
          end
        end
      end
      for (int c = 0; c < NUM_CH; c++) begin
        if (act[c]) begin
          wait (outstanding[c] == 0);
          disable_ch(c);
        end
      end
      wait_idle(300000);
    end
  endtask

  initial begin
    string name;
    rst_n  = 1'b0;
    enable = '0;
    take   = '0;
    for (int p = 0; p < NUM_ENG; p++) pt_drv[p] = '0;
    hcfg = '0;
    hst = '0;
    arm_seq = '0;
    ready_pct = 80;
    overload = 1'b0;
    clear_busy_until = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      outstanding[c] = 0;
      ch_lock[c] = 0;
      next_seq[c] = 0;
      next_ts[c] = 64'h1_0000_0000 * c;
      must_until[c] = 0;
      may_until[c] = 0;
      n_final_done[c] = 0;
    end
    for (int p = 0; p < NUM_ENG; p++) pipe_lock[p] = 0;
    if (!$value$plusargs("case=%s", name)) name = "directed";
    verbose = $test$plusargs("verbose");
    reset_all();
    wait_cycles(5);
    if (name == "directed" || name == "one_ch") test_one_ch();
    if (name == "directed" || name == "b2b") test_b2b();
    if (name == "directed" || name == "period") test_period();
    if (name == "directed" || name == "geom") test_geom();
    if (name == "directed" || name == "enable_clear") test_enable_clear();
    if (name == "directed" || name == "page_full") test_page_full();
    if (name == "directed" || name == "ready_stall") test_ready_stall();
    if (name == "directed" || name == "all_ch") test_all_ch(300);
    if (name == "directed" || name == "reset_mid") test_reset_mid();
    if (name == "directed" || name == "close_at_done") test_close_at_done();
    if (name == "directed" || name == "geom_clear") test_geom_clear();
    if (name == "rate") test_rate();
    if (name == "cap") test_cap();
    if (name == "random") test_random(12);
    check_quiet_end();
    $display(
        "records %0d, frames %0d, counted %0d, skipped %0d (room %0d), early %0d, past period %0d",
        n_records, n_frames, n_counted, n_skipped, n_room_skips, n_early, n_over_period);
    if (n_records == 0) fail("no record checked");
    if (errors == 0)
      $display("TEST PASSED persist %s: %0d records checked cell by cell", name, n_records);
    else $display("TEST FAILED persist %s: %0d errors", name, errors);
    $finish;
  end

  // Hold assertions off for the first clocks of the power-up reset. The unit's registered
  // reset distribution starts from a random value, so before the port reset reaches it an
  // assertion sees the unit's random state.
  initial begin
    $assertoff;
    repeat (4) @(posedge clk);
    $asserton;
  end

endmodule
