// Frame scheduler

module hth_sched
  import hth_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic        [ NUM_CH-1:0]             i_enable,
    // Reservations are not scheduled yet
    /* verilator lint_off UNUSEDSIGNAL */
    input  resv_cfg_t   [ NUM_CH-1:0]             i_resv_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                  i_frm_valid,
    input  frame_desc_t                           i_frm_desc,
    output logic        [NUM_ENG-1:0]             o_disp_valid,
    input  logic        [NUM_ENG-1:0]             i_disp_ready,
    output frame_desc_t [NUM_ENG-1:0]             o_disp_desc,
    input  eng_stat_t   [NUM_ENG-1:0]             i_eng_stat,
    output logic        [ NUM_CH-1:0]             o_hold_valid,
    output logic        [ NUM_CH-1:0][SCNT_W-1:0] o_hold_cnt,
    // Mask decisions are not followed yet
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [ NUM_CH-1:0]             i_decided,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [ NUM_CH-1:0]             o_busy,
    output ch_evt_t     [ NUM_CH-1:0]             o_evt
);

  localparam int unsigned REM_W = 14;
  localparam int unsigned TAG_W = 2;
  localparam int unsigned ENG_W = (NUM_ENG > 1) ? $clog2(NUM_ENG) : 1;
  localparam int unsigned AGE_W = 13;
  localparam int unsigned STARVE_LIMIT = 4096;

  typedef enum logic [1:0] {
    PRED_IDLE    = 2'd0,
    PRED_COMPUTE = 2'd1,
    PRED_UNLOAD  = 2'd2
  } pred_state_e;

  // Stage 1 length, N/8 cycles
  function automatic logic [REM_W-1:0] stage1_of(input logic [LOG2N_W-1:0] log2n);
    logic [LOG2N_W-1:0] clamped;
    clamped = (log2n < LOG2N_W'(LOG2N_MIN)) ? LOG2N_W'(LOG2N_MIN) :
        (log2n > LOG2N_W'(LOG2N_MAX)) ? LOG2N_W'(LOG2N_MAX) : log2n;
    return REM_W'(1) << (clamped - LOG2N_W'(3));
  endfunction

  // Shortest possible compute time, the butterfly issue cycles alone
  function automatic logic [REM_W-1:0] lower_bound_of(input logic [LOG2N_W-1:0] log2n);
    return REM_W'(stages_of(log2n)) * stage1_of(log2n);
  endfunction

  // Unload time, one row a cycle or one row in four for raw bins
  function automatic logic [REM_W-1:0] unload_of(input logic [LOG2N_W-1:0] log2n, input logic raw);
    return raw ? (stage1_of(log2n) << 2) : stage1_of(log2n);
  endfunction

  // Queues
  logic        [ NUM_CH-1:0]             head_valid;
  frame_desc_t [ NUM_CH-1:0]             head_desc;
  logic        [ NUM_CH-1:0]             pending;
  logic        [ NUM_CH-1:0]             push_taken;
  logic        [ NUM_CH-1:0]             pop;
  logic        [ NUM_CH-1:0]             claimed;
  logic        [ NUM_CH-1:0]             evt_queued;
  logic        [ NUM_CH-1:0][       2:0] evt_drop;
  logic        [ NUM_CH-1:0]             drop_owed;

  // Offers and engines
  logic        [NUM_ENG-1:0]             offer_valid_r;
  logic        [NUM_ENG-1:0][  CH_W-1:0] offer_ch_r;
  logic        [NUM_ENG-1:0]             accepted;
  frame_desc_t [NUM_ENG-1:0]             accept_desc;
  logic        [NUM_ENG-1:0]             busy_r;
  logic        [NUM_ENG-1:0][ TAG_W-1:0] accept_tag_r;
  logic        [NUM_ENG-1:0][ TAG_W-1:0] done_tag_r;
  logic        [NUM_ENG-1:0][ TAG_W-1:0] unload_tag_r;
  logic        [NUM_ENG-1:0][ REM_W-1:0] compute_unload_r;
  logic        [NUM_ENG-1:0]             compute_raw_r;
  logic        [NUM_ENG-1:0]             held_raw_r;
  logic        [NUM_ENG-1:0][ REM_W-1:0] unload_rem_r;
  logic        [NUM_ENG-1:0][ REM_W-1:0] unload_left;
  logic        [NUM_ENG-1:0]             eng_free;

  // Dispatched frames still held per engine
  logic        [NUM_ENG-1:0]             eng_hold_r;
  logic        [NUM_ENG-1:0]             eng_release_r;
  logic        [NUM_ENG-1:0][  CH_W-1:0] eng_hold_ch_r;
  logic        [NUM_ENG-1:0][SCNT_W-1:0] eng_hold_cnt_r;

  // Predecessor of each channel's next frame
  pred_state_e [ NUM_CH-1:0]             pred_state_r;
  logic        [ NUM_CH-1:0][ ENG_W-1:0] pred_eng_r;
  logic        [ NUM_CH-1:0][ TAG_W-1:0] pred_tag_r;
  logic        [ NUM_CH-1:0][ REM_W-1:0] pred_rem_r;

  // Eligibility and pick
  logic        [ NUM_CH-1:0]             ready_head;
  logic        [ NUM_CH-1:0]             order_ok;
  logic        [ NUM_CH-1:0][ AGE_W-1:0] age_r;
  logic        [ NUM_CH-1:0]             starving;
  logic        [NUM_ENG-1:0][NUM_CH-1:0] elig_nxt;
  logic        [NUM_ENG-1:0][NUM_CH-1:0] elig_r;
  logic        [NUM_ENG-1:0][NUM_CH-1:0] gate;
  logic        [NUM_ENG-1:0]             pick_valid;
  logic        [NUM_ENG-1:0][  CH_W-1:0] pick_ch;
  logic        [   CH_W-1:0]             rr_ptr_r;
  logic        [  ENG_W-1:0]             eng_ptr_r;
  logic                                  offer_go;
  logic        [  ENG_W-1:0]             offer_eng;

  // Holds
  logic        [ NUM_CH-1:0]             hold_valid_r;
  logic        [ NUM_CH-1:0][SCNT_W-1:0] hold_cnt_r;
  logic        [ NUM_CH-1:0]             hold_valid_nxt;
  logic        [ NUM_CH-1:0][SCNT_W-1:0] hold_cnt_nxt;

  hth_sched_queue u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enable    (i_enable),
      .i_push_valid(i_frm_valid),
      .i_push_desc (i_frm_desc),
      .i_pop       (pop),
      .i_head_keep (claimed),
      .o_head_valid(head_valid),
      .o_head_desc (head_desc),
      .o_pending   (pending),
      .o_push_taken(push_taken),
      .o_evt_queued(evt_queued),
      .o_evt_drop  (evt_drop),
      .o_drop_owed (drop_owed)
  );

  // Decode handshakes and heads under offer
  always_comb begin
    claimed = '0;
    pop     = '0;
    for (int unsigned e = 0; e < NUM_ENG; e++) begin
      accepted[e]    = offer_valid_r[e] && i_disp_ready[e];
      accept_desc[e] = head_desc[offer_ch_r[e]];
      if (offer_valid_r[e]) begin
        claimed[offer_ch_r[e]] = 1'b1;
      end
      if (accepted[e]) begin
        pop[offer_ch_r[e]] = 1'b1;
      end
    end
  end

  // Estimate what is left of each engine's unload
  always_comb begin
    for (int unsigned e = 0; e < NUM_ENG; e++) begin
      logic [REM_W-1:0] live;
      live = REM_W'(i_eng_stat[e].unload_rows_left) << (held_raw_r[e] ? 2 : 0);
      if (!i_eng_stat[e].result_held) begin
        live = '0;
      end
      unload_left[e] = (live > unload_rem_r[e]) ? live : unload_rem_r[e];
      eng_free[e] = !busy_r[e] && !offer_valid_r[e] && i_disp_ready[e];
    end
  end

  // Check the dispatch rules for every head and engine
  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      ready_head[ch] = head_valid[ch] && !claimed[ch] && i_enable[ch];
      order_ok[ch] = (pred_state_r[ch] == PRED_IDLE) ||
          ((pred_rem_r[ch] != '0) && (lower_bound_of(head_desc[ch].cfg.log2n) >= pred_rem_r[ch]));
      starving[ch] = age_r[ch] >= AGE_W'(STARVE_LIMIT);
    end
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      for (int unsigned e = 0; e < NUM_ENG; e++) begin
        elig_nxt[e][ch] = ready_head[ch] && order_ok[ch] && eng_free[e] &&
            (stage1_of(head_desc[ch].cfg.log2n) > unload_left[e]);
        // Serve starving heads alone, even if an engine idles, so that the unload rule cannot
        // starve a channel of small frames behind a stream of large ones
        if (|starving && !starving[ch]) begin
          elig_nxt[e][ch] = 1'b0;
        end
      end
    end
  end

  // Age heads that may go but find no engine
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r <= '0;
    end else begin
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        if (!ready_head[ch]) begin
          age_r[ch] <= '0;
        end else if (order_ok[ch] && !starving[ch]) begin
          age_r[ch] <= age_r[ch] + 1'b1;
        end
      end
    end
  end

  // Requalify with this cycle's state and pick one offer
  always_comb begin
    for (int unsigned e = 0; e < NUM_ENG; e++) begin
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        gate[e][ch] = elig_r[e][ch] && head_valid[ch] && !claimed[ch] && i_enable[ch] &&
            !busy_r[e] && !offer_valid_r[e];
      end
    end
  end

  for (genvar e = 0; e < NUM_ENG; e++) begin : g_pick
    hth_sched_arb #(
        .WIDTH(NUM_CH)
    ) u_arb (
        .i_req  (gate[e]),
        .i_ptr  (rr_ptr_r),
        .o_valid(pick_valid[e]),
        .o_idx  (pick_ch[e])
    );
  end

  // Alternate between engines when both can take a frame
  always_comb begin
    offer_go  = |pick_valid;
    offer_eng = eng_ptr_r;
    if (!pick_valid[eng_ptr_r]) begin
      offer_eng = ~eng_ptr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      elig_r        <= '0;
      offer_valid_r <= '0;
      offer_ch_r    <= '0;
      rr_ptr_r      <= '0;
      eng_ptr_r     <= '0;
    end else begin
      elig_r <= elig_nxt;
      for (int unsigned e = 0; e < NUM_ENG; e++) begin
        if (accepted[e]) begin
          offer_valid_r[e] <= 1'b0;
        end
      end
      if (offer_go) begin
        offer_valid_r[offer_eng] <= 1'b1;
        offer_ch_r[offer_eng]    <= pick_ch[offer_eng];
        rr_ptr_r                 <= pick_ch[offer_eng] + 1'b1;
        eng_ptr_r                <= ~offer_eng;
      end
    end
  end

  // Follow each engine from accept to unload
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r           <= '0;
      accept_tag_r     <= '0;
      done_tag_r       <= '0;
      unload_tag_r     <= '0;
      compute_unload_r <= '0;
      compute_raw_r    <= '0;
      held_raw_r       <= '0;
      unload_rem_r     <= '0;
      eng_hold_r       <= '0;
      eng_release_r    <= '0;
      eng_hold_ch_r    <= '0;
      eng_hold_cnt_r   <= '0;
    end else begin
      for (int unsigned e = 0; e < NUM_ENG; e++) begin
        if (unload_rem_r[e] != '0) begin
          unload_rem_r[e] <= unload_rem_r[e] - 1'b1;
        end
        if (accepted[e]) begin
          busy_r[e]           <= 1'b1;
          accept_tag_r[e]     <= accept_tag_r[e] + 1'b1;
          compute_unload_r[e] <= unload_of(accept_desc[e].cfg.log2n, accept_desc[e].cfg.out_raw);
          compute_raw_r[e]    <= accept_desc[e].cfg.out_raw;
          eng_hold_r[e]       <= 1'b1;
          eng_release_r[e]    <= 1'b0;
          eng_hold_ch_r[e]    <= offer_ch_r[e];
          eng_hold_cnt_r[e]   <= accept_desc[e].start_cnt;
        end else if (eng_release_r[e]) begin
          eng_hold_r[e]    <= 1'b0;
          eng_release_r[e] <= 1'b0;
        end else if (i_eng_stat[e].s1_issued && eng_hold_r[e]) begin
          eng_release_r[e] <= 1'b1;
        end
        if (i_eng_stat[e].frame_done) begin
          busy_r[e]       <= 1'b0;
          done_tag_r[e]   <= done_tag_r[e] + 1'b1;
          held_raw_r[e]   <= compute_raw_r[e];
          unload_rem_r[e] <= compute_unload_r[e];
        end
        if (i_eng_stat[e].unload_done) begin
          unload_tag_r[e] <= unload_tag_r[e] + 1'b1;
          unload_rem_r[e] <= '0;
        end
      end
    end
  end

  // Follow the last dispatched frame of each channel
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pred_state_r <= {NUM_CH{PRED_IDLE}};
      pred_eng_r   <= '0;
      pred_tag_r   <= '0;
      pred_rem_r   <= '0;
    end else begin
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        int unsigned pe;
        pe = 32'(pred_eng_r[ch]);
        if (pred_rem_r[ch] != '0) begin
          pred_rem_r[ch] <= pred_rem_r[ch] - 1'b1;
        end
        if (pred_state_r[ch] == PRED_COMPUTE && i_eng_stat[pe].frame_done &&
            pred_tag_r[ch] == done_tag_r[pe]) begin
          pred_state_r[ch] <= PRED_UNLOAD;
          pred_rem_r[ch]   <= compute_unload_r[pe];
        end
        if (pred_state_r[ch] == PRED_UNLOAD && i_eng_stat[pe].unload_done &&
            pred_tag_r[ch] == unload_tag_r[pe]) begin
          pred_state_r[ch] <= PRED_IDLE;
          pred_rem_r[ch]   <= '0;
        end
        for (int unsigned e = 0; e < NUM_ENG; e++) begin
          if (accepted[e] && 32'(offer_ch_r[e]) == ch) begin
            pred_state_r[ch] <= PRED_COMPUTE;
            pred_eng_r[ch] <= ENG_W'(e);
            pred_tag_r[ch] <= accept_tag_r[e];
            pred_rem_r[ch] <= REM_W'(cost_of(
                accept_desc[e].cfg.log2n
            )) + unload_of(
                accept_desc[e].cfg.log2n, accept_desc[e].cfg.out_raw
            );
          end
        end
      end
    end
  end

  // Hold the oldest frame that is queued or dispatched
  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      logic              found;
      logic [SCNT_W-1:0] eng_cnt;
      found   = 1'b0;
      eng_cnt = '0;

      // Take the earlier of two engine holds by the sign of their distance
      for (int unsigned e = 0; e < NUM_ENG; e++) begin
        if (eng_hold_r[e] && 32'(eng_hold_ch_r[e]) == ch) begin
          if (!found || $signed(eng_hold_cnt_r[e] - eng_cnt) < 0) begin
            eng_cnt = eng_hold_cnt_r[e];
          end
          found = 1'b1;
        end
      end
      hold_valid_nxt[ch] = 1'b1;
      if (found) begin
        hold_cnt_nxt[ch] = eng_cnt;
      end else if (head_valid[ch]) begin
        hold_cnt_nxt[ch] = head_desc[ch].start_cnt;
      end else if (pending[ch] && hold_valid_r[ch]) begin
        // Keep the older count while the next head is read from the RAM
        hold_cnt_nxt[ch] = hold_cnt_r[ch];
      end else if (push_taken[ch]) begin
        hold_cnt_nxt[ch] = i_frm_desc.start_cnt;
      end else begin
        hold_valid_nxt[ch] = 1'b0;
        hold_cnt_nxt[ch]   = hold_cnt_r[ch];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= '0;
      hold_cnt_r   <= '0;
    end else begin
      hold_valid_r <= hold_valid_nxt;
      hold_cnt_r   <= hold_cnt_nxt;
    end
  end

  // Outputs
  assign o_disp_valid = offer_valid_r;
  assign o_disp_desc  = accept_desc;
  assign o_hold_valid = hold_valid_r;
  assign o_hold_cnt   = hold_cnt_r;

  // Flag every channel with a frame or report still here
  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      o_busy[ch] = push_taken[ch] || head_valid[ch] || pending[ch] || drop_owed[ch];
      for (int unsigned e = 0; e < NUM_ENG; e++) begin
        if (eng_hold_r[e] && 32'(eng_hold_ch_r[e]) == ch) begin
          o_busy[ch] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      o_evt[ch]              = '0;
      o_evt[ch].frame_queued = evt_queued[ch];
      o_evt[ch].frame_drop   = evt_drop[ch];
    end
  end

`ifndef SYNTHESIS
  for (genvar e = 0; e < NUM_ENG; e++) begin : g_check_eng
    a_offer_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_disp_valid[e] && !i_disp_ready[e] |=> o_disp_valid[e] && $stable(
        o_disp_desc[e]
    ))
    else $error("hth_sched: offer to engine %0d withdrawn or changed", e);
    a_offer_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_disp_valid[e] |-> !busy_r[e])
    else $error("hth_sched: offer to busy engine %0d", e);
    a_done_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_eng_stat[e].frame_done |-> busy_r[e])
    else $error("hth_sched: frame_done from idle engine %0d", e);
    a_s1_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_eng_stat[e].s1_issued |-> eng_hold_r[e] && !eng_release_r[e])
    else $error("hth_sched: s1_issued without a dispatched frame on engine %0d", e);
    a_in_flight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      TAG_W'(accept_tag_r[e] - unload_tag_r[e]) <= TAG_W'(2))
    else $error("hth_sched: more than two frames in flight on engine %0d", e);
  end
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_check_ch
    a_hold_no_gap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid[ch] || pending[ch] |=> hold_valid_r[ch])
    else $error("hth_sched: channel %0d has queued frames and no hold", ch);
    a_offer_one :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(offer_valid_r[0] && offer_valid_r[NUM_ENG-1] && offer_ch_r[0] == offer_ch_r[NUM_ENG-1]
        && NUM_ENG > 1))
    else $error("hth_sched: one head offered to two engines");
  end
  a_desc_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_frm_valid |-> i_frm_desc.cfg.log2n >= LOG2N_W'(LOG2N_MIN) &&
      i_frm_desc.cfg.log2n <= LOG2N_W'(LOG2N_MAX))
  else $error("hth_sched: descriptor with log2(N) %0d out of range", i_frm_desc.cfg.log2n);
`endif

endmodule
