// Detector pipeline of one engine

module hth_det_pipe
  import hth_pkg::*;
#(
    parameter int unsigned WORD_ADDR_W = TP_W - 3
) (
    input logic i_clk,
    input logic i_rst_n,

    input static_cfg_t [NUM_CH-1:0] i_static_cfg,

    // Unload
    input  logic                 i_ul_valid,
    output logic                 o_ul_ready,
    input  cplx_t    [LANES-1:0] i_ul_row,
    input  logic                 i_ul_first,
    input  logic                 i_ul_last,
    input  ul_info_t             i_ul_info,

    // Frame order between pipelines and block averaging
    output logic                     o_pending,
    output logic                     o_start,
    input  logic                     i_start_allow,
    input  logic                     i_blk_first,
    input  logic                     i_blk_last,
    input  logic [FLAG_TRIG_FIRED:0] i_blk_flags,
    output logic                     o_blk_save,
    output logic [FLAG_TRIG_FIRED:0] o_blk_flags,
    output logic                     o_busy,
    output logic [         CH_W-1:0] o_busy_ch,

    // Trigger and histogram
    output trig_pt_t  o_trig_pt,
    input  trig_res_t i_trig_res,
    output trig_pt_t  o_hist_pt,

    // Records
    output logic                      o_rec_valid,
    input  logic                      i_rec_ready,
    output rec_beat_t                 o_rec,
    input  logic      [REC_BEATS_W:0] i_fifo_free,

    // Trace store port
    input  logic [               1:0] i_rd_group,
    output logic                      o_rd_en,
    output logic [   WORD_ADDR_W-1:0] o_rd_addr,
    input  logic [LANES*TSTATE_W-1:0] i_rd_state,
    input  logic [  LANES*MASK_W-1:0] i_rd_mask,
    output logic                      o_wr_en,
    output logic [   WORD_ADDR_W-1:0] o_wr_addr,
    output logic [LANES*TSTATE_W-1:0] o_wr_state
);

  localparam int unsigned LOG_LAT = 5;
  localparam int unsigned ROW_W = LOG2N_MAX - 3;
  localparam int unsigned WB_DELAY = 1;
  localparam int unsigned TRIG_WAIT_MAX = 8;
  localparam int unsigned WQ_DEPTH = 5;

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_RUN    = 3'd1,
    ST_RAW    = 3'd2,
    ST_DRAIN  = 3'd3,
    ST_HEADER = 3'd4
  } state_e;

  typedef struct packed {
    logic [WORD_ADDR_W-1:0]       addr;
    logic                         first;
    logic                         last;
    logic [LANES-1:0][TVAL_W-1:0] value;
  } word_t;

  // Frame control
  state_e                                               state_r;
  state_e                                               state_nxt;
  frame_desc_t                                          desc_r;
  logic        [         AVG_W-1:0]                     step_shift_r;
  logic signed [        BEXP_W-1:0]                     bexp_r;
  logic        [       LOG2N_W-1:0]                     log2d_r;
  logic        [       LOG2N_W-1:0]                     log2d_start;
  logic        [         AVG_W-1:0]                     step_shift_start;
  logic                                                 armed_r;
  logic                                                 record_r;
  logic                                                 blk_first_r;
  logic        [ FLAG_TRIG_FIRED:0]                     blk_flags_r;
  logic        [   REC_BEATS_W-1:0]                     beats_r;
  logic        [   REC_BEATS_W-1:0]                     beats_start;
  logic        [   WORD_ADDR_W-1:0]                     word_base_r;
  logic                                                 start_raw;
  logic                                                 start_record;
  logic                                                 start_room;
  logic        [         ROW_W-1:0]                     row_cnt_r;
  logic                                                 row_take;

  // Log stage
  cplx_t       [         LANES-1:0]                     row_r;
  logic        [         LOG_LAT:0]                     ctl_valid_r;
  logic        [         LOG_LAT:0]                     ctl_last_r;
  logic        [         LOG_LAT:0][         ROW_W-1:0] ctl_row_r;
  logic        [         LANES-1:0][        TVAL_W-1:0] log_val;

  // Word queue
  logic                                                 word_done;
  word_t                                                wq_in;
  word_t                                                wq_head;
  logic                                                 wq_ready;
  logic                                                 wq_valid;
  logic                                                 wq_pop;
  logic        [               2:0]                     wq_count;

  // Read-modify-write
  logic                                                 r1_valid_r;
  word_t                                                r1_word_r;
  logic                                                 upd_valid_r;
  word_t                                                upd_word_r;
  logic        [LANES*TSTATE_W-1:0]                     old_state_r;
  logic        [  LANES*MASK_W-1:0]                     mask_r;
  logic        [         LANES-1:0][      TSTATE_W-1:0] old_state;
  logic        [         LANES-1:0][      TSTATE_W-1:0] base;
  logic        [         LANES-1:0][        TSTATE_W:0] step;
  logic                                                 sum_valid_r;
  logic                                                 sum_first_r;
  logic                                                 sum_last_r;
  logic        [   WORD_ADDR_W-1:0]                     sum_addr_r;
  logic        [         LANES-1:0][      TSTATE_W-1:0] base_r;
  logic        [         LANES-1:0][        TSTATE_W:0] step_r;
  logic        [         LANES-1:0][      TSTATE_W-1:0] new_state;
  logic        [         LANES-1:0][        TVAL_W-1:0] out_val;
  logic        [         LANES-1:0][        MASK_W-1:0] mask_val;
  logic                                                 r2_valid_r;
  logic                                                 wb_first_r;
  logic                                                 r2_first_r;
  logic                                                 r2_last_r;
  logic        [         LANES-1:0][        TVAL_W-1:0] r2_out_r;
  logic        [        WB_DELAY:0]                     wb_valid_r;
  logic        [        WB_DELAY:0]                     wb_last_r;
  logic        [        WB_DELAY:0][   WORD_ADDR_W-1:0] wb_addr_r;
  logic        [        WB_DELAY:0][LANES*TSTATE_W-1:0] wb_state_r;
  logic                                                 wb_done_r;

  // Trigger points
  logic                                                 trig_done_r;
  logic                                                 trig_hit_r;
  logic                                                 trig_fired_r;

  // Raw bins and header
  cplx_t       [         LANES-1:0]                     raw_row_r;
  logic                                                 raw_full_r;
  logic                                                 raw_full_nxt;
  logic        [               1:0]                     raw_sub_r;
  logic        [               1:0]                     raw_sub_nxt;
  logic                                                 raw_last_row_r;
  logic                                                 raw_last_row_nxt;
  logic                                                 raw_first_r;
  logic                                                 raw_beat;
  logic                                                 raw_take;
  logic        [               1:0]                     hdr_beat_r;
  logic        [     HDR_BEATS-1:0][    AXI_DATA_W-1:0] header;
  logic        [              15:0]                     flags;
  logic        [              31:0]                     payload_bytes;
  logic        [               7:0]                     peak_valid;
  logic        [               7:0][          TP_W-2:0] peak_idx;
  logic        [               7:0][        TVAL_W-1:0] peak_val;
  cplx_t                                                raw_bin_lo;
  cplx_t                                                raw_bin_hi;
  logic                                                 raw_room;
  logic                                                 ul_ready_r;
  logic                                                 beat_ready_nxt;
  trig_pt_t                                             trig_pt;
  trig_pt_t                                             trig_pt_r;
  logic                                                 hist_valid_r;

  // Record output stage
  logic                                                 beat_valid;
  rec_beat_t                                            beat;
  logic                                                 beat_ready;
  logic        [               1:0]                     out_held_r;

  // Frame admission
  assign log2d_start = i_ul_info.desc.cfg.log2n - i_ul_info.desc.cfg.log2p;
  assign step_shift_start = (i_ul_info.desc.cfg.trace_mode == TRACE_EXP) ?
      i_ul_info.desc.cfg.avg_shift : '0;
  assign start_raw = i_ul_info.desc.cfg.out_raw;
  assign start_record = start_raw || (i_ul_info.desc.cfg.trace_mode != TRACE_BLOCK) || i_blk_last;
  always_comb begin
    if (start_raw) begin
      beats_start = REC_BEATS_W'((1 << i_ul_info.desc.cfg.log2n) >> 1) + REC_BEATS_W'(HDR_BEATS);
    end else begin
      beats_start = REC_BEATS_W'((1 << i_ul_info.desc.cfg.log2p) >> 3) + REC_BEATS_W'(HDR_BEATS);
    end
  end
  assign start_room = start_raw || !start_record ||
      (i_fifo_free >= (REC_BEATS_W + 1)'(beats_start));
  assign o_pending = i_ul_valid && i_ul_first;
  // Hold the pipeline until the queue has taken the last beat from the output stage
  assign o_start = (state_r == ST_IDLE) && (out_held_r == '0) && o_pending && i_start_allow &&
      start_room;
  assign o_busy = (state_r != ST_IDLE) || (out_held_r != '0);
  assign o_busy_ch = desc_r.ch;

  always_ff @(posedge i_clk) begin
    if (o_start) begin
      desc_r       <= i_ul_info.desc;
      step_shift_r <= step_shift_start;
      bexp_r       <= i_ul_info.bexp;
      log2d_r      <= log2d_start;
      armed_r      <= i_ul_info.desc.cfg.arm && !start_raw;
      record_r     <= start_record;
      blk_first_r  <= i_blk_first;
      blk_flags_r  <= i_blk_flags;
      beats_r      <= beats_start;
      word_base_r  <= i_static_cfg[i_ul_info.desc.ch].tr_base[TP_W-1:3];
    end
  end

  // Frame state
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: begin
        if (o_start) begin
          state_nxt = start_raw ? ST_RAW : ST_RUN;
        end
      end
      ST_RUN: begin
        if (row_take && i_ul_last) begin
          state_nxt = ST_DRAIN;
        end
      end
      ST_RAW: begin
        if (raw_beat && beat_ready && raw_sub_r == 2'd3 && raw_last_row_r) begin
          state_nxt = ST_HEADER;
        end
      end
      ST_DRAIN: begin
        if (wb_done_r && (trig_done_r || !armed_r)) begin
          state_nxt = record_r ? ST_HEADER : ST_IDLE;
        end
      end
      default: begin
        if (beat_ready && hdr_beat_r == 2'(HDR_BEATS - 1)) begin
          state_nxt = ST_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  // Take rows
  assign row_take = (state_r == ST_RUN) && i_ul_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_cnt_r <= '0;
    end else if (o_start) begin
      row_cnt_r <= '0;
    end else if (row_take) begin
      row_cnt_r <= row_cnt_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_take) begin
      row_r <= i_ul_row;
    end
  end

  // Control beside the log lanes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_valid_r <= '0;
    end else begin
      ctl_valid_r <= {ctl_valid_r[LOG_LAT-1:0], row_take};
    end
  end

  always_ff @(posedge i_clk) begin
    ctl_last_r <= {ctl_last_r[LOG_LAT-1:0], i_ul_last};
    ctl_row_r  <= {ctl_row_r[LOG_LAT-1:0], row_cnt_r};
  end

  // Power and log, eight lanes
  for (genvar l = 0; l < LANES; l++) begin : g_log
    hth_det_log u_log (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(ctl_valid_r[0]),
        .i_bin  (row_r[l]),
        .i_bexp (bexp_r),
        .o_log  (log_val[l])
    );
  end

  // Decimate to eight-point words
  hth_det_decim u_decim (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (o_start),
      .i_valid     (ctl_valid_r[LOG_LAT]),
      .i_last      (ctl_last_r[LOG_LAT]),
      .i_row       (ctl_row_r[LOG_LAT]),
      .i_log       (log_val),
      .i_log2d     (log2d_r),
      .i_det_mode  (desc_r.cfg.det_mode),
      .i_word_base (word_base_r),
      .o_word_valid(word_done),
      .o_word_addr (wq_in.addr),
      .o_word_first(wq_in.first),
      .o_word_last (wq_in.last),
      .o_word      (wq_in.value)
  );

  // A word waits up to four cycles for its group's slot, one of them to enter the queue
  hth_fifo #(
      .WIDTH($bits(word_t)),
      .DEPTH(WQ_DEPTH)
  ) u_words (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(word_done),
      .o_ready(wq_ready),
      .i_data (wq_in),
      .o_valid(wq_valid),
      .i_ready(wq_pop),
      .o_data (wq_head),
      .o_count(wq_count)
  );

  assign wq_pop    = wq_valid && (wq_head.addr[1:0] == i_rd_group);
  assign o_rd_en   = wq_pop;
  assign o_rd_addr = wq_head.addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_valid_r <= 1'b0;
    end else begin
      r1_valid_r <= wq_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wq_pop) begin
      r1_word_r <= wq_head;
    end
  end

  // Register the RAM outputs before the update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_valid_r <= 1'b0;
    end else begin
      upd_valid_r <= r1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r1_valid_r) begin
      upd_word_r  <= r1_word_r;
      old_state_r <= i_rd_state;
      mask_r      <= i_rd_mask;
    end
  end

  // Reduce every trace mode to a base and a step
  assign old_state = old_state_r;
  assign mask_val  = mask_r;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic [TSTATE_W-1:0] shifted;
      shifted = {upd_word_r.value[l], 8'd0};
      base[l] = old_state[l];
      step[l] = '0;
      case (desc_r.cfg.trace_mode)
        TRACE_EXP: begin
          if (desc_r.restart) begin
            base[l] = shifted;
          end else begin
            step[l] = $signed({1'b0, shifted}) - $signed({1'b0, old_state[l]});
          end
        end
        TRACE_BLOCK: begin
          if (blk_first_r) begin
            base[l] = TSTATE_W'(upd_word_r.value[l]);
          end else begin
            step[l] = (TSTATE_W + 1)'(upd_word_r.value[l]);
          end
        end
        TRACE_MAX: begin
          if (desc_r.restart || shifted > old_state[l]) begin
            base[l] = shifted;
          end
        end
        TRACE_MIN: begin
          if (desc_r.restart || shifted < old_state[l]) begin
            base[l] = shifted;
          end
        end
        default: base[l] = shifted;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= upd_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    sum_first_r <= upd_word_r.first;
    sum_last_r  <= upd_word_r.last;
    sum_addr_r  <= upd_word_r.addr;
    base_r      <= base;
    step_r      <= step;
  end

  // Add the shifted step a cycle later. Only exponential averaging shifts.
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      new_state[l] = base_r[l] + TSTATE_W'($signed(step_r[l]) >>> step_shift_r);
    end
  end

  // Output values from the registered new state
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      if (desc_r.cfg.trace_mode == TRACE_BLOCK) begin
        out_val[l] = TVAL_W'(wb_state_r[0][l*TSTATE_W+:TSTATE_W] >> desc_r.cfg.avg_shift);
      end else begin
        out_val[l] = wb_state_r[0][l*TSTATE_W+TSTATE_W-1-:TVAL_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r2_valid_r <= 1'b0;
      wb_valid_r <= '0;
    end else begin
      r2_valid_r <= wb_valid_r[0];
      wb_valid_r <= {wb_valid_r[WB_DELAY-1:0], sum_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    wb_first_r <= sum_first_r;
    r2_first_r <= wb_first_r;
    r2_last_r  <= wb_last_r[0];
    r2_out_r   <= out_val;
    wb_last_r  <= {wb_last_r[WB_DELAY-1:0], sum_last_r};
    wb_addr_r  <= {wb_addr_r[WB_DELAY-1:0], sum_addr_r};
    wb_state_r <= {wb_state_r[WB_DELAY-1:0], new_state};
  end

  // Write back five cycles after the read, in this pipeline's write slot
  assign o_wr_en    = wb_valid_r[WB_DELAY];
  assign o_wr_addr  = wb_addr_r[WB_DELAY];
  assign o_wr_state = wb_state_r[WB_DELAY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_done_r <= 1'b0;
    end else if (o_start) begin
      wb_done_r <= 1'b0;
    end else if (o_wr_en && wb_last_r[WB_DELAY]) begin
      wb_done_r <= 1'b1;
    end
  end

  // Send each word's eight points and masks to the trigger as it is updated, through a
  // register of their own, because the update registers also load the pipeline
  always_comb begin
    trig_pt.valid = upd_valid_r && armed_r;
    trig_pt.ch    = desc_r.ch;
    trig_pt.armed = 1'b1;
    trig_pt.last  = upd_word_r.last;
    trig_pt.live  = '1;
    trig_pt.value = upd_word_r.value;
    trig_pt.mask  = mask_val;
    trig_pt.desc  = desc_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trig_pt_r.valid <= 1'b0;
    end else begin
      trig_pt_r.valid <= trig_pt.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    trig_pt_r.ch    <= trig_pt.ch;
    trig_pt_r.armed <= trig_pt.armed;
    trig_pt_r.last  <= trig_pt.last;
    trig_pt_r.live  <= trig_pt.live;
    trig_pt_r.value <= trig_pt.value;
    trig_pt_r.mask  <= trig_pt.mask;
    trig_pt_r.desc  <= trig_pt.desc;
  end

  assign o_trig_pt = trig_pt_r;

  // Offer the points of every trace frame to the histogram from the same register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_valid_r <= 1'b0;
    end else begin
      hist_valid_r <= upd_valid_r;
    end
  end

  always_comb begin
    o_hist_pt       = trig_pt_r;
    o_hist_pt.valid = hist_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trig_done_r  <= 1'b0;
      trig_hit_r   <= 1'b0;
      trig_fired_r <= 1'b0;
    end else if (o_start) begin
      trig_done_r  <= 1'b0;
      trig_hit_r   <= 1'b0;
      trig_fired_r <= 1'b0;
    end else if (i_trig_res.valid) begin
      trig_done_r  <= 1'b1;
      trig_hit_r   <= i_trig_res.hit;
      trig_fired_r <= i_trig_res.fired;
    end
  end

  // Peaks of the output trace
  hth_det_peaks u_peaks (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (o_start),
      .i_valid     (r2_valid_r),
      .i_first     (r2_first_r),
      .i_last      (r2_last_r),
      .i_word      (r2_out_r),
      .o_peak_valid(peak_valid),
      .o_peak_idx  (peak_idx),
      .o_peak_val  (peak_val)
  );

  // Raw bins, two a beat
  assign raw_beat = (state_r == ST_RAW) && raw_full_r;
  assign raw_room = (state_r == ST_RAW) &&
      (!raw_full_r || (beat_ready && raw_sub_r == 2'd3 && !raw_last_row_r));
  assign raw_take = raw_room && i_ul_valid;

  always_comb begin
    raw_full_nxt = raw_full_r;
    raw_sub_nxt  = raw_sub_r;
    if (raw_take) begin
      raw_full_nxt = 1'b1;
      raw_sub_nxt  = '0;
    end else if (raw_beat && beat_ready) begin
      raw_sub_nxt = raw_sub_r + 1'b1;
      if (raw_sub_r == 2'd3) begin
        raw_full_nxt = 1'b0;
      end
    end
    raw_last_row_nxt = raw_take ? i_ul_last : raw_last_row_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      raw_full_r  <= 1'b0;
      raw_sub_r   <= '0;
      raw_first_r <= 1'b0;
    end else begin
      raw_full_r <= raw_full_nxt;
      raw_sub_r  <= raw_sub_nxt;
      if (o_start) begin
        raw_first_r <= 1'b1;
      end else if (raw_beat && beat_ready) begin
        raw_first_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    raw_last_row_r <= raw_last_row_nxt;
    if (raw_take) begin
      raw_row_r <= i_ul_row;
    end
  end

  assign raw_bin_lo = raw_row_r[{raw_sub_r, 1'b0}];
  assign raw_bin_hi = raw_row_r[{raw_sub_r, 1'b1}];

  // Follow the output register's ready one cycle ahead, as the register sets it
  assign beat_ready_nxt = (!o_rec_valid || i_rec_ready) ||
      !((beat_valid && beat_ready) || !beat_ready);

  // Register the unload ready from the next state, so that its flop drives the port alone. It
  // is not held low in the first cycle of a reset, because the engine is reset in the same
  // cycle and nothing it hands over survives.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ul_ready_r <= 1'b0;
    end else begin
      ul_ready_r <= (state_nxt == ST_RUN) || ((state_nxt == ST_RAW) &&
          (!raw_full_nxt || (beat_ready_nxt && raw_sub_nxt == 2'd3 && !raw_last_row_nxt)));
    end
  end

  assign o_ul_ready  = ul_ready_r;

  // Hand the flags of a frame that closes no block on to the next frame of its block
  assign o_blk_save  = (state_r == ST_DRAIN) && wb_done_r && (trig_done_r || !armed_r) && !record_r;
  assign o_blk_flags = flags[FLAG_TRIG_FIRED:0];

  // Header
  always_comb begin
    flags = '0;
    flags[FLAG_DISC] = desc_r.disc;
    flags[FLAG_TRIG_HIT] = trig_hit_r && !desc_r.cfg.out_raw;
    flags[FLAG_RESTART] = desc_r.restart && !desc_r.cfg.out_raw;
    flags[FLAG_TRIG_FIRED] = trig_fired_r && !desc_r.cfg.out_raw;
    flags[FLAG_TRIG_FIRED:0] = flags[FLAG_TRIG_FIRED:0] | blk_flags_r;
    if (desc_r.cfg.out_raw) begin
      payload_bytes = 32'(1 << desc_r.cfg.log2n) << 3;
    end else begin
      payload_bytes = 32'(1 << desc_r.cfg.log2p) << 1;
    end
    header[0] = {
      desc_r.ts,
      desc_r.seq,
      desc_r.cfg.out_raw ? 8'd0 : 8'(desc_r.cfg.log2p),
      8'(desc_r.cfg.log2n),
      8'(desc_r.ch),
      desc_r.cfg.out_raw ? REC_RAW : REC_TRACE
    };
    header[1] = {
      16'(desc_r.zset),
      16'(desc_r.cfg.hop),
      8'(desc_r.cfg.win_table),
      8'(desc_r.cfg.avg_shift),
      8'(desc_r.cfg.trace_mode),
      8'(desc_r.cfg.det_mode),
      payload_bytes,
      flags,
      16'(bexp_r)
    };
    for (int k = 0; k < 8; k++) begin
      if (peak_valid[k] && !desc_r.cfg.out_raw) begin
        header[2+k/4][32*(k%4)+:32] = {peak_val[k], 16'(peak_idx[k])};
      end else begin
        header[2+k/4][32*(k%4)+:32] = {16'd0, 16'hFFFF};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_beat_r <= '0;
    end else if (state_r != ST_HEADER) begin
      hdr_beat_r <= '0;
    end else if (beat_ready) begin
      hdr_beat_r <= hdr_beat_r + 1'b1;
    end
  end

  // Form the payload beats, then the header
  always_comb begin
    beat_valid = 1'b0;
    beat.ch    = desc_r.ch;
    beat.beats = beats_r;
    beat.first = 1'b0;
    beat.last  = 1'b0;
    beat.data  = r2_out_r;
    if (state_r == ST_HEADER) begin
      beat_valid = 1'b1;
      beat.last  = (hdr_beat_r == 2'(HDR_BEATS - 1));
      beat.data  = header[hdr_beat_r];
    end else if (raw_beat) begin
      beat_valid = 1'b1;
      beat.first = raw_first_r;
      beat.data = {
        32'($signed(raw_bin_hi.im)),
        32'($signed(raw_bin_hi.re)),
        32'($signed(raw_bin_lo.im)),
        32'($signed(raw_bin_lo.re))
      };
    end else if (r2_valid_r && record_r) begin
      beat_valid = 1'b1;
      beat.first = r2_first_r;
    end
  end

  // Send the beats from registers. The stage's valid is reset, so the queue sees no beat from
  // the second cycle of a reset on, and the queue takes none in the first.
  hth_skid #(
      .WIDTH($bits(rec_beat_t))
  ) u_rec_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(beat_valid),
      .o_ready(beat_ready),
      .i_data (beat),
      .o_valid(o_rec_valid),
      .i_ready(i_rec_ready),
      .o_data (o_rec)
  );

  // Count the beats held in the output stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_held_r <= '0;
    end else begin
      out_held_r <= out_held_r + 2'(beat_valid && beat_ready) - 2'(o_rec_valid && i_rec_ready);
    end
  end

`ifndef SYNTHESIS
  int unsigned trig_wait_r;
  logic        trig_waiting_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || o_start) begin
      trig_waiting_r <= 1'b0;
    end else if (i_trig_res.valid) begin
      trig_waiting_r <= 1'b0;
    end else if (o_trig_pt.valid && o_trig_pt.last) begin
      trig_waiting_r <= 1'b1;
    end
    trig_wait_r <= trig_waiting_r ? trig_wait_r + 1 : 0;
  end

  a_ul_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ul_ready == ((state_r == ST_RUN) || raw_room))
  else $error("hth_det_pipe: registered unload ready out of step");
  a_frame_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_start |-> 32'(i_ul_info.desc.cfg.log2n) <= LOG2N_MAX &&
      (start_raw || 32'(i_ul_info.desc.cfg.log2p) <= LOG2P_MAX))
  else
    $error(
        "hth_det_pipe: frame of 2^%0d points with 2^%0d trace points",
        i_ul_info.desc.cfg.log2n,
        i_ul_info.desc.cfg.log2p
    );
  a_payload_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r2_valid_r && record_r && state_r != ST_RAW |-> beat_ready)
  else $error("hth_det_pipe: payload beat refused inside a frame");
  a_payload_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r2_valid_r |-> state_r == ST_RUN || state_r == ST_DRAIN)
  else $error("hth_det_pipe: payload beat outside its frame");
  a_word_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_done |-> wq_ready && 32'(wq_count) < WQ_DEPTH)
  else $error("hth_det_pipe: word queue overflow");
  a_trig_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trig_wait_r <= TRIG_WAIT_MAX)
  else $error("hth_det_pipe: no trigger result %0d cycles after the last point", trig_wait_r);
  a_rec_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_valid && !beat_ready |=> beat_valid && $stable(
      beat
  ))
  else $error("hth_det_pipe: record beat changed while refused");
  a_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_held_r <= 2'd2 && (o_rec_valid == (out_held_r != '0)))
  else $error("hth_det_pipe: %0d beats counted in the output stage", out_held_r);
  a_first_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ul_ready && i_ul_valid && (state_r == ST_RUN || state_r == ST_RAW) &&
    $past(
      o_start
  ) |-> i_ul_first)
  else $error("hth_det_pipe: frame does not begin with its first row");
`endif

endmodule
