// Early halfband stages (H_S and H_M)

module hth_zoom_fir_early
  import hth_zoom_tables_pkg::*;
#(
    parameter int unsigned TAG_W = 1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic                      i_use_hm,
    input  zline_t [ZOOM_HM_TAPS-1:0] i_taps,
    input  logic   [       TAG_W-1:0] i_tag,
    output logic                      o_valid,
    output zline_t                    o_line,
    output logic   [       TAG_W-1:0] o_tag
);

  // H_S reads the newest ZOOM_HS_TAPS entries, so both filters end on entry ZOOM_HM_TAPS - 1
  localparam int unsigned PAIRS = ZOOM_HM_PAIRS;
  localparam int unsigned HS_FIRST = ZOOM_HM_TAPS - ZOOM_HS_TAPS;
  localparam int unsigned NEWEST = ZOOM_HM_TAPS - 1;
  localparam int unsigned FOLD_W = ZOOM_LINE_W + 1;
  localparam int unsigned PROD_W = FOLD_W + ZOOM_COEF_W;
  localparam int unsigned CENTRE_SHIFT = ZOOM_COEF_FRAC - 1;

  typedef logic signed [FOLD_W-1:0] fold_t;
  typedef logic signed [ZOOM_COEF_W-1:0] coef_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [ZOOM_ACC_W-1:0] acc_t;

  // Valid and tag pipeline
  logic [ZOOM_EARLY_LAT-1:0] valid_r;
  logic [ZOOM_EARLY_LAT-1:0][TAG_W-1:0] tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[ZOOM_EARLY_LAT-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r <= {tag_r[ZOOM_EARLY_LAT-2:0], i_tag};
  end

  // Stage 1: fold the symmetric taps and pick the coefficients
  fold_t [PAIRS-1:0] fold_re_r, fold_im_r;
  coef_t [PAIRS-1:0] coef_r;
  zline_t centre_r;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PAIRS; p++) begin
      zline_t older;
      zline_t newer;
      newer = i_taps[NEWEST-2*p];
      if (i_use_hm) begin
        older = i_taps[2*p];
        coef_r[p] <= ZOOM_HM_COEF[p];
      end else if (p < ZOOM_HS_PAIRS) begin
        older = i_taps[HS_FIRST+2*p];
        coef_r[p] <= ZOOM_HS_COEF[p];
      end else begin
        older = '0;
        newer = '0;
        coef_r[p] <= '0;
      end
      fold_re_r[p] <= FOLD_W'(older.re) + FOLD_W'(newer.re);
      fold_im_r[p] <= FOLD_W'(older.im) + FOLD_W'(newer.im);
    end
    centre_r <= i_use_hm ? i_taps[(ZOOM_HM_TAPS-1)/2] : i_taps[HS_FIRST+(ZOOM_HS_TAPS-1)/2];
  end

  // Stage 2: products of the pairs, and the centre tap of one half as a shift
  prod_t [PAIRS-1:0] prod_re_r, prod_im_r;
  acc_t centre_re_r, centre_im_r;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PAIRS; p++) begin
      prod_re_r[p] <= PROD_W'(fold_re_r[p]) * PROD_W'(coef_r[p]);
      prod_im_r[p] <= PROD_W'(fold_im_r[p]) * PROD_W'(coef_r[p]);
    end
    centre_re_r <= ZOOM_ACC_W'(centre_r.re) <<< CENTRE_SHIFT;
    centre_im_r <= ZOOM_ACC_W'(centre_r.im) <<< CENTRE_SHIFT;
  end

  // Stage 3: two partial sums, half an output step in the second
  localparam int unsigned SPLIT = (PAIRS + 1) / 2;
  localparam acc_t HALF = ZOOM_ACC_W'(1) <<< (ZOOM_COEF_FRAC - 1);

  acc_t part_a_re, part_a_im, part_b_re, part_b_im;
  acc_t part_a_re_r, part_a_im_r, part_b_re_r, part_b_im_r;

  always_comb begin
    part_a_re = '0;
    part_a_im = '0;
    part_b_re = centre_re_r + HALF;
    part_b_im = centre_im_r + HALF;
    for (int p = 0; p < PAIRS; p++) begin
      if (p < SPLIT) begin
        part_a_re = part_a_re + ZOOM_ACC_W'(prod_re_r[p]);
        part_a_im = part_a_im + ZOOM_ACC_W'(prod_im_r[p]);
      end else begin
        part_b_re = part_b_re + ZOOM_ACC_W'(prod_re_r[p]);
        part_b_im = part_b_im + ZOOM_ACC_W'(prod_im_r[p]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    part_a_re_r <= part_a_re;
    part_a_im_r <= part_a_im;
    part_b_re_r <= part_b_re;
    part_b_im_r <= part_b_im;
  end

  // Stage 4: whole sum
  acc_t sum_re_r, sum_im_r;

  always_ff @(posedge i_clk) begin
    sum_re_r <= part_a_re_r + part_b_re_r;
    sum_im_r <= part_a_im_r + part_b_im_r;
  end

  // Stage 5: drop the fraction bits, clearing the lowest kept bit on a tie
  function automatic logic signed [ZOOM_LINE_W-1:0] drop_even(input acc_t value);
    logic signed [ZOOM_LINE_W-1:0] kept;
    logic tie;
    kept = ZOOM_LINE_W'(value >>> ZOOM_COEF_FRAC);
    tie  = value[ZOOM_COEF_FRAC-1:0] == '0;
    return {kept[ZOOM_LINE_W-1:1], kept[0] & !tie};
  endfunction

  zline_t line_r;

  always_ff @(posedge i_clk) begin
    line_r <= '{re: drop_even(sum_re_r), im: drop_even(sum_im_r)};
  end

  assign o_valid = valid_r[ZOOM_EARLY_LAT-1];
  assign o_line  = line_r;
  assign o_tag   = tag_r[ZOOM_EARLY_LAT-1];

