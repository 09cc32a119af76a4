// Two-port RAM wrapper, one read and one write

module hth_ram_tp #(
    parameter int unsigned DEPTH  = 512,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata
);

`ifdef HTH_SRAM_MACROS
  localparam bit USE_MACRO = (DEPTH * WIDTH > 4096);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // Map large arrays to macros in synthesis, keep small ones in flip-flops
  if (USE_MACRO) begin : g_macro
    hth_ram_tp_macro #(
        .DEPTH (DEPTH),
        .WIDTH (WIDTH),
        .ADDR_W(ADDR_W)
    ) u_macro (
        .i_clk  (i_clk),
        .i_re   (i_re),
        .i_raddr(i_raddr),
        .o_rdata(o_rdata),
        .i_we   (i_we),
        .i_waddr(i_waddr),
        .i_wdata(i_wdata)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    // Write port
    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
    end

    // Read port; a read of the address written in the same cycle is undefined
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rdata_r <= (i_we && i_waddr == i_raddr) ? 'x : mem_r[i_raddr];
      end
    end

    assign o_rdata = rdata_r;
  end

`ifndef SYNTHESIS
  a_raddr_range :
  assert property (@(posedge i_clk) i_re |-> 32'(i_raddr) < DEPTH)
  else $error("hth_ram_tp: read address %0d out of range", i_raddr);
  a_waddr_range :
  assert property (@(posedge i_clk) i_we |-> 32'(i_waddr) < DEPTH)
  else $error("hth_ram_tp: write address %0d out of range", i_waddr);
`endif

endmodule
