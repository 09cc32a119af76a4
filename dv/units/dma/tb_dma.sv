// Result DMA testbench

`include "dv/units/dma/tb_dma_caps.svh"

module tb_dma;
  import hth_pkg::*;

  localparam int unsigned NUM_SRC = NUM_ENG;
  localparam int unsigned WATCHDOG = 3_000_000;

  logic                                          clk;
  logic                                          rst_n;

  static_cfg_t  [    NUM_CH-1:0]                 scfg;
  static_cfg_t  [    NUM_CH-1:0]                 scfg_dut;
  logic         [    NUM_CH-1:0][AXI_ADDR_W-1:0] cap_base;
  logic         [    NUM_CH-1:0][AXI_ADDR_W-1:0] cap_size;
  logic         [    NUM_CH-1:0]                 ch_reset;
  logic         [   NUM_SRC-1:0]                 rec_valid;
  logic         [   NUM_SRC-1:0]                 rec_ready;
  rec_beat_t    [   NUM_SRC-1:0]                 rec;
  logic         [   NUM_SRC-1:0][ REC_BEATS_W:0] fifo_free;
  logic         [    NUM_CH-1:0][RING_IDX_W-1:0] cons_idx;
  logic         [    NUM_CH-1:0][RING_IDX_W-1:0] prod_idx;
  ch_evt_t      [    NUM_CH-1:0]                 evt;
  logic                                          cap_valid;
  logic         [    NUM_CH-1:0]                 cap_ready;
  cap_beat_t                                     cap;
  logic         [    NUM_CH-1:0]                 busy;

  hist_static_t [    NUM_CH-1:0]                 hist_scfg;
  logic                                          hist_valid;
  logic                                          hist_ready;
  rec_beat_t                                     hist;
  logic         [    NUM_CH-1:0][RING_IDX_W-1:0] hist_cons_idx;
  logic         [    NUM_CH-1:0][RING_IDX_W-1:0] hist_prod_idx;
  logic         [    NUM_CH-1:0]                 hist_done;
  hist_evt_t    [    NUM_CH-1:0]                 hist_evt;

  logic                                          awvalid;
  logic                                          awready;
  logic         [  AXI_ID_W-1:0]                 awid;
  logic         [AXI_ADDR_W-1:0]                 awaddr;
  logic         [           7:0]                 awlen;
  logic         [           2:0]                 awsize;
  logic         [           1:0]                 awburst;
  logic                                          awlock;
  logic         [           3:0]                 awcache;
  logic         [           2:0]                 awprot;
  logic         [           3:0]                 awqos;
  logic                                          wvalid;
  logic                                          wready;
  logic         [AXI_DATA_W-1:0]                 wdata;
  logic         [AXI_STRB_W-1:0]                 wstrb;
  logic                                          wlast;
  logic                                          bvalid;
  logic                                          bready;
  logic         [  AXI_ID_W-1:0]                 bid;
  logic         [           1:0]                 bresp;

  hth_dma dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_static_cfg   (scfg_dut),
      .i_ch_reset     (ch_reset),
      .i_rec_valid    (rec_valid),
      .o_rec_ready    (rec_ready),
      .i_rec          (rec),
      .o_fifo_free    (fifo_free),
      .i_cons_idx     (cons_idx),
      .o_prod_idx     (prod_idx),
      .i_cap_valid    (cap_valid),
      .o_cap_ready    (cap_ready),
      .i_cap          (cap),
      .i_hist_static  (hist_scfg),
      .i_hist_valid   (hist_valid),
      .o_hist_ready   (hist_ready),
      .i_hist         (hist),
      .i_hist_cons_idx(hist_cons_idx),
      .o_hist_prod_idx(hist_prod_idx),
      .o_hist_done    (hist_done),
      .o_hist_evt     (hist_evt),
      .o_busy         (busy),
      .o_m_awvalid    (awvalid),
      .i_m_awready    (awready),
      .o_m_awid       (awid),
      .o_m_awaddr     (awaddr),
      .o_m_awlen      (awlen),
      .o_m_awsize     (awsize),
      .o_m_awburst    (awburst),
      .o_m_awlock     (awlock),
      .o_m_awcache    (awcache),
      .o_m_awprot     (awprot),
      .o_m_awqos      (awqos),
      .o_m_wvalid     (wvalid),
      .i_m_wready     (wready),
      .o_m_wdata      (wdata),
      .o_m_wstrb      (wstrb),
      .o_m_wlast      (wlast),
      .i_m_bvalid     (bvalid),
      .o_m_bready     (bready),
      .i_m_bid        (bid),
      .i_m_bresp      (bresp),
      .o_evt          (evt)
  );

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  int unsigned cycle;
  int unsigned errors;
  int unsigned n_caps;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // Model the unit's registered reset, which starts a clock after rst_n falls and ends two
  // clocks after it rises. The source and register models follow it, as the neighbouring units
  // do in the block, and the AXI memory follows rst_n.
  logic [1:0] reset_lag_r = '0;
  logic       unit_rst_n;
  always @(posedge clk) reset_lag_r <= rst_n ? {reset_lag_r[0], 1'b1} : 2'b00;
  assign unit_rst_n = reset_lag_r[1];

  // Capture reader model and checker
  tb_dma_caps u_caps (
      .clk      (clk),
      .rst_n    (unit_rst_n),
      .cycle    (cycle),
      .cap_ready(cap_ready),
      .evt      (evt),
      .busy     (busy),
      .cap_valid(cap_valid),
      .cap      (cap),
      .cap_base (cap_base),
      .cap_size (cap_size)
  );

  always_comb begin
    scfg_dut = scfg;
    for (int c = 0; c < NUM_CH; c++) begin
      scfg_dut[c].cap_base = cap_base[c];
      scfg_dut[c].cap_size = cap_size[c];
    end
  end

  task automatic fail(input string msg);
    errors++;
    if (errors < 20) begin
      $display("ERROR cycle %0d: %s", cycle, msg);
    end
  endtask

  function automatic int unsigned ring_next(int unsigned idx, int unsigned count);
    return (idx + 1 == count) ? 0 : idx + 1;
  endfunction

  logic        [NUM_CH-1:0] ch_reset_seen;


  // Test knobs
  int unsigned              n_records;
  int unsigned              aw_ready_pct;
  int unsigned              w_ready_pct;
  int unsigned              b_delay_max;
  int unsigned              err_pct;
  int unsigned              cons_pct;
  logic                     stop_sources;

  // Expected layout of accepted records
  typedef struct {
    int unsigned id;
    int unsigned ch;
    int unsigned idx;
    int unsigned beats;
    logic [31:0] slot;
  } exp_rec_t;

  exp_rec_t                     pending             [NUM_CH]          [$];
  logic        [AXI_DATA_W-1:0] exp_mem             [logic    [31:0]];
  bit                           exp_written         [logic    [31:0]];
  bit                           exp_acked           [logic    [31:0]];
  int unsigned                  resv_model          [NUM_CH];
  int unsigned                  n_accepted;
  int unsigned                  n_dropped_model     [NUM_CH];
  int unsigned                  n_big_model         [NUM_CH];
  int unsigned                  n_axierr_model      [NUM_CH];
  int unsigned                  n_drop_evt          [NUM_CH];
  int unsigned                  n_cfgerr_evt        [NUM_CH];
  int unsigned                  n_axierr_evt        [NUM_CH];
  int unsigned                  n_done_evt          [NUM_CH];
  int unsigned                  n_published;
  int unsigned                  max_outstanding;
  int unsigned                  n_bursts;
  int unsigned                  n_page_splits;
  int unsigned                  n_longer_than_queue;
  int unsigned                  n_raw_8192;

  function automatic logic [AXI_DATA_W-1:0] beat_data(int unsigned id, int unsigned ch,
                                                      int unsigned b);
    logic [31:0] h;
    h = (id * 32'h9E37_79B1) ^ (b * 32'h85EB_CA6B) ^ (ch << 28);
    return {id[31:0], b[31:0], h, ~h ^ 32'h5A5A_0000};
  endfunction

  function automatic int ch_of_addr(logic [31:0] addr);
    if (u_caps.owns(addr)) return u_caps.ch_of_region(addr);
    for (int c = 0; c < NUM_CH; c++) begin
      longint unsigned lo = scfg[c].ring_base;
      longint unsigned hi = lo + (longint'(scfg[c].slot_count) << scfg[c].slot_log2);
      if (addr >= lo && addr < hi) return c;
    end
    return hist_ch_of_addr(addr);
  endfunction

  // Ring configuration: rings near 4 KB boundaries with few slots
  task automatic configure();
    for (int c = 0; c < NUM_CH; c++) begin
      int unsigned log2;
      // Three channels take records longer than the queue, channels 0 and 1 the raw
      // 8192-point ones
      log2 = (c < 2) ? 17 : (c == 2) ? 16 : 7 + ($urandom % 8);
      scfg[c] = '0;
      scfg[c].ring_base = 32'h1000_0000 + c * 32'h0100_0000 + (($urandom % 64) * 64);
      scfg[c].slot_log2 = SLOT_LOG2_W'(log2);
      scfg[c].slot_count = RING_IDX_W'(2 + ($urandom % 6));
      $display("config ch %0d ring %h slot %0d bytes x %0d", c, scfg[c].ring_base, 1 << log2,
               scfg[c].slot_count);
    end
  endtask

  // Sources: trace-like records back to back after a free-space check,
  // raw-like records with random gaps
  int unsigned                         next_id;
  int                                  busy_ch   [NUM_SRC];
  logic        [NUM_SRC-1:0]           take_seen;
  logic        [NUM_SRC-1:0][CH_W-1:0] take_ch;
  int unsigned                         sent      [NUM_SRC];

  task automatic run_source(int s);
    int unsigned ch, beats, id, max_beats;
    bit raw;
    while (!stop_sources && sent[s] < n_records) begin
      do begin
        ch = $urandom % NUM_CH;
      end while (busy_ch[1-s] == int'(ch));
      busy_ch[s] = ch;
      raw = ($urandom % 100) < 25;
      max_beats = 1 << (scfg[ch].slot_log2 - 4);
      if (max_beats > 4100) max_beats = 4100;
      case ($urandom % 10)
        0: beats = max_beats + 1 + ($urandom % 8);
        1, 2: beats = 5 + ($urandom % (max_beats - 4));
        3: beats = raw ? max_beats : 516;
        default: beats = 5 + ($urandom % 36);
      endcase
      if (beats > 4100) beats = 4100;
      if (!raw && beats > 516) beats = 516;
      id = next_id++;
      if (!raw) begin
        while (int'(fifo_free[s]) < int'(beats)) @(posedge clk);
      end
      // Drive on the falling edge, so the handshake is known before the rising edge
      for (int b = 0; b < int'(beats); b++) begin
        @(negedge clk);
        rec_valid[s] = 1'b1;
        rec[s].ch    = CH_W'(ch);
        rec[s].beats = REC_BEATS_W'(beats);
        rec[s].first = (b == 0);
        rec[s].last  = (b == int'(beats) - 1);
        rec[s].data  = beat_data(id, ch, b);
        #1;
        while (!rec_ready[s]) begin
          if (!raw) fail($sformatf("source %0d stalled inside a checked record", s));
          @(negedge clk);
          #1;
        end
        @(posedge clk);
        if (raw && ($urandom % 4) == 0) begin
          @(negedge clk);
          rec_valid[s] = 1'b0;
          repeat ($urandom % 4) @(negedge clk);
        end
      end
      @(negedge clk);
      rec_valid[s] = 1'b0;
      busy_ch[s]   = -1;
      sent[s]++;
      repeat ($urandom % 3) @(negedge clk);
    end
  endtask

  // Reference ring model, one cycle after the first beat as the DMA decides
  logic [NUM_SRC-1:0] first_seen;
  int unsigned first_ch[NUM_SRC], first_beats[NUM_SRC], first_id[NUM_SRC];

  always @(posedge clk) begin
    if (unit_rst_n) begin
      for (int s = 0; s < NUM_SRC; s++) begin
        if (first_seen[s]) begin
          int unsigned c;
          exp_rec_t e;
          c = first_ch[s];
          if (longint'(first_beats[s]) * 16 > (longint'(1) << scfg[c].slot_log2)) begin
            n_big_model[c]++;
          end else if (ring_next(resv_model[c], scfg[c].slot_count) == cons_idx[c]) begin
            n_dropped_model[c]++;
          end else begin
            e.id = first_id[s];
            e.ch = c;
            e.idx = resv_model[c];
            e.beats = first_beats[s];
            e.slot = scfg[c].ring_base + (resv_model[c] << scfg[c].slot_log2);
            for (int b = 0; b < int'(e.beats); b++) begin
              logic [31:0] a;
              a = (b < int'(e.beats) - 4) ? e.slot + 64 + 16 * b :
                  e.slot + 16 * (b - (int'(e.beats) - 4));
              if (exp_mem.exists(a)) fail($sformatf("slot %h reused before publication", a));
              exp_mem[a] = beat_data(e.id, c, b);
              exp_written[a] = 1'b0;
              exp_acked[a] = 1'b0;
            end
            pending[c].push_back(e);
            resv_model[c] = ring_next(resv_model[c], scfg[c].slot_count);
            n_accepted++;
          end
        end
      end
      for (int s = 0; s < NUM_SRC; s++) begin
        first_seen[s] <= rec_valid[s] && rec_ready[s] && rec[s].first;
        first_ch[s] <= rec[s].ch;
        first_beats[s] <= rec[s].beats;
        first_id[s] <= rec[s].data[127:96];
      end
    end else begin
      first_seen <= '0;
    end
  end

  // AXI4 memory model: random stalls, in-order responses with random delays
  typedef struct {
    logic [31:0] addr;
    int unsigned len;
  } aw_ent_t;
  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic last;
  } w_ent_t;
  typedef struct {
    int unsigned due;
    logic [1:0]  resp;
    logic [31:0] addr;
    int unsigned len;
  } b_ent_t;

  int unsigned n_hist_axierr;
  aw_ent_t     aw_q          [$];
  w_ent_t      w_q           [$];
  b_ent_t      b_q           [$];
  int unsigned outstanding;

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      outstanding = 0;
    end else begin
      // Address handshake
      if (awvalid && awready) begin
        aw_ent_t a;
        a.addr = awaddr;
        a.len  = awlen + 1;
        n_bursts++;
        if (awid != 0 || awsize != 3'd4 || awburst != 2'd1 || awlock || awcache != 4'b0011 ||
            awprot != 0 || awqos != 0)
          fail($sformatf("fixed AW field wrong at %h", awaddr));
        if (awlen > 15) fail($sformatf("burst of %0d beats", a.len));
        if (awaddr[3:0] != 0) fail($sformatf("unaligned burst %h", awaddr));
        if ((awaddr & 32'hFFF) + a.len * 16 > 4096)
          fail($sformatf("burst %h of %0d beats crosses 4 KB", awaddr, a.len));
        if (!u_caps.owns(awaddr) && (awaddr & 32'hFFF) + a.len * 16 == 4096 && a.len < 16)
          n_page_splits++;
        if (u_caps.owns(awaddr)) u_caps.aw(awaddr, a.len);
        else if (ch_of_addr(
                awaddr
            ) < 0 || ch_of_addr(
                awaddr
            ) != ch_of_addr(
                awaddr + a.len * 16 - 1
            ))
          fail($sformatf("burst %h outside a ring", awaddr));
        aw_q.push_back(a);
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
        if (outstanding > AXI_MAX_OUTSTANDING)
          fail($sformatf("%0d bursts outstanding", outstanding));
      end
      if (wvalid && wready) begin
        w_ent_t w;
        w.data = wdata;
        w.last = wlast;
        if (wstrb != '1) fail("write strobes not all set");
        w_q.push_back(w);
      end
      // Retire complete bursts into memory
      while (aw_q.size() > 0 && w_q.size() >= aw_q[0].len) begin
        aw_ent_t a;
        b_ent_t  bq;
        a = aw_q.pop_front();
        for (int i = 0; i < int'(a.len); i++) begin
          w_ent_t w;
          logic [31:0] ad;
          w  = w_q.pop_front();
          ad = a.addr + 16 * i;
          if (w.last != (i == int'(a.len) - 1))
            fail($sformatf("WLAST %0d on beat %0d of %0d", w.last, i, a.len));
          if (u_caps.owns(ad)) begin
            u_caps.write(ad, w.data);
          end else if (!exp_mem.exists(ad)) begin
            fail($sformatf("write to %h, which no accepted record owns", ad));
          end else begin
            if (w.data !== exp_mem[ad])
              fail($sformatf("data at %h: %h, expected %h", ad, w.data, exp_mem[ad]));
            if (exp_written[ad]) fail($sformatf("address %h written twice", ad));
            exp_written[ad] = 1'b1;
          end
        end
        bq.due  = cycle + ($urandom % (b_delay_max + 1));
        bq.addr = a.addr;
        bq.len  = a.len;
        bq.resp = 2'd0;
        if (($urandom % 100) < err_pct) bq.resp = ($urandom % 2) ? 2'd2 : 2'd3;
        else if (($urandom % 8) == 0) bq.resp = 2'd1;
        b_q.push_back(bq);
      end
      // Response handshake
      if (bvalid && bready) begin
        b_ent_t bq;
        bq = b_q.pop_front();
        outstanding--;
        if (bq.resp[1]) n_axierr_model[ch_of_addr(bq.addr)]++;
        if (bq.resp[1] && hist_owns(bq.addr)) n_hist_axierr++;
        if (u_caps.owns(bq.addr)) u_caps.ack(bq.addr, bq.len);
        else for (int i = 0; i < int'(bq.len); i++) exp_acked[bq.addr+16*i] = 1'b1;
      end
      awready <= ($urandom % 100) < aw_ready_pct;
      wready  <= ($urandom % 100) < w_ready_pct;
      if (b_q.size() > 0 && b_q[0].due <= cycle) begin
        bvalid <= 1'b1;
        bresp  <= b_q[0].resp;
      end else begin
        bvalid <= 1'b0;
        bresp  <= 2'bxx;
      end
    end
  end
  assign bid = '0;

  // Publication monitor and events
  logic [NUM_CH-1:0][RING_IDX_W-1:0] prod_seen;
  always @(posedge clk) begin
    ch_reset_seen <= ch_reset;
    if (unit_rst_n && ch_reset_seen == '0) begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (evt[c].record_drop) n_drop_evt[c]++;
        if (evt[c].cfg_err) n_cfgerr_evt[c]++;
        if (evt[c].axi_err) n_axierr_evt[c]++;
        if (evt[c].record_done) n_done_evt[c]++;
        if (evt[c].record_done != (prod_idx[c] != prod_seen[c]))
          fail($sformatf(
               "ch %0d record_done %0d with producer index %0d -> %0d",
               c,
               evt[c].record_done,
               prod_seen[c],
               prod_idx[c]
               ));
        if (prod_idx[c] != prod_seen[c]) begin
          exp_rec_t e;
          if (prod_idx[c] != ring_next(prod_seen[c], scfg[c].slot_count))
            fail($sformatf("ch %0d producer index jumped %0d -> %0d", c, prod_seen[c], prod_idx[c]
                 ));
          if (pending[c].size() == 0) begin
            fail($sformatf("ch %0d published a record that was not accepted", c));
          end else begin
            e = pending[c].pop_front();
            if (e.idx != prod_seen[c])
              fail($sformatf("ch %0d published slot %0d, expected %0d", c, prod_seen[c], e.idx));
            for (int b = 0; b < int'(e.beats); b++) begin
              logic [31:0] a;
              a = (b < int'(e.beats) - 4) ? e.slot + 64 + 16 * b :
                  e.slot + 16 * (b - (int'(e.beats) - 4));
              if (!exp_written[a] || !exp_acked[a])
                fail($sformatf(
                     "ch %0d record %0d published with beat %0d at %h %s",
                     c,
                     e.id,
                     b,
                     a,
                     exp_written[a] ? "unacknowledged" : "unwritten"
                     ));
              exp_mem.delete(a);
              exp_written.delete(a);
              exp_acked.delete(a);
            end
            n_published++;
            if (e.beats > 2048) n_longer_than_queue++;
            if (e.beats == 4100) n_raw_8192++;
          end
        end
      end
    end
    prod_seen <= prod_idx;
    // A channel with a record taken and not yet published must be busy
    if (unit_rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (pending[c].size() > 0 && !evt[c].record_done && !busy[c])
          fail($sformatf("ch %0d not busy with %0d records unpublished", c, pending[c].size()));
      end
      for (int s = 0; s < NUM_SRC; s++) begin
        if (take_seen[s] && !busy[take_ch[s]])
          fail($sformatf("ch %0d not busy in the cycle after its beat is taken", take_ch[s]));
      end
    end
  end

  // Remember the beats taken, whose channel must be busy from the next cycle
  always @(posedge clk) begin
    for (int s = 0; s < NUM_SRC; s++) begin
      take_seen[s] <= unit_rst_n && rec_valid[s] && rec_ready[s];
      take_ch[s]   <= rec[s].ch;
    end
  end

  // Consumer: reads published slots at a varying pace
  always @(posedge clk) begin
    if (!unit_rst_n) begin
      cons_idx <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (ch_reset[c]) cons_idx[c] <= '0;
        else if (cons_idx[c] != prod_idx[c] && ($urandom % 100) < cons_pct) begin
          cons_idx[c] <= RING_IDX_W'(ring_next(cons_idx[c], scfg[c].slot_count));
        end
      end
    end
  end

  // Reset values of the AXI outputs
  always @(posedge clk) begin
    if ((!rst_n || !unit_rst_n) && cycle > 1 && (awvalid || wvalid || bready))
      fail("AXI valid or ready high in reset");
  end

  task automatic drain();
    int unsigned t0;
    t0 = cycle;
    while ((pending[0].size() + pending[1].size() + pending[2].size() + pending[3].size() +
            pending[4].size() + pending[5].size() + pending[6].size() + pending[7].size()) != 0 ||
           aw_q.size() != 0 || b_q.size() != 0 || !u_caps.idle() || hist_in_flight() != 0 ||
           hist_valid) begin
      @(posedge clk);
      if (cycle - t0 > 200000) begin
        fail("records not published after the sources stopped");
        break;
      end
    end
    repeat (20) @(posedge clk);
    if (busy != '0) fail($sformatf("busy %b with nothing in the DMA", busy));
  endtask

  // Start records of one channel on both sources in the same cycle. Source 0 takes the first
  // slot, as the reference ring model assumes, and with one free slot source 1's record drops.
  int unsigned n_same_starts = 0;
  int unsigned n_same_drops = 0;
  always @(posedge clk) begin
    if (unit_rst_n && rec_valid[0] && rec_ready[0] && rec[0].first && rec_valid[1] &&
        rec_ready[1] && rec[1].first && rec[0].ch == rec[1].ch) begin
      n_same_starts++;
      if (ring_next(ring_next(resv_model[rec[0].ch], scfg[rec[0].ch].slot_count),
                    scfg[rec[0].ch].slot_count) == cons_idx[rec[0].ch])
        n_same_drops++;
    end
  end

  task automatic send_record(int s, int unsigned ch, int unsigned beats);
    int unsigned id;
    id = next_id++;
    for (int b = 0; b < int'(beats); b++) begin
      @(negedge clk);
      rec_valid[s] = 1'b1;
      rec[s].ch    = CH_W'(ch);
      rec[s].beats = REC_BEATS_W'(beats);
      rec[s].first = (b == 0);
      rec[s].last  = (b == int'(beats) - 1);
      rec[s].data  = beat_data(id, ch, b);
      #1;
      while (!rec_ready[s]) begin
        @(negedge clk);
        #1;
      end
      @(posedge clk);
    end
    @(negedge clk);
    rec_valid[s] = 1'b0;
  endtask

  task automatic same_start_phase(int unsigned rounds);
    int unsigned starts0;
    int unsigned drops0;
    starts0 = n_same_starts;
    drops0  = n_same_drops;
    $display("phase same start: %0d pairs of records of one channel started together", rounds);
    for (int unsigned r = 0; r < rounds; r++) begin
      int unsigned ch, beats0, beats1;
      ch = r % NUM_CH;
      beats0 = 5 + ($urandom % 36);
      beats1 = 5 + ($urandom % 36);
      while (int'(fifo_free[0]) < int'(beats0) || int'(fifo_free[1]) < int'(beats1))
        @(posedge clk);
      fork
        send_record(0, ch, beats0);
        send_record(1, ch, beats1);
      join
      repeat ($urandom % 3) @(negedge clk);
    end
    drain();
    $display("phase same start: %0d pairs started in one cycle, %0d of them with one free slot",
             n_same_starts - starts0, n_same_drops - drops0);
    if (n_same_starts - starts0 < rounds / 2)
      fail($sformatf("only %0d of %0d pairs started in one cycle", n_same_starts - starts0, rounds));
    if (n_same_drops == drops0) fail("no pair started with one free slot");
  endtask

  // Reset in mid-traffic and drop what the models expected of the abandoned transfers
  int unsigned n_abandoned_caps;
  int unsigned n_first_taken;
  logic        check_first_cycle;
  logic        rst_q;

  task automatic reset_mid_traffic();
    int unsigned held;
    n_records = 40;
    n_caps = 8;
    sent[0] = 0;
    sent[1] = 0;
    stop_sources = 1'b0;
    aw_ready_pct = 60;
    w_ready_pct = 60;
    b_delay_max = 20;
    err_pct = 0;
    cons_pct = 50;
    fork
      run_source(0);
      run_source(1);
      u_caps.run(n_caps);
      repeat (3000) @(posedge clk);
    join_any
    disable fork;
    @(negedge clk);
    held = $countones(busy);
    rec_valid = '0;
    u_caps.cap_valid = 1'b0;
    rst_n = 1'b0;
    $display("reset: at cycle %0d with %0d channels busy, %0d bursts outstanding", cycle, held,
             outstanding);
    if (held == 0) fail("reset found nothing in flight");
    for (int c = 0; c < NUM_CH; c++) begin
      n_accepted -= pending[c].size();
      pending[c].delete();
      if (u_caps.active[c]) n_abandoned_caps++;
      resv_model[c] = 0;
      n_dropped_model[c] = 0;
      n_big_model[c] = 0;
      n_axierr_model[c] = 0;
      n_drop_evt[c] = 0;
      n_cfgerr_evt[c] = 0;
      n_axierr_evt[c] = 0;
      u_caps.n_cfgerr_model[c] = 0;
    end
    exp_mem.delete();
    exp_written.delete();
    exp_acked.delete();
    u_caps.clear();
    busy_ch[0] = -1;
    busy_ch[1] = -1;
    for (int i = 0; i < 6; i++) begin
      @(posedge clk);
      if (i > 0 && (rec_ready != '0 || cap_ready != '0))
        fail($sformatf("record or capture ready high in reset cycle %0d", i));
      if (i > 1 && busy != '0) fail($sformatf("busy %b in reset cycle %0d", busy, i));
    end
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  // Both a record beat and a capture beat must be taken in the first cycle after reset
  always @(posedge clk) begin
    rst_q <= unit_rst_n;
    if (unit_rst_n && !rst_q && check_first_cycle) begin
      if (rec_valid[0] && rec_ready[0]) n_first_taken++;
      if (cap_valid && cap_ready[cap.ch]) n_first_taken++;
    end
  end

  task automatic run_phase(string name, int unsigned records);
    n_records = records;
    sent[0] = 0;
    sent[1] = 0;
    stop_sources = 1'b0;
    $display(
        "phase %s: %0d records per source, %0d captures, AW %0d%% W %0d%% ready, B delay <= %0d, %0d%% errors, consumer %0d%%",
        name, records, n_caps, aw_ready_pct, w_ready_pct, b_delay_max, err_pct, cons_pct);
    fork
      run_source(0);
      run_source(1);
      u_caps.run(n_caps);
    join
    cons_pct = 100;
    drain();
    $display("phase %s: done at cycle %0d, %0d published, %0d captures done, %0d bursts", name,
             cycle, n_published, u_caps.n_done, n_bursts);
  endtask

  // Raw 8192-point unloads through the shared port

  localparam int unsigned RAW_8192_BEATS = 4100;
  // Unload U of a raw 8192-point frame beside channels of 8192 points, histogram share off
  localparam int unsigned RAW_8192_CHARGE = 6696;
  // Stages 2 to 7 of an 8192-point frame at the engine's stage gap of 8 cycles
  localparam int unsigned STAGES_2_TO_7 = 6 * (1024 + 8);
  // Share of the port below which the captures did not compete
  localparam int unsigned CAP_SHARE_MIN_PCT = 25;

  int unsigned unload_cycles[3][NUM_SRC];
  int unsigned row_cycles   [3][NUM_SRC];
  int unsigned first_at_r   [3][NUM_SRC];
  int unsigned cap_beats_at [3][NUM_SRC];

  // Send one record at a beat a cycle whenever the queue takes it, and count the cycles from
  // its first beat taken to its last, and to the first beat of its last row of eight bins
  task automatic send_unload(int s, int unsigned ch, int unsigned beats, int unsigned round);
    int unsigned id, first_at;
    id = next_id++;
    for (int b = 0; b < int'(beats); b++) begin
      @(negedge clk);
      rec_valid[s] = 1'b1;
      rec[s].ch    = CH_W'(ch);
      rec[s].beats = REC_BEATS_W'(beats);
      rec[s].first = (b == 0);
      rec[s].last  = (b == int'(beats) - 1);
      rec[s].data  = beat_data(id, ch, b);
      #1;
      while (!rec_ready[s]) begin
        @(negedge clk);
        #1;
      end
      @(posedge clk);
      if (b == 0) begin
        first_at = cycle;
        first_at_r[round][s] = cycle;
        cap_beats_at[round][s] = u_caps.n_beats;
      end
      if (b == int'(beats) - 8) row_cycles[round][s] = cycle - first_at + 1;
    end
    unload_cycles[round][s] = cycle - first_at + 1;
    cap_beats_at[round][s]  = u_caps.n_beats - cap_beats_at[round][s];
    @(negedge clk);
    rec_valid[s] = 1'b0;
  endtask

  // Unload two raw 8192-point records at once, one per pipeline, while captures keep the
  // third source busy, then each pipeline's next one after the stages of its next frame
  task automatic port_share();
    int unsigned worst, sources_done;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    b_delay_max = 0;
    err_pct = 0;
    cons_pct = 100;
    u_caps.start_pct = 100;
    u_caps.avail_pct = 100;
    u_caps.stop_plans = 1'b0;
    sources_done = 0;
    $display("port share: raw 8192-point records on both pipelines beside captures");
    fork
      u_caps.run(1 << 20);
      for (int s = 0; s < NUM_SRC; s++) begin
        fork
          automatic int src = s;
          begin
            send_unload(src, src, RAW_8192_BEATS, 0);
            repeat (STAGES_2_TO_7) @(posedge clk);
            send_unload(src, src, RAW_8192_BEATS, 1);
            sources_done++;
            if (sources_done == NUM_SRC) u_caps.stop_plans = 1'b1;
          end
        join_none
      end
    join
    drain();

    // Report each unload and check it against the charge
    worst = 0;
    for (int round = 0; round < 2; round++) begin
      for (int s = 0; s < NUM_SRC; s++) begin
        int unsigned share_pct;
        share_pct = 100 * cap_beats_at[round][s] / unload_cycles[round][s];
        $display(
            "port share: %s unload on pipeline %0d took %0d cycles, captures took %0d%% of them",
            (round == 0) ? "first" : "second", s, unload_cycles[round][s], share_pct);
        if (share_pct < CAP_SHARE_MIN_PCT)
          fail($sformatf("captures took only %0d%% of the port", share_pct));
        if (unload_cycles[round][s] > worst) worst = unload_cycles[round][s];
      end
    end
    if (n_raw_8192 != 2 * NUM_SRC)
      fail($sformatf("%0d raw 8192-point records published, expected %0d", n_raw_8192, 2 * NUM_SRC
           ));
    if (n_published != n_accepted)
      fail($sformatf("%0d records published, %0d accepted", n_published, n_accepted));
    if (exp_mem.size() != 0) fail($sformatf("%0d expected beats never published", exp_mem.size()));
    if (u_caps.n_done != u_caps.n_started)
      fail($sformatf("%0d captures done of %0d started", u_caps.n_done, u_caps.n_started));
    errors += u_caps.errors;
    $display("port share: %0d captures of %0d beats written beside the records", u_caps.n_done,
             u_caps.n_beats);
    $display(
        "RESULT dma_raw8192_unload %0d cycles from first to last beat taken (target at most %0d)",
        worst, RAW_8192_CHARGE);
    if (worst > RAW_8192_CHARGE)
      fail($sformatf("raw 8192-point unload of %0d cycles above the charge", worst));
    if (errors == 0) $display("TEST PASSED dma port share: %0d records checked", n_published);
    else $display("TEST FAILED dma port share: %0d errors", errors);
  endtask

  // Stages 2 to 6 of a 4096-point frame at the engine's stage gap
  localparam int unsigned STAGES_2_TO_6 = 5 * (512 + 8);
  localparam int unsigned RAW_4096_BEATS = 2052;
  int unsigned held_cycles;
  int unsigned n_flagged_pubs;


  int unsigned hold_lag = 800;


  // Queue 0 takes a raw 8192-point record, then a short record of channel 5 and, after the
  // stages of a 4096-point frame, a raw 4096-point record, as engine 0 would unload them.
  // Queue 1 takes a raw 8192-point record that starts later and then the older record of
  // channel 5, so queue 0's record of channel 5 is ready to complete while the older one still
  // sits behind queue 1's tail. A second pass sends channel 6 instead of 5.
  task automatic hold_pass(int unsigned pass, output int unsigned unload, output int unsigned span,
                           output int unsigned held);
    bit older_sent;
    older_sent = 1'b0;
    u_caps.stop_plans = 1'b0;
    // Count the cycles in which queue 0's last burst is kept back
    fork
      forever begin
        @(posedge clk);
        if (dut.cand_valid[0] && dut.cand_last[0] && !dut.eligible[0]) held_cycles++;
      end
    join_none
    fork
      u_caps.run(1 << 20);
      begin
        repeat (hold_lag) @(posedge clk);
        send_unload(1, 1, RAW_8192_BEATS, 0);
        send_unload(1, 5, 5, 1);
        older_sent = 1'b1;
      end
      begin
        send_unload(0, 0, RAW_8192_BEATS, 0);
        wait (older_sent);
        held_cycles = 0;
        send_unload(0, (pass == 0) ? 5 : 6, 5, 1);
        repeat (STAGES_2_TO_6) @(posedge clk);
        send_unload(0, 0, RAW_4096_BEATS, 2);
        u_caps.stop_plans = 1'b1;
        held = held_cycles;
      end
    join
    disable fork;
    drain();
    unload = row_cycles[2][0];
    span   = first_at_r[2][0] + row_cycles[2][0] - first_at_r[0][0];
    $display(
        "port hold: pass %0d, channel %0d, queue 0 waited %0d cycles, raw 4096-point unload %0d cycles to its last row, %0d cycles from the raw 8192-point unload",
        pass, (pass == 0) ? 5 : 6, held, unload, span);
  endtask


  // Reorder window: queue 1 fills with short records of channel 3 and then takes a record of
  // channel 4, and queue 0 takes 300 younger records of channel 4 behind it. Queue 0 completes
  // them while the older one waits, until the 256th must wait for the window.
  localparam int unsigned WINDOW_RECORDS = 300;

  int unsigned window_waited;

  task automatic window_pass(output int unsigned waited, output int unsigned flagged);
    int unsigned flagged_before, short_sent;
    bit older_sent;
    older_sent = 1'b0;
    window_waited = 0;
    flagged_before = n_flagged_pubs;
    // Keep the port busy with captures, so that queue 1 fills
    u_caps.full_share = 1'b1;
    u_caps.stop_plans = 1'b0;
    fork
      u_caps.run(1 << 20);
    join_none
    fork
      forever begin
        @(posedge clk);
        if (dut.cand_valid[0] && dut.cand_last[0] && !dut.eligible[0]) window_waited++;
      end
    join_none
    fork
      begin
        short_sent = 0;
        while ((fifo_free[1] > 8 || short_sent < 400) && short_sent < 2000) begin
          send_unload(1, 3, 5, 0);
          short_sent++;
        end
        if (fifo_free[1] > 8) fail("queue 1 did not fill with short records");
        send_unload(1, 4, 5, 0);
        older_sent = 1'b1;
      end
      begin
        wait (older_sent);
        for (int i = 0; i < int'(WINDOW_RECORDS); i++) send_unload(0, 4, 5, 1);
        u_caps.stop_plans = 1'b1;
      end
    join
    drain();
    disable fork;
    waited  = window_waited;
    flagged = n_flagged_pubs - flagged_before;
    $display(
        "port hold: window pass, %0d short records ahead in queue 1, queue 0 waited %0d cycles for the window, %0d records published from it",
        short_sent, waited, flagged);
  endtask

  task automatic port_hold();
    int unsigned unload[2], span[2], held[2], flagged[2], window_wait, window_flagged;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    b_delay_max = 0;
    err_pct = 0;
    cons_pct = 100;
    u_caps.start_pct = 100;
    u_caps.avail_pct = 100;
    void'($value$plusargs("hold_lag=%d", hold_lag));
    $display("port hold: queue 1 starts %0d cycles after queue 0", hold_lag);
    for (int pass = 0; pass < 2; pass++) begin
      int unsigned flagged_before;
      flagged_before = n_flagged_pubs;
      hold_pass(pass, unload[pass], span[pass], held[pass]);
      flagged[pass] = n_flagged_pubs - flagged_before;
    end
    window_pass(window_wait, window_flagged);
    if (window_wait == 0) fail("no header waited for the reorder window");
    if (window_flagged < 255)
      fail($sformatf("only %0d records were published from the window", window_flagged));

    // Check that no pass waited: queue 0's record of channel 5 issues its header ahead of the
    // older one in queue 1, completes first and is published after it from the window
    if (held[0] != 0 || held[1] != 0)
      fail($sformatf("queue 0 kept a header back for %0d and %0d cycles", held[0], held[1]));
    if (flagged[0] == 0) fail("the record of channel 5 did not complete ahead of the older one");
    if (flagged[1] != 0) fail("a record completed ahead of an older one without a reason");
    for (int c = 0; c < NUM_CH; c++)
      if (n_drop_evt[c] != 0) fail($sformatf("ch %0d dropped %0d records", c, n_drop_evt[c]));
    if (unload[0] > unload[1])
      fail($sformatf(
           "raw 4096-point unload of %0d cycles after the record of channel 5, %0d without",
           unload[0],
           unload[1]
           ));
    if (n_published != n_accepted)
      fail($sformatf("%0d records published, %0d accepted", n_published, n_accepted));
    if (exp_mem.size() != 0) fail($sformatf("%0d expected beats never published", exp_mem.size()));
    if (u_caps.n_done != u_caps.n_started)
      fail($sformatf("%0d captures done of %0d started", u_caps.n_done, u_caps.n_started));
    errors += u_caps.errors;
    $display(
        "RESULT dma_raw4096_unload_held %0d cycles to the last row behind the record of channel 5 (target at most %0d, the pass without it)",
        unload[0], unload[1]);
    $display("RESULT dma_hold_cycles %0d cycles for which a header was kept back (target 0)",
             held[0] + held[1]);
    $display(
        "RESULT dma_window_wait %0d cycles for which a header waited for the reorder window with 300 records of its channel ahead of the older one (no target)",
        window_wait);
    if (errors == 0) $display("TEST PASSED dma port hold: %0d records checked", n_published);
    else $display("TEST FAILED dma port hold: %0d errors", errors);
  endtask


  `include "dv/units/dma/tb_dma_hist.svh"


  // Histogram records: alone, beside records and captures with stalls and errors, and
  // against saturated record queues and captures for the share

  localparam int unsigned SHARE_CYCLES = 60000;

  task automatic hist_phase(string name, int unsigned records, int unsigned hist_records,
                            bit with_others);
    n_records = records;
    sent[0] = 0;
    sent[1] = 0;
    hist_sent = 0;
    hist_n_records = hist_records;
    stop_sources = 1'b0;
    hist_stop = 1'b0;
    $display(
        "phase %s: %0d histogram records, %0d records per source, %0d captures, AW %0d%% W %0d%% ready, B delay <= %0d, %0d%% errors",
        name, hist_records, with_others ? records : 0, with_others ? n_caps : 0, aw_ready_pct,
        w_ready_pct, b_delay_max, err_pct);
    if (with_others) begin
      fork
        run_source(0);
        run_source(1);
        u_caps.run(n_caps);
        run_hist();
      join
    end else begin
      run_hist();
    end
    cons_pct = 100;
    hist_cons_pml = 1000;
    hist_stall_low = 1'b0;
    drain();
    $display("phase %s: done at cycle %0d, %0d histogram records published, %0d done pulses", name,
             cycle, hist_published, hist_done_pulses);
  endtask

  bit hist_busy_check;


  // Reset with histogram records in flight: nothing offered or pulsed in reset, every index
  // at 0 after it, and a first beat offered in the first cycle after it taken
  task automatic hist_reset_phase();
    int unsigned taken_first;
    hist_sent = 0;
    hist_n_records = 1 << 20;
    hist_stop = 1'b0;
    hist_gap_pct = 0;
    aw_ready_pct = 60;
    w_ready_pct = 60;
    b_delay_max = 20;
    err_pct = 0;
    // Reset once a record is in flight and its beats are being taken
    fork
      run_hist();
      begin
        repeat (3000) @(posedge clk);
        do @(posedge clk); while (hist_in_flight() == 0 || !hist_valid);
      end
    join_any
    disable fork;
    @(negedge clk);
    $display("reset: at cycle %0d with %0d histogram records in flight", cycle, hist_in_flight());
    if (hist_in_flight() == 0) fail("the histogram reset found no record in flight");
    rst_n = 1'b0;
    hist_valid = 1'b1;
    hist.ch = 3'd2;
    hist.beats = REC_BEATS_W'(20);
    hist.first = 1'b1;
    hist.last = 1'b0;
    hist.data = hist_beat_data(hist_next_id, 2, 0);
    for (int i = 0; i < 6; i++) begin
      #1;
      if (i > 0 && hist_ready) fail($sformatf("histogram ready high in reset cycle %0d", i));
      @(posedge clk);
      #1;
      if (i > 1 && (hist_done != '0 || hist_evt != '0 || hist_prod_idx != '0))
        fail($sformatf("histogram outputs active in reset cycle %0d", i));
    end
    // Forget what the models expected of the abandoned records
    for (int c = 0; c < NUM_CH; c++) hist_accepted -= hist_pending[c].size();
    hist_reset_model();
    exp_mem.delete();
    exp_written.delete();
    exp_acked.delete();
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #1;
    taken_first = hist_ready;
    @(posedge clk);
    @(negedge clk);
    hist_valid = 1'b0;
    if (!taken_first) fail("histogram beat not taken in the first cycle after the reset");
    // Send the rest of that record, then a short phase
    for (int b = 1; b < 20; b++) begin
      @(negedge clk);
      hist_valid = 1'b1;
      hist.first = 1'b0;
      hist.last  = (b == 19);
      hist.data  = hist_beat_data(hist_next_id, 2, b);
      #1;
      while (!hist_ready) begin
        @(negedge clk);
        #1;
      end
      @(posedge clk);
    end
    @(negedge clk);
    hist_valid = 1'b0;
    hist_next_id++;
    hist_phase("histogram after reset", 0, 40, 1'b0);
    if (hist_published != hist_accepted)
      fail($sformatf(
           "%0d histogram records published after the reset, %0d accepted",
           hist_published,
           hist_accepted
           ));
  endtask

  task automatic hist_test();
    int unsigned drops, bigs, outside, share_x100;
    u_caps.no_top = 1'b1;
    configure_hist(1'b0);
    hist_reset_model();
    ch_reset <= '1;
    @(posedge clk);
    ch_reset <= '0;
    repeat (4) @(posedge clk);

    // Histogram records alone, quick memory, small rings
    aw_ready_pct = 100;
    w_ready_pct = 100;
    b_delay_max = 0;
    err_pct = 0;
    cons_pct = 100;
    hist_cons_pml = 300;
    hist_gap_pct = 10;
    hist_ch_lo = 0;
    hist_ch_hi = NUM_CH - 1;
    hist_busy_check = 1'b1;
    hist_phase("histogram alone", 0, 150, 1'b0);
    hist_busy_check = 1'b0;

    // Beside records and captures, with stalls, error responses and a slow consumer
    aw_ready_pct = 50;
    w_ready_pct = 60;
    b_delay_max = 40;
    err_pct = 8;
    cons_pct = 20;
    hist_cons_pml = 100;
    hist_stall_low = 1'b1;
    hist_gap_pct = 20;
    n_caps = 20;
    u_caps.start_pct = 2;
    u_caps.avail_pct = 70;
    hist_phase("histogram with records", 80, 200, 1'b1);

    // Restart every histogram ring from slot 0
    for (int c = 0; c < NUM_CH; c++) hist_resv_model[c] = 0;
    ch_reset <= '1;
    @(posedge clk);
    ch_reset <= '0;
    repeat (2) @(posedge clk);
    for (int c = 0; c < NUM_CH; c++)
      if (hist_prod_idx[c] != 0)
        fail($sformatf(
             "ch %0d histogram producer index %0d after the channel reset", c, hist_prod_idx[c]));

    // Counts of the first two phases
    drops = 0;
    bigs = 0;
    outside = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (hist_drop_evt[c] != hist_drop_model[c])
        fail($sformatf(
             "ch %0d histogram drops %0d, expected %0d", c, hist_drop_evt[c], hist_drop_model[c]));
      if (n_cfgerr_evt[c] != n_big_model[c] + hist_big_model[c] + hist_outside[c] +
          u_caps.n_cfgerr_model[c])
        fail($sformatf(
             "ch %0d cfg errors %0d, expected %0d oversized records, %0d oversized histogram records, %0d bursts outside the histogram ring and %0d capture bursts",
             c,
             n_cfgerr_evt[c],
             n_big_model[c],
             hist_big_model[c],
             hist_outside[c],
             u_caps.n_cfgerr_model[c]
             ));
      if (n_axierr_evt[c] != n_axierr_model[c])
        fail($sformatf("ch %0d AXI errors %0d, expected %0d", c, n_axierr_evt[c], n_axierr_model[c]
             ));
      drops += hist_drop_model[c];
      bigs += hist_big_model[c];
      outside += hist_outside[c];
    end
    if (hist_published != hist_accepted)
      fail($sformatf("%0d histogram records published, %0d accepted", hist_published, hist_accepted
           ));
    if (hist_done_pulses != hist_accepted + drops + bigs)
      fail($sformatf(
           "%0d done pulses for %0d published, %0d dropped and %0d oversized records",
           hist_done_pulses,
           hist_accepted,
           drops,
           bigs
           ));
    if (drops == 0) fail("no histogram record was dropped on a full ring");
    if (bigs == 0) fail("no oversized histogram record was exercised");
    if (outside == 0) fail("no histogram burst fell outside its ring");
    if (hist_page_cuts == 0) fail("no histogram burst was cut at a 4 KB boundary");
    if (hist_max_beats != 4100) fail("no histogram record of 4,100 beats was sent");
    if (hist_n_empty == 0) fail("no histogram record without payload was kept");
    if (n_hist_axierr == 0) fail("no error response to a histogram burst");
    $display(
        "histogram: %0d published, %0d without payload, %0d dropped on a full ring, %0d oversized, %0d bursts outside the ring, %0d cut at 4 KB, %0d error responses",
        hist_published, hist_n_empty, drops, bigs, outside, hist_page_cuts, n_hist_axierr);

    // Reset in mid-traffic
    hist_published = 0;
    hist_accepted  = 0;
    hist_reset_phase();

    // Share: queues streaming raw 8192-point records, captures at their full share and
    // histogram records back to back
    aw_ready_pct = 100;
    w_ready_pct = 100;
    b_delay_max = 0;
    err_pct = 0;
    cons_pct = 100;
    hist_cons_pml = 1000;
    hist_gap_pct = 0;
    configure_hist(1'b1);
    scfg[0].slot_count = RING_IDX_W'(8);
    scfg[1].slot_count = RING_IDX_W'(8);
    for (int c = 0; c < NUM_CH; c++) begin
      resv_model[c] = 0;
      hist_resv_model[c] = 0;
    end
    repeat (4) @(posedge clk);
    ch_reset <= '1;
    @(posedge clk);
    ch_reset <= '0;
    repeat (2) @(posedge clk);
    u_caps.full_share = 1'b1;
    u_caps.start_pct = 100;
    u_caps.avail_pct = 100;
    u_caps.stop_plans = 1'b0;
    stop_stream = 1'b0;
    hist_stop = 1'b0;
    hist_sent = 0;
    hist_n_records = 1 << 20;
    hist_ch_lo = 0;
    hist_ch_hi = NUM_CH - 1;
    $display(
        "phase share: raw 8192-point records on both queues, captures at their full share, histogram records back to back");
    fork
      u_caps.run(1 << 20);
      while (!stop_stream) send_unload(0, 0, 4100, 0);
      while (!stop_stream) send_unload(1, 1, 4100, 0);
      run_hist();
      begin
        repeat (2000) @(posedge clk);
        share_count = 1'b1;
        repeat (SHARE_CYCLES) @(posedge clk);
        share_count = 1'b0;
        stop_stream = 1'b1;
        u_caps.stop_plans = 1'b1;
        hist_stop = 1'b1;
      end
    join
    drain();
    if (n_published != n_accepted)
      fail($sformatf("%0d records published, %0d accepted", n_published, n_accepted));
    if (hist_published != hist_accepted)
      fail($sformatf("%0d histogram records published, %0d accepted", hist_published, hist_accepted
           ));
    if (exp_mem.size() != 0) fail($sformatf("%0d expected beats never published", exp_mem.size()));
    if (u_caps.n_done != u_caps.n_started)
      fail($sformatf("%0d captures done of %0d started", u_caps.n_done, u_caps.n_started));
    errors += u_caps.errors;
    share_x100 = 100 * share_closed / share_hist_grants;
    $display(
        "share: %0d histogram grants, %0d others (%0d of them while a histogram burst waited), longest run of others while it waited %0d",
        share_hist_grants, share_other_grants, share_contended, share_run_max);
    $display(
        "RESULT dma_hist_share_run %0d grants of other sources in a row while a histogram burst waited (target at most %0d)",
        share_run_max, HIST_SHARE);
    $display(
        "RESULT dma_hist_share %0d.%02d other grants while a histogram burst waited, on average before its grant (target at most %0d, one grant in %0d)",
        share_x100 / 100, share_x100 % 100, HIST_SHARE, HIST_SHARE + 1);
    if (share_run_max > HIST_SHARE)
      fail($sformatf("%0d other grants in a row while a histogram burst waited", share_run_max));
    if (share_closed > share_hist_grants * HIST_SHARE)
      fail("histogram records took less than one grant in 17 while they waited");
    if (share_contended < share_other_grants * 9 / 10)
      fail($sformatf(
           "a histogram burst waited at only %0d of %0d other grants",
           share_contended,
           share_other_grants
           ));
    if (errors == 0)
      $display(
          "TEST PASSED dma histogram: %0d histogram records and %0d records checked",
          hist_published,
          n_published
      );
    else $display("TEST FAILED dma histogram: %0d errors", errors);
  endtask

  // Worst raw unloads: queue 0 full of raw 64-point records, queue 1 streaming raw
  // 8192-point records and the captures taking their full third of the port

  // Charged unload U of a raw frame by smallest counted N (first index) and N, and the part of
  // it that covers a trace frame's wait for room after it, with the histogram share off and on,
  // as printed by dv/units/dma/raw_unload.py --sv
  localparam int unsigned RAW_UNLOAD_OFF[6:13][6:13] = '{
      '{343, 457, 717, 1165, 2142, 3831, 7482, 10302},
      '{0, 327, 528, 859, 1601, 2820, 5531, 8350},
      '{0, 0, 479, 772, 1438, 2505, 4912, 7732},
      '{0, 0, 0, 646, 1254, 2206, 4381, 7201},
      '{0, 0, 0, 0, 1154, 2011, 3998, 6818},
      '{0, 0, 0, 0, 0, 1968, 3911, 6731},
      '{0, 0, 0, 0, 0, 0, 3888, 6708},
      '{0, 0, 0, 0, 0, 0, 0, 6696}
  };
  localparam int unsigned TRACE_WAIT_OFF[6:13] = '{156, 85, 74, 6, 0, 0, 0, 0};
  localparam int unsigned RAW_UNLOAD_ON[6:13][6:13] = '{
      '{688, 832, 1152, 1719, 2933, 5098, 9700, 12929},
      '{0, 415, 645, 1032, 1887, 3333, 6496, 9725},
      '{0, 0, 578, 914, 1665, 2904, 5653, 8882},
      '{0, 0, 0, 774, 1448, 2532, 4972, 8201},
      '{0, 0, 0, 0, 1290, 2262, 4477, 7706},
      '{0, 0, 0, 0, 0, 2196, 4346, 7575},
      '{0, 0, 0, 0, 0, 0, 4320, 7549},
      '{0, 0, 0, 0, 0, 0, 0, 7536}
  };
  localparam int unsigned TRACE_WAIT_ON[6:13] = '{450, 123, 108, 46, 0, 0, 0, 0};

  localparam int unsigned CHAIN_CH = 0;
  localparam int unsigned MEASURE_CH = 1;
  localparam int unsigned STREAM_CH = 2;
  localparam int unsigned TRACE_CH = 3;
  // 64-point trace of 64 points: 12 beats, and the engine's time between its unloads (stages
  // 2 and 3, eight rows and the detector's turn-around)
  localparam int unsigned TRACE64_BEATS = 12;
  localparam int unsigned TRACE64_GAP = 2 * (8 + 8) + 8 + 24;
  localparam int unsigned TRACE64_RUN = 1000;

  bit chain_share;
  bit trace_only;
  bit stop_stream;

  function automatic int unsigned stages_of_n(int unsigned log2n);
    return (log2n + 1) / 2;
  endfunction

  // Rings of the chain test, each based at a multiple of its slot size up to 4 KB as the
  // registers require: raw 64-point and 64-point trace records in 4 KB slots, which cross no
  // page, raw records of every N in 128 KB slots, raw 8192-point records on queue 1
  task automatic configure_chain();
    scfg[CHAIN_CH].ring_base = 32'h1000_0000 + 32'd4096 * ($urandom % 16);
    scfg[CHAIN_CH].slot_log2 = SLOT_LOG2_W'(12);
    scfg[CHAIN_CH].slot_count = RING_IDX_W'(1000);
    scfg[MEASURE_CH].ring_base = 32'h1100_0000 + 32'd4096 * ($urandom % 16);
    scfg[MEASURE_CH].slot_log2 = SLOT_LOG2_W'(17);
    scfg[MEASURE_CH].slot_count = RING_IDX_W'(100);
    scfg[TRACE_CH].ring_base = 32'h1300_0000 + 32'd4096 * ($urandom % 16);
    scfg[TRACE_CH].slot_log2 = SLOT_LOG2_W'(12);
    scfg[TRACE_CH].slot_count = RING_IDX_W'(1000);
    scfg[STREAM_CH].ring_base = 32'h1200_0000;
    scfg[STREAM_CH].slot_log2 = SLOT_LOG2_W'(17);
    scfg[STREAM_CH].slot_count = RING_IDX_W'(6);
  endtask

  // Offer a record at a beat a cycle and count from the offer of its first beat, as the engine
  // offers its first row, to the take of the first beat of its last row
  task automatic send_from_offer(int s, int unsigned ch, int unsigned beats,
                                 output int unsigned to_row, output int unsigned to_last);
    int unsigned id, offered_at;
    id = next_id++;
    offered_at = 0;
    for (int b = 0; b < int'(beats); b++) begin
      @(negedge clk);
      rec_valid[s] = 1'b1;
      rec[s].ch    = CH_W'(ch);
      rec[s].beats = REC_BEATS_W'(beats);
      rec[s].first = (b == 0);
      rec[s].last  = (b == int'(beats) - 1);
      rec[s].data  = beat_data(id, ch, b);
      if (b == 0) offered_at = cycle;
      #1;
      while (!rec_ready[s]) begin
        @(negedge clk);
        #1;
      end
      @(posedge clk);
      if (b == int'(beats) - 8) to_row = cycle - offered_at + 1;
    end
    to_last = cycle - offered_at + 1;
    @(negedge clk);
    rec_valid[s] = 1'b0;
  endtask

  // Fill queue 0 with a chain of raw frames until it is full at the end of an unload and holds
  // no record of the other channel
  task automatic fill_chain(int unsigned ch, int unsigned beats, int unsigned gap,
                            int unsigned other_ch);
    int unsigned full_ends, unused, took;
    full_ends = 0;
    while (full_ends < 3) begin
      send_from_offer(0, ch, beats, unused, took);
      if (took > beats && pending[other_ch].size() == 0) full_ends++;
      else full_ends = 0;
      repeat (gap) @(posedge clk);
    end
  endtask

  // Measure a raw frame of 2^log2n points and a trace frame's wait for room behind a queue that
  // was full of raw frames of 2^log2m points, for each phase
  task automatic chain_sweep(int unsigned log2m, int unsigned log2n, int unsigned phases[],
                             output int unsigned raw_worst, output int unsigned trace_worst);
    int unsigned n, m, gap, gap_m, fill_ch, other_ch, unload, unused, wait_start;
    n = 1 << log2n;
    m = 1 << log2m;
    gap = (stages_of_n(log2n) - 1) * (n / 8 + 8);
    gap_m = (stages_of_n(log2m) - 1) * (m / 8 + 8);
    fill_ch = (log2m == 6) ? CHAIN_CH : MEASURE_CH;
    other_ch = (log2m == 6) ? MEASURE_CH : CHAIN_CH;
    raw_worst = 0;
    trace_worst = 0;
    foreach (phases[i]) begin
      // Raw frame: its stages 2 to S after the last full unload, then its unload
      fill_chain(fill_ch, m / 2 + 4, gap_m, other_ch);
      repeat (gap + phases[i] - gap_m) @(posedge clk);
      send_from_offer(0, MEASURE_CH, n / 2 + 4, unload, unused);
      if (unload > raw_worst) raw_worst = unload;
      // Trace frame of P = N points: its stages, then the wait for room for P/8 + 4 beats
      fill_chain(fill_ch, m / 2 + 4, gap_m, other_ch);
      repeat (gap + phases[i] - gap_m) @(posedge clk);
      wait_start = cycle;
      while (int'(fifo_free[0]) < int'(((n > 4096) ? 4096 : n) / 8 + 4)) @(posedge clk);
      if (cycle - wait_start > trace_worst) trace_worst = cycle - wait_start;
    end
  endtask

  // Fill queue 0 with 64-point trace records, each sent once the queue has room for it as the
  // detector does, until it is full after three records in a row; then measure a further
  // trace frame's wait for room and a raw 4096-point unload behind such a queue
  // Fill queue 0 with 64-point trace records at the engine's pace, until the queue has been
  // found full three times in a row or TRACE64_RUN records are sent, then measure the wait for
  // room of the next one and, in a second pass, the unload of a raw 4096-point record behind them
  task automatic trace_chain(output int unsigned trace_wait, output int unsigned raw_unload,
                             output int unsigned free_min);
    int unsigned full_ends, unused, took, wait_start, sent_now;
    free_min = int'(fifo_free[0]);
    for (int k = 0; k < 2; k++) begin
      full_ends = 0;
      sent_now  = 0;
      while (full_ends < 3 && sent_now < TRACE64_RUN) begin
        repeat (TRACE64_GAP) @(posedge clk);
        while (int'(fifo_free[0]) < int'(TRACE64_BEATS)) @(posedge clk);
        send_from_offer(0, TRACE_CH, TRACE64_BEATS, unused, took);
        sent_now++;
        if (int'(fifo_free[0]) < int'(free_min)) free_min = int'(fifo_free[0]);
        if (int'(fifo_free[0]) < int'(TRACE64_BEATS) && pending[MEASURE_CH].size() == 0)
          full_ends++;
        else full_ends = 0;
      end
      if (k == 0) begin
        repeat (TRACE64_GAP) @(posedge clk);
        wait_start = cycle;
        while (int'(fifo_free[0]) < int'(TRACE64_BEATS)) @(posedge clk);
        trace_wait = cycle - wait_start;
      end else begin
        repeat (5 * (512 + 8)) @(posedge clk);
        send_from_offer(0, MEASURE_CH, 2052, raw_unload, unused);
      end
    end
  endtask

  task automatic port_chain();
    int unsigned phases_full[10] = '{0, 3, 7, 11, 16, 19, 23, 30, 37, 45};
    int unsigned phases_self[ 3] = '{0, 11, 30};
    int unsigned raw_worst[2][6:13], trace_worst[2][6:13];
    int unsigned trace64_wait, raw4096_behind_trace, trace64_free_min;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    b_delay_max = 0;
    err_pct = 0;
    cons_pct = 100;
    u_caps.start_pct = 100;
    u_caps.avail_pct = 100;
    u_caps.full_share = 1'b1;
    u_caps.stop_plans = 1'b0;
    stop_stream = 1'b0;
    hist_stop = !chain_share;
    hist_sent = 0;
    hist_n_records = 1 << 20;
    hist_gap_pct = 0;
    hist_ch_lo = 0;
    hist_ch_hi = NUM_CH - 1;
    $display("port chain: queue 1 streaming raw 8192-point records, captures at their full share%s",
             chain_share ? ", histogram records back to back" : "");
    fork
      u_caps.run(1 << 20);
      while (!stop_stream) send_unload(1, STREAM_CH, 4100, 0);
      run_hist();
      begin
        // Behind a queue full of raw 64-point records, the costliest content per beat
        for (int log2n = 6; log2n <= 13 && !trace_only; log2n++) begin
          chain_sweep(6, log2n, phases_full, raw_worst[0][log2n], trace_worst[0][log2n]);
          $display(
              "port chain: N = %0d behind raw 64-point records, raw unload %0d cycles to the last row, trace wait for room %0d cycles",
              1 << log2n, raw_worst[0][log2n], trace_worst[0][log2n]);
        end
        // Behind a queue full of raw records of the same N
        for (int log2n = 7; log2n <= 13 && !trace_only; log2n++) begin
          chain_sweep(log2n, log2n, phases_self, raw_worst[1][log2n], trace_worst[1][log2n]);
          $display(
              "port chain: N = %0d behind records of its own size, raw unload %0d cycles to the last row, trace wait for room %0d cycles",
              1 << log2n, raw_worst[1][log2n], trace_worst[1][log2n]);
        end
        // Behind a queue of 64-point trace records, the worst case before the ring base rule
        if (trace_only) begin
          trace_chain(trace64_wait, raw4096_behind_trace, trace64_free_min);
          $display(
              "port chain: behind 64-point trace records, %0d beats free at the least, trace wait for room %0d cycles, raw 4096-point unload %0d cycles to the last row",
              trace64_free_min, trace64_wait, raw4096_behind_trace);
        end
        stop_stream = 1'b1;
        u_caps.stop_plans = 1'b1;
        hist_stop = 1'b1;
      end
    join
    drain();
    if (trace_only) begin
      $display(
          "RESULT dma_trace64_wait_behind_traces%s %0d cycles for room behind 64-point trace records (no target)",
          chain_share ? "_share" : "", trace64_wait);
      $display(
          "RESULT dma_raw4096_unload_behind_traces%s %0d cycles to the last row behind 64-point trace records (target at most %0d)",
          chain_share ? "_share" : "", raw4096_behind_trace,
          chain_share ? RAW_UNLOAD_ON[6][12] : RAW_UNLOAD_OFF[6][12]);
      if (raw4096_behind_trace > (chain_share ? RAW_UNLOAD_ON[6][12] : RAW_UNLOAD_OFF[6][12]))
        fail($sformatf("raw 4096-point unload of %0d cycles behind 64-point trace records",
                       raw4096_behind_trace));
    end
    if (chain_share && hist_published == 0)
      fail("no histogram record was written beside the unloads");
    if (n_published != n_accepted)
      fail($sformatf("%0d records published, %0d accepted", n_published, n_accepted));
    if (exp_mem.size() != 0) fail($sformatf("%0d expected beats never published", exp_mem.size()));
    if (u_caps.n_done != u_caps.n_started)
      fail($sformatf("%0d captures done of %0d started", u_caps.n_done, u_caps.n_started));
    errors += u_caps.errors;
    for (int c = 0; c < NUM_CH; c++)
      if (n_drop_evt[c] != 0) fail($sformatf("ch %0d dropped %0d records", c, n_drop_evt[c]));

    // Check each unload against the charge less the trace follower's part, and each trace wait
    // against that part
    for (int k = 0; k < 2 && !trace_only; k++) begin
      for (int log2n = 6 + k; log2n <= 13; log2n++) begin
        int unsigned log2m, charge, follower;
        log2m = (k == 0) ? 6 : log2n;
        charge = chain_share ? RAW_UNLOAD_ON[log2m][log2n] : RAW_UNLOAD_OFF[log2m][log2n];
        follower = chain_share ? TRACE_WAIT_ON[log2m] : TRACE_WAIT_OFF[log2m];
        $display(
            "RESULT dma_raw%0d_unload_min%0d%s %0d cycles to the last row behind a full queue (target at most %0d, the unload %0d less its trace-wait part)",
            1 << log2n, 1 << log2m, chain_share ? "_share" : "", raw_worst[k][log2n],
            charge - follower, charge);
        $display(
            "RESULT dma_trace%0d_wait_min%0d%s %0d cycles for room behind a full queue (target at most %0d)",
            1 << log2n, 1 << log2m, chain_share ? "_share" : "", trace_worst[k][log2n], follower);
        if (raw_worst[k][log2n] > charge - follower)
          fail($sformatf(
               "raw %0d-point unload of %0d cycles beside %0d points above %0d",
               1 << log2n,
               raw_worst[k][log2n],
               1 << log2m,
               charge - follower
               ));
        if (trace_worst[k][log2n] > follower)
          fail($sformatf(
               "trace %0d-point wait of %0d cycles beside %0d points above %0d",
               1 << log2n,
               trace_worst[k][log2n],
               1 << log2m,
               follower
               ));
      end
    end
    if (errors == 0) $display("TEST PASSED dma port chain: %0d records checked", n_published);
    else $display("TEST FAILED dma port chain: %0d errors", errors);
  endtask

  initial begin
    int unsigned drops, bigs, axierrs;
    rst_n = 1'b0;
    ch_reset = '0;
    rec_valid = '0;
    rec = '0;
    hist_scfg = '0;
    hist_valid = 1'b0;
    hist = '0;
    hist_reset_model();
    hist_next_id = 1;
    hist_n_empty = 0;
    hist_cons_pml = 1000;
    hist_stall_low = 1'b0;
    hist_gap_pct = 0;
    share_count = 1'b0;
    share_run = 0;
    share_run_max = 0;
    share_hist_grants = 0;
    share_other_grants = 0;
    share_contended = 0;
    share_closed = 0;
    hist_busy_check = 1'b0;
    n_hist_axierr = 0;
    check_first_cycle = 1'b0;
    n_first_taken = 0;
    n_abandoned_caps = 0;
    bresp = '0;
    busy_ch[0] = -1;
    busy_ch[1] = -1;
    for (int c = 0; c < NUM_CH; c++) begin
      resv_model[c] = 0;
      n_dropped_model[c] = 0;
      n_big_model[c] = 0;
      n_axierr_model[c] = 0;
      n_drop_evt[c] = 0;
      n_cfgerr_evt[c] = 0;
      n_axierr_evt[c] = 0;
      n_done_evt[c] = 0;
    end
    configure();
    if ($test$plusargs("port_chain")) configure_chain();
    // Give the channels of the hold test room for both of their records
    if ($test$plusargs("port_hold")) begin
      for (int c = 0; c < NUM_CH; c++) scfg[c].slot_count = RING_IDX_W'(8);
      scfg[3].slot_count = RING_IDX_W'(1000);
      scfg[4].slot_count = RING_IDX_W'(400);
    end
    if ($test$plusargs("hist_share")) configure_hist(1'b1);
    chain_share = $test$plusargs("hist_share");
    trace_only = $test$plusargs("trace_chain");
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    ch_reset <= '1;
    @(posedge clk);
    ch_reset <= '0;
    @(posedge clk);

    if ($test$plusargs("port_share")) begin
      port_share();
      $finish;
    end
    if ($test$plusargs("port_hold")) begin
      port_hold();
      $finish;
    end
    if ($test$plusargs("port_chain")) begin
      port_chain();
      $finish;
    end
    if ($test$plusargs("hist")) begin
      hist_test();
      $finish;
    end

    aw_ready_pct = 100;
    w_ready_pct = 100;
    b_delay_max = 0;
    err_pct = 0;
    cons_pct = 100;
    n_caps = 12;
    run_phase("open", 60);

    aw_ready_pct = 40;
    w_ready_pct = 60;
    b_delay_max = 40;
    err_pct = 5;
    cons_pct = 3;
    n_caps = 24;
    run_phase("stalls", 150);

    aw_ready_pct = 60;
    w_ready_pct = 60;
    b_delay_max = 20;
    err_pct = 0;
    cons_pct = 10;
    same_start_phase(200);

    // Restart every ring from slot 0
    for (int c = 0; c < NUM_CH; c++) resv_model[c] = 0;
    ch_reset <= '1;
    @(posedge clk);
    ch_reset <= '0;
    repeat (2) @(posedge clk);
    for (int c = 0; c < NUM_CH; c++)
    if (prod_idx[c] != 0) fail($sformatf("ch %0d producer index %0d after reset", c, prod_idx[c]));

    aw_ready_pct = 80;
    w_ready_pct = 30;
    b_delay_max = 100;
    err_pct = 10;
    cons_pct = 20;
    run_phase("slow", 120);

    reset_mid_traffic();
    u_caps.start_pct = 100;
    check_first_cycle = 1'b1;
    aw_ready_pct = 70;
    w_ready_pct = 70;
    b_delay_max = 10;
    err_pct = 5;
    cons_pct = 50;
    n_caps = 10;
    run_phase("after reset", 30);
    if (n_first_taken != 2)
      fail("record and capture beat not both taken in the first cycle after reset");

    drops = 0;
    bigs = 0;
    axierrs = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (n_drop_evt[c] != n_dropped_model[c])
        fail($sformatf("ch %0d record drops %0d, expected %0d", c, n_drop_evt[c], n_dropped_model[c]
             ));
      if (n_cfgerr_evt[c] != n_big_model[c] + hist_big_model[c] + hist_outside[c] +
          u_caps.n_cfgerr_model[c])
        fail($sformatf(
             "ch %0d cfg errors %0d, expected %0d records and %0d capture bursts",
             c,
             n_cfgerr_evt[c],
             n_big_model[c],
             u_caps.n_cfgerr_model[c]
             ));
      if (n_axierr_evt[c] != n_axierr_model[c])
        fail($sformatf("ch %0d AXI errors %0d, expected %0d", c, n_axierr_evt[c], n_axierr_model[c]
             ));
      drops += n_dropped_model[c];
      bigs += n_big_model[c];
      axierrs += n_axierr_model[c];
    end
    if (n_published != n_accepted)
      fail($sformatf("%0d records published, %0d accepted", n_published, n_accepted));
    if (exp_mem.size() != 0) fail($sformatf("%0d expected beats never published", exp_mem.size()));
    if (drops == 0) fail("no full-ring drop was exercised");
    if (bigs == 0) fail("no oversized record was exercised");
    if (axierrs == 0) fail("no error response was exercised");
    if (n_page_splits == 0) fail("no burst was cut at a 4 KB boundary");
    if (n_longer_than_queue == 0) fail("no record longer than the queue was published");
    if (n_raw_8192 == 0) fail("no record of 4,100 beats, a raw 8192-point record, was published");
    if (u_caps.n_done + n_abandoned_caps != u_caps.n_started)
      fail($sformatf(
           "%0d captures done and %0d abandoned of %0d started",
           u_caps.n_done,
           n_abandoned_caps,
           u_caps.n_started
           ));
    if (u_caps.n_outside == 0) fail("no capture burst fell outside its window");
    if (u_caps.n_page_cuts == 0) fail("no capture burst was cut at a 4 KB boundary");
    if (u_caps.n_empty == 0) fail("no capture without payload was exercised");
    if (u_caps.n_top == 0) fail("no capture window ran past the top of the address space");
    if (u_caps.n_refused == 0) fail("no capture beat was offered to a full segment");
    if (u_caps.n_overlap == 0) fail("captures of several channels never overlapped");
    errors += u_caps.errors;
    $display(
        "captures: %0d done, %0d abandoned by the reset, %0d beats, %0d bursts outside the window, %0d cut at 4 KB, %0d without payload, %0d past the top of the address space, %0d beats refused",
        u_caps.n_done, n_abandoned_caps, u_caps.n_beats, u_caps.n_outside, u_caps.n_page_cuts,
        u_caps.n_empty, u_caps.n_top, u_caps.n_refused);
    $display(
        "records: %0d published, %0d dropped on a full ring, %0d oversized, %0d error responses, %0d bursts cut at 4 KB, %0d longer than the queue, %0d of 4,100 beats",
        n_published, drops, bigs, axierrs, n_page_splits, n_longer_than_queue, n_raw_8192);
    $display("RESULT dma_max_outstanding %0d bursts (target at most %0d)", max_outstanding,
             AXI_MAX_OUTSTANDING);
    if (errors == 0)
      $display(
          "TEST PASSED dma: %0d records and %0d captures checked beat by beat",
          n_published,
          u_caps.n_done
      );
    else $display("TEST FAILED dma: %0d errors", errors);
    $finish;
  end

  // Monitors added with the histogram source, after the main process so that the earlier
  // processes keep their random streams
  `include "dv/units/dma/tb_dma_hist_mon.svh"

  // Hold assertions off for the first clocks of the power-up reset. The unit's registered
  // reset distribution starts from a random value, so before the port reset reaches it an
  // assertion sees the unit's random state.
  initial begin
    $assertoff;
    repeat (4) @(posedge clk);
    $asserton;
  end

endmodule
