// Heath-RTSA top level

module hth_rtsa
  import hth_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Sample stream
    input  logic            i_s_tvalid,
    output logic            o_s_tready,
    input  logic [    31:0] i_s_tdata,
    input  logic [CH_W-1:0] i_s_tdest,
    input  logic [TS_W-1:0] i_s_tuser,

    // APB4 slave
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic                  o_pready,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pslverr,

    // AXI4 write master
    output logic                  o_m_awvalid,
    input  logic                  i_m_awready,
    output logic [  AXI_ID_W-1:0] o_m_awid,
    output logic [AXI_ADDR_W-1:0] o_m_awaddr,
    output logic [           7:0] o_m_awlen,
    output logic [           2:0] o_m_awsize,
    output logic [           1:0] o_m_awburst,
    output logic                  o_m_awlock,
    output logic [           3:0] o_m_awcache,
    output logic [           2:0] o_m_awprot,
    output logic [           3:0] o_m_awqos,
    output logic                  o_m_wvalid,
    input  logic                  i_m_wready,
    output logic [AXI_DATA_W-1:0] o_m_wdata,
    output logic [AXI_STRB_W-1:0] o_m_wstrb,
    output logic                  o_m_wlast,
    input  logic                  i_m_bvalid,
    output logic                  o_m_bready,
    input  logic [  AXI_ID_W-1:0] i_m_bid,
    input  logic [           1:0] i_m_bresp,

    output logic o_irq
);

  // Configuration from the registers
  logic         [ NUM_CH-1:0]                 enable;
  static_cfg_t  [ NUM_CH-1:0]                 static_cfg;
  shadow_cfg_t  [ NUM_CH-1:0]                 shadow_cfg;
  shadow_cfg_t  [ NUM_CH-1:0]                 committed_cfg;
  resv_cfg_t    [ NUM_CH-1:0]                 resv_cfg;
  logic         [ NUM_CH-1:0]                 commit_req;
  logic         [ NUM_CH-1:0]                 commit_ack;
  logic         [ NUM_CH-1:0]                 restart_req;
  logic         [ NUM_CH-1:0]                 ch_reset;
  logic         [ NUM_CH-1:0]                 rearm;
  logic         [ NUM_CH-1:0][     SEQ_W-1:0] arm_seq;
  logic         [ NUM_CH-1:0]                 fired;
  logic         [ NUM_CH-1:0][RING_IDX_W-1:0] cons_idx;
  logic         [ NUM_CH-1:0][RING_IDX_W-1:0] prod_idx;

  logic                                       coef_wr_valid;
  logic                                       coef_wr_ready;
  coef_wr_t                                   coef_wr;
  logic                                       mask_wr_valid;
  logic                                       mask_wr_ready;
  mask_wr_t                                   mask_wr;

  // Per-unit events
  ch_evt_t      [ NUM_CH-1:0]                 intake_evt;
  ch_evt_t      [ NUM_CH-1:0]                 sched_evt;
  ch_evt_t      [ NUM_CH-1:0]                 trig_evt;
  ch_evt_t      [ NUM_CH-1:0]                 dma_evt;

  // Intake to frame store and scheduler
  logic                                       fs_wr_valid;
  fs_wr_t                                     fs_wr;
  logic                                       frm_valid;
  frame_desc_t                                frm_desc;
  logic         [ NUM_CH-1:0]                 hold_valid;
  logic         [ NUM_CH-1:0][    SCNT_W-1:0] hold_cnt;

  // Frame store, window and engines
  rd_prog_t     [NUM_ENG-1:0]                 rd_prog;
  logic         [NUM_ENG-1:0]                 s1_req_valid;
  logic         [NUM_ENG-1:0]                 s1_req_ready;
  s1_req_t      [NUM_ENG-1:0]                 s1_req;
  fs_stream_t   [NUM_ENG-1:0]                 fs_stream;
  s1_stream_t   [NUM_ENG-1:0]                 s1_stream;

  // Dispatch
  logic         [NUM_ENG-1:0]                 disp_valid;
  logic         [NUM_ENG-1:0]                 disp_ready;
  frame_desc_t  [NUM_ENG-1:0]                 disp_desc;
  eng_stat_t    [NUM_ENG-1:0]                 eng_stat;

  // Unload to detectors
  logic         [NUM_ENG-1:0]                 ul_valid;
  logic         [NUM_ENG-1:0]                 ul_ready;
  cplx_t        [NUM_ENG-1:0][     LANES-1:0] ul_row;
  logic         [NUM_ENG-1:0]                 ul_first;
  logic         [NUM_ENG-1:0]                 ul_last;
  ul_info_t     [NUM_ENG-1:0]                 ul_info;

  // Trigger and records
  trig_pt_t     [NUM_ENG-1:0]                 trig_pt;
  trig_res_t    [NUM_ENG-1:0]                 trig_res;
  logic         [NUM_ENG-1:0]                 rec_valid;
  logic         [NUM_ENG-1:0]                 rec_ready;
  rec_beat_t    [NUM_ENG-1:0]                 rec;
  logic         [NUM_ENG-1:0][ REC_BEATS_W:0] fifo_free;
  // Capture path
  logic         [ NUM_CH-1:0][    SCNT_W-1:0] wr_cnt;
  logic                                       cap_job_valid;
  logic                                       cap_job_ready;
  cap_job_t                                   cap_job;
  logic         [ NUM_CH-1:0]                 decided;
  logic         [ NUM_CH-1:0]                 cap_active;
  logic         [ NUM_CH-1:0]                 cap_end;
  logic         [ NUM_CH-1:0]                 cap_hold_valid;
  logic         [ NUM_CH-1:0][    SCNT_W-1:0] cap_hold_cnt;
  logic                                       cap_valid;
  logic         [ NUM_CH-1:0]                 cap_ready;
  cap_beat_t                                  cap;
  ch_evt_t      [ NUM_CH-1:0]                 fstore_evt;
  // Histograms
  hist_cfg_t    [ NUM_CH-1:0]                 hist_cfg;
  hist_static_t [ NUM_CH-1:0]                 hist_static;
  logic         [ NUM_CH-1:0]                 hist_take;
  logic                                       hist_share;
  trig_pt_t     [NUM_ENG-1:0]                 hist_pt;
  logic                                       hist_valid;
  logic                                       hist_ready;
  rec_beat_t                                  hist;
  logic         [ NUM_CH-1:0]                 hist_done;
  logic         [ NUM_CH-1:0]                 geom_busy;
  logic         [ NUM_CH-1:0]                 hist_busy;
  logic         [ NUM_CH-1:0][RING_IDX_W-1:0] hist_cons_idx;
  logic         [ NUM_CH-1:0][RING_IDX_W-1:0] hist_prod_idx;
  hist_evt_t    [ NUM_CH-1:0]                 persist_evt;
  hist_evt_t    [ NUM_CH-1:0]                 dma_hist_evt;
  // Zoom
  zoom_cfg_t    [ NUM_CH-1:0]                 zoom_shadow;
  zoom_cfg_t    [ NUM_CH-1:0]                 zoom_cfg;
  logic         [ NUM_CH-1:0]                 zoom_sat;
  logic         [ NUM_CH-1:0][   ZRCNT_W-1:0] zoom_restarts;
  logic         [ NUM_CH-1:0]                 zoom_restart;
  logic                                       zsmp_valid;
  zsmp_t                                      zsmp;
  // Channel activity for draining
  logic         [ NUM_CH-1:0]                 intake_busy;
  logic         [ NUM_CH-1:0]                 sched_busy;
  logic         [NUM_ENG-1:0][    NUM_CH-1:0] eng_busy;
  logic         [ NUM_CH-1:0]                 det_busy;
  logic         [ NUM_CH-1:0]                 dma_busy;
  logic         [ NUM_CH-1:0]                 ch_busy;

  // Combine the activity of every unit
  always_comb begin
    ch_busy = intake_busy | sched_busy | det_busy | dma_busy | cap_active;
    for (int e = 0; e < NUM_ENG; e++) begin
      ch_busy = ch_busy | eng_busy[e];
    end
  end

  // End a capture at its record or its skip
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      cap_end[c] = dma_evt[c].cap_done || fstore_evt[c].cap_skipped;
    end
  end

  // Zoom unit
  hth_zoom u_zoom (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_s_tvalid (i_s_tvalid),
      .o_s_tready (o_s_tready),
      .i_s_tdata  (i_s_tdata),
      .i_s_tdest  (i_s_tdest),
      .i_s_tuser  (i_s_tuser),
      .i_enable   (enable),
      .i_zoom_cfg (zoom_cfg),
      .i_restart  (zoom_restart),
      .o_smp_valid(zsmp_valid),
      .o_smp      (zsmp),
      .o_sat      (zoom_sat)
  );

  // Channel intake
  hth_intake u_intake (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_smp_valid     (zsmp_valid),
      .i_smp           (zsmp),
      .i_enable        (enable),
      .i_static_cfg    (static_cfg),
      .i_shadow_cfg    (shadow_cfg),
      .i_committed_cfg (committed_cfg),
      .i_commit_req    (commit_req),
      .o_commit_ack    (commit_ack),
      .o_arm_seq       (arm_seq),
      .i_restart_req   (restart_req),
      .i_zoom_shadow   (zoom_shadow),
      .i_zoom_cfg      (zoom_cfg),
      .o_zoom_restart  (zoom_restart),
      .o_zoom_restarts (zoom_restarts),
      .o_fs_wr_valid   (fs_wr_valid),
      .o_fs_wr         (fs_wr),
      .o_frm_valid     (frm_valid),
      .o_frm_desc      (frm_desc),
      .i_hold_valid    (hold_valid),
      .i_hold_cnt      (hold_cnt),
      .i_rd_prog       (rd_prog),
      .i_cap_hold_valid(cap_hold_valid),
      .i_cap_hold_cnt  (cap_hold_cnt),
      .o_wr_cnt        (wr_cnt),
      .o_busy          (intake_busy),
      .o_evt           (intake_evt)
  );

  // Frame store
  hth_fstore u_fstore (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_static_cfg    (static_cfg),
      .i_wr_valid      (fs_wr_valid),
      .i_wr            (fs_wr),
      .i_s1_req_valid  (s1_req_valid),
      .o_s1_req_ready  (s1_req_ready),
      .i_s1_req        (s1_req),
      .o_stream        (fs_stream),
      .o_rd_prog       (rd_prog),
      .i_enable        (enable),
      .i_wr_cnt        (wr_cnt),
      .i_intake_evt    (intake_evt),
      .i_zoom_restarts (zoom_restarts),
      .i_cap_job_valid (cap_job_valid),
      .o_cap_job_ready (cap_job_ready),
      .i_cap_job       (cap_job),
      .o_cap_hold_valid(cap_hold_valid),
      .o_cap_hold_cnt  (cap_hold_cnt),
      .o_cap_valid     (cap_valid),
      .i_cap_ready     (cap_ready),
      .o_cap           (cap),
      .o_evt           (fstore_evt)
  );

  // Window unit
  hth_window u_window (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_stream       (fs_stream),
      .o_s1           (s1_stream),
      .i_coef_wr_valid(coef_wr_valid),
      .o_coef_wr_ready(coef_wr_ready),
      .i_coef_wr      (coef_wr)
  );

  // Frame scheduler
  hth_sched u_sched (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enable    (enable),
      .i_resv_cfg  (resv_cfg),
      .i_hist_share(hist_share),
      .i_frm_valid (frm_valid),
      .i_frm_desc  (frm_desc),
      .o_disp_valid(disp_valid),
      .i_disp_ready(disp_ready),
      .o_disp_desc (disp_desc),
      .i_eng_stat  (eng_stat),
      .o_hold_valid(hold_valid),
      .o_hold_cnt  (hold_cnt),
      .i_decided   (decided),
      .o_busy      (sched_busy),
      .o_evt       (sched_evt)
  );

  // FFT engines
  for (genvar e = 0; e < NUM_ENG; e++) begin : g_engine
    hth_engine #(
        .ENG_ID(e)
    ) u_engine (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_disp_valid  (disp_valid[e]),
        .o_disp_ready  (disp_ready[e]),
        .i_disp_desc   (disp_desc[e]),
        .o_s1_req_valid(s1_req_valid[e]),
        .i_s1_req_ready(s1_req_ready[e]),
        .o_s1_req      (s1_req[e]),
        .i_s1          (s1_stream[e]),
        .o_ul_valid    (ul_valid[e]),
        .i_ul_ready    (ul_ready[e]),
        .o_ul_row      (ul_row[e]),
        .o_ul_first    (ul_first[e]),
        .o_ul_last     (ul_last[e]),
        .o_ul_info     (ul_info[e]),
        .o_stat        (eng_stat[e]),
        .o_busy        (eng_busy[e])
    );
  end

  // Detector pipelines
  hth_detect u_detect (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_static_cfg   (static_cfg),
      .i_ul_valid     (ul_valid),
      .o_ul_ready     (ul_ready),
      .i_ul_row       (ul_row),
      .i_ul_first     (ul_first),
      .i_ul_last      (ul_last),
      .i_ul_info      (ul_info),
      .o_trig_pt      (trig_pt),
      .i_trig_res     (trig_res),
      .o_hist_pt      (hist_pt),
      .o_rec_valid    (rec_valid),
      .i_rec_ready    (rec_ready),
      .o_rec          (rec),
      .i_fifo_free    (fifo_free),
      .i_mask_wr_valid(mask_wr_valid),
      .o_mask_wr_ready(mask_wr_ready),
      .i_mask_wr      (mask_wr),
      .o_busy         (det_busy)
  );

  // Frequency-mask trigger
  hth_trigger u_trigger (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_trig_pt      (trig_pt),
      .o_trig_res     (trig_res),
      .i_rearm        (rearm),
      .i_arm_seq      (arm_seq),
      .o_fired        (fired),
      .o_cap_job_valid(cap_job_valid),
      .i_cap_job_ready(cap_job_ready),
      .o_cap_job      (cap_job),
      .o_decided      (decided),
      .o_cap_active   (cap_active),
      .i_cap_end      (cap_end),
      .o_evt          (trig_evt)
  );

  // Persistence histograms
  hth_persist u_persist (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_enable     (enable),
      .i_ch_busy    (ch_busy),
      .i_hist_cfg   (hist_cfg),
      .i_hist_static(hist_static),
      .i_hist_take  (hist_take),
      .i_arm_seq    (arm_seq),
      .i_hist_pt    (hist_pt),
      .o_hist_valid (hist_valid),
      .i_hist_ready (hist_ready),
      .o_hist       (hist),
      .i_hist_done  (hist_done),
      .o_geom_busy  (geom_busy),
      .o_hist_busy  (hist_busy),
      .o_evt        (persist_evt)
  );

  // Result DMA
  hth_dma u_dma (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_static_cfg   (static_cfg),
      .i_ch_reset     (ch_reset),
      .i_rec_valid    (rec_valid),
      .o_rec_ready    (rec_ready),
      .i_rec          (rec),
      .o_fifo_free    (fifo_free),
      .i_cons_idx     (cons_idx),
      .o_prod_idx     (prod_idx),
      .i_cap_valid    (cap_valid),
      .o_cap_ready    (cap_ready),
      .i_cap          (cap),
      .i_hist_static  (hist_static),
      .i_hist_valid   (hist_valid),
      .o_hist_ready   (hist_ready),
      .i_hist         (hist),
      .i_hist_cons_idx(hist_cons_idx),
      .o_hist_prod_idx(hist_prod_idx),
      .o_hist_done    (hist_done),
      .o_hist_evt     (dma_hist_evt),
      .o_busy         (dma_busy),
      .o_m_awvalid    (o_m_awvalid),
      .i_m_awready    (i_m_awready),
      .o_m_awid       (o_m_awid),
      .o_m_awaddr     (o_m_awaddr),
      .o_m_awlen      (o_m_awlen),
      .o_m_awsize     (o_m_awsize),
      .o_m_awburst    (o_m_awburst),
      .o_m_awlock     (o_m_awlock),
      .o_m_awcache    (o_m_awcache),
      .o_m_awprot     (o_m_awprot),
      .o_m_awqos      (o_m_awqos),
      .o_m_wvalid     (o_m_wvalid),
      .i_m_wready     (i_m_wready),
      .o_m_wdata      (o_m_wdata),
      .o_m_wstrb      (o_m_wstrb),
      .o_m_wlast      (o_m_wlast),
      .i_m_bvalid     (i_m_bvalid),
      .o_m_bready     (o_m_bready),
      .i_m_bid        (i_m_bid),
      .i_m_bresp      (i_m_bresp),
      .o_evt          (dma_evt)
  );

  // Registers
  hth_regs u_regs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .i_pstrb        (i_pstrb),
      .i_pprot        (i_pprot),
      .o_pready       (o_pready),
      .o_prdata       (o_prdata),
      .o_pslverr      (o_pslverr),
      .o_enable       (enable),
      .o_static_cfg   (static_cfg),
      .o_shadow_cfg   (shadow_cfg),
      .o_committed_cfg(committed_cfg),
      .o_resv_cfg     (resv_cfg),
      .o_commit_req   (commit_req),
      .i_commit_ack   (commit_ack),
      .i_arm_seq      (arm_seq),
      .i_disp_valid   (disp_valid),
      .i_disp_ready   (disp_ready),
      .i_disp_desc    (disp_desc),
      .o_restart_req  (restart_req),
      .o_ch_reset     (ch_reset),
      .o_rearm        (rearm),
      .i_fired        (fired),
      .o_cons_idx     (cons_idx),
      .i_prod_idx     (prod_idx),
      .o_coef_wr_valid(coef_wr_valid),
      .i_coef_wr_ready(coef_wr_ready),
      .o_coef_wr      (coef_wr),
      .o_mask_wr_valid(mask_wr_valid),
      .i_mask_wr_ready(mask_wr_ready),
      .o_mask_wr      (mask_wr),
      .i_intake_evt   (intake_evt),
      .i_sched_evt    (sched_evt),
      .i_trig_evt     (trig_evt),
      .i_dma_evt      (dma_evt),
      .i_fstore_evt   (fstore_evt),
      .i_ch_busy      (ch_busy),
      .i_cap_active   (cap_active),
      .o_hist_cfg     (hist_cfg),
      .o_hist_static  (hist_static),
      .o_hist_take    (hist_take),
      .o_hist_share   (hist_share),
      .i_geom_busy    (geom_busy),
      .i_hist_busy    (hist_busy),
      .o_hist_cons_idx(hist_cons_idx),
      .i_hist_prod_idx(hist_prod_idx),
      .i_persist_evt  (persist_evt),
      .i_dma_hist_evt (dma_hist_evt),
      .o_zoom_shadow  (zoom_shadow),
      .o_zoom_cfg     (zoom_cfg),
      .i_zoom_sat     (zoom_sat),
      .i_zoom_restarts(zoom_restarts),
      .o_irq          (o_irq)
  );

endmodule
