// Zoom delay lines in the zoom unit's traffic

// The proofs of M122, M123, M124 and M126 compare the delay lines only for the inputs
// that the zoom unit can give them. A channel's k is at most LOG2D_MAX, because the
// register block accepts no larger zoom set. A mixed sample is written to stage 1 of a
// chain (a_mix_stage), a stage output to a stage from 2 to k (a_stage_range), and an
// early read is of a stage from 1 to k - 1 (a_early_role). A channel's first write
// after a reset follows a squash of that channel, because its chain starts only with
// the take of a restart, which squashes it. Other writes and reads are dropped here.
module hth_mutant_lines_env
  import hth_pkg::*;
  import hth_zoom_tables_pkg::*;
  import hth_zoom_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_CH-1:0][LOG2D_W-1:0] i_log2d,
    input logic [NUM_CH-1:0]              i_epoch,
    input logic [NUM_CH-1:0]              i_squash,

    input logic i_mix_valid,
    input lwr_t i_mix,
    input logic i_res_valid,
    input lwr_t i_res,

    output logic [1:0] o_due_valid,
    output job_t [1:0] o_due,

    output logic [1:0]              o_wr_valid,
    output logic [1:0][   CH_W-1:0] o_wr_ch,
    output logic [1:0][STAGE_W-1:0] o_wr_stage,

    input  logic                i_erd_valid,
    input  job_t                i_erd,
    output zline_t [M_TAPS-1:0] o_etaps,

    input  logic                i_frd_valid,
    input  job_t                i_frd,
    output zline_t [L_TAPS-1:0] o_ftaps
);

  logic [NUM_CH-1:0][LOG2D_W-1:0] log2d;
  logic [NUM_CH-1:0]              seen_r;
  lwr_t                           mix;
  logic                           mix_valid;
  logic                           res_valid;
  logic                           erd_valid;

  // Limit k to the largest set the register block accepts
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      log2d[c] = (i_log2d[c] > LOG2D_W'(LOG2D_MAX)) ? LOG2D_W'(LOG2D_MAX) : i_log2d[c];
    end
  end

  // Note each channel squashed since the reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= '0;
    end else begin
      seen_r <= seen_r | i_squash;
    end
  end

  // Keep the writes and reads that the zoom unit can make
  always_comb begin
    mix       = i_mix;
    mix.stage = STAGE_W'(1);
    mix_valid = i_mix_valid && seen_r[i_mix.ch] && log2d[i_mix.ch] != '0;
    res_valid = i_res_valid && seen_r[i_res.ch] && i_res.stage != '0
        && 32'(i_res.stage) < 32'(log2d[i_res.ch]);
    erd_valid = i_erd_valid && i_erd.stage != '0 && 32'(i_erd.stage) < 32'(log2d[i_erd.ch]);
  end

  hth_zoom_lines u_lines (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_log2d    (log2d),
      .i_epoch    (i_epoch),
      .i_squash   (i_squash),
      .i_mix_valid(mix_valid),
      .i_mix      (mix),
      .i_res_valid(res_valid),
      .i_res      (i_res),
      .o_due_valid(o_due_valid),
      .o_due      (o_due),
      .o_wr_valid (o_wr_valid),
      .o_wr_ch    (o_wr_ch),
      .o_wr_stage (o_wr_stage),
      .i_erd_valid(erd_valid),
      .i_erd      (i_erd),
      .o_etaps    (o_etaps),
      .i_frd_valid(i_frd_valid),
      .i_frd      (i_frd),
      .o_ftaps    (o_ftaps)
  );

endmodule
