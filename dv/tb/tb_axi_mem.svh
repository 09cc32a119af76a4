// AXI4 write slave with a sparse memory

typedef struct {
  bit [31:0]   addr;
  int unsigned beats;
  int unsigned index;
} tb_aw_t;

typedef struct {
  int unsigned index;
  bit [1:0] resp;
  longint unsigned due;
} tb_b_t;

typedef struct {
  bit [31:0] base;
  longint unsigned size;
  int ch;
  string name;
} tb_region_t;

class tb_axi_mem;
  virtual tb_axi_if vif;
  bit [127:0] lines[bit [27:0]];
  bit [127:0] fill = {16{8'hA5}};

  // Stall and delay knobs in percent and cycles
  int unsigned aw_stall_pct = 0;
  int unsigned w_stall_pct = 0;
  int unsigned b_delay_max = 0;
  int unsigned b_stall_pct = 0;
  int unsigned max_outstanding_seen = 0;
  bit hold_aw = 0;

  // Bursts to answer with an error, by burst index
  bit [1:0] error_at[int unsigned];
  int unsigned errors_sent[8];
  int unsigned errors_sent_total = 0;

  tb_region_t regions[$];
  tb_aw_t aw_q[$];
  bit [127:0] w_beats[$][$];
  bit [127:0] w_open[$];
  tb_b_t b_q[$];
  int unsigned outstanding = 0;
  int unsigned bursts = 0;
  int unsigned beats = 0;
  int unsigned responses = 0;
  longint unsigned cycle = 0;

  bit awready_r = 0;
  bit wready_r = 0;
  bit bvalid_r = 0;

  function new(virtual tb_axi_if vif);
    this.vif = vif;
    for (int ch = 0; ch < 8; ch++) errors_sent[ch] = 0;
  endfunction

  function void idle();
    vif.awready = 0;
    vif.wready = 0;
    vif.bvalid = 0;
    vif.bid = '0;
    vif.bresp = '0;
  endfunction

  function void add_region(bit [31:0] base, longint unsigned size, int ch, string name);
    tb_region_t r;
    r.base = base;
    r.size = size;
    r.ch   = ch;
    r.name = name;
    regions.push_back(r);
  endfunction

  function void clear_regions();
    regions.delete();
  endfunction

  function int region_of(bit [31:0] addr, int unsigned bytes);
    foreach (regions[i]) begin
      if (longint'(addr) >= longint'(regions[i].base) &&
          longint'(addr) + bytes <= longint'(regions[i].base) + regions[i].size)
        return i;
    end
    return -1;
  endfunction

  function bit [7:0] read_byte(bit [31:0] addr);
    bit [127:0] line = lines.exists(addr[31:4]) ? lines[addr[31:4]] : fill;
    return line[8*addr[3:0]+:8];
  endfunction

  // Poison a range so that a missing write shows up
  function void poison(bit [31:0] addr, int unsigned bytes);
    for (longint unsigned a = addr & ~32'hF; a < longint'(addr) + bytes; a += 16)
    lines.delete(a[31:4]);
  endfunction

  // Drop everything in flight, as the reset does
  function void reset_state();
    aw_q.delete();
    w_beats.delete();
    w_open.delete();
    b_q.delete();
    outstanding = 0;
    awready_r = 0;
    wready_r = 0;
    bvalid_r = 0;
  endfunction

  function void complete_bursts();
    while (aw_q.size() != 0 && w_beats.size() != 0) begin
      tb_aw_t aw = aw_q.pop_front();
      bit [127:0] burst[$] = w_beats.pop_front();
      tb_b_t b;
      int r;
      if (burst.size() != aw.beats)
        tb_log::error($sformatf(
                      "axi: burst %0d at 0x%08h has %0d beats up to WLAST, AWLEN says %0d",
                      aw.index,
                      aw.addr,
                      burst.size(),
                      aw.beats
                      ));
      foreach (burst[k]) lines[aw.addr[31:4]+28'(k)] = burst[k];
      r = region_of(aw.addr, aw.beats * 16);
      if (r < 0)
        tb_log::error($sformatf(
                      "axi: burst %0d at 0x%08h of %0d bytes is outside every ring and window",
                      aw.index,
                      aw.addr,
                      aw.beats * 16
                      ));
      b.index = aw.index;
      b.resp  = error_at.exists(aw.index) ? error_at[aw.index] : 2'b00;
      if (b.resp >= 2) begin
        errors_sent_total++;
        if (r >= 0) errors_sent[regions[r].ch]++;
      end
      b.due = cycle + (b_delay_max == 0 ? 0 : $urandom_range(0, b_delay_max));
      b_q.push_back(b);
    end
  endfunction

  task automatic run();
    forever begin
      @(vif.cb);
      cycle++;
      if (!vif.cb.rst_n) begin
        reset_state();
        vif.cb.awready <= 0;
        vif.cb.wready  <= 0;
        vif.cb.bvalid  <= 0;
        continue;
      end

      // Take the address handshake
      if (vif.cb.awvalid && awready_r) begin
        tb_aw_t aw;
        aw.addr  = vif.cb.awaddr;
        aw.beats = int'(vif.cb.awlen) + 1;
        aw.index = bursts++;
        aw_q.push_back(aw);
        outstanding++;
        if (outstanding > max_outstanding_seen) max_outstanding_seen = outstanding;
        if (outstanding > 8)
          tb_log::error($sformatf(
                        "axi: %0d bursts without a response, at most 8 allowed", outstanding));
      end

      // Take a data beat
      if (vif.cb.wvalid && wready_r) begin
        w_open.push_back(vif.cb.wdata);
        beats++;
        if (vif.cb.wlast) begin
          w_beats.push_back(w_open);
          w_open.delete();
        end else if (w_open.size() >= 16) begin
          tb_log::error("axi: 16 beats without WLAST");
        end
        if (aw_q.size() > w_beats.size() && w_open.size() != 0 &&
            w_open.size() > aw_q[w_beats.size()].beats)
          tb_log::error($sformatf(
                        "axi: burst %0d runs past its %0d beats without WLAST",
                        aw_q[w_beats.size()].index,
                        aw_q[w_beats.size()].beats
                        ));
      end

      // Take the response handshake
      if (bvalid_r && vif.cb.bready) begin
        void'(b_q.pop_front());
        outstanding--;
        responses++;
        bvalid_r = 0;
      end

      complete_bursts();

      // Offer the next response in issue order
      if (!bvalid_r && b_q.size() != 0 && b_q[0].due <= cycle && $urandom_range(
              0, 99
          ) >= b_stall_pct)
        bvalid_r = 1;
      awready_r = !hold_aw && $urandom_range(0, 99) >= aw_stall_pct;
      wready_r  = $urandom_range(0, 99) >= w_stall_pct;
      vif.cb.awready <= awready_r;
      vif.cb.wready <= wready_r;
      vif.cb.bvalid <= bvalid_r;
      vif.cb.bid <= 4'd0;
      vif.cb.bresp <= bvalid_r ? b_q[0].resp : 2'b00;
    end
  endtask
endclass
