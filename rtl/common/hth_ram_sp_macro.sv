// Single-port RAM tiled from SRAM macros

module hth_ram_sp_macro #(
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

  localparam int unsigned MACRO_DEPTH = (DEPTH <= 64) ? 64 : (DEPTH <= 256) ? 256 :
      (DEPTH <= 512) ? 512 : (DEPTH <= 1024) ? 1024 : 2048;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned DEPTH_TILES = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned FULL_TILES = WIDTH / 64;
  localparam int unsigned REST_W = WIDTH % 64;
  localparam int unsigned REST_MACRO_W = (REST_W == 0) ? 0 :
      (MACRO_DEPTH == 64 || MACRO_DEPTH == 2048) ? 64 :
      (REST_W <= 8) ? 8 : (REST_W <= 16) ? 16 : (REST_W <= 32) ? 32 :
      (REST_W <= 48 && MACRO_DEPTH == 256) ? 48 : 64;
  localparam int unsigned PADDED_W = FULL_TILES * 64 + REST_MACRO_W;
  localparam int unsigned TILE_SEL_W = (DEPTH_TILES > 1) ? $clog2(DEPTH_TILES) : 1;
  localparam int unsigned EXT_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W : MACRO_ADDR_W;

  logic [  PADDED_W-1:0] wdata_pad;
  logic [  PADDED_W-1:0] wmask_pad;
  logic [  PADDED_W-1:0] rdata_tile [DEPTH_TILES];
  logic [TILE_SEL_W-1:0] tile_sel;
  logic [TILE_SEL_W-1:0] tile_sel_r;

  assign wdata_pad = PADDED_W'(i_wdata);
  assign wmask_pad = PADDED_W'(i_wmask);

  // Widen addresses narrower than the macro's
  logic [EXT_W-1:0] addr_ext;
  assign addr_ext = EXT_W'(i_addr);

  // Pick the depth tile from the upper address bits
  if (DEPTH_TILES > 1) begin : g_sel
    assign tile_sel = TILE_SEL_W'(addr_ext >> MACRO_ADDR_W);
  end else begin : g_nosel
    assign tile_sel = '0;
  end

  always_ff @(posedge i_clk) begin
    if (i_en && !i_we) begin
      tile_sel_r <= tile_sel;
    end
  end

  for (genvar t = 0; t < DEPTH_TILES; t++) begin : g_depth
    logic tile_en;
    assign tile_en = i_en && (tile_sel == TILE_SEL_W'(t));

    for (genvar c = 0; c < FULL_TILES; c++) begin : g_full
      hth_sram_sp_cell #(
          .MACRO_DEPTH(MACRO_DEPTH),
          .MACRO_WIDTH(64)
      ) u_cell (
          .i_clk  (i_clk),
          .i_en   (tile_en),
          .i_we   (i_we),
          .i_addr (addr_ext[MACRO_ADDR_W-1:0]),
          .i_wdata(wdata_pad[c*64+:64]),
          .i_wmask(wmask_pad[c*64+:64]),
          .o_rdata(rdata_tile[t][c*64+:64])
      );
    end

    if (REST_MACRO_W > 0) begin : g_rest
      hth_sram_sp_cell #(
          .MACRO_DEPTH(MACRO_DEPTH),
          .MACRO_WIDTH(REST_MACRO_W)
      ) u_cell (
          .i_clk  (i_clk),
          .i_en   (tile_en),
          .i_we   (i_we),
          .i_addr (addr_ext[MACRO_ADDR_W-1:0]),
          .i_wdata(wdata_pad[FULL_TILES*64+:REST_MACRO_W]),
          .i_wmask(wmask_pad[FULL_TILES*64+:REST_MACRO_W]),
          .o_rdata(rdata_tile[t][FULL_TILES*64+:REST_MACRO_W])
      );
    end
  end

  // Select the read tile
  if (DEPTH_TILES > 1) begin : g_rmux
    assign o_rdata = rdata_tile[tile_sel_r][WIDTH-1:0];
  end else begin : g_rone
    assign o_rdata = rdata_tile[0][WIDTH-1:0];
  end

endmodule
