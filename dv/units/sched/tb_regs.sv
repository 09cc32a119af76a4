// Register unit testbench: commit, enable and error rules

module tb_regs;
  import hth_pkg::*;

  localparam int unsigned WATCHDOG = 200000;
  localparam logic [15:0] CH0 = 16'h1000;
  localparam logic [15:0] CH1 = 16'h1100;
  localparam logic [15:0] CH2 = 16'h1200;
  localparam logic [15:0] CH3 = 16'h1300;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic                                         psel;
  logic                                         penable;
  logic                                         pwrite;
  logic        [APB_ADDR_W-1:0]                 paddr;
  logic        [APB_DATA_W-1:0]                 pwdata;
  logic        [           3:0]                 pstrb;
  logic                                         pready;
  logic        [APB_DATA_W-1:0]                 prdata;
  logic                                         pslverr;
  logic        [    NUM_CH-1:0]                 enable;
  static_cfg_t [    NUM_CH-1:0]                 static_cfg;
  shadow_cfg_t [    NUM_CH-1:0]                 shadow_cfg;
  shadow_cfg_t [    NUM_CH-1:0]                 committed_cfg;
  resv_cfg_t   [    NUM_CH-1:0]                 resv_cfg;
  logic        [    NUM_CH-1:0]                 commit_req;
  logic        [    NUM_CH-1:0]                 commit_ack;
  logic        [    NUM_CH-1:0]                 restart_req;
  logic        [    NUM_CH-1:0]                 ch_reset;
  logic        [    NUM_CH-1:0]                 rearm;
  logic        [    NUM_CH-1:0]                 fired;
  logic        [    NUM_CH-1:0][RING_IDX_W-1:0] cons_idx;
  logic        [    NUM_CH-1:0][RING_IDX_W-1:0] prod_idx;
  logic                                         coef_wr_valid;
  logic                                         coef_wr_ready;
  coef_wr_t                                     coef_wr;
  logic                                         mask_wr_valid;
  logic                                         mask_wr_ready;
  mask_wr_t                                     mask_wr;
  ch_evt_t     [    NUM_CH-1:0]                 intake_evt;
  ch_evt_t     [    NUM_CH-1:0]                 sched_evt;
  ch_evt_t     [    NUM_CH-1:0]                 trig_evt;
  ch_evt_t     [    NUM_CH-1:0]                 dma_evt;
  ch_evt_t     [    NUM_CH-1:0]                 fstore_evt;
  logic        [    NUM_CH-1:0]                 ch_busy;
  logic        [    NUM_CH-1:0]                 cap_active;
  logic                                         irq;
  zoom_cfg_t   [    NUM_CH-1:0]                 zoom_shadow;
  zoom_cfg_t   [    NUM_CH-1:0]                 zoom_cfg;
  logic        [    NUM_CH-1:0]                 zoom_sat = '0;
  logic        [    NUM_CH-1:0][   ZRCNT_W-1:0] zoom_restarts = '0;

  hth_regs dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_psel         (psel),
      .i_penable      (penable),
      .i_pwrite       (pwrite),
      .i_paddr        (paddr),
      .i_pwdata       (pwdata),
      .i_pstrb        (pstrb),
      .i_pprot        (3'b000),
      .o_pready       (pready),
      .o_prdata       (prdata),
      .o_pslverr      (pslverr),
      .o_enable       (enable),
      .o_static_cfg   (static_cfg),
      .o_shadow_cfg   (shadow_cfg),
      .o_committed_cfg(committed_cfg),
      .o_resv_cfg     (resv_cfg),
      .o_commit_req   (commit_req),
      .i_commit_ack   (commit_ack),
      .o_restart_req  (restart_req),
      .o_ch_reset     (ch_reset),
      .o_rearm        (rearm),
      .i_fired        (fired),
      .o_cons_idx     (cons_idx),
      .i_prod_idx     (prod_idx),
      .o_coef_wr_valid(coef_wr_valid),
      .i_coef_wr_ready(coef_wr_ready),
      .o_coef_wr      (coef_wr),
      .o_mask_wr_valid(mask_wr_valid),
      .i_mask_wr_ready(mask_wr_ready),
      .o_mask_wr      (mask_wr),
      .i_intake_evt   (intake_evt),
      .i_sched_evt    (sched_evt),
      .i_trig_evt     (trig_evt),
      .i_dma_evt      (dma_evt),
      .i_fstore_evt   (fstore_evt),
      .i_ch_busy      (ch_busy),
      .i_cap_active   (cap_active),
      .i_arm_seq      ('0),
      .i_disp_valid   ('0),
      .i_disp_ready   ('0),
      .i_disp_desc    ('0),
      .o_hist_cfg     (),
      .o_hist_static  (),
      .o_hist_take    (),
      .o_hist_share   (),
      .i_geom_busy    ('0),
      .i_hist_busy    ('0),
      .o_hist_cons_idx(),
      .i_hist_prod_idx('0),
      .i_persist_evt  ('0),
      .i_dma_hist_evt ('0),
      .o_zoom_shadow  (zoom_shadow),
      .o_zoom_cfg     (zoom_cfg),
      .i_zoom_sat     (zoom_sat),
      .i_zoom_restarts(zoom_restarts),
      .o_irq          (irq)
  );

  int unsigned        errors = 0;
  int unsigned        cycle = 0;
  int unsigned        max_access = 0;
  int unsigned        max_checked = 0;
  int unsigned        checks = 0;
  int unsigned        rearm_seen      [NUM_CH];
  int unsigned        ch_reset_seen   [NUM_CH];
  int unsigned        restart_seen    [NUM_CH];
  int unsigned        coef_seen = 0;
  int unsigned        mask_seen = 0;
  coef_wr_t           coef_last;
  mask_wr_t           mask_last;
  logic        [31:0] rdata;
  logic               rerr;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED regs: watchdog at cycle %0d", cycle);
      $finish;
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      rearm_seen[ch] += int'(rearm[ch]);
      ch_reset_seen[ch] += int'(ch_reset[ch]);
      restart_seen[ch] += int'(restart_req[ch]);
    end
    if (coef_wr_valid && coef_wr_ready) begin
      coef_seen++;
      coef_last = coef_wr;
    end
    if (mask_wr_valid && mask_wr_ready) begin
      mask_seen++;
      mask_last = mask_wr;
    end
  end

  // Table and mask ports accept after a random delay
  always @(posedge clk) begin
    coef_wr_ready <= coef_wr_valid && !coef_wr_ready && ($urandom % 3 == 0);
    mask_wr_ready <= mask_wr_valid && !mask_wr_ready && ($urandom % 3 == 0);
  end

  task automatic fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  task automatic expect_eq(string what, logic [31:0] got, logic [31:0] want);
    checks++;
    if (got !== want) fail($sformatf("%s: got 0x%08h, expected 0x%08h", what, got, want));
  endtask

  function automatic bit may_check(input bit write, input logic [15:0] addr);
    if (!write) return addr == 16'h0010 || addr == 16'h0018;
    return addr[15:12] == 4'h1 && (addr[7:0] == 8'h00 || addr[7:0] == 8'h28 ||
                                   addr[7:0] == 8'h2C || addr[7:0] == 8'h30);
  endfunction

  // One APB transfer
  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rd, output logic err);
    int unsigned waited;
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= data;
    pstrb <= write ? strb : 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!pready && waited < 200);
    // Enables, commits, reservation writes and the admission sums may run the admission check
    if (may_check(write, addr)) begin
      if (waited > max_checked) max_checked = waited;
      if (waited > 160) fail($sformatf("checked access to 0x%04h took %0d cycles", addr, waited));
    end else begin
      if (waited > max_access) max_access = waited;
      if (waited > 32) fail($sformatf("access to 0x%04h took %0d cycles", addr, waited));
    end
    rd  = prdata;
    err = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data, input bit want_err = 0,
                    input logic [3:0] strb = 4'hF);
    logic [31:0] rd;
    logic        err;
    apb(1'b1, addr, data, strb, rd, err);
    checks++;
    if (err !== want_err) begin
      fail($sformatf("write 0x%08h to 0x%04h: PSLVERR %0d, expected %0d", data, addr, err, want_err
           ));
    end
  endtask

  task automatic rd_expect(input logic [15:0] addr, input logic [31:0] want,
                           input bit want_err = 0);
    logic [31:0] rd;
    logic        err;
    apb(1'b0, addr, '0, 4'h0, rd, err);
    checks++;
    if (err !== want_err)
      fail($sformatf("read 0x%04h: PSLVERR %0d, expected %0d", addr, err, want_err));
    expect_eq($sformatf("read 0x%04h", addr), rd, want);
  endtask

  task automatic rd_get(input logic [15:0] addr, output logic [31:0] value);
    logic err;
    apb(1'b0, addr, '0, 4'h0, value, err);
  endtask

  // Zoom registers and the unmapped offsets beside them
  int zoom_offsets[6] = '{'h60, 'h64, 'hA8, 'hAC, 'hB0, 'hB4};
  int zoom_gaps   [8] = '{'h68, 'h6C, 'h70, 'h7C, 'hA4, 'hB8, 'hBC, 'h78};

  // Ring bases at and off the alignment of their slot, at most 4 KB
  typedef struct {
    logic [31:0] base;
    int          slot_log2;
    bit          refuse;
  } ring_case_t;
  ring_case_t ring_cases[10] = '{
      '{32'h0001_0040, 7, 1},
      '{32'h0001_0080, 7, 0},
      '{32'h0001_0200, 10, 1},
      '{32'h0001_0400, 10, 0},
      '{32'h0001_0800, 12, 1},
      '{32'h0001_1000, 12, 0},
      '{32'h0001_1040, 13, 1},
      '{32'h0001_1000, 13, 0},
      '{32'h0001_1800, 20, 1},
      '{32'h0010_1000, 20, 0}
  };

  // Strobe patterns that enable no entry of a pair
  logic [3:0] none_strb[4] = '{4'b0000, 4'b0001, 4'b0110, 4'b1010};
  logic [31:0] ro_before;
  logic [31:0] id_value;

  // Write one entry of a coefficient pair and check what is forwarded
  task automatic single_coef(input logic [15:0] addr, input logic [3:0] strb,
                             input logic [1:0] want_en, input int unsigned want_pair);
    int unsigned mark;
    logic [31:0] data;
    data = $urandom();
    mark = coef_seen;
    wr(addr, data, 0, strb);
    @(posedge clk);
    expect_eq($sformatf("coefficient write with strobes %04b", strb), coef_seen - mark, 1);
    expect_eq("single-entry coefficient pair", 32'(coef_last.pair), want_pair);
    expect_eq("single-entry coefficient enables", 32'(coef_last.entry_en), 32'(want_en));
    expect_eq("single-entry coefficient data",
              coef_last.data & {{16{want_en[1]}}, {16{want_en[0]}}},
              data & {{16{want_en[1]}}, {16{want_en[0]}}});
  endtask

  // Write one point of a mask pair and check what is forwarded
  task automatic single_mask(input logic [15:0] addr, input logic [3:0] strb,
                             input logic [1:0] want_en, input int unsigned want_pair);
    int unsigned mark;
    logic [31:0] data;
    data = $urandom();
    mark = mask_seen;
    wr(addr, data, 0, strb);
    @(posedge clk);
    expect_eq($sformatf("mask write with strobes %04b", strb), mask_seen - mark, 1);
    expect_eq("single-point mask pair", 32'(mask_last.pair), want_pair);
    expect_eq("single-point mask enables", 32'(mask_last.entry_en), 32'(want_en));
    expect_eq("single-point mask data", mask_last.data & {{16{want_en[1]}}, {16{want_en[0]}}},
              data & {{16{want_en[1]}}, {16{want_en[0]}}});
  endtask

  // Unload U of raw bins in a mix whose smallest N is the same N, histogram share off
  function automatic int unsigned raw_unload(int unsigned log2n);
    int unsigned unload[6:13] = '{343, 327, 479, 646, 1154, 1968, 3888, 6696};
    return unload[log2n];
  endfunction

  // Charged cost of a trace frame from the specification's formula
  function automatic int unsigned cost(int unsigned log2n);
    return ((log2n + 1) / 2) * ((1 << log2n) / 8 + 16) + 32;
  endfunction

  // Configure channel 0 or 1 with a valid static set
  task automatic set_static(logic [15:0] base, int unsigned fs_base, int unsigned tr_base);
    wr(base + 16'h10, (8 << 8) | fs_base);  // 8 granules
    wr(base + 16'h14, (1024 << 16) | tr_base);
    wr(base + 16'h18, 32'h0001_0000);
    wr(base + 16'h1C, (16 << 16) | 12);  // 16 slots of 4 KB
    wr(base + 16'h20, 32'h0008_0000);
    wr(base + 16'h24, 32'h0000_1000);
  endtask

  // Reset, then start an APB access whose setup or access phase is the first cycle out of reset
  task automatic first_cycle_access(input bit write, input logic [15:0] addr,
                                    input logic [31:0] data, input bit setup_in_reset,
                                    output logic [31:0] rd);
    int unsigned edge_count;
    int unsigned ready_at;
    @(posedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    if (setup_in_reset) begin
      psel   <= 1'b1;
      pwrite <= write;
      paddr  <= addr;
      pwdata <= data;
      pstrb  <= write ? 4'hF : 4'h0;
      @(posedge clk);
      checks++;
      if (pready !== 1'b0) fail("PREADY high in reset with a setup phase");
      rst_n   <= 1'b1;
      penable <= 1'b1;
    end else begin
      rst_n  <= 1'b1;
      psel   <= 1'b1;
      pwrite <= write;
      paddr  <= addr;
      pwdata <= data;
      pstrb  <= write ? 4'hF : 4'h0;
    end

    // Edge 0 is E0, the first edge that samples the reset high
    edge_count = 0;
    ready_at   = 0;
    while (ready_at == 0 && edge_count < 64) begin
      @(posedge clk);
      if (pready === 1'b1) ready_at = edge_count;
      if (edge_count == 0) penable <= 1'b1;
      edge_count++;
    end
    checks++;
    // Taken at E2, a plain access then raises PREADY five edges later
    if (ready_at != 7) begin
      fail($sformatf(
           "first-cycle %s of 0x%04h: PREADY at edge E%0d, expected E7",
           write ? "write" : "read",
           addr,
           ready_at
           ));
    end
    if (pslverr !== 1'b0) fail($sformatf("first-cycle access to 0x%04h got PSLVERR", addr));
    $display("regs: first-cycle %s of 0x%04h, setup %s, PREADY at E%0d", write ? "write" : "read",
             addr, setup_in_reset ? "in reset" : "at E0", ready_at);
    rd = prdata;
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  initial begin
    logic [31:0] v;
    logic [31:0] mark;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    commit_ack = '0;
    fired = '0;
    intake_evt = '0;
    sched_evt = '0;
    trig_evt = '0;
    dma_evt = '0;
    fstore_evt = '0;
    ch_busy = '0;
    cap_active = '0;
    for (int ch = 0; ch < NUM_CH; ch++) prod_idx[ch] = 16'(ch * 3 + 1);

    $display("regs: reset");
    repeat (4) begin
      @(posedge clk);
      checks++;
      if (pready !== 1'b0) fail("PREADY high in reset");
    end
    rst_n <= 1'b1;

    $display("regs: global registers and unmapped addresses");
    rd_expect(16'h0000, 32'h4852_5441);
    rd_expect(16'h0004, 32'h0001_0000);
    rd_expect(16'h0008, 32'h0);
    rd_expect(16'h0010, 32'h0);
    rd_expect(16'h0014, 32'd117964);
    for (int n = 6; n <= 13; n++) begin
      rd_expect(16'h0020 + 16'(4 * (n - 6)), ((cost(n) + raw_unload(n
                ) - (1 << n) / 8) << 16) | cost(n));
    end
    rd_expect(16'h0018, 32'h0);
    rd_expect(16'h001C, 32'h0, 1);
    rd_expect(16'h0040, 32'h0, 1);
    rd_expect(16'h0100, 32'h0, 1);
    rd_expect(16'h10A4, 32'h0, 1);
    rd_expect(16'h10BC, 32'h0, 1);
    rd_expect(16'h1800, 32'h0, 1);
    rd_expect(16'h3000, 32'h0, 1);
    rd_expect(16'hC000, 32'h0, 1);
    wr(16'h0104, 32'h1234, 1);
    rd_expect(16'h4000, 32'h0);
    rd_expect(16'h8000, 32'h0);

    $display("regs: reset values of a channel");
    rd_expect(CH0 + 16'h40, 32'h6);
    rd_expect(CH0 + 16'h44, 32'd64);
    rd_expect(CH0 + 16'h48, 32'h3);
    rd_expect(CH0 + 16'h80, 32'h6);
    rd_expect(CH0 + 16'h84, 32'd64);
    rd_expect(CH0 + 16'h88, 32'h3);
    rd_expect(CH0 + 16'hE0, 32'd1);
    rd_expect(CH1 + 16'hE0, 32'd4);

    $display("regs: static fields, reserved bits and strobes");
    wr(CH0 + 16'h10, 32'hFFFF_FFFF);
    rd_expect(CH0 + 16'h10, 32'h0000_7F3F);
    wr(CH0 + 16'h1C, 32'hFFFF_FFFF);
    rd_expect(CH0 + 16'h1C, 32'hFFFF_001F);
    wr(CH0 + 16'h44, 32'h0000_0000, 0, 4'b0001);
    rd_expect(CH0 + 16'h44, 32'd64 & 32'hFF00);
    wr(CH0 + 16'h44, 32'd64);
    wr(CH0 + 16'h28, 32'hFFFF_FFFF);
    rd_expect(CH0 + 16'h28, 32'h7FF);
    wr(CH0 + 16'h28, 32'h0);

    $display("regs: refused enable");
    wr(CH0 + 16'h10, 32'h0000_0000);
    wr(CH0 + 16'h00, 32'h1, 1);
    rd_expect(CH0 + 16'h04, 32'h0);
    rd_get(CH0 + 16'h08, v);
    @(posedge clk);
    expect_eq("CFG_ERR after refused enable", v & 32'h40, 32'h40);
    wr(CH0 + 16'h08, 32'h40);
    rd_expect(CH0 + 16'h08, 32'h0);

    $display("regs: commit on a disabled channel");
    set_static(CH0, 0, 0);
    mark = rearm_seen[0];
    wr(CH0 + 16'h40, 32'h0000_000A);  // 1024 points
    wr(CH0 + 16'h44, 32'd512);
    wr(CH0 + 16'h48, 32'h0000_0208);  // 256 points, average detector
    rd_expect(CH0 + 16'h80, 32'h6);
    wr(CH0 + 16'h00, 32'h2);
    rd_expect(CH0 + 16'h80, 32'hA);
    rd_expect(CH0 + 16'h84, 32'd512);
    rd_expect(CH0 + 16'h88, 32'h208);
    rd_expect(CH0 + 16'h00, 32'h0);
    @(posedge clk);
    expect_eq("rearm pulses on a disabled commit", rearm_seen[0] - mark, 1);

    $display("regs: commit refused for its configuration");
    wr(CH0 + 16'h44, 32'd2048);  // HOP above N
    wr(CH0 + 16'h00, 32'h2, 1);
    rd_expect(CH0 + 16'h84, 32'd512);
    wr(CH0 + 16'h44, 32'd255);  // HOP below N/4
    wr(CH0 + 16'h00, 32'h2, 1);
    wr(CH0 + 16'h44, 32'd256);
    wr(CH0 + 16'h4C, 32'h0);
    wr(CH0 + 16'h48, 32'h0000_020B);  // P above N
    wr(CH0 + 16'h00, 32'h2, 1);
    wr(CH0 + 16'h48, 32'h0000_0238);  // detector 3
    wr(CH0 + 16'h00, 32'h2, 1);
    wr(CH0 + 16'h48, 32'h0000_9208);  // block average with shift 9
    wr(CH0 + 16'h00, 32'h2, 1);
    wr(CH0 + 16'h48, 32'h0000_8208);  // block average with shift 8
    wr(CH0 + 16'h40, 32'h003F_000A);  // window past the table end
    wr(CH0 + 16'h00, 32'h2, 1);
    wr(CH0 + 16'h40, 32'h0000_000A);
    wr(CH0 + 16'h44, 32'd512);
    wr(CH0 + 16'h48, 32'h0000_0208);
    rd_expect(CH0 + 16'h88, 32'h208);

    $display("regs: enable, then static writes refused");
    mark = ch_reset_seen[0];
    wr(CH0 + 16'h00, 32'h1);
    rd_expect(CH0 + 16'h04, 32'h1);
    rd_expect(16'h0008, 32'h1);
    @(posedge clk);
    expect_eq("ch_reset pulses on enable", ch_reset_seen[0] - mark, 1);
    wr(CH0 + 16'h10, 32'h0000_0101, 1);
    rd_expect(CH0 + 16'h10, 32'h0000_0800);
    wr(CH0 + 16'h18, 32'h0, 1);
    wr(CH0 + 16'hE4, 32'h0000_0005);
    rd_expect(CH0 + 16'hE4, 32'h5);

    $display("regs: commit pending on an enabled channel");
    wr(CH0 + 16'h44, 32'd1024);
    wr(CH0 + 16'h00, 32'h3);
    rd_expect(CH0 + 16'h00, 32'h3);
    rd_expect(CH0 + 16'h04, 32'h5);
    checks++;
    if (commit_req !== 8'h01) fail("o_commit_req not raised by a pending commit");
    wr(CH0 + 16'h44, 32'd700, 1);
    rd_expect(CH0 + 16'h44, 32'd1024);
    rd_expect(CH0 + 16'h84, 32'd512);
    mark = rearm_seen[0];
    @(posedge clk);
    commit_ack[0] <= 1'b1;
    @(posedge clk);
    commit_ack[0] <= 1'b0;
    @(posedge clk);
    checks++;
    if (commit_req !== 8'h00) fail("o_commit_req held after the acknowledge");
    rd_expect(CH0 + 16'h84, 32'd1024);
    rd_expect(CH0 + 16'h00, 32'h1);
    @(posedge clk);
    expect_eq("rearm pulses on an acknowledged commit", rearm_seen[0] - mark, 1);
    wr(CH0 + 16'h44, 32'd700);

    $display("regs: commit refused on an enabled channel for its record or trace size");
    wr(CH0 + 16'h40, 32'h0000_000B);  // 2048 points, P = 2048 above SIZE 1024
    wr(CH0 + 16'h48, 32'h0000_020B);
    wr(CH0 + 16'h00, 32'h3, 1);
    wr(CH0 + 16'h48, 32'h0000_0208);
    wr(CH0 + 16'h40, 32'h0000_001A);  // raw bins, 8256-byte record in a 4 KB slot
    wr(CH0 + 16'h00, 32'h3, 1);
    rd_expect(CH0 + 16'h00, 32'h1);
    wr(CH0 + 16'h40, 32'h0000_000A);

    $display("regs: partition overlap on enable");
    set_static(CH1, 4, 2048);
    wr(CH1 + 16'h00, 32'h1, 1);
    set_static(CH1, 8, 512);
    wr(CH1 + 16'h00, 32'h1, 1);
    set_static(CH1, 8, 2048);
    wr(CH1 + 16'h00, 32'h1);
    rd_expect(16'h0008, 32'h3);

    $display("regs: coefficient and mask writes");
    // Channel 0 uses table 0 entries 0 to 511
    mark = coef_seen;
    wr(16'h4000 + 16'(4 * 10), 32'h1111_2222, 1);
    wr(16'h4000 + 16'(4 * 255), 32'h1111_2222, 1);
    @(posedge clk);
    expect_eq("refused coefficient writes", coef_seen - mark, 0);
    wr(16'h4000 + 16'(4 * 256), 32'h3333_4444);
    @(posedge clk);
    expect_eq("accepted coefficient write", coef_seen - mark, 1);
    @(posedge clk);
    expect_eq("coefficient pair", 32'(coef_last.pair), 256);
    @(posedge clk);
    expect_eq("coefficient table", 32'(coef_last.table_sel), 0);
    @(posedge clk);
    expect_eq("coefficient data", coef_last.data, 32'h3333_4444);
    wr(16'h6000 + 16'(4 * 7), 32'h5555_6666);
    @(posedge clk);
    expect_eq("coefficient table 2", 32'(coef_last.table_sel), 2);
    @(posedge clk);
    expect_eq("coefficient pair in table 2", 32'(coef_last.pair), 7);
    // Pending configuration counts as in use
    wr(CH0 + 16'h40, 32'h0000_010A);  // table 1
    wr(CH0 + 16'h00, 32'h3);
    wr(16'h5000 + 16'(4 * 3), 32'h0, 1);
    commit_ack[0] <= 1'b1;
    @(posedge clk);
    commit_ack[0] <= 1'b0;
    // Channel 1 now uses table 0 entries 0 to 31, channel 0 table 1 entries 0 to 511
    wr(16'h4000 + 16'(4 * 15), 32'h0, 1);
    wr(16'h4000 + 16'(4 * 16), 32'h0);
    wr(16'h5000 + 16'(4 * 3), 32'h0, 1);
    mark = mask_seen;
    wr(16'h8000 + 16'(4 * 4095), 32'h7777_8888);
    @(posedge clk);
    expect_eq("mask write", mask_seen - mark, 1);
    @(posedge clk);
    expect_eq("mask pair", 32'(mask_last.pair), 4095);
    @(posedge clk);
    expect_eq("mask data", mask_last.data, 32'h7777_8888);
    expect_eq("mask entries of a full write", 32'(mask_last.entry_en), 32'b11);
    expect_eq("coefficient entries of a full write", 32'(coef_last.entry_en), 32'b11);

    $display("regs: single-entry coefficient and mask writes");
    // Table 0 entries 32 and up are free, entries 0 to 31 are in use by channel 1
    single_coef(16'h4000 + 16'(4 * 20), 4'b0011, 2'b01, 20);
    single_coef(16'h4000 + 16'(4 * 21), 4'b1100, 2'b10, 21);
    single_coef(16'h4000 + 16'(4 * 22), 4'b0111, 2'b01, 22);
    single_coef(16'h4000 + 16'(4 * 23), 4'b1110, 2'b10, 23);
    single_coef(16'h4000 + 16'(4 * 24), 4'b1111, 2'b11, 24);
    foreach (none_strb[i]) begin
      mark = coef_seen;
      wr(16'h4000 + 16'(4 * 25), 32'hDEAD_BEEF, 0, none_strb[i]);
      @(posedge clk);
      expect_eq($sformatf("coefficient write with strobes %04b", none_strb[i]), coef_seen - mark,
                0);
    end
    // A write to an entry in use is refused, one that enables no entry is not
    mark = coef_seen;
    wr(16'h4000 + 16'(4 * 10), 32'h1111_2222, 1, 4'b0011);
    wr(16'h4000 + 16'(4 * 10), 32'h1111_2222, 1, 4'b1100);
    wr(16'h4000 + 16'(4 * 10), 32'h1111_2222, 0, 4'b0101);
    wr(16'h4000 + 16'(4 * 10), 32'h1111_2222, 0, 4'b0000);
    @(posedge clk);
    expect_eq("coefficient writes to entries in use", coef_seen - mark, 0);
    single_mask(16'h8000 + 16'(4 * 100), 4'b0011, 2'b01, 100);
    single_mask(16'h8000 + 16'(4 * 101), 4'b1100, 2'b10, 101);
    single_mask(16'h8000 + 16'(4 * 102), 4'b1011, 2'b01, 102);
    single_mask(16'h8000 + 16'(4 * 103), 4'b1101, 2'b10, 103);
    foreach (none_strb[i]) begin
      mark = mask_seen;
      wr(16'h8000 + 16'(4 * 104), 32'hDEAD_BEEF, 0, none_strb[i]);
      @(posedge clk);
      expect_eq($sformatf("mask write with strobes %04b", none_strb[i]), mask_seen - mark, 0);
    end

    $display("regs: writes to read-only registers");
    rd_get(CH1 + 16'h04, ro_before);
    wr(CH1 + 16'h04, 32'hFFFF_FFFF);
    rd_expect(CH1 + 16'h04, ro_before);
    rd_get(16'h0000, id_value);
    wr(16'h0000, 32'h0);
    rd_expect(16'h0000, id_value);

    $display("regs: events, counters and interrupt");
    wr(CH0 + 16'h08, 32'h7FF);
    wr(CH1 + 16'h08, 32'h7FF);
    rd_expect(CH0 + 16'hC8, 32'h0);
    @(posedge clk);
    intake_evt[0].frame_drop <= 3'd3;
    sched_evt[0].frame_drop <= 3'd2;
    sched_evt[0].frame_queued <= 1'b1;
    dma_evt[0].record_done <= 1'b1;
    trig_evt[0].trigger <= 1'b1;
    dma_evt[0].axi_err <= 1'b1;
    intake_evt[0].discard <= 1'b1;
    dma_evt[0].discard <= 1'b1;
    @(posedge clk);
    intake_evt <= '0;
    sched_evt <= '0;
    trig_evt <= '0;
    dma_evt <= '0;
    repeat (3) @(posedge clk);
    rd_expect(CH0 + 16'hC0, 32'd2);
    rd_expect(CH0 + 16'hC8, 32'd5);
    rd_expect(CH0 + 16'hD0, 32'd1);
    rd_expect(CH0 + 16'hD4, 32'd1);
    rd_expect(CH0 + 16'hD8, 32'd1);
    rd_expect(CH0 + 16'hDC, 32'd1);
    rd_expect(CH0 + 16'h08, 32'h0000_048B);
    checks++;
    if (irq !== 1'b0) fail("interrupt without IRQ_EN");
    wr(CH0 + 16'h0C, 32'h0000_0008);
    repeat (2) @(posedge clk);
    checks++;
    if (irq !== 1'b1) fail("interrupt missing for FRAME_DROP");
    rd_expect(16'h000C, 32'h1);
    wr(CH0 + 16'h08, 32'h0000_0008);
    repeat (2) @(posedge clk);
    checks++;
    if (irq !== 1'b0) fail("interrupt held after the clear");

    // Pulse an event at every offset around a clear; the bit ends set only for pulses at or
    // after the clear, so the outcomes must change once, from clear to set
    begin
      bit outcome[12];
      int unsigned changes;
      changes = 0;
      for (int d = 0; d < 12; d++) begin
        wr(CH0 + 16'h08, 32'h0000_0008);
        repeat (4) @(posedge clk);
        fork
          begin
            repeat (d) @(posedge clk);
            sched_evt[0].frame_drop <= 3'd1;
            @(posedge clk);
            sched_evt[0].frame_drop <= 3'd0;
          end
          wr(CH0 + 16'h08, 32'h0000_0008);
        join
        repeat (4) @(posedge clk);
        rd_get(CH0 + 16'h08, v);
        outcome[d] = v[3];
        if (d > 0 && outcome[d] != outcome[d-1]) changes++;
      end
      checks++;
      if (outcome[0] != 1'b0 || outcome[11] != 1'b1 || changes != 1) begin
        fail("event pulses around a clear do not change once from cleared to set");
      end
    end
    wr(CH0 + 16'h0C, 32'h0);

    $display("regs: disable, counters cleared by enable");
    wr(CH0 + 16'h00, 32'h0);
    repeat (8) @(posedge clk);
    rd_expect(CH0 + 16'h04, 32'h0);
    rd_expect(CH0 + 16'hC8, 32'd17);  // 5 + 12 single drops
    wr(CH0 + 16'h00, 32'h1);
    rd_expect(CH0 + 16'hC8, 32'h0);
    rd_expect(CH0 + 16'hE4, 32'h0);
    mark = restart_seen[0];
    wr(CH0 + 16'h00, 32'h5);
    @(posedge clk);
    expect_eq("restart pulse", restart_seen[0] - mark, 1);
    rd_expect(CH0 + 16'h00, 32'h1);

    $display("regs: arming refused with raw bins");
    set_static(CH2, 16, 4096);
    wr(CH2 + 16'h40, 32'h0000_0016);  // 64 points, raw bins
    wr(CH2 + 16'h4C, 32'h1);
    wr(CH2 + 16'h00, 32'h2, 1);
    rd_get(CH2 + 16'h08, v);
    expect_eq("CFG_ERR after an armed raw commit", v & 32'h40, 32'h40);
    wr(CH2 + 16'h08, 32'h7FF);
    rd_expect(CH2 + 16'h8C, 32'h0);
    wr(CH2 + 16'h40, 32'h0000_0006);
    wr(CH2 + 16'h00, 32'h2);
    rd_expect(CH2 + 16'h8C, 32'h1);

    $display("regs: capture window size on enable and commit");
    // A 4096-byte window holds 64 + 16 * 252 bytes, so PRE + POST = 1008 fits and 1009 does not
    wr(CH2 + 16'h50, 32'd1000);
    wr(CH2 + 16'h54, 32'd9);
    wr(CH2 + 16'h00, 32'h2);
    wr(CH2 + 16'h00, 32'h1, 1);
    rd_get(CH2 + 16'h08, v);
    expect_eq("CFG_ERR after an enable with too small a window", v & 32'h140, 32'h40);
    wr(CH2 + 16'h08, 32'h7FF);
    rd_expect(CH2 + 16'h04, 32'h0);
    wr(CH2 + 16'h54, 32'd8);
    wr(CH2 + 16'h00, 32'h2);
    wr(CH2 + 16'h00, 32'h1);
    rd_expect(CH2 + 16'h04, 32'h9);
    wr(CH2 + 16'h54, 32'd9);
    wr(CH2 + 16'h00, 32'h3, 1);
    rd_expect(CH2 + 16'h04, 32'h9);
    rd_expect(CH2 + 16'h94, 32'd8);
    wr(CH2 + 16'h40, 32'h0000_0016);
    wr(CH2 + 16'h54, 32'd8);
    wr(CH2 + 16'h00, 32'h3, 1);
    rd_get(CH2 + 16'h08, v);
    expect_eq("CFG_ERR after refused commits on an enabled channel", v & 32'h140, 32'h40);
    wr(CH2 + 16'h08, 32'h7FF);
    wr(CH2 + 16'h40, 32'h0000_0006);
    // An unarmed set needs no window
    wr(CH2 + 16'h4C, 32'h0);
    wr(CH2 + 16'h54, 32'd60000);
    wr(CH2 + 16'h00, 32'h3);
    commit_ack[2] <= 1'b1;
    @(posedge clk);
    commit_ack[2] <= 1'b0;
    rd_expect(CH2 + 16'h94, 32'd60000);
    rd_expect(CH2 + 16'h04, 32'h1);

    $display("regs: capture events, counters and status");
    cap_active[2] <= 1'b1;
    rd_expect(CH2 + 16'h04, 32'h21);
    cap_active[2] <= 1'b0;
    rd_expect(CH2 + 16'h04, 32'h1);
    @(posedge clk);
    dma_evt[2].cap_done <= 1'b1;
    fstore_evt[2].cap_skipped <= 1'b1;
    trig_evt[2].cap_skipped <= 1'b1;
    trig_evt[2].trigger <= 1'b1;
    @(posedge clk);
    dma_evt[2].cap_done <= 1'b0;
    trig_evt[2].cap_skipped <= 1'b0;
    trig_evt[2].trigger <= 1'b0;
    @(posedge clk);
    fstore_evt[2].cap_skipped <= 1'b0;
    repeat (3) @(posedge clk);
    rd_expect(CH2 + 16'hE8, 32'd1);
    rd_expect(CH2 + 16'hEC, 32'd3);
    rd_expect(CH2 + 16'hD8, 32'd1);
    rd_expect(CH2 + 16'h08, 32'h0000_0206);
    rd_expect(CH1 + 16'hE8, 32'd0);
    rd_expect(CH1 + 16'hEC, 32'd0);
    wr(CH2 + 16'h0C, 32'h0000_0200);
    repeat (2) @(posedge clk);
    checks++;
    if (irq !== 1'b1) fail("interrupt missing for CAP_SKIPPED");
    wr(CH2 + 16'h08, 32'h0000_0200);
    repeat (2) @(posedge clk);
    checks++;
    if (irq !== 1'b0) fail("interrupt held after clearing CAP_SKIPPED");
    wr(CH2 + 16'h0C, 32'h0);
    wr(CH2 + 16'h00, 32'h0);
    repeat (10) @(posedge clk);
    rd_expect(CH2 + 16'hEC, 32'd3);
    wr(CH2 + 16'h00, 32'h1);
    rd_expect(CH2 + 16'hE8, 32'd0);
    rd_expect(CH2 + 16'hEC, 32'd0);

    $display("regs: reservation writes and commits while draining");
    wr(CH2 + 16'h08, 32'h7FF);
    ch_busy[2] <= 1'b1;
    wr(CH2 + 16'h54, 32'd5);
    wr(CH2 + 16'h00, 32'h2, 1);  // disable with a commit: the disable holds, the commit is refused
    rd_expect(CH2 + 16'h04, 32'h2);
    rd_expect(CH2 + 16'h94, 32'd60000);
    rd_get(CH2 + 16'h08, v);
    expect_eq("events after a disable written with a commit", v & 32'h140, 32'h40);
    wr(CH2 + 16'h08, 32'h7FF);
    wr(CH2 + 16'h28, 32'd3, 1);
    wr(CH2 + 16'h2C, 32'd3, 1);
    wr(CH2 + 16'h30, 32'd3, 1);
    wr(CH2 + 16'h00, 32'h2, 1);
    rd_expect(CH2 + 16'h28, 32'h0);
    rd_expect(CH2 + 16'h2C, 32'h0);
    rd_expect(CH2 + 16'h30, 32'h0);
    rd_expect(CH2 + 16'h94, 32'd60000);
    rd_get(CH2 + 16'h08, v);
    expect_eq("events after writes refused while draining", v & 32'h140, 32'h40);
    wr(CH2 + 16'h08, 32'h7FF);
    ch_busy[2] <= 1'b0;
    repeat (10) @(posedge clk);
    rd_expect(CH2 + 16'h04, 32'h0);
    wr(CH2 + 16'h30, 32'd3);
    rd_expect(CH2 + 16'h30, 32'd3);
    wr(CH2 + 16'h00, 32'h2);
    rd_expect(CH2 + 16'h94, 32'd5);
    rd_expect(CH2 + 16'h08, 32'h0);

    $display("regs: N + PRE of an armed set against its partition on enable and commit");
    // Two granules hold 1024 samples, so a 64-point set fits with PRE 960 and not with 961
    wr(CH2 + 16'h10, (2 << 8) | 16);
    wr(CH2 + 16'h4C, 32'h1);
    wr(CH2 + 16'h50, 32'd961);
    wr(CH2 + 16'h54, 32'd40);
    wr(CH2 + 16'h00, 32'h2);
    rd_expect(CH2 + 16'h90, 32'd961);
    wr(CH2 + 16'h00, 32'h1, 1);
    rd_expect(CH2 + 16'h04, 32'h0);
    rd_get(CH2 + 16'h08, v);
    expect_eq("events after an enable with N + PRE one above the partition", v & 32'h140, 32'h40);
    wr(CH2 + 16'h08, 32'h7FF);
    wr(CH2 + 16'h50, 32'd960);
    wr(CH2 + 16'h00, 32'h2);
    wr(CH2 + 16'h00, 32'h1);
    rd_expect(CH2 + 16'h04, 32'h9);
    rd_expect(CH2 + 16'h08, 32'h0);
    // Commit PRE one past the edge, then N doubled with PRE one past and at its edge
    wr(CH2 + 16'h50, 32'd961);
    wr(CH2 + 16'h00, 32'h3, 1);
    rd_expect(CH2 + 16'h00, 32'h1);
    rd_expect(CH2 + 16'h90, 32'd960);
    rd_get(CH2 + 16'h08, v);
    expect_eq("events after a commit with N + PRE one above the partition", v & 32'h140, 32'h40);
    wr(CH2 + 16'h08, 32'h7FF);
    wr(CH2 + 16'h40, 32'h0000_0007);  // 128 points
    wr(CH2 + 16'h50, 32'd897);
    wr(CH2 + 16'h00, 32'h3, 1);
    rd_expect(CH2 + 16'h80, 32'h6);
    wr(CH2 + 16'h08, 32'h7FF);
    wr(CH2 + 16'h50, 32'd896);
    wr(CH2 + 16'h00, 32'h3);
    rd_expect(CH2 + 16'h00, 32'h3);
    commit_ack[2] <= 1'b1;
    @(posedge clk);
    commit_ack[2] <= 1'b0;
    rd_expect(CH2 + 16'h80, 32'h7);
    rd_expect(CH2 + 16'h90, 32'd896);
    rd_expect(CH2 + 16'h08, 32'h0);
    // Commit an unarmed set with PRE far beyond the partition
    wr(CH2 + 16'h4C, 32'h0);
    wr(CH2 + 16'h50, 32'd30000);
    wr(CH2 + 16'h00, 32'h3);
    commit_ack[2] <= 1'b1;
    @(posedge clk);
    commit_ack[2] <= 1'b0;
    rd_expect(CH2 + 16'h90, 32'd30000);
    // Enable and commit together, checked on the new set
    wr(CH2 + 16'h00, 32'h0);
    repeat (10) @(posedge clk);
    rd_expect(CH2 + 16'h04, 32'h0);
    wr(CH2 + 16'h4C, 32'h1);
    wr(CH2 + 16'h50, 32'd897);
    wr(CH2 + 16'h00, 32'h3, 1);
    rd_expect(CH2 + 16'h04, 32'h0);
    rd_expect(CH2 + 16'h90, 32'd30000);
    rd_get(CH2 + 16'h08, v);
    expect_eq("events after enable and commit one above the partition", v & 32'h140, 32'h40);
    wr(CH2 + 16'h08, 32'h7FF);
    wr(CH2 + 16'h50, 32'd896);
    wr(CH2 + 16'h00, 32'h3);
    rd_expect(CH2 + 16'h04, 32'h9);
    rd_expect(CH2 + 16'h90, 32'd896);
    rd_expect(CH2 + 16'h08, 32'h0);

    $display("regs: running commits checked against the frame store partition");
    // One granule holds 512 samples, so an unreserved channel may commit 512 points and not 1024
    set_static(CH3, 24, 6144);
    wr(CH3 + 16'h10, (1 << 8) | 24);
    wr(CH3 + 16'h40, 32'h0000_0008);
    wr(CH3 + 16'h44, 32'd256);
    wr(CH3 + 16'h48, 32'h0000_0006);
    wr(CH3 + 16'h00, 32'h2);
    wr(CH3 + 16'h00, 32'h1);
    rd_expect(CH3 + 16'h04, 32'h1);
    wr(CH3 + 16'h40, 32'h0000_000A);
    wr(CH3 + 16'h44, 32'd1024);
    wr(CH3 + 16'h00, 32'h3, 1);
    checks++;
    if (commit_req[3] !== 1'b0) fail("o_commit_req raised by a commit larger than the partition");
    rd_expect(CH3 + 16'h00, 32'h1);
    rd_expect(CH3 + 16'h04, 32'h1);
    rd_expect(CH3 + 16'h80, 32'h8);
    rd_expect(CH3 + 16'h84, 32'd256);
    rd_get(CH3 + 16'h08, v);
    expect_eq("events after a commit of N above the partition", v & 32'h140, 32'h40);
    wr(CH3 + 16'h08, 32'h7FF);
    // Nothing is pending, so the shadow set can still be written
    wr(CH3 + 16'h40, 32'h0000_000B);
    wr(CH3 + 16'h44, 32'd2048);
    wr(CH3 + 16'h48, 32'h0000_0008);
    wr(CH3 + 16'h00, 32'h3, 1);
    rd_expect(CH3 + 16'h00, 32'h1);
    rd_expect(CH3 + 16'h80, 32'h8);
    rd_expect(CH3 + 16'h88, 32'h6);
    wr(CH3 + 16'h08, 32'h7FF);
    // Accept N at the edge of 512 * COUNT
    wr(CH3 + 16'h40, 32'h0000_0009);
    wr(CH3 + 16'h44, 32'd512);
    wr(CH3 + 16'h48, 32'h0000_0006);
    wr(CH3 + 16'h00, 32'h3);
    rd_expect(CH3 + 16'h00, 32'h3);
    rd_expect(CH3 + 16'h04, 32'h5);
    checks++;
    if (commit_req[3] !== 1'b1) fail("o_commit_req missing for a commit at the partition edge");
    commit_ack[3] <= 1'b1;
    @(posedge clk);
    commit_ack[3] <= 1'b0;
    rd_expect(CH3 + 16'h80, 32'h9);
    rd_expect(CH3 + 16'h84, 32'd512);
    rd_expect(CH3 + 16'h08, 32'h0);
    // Armed at the edge with PRE 0, then refused at 1024 points
    wr(CH3 + 16'h4C, 32'h1);
    wr(CH3 + 16'h50, 32'd0);
    wr(CH3 + 16'h54, 32'd40);
    wr(CH3 + 16'h00, 32'h3);
    commit_ack[3] <= 1'b1;
    @(posedge clk);
    commit_ack[3] <= 1'b0;
    rd_expect(CH3 + 16'h8C, 32'h1);
    rd_expect(CH3 + 16'h04, 32'h9);
    wr(CH3 + 16'h40, 32'h0000_000A);
    wr(CH3 + 16'h44, 32'd1024);
    wr(CH3 + 16'h00, 32'h3, 1);
    rd_expect(CH3 + 16'h00, 32'h1);
    rd_expect(CH3 + 16'h04, 32'h9);
    rd_expect(CH3 + 16'h80, 32'h9);
    rd_expect(CH3 + 16'h84, 32'd512);
    rd_expect(CH3 + 16'h8C, 32'h1);
    rd_get(CH3 + 16'h08, v);
    expect_eq("events after an armed commit of N above the partition", v & 32'h140, 32'h40);
    wr(CH3 + 16'h08, 32'h7FF);
    // Two granules take the 1024-point armed set
    wr(CH3 + 16'h00, 32'h0);
    repeat (10) @(posedge clk);
    wr(CH3 + 16'h10, (2 << 8) | 24);
    wr(CH3 + 16'h00, 32'h1);
    wr(CH3 + 16'h00, 32'h3);
    commit_ack[3] <= 1'b1;
    @(posedge clk);
    commit_ack[3] <= 1'b0;
    rd_expect(CH3 + 16'h80, 32'hA);
    rd_expect(CH3 + 16'h04, 32'h9);
    rd_expect(CH3 + 16'h08, 32'h0);

    $display("regs: accesses in the first cycle after a reset");
    wr(CH2 + 16'h0C, 32'h0000_1234);
    rd_expect(CH2 + 16'h0C, 32'h0000_1234);
    first_cycle_access(1'b0, 16'h0000, '0, 1'b0, v);
    expect_eq("ID read in the first cycle after a reset", v, 32'h4852_5441);
    rd_expect(CH2 + 16'h0C, 32'h0);
    first_cycle_access(1'b1, CH2 + 16'h0C, 32'h0000_0055, 1'b0, v);
    rd_expect(CH2 + 16'h0C, 32'h0000_0055);
    first_cycle_access(1'b0, CH2 + 16'h0C, '0, 1'b1, v);
    expect_eq("IRQ_EN read with its setup phase in reset", v, 32'h0);
    first_cycle_access(1'b1, CH2 + 16'h0C, 32'h0000_00AA, 1'b1, v);
    rd_expect(CH2 + 16'h0C, 32'h0000_00AA);

    $display("regs: zoom registers, reset values and fields");
    foreach (zoom_offsets[i]) rd_expect(CH1 + 16'(zoom_offsets[i]), 32'h0);
    wr(CH1 + 16'h60, 32'hFFFF_FFFF);
    rd_expect(CH1 + 16'h60, 32'h0000_07F1);
    wr(CH1 + 16'h60, 32'h0000_0000, 0, 4'b0010);
    rd_expect(CH1 + 16'h60, 32'h0000_00F1);
    wr(CH1 + 16'h64, 32'h8765_4321);
    rd_expect(CH1 + 16'h64, 32'h8765_4321);
    wr(CH1 + 16'h64, 32'h0000_00AB, 0, 4'b0001);
    rd_expect(CH1 + 16'h64, 32'h8765_43AB);
    expect_eq("o_zoom_shadow of channel 1", 32'(zoom_shadow[1].freq), 32'h8765_43AB);
    wr(CH1 + 16'hA8, 32'hFFFF_FFFF);
    wr(CH1 + 16'hB4, 32'hFFFF_FFFF);
    rd_expect(CH1 + 16'hA8, 32'h0);
    foreach (zoom_gaps[i]) rd_expect(CH1 + 16'(zoom_gaps[i]), 32'h0, 1);

    $display("regs: zoom commits on a disabled channel, LOG2D 9 refused");
    wr(CH1 + 16'h08, 32'hFFFF);
    wr(CH1 + 16'h60, 32'h0000_0391);
    wr(CH1 + 16'h00, 32'h2, 1);
    rd_expect(CH1 + 16'h08, 32'h40);
    rd_expect(CH1 + 16'hA8, 32'h0);
    rd_expect(CH1 + 16'hAC, 32'h0);
    wr(CH1 + 16'h08, 32'hFFFF);
    wr(CH1 + 16'h60, 32'h0000_0381);
    wr(CH1 + 16'h00, 32'h2);
    rd_expect(CH1 + 16'hA8, 32'h0000_0381);
    rd_expect(CH1 + 16'hAC, 32'h8765_43AB);
    expect_eq("o_zoom_cfg enable", 32'(zoom_cfg[1].en), 1);
    expect_eq("o_zoom_cfg LOG2D", 32'(zoom_cfg[1].log2d), 8);
    expect_eq("o_zoom_cfg GAIN", 32'(zoom_cfg[1].gain), 3);
    expect_eq("o_zoom_cfg FREQ", 32'(zoom_cfg[1].freq), 32'h8765_43AB);
    rd_expect(CH1 + 16'h08, 32'h0);

    $display("regs: zoom commits on an enabled channel");
    set_static(CH1, 8, 1024);
    wr(CH1 + 16'h00, 32'h1);
    rd_expect(CH1 + 16'h04, 32'h1);
    wr(CH1 + 16'h60, 32'h0000_0091);
    wr(CH1 + 16'h00, 32'h3, 1);
    rd_expect(CH1 + 16'h08, 32'h40);
    rd_expect(CH1 + 16'h04, 32'h1);
    rd_expect(CH1 + 16'hA8, 32'h0000_0381);
    wr(CH1 + 16'h08, 32'hFFFF);
    wr(CH1 + 16'h60, 32'h0000_0521);
    wr(CH1 + 16'h64, 32'hFFFF_F000);
    wr(CH1 + 16'h00, 32'h3);
    rd_expect(CH1 + 16'h04, 32'h5);
    checks++;
    if (!commit_req[1]) fail("no commit request for a zoom change");
    wr(CH1 + 16'h60, 32'h0000_0001, 1);
    wr(CH1 + 16'h64, 32'h0000_0001, 1);
    rd_expect(CH1 + 16'h60, 32'h0000_0521);
    rd_expect(CH1 + 16'hA8, 32'h0000_0381);
    commit_ack[1] <= 1'b1;
    @(posedge clk);
    commit_ack[1] <= 1'b0;
    rd_expect(CH1 + 16'h04, 32'h1);
    rd_expect(CH1 + 16'hA8, 32'h0000_0521);
    rd_expect(CH1 + 16'hAC, 32'hFFFF_F000);
    expect_eq("o_zoom_cfg after the take", 32'(zoom_cfg[1].log2d), 2);
    rd_expect(CH1 + 16'h08, 32'h0);

    $display("regs: ZOOM_SATS, ZOOM_SAT and ZOOM_STATUS");
    wr(CH1 + 16'h0C, 32'h8000);
    // Five cycles of saturation on channel 1 with a gap, two on channel 2 beside them
    for (int k = 0; k < 5; k++) begin
      @(posedge clk);
      zoom_sat[1] <= 1'b1;
      zoom_sat[2] <= (k < 2);
      if (k == 2) begin
        @(posedge clk);
        zoom_sat[1] <= 1'b0;
      end
    end
    @(posedge clk);
    zoom_sat <= '0;
    zoom_restarts[1] <= 8'hA5;
    zoom_restarts[2] <= 8'h3C;
    repeat (3) @(posedge clk);
    rd_expect(CH1 + 16'hB0, 32'd5);
    rd_expect(CH2 + 16'hB0, 32'd2);
    rd_expect(CH1 + 16'h08, 32'h8000);
    rd_expect(CH1 + 16'hB4, 32'hA5);
    rd_expect(CH2 + 16'hB4, 32'h3C);
    checks++;
    if (!irq) fail("no interrupt for ZOOM_SAT");
    wr(CH1 + 16'h08, 32'h8000);
    rd_expect(CH1 + 16'h08, 32'h0);
    checks++;
    repeat (2) @(posedge clk);
    if (irq) fail("interrupt still high after ZOOM_SAT was cleared");
    wr(CH1 + 16'h0C, 32'h0);
    wr(CH1 + 16'h00, 32'h0);
    repeat (12) @(posedge clk);
    rd_expect(CH1 + 16'hB0, 32'd5);
    wr(CH1 + 16'h00, 32'h1);
    rd_expect(CH1 + 16'hB0, 32'd0);
    rd_expect(CH2 + 16'hB0, 32'd2);
    wr(CH1 + 16'h00, 32'h0);
    repeat (12) @(posedge clk);

    $display("regs: ring bases aligned to the slot up to 4 KB");
    set_static(CH2, 16, 2048);
    foreach (ring_cases[i]) begin
      logic [31:0] base;
      int          slot_log2;
      bit          refuse;
      {base, slot_log2, refuse} = {
        ring_cases[i].base, ring_cases[i].slot_log2, ring_cases[i].refuse
      };
      wr(CH2 + 16'h08, 32'hFFFF);
      wr(CH2 + 16'h18, base);
      wr(CH2 + 16'h1C, (16 << 16) | slot_log2);
      wr(CH2 + 16'h00, 32'h1, refuse);
      rd_expect(CH2 + 16'h04, refuse ? 32'h0 : 32'h1);
      rd_expect(CH2 + 16'h08, refuse ? 32'h40 : 32'h0);
      if (!refuse) begin
        wr(CH2 + 16'h00, 32'h0);
        repeat (12) @(posedge clk);
      end
    end

    $display("regs: %0d checks, longest access %0d cycles, longest checked access %0d cycles",
             checks, max_access, max_checked);
    $display("RESULT regs_access_max %0d cycles (target <= 32)", max_access);
    $display("RESULT regs_checked_access_max %0d cycles (target <= 160)", max_checked);
    if (errors == 0) $display("TEST PASSED regs: %0d checks", checks);
    else $display("TEST FAILED regs: %0d errors", errors);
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
