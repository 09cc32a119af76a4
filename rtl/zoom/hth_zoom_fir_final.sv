// Final halfband stage (H_L)

module hth_zoom_fir_final
  import hth_zoom_tables_pkg::*;
#(
    parameter int unsigned TAG_W = 1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  zline_t [ZOOM_HL_TAPS-1:0] i_taps,
    input  logic   [       TAG_W-1:0] i_tag,
    output logic                      o_valid,
    output zline_t                    o_line,
    output logic   [       TAG_W-1:0] o_tag
);

  localparam int unsigned PAIRS = ZOOM_HL_PAIRS;
  localparam int unsigned GROUPS = 4;
  localparam int unsigned FOLD_W = ZOOM_LINE_W + 1;
  localparam int unsigned PROD_W = FOLD_W + ZOOM_COEF_W;
  localparam int unsigned CENTRE_SHIFT = ZOOM_COEF_FRAC - 1;

  typedef logic signed [FOLD_W-1:0] fold_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [ZOOM_ACC_W-1:0] acc_t;

  // Valid and tag pipeline
  logic [ZOOM_FINAL_LAT-1:0] valid_r;
  logic [ZOOM_FINAL_LAT-1:0][TAG_W-1:0] tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[ZOOM_FINAL_LAT-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r <= {tag_r[ZOOM_FINAL_LAT-2:0], i_tag};
  end

  // Stage 1: fold the symmetric taps of I and Q
  fold_t [PAIRS-1:0] fold_re_r, fold_im_r;
  zline_t centre_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int p = 0; p < PAIRS; p++) begin
        fold_re_r[p] <= FOLD_W'(i_taps[2*p].re) + FOLD_W'(i_taps[ZOOM_HL_TAPS-1-2*p].re);
        fold_im_r[p] <= FOLD_W'(i_taps[2*p].im) + FOLD_W'(i_taps[ZOOM_HL_TAPS-1-2*p].im);
      end
      centre_r <= i_taps[(ZOOM_HL_TAPS-1)/2];
    end
  end

  // Stage 2: one set of multipliers takes I in the first clock and Q in the second
  logic second;
  prod_t [PAIRS-1:0] prod_r;
  acc_t centre_prod_r;

  assign second = valid_r[1];

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PAIRS; p++) begin
      prod_r[p] <= PROD_W'(second ? fold_im_r[p] : fold_re_r[p]) * PROD_W'(ZOOM_HL_COEF[p]);
    end
    centre_prod_r <= ZOOM_ACC_W'(second ? centre_r.im : centre_r.re) <<< CENTRE_SHIFT;
  end

  // Stage 3: four group sums, half an output step in the last
  localparam acc_t HALF = ZOOM_ACC_W'(1) <<< (ZOOM_COEF_FRAC - 1);

  acc_t [GROUPS-1:0] group;
  acc_t [GROUPS-1:0] group_r;

  always_comb begin
    group = '0;
    group[GROUPS-1] = centre_prod_r + HALF;
    for (int p = 0; p < PAIRS; p++) begin
      group[p%GROUPS] = group[p%GROUPS] + ZOOM_ACC_W'(prod_r[p]);
    end
  end

  always_ff @(posedge i_clk) begin
    group_r <= group;
  end

  // Stage 4: whole sum
  acc_t sum_r;

  always_ff @(posedge i_clk) begin
    sum_r <= group_r[0] + group_r[1] + group_r[2] + group_r[3];
  end

  // Stage 5: drop the fraction bits, clearing the lowest kept bit on a tie. I waits a clock for Q.
  function automatic logic signed [ZOOM_LINE_W-1:0] drop_even(input acc_t value);
    logic signed [ZOOM_LINE_W-1:0] kept;
    logic tie;
    kept = ZOOM_LINE_W'(value >>> ZOOM_COEF_FRAC);
    tie  = value[ZOOM_COEF_FRAC-1:0] == '0;
    return {kept[ZOOM_LINE_W-1:1], kept[0] & !tie};
  endfunction

  logic signed [ZOOM_LINE_W-1:0] re_r;
  logic signed [ZOOM_LINE_W-1:0] im_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[3]) begin
      re_r <= drop_even(sum_r);
    end
    if (valid_r[4]) begin
      im_r <= drop_even(sum_r);
    end
  end

  assign o_valid = valid_r[ZOOM_FINAL_LAT-1];
  assign o_line  = '{re: re_r, im: im_r};
  assign o_tag   = tag_r[ZOOM_FINAL_LAT-1];

`ifndef SYNTHESIS
  function automatic bit taps_within(input zline_t [ZOOM_HL_TAPS-1:0] taps);
    bit ok;
    ok = 1'b1;
    for (int e = 0; e < ZOOM_HL_TAPS; e++) begin
      if (int'(taps[e].re) > ZOOM_HL_IN_MAX || int'(taps[e].re) < -ZOOM_HL_IN_MAX) ok = 1'b0;
      if (int'(taps[e].im) > ZOOM_HL_IN_MAX || int'(taps[e].im) < -ZOOM_HL_IN_MAX) ok = 1'b0;
    end
    return ok;
  endfunction

  // One output takes two clocks of the multipliers
  a_valid_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |=> !i_valid)
  else $error("hth_zoom_fir_final: input valid in two clocks in a row");

  a_input_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> taps_within(i_taps))
  else $error("hth_zoom_fir_final: tap outside +/-%0d", ZOOM_HL_IN_MAX);

  // The exact sum before rounding must lie within the L1 bound, half a step included
  a_acc_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (valid_r[3] || valid_r[4]) |->
      (longint'(sum_r) - longint'(HALF) <= ZOOM_HL_ACC_MAX)
      && (longint'(sum_r) - longint'(HALF) >= -ZOOM_HL_ACC_MAX))
  else $error("hth_zoom_fir_final: sum outside its L1 bound");

  a_output_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |->
      (int'(o_line.re) <= ZOOM_HL_OUT_MAX) && (int'(o_line.re) >= -ZOOM_HL_OUT_MAX)
      && (int'(o_line.im) <= ZOOM_HL_OUT_MAX) && (int'(o_line.im) >= -ZOOM_HL_OUT_MAX))
  else $error("hth_zoom_fir_final: output outside +/-%0d", ZOOM_HL_OUT_MAX);

  a_fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ##ZOOM_FINAL_LAT(o_valid == $past(
      i_valid, ZOOM_FINAL_LAT
  )))
  else
    $error(
        "hth_zoom_fir_final: output valid does not follow input valid by %0d clocks", ZOOM_FINAL_LAT
    );

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid))
  else $error("hth_zoom_fir_final: input valid unknown");
`endif

endmodule
