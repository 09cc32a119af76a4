// Stage configuration decode

module hth_fft_stage_cfg
  import hth_pkg::*;
  import hth_engine_pkg::*;
#(
    parameter int unsigned ADDR_W = ENG_ADDR_W
) (
    input  logic [ LOG2N_W-1:0] i_log2n,
    input  logic [ STAGE_W-1:0] i_stage,
    output logic                o_last,
    output logic                o_radix2,
    output logic [  ADDR_W-1:0] o_rd_free,
    output logic [  ADDR_W-1:0] o_rd_pair,
    output logic [  ADDR_W-1:0] o_rd_digit,
    output logic                o_wr_reverse,
    output logic [  ADDR_W-1:0] o_wr_free,
    output logic [  ADDR_W-1:0] o_wr_pair,
    output logic [  ADDR_W-1:0] o_wr_digit,
    output logic [TW_CNT_W-1:0] o_tw_step,
    output logic [TW_CNT_W-1:0] o_tw_half
);

  localparam int unsigned DIGITS = ADDR_W / 2;

  function automatic logic [ADDR_W-1:0] digit_reverse(input logic [ADDR_W-1:0] value);
    logic [ADDR_W-1:0] result;
    for (int t = 0; t < DIGITS; t++) begin
      result[2*t+:2] = value[2*(DIGITS-1-t)+:2];
    end
    return result;
  endfunction

  function automatic logic [ADDR_W-1:0] one_hot(input logic [LOG2N_W-1:0] position);
    return ADDR_W'(1) << position;
  endfunction

  logic [LOG2N_W-1:0] stages;
  logic [LOG2N_W-1:0] rd_digit_pos;
  logic [LOG2N_W-1:0] rd_pair_pos;
  logic [LOG2N_W-1:0] wr_digit_pos;
  logic [LOG2N_W-1:0] wr_pair_pos;
  logic [LOG2N_W-1:0] mid_digit_pos;
  logic [ ADDR_W-1:0] full;
  logic [ ADDR_W-1:0] wr_fixed;
  logic [ TW_CNT_W:0] step_wide;

  assign stages = (i_log2n + 1'b1) >> 1;
  assign o_last = (LOG2N_W'(i_stage) == stages);
  assign o_radix2 = o_last && i_log2n[0];
  assign mid_digit_pos = i_log2n - LOG2N_W'({i_stage, 1'b0});
  assign full = (ADDR_W'(1) << i_log2n) - 1'b1;

  // Pick the varying bits of each access group
  always_comb begin
    if (!o_last) begin
      rd_digit_pos = mid_digit_pos;
      rd_pair_pos  = '0;
      wr_digit_pos = mid_digit_pos;
      wr_pair_pos  = '0;
    end else if (i_log2n[0]) begin
      rd_digit_pos = i_log2n - LOG2N_W'(2);
      rd_pair_pos  = '0;
      wr_digit_pos = '0;
      wr_pair_pos  = i_log2n - LOG2N_W'(1);
    end else begin
      rd_digit_pos = '0;
      rd_pair_pos  = i_log2n - LOG2N_W'(2);
      wr_digit_pos = i_log2n - LOG2N_W'(2);
      wr_pair_pos  = '0;
    end
  end

  assign o_rd_pair    = one_hot(rd_pair_pos);
  assign o_rd_digit   = one_hot(rd_digit_pos);
  assign o_rd_free    = full & ~(o_rd_pair | o_rd_digit | (o_rd_digit << 1));

  // Write the last stage in bin order through a digit-reversed counter
  assign o_wr_reverse = o_last;
  assign o_wr_pair    = one_hot(wr_pair_pos);
  assign o_wr_digit   = one_hot(wr_digit_pos);
  assign wr_fixed     = full & ~(o_wr_pair | o_wr_digit | (o_wr_digit << 1));
  assign o_wr_free    = o_last ? digit_reverse(wr_fixed) : wr_fixed;

  // Step the twiddle base by 2^(12-d) per group of two butterflies
  assign step_wide    = (TW_CNT_W + 1)'(1) << (4'd12 - mid_digit_pos);
  assign o_tw_step    = o_last ? '0 : step_wide[TW_CNT_W-1:0];
  assign o_tw_half    = o_last ? '0 : step_wide[TW_CNT_W:1];

`ifndef SYNTHESIS
  // Each generator leaves exactly log2(N) - 3 bits to its group counter
  always_comb begin
    if (i_log2n >= LOG2N_W'(4) && 32'(i_log2n) <= ADDR_W && i_stage != '0
        && LOG2N_W'(i_stage) <= stages) begin
      a_group_bits :
      assert final ($countones(
          o_rd_free
      ) == 32'(i_log2n) - 3 && $countones(
          o_wr_free
      ) == 32'(i_log2n) - 3)
      else $error("hth_fft_stage_cfg: free bits do not match N/8 groups");
    end
  end
`endif

endmodule
