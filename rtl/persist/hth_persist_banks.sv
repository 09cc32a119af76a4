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
  localparam int unsigned ROWS = 1 << ROW_W;

  logic [WHEEL_W-1:0]              wheel_r;
  logic [WHEEL_W-1:0]              wheel_prev;
  logic [  BANKS-1:0]              bank_en;
  logic [  BANKS-1:0]              bank_we;
  logic [  BANKS-1:0][  ROW_W-1:0] bank_addr;
  logic [  BANKS-1:0][HCELL_W-1:0] bank_wdata;
  logic [  BANKS-1:0][HCELL_W-1:0] bank_rdata;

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

  // Give each bank the port that the wheel brings to it
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic [BANK_W-1:0] port;
      port          = BANK_W'(b) - {wheel_r, 1'b0};
      bank_en[b]    = i_en[port];
      bank_we[b]    = i_we[port];
      bank_addr[b]  = i_addr[port];
      bank_wdata[b] = i_wdata[port];
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    hth_ram_sp #(
        .DEPTH(ROWS),
        .WIDTH(HCELL_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_en[b]),
        .i_we   (bank_we[b]),
        .i_addr (bank_addr[b]),
        .i_wdata(bank_wdata[b]),
        .i_wmask({HCELL_W{1'b1}}),
        .o_rdata(bank_rdata[b])
    );
  end

  // Return each port the bank it reached in the previous cycle
  always_comb begin
    for (int o = 0; o < PORTS; o++) begin
      logic [BANK_W-1:0] bank;
      bank       = BANK_W'(o) + {wheel_prev, 1'b0};
      o_rdata[o] = bank_rdata[bank];
    end
  end

`ifndef SYNTHESIS
  a_we_en :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_we & ~i_en) == '0)
  else $error("hth_persist_banks: write enable without enable");
`endif

endmodule
