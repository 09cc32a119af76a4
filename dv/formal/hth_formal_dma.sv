// Result DMA burst proof harness

module hth_formal_dma
  import hth_pkg::*;
#(
    parameter int unsigned MAX_BEATS = 40,
    parameter int unsigned MAX_SLOTS = 4,
    parameter int unsigned MAX_SLOT_LOG2 = 12
) (
    input logic                                      i_clk,
    input static_cfg_t [ NUM_CH-1:0]                 i_static_cfg,
    input logic        [ NUM_CH-1:0]                 i_ch_reset,
    input logic        [NUM_ENG-1:0]                 i_rec_valid,
    input rec_beat_t   [NUM_ENG-1:0]                 i_rec,
    input logic        [ NUM_CH-1:0][RING_IDX_W-1:0] i_cons_idx,
    input logic                                      i_cap_valid,
    input cap_beat_t                                 i_cap,
    input logic                                      i_m_awready,
    input logic                                      i_m_wready,
    input logic                                      i_m_bvalid,
    input logic        [        1:0]                 i_m_bresp
);

  localparam int unsigned OUT_W = 5;

  logic rst_n = 1'b0;

  always_ff @(posedge i_clk) rst_n <= 1'b1;

  // Hold the channel set-up from reset on
  static_cfg_t [NUM_CH-1:0] cfg;

  always_ff @(posedge i_clk) begin
    if (!rst_n) cfg <= i_static_cfg;
  end

  logic [NUM_ENG-1:0] rec_ready;
  logic [NUM_ENG-1:0][REC_BEATS_W:0] fifo_free;
  logic [NUM_CH-1:0][RING_IDX_W-1:0] prod_idx;
  logic awvalid, wvalid, wlast, bready, awlock;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize, awprot;
  logic [1:0] awburst;
  logic [3:0] awcache, awqos;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  ch_evt_t [NUM_CH-1:0] evt;
  logic [NUM_CH-1:0] cap_ready;
  logic [NUM_CH-1:0] busy;

  hth_dma u_dma (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_static_cfg(cfg),
      .i_ch_reset  (i_ch_reset),
      .i_rec_valid (i_rec_valid),
      .o_rec_ready (rec_ready),
      .i_rec       (i_rec),
      .o_fifo_free (fifo_free),
      .i_cons_idx  (i_cons_idx),
      .o_prod_idx  (prod_idx),
      .i_cap_valid (i_cap_valid),
      .o_cap_ready (cap_ready),
      .i_cap       (i_cap),
      .i_hist_static  ('0),
      .i_hist_valid   (1'b0),
      .o_hist_ready   (),
      .i_hist         ('0),
      .i_hist_cons_idx('0),
      .o_hist_prod_idx(),
      .o_hist_done    (),
      .o_hist_evt     (),
      .o_busy      (busy),
      .o_m_awvalid (awvalid),
      .i_m_awready (i_m_awready),
      .o_m_awid    (awid),
      .o_m_awaddr  (awaddr),
      .o_m_awlen   (awlen),
      .o_m_awsize  (awsize),
      .o_m_awburst (awburst),
      .o_m_awlock  (awlock),
      .o_m_awcache (awcache),
      .o_m_awprot  (awprot),
      .o_m_awqos   (awqos),
      .o_m_wvalid  (wvalid),
      .i_m_wready  (i_m_wready),
      .o_m_wdata   (wdata),
      .o_m_wstrb   (wstrb),
      .o_m_wlast   (wlast),
      .i_m_bvalid  (i_m_bvalid),
      .o_m_bready  (bready),
      .i_m_bid     ('0),
      .i_m_bresp   (i_m_bresp),
      .o_evt       (evt)
  );

  // Bursts issued and not yet answered
  logic [OUT_W-1:0] outstanding_r;
  logic aw_take, b_take;

  assign aw_take = awvalid && i_m_awready;
  assign b_take  = i_m_bvalid && bready;

  always_ff @(posedge i_clk) begin
    if (!rst_n) outstanding_r <= '0;
    else outstanding_r <= outstanding_r + OUT_W'(aw_take) - OUT_W'(b_take);
  end

  // Ring or capture window of the burst's channel
  logic [CH_W-1:0] aw_ch;
  logic aw_cap;
  logic [AXI_ADDR_W:0] aw_end;
  logic [AXI_ADDR_W:0] ring_end;
  logic [AXI_ADDR_W:0] window_end;

  assign aw_ch = u_dma.aw_ch_r;
  assign aw_cap = u_dma.aw_cap_r;
  assign window_end = {1'b0, cfg[aw_ch].cap_base} + {1'b0, cfg[aw_ch].cap_size};
  assign aw_end = {1'b0, awaddr} + ((AXI_ADDR_W + 1)'(awlen) + 1'b1) * (AXI_ADDR_W + 1)'(16);
  assign ring_end = {1'b0, cfg[aw_ch].ring_base}
      + ((AXI_ADDR_W + 1)'(cfg[aw_ch].slot_count) << cfg[aw_ch].slot_log2);

  // Position inside each source's record
  logic [NUM_ENG-1:0][REC_BEATS_W-1:0] rec_pos_r;
  rec_beat_t [NUM_ENG-1:0] rec_hold_r;
  logic [NUM_ENG-1:0] stall_r;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_ENG; s++) begin
      if (!rst_n) begin
        rec_pos_r[s] <= '0;
        stall_r[s]   <= 1'b0;
      end else begin
        stall_r[s] <= i_rec_valid[s] && !rec_ready[s];
        if (i_rec_valid[s] && rec_ready[s]) begin
          rec_pos_r[s] <= i_rec[s].last ? '0 : rec_pos_r[s] + 1'b1;
        end
      end
      rec_hold_r[s] <= i_rec[s];
    end
  end

`ifdef FORMAL
  // Set-up the registers accept, and a record stream that keeps its contract
  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        assume (cfg[c].ring_base[5:0] == '0);
        assume (cfg[c].cap_base[5:0] == '0);
        assume (cfg[c].slot_log2 >= SLOT_LOG2_W'(6) && cfg[c].slot_log2 <= SLOT_LOG2_W'(20));
        assume (cfg[c].slot_count >= RING_IDX_W'(2) && cfg[c].slot_count <= RING_IDX_W'(MAX_SLOTS));
        assume (cfg[c].slot_log2 <= SLOT_LOG2_W'(MAX_SLOT_LOG2));
        assume (({1'b0, cfg[c].ring_base} + ((AXI_ADDR_W + 1)'(cfg[c].slot_count)
            << cfg[c].slot_log2)) <= (AXI_ADDR_W + 1)'(33'h1_0000_0000));
        assume (i_cons_idx[c] < cfg[c].slot_count);
      end
      for (int s = 0; s < NUM_ENG; s++) begin
        if (i_rec_valid[s]) begin
          assume (i_rec[s].first == (rec_pos_r[s] == '0));
          assume (i_rec[s].last == (rec_pos_r[s] == i_rec[s].beats - 1'b1));
          assume (i_rec[s].beats > REC_BEATS_W'(4) && i_rec[s].beats <= REC_BEATS_W'(MAX_BEATS));
        end
        if (rec_pos_r[s] != '0) begin
          assume (i_rec[s].ch == rec_hold_r[s].ch && i_rec[s].beats == rec_hold_r[s].beats);
        end
        if (stall_r[s]) begin
          assume (i_rec_valid[s] && i_rec[s] == rec_hold_r[s]);
        end
      end
      assume (!i_m_bvalid || outstanding_r != '0);
    end
  end

  // Bursts of at most 16 beats inside one 4 KB page and the channel's ring or capture window.
  // Capture beats are left free, so the window holds for any order of beats.
  a_dma_len :
  assert property (@(posedge i_clk) !rst_n || !awvalid || awlen < 8'd16);
  a_dma_page :
  assert property (@(posedge i_clk) !rst_n || !awvalid || awaddr[31:12] == 20'((aw_end - 1'b1) >> 12));
  a_dma_ring :
  assert property (@(posedge i_clk) !rst_n || !awvalid || aw_cap
      || ({1'b0, awaddr} >= {1'b0, cfg[aw_ch].ring_base} && aw_end <= ring_end));
  a_dma_window :
  assert property (@(posedge i_clk) !rst_n || !awvalid || !aw_cap
      || ({1'b0, awaddr} >= {1'b0, cfg[aw_ch].cap_base} && aw_end <= window_end));

  // At most eight bursts outstanding
  a_dma_outstanding :
  assert property (@(posedge i_clk) !rst_n || outstanding_r <= OUT_W'(AXI_MAX_OUTSTANDING));

  c_burst :
  cover property (@(posedge i_clk) rst_n && aw_take);
  c_capture :
  cover property (@(posedge i_clk) rst_n && aw_take && aw_cap);
  c_eight :
  cover property (@(posedge i_clk) rst_n && outstanding_r == OUT_W'(AXI_MAX_OUTSTANDING));
`endif

endmodule
