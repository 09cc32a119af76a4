// Mask trigger testbench

module tb_trigger;
  import hth_pkg::*;

  localparam int unsigned WATCHDOG = 200_000;
  localparam int unsigned FRAMES = 800;

  logic                    clk;
  logic                    rst_n;
  trig_pt_t  [NUM_ENG-1:0] trig_pt;
  trig_res_t [NUM_ENG-1:0] trig_res;
  logic      [ NUM_CH-1:0] rearm;
  logic      [ NUM_CH-1:0] fired;
  ch_evt_t   [ NUM_CH-1:0] evt;
  logic                    job_valid;
  logic                    job_ready;
  cap_job_t                job;
  logic      [ NUM_CH-1:0] decided;
  logic      [ NUM_CH-1:0] cap_active;
  logic      [ NUM_CH-1:0] cap_end;

  hth_trigger dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_trig_pt      (trig_pt),
      .o_trig_res     (trig_res),
      .i_rearm        (rearm),
      .o_fired        (fired),
      .o_cap_job_valid(job_valid),
      .i_cap_job_ready(job_ready),
      .o_cap_job      (job),
      .o_decided      (decided),
      .o_cap_active   (cap_active),
      .i_cap_end      (cap_end),
      .o_evt          (evt)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  int unsigned cycle;
  int unsigned errors;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  task automatic fail(input string msg);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // Reference state, with the points of each frame and its last point's cycle
  typedef struct {
    int unsigned ch;
    bit hit;
    bit armed;
    frame_desc_t desc;
  } pend_t;

  pend_t                        pend            [NUM_ENG] [$];
  int unsigned                  last_at         [NUM_ENG] [$];
  bit                           fired_ref       [ NUM_CH];
  int unsigned                  fires_ref       [ NUM_CH];
  int unsigned                  fires_seen      [ NUM_CH];
  int unsigned                  n_hits;
  int unsigned                  n_fires;
  int unsigned                  n_same_cycle;
  int unsigned                  max_latency;
  int                           busy_ch         [NUM_ENG];
  logic            [NUM_CH-1:0] rearm_prev;
  bit                           in_reset = 1'b0;

  // Capture side: expected jobs, active captures and decisions
  cap_job_t                     job_q           [ NUM_CH] [$];
  int unsigned                  dec_q           [ NUM_CH] [$];
  bit                           busy_prev       [ NUM_CH];
  bit                           active_ref      [ NUM_CH];
  longint unsigned              end_at          [ NUM_CH];
  int unsigned                  n_jobs;
  int unsigned                  n_cap_skips;
  int unsigned                  n_never;
  int unsigned                  n_job_wait;
  int unsigned                  n_skip_waiting;
  int unsigned                  n_held;
  int unsigned                  held_ref        [ NUM_CH];
  bit                           active_prev     [ NUM_CH];
  int unsigned                  max_decided;
  cap_job_t                     job_prev;
  bit                           job_wait_prev;

  function automatic cap_job_t job_of(input int unsigned ch, input frame_desc_t d);
    cap_job_t j;
    j.ch = CH_W'(ch);
    j.never_stored = d.start_cnt < SCNT_W'(d.cfg.pre);
    j.first_cnt = d.start_cnt - SCNT_W'(d.cfg.pre);
    j.samples = 17'(d.cfg.pre) + 17'(d.cfg.post);
    j.seq = d.seq;
    j.ts = d.ts;
    j.log2n = d.cfg.log2n;
    j.hop = d.cfg.hop;
    j.pre = d.cfg.pre;
    j.post = d.cfg.post;
    return j;
  endfunction

  // A result seen now was decided at the previous edge from the status seen then
  always @(posedge clk) begin
    if (!rst_n) begin
      rearm_prev <= '0;
      job_wait_prev = 1'b0;
      for (int e = 0; e < NUM_ENG; e++) begin
        pend[e].delete();
        last_at[e].delete();
      end
      for (int c = 0; c < NUM_CH; c++) begin
        job_q[c].delete();
        dec_q[c].delete();
        busy_prev[c]  = 1'b0;
        active_ref[c] = 1'b0;
        held_ref[c]   = 0;
        fired_ref[c]  = 1'b0;
        end_at[c]     = 0;
      end
      if (job_valid) fail("capture job offered in reset");
      if (in_reset && (cap_active != '0 || decided != '0 || fired != '0))
        fail("active capture, decision or fired status after a reset edge");
      in_reset = 1'b1;
    end else begin
      bit fire_now[NUM_CH];
      bit skip_exp[NUM_CH];
      bit dec_exp [NUM_CH];
      bit busy_now[NUM_CH];
      bit accepted[NUM_CH];
      in_reset = 1'b0;
      for (int c = 0; c < NUM_CH; c++) begin
        fire_now[c] = 1'b0;
        skip_exp[c] = 1'b0;
        dec_exp[c]  = 1'b0;
        accepted[c] = 1'b0;
      end
      for (int c = 0; c < NUM_CH; c++) begin
        if (held_ref[c] != 0 && job_q[c].size() == 0) begin
          held_ref[c]--;
          dec_exp[c] = 1'b1;
          n_held++;
        end
      end
      for (int e = 0; e < NUM_ENG; e++) begin
        if (trig_pt[e].valid && trig_pt[e].last) last_at[e].push_back(cycle);
        if (trig_res[e].valid) begin
          pend_t p;
          bit fire;
          int unsigned lat;
          if (pend[e].size() == 0 || last_at[e].size() == 0) begin
            fail($sformatf("pipeline %0d: unexpected result", e));
            continue;
          end
          p   = pend[e].pop_front();
          lat = cycle - last_at[e].pop_front();
          if (lat > max_latency) max_latency = lat;
          if (lat > 8)
            fail($sformatf("pipeline %0d: result %0d cycles after the last point", e, lat));
          fire = p.armed && p.hit && !fired_ref[p.ch];
          if (trig_res[e].hit != (p.armed && p.hit) || trig_res[e].fired != fire)
            fail($sformatf(
                 "pipeline %0d ch %0d: result h%0d f%0d, expected h%0d f%0d",
                 e,
                 p.ch,
                 trig_res[e].hit,
                 trig_res[e].fired,
                 p.armed && p.hit,
                 fire
                 ));
          if (p.armed) dec_q[p.ch].push_back(cycle - lat);
          if (fire && busy_prev[p.ch]) begin
            skip_exp[p.ch] = 1'b1;
            n_cap_skips++;
            if (!active_prev[p.ch]) n_skip_waiting++;
          end else if (fire) begin
            job_q[p.ch].push_back(job_of(p.ch, p.desc));
            n_jobs++;
            if (p.desc.start_cnt < SCNT_W'(p.desc.cfg.pre)) n_never++;
          end
          // A decision behind a waiting job of its channel follows that job
          if (p.armed && !(fire && !busy_prev[p.ch])) begin
            if (job_q[p.ch].size() != 0) held_ref[p.ch]++;
            else dec_exp[p.ch] = 1'b1;
          end
          if (fire) begin
            fire_now[p.ch] = 1'b1;
            fires_ref[p.ch]++;
            n_fires++;
          end
          if (p.armed && p.hit) n_hits++;
        end
      end
      // A job is offered unchanged until it is taken, and taken in its channel's order
      if (job_wait_prev && (!job_valid || job !== job_prev))
        fail("capture job changed or withdrawn before it was taken");
      for (int c = 0; c < NUM_CH; c++) busy_now[c] = active_ref[c] || (job_q[c].size() != 0);
      if (job_valid && job_ready) begin
        int unsigned c;
        c = job.ch;
        if (job_q[c].size() == 0) begin
          fail($sformatf("ch %0d: unexpected capture job", c));
        end else begin
          if (job !== job_q[c][0])
            fail($sformatf("ch %0d: job %p, expected %p", c, job, job_q[c][0]));
          void'(job_q[c].pop_front());
        end
        accepted[c] = 1'b1;
        dec_exp[c]  = 1'b1;
        end_at[c]   = cycle + $urandom_range(1, 300);
      end
      if (job_valid && !job_ready) n_job_wait++;
      job_wait_prev = job_valid && !job_ready;
      job_prev = job;
      for (int c = 0; c < NUM_CH; c++) begin
        if (decided[c] != dec_exp[c])
          fail($sformatf("ch %0d: decided %0d, expected %0d", c, decided[c], dec_exp[c]));
        if (decided[c] && dec_q[c].size() != 0) begin
          int unsigned d;
          d = cycle - dec_q[c].pop_front();
          if (d > max_decided) max_decided = d;
          if (d > 8) fail($sformatf("ch %0d: decided %0d cycles after the last point", c, d));
        end
        if (evt[c].cap_skipped != skip_exp[c])
          fail($sformatf(
               "ch %0d: capture skip %0d, expected %0d", c, evt[c].cap_skipped, skip_exp[c]));
        if (cap_active[c] != active_ref[c])
          fail($sformatf("ch %0d: capture active %0d, expected %0d", c, cap_active[c], active_ref[c]
               ));
        active_prev[c] = active_ref[c];
        active_ref[c]  = (active_ref[c] && !cap_end[c]) || accepted[c];
        busy_prev[c]   = busy_now[c];
      end
      for (int c = 0; c < NUM_CH; c++) begin
        if (rearm_prev[c] && fire_now[c]) n_same_cycle++;
        fired_ref[c] = (fired_ref[c] && !rearm_prev[c]) || fire_now[c];
        if (evt[c].trigger) fires_seen[c]++;
        if (fired[c] != fired_ref[c])
          fail($sformatf("ch %0d fired %0d, expected %0d", c, fired[c], fired_ref[c]));
      end
      rearm_prev <= rearm;
    end
  end

  // Frames of eight-point beats. The spacing gives a beat every 1, 2 or 4 cycles, as the
  // detector sends for D = 1, 2 and 4, or random gaps.
  int unsigned n_spacing[4];
  int unsigned n_lane_only[LANES];
  int unsigned n_dead_above;

  task automatic run_pipe(int unsigned e);
    for (int f = 0; f < FRAMES / NUM_ENG; f++) begin
      int unsigned ch, beats, level, spacing, kind, hit_beat, hit_lane, above;
      frame_desc_t desc;
      bit armed, hit, dead_above;
      do ch = $urandom % NUM_CH; while (busy_ch[1-e] == int'(ch));
      busy_ch[e] = ch;
      beats = 1 << ($urandom % 6);
      armed = ($urandom % 4) != 0;
      level = $urandom % 65000;
      spacing = $urandom % 4;
      // 0 masks near the values, 1 one point above its mask, 2 all below
      kind = $urandom % 3;
      hit_beat = $urandom % beats;
      hit_lane = $urandom % LANES;
      hit = 1'b0;
      dead_above = 1'b0;
      above = 0;
      desc = '0;
      desc.ch = CH_W'(ch);
      desc.seq = $urandom();
      desc.ts = {$urandom(), $urandom()};
      desc.cfg.arm = armed;
      desc.cfg.pre = 15'($urandom());
      desc.cfg.post = 16'($urandom());
      desc.cfg.log2n = LOG2N_W'($urandom_range(6, 12));
      desc.cfg.hop = HOP_W'($urandom());
      desc.start_cnt = (($urandom % 4) == 0) ? SCNT_W'($urandom_range(0, 40000)) : $urandom();
      for (int j = 0; j < int'(beats); j++) begin
        logic [LANES-1:0] live;
        @(negedge clk);
        live = (($urandom % 2) == 0) ? '1 : LANES'($urandom);
        if (kind == 1 && j == int'(hit_beat)) live[hit_lane] = 1'b1;
        for (int l = 0; l < LANES; l++) begin
          int unsigned v, m;
          v = level + ($urandom % 64);
          case (kind)
            0: m = level + 40 + ($urandom % 40) + (($urandom % 16) == 0 ? 0 : 30);
            1: m = (j == int'(hit_beat) && l == int'(hit_lane)) ? v - 1 - ($urandom % 3) : v;
            default: m = v + ($urandom % 4);
          endcase
          // A lane that is not live never counts, even above its mask
          if (!live[l] && ($urandom % 4) == 0) m = 0;
          if (m > 65535) m = 65535;
          if (v > m) begin
            if (live[l]) begin
              hit = 1'b1;
              above++;
            end else begin
              dead_above = 1'b1;
            end
          end
          trig_pt[e].value[l] = TVAL_W'(v);
          trig_pt[e].mask[l]  = MASK_W'(m);
        end
        trig_pt[e].valid = 1'b1;
        trig_pt[e].ch    = CH_W'(ch);
        trig_pt[e].armed = armed;
        trig_pt[e].last  = (j == int'(beats) - 1);
        trig_pt[e].live  = live;
        trig_pt[e].desc  = desc;
        if (j != int'(beats) - 1) begin
          int unsigned idle;
          idle = (spacing == 3) ? ((($urandom % 5) == 0) ? 1 : 0) : (1 << spacing) - 1;
          repeat (idle) begin
            @(negedge clk);
            trig_pt[e].valid = 1'b0;
            trig_pt[e].value = '1;
            trig_pt[e].mask  = '0;
            trig_pt[e].live  = $urandom;
          end
        end
      end
      if (armed) n_spacing[spacing]++;
      if (armed && kind == 1 && above == 1) n_lane_only[hit_lane]++;
      if (armed && dead_above && !hit) n_dead_above++;
      pend[e].push_back('{ch: ch, hit: hit, armed: armed, desc: desc});
      @(negedge clk);
      trig_pt[e].valid = 1'b0;
      busy_ch[e] = -1;
      repeat ($urandom % 4) @(negedge clk);
    end
  endtask

  // Capture reader model: ready low for at most two cycles, captures end later.
  // Its controls, and the reset, change with nonblocking assignments at the falling edge,
  // so the reader sees them one edge later whichever process runs first.
  int unsigned ready_low;
  bit          ready_hold = 1'b0;
  int unsigned both_jobs = 0;

  always @(posedge clk) if (dut.job_valid_r == '1) both_jobs++;

  // One armed beat whose first lane is above its mask
  task automatic send_hit(input int unsigned e, input int unsigned ch);
    @(negedge clk);
    set_hit(e, ch);
    @(negedge clk);
    trig_pt[e].valid = 1'b0;
  endtask

  function automatic void set_hit(input int unsigned e, input int unsigned ch);
    frame_desc_t desc;
    desc = '0;
    desc.ch = CH_W'(ch);
    desc.seq = $urandom();
    desc.start_cnt = 50000;
    desc.cfg.arm = 1'b1;
    desc.cfg.pre = 100;
    desc.cfg.post = 200;
    trig_pt[e] = '0;
    trig_pt[e].valid = 1'b1;
    trig_pt[e].ch = CH_W'(ch);
    trig_pt[e].armed = 1'b1;
    trig_pt[e].last = 1'b1;
    trig_pt[e].live = 8'h01;
    trig_pt[e].value[0] = 16'd100;
    trig_pt[e].mask[0] = 16'd10;
    trig_pt[e].desc = desc;
    pend[e].push_back('{ch: ch, hit: 1'b1, armed: 1'b1, desc: desc});
  endfunction
  always @(negedge clk) begin
    job_ready <= 1'b1;
    if (ready_hold || (ready_low < 2 && ($urandom % 3) == 0)) begin
      job_ready <= 1'b0;
      ready_low++;
    end else begin
      ready_low = 0;
    end
    // The end is driven a cycle ahead, so a capture drawn one cycle long lasts two
    for (int c = 0; c < NUM_CH; c++)
    cap_end[c] <= rst_n && active_ref[c] && (end_at[c] <= cycle + 1);
  end

  // Rearm channels now and then
  bit stop_rearm;
  task automatic run_rearm();
    while (!stop_rearm) begin
      @(negedge clk);
      rearm = '0;
      if (($urandom % 30) == 0) rearm[$urandom%NUM_CH] = 1'b1;
    end
    rearm = '0;
  endtask

  // Wait for every job to be taken and every capture to end, then rearm the fired channels
  // so that a directed case does not depend on what the random frames left behind.
  int unsigned wait_cycles;
  int unsigned skip_waiting0;
  int unsigned held0;
  task automatic settle();
    wait_cycles = 0;
    while ((job_valid || cap_active != '0) && wait_cycles < 400) begin
      @(negedge clk);
      wait_cycles++;
    end
    if (job_valid || cap_active != '0) fail("jobs or captures still open before a directed case");
    // Checked here too, since the reset case clears the expected jobs
    for (int c = 0; c < NUM_CH; c++)
    if (job_q[c].size() != 0) fail($sformatf("ch %0d: capture job never offered", c));
    @(negedge clk);
    rearm = fired;
    @(negedge clk);
    rearm = '0;
    @(negedge clk);
    if (fired != '0) fail("fired status not cleared by a rearm");
  endtask

  initial begin
    rst_n = 1'b0;
    trig_pt = '0;
    rearm = '0;
    cap_end = '0;
    job_ready = 1'b0;
    job_wait_prev = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      busy_prev[c]  = 1'b0;
      active_ref[c] = 1'b0;
      end_at[c]     = 0;
    end
    busy_ch[0] = -1;
    busy_ch[1] = -1;
    for (int c = 0; c < NUM_CH; c++) begin
      fired_ref[c]  = 0;
      fires_ref[c]  = 0;
      fires_seen[c] = 0;
    end
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n <= 1'b1;
    $display("running %0d frames on two pipelines", FRAMES);
    fork
      run_rearm();
    join_none
    fork
      run_pipe(0);
      run_pipe(1);
    join
    repeat (20) @(posedge clk);
    stop_rearm = 1'b1;
    repeat (4) @(posedge clk);
    for (int c = 0; c < NUM_CH; c++)
    if (fires_seen[c] != fires_ref[c])
      fail($sformatf("ch %0d trigger events %0d, expected %0d", c, fires_seen[c], fires_ref[c]));
    if (pend[0].size() + pend[1].size() != 0) fail("results missing");
    if (n_same_cycle == 0) $display("note: no rearm met a fire in the same cycle");
    if (n_fires == 0 || n_hits <= n_fires) fail("firings and repeat hits not both exercised");
    for (int i = 0; i < 3; i++)
    if (n_spacing[i] == 0) fail($sformatf("no armed frame with a beat every %0d cycles", 1 << i));
    for (int l = 0; l < LANES; l++)
    if (n_lane_only[l] == 0) fail($sformatf("no armed frame hit in lane %0d alone", l));
    if (n_dead_above == 0) fail("no armed frame with only a lane that is not live above its mask");
    // A firing after a rearm while the channel's first job still waits is skipped
    $display("firing while the channel's job waits");
    settle();
    skip_waiting0 = n_skip_waiting;
    held0 = n_held;
    ready_hold <= 1'b1;
    send_hit(0, 4);
    wait_cycles = 0;
    while (!(job_valid && job.ch == 4) && wait_cycles < 4) begin
      @(negedge clk);
      wait_cycles++;
    end
    if (!(job_valid && job.ch == 4)) fail("ch 4: no capture job for the first firing");
    set_hit(1, 4);
    rearm[4] = 1'b1;
    @(negedge clk);
    trig_pt[1].valid = 1'b0;
    rearm[4] = 1'b0;
    wait_cycles = 0;
    while (!trig_res[1].valid && wait_cycles < 8) begin
      @(negedge clk);
      wait_cycles++;
    end
    if (!trig_res[1].valid || !trig_res[1].fired) fail("ch 4: no firing after the rearm");
    if (!evt[4].cap_skipped) fail("ch 4: firing behind a waiting job not skipped");
    if (decided[4]) fail("ch 4: decision did not wait behind the job");
    if (!(job_valid && job.ch == 4)) fail("ch 4: first job no longer waiting");
    // Release the job and its held decision
    ready_hold <= 1'b0;
    repeat (8) @(negedge clk);
    if (job_valid) fail("ch 4: job not taken after the reader became ready");
    if (n_skip_waiting == skip_waiting0 || n_held == held0)
      fail("no firing met a waiting job of its channel, or no decision waited behind one");

    // Reset with a job waiting, then a firing frame in the first cycle after reset
    $display("reset with a capture job waiting");
    settle();
    ready_hold <= 1'b1;
    send_hit(0, 2);
    send_hit(1, 5);
    repeat (3) @(negedge clk);
    if (!job_valid) fail("no job waiting before the reset");
    rst_n <= 1'b0;
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    ready_hold <= 1'b0;
    send_hit(0, 2);
    wait_cycles = 0;
    while (!cap_active[2] && wait_cycles < 10) begin
      @(negedge clk);
      wait_cycles++;
    end
    if (!cap_active[2]) fail("capture after reset not active");
    if (both_jobs == 0) fail("both pipelines never held a job at once");
    if (n_jobs == 0 || n_cap_skips == 0 || n_never == 0 || n_job_wait == 0)
      fail("capture jobs, skips, never-stored jobs or a waiting job not exercised");
    for (int c = 0; c < NUM_CH; c++)
    if (job_q[c].size() != 0) fail($sformatf("ch %0d: capture job never offered", c));
    $display(
        "capture jobs %0d (never stored %0d), skipped while active %0d, cycles a job waited %0d",
        n_jobs, n_never, n_cap_skips, n_job_wait);
    $display("RESULT trig_decided_latency %0d cycles (target at most 8 after the last point)",
             max_decided);
    $display("armed frames with a beat every 1, 2, 4 cycles and with gaps: %0d %0d %0d %0d",
             n_spacing[0], n_spacing[1], n_spacing[2], n_spacing[3]);
    $display("armed frames hit in one lane alone: %p", n_lane_only);
    $display("hits %0d, firings %0d, rearm and fire in one cycle %0d", n_hits, n_fires,
             n_same_cycle);
    $display("RESULT trig_result_latency %0d cycles (target at most 8 after the last point)",
             max_latency);
    if (errors == 0) $display("TEST PASSED trigger: %0d frames", FRAMES);
    else $display("TEST FAILED trigger: %0d errors", errors);
    $finish;
  end

endmodule
