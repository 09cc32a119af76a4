// Detector and trigger testbench

module tb_detect;
  import hth_pkg::*;

  localparam int unsigned WATCHDOG = 4_000_000;
  localparam int unsigned SINK_CAP = 700;

  logic                                     clk;
  logic                                     rst_n;

  static_cfg_t [ NUM_CH-1:0]                scfg;
  logic        [NUM_ENG-1:0]                ul_valid;
  logic        [NUM_ENG-1:0]                ul_ready;
  cplx_t       [NUM_ENG-1:0][    LANES-1:0] ul_row;
  logic        [NUM_ENG-1:0]                ul_first;
  logic        [NUM_ENG-1:0]                ul_last;
  ul_info_t    [NUM_ENG-1:0]                ul_info;
  trig_pt_t    [NUM_ENG-1:0]                trig_pt;
  trig_res_t   [NUM_ENG-1:0]                trig_res;
  logic        [NUM_ENG-1:0]                rec_valid;
  logic        [NUM_ENG-1:0]                rec_ready;
  rec_beat_t   [NUM_ENG-1:0]                rec;
  logic        [NUM_ENG-1:0][REC_BEATS_W:0] fifo_free;
  logic                                     mask_wr_valid;
  logic                                     mask_wr_ready;
  mask_wr_t                                 mask_wr;
  logic        [ NUM_CH-1:0]                rearm;
  logic        [ NUM_CH-1:0][  SEQ_W-1:0]   arm_seq;
  logic        [ NUM_CH-1:0]                fired;
  ch_evt_t     [ NUM_CH-1:0]                trig_evt;
  logic        [ NUM_CH-1:0]                busy;
  logic                                     cap_job_valid;
  cap_job_t                                 cap_job;
  logic        [ NUM_CH-1:0]                decided;
  logic        [ NUM_CH-1:0]                cap_active;
  logic        [ NUM_CH-1:0]                cap_end;

  trig_pt_t [NUM_ENG-1:0] hist_pt;
  int unsigned hist_beats[NUM_ENG];
  int unsigned n_hist_frames;
  int unsigned n_hist_armed_beats;

  hth_detect dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_static_cfg   (scfg),
      .i_ul_valid     (ul_valid),
      .o_ul_ready     (ul_ready),
      .i_ul_row       (ul_row),
      .i_ul_first     (ul_first),
      .i_ul_last      (ul_last),
      .i_ul_info      (ul_info),
      .o_trig_pt      (trig_pt),
      .i_trig_res     (trig_res),
      .o_hist_pt      (hist_pt),
      .o_rec_valid    (rec_valid),
      .i_rec_ready    (rec_ready),
      .o_rec          (rec),
      .i_fifo_free    (fifo_free),
      .i_mask_wr_valid(mask_wr_valid),
      .o_mask_wr_ready(mask_wr_ready),
      .i_mask_wr      (mask_wr),
      .o_busy         (busy)
  );

  hth_trigger u_trigger (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_trig_pt      (trig_pt),
      .o_trig_res     (trig_res),
      .i_rearm        (rearm),
      .i_arm_seq      (arm_seq),
      .o_fired        (fired),
      .o_cap_job_valid(cap_job_valid),
      .i_cap_job_ready(1'b1),
      .o_cap_job      (cap_job),
      .o_decided      (decided),
      .o_cap_active   (cap_active),
      .i_cap_end      (cap_end),
      .o_evt          (trig_evt)
  );

  // End every capture a cycle after it starts
  always @(posedge clk) cap_end <= unit_rst_n ? (cap_active & ~cap_end) : '0;

  // Clock and watchdog
  // Check the histogram points: every trace frame, P/8 beats, the trigger's values when armed
  always @(posedge clk) begin
    if (unit_rst_n) begin
      for (int p = 0; p < NUM_ENG; p++) begin
        if (hist_pt[p].valid) begin
          if (hist_pt[p].desc.cfg.out_raw) fail($sformatf("pipeline %0d sent histogram points of a raw frame", p));
          if (hist_pt[p].live != '1) fail($sformatf("pipeline %0d histogram beat with idle lanes", p));
          hist_beats[p]++;
          if (hist_pt[p].last) begin
            if (hist_beats[p] != (1 << hist_pt[p].desc.cfg.log2p) / 8)
              fail($sformatf("pipeline %0d histogram frame seq %0d: %0d beats, expected %0d", p,
                             hist_pt[p].desc.seq, hist_beats[p], (1 << hist_pt[p].desc.cfg.log2p) / 8));
            hist_beats[p] = 0;
            n_hist_frames++;
          end
        end
        if (trig_pt[p].valid) begin
          n_hist_armed_beats++;
          if (!hist_pt[p].valid || hist_pt[p].value != trig_pt[p].value ||
              hist_pt[p].last != trig_pt[p].last || hist_pt[p].desc != trig_pt[p].desc)
            fail($sformatf("pipeline %0d histogram beat differs from the trigger beat", p));
        end
      end
    end else begin
      hist_beats = '{default: 0};
    end
  end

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
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // Reference arithmetic from the specification
  int unsigned logt_ref[1024];
  bit check_peaks;

  function automatic int unsigned log_ref(int signed re, int signed im, int signed bexp);
    longint unsigned p;
    int e, f, oct;
    longint signed term;
    p = longint'(re) * longint'(re) + longint'(im) * longint'(im);
    if (p == 0) return 0;
    e = 0;
    while ((p >> (e + 1)) != 0) e++;
    if (e >= 10) f = int'((p >> (e - 10)) - 1024);
    else f = int'((p << (10 - e)) - 1024);
    oct  = e + 2 * bexp;
    term = (longint'(oct) * 49321 + 128) >>> 8;
    return int'((term + logt_ref[f]) & 32'hFFFF);
  endfunction

  // Expected records and model state
  typedef logic [AXI_DATA_W-1:0] beat_t;
  typedef cplx_t bins_t[];

  typedef struct {
    int unsigned ch;
    int unsigned log2n;
    int unsigned log2p;
    bit raw;
    bit arm;
    bit restart;
    bit disc;
    int signed bexp;
    int unsigned seq;
    longint unsigned ts;
    det_mode_e det;
    trace_mode_e mode;
    int unsigned avg_shift;
    int unsigned hop;
    int unsigned win_table;
    int unsigned zset;
  } frame_t;

  typedef struct {
    int unsigned ch;
    int unsigned seq;
    beat_t beats[$];
  } exp_rec_t;

  int unsigned model_state  [      NUM_CH] [4096];
  int unsigned mask_ref     [TRACE_POINTS];
  int unsigned seq_next     [      NUM_CH];
  int unsigned seq_started  [      NUM_CH];
  int unsigned seq_offered  [      NUM_CH];
  bit          early_offers;
  int unsigned blk_count    [      NUM_CH];
  int unsigned blk_flags    [      NUM_CH];
  int unsigned n_carried;
  bit          fired_ref    [      NUM_CH];
  int unsigned trig_expected[      NUM_CH];
  int unsigned trig_seen    [      NUM_CH];
  frame_t      ch_cfg       [      NUM_CH];
  bit          ch_used      [      NUM_CH];
  exp_rec_t    expect_q     [     NUM_ENG] [   $];
  int unsigned tr_size      [      NUM_CH];
  int unsigned n_frames;
  int unsigned n_records;
  int unsigned n_hits;
  int unsigned n_fires;
  int unsigned n_det        [           3];
  int unsigned n_mode       [           5];
  int unsigned n_log2d      [          11];
  int unsigned n_raw;
  int unsigned d_next;

  // Re-arm channels at their next frames. Drive the pulse and its points from a falling edge,
  // because a frame picked in the time step of the sampling edge would move a point first.
  task automatic rearm_channels(logic [NUM_CH-1:0] channels);
    @(negedge clk);
    rearm = channels;
    for (int c = 0; c < NUM_CH; c++) arm_seq[c] = SEQ_W'(seq_next[c]);
    @(negedge clk);
    rearm = '0;
    for (int c = 0; c < NUM_CH; c++) if (channels[c]) fired_ref[c] = 0;
  endtask

  // Pick the next frame of a channel; a change of N, P, detector or mode restarts the trace
  function automatic frame_t pick_frame(int unsigned ch);
    frame_t f;
    f = ch_cfg[ch];
    if (!ch_used[ch] || ($urandom % 6) == 0) begin
      int unsigned max_p;
      f.raw = ($urandom % 8) == 0;
      // Decimation factors in rotation, small frames preferred
      begin
        int unsigned d, lo, hi, top;
        d = d_next % 10;
        d_next++;
        max_p = (tr_size[ch] >= 4096) ? 12 : 9;
        lo = (d + 3 > 6) ? d + 3 : 6;
        hi = (d + max_p < 12) ? d + max_p : 12;
        top = (($urandom % 8) == 0 || lo + 2 > hi) ? hi : lo + 2;
        f.log2n = lo + ($urandom % (top - lo + 1));
        f.log2p = f.log2n - d;
      end
      f.det = det_mode_e'($urandom % 3);
      f.mode = trace_mode_e'(($urandom % 5 < 3) ? ($urandom % 5) : 0);
      f.avg_shift = (f.mode == TRACE_BLOCK) ? ($urandom % 3) : ($urandom % 9);
      f.arm = ($urandom % 2);
      f.hop = 1 << f.log2n;
      f.win_table = $urandom % 4;
      f.restart = !ch_used[ch] || f.log2n != ch_cfg[ch].log2n || f.log2p != ch_cfg[ch].log2p ||
          f.det != ch_cfg[ch].det || f.mode != ch_cfg[ch].mode || f.raw != ch_cfg[ch].raw;
      // Zoom set in byte 30, on for a third of the sets
      f.zset = (f.zset & 32'hFF00) |
          ((($urandom % 3) == 0) ? ((($urandom % 8) << 5) | (($urandom % 16) << 1) | 1) : 0);
    end else begin
      f.restart = ($urandom % 20) == 0;
    end
    // Count restarts in byte 31, which wraps
    if (f.restart) f.zset = (f.zset & 32'h00FF) | (((f.zset >> 8) + 1) % 256) << 8;
    f.ch   = ch;
    f.disc = ($urandom % 10) == 0;
    f.bexp = 8 + ($urandom % 8);
    f.seq  = seq_next[ch];
    f.ts   = {$urandom, $urandom};
    seq_next[ch]++;
    ch_cfg[ch]  = f;
    ch_used[ch] = 1'b1;
    return f;
  endfunction

  function automatic int unsigned frame_flags(frame_t f, bit hit, bit fire);
    return (f.disc ? 1 : 0) | (hit ? 2 : 0) | ((f.restart && !f.raw) ? 4 : 0) | (fire ? 8 : 0);
  endfunction

  // A block-average record carries the OR of the flags of its block's frames in prior
  function automatic beat_t header_beat(frame_t f, int unsigned b, bit hit, bit fire,
                                        int unsigned prior, int unsigned pk_idx[8],
                                        int unsigned pk_val[8]);
    logic [7:0] bytes[16];
    int unsigned payload;
    int unsigned flags;
    beat_t beat;
    for (int i = 0; i < 16; i++) bytes[i] = 8'd0;
    payload = f.raw ? 8 * (1 << f.log2n) : 2 * (1 << f.log2p);
    flags   = frame_flags(f, hit, fire) | prior;
    case (b)
      0: begin
        bytes[0] = f.raw ? 8'd2 : 8'd1;
        bytes[1] = 8'(f.ch);
        bytes[2] = 8'(f.log2n);
        bytes[3] = f.raw ? 8'd0 : 8'(f.log2p);
        for (int i = 0; i < 4; i++) bytes[4+i] = 8'(f.seq >> (8 * i));
        for (int i = 0; i < 8; i++) bytes[8+i] = 8'(f.ts >> (8 * i));
      end
      1: begin
        bytes[0] = 8'(f.bexp);
        bytes[1] = (f.bexp < 0) ? 8'hFF : 8'h00;
        bytes[2] = 8'(flags);
        bytes[3] = 8'(flags >> 8);
        for (int i = 0; i < 4; i++) bytes[4+i] = 8'(payload >> (8 * i));
        bytes[8]  = 8'(f.det);
        bytes[9]  = 8'(f.mode);
        bytes[10] = 8'(f.avg_shift);
        bytes[11] = 8'(f.win_table);
        bytes[12] = 8'(f.hop);
        bytes[13] = 8'(f.hop >> 8);
        bytes[14] = 8'(f.zset);
        bytes[15] = 8'(f.zset >> 8);
      end
      default: begin
        for (int e = 0; e < 4; e++) begin
          int unsigned k;
          k = (b - 2) * 4 + e;
          bytes[4*e+0] = 8'(pk_idx[k]);
          bytes[4*e+1] = 8'(pk_idx[k] >> 8);
          bytes[4*e+2] = 8'(pk_val[k]);
          bytes[4*e+3] = 8'(pk_val[k] >> 8);
        end
      end
    endcase
    for (int i = 0; i < 16; i++) beat[8*i+:8] = bytes[i];
    return beat;
  endfunction

  // Model one frame: fbins, log, decimation, trace update, trigger, record
  task automatic model_frame(input frame_t f, input bins_t fbins, input int unsigned eng);
    int unsigned n, p, d, log2d;
    int unsigned lv[], v[], outv[];
    exp_rec_t r;
    bit hit, fire, emit, blk_first;
    int unsigned prior;
    int unsigned pk_idx[8], pk_val[8];
    n = 1 << f.log2n;
    p = 1 << f.log2p;
    log2d = f.log2n - f.log2p;
    d = 1 << log2d;
    r.ch = f.ch;
    r.seq = f.seq;
    for (int i = 0; i < 8; i++) begin
      pk_idx[i] = 16'hFFFF;
      pk_val[i] = 0;
    end
    if (f.raw) begin
      n_raw++;
      for (int k = 0; k < int'(n); k += 2) begin
        beat_t b;
        b = {32'(fbins[k+1].im), 32'(fbins[k+1].re), 32'(fbins[k].im), 32'(fbins[k].re)};
        r.beats.push_back(b);
      end
      for (int b = 0; b < 4; b++) r.beats.push_back(header_beat(f, b, 0, 0, 0, pk_idx, pk_val));
      expect_q[eng].push_back(r);
      n_records++;
      return;
    end
    n_det[f.det]++;
    n_mode[f.mode]++;
    n_log2d[log2d]++;
    lv = new[n];
    v = new[p];
    outv = new[p];
    for (int k = 0; k < int'(n); k++) lv[k] = log_ref(fbins[k].re, fbins[k].im, f.bexp);
    for (int j = 0; j < int'(p); j++) begin
      longint unsigned acc;
      acc = 0;
      case (f.det)
        DET_PEAK:   for (int k = 0; k < int'(d); k++) if (lv[j*d+k] > acc) acc = lv[j*d+k];
        DET_SAMPLE: acc = lv[j*d];
        default: begin
          for (int k = 0; k < int'(d); k++) acc += lv[j*d+k];
          acc = acc >> log2d;
        end
      endcase
      v[j] = int'(acc);
    end
    // Trace modes
    if (f.mode == TRACE_BLOCK && f.restart) blk_count[f.ch] = 0;
    blk_first = (blk_count[f.ch] == 0);
    emit = 1'b1;
    for (int j = 0; j < int'(p); j++) begin
      int unsigned s, vs;
      s  = model_state[f.ch][j];
      vs = v[j] << 8;
      case (f.mode)
        TRACE_EXP: begin
          if (f.restart) s = vs;
          else s = int'(longint'(s) + ((longint'(vs) - longint'(s)) >>> f.avg_shift));
        end
        TRACE_BLOCK: s = (blk_count[f.ch] == 0) ? v[j] : s + v[j];
        TRACE_MAX: s = (f.restart || vs > s) ? vs : s;
        TRACE_MIN: s = (f.restart || vs < s) ? vs : s;
        default: s = vs;
      endcase
      model_state[f.ch][j] = s & 24'hFFFFFF;
      outv[j] = (f.mode == TRACE_BLOCK) ? (s >> f.avg_shift) & 16'hFFFF : (s >> 8) & 16'hFFFF;
    end
    if (f.mode == TRACE_BLOCK) begin
      emit = (blk_count[f.ch] == (1 << f.avg_shift) - 1);
      blk_count[f.ch] = emit ? 0 : blk_count[f.ch] + 1;
    end
    // Trigger
    hit  = 1'b0;
    fire = 1'b0;
    if (f.arm) begin
      for (int j = 0; j < int'(p); j++) if (v[j] > mask_ref[scfg[f.ch].tr_base+j]) hit = 1'b1;
      if (hit && !fired_ref[f.ch]) begin
        fire = 1'b1;
        fired_ref[f.ch] = 1'b1;
        trig_expected[f.ch]++;
        n_fires++;
      end
      if (hit) n_hits++;
    end
    // Flags of the block so far
    prior = 0;
    if (f.mode == TRACE_BLOCK) begin
      prior = blk_first ? 0 : blk_flags[f.ch];
      blk_flags[f.ch] = prior | frame_flags(f, hit, fire);
      if (emit && (prior & ~frame_flags(f, hit, fire)) != 0) n_carried++;
    end
    // Peaks: the eight largest local maxima, lower index first on equal values
    if (check_peaks) begin
      int unsigned cnt;
      cnt = 0;
      for (int j = 0; j < int'(p); j++) begin
        bit is_max;
        is_max = (j == 0 || outv[j] > outv[j-1]) && (j == int'(p) - 1 || outv[j] > outv[j+1]);
        if (is_max) begin
          int pos;
          pos = int'(cnt);
          while (pos > 0 && outv[j] > pk_val[pos-1]) pos--;
          if (pos < 8) begin
            for (int m = 7; m > pos; m--) begin
              pk_idx[m] = pk_idx[m-1];
              pk_val[m] = pk_val[m-1];
            end
            pk_idx[pos] = j;
            pk_val[pos] = outv[j];
            if (cnt < 8) cnt++;
          end
        end
      end
    end
    if (emit) begin
      for (int w = 0; w < int'(p) / 8; w++) begin
        beat_t b;
        for (int l = 0; l < 8; l++) b[16*l+:16] = 16'(outv[8*w+l]);
        r.beats.push_back(b);
      end
      for (int b = 0; b < 4; b++)
      r.beats.push_back(header_beat(f, b, hit, fire, prior, pk_idx, pk_val));
      expect_q[eng].push_back(r);
      n_records++;
    end
  endtask

  // Bins: a random spread of magnitudes, with zeros and full-scale values
  function automatic cplx_t rand_bin(int unsigned scale);
    cplx_t c;
    int signed lim;
    case ($urandom % 16)
      0: begin
        c.re = '0;
        c.im = '0;
      end
      1: begin
        c.re = -18'sd131071;
        c.im = ($urandom % 2) ? 18'sd131071 : -18'sd131071;
      end
      default: begin
        lim  = 1 << scale;
        c.re = DATA_W'(int'($urandom % (2 * lim)) - lim);
        c.im = DATA_W'(int'($urandom % (2 * lim)) - lim);
      end
    endcase
    return c;
  endfunction

  // Model the unit's registered reset, which starts a clock after rst_n falls and ends two
  // clocks after it rises. The engine, queue and trigger models follow it, as the neighbouring
  // units do in the block.
  logic [1:0] reset_lag_r = '0;
  logic       unit_rst_n;
  always @(posedge clk) reset_lag_r <= rst_n ? {reset_lag_r[0], 1'b1} : 2'b00;
  assign unit_rst_n = reset_lag_r[1];

  // Engine models: one frame at a time, frames of a channel in order
  int unsigned frames_per_engine;
  int unsigned gap_pct;
  bit          engines_done      [NUM_ENG];

  // Offer a frame's rows to an engine's unload
  task automatic present(int unsigned eng, frame_t f, bins_t fbins);
    @(negedge clk);
    ul_info[eng].desc = '0;
    ul_info[eng].desc.ch = CH_W'(f.ch);
    ul_info[eng].desc.seq = f.seq;
    ul_info[eng].desc.ts = f.ts;
    ul_info[eng].desc.disc = f.disc;
    ul_info[eng].desc.restart = f.restart;
    ul_info[eng].desc.cfg.log2n = LOG2N_W'(f.log2n);
    ul_info[eng].desc.cfg.out_raw = f.raw;
    ul_info[eng].desc.cfg.win_table = 2'(f.win_table);
    ul_info[eng].desc.cfg.hop = HOP_W'(f.hop);
    ul_info[eng].desc.cfg.log2p = LOG2P_W'(f.log2p);
    ul_info[eng].desc.cfg.det_mode = f.det;
    ul_info[eng].desc.cfg.trace_mode = f.mode;
    ul_info[eng].desc.cfg.avg_shift = AVG_W'(f.avg_shift);
    ul_info[eng].desc.cfg.arm = f.arm;
    ul_info[eng].desc.zset = zset_t'(f.zset);
    ul_info[eng].bexp = BEXP_W'(f.bexp);
    // Offer the first row a cycle after the information, the least that the detectors allow
    @(negedge clk);
    for (int r = 0; r < (1 << f.log2n) / 8; r++) begin
      if (r > 0 && ($urandom % 100) < gap_pct) begin
        @(negedge clk);
        ul_valid[eng] = 1'b0;
        repeat (1 + $urandom % 3) @(negedge clk);
      end
      if (r > 0) @(negedge clk);
      ul_valid[eng] = 1'b1;
      ul_first[eng] = (r == 0);
      ul_last[eng]  = (r == (1 << f.log2n) / 8 - 1);
      for (int l = 0; l < 8; l++) ul_row[eng][l] = fbins[8*r+l];
      if (r == 0) seq_offered[f.ch]++;
      #1;
      while (!ul_ready[eng]) begin
        @(negedge clk);
        #1;
      end
      @(posedge clk);
      if (r == 0) seq_started[f.ch]++;
    end
    @(negedge clk);
    ul_valid[eng] = 1'b0;
  endtask

  function automatic bins_t make_bins(int unsigned log2n);
    bins_t fbins;
    int unsigned scale;
    fbins = new[1 << log2n];
    scale = 4 + ($urandom % 14);
    for (int i = 0; i < (1 << log2n); i++) fbins[i] = rand_bin(scale);
    return fbins;
  endfunction

  task automatic run_engine(int unsigned eng);
    for (int unsigned k = 0; k < frames_per_engine; k++) begin
      frame_t f;
      bins_t fbins;
      int unsigned ch;
      ch = early_offers ? ($urandom % 2) : ($urandom % NUM_CH);
      f = pick_frame(ch);
      fbins = make_bins(f.log2n);
      model_frame(f, fbins, eng);
      n_frames++;
      // Present the frame once its predecessor has started, or in the early phase once it
      // is offered, which leaves the order to the pipelines
      if (early_offers) while (seq_offered[ch] != f.seq) @(posedge clk);
      else while (seq_started[ch] != f.seq) @(posedge clk);
      present(eng, f, fbins);
      repeat ($urandom % 4) @(negedge clk);
    end
    engines_done[eng] = 1'b1;
  endtask

  // Pipeline 1 is still busy with another channel's frame when its unload offers
  // frame k of channel 5, and pipeline 0 is offered frame k + 1 of channel 5 at once
  task automatic directed_order();
    frame_t f[4];
    bins_t fb[4];
    int unsigned chs[4] = '{5, 3, 5, 5};
    int unsigned engs[4] = '{1, 1, 1, 0};
    for (int i = 0; i < 4; i++) begin
      f[i] = pick_frame(chs[i]);
      f[i].raw = 1'b0;
      f[i].arm = 1'b0;
      f[i].log2n = (i == 1) ? 10 : 7;
      f[i].log2p = (i == 1) ? 8 : 6;
      f[i].det = DET_PEAK;
      f[i].mode = TRACE_EXP;
      f[i].avg_shift = 1;
      f[i].restart = (i == 0) || (i == 1);
      ch_cfg[chs[i]] = f[i];
      fb[i] = make_bins(f[i].log2n);
      model_frame(f[i], fb[i], engs[i]);
      n_frames++;
    end
    $display("directed order: channel 5 frames %0d and %0d offered together", f[2].seq, f[3].seq);
    while (seq_started[5] != f[0].seq || seq_started[3] != f[1].seq) @(posedge clk);
    present(1, f[0], fb[0]);
    fork
      begin
        present(1, f[1], fb[1]);
        present(1, f[2], fb[2]);
      end
      begin
        while (seq_offered[5] != f[3].seq) @(posedge clk);
        present(0, f[3], fb[3]);
      end
    join
  endtask

  // Row rate of every trace frame offered without gaps
  int unsigned rate_first[NUM_ENG];
  int unsigned rate_armed[3];
  int unsigned rate_rows[NUM_ENG];
  int unsigned rate_slowest_rows;
  int unsigned rate_slowest_cycles;
  bit rate_frame[NUM_ENG];

  always @(posedge clk) begin
    if (unit_rst_n) begin
      for (int e = 0; e < NUM_ENG; e++) begin
        if (ul_valid[e] && ul_ready[e]) begin
          if (ul_first[e]) begin
            rate_first[e] = cycle;
            rate_rows[e]  = 0;
            rate_frame[e] = gap_pct == 0 && !ul_info[e].desc.cfg.out_raw;
          end
          rate_rows[e]++;
          if (ul_last[e] && rate_frame[e] && ul_info[e].desc.cfg.arm &&
              ul_info[e].desc.cfg.log2n - ul_info[e].desc.cfg.log2p < 3)
            rate_armed[ul_info[e].desc.cfg.log2n-ul_info[e].desc.cfg.log2p]++;
          if (ul_last[e] && rate_frame[e] &&
              rate_rows[e] * rate_slowest_cycles < rate_slowest_rows * (cycle - rate_first[e] + 1)) begin
            rate_slowest_rows   = rate_rows[e];
            rate_slowest_cycles = cycle - rate_first[e] + 1;
          end
        end
      end
    end
  end

  // Rewrite masks with their current values while frames run
  bit mask_traffic;
  task automatic mask_rewrites();
    while (mask_traffic) begin
      int unsigned i;
      i = $urandom % (TRACE_POINTS / 2);
      @(negedge clk);
      mask_wr_valid    = 1'b1;
      mask_wr.pair     = (TP_W - 1)'(i);
      mask_wr.entry_en = 2'b11;
      mask_wr.data     = {16'(mask_ref[2*i+1]), 16'(mask_ref[2*i])};
      #1;
      while (!mask_wr_ready) begin
        @(negedge clk);
        #1;
      end
      @(posedge clk);
      @(negedge clk);
      mask_wr_valid = 1'b0;
      repeat ($urandom % 3) @(negedge clk);
    end
  endtask

  // Last row of each trace frame, for the turnaround to its last record beat
  int unsigned tail_row_at[NUM_ENG];
  int unsigned tail_seq   [NUM_ENG];
  bit          tail_armed [NUM_ENG];
  bit          tail_open  [NUM_ENG];
  int unsigned tail_min   [      2];
  int unsigned tail_max   [      2];

  always @(posedge clk) begin
    if (unit_rst_n) begin
      for (int e = 0; e < NUM_ENG; e++) begin
        if (ul_valid[e] && ul_ready[e] && ul_last[e] && !ul_info[e].desc.cfg.out_raw) begin
          tail_row_at[e] = cycle;
          tail_seq[e] = ul_info[e].desc.seq;
          tail_armed[e] = ul_info[e].desc.cfg.arm;
          tail_open[e] = 1'b1;
        end
      end
    end
  end

  // Record sink with the queue's flow control
  int unsigned sink_count[NUM_ENG];
  int unsigned drain_pct;
  int unsigned rec_pos[NUM_ENG];

  always @(posedge clk) begin
    if (!unit_rst_n) begin
      // The queue is empty after a reset and takes beats from the first cycle after it
      for (int e = 0; e < NUM_ENG; e++) begin
        sink_count[e] = 0;
        fifo_free[e] <= (REC_BEATS_W + 1)'(SINK_CAP);
        rec_ready[e] <= 1'b1;
      end
    end else begin
      for (int e = 0; e < NUM_ENG; e++) begin
        if (rec_valid[e] && rec_ready[e]) begin
          sink_count[e]++;
          if (expect_q[e].size() == 0) begin
            fail($sformatf("pipeline %0d: unexpected record beat", e));
          end else begin
            exp_rec_t x;
            int unsigned pos;
            x   = expect_q[e][0];
            pos = rec_pos[e];
            if (rec[e].ch != x.ch || rec[e].beats != x.beats.size())
              fail($sformatf(
                   "pipeline %0d: record ch %0d beats %0d, expected ch %0d beats %0d",
                   e,
                   rec[e].ch,
                   rec[e].beats,
                   x.ch,
                   x.beats.size()
                   ));
            if (rec[e].first != (pos == 0) || rec[e].last != (pos == x.beats.size() - 1))
              fail($sformatf(
                   "pipeline %0d: first/last %0d%0d at beat %0d", e, rec[e].first, rec[e].last, pos
                   ));
            if (rec[e].data !== x.beats[pos]) begin
              if (pos < x.beats.size() - 4)
                fail($sformatf(
                     "ch %0d seq %0d payload beat %0d: %h, expected %h",
                     x.ch,
                     x.seq,
                     pos,
                     rec[e].data,
                     x.beats[pos]
                     ));
              else
                fail($sformatf(
                     "ch %0d seq %0d header beat %0d: %h, expected %h",
                     x.ch,
                     x.seq,
                     pos - (x.beats.size() - 4),
                     rec[e].data,
                     x.beats[pos]
                     ));
            end
            if (pos == x.beats.size() - 1) begin
              if (tail_open[e] && x.seq == tail_seq[e] && drain_pct == 100) begin
                int unsigned t;
                t = cycle - tail_row_at[e];
                if (t < tail_min[tail_armed[e]]) tail_min[tail_armed[e]] = t;
                if (t > tail_max[tail_armed[e]]) tail_max[tail_armed[e]] = t;
              end
              tail_open[e] = 1'b0;
              void'(expect_q[e].pop_front());
              rec_pos[e] <= 0;
            end else begin
              rec_pos[e] <= pos + 1;
            end
          end
        end
        if (sink_count[e] > 0 && ($urandom % 100) < drain_pct) sink_count[e]--;
        fifo_free[e] <= (REC_BEATS_W + 1)'(SINK_CAP - sink_count[e]);
        rec_ready[e] <= (sink_count[e] < SINK_CAP);
      end
    end
  end

  // Both pipelines offered frames of one channel
  int unsigned n_contend;
  always @(posedge clk) begin
    if (unit_rst_n && ul_valid[0] && ul_first[0] && ul_valid[1] && ul_first[1] &&
        ul_info[0].desc.ch == ul_info[1].desc.ch)
      n_contend++;
  end

  // Frame descriptor on the trigger points, and channel busy: busy while a row or record beat
  // is taken, while a frame's rows are in the pipeline and until its record's last beat is
  // taken, and never more than 64 cycles after the last row of a frame without a record
  frame_desc_t held_desc      [NUM_ENG];
  bit          held_valid     [NUM_ENG];
  bit          held_rows      [NUM_ENG];
  bit          held_rec       [NUM_ENG];
  int unsigned held_deadline  [NUM_ENG];
  int unsigned n_desc_checked;
  int unsigned n_busy_checked;
  int unsigned n_busy_norec;

  always @(posedge clk) begin
    if (!unit_rst_n) begin
      for (int e = 0; e < NUM_ENG; e++) held_valid[e] = 1'b0;
    end else begin
      logic [NUM_CH-1:0] need, known;
      need  = '0;
      known = '0;
      for (int e = 0; e < NUM_ENG; e++) begin
        if (trig_pt[e].valid) begin
          n_desc_checked++;
          if (!held_valid[e] || trig_pt[e].desc !== held_desc[e])
            fail($sformatf(
                 "pipeline %0d: trigger point of ch %0d seq %0d, frame ch %0d seq %0d",
                 e,
                 trig_pt[e].desc.ch,
                 trig_pt[e].desc.seq,
                 held_desc[e].ch,
                 held_desc[e].seq
                 ));
        end
        if (ul_valid[e] && ul_ready[e]) begin
          need[ul_info[e].desc.ch] = 1'b1;
          if (ul_first[e]) begin
            held_desc[e]  = ul_info[e].desc;
            held_valid[e] = 1'b1;
            held_rows[e]  = 1'b1;
            held_rec[e]   = 1'b0;
            foreach (expect_q[e][i])
            if (expect_q[e][i].ch == ul_info[e].desc.ch && expect_q[e][i].seq == ul_info[e].desc.seq)
              held_rec[e] = 1'b1;
            held_deadline[e] = 32'hFFFF_FFFF;
          end
          if (ul_last[e]) begin
            held_rows[e] = 1'b0;
            if (!held_rec[e]) begin
              held_deadline[e] = cycle + 64;
              n_busy_norec++;
            end
          end
        end
        if (rec_valid[e] && rec_ready[e]) begin
          need[rec[e].ch] = 1'b1;
          if (rec[e].last) held_rec[e] = 1'b0;
        end
        if (held_valid[e] && (held_rows[e] || held_rec[e])) need[held_desc[e].ch] = 1'b1;
        if (held_valid[e] && (held_rows[e] || held_rec[e] || cycle <= held_deadline[e]))
          known[held_desc[e].ch] = 1'b1;
        if (ul_valid[e] && ul_first[e]) known[ul_info[e].desc.ch] = 1'b1;
        if (rec_valid[e]) known[rec[e].ch] = 1'b1;
      end
      for (int c = 0; c < NUM_CH; c++) begin
        if (need[c]) begin
          n_busy_checked++;
          if (!busy[c]) fail($sformatf("ch %0d not busy with a frame in a pipeline", c));
        end
        if (busy[c] && !known[c] && !need[c])
          fail($sformatf("ch %0d busy with nothing in the pipelines", c));
      end
    end
  end

  // Trigger events
  always @(posedge clk) begin
    if (unit_rst_n) for (int c = 0; c < NUM_CH; c++) if (trig_evt[c].trigger) trig_seen[c]++;
  end

  // One mask write of the enabled points of a pair
  task automatic write_mask(int unsigned pair, logic [31:0] data, logic [1:0] entry_en);
    @(negedge clk);
    mask_wr_valid    = 1'b1;
    mask_wr.pair     = (TP_W - 1)'(pair);
    mask_wr.entry_en = entry_en;
    mask_wr.data     = data;
    #1;
    while (!mask_wr_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    @(negedge clk);
    mask_wr_valid = 1'b0;
    if (entry_en[0]) mask_ref[2*pair] = data[15:0];
    if (entry_en[1]) mask_ref[2*pair+1] = data[31:16];
  endtask

  // Armed frames with D = 1, 2 and 4 at full rate whose only mask hit is one point in lane l.
  // Single-point writes lower that mask and raise it again, each with 0 in the other point of
  // the pair, so a write to the wrong point shows as a hit in the frame without one that ends
  // each D.
  int unsigned lane_hits[LANES];
  task automatic directed_lanes();
    int unsigned ch = 2;
    int unsigned base;
    base = scfg[ch].tr_base;
    gap_pct = 0;
    drain_pct = 100;
    $display("directed lanes: armed frames with one mask hit, channel %0d", ch);
    for (int j = 0; j < int'(tr_size[ch]); j += 2) write_mask((base + j) / 2, '1, 2'b11);
    for (int log2d = 0; log2d < 3; log2d++) begin
      for (int l = 0; l <= LANES; l++) begin
        frame_t f;
        bins_t  fb;
        int unsigned point, eng, hits_before;
        f = pick_frame(ch);
        f.raw = 1'b0;
        f.arm = 1'b1;
        f.log2p = 6;
        f.log2n = 6 + log2d;
        f.mode = TRACE_MAX;
        f.restart = 1'b1;
        ch_cfg[ch] = f;
        fb = make_bins(f.log2n);
        // Keep every bin above zero power so the lowered mask point is hit
        foreach (fb[k]) if (fb[k].re == 0 && fb[k].im == 0) fb[k].re = 1;
        point = 8 * ($urandom % ((1 << f.log2p) / 8)) + l;
        eng   = l % NUM_ENG;
        if (l < LANES) write_mask((base + point) / 2, 32'd0, 2'b01 << ((base + point) % 2));
        hits_before = n_hits;
        model_frame(f, fb, eng);
        n_frames++;
        if (l < LANES && n_hits != hits_before + 1)
          fail($sformatf("directed lane %0d frame has no mask hit", l));
        if (l == LANES && n_hits != hits_before) fail("directed frame without a hit has one");
        if (l < LANES) lane_hits[l]++;
        present(eng, f, fb);
        while (expect_q[eng].size() != 0) @(posedge clk);
        if (l < LANES)
          write_mask((base + point) / 2, 32'hFFFF << (16 * ((base + point) % 2)),
                     2'b01 << ((base + point) % 2));
      end
    end
    $display("directed lanes: done at cycle %0d", cycle);
  endtask

  // 8192-point frames on channel 0: every D from 2 to 1024 on trace frames, each set twice so
  // that the second frame updates the first one's trace, and raw frames on both pipelines
  task automatic directed_8192();
    int unsigned n_before;
    n_before = n_frames;
    gap_pct = 5;
    drain_pct = 40;
    $display("directed 8192: trace frames of D = 2 to 1024 and raw frames, channel 0");
    for (int log2d = 1; log2d <= 10; log2d++) begin
      for (int k = 0; k < 2; k++) begin
        frame_t f;
        bins_t  fb;
        int unsigned eng;
        f = pick_frame(0);
        f.raw = 1'b0;
        f.log2n = 13;
        f.log2p = 13 - log2d;
        f.hop = (k == 0) ? 8192 : 2048 + ($urandom % 6145);
        f.det = (log2d == 10) ? DET_AVERAGE : det_mode_e'(log2d % 3);
        if (k == 0) begin
          f.mode = trace_mode_e'(log2d % 5);
          f.avg_shift = (f.mode == TRACE_BLOCK) ? 1 : 1 + ($urandom % 8);
          f.arm = log2d[0];
        end
        f.restart = (k == 0);
        ch_cfg[0] = f;
        fb = make_bins(f.log2n);
        eng = (2 * log2d + k) % NUM_ENG;
        model_frame(f, fb, eng);
        n_frames++;
        present(eng, f, fb);
      end
    end
    for (int k = 0; k < 2; k++) begin
      frame_t f;
      bins_t  fb;
      f = pick_frame(0);
      f.raw = 1'b1;
      f.arm = 1'b0;
      f.log2n = 13;
      f.log2p = 12;
      f.restart = 1'b1;
      ch_cfg[0] = f;
      fb = make_bins(f.log2n);
      model_frame(f, fb, k);
      n_frames++;
      present(k, f, fb);
    end
    while (expect_q[0].size() != 0 || expect_q[1].size() != 0) @(posedge clk);
    $display("directed 8192: %0d frames done at cycle %0d", n_frames - n_before, cycle);
  endtask

  // Load every mask point
  task automatic load_masks();
    for (int c = 0; c < NUM_CH; c++) begin
      int unsigned level;
      level = 7000 + ($urandom % 4000);
      for (int j = 0; j < int'(tr_size[c]); j++)
      mask_ref[scfg[c].tr_base+j] = level + ($urandom % 1024);
    end
    for (int i = 0; i < TRACE_POINTS / 2; i++) begin
      @(negedge clk);
      mask_wr_valid    = 1'b1;
      mask_wr.pair     = (TP_W - 1)'(i);
      mask_wr.entry_en = 2'b11;
      mask_wr.data     = {16'(mask_ref[2*i+1]), 16'(mask_ref[2*i])};
      #1;
      while (!mask_wr_ready) begin
        @(negedge clk);
        #1;
      end
      @(posedge clk);
    end
    @(negedge clk);
    mask_wr_valid = 1'b0;
  endtask

  // Reset in mid-traffic, then offer a frame and a mask write in the first cycle after it
  // The masks are RAMs and keep their contents, so the mask model stays valid.
  int unsigned n_first_rows;
  int unsigned n_first_masks;
  logic        check_first_cycle;
  logic        rst_q;

  // Forget the traffic cut off by a reset
  function automatic void clear_models();
    for (int e = 0; e < NUM_ENG; e++) begin
      expect_q[e].delete();
      rec_pos[e]   = 0;
      tail_open[e] = 1'b0;
    end
    for (int c = 0; c < NUM_CH; c++) begin
      seq_started[c] = seq_next[c];
      seq_offered[c] = seq_next[c];
      blk_count[c] = 0;
      blk_flags[c] = 0;
      fired_ref[c] = 0;
      trig_expected[c] = trig_seen[c];
      ch_used[c] = 0;
    end
  endfunction

  task automatic reset_mid_traffic();
    frame_t f;
    bins_t  fb;
    frames_per_engine = 40;
    gap_pct = 5;
    drain_pct = 50;
    engines_done[0] = 0;
    engines_done[1] = 0;
    fork
      run_engine(0);
      run_engine(1);
      repeat (1500) @(posedge clk);
    join_any
    disable fork;
    @(negedge clk);
    $display("reset: at cycle %0d with busy %b, %0d records expected", cycle, busy,
             expect_q[0].size() + expect_q[1].size());
    if (busy == '0) fail("reset found nothing in the pipelines");
    ul_valid = '0;
    // Hold a mask write through the reset, which must reach no mask RAM
    mask_wr_valid = 1'b1;
    mask_wr.pair = (TP_W - 1)'(scfg[0].tr_base / 2);
    mask_wr.entry_en = 2'b11;
    mask_wr.data = ~{16'(mask_ref[scfg[0].tr_base+1]), 16'(mask_ref[scfg[0].tr_base])};
    rst_n = 1'b0;
    // The unit's reset starts a cycle after rst_n falls, and the handshakes are registered, so
    // they fall from the third cycle, when the engine and the queue are reset as well
    for (int i = 0; i < 5; i++) begin
      @(posedge clk);
      // Clear the models once the sink and the event count are in reset. A record beat or
      // trigger event of the first cycle still comes from the old traffic and is checked.
      if (i == 1) clear_models();
      if (dut.u_tstore.mask_write)
        fail($sformatf("mask RAM written in reset cycle %0d", i));
      if (i > 1 && (ul_ready != '0 || rec_valid != '0))
        fail($sformatf("detector offers or takes a transfer in reset cycle %0d", i));
      if (i > 1 && (busy != '0 || trig_pt[0].valid || trig_pt[1].valid))
        fail($sformatf("detector busy or sending points in reset cycle %0d", i));
      // Withdraw the held write inside the reset, as the registers do
      if (i == 3) mask_wr_valid = 1'b0;
    end
    rst_n <= 1'b1;
    check_first_cycle <= 1'b1;
    f  = pick_frame(1);
    fb = make_bins(f.log2n);
    model_frame(f, fb, 0);
    n_frames++;
    fork
      present(0, f, fb);
      write_mask(scfg[1].tr_base / 2, {
                 16'(mask_ref[scfg[1].tr_base+1]), 16'(mask_ref[scfg[1].tr_base])}, 2'b11);
    join
    check_first_cycle <= 1'b0;
    while (expect_q[0].size() != 0) @(posedge clk);
    if (n_first_rows != 2) fail("frame offered in the first cycle after reset not started at once");
    if (n_first_masks != 1) fail("mask write not taken within two cycles after reset");
  endtask

  // Accesses in the first cycles after the reset
  int unsigned since_reset;
  always @(posedge clk) begin
    rst_q <= unit_rst_n;
    since_reset = (!unit_rst_n) ? 0 : since_reset + 1;
    if (check_first_cycle && unit_rst_n) begin
      // A pipeline starts a frame in the cycle its first row is offered and takes the row in
      // the next cycle
      if (since_reset == 1 && dut.start[0]) n_first_rows++;
      if (since_reset == 2 && ul_valid[0] && ul_ready[0] && ul_first[0]) n_first_rows++;
      if (since_reset <= 2 && mask_wr_valid && mask_wr_ready) n_first_masks++;
    end
  end

  task automatic run_phase(string name, int unsigned frames, int unsigned gaps, int unsigned drain);
    frames_per_engine = frames;
    gap_pct = gaps;
    drain_pct = drain;
    engines_done[0] = 0;
    engines_done[1] = 0;
    $display("phase %s: %0d frames per engine, %0d%% row gaps, queue drains %0d%%", name, frames,
             gaps, drain);
    mask_traffic = 1'b1;
    fork
      run_engine(0);
      run_engine(1);
      mask_rewrites();
      begin
        wait (engines_done[0] && engines_done[1]);
        mask_traffic = 1'b0;
      end
    join
    drain_pct = 100;
    for (int t = 0; t < 20000 && (expect_q[0].size() + expect_q[1].size()) != 0; t++)
      @(posedge clk);
    if (expect_q[0].size() + expect_q[1].size() != 0)
      fail($sformatf("%0d records missing", expect_q[0].size() + expect_q[1].size()));
    repeat (20) @(posedge clk);
    for (int c = 0; c < NUM_CH; c++)
      if (fired[c] != fired_ref[c])
        fail($sformatf("ch %0d fired status %0d, expected %0d", c, fired[c], fired_ref[c]));
    $display("phase %s: done at cycle %0d, %0d frames, %0d records", name, cycle, n_frames,
             n_records);
  endtask

  initial begin
    int unsigned base;
    check_peaks = 1'b1;
    for (int f = 0; f < 1024; f++)
    logt_ref[f] = $rtoi($floor(640.0 * $ln(1.0 + f / 1024.0) / $ln(10.0) + 0.5));
    rst_n = 1'b0;
    ul_valid = '0;
    ul_row = '0;
    ul_first = '0;
    ul_last = '0;
    ul_info = '0;
    mask_wr_valid = 1'b0;
    mask_wr = '0;
    rearm = '0;
    arm_seq = '0;
    check_first_cycle = 1'b0;
    n_first_rows = 0;
    n_first_masks = 0;
    // Trace partitions: one of 4096 points, seven of 512 at every group alignment
    scfg = '0;
    scfg[0].tr_base = '0;
    tr_size[0] = 4096;
    base = 4096;
    for (int c = 1; c < NUM_CH; c++) begin
      scfg[c].tr_base = TP_W'(base);
      tr_size[c] = 512;
      base += 520;
    end
    for (int c = 0; c < NUM_CH; c++) begin
      seq_next[c] = $urandom;
      seq_started[c] = seq_next[c];
      seq_offered[c] = seq_next[c];
      blk_count[c] = 0;
      blk_flags[c] = 0;
      fired_ref[c] = 0;
      trig_expected[c] = 0;
      trig_seen[c] = 0;
      ch_used[c] = 0;
    end
    for (int e = 0; e < NUM_ENG; e++) rec_pos[e] = 0;
    tail_min = '{32'hFFFF_FFFF, 32'hFFFF_FFFF};
    tail_max = '{0, 0};
    rate_slowest_rows = 1;
    rate_slowest_cycles = 1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    load_masks();
    $display("masks loaded at cycle %0d", cycle);

    run_phase("steady", 60, 0, 100);
    rearm_channels('1);
    run_phase("gaps", 60, 20, 40);
    rearm_channels(8'h55);
    run_phase("slow queue", 40, 5, 10);
    early_offers = 1'b1;
    run_phase("early offers", 40, 5, 30);
    early_offers = 1'b0;
    directed_order();
    run_phase("after directed", 4, 0, 100);
    directed_lanes();
    // New masks between frames
    load_masks();
    rearm_channels('1);
    run_phase("new masks", 40, 0, 100);
    reset_mid_traffic();
    run_phase("after reset", 30, 5, 60);
    directed_8192();

    for (int c = 0; c < NUM_CH; c++)
    if (trig_seen[c] != trig_expected[c])
      fail($sformatf("ch %0d trigger events %0d, expected %0d", c, trig_seen[c], trig_expected[c]));
    for (int i = 0; i < 3; i++) if (n_det[i] == 0) fail($sformatf("detector %0d not exercised", i));
    for (int i = 0; i < 5; i++)
    if (n_mode[i] == 0) fail($sformatf("trace mode %0d not exercised", i));
    for (int i = 0; i < 11; i++)
    if (n_log2d[i] == 0) fail($sformatf("decimation by %0d not exercised", 1 << i));
    if (n_fires == 0 || n_hits == n_fires) fail("trigger hits and repeat hits not both exercised");
    if (n_raw == 0) fail("no raw record");
    if (n_carried == 0) fail("no block record with flags of an earlier frame of its block");
    if (n_contend == 0) fail("no cycle with frames of one channel offered to both pipelines");
    for (int i = 0; i < 3; i++)
    if (rate_armed[i] == 0)
      fail($sformatf("no armed frame with D = %0d measured at full rate", 1 << i));
    $display("armed frames at full rate with D = 1, 2, 4: %0d %0d %0d, lane hits %p",
             rate_armed[0], rate_armed[1], rate_armed[2], lane_hits);
    $display(
        "frames %0d, records %0d, raw %0d, mask hits %0d, firings %0d, same-channel offers %0d, carried block flags %0d",
        n_frames, n_records, n_raw, n_hits, n_fires, n_contend, n_carried);
    $display(
        "note: last row to last record beat of a trace frame, %0d to %0d cycles, armed %0d to %0d",
        tail_min[0], tail_max[0], tail_min[1], tail_max[1]);
    $display("RESULT det_row_rate %0d/%0d rows/cycle (target 1 row of eight bins a cycle)",
             rate_slowest_rows, rate_slowest_cycles);
    if (rate_slowest_rows != rate_slowest_cycles)
      fail("a frame was taken slower than one row a cycle");
    if (n_desc_checked == 0 || n_busy_norec == 0)
      fail("descriptor or busy of a frame without a record not checked");
    $display(
        "trigger point descriptors checked: %0d, busy checks: %0d, frames without a record: %0d",
        n_desc_checked, n_busy_checked, n_busy_norec);
    $display("histogram points: %0d frames, %0d armed beats compared with the trigger's",
             n_hist_frames, n_hist_armed_beats);
    if (n_hist_frames == 0 || n_hist_armed_beats == 0) fail("no histogram points checked");
    if (errors == 0) $display("TEST PASSED detect: %0d records compared beat by beat", n_records);
    else $display("TEST FAILED detect: %0d errors", errors);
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
