// Mask trigger testbench

module tb_trigger;
  import hth_pkg::*;

  localparam int unsigned WATCHDOG = 200_000;
  localparam int unsigned FRAMES = 800;
  // Undecided armed frames a channel may have, as the scheduler's armed list allows
  localparam int unsigned ARM_LIMIT = 4;

  logic                               clk;
  logic                               rst_n;
  trig_pt_t  [NUM_ENG-1:0]            trig_pt;
  trig_res_t [NUM_ENG-1:0]            trig_res;
  logic      [ NUM_CH-1:0]            rearm;
  logic      [ NUM_CH-1:0][SEQ_W-1:0] arm_seq;
  logic      [ NUM_CH-1:0]            fired;
  ch_evt_t   [ NUM_CH-1:0]            evt;
  logic                               job_valid;
  logic                               job_ready;
  cap_job_t                           job;
  logic      [ NUM_CH-1:0]            decided;
  logic      [ NUM_CH-1:0]            cap_active;
  logic      [ NUM_CH-1:0]            cap_end;

  // The unit's logic leaves reset two edges after the port and enters it one edge after
  logic      [        1:0]            rst_stage = '0;
  logic                               unit_rst_n;

  always @(posedge clk) rst_stage <= rst_n ? {rst_stage[0], 1'b1} : 2'b00;
  assign unit_rst_n = rst_stage[1];

  hth_trigger dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_trig_pt      (trig_pt),
      .o_trig_res     (trig_res),
      .i_rearm        (rearm),
      .i_arm_seq      (arm_seq),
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

  function automatic bit seq_before(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;
    diff = a - b;
    return diff[SEQ_W-1];
  endfunction

  // Reference state, with the points of each frame, its last point's cycle and whether a
  // rearm of its channel came with that point
  typedef struct {
    int unsigned ch;
    bit hit;
    bit armed;
    longint unsigned number;
    frame_desc_t desc;
  } pend_t;

  pend_t                        pend             [NUM_ENG] [$];
  int unsigned                  last_at          [NUM_ENG] [$];
  bit                           last_rearm       [NUM_ENG] [$];
  bit                           fired_ref        [ NUM_CH];
  bit                           arm_valid_ref    [ NUM_CH];
  longint unsigned              arm_number_ref   [ NUM_CH];
  int unsigned                  fires_ref        [ NUM_CH];
  int unsigned                  fires_seen       [ NUM_CH];
  int unsigned                  n_hits;
  int unsigned                  n_fires;
  int unsigned                  n_stale_seq;
  int unsigned                  n_stale_cycle;
  int unsigned                  n_wrap;
  int unsigned                  max_latency;
  int                           busy_ch          [NUM_ENG];
  logic            [NUM_CH-1:0] rearm_prev;
  bit                           in_reset = 1'b0;

  // Sequence numbers of each channel, with gaps for frames dropped before the trigger
  longint unsigned              next_number      [ NUM_CH];
  longint unsigned              arm_number       [ NUM_CH];
  int unsigned                  undecided        [ NUM_CH];

  // Capture side: expected jobs, decisions in frame order (1 for a frame with a job),
  // active captures
  cap_job_t                     job_q            [ NUM_CH] [$];
  int unsigned                  job_push_at      [ NUM_CH] [$];
  bit                           dec_tok          [ NUM_CH] [$];
  int unsigned                  dec_last_at      [ NUM_CH] [$];
  bit                           dec_held         [ NUM_CH] [$];
  bit                           busy_prev        [ NUM_CH];
  bit                           active_ref       [ NUM_CH];
  bit                           active_prev      [ NUM_CH];
  bit                           ready_prev       [ NUM_CH];
  bit                           ready_prev2      [ NUM_CH];
  int unsigned                  passed           [ NUM_CH];
  longint unsigned              end_at           [ NUM_CH];
  int unsigned                  n_jobs;
  int unsigned                  n_jobs_8192;
  int unsigned                  n_never_jobs;
  int unsigned                  n_cut_jobs = 0;
  int unsigned                  n_wrap_kept;
  longint unsigned              next_start       [ NUM_CH];
  bit                           count_top_ref    [ NUM_CH];
  bit                           count_wrap_ref   [ NUM_CH];
  bit                           wrapped_q        [NUM_ENG] [$];
  int unsigned                  n_long_frames;
  int unsigned                  n_cap_skips;
  int unsigned                  n_never;
  int unsigned                  n_job_wait;
  int unsigned                  n_skip_waiting;
  int unsigned                  n_held;
  int unsigned                  max_decided;
  int unsigned                  max_held;
  int unsigned                  max_job_wait;
  int unsigned                  max_queued;
  int unsigned                  max_passed;
  cap_job_t                     job_prev;
  bit                           offer_prev_valid;
  int unsigned                  offer_last_ch;
  int unsigned                  n_offers;
  bit                           job_wait_prev;

  // A capture reaches back before the first stored sample only while the channel's sample
  // count has not wrapped
  function automatic cap_job_t job_of(input int unsigned ch, input frame_desc_t d,
                                      input bit wrapped);
    cap_job_t j;
    int unsigned pre;
    j.ch = CH_W'(ch);
    j.never_stored = !wrapped && (d.start_cnt < SCNT_W'(d.cfg.pre));
    // A zoom set that began less than PRE samples before the frame cuts the capture's start
    pre = d.cfg.pre;
    if (!j.never_stored && d.set_pre < d.cfg.pre) pre = d.set_pre;
    j.first_cnt = d.start_cnt - SCNT_W'(pre);
    j.samples = 17'(pre) + 17'(d.cfg.post);
    j.zset = d.zset;
    j.cut_off = 15'(d.cfg.pre - pre);
    j.seq = d.seq;
    j.ts = d.ts;
    j.log2n = d.cfg.log2n;
    j.hop = d.cfg.hop;
    j.pre = d.cfg.pre;
    j.post = d.cfg.post;
    return j;
  endfunction

  function automatic int unsigned queued();
    int unsigned n = 0;
    for (int c = 0; c < NUM_CH; c++) n += job_q[c].size();
    return n;
  endfunction

  // A result seen now was decided at the previous edge from the status seen then
  always @(posedge clk) begin
    if (!rst_n && job_valid) fail("capture job offered in reset");
    if (!rst_n || !unit_rst_n) begin
      rearm_prev <= '0;
      job_wait_prev = 1'b0;
      offer_prev_valid = 1'b0;
      offer_last_ch = 0;
      for (int e = 0; e < NUM_ENG; e++) begin
        pend[e].delete();
        last_at[e].delete();
        last_rearm[e].delete();
        wrapped_q[e].delete();
      end
      for (int c = 0; c < NUM_CH; c++) begin
        count_top_ref[c]  = 1'b0;
        count_wrap_ref[c] = 1'b0;
      end
      for (int c = 0; c < NUM_CH; c++) begin
        job_q[c].delete();
        job_push_at[c].delete();
        dec_tok[c].delete();
        dec_last_at[c].delete();
        dec_held[c].delete();
        busy_prev[c]     = 1'b0;
        active_ref[c]    = 1'b0;
        ready_prev[c]    = 1'b0;
        ready_prev2[c]   = 1'b0;
        fired_ref[c]     = 1'b0;
        arm_valid_ref[c] = 1'b0;
        undecided[c]     = 0;
        end_at[c]        = 0;
      end
      // The unit's reset register holds no value before its first edge
      if (in_reset && cycle > 2 && (cap_active != '0 || decided != '0 || fired != '0))
        fail("active capture, decision or fired status after a reset edge");
      in_reset = !unit_rst_n;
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
      // Follow the wrap of each channel's sample count beat by beat, as the specification's
      // counts since the enable require, and start again at a re-arm point 0
      for (int e = 0; e < NUM_ENG; e++) begin
        if (trig_pt[e].valid) begin
          int unsigned c;
          bit w;
          c = trig_pt[e].ch;
          w = count_wrap_ref[c] || (count_top_ref[c] && !trig_pt[e].desc.start_cnt[SCNT_W-1]);
          count_top_ref[c] = trig_pt[e].desc.start_cnt[SCNT_W-1];
          count_wrap_ref[c] = w;
          if (trig_pt[e].last) wrapped_q[e].push_back(w);
        end
      end
      for (int c = 0; c < NUM_CH; c++) begin
        if (rearm[c] && arm_seq[c] == '0) begin
          count_top_ref[c]  = 1'b0;
          count_wrap_ref[c] = 1'b0;
        end
      end
      for (int e = 0; e < NUM_ENG; e++) begin
        if (trig_pt[e].valid && trig_pt[e].last) begin
          last_at[e].push_back(cycle);
          last_rearm[e].push_back(rearm[trig_pt[e].ch]);
        end
        if (trig_res[e].valid) begin
          pend_t p;
          bit fire, stale_seq, stale_cycle, p_wrapped;
          int unsigned lat;
          if (pend[e].size() == 0 || last_at[e].size() == 0) begin
            fail($sformatf("pipeline %0d: unexpected result", e));
            continue;
          end
          p = pend[e].pop_front();
          lat = cycle - last_at[e].pop_front();
          p_wrapped = wrapped_q[e].pop_front();
          // A frame older than the channel's last re-arm point, or decided with a rearm at
          // its last point or its decision, cannot fire
          stale_cycle = last_rearm[e].pop_front() || rearm_prev[p.ch];
          stale_seq = arm_valid_ref[p.ch] && (p.number < arm_number_ref[p.ch]);
          if (lat > max_latency) max_latency = lat;
          if (lat > 8)
            fail($sformatf("pipeline %0d: result %0d cycles after the last point", e, lat));
          fire = p.armed && p.hit && !fired_ref[p.ch] && !stale_seq && !stale_cycle;
          if (p.armed && p.hit && !fired_ref[p.ch]) begin
            if (stale_seq) n_stale_seq++;
            else if (stale_cycle) n_stale_cycle++;
            if (stale_seq && (p.desc.seq > SEQ_W'(arm_number_ref[p.ch]))) n_wrap++;
          end
          if (trig_res[e].hit != (p.armed && p.hit) || trig_res[e].fired != fire)
            fail($sformatf(
                 "pipeline %0d ch %0d seq %0h: result h%0d f%0d, expected h%0d f%0d",
                 e,
                 p.ch,
                 p.desc.seq,
                 trig_res[e].hit,
                 trig_res[e].fired,
                 p.armed && p.hit,
                 fire
                 ));
          if (fire && busy_prev[p.ch]) begin
            skip_exp[p.ch] = 1'b1;
            n_cap_skips++;
            if (!active_prev[p.ch]) n_skip_waiting++;
          end else if (fire) begin
            job_q[p.ch].push_back(job_of(p.ch, p.desc, p_wrapped));
            job_push_at[p.ch].push_back(cycle);
            passed[p.ch] = 0;
            n_jobs++;
            if (p.desc.start_cnt < SCNT_W'(p.desc.cfg.pre)) n_never++;
            if (p.desc.start_cnt < SCNT_W'(p.desc.cfg.pre) && !p_wrapped) n_never_jobs++;
            else if (p.desc.set_pre < p.desc.cfg.pre) n_cut_jobs++;
            if (p.desc.start_cnt < SCNT_W'(p.desc.cfg.pre) && p_wrapped) n_wrap_kept++;
          end
          if (p.armed) begin
            dec_tok[p.ch].push_back(fire && !busy_prev[p.ch]);
            dec_last_at[p.ch].push_back(cycle - lat);
            dec_held[p.ch].push_back(dec_tok[p.ch].size() > 1);
            if (dec_tok[p.ch].size() > 1) n_held++;
          end
          if (fire) begin
            fire_now[p.ch] = 1'b1;
            fires_ref[p.ch]++;
            n_fires++;
          end
          if (p.armed && p.hit) n_hits++;
        end
      end

      // A job is offered unchanged until it is taken, and offered round robin
      if (job_wait_prev && (!job_valid || job !== job_prev))
        fail("capture job changed or withdrawn before it was taken");
      for (int c = 0; c < NUM_CH; c++) busy_now[c] = active_ref[c] || (job_q[c].size() != 0);
      if (job_valid && job_ready) begin
        int unsigned c;
        c = job.ch;
        if (job_q[c].size() == 0) begin
          fail($sformatf("ch %0d: unexpected capture job", c));
        end else begin
          int unsigned w;
          if (job !== job_q[c][0])
            fail($sformatf("ch %0d: job %p, expected %p", c, job, job_q[c][0]));
          if (job.log2n == LOG2N_W'(LOG2N_MAX)) n_jobs_8192++;
          void'(job_q[c].pop_front());
          w = cycle - job_push_at[c].pop_front();
          if (w > max_job_wait) max_job_wait = w;
          if (passed[c] > max_passed) max_passed = passed[c];
          if (passed[c] > NUM_CH - 1)
            fail($sformatf("ch %0d: job passed over %0d times", c, passed[c]));
        end
        for (int d = 0; d < NUM_CH; d++) if (d != int'(c) && ready_prev[d]) passed[d]++;
        accepted[c] = 1'b1;
        end_at[c]   = cycle + (end_fast ? 1 : $urandom_range(1, 300));
      end
      // A new offer is the first job after the last one offered that could be offered then
      if (job_valid && !job_wait_prev) begin
        int unsigned gap_new;
        gap_new = (job.ch - offer_last_ch - 1) % NUM_CH;
        for (int d = 0; d < NUM_CH; d++) begin
          if (ready_prev2[d] && d != int'(job.ch) && !(offer_prev_valid && d == int'(job_prev.ch))
              && ((d - offer_last_ch - 1) % NUM_CH) < gap_new)
            fail($sformatf("ch %0d offered ahead of ch %0d after ch %0d", job.ch, d, offer_last_ch
                 ));
        end
        offer_last_ch = job.ch;
        n_offers++;
      end
      offer_prev_valid = job_valid;
      if (job_valid && !job_ready) n_job_wait++;
      job_wait_prev = job_valid && !job_ready;
      job_prev = job;
      if (queued() > max_queued) max_queued = queued();

      // Decisions go out in frame order, one a cycle, and a job's when it is taken
      for (int c = 0; c < NUM_CH; c++) begin
        if (accepted[c]) begin
          if (dec_tok[c].size() == 0 || !dec_tok[c][0]) begin
            fail($sformatf("ch %0d: job taken before older decisions went out", c));
          end else begin
            void'(dec_tok[c].pop_front());
            void'(dec_last_at[c].pop_front());
            void'(dec_held[c].pop_front());
          end
          dec_exp[c] = 1'b1;
        end else if (dec_tok[c].size() != 0 && !dec_tok[c][0]) begin
          int unsigned d;
          void'(dec_tok[c].pop_front());
          d = cycle - dec_last_at[c].pop_front();
          if (dec_held[c].pop_front()) begin
            if (d > max_held) max_held = d;
          end else begin
            if (d > max_decided) max_decided = d;
            if (d > 8) fail($sformatf("ch %0d: decided %0d cycles after the last point", c, d));
          end
          dec_exp[c] = 1'b1;
        end
        if (decided[c] && undecided[c] != 0) undecided[c]--;
      end

      // A job whose older decisions have gone out is offered within two cycles
      for (int c = 0; c < NUM_CH; c++) begin
        if (!job_valid && ready_prev2[c] && ready_prev[c] && job_push_at[c].size() != 0
            && job_push_at[c][0] + 2 <= cycle)
          fail($sformatf("ch %0d: waiting job not offered", c));
        ready_prev2[c] = ready_prev[c];
        ready_prev[c]  = dec_tok[c].size() != 0 && dec_tok[c][0] && !accepted[c];
      end

      for (int c = 0; c < NUM_CH; c++) begin
        if (decided[c] != dec_exp[c])
          fail($sformatf("ch %0d: decided %0d, expected %0d", c, decided[c], dec_exp[c]));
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
        if (rearm_prev[c] && fire_now[c]) fail($sformatf("ch %0d: fired with its rearm", c));
        fired_ref[c] = (fired_ref[c] && !rearm_prev[c]) || fire_now[c];
        if (evt[c].trigger) fires_seen[c]++;
        if (fired[c] != fired_ref[c])
          fail($sformatf("ch %0d fired %0d, expected %0d", c, fired[c], fired_ref[c]));
        // The re-arm point of a rearm sampled now applies from the next decision on
        if (rearm[c]) begin
          arm_valid_ref[c]  = 1'b1;
          arm_number_ref[c] = arm_number[c];
        end
      end
      rearm_prev <= rearm;
    end
  end

  // Frames of eight-point beats. The spacing gives a beat every 1, 2 or 4 cycles, as the
  // detector sends for D = 1, 2 and 4, or random gaps.
  int unsigned n_spacing[4];
  int unsigned n_lane_only[LANES];
  int unsigned n_dead_above;
  int unsigned n_gaps;

  // Take the next frame number of a channel, skipping dropped frames now and then. The
  // descriptor carries its low 32 bits.
  function automatic longint unsigned take_number(input int unsigned ch);
    longint unsigned number;
    number = next_number[ch];
    if (($urandom % 4) == 0) begin
      number += $urandom_range(1, 3);
      n_gaps++;
    end
    next_number[ch] = number + 1;
    return number;
  endfunction

  // Drive the re-arm point of a rearm
  function automatic void set_arm(input int unsigned ch, input longint unsigned number);
    rearm[ch] = 1'b1;
    arm_number[ch] = number;
    arm_seq[ch] = SEQ_W'(number);
  endfunction

  task automatic run_pipe(int unsigned e);
    for (int f = 0; f < FRAMES / NUM_ENG; f++) begin
      int unsigned ch, beats, level, spacing, kind, hit_beat, hit_lane, above, tries;
      frame_desc_t desc;
      longint unsigned number;
      bit armed, hit, dead_above;
      armed = ($urandom % 4) != 0;
      // Keep each channel's undecided armed frames within the armed list
      tries = 0;
      forever begin
        ch = $urandom % NUM_CH;
        if (busy_ch[1-e] != int'(ch) && (!armed || undecided[ch] < ARM_LIMIT)) break;
        tries++;
        if (tries % 8 == 0) @(negedge clk);
      end
      busy_ch[e] = ch;
      if (armed) undecided[ch]++;
      // Now and then the 512 beats of a 4096-point trace, the longest at any N
      beats = (($urandom % 32) == 0) ? 512 : 1 << ($urandom % 6);
      if (beats == 512) n_long_frames++;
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
      number = take_number(ch);
      desc.seq = SEQ_W'(number);
      desc.ts = {$urandom(), $urandom()};
      desc.cfg.arm = armed;
      desc.cfg.pre = 15'($urandom());
      desc.cfg.post = 16'($urandom());
      desc.zset = zset_t'($urandom());
      // Half the frames lie deep in their zoom set, the others near its start
      desc.set_pre = (($urandom % 2) == 0) ? '1 : SET_PRE_W'($urandom_range(0, 2 * desc.cfg.pre));
      desc.cfg.log2n = LOG2N_W'($urandom_range(LOG2N_MIN, LOG2N_MAX));
      desc.cfg.hop = HOP_W'($urandom());
      desc.start_cnt = SCNT_W'(next_start[ch]);
      next_start[ch] += $urandom_range(16, 8192);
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
      pend[e].push_back('{ch: ch, hit: hit, armed: armed, number: number, desc: desc});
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
  bit          end_fast = 1'b0;

  // One armed beat whose first lane is above its mask
  task automatic send_hit(input int unsigned e, input int unsigned ch);
    @(negedge clk);
    set_hit(e, ch);
    @(negedge clk);
    trig_pt[e].valid = 1'b0;
  endtask

  function automatic void set_hit(input int unsigned e, input int unsigned ch);
    set_frame(e, ch, 1'b1);
  endfunction

  // One armed beat, above its mask in the first lane or below it
  function automatic void set_frame(input int unsigned e, input int unsigned ch, input bit hit);
    set_frame_at(e, ch, hit, 50000 + ch, 100);
  endfunction

  function automatic void set_frame_at(input int unsigned e, input int unsigned ch, input bit hit,
                                       input logic [SCNT_W-1:0] start, input logic [14:0] pre);
    frame_desc_t desc;
    longint unsigned number;
    desc = '0;
    desc.ch = CH_W'(ch);
    desc.seq = SEQ_W'(next_number[ch]);
    number = next_number[ch];
    next_number[ch]++;
    desc.start_cnt = start;
    desc.cfg.arm = 1'b1;
    desc.cfg.pre = pre;
    desc.cfg.post = 200;
    desc.set_pre = '1;
    trig_pt[e] = '0;
    trig_pt[e].valid = 1'b1;
    trig_pt[e].ch = CH_W'(ch);
    trig_pt[e].armed = 1'b1;
    trig_pt[e].last = 1'b1;
    trig_pt[e].live = 8'h01;
    trig_pt[e].value[0] = 16'd100;
    trig_pt[e].mask[0] = hit ? 16'd10 : 16'd200;
    trig_pt[e].desc = desc;
    undecided[ch]++;
    pend[e].push_back('{ch: ch, hit: hit, armed: 1'b1, number: number, desc: desc});
  endfunction

  task automatic send_at(input int unsigned e, input int unsigned ch, input bit hit,
                         input logic [SCNT_W-1:0] start, input logic [14:0] pre);
    @(negedge clk);
    set_frame_at(e, ch, hit, start, pre);
    @(negedge clk);
    trig_pt[e].valid = 1'b0;
  endtask

  task automatic send_miss(input int unsigned e, input int unsigned ch);
    @(negedge clk);
    set_frame(e, ch, 1'b0);
    @(negedge clk);
    trig_pt[e].valid = 1'b0;
  endtask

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

  // Rearm channels now and then. The re-arm point is the channel's next frame or one of the
  // two after it, so that frames still to come can be older than the point.
  bit stop_rearm;
  task automatic run_rearm();
    while (!stop_rearm) begin
      @(negedge clk);
      rearm = '0;
      if (($urandom % 30) == 0) begin
        int unsigned c;
        c = $urandom % NUM_CH;
        rearm[c] = 1'b1;
        set_arm(c, next_number[c] + $urandom_range(0, 2));
      end
    end
    rearm = '0;
  endtask

  // Rearm the given channels with their next frame as the re-arm point
  task automatic rearm_now(input logic [NUM_CH-1:0] chans);
    @(negedge clk);
    rearm = chans;
    for (int c = 0; c < NUM_CH; c++) if (chans[c]) set_arm(c, next_number[c]);
    @(negedge clk);
    rearm = '0;
  endtask

  // Wait for every job to be taken and every capture to end, then rearm every channel at its
  // next frame so that a directed case does not depend on what the random frames left behind.
  int unsigned wait_cycles;
  task automatic settle();
    wait_cycles = 0;
    while ((job_valid || cap_active != '0 || decided != '0) && wait_cycles < 400) begin
      @(negedge clk);
      wait_cycles++;
    end
    if (job_valid || cap_active != '0) fail("jobs or captures still open before a directed case");
    // Checked here too, since the reset case clears the expected jobs
    for (int c = 0; c < NUM_CH; c++) begin
      if (job_q[c].size() != 0) fail($sformatf("ch %0d: capture job never offered", c));
      if (dec_tok[c].size() != 0) fail($sformatf("ch %0d: decision never sent", c));
    end
    rearm_now('1);
    @(negedge clk);
    if (fired != '0) fail("fired status not cleared by a rearm");
  endtask

  // Wait for the result of pipeline e and check its fired bit
  task automatic expect_result(input int unsigned e, input bit fire, input string what);
    wait_cycles = 0;
    while (!trig_res[e].valid && wait_cycles < 8) begin
      @(negedge clk);
      wait_cycles++;
    end
    if (!trig_res[e].valid) fail($sformatf("%s: no result", what));
    else if (trig_res[e].fired != fire)
      fail($sformatf("%s: fired %0d, expected %0d", what, trig_res[e].fired, fire));
    @(negedge clk);
  endtask

  int unsigned queued_random;
  int unsigned skip_waiting0;
  int unsigned held0;
  int unsigned stale_seq0;
  int unsigned stale_cycle0;
  int unsigned never0;
  int unsigned kept0;

  initial begin
    rst_n = 1'b0;
    trig_pt = '0;
    rearm = '0;
    arm_seq = '0;
    cap_end = '0;
    job_ready = 1'b0;
    job_wait_prev = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      busy_prev[c]   = 1'b0;
      active_ref[c]  = 1'b0;
      end_at[c]      = 0;
      passed[c]      = 0;
      // Half the channels start just below the wrap of the sequence numbers
      next_number[c] = (c % 2 == 0) ? 64'hFFFF_FFC0 + ($urandom % 32) : 64'($urandom());
    end
    // Channel 3 starts half the number space away from its directed case's wrap
    next_number[3] = 64'h8000_0000 + ($urandom % 1024);
    // Half the channels start their sample counts at 0, the others cross the count's wrap
    for (int c = 0; c < NUM_CH; c++) begin
      next_start[c] = (c < NUM_CH / 2) ? $urandom_range(0, 3000) :
          64'h1_0000_0000 - $urandom_range(20000, 120000);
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
    repeat (2) @(negedge clk);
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
    if (pend[0].size() + pend[1].size() != 0) fail("results missing");
    if (n_fires == 0 || n_hits <= n_fires) fail("firings and repeat hits not both exercised");
    if (n_stale_seq == 0) fail("no frame older than its re-arm point met a clear fired status");
    for (int i = 0; i < 3; i++)
    if (n_spacing[i] == 0) fail($sformatf("no armed frame with a beat every %0d cycles", 1 << i));
    for (int l = 0; l < LANES; l++)
    if (n_lane_only[l] == 0) fail($sformatf("no armed frame hit in lane %0d alone", l));
    if (n_dead_above == 0) fail("no armed frame with only a lane that is not live above its mask");
    if (n_long_frames == 0) fail("no frame of 512 beats, a 4096-point trace");
    if (n_jobs_8192 == 0) fail("no capture job of an 8192-point frame");
    $display("frames of 512 beats %0d, capture jobs of 8192-point frames %0d", n_long_frames,
             n_jobs_8192);
    queued_random = max_queued;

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
    rearm_now(8'h10);
    send_hit(1, 4);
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

    // Every channel fires while the reader takes nothing, two firings per pipeline and
    // more: each job keeps its place until it is taken
    $display("eight capture jobs waiting at once");
    settle();
    ready_hold <= 1'b1;
    for (int c = 0; c < NUM_CH; c++) send_hit(c % 2, c);
    repeat (4) @(negedge clk);
    if (queued() != NUM_CH) fail($sformatf("%0d jobs waiting, expected %0d", queued(), NUM_CH));
    if (!job_valid) fail("no job offered while eight wait");
    ready_hold <= 1'b0;
    wait_cycles = 0;
    while (queued() != 0 && wait_cycles < 4 * NUM_CH) begin
      @(negedge clk);
      wait_cycles++;
    end
    if (queued() != 0) fail("jobs still waiting after the reader became ready");

    // With channel 3 offered and channels 2 and 5 waiting, channel 5 comes next
    $display("round robin after channel 3");
    settle();
    ready_hold <= 1'b1;
    send_hit(0, 3);
    send_hit(1, 2);
    send_hit(0, 5);
    repeat (3) @(negedge clk);
    if (!(job_valid && job.ch == 3)) fail("ch 3: job not offered first");
    ready_hold <= 1'b0;
    wait_cycles = 0;
    while (job_valid && job.ch == 3 && wait_cycles < 8) begin
      @(negedge clk);
      wait_cycles++;
    end
    if (!(job_valid && job.ch == 5)) fail("ch 5: not offered next after ch 3");

    // Frames older than the re-arm point do not fire, across the wrap of the sequence
    // numbers and with the re-arm frame itself dropped
    $display("rearm with older frames still to come");
    settle();
    stale_seq0 = n_stale_seq;
    stale_cycle0 = n_stale_cycle;
    next_number[3] = ((next_number[3] >> 32) << 32) + 64'hFFFF_FFFF;
    @(negedge clk);
    set_arm(3, next_number[3] + 2);
    @(negedge clk);
    rearm = '0;
    send_hit(0, 3);
    expect_result(0, 1'b0, "ch 3 frame ffffffff before the re-arm point");
    send_hit(1, 3);
    expect_result(1, 1'b0, "ch 3 frame 0 before the re-arm point");
    if (fired[3]) fail("ch 3: fired by a frame older than the re-arm point");
    next_number[3]++;
    send_hit(0, 3);
    expect_result(0, 1'b1, "ch 3 frame 2 after the dropped re-arm frame");
    if (n_stale_seq != stale_seq0 + 2) fail("ch 3: older frames not counted as stale");

    // A rearm with the last point or with the decision blocks the frame even when its
    // re-arm point is the frame itself
    $display("rearm in the cycle of the last point and of the decision");
    settle();
    @(negedge clk);
    set_hit(0, 6);
    set_arm(6, next_number[6] - 1);
    @(negedge clk);
    trig_pt[0].valid = 1'b0;
    rearm = '0;
    expect_result(0, 1'b0, "ch 6 rearm with the last point");
    @(negedge clk);
    set_hit(1, 6);
    @(negedge clk);
    trig_pt[1].valid = 1'b0;
    set_arm(6, next_number[6] - 1);
    @(negedge clk);
    rearm = '0;
    expect_result(1, 1'b0, "ch 6 rearm with the decision");
    send_hit(0, 6);
    expect_result(0, 1'b1, "ch 6 frame after both rearms");
    if (n_stale_cycle != stale_cycle0 + 2) fail("ch 6: rearm cycles not counted as stale");

    // A re-arm point passed by a decided frame no longer counts, even half the number space
    // of frames later
    $display("re-arm point passed long ago");
    settle();
    send_miss(0, 1);
    next_number[1] += 64'h4000_0000;
    send_miss(1, 1);
    next_number[1] += 64'h4000_0004;
    send_hit(0, 1);
    expect_result(0, 1'b1, "ch 1 frame half the number space after its re-arm point");

    // A capture that reaches back across the wrap of the sample count keeps its samples, and
    // after a re-arm point 0, as at an enable, one that reaches back before count 0 is never
    // stored again
    $display("captures across the wrap of the sample count");
    settle();
    never0 = n_never_jobs;
    kept0  = n_wrap_kept;
    send_at(0, 4, 1'b0, 32'hFFFF_F000, 15'd1500);
    expect_result(0, 1'b0, "ch 4 frame before the count wraps");
    send_at(1, 4, 1'b1, 32'h0000_0100, 15'd1500);
    expect_result(1, 1'b1, "ch 4 frame after the count wrapped");
    settle();
    next_number[4] = ((next_number[4] >> 32) + 1) << 32;
    rearm_now(8'h10);
    send_at(0, 4, 1'b1, 32'h0000_0100, 15'd1500);
    expect_result(0, 1'b1, "ch 4 frame after a re-arm point 0");
    settle();
    if (n_wrap_kept != kept0 + 1) fail("ch 4: capture across the count wrap not kept");
    if (n_never_jobs != never0 + 1) fail("ch 4: capture before count 0 not marked never stored");

    // Six decisions wait behind a job. The channel's next job, which comes while they are
    // still going out, is offered only after them.
    $display("next job behind older decisions");
    settle();
    ready_hold <= 1'b1;
    send_hit(0, 5);
    for (int k = 0; k < 6; k++) send_miss(k % 2, 5);
    rearm_now(8'h20);
    repeat (2) @(negedge clk);
    if (decided[5] || !job_valid) fail("ch 5: decisions not held behind the waiting job");
    end_fast = 1'b1;
    ready_hold <= 1'b0;
    wait_cycles = 0;
    while (!cap_active[5] && wait_cycles < 8) begin
      @(negedge clk);
      wait_cycles++;
    end
    // Decide the next frame in the cycle the short capture has ended
    if (dec_tok[5].size() < 4) fail("ch 5: held decisions gone before the next firing");
    set_hit(1, 5);
    @(negedge clk);
    trig_pt[1].valid = 1'b0;
    expect_result(1, 1'b1, "ch 5 firing while older decisions go out");
    repeat (12) @(negedge clk);
    end_fast = 1'b0;
    if (job_q[5].size() != 0) fail("ch 5: second job not taken");

    // Reset with a job waiting, then a firing frame in the first cycle after the reset lag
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
    repeat (2) @(negedge clk);
    send_hit(0, 2);
    wait_cycles = 0;
    while (!cap_active[2] && wait_cycles < 10) begin
      @(negedge clk);
      wait_cycles++;
    end
    if (!cap_active[2]) fail("capture after reset not active");
    if (n_wrap == 0) fail("no frame older than its re-arm point across the wrap");
    $display("jobs cut at the start of their zoom set: %0d", n_cut_jobs);
    if (n_cut_jobs == 0) fail("no capture job cut at the start of its zoom set");
    if (n_jobs == 0 || n_cap_skips == 0 || n_never == 0 || n_job_wait == 0)
      fail("capture jobs, skips, never-stored jobs or a waiting job not exercised");
    repeat (8) @(negedge clk);
    for (int c = 0; c < NUM_CH; c++) begin
      if (job_q[c].size() != 0) fail($sformatf("ch %0d: capture job never offered", c));
      if (fires_seen[c] != fires_ref[c])
        fail($sformatf("ch %0d trigger events %0d, expected %0d", c, fires_seen[c], fires_ref[c]));
    end
    $display(
        "capture jobs %0d (never stored %0d), skipped while active %0d, cycles a job waited %0d",
        n_jobs, n_never, n_cap_skips, n_job_wait);
    $display(
        "most jobs waiting at once %0d (%0d in the random frames), most passed over while ready %0d",
        max_queued, queued_random, max_passed);
    $display("offers checked for round-robin order %0d", n_offers);
    $display("armed frames with a beat every 1, 2, 4 cycles and with gaps: %0d %0d %0d %0d",
             n_spacing[0], n_spacing[1], n_spacing[2], n_spacing[3]);
    $display("armed frames hit in one lane alone: %p", n_lane_only);
    $display("hits %0d, firings %0d, decisions held %0d, sequence gaps %0d", n_hits, n_fires,
             n_held, n_gaps);
    $display(
        "hits kept from firing: older than the re-arm point %0d (%0d across the wrap), rearm in the cycle %0d",
        n_stale_seq, n_wrap, n_stale_cycle);
    $display("RESULT trig_result_latency %0d cycles (target at most 8 after the last point)",
             max_latency);
    $display(
        "RESULT trig_decided_latency %0d cycles (target at most 8 after the last point, frames that no job holds back)",
        max_decided);
    $display(
        "RESULT trig_held_latency %0d cycles (most, frames held behind a job of their channel)",
        max_held);
    $display("RESULT trig_job_wait %0d cycles (most, from the firing to the take)", max_job_wait);
    if (errors == 0) $display("TEST PASSED trigger: %0d frames", FRAMES);
    else $display("TEST FAILED trigger: %0d errors", errors);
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
