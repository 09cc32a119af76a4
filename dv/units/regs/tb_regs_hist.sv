// Register unit testbench: histogram registers

module tb_regs_hist;
  import hth_pkg::*;

  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned CHECKED_MAX = 160;
  localparam int unsigned PLAIN_MAX = 32;

  // Channel register offsets of the interface specification
  localparam int CTRL = 'h00;
  localparam int STATUS = 'h04;
  localparam int EVENTS = 'h08;
  localparam int IRQ_EN = 'h0C;
  localparam int FS_PART = 'h10;
  localparam int TR_PART = 'h14;
  localparam int RING_BASE = 'h18;
  localparam int RING_CFG = 'h1C;
  localparam int CAP_BASE = 'h20;
  localparam int CAP_SIZE = 'h24;
  localparam int HIST_PART = 'h34;
  localparam int HIST_RING_BASE = 'h38;
  localparam int HIST_RING_CFG = 'h3C;
  localparam int FFT_CFG = 'h40;
  localparam int HOP = 'h44;
  localparam int DET_CFG = 'h48;
  localparam int HIST_CFG = 'h58;
  localparam int HIST_PERIOD = 'h5C;
  localparam int COMMITTED = 'h80;
  localparam int HIST_SKIPS = 'hA0;
  localparam int DISCARDS = 'hC0;
  localparam int HIST_PROD_IDX = 'hF0;
  localparam int HIST_CONS_IDX = 'hF4;
  localparam int HIST_RECORDS = 'hF8;
  localparam int HIST_DROPS = 'hFC;

  // Event bits
  localparam int EV_CFG_ERR = 6;
  localparam int EV_ADM_REFUSED = 8;
  localparam int EV_HIST_DONE = 11;
  localparam int EV_HIST_DROP = 12;
  localparam int EV_HIST_SKIP = 13;
  localparam int EV_HIST_FREE = 14;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic                                          psel;
  logic                                          penable;
  logic                                          pwrite;
  logic         [APB_ADDR_W-1:0]                 paddr;
  logic         [APB_DATA_W-1:0]                 pwdata;
  logic         [           3:0]                 pstrb;
  logic                                          pready;
  logic         [APB_DATA_W-1:0]                 prdata;
  logic                                          pslverr;
  logic         [    NUM_CH-1:0]                 enable;
  static_cfg_t  [    NUM_CH-1:0]                 static_cfg;
  shadow_cfg_t  [    NUM_CH-1:0]                 shadow_cfg;
  shadow_cfg_t  [    NUM_CH-1:0]                 committed_cfg;
  resv_cfg_t    [    NUM_CH-1:0]                 resv_cfg;
  logic         [    NUM_CH-1:0]                 commit_req;
  logic         [    NUM_CH-1:0]                 commit_ack;
  logic         [    NUM_CH-1:0]                 restart_req;
  logic         [    NUM_CH-1:0]                 ch_reset;
  logic         [    NUM_CH-1:0]                 rearm;
  logic         [    NUM_CH-1:0][RING_IDX_W-1:0] cons_idx;
  logic                                          coef_wr_valid;
  coef_wr_t                                      coef_wr;
  logic                                          mask_wr_valid;
  mask_wr_t                                      mask_wr;
  logic         [    NUM_CH-1:0]                 ch_busy;
  hist_cfg_t    [    NUM_CH-1:0]                 hist_cfg;
  hist_static_t [    NUM_CH-1:0]                 hist_static;
  logic         [    NUM_CH-1:0]                 hist_take;
  logic                                          hist_share;
  logic         [    NUM_CH-1:0]                 geom_busy;
  logic         [    NUM_CH-1:0]                 geom_manual;
  logic         [    NUM_CH-1:0]                 geom_auto;
  logic         [    NUM_CH-1:0]                 hist_busy;
  logic         [    NUM_CH-1:0][RING_IDX_W-1:0] hist_cons_idx;
  logic         [    NUM_CH-1:0][RING_IDX_W-1:0] hist_prod_idx;
  hist_evt_t    [    NUM_CH-1:0]                 persist_evt;
  hist_evt_t    [    NUM_CH-1:0]                 dma_hist_evt;
  logic                                          irq;
  zoom_cfg_t    [    NUM_CH-1:0]                 zoom_shadow;
  zoom_cfg_t    [    NUM_CH-1:0]                 zoom_cfg;
  logic         [    NUM_CH-1:0]                 zoom_sat = '0;
  logic         [    NUM_CH-1:0][   ZRCNT_W-1:0] zoom_restarts = '0;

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
      .i_fired        ('0),
      .o_cons_idx     (cons_idx),
      .i_prod_idx     ('0),
      .o_coef_wr_valid(coef_wr_valid),
      .i_coef_wr_ready(1'b1),
      .o_coef_wr      (coef_wr),
      .o_mask_wr_valid(mask_wr_valid),
      .i_mask_wr_ready(1'b1),
      .o_mask_wr      (mask_wr),
      .i_intake_evt   ('0),
      .i_sched_evt    ('0),
      .i_trig_evt     ('0),
      .i_dma_evt      ('0),
      .i_fstore_evt   ('0),
      .i_ch_busy      (ch_busy),
      .i_cap_active   ('0),
      .i_arm_seq      ('0),
      .i_disp_valid   ('0),
      .i_disp_ready   ('0),
      .i_disp_desc    ('0),
      .o_hist_cfg     (hist_cfg),
      .o_hist_static  (hist_static),
      .o_hist_take    (hist_take),
      .o_hist_share   (hist_share),
      .i_geom_busy    (geom_busy),
      .i_hist_busy    (hist_busy),
      .o_hist_cons_idx(hist_cons_idx),
      .i_hist_prod_idx(hist_prod_idx),
      .i_persist_evt  (persist_evt),
      .i_dma_hist_evt (dma_hist_evt),
      .o_zoom_shadow  (zoom_shadow),
      .o_zoom_cfg     (zoom_cfg),
      .i_zoom_sat     (zoom_sat),
      .i_zoom_restarts(zoom_restarts),
      .o_irq          (irq)
  );

  // Histogram set as the testbench writes it
  typedef struct {
    bit en;
    int log2r;
    int step;
    int floor;
    int period;
  } hset_t;

  // Static histogram fields as the testbench writes them
  typedef struct {
    int base;
    int count;
    longint ring_base;
    int slot_log2;
    int slot_count;
  } hpart_t;

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycle = 0;
  int unsigned max_plain = 0;
  int unsigned max_checked = 0;
  int unsigned takes = 0;
  int unsigned last_wait = 0;
  int unsigned refusals = 0;
  logic [NUM_CH-1:0] take_due = '0;
  hist_cfg_t [NUM_CH-1:0] take_set;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED regs_hist: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  task automatic fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  task automatic expect_eq(string what, longint got, longint want);
    checks++;
    if (got != want) fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, want));
  endtask

  // Watch every cycle: the take pulse follows each taken commit by one cycle with the new set
  always @(posedge clk) begin
    if (rst_n) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        checks++;
        if (hist_take[ch] !== take_due[ch]) begin
          fail($sformatf(
               "hist_take of channel %0d is %0b, expected %0b", ch, hist_take[ch], take_due[ch]));
        end
        if (take_due[ch] && hist_cfg[ch] !== take_set[ch]) begin
          fail($sformatf("channel %0d: o_hist_cfg at the take is not the taken set", ch));
        end
        if (take_due[ch] && !rearm[ch]) begin
          fail($sformatf("channel %0d: no rearm pulse beside the take", ch));
        end
        if (hist_take[ch]) takes++;
        if (commit_req[ch] && !enable[ch]) fail($sformatf("commit request on disabled %0d", ch));
      end
      take_due = commit_req & commit_ack;
      take_set = dut.hist_shadow_r;
    end else begin
      take_due = '0;
    end
  end

  // Histogram unit model: a take that changes HIST_EN, LOG2R, STEP or FLOOR raises the rebuild
  // busy in the next cycle for geom_cycles cycles
  int unsigned geom_cycles = 6;
  int unsigned geom_left[NUM_CH];
  int unsigned rebuilds = 0;
  hist_cfg_t [NUM_CH-1:0] cfg_before;
  logic [NUM_CH-1:0] geom_busy_q = '0;
  logic [NUM_CH-1:0] guard = '0;

  assign geom_busy = geom_manual | geom_auto;

  always @(posedge clk) begin
    if (!rst_n) begin
      geom_auto <= '0;
      for (int ch = 0; ch < NUM_CH; ch++) geom_left[ch] = 0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        bit changes;
        changes = hist_cfg[ch].en != cfg_before[ch].en ||
            hist_cfg[ch].log2r != cfg_before[ch].log2r ||
            hist_cfg[ch].step != cfg_before[ch].step || hist_cfg[ch].floor != cfg_before[ch].floor;
        // A request while the rebuild that follows a geometry take is pending must be held
        if (commit_req[ch] && guard[ch] && (dut.hist_shadow_r[ch].en != hist_cfg[ch].en ||
            dut.hist_shadow_r[ch].log2r != hist_cfg[ch].log2r ||
            dut.hist_shadow_r[ch].step != hist_cfg[ch].step ||
            dut.hist_shadow_r[ch].floor != hist_cfg[ch].floor)) begin
          fail($sformatf("channel %0d: geometry change requested during a rebuild", ch));
        end
        if (hist_take[ch] && changes) begin
          geom_auto[ch] <= 1'b1;
          geom_left[ch] = geom_cycles;
          guard[ch] = 1'b1;
          rebuilds++;
        end else if (geom_left[ch] > 0) begin
          geom_left[ch]--;
          if (geom_left[ch] == 0) geom_auto[ch] <= 1'b0;
        end
        if (geom_busy_q[ch] && !geom_busy[ch]) guard[ch] = 1'b0;
      end
      geom_busy_q = geom_busy;
    end
    cfg_before = hist_cfg;
  end

  function automatic logic [15:0] ch_addr(int ch, int offset);
    return 16'h1000 + 16'(ch * 16'h100) + 16'(offset);
  endfunction

  // One APB transfer with strobes, timed from the access phase
  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rd, output logic err);
    int unsigned waited;
    bit          checked;
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= data;
    pstrb   <= write ? strb : 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!pready && waited < 400);
    last_wait = waited;
    checked   = write && addr[15:12] == 4'h1 && addr[7:0] == 8'h00;
    if (checked) begin
      if (waited > max_checked) max_checked = waited;
      if (waited > CHECKED_MAX) fail($sformatf("access to 0x%04h took %0d cycles", addr, waited));
    end else begin
      if (waited > max_plain) max_plain = waited;
      if (waited > PLAIN_MAX) fail($sformatf("access to 0x%04h took %0d cycles", addr, waited));
    end
    rd  = prdata;
    err = pslverr;
    psel    <= 1'b0;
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

  task automatic rd_get(input logic [15:0] addr, output logic [31:0] value, input bit want_err = 0);
    logic err;
    apb(1'b0, addr, '0, 4'h0, value, err);
    checks++;
    if (err !== want_err) begin
      fail($sformatf("read 0x%04h: PSLVERR %0d, expected %0d", addr, err, want_err));
    end
  endtask

  task automatic rd_expect(input logic [15:0] addr, input logic [31:0] want, input string what);
    logic [31:0] value;
    rd_get(addr, value);
    expect_eq($sformatf("%s (0x%04h)", what, addr), value, want);
  endtask

  // Read a channel's events, compare the named bits with the expectation, and clear them all
  task automatic expect_event(int ch, int bit_index, bit want, string what);
    logic [31:0] value;
    rd_get(ch_addr(ch, EVENTS), value);
    expect_eq($sformatf("%s: event bit %0d of channel %0d", what, bit_index, ch), value[bit_index],
              want);
    wr(ch_addr(ch, EVENTS), 32'h7FFF);
  endtask

  function automatic logic [31:0] hist_word(hset_t h);
    return {16'(h.floor), 4'h0, 4'(h.step), 4'(h.log2r), 3'b000, h.en};
  endfunction

  function automatic hset_t hset(bit en, int log2r, int step, int floor, int period);
    hset_t h;
    h.en = en;
    h.log2r = log2r;
    h.step = step;
    h.floor = floor;
    h.period = period;
    return h;
  endfunction

  function automatic hpart_t hpart(int base, int count, longint ring_base, int slot_log2,
                                   int slot_count);
    hpart_t p;
    p.base = base;
    p.count = count;
    p.ring_base = ring_base;
    p.slot_log2 = slot_log2;
    p.slot_count = slot_count;
    return p;
  endfunction

  // A histogram of 64 columns and 64 rows fills a partition of four granules exactly
  function automatic hset_t good_set();
    return hset(1, 6, 2, 16'h1000, 8);
  endfunction

  function automatic hpart_t good_part(int ch);
    return hpart(4 * ch, 4, 64'h3000_0000 + 64'(ch) * 64'h0010_0000, 14, 4);
  endfunction

  task automatic write_hist_set(int ch, hset_t h);
    wr(ch_addr(ch, HIST_CFG), hist_word(h));
    wr(ch_addr(ch, HIST_PERIOD), 32'(h.period));
  endtask

  task automatic write_hist_part(int ch, hpart_t p, bit want_err = 0);
    wr(ch_addr(ch, HIST_PART), 32'(p.count << 8 | p.base), want_err);
    wr(ch_addr(ch, HIST_RING_BASE), 32'(p.ring_base), want_err);
    wr(ch_addr(ch, HIST_RING_CFG), 32'(p.slot_count << 16 | p.slot_log2), want_err);
  endtask

  // Frame store, trace store, ring and capture window of a valid channel of N points and P points
  task automatic setup_channel(int ch, int log2n, int log2p);
    wr(ch_addr(ch, FS_PART), 32'(8 << 8 | 8 * ch));
    wr(ch_addr(ch, TR_PART), 32'(1024 << 16 | 1024 * ch));
    wr(ch_addr(ch, RING_BASE), 32'h1000_0000 + 32'(ch) * 32'h0010_0000);
    wr(ch_addr(ch, RING_CFG), 32'(4 << 16 | 12));
    wr(ch_addr(ch, CAP_BASE), 32'h2000_0000 + 32'(ch) * 32'h0010_0000);
    wr(ch_addr(ch, CAP_SIZE), 32'd4096);
    wr(ch_addr(ch, FFT_CFG), 32'(log2n));
    wr(ch_addr(ch, HOP), 32'(1 << log2n));
    wr(ch_addr(ch, DET_CFG), 32'(log2p));
  endtask

  // Write CTRL and expect acceptance or a refusal for the configuration
  task automatic ctrl(int ch, logic [31:0] value, bit want_refused, string what);
    wr(ch_addr(ch, CTRL), value, want_refused);
    expect_event(ch, EV_CFG_ERR, want_refused, what);
    if (want_refused) refusals++;
  endtask

  task automatic expect_enabled(int ch, bit want, string what);
    checks++;
    if (enable[ch] !== want) fail($sformatf("%s: channel %0d enable %0b", what, ch, enable[ch]));
  endtask

  // Answer a pending commit with the intake's acknowledge
  task automatic take_commit(int ch);
    int unsigned waited;
    waited = 0;
    while (!commit_req[ch] && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    checks++;
    if (!commit_req[ch]) begin
      fail($sformatf("no commit request on channel %0d", ch));
      return;
    end
    commit_ack[ch] <= 1'b1;
    @(posedge clk);
    commit_ack[ch] <= 1'b0;
    @(posedge clk);
    @(posedge clk);
  endtask

  task automatic disable_and_drain(int ch);
    wr(ch_addr(ch, CTRL), 32'h0);
    repeat (12) @(posedge clk);
    checks++;
    if (dut.draining[ch]) fail($sformatf("channel %0d still draining", ch));
  endtask

  // Reset values, reserved bits and strobes of every histogram register
  task automatic register_access();
    logic [31:0] value;
    $display("regs_hist: reset values, reserved bits and strobes");
    rd_expect(ch_addr(2, HIST_PART), 32'h0, "HIST_PART reset");
    rd_expect(ch_addr(2, HIST_RING_BASE), 32'h0, "HIST_RING_BASE reset");
    rd_expect(ch_addr(2, HIST_RING_CFG), 32'h0, "HIST_RING_CFG reset");
    rd_expect(ch_addr(2, HIST_CFG), 32'h40, "HIST_CFG reset");
    rd_expect(ch_addr(2, HIST_PERIOD), 32'h1, "HIST_PERIOD reset");
    rd_expect(ch_addr(2, COMMITTED + 'h18), 32'h40, "committed HIST_CFG reset");
    rd_expect(ch_addr(2, COMMITTED + 'h1C), 32'h1, "committed HIST_PERIOD reset");
    rd_expect(ch_addr(2, HIST_SKIPS), 32'h0, "HIST_SKIPS reset");
    rd_expect(ch_addr(2, HIST_PROD_IDX), 32'h0, "HIST_PROD_IDX reset");
    rd_expect(ch_addr(2, HIST_CONS_IDX), 32'h0, "HIST_CONS_IDX reset");
    rd_expect(ch_addr(2, HIST_RECORDS), 32'h0, "HIST_RECORDS reset");
    rd_expect(ch_addr(2, HIST_DROPS), 32'h0, "HIST_DROPS reset");
    rd_expect(ch_addr(2, STATUS), 32'h0, "STATUS reset");
    expect_eq("o_hist_cfg reset", hist_cfg[2], {1'b0, 4'd4, 4'd0, 16'd0, 16'd1});
    expect_eq("o_hist_static reset", hist_static[2], '0);

    // Unmapped offsets around the histogram registers, between HIST_SKIPS and the zoom copies
    // and after ZOOM_STATUS
    for (int offset = 'hA4; offset < 'hC0; offset += 4) begin
      if (offset >= 'hA8 && offset <= 'hB4) continue;
      rd_get(ch_addr(2, offset), value, 1);
      expect_eq("unmapped offset reads 0", value, 0);
    end

    // Reserved bits read as 0
    wr(ch_addr(2, HIST_PART), 32'hFFFF_FFFF);
    rd_expect(ch_addr(2, HIST_PART), 32'h0000_3F1F, "HIST_PART fields");
    wr(ch_addr(2, HIST_RING_BASE), 32'hFFFF_FFFF);
    rd_expect(ch_addr(2, HIST_RING_BASE), 32'hFFFF_FFFF, "HIST_RING_BASE fields");
    wr(ch_addr(2, HIST_RING_CFG), 32'hFFFF_FFFF);
    rd_expect(ch_addr(2, HIST_RING_CFG), 32'hFFFF_001F, "HIST_RING_CFG fields");
    expect_eq("o_hist_static after all-ones writes", hist_static[2], {
              5'h1F, 6'h3F, 32'hFFFF_FFFF, 5'h1F, 16'hFFFF});
    wr(ch_addr(2, HIST_CFG), 32'hFFFF_FFFF);
    rd_expect(ch_addr(2, HIST_CFG), 32'hFFFF_0FF1, "HIST_CFG fields");
    wr(ch_addr(2, HIST_PERIOD), 32'hFFFF_FFFF);
    rd_expect(ch_addr(2, HIST_PERIOD), 32'h0000_FFFF, "HIST_PERIOD fields");
    rd_expect(ch_addr(2, COMMITTED + 'h18), 32'h40, "committed HIST_CFG before a commit");
    expect_eq("o_hist_cfg before a commit", hist_cfg[2].log2r, 4);

    // Byte strobes
    wr(ch_addr(2, HIST_CFG), 32'h1234_0560, 0, 4'b0001);
    rd_expect(ch_addr(2, HIST_CFG), 32'hFFFF_0F60, "HIST_CFG after strobe 0");
    wr(ch_addr(2, HIST_CFG), 32'h1234_0560, 0, 4'b1100);
    rd_expect(ch_addr(2, HIST_CFG), 32'h1234_0F60, "HIST_CFG after strobes 3:2");
    wr(ch_addr(2, HIST_PERIOD), 32'h0000_0102, 0, 4'b0010);
    rd_expect(ch_addr(2, HIST_PERIOD), 32'h0000_01FF, "HIST_PERIOD after strobe 1");
    wr(ch_addr(2, HIST_PART), 32'h0000_0203, 0, 4'b0001);
    rd_expect(ch_addr(2, HIST_PART), 32'h0000_3F03, "HIST_PART after strobe 0");
    wr(ch_addr(2, HIST_CONS_IDX), 32'hABCD_1234, 0, 4'b0010);
    rd_expect(ch_addr(2, HIST_CONS_IDX), 32'h0000_1200, "HIST_CONS_IDX after strobe 1");
    expect_eq("o_hist_cons_idx", hist_cons_idx[2], 16'h1200);
    wr(ch_addr(2, HIST_CONS_IDX), 32'h0000_0007);
    rd_expect(ch_addr(2, HIST_CONS_IDX), 32'h0000_0007, "HIST_CONS_IDX");

    // Read-only registers take writes without an error and keep their values
    hist_prod_idx[2] = 16'h5A5A;
    rd_expect(ch_addr(2, HIST_PROD_IDX), 32'h0000_5A5A, "HIST_PROD_IDX");
    wr(ch_addr(2, HIST_PROD_IDX), 32'h0);
    wr(ch_addr(2, HIST_SKIPS), 32'h1234);
    wr(ch_addr(2, COMMITTED + 'h18), 32'h0);
    rd_expect(ch_addr(2, HIST_SKIPS), 32'h0, "HIST_SKIPS after a write");
    rd_expect(ch_addr(2, COMMITTED + 'h18), 32'h40, "committed HIST_CFG after a write");
    hist_prod_idx[2] = '0;

    // A commit on a disabled channel copies the set at once and gives no take pulse
    write_hist_set(2, hset(1, 8, 15, 16'hFEDC, 65535));
    wr(ch_addr(2, CTRL), 32'h2);
    rd_expect(ch_addr(2, COMMITTED + 'h18), 32'hFEDC_0F81, "committed HIST_CFG after a commit");
    rd_expect(ch_addr(2, COMMITTED + 'h1C), 32'h0000_FFFF, "committed HIST_PERIOD");
    expect_eq("o_hist_cfg after a commit", hist_cfg[2], {1'b1, 4'd8, 4'd15, 16'hFEDC, 16'hFFFF});
    rd_expect(ch_addr(2, CTRL), 32'h0, "CTRL after a commit on a disabled channel");

    // HIST_BUSY in STATUS, and the histogram share that it turns on for a disabled channel
    expect_eq("o_hist_share with no histogram", hist_share, 0);
    hist_busy[2] = 1'b1;
    rd_expect(ch_addr(2, STATUS), 32'h40, "STATUS.HIST_BUSY");
    expect_eq("o_hist_share while HIST_BUSY", hist_share, 1);
    hist_busy[2] = 1'b0;
    rd_expect(ch_addr(2, STATUS), 32'h0, "STATUS after HIST_BUSY");
    expect_eq("o_hist_share after HIST_BUSY", hist_share, 0);
  endtask

  // Each check of an enable with a histogram set, refused alone and accepted at its edge
  task automatic enable_checks();
    hset_t  h;
    hpart_t p;
    $display("regs_hist: enable checks");
    setup_channel(1, 10, 6);
    write_hist_part(1, good_part(1));

    // Set checks, written with a commit so that the enable checks the new set
    h = good_set();
    for (int log2r = 3; log2r <= 9; log2r += 6) begin
      h.log2r = log2r;
      write_hist_set(1, h);
      ctrl(1, 32'h3, 1, $sformatf("enable with LOG2R %0d", log2r));
      expect_enabled(1, 0, "LOG2R refused");
    end
    h = good_set();
    h.period = 0;
    write_hist_set(1, h);
    ctrl(1, 32'h3, 1, "enable with PERIOD 0");
    h = good_set();
    write_hist_set(1, h);
    wr(ch_addr(1, FFT_CFG), 32'h1A);
    wr(ch_addr(1, RING_CFG), 32'(4 << 16 | 14));
    ctrl(1, 32'h3, 1, "enable with RAW 1");
    wr(ch_addr(1, FFT_CFG), 32'hA);

    // LOG2P 11 of a 4096-point trace with every other field in range, then LOG2P 10
    wr(ch_addr(1, FFT_CFG), 32'hC);
    wr(ch_addr(1, HOP), 32'd4096);
    wr(ch_addr(1, TR_PART), 32'(2048 << 16 | 1024));
    wr(ch_addr(1, RING_CFG), 32'(4 << 16 | 13));
    wr(ch_addr(1, DET_CFG), 32'hB);
    h.log2r = 4;
    write_hist_set(1, h);
    wr(ch_addr(1, HIST_PART), 32'(32 << 8 | 0));
    wr(ch_addr(1, HIST_RING_CFG), 32'(4 << 16 | 17));
    ctrl(1, 32'h3, 1, "enable with LOG2P 11");
    wr(ch_addr(1, DET_CFG), 32'hA);
    ctrl(1, 32'h3, 0, "enable with LOG2P 10");
    expect_enabled(1, 1, "LOG2P 10 accepted");
    disable_and_drain(1);
    setup_channel(1, 10, 6);
    write_hist_part(1, good_part(1));

    // Cells against the partition: 64 x 64 fill four granules, 64 x 128 do not
    h = good_set();
    h.log2r = 7;
    write_hist_set(1, h);
    wr(ch_addr(1, HIST_RING_CFG), 32'(4 << 16 | 15));
    ctrl(1, 32'h3, 1, "enable with W R above 1024 COUNT");
    wr(ch_addr(1, HIST_PART), 32'(8 << 8 | 4));
    wr(ch_addr(1, RING_CFG), 32'(4 << 16 | 12));
    ctrl(1, 32'h3, 0, "enable with W R equal to 1024 COUNT");
    expect_enabled(1, 1, "W R at the partition accepted");
    disable_and_drain(1);
    write_hist_part(1, good_part(1));

    // Slot against the record: 64 + 2 W R = 8,256 bytes needs SLOT_LOG2 14
    h = good_set();
    write_hist_set(1, h);
    wr(ch_addr(1, HIST_RING_CFG), 32'(4 << 16 | 13));
    ctrl(1, 32'h3, 1, "enable with a histogram slot of 8 KB");
    wr(ch_addr(1, HIST_RING_CFG), 32'(4 << 16 | 14));

    // Partition and ring fields
    p = good_part(1);
    p.count = 0;
    write_hist_part(1, p);
    ctrl(1, 32'h3, 1, "enable with HIST_PART COUNT 0");
    p = good_part(1);
    p.base = 29;
    write_hist_part(1, p);
    ctrl(1, 32'h3, 1, "enable with HIST_PART BASE + COUNT 33");
    p.base = 28;
    write_hist_part(1, p);
    ctrl(1, 32'h3, 0, "enable with HIST_PART BASE + COUNT 32");
    disable_and_drain(1);
    p = good_part(1);
    p.ring_base = p.ring_base + 32;
    write_hist_part(1, p);
    ctrl(1, 32'h3, 1, "enable with HIST_RING_BASE not a multiple of 64");
    p = good_part(1);
    p.slot_log2 = 5;
    write_hist_part(1, p);
    ctrl(1, 32'h3, 1, "enable with histogram SLOT_LOG2 5");
    p.slot_log2 = 21;
    write_hist_part(1, p);
    ctrl(1, 32'h3, 1, "enable with histogram SLOT_LOG2 21");
    p = good_part(1);
    p.slot_count = 1;
    write_hist_part(1, p);
    ctrl(1, 32'h3, 1, "enable with histogram SLOT_COUNT 1");
    p = good_part(1);
    p.ring_base = 64'hFFFF_0000;
    p.slot_count = 5;
    write_hist_part(1, p);
    ctrl(1, 32'h3, 1, "enable with a histogram ring past 2^32");
    p.slot_count = 4;
    write_hist_part(1, p);
    ctrl(1, 32'h3, 0, "enable with a histogram ring ending at 2^32");
    disable_and_drain(1);
    write_hist_part(1, good_part(1));

    // A set without a histogram is not checked against the histogram fields
    h = good_set();
    h.en = 0;
    h.log2r = 0;
    h.period = 0;
    write_hist_set(1, h);
    write_hist_part(1, hpart(31, 0, 64'h3, 0, 0));
    ctrl(1, 32'h3, 0, "enable without a histogram and with bad histogram fields");
    disable_and_drain(1);
    write_hist_part(1, good_part(1));
    write_hist_set(1, good_set());
    wr(ch_addr(1, CTRL), 32'h2);
  endtask

  // Overlap of histogram partitions and HIST_BUSY at enables and commits
  task automatic overlap_checks();
    hpart_t p;
    hset_t  h;
    $display("regs_hist: partition overlap and HIST_BUSY");
    // Channel 3 counts in granules 12 to 15
    setup_channel(3, 10, 6);
    write_hist_part(3, good_part(3));
    write_hist_set(3, good_set());
    ctrl(3, 32'h3, 0, "enable of channel 3");

    // Channel 4 at granules 14 to 17 overlaps, at 16 to 19 it does not
    setup_channel(4, 10, 6);
    p = good_part(4);
    p.base = 14;
    write_hist_part(4, p);
    write_hist_set(4, good_set());
    ctrl(4, 32'h3, 1, "enable overlapping an enabled histogram");
    p.base = 11;
    write_hist_part(4, p);
    ctrl(4, 32'h3, 1, "enable overlapping the first granule of an enabled histogram");
    p.base = 8;
    write_hist_part(4, p);
    ctrl(4, 32'h3, 0, "enable ending where the enabled histogram starts");
    disable_and_drain(4);
    p.base = 16;
    write_hist_part(4, p);
    ctrl(4, 32'h3, 0, "enable starting where the enabled histogram ends");
    disable_and_drain(4);

    // Without HIST_EN in either set, channel 3's partition is free
    h = good_set();
    h.en = 0;
    write_hist_set(3, h);
    wr(ch_addr(3, CTRL), 32'h3);
    take_commit(3);
    p.base = 13;
    write_hist_part(4, p);
    ctrl(4, 32'h3, 0, "enable over the partition of an enabled channel without a histogram");
    disable_and_drain(4);

    // A pending set with HIST_EN holds the partition
    write_hist_set(3, good_set());
    wr(ch_addr(3, CTRL), 32'h3);
    rd_expect(ch_addr(3, CTRL), 32'h3, "commit turning the histogram on pending");
    ctrl(4, 32'h3, 1, "enable over a partition that a pending set uses");
    take_commit(3);

    // The other channel's HIST_BUSY holds its partition after it is disabled and drained
    disable_and_drain(3);
    hist_busy[3] = 1'b1;
    ctrl(4, 32'h3, 1, "enable over a partition held by HIST_BUSY");
    hist_busy[3] = 1'b0;
    ctrl(4, 32'h3, 0, "enable once HIST_BUSY has cleared");

    // A commit turning the histogram on is checked against the other partitions
    h = good_set();
    h.en = 0;
    write_hist_set(4, h);
    wr(ch_addr(4, CTRL), 32'h3);
    take_commit(4);
    ctrl(3, 32'h3, 0, "enable of channel 3 with its histogram");
    write_hist_set(4, good_set());
    ctrl(4, 32'h3, 1, "running commit turning on an overlapping histogram");
    rd_expect(ch_addr(4, CTRL), 32'h1, "refused commit leaves nothing pending");
    rd_expect(ch_addr(4, COMMITTED + 'h18), hist_word(h), "refused commit keeps the set");
    p.base = 20;
    disable_and_drain(4);
    write_hist_part(4, p);
    h.en = 0;
    write_hist_set(4, h);
    ctrl(4, 32'h3, 0, "enable of channel 4 without a histogram");
    write_hist_set(4, good_set());
    ctrl(4, 32'h3, 0, "running commit turning on a histogram that does not overlap");
    take_commit(4);

    // The channel's own HIST_BUSY refuses its enable, with or without a histogram
    disable_and_drain(4);
    hist_busy[4] = 1'b1;
    ctrl(4, 32'h1, 1, "enable with the channel's own HIST_BUSY set");
    h.en = 0;
    write_hist_set(4, h);
    ctrl(4, 32'h3, 1, "enable without a histogram with its own HIST_BUSY set");
    hist_busy[4] = 1'b0;
    ctrl(4, 32'h1, 0, "enable once its own HIST_BUSY has cleared");
    disable_and_drain(4);
    disable_and_drain(3);
  endtask

  // Running commits with histogram sets on an enabled channel
  task automatic commit_checks();
    hset_t h;
    hset_t off;
    $display("regs_hist: running commits");
    setup_channel(5, 10, 6);
    wr(ch_addr(5, RING_CFG), 32'(4 << 16 | 14));
    write_hist_part(5, good_part(5));
    h = good_set();
    h.en = 0;
    off = h;
    write_hist_set(5, h);
    ctrl(5, 32'h3, 0, "enable of channel 5 without a histogram");

    // Set and fit checks refuse the commit and keep the committed set
    h = good_set();
    h.log2r = 9;
    write_hist_set(5, h);
    ctrl(5, 32'h3, 1, "running commit with LOG2R 9");
    h = good_set();
    h.period = 0;
    write_hist_set(5, h);
    ctrl(5, 32'h3, 1, "running commit with PERIOD 0");
    h = good_set();
    h.log2r = 7;
    write_hist_set(5, h);
    ctrl(5, 32'h3, 1, "running commit with W R above 1024 COUNT");
    write_hist_set(5, good_set());
    wr(ch_addr(5, FFT_CFG), 32'h1A);
    ctrl(5, 32'h3, 1, "running commit with RAW 1");
    wr(ch_addr(5, FFT_CFG), 32'hA);
    rd_expect(ch_addr(5, CTRL), 32'h1, "nothing pending after refused commits");
    rd_expect(ch_addr(5, COMMITTED + 'h18), hist_word(off),
              "committed set kept after refused commits");
    h = good_set();
    h.en = 0;
    h.log2r = 7;
    write_hist_set(5, h);
    ctrl(5, 32'h3, 0, "running commit without a histogram and W R above 1024 COUNT");
    take_commit(5);
    write_hist_set(5, off);
    ctrl(5, 32'h3, 0, "running commit back to the set without a histogram");
    take_commit(5);
    wr(ch_addr(5, FFT_CFG), 32'h1A);
    ctrl(5, 32'h3, 0, "running commit to raw bins without a histogram");
    take_commit(5);
    wr(ch_addr(5, FFT_CFG), 32'hA);
    ctrl(5, 32'h3, 0, "running commit back to a trace");
    take_commit(5);

    // The same fit refusals do not apply to a commit on a disabled channel
    disable_and_drain(5);
    h = good_set();
    h.log2r = 7;
    write_hist_set(5, h);
    ctrl(5, 32'h2, 0, "commit on a disabled channel with W R above 1024 COUNT");
    h.log2r = 9;
    write_hist_set(5, h);
    ctrl(5, 32'h2, 1, "commit on a disabled channel with LOG2R 9");
    h = good_set();
    h.en = 0;
    write_hist_set(5, h);
    ctrl(5, 32'h3, 0, "enable of channel 5 without a histogram");

    // Shadow writes are refused while a commit is pending
    write_hist_set(5, good_set());
    wr(ch_addr(5, CTRL), 32'h3);
    wr(ch_addr(5, HIST_CFG), 32'h0, 1);
    wr(ch_addr(5, HIST_PERIOD), 32'h5, 1);
    rd_expect(ch_addr(5, HIST_CFG), hist_word(good_set()), "HIST_CFG kept while pending");
    rd_expect(ch_addr(5, HIST_PERIOD), 32'd8, "HIST_PERIOD kept while pending");
    take_commit(5);
    rd_expect(ch_addr(5, COMMITTED + 'h18), hist_word(good_set()), "committed after the take");
    disable_and_drain(5);
  endtask

  // Static histogram writes while enabled, draining and HIST_BUSY
  task automatic static_refusals();
    hpart_t p;
    $display("regs_hist: static histogram writes");
    setup_channel(6, 10, 6);
    write_hist_part(6, good_part(6));
    write_hist_set(6, good_set());
    ctrl(6, 32'h3, 0, "enable of channel 6");
    p = good_part(6);
    p.base = 1;
    write_hist_part(6, p, 1);
    expect_event(6, EV_CFG_ERR, 0, "static histogram writes to an enabled channel");
    expect_eq("HIST_PART kept while enabled", hist_static[6].base, 24);
    ch_busy[6] = 1'b1;
    wr(ch_addr(6, CTRL), 32'h0);
    write_hist_part(6, p, 1);
    expect_event(6, EV_CFG_ERR, 1, "static histogram writes to a draining channel");
    ch_busy[6] = 1'b0;
    repeat (12) @(posedge clk);
    hist_busy[6] = 1'b1;
    write_hist_part(6, p, 1);
    expect_event(6, EV_CFG_ERR, 1, "static histogram writes while HIST_BUSY");
    expect_eq("HIST_PART kept while HIST_BUSY", hist_static[6].base, 24);
    wr(ch_addr(6, FS_PART), 32'(8 << 8 | 48));
    expect_event(6, EV_CFG_ERR, 0, "other static writes while HIST_BUSY");
    hist_busy[6] = 1'b0;
    write_hist_part(6, p);
    expect_event(6, EV_CFG_ERR, 0, "static histogram writes once HIST_BUSY has cleared");
    expect_eq("HIST_PART written", hist_static[6].base, 1);
  endtask

  // Wait until the channel's rebuild, as the model raises it after a take, has ended
  task automatic wait_rebuild(int ch);
    int unsigned waited;
    waited = 0;
    while ((geom_auto[ch] || geom_left[ch] != 0) && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    @(posedge clk);
  endtask

  // Write a set and CTRL, then expect the commit held for the given cycles
  task automatic expect_held(int ch, int cycles, string what);
    for (int k = 0; k < cycles; k++) begin
      @(posedge clk);
      #1;
      checks++;
      if (commit_req[ch]) begin
        fail($sformatf("%s: commit requested while held", what));
        break;
      end
    end
  endtask

  // After a release, the request must rise within two cycles
  task automatic expect_released(int ch, string what);
    for (int k = 0; k < 3; k++) begin
      @(posedge clk);
      #1;
      if (commit_req[ch]) return;
    end
    checks++;
    fail($sformatf("%s: commit not requested after the release", what));
  endtask

  // A histogram change stays pending while the histogram unit rebuilds the pages
  task automatic commit_gating();
    hset_t h;
    hset_t base;
    $display("regs_hist: commits held by the page rebuild");
    setup_channel(7, 10, 6);
    write_hist_part(7, good_part(7));
    base = good_set();
    write_hist_set(7, base);
    ctrl(7, 32'h3, 0, "enable of channel 7");
    geom_cycles = 300;

    // A geometry change taken, then a second change of each geometry field held by the rebuild
    for (int field = 0; field < 4; field++) begin
      h = base;
      case (field)
        0: h.log2r = 5;
        1: h.step = 3;
        2: h.floor = 16'h1001;
        default: h.en = 0;
      endcase
      write_hist_set(7, h);
      wr(ch_addr(7, CTRL), 32'h3);
      take_commit(7);
      write_hist_set(7, base);
      wr(ch_addr(7, CTRL), 32'h3);
      rd_expect(ch_addr(7, CTRL), 32'h3, "held commit reads as pending");
      rd_expect(ch_addr(7, STATUS), 32'h5, "held commit in STATUS");
      // An acknowledge offered while the commit is held is not taken
      commit_ack[7] <= 1'b1;
      expect_held(7, 10, $sformatf("second change after field %0d", field));
      commit_ack[7] <= 1'b0;
      expect_eq("committed set kept while held", hist_cfg[7], {
                h.en, 4'(h.log2r), 4'(h.step), 16'(h.floor), 16'(h.period)});
      while (geom_auto[7]) begin
        @(posedge clk);
        #1;
        checks++;
        if (commit_req[7]) fail($sformatf("commit of field %0d requested in the rebuild", field));
      end
      expect_released(7, $sformatf("second change after field %0d", field));
      take_commit(7);
      wait_rebuild(7);
    end

    // PERIOD alone, and fields outside the histogram, are not held by the rebuild
    h = base;
    h.step = 5;
    write_hist_set(7, h);
    wr(ch_addr(7, CTRL), 32'h3);
    take_commit(7);
    h.period = 9;
    write_hist_set(7, h);
    wr(ch_addr(7, CTRL), 32'h3);
    checks++;
    if (!geom_auto[7]) fail("rebuild over before the PERIOD commit");
    #1;
    if (!commit_req[7]) fail("commit of PERIOD alone held while rebuilding");
    take_commit(7);
    expect_eq("PERIOD taken while rebuilding", hist_cfg[7].period, 9);
    wr(ch_addr(7, HOP), 32'd512);
    wr(ch_addr(7, CTRL), 32'h3);
    checks++;
    if (!geom_auto[7]) fail("rebuild over before the HOP commit");
    #1;
    if (!commit_req[7]) fail("commit of HOP held while rebuilding");
    take_commit(7);
    wait_rebuild(7);

    // A rebuild that the block did not start, as at an enable, holds a change too
    geom_manual[7] = 1'b1;
    h.step = 6;
    write_hist_set(7, h);
    wr(ch_addr(7, CTRL), 32'h3);
    expect_held(7, 20, "change during a rebuild of the histogram unit's own");
    geom_manual[7] = 1'b0;
    expect_released(7, "change after a rebuild of the histogram unit's own");
    take_commit(7);
    wait_rebuild(7);

    // A histogram turned on while the channel's last record is held waits for HIST_BUSY
    h.en = 0;
    write_hist_set(7, h);
    wr(ch_addr(7, CTRL), 32'h3);
    take_commit(7);
    hist_busy[7] = 1'b1;
    wait_rebuild(7);
    h.en = 1;
    write_hist_set(7, h);
    wr(ch_addr(7, CTRL), 32'h3);
    rd_expect(ch_addr(7, STATUS), 32'h45, "histogram turned on while HIST_BUSY");
    expect_held(7, 40, "histogram turned on while HIST_BUSY");
    hist_busy[7] = 1'b0;
    expect_released(7, "histogram turned on after HIST_BUSY");
    take_commit(7);
    expect_eq("histogram on after HIST_BUSY", hist_cfg[7].en, 1);
    wait_rebuild(7);

    // A disable applies a held commit at once, with no take pulse
    h = base;
    write_hist_set(7, h);
    geom_manual[7] = 1'b1;
    wr(ch_addr(7, CTRL), 32'h3);
    wr(ch_addr(7, CTRL), 32'h0);
    expect_eq("held commit applied by the disable", hist_cfg[7].step, base.step);
    geom_manual[7] = 1'b0;
    geom_cycles = 6;
    repeat (12) @(posedge clk);
  endtask

  // Only a commit that turns HIST_EN on, among the histogram changes, runs the admission check
  task automatic commit_checked(int ch, hset_t h, bit want_checked, string what);
    write_hist_set(ch, h);
    wr(ch_addr(ch, CTRL), 32'h3);
    checks++;
    if ((last_wait > PLAIN_MAX) != want_checked) begin
      fail($sformatf(
           "%s: commit took %0d cycles, admission check expected %0b", what, last_wait, want_checked
           ));
    end
    take_commit(ch);
    wait_rebuild(ch);
  endtask

  task automatic commit_admission();
    hset_t h;
    $display("regs_hist: histogram commits that run the admission check");
    setup_channel(3, 10, 6);
    write_hist_part(3, good_part(3));
    h = good_set();
    h.en = 0;
    write_hist_set(3, h);
    ctrl(3, 32'h3, 0, "enable of channel 3 without a histogram");
    h.period = 9;
    commit_checked(3, h, 0, "PERIOD alone without a histogram");
    h.en = 1;
    commit_checked(3, h, 1, "HIST_EN turned on");
    h.period = 10;
    h.step   = 4;
    commit_checked(3, h, 0, "PERIOD and STEP of a histogram that is on");
    h.en = 0;
    commit_checked(3, h, 0, "HIST_EN turned off");
    disable_and_drain(3);
  endtask

  // Counters and events from the histogram unit and the DMA
  task automatic counters_events();
    logic [31:0] value;
    $display("regs_hist: counters, events and the interrupt");
    setup_channel(0, 10, 6);
    write_hist_part(0, good_part(0));
    write_hist_set(0, good_set());
    ctrl(0, 32'h3, 0, "enable of channel 0");
    expect_eq("o_hist_share with a histogram enabled", hist_share, 1);
    wr(ch_addr(0, IRQ_EN), 32'hFFFF_FFFF);
    rd_expect(ch_addr(0, IRQ_EN), 32'hFFFF, "IRQ_EN fields");
    wr(ch_addr(0, IRQ_EN), 32'h0);

    // One pulse of each kind from each source, and both sources in one cycle
    for (int source = 0; source < 3; source++) begin
      @(posedge clk);
      if (source != 1) begin
        persist_evt[0].frame_skip   <= 1'b1;
        dma_hist_evt[0].record_done <= 1'b1;
        dma_hist_evt[0].record_drop <= 1'b1;
      end
      if (source != 0) begin
        persist_evt[0].record_done <= 1'b1;
        dma_hist_evt[0].frame_skip <= 1'b1;
        persist_evt[0].record_drop <= 1'b1;
      end
      @(posedge clk);
      persist_evt[0]  <= '0;
      dma_hist_evt[0] <= '0;
    end
    repeat (3) @(posedge clk);
    rd_expect(ch_addr(0, HIST_SKIPS), 32'd4, "HIST_SKIPS");
    rd_expect(ch_addr(0, HIST_RECORDS), 32'd4, "HIST_RECORDS");
    rd_expect(ch_addr(0, HIST_DROPS), 32'd4, "HIST_DROPS");
    rd_expect(ch_addr(0, DISCARDS), 32'd0, "DISCARDS untouched");
    rd_expect(ch_addr(0, EVENTS), 32'h3800, "HIST_DONE, HIST_DROP and HIST_SKIP");
    checks++;
    if (irq) fail("interrupt without IRQ_EN");

    // Each event bit raises the interrupt through its own enable bit
    for (int b = EV_HIST_DONE; b <= EV_HIST_FREE; b++) begin
      wr(ch_addr(0, EVENTS), 32'h7FFF);
      rd_expect(ch_addr(0, EVENTS), 32'h0, "events cleared");
      wr(ch_addr(0, IRQ_EN), 32'(1) << b);
      @(posedge clk);
      case (b)
        EV_HIST_DONE: dma_hist_evt[0].record_done <= 1'b1;
        EV_HIST_DROP: dma_hist_evt[0].record_drop <= 1'b1;
        EV_HIST_SKIP: persist_evt[0].frame_skip <= 1'b1;
        default: persist_evt[0].freed <= 1'b1;
      endcase
      @(posedge clk);
      persist_evt[0]  <= '0;
      dma_hist_evt[0] <= '0;
      repeat (4) @(posedge clk);
      rd_expect(ch_addr(0, EVENTS), 32'(1) << b, $sformatf("event bit %0d alone", b));
      checks++;
      if (!irq) fail($sformatf("no interrupt for event bit %0d", b));
      rd_expect(16'h000C, 32'h1, "IRQ_STATUS");
      wr(ch_addr(0, IRQ_EN), 32'(1) << (b == EV_HIST_FREE ? EV_HIST_DONE : b + 1));
      repeat (2) @(posedge clk);
      checks++;
      if (irq) fail($sformatf("interrupt from event bit %0d through another enable", b));
    end
    wr(ch_addr(0, IRQ_EN), 32'h0);


    // Enabling clears the counters and HIST_CONS_IDX
    wr(ch_addr(0, HIST_CONS_IDX), 32'd3);
    disable_and_drain(0);
    // The interrupt sweep added one skip
    rd_expect(ch_addr(0, HIST_SKIPS), 32'd5, "HIST_SKIPS kept over a disable");
    expect_eq("o_hist_share once the channel has drained", hist_share, 0);
    ctrl(0, 32'h1, 0, "enable of channel 0 again");
    rd_expect(ch_addr(0, HIST_SKIPS), 32'd0, "HIST_SKIPS cleared by the enable");
    rd_expect(ch_addr(0, HIST_RECORDS), 32'd0, "HIST_RECORDS cleared by the enable");
    rd_expect(ch_addr(0, HIST_DROPS), 32'd0, "HIST_DROPS cleared by the enable");
    rd_expect(ch_addr(0, HIST_CONS_IDX), 32'd0, "HIST_CONS_IDX cleared by the enable");
    expect_eq("o_hist_cons_idx cleared", hist_cons_idx[0], 0);
    disable_and_drain(0);
  endtask

  // Watch for a set of HIST_FREE that meets its clear in the event register
  int unsigned meets = 0;
  bit          meet_due = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (meet_due) begin
        meets++;
        checks++;
        if (!dut.u_evt.events_r[0][EV_HIST_FREE]) fail("HIST_FREE lost to a clear in its cycle");
      end
      meet_due = dut.u_evt.i_clear_evt[0][EV_HIST_FREE] && dut.u_evt.set_r[0][EV_HIST_FREE];
    end
  end

  // Sweep the event pulse across the clear, so that one set lands in the cycle of the clear
  task automatic set_over_clear();
    $display("regs_hist: event set in the cycle of its clear");
    for (int offset = 0; offset < 12; offset++) begin
      wr(ch_addr(0, EVENTS), 32'h7FFF);
      fork
        wr(ch_addr(0, EVENTS), 32'(1) << EV_HIST_FREE);
        begin
          repeat (offset) @(posedge clk);
          persist_evt[0].freed <= 1'b1;
          @(posedge clk);
          persist_evt[0].freed <= 1'b0;
        end
      join
    end
    $display("regs_hist: %0d sets met their clear", meets);
    checks++;
    if (meets < 1) fail("no set met its clear");
  endtask

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    commit_ack = '0;
    ch_busy = '0;
    geom_manual = '0;
    hist_busy = '0;
    hist_prod_idx = '0;
    persist_evt = '0;
    dma_hist_evt = '0;

    $display("regs_hist: reset");
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    register_access();
    enable_checks();
    overlap_checks();
    commit_checks();
    static_refusals();
    commit_gating();
    commit_admission();
    counters_events();
    set_over_clear();

    $display("regs_hist: %0d take pulses, %0d rebuilds, %0d refusals", takes, rebuilds, refusals);
    checks++;
    if (takes < 10) fail("too few take pulses seen");
    checks++;
    if (refusals < 25) fail("too few refused enables and commits");
    $display("RESULT regs_hist_access_max %0d cycles (target <= 32)", max_plain);
    $display("RESULT regs_hist_checked_access_max %0d cycles (target <= 160)", max_checked);
    if (errors == 0) $display("TEST PASSED regs_hist: %0d checks", checks);
    else $display("TEST FAILED regs_hist: %0d errors", errors);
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
