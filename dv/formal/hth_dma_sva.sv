// Result DMA burst checker for simulation

module hth_dma_sva
  import hth_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input static_cfg_t [    NUM_CH-1:0] i_static_cfg,
    input hist_static_t [   NUM_CH-1:0] i_hist_static,
    input logic                         o_m_awvalid,
    input logic                         i_m_awready,
    input logic        [AXI_ADDR_W-1:0] o_m_awaddr,
    input logic        [           7:0] o_m_awlen,
    input logic                         i_m_bvalid,
    input logic                         o_m_bready,
    input logic        [      CH_W-1:0] aw_ch_r,
    input logic                         aw_cap_r,
    input logic                         aw_hist_r
);

  logic [AXI_ADDR_W:0] aw_end;
  logic [AXI_ADDR_W:0] ring_end;
  logic [AXI_ADDR_W:0] hist_ring_end;
  logic [AXI_ADDR_W:0] window_end;
  int                  outstanding_r;

  assign aw_end = {1'b0, o_m_awaddr} + ((AXI_ADDR_W + 1)'(o_m_awlen) + 1'b1) * (AXI_ADDR_W + 1)'(16);
  assign ring_end = {1'b0, i_static_cfg[aw_ch_r].ring_base}
      + ((AXI_ADDR_W + 1)'(i_static_cfg[aw_ch_r].slot_count) << i_static_cfg[aw_ch_r].slot_log2);

  assign hist_ring_end = {1'b0, i_hist_static[aw_ch_r].ring_base}
      + ((AXI_ADDR_W + 1)'(i_hist_static[aw_ch_r].slot_count) << i_hist_static[aw_ch_r].slot_log2);
  assign window_end = {1'b0, i_static_cfg[aw_ch_r].cap_base} + {1'b0, i_static_cfg[aw_ch_r].cap_size};

  // Count bursts issued and not yet answered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) outstanding_r <= 0;
    else
      outstanding_r <= outstanding_r + int'(o_m_awvalid && i_m_awready)
        - int'(i_m_bvalid && o_m_bready);
  end

  // Bursts of at most 16 beats inside one 4 KB page and the channel's ring, histogram ring or
  // capture window
  a_sva_dma_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_m_awvalid |-> o_m_awlen < 8'd16);
  a_sva_dma_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_awvalid |-> o_m_awaddr[31:12] == 20'((aw_end - 1'b1) >> 12));
  a_sva_dma_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_awvalid && !aw_cap_r && !aw_hist_r |->
      {1'b0, o_m_awaddr} >= {1'b0, i_static_cfg[aw_ch_r].ring_base} && aw_end <= ring_end);
  a_sva_dma_hist_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_awvalid && aw_hist_r |->
      {1'b0, o_m_awaddr} >= {1'b0, i_hist_static[aw_ch_r].ring_base} && aw_end <= hist_ring_end);
  a_sva_dma_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_awvalid && aw_cap_r |-> {1'b0, o_m_awaddr} >= {1'b0, i_static_cfg[aw_ch_r].cap_base}
      && aw_end <= window_end);

  // At most eight bursts outstanding
  a_sva_dma_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      outstanding_r <= int'(AXI_MAX_OUTSTANDING));

endmodule

bind hth_dma hth_dma_sva u_dma_sva (.*);
