// Scheduler proof harness in simulation

module tb_formal_sched;
  import hth_pkg::*;

  localparam int unsigned CYCLES = 200000;
  localparam int unsigned PERIOD0 = 16;
  localparam int unsigned ACTIVE = 2;

  logic                      clk = 1'b0;
  logic                      push;
  logic        [   CH_W-1:0] push_ch;
  logic        [NUM_ENG-1:0] go;
  int unsigned               since0;
  int unsigned               pushes      [ACTIVE];
  int unsigned               dispatches0;
  int unsigned               longest;

  hth_formal_sched #(
      .RESERVED  (1),
      .INVARIANTS(1'b1)
  ) u_harness (
      .i_clk    (clk),
      .i_push   (push),
      .i_push_ch(push_ch),
      .i_go     (go)
  );

  always #5 clk = ~clk;

  // Draw pushes that keep the harness assumptions, with bursts on channel 1
  always @(negedge clk) begin
    int unsigned ch;
    ch      = $urandom_range(ACTIVE - 1);
    push    = ($urandom_range(99) < 40);
    push_ch = CH_W'(ch);
    if (push && ch == 0 && since0 < PERIOD0) begin
      push = 1'b0;
    end
    go = NUM_ENG'($urandom());
  end

  // Count pushes, dispatches and the longest wait of channel 0
  always @(posedge clk) begin
    if (!u_harness.rst_n) begin
      since0 <= PERIOD0;
    end else begin
      if (push && push_ch == '0) begin
        since0 <= 1;
      end else if (since0 < PERIOD0) begin
        since0 <= since0 + 1;
      end
      if (push) begin
        pushes[push_ch] <= pushes[push_ch] + 1;
      end
      for (int unsigned e = 0; e < NUM_ENG; e++) begin
        if (u_harness.disp_valid[e] && u_harness.disp_ready[e] &&
            u_harness.disp_desc[e].ch == '0) begin
          dispatches0 <= dispatches0 + 1;
        end
      end
      if (32'(u_harness.waited[0]) > longest) begin
        longest <= 32'(u_harness.waited[0]);
      end
    end
  end

  // Hold the assertions off through the harness's one-cycle reset, whose registers start unknown
  initial begin
    $assertoff;
    @(posedge clk);
    @(negedge clk);
    $asserton;
  end

  initial begin
    since0      = PERIOD0;
    pushes      = '{default: 0};
    dispatches0 = 0;
    longest     = 0;
    push        = 1'b0;
    push_ch     = '0;
    go          = '0;
    $display("frm_sched_harness: %0d cycles, channel 0 reserved every %0d cycles", CYCLES, PERIOD0);
    for (int unsigned step = 1; step <= 4; step++) begin
      repeat (CYCLES / 4) @(posedge clk);
      $display("frm_sched_harness: %0d cycles, %0d and %0d pushes, %0d dispatches of channel 0",
               step * CYCLES / 4, pushes[0], pushes[1], dispatches0);
    end
    $display("RESULT frm_sched_longest_wait_ch0 %0d cycles (bound %0d)", longest, u_harness.BOUND0);
    if (dispatches0 + 2 < pushes[0] || pushes[1] == 0) begin
      $display("TEST FAILED frm_sched_harness: channel 0 dispatched %0d of %0d frames",
               dispatches0, pushes[0]);
    end else begin
      $display("TEST PASSED frm_sched_harness: %0d cycles", CYCLES);
    end
    $finish;
  end

endmodule
