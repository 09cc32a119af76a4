// Frame scheduler

module hth_sched
  import hth_pkg::*;
#(
    parameter int unsigned DEPTH          = RQ_DEPTH,
    parameter int unsigned WINDOW_W       = 16,
    parameter int unsigned ROW_SHIFT      = 3,
    parameter int unsigned GAP            = STAGE_GAP_MAX,
    parameter int unsigned SETUP          = FRAME_SETUP,
    parameter int unsigned ARM_DEPTH      = 4
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic        [ NUM_CH-1:0]             i_enable,
    input  resv_cfg_t   [ NUM_CH-1:0]             i_resv_cfg,
    input  logic                                  i_hist_share,
    input  logic                                  i_frm_valid,
    input  frame_desc_t                           i_frm_desc,
    output logic        [NUM_ENG-1:0]             o_disp_valid,
    input  logic        [NUM_ENG-1:0]             i_disp_ready,
    output frame_desc_t [NUM_ENG-1:0]             o_disp_desc,
    input  eng_stat_t   [NUM_ENG-1:0]             i_eng_stat,
    output logic        [ NUM_CH-1:0]             o_hold_valid,
    output logic        [ NUM_CH-1:0][SCNT_W-1:0] o_hold_cnt,
    input  logic        [ NUM_CH-1:0]             i_decided,
    output logic        [ NUM_CH-1:0]             o_busy,
    output ch_evt_t     [ NUM_CH-1:0]             o_evt
);

  logic rst_n;

  // Registered reset
  hth_rst_dist u_rst_dist (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_n)
  );

  localparam int unsigned TIME_W = 24;
  localparam int unsigned REM_W = 14;
  localparam int unsigned TAG_W = 2;
  localparam int unsigned ENG_W = (NUM_ENG > 1) ? $clog2(NUM_ENG) : 1;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  // Largest charged cost, raw bins of the largest N beside frames of the smallest N
  localparam int unsigned ROWS_MAX = 1 << (LOG2N_MAX - ROW_SHIFT);
  localparam int unsigned CHARGE_MAX = ((LOG2N_MAX + 1) / 2) * (ROWS_MAX + GAP) + SETUP +
      RAW_UNLOAD_TOP - (1 << (LOG2N_MIN - ROW_SHIFT));
  localparam int unsigned ESTIMATE_MAX = ((LOG2N_MAX + 1) / 2) * (ROWS_MAX + GAP) + SETUP +
      4 * ROWS_MAX;

  typedef enum logic [1:0] {
    PRED_IDLE    = 2'd0,
    PRED_COMPUTE = 2'd1,
    PRED_UNLOAD  = 2'd2
  } pred_state_e;

  // Stage length, N/8 cycles at full size
  function automatic logic [REM_W-1:0] stage1_of(input logic [LOG2N_W-1:0] log2n);
    logic [LOG2N_W-1:0] clamped;
    clamped = (log2n < LOG2N_W'(LOG2N_MIN)) ? LOG2N_W'(LOG2N_MIN) :
        (log2n > LOG2N_W'(LOG2N_MAX)) ? LOG2N_W'(LOG2N_MAX) : log2n;
    return REM_W'(1) << (clamped - LOG2N_W'(ROW_SHIFT));
  endfunction

  // Shortest possible compute time, the butterfly issue cycles alone
  function automatic logic [REM_W-1:0] bound_of(input logic [LOG2N_W-1:0] log2n);
    return REM_W'(stages_of(log2n)) * stage1_of(log2n);
  endfunction

  // Longest compute time without waits, S x (N/8 + gap) + setup
  function automatic logic [REM_W-1:0] cost_local(input logic [LOG2N_W-1:0] log2n);
    return REM_W'(stages_of(log2n)) * (stage1_of(log2n) + REM_W'(GAP)) + REM_W'(SETUP);
  endfunction

  // Stages after the first, with the setup as margin for the restart
  function automatic logic [REM_W-1:0] rest_of(input logic [LOG2N_W-1:0] log2n);
    return REM_W'(stages_of(log2n) - 3'd1) * (stage1_of(log2n) + REM_W'(GAP)) + REM_W'(SETUP);
  endfunction

  // Unload time, one row a cycle or one row in four for raw bins
  function automatic logic [REM_W-1:0] unload_of(input logic [LOG2N_W-1:0] log2n, input logic raw);
    return raw ? (stage1_of(log2n) << 2) : stage1_of(log2n);
  endfunction

  // Time
  logic        [ TIME_W-1:0]              now_r;

  // Queues
  logic        [ NUM_CH-1:0]              head_valid;
  frame_desc_t [ NUM_CH-1:0]              head_desc;
  logic        [ NUM_CH-1:0][ TIME_W-1:0] head_ready;
  logic        [ NUM_CH-1:0]              pending;
  logic        [ NUM_CH-1:0][  CNT_W-1:0] queue_count;
  logic        [ NUM_CH-1:0]              queued;
  logic        [ NUM_CH-1:0]              push_taken;
  logic        [ NUM_CH-1:0]              pop;
  logic        [ NUM_CH-1:0]              claimed;
  logic        [ NUM_CH-1:0]              evt_queued;
  logic        [ NUM_CH-1:0][        2:0] evt_drop;
  logic        [ NUM_CH-1:0]              drop_owed;

  // Offers and engines
  logic        [NUM_ENG-1:0]              offer_valid_r;
  logic        [NUM_ENG-1:0][   CH_W-1:0] offer_ch_r;
  logic        [NUM_ENG-1:0]              offer_resv_r;
  logic        [NUM_ENG-1:0]              accepted;
  frame_desc_t [NUM_ENG-1:0]              accept_desc;
  frame_desc_t [NUM_ENG-1:0]              offer_desc_r;
  logic        [ NUM_CH-1:0]              busy_out_r;
  logic        [NUM_ENG-1:0]              busy_r;
  logic        [NUM_ENG-1:0][  TAG_W-1:0] accept_tag_r;
  logic        [NUM_ENG-1:0][  TAG_W-1:0] done_tag_r;
  logic        [NUM_ENG-1:0][  TAG_W-1:0] unload_tag_r;
  logic        [NUM_ENG-1:0][  REM_W-1:0] compute_unload_r;
  logic        [NUM_ENG-1:0]              compute_raw_r;
  logic        [NUM_ENG-1:0]              held_raw_r;
  logic        [NUM_ENG-1:0][  REM_W-1:0] unload_rem_r;
  logic        [NUM_ENG-1:0][  REM_W-1:0] unload_left;
  logic        [NUM_ENG-1:0]              eng_free;

  // Predecessor of each channel's next frame
  pred_state_e [ NUM_CH-1:0]              pred_state_r;
  logic        [ NUM_CH-1:0][  ENG_W-1:0] pred_eng_r;
  logic        [ NUM_CH-1:0][  TAG_W-1:0] pred_tag_r;
  logic        [ NUM_CH-1:0][  REM_W-1:0] pred_rem_r;
  logic        [ NUM_CH-1:0][  REM_W-1:0] pred_rest_r;

  // Classes and costs
  logic        [ NUM_CH-1:0]              credit;
  logic        [ NUM_CH-1:0]              settled;
  logic        [ NUM_CH-1:0]              take;
  logic        [ NUM_CH-1:0]              charge;
  logic        [ NUM_CH-1:0][ COST_W-1:0] charge_cost;
  logic        [ NUM_CH-1:0][ COST_W-1:0] charge_r;
  logic        [NUM_ENG-1:0][ COST_W-1:0] accept_cost;
  logic        [NUM_ENG-1:0]              bill_valid_r;
  logic        [NUM_ENG-1:0][   CH_W-1:0] bill_ch_r;
  logic        [NUM_ENG-1:0][ COST_W-1:0] bill_cost_r;
  logic        [ NUM_CH-1:0][LOG2N_W-1:0] last_log2n_r;
  logic        [ NUM_CH-1:0]              seen_r;
  logic        [LOG2N_W-1:0]              nmin_r;
  logic                                   share_r;
  logic        [ NUM_CH-1:0]              drr_head;
  logic        [ NUM_CH-1:0]              armed_full;
  logic        [ NUM_CH-1:0]              hold_busy;

  // Eligibility and pick
  logic        [ NUM_CH-1:0]              ready_head;
  logic        [ NUM_CH-1:0]              order_ok;
  logic        [ NUM_CH-1:0]              resv_req;
  logic        [NUM_ENG-1:0][ NUM_CH-1:0] drr_req;
  logic                                   win_valid;
  logic        [   CH_W-1:0]              win_ch;
  logic        [NUM_ENG-1:0]              drr_valid;
  logic        [NUM_ENG-1:0][   CH_W-1:0] drr_ch;
  logic        [NUM_ENG-1:0]              pick_valid_r;
  logic        [NUM_ENG-1:0][   CH_W-1:0] pick_ch_r;
  logic        [NUM_ENG-1:0]              pick_resv_r;
  logic        [NUM_ENG-1:0]              gate;
  logic        [  ENG_W-1:0]              eng_ptr_r;
  logic        [  ENG_W-1:0]              eng_lighter_r;
  logic                                   offer_go;
  logic        [  ENG_W-1:0]              offer_eng;

  // Count free-running time, wrapping at 2^24
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + 1'b1;
    end
  end

  hth_sched_queue #(
      .DEPTH (DEPTH),
      .TIME_W(TIME_W)
  ) u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_enable    (i_enable),
      .i_now       (now_r),
      .i_push_valid(i_frm_valid),
      .i_push_desc (i_frm_desc),
      .i_pop       (pop),
      .i_head_keep (claimed),
      .o_head_valid(head_valid),
      .o_head_desc (head_desc),
      .o_head_ready(head_ready),
      .o_pending   (pending),
      .o_count     (queue_count),
      .o_push_taken(push_taken),
      .o_evt_queued(evt_queued),
      .o_evt_drop  (evt_drop),
      .o_drop_owed (drop_owed)
  );

  // Decode handshakes and heads under offer
  always_comb begin
    claimed = '0;
    pop     = '0;
    take    = '0;
    for (int unsigned e = 0; e < NUM_ENG; e++) begin
      accepted[e]    = offer_valid_r[e] && i_disp_ready[e];
      accept_desc[e] = offer_desc_r[e];
      accept_cost[e] = charge_r[offer_ch_r[e]];
      if (offer_valid_r[e]) begin
        claimed[offer_ch_r[e]] = 1'b1;
      end
      if (accepted[e]) begin
        pop[offer_ch_r[e]] = 1'b1;
        if (offer_resv_r[e]) begin
          take[offer_ch_r[e]] = 1'b1;
        end
      end
    end
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      queued[ch]   = head_valid[ch] || pending[ch];
      drr_head[ch] = queued[ch] && !credit[ch];
    end
  end

  hth_sched_resv #(
      .TIME_W  (TIME_W),
      .WINDOW_W(WINDOW_W)
  ) u_resv (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_enable    (i_enable),
      .i_resv_cfg  (i_resv_cfg),
      .i_now       (now_r),
      .i_head_valid(head_valid),
      .i_head_ready(head_ready),
      .i_queued    (queued),
      .i_req       (resv_req),
      .i_take      (take),
      .o_credit    (credit),
      .o_settled   (settled),
      .o_win_valid (win_valid),
      .o_win_ch    (win_ch)
  );

  // Take the smallest N of the channels in the mix from their last frames
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      last_log2n_r <= '0;
      seen_r       <= '0;
      nmin_r       <= LOG2N_W'(LOG2N_MAX);
    end else begin
      logic [LOG2N_W-1:0] smallest;
      smallest = LOG2N_W'(LOG2N_MAX);
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        if (push_taken[ch]) begin
          last_log2n_r[ch] <= i_frm_desc.cfg.log2n;
          seen_r[ch]       <= 1'b1;
        end else if (!i_enable[ch] && !queued[ch] && !hold_busy[ch]) begin
          seen_r[ch] <= 1'b0;
        end
        if (seen_r[ch] && last_log2n_r[ch] < smallest) begin
          smallest = last_log2n_r[ch];
        end
      end
      nmin_r <= smallest;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      share_r <= 1'b0;
    end else begin
      share_r <= i_hist_share;
    end
  end

  // Register the charged cost of every head
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      charge_r <= '0;
    end else begin
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        logic [COST_W-1:0] unload;
        logic [COST_W-1:0] overlap;

        // Charge the unload of Admission, which for raw bins pays for the shared port
        if (head_desc[ch].cfg.out_raw) begin
          unload = COST_W'(charged_unload(head_desc[ch].cfg.log2n, 1'b1, nmin_r, share_r));
        end else begin
          unload = COST_W'(unload_of(head_desc[ch].cfg.log2n, 1'b0));
        end
        overlap = COST_W'(stage1_of(nmin_r));
        charge_r[ch] <= COST_W'(cost_local(
            head_desc[ch].cfg.log2n
        )) + ((unload > overlap) ? unload - overlap : '0);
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

  // Check the order rule of every head against its predecessor
  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      int unsigned             pe;
      logic        [REM_W-1:0] left;
      pe   = 32'(pred_eng_r[ch]);
      left = pred_rem_r[ch];
      if (pred_state_r[ch] == PRED_UNLOAD && unload_left[pe] > left) begin
        left = unload_left[pe];
      end
      ready_head[ch] = head_valid[ch] && !claimed[ch] && i_enable[ch] && settled[ch] &&
          (!head_desc[ch].cfg.arm || !armed_full[ch]);
      case (pred_state_r[ch])
        PRED_IDLE: order_ok[ch] = 1'b1;
        // A predecessor queued behind an older unload cannot be timed until its estimate restarts
        PRED_COMPUTE:
        order_ok[ch] = !i_eng_stat[pe].result_held && !i_eng_stat[pe].unload_done && (left != '0) &&
            (bound_of(head_desc[ch].cfg.log2n) >= left);
        default: order_ok[ch] = (left != '0) && (bound_of(head_desc[ch].cfg.log2n) >= left);
      endcase
    end
  end

  // Sort heads into the reserved class and the round robin, which waits while a reserved head can go
  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      resv_req[ch] = ready_head[ch] && order_ok[ch] && credit[ch] && (|eng_free);
    end
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      for (int unsigned e = 0; e < NUM_ENG; e++) begin
        drr_req[e][ch] = ready_head[ch] && order_ok[ch] && !credit[ch] && eng_free[e] &&
            !(|resv_req);
      end
    end
  end

  // Bill a round-robin frame its charged cost, which already holds the unload wait it can cause
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      bill_valid_r <= '0;
      bill_ch_r    <= '0;
      bill_cost_r  <= '0;
    end else begin
      for (int unsigned e = 0; e < NUM_ENG; e++) begin
        bill_valid_r[e] <= accepted[e] && !offer_resv_r[e];
        bill_ch_r[e]    <= offer_ch_r[e];
        bill_cost_r[e]  <= accept_cost[e];
      end
    end
  end

  always_comb begin
    charge      = '0;
    charge_cost = '0;
    for (int unsigned e = 0; e < NUM_ENG; e++) begin
      if (bill_valid_r[e]) begin
        charge[bill_ch_r[e]]      = 1'b1;
        charge_cost[bill_ch_r[e]] = bill_cost_r[e];
      end
    end
  end

  hth_sched_drr #(
      .CHARGE_W  (COST_W),
      .CHARGE_MAX(CHARGE_MAX)
  ) u_drr (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_enable     (i_enable),
      .i_resv_cfg   (i_resv_cfg),
      .i_drr_head   (drr_head),
      .i_req        (drr_req),
      .o_pick_valid (drr_valid),
      .o_pick_ch    (drr_ch),
      .i_grant      (offer_go && !pick_resv_r[offer_eng]),
      .i_grant_ch   (pick_ch_r[offer_eng]),
      .i_charge     (charge),
      .i_charge_cost(charge_cost)
  );

  // Register one pick per engine, the reserved class first
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      pick_valid_r  <= '0;
      pick_ch_r     <= '0;
      pick_resv_r   <= '0;
      eng_lighter_r <= '0;
    end else begin
      for (int unsigned e = 0; e < NUM_ENG; e++) begin
        // A pick made in an offer cycle saw the old state and is dropped
        pick_valid_r[e] <= eng_free[e] && (win_valid || drr_valid[e]) && !offer_go;
        pick_resv_r[e]  <= win_valid;
        pick_ch_r[e]    <= win_valid ? win_ch : drr_ch[e];
      end
      eng_lighter_r <= (unload_left[NUM_ENG-1] < unload_left[0]) ? ENG_W'(NUM_ENG - 1) : '0;
    end
  end

  // Requalify with this cycle's state and offer to one engine
  always_comb begin
    for (int unsigned e = 0; e < NUM_ENG; e++) begin
      gate[e] = pick_valid_r[e] && head_valid[pick_ch_r[e]] && !claimed[pick_ch_r[e]] &&
          i_enable[pick_ch_r[e]] && !busy_r[e] && !offer_valid_r[e];
    end
    offer_go  = |gate;
    offer_eng = eng_ptr_r;
    if (!gate[eng_ptr_r]) begin
      offer_eng = ~eng_ptr_r;
    end

    // Give a round-robin head the engine with less unload left when both are free
    if (&gate && !pick_resv_r[eng_lighter_r]) begin
      offer_eng = eng_lighter_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      offer_valid_r <= '0;
      offer_ch_r    <= '0;
      offer_resv_r  <= '0;
      eng_ptr_r     <= '0;
    end else begin
      for (int unsigned e = 0; e < NUM_ENG; e++) begin
        if (accepted[e]) begin
          offer_valid_r[e] <= 1'b0;
        end
      end
      if (offer_go) begin
        offer_valid_r[offer_eng] <= 1'b1;
        offer_ch_r[offer_eng]    <= pick_ch_r[offer_eng];
        offer_resv_r[offer_eng]  <= pick_resv_r[offer_eng];
        eng_ptr_r                <= ~offer_eng;
      end
    end
  end

  // Register the offered descriptor, so that the port is driven from a flop with no logic after it
  always_ff @(posedge i_clk) begin
    if (offer_go) begin
      offer_desc_r[offer_eng] <= head_desc[pick_ch_r[offer_eng]];
    end
  end

  // Follow each engine from accept to unload
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      busy_r           <= '0;
      accept_tag_r     <= '0;
      done_tag_r       <= '0;
      unload_tag_r     <= '0;
      compute_unload_r <= '0;
      compute_raw_r    <= '0;
      held_raw_r       <= '0;
      unload_rem_r     <= '0;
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
    if (!rst_n) begin
      pred_state_r <= {NUM_CH{PRED_IDLE}};
      pred_eng_r   <= '0;
      pred_tag_r   <= '0;
      pred_rem_r   <= '0;
      pred_rest_r  <= '0;
    end else begin
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        int unsigned             pe;
        logic        [REM_W-1:0] rem;
        pe  = 32'(pred_eng_r[ch]);
        rem = pred_rem_r[ch];
        if (rem != '0) begin
          rem = rem - 1'b1;
        end

        // Restart the estimate when an older unload lets the predecessor's stage 2 go
        if (pred_state_r[ch] == PRED_COMPUTE && i_eng_stat[pe].unload_done &&
            pred_rest_r[ch] > rem) begin
          rem = pred_rest_r[ch];
        end
        pred_rem_r[ch] <= rem;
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
            pred_rem_r[ch] <= cost_local(
                accept_desc[e].cfg.log2n
            ) + unload_of(
                accept_desc[e].cfg.log2n, accept_desc[e].cfg.out_raw
            );
            pred_rest_r[ch] <= rest_of(
                accept_desc[e].cfg.log2n
            ) + unload_of(
                accept_desc[e].cfg.log2n, accept_desc[e].cfg.out_raw
            );
          end
        end
      end
    end
  end

  hth_sched_hold #(
      .ARM_DEPTH(ARM_DEPTH),
      .CNT_W    (CNT_W)
  ) u_hold (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_enable     (i_enable),
      .i_push_taken (push_taken),
      .i_push_desc  (i_frm_desc),
      .i_head_valid (head_valid),
      .i_head_desc  (head_desc),
      .i_pending    (pending),
      .i_count      (queue_count),
      .i_pop        (pop),
      .i_accept     (accepted),
      .i_accept_ch  (offer_ch_r),
      .i_accept_desc(accept_desc),
      .i_eng_stat   (i_eng_stat),
      .i_decided    (i_decided),
      .o_armed_full (armed_full),
      .o_busy       (hold_busy),
      .o_hold_valid (o_hold_valid),
      .o_hold_cnt   (o_hold_cnt)
  );

  // Outputs
  assign o_disp_valid = offer_valid_r;
  assign o_disp_desc  = accept_desc;

  // Flag every channel with a frame, report or decision still here, a cycle late from a flop
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      busy_out_r <= '0;
    end else begin
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        busy_out_r[ch] <= push_taken[ch] || queued[ch] || drop_owed[ch] || hold_busy[ch];
      end
    end
  end

  assign o_busy = busy_out_r;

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
    assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
      o_disp_valid[e] && !i_disp_ready[e] |=> o_disp_valid[e] && $stable(
        o_disp_desc[e]
    ))
    else $error("hth_sched: offer to engine %0d withdrawn or changed", e);
    a_offer_busy :
    assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n) o_disp_valid[e] |-> !busy_r[e])
    else $error("hth_sched: offer to busy engine %0d", e);
    a_done_busy :
    assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n) i_eng_stat[e].frame_done |-> busy_r[e])
    else $error("hth_sched: frame_done from idle engine %0d", e);
    a_in_flight :
    assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
      TAG_W'(accept_tag_r[e] - unload_tag_r[e]) <= TAG_W'(2))
    else $error("hth_sched: more than two frames in flight on engine %0d", e);
    a_bill_cost :
    assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
      accepted[e] && !offer_resv_r[e] |=> bill_valid_r[e] && bill_cost_r[e] == $past(
        accept_cost[e]
    ) && bill_cost_r[e] != '0)
    else $error("hth_sched: round-robin frame on engine %0d billed a wrong cost", e);
  end
  for (genvar e = 0; e < NUM_ENG; e++) begin : g_check_desc
    a_offer_desc :
    assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
      o_disp_valid[e] |-> o_disp_desc[e] == head_desc[offer_ch_r[e]] && head_valid[offer_ch_r[e]])
    else $error("hth_sched: offered descriptor on engine %0d is not its channel's head", e);
  end
  a_offer_one :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
    !(offer_valid_r[0] && offer_valid_r[NUM_ENG-1] && offer_ch_r[0] == offer_ch_r[NUM_ENG-1]
      && NUM_ENG > 1))
  else $error("hth_sched: one head offered to two engines");
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_check_ch
    a_busy_queued :
    assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
      head_valid[ch] || pending[ch] || push_taken[ch] |=> o_busy[ch])
    else $error("hth_sched: channel %0d holds frames and is not busy", ch);
  end
  a_widths_fit :
  assert property (@(posedge i_clk) CHARGE_MAX < (1 << COST_W) && ESTIMATE_MAX < (1 << REM_W) &&
    ROWS_MAX < (1 << UL_ROWS_W))
  else $error("hth_sched: a charge or time estimate does not fit %0d bits", REM_W);
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_check_charge
    a_charge_fits :
    assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
      head_valid[ch] |=> 32'(charge_r[ch]) <= CHARGE_MAX)
    else $error("hth_sched: charge of channel %0d above the largest charged cost", ch);
    a_estimate_fits :
    assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n) 32'(pred_rem_r[ch]) <= ESTIMATE_MAX)
    else $error("hth_sched: time estimate of channel %0d above its largest value", ch);
  end
  a_desc_channel :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
    i_frm_valid |-> i_frm_desc.cfg.log2n >= LOG2N_W'(LOG2N_MIN) &&
      i_frm_desc.cfg.log2n <= LOG2N_W'(LOG2N_MAX))
  else $error("hth_sched: descriptor with log2(N) %0d out of range", i_frm_desc.cfg.log2n);
`endif

endmodule
