// Zoom oscillator and mixer

module hth_zoom_mixer
  import hth_pkg::*;
  import hth_zoom_tables_pkg::*;
#(
    parameter int unsigned TAG_W = 1
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_valid,
    input  logic    [FREQ_W-1:0] i_phase,
    input  sample_t              i_sample,
    input  logic    [ TAG_W-1:0] i_tag,
    output logic                 o_valid,
    output zline_t               o_line,
    output logic    [ TAG_W-1:0] o_tag
);

  localparam int unsigned FINE_W = ZOOM_OSC_OFS_W - 1;
  localparam int unsigned FINE_LO = FREQ_W - 2 - ZOOM_OSC_IDX_W - FINE_W;
  localparam int unsigned TURN_W = ZOOM_OSC_OFS_W + $clog2(ZOOM_OSC_TURN + 1) + 1;
  localparam int unsigned TAB_S_W = ZOOM_OSC_TAB_W + 1;
  localparam int unsigned OSC_PROD_W = ZOOM_OSC_STEP_W + TAB_S_W;
  localparam int unsigned OSC_SUM_W = TAB_S_W + ZOOM_OSC_PROD_SHIFT + 1;
  localparam int unsigned MIX_PROD_W = SAMPLE_W + ZOOM_OSC_W;
  localparam int unsigned MIX_SUM_W = MIX_PROD_W + 1;
  localparam int unsigned QUAD_W = 2;

  typedef logic signed [ZOOM_OSC_W-1:0] osc_t;
  typedef logic signed [MIX_PROD_W-1:0] mix_prod_t;
  typedef logic signed [MIX_SUM_W-1:0] mix_sum_t;

  // Valid and tag pipeline
  logic [ZOOM_MIX_LAT-1:0] valid_r;
  logic [ZOOM_MIX_LAT-1:0][TAG_W-1:0] tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[ZOOM_MIX_LAT-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r <= {tag_r[ZOOM_MIX_LAT-2:0], i_tag};
  end

  // Stage 1: table read and angle step of the fine phase
  logic [2*ZOOM_OSC_TAB_W-1:0] entry_r;
  logic signed [ZOOM_OSC_STEP_W-1:0] step_r;
  logic [QUAD_W-1:0] quad_r;
  sample_t sample1_r;
  logic signed [ZOOM_OSC_OFS_W-1:0] offset;
  logic signed [TURN_W-1:0] turn;

  assign offset = {~i_phase[FINE_LO+FINE_W-1], i_phase[FINE_LO+FINE_W-2:FINE_LO], 1'b1};
  assign turn   = TURN_W'(offset) * TURN_W'(ZOOM_OSC_TURN);

  always_ff @(posedge i_clk) begin
    entry_r   <= ZOOM_OSC_TABLE[i_phase[FREQ_W-3-:ZOOM_OSC_IDX_W]];
    step_r    <= ZOOM_OSC_STEP_W'(turn >>> ZOOM_OSC_TURN_SHIFT);
    quad_r    <= i_phase[FREQ_W-1-:QUAD_W];
    sample1_r <= i_sample;
  end

  // Stage 2: first-order correction products
  logic signed [TAB_S_W-1:0] cos_tab, sin_tab;
  logic signed [TAB_S_W-1:0] cos2_r, sin2_r;
  logic signed [OSC_PROD_W-1:0] cos_corr_r, sin_corr_r;
  logic [QUAD_W-1:0] quad2_r;
  sample_t sample2_r;

  assign cos_tab = TAB_S_W'(entry_r[2*ZOOM_OSC_TAB_W-1:ZOOM_OSC_TAB_W]);
  assign sin_tab = TAB_S_W'(entry_r[ZOOM_OSC_TAB_W-1:0]);

  always_ff @(posedge i_clk) begin
    cos2_r     <= cos_tab;
    sin2_r     <= sin_tab;
    sin_corr_r <= OSC_PROD_W'(step_r) * OSC_PROD_W'(cos_tab);
    cos_corr_r <= OSC_PROD_W'(step_r) * OSC_PROD_W'(sin_tab);
    quad2_r    <= quad_r;
    sample2_r  <= sample1_r;
  end

  // Stage 3: round the first quadrant's values and fold them into the phase's quadrant
  localparam logic signed [OSC_SUM_W-1:0] OSC_HALF = OSC_SUM_W'(1) <<< (ZOOM_OSC_DROP - 1);

  logic signed [OSC_SUM_W-1:0] sin_sum, cos_sum;
  osc_t sin1, cos1;
  osc_t cos3_r, sin3_r;
  sample_t sample3_r;

  assign sin_sum = (OSC_SUM_W'(sin2_r) <<< ZOOM_OSC_PROD_SHIFT) + OSC_SUM_W'(sin_corr_r) + OSC_HALF;
  assign cos_sum = (OSC_SUM_W'(cos2_r) <<< ZOOM_OSC_PROD_SHIFT) - OSC_SUM_W'(cos_corr_r) + OSC_HALF;
  assign sin1 = ZOOM_OSC_W'(sin_sum >>> ZOOM_OSC_DROP);
  assign cos1 = ZOOM_OSC_W'(cos_sum >>> ZOOM_OSC_DROP);

  always_ff @(posedge i_clk) begin
    unique case (quad2_r)
      2'd0: begin
        cos3_r <= cos1;
        sin3_r <= sin1;
      end
      2'd1: begin
        cos3_r <= -sin1;
        sin3_r <= cos1;
      end
      2'd2: begin
        cos3_r <= -cos1;
        sin3_r <= -sin1;
      end
      default: begin
        cos3_r <= sin1;
        sin3_r <= -cos1;
      end
    endcase
    sample3_r <= sample2_r;
  end

  // Stage 4: the four real products of x * (cos - j sin)
  mix_prod_t ic_r, qs_r, qc_r, is_r;

  always_ff @(posedge i_clk) begin
    ic_r <= MIX_PROD_W'(sample3_r.i) * MIX_PROD_W'(cos3_r);
    qs_r <= MIX_PROD_W'(sample3_r.q) * MIX_PROD_W'(sin3_r);
    qc_r <= MIX_PROD_W'(sample3_r.q) * MIX_PROD_W'(cos3_r);
    is_r <= MIX_PROD_W'(sample3_r.i) * MIX_PROD_W'(sin3_r);
  end

  // Stage 5: pair sums with half an output step added
  localparam mix_sum_t MIX_HALF = MIX_SUM_W'(1) <<< (ZOOM_MIX_DROP - 1);

  mix_sum_t re5_r, im5_r;

  always_ff @(posedge i_clk) begin
    re5_r <= MIX_SUM_W'(ic_r) + MIX_SUM_W'(qs_r) + MIX_HALF;
    im5_r <= MIX_SUM_W'(qc_r) - MIX_SUM_W'(is_r) + MIX_HALF;
  end

  // Stage 6: drop the low bits, clearing the lowest kept bit on a tie
  zline_t line_nxt;
  zline_t line_r;

  function automatic logic signed [ZOOM_LINE_W-1:0] drop_even(input mix_sum_t value);
    logic signed [ZOOM_LINE_W-1:0] kept;
    logic tie;
    kept = ZOOM_LINE_W'(value >>> ZOOM_MIX_DROP);
    tie  = value[ZOOM_MIX_DROP-1:0] == '0;
    return {kept[ZOOM_LINE_W-1:1], kept[0] & !tie};
  endfunction

  assign line_nxt = '{re: drop_even(re5_r), im: drop_even(im5_r)};

  always_ff @(posedge i_clk) begin
    line_r <= line_nxt;
  end

  assign o_valid = valid_r[ZOOM_MIX_LAT-1];
  assign o_line  = line_r;
  assign o_tag   = tag_r[ZOOM_MIX_LAT-1];

`ifndef SYNTHESIS
  // First-quadrant values stay within 0 to the amplitude, so the fold cannot overflow
  a_osc_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[1] |->
      (sin_sum >= 0) && (cos_sum >= 0)
      && ((longint'(sin_sum) >>> ZOOM_OSC_DROP) <= longint'(ZOOM_OSC_AMP))
      && ((longint'(cos_sum) >>> ZOOM_OSC_DROP) <= longint'(ZOOM_OSC_AMP)))
  else $error("hth_zoom_mixer: oscillator value outside 0 to %0d", ZOOM_OSC_AMP);

  function automatic bit mix_within(input mix_sum_t value);
    longint kept;
    kept = longint'(value) >>> ZOOM_MIX_DROP;
    return kept >= -longint'(ZOOM_MIX_MAX) && kept <= longint'(ZOOM_MIX_MAX);
  endfunction

  a_mix_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[4] |-> mix_within(
      re5_r
  ) && mix_within(
      im5_r
  ))
  else $error("hth_zoom_mixer: mixed sample outside +/-%0d", ZOOM_MIX_MAX);

  a_fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ##ZOOM_MIX_LAT(o_valid == $past(
      i_valid, ZOOM_MIX_LAT
  )))
  else
    $error("hth_zoom_mixer: output valid does not follow input valid by %0d clocks", ZOOM_MIX_LAT);

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid))
  else $error("hth_zoom_mixer: input valid unknown");
`endif

endmodule
