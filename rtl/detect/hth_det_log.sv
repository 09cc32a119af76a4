// Power and log of one bin

module hth_det_log
  import hth_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                     i_valid,
    input cplx_t                    i_bin,
    input logic signed [BEXP_W-1:0] i_bexp,

    output logic [TVAL_W-1:0] o_log
);

  localparam int unsigned SQ_W = 2 * DATA_W - 1;
  localparam int unsigned POW_W = 2 * DATA_W;
  localparam int unsigned EXP_W = 6;
  localparam int unsigned FRAC_W = 10;
  localparam int unsigned SUM_W = 10;
  localparam int unsigned TERM_W = SUM_W + 17;
  localparam logic [16:0] DB_PER_OCTAVE = 17'd49321;

  logic        [       3:0] valid_r;
  logic signed [    SQ_W:0] re_sq;
  logic signed [    SQ_W:0] im_sq;
  logic        [  SQ_W-1:0] re_sq_r;
  logic        [  SQ_W-1:0] im_sq_r;
  logic        [ POW_W-1:0] pow_r;
  logic        [ EXP_W-1:0] lead;
  logic        [  FRAC_W:0] norm_top;
  logic        [ EXP_W-1:0] exp_r;
  logic        [FRAC_W-1:0] frac_r;
  logic                     zero_r;
  logic signed [ SUM_W-1:0] octaves;
  logic signed [TERM_W-1:0] term;
  logic        [TVAL_W-1:0] term_r;
  logic        [       7:0] logt;
  logic        [       7:0] logt_r;
  logic                     zero2_r;
  logic        [TVAL_W-1:0] log_r;

  // Track valid bins to enable the stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[2:0], i_valid};
    end
  end

  // Square the mantissas
  assign re_sq = i_bin.re * i_bin.re;
  assign im_sq = i_bin.im * i_bin.im;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      re_sq_r <= SQ_W'(re_sq);
      im_sq_r <= SQ_W'(im_sq);
    end
  end

  // Add
  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      pow_r <= POW_W'(re_sq_r) + POW_W'(im_sq_r);
    end
  end

  // Find the leading one and the ten bits below it
  always_comb begin
    lead = '0;
    for (int b = 0; b < POW_W; b++) begin
      if (pow_r[b]) begin
        lead = EXP_W'(b);
      end
    end
  end

  assign norm_top = (FRAC_W + 1)'((pow_r << (EXP_W'(POW_W - 1) - lead)) >> (POW_W - 1 - FRAC_W));

  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      exp_r  <= lead;
      frac_r <= norm_top[FRAC_W-1:0];
      zero_r <= (pow_r == '0);
    end
  end

  // Octave term and table
  assign octaves = SUM_W'($signed({1'b0, exp_r})) + (SUM_W'(i_bexp) <<< 1);
  assign term = (octaves * $signed({1'b0, DB_PER_OCTAVE}) + TERM_W'(128)) >>> 8;

  hth_det_logt u_logt (
      .i_frac(frac_r),
      .o_logt(logt)
  );

  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      term_r  <= TVAL_W'(term);
      logt_r  <= logt;
      zero2_r <= zero_r;
    end
  end

  // Sum
  always_ff @(posedge i_clk) begin
    if (valid_r[3]) begin
      log_r <= zero2_r ? '0 : term_r + TVAL_W'(logt_r);
    end
  end

  assign o_log = log_r;

`ifndef SYNTHESIS
  a_square_sign :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !re_sq[SQ_W] && !im_sq[SQ_W])
  else $error("hth_det_log: negative square");
  a_leading_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[1] && pow_r != '0 |-> norm_top[FRAC_W])
  else $error("hth_det_log: leading one lost for power %h", pow_r);
  a_term_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[2] |-> term[TERM_W-1:TVAL_W] == '0)
  else
    $error(
        "hth_det_log: octave term %0d outside 16 bits (exponent %0d, block exponent %0d)",
        term,
        exp_r,
        i_bexp
    );
`endif

endmodule
