// Window unit testbench

`timescale 1ns / 1ps

module tb_window;
  import hth_pkg::*;

  localparam int unsigned WATCHDOG = 2_000_000;
  localparam int unsigned GO_LEAD = 20;

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  fs_stream_t [NUM_ENG-1:0] stream;
  s1_stream_t [NUM_ENG-1:0] s1;
  logic                     coef_valid;
  logic                     coef_ready;
  coef_wr_t                 coef_wr;

  always #6.25 clk = !clk;

  hth_window dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_stream       (stream),
      .o_s1           (s1),
      .i_coef_wr_valid(coef_valid),
      .o_coef_wr_ready(coef_ready),
      .i_coef_wr      (coef_wr)
  );

  // Reference tables, written in the testbench only
  logic [COEF_W-1:0] table_model[WIN_TABLES][WIN_ENTRIES];
  int unsigned errors = 0;
  longint unsigned cycle = 0;
  int unsigned products = 0;
  int unsigned ties_down = 0;
  int unsigned ties_up = 0;
  int unsigned frames_done[NUM_ENG] = '{0, 0};
  int unsigned frames_8192 = 0;
  int unsigned table_writes = 0;
  int unsigned single_writes = 0;
  int unsigned write_wait_max = 0;

  // Entries reserved by a frame of each engine, from before its go to its end
  int unsigned use_on[NUM_ENG] = '{0, 0};
  int unsigned use_table[NUM_ENG];
  int unsigned use_lo[NUM_ENG];
  int unsigned use_hi[NUM_ENG];
  int unsigned streaming = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors < 20) $display("ERROR at cycle %0d: %s", cycle, msg);
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // One table write through valid and ready, of the enabled entries of a pair
  task automatic write_pair(input int unsigned t, input int unsigned pair, input logic [31:0] data,
                            input logic [1:0] entry_en = 2'b11);
    int unsigned waited;
    @(negedge clk);
    coef_valid <= 1'b1;
    coef_wr.table_sel <= 2'(t);
    coef_wr.pair <= (WIN_IDX_W - 1)'(pair);
    coef_wr.entry_en <= entry_en;
    coef_wr.data <= data;
    waited = 0;
    @(posedge clk);
    while (!coef_ready) begin
      waited++;
      @(posedge clk);
    end
    if (waited > write_wait_max) write_wait_max = waited;
    if (entry_en[0]) table_model[t][2*pair] = data[15:0];
    if (entry_en[1]) table_model[t][2*pair+1] = data[31:16];
    if (entry_en != 2'b11) single_writes++;
    table_writes++;
    @(negedge clk);
    coef_valid <= 1'b0;
  endtask

  // An 8192-point frame uses the next table as well, so entries count across the tables
  function automatic logic in_use(input int unsigned t, input int unsigned entry);
    for (int e = 0; e < NUM_ENG; e++) begin
      int unsigned pos;
      pos = t * WIN_ENTRIES + entry;
      if (use_on[e] != 0 && pos >= use_table[e] * WIN_ENTRIES + use_lo[e]
          && pos < use_table[e] * WIN_ENTRIES + use_hi[e])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Expected stage-1 inputs, queued per engine at the window input
  typedef struct {
    logic last;
    logic big;
    int   re[LANES];
    int   im[LANES];
  } expect_t;

  // Divide by 2^14 and round to nearest, ties to even, written from the definition
  function automatic int round_input(input longint product);
    longint floor_q;
    longint rest;
    floor_q = product >>> 14;
    rest = product - (floor_q <<< 14);
    if (rest > 8192 || (rest == 8192 && floor_q[0])) floor_q++;
    if (rest == 8192) begin
      if (floor_q[0] == 1'b0 && (product >>> 14) == floor_q) ties_down++;
      else ties_up++;
    end
    return int'(floor_q);
  endfunction

  expect_t expect_q[NUM_ENG][$];

  task automatic run_frame(input int e, input int unsigned log2n, input int unsigned t,
                           input int unsigned base, input int unsigned lead = 6);
    int unsigned n;
    int unsigned w [];
    n = 1 << log2n;
    w = new[n];
    use_table[e] = t;
    use_lo[e] = 32 * base;
    use_hi[e] = 32 * base + n / 2;
    use_on[e] = 1;
    repeat (lead) @(negedge clk);
    for (int k = 0; k < int'(n); k++) begin
      int unsigned m;
      int unsigned idx;
      m = (k < int'(n) - 1 - k) ? k : n - 1 - k;
      idx = 32 * base + m;
      w[k] = table_model[t+idx/WIN_ENTRIES][idx%WIN_ENTRIES];
    end

    // Go, then the samples GO_LEAD cycles later
    stream[e].go <= 1'b1;
    stream[e].req.log2n <= LOG2N_W'(log2n);
    stream[e].req.win_table <= 2'(t);
    stream[e].req.win_base <= WIN_BASE_W'(base);
    stream[e].req.ch <= CH_W'($urandom());
    @(negedge clk);
    stream[e].go <= 1'b0;
    repeat (GO_LEAD - 1) @(negedge clk);
    for (int i = 0; i < int'(n / 8); i++) begin
      expect_t x;
      sample_t [LANES-1:0] smp;
      for (int q = 0; q < 4; q++) begin
        for (int b = 0; b < 2; b++) begin
          int unsigned   k;
          longint signed pi;
          longint signed pq;
          k = 2 * i + b + q * n / 4;
          smp[2*q+b].i = SAMPLE_W'($urandom());
          smp[2*q+b].q = SAMPLE_W'($urandom());
          if (i % 7 == 3) smp[2*q+b].i = -16'sd32768;
          if (i % 11 == 5) smp[2*q+b].q = 16'sd32767;
          if (i % 5 == 2) smp[2*q+b].i = SAMPLE_W'(2 * $urandom_range(0, 32767) - 32767);
          pi = longint'(smp[2*q+b].i) * longint'(w[k]);
          pq = longint'(smp[2*q+b].q) * longint'(w[k]);
          x.re[2*q+b] = round_input(pi);
          x.im[2*q+b] = round_input(pq);
        end
      end
      x.last = (i == n / 8 - 1);
      x.big  = (log2n == LOG2N_MAX);
      expect_q[e].push_back(x);
      stream[e].valid <= 1'b1;
      stream[e].last <= x.last;
      stream[e].samples <= smp;
      @(negedge clk);
    end
    stream[e].valid <= 1'b0;
    stream[e].last  <= 1'b0;
    repeat (3) @(negedge clk);
    use_on[e] = 0;
  endtask

  // Model the unit's registered reset, which starts a clock after rst_n falls and ends two
  // clocks after it rises
  logic [1:0] reset_lag_r = '0;
  logic       unit_rst_n;
  always @(posedge clk) reset_lag_r <= rst_n ? {reset_lag_r[0], 1'b1} : 2'b00;
  assign unit_rst_n = reset_lag_r[1];

  // Nothing is offered or taken while the unit is in reset
  int unsigned reset_cycles = 0;
  always @(posedge clk) begin
    if (!unit_rst_n && cycle > 8) begin
      reset_cycles++;
      if (coef_ready) fail("table write ready in reset");
      for (int e = 0; e < NUM_ENG; e++) begin
        if (s1[e].valid) fail($sformatf("engine %0d: stage-1 input offered in reset", e));
      end
    end
  end

  // Reset while both engines stream and a write waits, then write and stream in the first cycle
  task automatic reset_mid_traffic(input int unsigned hold);
    fork
      begin : traffic
        fork
          run_frame(0, 12, 1, 0, 0);
          run_frame(1, 10, 2, 8, 0);
        join
      end
      begin
        repeat (hold) @(negedge clk);
      end
    join_any
    disable fork;
    rst_n <= 1'b0;
    stream <= '0;
    coef_valid <= 1'b1;
    coef_wr.table_sel <= 2'd3;
    coef_wr.pair <= (WIN_IDX_W - 1)'(5);
    coef_wr.entry_en <= 2'b11;
    coef_wr.data <= 32'h2000_6000;
    repeat (4) @(negedge clk);
    for (int e = 0; e < NUM_ENG; e++) begin
      expect_q[e].delete();
      use_on[e] = 0;
    end
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    if (!coef_ready) fail("table write not taken in the first cycle after reset");
    table_model[3][10] = 16'h6000;
    table_model[3][11] = 16'h2000;
    @(negedge clk);
    coef_valid <= 1'b0;
    $display("tb_window: reset after %0d cycles of streaming", hold);
  endtask

  // Compare every product with the queued expectation
  for (genvar e = 0; e < NUM_ENG; e++) begin : g_mon
    always @(posedge clk) begin
      if (rst_n && s1[e].valid) begin
        if (expect_q[e].size() == 0) begin
          fail($sformatf("engine %0d: unexpected product", e));
        end else begin
          expect_t x;
          x = expect_q[e].pop_front();
          for (int l = 0; l < LANES; l++) begin
            if (int'(s1[e].prod[l].re) != x.re[l] || int'(s1[e].prod[l].im) != x.im[l]
                || $isunknown(
                    s1[e].prod[l]
                )) begin
              fail($sformatf(
                   "engine %0d lane %0d: got (%0d, %0d) want (%0d, %0d)",
                   e,
                   l,
                   s1[e].prod[l].re,
                   s1[e].prod[l].im,
                   x.re[l],
                   x.im[l]
                   ));
            end
            products += 2;
          end
          if (s1[e].last !== x.last) fail($sformatf("engine %0d: last flag", e));
          if (x.last) frames_done[e]++;
          if (x.last && x.big) frames_8192++;
        end
      end
    end
  end

  task automatic run_engine(input int e, input int unsigned frames);
    for (int f = 0; f < int'(frames); f++) begin
      int unsigned log2n;
      int unsigned t;
      int unsigned base;
      log2n = 6 + (f % 7);
      if (f >= 7) log2n = $urandom_range(6, 12);
      t = $urandom_range(0, 3);
      base = $urandom_range(0, (WIN_ENTRIES - (1 << log2n) / 2) / 32);
      run_frame(e, log2n, t, base);
      repeat ($urandom_range(0, 12)) @(negedge clk);
    end
  endtask

  // Writes to entries no frame uses while the engines stream
  task automatic background_writes();
    while (streaming != 0) begin
      int unsigned t;
      int unsigned pair;
      t = $urandom_range(0, 3);
      pair = $urandom_range(0, WIN_ENTRIES / 2 - 1);
      if (!in_use(t, 2 * pair) && !in_use(t, 2 * pair + 1))
        write_pair(t, pair, $urandom(), 2'($urandom_range(1, 3)));
      else @(negedge clk);
    end
  endtask

  int unsigned reset_holds[3] = '{3, 24, 300};

  initial begin
    $display("tb_window: start");
    stream = '0;
    coef_valid = 1'b0;
    coef_wr = '0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // Load all four tables
    $display("tb_window: loading %0d table entries", WIN_TABLES * WIN_ENTRIES);
    for (int t = 0; t < int'(WIN_TABLES); t++) begin
      for (int p = 0; p < int'(WIN_ENTRIES / 2); p++) begin
        logic [31:0] d;
        d = $urandom();
        if (p % 97 == 0) d = 32'hFFFF_FFFF;
        if (p % 13 == 1) d = {16'h2000 | 16'(($urandom() % 8) << 14), 16'h6000};
        write_pair(t, p, d);
      end
    end
    $display("tb_window: tables loaded at cycle %0d", cycle);

    // Rewrite one entry of every pair, with new data in both halves of the word
    for (int t = 0; t < int'(WIN_TABLES); t++) begin
      for (int p = 0; p < int'(WIN_ENTRIES / 2); p++) begin
        write_pair(t, p, ~{table_model[t][2*p+1], table_model[t][2*p]}, 2'($urandom_range(1, 2)));
      end
    end
    $display("tb_window: one entry of every pair rewritten at cycle %0d", cycle);

    // Both engines stream every frame size while writes go on elsewhere
    streaming = 1;
    fork
      begin
        fork
          run_engine(0, 40);
          run_engine(1, 40);
        join
        streaming = 0;
      end
      background_writes();
    join
    repeat (20) @(negedge clk);
    if (frames_done[0] != 40 || frames_done[1] != 40) fail("not every frame was streamed");

    // Resets in mid-traffic, each followed by a stream that starts in the first cycle after it
    foreach (reset_holds[i]) begin
      int unsigned done_before[NUM_ENG];
      reset_mid_traffic(reset_holds[i]);
      done_before = frames_done;
      fork
        run_frame(0, 6, 3, 0, 0);
        run_frame(1, 9, 0, 4, 0);
      join
      repeat (8) @(negedge clk);
      if (frames_done[0] != done_before[0] + 1 || frames_done[1] != done_before[1] + 1)
        fail("frame after reset not streamed");
    end
    if (reset_cycles == 0) fail("no cycle checked in reset");

    // Frames of 8192 points on an even table run on into the next one, beside frames of every
    // size on the other engine and writes to the entries neither uses
    $display("tb_window: 8192-point frames across two tables");
    begin
      int unsigned done_before[NUM_ENG];
      done_before = frames_done;
      streaming   = 1;
      fork
        begin
          fork
            for (int f = 0; f < 4; f++) begin
              run_frame(0, 13, 2 * $urandom_range(0, 1), 0);
              repeat ($urandom_range(0, 12)) @(negedge clk);
            end
            run_engine(1, 14);
          join
          fork
            run_frame(0, 13, 0, 0);
            run_frame(1, 13, 2, 0);
          join
          streaming = 0;
        end
        background_writes();
      join
      repeat (20) @(negedge clk);
      if (frames_done[0] != done_before[0] + 5 || frames_done[1] != done_before[1] + 15)
        fail("not every frame beside the 8192-point ones was streamed");
    end

    $display("tb_window: frames %0d/%0d, products %0d, table writes %0d, single-entry %0d",
             frames_done[0], frames_done[1], products, table_writes, single_writes);
    if (expect_q[0].size() != 0 || expect_q[1].size() != 0) fail("products missing at the end");
    $display("RESULT win_products %0d products (target none)", products);
    $display("tb_window: %0d frames of 8192 points", frames_8192);
    if (frames_8192 != 6) fail("not every 8192-point frame was streamed");
    $display("tb_window: %0d ties rounded down and %0d up to the even neighbour", ties_down,
             ties_up);
    if (ties_down == 0 || ties_up == 0) fail("ties to even not exercised in both directions");
    $display("RESULT win_table_write_wait_max %0d cycles (target none)", write_wait_max);
    if (errors == 0)
      $display(
          "TEST PASSED tb_window: %0d frames, %0d products",
          frames_done[0] + frames_done[1],
          products
      );
    else $display("TEST FAILED tb_window: %0d errors", errors);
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
