// Scheduler service bound proof harness

module hth_formal_sched
  import hth_pkg::*;
#(
    parameter int unsigned RESERVED   = 1,
    parameter int unsigned WINDOW_W   = 5,
    parameter int unsigned DEPTH      = 2,
    parameter bit          INVARIANTS = 1'b0
) (
    input logic               i_clk,
    input logic               i_push,
    input logic [   CH_W-1:0] i_push_ch,
    input logic [NUM_ENG-1:0] i_go
);

  localparam int unsigned WAIT_W = 12;
  localparam int unsigned WINDOW = 1 << WINDOW_W;
  localparam int unsigned ACTIVE = RESERVED + 1;

  // Reduced cost model: N = 64 with one cycle a stage row, gap 1, setup 2
  localparam int unsigned ROW_SHIFT = 6;
  localparam int unsigned GAP = 1;
  localparam int unsigned SETUP = 2;
  localparam int unsigned STAGES = 3;
  localparam int unsigned STAGE1 = 1;
  localparam int unsigned UNLOAD = 1;
  localparam int unsigned COST = STAGES * (STAGE1 + GAP) + SETUP;

  // Reservations: channel 0 every 16 cycles, channel 1 every 32, two frames of margin
  localparam int unsigned PERIOD0 = 16;
  localparam int unsigned PERIOD1 = 32;
  localparam int unsigned RESERVE0 = WINDOW / PERIOD0 + 2;
  localparam int unsigned RESERVE1 = WINDOW / PERIOD1 + 2;

  // Service bound of the Admission section for this mix
  localparam int unsigned OWN_WAIT = COST + UNLOAD - STAGES * STAGE1;
  localparam int unsigned USED = RESERVE0 * COST + ((RESERVED > 1) ? RESERVE1 * COST : 0);
  localparam int unsigned OTHERS = (RESERVED > 1) ? COST : 0;
  localparam int unsigned BOUND0 = OWN_WAIT + COST + OTHERS +
      (PERIOD0 * (USED - RESERVE0 * COST) + WINDOW - 1) / WINDOW;
  localparam int unsigned BOUND1 = OWN_WAIT + COST + OTHERS +
      (PERIOD1 * (USED - RESERVE1 * COST) + WINDOW - 1) / WINDOW;

  logic rst_n = 1'b0;

  always_ff @(posedge i_clk) rst_n <= 1'b1;

  // Channels and their reservations
  logic        [NUM_CH-1:0] enable;
  resv_cfg_t   [NUM_CH-1:0] resv_cfg;
  frame_desc_t              push_desc;

  always_comb begin
    enable = NUM_CH'((1 << ACTIVE) - 1);
    resv_cfg = '0;
    resv_cfg[0].frames = RESV_W'(RESERVE0);
    resv_cfg[0].period = PERIOD_W'(PERIOD0);
    resv_cfg[0].quantum = QUANTUM_W'(COST);
    resv_cfg[1].quantum = QUANTUM_W'(COST);
    resv_cfg[2].quantum = QUANTUM_W'(COST);
    if (RESERVED > 1) begin
      resv_cfg[1].frames = RESV_W'(RESERVE1);
      resv_cfg[1].period = PERIOD_W'(PERIOD1);
    end
    push_desc = '0;
    push_desc.ch = i_push_ch;
    push_desc.cfg.log2n = LOG2N_W'(6);
  end

  logic        [NUM_ENG-1:0]             disp_valid;
  logic        [NUM_ENG-1:0]             disp_ready;
  frame_desc_t [NUM_ENG-1:0]             disp_desc;
  eng_stat_t   [NUM_ENG-1:0]             eng_stat;
  logic        [ NUM_CH-1:0]             hold_valid;
  logic        [ NUM_CH-1:0][SCNT_W-1:0] hold_cnt;
  logic        [ NUM_CH-1:0]             busy;
  ch_evt_t     [ NUM_CH-1:0]             evt;

  hth_sched #(
      .DEPTH    (DEPTH),
      .WINDOW_W (WINDOW_W),
      .ROW_SHIFT(ROW_SHIFT),
      .GAP      (GAP),
      .SETUP    (SETUP),
      .ARM_DEPTH(2)
  ) u_sched (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_enable    (enable),
      .i_resv_cfg  (resv_cfg),
      .i_hist_share(1'b0),
      .i_frm_valid (i_push),
      .i_frm_desc  (push_desc),
      .o_disp_valid(disp_valid),
      .i_disp_ready(disp_ready),
      .o_disp_desc (disp_desc),
      .i_eng_stat  (eng_stat),
      .o_hold_valid(hold_valid),
      .o_hold_cnt  (hold_cnt),
      .i_decided   ('0),
      .o_busy      (busy),
      .o_evt       (evt)
  );

  // Abstract engines: a wait of up to two cycles, stage 1, stage 2 after the last unload
  typedef enum logic [2:0] {
    ENG_IDLE    = 3'd0,
    ENG_WAIT    = 3'd1,
    ENG_STAGE1  = 3'd2,
    ENG_BLOCKED = 3'd3,
    ENG_REST    = 3'd4
  } eng_phase_e;

  eng_phase_e [NUM_ENG-1:0]      phase_r;
  logic       [NUM_ENG-1:0][3:0] timer_r;
  logic       [NUM_ENG-1:0]      held_r;
  logic       [NUM_ENG-1:0][1:0] rows_r;
  logic       [NUM_ENG-1:0]      s1_r;
  logic       [NUM_ENG-1:0]      done_r;
  logic       [NUM_ENG-1:0]      unload_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      phase_r  <= {NUM_ENG{ENG_IDLE}};
      timer_r  <= '0;
      held_r   <= '0;
      rows_r   <= '0;
      s1_r     <= '0;
      done_r   <= '0;
      unload_r <= '0;
    end else begin
      for (int unsigned e = 0; e < NUM_ENG; e++) begin
        s1_r[e]     <= 1'b0;
        done_r[e]   <= 1'b0;
        unload_r[e] <= 1'b0;
        if (held_r[e]) begin
          if (rows_r[e] > 2'd1) begin
            rows_r[e] <= rows_r[e] - 1'b1;
          end else begin
            held_r[e]   <= 1'b0;
            unload_r[e] <= 1'b1;
          end
        end
        case (phase_r[e])
          ENG_IDLE: begin
            if (disp_valid[e]) begin
              phase_r[e] <= ENG_WAIT;
              timer_r[e] <= '0;
            end
          end
          ENG_WAIT: begin
            if (i_go[e] || timer_r[e] == 4'd1) begin
              s1_r[e]    <= 1'b1;
              phase_r[e] <= ENG_STAGE1;
              timer_r[e] <= 4'(STAGE1 + GAP);
            end else begin
              timer_r[e] <= timer_r[e] + 1'b1;
            end
          end
          ENG_STAGE1: begin
            if (timer_r[e] > 4'd1) begin
              timer_r[e] <= timer_r[e] - 1'b1;
            end else begin
              phase_r[e] <= ENG_BLOCKED;
            end
          end
          ENG_BLOCKED: begin
            if (!held_r[e]) begin
              phase_r[e] <= ENG_REST;
              timer_r[e] <= 4'((STAGES - 1) * (STAGE1 + GAP));
            end
          end
          default: begin
            if (timer_r[e] > 4'd1) begin
              timer_r[e] <= timer_r[e] - 1'b1;
            end else begin
              phase_r[e] <= ENG_IDLE;
              done_r[e]  <= 1'b1;
              held_r[e]  <= 1'b1;
              rows_r[e]  <= 2'(UNLOAD);
            end
          end
        endcase
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < NUM_ENG; e++) begin
      disp_ready[e]                = (phase_r[e] == ENG_IDLE);
      eng_stat[e]                  = '0;
      eng_stat[e].accept           = (phase_r[e] == ENG_IDLE);
      eng_stat[e].computing        = (phase_r[e] != ENG_IDLE);
      eng_stat[e].result_held      = held_r[e];
      eng_stat[e].unload_rows_left = UL_ROWS_W'(held_r[e] ? rows_r[e] : 2'd0);
      eng_stat[e].s1_issued        = s1_r[e];
      eng_stat[e].frame_done       = done_r[e];
      eng_stat[e].unload_done      = unload_r[e];
    end
  end

  // Arrivals of the reserved channels no faster than their period
  logic [ACTIVE-1:0][5:0] since_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      for (int unsigned ch = 0; ch < ACTIVE; ch++) since_r[ch] <= 6'd63;
    end else begin
      for (int unsigned ch = 0; ch < ACTIVE; ch++) begin
        if (i_push && 32'(i_push_ch) == ch) begin
          since_r[ch] <= 6'd1;
        end else if (since_r[ch] != 6'd63) begin
          since_r[ch] <= since_r[ch] + 1'b1;
        end
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    assume (32'(i_push_ch) < ACTIVE);
    if (rst_n && i_push && i_push_ch == CH_W'(0)) assume (32'(since_r[0]) >= PERIOD0);
    if (RESERVED > 1 && rst_n && i_push && i_push_ch == CH_W'(1)) begin
      assume (32'(since_r[1]) >= PERIOD1);
    end
  end
`endif

  // Service bound of the reserved channels
  logic [NUM_CH-1:0]             check;
  logic [NUM_CH-1:0][WAIT_W-1:0] bound;
  logic [NUM_CH-1:0][WAIT_W-1:0] waited;

  always_comb begin
    check    = '0;
    bound    = '0;
    check[0] = rst_n;
    bound[0] = WAIT_W'(BOUND0);
    if (RESERVED > 1) begin
      check[1] = rst_n;
      bound[1] = WAIT_W'(BOUND1);
    end
  end

  hth_formal_sched_bound #(
      .WAIT_W(WAIT_W)
  ) u_bound (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_check     (check),
      .i_bound     (bound),
      .i_disp_valid(disp_valid),
      .i_disp_ready(disp_ready),
      .i_disp_desc (disp_desc),
      .i_evt       (evt),
      .o_wait      (waited)
  );

`ifdef FORMAL
  // Keep every deficit within one quantum plus one charge of zero, the saturation never reached
  for (genvar ch = 0; ch < ACTIVE; ch++) begin : g_deficit
    a_deficit_bound :
    assert property (@(posedge i_clk) !rst_n || ($signed(
        u_sched.u_drr.deficit_r[ch]
    ) <= $signed(
        20'(COST + COST)
    ) && $signed(
        u_sched.u_drr.deficit_r[ch]
    ) >= -$signed(
        20'(COST + COST)
    )));
    a_no_saturation :
    assert property (@(posedge i_clk) !rst_n || !u_sched.u_drr.saturated[ch]);
  end

  // Cover an addition of quanta
  c_addition :
  cover property (@(posedge i_clk) rst_n && u_sched.u_drr.jump_r);

  // Cover a reserved head that waits 8 cycles, the longest wait within the cover depth
  c_long_wait :
  cover property (@(posedge i_clk) rst_n && 32'(waited[0]) + 6 >= BOUND0);
`endif

  // Add the invariants that make the bound inductive with one reserved channel. They read the
  // scheduler's registers by hierarchical name, so renaming one of them breaks this block.
  if (INVARIANTS) begin : g_inv
    localparam int unsigned DESC_W = $bits(frame_desc_t);
    localparam int unsigned TIME_W = 24;
    localparam int unsigned SLICE_W = 64;
    localparam int unsigned SLICES = (DESC_W + TIME_W + SLICE_W - 1) / SLICE_W;
    localparam int unsigned PTR_W = $clog2(DEPTH);
    localparam int unsigned TAG_W = 2;
    localparam int unsigned REM_W = 14;
    localparam int unsigned EST_FULL = COST + UNLOAD;
    localparam int unsigned EST_REST = COST + UNLOAD - (STAGE1 + GAP);
    localparam logic [1:0] PRED_IDLE = 2'd0;
    localparam logic [1:0] PRED_COMPUTE = 2'd1;
    localparam logic [1:0] PRED_UNLOAD = 2'd2;

    // Descriptor that the harness pushes for a channel
    function automatic frame_desc_t desc_of(input int unsigned ch);
      frame_desc_t desc;
      desc = '0;
      desc.ch = CH_W'(ch);
      desc.cfg.log2n = LOG2N_W'(6);
      return desc;
    endfunction

    logic        [  NUM_CH*DEPTH-1:0][SLICES*SLICE_W-1:0] ram_word;
    logic        [SLICES*SLICE_W-1:0]                     read_word;
    logic                                                 window_first;
    logic                                                 push0;
    logic                                                 disp0;
    logic        [               1:0]                     window_pushes_r;
    logic        [               5:0]                     disp_age_r;
    logic        [       NUM_ENG-1:0][          CH_W-1:0] eng_ch_r;
    int unsigned                                          count0;

    logic        [        NUM_CH-1:0]                     ok_queue;
    logic        [        NUM_CH-1:0]                     ok_ram;
    logic        [        NUM_CH-1:0]                     ok_head;
    logic        [        NUM_CH-1:0]                     ok_idle;
    logic        [        NUM_CH-1:0]                     ok_credit;
    logic        [        NUM_CH-1:0]                     ok_pred;
    logic        [        NUM_CH-1:0]                     ok_estimate;
    logic        [       NUM_ENG-1:0]                     ok_engine;
    logic        [       NUM_ENG-1:0]                     ok_owner;
    logic        [       NUM_ENG-1:0]                     ok_pick;
    logic        [       NUM_ENG-1:0]                     ok_offer;
    logic                                                 ok_fill;
    logic                                                 ok_count;
    logic                                                 ok_wait;
    logic                                                 ok_dispatch;
    logic                                                 ok_window;

    // Read the queue RAM words through their wrappers
    for (genvar sl = 0; sl < SLICES; sl++) begin : g_word
      for (genvar addr = 0; addr < NUM_CH * DEPTH; addr++) begin : g_addr
        assign ram_word[addr][sl*SLICE_W+:SLICE_W] =
            u_sched.u_queue.g_slice[sl].u_ram.g_flops.mem_r[addr];
      end
      assign read_word[sl*SLICE_W+:SLICE_W] = u_sched.u_queue.g_slice[sl].u_ram.g_flops.rdata_r;
    end

    assign window_first = (u_sched.now_r[WINDOW_W-1:0] == '0);
    assign push0 = i_push && i_push_ch == '0;

    always_comb begin
      disp0 = 1'b0;
      for (int unsigned e = 0; e < NUM_ENG; e++) begin
        if (disp_valid[e] && disp_ready[e] && disp_desc[e].ch == '0) begin
          disp0 = 1'b1;
        end
      end
    end

    // Count the pushes of channel 0 in the window and the cycles since its last dispatch
    always_ff @(posedge i_clk) begin
      if (!rst_n) begin
        window_pushes_r <= '0;
        disp_age_r      <= '1;
        eng_ch_r        <= '0;
      end else begin
        if (window_first) begin
          window_pushes_r <= 2'(push0);
        end else if (window_pushes_r != '1) begin
          window_pushes_r <= window_pushes_r + 2'(push0);
        end
        if (disp0) begin
          disp_age_r <= 6'd1;
        end else if (disp_age_r != '1) begin
          disp_age_r <= disp_age_r + 1'b1;
        end
        for (int unsigned e = 0; e < NUM_ENG; e++) begin
          if (disp_valid[e] && disp_ready[e]) begin
            eng_ch_r[e] <= disp_desc[e].ch;
          end
        end
      end
    end

    // Check queues, credit and predecessors per channel
    always_comb begin
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        int unsigned             held;
        int unsigned             pe;
        int unsigned             low;
        logic        [PTR_W-1:0] rd;
        held = 32'(u_sched.u_queue.ram_cnt_r[ch]) + 32'(u_sched.u_queue.fill_busy[ch]) +
            32'(u_sched.u_queue.head_valid_r[ch]);
        rd = u_sched.u_queue.rd_ptr_r[ch];
        ok_queue[ch] = held <= DEPTH &&
            PTR_W'(u_sched.u_queue.wr_ptr_r[ch] - rd) == PTR_W'(u_sched.u_queue.ram_cnt_r[ch]) &&
            !(u_sched.u_queue.fill_busy[ch] && u_sched.u_queue.head_valid_r[ch]) &&
            u_sched.u_queue.owed_r[ch] == '0 && !u_sched.u_queue.restart_owed_r[ch];
        ok_ram[ch] = 1'b1;
        for (int unsigned k = 0; k < DEPTH; k++) begin
          if (k < 32'(u_sched.u_queue.ram_cnt_r[ch]) &&
              ram_word[ch*DEPTH+32'(PTR_W'(rd+PTR_W'(k)))][DESC_W-1:0] != desc_of(
                  ch
              )) begin
            ok_ram[ch] = 1'b0;
          end
        end
        ok_head[ch] = !u_sched.u_queue.head_valid_r[ch] || u_sched.head_desc[ch] == desc_of(ch);
        ok_idle[ch] = (ch < ACTIVE) || (held == 0 && u_sched.pred_state_r[ch] == PRED_IDLE &&
            !u_sched.u_queue.evt_queued_r[ch]);
        ok_credit[ch] = window_first || (
            u_sched.u_resv.grant_r[ch] == (enable[ch] ? resv_cfg[ch].frames : '0) &&
            u_sched.u_resv.credit_r[ch] == (resv_cfg[ch].frames > u_sched.u_resv.taken_r[ch]) &&
            u_sched.u_resv.taken_r[ch] <= resv_cfg[ch].frames &&
            u_sched.u_resv.enable_r[ch] == enable[ch] && !u_sched.u_resv.spent_r &&
            (ch != 0 || u_sched.u_resv.credit_r[ch]));

        // Compare the predecessor record with its engine
        pe = 32'(u_sched.pred_eng_r[ch]);
        case (u_sched.pred_state_r[ch])
          PRED_IDLE: ok_pred[ch] = 1'b1;
          PRED_COMPUTE:
          ok_pred[ch] = u_sched.busy_r[pe] && u_sched.pred_tag_r[ch] == u_sched.done_tag_r[pe] &&
              u_sched.pred_rem_r[ch] <= REM_W'(EST_FULL) &&
              u_sched.pred_rest_r[ch] <= REM_W'(EST_REST);
          PRED_UNLOAD:
          ok_pred[ch] = u_sched.pred_tag_r[ch] == u_sched.unload_tag_r[pe] &&
              (held_r[pe] || unload_r[pe]) && u_sched.pred_rem_r[ch] <= REM_W'(UNLOAD);
          default: ok_pred[ch] = 1'b0;
        endcase
        case (phase_r[pe])
          ENG_WAIT: low = EST_FULL - 32'(timer_r[pe]);
          ENG_STAGE1: low = EST_FULL - 4 + 32'(timer_r[pe]);
          ENG_BLOCKED: low = 3;
          ENG_REST: low = (timer_r[pe] > 4'd2) ? 32'(timer_r[pe]) - 2 : 0;
          default: low = 0;
        endcase
        ok_estimate[ch] = u_sched.pred_state_r[ch] != PRED_COMPUTE ||
            32'(u_sched.pred_rem_r[ch]) >= low;
      end
    end

    // Check each abstract engine against the scheduler's view of it
    always_comb begin
      for (int unsigned e = 0; e < NUM_ENG; e++) begin
        int unsigned ch;
        int unsigned other;
        ch = 32'(eng_ch_r[e]);
        other = NUM_ENG - 1 - e;
        ok_engine[e] = u_sched.busy_r[e] == (phase_r[e] != ENG_IDLE || done_r[e]) &&
            (!u_sched.offer_valid_r[e] || (phase_r[e] == ENG_IDLE && !u_sched.busy_r[e])) &&
            TAG_W'(u_sched.accept_tag_r[e] - u_sched.done_tag_r[e] - TAG_W'(done_r[e])) ==
                TAG_W'(phase_r[e] != ENG_IDLE) &&
            TAG_W'(u_sched.done_tag_r[e] + TAG_W'(done_r[e]) - u_sched.unload_tag_r[e] -
                TAG_W'(unload_r[e])) == TAG_W'(held_r[e]) &&
            (!held_r[e] || rows_r[e] == 2'd1) && !(held_r[e] && unload_r[e]) &&
            u_sched.unload_rem_r[e] == REM_W'(unload_r[e]) &&
            u_sched.compute_unload_r[e] <= REM_W'(UNLOAD) && !u_sched.compute_raw_r[e] &&
            !u_sched.held_raw_r[e] &&
            (!u_sched.busy_r[e] || u_sched.compute_unload_r[e] == REM_W'(UNLOAD)) &&
            (phase_r[e] != ENG_WAIT || timer_r[e] <= 4'd1) &&
            (phase_r[e] != ENG_STAGE1 || (timer_r[e] >= 4'd1 && timer_r[e] <= 4'(STAGE1 + GAP))) &&
            (phase_r[e] != ENG_REST || (timer_r[e] >= 4'd1 && timer_r[e] <= 4'd4)) &&
            phase_r[e] <= ENG_REST;
        ok_owner[e] = !u_sched.busy_r[e] ||
            (ch < ACTIVE && u_sched.pred_state_r[ch] == PRED_COMPUTE &&
             (32'(u_sched.pred_eng_r[ch]) == e ||
              (u_sched.busy_r[other] && eng_ch_r[other] == eng_ch_r[e] &&
               32'(u_sched.pred_eng_r[ch]) == other)));
        ok_offer[e] = !u_sched.offer_valid_r[e] ||
            u_sched.offer_desc_r[e] == desc_of(32'(u_sched.offer_ch_r[e]));
        ok_pick[e] = (!u_sched.pick_valid_r[e] || !u_sched.pick_resv_r[e] ||
                      resv_cfg[u_sched.pick_ch_r[e]].frames != '0) &&
            (!u_sched.offer_valid_r[e] || !u_sched.offer_resv_r[e] ||
             resv_cfg[u_sched.offer_ch_r[e]].frames != '0);
      end
    end

    // Check the wait of channel 0 against its pushes and dispatches
    always_comb begin
      count0 = 32'(u_sched.u_queue.ram_cnt_r[0]) + 32'(u_sched.u_queue.fill_busy[0]) +
          32'(u_sched.u_queue.head_valid_r[0]);
      ok_fill = !u_sched.u_queue.fill_valid_r ||
          read_word[DESC_W-1:0] == desc_of(32'(u_sched.u_queue.fill_ch_r));
      ok_count = 32'(u_bound.queued_r[0]) + 32'(u_sched.u_queue.evt_queued_r[0]) == count0 &&
          ((u_bound.queued_r[0] == '0) == (u_bound.wait_r[0] == '0));
      ok_wait = u_bound.queued_r[0] <= 1 &&
          (u_bound.queued_r[0] == '0 || 32'(u_bound.wait_r[0]) == 32'(since_r[0])) &&
          (!u_sched.u_queue.evt_queued_r[0] || (u_bound.queued_r[0] == '0 && since_r[0] == 6'd1)) &&
          (!u_sched.u_queue.head_valid_r[0] || u_sched.u_resv.age_r[0] == 2'd2 ||
           32'(u_bound.wait_r[0]) <= 32'(u_sched.u_resv.age_r[0]) + 4);
      ok_dispatch = disp_age_r != '0 &&
          (u_sched.pred_state_r[0] == PRED_IDLE || u_bound.queued_r[0] == '0 ||
           32'(disp_age_r) >= 32'(since_r[0]) + 2) &&
          (u_sched.pred_state_r[0] != PRED_COMPUTE ||
           32'(u_sched.pred_rem_r[0]) + 32'(disp_age_r) <= EST_FULL + 1);
      ok_window = window_first || (window_pushes_r <= 2'd2 &&
          (window_pushes_r == '0 || 32'(since_r[0]) <= 32'(u_sched.now_r[WINDOW_W-1:0])) &&
          (window_pushes_r != 2'd2 ||
           32'(since_r[0]) + PERIOD0 <= 32'(u_sched.now_r[WINDOW_W-1:0])) &&
          32'(u_sched.u_resv.taken_r[0]) + count0 <= 32'(window_pushes_r) + 1);
    end

    a_inv_queue :
    assert property (@(posedge i_clk) !rst_n || &ok_queue);
    a_inv_ram :
    assert property (@(posedge i_clk) !rst_n || &ok_ram);
    a_inv_head :
    assert property (@(posedge i_clk) !rst_n || &ok_head);
    a_inv_idle :
    assert property (@(posedge i_clk) !rst_n || &ok_idle);
    a_inv_credit :
    assert property (@(posedge i_clk) !rst_n || &ok_credit);
    a_inv_pred :
    assert property (@(posedge i_clk) !rst_n || &ok_pred);
    a_inv_estimate :
    assert property (@(posedge i_clk) !rst_n || &ok_estimate);
    a_inv_engine :
    assert property (@(posedge i_clk) !rst_n || &ok_engine);
    a_inv_owner :
    assert property (@(posedge i_clk) !rst_n || &ok_owner);
    a_inv_pick :
    assert property (@(posedge i_clk) !rst_n || &ok_pick);
    a_inv_offer :
    assert property (@(posedge i_clk) !rst_n || &ok_offer);
    a_inv_fill :
    assert property (@(posedge i_clk) !rst_n || ok_fill);
    a_inv_count :
    assert property (@(posedge i_clk) !rst_n || ok_count);
    a_inv_wait :
    assert property (@(posedge i_clk) !rst_n || ok_wait);
    a_inv_dispatch :
    assert property (@(posedge i_clk) !rst_n || ok_dispatch);
    a_inv_window :
    assert property (@(posedge i_clk) !rst_n || ok_window);
  end

endmodule
