// Zoom output shift and saturation

module hth_zoom_gain
  import hth_pkg::*;
  import hth_zoom_tables_pkg::*;
#(
    parameter int unsigned TAG_W = 1
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_valid,
    input  logic    [GAIN_W-1:0] i_gain,
    input  zline_t               i_line,
    input  logic    [ TAG_W-1:0] i_tag,
    output logic                 o_valid,
    output sample_t              o_sample,
    output logic                 o_sat,
    output logic    [ TAG_W-1:0] o_tag,
    output sample_t              o_sample_nxt,
    output logic                 o_sat_nxt
);

  localparam int unsigned GAIN_MAX = (1 << GAIN_W) - 1;
  localparam int unsigned SHIFT_W = ZOOM_LINE_W + GAIN_MAX;
  localparam int unsigned ROUND_W = SHIFT_W - ZOOM_GAIN_DROP;
  localparam logic signed [ROUND_W-1:0] OUT_HI = ROUND_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [ROUND_W-1:0] OUT_LO = -ROUND_W'(1 << (SAMPLE_W - 1));

  typedef logic signed [SHIFT_W-1:0] shift_t;
  typedef logic signed [ROUND_W-1:0] round_t;

  // Valid and tag pipeline
  logic [ZOOM_GAIN_LAT-1:0] valid_r;
  logic [ZOOM_GAIN_LAT-1:0][TAG_W-1:0] tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[ZOOM_GAIN_LAT-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r <= {tag_r[ZOOM_GAIN_LAT-2:0], i_tag};
  end

  // Stage 1: shift by GAIN and round off the line's fraction bits, ties to even
  function automatic round_t shift_round(input logic signed [ZOOM_LINE_W-1:0] value,
                                         input logic [GAIN_W-1:0] gain);
    shift_t shifted;
    round_t kept;
    logic   tie;
    shifted = (SHIFT_W'(value) <<< gain) + SHIFT_W'(1 << (ZOOM_GAIN_DROP - 1));
    kept = ROUND_W'(shifted >>> ZOOM_GAIN_DROP);
    tie = shifted[ZOOM_GAIN_DROP-1:0] == '0;
    return {kept[ROUND_W-1:1], kept[0] & !tie};
  endfunction

  round_t re_r, im_r;

  always_ff @(posedge i_clk) begin
    re_r <= shift_round(i_line.re, i_gain);
    im_r <= shift_round(i_line.im, i_gain);
  end

  // Stage 2: saturate to 16 bits
  function automatic logic signed [SAMPLE_W-1:0] clip(input round_t value);
    if (value > OUT_HI) return SAMPLE_W'(OUT_HI);
    if (value < OUT_LO) return SAMPLE_W'(OUT_LO);
    return SAMPLE_W'(value);
  endfunction

  sample_t sample_nxt;
  sample_t sample_r;
  logic    sat_nxt;
  logic    sat_r;

  assign sample_nxt = '{i: clip(re_r), q: clip(im_r)};
  assign sat_nxt = valid_r[0] && (re_r > OUT_HI || re_r < OUT_LO || im_r > OUT_HI || im_r < OUT_LO);

  always_ff @(posedge i_clk) begin
    sample_r <= sample_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_r <= 1'b0;
    end else begin
      sat_r <= sat_nxt;
    end
  end

  assign o_valid  = valid_r[ZOOM_GAIN_LAT-1];
  assign o_sample = sample_r;
  assign o_sat    = sat_r;
  assign o_tag    = tag_r[ZOOM_GAIN_LAT-1];

  // Give the stage-2 results a clock early too, so that a caller can merge them into a
  // register of its own in front of an output port
  assign o_sample_nxt = sample_nxt;
  assign o_sat_nxt    = sat_nxt;

`ifndef SYNTHESIS
  a_input_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |->
      (int'(i_line.re) >= -ZOOM_LINE_MAX) && (int'(i_line.im) >= -ZOOM_LINE_MAX))
  else $error("hth_zoom_gain: line component -%0d", ZOOM_LINE_MAX + 1);

  a_sat_with_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sat |-> o_valid)
  else $error("hth_zoom_gain: saturation flag without an output sample");

  a_fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ##ZOOM_GAIN_LAT(o_valid == $past(
      i_valid, ZOOM_GAIN_LAT
  )))
  else
    $error("hth_zoom_gain: output valid does not follow input valid by %0d clocks", ZOOM_GAIN_LAT);

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid))
  else $error("hth_zoom_gain: input valid unknown");
`endif

endmodule
