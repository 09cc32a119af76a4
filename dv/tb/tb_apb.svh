// APB4 host

class tb_apb;
  virtual tb_apb_if vif;
  semaphore lock;
  int unsigned max_wait = 32;
  int unsigned accesses = 0;

  int unsigned checked_wait = ADM_CHECK_CYCLES;
  int unsigned longest_checked = 0;
  int unsigned last_wait = 0;

  // Writes that may run the admission check get the longer limit
  static function bit checked_write(bit write, bit [15:0] addr, bit [31:0] wdata);
    bit [7:0] offset = addr[7:0];
    if (!write || addr < 16'h1000 || addr >= 16'h1800) return 0;
    if (offset == C_CTRL) return wdata[CTRL_ENABLE] || wdata[CTRL_COMMIT];
    return offset == C_RESERVE || offset == C_PERIOD || offset == C_QUANTUM;
  endfunction

  function new(virtual tb_apb_if vif);
    this.vif = vif;
    lock = new(1);
  endfunction

  // Idle the port and its clocking outputs alike. Verilator drives a clocking output only
  // when its value changes, so one left at a different power-up value would drop the next drive.
  function void idle();
    vif.psel = 0;
    vif.penable = 0;
    vif.pwrite = 0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
    vif.cb.psel <= 0;
    vif.cb.penable <= 0;
    vif.cb.pwrite <= 0;
    vif.cb.paddr <= '0;
    vif.cb.pwdata <= '0;
    vif.cb.pstrb <= '0;
    vif.cb.pprot <= '0;
  endfunction

  // Run one transfer, returning done = 0 when a reset abandoned it
  task automatic xfer(input bit write, input bit [15:0] addr, input bit [31:0] wdata,
                      input bit [3:0] strb, output bit [31:0] rdata, output bit err,
                      output bit done);
    int unsigned waited = 0;
    int unsigned limit = checked_write(write, addr, wdata) ? checked_wait : max_wait;
    lock.get();
    rdata = '0;
    err   = 0;
    done  = 0;
    @(vif.cb);
    vif.cb.psel <= 1;
    vif.cb.penable <= 0;
    vif.cb.pwrite <= write;
    vif.cb.paddr <= addr;
    vif.cb.pwdata <= write ? wdata : $urandom();
    vif.cb.pstrb <= write ? strb : 4'h0;
    vif.cb.pprot <= 3'($urandom_range(0, 7));
    @(vif.cb);
    vif.cb.penable <= 1;
    forever begin
      @(vif.cb);
      waited++;
      if (!vif.cb.rst_n) break;
      if (vif.cb.pready) begin
        if (limit == checked_wait && waited > longest_checked) longest_checked = waited;
        last_wait = waited;
        done = 1;
        rdata = vif.cb.prdata;
        err = vif.cb.pslverr;
        break;
      end
      if (waited > limit) begin
        tb_log::error(
            $sformatf(
            "apb: %s 0x%04h took more than %0d cycles", write ? "write" : "read", addr, limit));
        waited = 0;
      end
    end
    vif.cb.psel <= 0;
    vif.cb.penable <= 0;
    accesses++;
    lock.put();
  endtask

  task automatic write(bit [15:0] addr, bit [31:0] data, output bit err,
                       input bit [3:0] strb = 4'hF);
    bit [31:0] unused;
    bit done;
    xfer(1, addr, data, strb, unused, err, done);
  endtask

  task automatic read(bit [15:0] addr, output bit [31:0] data, output bit err);
    bit done;
    xfer(0, addr, '0, 4'h0, data, err, done);
  endtask

  // Write and check the PSLVERR outcome
  task automatic write_check(bit [15:0] addr, bit [31:0] data, bit expect_err, string what = "",
                             bit [3:0] strb = 4'hF);
    bit err;
    write(addr, data, err, strb);
    tb_log::check(err == expect_err, $sformatf(
                  "apb: write 0x%08h to 0x%04h %s: PSLVERR %0d, expected %0d",
                  data,
                  addr,
                  what,
                  err,
                  expect_err
                  ));
  endtask

  task automatic read_check(bit [15:0] addr, bit [31:0] expected, bit [31:0] mask = '1,
                            string what = "", bit expect_err = 0);
    bit [31:0] data;
    bit err;
    read(addr, data, err);
    tb_log::check(err == expect_err, $sformatf(
                  "apb: read 0x%04h %s: PSLVERR %0d, expected %0d", addr, what, err, expect_err));
    tb_log::check((data & mask) == (expected & mask), $sformatf(
                  "apb: read 0x%04h %s: 0x%08h, expected 0x%08h under mask 0x%08h",
                  addr,
                  what,
                  data,
                  expected,
                  mask
                  ));
  endtask

  task automatic rd(bit [15:0] addr, output bit [31:0] data);
    bit err;
    read(addr, data, err);
    if (err) tb_log::error($sformatf("apb: read 0x%04h got PSLVERR", addr));
  endtask

  task automatic wr(bit [15:0] addr, bit [31:0] data);
    bit err;
    write(addr, data, err);
    if (err) tb_log::error($sformatf("apb: write 0x%08h to 0x%04h got PSLVERR", data, addr));
  endtask
endclass
