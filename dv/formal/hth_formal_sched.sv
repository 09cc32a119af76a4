// Scheduler service bound proof harness

module hth_formal_sched
  import hth_pkg::*;
#(
    parameter int unsigned RESERVED = 1,
    parameter int unsigned WINDOW_W = 5,
    parameter int unsigned DEPTH    = 2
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
      eng_stat[e].unload_rows_left = 10'(held_r[e] ? rows_r[e] : 2'd0);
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
  // Cover a reserved head that waits 8 cycles, the longest wait within the cover depth
  c_long_wait :
  cover property (@(posedge i_clk) rst_n && 32'(waited[0]) + 6 >= BOUND0);
`endif

endmodule
