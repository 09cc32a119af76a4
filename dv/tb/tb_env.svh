// Test environment

class tb_setup;
  rand int unsigned fs_base;
  rand int unsigned fs_count;
  rand int unsigned tr_base;
  rand int unsigned tr_size;
  rand bit [31:0] ring_base;
  rand int unsigned slot_log2;
  rand int unsigned slot_count;
  rand bit [31:0] cap_base;
  rand int unsigned cap_size;
  rand int unsigned log2n;
  rand bit raw;
  rand int unsigned table_id;
  rand int unsigned win_base;
  rand int unsigned hop;
  rand int unsigned log2p;
  rand int unsigned detector;
  rand int unsigned trace_mode;
  rand int unsigned avg_shift;
  bit arm;
  int unsigned pre;
  int unsigned post;

  function new(int ch = 0);
    fs_base = 8 * ch;
    fs_count = 8;
    tr_base = 1024 * ch;
    tr_size = 1024;
    ring_base = 32'h1000_0000 + 32'h0100_0000 * ch;
    slot_log2 = 16;
    slot_count = 8;
    cap_base = 32'h8000_0000 + 32'h0100_0000 * ch;
    cap_size = 0;
    log2n = 10;
    raw = 0;
    table_id = 0;
    win_base = 0;
    hop = 512;
    log2p = 8;
    detector = 0;
    trace_mode = 0;
    avg_shift = 0;
    arm = 0;
    pre = 0;
    post = 0;
  endfunction

  function bit [31:0] fft_cfg();
    return fft_cfg_word(log2n, raw, table_id, win_base);
  endfunction

  function bit [31:0] det_cfg();
    return det_cfg_word(log2p, detector, trace_mode, avg_shift);
  endfunction

  function string describe();
    return $sformatf(
        "N=%0d HOP=%0d %s table %0d base %0d P=%0d detector %0d mode %0d shift %0d",
        1 << log2n,
        hop,
        raw ? "raw" : "trace",
        table_id,
        win_base,
        1 << log2p,
        detector,
        trace_mode,
        avg_shift
    );
  endfunction
endclass

