// Frame scheduler testbench

module tb_sched;
  import hth_pkg::*;

  localparam int unsigned WATCHDOG = 24_000_000;
  localparam int unsigned ARM_DEPTH = 4;
  localparam int unsigned WAIT_W = 28;
  localparam int unsigned WINDOW = 65536;
  localparam int unsigned TIME_MASK = 32'h00FF_FFFF;
  localparam int unsigned IDLE_SLACK = 12;
  localparam int unsigned DIP_ROUNDS = 6;
  localparam int unsigned EARLY_FRAMES_MIN = 10;
  // Raw unload of the Admission section with the histogram share off, N (column) by N_min (row)
  localparam int unsigned RAW_U[8][8] = '{
      '{343, 457, 717, 1165, 2142, 3831, 7482, 10302},
      '{  0, 327, 528,  859, 1601, 2820, 5531,  8350},
      '{  0,   0, 479,  772, 1438, 2505, 4912,  7732},
      '{  0,   0,   0,  646, 1254, 2206, 4381,  7201},
      '{  0,   0,   0,    0, 1154, 2011, 3998,  6818},
      '{  0,   0,   0,    0,    0, 1968, 3911,  6731},
      '{  0,   0,   0,    0,    0,    0, 3888,  6708},
      '{  0,   0,   0,    0,    0,    0,    0,  6696}
  };
  // The same with the histogram share on
  localparam int unsigned RAW_U_ON[8][8] = '{
      '{688, 832, 1152, 1719, 2933, 5098, 9700, 12929},
      '{  0, 415,  645, 1032, 1887, 3333, 6496,  9725},
      '{  0,   0,  578,  914, 1665, 2904, 5653,  8882},
      '{  0,   0,    0,  774, 1448, 2532, 4972,  8201},
      '{  0,   0,    0,    0, 1290, 2262, 4477,  7706},
      '{  0,   0,    0,    0,    0, 2196, 4346,  7575},
      '{  0,   0,    0,    0,    0,    0, 4320,  7549},
      '{  0,   0,    0,    0,    0,    0,    0,  7536}
  };
  localparam int unsigned CHARGE_TOP = (LOG2N_MAX + 1) / 2 * ((1 << LOG2N_MAX) / 8 + STAGE_GAP_MAX) +
      FRAME_SETUP + 12929 - (1 << LOG2N_MIN) / 8;

  // Frame record kept by the scoreboard
  typedef struct {
    int unsigned seq;
    int unsigned start_cnt;
    int unsigned point;
    int unsigned log2n;
    bit          raw;
    bit          arm;
    bit          dip;
    bit          restart;
    bit          given;
    int unsigned ready;
    int unsigned disp_idx;
    int unsigned release_at;
  } frame_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic unit_rst_n;
  bit   hist_share = 1'b0;
  always #5 clk = ~clk;

  logic        [ NUM_CH-1:0]             enable;
  resv_cfg_t   [ NUM_CH-1:0]             resv_cfg;
  logic                                  frm_valid;
  frame_desc_t                           frm_desc;
  logic        [NUM_ENG-1:0]             disp_valid;
  logic        [NUM_ENG-1:0]             disp_ready;
  frame_desc_t [NUM_ENG-1:0]             disp_desc;
  eng_stat_t   [NUM_ENG-1:0]             eng_stat;
  logic        [ NUM_CH-1:0]             hold_valid;
  logic        [ NUM_CH-1:0][SCNT_W-1:0] hold_cnt;
  ch_evt_t     [ NUM_CH-1:0]             evt;
  logic        [ NUM_CH-1:0]             decided;
  logic        [ NUM_CH-1:0]             busy;
  logic        [ NUM_CH-1:0]             bound_check;
  logic        [ NUM_CH-1:0][WAIT_W-1:0] bound_cycles;
  logic        [ NUM_CH-1:0][WAIT_W-1:0] bound_wait;
  logic        [ NUM_CH-1:0]             free_check;
  logic        [ NUM_CH-1:0][WAIT_W-1:0] free_cycles;
  logic        [ NUM_CH-1:0][WAIT_W-1:0] free_wait;

  hth_sched #(
      .ARM_DEPTH(ARM_DEPTH)
  ) dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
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
      .o_busy      (busy),
      .o_evt       (evt)
  );

  // Model the unit's registered reset, which starts a clock after rst_n falls and ends two
  // clocks after it rises. The engine and intake models and the checkers follow it, as the
  // neighbouring units do in the block.
  logic [1:0] reset_lag_r = '0;
  always @(posedge clk) reset_lag_r <= rst_n ? {reset_lag_r[0], 1'b1} : 2'b00;
  assign unit_rst_n = reset_lag_r[1];

  // Service bound as a concurrent assertion, the mix supplied by the testbench
  hth_formal_sched_bound #(
      .WAIT_W(WAIT_W)
  ) u_bound (
      .i_clk       (clk),
      .i_rst_n     (unit_rst_n),
      .i_check     (bound_check),
      .i_bound     (bound_cycles),
      .i_disp_valid(disp_valid),
      .i_disp_ready(disp_ready),
      .i_disp_desc (disp_desc),
      .i_evt       (evt),
      .o_wait      (bound_wait)
  );

  // Wait bound of unreserved heads as a concurrent assertion, the same checker with V_u
  hth_formal_sched_bound #(
      .WAIT_W(WAIT_W)
  ) u_free_bound (
      .i_clk       (clk),
      .i_rst_n     (unit_rst_n),
      .i_check     (free_check),
      .i_bound     (free_cycles),
      .i_disp_valid(disp_valid),
      .i_disp_ready(disp_ready),
      .i_disp_desc (disp_desc),
      .i_evt       (evt),
      .o_wait      (free_wait)
  );

  // Test settings
  int unsigned cycles_run = 120000;
  int unsigned windows_run = 4;
  int unsigned margin = 2;
  bit          jitter = 1'b1;
  bit          wrap_mode = 1'b0;
  int unsigned drr_quantum = 1024;
  bit          weighted = 1'b0;
  int unsigned weight                [ NUM_CH];
  longint      served_norm           [ NUM_CH];
  int unsigned idle_run              [NUM_ENG];
  int unsigned idle_fails = 0;
  int unsigned idle_checks = 0;
  int unsigned could_run             [ NUM_CH];
  bit          raw_background = 1'b0;
  int unsigned raw_log2n = 11;
  int unsigned wrapped_deadlines = 0;
  bit          stall_mode = 1'b0;
  bit          dip_mode = 1'b0;
  bit          held_mode = 1'b0;
  bit          long_hold_mode = 1'b0;
  int unsigned held_quantum = 1024;
  int unsigned held_windows = 28;
  int unsigned share_nmin = 9;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  string       phase_name = "reset";

  // Stimulus settings per channel
  int unsigned next_seq              [ NUM_CH];
  int unsigned next_cnt              [ NUM_CH];
  int unsigned hop                   [ NUM_CH];
  int unsigned push_permille         [ NUM_CH];
  int unsigned fixed_log2n           [ NUM_CH];
  bit          raw_allowed           [ NUM_CH];
  bit          raw_always            [ NUM_CH];
  bit          arm_now               [ NUM_CH];
  int unsigned pre_now               [ NUM_CH];
  bit          arm_toggles           [ NUM_CH];
  int unsigned period_push           [ NUM_CH];
  int unsigned due_at                [ NUM_CH];
  bit          pushing = 1'b0;
  bit          flipping = 1'b0;

  // Directed dip stimulus on channel 0
  int unsigned dip_backlog = 0;
  bit          dip_wait = 1'b0;
  bit          dip_now = 1'b0;
  int unsigned dip_pre = 0;
  int unsigned dip_refills = 0;

  // Scoreboard per channel
  frame_t      queue_m               [ NUM_CH] [$];
  frame_t      live_disp             [ NUM_CH] [$];
  int unsigned pushes                [ NUM_CH];
  int unsigned expect_drops          [ NUM_CH];
  int unsigned seen_drops            [ NUM_CH];
  int unsigned seen_queued           [ NUM_CH];
  int unsigned accepted              [ NUM_CH];
  int unsigned dispatched            [ NUM_CH];
  int unsigned full_drops = 0;

  // Trace restarts: the owed bit of each channel, and frames pushed by the restart case
  typedef struct {
    int unsigned ch;
    bit          raw;
    bit          restart;
  } directed_t;

  bit          restart_owed_m        [ NUM_CH];
  directed_t   directed_q            [$];
  int unsigned restart_mode = 0;
  int unsigned restarts_lost = 0;
  int unsigned restarts_given = 0;
  int unsigned restarts_over_raw = 0;
  int unsigned restarts_cleared = 0;
  int unsigned restart_checks = 0;
  int unsigned flush_drops = 0;
  int unsigned disabled_drops = 0;
  int unsigned disp_count            [ NUM_CH];
  int unsigned unload_mark           [ NUM_CH];
  bit          unloaded              [ NUM_CH] [int unsigned];
  int unsigned unload_end_at         [ NUM_CH];
  int unsigned done_at               [ NUM_CH] [int unsigned];
  int unsigned front_since           [ NUM_CH];
  int unsigned free_wait_max = 0;
  int unsigned free_phase_max        [ NUM_CH];
  int unsigned unload_takes = 0;
  int unsigned dr2_violations = 0;
  int unsigned early_frames = 0;
  int unsigned early_phase_frames = 0;
  int unsigned early_max = 0;
  int unsigned early_excess_max = 0;
  int unsigned rule_violations = 0;
  int unsigned hold_checks = 0;
  int unsigned hold_exact = 0;
  int unsigned busy_checks = 0;
  int unsigned empty_run             [ NUM_CH];
  int unsigned recent_oldest         [ NUM_CH] [4];
  bit          recent_valid          [ NUM_CH] [4];
  bit          dip_floor_valid       [ NUM_CH];
  int unsigned dip_gone_at           [ NUM_CH];
  int unsigned dip_floor             [ NUM_CH];
  int unsigned last_point            [ NUM_CH];
  int unsigned dips = 0;
  bit          count_top_m           [ NUM_CH];
  bit          busy_need_last        [ NUM_CH];
  bit          count_wrapped_m       [ NUM_CH];
  bit          pushed_last;
  bit          queued_last;
  int unsigned pushed_last_ch;

  // Reservation model
  bit          counted               [ NUM_CH];
  int unsigned mix_log2n             [ NUM_CH];
  int unsigned credit_m              [ NUM_CH];
  int unsigned grant_m               [ NUM_CH];
  int unsigned taken_m               [ NUM_CH];
  bit          spent_m = 1'b0;
  bit          enable_m              [ NUM_CH];
  int unsigned frames_m              [ NUM_CH];
  int unsigned credit_event_at       [ NUM_CH];
  bit          mid_check             [ NUM_CH];
  int unsigned mid_resv = 0;
  longint      free_bound_of_ch      [ NUM_CH];
  longint      bank_of               [ NUM_CH];
  bit          bank_checked          [ NUM_CH];
  bit          free_checked          [ NUM_CH];
  bit          oversend              [ NUM_CH];
  longint      free_phase5_bound     [ NUM_CH];
  bit          last_dl_valid         [ NUM_CH];
  int unsigned last_dl               [ NUM_CH];
  bit          resv_checked          [ NUM_CH];
  longint      bound_of_ch           [ NUM_CH];
  int unsigned resv_wait_max         [ NUM_CH];
  int unsigned resv_since            [ NUM_CH];
  int unsigned resv_dispatches = 0;
  int unsigned edf_checks = 0;
  int unsigned class_checks = 0;
  int unsigned window_takes          [ NUM_CH];
  int unsigned full_windows = 0;
  bit          count_windows = 1'b0;
  int unsigned window_started_at = 0;
  int unsigned last_refill_at = 0;
  int unsigned front_stalls          [ NUM_CH];
  longint      served_cost           [ NUM_CH];
  int unsigned phase_dispatched      [ NUM_CH];
  int unsigned phase_drops           [ NUM_CH];
  int unsigned stall_total = 0;
  int unsigned decide_lat_max = 64;
  bit          reset_pushes = 1'b0;
  bit          first_push = 1'b0;
  int unsigned first_seq = 0;
  int unsigned resets = 0;
  int unsigned total_push = 0;
  int unsigned total_disp = 0;
  int unsigned armed_blocked = 0;
  bit          offered_resv          [NUM_ENG];

  // Engine models
  typedef enum int {
    ENG_IDLE,
    ENG_WAIT,
    ENG_STAGE1,
    ENG_BLOCKED,
    ENG_REST
  } eng_phase_e;

  eng_phase_e                phase        [NUM_ENG];
  logic        [NUM_ENG-1:0] s1_pulse;
  logic        [NUM_ENG-1:0] done_pulse;
  logic        [NUM_ENG-1:0] unload_pulse;
  int unsigned               timer        [NUM_ENG];
  frame_t                    comp_frm     [NUM_ENG];
  int unsigned               comp_ch      [NUM_ENG];
  int unsigned               gap          [NUM_ENG];
  bit                        held         [NUM_ENG];
  frame_t                    held_frm     [NUM_ENG];
  int unsigned               held_ch      [NUM_ENG];
  int unsigned               held_stalls  [NUM_ENG];
  int unsigned               rows_left    [NUM_ENG];
  int unsigned               row_timer    [NUM_ENG];
  int unsigned               release_at   [NUM_ENG];
  int unsigned               hold_seq     [NUM_ENG];
  int unsigned               hold_ch_m    [NUM_ENG];
  bit                        hold_m       [NUM_ENG];
  bit                        stall_now    [NUM_ENG];
  bit          [        2:0] stall_hist   [NUM_ENG];
  int unsigned               stall_base   [ NUM_CH] [int unsigned];
  int unsigned               stall_of     [ NUM_CH] [int unsigned];

  // Decision model of armed frames, in frame order per channel
  typedef struct {
    int unsigned disp_idx;
    int unsigned ready_at;
  } decision_t;
  decision_t decide_q[NUM_CH][$];

  function automatic int unsigned stages(int unsigned log2n);
    return (log2n + 1) / 2;
  endfunction

  function automatic int unsigned cost(int unsigned log2n);
    return stages(log2n) * ((1 << log2n) / 8 + STAGE_GAP_MAX) + FRAME_SETUP;
  endfunction

  // Unload U of the Admission section, raw bins paying for the shared port
  function automatic int unsigned unload_cycles(int unsigned log2n, bit raw, int unsigned nmin);
    int unsigned row;
    row = (nmin > log2n) ? log2n : nmin;
    if (raw && hist_share) return RAW_U_ON[row-LOG2N_MIN][log2n-LOG2N_MIN];
    if (raw) return RAW_U[row-LOG2N_MIN][log2n-LOG2N_MIN];
    return (1 << log2n) / 8;
  endfunction

  // Charged cost of the Admission formula for a mix whose smallest N is 2^nmin
  function automatic int unsigned charged(int unsigned log2n, bit raw, int unsigned nmin);
    int unsigned u;
    int unsigned overlap;
    u = unload_cycles(log2n, raw, nmin);
    overlap = (1 << nmin) / 8;
    return cost(log2n) + ((u > overlap) ? u - overlap : 0);
  endfunction

  // Quantum of a channel, 0 counting as 1
  function automatic int unsigned quantum_of(int unsigned ch);
    return (resv_cfg[ch].quantum == '0) ? 1 : int'(resv_cfg[ch].quantum);
  endfunction

  // A channel that can have heads outside the reserved class
  function automatic bit in_drr(int unsigned ch);
    return resv_cfg[ch].frames == '0 || oversend[ch];
  endfunction

  // Exact cycles left of an engine's unload when it does not stall
  function automatic int unsigned unload_left(int unsigned e);
    if (!held[e]) return 0;
    return (rows_left[e] - 1) * (held_frm[e].raw ? 4 : 1) + row_timer[e];
  endfunction

  // Hold point of a frame, never before count 0 until the channel's count has wrapped
  function automatic int unsigned point_of(int unsigned start_cnt, bit arm, int unsigned pre,
                                           bit wrapped);
    if (!arm) return start_cnt;
    if (!wrapped && start_cnt < pre) return 0;
    return start_cnt - pre;
  endfunction

  // Wrapped order of two 24-bit deadlines, ties to the lower channel
  function automatic bit deadline_first(int unsigned da, int unsigned ca, int unsigned db,
                                        int unsigned cb);
    int diff;
    diff = int'(((da - db) & TIME_MASK) << 8) >>> 8;
    return (diff < 0) || (diff == 0 && ca < cb);
  endfunction

  // Pick the frame size of a channel's next frame
  function automatic int unsigned pick_log2n(int unsigned ch, int unsigned seq);
    if (fixed_log2n[ch] != 0) return fixed_log2n[ch];
    case (ch)
      0: return (seq % 2 == 0) ? 12 : 6;
      1: return 6;
      2: return 12;
      3: return 8 + (seq % 3);
      4: return 6 + ($urandom % 8);
      5: return 10;
      6: return (seq % 4 == 0) ? 11 : 7;
      default: return 9;
    endcase
  endfunction

  task automatic fail(string msg);
    errors++;
    $display("ERROR cycle %0d (%s): %s", cycle, phase_name, msg);
  endtask

  // Service bound of the Admission section and wait bound of the Scheduling section for the mix
  task automatic compute_bounds();
    int unsigned nmin;
    int unsigned u_max;
    longint      a_sum;
    longint      c_sum;
    longint      g_max;
    longint      c_of  [NUM_CH];
    longint      g_of  [NUM_CH];
    nmin  = LOG2N_MAX;
    u_max = 0;
    a_sum = 0;
    c_sum = 0;
    g_max = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!counted[ch]) continue;
      if (mix_log2n[ch] < nmin) nmin = mix_log2n[ch];
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!counted[ch]) continue;
      if (unload_cycles(mix_log2n[ch], raw_always[ch], nmin) > u_max)
        u_max = unload_cycles(mix_log2n[ch], raw_always[ch], nmin);
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      int unsigned stage1;
      c_of[ch] = charged(mix_log2n[ch], raw_always[ch], nmin);
      stage1   = (1 << mix_log2n[ch]) / 8;
      g_of[ch] = c_of[ch] + ((u_max > stage1) ? u_max - stage1 : 0);
      if (!counted[ch]) continue;
      if (g_of[ch] > g_max) g_max = g_of[ch];
      if (resv_cfg[ch].frames != 0) begin
        a_sum += longint'(resv_cfg[ch].frames) * c_of[ch];
        c_sum += c_of[ch];
      end
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      longint w;
      longint p;
      longint share;
      longint k;
      real    others;
      longint added;
      longint by_deficit;
      bound_of_ch[ch] = 0;
      free_bound_of_ch[ch] = 0;
      bank_of[ch] = quantum_of(ch) + c_of[ch];
      if (!counted[ch]) continue;
      w = c_of[ch] + unload_cycles(mix_log2n[ch], raw_always[ch], nmin) -
          stages(mix_log2n[ch]) * ((1 << mix_log2n[ch]) / 8);
      k = 0;
      others = 0.0;
      // Quanta added before the channel's own debt of at most QUANTUM + c is covered
      added = 2 * c_of[ch] / quantum_of(ch) + 2;
      for (int j = 0; j < NUM_CH; j++) begin
        if (j == ch || !counted[j]) continue;
        if (g_of[j] > k) k = g_of[j];
        if (!in_drr(j)) continue;
        // Bound the service: the bank, the debt limit, the additions and one frame past them
        by_deficit = (added + 2) * quantum_of(j) + c_of[j] + g_of[j];
        others += real'(by_deficit);
      end
      if (resv_cfg[ch].frames == 0) begin
        longint delay;
        delay = (u_max > (1 << mix_log2n[ch]) / 8) ? u_max - (1 << mix_log2n[ch]) / 8 : 0;
        free_bound_of_ch[ch] = w + delay +
            longint'($ceil((2.0 * g_max + 2.0 * a_sum + others) / (2.0 - real'(a_sum) / WINDOW)));
        $display("sched: channel %0d N %0d QUANTUM %0d unreserved, g %0d V %0d", ch,
                 1 << mix_log2n[ch], quantum_of(ch), g_of[ch], free_bound_of_ch[ch]);
        continue;
      end
      p = resv_cfg[ch].period;
      share = (p * (a_sum - longint'(resv_cfg[ch].frames) * c_of[ch]) + WINDOW - 1) / WINDOW;
      bound_of_ch[ch] = w + k + (c_sum - c_of[ch]) + share;
      $display("sched: channel %0d N %0d RESERVE %0d PERIOD %0d c %0d g %0d B %0d", ch,
               1 << mix_log2n[ch], resv_cfg[ch].frames, p, c_of[ch], g_of[ch], bound_of_ch[ch]);
      if (bound_of_ch[ch] > 63 * p) fail($sformatf("mix: B of channel %0d above 63 PERIOD", ch));
      if (longint'(resv_cfg[ch].frames) * p < WINDOW) fail("mix: reservation below its period");
    end
    $display("sched: mix A %0d, C %0d, largest g %0d, U_max %0d, N_min %0d", a_sum, c_sum, g_max,
             u_max, 1 << nmin);
    if (a_sum > ADMIT_LIMIT) fail("mix: A above the admission limit");
  endtask

  // Drive the engine status from the models
  always_comb begin
    for (int e = 0; e < NUM_ENG; e++) begin
      disp_ready[e]                = (phase[e] == ENG_IDLE);
      eng_stat[e].accept           = (phase[e] == ENG_IDLE);
      eng_stat[e].computing        = (phase[e] != ENG_IDLE);
      eng_stat[e].ch_compute       = CH_W'(comp_ch[e]);
      eng_stat[e].result_held      = held[e];
      eng_stat[e].ch_result        = CH_W'(held_ch[e]);
      eng_stat[e].unload_rows_left = UL_ROWS_W'(held[e] ? rows_left[e] : 0);
      eng_stat[e].s1_issued        = s1_pulse[e];
      eng_stat[e].frame_done       = done_pulse[e];
      eng_stat[e].unload_done      = unload_pulse[e];
    end
  end

  // Check holds against the frames that are queued, dispatched or undecided
  task automatic check_holds();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      bit          any;
      int unsigned oldest;
      any = 1'b0;
      oldest = 0;
      for (int i = 0; i < live_disp[ch].size(); i++) begin
        if (!any || int'(live_disp[ch][i].point - oldest) < 0) oldest = live_disp[ch][i].point;
        any = 1'b1;
      end
      for (int i = 0; i < queue_m[ch].size(); i++) begin
        if (!any || int'(queue_m[ch][i].point - oldest) < 0) oldest = queue_m[ch][i].point;
        any = 1'b1;
      end
      for (int k = 3; k > 0; k--) begin
        recent_oldest[ch][k] = recent_oldest[ch][k-1];
        recent_valid[ch][k]  = recent_valid[ch][k-1];
      end
      recent_oldest[ch][0] = oldest;
      recent_valid[ch][0]  = any;
      if (any) begin
        int unsigned floor_cnt;
        hold_checks++;
        empty_run[ch] = 0;
        if (!hold_valid[ch]) begin
          fail($sformatf("channel %0d: gap in hold with frame at %0d", ch, oldest));
        end else if (int'(hold_cnt[ch] - oldest) > 0) begin
          fail($sformatf("channel %0d: hold %0d past oldest frame %0d", ch, hold_cnt[ch], oldest));
        end else begin
          if (hold_cnt[ch] == oldest) hold_exact++;
          // The hold may lag by a few cycles, or stay on a queued dip, never more
          floor_cnt = oldest;
          for (int k = 0; k < 4; k++) begin
            if (recent_valid[ch][k] && int'(recent_oldest[ch][k] - floor_cnt) < 0) begin
              floor_cnt = recent_oldest[ch][k];
            end
          end
          // A dip floor counts until four cycles after its last dip frame left
          if ((dip_floor_valid[ch] || cycle - dip_gone_at[ch] <= 4) &&
              int'(dip_floor[ch] - floor_cnt) < 0) begin
            floor_cnt = dip_floor[ch];
          end
          if (int'(hold_cnt[ch] - floor_cnt) < 0) begin
            fail($sformatf(
                 "channel %0d: hold %0d older than any recent frame (%0d)",
                 ch,
                 hold_cnt[ch],
                 floor_cnt
                 ));
          end
        end
      end else begin
        empty_run[ch]++;
        if (empty_run[ch] > 3 && hold_valid[ch]) begin
          fail($sformatf("channel %0d: hold kept with nothing queued or dispatched", ch));
        end
      end
    end
  endtask

  // Check that no engine stays idle while a head could go by the first engine rule
  task automatic check_idle();
    bit could[NUM_CH];
    for (int ch = 0; ch < NUM_CH; ch++) begin
      bit claimed;
      bit pred_clear;
      claimed = 1'b0;
      for (int k = 0; k < NUM_ENG; k++) begin
        if (disp_valid[k] && int'(disp_desc[k].ch) == ch) claimed = 1'b1;
      end

      // The predecessor has unloaded, or unloads for less than the head's shortest compute
      pred_clear = unload_mark[ch] == disp_count[ch];
      if (queue_m[ch].size() != 0 && unload_mark[ch] + 1 == disp_count[ch]) begin
        for (int k = 0; k < NUM_ENG; k++) begin
          if (held[k] && held_ch[k] == ch && held_frm[k].disp_idx + 1 == disp_count[ch] && stages(
                  queue_m[ch][0].log2n
              ) * ((1 << queue_m[ch][0].log2n) / 8) >= unload_left(
                  k
              ) + IDLE_SLACK)
            pred_clear = 1'b1;
        end
      end
      could[ch] = queue_m[ch].size() != 0 && enable[ch] && !claimed && pred_clear &&
          !(queue_m[ch][0].arm && decide_q[ch].size() + 1 >= ARM_DEPTH);
      could_run[ch] = could[ch] ? could_run[ch] + 1 : 0;
    end
    for (int e = 0; e < NUM_ENG; e++) begin
      if (phase[e] != ENG_IDLE || disp_valid[e]) begin
        idle_run[e] = 0;
        continue;
      end
      idle_run[e]++;
      if (idle_run[e] >= IDLE_SLACK) idle_checks++;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (idle_run[e] < IDLE_SLACK || could_run[ch] < IDLE_SLACK) continue;
        if (cycle - last_refill_at < IDLE_SLACK) continue;
        idle_fails++;
        if (idle_fails <= 10) begin
          fail($sformatf(
               "engine %0d idle for %0d cycles while channel %0d could go for %0d",
               e,
               idle_run[e],
               ch,
               could_run[ch]
               ));
        end
      end
    end
  endtask

  // Check o_busy, which is registered and so follows the need of the cycle before
  task automatic check_busy();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      bit need;
      need = (queue_m[ch].size() != 0) || (seen_drops[ch] < expect_drops[ch]) ||
          (frm_valid && int'(frm_desc.ch) == ch);
      // Dispatched frames count until their stage-1 read or decision is seen
      for (int i = 0; i < live_disp[ch].size(); i++)
      if (live_disp[ch][i].release_at == 0) need = 1'b1;
      if (busy_need_last[ch]) begin
        busy_checks++;
        if (!busy[ch])
          fail($sformatf("channel %0d: not busy a cycle after it held frames or reports", ch));
      end
      busy_need_last[ch] = need;
    end
  endtask

  // Clear the dip floor once no dip frame is queued
  task automatic update_dip_floor(int ch);
    bit any_dip;
    any_dip = 1'b0;
    for (int i = 0; i < queue_m[ch].size(); i++) if (queue_m[ch][i].dip) any_dip = 1'b1;
    if (!any_dip && dip_floor_valid[ch]) begin
      dip_floor_valid[ch] = 1'b0;
      dip_gone_at[ch] = cycle;
    end
  endtask

  // A reserved head other than ch that has been free to go for eight cycles
  function automatic int resv_waiting(int unsigned ch, int unsigned e);
    for (int other = 0; other < NUM_CH; other++) begin
      bit claimed;
      if (other == ch || queue_m[other].size() == 0 || credit_m[other] == 0) continue;
      if (!enable[other] || cycle - front_since[other] < 8) continue;
      if (cycle - credit_event_at[other] < 8 || cycle - last_refill_at < 8) continue;
      if (unload_mark[other] != disp_count[other]) continue;
      if (disp_count[other] != 0 && cycle - unload_end_at[other] < 8) continue;
      if (queue_m[other][0].arm && decide_q[other].size() + 1 >= ARM_DEPTH) continue;
      claimed = 1'b0;
      for (int k = 0; k < NUM_ENG; k++) begin
        if (k != e && disp_valid[k] && int'(disp_desc[k].ch) == other) claimed = 1'b1;
      end
      if (!claimed) return other;
    end
    return -1;
  endfunction

  // Check the deadline order of a reserved dispatch against waiting reserved heads
  task automatic check_edf(int unsigned ch, int unsigned dl, int unsigned e);
    for (int other = 0; other < NUM_CH; other++) begin
      int unsigned odl;
      bit          claimed;
      if (other == ch || queue_m[other].size() == 0 || credit_m[other] == 0) continue;
      if (!enable[other] || cycle - front_since[other] < 8) continue;
      if (unload_mark[other] != disp_count[other]) continue;
      if (disp_count[other] != 0 && cycle - unload_end_at[other] < 8) continue;
      if (queue_m[other][0].arm && decide_q[other].size() + 1 >= ARM_DEPTH) continue;
      if (cycle - last_refill_at < 8) continue;
      claimed = 1'b0;
      for (int k = 0; k < NUM_ENG; k++) begin
        if (k != e && disp_valid[k] && int'(disp_desc[k].ch) == other) claimed = 1'b1;
      end
      if (claimed) continue;
      odl = (last_dl_valid[other] && int'(((last_dl[other] - queue_m[other][0].ready)
          & TIME_MASK) << 8) > 0) ? last_dl[other] : queue_m[other][0].ready;
      odl = (odl + resv_cfg[other].period) & TIME_MASK;
      edf_checks++;
      if (deadline_first(odl, other, dl, ch)) begin
        fail($sformatf(
             "channel %0d dispatched with deadline %0d before channel %0d with %0d",
             ch,
             dl,
             other,
             odl
             ));
      end
    end
  endtask

  // Follow enables and RESERVE changes in the credit model of the Scheduling section
  task automatic follow_credit();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      int unsigned frames;
      frames = int'(resv_cfg[ch].frames);
      if (enable_m[ch] && !enable[ch]) begin
        if (taken_m[ch] != 0) spent_m = 1'b1;
        grant_m[ch] = 0;
        credit_event_at[ch] = cycle;
      end else if (!enable_m[ch] && enable[ch]) begin
        grant_m[ch] = spent_m ? 0 : frames;
        credit_event_at[ch] = cycle;
      end else if (enable[ch] && frames != frames_m[ch]) begin
        if (frames < taken_m[ch]) spent_m = 1'b1;
        if (frames <= grant_m[ch] || !spent_m) grant_m[ch] = frames;
        credit_event_at[ch] = cycle;
      end
      enable_m[ch] = enable[ch];
      frames_m[ch] = frames;
      credit_m[ch] = (grant_m[ch] > taken_m[ch]) ? grant_m[ch] - taken_m[ch] : 0;
      if (credit_m[ch] != 0 && cycle == credit_event_at[ch]) resv_since[ch] = cycle;
    end
  endtask

  // Clocked model: check outputs of the previous cycle, then apply this edge's events
  always @(posedge clk) begin
    if (unit_rst_n) begin
      int unsigned now;
      now = int'(dut.now_r);
      cycle++;
      follow_credit();
      check_holds();
      check_busy();
      check_idle();
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (dut.armed_full[ch] && queue_m[ch].size() != 0 && queue_m[ch][0].arm) armed_blocked++;
      end

      // Events registered one cycle after the push
      for (int ch = 0; ch < NUM_CH; ch++) begin
        seen_drops[ch] += int'(evt[ch].frame_drop);
        seen_queued[ch] += int'(evt[ch].frame_queued);
        if (evt[ch].frame_queued != (queued_last && pushed_last_ch == ch)) begin
          fail($sformatf("channel %0d: frame_queued pulse does not match the accepted push", ch));
        end
        if (evt[ch].discard || evt[ch].sample_drop || evt[ch].record_done || evt[ch].record_drop
            || evt[ch].cfg_err || evt[ch].axi_err || evt[ch].trigger) begin
          fail($sformatf("channel %0d: unexpected event from the scheduler", ch));
        end
      end
      pushed_last = frm_valid;
      pushed_last_ch = int'(frm_desc.ch);
      queued_last = 1'b0;

      // Push, judged on the queue before this edge's dispatches
      if (frm_valid) begin
        int unsigned ch;
        frame_t      f;
        ch = int'(frm_desc.ch);
        pushes[ch]++;
        f.seq = frm_desc.seq;
        f.start_cnt = frm_desc.start_cnt;
        f.arm = frm_desc.cfg.arm;
        if (enable[ch] && queue_m[ch].size() < RQ_DEPTH) begin
          if (count_top_m[ch] && !frm_desc.start_cnt[SCNT_W-1]) count_wrapped_m[ch] = 1'b1;
          count_top_m[ch] = frm_desc.start_cnt[SCNT_W-1];
        end
        f.point = point_of(frm_desc.start_cnt, frm_desc.cfg.arm, int'(frm_desc.cfg.pre),
                           count_wrapped_m[ch]);
        f.log2n = int'(frm_desc.cfg.log2n);
        f.raw = frm_desc.cfg.out_raw;
        f.restart = frm_desc.restart;
        f.given = 1'b0;
        f.ready = now;
        f.disp_idx = 0;
        f.release_at = 0;
        f.dip = 1'b0;
        if (!enable[ch]) begin
          expect_drops[ch]++;
          disabled_drops++;
          phase_drops[ch]++;
        end else if (queue_m[ch].size() >= RQ_DEPTH) begin
          expect_drops[ch]++;
          full_drops++;
          phase_drops[ch]++;
          if (f.restart) begin
            restart_owed_m[ch] = 1'b1;
            restarts_lost++;
          end
        end else begin
          // A restart lost at a full queue goes to the channel's next stored trace frame
          if (restart_owed_m[ch] && f.raw) restarts_over_raw++;
          if (restart_owed_m[ch] && !f.raw) begin
            f.given = !f.restart;
            f.restart = 1'b1;
            restart_owed_m[ch] = 1'b0;
          end
          if (queue_m[ch].size() == 0) begin
            front_since[ch]  = cycle;
            front_stalls[ch] = stall_total;
          end else if (int'(f.point - last_point[ch]) < 0) begin
            f.dip = 1'b1;
            dips++;
            if (dut.u_queue.fill_busy[ch] && dut.u_queue.ram_cnt_r[ch] != '0) dip_refills++;
            if (!dip_floor_valid[ch] || int'(f.point - dip_floor[ch]) < 0) dip_floor[ch] = f.point;
            dip_floor_valid[ch] = 1'b1;
          end
          last_point[ch] = f.point;
          queue_m[ch].push_back(f);
          queued_last = 1'b1;
          accepted[ch]++;
        end
      end

      // Flush disabled channels, keeping a head that is under offer
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (!enable[ch]) begin
          if (restart_owed_m[ch]) restarts_cleared++;
          restart_owed_m[ch] = 1'b0;
          last_dl_valid[ch] = 1'b0;
          count_top_m[ch] = 1'b0;
          count_wrapped_m[ch] = 1'b0;
        end
        if (!enable[ch] && queue_m[ch].size() != 0) begin
          bit keep;
          keep = 1'b0;
          for (int e = 0; e < NUM_ENG; e++) begin
            if (disp_valid[e] && int'(disp_desc[e].ch) == ch) keep = 1'b1;
          end
          while (queue_m[ch].size() > (keep ? 1 : 0)) begin
            void'(queue_m[ch].pop_back());
            expect_drops[ch]++;
            flush_drops++;
            phase_drops[ch]++;
          end
          update_dip_floor(ch);
        end
      end

      // Unloads seen at this edge, and how early a successor finished
      for (int e = 0; e < NUM_ENG; e++) begin
        if (unload_pulse[e]) begin
          int unsigned ch;
          int unsigned idx;
          ch = held_ch[e];
          idx = held_frm[e].disp_idx;
          unloaded[ch][idx] = 1'b1;
          stall_of[ch][idx] = held_stalls[e];
          if (done_at[ch].exists(idx + 1)) begin
            int unsigned early;
            early = cycle - done_at[ch][idx+1];
            early_frames++;
            if (early > early_max) early_max = early;
            if (early > held_stalls[e]) begin
              if (early - held_stalls[e] > early_excess_max)
                early_excess_max = early - held_stalls[e];
              fail($sformatf(
                   "channel %0d: frame %0d finished %0d cycles early, predecessor stalled %0d",
                   ch,
                   idx + 1,
                   early,
                   held_stalls[e]
                   ));
            end
            // Stalls before the successor was picked are seen in the live row count
            if (stall_base[ch].exists(
                    idx + 1
                ) && early > held_stalls[e] - stall_base[ch][idx+1]) begin
              fail($sformatf(
                   "channel %0d: frame %0d finished %0d cycles early, predecessor stalled %0d after the pick",
                   ch,
                   idx + 1,
                   early,
                   held_stalls[e] - stall_base[ch][idx+1]
                   ));
            end
            done_at[ch].delete(idx + 1);
          end
          stall_base[ch].delete(idx + 1);
          while (unloaded[ch].exists(
              unload_mark[ch]
          )) begin
            unloaded[ch].delete(unload_mark[ch]);
            unload_mark[ch]++;
          end
          unload_end_at[ch] = cycle;
          for (int i = 0; i < decide_q[ch].size(); i++) begin
            if (decide_q[ch][i].disp_idx == idx)
              decide_q[ch][i].ready_at = cycle + 1 + $urandom % decide_lat_max;
          end
        end
      end
      for (int e = 0; e < NUM_ENG; e++) begin
        if (done_pulse[e]) begin
          if (unload_mark[comp_ch[e]] < comp_frm[e].disp_idx) begin
            dr2_violations++;
            done_at[comp_ch[e]][comp_frm[e].disp_idx] = cycle;
            if (!stall_mode) begin
              fail($sformatf(
                   "channel %0d: frame %0d finished before its predecessor unloaded",
                   comp_ch[e],
                   comp_frm[e].seq
                   ));
            end
          end
        end
        if (s1_pulse[e] && hold_m[e]) begin
          release_at[e] = cycle + 2;
          for (int i = 0; i < live_disp[hold_ch_m[e]].size(); i++) begin
            if (live_disp[hold_ch_m[e]][i].seq == hold_seq[e] && !live_disp[hold_ch_m[e]][i].arm)
              live_disp[hold_ch_m[e]][i].release_at = release_at[e];
          end
          hold_m[e] = 1'b0;
        end
      end

      // Decisions release armed frames two cycles later, in frame order
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (decided[ch]) begin
          bit found;
          found = 1'b0;
          for (int i = 0; i < live_disp[ch].size(); i++) begin
            if (!found && live_disp[ch][i].arm && live_disp[ch][i].release_at == 0) begin
              live_disp[ch][i].release_at = cycle + 2;
              found = 1'b1;
            end
          end
          if (!found) fail($sformatf("channel %0d: decision without an armed frame", ch));
        end
        for (int i = live_disp[ch].size() - 1; i >= 0; i--) begin
          if (live_disp[ch][i].release_at != 0 && cycle >= live_disp[ch][i].release_at)
            live_disp[ch].delete(i);
        end
      end

      // Dispatches
      for (int e = 0; e < NUM_ENG; e++) begin
        if (disp_valid[e] && disp_ready[e]) begin
          int unsigned ch;
          frame_t      f;
          bit          resv;
          ch   = int'(disp_desc[e].ch);
          resv = dut.offer_resv_r[e];
          if (queue_m[ch].size() == 0) begin
            fail($sformatf("engine %0d: dispatch of channel %0d with nothing queued", e, ch));
          end else begin
            int unsigned waited;
            f = queue_m[ch].pop_front();
            update_dip_floor(ch);
            if (f.seq != disp_desc[e].seq || f.start_cnt != disp_desc[e].start_cnt) begin
              fail($sformatf(
                   "channel %0d: dispatched seq %0d, expected %0d", ch, disp_desc[e].seq, f.seq));
            end
            if (disp_desc[e].restart !== f.restart) begin
              fail($sformatf(
                   "channel %0d: seq %0d dispatched with restart %0b, expected %0b",
                   ch,
                   disp_desc[e].seq,
                   disp_desc[e].restart,
                   f.restart
                   ));
            end
            restart_checks++;
            if (f.given) restarts_given++;

            // Class against the credit model, and EDF order among reserved heads
            if (cycle - last_refill_at >= 4 && cycle - credit_event_at[ch] >= 4) class_checks++;
            if (cycle - last_refill_at >= 4 && cycle - credit_event_at[ch] >= 4 &&
                resv != (credit_m[ch] != 0)) begin
              fail($sformatf(
                   "channel %0d: dispatched in class %0d with %0d credits", ch, resv, credit_m[ch]
                   ));
            end
            if (resv) begin
              int unsigned dl;
              dl = (last_dl_valid[ch] && int'(((last_dl[ch] - f.ready) & TIME_MASK) << 8) > 0) ?
                  last_dl[ch] : f.ready;
              dl = (dl + resv_cfg[ch].period) & TIME_MASK;
              if (dl < f.ready) wrapped_deadlines++;
              check_edf(ch, dl, e);
              last_dl[ch] = dl;
              last_dl_valid[ch] = 1'b1;
              taken_m[ch]++;
              credit_m[ch] = (grant_m[ch] > taken_m[ch]) ? grant_m[ch] - taken_m[ch] : 0;
              window_takes[ch]++;
              resv_dispatches++;
            end

            // Head wait: reserved heads against B, others only measured
            waited = cycle - front_since[ch];
            if (resv && resv_checked[ch]) begin
              int unsigned start;
              start = (int'(resv_since[ch] - front_since[ch]) > 0) ? resv_since[ch] :
                  front_since[ch];
              waited = cycle - start;
              if (waited > resv_wait_max[ch]) resv_wait_max[ch] = waited;
              if (longint'(waited) > bound_of_ch[ch] + (stall_total - front_stalls[ch])) begin
                fail($sformatf(
                     "channel %0d: reserved head waited %0d cycles, B %0d",
                     ch,
                     waited,
                     bound_of_ch[ch]
                     ));
              end
            end else if (!resv) begin
              if (waited > free_wait_max) free_wait_max = waited;
              if (free_checked[ch]) begin
                if (waited > free_phase_max[ch]) free_phase_max[ch] = waited;
                if (longint'(waited) > free_bound_of_ch[ch] + (stall_total - front_stalls[ch])) begin
                  fail($sformatf(
                       "channel %0d: unreserved head waited %0d cycles, V %0d",
                       ch,
                       waited,
                       free_bound_of_ch[ch]
                       ));
                end
              end
            end
            if (mid_check[ch]) begin
              mid_check[ch] = 1'b0;
              if (resv) mid_resv++;
              else
                fail($sformatf("channel %0d: first frame after a mid-window enable unreserved", ch
                     ));
            end
            front_since[ch]  = cycle;
            front_stalls[ch] = stall_total;
            // A round-robin frame meets an unload only when no reserved head could go
            if (!resv && unload_left(e) > (1 << f.log2n) / 8) begin
              int other;
              unload_takes++;
              other = resv_waiting(ch, e);
              if (other >= 0) begin
                rule_violations++;
                fail($sformatf(
                     "engine %0d: round-robin channel %0d taken into an unload of %0d cycles while reserved channel %0d waited",
                     e,
                     ch,
                     unload_left(
                         e
                     ),
                     other
                     ));
              end
            end
            f.disp_idx = disp_count[ch]++;

            // Stalls of the predecessor's unload up to three cycles before this accept
            stall_base[ch][f.disp_idx] = 0;
            for (int k = 0; k < NUM_ENG; k++) begin
              if (held[k] && held_ch[k] == ch && held_frm[k].disp_idx + 1 == f.disp_idx) begin
                stall_base[ch][f.disp_idx] = held_stalls[k] - $countones(stall_hist[k]);
              end
            end
            dispatched[ch]++;
            phase_dispatched[ch]++;
            served_cost[ch] += charged(f.log2n, f.raw, share_nmin);
            if (!resv) last_charge_max[ch] = charged(f.log2n, f.raw, LOG2N_MIN);
            live_disp[ch].push_back(f);
            if (f.arm) begin
              decision_t d;
              d.disp_idx = f.disp_idx;
              d.ready_at = 0;
              decide_q[ch].push_back(d);
              if (decide_q[ch].size() > ARM_DEPTH) begin
                fail($sformatf("channel %0d: %0d armed frames undecided", ch, decide_q[ch].size()));
              end
            end
            hold_seq[e] = f.seq;
            hold_ch_m[e] = ch;
            hold_m[e] = 1'b1;
            release_at[e] = 0;
            comp_frm[e] = f;
            comp_ch[e] = ch;
          end
        end
      end

      // Refill the model's credits after this edge's takes, as the scheduler does
      if ((now % WINDOW) == 0) begin
        if (count_windows && cycle - window_started_at >= WINDOW - 1) begin
          full_windows++;
          for (int ch = 0; ch < NUM_CH; ch++) begin
            if (resv_cfg[ch].frames != 0 && period_push[ch] != 0 &&
                period_push[ch] * resv_cfg[ch].frames < WINDOW &&
                window_takes[ch] != resv_cfg[ch].frames) begin
              fail($sformatf(
                   "channel %0d: %0d reserved dispatches in a window, RESERVE %0d",
                   ch,
                   window_takes[ch],
                   resv_cfg[ch].frames
                   ));
            end
          end
        end
        window_started_at = cycle;
        last_refill_at = cycle;
        spent_m = 1'b0;
        for (int ch = 0; ch < NUM_CH; ch++) begin
          if (credit_m[ch] == 0 && resv_cfg[ch].frames != 0) resv_since[ch] = cycle;
          grant_m[ch] = enable[ch] ? int'(resv_cfg[ch].frames) : 0;
          taken_m[ch] = 0;
          credit_m[ch] = grant_m[ch];
          window_takes[ch] = 0;
        end
      end
    end
  end

  // Turn order of the round robin by the Scheduling rule
  typedef struct packed {
    logic [NUM_CH-1:0] eligible;
    logic [NUM_CH-1:0] backlog;
    logic [NUM_CH-1:0] covered;
    logic [NUM_CH-1:0] lendable;
    logic [NUM_CH-1:0] credit;
  } turn_view_t;

  turn_view_t                turn_view              [2];
  logic        [NUM_ENG-1:0] turn_offer_seen = '0;
  int unsigned               turn_history = 0;
  bit                        turn_last_valid = 1'b0;
  int unsigned               turn_last = 0;
  int unsigned               turn_checks = 0;
  int unsigned               turn_debt_checks = 0;
  int unsigned               turn_skips = 0;

  // First channel of a set after the given one, in cyclic order
  function automatic int next_after(logic [NUM_CH-1:0] set, int unsigned last);
    for (int step = 1; step <= NUM_CH; step++) begin
      int unsigned ch;
      ch = (last + step) % NUM_CH;
      if (set[ch]) return ch;
    end
    return -1;
  endfunction

  // Judge each new round-robin offer against the view of the cycle in which it was picked
  always @(posedge clk) begin
    if (!unit_rst_n) begin
      turn_offer_seen = '0;
      turn_history    = 0;
      turn_last_valid = 1'b0;
    end else begin
      turn_view_t now_view;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        now_view.eligible[ch] = dut.ready_head[ch] && dut.order_ok[ch] && !dut.credit[ch];
        now_view.backlog[ch]  = (dut.head_valid[ch] || dut.pending[ch]) && !dut.credit[ch];
        // Read the registered deficit, which takes a charge one cycle after the accept
        now_view.covered[ch]  = ($signed(dut.u_drr.deficit_r[ch]) >= 0);
        now_view.lendable[ch] = (int'($signed(dut.u_drr.deficit_r[ch])) >= -int'(quantum_of(ch)));
        now_view.credit[ch]   = dut.credit[ch];
      end

      // An offer seen now was made at the last edge from a pick of the cycle before it
      for (int e = 0; e < NUM_ENG; e++) begin
        if (disp_valid[e] && !turn_offer_seen[e] && turn_history >= 2) begin
          int unsigned ch;
          turn_view_t  view;
          int          expect_ch;
          ch   = int'(disp_desc[e].ch);
          view = turn_view[1];
          if (!view.credit[ch]) begin
            expect_ch = -1;
            if ((view.eligible & view.covered) != '0) begin
              expect_ch = next_after(view.eligible & view.covered, turn_last);
            end else if ((view.backlog & view.covered) != '0 &&
                         (view.eligible & view.lendable) != '0) begin
              expect_ch = next_after(view.eligible & view.lendable, turn_last);
              turn_debt_checks++;
            end
            if (expect_ch < 0) begin
              fail($sformatf(
                   "engine %0d: round-robin offer of channel %0d when the rule allowed none", e, ch
                   ));
            end else if (!turn_last_valid) begin
              // Skip the first turn after a reset, because no channel has been served yet
              turn_skips++;
            end else begin
              turn_checks++;
              if (expect_ch != ch) begin
                fail($sformatf(
                     "engine %0d: round-robin offer of channel %0d after channel %0d, expected %0d (eligible %b, deficit not negative %b)",
                     e,
                     ch,
                     turn_last,
                     expect_ch,
                     view.eligible,
                     view.covered
                     ));
              end
            end
            turn_last       = ch;
            turn_last_valid = 1'b1;
          end
        end
      end

      turn_offer_seen = disp_valid;
      turn_view[1] = turn_view[0];
      turn_view[0] = now_view;
      if (turn_history < 2) turn_history++;
    end
  end

  // Deficit bounds of the Scheduling section, checked in every cycle
  // Check the charge of every round-robin frame against the Admission formula for its N and
  // kind, the histogram share and the scheduler's N_min, once that has held for eight cycles
  int unsigned charge_checks = 0;
  int unsigned raw_charge_checks = 0;
  int unsigned nmin_stable = 0;
  int unsigned nmin_seen = 0;
  int unsigned accept_log2n[NUM_ENG];
  bit          accept_raw[NUM_ENG];
  always @(posedge clk) begin
    if (!unit_rst_n) begin
      nmin_stable = 0;
    end else begin
      for (int e = 0; e < NUM_ENG; e++) begin
        if (dut.bill_valid_r[e] && nmin_stable >= 8) begin
          int unsigned expected;
          expected = charged(accept_log2n[e], accept_raw[e], dut.nmin_r);
          charge_checks++;
          if (accept_raw[e]) raw_charge_checks++;
          if (int'(dut.bill_cost_r[e]) != expected)
            fail($sformatf(
                 "engine %0d: %s frame of 2^%0d points charged %0d, expected %0d",
                 e,
                 accept_raw[e] ? "raw" : "trace",
                 accept_log2n[e],
                 dut.bill_cost_r[e],
                 expected
                 ));
        end
        if (disp_valid[e] && disp_ready[e]) begin
          accept_log2n[e] = disp_desc[e].cfg.log2n;
          accept_raw[e]   = disp_desc[e].cfg.out_raw;
        end
      end
      nmin_stable = (int'(dut.nmin_r) == nmin_seen) ? nmin_stable + 1 : 0;
      nmin_seen   = dut.nmin_r;
    end
  end

  int unsigned deficit_checks = 0;
  int unsigned bank_checks = 0;
  int unsigned held_banked = 0;
  int          deficit_min        [NUM_CH];
  int          deficit_max        [NUM_CH];
  int unsigned last_charge_max    [NUM_CH];
  int unsigned quantum_seen       [NUM_CH];
  int unsigned quantum_older      [NUM_CH];

  always @(posedge clk) begin
    if (!unit_rst_n) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        last_charge_max[ch] = 0;
        quantum_seen[ch] = quantum_of(ch);
        quantum_older[ch] = quantum_of(ch);
      end
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        int          d;
        int unsigned q;
        bit          steady;
        d = int'($signed(dut.u_drr.deficit_r[ch]));
        q = quantum_of(ch);
        deficit_checks++;
        if (d < deficit_min[ch]) deficit_min[ch] = d;
        if (d > deficit_max[ch]) deficit_max[ch] = d;

        // Leave out two cycles after a change of QUANTUM, which the scheduler registers
        steady = (q == quantum_seen[ch]) && (quantum_seen[ch] == quantum_older[ch]);

        // Charged only down to one quantum of debt, so no debt exceeds that and the last charge
        if (steady && d < -int'(q + last_charge_max[ch])) begin
          fail($sformatf(
               "channel %0d: deficit %0d below minus QUANTUM %0d and the last charge %0d",
               ch,
               d,
               q,
               last_charge_max[ch]
               ));
        end

        // The bank is QUANTUM plus the largest charged cost, and in a fixed mix plus the channel's c
        if (steady) begin
          if (d > int'(q + CHARGE_TOP)) begin
            fail($sformatf(
                 "channel %0d: deficit %0d above QUANTUM %0d plus %0d", ch, d, q, CHARGE_TOP));
          end
          if (bank_checked[ch]) begin
            bank_checks++;
            if (longint'(d) > bank_of[ch]) begin
              fail($sformatf(
                   "channel %0d: deficit %0d above its bank %0d in a fixed mix", ch, d, bank_of[ch]
                   ));
            end
          end
        end
        quantum_older[ch] = quantum_seen[ch];
        quantum_seen[ch]  = q;

        // Count cycles in which a held channel banks more than one quantum
        if (dut.drr_head[ch] && !(dut.ready_head[ch] && dut.order_ok[ch]) && d > int'(quantum_of(
                ch
            )))
          held_banked++;
      end
    end
  end

  // Decisions of armed frames, one a cycle per channel at most
  always @(posedge clk) begin
    if (!unit_rst_n) begin
      decided <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        decided[ch] <= 1'b0;
        if (decide_q[ch].size() != 0 && decide_q[ch][0].ready_at != 0 &&
            cycle >= decide_q[ch][0].ready_at) begin
          decided[ch] <= 1'b1;
          void'(decide_q[ch].pop_front());
        end
      end
    end
  end

  // Engine models following the status contract
  always @(posedge clk) begin
    if (!unit_rst_n) begin
      for (int e = 0; e < NUM_ENG; e++) begin
        phase[e] <= ENG_IDLE;
        held[e] <= 1'b0;
        s1_pulse[e] <= 1'b0;
        done_pulse[e] <= 1'b0;
        unload_pulse[e] <= 1'b0;
        comp_ch[e] <= 0;
        held_ch[e] <= 0;
        held_stalls[e] <= 0;
      end
    end else begin
      for (int e = 0; e < NUM_ENG; e++) begin
        s1_pulse[e] <= 1'b0;
        done_pulse[e] <= 1'b0;
        unload_pulse[e] <= 1'b0;

        // Unload a row every cycle, every fourth for raw bins, with optional stalls
        stall_now[e] = stall_mode && ($urandom % 4 == 0);
        if (held[e] && stall_now[e]) begin
          held_stalls[e] <= held_stalls[e] + 1;
          stall_total++;
        end
        stall_hist[e] <= {stall_hist[e][1:0], held[e] && stall_now[e]};
        if (held[e] && !stall_now[e]) begin
          if (row_timer[e] > 1) begin
            row_timer[e] <= row_timer[e] - 1;
          end else if (rows_left[e] > 1) begin
            rows_left[e] <= rows_left[e] - 1;
            row_timer[e] <= held_frm[e].raw ? 4 : 1;
          end else begin
            held[e] <= 1'b0;
            unload_pulse[e] <= 1'b1;
          end
        end

        case (phase[e])
          ENG_IDLE: begin
            if (disp_valid[e]) begin
              phase[e] <= ENG_WAIT;
              timer[e] <= $urandom % 15;
              gap[e]   <= 1 + ($urandom % STAGE_GAP_MAX);
            end
          end
          ENG_WAIT: begin
            if (timer[e] == 0) begin
              s1_pulse[e] <= 1'b1;
              phase[e] <= ENG_STAGE1;
              timer[e] <= (1 << comp_frm[e].log2n) / 8 + gap[e];
            end else begin
              timer[e] <= timer[e] - 1;
            end
          end
          ENG_STAGE1: begin
            if (timer[e] > 1) begin
              timer[e] <= timer[e] - 1;
            end else begin
              phase[e] <= ENG_BLOCKED;
            end
          end
          ENG_BLOCKED: begin
            // Stage 2 waits for the previous result to leave
            if (!held[e]) begin
              phase[e] <= ENG_REST;
              timer[e] <= (stages(comp_frm[e].log2n) - 1) * ((1 << comp_frm[e].log2n) / 8 + gap[e]);
            end
          end
          default: begin
            if (timer[e] > 1) begin
              timer[e] <= timer[e] - 1;
            end else begin
              phase[e] <= ENG_IDLE;
              done_pulse[e] <= 1'b1;
              held[e] <= 1'b1;
              held_frm[e] <= comp_frm[e];
              held_ch[e] <= comp_ch[e];
              held_stalls[e] <= 0;
              rows_left[e] <= (1 << comp_frm[e].log2n) / 8;
              row_timer[e] <= comp_frm[e].raw ? 4 : 1;
            end
          end
        endcase
      end
    end
  end

  // Frame source: periodic channels when due, else random channels
  always @(posedge clk) begin
    if (!unit_rst_n && !reset_pushes && !first_push) begin
      frm_valid <= 1'b0;
      frm_desc  <= '0;
    end else begin
      int          ch;
      frame_desc_t d;
      frm_valid <= 1'b0;
      ch = -1;
      if (first_push) begin
        ch = 0;
        first_push = 1'b0;
        first_seq = next_seq[0];
      end else if (dip_now) begin
        ch = 0;
        dip_now = 1'b0;
        pre_now[0] = dip_pre;
      end else if (dip_backlog != 0) begin
        ch = 0;
        dip_backlog--;
      end else if (directed_q.size() != 0) begin
        ch = int'(directed_q[0].ch);
      end else if (pushing) begin
        for (int c = NUM_CH - 1; c >= 0; c--) begin
          if (period_push[c] != 0 && cycle >= due_at[c]) ch = c;
        end
        if (ch >= 0) begin
          due_at[ch] = cycle + period_push[ch] + (jitter ? $urandom % (period_push[ch] / 8 + 1) : 0);
        end else begin
          int unsigned c;
          c = $urandom % NUM_CH;
          if (period_push[c] == 0 && ($urandom % 1000) < push_permille[c]) ch = int'(c);
        end
      end
      if (ch >= 0) begin
        if (arm_toggles[ch] && ($urandom % 40) == 0) begin
          arm_now[ch] = !arm_now[ch];
          pre_now[ch] = 64 + $urandom % 4000;
        end
        d = '0;
        d.ch = CH_W'(ch);
        d.seq = next_seq[ch];
        d.ts = {$urandom, $urandom};
        d.start_cnt = next_cnt[ch];
        d.start_off = FS_SADDR_W'($urandom);
        d.cfg.log2n = LOG2N_W'(pick_log2n(ch, next_seq[ch]));
        d.cfg.out_raw = raw_always[ch] || (raw_allowed[ch] && !arm_now[ch] && ($urandom % 8 == 0));
        // Every fifth trace frame carries a restart, as the intake gives it
        d.restart = !d.cfg.out_raw && (next_seq[ch] % 5 == 0);
        if (directed_q.size() != 0 && int'(directed_q[0].ch) == ch) begin
          d.cfg.out_raw = directed_q[0].raw;
          d.restart = directed_q[0].restart;
          void'(directed_q.pop_front());
        end
        d.cfg.hop = HOP_W'(hop[ch]);
        d.cfg.arm = arm_now[ch];
        d.cfg.pre = 15'(pre_now[ch]);
        frm_valid <= 1'b1;
        frm_desc  <= d;
        next_seq[ch] = next_seq[ch] + 1;
        next_cnt[ch] = next_cnt[ch] + hop[ch];
      end

      // Push the dip frame one edge after an accept, in the cycle the next head is read
      if (dip_wait) begin
        for (int e = 0; e < NUM_ENG; e++) begin
          if (disp_valid[e] && disp_ready[e] && disp_desc[e].ch == '0) begin
            dip_wait = 1'b0;
            dip_now  = 1'b1;
          end
        end
      end
    end
  end

  // Enable changes
  always @(posedge clk) begin
    if (unit_rst_n && flipping && ($urandom % 3000) == 0) begin
      int unsigned ch;
      ch = $urandom % NUM_CH;
      enable[ch] <= 1'b0;
      fork
        begin
          automatic int unsigned c = ch;
          repeat (20 + $urandom % 200) @(posedge clk);
          enable[c] <= 1'b1;
        end
      join_none
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED sched: watchdog at cycle %0d in %s", cycle, phase_name);
      $finish;
    end
  end

  function automatic bit all_idle();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (queue_m[ch].size() != 0 || live_disp[ch].size() != 0) return 1'b0;
      if (decide_q[ch].size() != 0) return 1'b0;
    end
    for (int e = 0; e < NUM_ENG; e++) begin
      if (phase[e] != ENG_IDLE || held[e]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Stop pushing and wait for every frame to leave
  task automatic drain(string name);
    pushing = 1'b0;
    phase_name = name;
    $display("sched: %s, cycle %0d", name, cycle);
    repeat (300) @(posedge clk);
    while (!all_idle()) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  // Set a reserved channel of fixed size arriving at its period
  task automatic reserve(int ch, int log2n, int unsigned period, int unsigned extra,
                         int unsigned push_period);
    fixed_log2n[ch] = log2n;
    mix_log2n[ch] = log2n;
    raw_allowed[ch] = 1'b0;
    resv_cfg[ch].frames = RESV_W'((WINDOW + period - 1) / period + extra);
    resv_cfg[ch].period = PERIOD_W'(period);
    resv_cfg[ch].quantum = 16'd512;
    period_push[ch] = push_period;
    due_at[ch] = cycle + $urandom % period;
  endtask

  // Clear the phase counters
  task automatic start_phase(string name);
    phase_name = name;
    $display("sched: %s, cycle %0d", name, cycle);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      phase_dispatched[ch] = 0;
      phase_drops[ch] = 0;
      served_cost[ch] = 0;
      resv_wait_max[ch] = 0;
    end
  endtask

  // Check that every push was dispatched or reported dropped exactly once
  task automatic check_conservation();
    total_push = 0;
    total_disp = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      total_push += pushes[ch];
      total_disp += dispatched[ch];
      if (seen_drops[ch] != expect_drops[ch]) begin
        fail($sformatf(
             "channel %0d: %0d drops counted, %0d expected", ch, seen_drops[ch], expect_drops[ch]));
      end
      if (dispatched[ch] + expect_drops[ch] != pushes[ch]) begin
        fail($sformatf(
             "channel %0d: %0d pushed, %0d dispatched, %0d dropped",
             ch,
             pushes[ch],
             dispatched[ch],
             expect_drops[ch]
             ));
      end
      if (seen_queued[ch] != accepted[ch]) begin
        fail($sformatf(
             "channel %0d: %0d frame_queued events for %0d accepted pushes",
             ch,
             seen_queued[ch],
             accepted[ch]
             ));
      end
      if (busy[ch]) fail($sformatf("channel %0d: busy after the drain", ch));
      $display("sched: channel %0d pushed %0d dispatched %0d dropped %0d", ch, pushes[ch],
               dispatched[ch], expect_drops[ch]);
    end

  endtask

  // Clear the scoreboard for a reset
  task automatic reset_model();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      restart_owed_m[ch] = 1'b0;
      queue_m[ch].delete();
      live_disp[ch].delete();
      decide_q[ch].delete();
      unloaded[ch].delete();
      done_at[ch].delete();
      stall_of[ch].delete();
      pushes[ch] = 0;
      expect_drops[ch] = 0;
      seen_drops[ch] = 0;
      seen_queued[ch] = 0;
      accepted[ch] = 0;
      dispatched[ch] = 0;
      disp_count[ch] = 0;
      unload_mark[ch] = 0;
      credit_m[ch] = 0;
      grant_m[ch] = 0;
      taken_m[ch] = 0;
      enable_m[ch] = 1'b0;
      frames_m[ch] = 0;
      credit_event_at[ch] = 0;
      last_dl_valid[ch] = 1'b0;
      dip_floor_valid[ch] = 1'b0;
      count_top_m[ch] = 1'b0;
      count_wrapped_m[ch] = 1'b0;
      busy_need_last[ch] = 1'b0;
      empty_run[ch] = 0;
      for (int k = 0; k < 4; k++) recent_valid[ch][k] = 1'b0;
    end
    for (int e = 0; e < NUM_ENG; e++) begin
      hold_m[e] = 1'b0;
      release_at[e] = 0;
    end
    pushed_last = 1'b0;
    queued_last = 1'b0;
    spent_m = 1'b0;
  endtask

  // Raise PRE on an armed channel with a backlog, the dip frame meeting a head refill
  task automatic dip_phase();
    start_phase("dip phase, PRE raised on an armed channel with a backlog");
    for (int ch = 0; ch < NUM_CH; ch++) begin
      push_permille[ch] = 0;
      arm_toggles[ch]   = 1'b0;
    end
    hop[0] = 64;
    fixed_log2n[0] = 6;
    raw_allowed[0] = 1'b0;
    arm_now[0] = 1'b1;
    for (int round = 0; round < DIP_ROUNDS; round++) begin
      // Make the dip point older than every frame queued or dispatched before it
      pre_now[0] = 128 + 64 * round;
      dip_pre = pre_now[0] + (RQ_DEPTH + 8) * hop[0];
      $display("sched: round %0d, %0d frames with PRE %0d, then PRE %0d", round, 8 + 4 * round,
               pre_now[0], dip_pre);
      dip_backlog = 8 + 4 * round;
      while (dip_backlog != 0) @(posedge clk);
      dip_wait = 1'b1;
      while (dip_wait || dip_now) @(posedge clk);
      drain("dip phase drain");
    end
  endtask

  // Push one frame of the restart case and wait until it has left the source
  task automatic push_directed(int unsigned ch, bit raw, bit restart);
    directed_q.push_back('{ch: ch, raw: raw, restart: restart});
    while (directed_q.size() != 0) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  task automatic wait_full(int unsigned ch);
    while (queue_m[ch].size() < RQ_DEPTH) push_directed(ch, 1'b0, 1'b0);
  endtask

  task automatic wait_room(int unsigned ch);
    while (queue_m[ch].size() >= RQ_DEPTH) @(posedge clk);
  endtask

  // Restarts dropped at a full queue: given to the next stored trace frame, kept over a stored
  // raw frame, and cleared by a disable, whose enable restarts the trace anyway
  task automatic restart_phase();
    start_phase("restart phase, restarts dropped at a full queue");
    clear_channels();
    fixed_log2n[2] = 11;
    mix_log2n[2] = 11;
    for (int round = 0; round < 8; round++) begin
      $display("sched: round %0d of the restart case, cycle %0d", round, cycle);
      wait_full(2);
      push_directed(2, 1'b0, 1'b1);
      case (round % 4)
        0: begin
          wait_room(2);
          push_directed(2, 1'b0, 1'b0);
        end
        1: begin
          wait_room(2);
          push_directed(2, 1'b1, 1'b0);
          wait_room(2);
          push_directed(2, 1'b0, 1'b0);
        end
        2: begin
          enable[2] <= 1'b0;
          repeat (4) @(posedge clk);
          enable[2] <= 1'b1;
          repeat (4) @(posedge clk);
          push_directed(2, 1'b0, 1'b0);
        end
        default: begin
          push_directed(2, 1'b1, 1'b0);
          push_directed(2, 1'b0, 1'b1);
          wait_room(2);
          push_directed(2, 1'b0, 1'b0);
        end
      endcase
      drain("restart phase drain");
    end
    $display("sched: %0d restarts lost at a full queue, %0d dispatched with a later frame,", restarts_lost,
             restarts_given);
    $display("sched:   %0d owed over a stored raw frame, %0d cleared by a disable, %0d checked",
             restarts_over_raw, restarts_cleared, restart_checks);
    if (restarts_lost < 8 || restarts_given < 4 || restarts_over_raw < 2 || restarts_cleared < 2)
      fail("the restart case did not reach every kind of lost restart");
  endtask

  // Clear every channel's traffic and settings
  task automatic clear_channels();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      push_permille[ch] = 0;
      period_push[ch] = 0;
      arm_toggles[ch] = 1'b0;
      arm_now[ch] = 1'b0;
      raw_allowed[ch] = 1'b0;
      raw_always[ch] = 1'b0;
      counted[ch] = 1'b0;
      resv_cfg[ch] = '0;
      fixed_log2n[ch] = 9;
      mix_log2n[ch] = 9;
    end
  endtask

  // Set an unreserved channel of fixed size in overload
  task automatic backlog(int ch, int log2n, int unsigned quantum);
    fixed_log2n[ch] = log2n;
    mix_log2n[ch] = log2n;
    resv_cfg[ch].quantum = QUANTUM_W'(quantum);
    push_permille[ch] = 1000;
    counted[ch] = 1'b1;
  endtask

  // Arm the wait bounds of the counted unreserved channels and the deficit banks
  task automatic check_mix(logic [NUM_CH-1:0] free_set);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      free_cycles[ch] = WAIT_W'(free_bound_of_ch[ch]);
      free_phase_max[ch] = 0;
      free_checked[ch] = free_set[ch];
      bank_checked[ch] = counted[ch];
    end
    free_check <= stall_mode ? '0 : free_set;
  endtask

  // Share of two channels' engine cycles in permille of the ratio of their quanta
  function automatic longint share_permille(longint base, longint other, int unsigned ratio);
    if (base == 0) return 0;
    return other * 1000 / (base * ratio);
  endfunction

  // A 64-point channel held by its own frames beside channels of quanta 1:3 and a reserved channel
  task automatic held_phase();
    longint      late_base  [NUM_CH];
    longint      all_share;
    longint      late_share;
    int unsigned held_adds;
    int unsigned adds;
    start_phase("held case, a 64-point channel held by its own frames beside quanta 1:3");
    clear_channels();
    share_nmin = 6;
    reserve(0, 10, 4096, margin, 4096);
    counted[0] = 1'b1;
    backlog(1, 6, held_quantum);
    backlog(2, 10, 1024);
    backlog(3, 12, 3072);
    compute_bounds();
    enable <= '0;
    repeat (4) @(posedge clk);
    enable <= 8'h0F;
    @(posedge clk);
    resv_checked[0] = 1'b1;
    bound_cycles[0] = WAIT_W'(bound_of_ch[0]);
    bound_check <= stall_mode ? '0 : 8'h01;
    check_mix(8'h0E);
    start_phase("held case, a 64-point channel held by its own frames beside quanta 1:3");
    due_at[0] = cycle + $urandom % resv_cfg[0].period;
    pushing = 1'b1;

    // Count the additions of quanta that found a channel with a deficit held
    held_adds = 0;
    adds = 0;
    fork
      begin
        forever begin
          @(posedge clk);
          if (dut.u_drr.jump_r) begin
            adds++;
            for (int ch = 1; ch < 4; ch++) begin
              if (dut.drr_head[ch] && !(dut.ready_head[ch] && dut.order_ok[ch]) && $signed(
                      dut.u_drr.deficit_r[ch]
                  ) >= 0) begin
                held_adds++;
                break;
              end
            end
          end
        end
      end
    join_none
    for (int quarter = 1; quarter <= 4; quarter++) begin
      repeat (held_windows * WINDOW / 4) @(posedge clk);
      $display("sched: quarter %0d, engine cycles %0d %0d %0d, frames %0d %0d %0d", quarter,
               served_cost[1], served_cost[2], served_cost[3], phase_dispatched[1],
               phase_dispatched[2], phase_dispatched[3]);
      if (quarter == 3) for (int ch = 0; ch < NUM_CH; ch++) late_base[ch] = served_cost[ch];
    end
    disable fork;
    pushing = 1'b0;
    bound_check <= '0;
    free_check  <= '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      free_checked[ch] = 1'b0;
      bank_checked[ch] = 1'b0;
    end
    resv_checked[0] = 1'b0;

    // Shares of the two larger channels over the run and over its last quarter
    all_share = share_permille(served_cost[2], served_cost[3], 3);
    late_share = share_permille(served_cost[2] - late_base[2], served_cost[3] - late_base[3], 3);
    $display(
        "RESULT sched_held_share %0d permille of 1:3 over %0d frames of 1024 points (target 950 to 1050)",
        all_share, phase_dispatched[2]);
    $display(
        "RESULT sched_held_share_last %0d permille of 1:3 in the last quarter (target 950 to 1050)",
        late_share);
    if (all_share < 950 || all_share > 1050) fail("1:3 share missed over the run");
    if (late_share < 950 || late_share > 1050) fail("1:3 share missed in the last quarter");
    $display("RESULT sched_held_resv_wait_ch0 %0d cycles (target <= %0d)", resv_wait_max[0],
             bound_of_ch[0]);
    for (int ch = 1; ch < 4; ch++) begin
      $display("RESULT sched_held_free_wait_ch%0d %0d cycles (target <= %0d)", ch,
               free_phase_max[ch], free_bound_of_ch[ch]);
      $display(
          "sched: channel %0d QUANTUM %0d, %0d engine cycles in %0d frames, deficit %0d to %0d", ch,
          quantum_of(ch), served_cost[ch], phase_dispatched[ch], deficit_min[ch], deficit_max[ch]);
    end
    $display("sched: %0d additions of quanta, %0d of them with a held channel holding a deficit",
             adds, held_adds);
    if (phase_dispatched[2] < 640) begin
      fail($sformatf("%0d frames of 1024 points, fewer than 640", phase_dispatched[2]));
    end
    if (held_adds == 0) fail("no addition of quanta found a held channel with a deficit");
    if (phase_drops[0] != 0) fail("reserved channel 0 lost frames");
  endtask

  // An armed channel held for long stretches by late decisions beside channels of quanta 1:2
  task automatic long_hold_phase();
    longint share;
    start_phase("long hold, an armed channel waiting for late decisions beside quanta 1:2");
    clear_channels();
    share_nmin = 6;
    backlog(0, 8, 2048);
    arm_now[0] = 1'b1;
    pre_now[0] = 700;
    backlog(4, 9, 1024);
    backlog(5, 9, 2048);
    backlog(6, 6, 512);
    compute_bounds();
    enable <= '0;
    repeat (4) @(posedge clk);
    enable <= 8'h71;
    @(posedge clk);
    check_mix(8'h70);
    start_phase("long hold, an armed channel waiting for late decisions beside quanta 1:2");
    decide_lat_max = 5000;
    held_banked = 0;
    pushing = 1'b1;
    repeat (held_windows * WINDOW / 4) @(posedge clk);
    pushing = 1'b0;
    free_check <= '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      free_checked[ch] = 1'b0;
      bank_checked[ch] = 1'b0;
    end
    share = share_permille(served_cost[4], served_cost[5], 2);
    $display(
        "RESULT sched_hold_share %0d permille of 1:2 between channels 4 and 5 (target 950 to 1050)",
        share);
    if (share < 950 || share > 1050) fail("1:2 share missed beside the held channel");
    $display("RESULT sched_hold_bank_ch0 %0d cycles of deficit at most (target <= %0d)",
             deficit_max[0], bank_of[0]);
    for (int ch = 4; ch < 7; ch++) begin
      $display("RESULT sched_hold_free_wait_ch%0d %0d cycles (target <= %0d)", ch,
               free_phase_max[ch], free_bound_of_ch[ch]);
    end
    for (int ch = 0; ch < 7; ch++) begin
      if (!counted[ch]) continue;
      $display(
          "sched: channel %0d QUANTUM %0d, %0d engine cycles in %0d frames, deficit %0d to %0d", ch,
          quantum_of(ch), served_cost[ch], phase_dispatched[ch], deficit_min[ch], deficit_max[ch]);
    end
    $display("sched: %0d cycles with a held channel banking more than its quantum, %0d armed waits",
             held_banked, armed_blocked);
    if (armed_blocked == 0) fail("the armed channel never waited for room in its armed list");
    if (held_banked == 0) fail("no held channel banked more than its quantum");
    decide_lat_max = 64;
  endtask

  initial begin
    longint mean;
    longint share_min;
    longint share_max;
    void'($value$plusargs("cycles=%d", cycles_run));
    void'($value$plusargs("windows=%d", windows_run));
    void'($value$plusargs("margin=%d", margin));
    void'($value$plusargs("jitter=%d", jitter));
    void'($value$plusargs("wrap=%d", wrap_mode));
    void'($value$plusargs("quantum=%d", drr_quantum));
    void'($value$plusargs("weighted=%d", weighted));
    void'($value$plusargs("raw_background=%d", raw_background));
    void'($value$plusargs("raw_log2n=%d", raw_log2n));
    void'($value$plusargs("stall=%d", stall_mode));
    void'($value$plusargs("hist_share=%d", hist_share));
    void'($value$plusargs("dip=%d", dip_mode));
    void'($value$plusargs("held=%d", held_mode));
    void'($value$plusargs("held_quantum=%d", held_quantum));
    void'($value$plusargs("held_windows=%d", held_windows));
    void'($value$plusargs("long_hold=%d", long_hold_mode));
    void'($value$plusargs("restart=%d", restart_mode));
    enable = '0;
    resv_cfg = '0;
    bound_check = '0;
    bound_cycles = '0;
    free_check = '0;
    free_cycles = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      next_seq[ch] = 0;
      // Start near the wrap of the running count
      next_cnt[ch] = 32'hFFF0_0000 + ($urandom % 65536);
      hop[ch] = 64 << ($urandom % 5);
      unload_mark[ch] = 0;
      disp_count[ch] = 0;
      fixed_log2n[ch] = 0;
      raw_allowed[ch] = 1'b1;
      raw_always[ch] = 1'b0;
      arm_now[ch] = 1'b0;
      pre_now[ch] = 0;
      restart_owed_m[ch] = 1'b0;
      arm_toggles[ch] = (ch == 3 || ch == 6);
      period_push[ch] = 0;
      due_at[ch] = 0;
      credit_m[ch] = 0;
      grant_m[ch] = 0;
      taken_m[ch] = 0;
      enable_m[ch] = 1'b0;
      frames_m[ch] = 0;
      credit_event_at[ch] = 0;
      last_dl_valid[ch] = 1'b0;
      resv_checked[ch] = 1'b0;
      resv_since[ch] = 0;
      dip_floor_valid[ch] = 1'b0;
      last_point[ch] = 0;
      window_takes[ch] = 0;
    end
    pushed_last = 1'b0;
    queued_last = 1'b0;
    pushed_last_ch = 0;
    $display(
        "sched: %0d cycles per phase, %0d windows per reserved phase, stall mode %0d, histogram share %0d",
        cycles_run, windows_run, stall_mode, hist_share);
    repeat (5) @(posedge clk);
    rst_n  <= 1'b1;
    enable <= '1;

    // Directed dip test alone with +dip=1
    if (dip_mode) begin
      dip_phase();
      check_conservation();
      if (dip_refills != DIP_ROUNDS) begin
        fail($sformatf(
             "%0d of %0d dip frames pushed while a head was read with frames behind it",
             dip_refills,
             DIP_ROUNDS
             ));
      end
      $display("sched: %0d dips, %0d met a head refill, %0d hold checks, %0d exact", dips,
               dip_refills, hold_checks, hold_exact);
      if (errors == 0) begin
        $display("TEST PASSED sched: %0d frames, %0d cycles", total_push, cycle);
      end else begin
        $display("TEST FAILED sched: %0d errors", errors);
      end
      $finish;
    end

    // Directed restart case alone with +restart=1
    if (restart_mode != 0) begin
      restart_phase();
      check_conservation();
      if (errors == 0) begin
        $display("TEST PASSED sched: %0d frames, %0d cycles", total_push, cycle);
      end else begin
        $display("TEST FAILED sched: %0d errors", errors);
      end
      $finish;
    end

    // Directed round-robin cases alone with +held=1 or +long_hold=1
    if (held_mode || long_hold_mode) begin
      if (held_mode) held_phase();
      else long_hold_phase();
      drain("drain after the round-robin case");
      check_conservation();
      $display("sched: %0d round-robin charges checked, %0d of them of raw frames", charge_checks,
               raw_charge_checks);
      $display("sched: %0d deficit checks, %0d of them against the bank of a fixed mix",
               deficit_checks, bank_checks);
      if (errors == 0) begin
        $display("TEST PASSED sched: %0d frames, %0d cycles", total_push, cycle);
      end else begin
        $display("TEST FAILED sched: %0d errors", errors);
      end
      $finish;
    end

    start_phase("phase 1, moderate load without reservations");
    for (int ch = 0; ch < NUM_CH; ch++) push_permille[ch] = 2;
    pushing = 1'b1;
    repeat (cycles_run) @(posedge clk);

    start_phase("phase 2, overload with full queues");
    for (int ch = 0; ch < NUM_CH; ch++) push_permille[ch] = 40;
    repeat (cycles_run / 2) @(posedge clk);

    start_phase("phase 3, enables toggled under load");
    for (int ch = 0; ch < NUM_CH; ch++) push_permille[ch] = 10;
    flipping = 1'b1;
    repeat (cycles_run) @(posedge clk);
    flipping = 1'b0;

    start_phase("phase 4, push into disabled channels");
    enable <= 8'b0101_0101;
    repeat (cycles_run / 8) @(posedge clk);
    enable <= '1;
    drain("drain before reservations");

    // Four reserved channels with a margin of two frames, four unreserved channels
    start_phase("phase 5, reserved channels under unreserved overload");
    for (int ch = 0; ch < NUM_CH; ch++) begin
      counted[ch] = 1'b1;
      arm_toggles[ch] = 1'b0;
      arm_now[ch] = 1'b0;
    end

    // Let the 24-bit time come close to its wrap first, so that deadlines wrap
    if (wrap_mode) begin
      $display("sched: waiting for the time to near its wrap, cycle %0d", cycle);
      while (dut.now_r < 24'hFD_0000) @(posedge clk);
    end

    // Clear the debts of the earlier mix, then enable the reserved channels inside a window
    enable <= '0;
    repeat (4) @(posedge clk);
    enable <= 8'hF0;
    while (dut.now_r[15:0] != 16'h3000 + 16'($urandom % 4096)) @(posedge clk);
    reserve(0, 10, 4096, margin, 4096);
    reserve(1, 8, 2048, margin, 2048);
    reserve(2, 12, 16384, margin, 16384);
    reserve(3, 6, 1024, margin, 1024);
    arm_now[3] = 1'b1;
    pre_now[3] = 1500;
    // The background is raw frames of 2048 points with +raw_background=1, or of 2^raw_log2n
    for (int ch = 4; ch < NUM_CH; ch++) begin
      fixed_log2n[ch] = raw_background ? raw_log2n : 9;
      mix_log2n[ch] = fixed_log2n[ch];
      raw_allowed[ch] = 1'b0;
      raw_always[ch] = raw_background;
      push_permille[ch] = 20;
      resv_cfg[ch] = '0;
      resv_cfg[ch].quantum = 16'd512;
    end
    compute_bounds();
    repeat (200) @(posedge clk);
    enable <= '1;
    @(posedge clk);
    $display("sched: reserved channels enabled at time %0d of their window, cycle %0d",
             dut.now_r[15:0], cycle);
    for (int ch = 0; ch < 4; ch++) due_at[ch] = cycle + $urandom % resv_cfg[ch].period;
    for (int ch = 0; ch < 4; ch++) begin
      resv_checked[ch] = 1'b1;
      mid_check[ch] = 1'b1;
      bound_cycles[ch] = WAIT_W'(bound_of_ch[ch]);
    end
    for (int ch = 4; ch < NUM_CH; ch++) begin
      free_cycles[ch] = WAIT_W'(free_bound_of_ch[ch]);
      free_phase_max[ch] = 0;
    end
    free_check <= stall_mode ? '0 : 8'hF0;
    for (int ch = 0; ch < NUM_CH; ch++) free_checked[ch] = (ch >= 4);
    for (int ch = 0; ch < NUM_CH; ch++) bank_checked[ch] = 1'b1;
    bound_check <= stall_mode ? '0 : 8'h0F;
    pushing = 1'b1;
    repeat (windows_run * WINDOW) @(posedge clk);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (ch < 4) begin
        $display("RESULT sched_resv_wait_ch%0d %0d cycles (target <= %0d)", ch, resv_wait_max[ch],
                 bound_of_ch[ch]);
      end
      if (ch < 4 && phase_drops[ch] != 0) fail($sformatf("reserved channel %0d lost frames", ch));
      if (ch >= 4 && phase_dispatched[ch] == 0) fail($sformatf("channel %0d got no service", ch));
      $display("sched: channel %0d dispatched %0d dropped %0d", ch, phase_dispatched[ch],
               phase_drops[ch]);
    end

    // Channel 1 sends twice its reservation and must lose only its own frames
    start_phase("phase 6, one channel arriving twice as fast as its reservation");
    bound_check <= stall_mode ? '0 : 8'h0D;
    resv_checked[1] = 1'b0;
    period_push[1] = resv_cfg[1].period / 2;
    oversend[1] = 1'b1;
    for (int ch = 0; ch < NUM_CH; ch++) free_phase5_bound[ch] = free_bound_of_ch[ch];
    compute_bounds();
    for (int ch = 4; ch < NUM_CH; ch++) free_cycles[ch] = WAIT_W'(free_bound_of_ch[ch]);
    count_windows = 1'b1;
    window_started_at = cycle + WINDOW;
    repeat (windows_run * WINDOW) @(posedge clk);
    count_windows = 1'b0;
    bound_check <= '0;
    free_check  <= '0;
    for (int ch = 0; ch < NUM_CH; ch++) free_checked[ch] = 1'b0;
    for (int ch = 0; ch < NUM_CH; ch++) bank_checked[ch] = 1'b0;
    for (int ch = 0; ch < 4; ch++) resv_checked[ch] = 1'b0;
    oversend[1] = 1'b0;
    for (int ch = 4; ch < NUM_CH; ch++) begin
      $display(
          "RESULT sched_free_wait_ch%0d %0d cycles in phases 5 and 6 (target <= %0d, %0d in phase 5)",
          ch, free_phase_max[ch], free_bound_of_ch[ch], free_phase5_bound[ch]);
    end
    if (mid_resv != 4) fail($sformatf("%0d of 4 channels enabled mid-window checked", mid_resv));
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (ch != 1 && ch < 4) begin
        $display("RESULT sched_oversend_wait_ch%0d %0d cycles (target <= %0d)", ch,
                 resv_wait_max[ch], bound_of_ch[ch]);
        if (phase_drops[ch] != 0) fail($sformatf("reserved channel %0d lost frames", ch));
      end
      $display("sched: channel %0d dispatched %0d dropped %0d", ch, phase_dispatched[ch],
               phase_drops[ch]);
    end
    if (full_windows == 0) fail("no full window was counted");
    drain("drain before the round robin share");

    // Trace and raw frames of one size on four unreserved channels, shared by their quanta
    start_phase("phase 7, round robin share of backlogged channels");
    for (int ch = 0; ch < NUM_CH; ch++) begin
      resv_cfg[ch] = '0;
      // Channels 5 and 7 get twice the quantum with +weighted=1
      weight[ch] = (weighted && ch % 2 == 1) ? 2 : 1;
      resv_cfg[ch].quantum = QUANTUM_W'(drr_quantum * weight[ch]);
      period_push[ch] = 0;
      push_permille[ch] = (ch >= 4) ? 100 : 0;
      counted[ch] = (ch >= 4);
    end
    enable <= '0;
    repeat (4) @(posedge clk);
    enable <= 8'hF0;
    for (int ch = 4; ch < NUM_CH; ch++) begin
      fixed_log2n[ch] = 9;
      mix_log2n[ch]   = 9;
      raw_allowed[ch] = 1'b0;
      raw_always[ch]  = 1'b0;
    end
    // Raw frames on channels 6 and 7 only, a charged cost 1.44 times that of a trace frame
    raw_always[6] = 1'b1;
    raw_always[7] = 1'b1;
    compute_bounds();
    repeat (100) @(posedge clk);
    start_phase("phase 7, round robin share of backlogged channels");
    for (int ch = 4; ch < NUM_CH; ch++) begin
      free_cycles[ch] = WAIT_W'(free_bound_of_ch[ch]);
      free_phase_max[ch] = 0;
    end
    free_check <= stall_mode ? '0 : 8'hF0;
    for (int ch = 0; ch < NUM_CH; ch++) free_checked[ch] = (ch >= 4);
    for (int ch = 0; ch < NUM_CH; ch++) bank_checked[ch] = (ch >= 4);
    pushing = 1'b1;
    repeat (cycles_run) @(posedge clk);
    free_check <= '0;
    for (int ch = 0; ch < NUM_CH; ch++) free_checked[ch] = 1'b0;
    for (int ch = 0; ch < NUM_CH; ch++) bank_checked[ch] = 1'b0;
    for (int ch = 4; ch < NUM_CH; ch++) begin
      $display("RESULT sched_free_wait_ch%0d %0d cycles in phase 7 (target <= %0d)", ch,
               free_phase_max[ch], free_bound_of_ch[ch]);
    end
    // Compare the engine cycles served per quantum
    mean = 0;
    for (int ch = 4; ch < NUM_CH; ch++) begin
      served_norm[ch] = served_cost[ch] * 2 / weight[ch];
      mean += served_norm[ch];
    end
    mean = mean / 4;
    share_min = served_norm[4];
    share_max = served_norm[4];
    for (int ch = 5; ch < NUM_CH; ch++) begin
      if (served_norm[ch] < share_min) share_min = served_norm[ch];
      if (served_norm[ch] > share_max) share_max = served_norm[ch];
    end
    for (int ch = 4; ch < NUM_CH; ch++) begin
      $display("sched: channel %0d served %0d engine cycles in %0d frames, QUANTUM %0d", ch,
               served_cost[ch], phase_dispatched[ch], resv_cfg[ch].quantum);
      if (served_norm[ch] * 10 < mean * 9 || served_norm[ch] * 10 > mean * 11) begin
        fail($sformatf(
             "channel %0d served %0d engine cycles per two quanta, mean %0d",
             ch,
             served_norm[ch],
             mean
             ));
      end
    end
    $display(
        "RESULT sched_drr_share %0d to %0d permille of the mean per quantum (target 900 to 1100)",
        share_min * 1000 / (mean == 0 ? 1 : mean), share_max * 1000 / (mean == 0 ? 1 : mean));
    enable <= '1;
    drain("drain before late decisions");

    // Decisions later than the trigger's bound fill the scheduler's armed list
    start_phase("phase 8, one armed channel with late decisions");
    for (int ch = 0; ch < NUM_CH; ch++) push_permille[ch] = 0;
    push_permille[0] = 50;
    raw_always[6] = 1'b0;
    raw_always[7] = 1'b0;
    fixed_log2n[0] = 8;
    raw_allowed[0] = 1'b0;
    arm_now[0] = 1'b1;
    pre_now[0] = 700;
    decide_lat_max = 5000;
    pushing = 1'b1;
    repeat (cycles_run / 4) @(posedge clk);
    $display("sched: channel 0 dispatched %0d, armed head waited for room %0d cycles",
             phase_dispatched[0], armed_blocked);
    drain("final drain");
    decide_lat_max = 64;

    check_conservation();

    // Backlog one channel with raw 4096-point frames, so that each successor is picked while
    // its predecessor still computes and then races the predecessor's stalled unload
    if (stall_mode) begin
      int unsigned early_before;
      start_phase("early-finish phase, raw 4096-point frames of one channel backlogged");
      early_before = early_frames;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        push_permille[ch] = 0;
        arm_now[ch] = 1'b0;
      end
      push_permille[0] = 50;
      fixed_log2n[0] = 12;
      raw_always[0] = 1'b1;
      pushing = 1'b1;
      repeat (cycles_run / 2) @(posedge clk);
      drain("drain after the early-finish phase");
      raw_always[0] = 1'b0;
      early_phase_frames = early_frames - early_before;
      $display("sched: %0d frames of channel 0 dispatched, %0d finished before their predecessor unloaded",
               phase_dispatched[0], early_phase_frames);
      if (early_phase_frames < EARLY_FRAMES_MIN)
        fail($sformatf("only %0d frames finished early in the early-finish phase", early_phase_frames));
      check_conservation();
    end

    // Reset in mid-traffic, then a push in the first cycle after it
    start_phase("phase 9, reset under load");
    for (int ch = 0; ch < NUM_CH; ch++) begin
      push_permille[ch] = 10;
      fixed_log2n[ch] = 0;
      raw_allowed[ch] = 1'b1;
      arm_now[ch] = (ch == 3);
      pre_now[ch] = 300;
    end
    pushing = 1'b1;
    repeat (cycles_run / 8) @(posedge clk);
    if (all_idle()) fail("the reset found no frame in flight");
    reset_pushes = 1'b1;
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    #1;
    if (disp_valid != '0) fail("offer to an engine in reset");
    reset_model();
    resets++;
    @(posedge clk);
    rst_n <= 1'b1;
    reset_pushes = 1'b0;
    @(posedge clk);
    #1;
    first_push = 1'b1;
    repeat (2) @(posedge clk);
    #1;
    if (first_push) fail("no push in the first cycle after the reset");
    if (queue_m[0].size() == 0 || queue_m[0][0].seq != first_seq) begin
      fail("push in the first cycle after the reset not taken");
    end
    repeat (cycles_run / 8) @(posedge clk);
    drain("drain after the reset");
    check_conservation();
    if (dispatched[0] == 0) fail("channel 0 dispatched nothing after the reset");

    // Coverage of the cases that the checks need
    if (full_drops == 0) fail("no queue-full drop happened");
    if (flush_drops == 0) fail("no frame was dropped by a disable");
    if (disabled_drops == 0) fail("no push reached a disabled channel");
    if (resv_dispatches == 0) fail("no reserved dispatch happened");
    if (edf_checks == 0) fail("no deadline order was checked");
    if (dips == 0) fail("no frame was pushed with an older hold point than the one before");
    if (armed_blocked == 0) fail("no armed head waited for room in the armed list");
    if (idle_checks == 0) fail("no idle engine was checked");
    if (unload_takes == 0) fail("no round-robin frame was taken into an unload");
    if (turn_checks == 0) fail("no round-robin turn was checked");
    if (wrap_mode && wrapped_deadlines == 0) fail("no reserved dispatch had a wrapped deadline");
    if (stall_mode && early_frames == 0) fail("no frame finished before its predecessor unloaded");
    if (charge_checks == 0) fail("no round-robin charge was checked");
    if (hist_share && raw_charge_checks == 0)
      fail("no charge of a raw frame was checked with the histogram share on");
    $display("sched: %0d round-robin charges checked, %0d of them of raw frames", charge_checks,
             raw_charge_checks);

    $display(
        "sched: %0d frames pushed, %0d dispatched, %0d full drops, %0d flushed, %0d to disabled",
        total_push, total_disp, full_drops, flush_drops, disabled_drops);
    $display("sched: %0d hold checks, %0d exact, %0d dips, %0d busy checks", hold_checks,
             hold_exact, dips, busy_checks);
    $display("sched: %0d cycles of armed heads waiting for room, %0d wrapped deadlines",
             armed_blocked, wrapped_deadlines);
    $display("sched: %0d engine-cycles idle checked against waiting heads", idle_checks);
    $display("sched: %0d reserved dispatches, %0d class checks, %0d deadline order checks",
             resv_dispatches, class_checks, edf_checks);
    $display("sched: %0d round-robin frames taken into an unload", unload_takes);
    $display(
        "sched: %0d round-robin turns checked, %0d of them in debt, %0d after a reset unchecked",
        turn_checks, turn_debt_checks, turn_skips);
    $display("sched: longest unreserved head wait of all phases %0d cycles", free_wait_max);
    if (stall_mode) begin
      $display(
          "RESULT sched_early_finish_max %0d cycles over %0d frames (target <= stalls of the predecessor's unload, excess %0d)",
          early_max, early_frames, early_excess_max);
    end
    if (errors == 0) begin
      $display("TEST PASSED sched: %0d frames, %0d cycles", total_push, cycle);
    end else begin
      $display("TEST FAILED sched: %0d errors", errors);
    end
    $finish;
  end

  // Hold assertions off for the first clocks of the power-up reset. The unit's registered
  // reset distribution starts from a random value, so before the port reset reaches it an
  // assertion sees the unit's random state.
  initial begin
    $assertoff;
    repeat (4) @(posedge clk);
    $asserton;
  end

endmodule
