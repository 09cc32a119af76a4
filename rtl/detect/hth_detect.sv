// Detector pipelines and trace store

module hth_detect
  import hth_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input static_cfg_t [NUM_CH-1:0] i_static_cfg,

    input  logic     [NUM_ENG-1:0]            i_ul_valid,
    output logic     [NUM_ENG-1:0]            o_ul_ready,
    input  cplx_t    [NUM_ENG-1:0][LANES-1:0] i_ul_row,
    input  logic     [NUM_ENG-1:0]            i_ul_first,
    input  logic     [NUM_ENG-1:0]            i_ul_last,
    input  ul_info_t [NUM_ENG-1:0]            i_ul_info,

    output trig_pt_t  [NUM_ENG-1:0] o_trig_pt,
    input  trig_res_t [NUM_ENG-1:0] i_trig_res,
    output trig_pt_t  [NUM_ENG-1:0] o_hist_pt,

    output logic      [NUM_ENG-1:0]                o_rec_valid,
    input  logic      [NUM_ENG-1:0]                i_rec_ready,
    output rec_beat_t [NUM_ENG-1:0]                o_rec,
    input  logic      [NUM_ENG-1:0][REC_BEATS_W:0] i_fifo_free,

    input  logic     i_mask_wr_valid,
    output logic     o_mask_wr_ready,
    input  mask_wr_t i_mask_wr,

    output logic [NUM_CH-1:0] o_busy
);

  logic rst_n;

  // Registered reset
  hth_rst_dist u_rst_dist (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_n)
  );

  localparam int unsigned WORD_ADDR_W = TP_W - 3;
  localparam int unsigned BLK_W = 9;

  logic     [NUM_ENG-1:0]                     pending;
  logic     [NUM_ENG-1:0]                     start;
  logic     [NUM_ENG-1:0]                     start_allow;
  logic     [NUM_ENG-1:0]                     busy;
  logic     [NUM_ENG-1:0][          CH_W-1:0] busy_ch;
  logic     [NUM_ENG-1:0]                     blk_first;
  logic     [NUM_ENG-1:0]                     blk_last;
  logic     [NUM_ENG-1:0][         BLK_W-1:0] blk_count;
  logic     [ NUM_CH-1:0][         BLK_W-1:0] blk_cnt_r;
  logic     [ NUM_CH-1:0][         BLK_W-1:0] blk_cnt_nxt;
  logic     [ NUM_CH-1:0][ FLAG_TRIG_FIRED:0] blk_flags_r;
  logic     [NUM_ENG-1:0][ FLAG_TRIG_FIRED:0] blk_prior;
  logic     [NUM_ENG-1:0]                     blk_save;
  logic     [NUM_ENG-1:0][ FLAG_TRIG_FIRED:0] blk_save_flags;

  logic     [NUM_ENG-1:0][               1:0] rd_group;
  logic     [NUM_ENG-1:0]                     rd_en;
  logic     [NUM_ENG-1:0][   WORD_ADDR_W-1:0] rd_addr;
  logic     [NUM_ENG-1:0][LANES*TSTATE_W-1:0] rd_state;
  logic     [NUM_ENG-1:0][  LANES*MASK_W-1:0] rd_mask;
  logic     [NUM_ENG-1:0]                     wr_en;
  logic     [NUM_ENG-1:0][   WORD_ADDR_W-1:0] wr_addr;
  logic     [NUM_ENG-1:0][LANES*TSTATE_W-1:0] wr_state;

  ul_info_t [NUM_ENG-1:0]                     ul_info_r;
  logic                                       mask_held_r;
  logic                                       mask_store_ready;

  // Register the unload information. The engine sets it three cycles before a frame's first
  // row and holds it to the last, so the copy is current whenever a row is offered.
  always_ff @(posedge i_clk) begin
    ul_info_r <= i_ul_info;
  end

  // Hold a mask write until the trace store has a slot for it. The store registers the write
  // itself, with copies for each of its groups.
  assign o_mask_wr_ready = !mask_held_r && rst_n;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      mask_held_r <= 1'b0;
    end else if (i_mask_wr_valid && !mask_held_r) begin
      mask_held_r <= 1'b1;
    end else if (mask_store_ready) begin
      mask_held_r <= 1'b0;
    end
  end

  function automatic logic seq_before(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;
    diff = a - b;
    return diff[SEQ_W-1];
  endfunction

  // A frame waits while the other pipeline holds or is about to take an older frame of its channel
  always_comb begin
    for (int p = 0; p < NUM_ENG; p++) begin
      int q;
      q = 1 - p;
      start_allow[p] = 1'b1;
      if (busy[q] && busy_ch[q] == ul_info_r[p].desc.ch) begin
        start_allow[p] = 1'b0;
      end
      if (pending[q] && ul_info_r[q].desc.ch == ul_info_r[p].desc.ch && seq_before(
              ul_info_r[q].desc.seq, ul_info_r[p].desc.seq
          )) begin
        start_allow[p] = 1'b0;
      end
    end
  end

  // Count block-average frames per channel from the restart
  always_comb begin
    for (int p = 0; p < NUM_ENG; p++) begin
      blk_count[p] = ul_info_r[p].desc.restart ? '0 : blk_cnt_r[ul_info_r[p].desc.ch];
      blk_first[p] = (blk_count[p] == '0);
      blk_last[p]  = (blk_count[p] >= BLK_W'((1 << ul_info_r[p].desc.cfg.avg_shift) - 1));
    end
  end

  always_comb begin
    blk_cnt_nxt = blk_cnt_r;
    for (int p = 0; p < NUM_ENG; p++) begin
      if (start[p] && !ul_info_r[p].desc.cfg.out_raw &&
          ul_info_r[p].desc.cfg.trace_mode == TRACE_BLOCK) begin
        blk_cnt_nxt[ul_info_r[p].desc.ch] = blk_last[p] ? '0 : blk_count[p] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      blk_cnt_r <= '0;
    end else begin
      blk_cnt_r <= blk_cnt_nxt;
    end
  end

  // Flags of the earlier frames of each channel's block. A channel's frames
  // never overlap in the pipelines, so a save always lands before the next
  // frame of its channel reads the entry.
  always_comb begin
    for (int p = 0; p < NUM_ENG; p++) begin
      blk_prior[p] = '0;
      if (!blk_first[p] && !ul_info_r[p].desc.cfg.out_raw &&
          ul_info_r[p].desc.cfg.trace_mode == TRACE_BLOCK) begin
        blk_prior[p] = blk_flags_r[ul_info_r[p].desc.ch];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      blk_flags_r <= '0;
    end else begin
      for (int p = 0; p < NUM_ENG; p++) begin
        if (blk_save[p]) begin
          blk_flags_r[busy_ch[p]] <= blk_save_flags[p];
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_ENG; p++) begin : g_pipe
    hth_det_pipe u_pipe (
        .i_clk        (i_clk),
        .i_rst_n      (rst_n),
        .i_static_cfg (i_static_cfg),
        .i_ul_valid   (i_ul_valid[p]),
        .o_ul_ready   (o_ul_ready[p]),
        .i_ul_row     (i_ul_row[p]),
        .i_ul_first   (i_ul_first[p]),
        .i_ul_last    (i_ul_last[p]),
        .i_ul_info    (ul_info_r[p]),
        .o_pending    (pending[p]),
        .o_start      (start[p]),
        .i_start_allow(start_allow[p]),
        .i_blk_first  (blk_first[p]),
        .i_blk_last   (blk_last[p]),
        .i_blk_flags  (blk_prior[p]),
        .o_blk_save   (blk_save[p]),
        .o_blk_flags  (blk_save_flags[p]),
        .o_busy       (busy[p]),
        .o_busy_ch    (busy_ch[p]),
        .o_trig_pt    (o_trig_pt[p]),
        .i_trig_res   (i_trig_res[p]),
        .o_hist_pt    (o_hist_pt[p]),
        .o_rec_valid  (o_rec_valid[p]),
        .i_rec_ready  (i_rec_ready[p]),
        .o_rec        (o_rec[p]),
        .i_fifo_free  (i_fifo_free[p]),
        .i_rd_group   (rd_group[p]),
        .o_rd_en      (rd_en[p]),
        .o_rd_addr    (rd_addr[p]),
        .i_rd_state   (rd_state[p]),
        .i_rd_mask    (rd_mask[p]),
        .o_wr_en      (wr_en[p]),
        .o_wr_addr    (wr_addr[p]),
        .o_wr_state   (wr_state[p])
    );
  end

  // Channels held by a pipeline or waiting at its unload
  always_comb begin
    o_busy = '0;
    for (int p = 0; p < NUM_ENG; p++) begin
      if (busy[p]) begin
        o_busy[busy_ch[p]] = 1'b1;
      end
      if (pending[p]) begin
        o_busy[ul_info_r[p].desc.ch] = 1'b1;
      end
    end
  end

  hth_det_tstore u_tstore (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .o_rd_group     (rd_group),
      .i_rd_en        (rd_en),
      .i_rd_addr      (rd_addr),
      .o_rd_state     (rd_state),
      .o_rd_mask      (rd_mask),
      .i_wr_en        (wr_en),
      .i_wr_addr      (wr_addr),
      .i_wr_state     (wr_state),
      .i_mask_wr_valid(mask_held_r),
      .o_mask_wr_ready(mask_store_ready),
      .i_mask_wr      (i_mask_wr)
  );

`ifndef SYNTHESIS
  for (genvar p = 0; p < NUM_ENG; p++) begin : g_chk
    a_ul_info_current :
    assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
      i_ul_valid[p] |-> ul_info_r[p] == i_ul_info[p])
    else $error("hth_detect: unload information of pipeline %0d changed a cycle before a row", p);
  end
  a_no_shared_start :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
    start[0] && start[1] |-> ul_info_r[0].desc.ch != ul_info_r[1].desc.ch)
  else $error("hth_detect: both pipelines start channel %0d", ul_info_r[0].desc.ch);
  a_no_shared_busy :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
    busy[0] && busy[1] |-> busy_ch[0] != busy_ch[1])
  else $error("hth_detect: both pipelines hold channel %0d", busy_ch[0]);
  a_blk_save_busy :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
    blk_save[0] && blk_save[1] |-> busy_ch[0] != busy_ch[1])
  else $error("hth_detect: both pipelines save block flags of channel %0d", busy_ch[0]);
`endif

endmodule
