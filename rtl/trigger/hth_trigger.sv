// Frequency-mask trigger

module hth_trigger
  import hth_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  trig_pt_t  [NUM_ENG-1:0] i_trig_pt,
    output trig_res_t [NUM_ENG-1:0] o_trig_res,

    input  logic [NUM_CH-1:0] i_rearm,
    output logic [NUM_CH-1:0] o_fired,

    output logic                  o_cap_job_valid,
    input  logic                  i_cap_job_ready,
    output cap_job_t              o_cap_job,
    output logic     [NUM_CH-1:0] o_decided,
    output logic     [NUM_CH-1:0] o_cap_active,
    input  logic     [NUM_CH-1:0] i_cap_end,

    output ch_evt_t [NUM_CH-1:0] o_evt
);

  localparam int unsigned DECIDE_MAX = 8;
  localparam int unsigned WAIT_W = 4;

  // Fields of the frame descriptor that a capture needs
  typedef struct packed {
    logic [SEQ_W-1:0]   seq;
    logic [TS_W-1:0]    ts;
    logic [SCNT_W-1:0]  start_cnt;
    logic [LOG2N_W-1:0] log2n;
    logic [HOP_W-1:0]   hop;
    logic [14:0]        pre;
    logic [15:0]        post;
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

  // Per-channel state
  logic        [ NUM_CH-1:0]            fired_r;
  logic        [ NUM_CH-1:0]            fired_nxt;
  logic        [ NUM_CH-1:0]            fire_set;
  logic        [ NUM_CH-1:0]            cap_active_r;
  logic        [ NUM_CH-1:0]            cap_busy;

  // Capture jobs, one register per pipeline
  logic        [NUM_ENG-1:0]            job_valid_r;
  cap_job_t    [NUM_ENG-1:0]            job_r;
  logic        [NUM_ENG-1:0]            job_start;
  logic        [NUM_ENG-1:0]            job_take;
  logic                                 job_sel;
  logic                                 job_accept;
  logic        [ NUM_CH-1:0]            accept_ch;

  trig_res_t   [NUM_ENG-1:0]            res_r;
  trig_res_t   [NUM_ENG-1:0]            res_nxt;
  ch_evt_t     [ NUM_CH-1:0]            evt_r;
  ch_evt_t     [ NUM_CH-1:0]            evt_nxt;
  logic        [ NUM_CH-1:0]            decided_r;
  logic        [ NUM_CH-1:0]            decided_nxt;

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
    if (!i_rst_n) begin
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
      end
    end
  end

  // Accumulate the hit over the frame and decide at its last point
  always_comb begin
    for (int p = 0; p < NUM_ENG; p++) begin
      frame_end[p]   = cmp_valid_r[p] && cmp_last_r[p];
      frame_hit[p]   = hit_acc_r[p] || cmp_above_r[p];
      frame_fire[p]  = frame_end[p] && frame_hit[p] && cmp_armed_r[p] && !fired_r[cmp_ch_r[p]];
      job_start[p]   = frame_fire[p] && !cap_busy[cmp_ch_r[p]];
      hit_acc_nxt[p] = hit_acc_r[p];
      if (frame_end[p]) begin
        hit_acc_nxt[p] = 1'b0;
      end else if (cmp_valid_r[p]) begin
        hit_acc_nxt[p] = frame_hit[p];
      end
    end
  end

  // A capture is busy from its firing until its record or skip
  always_comb begin
    cap_busy = cap_active_r;
    for (int p = 0; p < NUM_ENG; p++) begin
      if (job_valid_r[p]) begin
        cap_busy[job_r[p].ch] = 1'b1;
      end
    end
  end

  // Offer the jobs in turn, pipeline 0 first, and keep an offer until it is taken
  logic offer_wait_r;
  logic offer_sel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_wait_r <= 1'b0;
      offer_sel_r  <= 1'b0;
    end else begin
      offer_wait_r <= o_cap_job_valid && !i_cap_job_ready;
      offer_sel_r  <= job_sel;
    end
  end

  assign job_sel         = offer_wait_r ? offer_sel_r : !job_valid_r[0];
  assign o_cap_job_valid = i_rst_n && (job_valid_r != '0);
  assign o_cap_job       = job_r[job_sel];
  assign job_accept      = o_cap_job_valid && i_cap_job_ready;

  always_comb begin
    job_take  = '0;
    accept_ch = '0;
    if (job_accept) begin
      job_take[job_sel]            = 1'b1;
      accept_ch[job_r[job_sel].ch] = 1'b1;
    end
  end

  // Build the job from the firing frame's own descriptor
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r <= '0;
    end else begin
      for (int p = 0; p < NUM_ENG; p++) begin
        if (job_start[p]) begin
          job_valid_r[p] <= 1'b1;
        end else if (job_take[p]) begin
          job_valid_r[p] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_ENG; p++) begin
      if (job_start[p]) begin
        job_r[p].ch           <= cmp_ch_r[p];
        job_r[p].never_stored <= cmp_info_r[p].start_cnt < SCNT_W'(cmp_info_r[p].pre);
        job_r[p].first_cnt    <= cmp_info_r[p].start_cnt - SCNT_W'(cmp_info_r[p].pre);
        job_r[p].samples      <= 17'(cmp_info_r[p].pre) + 17'(cmp_info_r[p].post);
        job_r[p].seq          <= cmp_info_r[p].seq;
        job_r[p].ts           <= cmp_info_r[p].ts;
        job_r[p].log2n        <= cmp_info_r[p].log2n;
        job_r[p].hop          <= cmp_info_r[p].hop;
        job_r[p].pre          <= cmp_info_r[p].pre;
        job_r[p].post         <= cmp_info_r[p].post;
      end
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_acc_r    <= '0;
      fired_r      <= '0;
      cap_active_r <= '0;
      res_r        <= '0;
      evt_r        <= '0;
      decided_r    <= '0;
    end else begin
      hit_acc_r    <= hit_acc_nxt;
      fired_r      <= fired_nxt;
      cap_active_r <= (cap_active_r & ~i_cap_end) | accept_ch;
      res_r        <= res_nxt;
      evt_r        <= evt_nxt;
      decided_r    <= decided_nxt;
    end
  end

  assign o_trig_res   = res_r;
  assign o_fired      = fired_r;
  assign o_evt        = evt_r;
  assign o_cap_active = cap_active_r;

  // A decision behind a waiting job of its channel follows the job, to keep frame order
  logic [NUM_CH-1:0] job_wait_ch;
  logic [NUM_CH-1:0] held_r;
  logic [NUM_CH-1:0] held_free;

  always_comb begin
    job_wait_ch = '0;
    for (int p = 0; p < NUM_ENG; p++) begin
      if (job_valid_r[p]) begin
        job_wait_ch[job_r[p].ch] = 1'b1;
      end
    end
    held_free = held_r & ~job_wait_ch;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= (held_r & job_wait_ch) | (decided_r & job_wait_ch);
    end
  end

  assign o_decided = (decided_r & ~job_wait_ch) | accept_ch | held_free;

`ifndef SYNTHESIS
  // Two pipelines never finish frames of one channel in the same cycle
  a_one_frame_per_ch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_end[0] && frame_end[1] |-> cmp_ch_r[0] != cmp_ch_r[1])
  else $error("hth_trigger: both pipelines end a frame of channel %0d", cmp_ch_r[0]);

  // A job waits briefly, and a decision never meets a decision of its channel
  logic [NUM_ENG-1:0][WAIT_W-1:0] job_wait_r;
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_ENG; p++) begin
      job_wait_r[p] <= (job_valid_r[p] && !job_take[p]) ? job_wait_r[p] + 1'b1 : '0;
    end
  end
  a_decided_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((decided_r & held_r) == '0) && ((decided_r & ~job_wait_ch & held_free) == '0))
  else $error("hth_trigger: two decisions of one channel wait at once");
  a_end_not_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_cap_end & ~cap_active_r) == '0)
  else $error("hth_trigger: capture end without an active capture");

  for (genvar p = 0; p < NUM_ENG; p++) begin : g_chk
    // The channel of a frame holds from its first to its last point
    a_ch_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmp_valid_r[p] && !cmp_last_r[p] && i_trig_pt[p].valid |-> i_trig_pt[p].ch == cmp_ch_r[p])
    else $error("hth_trigger: channel changed inside a frame on pipeline %0d", p);
    a_job_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) job_start[p] |-> !job_valid_r[p])
    else $error("hth_trigger: job of pipeline %0d overwritten", p);
    // The decision of a firing frame waits only for its job to be taken
    a_decide_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_valid_r[p] |-> 32'(job_wait_r[p]) + 3 < DECIDE_MAX)
    else $error("hth_trigger: job of pipeline %0d waited %0d cycles", p, job_wait_r[p]);
    a_job_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_valid_r[p] && !job_take[p] |=> job_valid_r[p] && $stable(
        job_r[p]
    ))
    else $error("hth_trigger: job of pipeline %0d changed before it was taken", p);
  end
  a_offer_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cap_job_valid && !i_cap_job_ready |=> o_cap_job_valid && $stable(
      o_cap_job
  ))
  else $error("hth_trigger: capture job offer changed before it was taken");
`endif

endmodule
