// Reader of one record source's fresh flag, as the DMA reads it

// The DMA reads o_cand_fresh only through win_ok, and win_ok only where o_cand_valid
// is set, so the proof of M108 compares the flag behind that mask.
module hth_mutant_fresh_read
  import hth_pkg::*;
#(
    parameter int unsigned POS_W = 8
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_rec_valid,
    input  rec_beat_t                             i_rec,
    input  logic                                  i_stg_keep,
    input  logic        [RING_IDX_W-1:0]          i_stg_idx,
    input  logic        [     POS_W-1:0]          i_push_pos,
    input  static_cfg_t [    NUM_CH-1:0]          i_static_cfg,
    input  logic        [    NUM_CH-1:0][AXI_ADDR_W:0] i_ring_end,
    input  logic                                  i_cand_grant,
    input  logic                                  i_rd_en,
    output logic                                  o_fresh_read
);

  logic cand_valid;
  logic cand_fresh;

  hth_dma_src #(
      .POS_W(POS_W)
  ) u_src (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rec_valid    (i_rec_valid),
      .o_rec_ready    (),
      .i_rec          (i_rec),
      .o_fifo_free    (),
      .o_stg_first    (),
      .o_stg_ch       (),
      .o_stg_beats    (),
      .o_drop_end     (),
      .o_drop_ch      (),
      .i_stg_keep     (i_stg_keep),
      .i_stg_idx      (i_stg_idx),
      .i_push_pos     (i_push_pos),
      .i_static_cfg   (i_static_cfg),
      .i_ring_end     (i_ring_end),
      .o_cand_valid   (cand_valid),
      .o_cand_addr    (),
      .o_cand_len     (),
      .o_cand_ch      (),
      .o_cand_pos     (),
      .o_cand_rec_last(),
      .o_cand_in_ring (),
      .i_cand_grant   (i_cand_grant),
      .o_cand_idx     (),
      .o_cur_ch       (),
      .o_cur_idx      (),
      .o_cand_fresh   (cand_fresh),
      .i_rd_en        (i_rd_en),
      .o_rd_data      ()
  );

  assign o_fresh_read = cand_valid && cand_fresh;

endmodule
