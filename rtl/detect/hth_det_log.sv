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
  localparam int unsigned HALF_W = DATA_W / 2;
  localparam int unsigned HIGH_W = DATA_W - HALF_W;
  localparam int unsigned HH_W = 2 * HIGH_W - 1;
  localparam int unsigned HL_W = HIGH_W + HALF_W;
  localparam int unsigned LL_W = 2 * HALF_W;
  localparam int unsigned EXP_W = 6;
  localparam int unsigned FRAC_W = 10;
  localparam int unsigned SUM_W = 10;
  localparam int unsigned TERM_W = SUM_W + 17;
  localparam logic [16:0] DB_PER_OCTAVE = 17'd49321;

  logic        [       3:0] valid_r;
  logic signed [HIGH_W-1:0] re_high;
  logic signed [HIGH_W-1:0] im_high;
  logic        [HALF_W-1:0] re_low;
  logic        [HALF_W-1:0] im_low;
  logic        [  HH_W-1:0] re_hh_r;
  logic        [  HH_W-1:0] im_hh_r;
  logic signed [  HL_W-1:0] re_hl_r;
  logic signed [  HL_W-1:0] im_hl_r;
  logic        [  LL_W-1:0] re_ll_r;
  logic        [  LL_W-1:0] im_ll_r;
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

  // Square the mantissas by halves: a signed high half and an unsigned low half, whose products
  // are each about half as deep as the whole square
  assign re_high = i_bin.re[DATA_W-1:HALF_W];
  assign im_high = i_bin.im[DATA_W-1:HALF_W];
  assign re_low  = i_bin.re[HALF_W-1:0];
  assign im_low  = i_bin.im[HALF_W-1:0];

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      re_hh_r <= HH_W'(re_high * re_high);
      im_hh_r <= HH_W'(im_high * im_high);
      re_hl_r <= re_high * $signed({1'b0, re_low});
      im_hl_r <= im_high * $signed({1'b0, im_low});
      re_ll_r <= re_low * re_low;
      im_ll_r <= im_low * im_low;
    end
  end

  // Add the six products, the cross products twice
  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      pow_r <= (POW_W'(re_hh_r) << (2 * HALF_W)) + (POW_W'(im_hh_r) << (2 * HALF_W)) +
          (POW_W'(re_hl_r) << (HALF_W + 1)) + (POW_W'(im_hl_r) << (HALF_W + 1)) +
          POW_W'(re_ll_r) + POW_W'(im_ll_r);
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
  logic signed [SQ_W:0] re_sq;
  logic signed [SQ_W:0] im_sq;

  assign re_sq = i_bin.re * i_bin.re;
  assign im_sq = i_bin.im * i_bin.im;

  a_power :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##2 pow_r == $past(
      POW_W'(re_sq) + POW_W'(im_sq), 2
  ))
  else $error("hth_det_log: power of the split squares is wrong");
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
