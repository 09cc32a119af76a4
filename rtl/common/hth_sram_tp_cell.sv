// One two-port SRAM macro, port A writes and port B reads

module hth_sram_tp_cell #(
    parameter int unsigned MACRO_DEPTH = 512,
    parameter int unsigned MACRO_WIDTH = 32,
    parameter int unsigned ADDR_W = $clog2(MACRO_DEPTH)
) (
    input  logic                   i_clk,
    input  logic                   i_re,
    input  logic [     ADDR_W-1:0] i_raddr,
    output logic [MACRO_WIDTH-1:0] o_rdata,
    input  logic                   i_we,
    input  logic [     ADDR_W-1:0] i_waddr,
    input  logic [MACRO_WIDTH-1:0] i_wdata
);

  localparam int unsigned KEY = MACRO_DEPTH * 1000 + MACRO_WIDTH;

  logic [MACRO_WIDTH-1:0] unused_dout;

  `define HTH_TP_MACRO(NAME) \
    NAME u_macro ( \
      .A_CLK       (i_clk), \
      .A_MEN       (i_we), \
      .A_WEN       (i_we), \
      .A_REN       (1'b0), \
      .A_ADDR      (i_waddr), \
      .A_DIN       (i_wdata), \
      .A_DLY       (1'b1), \
      .A_DOUT      (unused_dout), \
      .A_BM        ({MACRO_WIDTH{1'b1}}), \
      .A_BIST_CLK  (1'b0), \
      .A_BIST_EN   (1'b0), \
      .A_BIST_MEN  (1'b0), \
      .A_BIST_WEN  (1'b0), \
      .A_BIST_REN  (1'b0), \
      .A_BIST_ADDR ('0), \
      .A_BIST_DIN  ('0), \
      .A_BIST_BM   ('0), \
      .B_CLK       (i_clk), \
      .B_MEN       (i_re), \
      .B_WEN       (1'b0), \
      .B_REN       (i_re), \
      .B_ADDR      (i_raddr), \
      .B_DIN       ('0), \
      .B_DLY       (1'b1), \
      .B_DOUT      (o_rdata), \
      .B_BM        ('0), \
      .B_BIST_CLK  (1'b0), \
      .B_BIST_EN   (1'b0), \
      .B_BIST_MEN  (1'b0), \
      .B_BIST_WEN  (1'b0), \
      .B_BIST_REN  (1'b0), \
      .B_BIST_ADDR ('0), \
      .B_BIST_DIN  ('0), \
      .B_BIST_BM   ('0) \
    );

  // Select the macro by depth and width
  if (KEY == 256008) begin : g_256x8
    `HTH_TP_MACRO(RM_IHPSG13_2P_256x8_c2_bm_bist)
  end else if (KEY == 256016) begin : g_256x16
    `HTH_TP_MACRO(RM_IHPSG13_2P_256x16_c2_bm_bist)
  end else if (KEY == 256032) begin : g_256x32
    `HTH_TP_MACRO(RM_IHPSG13_2P_256x32_c2_bm_bist)
  end else if (KEY == 512008) begin : g_512x8
    `HTH_TP_MACRO(RM_IHPSG13_2P_512x8_c2_bm_bist)
  end else if (KEY == 512016) begin : g_512x16
    `HTH_TP_MACRO(RM_IHPSG13_2P_512x16_c2_bm_bist)
  end else if (KEY == 512032) begin : g_512x32
    `HTH_TP_MACRO(RM_IHPSG13_2P_512x32_c2_bm_bist)
  end else if (KEY == 1024016) begin : g_1024x16
    `HTH_TP_MACRO(RM_IHPSG13_2P_1024x16_c2_bm_bist)
  end else if (KEY == 1024032) begin : g_1024x32
    `HTH_TP_MACRO(RM_IHPSG13_2P_1024x32_c2_bm_bist)
  end else begin : g_unsupported
    $error("hth_sram_tp_cell: no macro of %0d x %0d", MACRO_DEPTH, MACRO_WIDTH);
  end

  `undef HTH_TP_MACRO

endmodule