class tb_env;
  virtual tb_ctl_if ctl;
  tb_apb apb;
  tb_digitizer dig;
  tb_axi_mem mem;
  tb_sb sb;
  tb_hist hist;
  tb_setup setup[8];
  int unsigned port_errors_base = 0;
  virtual tb_stream_if stream_vif;
  virtual tb_axi_if axi_vif;
  virtual tb_apb_if apb_vif;

  function new(virtual tb_ctl_if ctl, virtual tb_apb_if apb_vif, virtual tb_stream_if stream_vif,
               virtual tb_axi_if axi_vif);
    this.ctl = ctl;
    this.apb_vif = apb_vif;
    this.stream_vif = stream_vif;
    this.axi_vif = axi_vif;
    apb = new(apb_vif);
    dig = new(stream_vif);
    mem = new(axi_vif);
    sb = new(apb, mem, dig);
    hist = new(apb, mem, dig, sb);
    apb.idle();
    dig.idle();
    mem.idle();
    ctl.rst_n = 0;
  endfunction

  function int unsigned port_errors();
    return stream_vif.errors + apb_vif.errors + axi_vif.errors;
  endfunction

  task automatic start();
    fork
      dig.run();
      mem.run();
      sb.poll();
      hist.run();
    join_none
  endtask

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(ctl.cb);
  endtask

  // Hold the block in reset and bring the models back to their reset state
  task automatic reset(int unsigned cycles = 8);
    ctl.cb.rst_n <= 0;
    repeat (cycles) @(ctl.cb);
    dig.stop_all();
    dig.abandon();
    hth_m_reset();
    sb.reset();
    hist.reset();
    mem.clear_regions();
    ctl.cb.rst_n <= 1;
    @(ctl.cb);
  endtask

  task automatic ch_write(int ch, bit [7:0] offset, bit [31:0] value, bit expect_err = 0,
                          string what = "");
    apb.write_check(ch_addr(ch, offset), value, expect_err, what);
    if (!expect_err) hth_m_reg_write(ch, int'(offset), int'(value));
    if (!expect_err && offset == C_POST) hist.auto_fields(ch, setup[ch]);
  endtask

  task automatic ch_read(int ch, bit [7:0] offset, output bit [31:0] value);
    apb.rd(ch_addr(ch, offset), value);
  endtask

  task automatic ch_status(int ch, output bit [31:0] value);
    apb.rd(ch_addr(ch, C_STATUS), value);
  endtask

  // Load N/2 coefficients of a half window
  task automatic load_window(int table_id, int win_base, int log2n, int kind);
    int half = (1 << log2n) / 2;
    for (int i = 0; i < half; i += 2) begin
      bit [15:0] c0 = window_coef(kind, log2n, i);
      bit [15:0] c1 = window_coef(kind, log2n, i + 1);
      int entry = 32 * win_base + i;
      apb.wr(TABLE_BASE + 16'(table_id) * 16'h1000 + 16'(2 * entry), {c1, c0});
      hth_m_table_write(table_id, entry, int'(c0));
      hth_m_table_write(table_id, entry + 1, int'(c1));
    end
  endtask

  static function bit [15:0] window_coef(int kind, int log2n, int n);
    real x = 6.283185307179586 * (real'(n) + 0.5) / real'(1 << log2n);
    real w;
    case (kind)
      0: return 16'hFFFF;
      1: w = 0.5 - 0.5 * $cos(x);
      2: w = 0.35875 - 0.48829 * $cos(x) + 0.14128 * $cos(2.0 * x) - 0.01168 * $cos(3.0 * x);
      default: return 16'($urandom());
    endcase
    return 16'($rtoi(w * 65535.0 + 0.5));
  endfunction

  // Write a channel's static and shadowed fields, commit and enable
  task automatic configure(int ch, tb_setup s, bit lazy = 0, bit expect_enable = 1);
    bit [31:0] status;
    bit err;
    int model_ok;
    setup[ch] = s;
    ch_write(ch, C_FS_PART, fs_part_word(s.fs_base, s.fs_count));
    ch_write(ch, C_TR_PART, tr_part_word(s.tr_base, s.tr_size));
    ch_write(ch, C_RING_BASE, s.ring_base);
    ch_write(ch, C_RING_CFG, ring_cfg_word(s.slot_log2, s.slot_count));
    ch_write(ch, C_CAP_BASE, s.cap_base);
    ch_write(ch, C_CAP_SIZE, s.cap_size);
    ch_write(ch, C_FFT_CFG, s.fft_cfg());
    ch_write(ch, C_HOP, s.hop);
    ch_write(ch, C_DET_CFG, s.det_cfg());
    ch_write(ch, C_TRIG_CFG, 32'(s.arm));
    ch_write(ch, C_PRE, s.pre);
    ch_write(ch, C_POST, s.post);
    model_ok = hth_m_commit(ch);
    apb.write(ch_addr(ch, C_CTRL), 32'h2, err);
    tb_log::check(err == !model_ok, $sformatf(
                  "ch%0d: commit of %s: PSLVERR %0d, model %s",
                  ch,
                  s.describe(),
                  err,
                  model_ok ? "accepts" : "refuses"
                  ));
    model_ok = hth_m_enable(ch);
    tb_log::check(
        model_ok == expect_enable, $sformatf(
        "ch%0d: model %s the enable of %s", ch, model_ok ? "accepts" : "refuses", s.describe()));
    if (model_ok) begin
      mem.add_region(s.ring_base, longint'(s.slot_count) << s.slot_log2, ch, "ring");
      if (s.cap_size != 0) mem.add_region(s.cap_base, s.cap_size, ch, "capture window");
      sb.start_channel(ch, s.ring_base, s.slot_log2, s.slot_count, lazy);
    end
    apb.write(ch_addr(ch, C_CTRL), 32'h1, err);
    tb_log::check(err == !model_ok, $sformatf(
                  "ch%0d: enable of %s: PSLVERR %0d, model %s",
                  ch,
                  s.describe(),
                  err,
                  model_ok ? "accepts" : "refuses"
                  ));
    ch_status(ch, status);
    tb_log::check(status[ST_ENABLED] == model_ok, $sformatf(
                  "ch%0d: STATUS 0x%0h after enable", ch, status));
  endtask

  // Write shadowed fields and a commit at the current stream position
  task automatic commit_running(int ch, bit [7:0] offsets[$], bit [31:0] values[$],
                                bit expect_err = 0);
    tb_cfg_event e = new();
    bit err;
    dig.wait_quiet(ch);
    e.at = sb.track[ch].stream_len();
    foreach (offsets[i]) begin
      apb.write_check(ch_addr(ch, offsets[i]), values[i], 0, "shadow field");
      e.offsets.push_back(offsets[i]);
      e.values.push_back(values[i]);
    end
    apb.write(ch_addr(ch, C_CTRL), 32'h3, err);
    tb_log::check(err == expect_err, $sformatf(
                  "ch%0d: running commit PSLVERR %0d, expected %0d", ch, err, expect_err));
    e.commit = 1;
    e.dut_refused = err;
    sb.track[ch].events.push_back(e);
  endtask

  // Disable a channel and wait for its drain to end
  task automatic disable_channel(int ch, int unsigned limit = 200000);
    bit [31:0] status;
    int unsigned waited = 0;
    dig.stop(ch);
    dig.wait_quiet(ch);
    apb.wr(ch_addr(ch, C_CTRL), 32'h0);
    hist.expect_final(ch);
    hth_m_disable(ch);
    do begin
      sb.check_ring(ch);
      ch_status(ch, status);
      waited += 50;
      wait_cycles(50);
    end while (status[ST_DRAINING] && waited < limit);
    tb_log::check(!status[ST_DRAINING] && !status[ST_ENABLED], $sformatf(
                  "ch%0d: STATUS 0x%0h, drain not over after %0d cycles", ch, status, waited));
    hth_m_drained(ch);
    sb.check_ring(ch);
    sb.active[ch] = 0;
  endtask

  // Stream a number of samples into a channel and wait for them to be taken
  task automatic stream(int ch, int unsigned count);
    if (count == 0) return;
    dig.start(ch, count);
    dig.wait_quiet(ch);
  endtask

  // Poll the ring until a number of records matched or a cycle limit
  task automatic wait_records(int ch, int unsigned count, int unsigned limit = 400000);
    int unsigned waited = 0;
    while (sb.published[ch] < count && waited < limit) begin
      sb.check_ring(ch);
      wait_cycles(100);
      waited += 100;
    end
    tb_log::check(sb.published[ch] >= count, $sformatf(
                  "ch%0d: %0d records published after %0d cycles, expected %0d (%0d bursts, %0d beats, %0d responses so far)",
                  ch,
                  sb.published[ch],
                  waited,
                  count,
                  mem.bursts,
                  mem.beats,
                  mem.responses
                  ));
  endtask

  task automatic read_counter(int ch, bit [7:0] offset, output bit [31:0] value);
    apb.rd(ch_addr(ch, offset), value);
  endtask

  task automatic finish();
    hist.close_all();
    tb_turn::report();
    tb_log::close(port_errors());
    $finish;
  endtask
endclass

// Unloads seen at the engines' unload ports, from the first row offered to the last row taken
typedef struct {
  int eng;
  int ch;
  int seq;
  int log2n;
  bit raw;
  longint unsigned first;
  longint unsigned last;
} tb_unload_t;

class tb_unloads;
  static tb_unload_t done[$];
  static tb_unload_t open[2];
  static bit running[2];

  static function void sample(int eng, bit rst_n, bit valid, bit ready, bit first, bit last,
                              int ch, int seq, int log2n, bit raw, longint unsigned cycle);
    if (!rst_n) begin
      running[eng] = 0;
      return;
    end
    if (valid && first && !running[eng]) begin
      running[eng] = 1;
      open[eng] = '{eng, ch, seq, log2n, raw, cycle, 0};
    end
    if (valid && ready && last && running[eng]) begin
      open[eng].last = cycle;
      done.push_back(open[eng]);
      running[eng] = 0;
    end
  endfunction
endclass
