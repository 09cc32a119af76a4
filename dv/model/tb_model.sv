// Reference model self-test

module tb_model;

  import "DPI-C" function int hth_mt_count();
  import "DPI-C" function string hth_mt_name(input int group);
  import "DPI-C" function int hth_mt_run(input int group);
  import "DPI-C" function real hth_mt_sqnr(input string cases);

  localparam int WATCHDOG_CYCLES = 1000;
  localparam real SQNR_TARGET_DB = 78.0;

  logic clk;
  int   cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Fail on a hung run
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= WATCHDOG_CYCLES) begin
      $display("TEST FAILED watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  initial begin
    string checks;
    string cases;
    int failed;
    real sqnr;

    if (!$value$plusargs("checks=%s", checks)) checks = "properties";
    if (!$value$plusargs("cases=%s", cases)) cases = "dv/tests/cases";
    failed = 0;

    // Run the property groups one per cycle
    if (checks == "properties") begin
      for (int group = 0; group < hth_mt_count(); group++) begin
        int group_failed;
        @(posedge clk);
        $display("model: %s", hth_mt_name(group));
        group_failed = hth_mt_run(group);
        if (group_failed != 0)
          $display("model: %s failed %0d checks", hth_mt_name(group), group_failed);
        failed += group_failed;
      end
    end else if (checks == "sqnr") begin
      @(posedge clk);
      $display("model: multitone SQNR from %s", cases);
      sqnr = hth_mt_sqnr(cases);
      if (sqnr < 0.0) begin
        $display("model: multitone stimulus missing or malformed");
        failed++;
      end else begin
        $display("RESULT model_sqnr_4096 %0.2f dB (target >= %0.0f)", sqnr, SQNR_TARGET_DB);
        if (sqnr < SQNR_TARGET_DB) failed++;
      end
    end else if (checks == "admission") begin
      string build;
      string command;
      int rc;
      if (!$value$plusargs("build=%s", build)) build = "build/adm_check";
      @(posedge clk);
      command = $sformatf("python3 dv/scripts/adm_check.py --build %s", build);
      $display("model: admission against a second implementation: %s", command);
      $fflush();
      rc = $system(command);
      if (rc != 0) begin
        $display("model: '%s' exited with %0d", command, rc);
        failed++;
      end
    end else begin
      $display("model: unknown check set %s", checks);
      failed++;
    end

    // Report
    if (failed == 0) $display("TEST PASSED model %s", checks);
    else begin
      $display("TEST FAILED model %s, %0d failures", checks, failed);
      $fatal(1, "model self-test failed");
    end
    $finish;
  end

endmodule
