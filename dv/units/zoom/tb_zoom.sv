// Zoom unit testbench

`timescale 1ns / 1ps

module tb_zoom;
  import hth_pkg::*;
  import hth_zoom_pkg::*;

  localparam int unsigned WATCHDOG = 3_000_000;

  import "DPI-C" function void hth_mz_reset();
  import "DPI-C" function void hth_mz_restart(
    int ch,
    int zoom_cfg,
    int freq
  );
  import "DPI-C" function int hth_mz_push(
    int ch,
    int tdata
  );
  import "DPI-C" function int hth_mz_out(int ch);
  import "DPI-C" function int hth_mz_out_sat(int ch);
  import "DPI-C" function int hth_mz_fill(int zoom_cfg);

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic                   s_tvalid = 1'b0;
  logic                   s_tready;
  logic      [      31:0] s_tdata = '0;
  logic      [  CH_W-1:0] s_tdest = '0;
  logic      [  TS_W-1:0] s_tuser = '0;
  logic      [NUM_CH-1:0] enable = '0;
  zoom_cfg_t [NUM_CH-1:0] zoom_cfg = '0;
  logic      [NUM_CH-1:0] restart = '0;
  logic                   smp_valid;
  zsmp_t                  smp;
  logic      [NUM_CH-1:0] sat;

  always #6.25 clk = !clk;

  hth_zoom dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_s_tvalid (s_tvalid),
      .o_s_tready (s_tready),
      .i_s_tdata  (s_tdata),
      .i_s_tdest  (s_tdest),
      .i_s_tuser  (s_tuser),
      .i_enable   (enable),
      .i_zoom_cfg (zoom_cfg),
      .i_restart  (restart),
      .o_smp_valid(smp_valid),
      .o_smp      (smp),
      .o_sat      (sat)
  );

  int unsigned     errors = 0;
  longint unsigned cycle = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors < 30) $display("ERROR at cycle %0d: %s", cycle, msg);
  endtask

  // Expected samples: the fixed-latency lane by due cycle, zoomed ones per channel in order
  typedef struct {
    longint unsigned due;
    longint unsigned taken;
    int              log2d;
    bit              sat;
    zsmp_t           s;
  } expect_t;

  logic            [NUM_CH-1:0] m_en = '0;
  logic            [NUM_CH-1:0] m_pend = '0;
  logic            [NUM_CH-1:0] m_epoch = '0;
  logic            [NUM_CH-1:0] m_wait_new = '0;
  zoom_cfg_t       [NUM_CH-1:0] m_set = '0;
  expect_t                      m_pass             [          $];
  expect_t                      m_zoom             [     NUM_CH] [$];
  expect_t                      m_old              [     NUM_CH] [$];
  int unsigned                  taken = 0;
  int unsigned                  passed = 0;
  int unsigned                  zoomed_out         [LOG2D_MAX+1];
  int unsigned                  zoomed_sat = 0;
  int unsigned                  restarts = 0;
  int unsigned                  squashed = 0;
  longint unsigned              ts_next = 64'h1000;
  int unsigned                  worst_lat          [LOG2D_MAX+1];
  int unsigned                  worst_eff          [LOG2D_MAX+1];
  longint unsigned              fixed_out = 0;
  longint unsigned              pushed_at          [     NUM_CH] [$];
  longint unsigned              last_out           [     NUM_CH];

  function automatic int cfg_word(input zoom_cfg_t z);
    return int'(z.en) | (int'(z.log2d) << 4) | (int'(z.gain) << 8);
  endfunction

  // Drop what the unit must drop at a restart or disable; it may still leave in this cycle
  function automatic void drop_chain(input int c);
    m_old[c] = m_zoom[c];
    squashed += m_zoom[c].size();
    m_zoom[c].delete();
  endfunction

  // Model at every edge, in the order the unit sees its inputs
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED watchdog at cycle %0d", cycle);
      $finish;
    end
    for (int c = 0; c < NUM_CH; c++) m_old[c].delete();
    if (!rst_n) begin
      m_en = '0;
      m_pend = '0;
      m_epoch = '0;
      m_wait_new = '0;
      m_set = '0;
      m_pass.delete();
      for (int c = 0; c < NUM_CH; c++) m_zoom[c].delete();
    end else begin
      m_en   = enable;
      m_pend = m_pend | restart;
      for (int c = 0; c < NUM_CH; c++) begin
        if (!m_en[c] && m_set[c].en) begin
          m_set[c].en = 1'b0;
          drop_chain(c);
        end
      end
      if (s_tvalid && s_tready) begin
        int c;
        c = s_tdest;
        taken++;
        if (m_en[c] && m_pend[c]) begin
          m_pend[c] = 1'b0;
          m_epoch[c] = !m_epoch[c];
          m_wait_new[c] = 1'b1;
          m_set[c] = zoom_cfg[c];
          restarts++;
          drop_chain(c);
          hth_mz_restart(c, cfg_word(m_set[c]), m_set[c].freq);
        end
        if (!m_en[c] || !m_set[c].en) begin
          m_pass.push_back('{due: cycle + ZOOM_PASS_LAT, taken: cycle, log2d: -1, sat: 0,
                           s: '{ch: s_tdest, data: s_tdata, ts: s_tuser, epoch: m_epoch[c]}});
        end else if (hth_mz_push(c, s_tdata) != 0) begin
          expect_t e;
          e = '{
              due: cycle + ZOOM_PASS_LAT,
              taken: cycle,
              log2d: m_set[c].log2d,
              sat: hth_mz_out_sat(c) != 0,
              s: '{ch: s_tdest, data: hth_mz_out(c), ts: s_tuser, epoch: m_epoch[c]}
          };
          if (m_set[c].log2d == 0) m_pass.push_back(e);
          else m_zoom[c].push_back(e);
        end
      end
    end
  end

  // Output check
  task automatic check_zoomed(input expect_t e);
    int lat;
    if (smp !== e.s)
      fail($sformatf(
           "channel %0d k %0d stamp %0h: got %p want %p", smp.ch, e.log2d, e.s.ts, smp, e.s));
    if (sat !== (e.sat ? NUM_CH'(1) << smp.ch : '0))
      fail($sformatf(
           "channel %0d stamp %0h: saturation flags %b, model %0d", smp.ch, e.s.ts, sat, e.sat));
    lat = int'(cycle - e.taken);
    if (e.log2d >= 0) begin
      int eff;
      eff = lat;
      // Clocks in which fixed-latency samples held the output while this one was queued
      if (e.log2d > 0) begin
        if (pushed_at[smp.ch].size() == 0) fail("zoomed sample left without entering the merge");
        else eff = lat - int'(fixed_out - pushed_at[smp.ch].pop_front());
      end
      zoomed_out[e.log2d]++;
      if (lat > worst_lat[e.log2d]) worst_lat[e.log2d] = lat;
      if (eff > worst_eff[e.log2d]) worst_eff[e.log2d] = eff;
      if (eff > int'(ZOOM_PASS_LAT + ZOOM_CHAIN_LAT[e.log2d]))
        fail($sformatf(
             "channel %0d k %0d: latency %0d less %0d held clocks above the bound %0d",
             smp.ch,
             e.log2d,
             lat,
             lat - eff,
             ZOOM_PASS_LAT + ZOOM_CHAIN_LAT[e.log2d]
             ));
      zoomed_sat += e.sat;
    end
  endtask

  always @(negedge clk) begin
    if (rst_n && smp_valid) begin
      int c;
      c = smp.ch;
      if (smp.epoch == m_epoch[c]) m_wait_new[c] = 1'b0;
      if (m_pass.size() != 0 && m_pass[0].due == cycle) begin
        check_zoomed(m_pass[0]);
        passed++;
        fixed_out++;
        void'(m_pass.pop_front());
      end else if (m_zoom[c].size() != 0) begin
        check_zoomed(m_zoom[c][0]);
        void'(m_zoom[c].pop_front());
      end else if (m_old[c].size() != 0) begin
        check_zoomed(m_old[c][0]);
        void'(m_old[c].pop_front());
      end else begin
        fail($sformatf("unexpected output of channel %0d stamp %0h", smp.ch, smp.ts));
      end
    end else if (rst_n && sat !== '0) begin
      fail("saturation flag without a sample");
    end
    if (m_pass.size() != 0 && m_pass[0].due < cycle) begin
      fail($sformatf(
           "fixed-latency sample of channel %0d stamp %0h missing", m_pass[0].s.ch, m_pass[0].s.ts
           ));
      void'(m_pass.pop_front());
    end
  end

  // Internal figures: waits, line offsets, pool and queue depths
  int unsigned worst_ewait[LOG2D_MAX+1];
  int unsigned worst_fwait[LOG2D_MAX+1];
  int unsigned worst_off[3];
  int unsigned worst_epool = 0;
  int unsigned worst_fpool = 0;
  int unsigned worst_mq = 0;

  always @(posedge clk) begin
    if (rst_n && dut.rst_n) begin
      if (dut.u_sched.esel_any) begin
        job_t j;
        int left;
        int w;
        role_e r;
        j = dut.u_sched.ejob_r[dut.u_sched.esel];
        r = role_of(j.stage, dut.log2d[j.ch]);
        left = int'(dut.u_sched.etl_r[dut.u_sched.esel]);
        w = int'(rel_deadline(j.stage, 1'b0)) - left - 1;
        if (w > int'(worst_ewait[j.stage])) worst_ewait[j.stage] = w;
      end
      if (dut.u_sched.fiss) begin
        job_t j;
        int   left;
        int   w;
        j = dut.u_sched.fjob_r[dut.u_sched.fsel];
        left = int'(dut.u_sched.ftl_r[dut.u_sched.fsel]);
        w = int'(rel_deadline(j.stage, 1'b1)) - left - 1;
        if (w > int'(worst_fwait[j.stage])) worst_fwait[j.stage] = w;
      end
      if (dut.u_lines.erd_valid_r) begin
        int r;
        r = dut.u_lines.eshort_r ? 0 : 1;
        if (dut.u_lines.eoff_r > worst_off[r]) worst_off[r] = dut.u_lines.eoff_r;
      end
      if (dut.u_lines.frd_valid_r && dut.u_lines.foff_r > worst_off[2])
        worst_off[2] = dut.u_lines.foff_r;
      if (dut.u_sched.ecount > worst_epool) worst_epool = dut.u_sched.ecount;
      if (dut.u_sched.fcount > worst_fpool) worst_fpool = dut.u_sched.fcount;
      if (dut.u_merge.count_r > worst_mq) worst_mq = dut.u_merge.count_r;
      if (dut.u_merge.push) pushed_at[dut.u_merge.i_push.ch].push_back(fixed_out);
      for (int c = 0; c < NUM_CH; c++) begin
        if (dut.squash[c]) pushed_at[c].delete();
      end
    end
  end

  // Drive one beat, or none, for the next edge
  task automatic beat(input bit valid, input int ch);
    s_tvalid = valid;
    s_tdest  = CH_W'(ch);
    s_tdata  = $urandom();
    if ($urandom_range(0, 15) == 0) s_tdata = $urandom_range(0, 1) ? 32'h7fff7fff : 32'h80008000;
    s_tuser = ts_next;
    ts_next += 1 + ($urandom_range(0, 3) == 0);
  endtask

  // Reset, checking TREADY across the reset lag
  task automatic do_reset(input bit traffic);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) begin
      if (traffic) beat(1'b1, $urandom_range(0, NUM_CH - 1));
      @(negedge clk);
      if (s_tready !== 1'b0) fail("TREADY high while the reset is low");
    end
    rst_n = 1'b1;
    // E0 and E1 follow; TREADY rises after E1
    for (int e = 0; e < 2; e++) begin
      @(negedge clk);
      if (e == 0 && s_tready !== 1'b0) fail("TREADY high after E0");
    end
    if (s_tready !== 1'b1) fail("TREADY low after E1");
  endtask

  // As the intake does, request a restart only once the last one's first sample has arrived
  function automatic bit can_retune(input int c);
    return !m_pend[c] && !m_wait_new[c] && !restart[c];
  endfunction

  // Change the committed set of a channel and request a restart
  task automatic retune(input int c, input bit zoom_en, input int log2d);
    if (!can_retune(c)) return;
    zoom_cfg[c].en    = zoom_en;
    zoom_cfg[c].log2d = LOG2D_W'(log2d < 0 ? $urandom_range(0, LOG2D_MAX) : log2d);
    zoom_cfg[c].gain  = GAIN_W'($urandom_range(0, 7));
    zoom_cfg[c].freq  = $urandom();
    restart[c]        = 1'b1;
  endtask

  function automatic int rand_k();
    case ($urandom_range(
        0, 5
    ))
      0: return 1;
      1: return 8;
      default: return $urandom_range(0, LOG2D_MAX);
    endcase
  endfunction

  // Random pass-through traffic with enables, disables and restarts
  task automatic run_pass(input int cycles, input int load_pct);
    for (int n = 0; n < cycles; n++) begin
      restart = '0;
      if ($urandom_range(0, 99) < 2) begin
        int c;
        c = $urandom_range(0, NUM_CH - 1);
        if ($urandom_range(0, 3) == 0) enable[c] = !enable[c];
        if (enable[c]) retune(c, 1'b0, 0);
      end
      beat($urandom_range(0, 99) < load_pct, $urandom_range(0, NUM_CH - 1));
      @(negedge clk);
    end
    s_tvalid = 1'b0;
    restart  = '0;
  endtask

  // One channel at one sample a clock, for each k in turn
  task automatic run_one();
    enable = 8'h01;
    for (int k = 0; k <= LOG2D_MAX; k++) begin
      int n;
      restart = '0;
      retune(0, 1'b1, k);
      zoom_cfg[0].gain = 0;
      n = hth_mz_fill(cfg_word(zoom_cfg[0])) + (40 << k);
      $display("tb_zoom: one channel at k %0d for %0d samples", k, n);
      for (int i = 0; i < n; i++) begin
        beat(1'b1, 0);
        @(negedge clk);
        restart = '0;
      end
    end
    s_tvalid = 1'b0;
  endtask

  // Channel sequences for eight channels at one sample a clock
  int pattern_run = 0;
  int pattern_ch = 0;

  function automatic int pick(input int mode);
    case (mode)
      0: pattern_ch = (pattern_ch + 1) % NUM_CH;
      1: pattern_ch = $urandom_range(0, NUM_CH - 1);
      2: begin
        if (pattern_run == 0) begin
          pattern_run = $urandom_range(1, 64);
          pattern_ch  = $urandom_range(0, NUM_CH - 1);
        end
        pattern_run--;
      end
      default: begin
        // Two samples to each channel in turn, then a flood of one
        if (pattern_run == 0) pattern_run = 2 * NUM_CH + $urandom_range(8, 300);
        pattern_run--;
        pattern_ch = (pattern_run >= 2 * NUM_CH) ? NUM_CH - 1 : pattern_run / 2;
      end
    endcase
    return pattern_ch;
  endfunction

  task automatic run_mix(input int cycles, input int restart_pct, input bit toggle_enable);
    int mode;
    mode = 0;
    for (int n = 0; n < cycles; n++) begin
      restart = '0;
      if (n % 5000 == 0) mode = $urandom_range(0, 3);
      if ($urandom_range(0, 9999) < restart_pct) begin
        int c;
        c = $urandom_range(0, NUM_CH - 1);
        if (toggle_enable && $urandom_range(0, 3) == 0) enable[c] = !enable[c];
        if (enable[c]) retune(c, $urandom_range(0, 4) != 0, rand_k());
      end
      // Take the next commit as soon as the last one is taken
      for (int c = 0; c < NUM_CH; c++) begin
        if (toggle_enable && can_retune(c) && enable[c] && $urandom_range(0, 999) == 0)
          retune(c, $urandom_range(0, 1), rand_k());
      end
      beat(1'b1, pick(mode));
      @(negedge clk);
    end
    s_tvalid = 1'b0;
    restart  = '0;
  endtask

  // Channel 0 at k takes half the clocks and is retuned once its chain has filled, sometimes
  // with a second commit as soon as the first is taken; the other channels restart at random
  task automatic run_restart(input int k, input int rounds);
    int since;
    int need;
    int done;
    bit second;
    since  = 0;
    done   = 0;
    second = 1'b0;
    need   = hth_mz_fill(cfg_word(zoom_cfg[0])) + (12 << k);
    while (done < rounds) begin
      int c;
      restart = '0;
      if (can_retune(0) && second) begin
        second = 1'b0;
        retune(0, $urandom_range(0, 1), rand_k());
        need = 1 << 30;
      end else if (can_retune(0) && since >= need) begin
        retune(0, 1'b1, k);
        second = $urandom_range(0, 2) == 0;
        since  = 0;
        need   = hth_mz_fill(cfg_word(zoom_cfg[0])) + (12 << k);
        done++;
      end else if (can_retune(0) && need == 1 << 30 && $urandom_range(0, 99) == 0) begin
        retune(0, 1'b1, k);
        since = 0;
        need  = hth_mz_fill(cfg_word(zoom_cfg[0])) + (12 << k);
      end
      if ($urandom_range(0, 999) == 0) begin
        c = $urandom_range(1, NUM_CH - 1);
        if ($urandom_range(0, 3) == 0) enable[c] = !enable[c];
        if (enable[c]) retune(c, $urandom_range(0, 1), rand_k());
      end
      c = $urandom_range(0, 1) ? 0 : $urandom_range(1, NUM_CH - 1);
      if (c == 0 && !m_pend[0]) since++;
      beat(1'b1, c);
      @(negedge clk);
    end
    s_tvalid = 1'b0;
    restart  = '0;
  endtask

  task automatic set_all(input int k);
    enable  = 8'hff;
    restart = '0;
    for (int c = 0; c < NUM_CH; c++) retune(c, 1'b1, k < 0 ? rand_k() : k);
    @(negedge clk);
    restart = '0;
  endtask

  initial begin
    string mode;
    if (!$value$plusargs("mode=%s", mode)) mode = "pass";
    $display("tb_zoom: mode %s, pass-through latency %0d", mode, ZOOM_PASS_LAT);

    // Check the latency table against the unit's deadlines here, because the unit's own
    // check runs at time zero while assertions are held off
    for (int k = 0; k <= LOG2D_MAX; k++) begin
      if (ZOOM_PASS_LAT + ZOOM_CHAIN_LAT[k] != chain_latency(k))
        fail($sformatf(
             "chain latency at k %0d is %0d by the deadlines, %0d by the table",
             k,
             chain_latency(
                 k
             ),
             ZOOM_PASS_LAT + ZOOM_CHAIN_LAT[k]
             ));
    end
    hth_mz_reset();
    do_reset(1'b0);
    enable = 8'hff;
    if (mode == "pass") begin
      for (int c = 0; c < NUM_CH; c++) retune(c, 1'b0, 0);
      $display("tb_zoom: full-rate pass-through with restarts");
      run_pass(20000, 100);
      $display("tb_zoom: random load with enables and restarts");
      run_pass(20000, 60);
      $display("tb_zoom: reset under traffic");
      do_reset(1'b1);
      enable = 8'h5a;
      run_pass(5000, 100);
    end else if (mode == "one") begin
      run_one();
    end else if (mode == "mix") begin
      int rounds;
      if (!$value$plusargs("rounds=%d", rounds)) rounds = 6;
      for (int round = 0; round < rounds; round++) begin
        int k;
        k = round % 6 == 0 ? 8 : round % 6 == 1 ? 1 : -1;
        set_all(k);
        $display("tb_zoom: eight channels, round %0d", round);
        run_mix(round < 2 ? 30000 : 20000, 0, 1'b0);
      end
    end else if (mode == "restart") begin
      for (int k = 0; k <= LOG2D_MAX; k++) begin
        set_all(-1);
        retune(0, 1'b1, k);
        $display("tb_zoom: restarts under traffic, channel 0 at k %0d", k);
        run_restart(k, 3);
      end
      $display("tb_zoom: restarts, disables and second commits on every channel");
      set_all(-1);
      run_mix(20000, 20, 1'b1);
      $display("tb_zoom: reset under traffic");
      do_reset(1'b1);
      set_all(-1);
      run_mix(6000, 20, 1'b1);
    end else begin
      fail({"unknown mode ", mode});
    end
    repeat (20000) @(negedge clk);
    if (m_pass.size() != 0) fail($sformatf("%0d fixed-latency samples never left", m_pass.size()));
    for (int c = 0; c < NUM_CH; c++) begin
      // A zoomed sample completed by the last input may still be in the chain, never more
      if (m_zoom[c].size() != 0)
        fail($sformatf("channel %0d: %0d zoomed samples never left", c, m_zoom[c].size()));
    end
    $display("RESULT zoom_pass_latency %0d cycles (target fixed)", ZOOM_PASS_LAT);
    if (mode != "pass") begin
      for (int k = 0; k <= LOG2D_MAX; k++) begin
        if (zoomed_out[k] != 0)
          $display(
              "RESULT zoom_%s_latency_k%0d %0d cycles worst, %0d without held clocks, %0d samples (bound %0d)",
              mode,
              k,
              worst_lat[k],
              worst_eff[k],
              zoomed_out[k],
              ZOOM_PASS_LAT + ZOOM_CHAIN_LAT[k]
          );
      end
      for (int j = 1; j <= LOG2D_MAX; j++) begin
        if (worst_ewait[j] != 0 || j < LOG2D_MAX)
          $display(
              "RESULT zoom_%s_wait_early_stage%0d %0d clocks (deadline %0d)",
              mode,
              j,
              worst_ewait[j],
              rel_deadline(
                  STAGE_W'(j), 1'b0
              )
          );
        $display("RESULT zoom_%s_wait_final_k%0d %0d clocks (deadline %0d)", mode, j,
                 worst_fwait[j], rel_deadline(STAGE_W'(j), 1'b1));
      end
      $display("RESULT zoom_%s_line_offset %0d %0d %0d (H_S, H_M, H_L; slack %0d %0d %0d)", mode,
               worst_off[0], worst_off[1], worst_off[2], S_SLACK, M_SLACK, L_SLACK);
      $display("RESULT zoom_%s_pools %0d early of %0d, %0d final of %0d", mode, worst_epool, EPOOL,
               worst_fpool, FPOOL);
      $display("RESULT zoom_%s_merge_queue %0d of %0d", mode, worst_mq, MQ_DEPTH);
    end
    $display("tb_zoom: %0d samples taken, %0d on the fixed-latency lane, %0d restarts,", taken,
             passed, restarts);
    $display("tb_zoom: %0d zoomed samples dropped at restarts, %0d saturated", squashed,
             zoomed_sat);
    if (taken == 0 || restarts == 0) fail("the test took no sample or no restart");
    if (mode == "pass" && passed == 0) fail("no pass-through sample");
    if (mode != "pass") begin
      int total;
      total = 0;
      for (int k = 1; k <= LOG2D_MAX; k++) total += zoomed_out[k];
      if (total == 0) fail("no zoomed sample left the chain");
    end
    if (errors == 0) $display("TEST PASSED tb_zoom: %s", mode);
    else $display("TEST FAILED tb_zoom: %0d errors", errors);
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
