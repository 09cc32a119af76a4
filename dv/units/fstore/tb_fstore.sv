// Frame store testbench

`timescale 1ns / 1ps

module tb_fstore;
  import hth_pkg::*;

  localparam int unsigned WATCHDOG = 8_000_000;
  localparam int unsigned GO_LEAD = 20;
  localparam int unsigned SLOT_WAIT_MAX = 15;
  localparam int unsigned SEARCH_DELAY = 2;
  localparam int unsigned PART_SAMPLES = 4 * 1024;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  static_cfg_t [ NUM_CH-1:0] static_cfg;
  logic                      wr_valid;
  fs_wr_t                    wr;
  logic        [NUM_ENG-1:0] req_valid;
  logic        [NUM_ENG-1:0] req_ready;
  s1_req_t     [NUM_ENG-1:0] req;
  fs_stream_t  [NUM_ENG-1:0] stream;
  rd_prog_t    [NUM_ENG-1:0] rd_prog;

  always #6.25 clk = !clk;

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
      .i_enable        ('0),
      .i_wr_cnt        ('0),
      .i_intake_evt    ('0),
      .i_zoom_restarts ('0),
      .i_cap_job_valid (1'b0),
      .o_cap_job_ready (),
      .i_cap_job       ('0),
      .o_cap_hold_valid(),
      .o_cap_hold_cnt  (),
      .o_cap_valid     (),
      .i_cap_ready     ('0),
      .o_cap           (),
      .o_evt           ()
  );

  // Reference memory and channel writers
  logic [31:0] mem_model[FS_BANKS*FS_ROWS*FS_SPW];
  int unsigned errors = 0;
  longint unsigned cycle = 0;
  int unsigned wcnt[NUM_CH];
  int unsigned woff[NUM_CH];
  logic [3:0] flushed[NUM_CH];
  logic [FS_WORD_W-1:0] stage[NUM_CH];
  int unsigned frame_gap[NUM_CH];
  int unsigned part_size[NUM_CH];
  int unsigned part_base[NUM_CH];
  int unsigned writes = 0;
  int unsigned wr_wait_max = 0;
  int unsigned wb_fill_max = 0;
  int unsigned frames_checked[NUM_ENG] = '{0, 0};
  int unsigned round_robin = 1;
  int unsigned writing = 1;
  int unsigned solo_ch = NUM_CH;

  // Clock edge index from simulation time, free of process ordering
  function automatic longint unsigned edge_now();
    return longint'($floor($realtime / 12.5));
  endfunction

  task automatic fail(input string msg);
    errors++;
    if (errors < 20) $display("ERROR at cycle %0d: %s", cycle, msg);
  endtask

  // Emit one sample of a channel; a frame end flushes the partial word
  task automatic put_sample(input int unsigned c, output logic do_wr, output fs_wr_t w);
    int unsigned lane;
    logic [3:0] filled;
    logic frame_end;
    logic [FS_WORD_W-1:0] word;
    lane = woff[c] % 4;
    word = stage[c];
    word[32*lane+:32] = $urandom();
    stage[c] = word;
    frame_end = (frame_gap[c] == 0);
    frame_gap[c] = frame_end ? 16 + $urandom_range(0, 40) : frame_gap[c] - 1;
    filled = 4'((5'd2 << lane) - 1);
    do_wr = (lane == 3) || frame_end;
    w.waddr = FS_WADDR_W'((part_base[c] + woff[c]) / 4);
    w.smask = (lane == 3) ? ~flushed[c] : (filled & ~flushed[c]);
    w.data = stage[c];
    if (do_wr) begin
      for (int k = 0; k < 4; k++) begin
        if (w.smask[k]) mem_model[4*w.waddr+k] = w.data[32*k+:32];
      end
    end
    if (do_wr) flushed[c] = (lane == 3) ? 4'd0 : (flushed[c] | w.smask);
    wcnt[c]++;
    woff[c] = (woff[c] + 1 == part_size[c]) ? 0 : woff[c] + 1;
  endtask

  // Partitions: eight granules each, channel 0 large and the rest small,
  // channel 0 over the whole store, or channel 7 on the top granule alone
  task automatic set_partitions(input int unsigned layout);
    int unsigned next_gran;
    next_gran = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      int unsigned count;
      case (layout)
        0: count = PART_SAMPLES / FS_GRAN_SAMPLES;
        1: count = (c == 0) ? 36 : 4;
        2: count = (c == 0) ? FS_GRANULES : 0;
        default: count = (c == NUM_CH - 1) ? 1 : 9;
      endcase
      if (next_gran + count > FS_GRANULES) count = FS_GRANULES - next_gran;
      static_cfg[c] = '0;
      static_cfg[c].fs_base = GRAN_W'(next_gran);
      static_cfg[c].fs_count = GCNT_W'(count);
      part_base[c] = next_gran * FS_GRAN_SAMPLES;
      part_size[c] = count * FS_GRAN_SAMPLES;
      next_gran += count;
    end
  endtask

  task automatic align_writers(input int unsigned mode, input int unsigned common);
    for (int c = 0; c < NUM_CH; c++) begin
      int unsigned start;
      start = (mode == 0) ? common : $urandom_range(0, 63);
      woff[c] = start % part_size[c];
      wcnt[c] = 0;
      flushed[c] = '0;
      if (woff[c] % 4 != 0) flushed[c] = 4'((1 << (woff[c] % 4)) - 1);
      frame_gap[c] = $urandom_range(0, 20);
    end
  endtask

  // Writer: one sample per clock
  int unsigned rr_ch = 0;
  always @(negedge clk) begin
    logic   do_wr;
    fs_wr_t w;
    wr_valid <= 1'b0;
    if (rst_n && writing != 0) begin
      int unsigned c;
      c = round_robin ? rr_ch : $urandom_range(0, NUM_CH - 1);
      if (solo_ch < NUM_CH) c = solo_ch;
      rr_ch = (rr_ch + 1) % NUM_CH;
      put_sample(c, do_wr, w);
      if (do_wr) begin
        wr_valid <= 1'b1;
        wr <= w;
        writes++;
      end
    end
  end

  // Write buffer occupancy and wait
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      int unsigned fill;
      fill = $countones(dut.wb_valid_r);
      if (fill > wb_fill_max) wb_fill_max = fill;
      for (int i = 0; i < 8; i++) begin
        // The granted entry is written from its bank's write register one cycle later
        if (dut.wb_valid_r[i] && dut.wb_age_r[i] + 2 > wr_wait_max)
          wr_wait_max = dut.wb_age_r[i] + 2;
      end
    end
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // Engine drivers and stream checkers
  typedef struct {
    int unsigned ch;
    int unsigned n;
    int unsigned start_off;
    int unsigned start_cnt;
    longint unsigned accept_cycle;
    logic [31:0] expect_q[4][];
  } frame_t;

  frame_t cur[NUM_ENG];
  int unsigned busy[NUM_ENG] = '{0, 0};
  int unsigned pair_idx[NUM_ENG] = '{0, 0};
  int unsigned since_accept[NUM_ENG] = '{0, 0};
  longint unsigned go_cycle[NUM_ENG];
  longint unsigned first_valid[NUM_ENG];
  int unsigned lat_max = 0;
  int unsigned start_max = 0;
  int unsigned start_seen[NUM_ENG] = '{1, 1};
  int unsigned lat_min = 1000;

  // Snapshot the frame's expected samples at acceptance
  task automatic capture_frame(input int e);
    for (int q = 0; q < 4; q++) begin
      cur[e].expect_q[q] = new[cur[e].n / 4];
      for (int k = 0; k < int'(cur[e].n / 4); k++) begin
        int unsigned off;
        off = (cur[e].start_off + q * cur[e].n / 4 + k) % part_size[cur[e].ch];
        cur[e].expect_q[q][k] = mem_model[part_base[cur[e].ch]+off];
      end
    end
  endtask

  // Pick a frame the writer will not reach while it is read
  task automatic pick_frame(input int e, input int unsigned n, input int unsigned c,
                            input int signed forced_off);
    int unsigned back;
    int unsigned lo;
    int unsigned hi;
    cur[e].ch = c;
    cur[e].n = n;
    lo = n + 200;
    hi = part_size[c] - n / 8 - 200;
    if (hi < lo) begin
      fail($sformatf("frame of %0d does not fit channel %0d", n, c));
      hi = lo;
    end
    back = $urandom_range(lo, hi);
    cur[e].start_off = (woff[c] + part_size[c] - back) % part_size[c];
    if (forced_off >= 0) begin
      cur[e].start_off = cur[e].start_off - (cur[e].start_off % 64) + int'(forced_off);
      if (cur[e].start_off >= part_size[c]) cur[e].start_off -= 64;
      back = (woff[c] + part_size[c] - cur[e].start_off) % part_size[c];
    end
    cur[e].start_cnt = wcnt[c] - back;
  endtask

  task automatic issue(input int e, input int unsigned n, input int unsigned c,
                       input int signed forced_off, input int signed phase);
    @(negedge clk);
    if (phase >= 0) begin
      while (int'((dut.wheel_r + 1) % 32) != phase) @(negedge clk);
    end
    pick_frame(e, n, c, forced_off);
    req[e].ch <= CH_W'(c);
    req[e].start_off <= FS_SADDR_W'(cur[e].start_off);
    req[e].start_cnt <= cur[e].start_cnt;
    req[e].log2n <= LOG2N_W'($clog2(n));
    req[e].win_table <= 2'($urandom());
    req[e].win_base <= WIN_BASE_W'($urandom());
    req_valid[e] <= 1'b1;
    @(posedge clk);
    while (!req_ready[e]) @(posedge clk);
    cur[e].accept_cycle = edge_now();
    capture_frame(e);
    busy[e] = 1;
    start_seen[e] = 0;
    since_accept[e] = 0;
    pair_idx[e] = 0;
    go_cycle[e] = 0;
    @(negedge clk);
    req_valid[e] <= 1'b0;
    while (busy[e] != 0) @(posedge clk);
  endtask

  for (genvar e = 0; e < NUM_ENG; e++) begin : g_mon
    logic [SCNT_W-1:0] last_pos;
    always @(posedge clk) begin
      if (rst_n && busy[e] != 0) begin
        // First frame store read of the frame
        if (start_seen[e] == 0 && (e == 0 ? |dut.g_rd[0].u_rd.iss_r : |dut.g_rd[1].u_rd.iss_r)) begin
          start_seen[e] = 1;
          if (edge_now() - cur[e].accept_cycle > start_max)
            start_max = int'(edge_now() - cur[e].accept_cycle);
        end
        if (stream[e].go) begin
          if (go_cycle[e] != 0) fail($sformatf("engine %0d: second go", e));
          go_cycle[e] = cycle;
        end
        if (stream[e].valid) begin
          int unsigned i;
          i = pair_idx[e];
          if (i == 0) begin
            int unsigned lat;
            first_valid[e] = cycle;
            lat = int'(edge_now() - cur[e].accept_cycle);
            if (lat > lat_max) lat_max = lat;
            if (lat < lat_min) lat_min = lat;
            if (go_cycle[e] == 0 || cycle - go_cycle[e] != GO_LEAD)
              fail($sformatf("engine %0d: go %0d cycles before data", e, cycle - go_cycle[e]));
          end else if (cycle != first_valid[e] + i) begin
            fail($sformatf("engine %0d: stream stalled", e));
          end
          for (int q = 0; q < 4; q++) begin
            for (int b = 0; b < 2; b++) begin
              logic [31:0] got;
              got = stream[e].samples[2*q+b];
              if (got !== cur[e].expect_q[q][2*i+b]) begin
                fail($sformatf(
                     "engine %0d ch %0d N %0d off %0d: pair %0d lane %0d got %08h want %08h",
                     e,
                     cur[e].ch,
                     cur[e].n,
                     cur[e].start_off,
                     i,
                     2 * q + b,
                     got,
                     cur[e].expect_q[q][2*i+b]
                     ));
              end
            end
          end
          if (stream[e].last != (i == cur[e].n / 8 - 1))
            fail($sformatf("engine %0d: last misplaced", e));
          pair_idx[e]++;
          if (i == cur[e].n / 8 - 1) begin
            busy[e] = 0;
            frames_checked[e]++;
          end
        end
        // Progress starts the cycle after acceptance, stays in the first quarter
        since_accept[e]++;
        if (since_accept[e] == 2 && !(rd_prog[e].active && rd_prog[e].pos_cnt == cur[e].start_cnt))
          fail($sformatf("engine %0d: progress not reported after acceptance", e));
        if (rd_prog[e].active) begin
          if (rd_prog[e].ch != CH_W'(cur[e].ch)) fail($sformatf("engine %0d: progress channel", e));
          if (rd_prog[e].pos_cnt - cur[e].start_cnt > cur[e].n / 4)
            fail($sformatf("engine %0d: progress beyond first quarter", e));
          if (since_accept[e] > 2 && rd_prog[e].pos_cnt < last_pos)
            fail($sformatf("engine %0d: progress moved back", e));
          last_pos <= rd_prog[e].pos_cnt;
        end
      end
    end
  end

  // Phases of the test
  task automatic run_exhaustive(input int e, input int unsigned n);
    for (int off = 0; off < 64; off++) begin
      for (int phase = 0; phase < 32; phase++) begin
        issue(e, n, $urandom_range(0, NUM_CH - 1), off, phase);
      end
    end
  endtask

  task automatic run_random(input int e, input int unsigned frames);
    for (int f = 0; f < int'(frames); f++) begin
      int unsigned n;
      int unsigned c;
      c = $urandom_range(0, NUM_CH - 1);
      n = 64 << $urandom_range(0, 6);
      while (n + n / 8 + 400 > part_size[c]) n = n / 2;
      issue(e, n, c, -1, -1);
      repeat ($urandom_range(0, 20)) @(negedge clk);
    end
  endtask

  int unsigned exhaustive_n[3] = '{64, 128, 256};
  int unsigned frames_before = 0;
  int unsigned frames_8192 = 0;

  initial begin
    $display("tb_fstore: start");
    req_valid = '0;
    req = '0;
    wr_valid = 1'b0;
    wr = '0;
    set_partitions(0);
    align_writers(1, 0);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // Fill every partition once before reading
    repeat (PART_SAMPLES * NUM_CH + 64) @(posedge clk);

    // Exhaustive wheel: every start bank, alignment and wheel phase
    for (int k = 0; k < 3; k++) begin
      $display("tb_fstore: exhaustive wheel, N=%0d, both engines", exhaustive_n[k]);
      fork
        run_exhaustive(0, exhaustive_n[k]);
        run_exhaustive(1, exhaustive_n[k]);
      join
      $display("tb_fstore:   cycle %0d, frames checked %0d/%0d, errors %0d", cycle,
               frames_checked[0], frames_checked[1], errors);
    end

    // Random sizes with random writer order
    round_robin = 0;
    $display("tb_fstore: random frames of every size, random channel order");
    fork
      run_random(0, 120);
      run_random(1, 120);
    join
    $display("tb_fstore:   cycle %0d, frames checked %0d/%0d, errors %0d", cycle,
             frames_checked[0], frames_checked[1], errors);

    // Write pointer alignments: all channels on one bank and lane, then random
    round_robin = 1;
    for (int a = 0; a < 64; a++) begin
      writing = 0;
      @(negedge clk);
      align_writers(0, a);
      writing = 1;
      fork
        run_random(0, 2);
        run_random(1, 2);
        repeat (600) @(posedge clk);
      join
    end
    $display("tb_fstore: 64 common write alignments done, errors %0d", errors);
    for (int a = 0; a < 200; a++) begin
      writing = 0;
      @(negedge clk);
      align_writers(1, 0);
      round_robin = a % 2;
      writing = 1;
      fork
        run_random(0, 1);
        run_random(1, 1);
        repeat (300) @(posedge clk);
      join
    end
    $display("tb_fstore: 200 random write alignments done, errors %0d", errors);

    // Large frames from a large partition
    writing = 0;
    @(negedge clk);
    set_partitions(1);
    align_writers(1, 0);
    round_robin = 1;
    writing = 1;
    repeat (36 * FS_GRAN_SAMPLES * NUM_CH + 64) @(posedge clk);
    $display("tb_fstore: 4096-point frames from a 36-granule partition");
    fork
      for (int f = 0; f < 6; f++) issue(0, 4096, 0, -1, -1);
      for (int f = 0; f < 6; f++) issue(1, 4096, 0, -1, -1);
    join
    $display("tb_fstore:   cycle %0d, frames checked %0d/%0d, errors %0d", cycle,
             frames_checked[0], frames_checked[1], errors);

    // One partition over the whole store, BASE 0 COUNT 64, written by channel 0 alone
    writing = 0;
    @(negedge clk);
    set_partitions(2);
    align_writers(1, 0);
    solo_ch = 0;
    writing = 1;
    repeat (FS_GRANULES * FS_GRAN_SAMPLES + 64) @(posedge clk);
    $display("tb_fstore: frames from a partition of the whole store (base 0, count %0d)",
             static_cfg[0].fs_count);
    fork
      for (int f = 0; f < 10; f++) issue(0, 4096, 0, -1, -1);
      for (int f = 0; f < 30; f++) issue(1, 64 << $urandom_range(0, 6), 0, -1, -1);
    join
    $display("tb_fstore:   cycle %0d, frames checked %0d/%0d, errors %0d", cycle,
             frames_checked[0], frames_checked[1], errors);

    // Channel 7 on the top granule, BASE 63 COUNT 1, among seven others
    writing = 0;
    @(negedge clk);
    set_partitions(3);
    align_writers(1, 0);
    solo_ch = NUM_CH;
    round_robin = 1;
    writing = 1;
    repeat (9 * FS_GRAN_SAMPLES * NUM_CH + 64) @(posedge clk);
    $display("tb_fstore: 64-point frames from the top granule (base %0d, count %0d)",
             static_cfg[NUM_CH-1].fs_base, static_cfg[NUM_CH-1].fs_count);
    fork
      for (int off = 0; off < 64; off++) issue(0, 64, NUM_CH - 1, off, -1);
      for (int f = 0; f < 64; f++) issue(1, 64, NUM_CH - 1, -1, $urandom_range(0, 31));
    join
    $display("tb_fstore:   cycle %0d, frames checked %0d/%0d, errors %0d", cycle,
             frames_checked[0], frames_checked[1], errors);

    // Frames of 8192 points from a 36-granule partition among seven writers, every start
    // alignment on both engines, then from a partition of the whole store
    writing = 0;
    @(negedge clk);
    set_partitions(1);
    align_writers(1, 0);
    solo_ch = NUM_CH;
    round_robin = 1;
    writing = 1;
    repeat (36 * FS_GRAN_SAMPLES * NUM_CH + 64) @(posedge clk);
    $display("tb_fstore: 8192-point frames from a 36-granule partition, every alignment");
    frames_before = frames_checked[0] + frames_checked[1];
    fork
      for (int off = 0; off < 64; off++) begin
        for (int k = 0; k < 3; k++) issue(0, 8192, 0, off, $urandom_range(0, 31));
      end
      for (int off = 0; off < 64; off++) begin
        for (int k = 0; k < 3; k++) issue(1, 8192, 0, off, $urandom_range(0, 31));
      end
    join
    writing = 0;
    @(negedge clk);
    set_partitions(2);
    align_writers(1, 0);
    solo_ch = 0;
    writing = 1;
    repeat (FS_GRANULES * FS_GRAN_SAMPLES + 64) @(posedge clk);
    $display(
        "tb_fstore: 8192-point frames beside smaller ones from a partition of the whole store");
    fork
      for (int f = 0; f < 12; f++) issue(0, 8192, 0, -1, -1);
      for (int f = 0; f < 40; f++) issue(1, 64 << $urandom_range(0, 7), 0, -1, -1);
    join
    solo_ch = NUM_CH;
    frames_8192 = frames_checked[0] + frames_checked[1] - frames_before;
    $display("tb_fstore:   cycle %0d, frames checked %0d/%0d, 8192-point phase %0d, errors %0d",
             cycle, frames_checked[0], frames_checked[1], frames_8192, errors);
    if (frames_8192 < 2 * 64 * 3 + 52) fail("8192-point frames not all checked");

    writing = 0;
    repeat (40) @(posedge clk);
    $display("RESULT fs_wr_wait_max %0d cycles (target at most 7)", wr_wait_max);
    if (wr_wait_max > 7) fail("write reached its bank later than seven cycles after its offer");
    $display("RESULT fs_wb_fill_max %0d entries (target at most 8)", wb_fill_max);
    $display("RESULT fs_s1_start_max %0d cycles (target at most %0d, accept to first read)",
             start_max, SEARCH_DELAY + SLOT_WAIT_MAX);
    if (start_max > SEARCH_DELAY + SLOT_WAIT_MAX)
      fail("first read later than the slot search allows");
    $display("RESULT fs_s1_latency_max %0d cycles (target none, accept to first pair)", lat_max);
    $display("RESULT fs_writes %0d words (target none)", writes);
    if (errors == 0 && frames_checked[0] > 0 && frames_checked[1] > 0)
      $display(
          "TEST PASSED tb_fstore: %0d frames checked, %0d writes",
          frames_checked[0] + frames_checked[1],
          writes
      );
    else $display("TEST FAILED tb_fstore: %0d errors", errors);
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
