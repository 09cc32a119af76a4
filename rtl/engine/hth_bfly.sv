// Butterfly datapath

module hth_bfly
  import hth_pkg::*;
  import hth_engine_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_valid,
    input  logic                 i_last,
    input  logic                 i_radix2,
    input  cplx_t [   LANES-1:0] i_lane,
    input  twid_t [NUM_TWID-1:0] i_twid,
    input  logic  [ SHIFT_W-1:0] i_shift,
    output logic                 o_valid,
    output logic                 o_last,
    output cplx_t [   LANES-1:0] o_lane,
    output logic                 o_shift_busy,
    output logic                 o_bound_valid,
    output logic  [ BOUND_W-1:0] o_bound
);

  typedef struct packed {
    logic signed [SUM_W-1:0] re;
    logic signed [SUM_W-1:0] im;
  } sum_t;

  // The four real products of one complex multiply
  typedef struct packed {
    logic signed [PROD_W-1:0] rr;
    logic signed [PROD_W-1:0] ii;
    logic signed [PROD_W-1:0] ri;
    logic signed [PROD_W-1:0] ir;
  } prod_t;

  typedef struct packed {
    logic signed [ACC_W-1:0] re;
    logic signed [ACC_W-1:0] im;
  } acc_t;

  localparam int unsigned MAG_W = DATA_W;
  localparam int unsigned FIRST_TW_LANE = 2;
  localparam int unsigned DROP_W = $clog2(TW_FRAC + (1 << SHIFT_W));

  // Pipeline valid and last: input, two butterfly levels, two multiply stages, round
  logic in_valid_r, fly_valid_r, bf_valid_r, mul1_valid_r, mul2_valid_r, out_valid_r;
  logic in_last_r, fly_last_r, bf_last_r, mul1_last_r, mul2_last_r, out_last_r;
  logic in_radix2_r, fly_radix2_r;

  cplx_t [LANES-1:0] in_lane_r;
  sum_t [LANES-1:0] fly_r;
  sum_t [LANES-1:0] bf_nxt;
  sum_t [LANES-1:0] bf_r;
  prod_t [LANES-1:0] mul1_r;
  acc_t [LANES-1:0] mul2_r;
  cplx_t [LANES-1:0] out_nxt;
  cplx_t [LANES-1:0] out_r;
  logic signed [ACC_W-1:0] round_const_r;
  logic [DROP_W-1:0] drop_r;
  logic [ACC_W-1:0] low_mask_r;
  twid_t [NUM_TWID-1:0] twid_r;

  // Control pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r   <= 1'b0;
      fly_valid_r  <= 1'b0;
      bf_valid_r   <= 1'b0;
      mul1_valid_r <= 1'b0;
      mul2_valid_r <= 1'b0;
      out_valid_r  <= 1'b0;
      in_last_r    <= 1'b0;
      fly_last_r   <= 1'b0;
      bf_last_r    <= 1'b0;
      mul1_last_r  <= 1'b0;
      mul2_last_r  <= 1'b0;
      out_last_r   <= 1'b0;
      in_radix2_r  <= 1'b0;
      fly_radix2_r <= 1'b0;
    end else begin
      in_valid_r   <= i_valid;
      fly_valid_r  <= in_valid_r;
      bf_valid_r   <= fly_valid_r;
      mul1_valid_r <= bf_valid_r;
      mul2_valid_r <= mul1_valid_r;
      out_valid_r  <= mul2_valid_r;
      in_last_r    <= i_valid && i_last;
      fly_last_r   <= in_last_r;
      bf_last_r    <= fly_last_r;
      mul1_last_r  <= bf_last_r;
      mul2_last_r  <= mul1_last_r;
      out_last_r   <= mul2_last_r;
      if (i_valid) begin
        in_radix2_r <= i_radix2;
      end
      fly_radix2_r <= in_radix2_r;
    end
  end

  // Register the input lanes. Radix 4 pairs lane b with 4 + b and lane 2 + b with 6 + b, so
  // those pairs are moved onto neighbouring lanes, and both radices share the first adder level.
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      if (i_radix2) begin
        in_lane_r <= i_lane;
      end else begin
        for (int b = 0; b < 2; b++) begin
          in_lane_r[4*b]   <= i_lane[b];
          in_lane_r[4*b+1] <= i_lane[4+b];
          in_lane_r[4*b+2] <= i_lane[2+b];
          in_lane_r[4*b+3] <= i_lane[6+b];
        end
      end
    end
  end

  // Form four radix-2 butterflies and register them
  sum_t [LANES-1:0] wide;
  sum_t [LANES-1:0] radix2;
  sum_t [LANES-1:0] radix4;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      wide[lane] = '{re: SUM_W'(in_lane_r[lane].re), im: SUM_W'(in_lane_r[lane].im)};
    end
    for (int c = 0; c < 4; c++) begin
      radix2[2*c]   = '{re: wide[2*c].re + wide[2*c+1].re, im: wide[2*c].im + wide[2*c+1].im};
      radix2[2*c+1] = '{re: wide[2*c].re - wide[2*c+1].re, im: wide[2*c].im - wide[2*c+1].im};
    end
  end

  always_ff @(posedge i_clk) begin
    fly_r <= radix2;
  end

  // Combine them into two radix-4 butterflies in a radix-4 stage
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      sum_t s02, d02, s13, d13;
      s02 = fly_r[4*b];
      d02 = fly_r[4*b+1];
      s13 = fly_r[4*b+2];
      d13 = fly_r[4*b+3];
      radix4[b] = '{re: s02.re + s13.re, im: s02.im + s13.im};
      radix4[2+b] = '{re: d02.re + d13.im, im: d02.im - d13.re};
      radix4[4+b] = '{re: s02.re - s13.re, im: s02.im - s13.im};
      radix4[6+b] = '{re: d02.re - d13.im, im: d02.im + d13.re};
    end
  end

  assign bf_nxt = fly_radix2_r ? fly_r : radix4;

  always_ff @(posedge i_clk) begin
    bf_r <= bf_nxt;
  end

  // Hold the twiddles a cycle to meet their butterfly outputs
  always_ff @(posedge i_clk) begin
    twid_r <= i_twid;
  end

  // Multiply stage 1: the four real products of every lane. Outputs k = 0 multiply by T(0),
  // which is a shift, so lanes 0 and 1 have no multipliers.
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [PROD_W-1:0] y_re, y_im;
      y_re = PROD_W'(bf_r[lane].re);
      y_im = PROD_W'(bf_r[lane].im);
      if (lane < FIRST_TW_LANE) begin
        mul1_r[lane].rr <= y_re <<< TW_FRAC;
        mul1_r[lane].ii <= '0;
        mul1_r[lane].ri <= '0;
        mul1_r[lane].ir <= y_im <<< TW_FRAC;
      end else begin
        mul1_r[lane].rr <= y_re * PROD_W'(twid_r[lane-FIRST_TW_LANE].re);
        mul1_r[lane].ii <= y_im * PROD_W'(twid_r[lane-FIRST_TW_LANE].im);
        mul1_r[lane].ri <= y_re * PROD_W'(twid_r[lane-FIRST_TW_LANE].im);
        mul1_r[lane].ir <= y_im * PROD_W'(twid_r[lane-FIRST_TW_LANE].re);
      end
    end
  end

  // Multiply stage 2: pair sums with half an output step added
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      mul2_r[lane].re <= ACC_W'(mul1_r[lane].rr) - ACC_W'(mul1_r[lane].ii) + round_const_r;
      mul2_r[lane].im <= ACC_W'(mul1_r[lane].ri) + ACC_W'(mul1_r[lane].ir) + round_const_r;
    end
  end

  // Decode the stage shift a cycle ahead of its use, off the multiply path
  always_ff @(posedge i_clk) begin
    round_const_r <= ACC_W'(1) << (DROP_W'(TW_FRAC - 1) + DROP_W'(i_shift));
    drop_r        <= DROP_W'(TW_FRAC) + DROP_W'(i_shift);
    low_mask_r    <= (ACC_W'(1) << (DROP_W'(TW_FRAC) + DROP_W'(i_shift))) - ACC_W'(1);
  end

  // Round: drop 16 + sh bits, and clear the result's lowest bit on a tie
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [DATA_W-1:0] re_q;
      logic [DATA_W-1:0] im_q;
      logic              re_tie;
      logic              im_tie;
      re_q = DATA_W'(mul2_r[lane].re >>> drop_r);
      im_q = DATA_W'(mul2_r[lane].im >>> drop_r);
      re_tie = (mul2_r[lane].re & low_mask_r) == '0;
      im_tie = (mul2_r[lane].im & low_mask_r) == '0;
      out_nxt[lane] = '{
          re: {re_q[DATA_W-1:1], re_q[0] & !re_tie},
          im: {im_q[DATA_W-1:1], im_q[0] & !im_tie}
      };
    end
  end

  always_ff @(posedge i_clk) begin
    out_r <= out_nxt;
  end

  assign o_valid      = out_valid_r;
  assign o_last       = out_last_r;
  assign o_lane       = out_r;
  assign o_shift_busy = bf_valid_r || mul1_valid_r || mul2_valid_r;

  // Growth measurement: m(I,Q) = max + ((7 min + 15) >> 4), then the maximum
  logic mag_valid_r, bnd_valid_r, tree_valid_r;
  logic mag_last_r, bnd_last_r, tree_last_r;
  logic [  LANES-1:0][  MAG_W-1:0] mag_max_r;
  logic [  LANES-1:0][  MAG_W-1:0] mag_min_r;
  logic [  LANES-1:0][BOUND_W-1:0] bnd_r;
  logic [BOUND_W-1:0]              tree_nxt;
  logic [BOUND_W-1:0]              tree_r;
  logic [BOUND_W-1:0]              run_r;
  logic [BOUND_W-1:0]              run_max;
  logic                            bound_valid_r;
  logic [BOUND_W-1:0]              bound_r;

  function automatic logic [MAG_W-1:0] magnitude(input logic signed [DATA_W-1:0] value);
    return value[DATA_W-1] ? MAG_W'(-value) : MAG_W'(value);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mag_valid_r   <= 1'b0;
      bnd_valid_r   <= 1'b0;
      tree_valid_r  <= 1'b0;
      mag_last_r    <= 1'b0;
      bnd_last_r    <= 1'b0;
      tree_last_r   <= 1'b0;
      run_r         <= '0;
      bound_valid_r <= 1'b0;
      bound_r       <= '0;
    end else begin
      mag_valid_r   <= out_valid_r;
      bnd_valid_r   <= mag_valid_r;
      tree_valid_r  <= bnd_valid_r;
      mag_last_r    <= out_last_r;
      bnd_last_r    <= mag_last_r;
      tree_last_r   <= bnd_last_r;
      bound_valid_r <= tree_last_r;
      if (tree_valid_r) begin
        run_r <= tree_last_r ? '0 : run_max;
      end
      if (tree_last_r) begin
        bound_r <= run_max;
      end
    end
  end

  // Sort each output's components by size
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [MAG_W-1:0] re_mag, im_mag;
      re_mag = magnitude(out_r[lane].re);
      im_mag = magnitude(out_r[lane].im);
      mag_max_r[lane] <= (re_mag > im_mag) ? re_mag : im_mag;
      mag_min_r[lane] <= (re_mag > im_mag) ? im_mag : re_mag;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [MAG_W+3:0] scaled;
      scaled = ((MAG_W + 4)'(mag_min_r[lane]) << 3) - (MAG_W + 4)'(mag_min_r[lane]) + (MAG_W + 4)'(15);
      bnd_r[lane] <= BOUND_W'(mag_max_r[lane]) + BOUND_W'(scaled >> 4);
    end
  end

  // Take the largest of eight bounds with all pairs compared at once. On a tie the lower lane
  // wins, so exactly one lane is picked.
  always_comb begin
    logic [LANES-1:0] wins;
    for (int lane = 0; lane < LANES; lane++) begin
      wins[lane] = 1'b1;
      for (int other = 0; other < LANES; other++) begin
        if (other < lane && !(bnd_r[lane] > bnd_r[other])) begin
          wins[lane] = 1'b0;
        end
        if (other > lane && !(bnd_r[lane] >= bnd_r[other])) begin
          wins[lane] = 1'b0;
        end
      end
    end
    tree_nxt = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      tree_nxt = tree_nxt | (bnd_r[lane] & {BOUND_W{wins[lane]}});
    end
  end

  always_ff @(posedge i_clk) begin
    tree_r <= tree_nxt;
  end

  assign run_max       = (tree_r > run_r) ? tree_r : run_r;
  assign o_bound_valid = bound_valid_r;
  assign o_bound       = bound_r;

`ifndef SYNTHESIS
  // Every rounded output must lie within +/-131071 before it is cut to 18 bits
  logic [LANES-1:0] fits;
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      longint re_full, im_full;
      re_full = longint'(mul2_r[lane].re) >>> drop_r;
      im_full = longint'(mul2_r[lane].im) >>> drop_r;
      fits[lane] = (re_full >= -longint'(DATA_MAX)) && (re_full <= longint'(DATA_MAX))
          && (im_full >= -longint'(DATA_MAX)) && (im_full <= longint'(DATA_MAX));
    end
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mul2_valid_r |-> &fits)
  else $error("hth_bfly: rounded output outside +/-131071");

  function automatic bit in_range(cplx_t [LANES-1:0] lanes);
    bit ok;
    ok = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (int'(lanes[lane].re) < -DATA_MAX || int'(lanes[lane].im) < -DATA_MAX) ok = 1'b0;
    end
    return ok;
  endfunction

  // Inputs stay inside +/-131071, as every stage output and every window output does
  a_input_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_valid_r |-> in_range(in_lane_r))
  else $error("hth_bfly: input component -131072");

  a_stage_last_with_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!mul1_last_r || mul1_valid_r) && (!mul2_last_r || mul2_valid_r) && (!o_last || o_valid))
  else $error("hth_bfly: last marker without valid in the pipeline");

  a_last_with_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_last |-> i_valid)
  else $error("hth_bfly: last without valid");
`endif

endmodule
