// Histogram banks on a sixteen-port wheel

module hth_persist_banks
  import hth_pkg::*;
  import hth_persist_pkg::*;
#(
    parameter int unsigned ROW_W = 12
) (
    input logic i_clk,
    input logic i_rst_n,

    output logic [WHEEL_W-1:0] o_wheel,

    // Port o reaches bank (2 * wheel + o) mod 16; read data one cycle later
    input  logic [PORTS-1:0]              i_en,
    input  logic [PORTS-1:0]              i_we,
    input  logic [PORTS-1:0][  ROW_W-1:0] i_addr,
    input  logic [PORTS-1:0][HCELL_W-1:0] i_wdata,
    output logic [PORTS-1:0][HCELL_W-1:0] o_rdata
);

  localparam int unsigned BANKS = 1 << BANK_W;
  localparam int unsigned SLICES = 4;
  localparam int unsigned SLICE_W = 2;
  localparam int unsigned WORDS = (1 << ROW_W) / SLICES;
  localparam int unsigned WORD_W = SLICES * HCELL_W;

  logic [WHEEL_W-1:0]                    wheel_r;
  logic [WHEEL_W-1:0]                    wheel_prev;
  logic [  BANKS-1:0]                    bank_en;
  logic [  BANKS-1:0]                    bank_we;
  logic [  BANKS-1:0][ROW_W-SLICE_W-1:0] bank_word;
  logic [  BANKS-1:0][      SLICE_W-1:0] bank_slice;
  logic [  BANKS-1:0][      SLICE_W-1:0] bank_slice_r;
  logic [  BANKS-1:0][       WORD_W-1:0] bank_wdata;
  logic [  BANKS-1:0][       WORD_W-1:0] bank_wmask;
  logic [  BANKS-1:0][       WORD_W-1:0] bank_rdata;

  // Turn the wheel
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wheel_r <= '0;
    end else begin
      wheel_r <= wheel_r + 1'b1;
    end
  end

  assign o_wheel = wheel_r;
  assign wheel_prev = wheel_r - 1'b1;

  // Give each bank the port that the wheel brings to it. A bank word holds four cells, and a
  // write masks in the one cell it changes.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic [BANK_W-1:0] port;
      port          = BANK_W'(b) - {wheel_r, 1'b0};
      bank_en[b]    = i_en[port];
      bank_we[b]    = i_we[port];
      bank_word[b]  = i_addr[port][ROW_W-1:SLICE_W];
      bank_slice[b] = i_addr[port][SLICE_W-1:0];
      bank_wdata[b] = {SLICES{i_wdata[port]}};
      bank_wmask[b] = WORD_W'({HCELL_W{1'b1}}) << (HCELL_W * bank_slice[b]);
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    hth_ram_sp #(
        .DEPTH(WORDS),
        .WIDTH(WORD_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_en[b]),
        .i_we   (bank_we[b]),
        .i_addr (bank_word[b]),
        .i_wdata(bank_wdata[b]),
        .i_wmask(bank_wmask[b]),
        .o_rdata(bank_rdata[b])
    );
  end

  always_ff @(posedge i_clk) begin
    bank_slice_r <= bank_slice;
  end

  // Return each port the cell of the bank it reached in the previous cycle
  always_comb begin
    for (int o = 0; o < PORTS; o++) begin
      logic [BANK_W-1:0] bank;
      bank       = BANK_W'(o) + {wheel_prev, 1'b0};
      o_rdata[o] = bank_rdata[bank][HCELL_W*bank_slice_r[bank]+:HCELL_W];
    end
  end

`ifndef SYNTHESIS
  a_we_en :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_we & ~i_en) == '0)
  else $error("hth_persist_banks: write enable without enable");
`endif

endmodule
