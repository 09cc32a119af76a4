// Set address generator

module hth_fft_agen #(
    parameter int unsigned ADDR_W = 12,
    parameter int unsigned ROW_W  = ADDR_W - 3
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_clear,
    input  logic                         i_advance,
    input  logic [ADDR_W-1:0]            i_free,
    input  logic                         i_reverse,
    input  logic [ADDR_W-1:0]            i_pair,
    input  logic [ADDR_W-1:0]            i_digit,
    output logic [ADDR_W-1:0]            o_addr,
    output logic [       7:0][      2:0] o_bank_of_lane,
    output logic [       7:0][      2:0] o_lane_of_bank,
    output logic [       7:0][ROW_W-1:0] o_row_of_bank,
    output logic                         o_rank_ok
);

  localparam int unsigned LANE_N = 8;
  localparam int unsigned DIGITS = ADDR_W / 2;

  // Bank of an address: bit 0 over the XOR of all two-bit digits
  function automatic logic [2:0] bank_of(input logic [ADDR_W-1:0] addr);
    logic [1:0] fold;
    fold = '0;
    for (int t = 0; t < DIGITS; t++) begin
      fold ^= addr[2*t+:2];
    end
    return {addr[0], fold};
  endfunction

  // Mirror the digit order, keeping bit order inside each digit
  function automatic logic [ADDR_W-1:0] digit_reverse(input logic [ADDR_W-1:0] value);
    logic [ADDR_W-1:0] result;
    for (int t = 0; t < DIGITS; t++) begin
      result[2*t+:2] = value[2*(DIGITS-1-t)+:2];
    end
    return result;
  endfunction

  logic [ADDR_W-1:0]             count_r;
  logic [ADDR_W-1:0]             count_nxt;
  logic [ADDR_W-1:0]             addr;
  logic [       2:0]             base_bank;
  logic [       2:0][       2:0] column;
  logic [       2:0][       2:0] inverse;
  logic [ADDR_W-1:0]             pair_high;
  logic [       7:0][       2:0] offset;
  logic [       7:0][       2:0] lane_sel;
  logic [       7:0][ADDR_W-1:0] bank_addr;

  // Count through the free bits only: carries skip the fixed bits
  always_comb begin
    count_nxt = count_r;
    if (i_clear) begin
      count_nxt = '0;
    end else if (i_advance) begin
      count_nxt = ((count_r | ~i_free) + 1'b1) & i_free;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  assign addr      = i_reverse ? digit_reverse(count_r) : count_r;
  assign o_addr    = addr;
  assign base_bank = bank_of(addr);
  assign pair_high = i_digit << 1;

  // Bank columns of the three lane bits
  assign column[0] = bank_of(i_pair);
  assign column[1] = bank_of(i_digit);
  assign column[2] = bank_of(pair_high);

  // Invert the lane-to-bank matrix by its adjugate over GF(2)
  always_comb begin
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j < 3; j++) begin
        inverse[i][j] = (column[(i+1)%3][(j+1)%3] & column[(i+2)%3][(j+2)%3])
            ^ (column[(i+2)%3][(j+1)%3] & column[(i+1)%3][(j+2)%3]);
      end
    end
  end

  // Expand the determinant along bank bit 0
  assign o_rank_ok = (column[0][0] & inverse[0][0]) ^ (column[1][0] & inverse[1][0])
      ^ (column[2][0] & inverse[2][0]);

  // Map lanes to banks and banks back to lanes
  always_comb begin
    for (int lane = 0; lane < LANE_N; lane++) begin
      o_bank_of_lane[lane] = base_bank ^ (lane[0] ? column[0] : 3'd0)
          ^ (lane[1] ? column[1] : 3'd0) ^ (lane[2] ? column[2] : 3'd0);
    end
    for (int bank = 0; bank < LANE_N; bank++) begin
      offset[bank] = 3'(bank) ^ base_bank;
      for (int i = 0; i < 3; i++) begin
        lane_sel[bank][i] = ^(offset[bank] &{inverse[i][2], inverse[i][1], inverse[i][0]});
      end
      bank_addr[bank] = addr | (lane_sel[bank][0] ? i_pair : '0)
          | (lane_sel[bank][1] ? i_digit : '0) | (lane_sel[bank][2] ? pair_high : '0);
      o_lane_of_bank[bank] = lane_sel[bank];
      o_row_of_bank[bank] = bank_addr[bank][ROW_W+2:3];
    end
  end

`ifndef SYNTHESIS
  a_count_in_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_advance |-> (count_r & ~i_free) == '0)
  else $error("hth_fft_agen: counter left its free bits");

  a_row_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_advance |-> ((addr | i_pair | i_digit | pair_high) >> (ROW_W + 3)) == '0)
  else $error("hth_fft_agen: address above the set's rows");

  a_clear_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |=> count_r == '0)
  else $error("hth_fft_agen: counter not cleared");
`endif

endmodule
