// Top-level testbench

`timescale 1ns / 1ps

module tb_top;
  import tb_pkg::*;
  import hth_pkg::NUM_CH;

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

  // Service bound of the reserved channels, checked inside the block
  logic [NUM_CH-1:0]       bound_check;
  logic [NUM_CH-1:0][19:0] bound_value;
  logic [NUM_CH-1:0][19:0] bound_wait;

  // Take each channel's bound from the model, which follows the admitted state
  always @(posedge clk) begin
    if (ctl.cycle % 64 == 0) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        int value;
        value = (dut.resv_cfg[ch].frames != 0) ? hth_m_adm_bound(ch) : 0;
        bound_value[ch] <= (value > 0) ? 20'(value) : '0;
      end
    end
  end

  // Check a head only while its channel is enabled, reserved and has credit
  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      bound_check[ch] = ctl.rst_n && dut.enable[ch] && (bound_value[ch] != '0) &&
          (dut.u_sched.u_resv.credit_r[ch] != '0);
    end
  end

  hth_formal_sched_bound u_bound (
      .i_clk       (clk),
      .i_rst_n     (ctl.rst_n),
      .i_check     (bound_check),
      .i_bound     (bound_value),
      .i_disp_valid(dut.disp_valid),
      .i_disp_ready(dut.disp_ready),
      .i_disp_desc (dut.disp_desc),
      .i_evt       (dut.sched_evt),
      .o_wait      (bound_wait)
  );

  // Follow every round-robin offer with the turn-order checker
  always @(posedge clk) begin
    bit [7:0] enable_mask, queued_mask;
    bit [1:0] raw, arm, frame_done, unload_done;
    int ch[2], log2n[2], rows[2];
    for (int c = 0; c < NUM_CH; c++) begin
      enable_mask[c] = dut.enable[c];
      queued_mask[c] = dut.sched_evt[c].frame_queued;
      hth_m_turn_resv(c, int'(dut.resv_cfg[c].frames), int'(dut.resv_cfg[c].quantum));
    end
    for (int e = 0; e < 2; e++) begin
      ch[e] = int'(dut.disp_desc[e].ch);
      log2n[e] = int'(dut.disp_desc[e].cfg.log2n);
      raw[e] = dut.disp_desc[e].cfg.out_raw;
      arm[e] = dut.disp_desc[e].cfg.arm;
      frame_done[e] = dut.eng_stat[e].frame_done;
      unload_done[e] = dut.eng_stat[e].unload_done;
      rows[e] = int'(dut.eng_stat[e].unload_rows_left);
    end
    tb_turn::sample(ctl.rst_n, enable_mask, queued_mask, dut.frm_valid, int'(dut.frm_desc.ch),
                    int'(dut.frm_desc.cfg.log2n), dut.frm_desc.cfg.out_raw, dut.disp_valid,
                    dut.disp_ready, ch, log2n, raw, arm, frame_done, unload_done, rows);
  end

  // Time every unload at the engines' unload ports
  always @(posedge clk) begin
    for (int e = 0; e < 2; e++) begin
      tb_unloads::sample(e, ctl.rst_n, dut.ul_valid[e], dut.ul_ready[e], dut.ul_first[e],
                         dut.ul_last[e], int'(dut.ul_info[e].desc.ch), int'(dut.ul_info[e].desc.seq),
                         int'(dut.ul_info[e].desc.cfg.log2n), dut.ul_info[e].desc.cfg.out_raw,
                         ctl.cycle);
    end
  end

  // Hold the block's assertions off for the first clocks of the power-up reset.
  // Each unit's registered reset distribution starts from a random value, so
  // before the port reset has reached it an assertion sees the unit's random state.
  initial begin
    $assertoff(0, dut);
    repeat (4) @(posedge clk);
    $asserton(0, dut);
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
