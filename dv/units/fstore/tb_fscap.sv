// Capture reader testbench

`timescale 1ns / 1ps

module tb_fscap;
  import hth_pkg::*;

  localparam int unsigned WATCHDOG = 3_000_000;
  localparam int unsigned PART_GRANULES = 8;
  localparam realtime PERIOD = 12.5;

  logic                                   clk = 1'b0;
  logic                                   rst_n = 1'b0;
  static_cfg_t [ NUM_CH-1:0]              static_cfg;
  logic                                   wr_valid;
  fs_wr_t                                 wr;
  logic        [NUM_ENG-1:0]              req_valid;
  logic        [NUM_ENG-1:0]              req_ready;
  s1_req_t     [NUM_ENG-1:0]              req;
  fs_stream_t  [NUM_ENG-1:0]              stream;
  rd_prog_t    [NUM_ENG-1:0]              rd_prog;
  logic        [ NUM_CH-1:0]              enable;
  logic        [ NUM_CH-1:0][ SCNT_W-1:0] wr_cnt;
  ch_evt_t     [ NUM_CH-1:0]              intake_evt;
  logic                                   job_valid;
  logic                                   job_ready;
  cap_job_t                               job;
  logic        [ NUM_CH-1:0]              hold_valid;
  logic        [ NUM_CH-1:0][ SCNT_W-1:0] hold_cnt;
  logic                                   cap_valid;
  logic        [ NUM_CH-1:0]              cap_ready;
  cap_beat_t                              cap;
  ch_evt_t     [ NUM_CH-1:0]              evt;
  logic        [ NUM_CH-1:0][ZRCNT_W-1:0] zoom_restarts = '0;

  always #(PERIOD / 2) clk = !clk;

  hth_fstore dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_static_cfg    (static_cfg),
      .i_wr_valid      (wr_valid),
      .i_wr            (wr),
      .i_s1_req_valid  (req_valid),
      .o_s1_req_ready  (req_ready),
      .i_s1_req        (req),
      .o_stream        (stream),
      .o_rd_prog       (rd_prog),
      .i_enable        (enable),
      .i_wr_cnt        (wr_cnt),
      .i_intake_evt    (intake_evt),
      .i_zoom_restarts (zoom_restarts),
      .i_cap_job_valid (job_valid),
      .o_cap_job_ready (job_ready),
      .i_cap_job       (job),
      .o_cap_hold_valid(hold_valid),
      .o_cap_hold_cnt  (hold_cnt),
      .o_cap_valid     (cap_valid),
      .i_cap_ready     (cap_ready),
      .o_cap           (cap),
      .o_evt           (evt)
  );

  int unsigned errors = 0;
  longint unsigned cycle = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors < 30) $display("ERROR at cycle %0d: %s", cycle, msg);
  endtask

  // Channel writers in the intake's manner: counts, offsets, partial words at frame ends
  int unsigned                 part_size          [NUM_CH];
  int unsigned                 part_base          [NUM_CH];
  int unsigned                 woff               [NUM_CH];
  int unsigned                 wcnt               [NUM_CH];
  logic        [          3:0] flushed            [NUM_CH];
  logic        [FS_WORD_W-1:0] stage              [NUM_CH];
  int unsigned                 frame_gap          [NUM_CH];
  logic        [         31:0] hist               [NUM_CH] [$];
  int unsigned                 rate               [NUM_CH];
  int unsigned                 drops              [NUM_CH];
  bit                          writing = 1'b0;
  bit                          pin_valid          [NUM_CH];
  int unsigned                 pin_cnt            [NUM_CH];
  bit                          en_seen            [NUM_CH];
  int                          flush_delay        [NUM_CH];
  int unsigned                 n_flush = 0;
  bit                          round_robin = 1'b0;
  int                          rr_ch = 0;

  task automatic set_partitions(input int unsigned granules);
    for (int c = 0; c < NUM_CH; c++) begin
      static_cfg[c] = '0;
      static_cfg[c].fs_base = GRAN_W'(c * granules);
      static_cfg[c].fs_count = GCNT_W'(granules);
      part_base[c] = c * granules * FS_GRAN_SAMPLES;
      part_size[c] = granules * FS_GRAN_SAMPLES;
    end
  endtask

  task automatic restart_channel(input int unsigned c);
    woff[c] = 0;
    wcnt[c] = 0;
    flushed[c] = '0;
    frame_gap[c] = $urandom_range(0, 20);
    flush_delay[c] = -1;
    hist[c].delete();
  endtask

  // A sample that would overwrite a held one is dropped, as the intake does
  function automatic bit space_for(input int unsigned c);
    if (hold_valid[c] && (wcnt[c] - hold_cnt[c] >= part_size[c])) return 1'b0;
    if (pin_valid[c] && (wcnt[c] - pin_cnt[c] >= part_size[c])) return 1'b0;
    return 1'b1;
  endfunction

  task automatic put_sample(input int unsigned c, output logic do_wr, output fs_wr_t w);
    int unsigned lane;
    logic [3:0] filled;
    logic frame_end;
    logic [31:0] value;
    lane = woff[c] % 4;
    value = $urandom();
    stage[c][32*lane+:32] = value;
    hist[c].push_back(value);
    frame_end = (frame_gap[c] == 0);
    frame_gap[c] = frame_end ? 16 + $urandom_range(0, 40) : frame_gap[c] - 1;
    filled = 4'((5'd2 << lane) - 1);
    do_wr = (lane == 3) || frame_end;
    w.waddr = FS_WADDR_W'((part_base[c] + woff[c]) / 4);
    w.smask = (lane == 3) ? ~flushed[c] : (filled & ~flushed[c]);
    w.data = stage[c];
    if (do_wr) flushed[c] = (lane == 3) ? 4'd0 : (flushed[c] | w.smask);
    wcnt[c]++;
    woff[c] = (woff[c] + 1 == part_size[c]) ? 0 : woff[c] + 1;
  endtask

  // A disabled channel's partial word is written a few cycles later, as the intake does
  function automatic bit flush_due(output int unsigned fc);
    for (int c = 0; c < NUM_CH; c++) begin
      if (flush_delay[c] == 0) begin
        fc = c;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // One sample per clock for a channel picked by its rate weight
  always @(negedge clk) begin
    logic do_wr;
    fs_wr_t w;
    int unsigned fc;
    wr_valid   <= 1'b0;
    intake_evt <= '0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (en_seen[c] && !enable[c] && (woff[c] % 4 != 0)
          && ((4'((1 << (woff[c] % 4)) - 1) & ~flushed[c]) != 0))
        flush_delay[c] = $urandom_range(1, 12);
      else if (flush_delay[c] > 0) flush_delay[c]--;
      en_seen[c] = enable[c];
    end
    if (rst_n && flush_due(fc)) begin
      w.waddr = FS_WADDR_W'((part_base[fc] + woff[fc]) / 4);
      w.smask = 4'((1 << (woff[fc] % 4)) - 1) & ~flushed[fc];
      w.data  = stage[fc];
      flushed[fc] |= w.smask;
      flush_delay[fc] = -1;
      wr_valid <= 1'b1;
      wr <= w;
      n_flush++;
    end else if (rst_n && writing) begin
      int unsigned total;
      int unsigned pick;
      int c;
      total = 0;
      for (int k = 0; k < NUM_CH; k++) total += enable[k] ? rate[k] : 0;
      c = -1;
      if (round_robin) begin
        if (enable[rr_ch]) c = rr_ch;
        rr_ch = (rr_ch + 1) % NUM_CH;
      end else if (total != 0) begin
        pick = $urandom_range(0, total - 1);
        for (int k = 0; k < NUM_CH; k++) begin
          if (c < 0 && enable[k]) begin
            if (pick < rate[k]) c = k;
            else pick -= rate[k];
          end
        end
      end
      if (c >= 0) begin
        if (!space_for(c)) begin
          intake_evt[c].sample_drop <= 1'b1;
          drops[c]++;
        end else begin
          put_sample(c, do_wr, w);
          wr_cnt[c] <= wcnt[c];
          if (do_wr) begin
            wr_valid <= 1'b1;
            wr <= w;
          end
        end
      end
    end
  end

  // Reference captures
  typedef struct {
    bit              busy;
    bit              offered;
    bit              accepted;
    bit              skip;
    int unsigned     first;
    int unsigned     len;
    int unsigned     samples;
    cap_job_t        job;
    int unsigned     hdr_seen;
    int unsigned     reads;
    longint unsigned ready_since;
    bit              trunc;
    bit              zcut;
  } cap_ref_t;

  cap_ref_t                  cref               [NUM_CH];
  logic        [      127:0] beats              [NUM_CH] [$];
  bit                        en_prev            [NUM_CH];
  int unsigned               n_done = 0;
  int unsigned               n_skipped = 0;
  int unsigned               n_trunc = 0;
  int unsigned               n_trunc_dis = 0;
  int unsigned               n_rot              [     4];
  int unsigned               n_zero = 0;
  int unsigned               n_wait_post = 0;
  int unsigned               interval_max = 0;
  bit                        measure = 1'b0;
  int unsigned               max_active = 0;
  bit                        drop_seen          [NUM_CH];
  int unsigned               drop_cnt           [NUM_CH];
  int unsigned               last_len           [NUM_CH];
  int unsigned               n_drop_cases = 0;
  int unsigned               n_stalls = 0;
  int unsigned               reads_lag          [NUM_CH];
  realtime                   taken_time         [NUM_CH];
  bit                        rst_prev = 1'b1;
  bit                        rst_prev2 = 1'b1;
  bit                        stall_prev = 1'b0;
  cap_beat_t                 cap_prev;

  // Zoom sets as the reader sees them: the restart count of the previous edge, and the first
  // count of every set
  logic        [ZRCNT_W-1:0] zseen              [NUM_CH];
  int unsigned               zstart             [NUM_CH] [int unsigned];
  bit                        zoom_random = 1'b0;
  int unsigned               offer_set_age = 0;
  int unsigned               offer_cut_off = 0;
  int unsigned               n_zcut_start = 0;
  int unsigned               n_zcut_take = 0;
  int unsigned               n_zcut_wait = 0;
  int unsigned               n_zlost = 0;
  int unsigned               n_zrestarts = 0;

  function automatic void clear_ref(input int unsigned c);
    cref[c].busy = 1'b0;
    cref[c].offered = 1'b0;
    cref[c].accepted = 1'b0;
    cref[c].skip = 1'b0;
    cref[c].first = 0;
    cref[c].len = 0;
    cref[c].samples = 0;
    cref[c].job = '0;
    cref[c].hdr_seen = 0;
    cref[c].reads = 0;
    cref[c].ready_since = 0;
    cref[c].trunc = 1'b0;
    cref[c].zcut = 1'b0;
    beats[c].delete();
  endfunction

  task automatic check_record(input int unsigned c);
    int unsigned nb;
    logic [127:0] h0, h1;
    logic [15:0] flags;
    bit trunc;
    trunc = cref[c].trunc;
    nb = (cref[c].len + 3) / 4;
    if (beats[c].size() != nb + HDR_BEATS) begin
      fail($sformatf(
           "ch %0d: %0d beats, expected %0d payload and 4 header (len %0d)",
           c,
           beats[c].size(),
           nb,
           cref[c].len
           ));
      return;
    end
    for (int j = 0; j < int'(nb); j++) begin
      for (int k = 0; k < 4; k++) begin
        logic [31:0] want;
        logic [31:0] got;
        int unsigned idx;
        idx  = 4 * j + k;
        want = (idx < cref[c].len) ? hist[c][cref[c].first+idx] : 32'd0;
        got  = beats[c][j][32*k+:32];
        if (got !== want)
          fail($sformatf(
               "ch %0d: sample %0d (first %0d len %0d) got %08h want %08h",
               c,
               idx,
               cref[c].first,
               cref[c].len,
               got,
               want
               ));
      end
    end
    flags = 16'h0008 | (trunc ? 16'h0010 : 16'h0000) | (cref[c].zcut ? 16'h0080 : 16'h0000);
    h0 = {cref[c].job.ts, cref[c].job.seq, 8'd0, 4'd0, cref[c].job.log2n, 5'd0, CH_W'(c), 8'd3};
    h1 = {
      cref[c].job.zset,
      2'd0,
      cref[c].job.hop,
      cref[c].job.post,
      1'b0,
      cref[c].job.pre,
      32'(4 * cref[c].len),
      flags,
      16'd0
    };
    if (beats[c][nb] !== h0) fail($sformatf("ch %0d: header beat 0 %032h", c, beats[c][nb]));
    if (beats[c][nb+1] !== h1)
      fail($sformatf("ch %0d: header beat 1 %032h want %032h", c, beats[c][nb+1], h1));
    if (beats[c][nb+2] !== 128'(cref[c].job.cut_off) || beats[c][nb+3] !== '0)
      fail($sformatf("ch %0d: header beat 2 not the cut offset or beat 3 not zero", c));
    if (cref[c].zcut && cref[c].job.cut_off != 0) n_zcut_start++;
    last_len[c] = cref[c].len;
    n_done++;
    if (trunc) n_trunc++;
    if (trunc && !enable[c]) n_trunc_dis++;
    if (cref[c].len == 0) n_zero++;
    n_rot[cref[c].first%4]++;
  endtask

  // Follow acceptance, cuts, skips and beats at every edge
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED watchdog at cycle %0d", cycle);
      $finish;
    end
    // The beat and job ready registers clear at the second edge in reset, one edge after the
    // unit's registered reset has fallen
    if (!rst_n && !rst_prev && !rst_prev2 && (cap_valid || job_ready))
      fail("beat or job ready offered after the second edge in reset");
    if (rst_n && stall_prev && !(cap_valid && cap == cap_prev))
      fail("beat withdrawn or changed before it was taken");
    stall_prev = rst_n && cap_valid && !cap_ready[cap.ch];
    cap_prev   = cap;
    if (stall_prev) n_stalls++;
    rst_prev2 = rst_prev;
    rst_prev  = rst_n;
    if (rst_n) begin
      int unsigned active;
      active = 0;
      if (job_valid && job_ready) begin
        int unsigned c;
        c = job.ch;
        cref[c].accepted = 1'b1;
        taken_time[c] = $realtime;
        cref[c].skip = job.never_stored || (wr_cnt[c] - job.first_cnt > part_size[c]) ||
            (drop_seen[c] && (job.first_cnt < drop_cnt[c]));
        cref[c].zcut = (job.cut_off != 0);
        // A set that ended four or more restarts ago is no longer known, so its job is skipped
        if (ZRCNT_W'(zseen[c] - job.zset.restarts) >= 4) begin
          if (!cref[c].skip) n_zlost++;
          cref[c].skip = 1'b1;
        end else if (zseen[c] != job.zset.restarts) begin
          int unsigned set_len;
          set_len = zstart[c][ZRCNT_W'(job.zset.restarts+1)] - job.first_cnt;
          if (set_len < cref[c].len) begin
            cref[c].len  = set_len;
            cref[c].zcut = 1'b1;
            if (!cref[c].skip) n_zcut_take++;
          end
        end
      end
      for (int c = 0; c < NUM_CH; c++) begin
        if (cref[c].accepted && !cref[c].skip) begin
          bit zend;
          zend = (zoom_restarts[c] != zseen[c]);
          active++;
          if ((intake_evt[c].sample_drop || !en_prev[c] || zend)
              && (wr_cnt[c] - cref[c].first < cref[c].len)) begin
            cref[c].len = wr_cnt[c] - cref[c].first;
            if (intake_evt[c].sample_drop || !en_prev[c]) cref[c].trunc = 1'b1;
            if (zend) begin
              cref[c].zcut = 1'b1;
              n_zcut_wait++;
            end
          end
        end
        // The stored count at a restart is the first count of the next set
        if (zoom_restarts[c] != zseen[c]) zstart[c][zoom_restarts[c]] = wr_cnt[c];
        zseen[c] = zoom_restarts[c];
        if (evt[c].cap_skipped) begin
          if (!(cref[c].accepted && cref[c].skip)) fail($sformatf("ch %0d: unexpected skip", c));
          cref[c].busy = 1'b0;
          cref[c].accepted = 1'b0;
          n_skipped++;
        end

        // Record the count at the channel's last drop, forgotten at the enable
        if (enable[c] && !en_prev[c]) drop_seen[c] = 1'b0;
        if (intake_evt[c].sample_drop) begin
          drop_seen[c] = 1'b1;
          drop_cnt[c]  = wr_cnt[c];
        end
        en_prev[c] = enable[c];
      end
      if (active > max_active) max_active = active;
      if (cap_valid && cap_ready[cap.ch]) begin
        int unsigned c;
        c = cap.ch;
        if (!cref[c].accepted || cref[c].skip) fail($sformatf("ch %0d: beat without capture", c));
        beats[c].push_back(cap.data);
        if (cap.hdr) begin
          cref[c].hdr_seen++;
          if (cap.last != (cref[c].hdr_seen == HDR_BEATS))
            fail($sformatf("ch %0d: last on header beat %0d", c, cref[c].hdr_seen));
          if (cap.last) begin
            check_record(c);
            cref[c].busy = 1'b0;
            cref[c].accepted = 1'b0;
          end
        end else if (cref[c].hdr_seen != 0 || cap.last) begin
          fail($sformatf("ch %0d: payload beat after the header or with last", c));
        end
      end
      for (int c = 0; c < NUM_CH; c++) begin
        if (hold_valid[c] && !(cref[c].accepted && !cref[c].skip))
          fail($sformatf("ch %0d: hold without a capture", c));
      end
    end
  end

  // Holds and service interval, from the later of a complete next word and the last read
  always @(posedge clk) begin
    if (rst_n) begin
      int unsigned rd_ch;
      rd_ch = NUM_CH;
      if (dut.cap_rd_valid) rd_ch = ({dut.cap_rd_row, dut.cap_rd_bank} * 4) / part_size[0];
      for (int c = 0; c < NUM_CH; c++) begin
        int unsigned base;
        int unsigned need;
        int unsigned rot;
        rot  = cref[c].first % 4;
        base = cref[c].first - rot;
        // The hold is registered, so it follows the reads one cycle later
        if (hold_valid[c] && cref[c].accepted
            && hold_cnt[c] != ((reads_lag[c] == 0) ? cref[c].first : base + 4 * reads_lag[c]))
          fail($sformatf(
               "ch %0d: hold %0d after %0d reads from %0d",
               c,
               hold_cnt[c],
               reads_lag[c],
               cref[c].first
               ));
        if (cref[c].accepted && !cref[c].skip && ($realtime == taken_time[c] + 2 * PERIOD)
            && !hold_valid[c])
          fail($sformatf("ch %0d: no hold in the second cycle after the job was taken", c));
        reads_lag[c] = cref[c].reads;
        if (rd_ch == c) begin
          if (!cref[c].accepted || cref[c].skip) fail($sformatf("ch %0d: read without capture", c));
          if (measure && cref[c].ready_since != 0 && cycle - cref[c].ready_since > interval_max)
            interval_max = int'(cycle - cref[c].ready_since);
          cref[c].reads++;
          cref[c].ready_since = 0;
        end else if (cref[c].accepted && !cref[c].skip && cref[c].ready_since == 0) begin
          need = (4 * cref[c].reads + 4 < rot + cref[c].len || enable[c]) ?
              4 * cref[c].reads + 4 : rot + cref[c].len;
          if ((4 * cref[c].reads < rot + cref[c].len) && (wr_cnt[c] - base >= need))
            cref[c].ready_since = cycle;
        end
      end
    end
  end

  // Offer one capture job
  task automatic offer(input int unsigned c, input int unsigned back, input int unsigned samples,
                       input bit never);
    cap_job_t j;
    int unsigned pre;
    pre = (samples > 32767) ? 32767 : $urandom_range(0, samples);
    if (samples - pre > 65535) pre = samples - 65535;
    j.ch = CH_W'(c);
    j.never_stored = never;
    j.first_cnt = wcnt[c] - back;
    j.samples = 17'(samples);
    j.seq = $urandom();
    j.ts = {$urandom(), $urandom()};
    j.log2n = LOG2N_W'($urandom_range(6, 12));
    j.hop = HOP_W'($urandom());
    j.pre = 15'(pre);
    j.post = 16'(samples - pre);
    j.zset = zset_t'($urandom());
    j.zset.restarts = ZRCNT_W'(zoom_restarts[c] - offer_set_age);
    j.cut_off = 15'(offer_cut_off);
    clear_ref(c);
    cref[c].busy = 1'b1;
    cref[c].first = j.first_cnt;
    cref[c].len = samples;
    cref[c].samples = samples;
    cref[c].job = j;
    // Pin the first sample until the reader holds it, as the frame pin does
    pin_valid[c] = !never && (back <= part_size[c]);
    pin_cnt[c] = j.first_cnt;
    job = j;
    job_valid = 1'b1;
    // The edge monitor decides acceptance, so read it only between edges
    do @(negedge clk); while (!cref[c].accepted && cref[c].busy);
    job_valid = 1'b0;
    // Keep the pin one cycle more, as the scheduler holds a decided frame for two cycles
    @(negedge clk);
    pin_valid[c] = 1'b0;
    if (samples > back && !never && back <= part_size[c]) n_wait_post++;
  endtask

  task automatic wait_idle(input int unsigned c);
    while (cref[c].busy) @(negedge clk);
  endtask

  // Pin the oldest stored sample until the channel drops one, as a full partition does
  task automatic force_drop(input int unsigned c, output int unsigned at);
    int unsigned drops_before;
    drops_before = drops[c];
    pin_cnt[c]   = wcnt[c] - part_size[c];
    pin_valid[c] = 1'b1;
    while (drops[c] == drops_before) @(negedge clk);
    pin_valid[c] = 1'b0;
    at = wcnt[c];
  endtask

  task automatic wait_count(input int unsigned c, input int unsigned count);
    while (wcnt[c] < count) @(negedge clk);
  endtask

  // Check that the last job of a channel ended as the case intends
  typedef enum int {
    OUT_SKIPPED,
    OUT_WHOLE,
    OUT_TRUNCATED
  } outcome_e;

  task automatic expect_outcome(input int unsigned c, input outcome_e want,
                                input int unsigned done_before, input int unsigned skips_before,
                                input int unsigned trunc_before, input string what);
    outcome_e got;
    wait_idle(c);
    if (n_skipped != skips_before) got = OUT_SKIPPED;
    else if (n_trunc != trunc_before) got = OUT_TRUNCATED;
    else got = OUT_WHOLE;
    n_drop_cases++;
    if (got != want || n_done + n_skipped != done_before + skips_before + 1)
      fail($sformatf("ch %0d, %s: ended %s, expected %s", c, what, got.name(), want.name()));
  endtask

  // Offer a job that starts at a given count and check how it ends
  task automatic job_expect(input int unsigned c, input int unsigned first,
                            input int unsigned samples, input outcome_e want, input string what);
    int unsigned done_before;
    int unsigned skips_before;
    int unsigned trunc_before;
    done_before  = n_done;
    skips_before = n_skipped;
    trunc_before = n_trunc;
    offer(c, wcnt[c] - first, samples, 1'b0);
    expect_outcome(c, want, done_before, skips_before, trunc_before, what);
  endtask

  // Disable a channel and enable it again with a fresh count
  task automatic reenable(input int unsigned c);
    enable[c] <= 1'b0;
    repeat (40) @(negedge clk);
    rate[c] = 0;
    enable[c] <= 1'b1;
    repeat (2) @(negedge clk);
    restart_channel(c);
    wr_cnt[c] <= '0;
  endtask

  // Random jobs on every channel for a number of cycles
  int unsigned job_lock = 0;
  task automatic run_random(input longint unsigned cycles, input int unsigned max_samples);
    longint unsigned stop;
    stop = cycle + cycles;
    while (cycle < stop) begin
      int unsigned c;
      @(negedge clk);
      c = $urandom_range(0, NUM_CH - 1);
      if (!cref[c].busy && enable[c] && wcnt[c] > 8) begin
        int unsigned kind;
        int unsigned back;
        int unsigned samples;
        kind = $urandom_range(0, 19);
        back = $urandom_range(0, (wcnt[c] < part_size[c]) ? wcnt[c] : part_size[c]);
        samples = $urandom_range(0, max_samples);
        if (kind == 0) samples = 0;
        if (kind == 1) samples = $urandom_range(1, 7);
        if (kind == 2 && wcnt[c] > part_size[c] + 8)
          back = $urandom_range(part_size[c] + 1, wcnt[c]);
        offer_set_age = 0;
        offer_cut_off = 0;
        if (zoom_random) begin
          // A job of an older zoom set starts shortly before that set's end
          offer_set_age = ($urandom_range(0, 2) == 0) ? $urandom_range(1, 4) : 0;
          if (offer_set_age != 0 && zoom_restarts[c] >= offer_set_age) begin
            int unsigned set_end;
            set_end = zstart[c][ZRCNT_W'(zoom_restarts[c]-offer_set_age+1)];
            if (set_end > 8 && wcnt[c] - set_end + 8 <= part_size[c])
              back = wcnt[c] - set_end + $urandom_range(1, 8);
          end
          if ($urandom_range(0, 3) == 0) offer_cut_off = $urandom_range(1, 32767);
        end
        offer(c, back, samples, kind == 3);
        offer_set_age = 0;
        offer_cut_off = 0;
      end
      if (zoom_random && $urandom_range(0, 199) == 0) begin
        int unsigned z;
        z = $urandom_range(0, NUM_CH - 1);
        zoom_restarts[z] <= zoom_restarts[z] + 1'b1;
        n_zrestarts++;
      end
    end
  endtask

  task automatic randomize_ready(input int unsigned percent);
    for (int c = 0; c < NUM_CH; c++) cap_ready[c] <= ($urandom_range(0, 99) < percent);
  endtask

  bit ready_random = 1'b0;
  always @(negedge clk) begin
    if (ready_random) randomize_ready(70);
  end

  task automatic drain_all();
    for (int c = 0; c < NUM_CH; c++) wait_idle(c);
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    zoom_restarts <= '0;
    for (int c = 0; c < NUM_CH; c++) begin
      zseen[c] = '0;
      zstart[c].delete();
    end
    writing   = 1'b0;
    job_valid = 1'b0;
    wr_valid <= 1'b0;
    repeat (3) @(negedge clk);
    for (int c = 0; c < NUM_CH; c++) begin
      restart_channel(c);
      clear_ref(c);
      pin_valid[c] = 1'b0;
      en_prev[c]   = 1'b0;
      drop_seen[c] = 1'b0;
    end
    wr_cnt <= '0;
    enable <= '0;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    $display("tb_fscap: start");
    req_valid = '0;
    req = '0;
    job_valid = 1'b0;
    job = '0;
    cap_ready = '1;
    wr_valid = 1'b0;
    wr = '0;
    wr_cnt = '0;
    enable = '0;
    intake_evt = '0;
    set_partitions(PART_GRANULES);
    for (int c = 0; c < NUM_CH; c++) begin
      restart_channel(c);
      rate[c] = 1;
      drops[c] = 0;
      en_seen[c] = 1'b0;
      pin_valid[c] = 1'b0;
      en_prev[c] = 1'b0;
      drop_seen[c] = 1'b0;
      drop_cnt[c] = 0;
      last_len[c] = 0;
      zseen[c] = '0;
      clear_ref(c);
    end
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Zero-length capture in the first cycle after reset
    $display("tb_fscap: capture job in the first cycle after reset");
    enable <= '1;
    offer(0, 0, 0, 1'b0);
    wait_idle(0);

    // Fill the partitions at one sample per clock
    writing = 1'b1;
    repeat (PART_GRANULES * FS_GRAN_SAMPLES * NUM_CH + 64) @(posedge clk);

    $display("tb_fscap: random captures on eight channels, ready 70%%");
    ready_random = 1'b1;
    run_random(150_000, 2 * part_size[0]);
    ready_random = 1'b0;
    cap_ready <= '1;
    drain_all();
    $display("tb_fscap:   cycle %0d, records %0d, skips %0d, truncated %0d, errors %0d", cycle,
             n_done, n_skipped, n_trunc, errors);

    // Zoom restarts of the channels while captures wait, jobs of older sets and cut starts
    $display("tb_fscap: random captures across zoom restarts, ready 70%%");
    zoom_random  = 1'b1;
    ready_random = 1'b1;
    run_random(100_000, 2 * part_size[0]);
    ready_random = 1'b0;
    cap_ready <= '1;
    drain_all();
    zoom_random = 1'b0;
    $display(
        "tb_fscap:   %0d restarts, cut at the start %0d, at the take %0d, while waiting %0d, skipped as lost %0d, errors %0d",
        n_zrestarts, n_zcut_start, n_zcut_take, n_zcut_wait, n_zlost, errors);
    if (n_zcut_start == 0 || n_zcut_take == 0 || n_zcut_wait == 0 || n_zlost == 0)
      fail("captures cut by a zoom set or skipped for a lost set not exercised");

    // Eight stored captures at once against full-rate writes, ready high
    $display("tb_fscap: eight captures at once, service interval");
    measure = 1'b1;
    for (int r = 0; r < 20; r++) begin
      for (int c = 0; c < NUM_CH; c++)
      offer(c, part_size[c] / 2 + $urandom_range(0, 200), part_size[c] / 2 - 256 + $urandom_range(
            0, 200), 1'b0);
      drain_all();
    end
    measure = 1'b0;
    $display("tb_fscap:   cycle %0d, records %0d, interval max %0d, errors %0d", cycle, n_done,
             interval_max, errors);

    // A capture that waits for samples until its partition fills
    $display("tb_fscap: truncation by sample drops");
    for (int r = 0; r < 8; r++) begin
      int unsigned c;
      int unsigned drops_before;
      c = r % NUM_CH;
      rate[c] = 40;
      drops_before = drops[c];
      cap_ready[c] <= 1'b0;
      offer(c, part_size[c] / 2, part_size[c] + $urandom_range(1, 3000), 1'b0);
      while (drops[c] == drops_before) @(negedge clk);
      cap_ready[c] <= 1'b1;
      wait_idle(c);
      rate[c] = 1;
    end
    $display("tb_fscap:   records %0d, truncated %0d, errors %0d", n_done, n_trunc, errors);

    // Run jobs on either side of a sample drop, and a drop while a capture waits for samples
    $display("tb_fscap: captures around a sample drop");
    for (int r = 0; r < 4; r++) begin
      int unsigned c;
      int unsigned at;
      int unsigned first;
      int unsigned done_before;
      int unsigned skips_before;
      int unsigned trunc_before;
      c = 2 * r + 1;
      rate[c] = 40;
      force_drop(c, at);
      wait_count(c, at + 300);
      job_expect(c, at, 200, OUT_WHOLE, "first sample right after the drop");
      job_expect(c, at + 1 + $urandom_range(0, 100), 400, OUT_WHOLE, "first sample after the drop");
      job_expect(c, at - 1, 300, OUT_SKIPPED, "first sample one before the drop");
      job_expect(c, at - 2 - $urandom_range(0, 1000), 1500, OUT_SKIPPED,
                 "drop between the first sample and the firing frame");

      // Drop a sample after the job was taken, which cuts the capture there
      done_before = n_done;
      skips_before = n_skipped;
      trunc_before = n_trunc;
      first = wcnt[c] - $urandom_range(0, 200);
      offer(c, wcnt[c] - first, 2000 + $urandom_range(0, 1000), 1'b0);
      force_drop(c, at);
      expect_outcome(c, OUT_TRUNCATED, done_before, skips_before, trunc_before,
                     "drop while the capture waits");
      if (last_len[c] != at - first)
        fail($sformatf(
             "ch %0d: truncated to %0d samples, the drop left %0d", c, last_len[c], at - first));
      rate[c] = 1;
    end

    // Enable again after a drop, whose count must then skip no job
    $display("tb_fscap: a drop before a new enable no longer counts");
    for (int r = 0; r < 2; r++) begin
      int unsigned c;
      int unsigned at;
      c = 2 * r;
      reenable(c);
      rate[c] = 40;
      wait_count(c, part_size[c] + 500 + $urandom_range(0, 500));
      force_drop(c, at);
      reenable(c);
      rate[c] = 40;
      wait_count(c, at + 300);
      job_expect(c, at - 100, 300, OUT_WHOLE, "first sample below the old drop's count");
      job_expect(c, at - 1, 200, OUT_WHOLE, "first sample one below the old drop's count");
      rate[c] = 1;
    end
    $display("tb_fscap:   drop cases %0d, records %0d, skips %0d, truncated %0d, errors %0d",
             n_drop_cases, n_done, n_skipped, n_trunc, errors);

    // A channel disabled while its capture waits, then enabled again
    $display("tb_fscap: disable during a capture");
    for (int r = 0; r < 8; r++) begin
      int unsigned c;
      c = r;
      // Odd rounds take the job after the disable, as from a frame already on an engine
      if (r % 2 == 0) begin
        offer(c, $urandom_range(0, 300), 2000 + $urandom_range(0, 2000), 1'b0);
        repeat ($urandom_range(0, 400)) @(negedge clk);
        enable[c] <= 1'b0;
      end else begin
        enable[c] <= 1'b0;
        repeat ($urandom_range(1, 40)) @(negedge clk);
        offer(c, $urandom_range(1, 300), 2000 + $urandom_range(0, 2000), 1'b0);
      end
      wait_idle(c);
      repeat (4) @(negedge clk);
      rate[c] = 0;
      enable[c] <= 1'b1;
      repeat (2) @(negedge clk);
      restart_channel(c);
      wr_cnt[c] <= '0;
      rate[c] = 1;
      repeat (3000) @(negedge clk);
      offer(c, 100, 500, 1'b0);
      wait_idle(c);
    end
    $display(
        "tb_fscap:   records %0d, truncated by disable %0d, partial words written %0d, errors %0d",
        n_done, n_trunc_dis, n_flush, errors);

    // Reset in mid-traffic, then more captures
    $display("tb_fscap: reset during captures");
    ready_random = 1'b1;
    fork
      run_random(3000, 3000);
    join_none
    repeat (2000) @(negedge clk);
    disable fork;
    ready_random = 1'b0;
    cap_ready <= '1;
    do_reset();
    enable <= '1;
    offer(3, 0, 0, 1'b1);
    // The intake stores a channel's first sample two cycles after its enable rises
    repeat (2) @(negedge clk);
    writing = 1'b1;
    wait_idle(3);
    repeat (PART_GRANULES * FS_GRAN_SAMPLES * NUM_CH) @(posedge clk);
    run_random(20_000, 1000);
    drain_all();

    // Writers in turn with equal offsets, so that every word of the eight channels fills in
    // eight cycles in a row on one bank, while eight captures read
    $display("tb_fscap: eight captures beside writes that fill one bank eight times in a row");
    do_reset();
    enable <= '1;
    round_robin = 1'b1;
    rr_ch = 0;
    repeat (2) @(negedge clk);
    writing = 1'b1;
    repeat (PART_GRANULES * FS_GRAN_SAMPLES * NUM_CH + 64) @(posedge clk);
    measure = 1'b1;
    for (int r = 0; r < 10; r++) begin
      for (int c = 0; c < NUM_CH; c++)
      offer(c, part_size[c] / 2 + $urandom_range(0, 200), part_size[c] / 2 - 256 + $urandom_range(
            0, 200), 1'b0);
      drain_all();
    end
    measure = 1'b0;
    round_robin = 1'b0;
    $display("tb_fscap:   cycle %0d, records %0d, interval max %0d, errors %0d", cycle, n_done,
             interval_max, errors);

    repeat (20) @(posedge clk);
    $display("captures with first sample in lane 0..3: %p, zero length %0d", n_rot, n_zero);
    $display("captures waiting for later samples %0d, most active at once %0d", n_wait_post,
             max_active);
    $display("RESULT fs_cap_records %0d records (target none)", n_done);
    $display("RESULT fs_cap_skips %0d skips (target none)", n_skipped);
    $display("RESULT fs_cap_truncated %0d records (target none)", n_trunc);
    $display("RESULT fs_cap_interval_max %0d cycles (target at most %0d)", interval_max,
             CAP_INTERVAL);
    if (interval_max > CAP_INTERVAL) fail("service interval above CAP_INTERVAL");
    for (int r = 0; r < 4; r++)
    if (n_rot[r] == 0) fail($sformatf("no capture starting in lane %0d", r));
    $display("beats held for a low ready %0d", n_stalls);
    if (n_zero == 0 || n_skipped == 0 || n_trunc == 0 || n_trunc_dis == 0 || max_active < NUM_CH
        || n_stalls == 0)
      fail(
          "zero length, skip, truncation, disable, eight active captures or a stall not exercised");
    if (n_drop_cases != 4 * 5 + 2 * 2) fail($sformatf("%0d drop cases run", n_drop_cases));
    if (errors == 0) $display("TEST PASSED tb_fscap: %0d capture records checked", n_done);
    else $display("TEST FAILED tb_fscap: %0d errors", errors);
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
