// Frame scheduler testbench

module tb_sched;
  import hth_pkg::*;

  localparam int unsigned WATCHDOG = 2_000_000;
  localparam int unsigned STARVE_LIMIT = 4096;
  localparam int unsigned MAX_UNLOAD = 2048;

  // Frame record kept by the scoreboard
  typedef struct {
    int unsigned seq;
    int unsigned start_cnt;
    int unsigned log2n;
    bit          raw;
    int unsigned disp_idx;
  } frame_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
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

  hth_sched dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_enable    (enable),
      .i_resv_cfg  (resv_cfg),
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

  // Test settings
  int unsigned cycles_run = 120000;
  bit          stall_mode = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  // Stimulus state per channel
  int unsigned next_seq            [NUM_CH];
  int unsigned next_cnt            [NUM_CH];
  int unsigned hop                 [NUM_CH];
  int unsigned push_permille       [NUM_CH];
  bit          pushing = 1'b0;
  bit          flipping = 1'b0;

  // Scoreboard per channel
  frame_t      queue_m             [NUM_CH] [$];
  frame_t      live_disp           [NUM_CH] [$];
  int unsigned pushes              [NUM_CH];
  int unsigned expect_drops        [NUM_CH];
  int unsigned seen_drops          [NUM_CH];
  int unsigned seen_queued         [NUM_CH];
  int unsigned accepted            [NUM_CH];
  int unsigned dispatched          [NUM_CH];
  int unsigned full_drops = 0;
  int unsigned flush_drops = 0;
  int unsigned disabled_drops = 0;
  int unsigned disp_count          [NUM_CH];
  int unsigned unload_mark         [NUM_CH];
  bit          unloaded            [NUM_CH] [int unsigned];
  int unsigned front_since         [NUM_CH];
  int unsigned max_wait = 0;
  int unsigned dr2_violations = 0;
  int unsigned rule_violations = 0;
  int unsigned hold_checks = 0;
  int unsigned hold_exact = 0;
  int unsigned empty_run           [NUM_CH];
  int unsigned recent_oldest       [NUM_CH] [4];
  bit          recent_valid        [NUM_CH] [4];
  bit          pushed_last;
  bit          queued_last;
  int unsigned pushed_last_ch;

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
  int unsigned               rows_left    [NUM_ENG];
  int unsigned               row_timer    [NUM_ENG];
  int unsigned               release_at   [NUM_ENG];
  frame_t                    hold_frm     [NUM_ENG];
  int unsigned               hold_ch_m    [NUM_ENG];
  bit                        hold_m       [NUM_ENG];

  function automatic int unsigned stages(int unsigned log2n);
    return (log2n + 1) / 2;
  endfunction

  function automatic int unsigned cost(int unsigned log2n);
    return stages(log2n) * ((1 << log2n) / 8 + STAGE_GAP_MAX) + FRAME_SETUP;
  endfunction

  function automatic int unsigned unload_cycles(int unsigned log2n, bit raw);
    return raw ? (1 << log2n) / 2 : (1 << log2n) / 8;
  endfunction

  // Exact cycles left of an engine's unload when it does not stall
  function automatic int unsigned unload_left(int unsigned e);
    if (!held[e]) return 0;
    return (rows_left[e] - 1) * (held_frm[e].raw ? 4 : 1) + row_timer[e];
  endfunction

  // Pick the frame size of a channel's next frame
  function automatic int unsigned pick_log2n(int unsigned ch, int unsigned seq);
    case (ch)
      0: return (seq % 2 == 0) ? 12 : 6;
      1: return 6;
      2: return 12;
      3: return 8 + (seq % 3);
      4: return 6 + ($urandom % 7);
      5: return 10;
      6: return (seq % 4 == 0) ? 11 : 7;
      default: return 9;
    endcase
  endfunction

  task automatic fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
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
      eng_stat[e].unload_rows_left = 10'(held[e] ? rows_left[e] : 0);
      eng_stat[e].s1_issued        = s1_pulse[e];
      eng_stat[e].frame_done       = done_pulse[e];
      eng_stat[e].unload_done      = unload_pulse[e];
    end
  end

  // Check holds against the frames that are queued or held on an engine
  task automatic check_holds();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      bit          any;
      int unsigned oldest;
      any = 1'b0;
      oldest = 0;
      for (int i = 0; i < live_disp[ch].size(); i++) begin
        if (!any || int'(live_disp[ch][i].start_cnt - oldest) < 0)
          oldest = live_disp[ch][i].start_cnt;
        any = 1'b1;
      end
      if (queue_m[ch].size() != 0) begin
        if (!any || int'(queue_m[ch][0].start_cnt - oldest) < 0) oldest = queue_m[ch][0].start_cnt;
        any = 1'b1;
      end
      for (int k = 3; k > 0; k--) begin
        recent_oldest[ch][k] = recent_oldest[ch][k-1];
        recent_valid[ch][k]  = recent_valid[ch][k-1];
      end
      recent_oldest[ch][0] = oldest;
      recent_valid[ch][0]  = any;
      if (any) begin
        bit          bounded;
        int unsigned floor_cnt;
        hold_checks++;
        empty_run[ch] = 0;
        if (!hold_valid[ch]) begin
          fail($sformatf("channel %0d: gap in hold with frame at %0d", ch, oldest));
        end else if (int'(hold_cnt[ch] - oldest) > 0) begin
          fail($sformatf("channel %0d: hold %0d past oldest frame %0d", ch, hold_cnt[ch], oldest));
        end else begin
          if (hold_cnt[ch] == oldest) hold_exact++;
          // The hold may lag by a few cycles, never by more
          bounded   = 1'b0;
          floor_cnt = oldest;
          for (int k = 0; k < 4; k++) begin
            if (recent_valid[ch][k] && int'(recent_oldest[ch][k] - floor_cnt) < 0) begin
              floor_cnt = recent_oldest[ch][k];
            end
          end
          if (int'(hold_cnt[ch] - floor_cnt) >= 0) bounded = 1'b1;
          if (!bounded) begin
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

  // Clocked model: check outputs of the previous cycle, then apply this edge's events
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      check_holds();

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
        f.log2n = int'(frm_desc.cfg.log2n);
        f.raw = frm_desc.cfg.out_raw;
        f.disp_idx = 0;
        if (!enable[ch]) begin
          expect_drops[ch]++;
          disabled_drops++;
        end else if (queue_m[ch].size() >= RQ_DEPTH) begin
          expect_drops[ch]++;
          full_drops++;
        end else begin
          if (queue_m[ch].size() == 0) front_since[ch] = cycle;
          queue_m[ch].push_back(f);
          queued_last = 1'b1;
          accepted[ch]++;
        end
      end

      // Flush disabled channels, keeping a head that is under offer
      for (int ch = 0; ch < NUM_CH; ch++) begin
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
          end
        end
      end

      // Engine pulses seen at this edge
      for (int e = 0; e < NUM_ENG; e++) begin
        if (unload_pulse[e]) begin
          unloaded[held_ch[e]][held_frm[e].disp_idx] = 1'b1;
          while (unloaded[held_ch[e]].exists(
              unload_mark[held_ch[e]]
          )) begin
            unloaded[held_ch[e]].delete(unload_mark[held_ch[e]]);
            unload_mark[held_ch[e]]++;
          end
        end
      end
      for (int e = 0; e < NUM_ENG; e++) begin
        if (done_pulse[e] && unload_mark[comp_ch[e]] < comp_frm[e].disp_idx) begin
          dr2_violations++;
          if (!stall_mode) begin
            fail($sformatf(
                 "channel %0d: frame %0d finished before its predecessor unloaded",
                 comp_ch[e],
                 comp_frm[e].seq
                 ));
          end
        end
        if (s1_pulse[e]) release_at[e] = cycle + 2;
        if (hold_m[e] && release_at[e] != 0 && cycle >= release_at[e]) begin
          for (int i = 0; i < live_disp[hold_ch_m[e]].size(); i++) begin
            if (live_disp[hold_ch_m[e]][i].seq == hold_frm[e].seq) begin
              live_disp[hold_ch_m[e]].delete(i);
              break;
            end
          end
          hold_m[e] = 1'b0;
        end
      end

      // Dispatches
      for (int e = 0; e < NUM_ENG; e++) begin
        if (disp_valid[e] && disp_ready[e]) begin
          int unsigned ch;
          frame_t      f;
          ch = int'(disp_desc[e].ch);
          if (queue_m[ch].size() == 0) begin
            fail($sformatf("engine %0d: dispatch of channel %0d with nothing queued", e, ch));
          end else begin
            f = queue_m[ch].pop_front();
            if (f.seq != disp_desc[e].seq || f.start_cnt != disp_desc[e].start_cnt) begin
              fail($sformatf(
                   "channel %0d: dispatched seq %0d, expected %0d", ch, disp_desc[e].seq, f.seq));
            end
            if (cycle - front_since[ch] > max_wait) max_wait = cycle - front_since[ch];
            front_since[ch] = cycle;
            if (unload_left(e) >= (1 << f.log2n) / 8) begin
              rule_violations++;
              fail($sformatf(
                   "engine %0d: %0d-point frame dispatched with %0d unload cycles left",
                   e,
                   1 << f.log2n,
                   unload_left(
                       e
                   )
                   ));
            end
            f.disp_idx = disp_count[ch]++;
            dispatched[ch]++;
            live_disp[ch].push_back(f);
            hold_frm[e] = f;
            hold_ch_m[e] = ch;
            hold_m[e] = 1'b1;
            release_at[e] = 0;
            comp_frm[e] = f;
            comp_ch[e] = ch;
          end
        end
      end
    end
  end

  // Engine models following the status contract
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < NUM_ENG; e++) begin
        phase[e] <= ENG_IDLE;
        held[e] <= 1'b0;
        s1_pulse[e] <= 1'b0;
        done_pulse[e] <= 1'b0;
        unload_pulse[e] <= 1'b0;
        comp_ch[e] <= 0;
        held_ch[e] <= 0;
      end
    end else begin
      for (int e = 0; e < NUM_ENG; e++) begin
        s1_pulse[e] <= 1'b0;
        done_pulse[e] <= 1'b0;
        unload_pulse[e] <= 1'b0;

        // Unload a row every cycle, every fourth for raw bins, with optional stalls
        if (held[e] && !(stall_mode && ($urandom % 4 == 0))) begin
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
              rows_left[e] <= (1 << comp_frm[e].log2n) / 8;
              row_timer[e] <= comp_frm[e].raw ? 4 : 1;
            end
          end
        endcase
      end
    end
  end

  // Frame source
  always @(posedge clk) begin
    if (!rst_n) begin
      frm_valid <= 1'b0;
      frm_desc  <= '0;
    end else begin
      int unsigned ch;
      frm_valid <= 1'b0;
      ch = $urandom % NUM_CH;
      if (pushing && ($urandom % 1000) < push_permille[ch]) begin
        frame_desc_t d;
        d = '0;
        d.ch = CH_W'(ch);
        d.seq = next_seq[ch];
        d.ts = {$urandom, $urandom};
        d.start_cnt = next_cnt[ch];
        d.start_off = FS_SADDR_W'($urandom);
        d.cfg.log2n = LOG2N_W'(pick_log2n(ch, next_seq[ch]));
        d.cfg.out_raw = ($urandom % 8 == 0);
        d.cfg.hop = HOP_W'(hop[ch]);
        frm_valid <= 1'b1;
        frm_desc  <= d;
        next_seq[ch] = next_seq[ch] + 1;
        next_cnt[ch] = next_cnt[ch] + hop[ch];
      end
    end
  end

  // Enable changes
  always @(posedge clk) begin
    if (rst_n && flipping && ($urandom % 3000) == 0) begin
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
      $display("TEST FAILED sched: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  function automatic bit all_idle();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (queue_m[ch].size() != 0 || live_disp[ch].size() != 0) return 1'b0;
    end
    for (int e = 0; e < NUM_ENG; e++) begin
      if (phase[e] != ENG_IDLE || held[e]) return 1'b0;
    end
    return 1'b1;
  endfunction

  initial begin
    int unsigned bound;
    int unsigned total_push;
    int unsigned total_disp;
    void'($value$plusargs("cycles=%d", cycles_run));
    void'($value$plusargs("stall=%d", stall_mode));
    enable   = '0;
    resv_cfg = '0;
    decided  = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      next_seq[ch] = 0;
      // Start near the wrap of the running count
      next_cnt[ch] = 32'hFFF0_0000 + ($urandom % 65536);
      hop[ch] = 64 << ($urandom % 5);
      unload_mark[ch] = 0;
      disp_count[ch] = 0;
    end
    pushed_last = 1'b0;
    queued_last = 1'b0;
    pushed_last_ch = 0;
    $display("sched: %0d cycles per phase, stall mode %0d", cycles_run, stall_mode);
    repeat (5) @(posedge clk);
    rst_n  <= 1'b1;
    enable <= '1;

    $display("sched: phase 1, moderate load");
    for (int ch = 0; ch < NUM_CH; ch++) push_permille[ch] = 2;
    pushing = 1'b1;
    repeat (cycles_run) @(posedge clk);

    $display("sched: phase 2, overload with full queues, cycle %0d", cycle);
    for (int ch = 0; ch < NUM_CH; ch++) push_permille[ch] = 40;
    repeat (cycles_run / 2) @(posedge clk);

    $display("sched: phase 3, enables toggled under load, cycle %0d", cycle);
    for (int ch = 0; ch < NUM_CH; ch++) push_permille[ch] = 10;
    flipping = 1'b1;
    repeat (cycles_run) @(posedge clk);
    flipping = 1'b0;

    $display("sched: phase 4, push into disabled channels, cycle %0d", cycle);
    enable <= 8'b0101_0101;
    repeat (cycles_run / 8) @(posedge clk);
    enable <= '1;
    pushing = 1'b0;

    $display("sched: drain, cycle %0d", cycle);
    repeat (300) @(posedge clk);
    while (!all_idle()) @(posedge clk);
    repeat (20) @(posedge clk);

    // Conservation per channel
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
      $display("sched: channel %0d pushed %0d dispatched %0d dropped %0d", ch, pushes[ch],
               dispatched[ch], expect_drops[ch]);
    end

    // Coverage of the cases that the checks need
    if (full_drops == 0) fail("no queue-full drop happened");
    if (flush_drops == 0) fail("no frame was dropped by a disable");
    if (disabled_drops == 0) fail("no push reached a disabled channel");

    // Longest wait of a queue head, against the bound of round robin with aging
    bound = STARVE_LIMIT + (NUM_CH + 1) * (cost(LOG2N_MAX) + MAX_UNLOAD + 32);
    if (max_wait > bound) fail($sformatf("head waited %0d cycles, bound %0d", max_wait, bound));

    $display(
        "sched: %0d frames pushed, %0d dispatched, %0d full drops, %0d flushed, %0d to disabled",
        total_push, total_disp, full_drops, flush_drops, disabled_drops);
    $display("sched: %0d hold checks, %0d exact, %0d predecessor-order violations", hold_checks,
             hold_exact, dr2_violations);
    $display("RESULT sched_head_wait_max %0d cycles (target <= %0d)", max_wait, bound);
    if (stall_mode) begin
      $display(
          "RESULT sched_dr2_late_with_stalls %0d frames (no target, stalled unloads defeat the estimate)",
          dr2_violations);
    end
    if (errors == 0) begin
      $display("TEST PASSED sched: %0d frames, %0d cycles", total_push, cycle);
    end else begin
      $display("TEST FAILED sched: %0d errors", errors);
    end
    $finish;
  end

endmodule
