// Result DMA and AXI4 write master

module hth_dma
  import hth_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input static_cfg_t [NUM_CH-1:0] i_static_cfg,
    input logic        [NUM_CH-1:0] i_ch_reset,

    input  logic      [NUM_ENG-1:0]                 i_rec_valid,
    output logic      [NUM_ENG-1:0]                 o_rec_ready,
    input  rec_beat_t [NUM_ENG-1:0]                 i_rec,
    output logic      [NUM_ENG-1:0][ REC_BEATS_W:0] o_fifo_free,
    input  logic      [ NUM_CH-1:0][RING_IDX_W-1:0] i_cons_idx,
    output logic      [ NUM_CH-1:0][RING_IDX_W-1:0] o_prod_idx,

    input  logic                   i_cap_valid,
    output logic      [NUM_CH-1:0] o_cap_ready,
    input  cap_beat_t              i_cap,

    input  hist_static_t [NUM_CH-1:0]                 i_hist_static,
    input  logic                                      i_hist_valid,
    output logic                                      o_hist_ready,
    input  rec_beat_t                                 i_hist,
    input  logic         [NUM_CH-1:0][RING_IDX_W-1:0] i_hist_cons_idx,
    output logic         [NUM_CH-1:0][RING_IDX_W-1:0] o_hist_prod_idx,
    output logic         [NUM_CH-1:0]                 o_hist_done,
    output hist_evt_t    [NUM_CH-1:0]                 o_hist_evt,

    output logic [NUM_CH-1:0] o_busy,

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

    output ch_evt_t [NUM_CH-1:0] o_evt
);

  logic rst_n;

  // Registered reset
  hth_rst_dist u_rst_dist (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_n)
  );

  localparam int unsigned NUM_REC = NUM_ENG;
  localparam int unsigned NUM_SRC = NUM_ENG + 1;
  localparam int unsigned CAP_SRC = NUM_ENG;
  localparam int unsigned HIST_SRC = NUM_ENG + 1;
  localparam int unsigned SRC_W = $clog2(NUM_SRC + 1);
  localparam int unsigned SRC_SLOTS = 1 << SRC_W;
  localparam int unsigned SHARE_W = $clog2(HIST_SHARE + 1);
  // Records of a channel that can complete ahead of its oldest unpublished one
  localparam int unsigned REORDER = 256;
  localparam int unsigned POS_W = $clog2(REORDER);
  localparam int unsigned HELD_W = 11;
  localparam int unsigned WDATA_DEPTH = 4;
  localparam int unsigned WDATA_CNT_W = $clog2(WDATA_DEPTH + 1);
  localparam int unsigned OUT_POS_W = $clog2(AXI_MAX_OUTSTANDING);

  // Burst bookkeeping, in issue order
  typedef struct packed {
    logic [CH_W-1:0]  ch;
    logic [POS_W-1:0] pos;
    logic             cap;
    logic             hist;
    logic             last;
    logic             no_resp;
  } resp_ent_t;

  typedef struct packed {
    logic [SRC_W-1:0] src;
    logic [4:0]       len;
    logic             discard;
  } wbeat_ent_t;

  typedef struct packed {
    logic                  last;
    logic [AXI_DATA_W-1:0] data;
  } wdata_t;

  // Channel set-up and ring state
  static_cfg_t [             NUM_CH-1:0]                  static_cfg_r;
  logic        [             NUM_CH-1:0][   AXI_ADDR_W:0] ring_end_r;
  logic        [             NUM_CH-1:0][   AXI_ADDR_W:0] ring_span_r;
  logic        [             NUM_CH-1:0][ RING_IDX_W-1:0] resv_idx_r;
  logic        [             NUM_CH-1:0][ RING_IDX_W-1:0] resv_idx_nxt;
  logic        [             NUM_CH-1:0][ RING_IDX_W-1:0] prod_idx_r;
  logic        [             NUM_CH-1:0][ RING_IDX_W-1:0] prod_idx_nxt;
  logic        [             NUM_CH-1:0][      POS_W-1:0] resv_pos_r;
  logic        [             NUM_CH-1:0][      POS_W-1:0] resv_pos_nxt;
  logic        [             NUM_CH-1:0][      POS_W-1:0] pub_pos_r;
  logic        [             NUM_CH-1:0][    REORDER-1:0] done_r;
  logic        [             NUM_CH-1:0][    REORDER-1:0] done_nxt;
  logic        [             NUM_CH-1:0]                  pub_direct;
  logic        [             NUM_CH-1:0]                  pub_flagged;
  logic        [             NUM_CH-1:0]                  rec_pub;

  // Slot decisions
  logic        [            NUM_REC-1:0]                  stg_first;
  logic        [            NUM_REC-1:0][       CH_W-1:0] stg_ch;
  logic        [            NUM_REC-1:0][REC_BEATS_W-1:0] stg_beats;
  logic        [            NUM_REC-1:0]                  stg_keep;
  logic        [            NUM_REC-1:0][ RING_IDX_W-1:0] stg_idx;
  logic        [            NUM_REC-1:0]                  kept_r;
  logic        [            NUM_REC-1:0][       CH_W-1:0] kept_ch_r;
  logic        [            NUM_REC-1:0][      POS_W-1:0] push_pos;
  logic        [            NUM_REC-1:0]                  stg_full;
  logic        [            NUM_REC-1:0]                  stg_big;
  logic        [            NUM_REC-1:0][ RING_IDX_W-1:0] stg_count;
  logic        [            NUM_REC-1:0][ RING_IDX_W-1:0] stg_base;
  logic        [            NUM_REC-1:0][ RING_IDX_W-1:0] stg_next;
  logic        [         RING_IDX_W-1:0]                  stg_next2;
  logic                                                   stg_shared;

  // Burst candidates and arbitration
  logic        [          SRC_SLOTS-1:0]                  cand_valid;
  logic        [          SRC_SLOTS-1:0][ AXI_ADDR_W-1:0] cand_addr;
  logic        [          SRC_SLOTS-1:0][            4:0] cand_len;
  logic        [          SRC_SLOTS-1:0][       CH_W-1:0] cand_ch;
  logic        [          SRC_SLOTS-1:0][      POS_W-1:0] cand_pos;
  logic        [            NUM_REC-1:0][ RING_IDX_W-1:0] cand_idx;
  logic        [            NUM_REC-1:0][       CH_W-1:0] cur_ch;
  logic        [            NUM_REC-1:0][ RING_IDX_W-1:0] cur_idx;
  logic        [            NUM_REC-1:0]                  cand_fresh;
  logic        [            NUM_REC-1:0]                  cur_ok_r;
  logic        [            NUM_REC-1:0]                  cand_ok_r;
  logic        [            NUM_REC-1:0]                  win_ok;
  logic        [          SRC_SLOTS-1:0]                  cand_last;
  logic        [          SRC_SLOTS-1:0]                  cand_in_bounds;
  logic        [            NUM_REC-1:0]                  drop_end;
  logic        [            NUM_REC-1:0][       CH_W-1:0] drop_ch;
  logic        [          SRC_SLOTS-1:0]                  eligible;
  logic        [          SRC_SLOTS-1:0]                  grant;
  logic        [              SRC_W-1:0]                  rr_r;
  logic        [              SRC_W-1:0]                  rr_pick;
  logic                                                   others_ready;
  logic                                                   hist_force;
  logic        [            SHARE_W-1:0]                  share_r;
  logic                                                   issue_room;
  logic                                                   issue;
  logic        [              SRC_W-1:0]                  issue_src;
  logic                                                   issue_cap;
  logic                                                   issue_hist;

  // Address channel
  logic                                                   aw_valid_r;
  logic        [         AXI_ADDR_W-1:0]                  aw_addr_r;
  logic        [                    7:0]                  aw_len_r;
  logic        [               CH_W-1:0]                  aw_ch_r;
  logic                                                   aw_cap_r;
  logic                                                   aw_hist_r;

  // Response tracking
  resp_ent_t                                              resp_in;
  resp_ent_t                                              resp_head;
  logic                                                   resp_push;
  logic                                                   resp_ready;
  logic                                                   resp_valid;
  logic                                                   resp_pop;
  logic        [                    3:0]                  resp_count;
  logic                                                   bready_r;
  logic                                                   b_take;
  logic                                                   head_read;
  logic        [AXI_MAX_OUTSTANDING-1:0]                  no_resp_r;
  logic        [AXI_MAX_OUTSTANDING-1:0]                  no_resp_nxt;

  // Write data path
  wbeat_ent_t                                             wbeat_in;
  wbeat_ent_t                                             wbeat_head;
  logic                                                   wbeat_ready;
  logic                                                   wbeat_valid;
  logic                                                   wbeat_pop;
  logic        [                    3:0]                  wbeat_count;
  logic        [                    3:0]                  fetch_cnt_r;
  logic                                                   fetch;
  logic        [          SRC_SLOTS-1:0]                  rd_en;
  logic        [          SRC_SLOTS-1:0][ AXI_DATA_W-1:0] rd_data;
  logic                                                   pend_valid_r;
  logic        [              SRC_W-1:0]                  pend_src_r;
  logic                                                   pend_last_r;
  wdata_t                                                 wdata_in;
  wdata_t                                                 wdata_out;
  logic                                                   wdata_ready;
  logic                                                   wdata_valid;
  logic        [        WDATA_CNT_W-1:0]                  wdata_count;
  logic                                                   wout_ready;
  logic                                                   wout_valid;
  wdata_t                                                 wout;

  // Channel activity
  logic        [            NUM_REC-1:0]                  rec_take;
  logic                                                   rec_retire;
  logic                                                   cap_retire;
  logic                                                   hist_retire;
  logic                                                   hist_cfg_err;
  logic        [               CH_W-1:0]                  hist_cfg_err_ch;

  ch_evt_t     [             NUM_CH-1:0]                  evt_r;
  ch_evt_t     [             NUM_CH-1:0]                  evt_nxt;

  function automatic logic [RING_IDX_W-1:0] ring_next(input logic [RING_IDX_W-1:0] idx,
                                                      input logic [RING_IDX_W-1:0] count);
    return (idx == count - 1'b1) ? '0 : idx + 1'b1;
  endfunction

  // Two steps of ring_next, with both compares made on the first index
  function automatic logic [RING_IDX_W-1:0] ring_next2(input logic [RING_IDX_W-1:0] idx,
                                                       input logic [RING_IDX_W-1:0] count);
    if (idx == count - 1'b1) begin
      return (count == RING_IDX_W'(1)) ? '0 : RING_IDX_W'(1);
    end
    return (idx == count - RING_IDX_W'(2)) ? '0 : idx + RING_IDX_W'(2);
  endfunction

  // Register the static fields at the port, so that no path starts at another unit. The
  // fields change only while the channel is disabled, and the ring end settles three cycles
  // after a static write, long before the channel's first record can arrive.
  always_ff @(posedge i_clk) begin
    static_cfg_r <= i_static_cfg;
  end

  // Shift and add the ring windows in separate cycles
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      ring_span_r[c] <= (AXI_ADDR_W + 1)'(static_cfg_r[c].slot_count) << static_cfg_r[c].slot_log2;
      ring_end_r[c]  <= {1'b0, static_cfg_r[c].ring_base} + ring_span_r[c];
    end
  end

  function automatic logic [SRC_W-1:0] src_next(input logic [SRC_W-1:0] src);
    return (32'(src) == NUM_SRC - 1) ? '0 : src + 1'b1;
  endfunction

  // Record sources
  for (genvar s = 0; s < NUM_REC; s++) begin : g_src
    hth_dma_src #(
        .POS_W(POS_W)
    ) u_src (
        .i_clk          (i_clk),
        .i_rst_n        (rst_n),
        .i_rec_valid    (i_rec_valid[s]),
        .o_rec_ready    (o_rec_ready[s]),
        .i_rec          (i_rec[s]),
        .o_fifo_free    (o_fifo_free[s]),
        .o_stg_first    (stg_first[s]),
        .o_stg_ch       (stg_ch[s]),
        .o_stg_beats    (stg_beats[s]),
        .o_drop_end     (drop_end[s]),
        .o_drop_ch      (drop_ch[s]),
        .i_stg_keep     (stg_keep[s]),
        .i_stg_idx      (stg_idx[s]),
        .i_push_pos     (push_pos[s]),
        .i_static_cfg   (static_cfg_r),
        .i_ring_end     (ring_end_r),
        .o_cand_valid   (cand_valid[s]),
        .o_cand_addr    (cand_addr[s]),
        .o_cand_len     (cand_len[s]),
        .o_cand_ch      (cand_ch[s]),
        .o_cand_pos     (cand_pos[s]),
        .o_cand_rec_last(cand_last[s]),
        .o_cand_in_ring (cand_in_bounds[s]),
        .i_cand_grant   (grant[s]),
        .o_cand_idx     (cand_idx[s]),
        .o_cur_ch       (cur_ch[s]),
        .o_cur_idx      (cur_idx[s]),
        .o_cand_fresh   (cand_fresh[s]),
        .i_rd_en        (rd_en[s]),
        .o_rd_data      (rd_data[s])
    );
  end

  // Capture source
  hth_dma_cap u_cap (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_static_cfg    (static_cfg_r),
      .i_cap_valid     (i_cap_valid),
      .o_cap_ready     (o_cap_ready),
      .i_cap           (i_cap),
      .o_cand_valid    (cand_valid[CAP_SRC]),
      .o_cand_addr     (cand_addr[CAP_SRC]),
      .o_cand_len      (cand_len[CAP_SRC]),
      .o_cand_ch       (cand_ch[CAP_SRC]),
      .o_cand_last     (cand_last[CAP_SRC]),
      .o_cand_in_window(cand_in_bounds[CAP_SRC]),
      .i_cand_grant    (grant[CAP_SRC]),
      .i_rd_en         (rd_en[CAP_SRC]),
      .o_rd_data       (rd_data[CAP_SRC])
  );

  assign cand_pos[CAP_SRC] = '0;

  // Histogram source
  hth_dma_hist u_hist (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_hist_static (i_hist_static),
      .i_ch_reset    (i_ch_reset),
      .i_hist_valid  (i_hist_valid),
      .o_hist_ready  (o_hist_ready),
      .i_hist        (i_hist),
      .i_cons_idx    (i_hist_cons_idx),
      .o_prod_idx    (o_hist_prod_idx),
      .o_done        (o_hist_done),
      .o_evt         (o_hist_evt),
      .o_cfg_err     (hist_cfg_err),
      .o_cfg_err_ch  (hist_cfg_err_ch),
      .o_cand_valid  (cand_valid[HIST_SRC]),
      .o_cand_addr   (cand_addr[HIST_SRC]),
      .o_cand_len    (cand_len[HIST_SRC]),
      .o_cand_ch     (cand_ch[HIST_SRC]),
      .o_cand_last   (cand_last[HIST_SRC]),
      .o_cand_in_ring(cand_in_bounds[HIST_SRC]),
      .i_cand_grant  (grant[HIST_SRC]),
      .i_rd_en       (rd_en[HIST_SRC]),
      .o_rd_data     (rd_data[HIST_SRC]),
      .i_retire      (hist_retire)
  );

  assign cand_pos[HIST_SRC] = '0;

  // Reserve slots. Source 1 sees the slot that source 0 takes in the same cycle, so its
  // decision is formed for both cases and picked by the outcome of source 0.
  always_comb begin
    for (int s = 0; s < NUM_REC; s++) begin
      stg_count[s] = static_cfg_r[stg_ch[s]].slot_count;
      stg_base[s] = resv_idx_r[stg_ch[s]];
      stg_next[s] = ring_next(stg_base[s], stg_count[s]);
      stg_big[s] = ({17'd0, stg_beats[s], 4'b0000} > (34'd1 << static_cfg_r[stg_ch[s]].slot_log2));
    end
    stg_next2 = ring_next2(stg_base[1], stg_count[1]);

    stg_idx[0] = stg_base[0];
    stg_full[0] = (stg_next[0] == i_cons_idx[stg_ch[0]]);
    stg_keep[0] = !stg_big[0] && !stg_full[0];
    stg_shared = stg_first[0] && stg_keep[0] && (stg_ch[0] == stg_ch[1]);

    stg_idx[1] = stg_shared ? stg_next[1] : stg_base[1];
    stg_full[1] = ((stg_shared ? stg_next2 : stg_next[1]) == i_cons_idx[stg_ch[1]]);
    stg_keep[1] = !stg_big[1] && !stg_full[1];

    resv_idx_nxt = resv_idx_r;
    if (stg_first[0] && stg_keep[0]) begin
      resv_idx_nxt[stg_ch[0]] = stg_next[0];
    end
    if (stg_first[1] && stg_keep[1]) begin
      resv_idx_nxt[stg_ch[1]] = stg_shared ? stg_next2 : stg_next[1];
    end
  end

  // Number the kept records of each channel, which places them in the channel's reorder window.
  // It is done in the cycle after the slot decision, as the descriptor is written, which keeps
  // the numbering off the decision's path.
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      kept_r <= '0;
    end else begin
      for (int s = 0; s < NUM_REC; s++) begin
        kept_r[s] <= stg_first[s] && stg_keep[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    kept_ch_r <= stg_ch;
  end

  always_comb begin
    push_pos[0]  = resv_pos_r[kept_ch_r[0]];
    push_pos[1]  = resv_pos_r[kept_ch_r[1]] + POS_W'(kept_r[0] && (kept_ch_r[0] == kept_ch_r[1]));
    resv_pos_nxt = resv_pos_r;
    if (kept_r[0]) begin
      resv_pos_nxt[kept_ch_r[0]] = push_pos[0] + 1'b1;
    end
    if (kept_r[1]) begin
      resv_pos_nxt[kept_ch_r[1]] = push_pos[1] + 1'b1;
    end
  end

  // Keep a record's last burst back only while the record is REORDER or more slots ahead of
  // its channel's oldest unpublished record, so that its completion has a place in the window.
  // Check both the record being formed and the offered burst from registers, against a
  // producer index that can be a cycle old, which only errs towards waiting. A burst loaded
  // in the last cycle came from the record being formed, whose check is then the current one.
  function automatic logic in_window(input logic [RING_IDX_W-1:0] idx,
                                     input logic [RING_IDX_W-1:0] prod,
                                     input logic [RING_IDX_W-1:0] count);
    logic [RING_IDX_W:0] ahead;
    ahead = {1'b0, idx} - {1'b0, prod};
    if (ahead[RING_IDX_W]) begin
      ahead = ahead + {1'b0, count};
    end
    return ahead < (RING_IDX_W + 1)'(REORDER);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      cur_ok_r  <= '0;
      cand_ok_r <= '0;
    end else begin
      for (int s = 0; s < NUM_REC; s++) begin
        cur_ok_r[s] <= in_window(
            cur_idx[s], prod_idx_r[cur_ch[s]], static_cfg_r[cur_ch[s]].slot_count
        );
        cand_ok_r[s] <= in_window(
            cand_idx[s], prod_idx_r[cand_ch[s]], static_cfg_r[cand_ch[s]].slot_count
        );
      end
    end
  end

  assign win_ok = (cand_fresh & cur_ok_r) | (~cand_fresh & cand_ok_r);

  // Pick one burst per cycle, the record queues and the captures in turn after the last one
  // granted
  always_comb begin
    for (int s = 0; s < NUM_REC; s++) begin
      eligible[s] = cand_valid[s] && (!cand_last[s] || win_ok[s]);
    end
    for (int s = NUM_REC; s < SRC_SLOTS; s++) begin
      eligible[s] = cand_valid[s];
    end
  end

  always_comb begin
    logic [SRC_W-1:0] order[NUM_SRC];
    order[0] = src_next(rr_r);
    for (int i = 1; i < NUM_SRC; i++) begin
      order[i] = src_next(order[i-1]);
    end
    rr_pick = order[0];
    for (int i = NUM_SRC - 1; i >= 0; i--) begin
      if (eligible[order[i]]) begin
        rr_pick = order[i];
      end
    end
  end

  // Grant the histogram burst when no other source has one, and ahead of them once they have
  // taken HIST_SHARE grants while it waited
  assign others_ready = (eligible[NUM_SRC-1:0] != '0);
  assign hist_force   = eligible[HIST_SRC] && (32'(share_r) == HIST_SHARE);
  assign issue_src    = (hist_force || !others_ready) ? SRC_W'(HIST_SRC) : rr_pick;
  assign issue_room   = resp_ready && wbeat_ready && (!aw_valid_r || i_m_awready);
  assign issue        = issue_room && (others_ready || eligible[HIST_SRC]);
  assign issue_cap    = (32'(issue_src) == CAP_SRC);
  assign issue_hist   = (32'(issue_src) == HIST_SRC);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      share_r <= '0;
    end else if (issue && issue_hist) begin
      share_r <= '0;
    end else if (issue && eligible[HIST_SRC]) begin
      share_r <= share_r + 1'b1;
    end
  end

  always_comb begin
    grant = '0;
    if (issue) begin
      grant[issue_src] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      rr_r <= SRC_W'(NUM_SRC - 1);
    end else if (issue && !issue_hist) begin
      rr_r <= issue_src;
    end
  end

  // Address channel
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      aw_valid_r <= 1'b0;
    end else if (issue && cand_in_bounds[issue_src]) begin
      aw_valid_r <= 1'b1;
    end else if (i_m_awready) begin
      aw_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue && cand_in_bounds[issue_src]) begin
      aw_addr_r <= cand_addr[issue_src];
      aw_len_r  <= 8'(cand_len[issue_src] - 1'b1);
      aw_ch_r   <= cand_ch[issue_src];
      aw_cap_r  <= issue_cap;
      aw_hist_r <= issue_hist;
    end
  end

  // Offer nothing while in reset, also in the cycle the reset is first seen
  assign o_m_awvalid = aw_valid_r && i_rst_n;
  assign o_m_awid    = '0;
  assign o_m_awaddr  = aw_addr_r;
  assign o_m_awlen   = aw_len_r;
  assign o_m_awsize  = 3'd4;
  assign o_m_awburst = 2'd1;
  assign o_m_awlock  = 1'b0;
  assign o_m_awcache = 4'b0011;
  assign o_m_awprot  = '0;
  assign o_m_awqos   = '0;

  // Expect one response a burst. A burst outside its ring or window is not issued, and its
  // entry retires without a response.
  assign resp_push   = issue;
  assign resp_in.ch  = cand_ch[issue_src];
  assign resp_in.pos = cand_pos[issue_src];
  assign resp_in.cap = issue_cap;
  assign resp_in.hist = issue_hist;
  assign resp_in.last = cand_last[issue_src];
  assign resp_in.no_resp = !cand_in_bounds[issue_src];

  hth_fifo #(
      .WIDTH($bits(resp_ent_t)),
      .DEPTH(AXI_MAX_OUTSTANDING)
  ) u_resp (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_valid(resp_push),
      .o_ready(resp_ready),
      .i_data (resp_in),
      .o_valid(resp_valid),
      .i_ready(resp_pop),
      .o_data (resp_head),
      .o_count(resp_count)
  );

  // Keep the no-response flags of the queued bursts, head first, so that the ready for the
  // next cycle's head can be registered. Unused places hold 0.
  always_comb begin
    no_resp_nxt = resp_pop ? (no_resp_r >> 1) : no_resp_r;
    if (resp_push) begin
      no_resp_nxt[OUT_POS_W'(resp_count-4'(resp_pop))] = resp_in.no_resp;
    end
  end

  // Take a response while the head burst was issued
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      no_resp_r <= '0;
      bready_r  <= 1'b0;
    end else begin
      no_resp_r <= no_resp_nxt;
      bready_r  <= !no_resp_nxt[0];
    end
  end

  assign o_m_bready  = bready_r && i_rst_n;
  assign b_take      = i_m_bvalid && bready_r;

  // Retire a burst without a response once its discarded beats are read, so that no record
  // or capture retires while the DMA still holds its beats. Both queues keep issue order, so
  // the head has been read when fewer bursts wait to be read than to retire.
  assign head_read   = (wbeat_count < resp_count);
  assign resp_pop    = resp_valid && (resp_head.no_resp ? head_read : b_take);
  assign rec_retire  = resp_pop && resp_head.last && !resp_head.cap && !resp_head.hist;
  assign cap_retire  = resp_pop && resp_head.last && resp_head.cap;
  assign hist_retire = resp_pop && resp_head.last && resp_head.hist;

  // Publish each channel's records in slot order. A record whose last response comes while
  // it is the oldest unpublished one is published at once, and any other is marked done in
  // the window and published when its turn comes, one record a channel a cycle.
  always_comb begin
    done_nxt = done_r;
    for (int c = 0; c < NUM_CH; c++) begin
      pub_direct[c] = rec_retire && (resp_head.ch == CH_W'(c)) && (resp_head.pos == pub_pos_r[c]);
      pub_flagged[c] = done_r[c][pub_pos_r[c]];
      rec_pub[c] = pub_direct[c] || pub_flagged[c];
      if (pub_flagged[c]) begin
        done_nxt[c][pub_pos_r[c]] = 1'b0;
      end
    end
    if (rec_retire && !pub_direct[resp_head.ch]) begin
      done_nxt[resp_head.ch][resp_head.pos] = 1'b1;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      prod_idx_nxt[c] = rec_pub[c] ? ring_next(prod_idx_r[c], static_cfg_r[c].slot_count) :
          prod_idx_r[c];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      resv_idx_r <= '0;
      prod_idx_r <= '0;
      resv_pos_r <= '0;
      pub_pos_r  <= '0;
      done_r     <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (i_ch_reset[c]) begin
          resv_idx_r[c] <= '0;
          prod_idx_r[c] <= '0;
          resv_pos_r[c] <= '0;
          pub_pos_r[c]  <= '0;
          done_r[c]     <= '0;
        end else begin
          resv_idx_r[c] <= resv_idx_nxt[c];
          prod_idx_r[c] <= prod_idx_nxt[c];
          resv_pos_r[c] <= resv_pos_nxt[c];
          pub_pos_r[c]  <= pub_pos_r[c] + POS_W'(rec_pub[c]);
          done_r[c]     <= done_nxt[c];
        end
      end
    end
  end

  assign o_prod_idx = prod_idx_r;

  // Beats of issued bursts, in issue order
  assign wbeat_in.src = issue_src;
  assign wbeat_in.len = cand_len[issue_src];
  assign wbeat_in.discard = !cand_in_bounds[issue_src];

  hth_fifo #(
      .WIDTH($bits(wbeat_ent_t)),
      .DEPTH(AXI_MAX_OUTSTANDING)
  ) u_wbeat (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_valid(issue),
      .o_ready(wbeat_ready),
      .i_data (wbeat_in),
      .o_valid(wbeat_valid),
      .i_ready(wbeat_pop),
      .o_data (wbeat_head),
      .o_count(wbeat_count)
  );

  // Read one beat a cycle while the data queue has room
  assign fetch = wbeat_valid && ((32'(wdata_count) + 32'(pend_valid_r)) < WDATA_DEPTH);
  assign wbeat_pop = fetch && (5'(fetch_cnt_r) == wbeat_head.len - 1'b1);

  always_comb begin
    rd_en = '0;
    rd_en[wbeat_head.src] = fetch;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      fetch_cnt_r  <= '0;
      pend_valid_r <= 1'b0;
    end else begin
      pend_valid_r <= fetch && !wbeat_head.discard;
      if (wbeat_pop) begin
        fetch_cnt_r <= '0;
      end else if (fetch) begin
        fetch_cnt_r <= fetch_cnt_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch) begin
      pend_src_r  <= wbeat_head.src;
      pend_last_r <= wbeat_pop;
    end
  end

  assign wdata_in.last = pend_last_r;
  assign wdata_in.data = rd_data[pend_src_r];

  hth_fifo #(
      .WIDTH($bits(wdata_t)),
      .DEPTH(WDATA_DEPTH)
  ) u_wdata (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_valid(pend_valid_r),
      .o_ready(wdata_ready),
      .i_data (wdata_in),
      .o_valid(wdata_valid),
      .i_ready(wout_ready),
      .o_data (wdata_out),
      .o_count(wdata_count)
  );

  // Drive the W channel from registers
  hth_skid #(
      .WIDTH($bits(wdata_t))
  ) u_wout (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_valid(wdata_valid),
      .o_ready(wout_ready),
      .i_data (wdata_out),
      .o_valid(wout_valid),
      .i_ready(i_m_wready),
      .o_data (wout)
  );

  assign o_m_wvalid = wout_valid && i_rst_n;
  assign o_m_wdata  = wout.data;
  assign o_m_wlast  = wout.last;
  assign o_m_wstrb  = '1;

  // Channel activity
  always_comb begin
    for (int s = 0; s < NUM_REC; s++) begin
      rec_take[s] = i_rec_valid[s] && o_rec_ready[s];
    end
  end

  hth_dma_busy #(
      .HELD_W(HELD_W)
  ) u_busy (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_rec_take  (rec_take),
      .i_rec       (i_rec),
      .i_cap_take  (i_cap_valid && o_cap_ready[i_cap.ch]),
      .i_cap_ch    (i_cap.ch),
      .i_drop_end  (drop_end),
      .i_drop_ch   (drop_ch),
      .i_rec_pub   (rec_pub),
      .i_cap_retire(cap_retire),
      .i_retire_ch (resp_head.ch),
      .o_busy      (o_busy)
  );

  // Events
  always_comb begin
    evt_nxt = '0;
    for (int s = 0; s < NUM_REC; s++) begin
      if (stg_first[s] && stg_big[s]) begin
        evt_nxt[stg_ch[s]].cfg_err = 1'b1;
      end else if (stg_first[s] && stg_full[s]) begin
        evt_nxt[stg_ch[s]].record_drop = 1'b1;
      end
    end
    if (issue && !cand_in_bounds[issue_src]) begin
      evt_nxt[cand_ch[issue_src]].cfg_err = 1'b1;
    end
    if (hist_cfg_err) begin
      evt_nxt[hist_cfg_err_ch].cfg_err = 1'b1;
    end
    if (b_take && ((i_m_bresp == 2'd2) || (i_m_bresp == 2'd3))) begin
      evt_nxt[resp_head.ch].axi_err = 1'b1;
    end
    for (int c = 0; c < NUM_CH; c++) begin
      if (rec_pub[c]) begin
        evt_nxt[c].record_done = 1'b1;
      end
    end
    if (cap_retire) begin
      evt_nxt[resp_head.ch].cap_done = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      evt_r <= '0;
    end else begin
      evt_r <= evt_nxt;
    end
  end

  assign o_evt = evt_r;

`ifndef SYNTHESIS
  logic [AXI_ADDR_W:0] aw_end;
  assign aw_end = {1'b0, aw_addr_r} + {21'd0, aw_len_r + 1'b1, 4'b0000};

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n)
    o_m_awvalid && !i_m_awready |=> o_m_awvalid && $stable(
      o_m_awaddr
  ) && $stable(
      o_m_awlen
  ))
  else $error("hth_dma: address changed while stalled");
  a_aw_len :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n) o_m_awvalid |-> o_m_awlen < 8'd16)
  else $error("hth_dma: burst of %0d beats", o_m_awlen + 1);
  a_aw_page :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
    o_m_awvalid |-> aw_addr_r[31:12] == 20'(32'(aw_end - 1'b1) >> 12))
  else $error("hth_dma: burst at %h crosses a 4 KB boundary", aw_addr_r);
  a_aw_in_ring :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
    o_m_awvalid && !aw_cap_r && !aw_hist_r |->
      aw_addr_r >= static_cfg_r[aw_ch_r].ring_base && aw_end <= ring_end_r[aw_ch_r])
  else $error("hth_dma: burst at %h outside the ring of channel %0d", aw_addr_r, aw_ch_r);
  a_aw_in_hist_ring :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
    o_m_awvalid && aw_hist_r |-> aw_addr_r >= i_hist_static[aw_ch_r].ring_base &&
      aw_end <= {1'b0, i_hist_static[aw_ch_r].ring_base} +
      ((AXI_ADDR_W + 1)'(i_hist_static[aw_ch_r].slot_count) << i_hist_static[aw_ch_r].slot_log2))
  else $error("hth_dma: burst at %h outside the histogram ring of channel %0d", aw_addr_r, aw_ch_r);
  a_aw_in_window :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
    o_m_awvalid && aw_cap_r |-> aw_addr_r >= static_cfg_r[aw_ch_r].cap_base &&
      aw_end <= {1'b0, static_cfg_r[aw_ch_r].cap_base} + {1'b0, static_cfg_r[aw_ch_r].cap_size})
  else $error("hth_dma: burst at %h outside the capture window of channel %0d", aw_addr_r, aw_ch_r);
  a_aw_align :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n) o_m_awvalid |-> aw_addr_r[3:0] == 4'd0)
  else $error("hth_dma: unaligned burst address %h", aw_addr_r);
  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n) 32'(resp_count) <= AXI_MAX_OUTSTANDING)
  else $error("hth_dma: %0d bursts outstanding", resp_count);
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n) b_take |-> resp_valid)
  else $error("hth_dma: write response without a burst");
  a_bready_head :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n) $past(
      rst_n
  ) |-> bready_r == !(resp_valid && resp_head.no_resp))
  else $error("hth_dma: response ready out of step with the head burst");
  a_no_resp_unused :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n) (no_resp_r >> resp_count) == '0)
  else $error("hth_dma: no-response flag beyond the queued bursts");
  a_bid :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n) b_take |-> i_m_bid == '0)
  else $error("hth_dma: response ID %0d", i_m_bid);
  a_wdata_room :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n) pend_valid_r |-> wdata_ready)
  else $error("hth_dma: write data queue overflow");
  a_wbeat_count :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n) wbeat_count <= resp_count)
  else $error("hth_dma: more bursts being read than outstanding");
  a_hist_share :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n) 32'(share_r) <= HIST_SHARE)
  else $error("hth_dma: %0d grants counted against the histogram share", share_r);
  a_hist_forced :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n) issue && hist_force |-> grant[HIST_SRC])
  else $error("hth_dma: histogram burst passed over after its share");
  a_reorder_window :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
    rec_retire && !pub_direct[resp_head.ch] |-> !done_r[resp_head.ch][resp_head.pos])
  else
    $error(
        "hth_dma: channel %0d record %0d completed twice in the window", resp_head.ch, resp_head.pos
    );
  a_same_ch_first :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
    stg_first[0] && stg_first[1] |-> stg_ch[0] != stg_ch[1])
  else $warning("hth_dma: both sources start records of channel %0d", stg_ch[0]);
`endif

endmodule
