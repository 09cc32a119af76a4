// Capture source and checker for the DMA testbench

module tb_dma_caps
  import hth_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  int unsigned                              cycle,
    input  logic        [NUM_CH-1:0]                 cap_ready,
    input  ch_evt_t     [NUM_CH-1:0]                 evt,
    input  logic        [NUM_CH-1:0]                 busy,
    output logic                                     cap_valid,
    output cap_beat_t                                cap,
    output logic        [NUM_CH-1:0][AXI_ADDR_W-1:0] cap_base,
    output logic        [NUM_CH-1:0][AXI_ADDR_W-1:0] cap_size
);

  localparam logic [31:0] REGION = 32'h2000_0000;
  localparam logic [31:0] TOP_REGION = 32'hFFF0_0000;
  localparam longint unsigned ADDR_TOP = 64'h1_0000_0000;

  typedef struct {
    int unsigned id;
    int unsigned beats;
    int unsigned sent;
    longint unsigned base;
    longint unsigned wend;
    bit hdr_in;
  } capture_t;

  typedef struct {
    longint unsigned addr;
    int unsigned len;
    bit in_window;
  } burst_t;

  capture_t                     cur           [NUM_CH];
  bit                           active        [NUM_CH];
  bit                           sending       [NUM_CH];
  burst_t                       bursts        [NUM_CH]          [$];
  logic        [AXI_DATA_W-1:0] mem           [logic    [31:0]];
  bit                           written       [logic    [31:0]];
  bit                           acked         [logic    [31:0]];
  int                           hdr_ack_cycle [NUM_CH];
  int unsigned                  n_cfgerr_model[NUM_CH];
  int unsigned                  n_started;
  int unsigned                  n_done;
  int unsigned                  n_beats;
  int unsigned                  n_page_cuts;
  int unsigned                  n_outside;
  int unsigned                  n_refused;
  int unsigned                  n_empty;
  int unsigned                  n_top;
  int unsigned                  n_overlap;
  int unsigned                  errors;
  int unsigned                  next_id;
  int unsigned                  start_pct;
  int unsigned                  avail_pct;
  int unsigned                  rr;
  bit                           stop_plans;
  bit                           full_share;
  bit                           no_top;

  function automatic void fail(input string msg);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: capture: %s", cycle, msg);
  endfunction

  function automatic logic [AXI_DATA_W-1:0] beat_data(int unsigned id, int unsigned ch,
                                                      int unsigned k, bit hdr);
    logic [31:0] h;
    h = (id * 32'h2545_F491) ^ (k * 32'h9E37_79B9) ^ {hdr, 3'(ch), 28'd0};
    return {h, id[31:0], k[31:0], 8'hCA, 7'd0, hdr, 13'd0, 3'(ch)};
  endfunction

  function automatic int ch_of_region(logic [31:0] addr);
    if (addr >= REGION && addr < REGION + (NUM_CH << 24)) return int'((addr - REGION) >> 24);
    if (addr >= TOP_REGION && !no_top) return NUM_CH - 1;
    return -1;
  endfunction

  function automatic bit owns(logic [31:0] addr);
    return ch_of_region(addr) >= 0;
  endfunction

  // Check a burst address against the channel's next expected burst and its window
  function automatic void aw(logic [31:0] addr, int unsigned len);
    int c;
    burst_t b;
    c = ch_of_region(addr);
    if (!active[c]) begin
      fail($sformatf("burst %h on channel %0d without a capture", addr, c));
      return;
    end
    if (addr < cur[c].base || longint'(addr) + 16 * len > cur[c].wend)
      fail($sformatf(
           "ch %0d burst %h of %0d beats outside the window %h-%h",
           c,
           addr,
           len,
           cur[c].base,
           cur[c].wend
           ));
    while (bursts[c].size() > 0 && !bursts[c][0].in_window) void'(bursts[c].pop_front());
    if (bursts[c].size() == 0) begin
      fail($sformatf("ch %0d unexpected burst %h", c, addr));
      return;
    end
    b = bursts[c].pop_front();
    if (b.addr != addr || b.len != len)
      fail($sformatf("ch %0d burst %h of %0d beats, expected %h of %0d", c, addr, len, b.addr, b.len
           ));
    if ((addr & 32'hFFF) + 16 * len == 4096 && len < 16) n_page_cuts++;
  endfunction

  function automatic void write(logic [31:0] addr, logic [AXI_DATA_W-1:0] data);
    if (!mem.exists(addr)) begin
      fail($sformatf("write to %h, which no capture owns", addr));
    end else begin
      if (data !== mem[addr]) fail($sformatf("data at %h: %h, expected %h", addr, data, mem[addr]));
      if (written[addr]) fail($sformatf("address %h written twice", addr));
      written[addr] = 1'b1;
    end
  endfunction

  function automatic void ack(logic [31:0] addr, int unsigned len);
    int c;
    c = ch_of_region(addr);
    for (int i = 0; i < int'(len); i++) acked[addr+16*i] = 1'b1;
    if (active[c] && addr == cur[c].base) hdr_ack_cycle[c] = int'(cycle);
  endfunction

  function automatic void clear();
    for (int c = 0; c < NUM_CH; c++) begin
      active[c]  = 1'b0;
      sending[c] = 1'b0;
      bursts[c].delete();
      hdr_ack_cycle[c] = -1;
    end
    mem.delete();
    written.delete();
    acked.delete();
  endfunction

  function automatic bit idle();
    for (int c = 0; c < NUM_CH; c++) if (active[c]) return 1'b0;
    return 1'b1;
  endfunction

  // Plan a capture: a window near a 4 KB boundary, sized to fit, larger, too small or tiny
  task automatic plan(int unsigned c);
    capture_t p;
    longint unsigned a, size;
    int unsigned rem, len, kind;
    bit at_top;
    p.id = next_id++;
    case ($urandom % 20)
      0: p.beats = 0;
      1, 2, 3, 4, 5: p.beats = 1 + ($urandom % 20);
      6: p.beats = 300 + ($urandom % 700);
      default: p.beats = 20 + ($urandom % 200);
    endcase
    // Leave payload out of the first capture, so an empty one is sent whatever the random
    // stream of the simulator
    if (n_empty == 0 && !full_share) p.beats = 0;
    p.base = REGION + (c << 24) + 4096 * (1 + ($urandom % 3)) - 64 * (1 + ($urandom % 8));
    kind   = $urandom % 20;
    size   = 64 + 16 * p.beats;
    if (kind < 5) size += 16 * ($urandom % 64);
    else if (kind < 9 && p.beats > 0) size = 64 + 16 * ($urandom % p.beats);
    else if (kind == 9) size = 32;
    // For a full share, long captures whose payload starts on a page, so every burst is 16 beats
    if (full_share) begin
      p.beats = 4000 + 16 * ($urandom % 16);
      p.base  = REGION + (c << 24) + 4096 - 64;
      size    = 64 + 16 * p.beats;
    end
    // The last channel's window sometimes runs past the top of the address space, with half
    // of the payload above it. Outside a full share, every window of that channel is placed
    // there until one has run past, because the draw alone comes out differently in each
    // simulator.
    at_top = c == NUM_CH - 1 && !no_top && (($urandom % 3) == 0 || (n_top == 0 && !full_share));
    if (at_top) begin
      p.base = ADDR_TOP - 64 * (1 + ($urandom % 8)) - 16 * (p.beats / 2);
      size   = 64 + 16 * p.beats + (($urandom % 2) ? 4096 : 0);
      if (p.base + size > ADDR_TOP) n_top++;
    end
    p.wend = p.base + size;
    p.sent = 0;
    cap_base[c] = 32'(p.base);
    cap_size[c] = 32'(size);
    a = p.base + 64;
    rem = p.beats;
    while (rem > 0) begin
      burst_t b;
      len = 16;
      if ((4096 - (a % 4096)) / 16 < len) len = (4096 - (a % 4096)) / 16;
      if (rem < len) len = rem;
      b.addr = a;
      b.len = len;
      b.in_window = (a + 16 * len <= p.wend) && (a + 16 * len <= ADDR_TOP);
      if (b.in_window) begin
        for (int i = 0; i < int'(len); i++) begin
          logic [31:0] ad;
          ad = 32'(a + 16 * i);
          mem[ad] = beat_data(p.id, c, int'((a - p.base - 64) / 16) + i, 1'b0);
          written[ad] = 1'b0;
          acked[ad] = 1'b0;
        end
      end else begin
        n_cfgerr_model[c]++;
        n_outside++;
      end
      bursts[c].push_back(b);
      a += 16 * len;
      rem -= len;
    end
    p.hdr_in = (p.base + 64 <= p.wend) && (p.base + 64 <= ADDR_TOP);
    begin
      burst_t b;
      b.addr = p.base;
      b.len = HDR_BEATS;
      b.in_window = p.hdr_in;
      bursts[c].push_back(b);
    end
    if (p.hdr_in) begin
      for (int i = 0; i < HDR_BEATS; i++) begin
        mem[32'(p.base+16*i)] = beat_data(p.id, c, i, 1'b1);
        written[32'(p.base+16*i)] = 1'b0;
        acked[32'(p.base+16*i)] = 1'b0;
      end
    end else begin
      n_cfgerr_model[c]++;
      n_outside++;
    end
    if (p.beats == 0) n_empty++;
    cur[c] = p;
    active[c] = 1'b1;
    sending[c] = 1'b1;
    hdr_ack_cycle[c] = -1;
    n_started++;
  endtask

  // Reader model: the active captures in turn, one beat each, passing over a channel whose
  // next beat is not ready; now and then a beat is offered to a channel that has no room
  task automatic run(int unsigned n_caps);
    int unsigned planned;
    planned = 0;
    while ((planned < n_caps && !stop_plans) || !idle()) begin
      int pick, blocked;
      @(negedge clk);
      cap_valid = 1'b0;
      if (!rst_n) continue;
      for (int c = 0; c < NUM_CH; c++) begin
        if (!active[c] && !stop_plans && planned < n_caps && ($urandom % 100) < start_pct) begin
          plan(c);
          planned++;
        end
      end
      pick = -1;
      blocked = -1;
      for (int i = 1; i <= NUM_CH; i++) begin
        int c;
        c = (rr + i) % NUM_CH;
        if (pick < 0 && sending[c] && ($urandom % 100) < avail_pct) begin
          if (cap_ready[c]) pick = c;
          else if (blocked < 0) blocked = c;
        end
      end
      if (pick < 0 && blocked >= 0 && ($urandom % 4) == 0) begin
        cap_valid = 1'b1;
        cap = next_beat(blocked);
        n_refused++;
      end
      if (pick >= 0) begin
        rr = pick;
        cap_valid = 1'b1;
        cap = next_beat(pick);
        cur[pick].sent++;
        n_beats++;
        if (cur[pick].sent == cur[pick].beats + HDR_BEATS) sending[pick] = 1'b0;
      end
    end
    @(negedge clk);
    cap_valid = 1'b0;
  endtask

  function automatic cap_beat_t next_beat(int unsigned c);
    cap_beat_t   b;
    int unsigned k;
    k = cur[c].sent;
    b.ch = CH_W'(c);
    b.hdr = (k >= cur[c].beats);
    b.last = (k == cur[c].beats - 1) || (k == cur[c].beats + HDR_BEATS - 1);
    b.data = b.hdr ? beat_data(cur[c].id, c, k - cur[c].beats, 1'b1) :
        beat_data(cur[c].id, c, k, 1'b0);
    return b;
  endfunction

  // Completion, its timing and busy
  bit taken_open[NUM_CH];
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CH; c++) taken_open[c] = 1'b0;
    end else begin
      int active_caps;
      active_caps = 0;
      for (int c = 0; c < NUM_CH; c++) begin
        bit was_open;
        // Busy is registered, so it must be high from the cycle after the first beat
        was_open = taken_open[c];
        if (cap_valid && cap_ready[c] && cap.ch == CH_W'(c)) taken_open[c] = 1'b1;
        if (evt[c].cap_done) begin
          if (!active[c] || sending[c]) begin
            fail($sformatf("ch %0d cap_done before its capture was sent", c));
          end else begin
            for (int i = 0; i < bursts[c].size(); i++)
            if (bursts[c][i].in_window)
              fail($sformatf("ch %0d cap_done with burst %h not issued", c, bursts[c][i].addr));
            if (cur[c].hdr_in && hdr_ack_cycle[c] != int'(cycle) - 1)
              fail(
                  $sformatf(
                  "ch %0d cap_done at cycle %0d, header response at %0d", c, cycle, hdr_ack_cycle[c]
                  ));
            for (
                longint unsigned a = cur[c].base; a < cur[c].base + 64 + 16 * cur[c].beats; a += 16
            ) begin
              logic [31:0] ad;
              ad = 32'(a);
              if (mem.exists(ad)) begin
                if (!written[ad] || !acked[ad])
                  fail($sformatf(
                       "ch %0d capture done with %h %s",
                       c,
                       ad,
                       written[ad] ? "unacknowledged" : "unwritten"
                       ));
                mem.delete(ad);
                written.delete(ad);
                acked.delete(ad);
              end
            end
            active[c] = 1'b0;
            bursts[c].delete();
            n_done++;
          end
          taken_open[c] = 1'b0;
        end else if (was_open && !busy[c]) begin
          fail($sformatf("ch %0d not busy with a capture in the DMA", c));
        end
        if (active[c]) active_caps++;
      end
      if (active_caps > 1 && cap_valid) n_overlap++;
    end
  end

  initial begin
    cap_valid = 1'b0;
    cap = '0;
    start_pct = 2;
    avail_pct = 70;
    full_share = 1'b0;
    no_top = 1'b0;
    rr = 0;
    next_id = 1;
    for (int c = 0; c < NUM_CH; c++) begin
      cap_base[c] = REGION + (c << 24);
      cap_size[c] = 32'h1000;
      n_cfgerr_model[c] = 0;
    end
    clear();
  end

endmodule
