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

typedef struct {
  bit [31:0] addr;
  int unsigned beats;
  int region;
  longint unsigned aw_cycle;
  longint unsigned data_cycle;
  longint unsigned resp_cycle;
  longint unsigned stalls_at_aw;
  longint unsigned stalls_at_resp;
  bit [1:0] resp;
  bit complete;
  bit responded;
  bit abandoned;
} tb_burst_t;

typedef struct {
  bit [31:0] base;
  longint unsigned size;
  bit [1:0] resp;
  int unsigned count;
} tb_fault_t;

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
  bit hold_w = 0;
  bit ready_always = 0;

  // Bursts to answer with an error, by burst index or by address range
  bit [1:0] error_at[int unsigned];
  tb_fault_t faults[$];
  int unsigned errors_sent[8];
  int unsigned errors_sent_total = 0;

  // Every burst by index, and the cycles in which the block was stalled
  tb_burst_t log[int unsigned];
  longint unsigned stall_cycles = 0;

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
  bit reset_seen = 0;

  function new(virtual tb_axi_if vif);
    this.vif = vif;
    for (int ch = 0; ch < 8; ch++) errors_sent[ch] = 0;
  endfunction

  // Idle the port and its clocking outputs alike, because Verilator drives a clocking
  // output only when its value changes
  function void idle();
    vif.awready = 0;
    vif.wready = 0;
    vif.bvalid = 0;
    vif.bid = '0;
    vif.bresp = '0;
    vif.cb.awready <= 0;
    vif.cb.wready <= 0;
    vif.cb.bvalid <= 0;
    vif.cb.bid <= '0;
    vif.cb.bresp <= '0;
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

  // Take back the rings and windows of a channel whose drain has ended
  function void remove_regions(int ch);
    tb_region_t keep[$];
    foreach (regions[i]) if (regions[i].ch != ch) keep.push_back(regions[i]);
    regions = keep;
  endfunction

  // Answer the next bursts that start inside a range with an error
  function void fail_in(bit [31:0] base, longint unsigned size, bit [1:0] resp,
                        int unsigned count = 1);
    tb_fault_t f;
    f.base  = base;
    f.size  = size;
    f.resp  = resp;
    f.count = count;
    faults.push_back(f);
  endfunction

  function bit [1:0] fault_for(int unsigned index, bit [31:0] addr);
    if (error_at.exists(index)) return error_at[index];
    foreach (faults[i]) begin
      if (faults[i].count != 0 && longint'(addr) >= longint'(faults[i].base) &&
          longint'(addr) < longint'(faults[i].base) + faults[i].size) begin
        faults[i].count--;
        return faults[i].resp;
      end
    end
    return 2'b00;
  endfunction

  // Indices of the bursts from index first on that start inside a range
  function void bursts_in(bit [31:0] base, longint unsigned size, int unsigned first,
                          ref int unsigned found[$]);
    found.delete();
    foreach (log[i]) begin
      if (i >= first && longint'(log[i].addr) >= longint'(base) &&
          longint'(log[i].addr) < longint'(base) + size)
        found.push_back(i);
    end
  endfunction

  // Count the bursts inside a range that still wait for data or a response
  function int unsigned pending_in(bit [31:0] base, longint unsigned size);
    int unsigned count = 0;
    foreach (log[i]) begin
      if (!log[i].responded && !log[i].abandoned && longint'(log[i].addr) >= longint'(base) &&
          longint'(log[i].addr) < longint'(base) + size)
        count++;
    end
    return count;
  endfunction

  function bit written(bit [31:0] addr);
    return lines.exists(addr[31:4]);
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
    foreach (log[i]) if (!log[i].responded) log[i].abandoned = 1;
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
      b.resp = fault_for(aw.index, aw.addr);
      log[aw.index].region = r;
      log[aw.index].data_cycle = cycle;
      log[aw.index].resp = b.resp;
      log[aw.index].complete = 1;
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
        if (!reset_seen) reset_state();
        reset_seen = 1;
        awready_r = ready_always;
        wready_r = ready_always;
        vif.cb.awready <= ready_always;
        vif.cb.wready  <= ready_always;
        vif.cb.bvalid  <= 0;
        continue;
      end
      reset_seen = 0;

      // Count the cycles in which a transfer that the block offers is stalled
      if ((vif.cb.awvalid && !awready_r) || (vif.cb.wvalid && !wready_r)) stall_cycles++;

      // Take the address handshake
      if (vif.cb.awvalid && awready_r) begin
        tb_aw_t aw;
        aw.addr  = vif.cb.awaddr;
        aw.beats = int'(vif.cb.awlen) + 1;
        aw.index = bursts++;
        aw_q.push_back(aw);
        begin
          tb_burst_t entry;
          entry.addr = aw.addr;
          entry.beats = aw.beats;
          entry.region = -1;
          entry.aw_cycle = cycle;
          entry.data_cycle = 0;
          entry.resp_cycle = 0;
          entry.stalls_at_aw = stall_cycles;
          entry.stalls_at_resp = 0;
          entry.resp = 2'b00;
          entry.complete = 0;
          entry.responded = 0;
          entry.abandoned = 0;
          log[aw.index] = entry;
        end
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
        tb_b_t b = b_q.pop_front();
        log[b.index].responded  = 1;
        log[b.index].resp_cycle = cycle;
        log[b.index].stalls_at_resp = stall_cycles;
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
      awready_r = ready_always || (!hold_aw && $urandom_range(0, 99) >= aw_stall_pct);
      wready_r  = ready_always || (!hold_w && $urandom_range(0, 99) >= w_stall_pct);
      vif.cb.awready <= awready_r;
      vif.cb.wready <= wready_r;
      vif.cb.bvalid <= bvalid_r;
      vif.cb.bid <= 4'd0;
      vif.cb.bresp <= bvalid_r ? b_q[0].resp : 2'b00;
    end
  endtask
endclass
