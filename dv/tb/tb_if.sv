// Testbench port interfaces

`timescale 1ns / 1ps

interface tb_stream_if (
    input logic clk,
    input logic rst_n
);
  int unsigned        errors = 0;
  logic               tvalid;
  logic               tready;
  logic        [31:0] tdata;
  logic        [ 2:0] tdest;
  logic        [63:0] tuser;

  clocking cb @(posedge clk);
    default input #1step output #1;
    output tvalid, tdata, tdest, tuser;
    input tready, rst_n;
  endclocking

  // Check the AXI4-Stream rules seen from the source
  property p_tready_in_reset;
    @(posedge clk) !rst_n && $past(
        !rst_n
    ) |-> !tready;
  endproperty
  a_tready_in_reset :
  assert property (p_tready_in_reset)
  else begin
    errors++;
    $display("ERROR %0t stream: o_s_tready high during reset", $time);
  end

  // The units leave reset two cycles after the port, so the edges E0 and E1 see tready low
  property p_tready_leaving_reset;
    @(posedge clk) rst_n && !($past(
        rst_n
    ) && $past(
        rst_n, 2
    )) |-> !tready;
  endproperty
  a_tready_leaving_reset :
  assert property (p_tready_leaving_reset)
  else begin
    errors++;
    $display("ERROR %0t stream: o_s_tready high before the second edge out of reset", $time);
  end

  property p_tready_out_of_reset;
    @(posedge clk) rst_n && $past(
        rst_n
    ) && $past(
        rst_n, 2
    ) |-> tready;
  endproperty
  a_tready_out_of_reset :
  assert property (p_tready_out_of_reset)
  else begin
    errors++;
    $display("ERROR %0t stream: o_s_tready low out of reset", $time);
  end
endinterface

interface tb_apb_if (
    input logic clk,
    input logic rst_n
);
  int unsigned        errors = 0;
  logic               psel;
  logic               penable;
  logic               pwrite;
  logic        [15:0] paddr;
  logic        [31:0] pwdata;
  logic        [ 3:0] pstrb;
  logic        [ 2:0] pprot;
  logic               pready;
  logic        [31:0] prdata;
  logic               pslverr;

  clocking cb @(posedge clk);
    default input #1step output #1;
    output psel, penable, pwrite, paddr, pwdata, pstrb, pprot;
    input pready, prdata, pslverr, rst_n;
  endclocking

  // Check the slave side of APB4
  property p_pready_in_reset;
    @(posedge clk) !rst_n && $past(
        !rst_n
    ) |-> !pready;
  endproperty
  a_pready_in_reset :
  assert property (p_pready_in_reset)
  else begin
    errors++;
    $display("ERROR %0t apb: o_pready high during reset", $time);
  end

  property p_pready_leaving_reset;
    @(posedge clk) rst_n && !($past(
        rst_n
    ) && $past(
        rst_n, 2
    )) |-> !pready;
  endproperty
  a_pready_leaving_reset :
  assert property (p_pready_leaving_reset)
  else begin
    errors++;
    $display("ERROR %0t apb: o_pready high before the second edge out of reset", $time);
  end

  property p_no_unrequested_ready;
    @(posedge clk) disable iff (!rst_n) pready |-> psel && penable;
  endproperty
  a_no_unrequested_ready :
  assert property (p_no_unrequested_ready)
  else begin
    errors++;
    $display("ERROR %0t apb: o_pready outside an access phase", $time);
  end
endinterface

interface tb_axi_if (
    input logic clk,
    input logic rst_n
);
  int unsigned         errors = 0;
  logic                awvalid;
  logic                awready;
  logic        [  3:0] awid;
  logic        [ 31:0] awaddr;
  logic        [  7:0] awlen;
  logic        [  2:0] awsize;
  logic        [  1:0] awburst;
  logic                awlock;
  logic        [  3:0] awcache;
  logic        [  2:0] awprot;
  logic        [  3:0] awqos;
  logic                wvalid;
  logic                wready;
  logic        [127:0] wdata;
  logic        [ 15:0] wstrb;
  logic                wlast;
  logic                bvalid;
  logic                bready;
  logic        [  3:0] bid;
  logic        [  1:0] bresp;

  clocking cb @(posedge clk);
    default input #1step output #1;
    output awready, wready, bvalid, bid, bresp;
    input awvalid, awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos;
    input wvalid, wdata, wstrb, wlast, bready, rst_n;
  endclocking

  // Check quiet outputs in reset
  property p_quiet_in_reset;
    @(posedge clk) !rst_n && $past(
        !rst_n
    ) |-> !awvalid && !wvalid && !bready;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else begin
    errors++;
    $display("ERROR %0t axi: valid or ready high during reset", $time);
  end

  property p_quiet_leaving_reset;
    @(posedge clk) rst_n && !($past(
        rst_n
    ) && $past(
        rst_n, 2
    )) |-> !awvalid && !wvalid && !bready;
  endproperty
  a_quiet_leaving_reset :
  assert property (p_quiet_leaving_reset)
  else begin
    errors++;
    $display("ERROR %0t axi: awvalid %b wvalid %b bready %b before the second edge out of reset",
             $time, awvalid, wvalid, bready);
  end

  // Check that an offered transfer holds until taken
  property p_aw_hold;
    @(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
        {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos}
    );
  endproperty
  a_aw_hold :
  assert property (p_aw_hold)
  else begin
    errors++;
    $display("ERROR %0t axi: AW dropped or changed before awready", $time);
  end

  property p_w_hold;
    @(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
        {wdata, wstrb, wlast}
    );
  endproperty
  a_w_hold :
  assert property (p_w_hold)
  else begin
    errors++;
    $display("ERROR %0t axi: W dropped or changed before wready", $time);
  end

  // Check the fixed attributes of every burst
  property p_aw_fixed;
    @(posedge clk) disable iff (!rst_n) awvalid |->
        awid == 4'd0 && awsize == 3'd4 && awburst == 2'd1 && !awlock &&
        awcache == 4'b0011 && awprot == 3'd0 && awqos == 4'd0 &&
        awaddr[3:0] == 4'd0 && awlen <= 8'd15;
  endproperty
  a_aw_fixed :
  assert property (p_aw_fixed)
  else begin
    errors++;
    $display("ERROR %0t axi: bad AW attributes id=%0d size=%0d burst=%0d len=%0d addr=%h", $time,
             awid, awsize, awburst, awlen, awaddr);
  end

  property p_aw_4k;
    @(posedge clk) disable iff (!rst_n) awvalid |-> ({1'b0, awaddr[11:4]} + {1'b0, awlen}) < 9'd256;
  endproperty
  a_aw_4k :
  assert property (p_aw_4k)
  else begin
    errors++;
    $display("ERROR %0t axi: burst at %h of %0d beats crosses 4 KB", $time, awaddr, awlen + 1);
  end

  property p_w_strobes;
    @(posedge clk) disable iff (!rst_n) wvalid |-> wstrb == 16'hFFFF;
  endproperty
  a_w_strobes :
  assert property (p_w_strobes)
  else begin
    errors++;
    $display("ERROR %0t axi: wstrb %h not all ones", $time, wstrb);
  end
endinterface

interface tb_ctl_if (
    input logic clk
);
  logic            rst_n;
  logic            irq;
  longint unsigned cycle = 0;

  clocking cb @(posedge clk);
    default input #1step output #1;
    output rst_n;
    input irq;
  endclocking

  always @(posedge clk) cycle <= cycle + 1;
endinterface
