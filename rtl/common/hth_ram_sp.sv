// Single-port RAM wrapper

module hth_ram_sp #(
    parameter int unsigned DEPTH  = 512,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic [ WIDTH-1:0] i_wmask,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef HTH_SRAM_MACROS
  localparam bit USE_MACRO = (DEPTH * WIDTH > 4096);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // Map large arrays to macros in synthesis, keep small ones in flip-flops
  if (USE_MACRO) begin : g_macro
    hth_ram_sp_macro #(
        .DEPTH (DEPTH),
        .WIDTH (WIDTH),
        .ADDR_W(ADDR_W)
    ) u_macro (
        .i_clk  (i_clk),
        .i_en   (i_en),
        .i_we   (i_we),
        .i_addr (i_addr),
        .i_wdata(i_wdata),
        .i_wmask(i_wmask),
        .o_rdata(o_rdata)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    // Write with bit mask, read with one cycle of latency
    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= (mem_r[i_addr] & ~i_wmask) | (i_wdata & i_wmask);
        end else begin
          rdata_r <= mem_r[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;
  end

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> 32'(i_addr) < DEPTH)
  else $error("hth_ram_sp: address %0d out of range", i_addr);
`endif

endmodule
