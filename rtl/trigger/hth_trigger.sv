// Frequency-mask trigger

module hth_trigger
  import hth_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  trig_pt_t  [NUM_ENG-1:0] i_trig_pt,
    output trig_res_t [NUM_ENG-1:0] o_trig_res,

    input  logic [NUM_CH-1:0]            i_rearm,
    input  logic [NUM_CH-1:0][SEQ_W-1:0] i_arm_seq,
    output logic [NUM_CH-1:0]            o_fired,

    output logic                  o_cap_job_valid,
    input  logic                  i_cap_job_ready,
    output cap_job_t              o_cap_job,
    output logic     [NUM_CH-1:0] o_decided,
    output logic     [NUM_CH-1:0] o_cap_active,
    input  logic     [NUM_CH-1:0] i_cap_end,

    output ch_evt_t [NUM_CH-1:0] o_evt
);

  // Held decisions per channel, and the longest wait of a job that the checks allow
  localparam int unsigned HELD_W = 3;
  localparam int unsigned JOB_WAIT_MAX = 32;
  localparam int unsigned WAIT_W = 6;

  // Fields of the frame descriptor that a capture needs
  typedef struct packed {
    logic [SEQ_W-1:0]   seq;
    logic [TS_W-1:0]    ts;
    logic [SCNT_W-1:0]  start_cnt;
    logic [LOG2N_W-1:0] log2n;
    logic [HOP_W-1:0]   hop;
    logic [14:0]        pre;
    logic [15:0]        post;
    zset_t              zset;
    logic [14:0]        set_pre;
    logic               wrapped;
  } frame_info_t;

  // Compare stage
  logic        [NUM_ENG-1:0][LANES-1:0] lane_above;
  logic        [NUM_ENG-1:0]            cmp_valid_r;
  logic        [NUM_ENG-1:0]            cmp_last_r;
  logic        [NUM_ENG-1:0]            cmp_above_r;
  logic        [NUM_ENG-1:0][ CH_W-1:0] cmp_ch_r;
  logic        [NUM_ENG-1:0]            cmp_armed_r;
  frame_info_t [NUM_ENG-1:0]            cmp_info_r;

  // Frame accumulation
  logic        [NUM_ENG-1:0]            hit_acc_r;
  logic        [NUM_ENG-1:0]            hit_acc_nxt;
  logic        [NUM_ENG-1:0]            frame_end;
  logic        [NUM_ENG-1:0]            frame_hit;
  logic        [NUM_ENG-1:0]            frame_fire;
  logic        [NUM_ENG-1:0]            job_start;

  // Per-channel state
  logic        [ NUM_CH-1:0]            fired_r;
  logic        [ NUM_CH-1:0]            fired_nxt;
  logic        [ NUM_CH-1:0]            fire_set;
  logic        [ NUM_CH-1:0]            blocked;
  logic        [ NUM_CH-1:0]            cap_active_r;
  logic        [ NUM_CH-1:0]            cap_busy;

  // Wraps of each channel's 32-bit sample count, seen in its frames' start counts
  logic        [ NUM_CH-1:0]            count_top_r;
  logic        [ NUM_CH-1:0]            count_wrap_r;
  logic        [NUM_ENG-1:0]            pt_wrapped;

  // Re-arm points not yet passed by a decided frame
  logic        [ NUM_CH-1:0]            pend_r;
  logic        [ NUM_CH-1:0]            pend_nxt;
  logic        [ NUM_CH-1:0][SEQ_W-1:0] pend_seq_r;
  logic        [ NUM_CH-1:0]            fresh_end;
  logic        [NUM_ENG-1:0]            cmp_stale_r;

  // Capture jobs, one place per channel, and the offer register
  logic        [ NUM_CH-1:0]            slot_valid_r;
  frame_info_t [ NUM_CH-1:0]            slot_info_r;
  logic        [ NUM_CH-1:0]            slot_start;
  logic        [ NUM_CH-1:0]            slot_take;
  logic        [ NUM_CH-1:0]            slot_ready;
  logic        [ NUM_CH-1:0]            offer_ch_hot;
  logic                                 offer_valid_r;
  cap_job_t                             offer_r;
  logic                                 offer_load;
  logic        [   CH_W-1:0]            offer_pick;
  frame_info_t                          pick_info;
  logic        [   CH_W-1:0]            offer_last_r;
  logic                                 job_accept;
  logic        [ NUM_CH-1:0]            accept_ch;

  trig_res_t   [NUM_ENG-1:0]            res_r;
  trig_res_t   [NUM_ENG-1:0]            res_nxt;
  ch_evt_t     [ NUM_CH-1:0]            evt_r;
  ch_evt_t     [ NUM_CH-1:0]            evt_nxt;
  logic        [ NUM_CH-1:0]            decided_r;
  logic        [ NUM_CH-1:0]            decided_nxt;

  function automatic logic seq_before(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;
    diff = a - b;
    return diff[SEQ_W-1];
  endfunction

  // Registered reset of the unit's logic
  logic rst_n;

  hth_rst_dist #(
      .STAGES(2)
  ) u_rst (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_n)
  );

  // Compare every live point of a beat with its mask
  always_comb begin
    for (int p = 0; p < NUM_ENG; p++) begin
      for (int l = 0; l < LANES; l++) begin
        lane_above[p][l] = i_trig_pt[p].live[l] && (i_trig_pt[p].value[l] > i_trig_pt[p].mask[l]);
      end
    end
  end

  // Register the comparison of each beat
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      cmp_valid_r <= '0;
      cmp_last_r  <= '0;
      cmp_above_r <= '0;
      cmp_armed_r <= '0;
    end else begin
      for (int p = 0; p < NUM_ENG; p++) begin
        cmp_valid_r[p] <= i_trig_pt[p].valid;
        cmp_last_r[p]  <= i_trig_pt[p].valid && i_trig_pt[p].last;
        cmp_armed_r[p] <= i_trig_pt[p].armed;
        cmp_above_r[p] <= i_trig_pt[p].valid && i_trig_pt[p].armed && (lane_above[p] != '0);
      end
    end
  end

  // Mark a frame older than its channel's last re-arm point. A rearm pulse in the cycle of a
  // beat marks it too, because the pending point is only written at the next edge.
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_ENG; p++) begin
      if (i_trig_pt[p].valid) begin
        cmp_stale_r[p] <= i_rearm[i_trig_pt[p].ch] ||
            (pend_r[i_trig_pt[p].ch] &&
             seq_before(i_trig_pt[p].desc.seq, pend_seq_r[i_trig_pt[p].ch]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_ENG; p++) begin
      if (i_trig_pt[p].valid) begin
        cmp_ch_r[p]             <= i_trig_pt[p].ch;
        cmp_info_r[p].seq       <= i_trig_pt[p].desc.seq;
        cmp_info_r[p].ts        <= i_trig_pt[p].desc.ts;
        cmp_info_r[p].start_cnt <= i_trig_pt[p].desc.start_cnt;
        cmp_info_r[p].log2n     <= i_trig_pt[p].desc.cfg.log2n;
        cmp_info_r[p].hop       <= i_trig_pt[p].desc.cfg.hop;
        cmp_info_r[p].pre       <= i_trig_pt[p].desc.cfg.pre;
        cmp_info_r[p].post      <= i_trig_pt[p].desc.cfg.post;
        cmp_info_r[p].zset      <= i_trig_pt[p].desc.zset;
        cmp_info_r[p].set_pre   <= i_trig_pt[p].desc.set_pre;
        cmp_info_r[p].wrapped   <= pt_wrapped[p];
      end
    end
  end

  // Note a wrap when a frame's start count falls below half the range after one above it. The
  // enable's rearm (re-arm point 0) starts the count again. A rearm with point 0 at a commit
  // or at a wrap of the sequence number clears the wrap too, which can only skip a capture.
  always_comb begin
    for (int p = 0; p < NUM_ENG; p++) begin
      pt_wrapped[p] = count_wrap_r[i_trig_pt[p].ch] ||
          (count_top_r[i_trig_pt[p].ch] && !i_trig_pt[p].desc.start_cnt[SCNT_W-1]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      count_top_r  <= '0;
      count_wrap_r <= '0;
    end else begin
      for (int p = 0; p < NUM_ENG; p++) begin
        if (i_trig_pt[p].valid) begin
          count_top_r[i_trig_pt[p].ch]  <= i_trig_pt[p].desc.start_cnt[SCNT_W-1];
          count_wrap_r[i_trig_pt[p].ch] <= pt_wrapped[p];
        end
      end
      for (int c = 0; c < NUM_CH; c++) begin
        if (i_rearm[c] && (i_arm_seq[c] == '0)) begin
          count_top_r[c]  <= 1'b0;
          count_wrap_r[c] <= 1'b0;
        end
      end
    end
  end

  // A frame decided in the cycle of a rearm started before it
  assign blocked = fired_r | i_rearm;

  // Accumulate the hit over the frame and decide at its last point
  always_comb begin
    for (int p = 0; p < NUM_ENG; p++) begin
      frame_end[p] = cmp_valid_r[p] && cmp_last_r[p];
      frame_hit[p] = hit_acc_r[p] || cmp_above_r[p];
      frame_fire[p] = frame_end[p] && frame_hit[p] && cmp_armed_r[p] && !cmp_stale_r[p]
          && !blocked[cmp_ch_r[p]];
      job_start[p] = frame_fire[p] && !cap_busy[cmp_ch_r[p]];
      hit_acc_nxt[p] = hit_acc_r[p];
      if (frame_end[p]) begin
        hit_acc_nxt[p] = 1'b0;
      end else if (cmp_valid_r[p]) begin
        hit_acc_nxt[p] = frame_hit[p];
      end
    end
  end

  // Pass a re-arm point at the first frame decided from it on, so that a dropped frame cannot
  // leave it pending
  always_comb begin
    fresh_end = '0;
    for (int p = 0; p < NUM_ENG; p++) begin
      if (frame_end[p] && !cmp_stale_r[p]) begin
        fresh_end[cmp_ch_r[p]] = 1'b1;
      end
    end
    pend_nxt = i_rearm | (pend_r & ~fresh_end);
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      if (i_rearm[c]) begin
        pend_seq_r[c] <= i_arm_seq[c];
      end
    end
  end

  // A capture is busy from its firing until its record or skip
  assign cap_busy = cap_active_r | slot_valid_r;

  // Fill an empty place from the pipeline that ends a frame of its channel
  always_comb begin
    slot_start = '0;
    for (int p = 0; p < NUM_ENG; p++) begin
      if (job_start[p]) begin
        slot_start[cmp_ch_r[p]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      if (!slot_valid_r[c]) begin
        if (frame_end[1] && (cmp_ch_r[1] == CH_W'(c))) begin
          slot_info_r[c] <= cmp_info_r[1];
        end else if (frame_end[0] && (cmp_ch_r[0] == CH_W'(c))) begin
          slot_info_r[c] <= cmp_info_r[0];
        end
      end
    end
  end

  // Offer the waiting jobs round robin. A job is offered only when no older decision of its
  // channel is still to go out, which keeps the channel's decisions in frame order.
  logic [NUM_CH-1:0][HELD_W-1:0] behind_r;
  logic [NUM_CH-1:0][HELD_W-1:0] behind_nxt;
  logic [NUM_CH-1:0][HELD_W-1:0] ahead_r;
  logic [NUM_CH-1:0][HELD_W-1:0] ahead_nxt;
  logic [NUM_CH-1:0]             dec_out;

  always_comb begin
    offer_ch_hot = '0;
    if (offer_valid_r) begin
      offer_ch_hot[offer_r.ch] = 1'b1;
    end
    job_accept = o_cap_job_valid && i_cap_job_ready;
    accept_ch  = job_accept ? offer_ch_hot : '0;
    slot_take  = accept_ch;
    for (int c = 0; c < NUM_CH; c++) begin
      slot_ready[c] = slot_valid_r[c] && !offer_ch_hot[c] && (ahead_r[c] == '0);
    end
    offer_pick = offer_last_r;
    for (int k = NUM_CH - 1; k >= 1; k--) begin
      if (slot_ready[CH_W'(offer_last_r+CH_W'(k))]) begin
        offer_pick = offer_last_r + CH_W'(k);
      end
    end
    offer_load = (!offer_valid_r || job_accept) && (slot_ready != '0);
  end

  assign o_cap_job_valid = i_rst_n && offer_valid_r;
  assign o_cap_job       = offer_r;

  // Build the job from the firing frame's own descriptor
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      slot_valid_r  <= '0;
      offer_valid_r <= 1'b0;
      offer_last_r  <= '0;
    end else begin
      slot_valid_r  <= (slot_valid_r & ~slot_take) | slot_start;
      offer_valid_r <= offer_load || (offer_valid_r && !job_accept);
      if (offer_load) begin
        offer_last_r <= offer_pick;
      end
    end
  end

  assign pick_info = slot_info_r[offer_pick];

  // Start the capture at the first sample of the frame's zoom set when that set began less
  // than PRE samples before the frame. A capture that would reach back before the enable is
  // skipped as never stored instead.
  logic        pick_never;
  logic        pick_cut;
  logic [14:0] pick_pre;

  always_comb begin
    pick_never = !pick_info.wrapped && (pick_info.start_cnt < SCNT_W'(pick_info.pre));
    pick_cut   = !pick_never && (pick_info.set_pre < pick_info.pre);
    pick_pre   = pick_cut ? pick_info.set_pre : pick_info.pre;
  end

  always_ff @(posedge i_clk) begin
    if (offer_load) begin
      offer_r.ch           <= offer_pick;
      offer_r.never_stored <= pick_never;
      offer_r.first_cnt    <= pick_info.start_cnt - SCNT_W'(pick_pre);
      offer_r.samples      <= 17'(pick_pre) + 17'(pick_info.post);
      offer_r.zset         <= pick_info.zset;
      offer_r.cut_off      <= pick_info.pre - pick_pre;
      offer_r.seq          <= pick_info.seq;
      offer_r.ts           <= pick_info.ts;
      offer_r.log2n        <= pick_info.log2n;
      offer_r.hop          <= pick_info.hop;
      offer_r.pre          <= pick_info.pre;
      offer_r.post         <= pick_info.post;
    end
  end

  // Set fired on a firing frame, clear it on a rearm
  always_comb begin
    fire_set    = '0;
    evt_nxt     = '0;
    decided_nxt = '0;
    for (int p = 0; p < NUM_ENG; p++) begin
      if (frame_fire[p]) begin
        fire_set[cmp_ch_r[p]]        = 1'b1;
        evt_nxt[cmp_ch_r[p]].trigger = 1'b1;
        if (!job_start[p]) begin
          evt_nxt[cmp_ch_r[p]].cap_skipped = 1'b1;
        end
      end
      if (frame_end[p] && cmp_armed_r[p] && !job_start[p]) begin
        decided_nxt[cmp_ch_r[p]] = 1'b1;
      end
    end
    fired_nxt = (fired_r & ~i_rearm) | fire_set;
  end

  always_comb begin
    for (int p = 0; p < NUM_ENG; p++) begin
      res_nxt[p].valid = frame_end[p];
      res_nxt[p].hit   = frame_end[p] && frame_hit[p];
      res_nxt[p].fired = frame_fire[p];
    end
  end

  // Hold the decisions that come while a job of their channel waits, release them when it is
  // taken and send the released ones one a cycle
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      dec_out[c] = (ahead_r[c] != '0) || (decided_r[c] && !slot_valid_r[c]);
      if (slot_take[c]) begin
        ahead_nxt[c]  = behind_r[c] + HELD_W'(decided_r[c]);
        behind_nxt[c] = '0;
      end else if (slot_valid_r[c]) begin
        ahead_nxt[c]  = ahead_r[c] - HELD_W'(dec_out[c]);
        behind_nxt[c] = behind_r[c] + HELD_W'(decided_r[c]);
      end else begin
        ahead_nxt[c]  = ahead_r[c] + HELD_W'(decided_r[c]) - HELD_W'(dec_out[c]);
        behind_nxt[c] = behind_r[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      hit_acc_r    <= '0;
      fired_r      <= '0;
      pend_r       <= '0;
      cap_active_r <= '0;
      res_r        <= '0;
      evt_r        <= '0;
      decided_r    <= '0;
      behind_r     <= '0;
      ahead_r      <= '0;
    end else begin
      hit_acc_r    <= hit_acc_nxt;
      fired_r      <= fired_nxt;
      pend_r       <= pend_nxt;
      cap_active_r <= (cap_active_r & ~i_cap_end) | accept_ch;
      res_r        <= res_nxt;
      evt_r        <= evt_nxt;
      decided_r    <= decided_nxt;
      behind_r     <= behind_nxt;
      ahead_r      <= ahead_nxt;
    end
  end

  assign o_trig_res   = res_r;
  assign o_fired      = fired_r;
  assign o_evt        = evt_r;
  assign o_cap_active = cap_active_r;
  assign o_decided    = accept_ch | dec_out;

`ifndef SYNTHESIS
  // Two pipelines never finish frames of one channel in the same cycle
  a_one_frame_per_ch :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
    frame_end[0] && frame_end[1] |-> cmp_ch_r[0] != cmp_ch_r[1])
  else $error("hth_trigger: both pipelines end a frame of channel %0d", cmp_ch_r[0]);
  a_end_not_active :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n) (i_cap_end & ~cap_active_r) == '0)
  else $error("hth_trigger: capture end without an active capture");

  // Frames of one channel arrive in sequence order, which the re-arm points rely on. An enable
  // restarts the numbering at 0.
  logic [NUM_CH-1:0]            seen_r;
  logic [NUM_CH-1:0][SEQ_W-1:0] seen_seq_r;
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      seen_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (i_rearm[c] && (i_arm_seq[c] == '0)) begin
          seen_r[c] <= 1'b0;
        end
      end
      for (int p = 0; p < NUM_ENG; p++) begin
        if (frame_end[p]) begin
          seen_r[cmp_ch_r[p]]     <= 1'b1;
          seen_seq_r[cmp_ch_r[p]] <= cmp_info_r[p].seq;
        end
      end
    end
  end

  // A rearm never meets a firing of its channel
  a_rearm_no_fire :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n) (fire_set & i_rearm) == '0)
  else $error("hth_trigger: a channel fired in the cycle of its rearm");

  for (genvar p = 0; p < NUM_ENG; p++) begin : g_chk
    // The channel of a frame holds from its first to its last point
    a_ch_stable :
    assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
      cmp_valid_r[p] && !cmp_last_r[p] && i_trig_pt[p].valid |-> i_trig_pt[p].ch == cmp_ch_r[p])
    else $error("hth_trigger: channel changed inside a frame on pipeline %0d", p);
    a_seq_order :
    assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
      frame_end[p] && seen_r[cmp_ch_r[p]] |-> seq_before(
        seen_seq_r[cmp_ch_r[p]], cmp_info_r[p].seq
    ))
    else
      $error(
          "hth_trigger: frame %0d of channel %0d after frame %0d",
          cmp_info_r[p].seq,
          cmp_ch_r[p],
          seen_seq_r[cmp_ch_r[p]]
      );
  end

  // A job is never written over, waits a bounded time and stays unchanged until it is taken
  logic [NUM_CH-1:0][WAIT_W-1:0] job_wait_r;
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      job_wait_r[c] <= (slot_valid_r[c] && !slot_take[c]) ? job_wait_r[c] + 1'b1 : '0;
    end
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_job_chk
    a_job_room :
    assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n) slot_start[c] |-> !slot_valid_r[c])
    else $error("hth_trigger: job of channel %0d written over", c);
    a_job_wait :
    assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
      slot_valid_r[c] |-> 32'(job_wait_r[c]) < JOB_WAIT_MAX)
    else $error("hth_trigger: job of channel %0d waited %0d cycles", c, job_wait_r[c]);
    a_job_stable :
    assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
      slot_valid_r[c] && !slot_take[c] |=> slot_valid_r[c] && $stable(
        slot_info_r[c]
    ))
    else $error("hth_trigger: job of channel %0d changed before it was taken", c);
    // The held decisions fit their counters, and none is ahead of a job that is taken
    a_held_room :
    assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
      (behind_r[c] != '1) && (ahead_r[c] != '1))
    else $error("hth_trigger: channel %0d holds too many decisions", c);
    a_take_in_order :
    assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n) slot_take[c] |-> ahead_r[c] == '0)
    else $error("hth_trigger: job of channel %0d taken before older decisions", c);
  end

  a_offer_stable :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
    o_cap_job_valid && !i_cap_job_ready |=> o_cap_job_valid && $stable(
      o_cap_job
  ))
  else $error("hth_trigger: capture job offer changed before it was taken");
  a_offer_waiting :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n) offer_valid_r |-> slot_valid_r[offer_r.ch])
  else $error("hth_trigger: offer of channel %0d has no waiting job", offer_r.ch);
`endif

endmodule
