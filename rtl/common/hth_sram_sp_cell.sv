// One single-port SRAM macro

module hth_sram_sp_cell #(
    parameter int unsigned MACRO_DEPTH = 512,
    parameter int unsigned MACRO_WIDTH = 64,
    parameter int unsigned ADDR_W = $clog2(MACRO_DEPTH)
) (
    input  logic                   i_clk,
    input  logic                   i_en,
    input  logic                   i_we,
    input  logic [     ADDR_W-1:0] i_addr,
    input  logic [MACRO_WIDTH-1:0] i_wdata,
    input  logic [MACRO_WIDTH-1:0] i_wmask,
    output logic [MACRO_WIDTH-1:0] o_rdata
);

  localparam int unsigned KEY = MACRO_DEPTH * 1000 + MACRO_WIDTH;

  logic men;
  logic wen;
  logic ren;

  assign men = i_en;
  assign wen = i_en && i_we;
  assign ren = i_en && !i_we;

  `define HTH_SP_MACRO(NAME) \
    NAME u_macro ( \
      .A_CLK       (i_clk), \
      .A_MEN       (men), \
      .A_WEN       (wen), \
      .A_REN       (ren), \
      .A_ADDR      (i_addr), \
      .A_DIN       (i_wdata), \
      .A_DLY       (1'b1), \
      .A_DOUT      (o_rdata), \
      .A_BM        (i_wmask), \
      .A_BIST_CLK  (1'b0), \
      .A_BIST_EN   (1'b0), \
      .A_BIST_MEN  (1'b0), \
      .A_BIST_WEN  (1'b0), \
      .A_BIST_REN  (1'b0), \
      .A_BIST_ADDR ('0), \
      .A_BIST_DIN  ('0), \
      .A_BIST_BM   ('0) \
    );

  // Select the macro by depth and width
  if (KEY == 64064) begin : g_64x64
    `HTH_SP_MACRO(RM_IHPSG13_1P_64x64_c2_bm_bist)
  end else if (KEY == 256008) begin : g_256x8
    `HTH_SP_MACRO(RM_IHPSG13_1P_256x8_c3_bm_bist)
  end else if (KEY == 256016) begin : g_256x16
    `HTH_SP_MACRO(RM_IHPSG13_1P_256x16_c2_bm_bist)
  end else if (KEY == 256032) begin : g_256x32
    `HTH_SP_MACRO(RM_IHPSG13_1P_256x32_c2_bm_bist)
  end else if (KEY == 256048) begin : g_256x48
    `HTH_SP_MACRO(RM_IHPSG13_1P_256x48_c2_bm_bist)
  end else if (KEY == 256064) begin : g_256x64
    `HTH_SP_MACRO(RM_IHPSG13_1P_256x64_c2_bm_bist)
  end else if (KEY == 512008) begin : g_512x8
    `HTH_SP_MACRO(RM_IHPSG13_1P_512x8_c3_bm_bist)
  end else if (KEY == 512016) begin : g_512x16
    `HTH_SP_MACRO(RM_IHPSG13_1P_512x16_c2_bm_bist)
  end else if (KEY == 512032) begin : g_512x32
    `HTH_SP_MACRO(RM_IHPSG13_1P_512x32_c2_bm_bist)
  end else if (KEY == 512064) begin : g_512x64
    `HTH_SP_MACRO(RM_IHPSG13_1P_512x64_c2_bm_bist)
  end else if (KEY == 1024008) begin : g_1024x8
    `HTH_SP_MACRO(RM_IHPSG13_1P_1024x8_c2_bm_bist)
  end else if (KEY == 1024016) begin : g_1024x16
    `HTH_SP_MACRO(RM_IHPSG13_1P_1024x16_c2_bm_bist)
  end else if (KEY == 1024032) begin : g_1024x32
    `HTH_SP_MACRO(RM_IHPSG13_1P_1024x32_c2_bm_bist)
  end else if (KEY == 1024064) begin : g_1024x64
    `HTH_SP_MACRO(RM_IHPSG13_1P_1024x64_c2_bm_bist)
  end else if (KEY == 2048064) begin : g_2048x64
    `HTH_SP_MACRO(RM_IHPSG13_1P_2048x64_c2_bm_bist)
  end else begin : g_unsupported
    $error("hth_sram_sp_cell: no macro of %0d x %0d", MACRO_DEPTH, MACRO_WIDTH);
  end

  `undef HTH_SP_MACRO

endmodule
