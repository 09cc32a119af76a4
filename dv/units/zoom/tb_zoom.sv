// Zoom unit testbench

`timescale 1ns / 1ps

module tb_zoom;
  import hth_pkg::*;

  localparam int unsigned WATCHDOG = 400_000;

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

  // Reference state per channel, as the unit should see it at each edge
  typedef struct {
    longint unsigned due;
    zsmp_t           s;
  } expect_t;

  logic            [NUM_CH-1:0] m_en = '0;
  logic            [NUM_CH-1:0] m_pend = '0;
  logic            [NUM_CH-1:0] m_epoch = '0;
  zoom_cfg_t       [NUM_CH-1:0] m_set = '0;
  expect_t                      m_pass             [$];
  int unsigned                  taken = 0;
  int unsigned                  passed = 0;
  int unsigned                  restarts = 0;
  longint unsigned              ts_next = 64'h1000;

  // Model and output check at every edge
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED watchdog at cycle %0d", cycle);
      $finish;
    end
    if (!rst_n) begin
      m_en = '0;
      m_pend = '0;
      m_epoch = '0;
      m_set = '0;
      m_pass.delete();
    end else begin
      m_en   = enable;
      m_pend = m_pend | restart;
      for (int c = 0; c < NUM_CH; c++) begin
        if (!m_en[c]) m_set[c].en = 1'b0;
      end
      if (s_tvalid && s_tready) begin
        int c;
        c = s_tdest;
        taken++;
        if (m_en[c] && m_pend[c]) begin
          m_pend[c]  = 1'b0;
          m_epoch[c] = !m_epoch[c];
          m_set[c]   = zoom_cfg[c];
          restarts++;
        end
        if (!m_en[c] || !m_set[c].en) begin
          m_pass.push_back('{due: cycle + ZOOM_PASS_LAT,
                           s: '{ch: s_tdest, data: s_tdata, ts: s_tuser, epoch: m_epoch[c]}});
        end
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && smp_valid) begin
      if (m_pass.size() == 0 || m_pass[0].due != cycle) begin
        fail($sformatf("unexpected output of channel %0d stamp %0h", smp.ch, smp.ts));
      end else begin
        if (smp !== m_pass[0].s)
          fail($sformatf("channel %0d stamp %0h: got %p want %p", smp.ch, smp.ts, smp, m_pass[0].s
               ));
        passed++;
        void'(m_pass.pop_front());
      end
    end
    if (m_pass.size() != 0 && m_pass[0].due < cycle) begin
      fail($sformatf(
           "pass-through sample of channel %0d stamp %0h missing", m_pass[0].s.ch, m_pass[0].s.ts));
      void'(m_pass.pop_front());
    end
  end

  // Drive one beat, or none, for the next edge
  task automatic beat(input bit valid, input int ch);
    s_tvalid = valid;
    s_tdest  = CH_W'(ch);
    s_tdata  = $urandom();
    s_tuser  = ts_next;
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

  // Change the committed set of a channel and request a restart
  task automatic retune(input int c, input bit zoom_en);
    if (m_pend[c]) return;
    zoom_cfg[c].en    = zoom_en;
    zoom_cfg[c].log2d = LOG2D_W'($urandom_range(0, LOG2D_MAX));
    zoom_cfg[c].gain  = GAIN_W'($urandom_range(0, 7));
    zoom_cfg[c].freq  = $urandom();
    restart[c]        = 1'b1;
  endtask

  // Random pass-through traffic with enables, disables and restarts
  task automatic run_pass(input int cycles, input int load_pct);
    for (int n = 0; n < cycles; n++) begin
      restart = '0;
      if ($urandom_range(0, 99) < 2) begin
        int c;
        c = $urandom_range(0, NUM_CH - 1);
        if ($urandom_range(0, 3) == 0) enable[c] = !enable[c];
        if (enable[c]) retune(c, 1'b0);
      end
      beat($urandom_range(0, 99) < load_pct, $urandom_range(0, NUM_CH - 1));
      @(negedge clk);
    end
    s_tvalid = 1'b0;
    restart  = '0;
  endtask

  initial begin
    string mode;
    if (!$value$plusargs("mode=%s", mode)) mode = "pass";
    $display("tb_zoom: mode %s, pass-through latency %0d", mode, ZOOM_PASS_LAT);
    do_reset(1'b0);
    enable = 8'hff;
    for (int c = 0; c < NUM_CH; c++) retune(c, 1'b0);
    if (mode == "pass") begin
      $display("tb_zoom: full-rate pass-through with restarts");
      run_pass(20000, 100);
      $display("tb_zoom: random load with enables and restarts");
      run_pass(20000, 60);
      $display("tb_zoom: reset under traffic");
      do_reset(1'b1);
      enable = 8'h5a;
      run_pass(5000, 100);
    end
    repeat (ZOOM_PASS_LAT + 4) @(negedge clk);
    if (m_pass.size() != 0) fail($sformatf("%0d pass-through samples never left", m_pass.size()));
    $display("RESULT zoom_pass_latency %0d cycles (target fixed)", ZOOM_PASS_LAT);
    $display("tb_zoom: %0d samples taken, %0d passed through, %0d restarts", taken, passed,
             restarts);
    if (passed == 0 || restarts == 0) fail("the test took no pass-through sample or no restart");
    if (errors == 0) $display("TEST PASSED tb_zoom: %s", mode);
    else $display("TEST FAILED tb_zoom: %0d errors", errors);
    $finish;
  end

endmodule
