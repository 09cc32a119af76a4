// Gate-level testbench of the top-level tests

`timescale 1ns / 1ps

module tb_gls;
  import tb_pkg::*;

  logic clk = 1'b0;

  // Run at 80 MHz
  always #6.25 clk = ~clk;

  tb_ctl_if ctl (.clk(clk));
  tb_stream_if stream_if (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  tb_apb_if apb_if (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  tb_axi_if axi_if (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );

  hth_rtsa dut (
      .i_clk      (clk),
      .i_rst_n    (ctl.rst_n),
      .i_s_tvalid (stream_if.tvalid),
      .o_s_tready (stream_if.tready),
      .i_s_tdata  (stream_if.tdata),
      .i_s_tdest  (stream_if.tdest),
      .i_s_tuser  (stream_if.tuser),
      .i_psel     (apb_if.psel),
      .i_penable  (apb_if.penable),
      .i_pwrite   (apb_if.pwrite),
      .i_paddr    (apb_if.paddr),
      .i_pwdata   (apb_if.pwdata),
      .i_pstrb    (apb_if.pstrb),
      .i_pprot    (apb_if.pprot),
      .o_pready   (apb_if.pready),
      .o_prdata   (apb_if.prdata),
      .o_pslverr  (apb_if.pslverr),
      .o_m_awvalid(axi_if.awvalid),
      .i_m_awready(axi_if.awready),
      .o_m_awid   (axi_if.awid),
      .o_m_awaddr (axi_if.awaddr),
      .o_m_awlen  (axi_if.awlen),
      .o_m_awsize (axi_if.awsize),
      .o_m_awburst(axi_if.awburst),
      .o_m_awlock (axi_if.awlock),
      .o_m_awcache(axi_if.awcache),
      .o_m_awprot (axi_if.awprot),
      .o_m_awqos  (axi_if.awqos),
      .o_m_wvalid (axi_if.wvalid),
      .i_m_wready (axi_if.wready),
      .o_m_wdata  (axi_if.wdata),
      .o_m_wstrb  (axi_if.wstrb),
      .o_m_wlast  (axi_if.wlast),
      .i_m_bvalid (axi_if.bvalid),
      .o_m_bready (axi_if.bready),
      .i_m_bid    (axi_if.bid),
      .i_m_bresp  (axi_if.bresp),
      .o_irq      (ctl.irq)
  );

  tb_env env;

  // Report progress from the netlist run
  initial begin
    forever begin
      #(12.5 * 100000);
      $display("gls: cycle %0d", ctl.cycle);
    end
  end

  // Build the environment and run the chosen test
  initial begin
    string name;
    $timeformat(-9, 1, " ns", 12);
    env = new(ctl, apb_if, stream_if, axi_if);
    if (!$value$plusargs("test=%s", name)) name = "";
    tb_tests::run(name, env);
  end

  // Stop a test that runs too long
  initial begin
    static longint unsigned limit;
    @(posedge clk);
    forever begin
      @(posedge clk);
      limit = tb_log::watchdog;
      if (ctl.cycle >= limit) begin
        tb_log::error($sformatf("watchdog: test still running after %0d cycles", ctl.cycle));
        tb_log::close(env.port_errors());
        $finish;
      end
    end
  end
endmodule
