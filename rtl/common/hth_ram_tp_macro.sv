// Two-port RAM tiled from SRAM macros

module hth_ram_tp_macro #(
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

  localparam int unsigned MACRO_DEPTH = (DEPTH <= 256) ? 256 : (DEPTH <= 512) ? 512 : 1024;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned DEPTH_TILES = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned FULL_TILES = WIDTH / 32;
  localparam int unsigned REST_W = WIDTH % 32;
  localparam int unsigned REST_MACRO_W = (REST_W == 0) ? 0 :
      (REST_W <= 8 && MACRO_DEPTH != 1024) ? 8 : (REST_W <= 16) ? 16 : 32;
  localparam int unsigned PADDED_W = FULL_TILES * 32 + REST_MACRO_W;
  localparam int unsigned TILE_SEL_W = (DEPTH_TILES > 1) ? $clog2(DEPTH_TILES) : 1;
  localparam int unsigned EXT_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W : MACRO_ADDR_W;

  logic [  PADDED_W-1:0] wdata_pad;
  logic [  PADDED_W-1:0] rdata_tile[DEPTH_TILES];
  logic [TILE_SEL_W-1:0] rsel;
  logic [TILE_SEL_W-1:0] wsel;
  logic [TILE_SEL_W-1:0] rsel_r;

  assign wdata_pad = PADDED_W'(i_wdata);

  // Widen addresses narrower than the macro's
  logic [EXT_W-1:0] raddr_ext;
  logic [EXT_W-1:0] waddr_ext;
  assign raddr_ext = EXT_W'(i_raddr);
  assign waddr_ext = EXT_W'(i_waddr);

  // Pick the depth tiles from the upper address bits
  if (DEPTH_TILES > 1) begin : g_sel
    assign rsel = TILE_SEL_W'(raddr_ext >> MACRO_ADDR_W);
    assign wsel = TILE_SEL_W'(waddr_ext >> MACRO_ADDR_W);
  end else begin : g_nosel
    assign rsel = '0;
    assign wsel = '0;
  end

  always_ff @(posedge i_clk) begin
    if (i_re) begin
      rsel_r <= rsel;
    end
  end

  for (genvar t = 0; t < DEPTH_TILES; t++) begin : g_depth
    logic tile_re;
    logic tile_we;
    assign tile_re = i_re && (rsel == TILE_SEL_W'(t));
    assign tile_we = i_we && (wsel == TILE_SEL_W'(t));

    for (genvar c = 0; c < FULL_TILES; c++) begin : g_full
      hth_sram_tp_cell #(
          .MACRO_DEPTH(MACRO_DEPTH),
          .MACRO_WIDTH(32)
      ) u_cell (
          .i_clk  (i_clk),
          .i_re   (tile_re),
          .i_raddr(raddr_ext[MACRO_ADDR_W-1:0]),
          .o_rdata(rdata_tile[t][c*32+:32]),
          .i_we   (tile_we),
          .i_waddr(waddr_ext[MACRO_ADDR_W-1:0]),
          .i_wdata(wdata_pad[c*32+:32])
      );
    end

    if (REST_MACRO_W > 0) begin : g_rest
      hth_sram_tp_cell #(
          .MACRO_DEPTH(MACRO_DEPTH),
          .MACRO_WIDTH(REST_MACRO_W)
      ) u_cell (
          .i_clk  (i_clk),
          .i_re   (tile_re),
          .i_raddr(raddr_ext[MACRO_ADDR_W-1:0]),
          .o_rdata(rdata_tile[t][FULL_TILES*32+:REST_MACRO_W]),
          .i_we   (tile_we),
          .i_waddr(waddr_ext[MACRO_ADDR_W-1:0]),
          .i_wdata(wdata_pad[FULL_TILES*32+:REST_MACRO_W])
      );
    end
  end

  // Select the read tile
  if (DEPTH_TILES > 1) begin : g_rmux
    assign o_rdata = rdata_tile[rsel_r][WIDTH-1:0];
  end else begin : g_rone
    assign o_rdata = rdata_tile[0][WIDTH-1:0];
  end

endmodule
