// Address generator test against the defining equations

module agen_bench
  import hth_pkg::*;
  import hth_engine_pkg::*;
#(
    parameter int unsigned ADDR_W   = 12,
    parameter int unsigned LOG2N_LO = 4,
    parameter int unsigned LOG2N_HI = 12
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_done,
    output int   o_errors,
    output int   o_checks,
    output int   o_sizes
);

  localparam int unsigned ROW_W = ADDR_W - 3;
  localparam int unsigned CIRCLE = 8192;
  localparam real PI = 3.14159265358979323846;

  logic [LOG2N_W-1:0] log2n;
  logic [STAGE_W-1:0] stage;
  logic               last;
  logic               radix2;
  logic [ADDR_W-1:0] rd_free, rd_pair, rd_digit;
  logic wr_reverse;
  logic [ADDR_W-1:0] wr_free, wr_pair, wr_digit;
  logic [TW_CNT_W-1:0] tw_step, tw_half;
  logic clear, advance;
  logic [ADDR_W-1:0] rd_addr, wr_addr, ul_addr;
  logic [7:0][2:0] rd_bol, rd_lob, wr_bol, wr_lob, ul_bol, ul_lob;
  logic [7:0][ROW_W-1:0] rd_row, wr_row, ul_row;
  logic rd_rank, wr_rank, ul_rank;
  logic  [  ADDR_W-1:0] ul_free;
  twid_t [NUM_TWID-1:0] twid;

  hth_fft_stage_cfg #(
      .ADDR_W(ADDR_W)
  ) u_cfg (
      .i_log2n     (log2n),
      .i_stage     (stage),
      .o_last      (last),
      .o_radix2    (radix2),
      .o_rd_free   (rd_free),
      .o_rd_pair   (rd_pair),
      .o_rd_digit  (rd_digit),
      .o_wr_reverse(wr_reverse),
      .o_wr_free   (wr_free),
      .o_wr_pair   (wr_pair),
      .o_wr_digit  (wr_digit),
      .o_tw_step   (tw_step),
      .o_tw_half   (tw_half)
  );

  hth_fft_agen #(
      .ADDR_W(ADDR_W)
  ) u_rd (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (clear),
      .i_advance     (advance),
      .i_free        (rd_free),
      .i_reverse     (1'b0),
      .i_pair        (rd_pair),
      .i_digit       (rd_digit),
      .o_addr        (rd_addr),
      .o_bank_of_lane(rd_bol),
      .o_lane_of_bank(rd_lob),
      .o_row_of_bank (rd_row),
      .o_rank_ok     (rd_rank)
  );

  hth_fft_agen #(
      .ADDR_W(ADDR_W)
  ) u_wr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (clear),
      .i_advance     (advance),
      .i_free        (wr_free),
      .i_reverse     (wr_reverse),
      .i_pair        (wr_pair),
      .i_digit       (wr_digit),
      .o_addr        (wr_addr),
      .o_bank_of_lane(wr_bol),
      .o_lane_of_bank(wr_lob),
      .o_row_of_bank (wr_row),
      .o_rank_ok     (wr_rank)
  );

  assign ul_free = ((ADDR_W'(1) << log2n) - 1'b1) & ~ADDR_W'(7);

  hth_fft_agen #(
      .ADDR_W(ADDR_W)
  ) u_ul (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (clear),
      .i_advance     (advance),
      .i_free        (ul_free),
      .i_reverse     (1'b0),
      .i_pair        (ADDR_W'(1)),
      .i_digit       (ADDR_W'(2)),
      .o_addr        (ul_addr),
      .o_bank_of_lane(ul_bol),
      .o_lane_of_bank(ul_lob),
      .o_row_of_bank (ul_row),
      .o_rank_ok     (ul_rank)
  );

  hth_twiddle u_tw (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_clear  (clear),
      .i_advance(advance),
      .i_step   (tw_step),
      .i_half   (tw_half),
      .o_twid   (twid)
  );

  function automatic int nearest(real x);
    return (x >= 0.0) ? int'($floor(x + 0.5)) : -int'($floor(-x + 0.5));
  endfunction

  // Twiddle of the 8192-point circle, pulled in until its magnitude is at most 1
  function automatic twid_t def_twiddle(int index);
    real    angle;
    longint re;
    longint im;
    angle = 2.0 * PI * real'(index) / real'(CIRCLE);
    re = nearest(65536.0 * $cos(angle));
    im = nearest(-65536.0 * $sin(angle));
    while (re * re + im * im > 64'd1 << 32) begin
      re -= (re > 0) - (re < 0);
      im -= (im > 0) - (im < 0);
    end
    return '{re: TW_W'(re), im: TW_W'(im)};
  endfunction

  // Bank of address x: bit 0 adds 101, every other even bit 001, every odd bit 010
  function automatic int def_bank(int x);
    int bank = 0;
    for (int j = 0; j < ADDR_W; j++) begin
      if ((x >> j) & 1) begin
        if (j == 0) bank ^= 5;
        else if (j % 2 == 0) bank ^= 1;
        else bank ^= 2;
      end
    end
    return bank;
  endfunction

  // Mixed-radix digit reversal: the last stage's position p holds bin k
  function automatic int def_reverse(int p, int m);
    int n_s = 1 << m;
    int weight = 1;
    int k = 0;
    int stages = (m + 1) / 2;
    for (int s = 1; s <= stages; s++) begin
      int radix = (s == stages && (m % 2) == 1) ? 2 : 4;
      int digit = (p / (n_s / radix)) % radix;
      k += digit * weight;
      weight *= radix;
      n_s /= radix;
    end
    return k;
  endfunction

  // First position of butterfly b of group g in stage s
  function automatic int def_first(int m, int s, int g, int b);
    int n = 1 << m;
    int stages = (m + 1) / 2;
    int n_s = n >> (2 * (s - 1));
    if (s == stages && (m % 2) == 1) begin
      return 2 * g + b * (n / 4);
    end else if (s == stages) begin
      return 4 * (g % (n / 16)) + (b % 2) * (n / 4) + (g / (n / 16)) * (n / 2);
    end
    return (g / (n_s / 8)) * n_s + 2 * (g % (n_s / 8)) + b;
  endfunction

  function automatic int lane_addr(logic [ADDR_W-1:0] base, logic [ADDR_W-1:0] pair,
                                   logic [ADDR_W-1:0] digit, int lane);
    logic [ADDR_W-1:0] a;
    a = base;
    if (lane & 1) a |= pair;
    if (lane & 2) a |= digit;
    if (lane & 4) a |= digit << 1;
    return int'(a);
  endfunction

  task automatic fail(string what);
    o_errors++;
    if (o_errors <= 20)
      $display("ERROR W=%0d N=%0d stage %0d: %s", ADDR_W, 1 << log2n, stage, what);
  endtask

  // Check one access group: banks distinct, bank and row by definition
  task automatic check_group(string name, logic [7:0][2:0] bol, logic [7:0][2:0] lob,
                             logic [7:0][ROW_W-1:0] row, int addr[8], ref bit seen[]);
    bit [7:0] used;
    used = '0;
    for (int lane = 0; lane < 8; lane++) begin
      int bank;
      bank = def_bank(addr[lane]);
      o_checks++;
      if (used[bank]) fail($sformatf("%s bank %0d twice", name, bank));
      used[bank] = 1'b1;
      if (int'(bol[lane]) != bank)
        fail($sformatf("%s lane %0d bank %0d, defined %0d", name, lane, bol[lane], bank));
      if (int'(lob[bank]) != lane)
        fail($sformatf("%s bank %0d lane %0d, defined %0d", name, bank, lob[bank], lane));
      if (int'(row[bank]) != (addr[lane] >> 3))
        fail($sformatf("%s bank %0d row %0d, defined %0d", name, bank, row[bank], addr[lane] >> 3));
      if (addr[lane] >= (1 << log2n))
        fail($sformatf("%s address %0d out of range", name, addr[lane]));
      else if (seen[addr[lane]])
        fail($sformatf("%s address %0d twice in the stage", name, addr[lane]));
      else seen[addr[lane]] = 1'b1;
    end
  endtask

  initial begin
    bit rd_seen[], wr_seen[], ul_seen[], fly_seen[];
    int m;
    o_done = 1'b0;
    o_errors = 0;
    o_checks = 0;
    o_sizes = 0;
    clear = 1'b0;
    advance = 1'b0;
    log2n = LOG2N_W'(LOG2N_LO);
    stage = 3'd1;
    wait (i_rst_n);
    @(posedge i_clk);
    #1;
    for (m = LOG2N_LO; m <= LOG2N_HI; m++) begin
      int n, stages, groups, start_errors;
      n = 1 << m;
      stages = (m + 1) / 2;
      groups = n / 8;
      start_errors = o_errors;
      log2n = LOG2N_W'(m);
      for (int s = 1; s <= stages; s++) begin
        int n_s;
        bit r2;
        n_s = n >> (2 * (s - 1));
        r2 = (s == stages) && (m % 2 == 1);
        stage = STAGE_W'(s);
        rd_seen = new[n];
        wr_seen = new[n];
        ul_seen = new[n];
        fly_seen = new[n];
        clear = 1'b1;
        @(posedge i_clk);
        #1;
        clear = 1'b0;

        // Leave one idle cycle after the clear, as the sequencer does
        @(posedge i_clk);
        #1;
        if (!rd_rank || !wr_rank || !ul_rank) fail("lane matrix not of rank 3");
        if (radix2 != r2) fail("radix-2 flag");
        for (int g = 0; g < groups; g++) begin
          int rd_a[8], wr_a[8], ul_a[8];
          for (int lane = 0; lane < 8; lane++) begin
            rd_a[lane] = lane_addr(rd_addr, rd_pair, rd_digit, lane);
            wr_a[lane] = lane_addr(wr_addr, wr_pair, wr_digit, lane);
            ul_a[lane] = lane_addr(ul_addr, ADDR_W'(1), ADDR_W'(2), lane);
          end

          // Compare positions with the defining butterflies
          if (!r2) begin
            for (int b = 0; b < 2; b++) begin
              int first;
              first = def_first(m, s, g, b);
              if (first % n_s >= n_s / 4)
                fail($sformatf("group %0d butterfly %0d outside the first quarter", g, b));
              if (fly_seen[first]) fail($sformatf("butterfly at %0d twice", first));
              fly_seen[first] = 1'b1;
              for (int q = 0; q < 4; q++) begin
                o_checks++;
                if (rd_a[2*q+b] != first + q * (n_s / 4))
                  fail($sformatf(
                       "group %0d lane %0d position %0d, defined %0d",
                       g,
                       2 * q + b,
                       rd_a[2*q+b],
                       first + q * (n_s / 4)
                       ));
              end
            end
          end else begin
            for (int c = 0; c < 4; c++) begin
              int first;
              first = def_first(m, s, g, c);
              if (first % 2 != 0) fail("radix-2 pair not aligned");
              if (fly_seen[first]) fail($sformatf("butterfly at %0d twice", first));
              fly_seen[first] = 1'b1;
              for (int b = 0; b < 2; b++) begin
                o_checks++;
                if (rd_a[2*c+b] != first + b)
                  fail($sformatf(
                       "group %0d lane %0d position %0d, defined %0d",
                       g,
                       2 * c + b,
                       rd_a[2*c+b],
                       first + b
                       ));
              end
            end
          end

          // Stage 1 takes the window stream: lane 2q+b is sample 2g+b+qN/4
          if (s == 1) begin
            for (int lane = 0; lane < 8; lane++) begin
              o_checks++;
              if (rd_a[lane] != 2 * g + (lane % 2) + (lane / 2) * (n / 4))
                fail("stage-1 stream order");
            end
          end

          // Writes go in place, the last stage to the digit-reversed position
          for (int lane = 0; lane < 8; lane++) begin
            int expect_w;
            expect_w = (s == stages) ? def_reverse(rd_a[lane], m) : rd_a[lane];
            o_checks++;
            if (wr_a[lane] != expect_w)
              fail($sformatf(
                   "group %0d lane %0d write %0d, defined %0d", g, lane, wr_a[lane], expect_w));
          end

          // Unload row g holds bins 8g .. 8g+7
          for (int lane = 0; lane < 8; lane++) begin
            o_checks++;
            if (ul_a[lane] != 8 * g + lane) fail("unload bin order");
          end

          check_group("read", rd_bol, rd_lob, rd_row, rd_a, rd_seen);
          check_group("write", wr_bol, wr_lob, wr_row, wr_a, wr_seen);
          if (s == 1) check_group("unload", ul_bol, ul_lob, ul_row, ul_a, ul_seen);

          // Step the generators and compare the twiddles two cycles after the step
          advance = 1'b1;
          @(posedge i_clk);
          #1;
          advance = 1'b0;
          @(posedge i_clk);
          #1;
          for (int b = 0; b < 2; b++) begin
            int first;
            first = def_first(m, s, g, b);
            for (int k = 1; k < 4; k++) begin
              int index;
              twid_t t;
              twid_t expect_t;
              index = r2 ? 0 : ((first % n_s) * k * (CIRCLE / n_s));
              expect_t = def_twiddle(index);
              t = twid[(k-1)*2+b];
              o_checks++;
              if (t != expect_t)
                fail($sformatf(
                     "group %0d twiddle k=%0d b=%0d (%0d,%0d), defined T(%0d)=(%0d,%0d)",
                     g,
                     k,
                     b,
                     t.re,
                     t.im,
                     index,
                     expect_t.re,
                     expect_t.im
                     ));
            end
          end
          if (r2) begin
            for (int i = 0; i < NUM_TWID; i++) begin
              if (int'(twid[i].re) != TW_ONE || twid[i].im != '0) fail("radix-2 twiddle not T(0)");
            end
          end
        end
        for (int p = 0; p < n; p++) begin
          if (!rd_seen[p] || !wr_seen[p]) fail($sformatf("position %0d not accessed", p));
          if (s == 1 && !ul_seen[p]) fail($sformatf("bin %0d not unloaded", p));
        end
      end
      o_sizes++;
      $display("agen W=%0d N=%0d: %0d stages, %0d groups a stage, %0d errors", ADDR_W, n, stages,
               groups, o_errors - start_errors);
    end
    o_done = 1'b1;
  end

endmodule

module tb_agen;

  import hth_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [3:0] done;
  int errors[4];
  int checks[4];
  int sizes[4];
  longint cycle = 0;

  always #5 clk = ~clk;

  agen_bench #(
      .ADDR_W  (14),
      .LOG2N_LO(4),
      .LOG2N_HI(13)
  ) u_full (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[0]),
      .o_errors(errors[0]),
      .o_checks(checks[0]),
      .o_sizes (sizes[0])
  );

  agen_bench #(
      .ADDR_W  (12),
      .LOG2N_LO(4),
      .LOG2N_HI(12)
  ) u_w12 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[3]),
      .o_errors(errors[3]),
      .o_checks(checks[3]),
      .o_sizes (sizes[3])
  );

  agen_bench #(
      .ADDR_W  (4),
      .LOG2N_LO(4),
      .LOG2N_HI(4)
  ) u_n16 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[1]),
      .o_errors(errors[1]),
      .o_checks(checks[1]),
      .o_sizes (sizes[1])
  );

  agen_bench #(
      .ADDR_W  (6),
      .LOG2N_LO(5),
      .LOG2N_HI(5)
  ) u_n32 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[2]),
      .o_errors(errors[2]),
      .o_checks(checks[2]),
      .o_sizes (sizes[2])
  );

  initial begin
    $display("agen: comparing generators with their definitions, N = 16 to 8192");
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    wait (&done);
    if (sizes[0] != 10 || sizes[1] != 1 || sizes[2] != 1 || sizes[3] != 9 || checks[0] == 0) begin
      $display("TEST FAILED agen: only %0d, %0d, %0d and %0d sizes ran", sizes[0], sizes[1],
               sizes[2], sizes[3]);
    end else if (errors.sum() == 0) begin
      $display("RESULT agen_checks %0d checks (target every access of every stage)", checks.sum());
      $display("TEST PASSED agen: every generator equals its definition");
    end else begin
      $display("TEST FAILED agen: %0d mismatches", errors.sum());
    end
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 200000) begin
      $display("TEST FAILED agen: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

endmodule