`ifndef SYNTHESIS
  // Bounds of the selected filter, from the chain's L1 gains
  logic [ZOOM_EARLY_LAT-1:0] use_hm_r;

  always_ff @(posedge i_clk) begin
    use_hm_r <= {use_hm_r[ZOOM_EARLY_LAT-2:0], i_use_hm};
  end

  function automatic bit taps_within(input zline_t [ZOOM_HM_TAPS-1:0] taps, input bit use_hm);
    longint limit;
    bit ok;
    limit = use_hm ? longint'(ZOOM_HM_IN_MAX) : longint'(ZOOM_HS_IN_MAX);
    ok = 1'b1;
    for (int e = 0; e < ZOOM_HM_TAPS; e++) begin
      if (use_hm || e >= HS_FIRST) begin
        if (longint'(taps[e].re) > limit || longint'(taps[e].re) < -limit) ok = 1'b0;
        if (longint'(taps[e].im) > limit || longint'(taps[e].im) < -limit) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  function automatic bit in_bound(input acc_t value, input longint limit);
    return longint'(value) <= limit && longint'(value) >= -limit;
  endfunction

  a_input_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> taps_within(
      i_taps, i_use_hm
  ))
  else $error("hth_zoom_fir_early: tap outside the input bound of the selected filter");

  // The exact sum before rounding must lie within the L1 bound, half a step included
  a_acc_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[3] |-> in_bound(
      sum_re_r - HALF, use_hm_r[3] ? ZOOM_HM_ACC_MAX : ZOOM_HS_ACC_MAX
  ) && in_bound(
      sum_im_r - HALF, use_hm_r[3] ? ZOOM_HM_ACC_MAX : ZOOM_HS_ACC_MAX
  ))
  else $error("hth_zoom_fir_early: sum outside its L1 bound");

  a_output_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> in_bound(
      acc_t'(o_line.re), use_hm_r[4] ? longint'(ZOOM_HM_OUT_MAX) : longint'(ZOOM_HS_OUT_MAX)
  ) && in_bound(
      acc_t'(o_line.im), use_hm_r[4] ? longint'(ZOOM_HM_OUT_MAX) : longint'(ZOOM_HS_OUT_MAX)
  ))
  else $error("hth_zoom_fir_early: output outside the bound of the selected filter");

  a_fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ##ZOOM_EARLY_LAT(o_valid == $past(
      i_valid, ZOOM_EARLY_LAT
  )))
  else
    $error(
        "hth_zoom_fir_early: output valid does not follow input valid by %0d clocks", ZOOM_EARLY_LAT
    );

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid))
  else $error("hth_zoom_fir_early: input valid unknown");
`endif

endmodule
