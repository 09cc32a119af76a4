// Histogram record source, ring model and checks of the DMA testbench, included in tb_dma

  localparam logic [31:0] HIST_REGION = 32'h3000_0000;
  localparam int unsigned HIST_TOP_CH = 6;
  localparam longint unsigned HIST_ADDR_TOP = 64'h1_0000_0000;

  typedef struct {
    int unsigned id;
    int unsigned ch;
    int unsigned idx;
    int unsigned beats;
    longint unsigned slot;
  } hist_rec_t;

  typedef struct {
    longint unsigned addr;
    int unsigned len;
  } hist_burst_t;

  hist_rec_t   hist_pending    [NUM_CH][$];
  bit          hist_outcome    [NUM_CH][$];
  int unsigned hist_resv_model [NUM_CH];
  int unsigned hist_next_id;
  int unsigned hist_n_records;
  int unsigned hist_sent;
  bit          hist_stop;
  int unsigned hist_gap_pct;
  int unsigned hist_cons_pml;
  bit          hist_stall_low;
  int unsigned hist_ch_lo;
  int unsigned hist_ch_hi;
  int unsigned hist_big_model  [NUM_CH];
  int unsigned hist_drop_model [NUM_CH];
  int unsigned hist_drop_evt   [NUM_CH];
  int unsigned hist_done_evt   [NUM_CH];
  int unsigned hist_outside    [NUM_CH];
  int unsigned hist_accepted;
  int unsigned hist_published;
  int unsigned hist_done_pulses;
  int unsigned hist_page_cuts;
  int unsigned hist_max_beats;
  int unsigned hist_n_empty;

  function automatic logic [AXI_DATA_W-1:0] hist_beat_data(int unsigned id, int unsigned ch,
                                                           int unsigned b);
    logic [31:0] h;
    h = (id * 32'h6C8E_9CF5) ^ (b * 32'hC2B2_AE35) ^ (ch << 24);
    return {32'h4849_5354, id[31:0], b[31:0], h};
  endfunction

  function automatic longint unsigned hist_ring_end(int unsigned c);
    return longint'(hist_scfg[c].ring_base) + (longint'(hist_scfg[c].slot_count) <<
                                               hist_scfg[c].slot_log2);
  endfunction

  function automatic int hist_ch_of_addr(logic [31:0] addr);
    for (int c = 0; c < NUM_CH; c++) begin
      if (addr >= hist_scfg[c].ring_base && longint'(addr) < hist_ring_end(c)) return c;
    end
    return -1;
  endfunction

  function automatic bit hist_owns(logic [31:0] addr);
    return hist_ch_of_addr(addr) >= 0;
  endfunction

  // Bursts of a record in the specification's order: the payload from offset 64 in bursts of
  // up to 16 beats cut at 4 KB boundaries, then the header
  function automatic void hist_bursts(longint unsigned slot, int unsigned beats,
                                      ref hist_burst_t bursts[$]);
    longint unsigned a;
    int unsigned rem;
    hist_burst_t b;
    bursts.delete();
    a   = slot + 64;
    rem = beats - HDR_BEATS;
    while (rem > 0) begin
      b.addr = a;
      b.len  = 16;
      if ((4096 - (a % 4096)) / 16 < b.len) b.len = (4096 - (a % 4096)) / 16;
      if (rem < b.len) b.len = rem;
      bursts.push_back(b);
      a += 16 * b.len;
      rem -= b.len;
    end
    b.addr = slot;
    b.len  = HDR_BEATS;
    bursts.push_back(b);
  endfunction

  function automatic longint unsigned hist_beat_addr(longint unsigned slot, int unsigned beats,
                                                     int unsigned b);
    return (b < beats - HDR_BEATS) ? slot + 64 + 16 * b : slot + 16 * (b - (beats - HDR_BEATS));
  endfunction

  // Histogram rings: small rings for full-ring drops, slots that hold most records, and one
  // ring that runs past the top of the address space
  task automatic configure_hist(bit roomy);
    for (int c = 0; c < NUM_CH; c++) begin
      hist_scfg[c] = '0;
      hist_scfg[c].ring_base = HIST_REGION + c * 32'h0100_0000 + 64 * ($urandom % 64);
      hist_scfg[c].slot_log2 = SLOT_LOG2_W'(roomy ? 17 : 10 + ($urandom % 8));
      hist_scfg[c].slot_count = RING_IDX_W'(roomy ? 64 : 2 + ($urandom % 5));
    end
    if (!roomy) begin
      hist_scfg[HIST_TOP_CH].slot_log2 = SLOT_LOG2_W'(14);
      hist_scfg[HIST_TOP_CH].slot_count = RING_IDX_W'(6);
      hist_scfg[HIST_TOP_CH].ring_base = 32'hFFFF_0000;
    end
    for (int c = 0; c < NUM_CH; c++) begin
      $display("config hist ch %0d ring %h slot %0d bytes x %0d", c, hist_scfg[c].ring_base,
               1 << hist_scfg[c].slot_log2, hist_scfg[c].slot_count);
    end
  endtask

  // Source: payloads of 2 * W * R bytes, W and R powers of two, now and then larger than the
  // slot, with random gaps
  task automatic run_hist();
    int unsigned ch, beats, id, payload;
    while (!hist_stop && hist_sent < hist_n_records) begin
      ch = hist_ch_lo + ($urandom % (hist_ch_hi - hist_ch_lo + 1));
      payload = 16 << ($urandom % 9);
      if (($urandom % 3) == 0) payload = 16 << ($urandom % 3);
      // A final record of no frame has no payload
      if (($urandom % 16) == 0) payload = 0;
      beats = payload + HDR_BEATS;
      if (beats > hist_max_beats) hist_max_beats = beats;
      id = hist_next_id++;
      for (int b = 0; b < int'(beats); b++) begin
        @(negedge clk);
        hist_valid = 1'b1;
        hist.ch    = CH_W'(ch);
        hist.beats = REC_BEATS_W'(beats);
        hist.first = (b == 0);
        hist.last  = (b == int'(beats) - 1);
        hist.data  = hist_beat_data(id, ch, b);
        #1;
        while (!hist_ready) begin
          @(negedge clk);
          #1;
        end
        @(posedge clk);
        if (($urandom % 100) < hist_gap_pct) begin
          @(negedge clk);
          hist_valid = 1'b0;
          repeat ($urandom % 4) @(negedge clk);
        end
      end
      @(negedge clk);
      hist_valid = 1'b0;
      hist_sent++;
    end
  endtask

  // Ring model, deciding in the cycle after the first beat is taken as the DMA does
  logic        hist_first_seen;
  int unsigned hist_first_ch;
  int unsigned hist_first_beats;
  int unsigned hist_first_id;






  task automatic hist_reset_model();
    for (int c = 0; c < NUM_CH; c++) begin
      hist_resv_model[c] = 0;
      hist_pending[c].delete();
      hist_outcome[c].delete();
      hist_big_model[c] = 0;
      hist_drop_model[c] = 0;
      hist_drop_evt[c] = 0;
      hist_done_evt[c] = 0;
      hist_outside[c] = 0;
    end
  endtask

  function automatic int unsigned hist_in_flight();
    int unsigned n;
    n = 0;
    for (int c = 0; c < NUM_CH; c++) n += hist_outcome[c].size();
    return n;
  endfunction

  // Monitor state
  logic [NUM_CH-1:0][RING_IDX_W-1:0] hist_prod_seen;
  int unsigned hist_held_takes;
  int unsigned share_run;
  int unsigned share_run_max;
  int unsigned share_hist_grants;
  int unsigned share_other_grants;
  int unsigned share_contended;
  int unsigned share_closed;
  bit          share_count;
