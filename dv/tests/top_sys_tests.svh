// System tests across units

// Accesses in the first cycle that each port takes after a reset
class test_reset_first extends tb_test;
  localparam int LAST_EDGE = 40;

  // Edge of each event counted from E0, -1 until seen
  int beat_edge;
  int apb_done_edge;
  int tready_rise;
  int pready_rise;
  bit [31:0] apb_rdata;
  bit apb_err;

  function new(tb_env env);
    super.new(env, "reset_first");
    tb_log::watchdog = 1_000_000;
  endfunction

  // Hold the block in reset and bring the models to their reset state
  task automatic enter_reset();
    env.ctl.cb.rst_n <= 0;
    repeat (6) @(env.ctl.cb);
    env.dig.abandon();
    env.dig.stop_all();
    hth_m_reset();
    env.sb.reset();
    env.hist.reset();
    env.mem.clear_regions();
  endtask

  // Release the reset and step edge by edge from E0. The APB access has its setup phase at
  // edge apb_setup (relative to E0). With beat_mode 1 a stream beat is offered from the reset on,
  // with 2 it is first offered at E2.
  task automatic release_stepped(int beat_ch, int beat_mode, int apb_setup, bit apb_write,
                                 bit [15:0] apb_addr, bit [31:0] apb_wdata);
    longint unsigned dig_e0 = 0;
    int unsigned taken_before;
    bit apb_setup_driven = 0;
    bit apb_access = 0;
    beat_edge = -1;
    apb_done_edge = -1;
    tready_rise = -1;
    pready_rise = -1;
    apb_rdata = '0;
    apb_err = 0;
    if (beat_mode == 1) env.dig.start(beat_ch, 1);
    taken_before = env.dig.accepted(beat_ch);
    env.apb.lock.get();

    for (int k = -1; k <= LAST_EDGE; k++) begin
      @(env.ctl.cb);
      if (k == -1) env.ctl.cb.rst_n <= 1;

      // Sample the ports at this edge
      if (k >= 0) begin
        if (tready_rise < 0 && env.stream_vif.cb.tready) tready_rise = k;
        if (pready_rise < 0 && env.apb_vif.cb.pready) pready_rise = k;
        if (apb_access && env.apb_vif.cb.pready) begin
          apb_done_edge = k;
          apb_rdata = env.apb_vif.cb.prdata;
          apb_err = env.apb_vif.cb.pslverr;
          apb_access = 0;
          env.apb_vif.cb.psel <= 0;
          env.apb_vif.cb.penable <= 0;
        end
      end

      // Drive the APB setup phase for the next edge, then the access phase
      if (apb_setup_driven && k == apb_setup) begin
        env.apb_vif.cb.penable <= 1;
        apb_access = 1;
      end
      if (k == apb_setup - 1) begin
        env.apb_vif.cb.psel <= 1;
        env.apb_vif.cb.penable <= 0;
        env.apb_vif.cb.pwrite <= apb_write;
        env.apb_vif.cb.paddr <= apb_addr;
        env.apb_vif.cb.pwdata <= apb_write ? apb_wdata : 32'hDEAD_BEEF;
        env.apb_vif.cb.pstrb <= apb_write ? 4'hF : 4'h0;
        env.apb_vif.cb.pprot <= 3'($urandom_range(0, 7));
        apb_setup_driven = 1;
      end

      // Read the digitizer once its own step of this edge is done
      #2;
      if (k == 0) begin
        dig_e0 = env.dig.cycle;
        if (beat_mode == 2) env.dig.start(beat_ch, 1);
      end
      if (k >= 0 && beat_edge < 0 && env.dig.accepted(beat_ch) != taken_before)
        beat_edge = int'(env.dig.taken_at[beat_ch][taken_before] - dig_e0);
    end
    if (apb_access) begin
      env.apb_vif.cb.psel <= 0;
      env.apb_vif.cb.penable <= 0;
      @(env.ctl.cb);
    end
    env.apb.lock.put();
    tb_log::info($sformatf(
                 "reset_first: tready high from E%0d, pready first at E%0d, APB access done at E%0d, beat taken at E%0d",
                 tready_rise,
                 pready_rise,
                 apb_done_edge,
                 beat_edge
                 ));
  endtask

  // Expect the beat at E2, discarded on the disabled channel
  task automatic check_beat(int ch, string what);
    tb_log::check(beat_edge == 2, $sformatf(
                  "reset_first: %s: stream beat taken at E%0d, expected E2", what, beat_edge));
    tb_log::check(tready_rise == 2, $sformatf(
                  "reset_first: %s: o_s_tready first high at E%0d, expected E2", what, tready_rise));
    expect_counter(ch, C_DISCARDS, 1, {what, ": DISCARDS of the beat taken at E2"});
    expect_event(ch, EV_DISCARD, 1, {what, ": DISCARD"});
  endtask

  // Expect completion no earlier than E2 and within the 32-cycle limit of any transfer
  task automatic check_apb(int setup, string what);
    int earliest = setup + 1 > 2 ? setup + 1 : 2;
    int done_by = setup + 1 + 32;
    tb_log::check(apb_done_edge >= earliest && apb_done_edge <= done_by, $sformatf(
                  "reset_first: %s: APB access with setup at E%0d completed at E%0d, expected E%0d to E%0d",
                  what,
                  setup,
                  apb_done_edge,
                  earliest,
                  done_by
                  ));
    tb_log::check(!apb_err, $sformatf("reset_first: %s: PSLVERR", what));
  endtask

  task automatic body();
    int ch = 3;
    int unsigned bursts_at;
    bit [31:0] value;

    // Beat held through the reset, ID read with its setup phase at E0
    tb_log::info("reset_first: beat offered in reset, ID read set up at E0");
    enter_reset();
    bursts_at = env.mem.bursts;
    release_stepped(ch, 1, 0, 0, R_ID, '0);
    check_beat(ch, "beat from reset");
    check_apb(0, "ID read set up at E0");
    tb_log::check_eq(apb_rdata, ID_VALUE, "reset_first: ID read set up at E0");
    tb_log::result("reset_first_apb_e0_done", $sformatf("E%0d", apb_done_edge), "edge",
                   "E2 to E33");

    // Beat first offered at E2, IRQ_EN write set up at E0 and read back
    tb_log::info("reset_first: beat first offered at E2, IRQ_EN write set up at E0");
    enter_reset();
    release_stepped(ch, 2, 0, 1, ch_addr(ch, C_IRQ_EN), 32'h0000_5A5);
    check_beat(ch, "beat at E2");
    check_apb(0, "IRQ_EN write set up at E0");
    env.apb.read_check(ch_addr(ch, C_IRQ_EN), 32'h0000_5A5, '1, "IRQ_EN written from E0");

    // Accesses set up at E1 and at E2
    for (int setup = 1; setup <= 2; setup++) begin
      tb_log::info($sformatf("reset_first: ID read set up at E%0d", setup));
      enter_reset();
      release_stepped(ch, 0, setup, 0, R_ID, '0);
      check_apb(setup, $sformatf("ID read set up at E%0d", setup));
      tb_log::check_eq(apb_rdata, ID_VALUE, $sformatf("reset_first: ID read set up at E%0d", setup));
      tb_log::result($sformatf("reset_first_apb_e%0d_done", setup), $sformatf("E%0d", apb_done_edge),
                     "edge", $sformatf("E%0d to E%0d", setup + 1, setup + 33));
    end
    tb_log::check_eq(env.mem.bursts, bursts_at, "reset_first: bursts after the idle resets");

    // Ready high in and out of reset: nothing before E2, then the first burst taken at once
    tb_log::info("reset_first: AWREADY and WREADY high through the reset");
    begin
      tb_setup a = new(0);
      tb_setup s = new(1);
      longint unsigned stalls_at;
      int unsigned first;
      env.load_window(0, 0, 10, 1);
      a.raw = 1;
      a.fs_count = 16;
      a.slot_log2 = 14;
      a.slot_count = 4;
      env.configure(0, a);
      env.dig.cfg[0].period = 2;
      env.dig.start(0);
      for (int waited = 0; waited < 60000 && env.mem.outstanding == 0 &&
           env.mem.w_open.size() == 0; waited++)
        env.wait_cycles(1);
      tb_log::check(env.mem.outstanding != 0 || env.mem.w_open.size() != 0,
                    "reset_first: no burst in flight before the reset");
      env.mem.ready_always = 1;
      enter_reset();
      env.mem.aw_stall_pct = 0;
      env.mem.w_stall_pct = 0;
      bursts_at = env.mem.bursts;
      release_stepped(ch, 0, 0, 0, R_CH_STATE, '0);
      tb_log::check_eq(apb_rdata, 0, "reset_first: CH_STATE read set up at E0");
      env.wait_cycles(500);
      tb_log::check_eq(env.mem.bursts, bursts_at,
                       "reset_first: bursts after a reset with AWREADY high");
      tb_log::check_eq(env.mem.w_open.size(), 0,
                       "reset_first: data beats after a reset with WREADY high");

      // Run a channel and check its first burst and every record
      stalls_at = env.mem.stall_cycles;
      first = env.mem.bursts;
      s.log2n = 6;
      s.hop = 64;
      s.log2p = 6;
      s.slot_log2 = 8;
      env.load_window(1, 0, 6, 2);
      s.table_id = 1;
      run_frames(1, s, 4, 2);
      tb_log::check(env.mem.bursts > first && env.mem.log[first].responded, $sformatf(
                    "reset_first: first burst after the reset not written, %0d bursts",
                    env.mem.bursts - first));
      tb_log::check_eq(env.mem.stall_cycles, stalls_at,
                       "reset_first: cycles with a burst offered and not taken");
      env.mem.ready_always = 0;
    end
  endtask
endclass

// Drains of a raw 8192-point channel while histogram records of two other channels keep the port
// busy, each timed against the draining bound with the histogram bursts of the drain counted
class test_drain_hist extends tb_hist_base;
  localparam longint unsigned DRAIN_BOUND = 32768;
  int rounds = 6;

  function new(tb_env env);
    super.new(env, "drain_hist");
    tb_log::watchdog = 64'd3_000_000;
    void'($value$plusargs("rounds=%d", rounds));
  endfunction

  // Load an 8192-point window into a table and the next one
  task automatic load_window_8192(int table_id, int kind);
    for (int i = 0; i < 4096; i += 2) begin
      bit [15:0] c0 = tb_env::window_coef(kind, 13, i);
      bit [15:0] c1 = tb_env::window_coef(kind, 13, i + 1);
      int t = table_id + i / 2048;
      int entry = i % 2048;
      env.apb.wr(TABLE_BASE + 16'(t) * 16'h1000 + 16'(2 * entry), {c1, c0});
      hth_m_table_write(t, entry, int'(c0));
      hth_m_table_write(t, entry + 1, int'(c1));
    end
  endtask

  // Histogram bursts issued from burst index first on, in the rings of channels 1 and 2
  function int unsigned hist_bursts_since(int unsigned first);
    int unsigned found[$];
    int unsigned count = 0;
    for (int ch = 1; ch <= 2; ch++) begin
      tb_hist_set h = env.hist.cfg[ch];
      env.mem.bursts_in(h.ring_base, longint'(h.slot_count) << h.slot_log2, first, found);
      count += found.size();
    end
    return count;
  endfunction

  task automatic body();
    tb_setup raw = make_setup(0, 13, 1, 10, 4096, 32, 0);
    tb_setup trace1 = make_setup(1, 10, 0, 10, 1024, 4, 32);
    tb_setup trace2 = make_setup(2, 10, 0, 10, 1024, 4, 36);
    int chans[$] = '{1, 2};
    longint unsigned drain_max = 0;
    longint unsigned stalled_max = 0;
    int unsigned hist_min = '1;
    int unsigned hist_total = 0;
    bit ok;

    load_window_8192(0, 1);
    env.load_window(2, 0, 10, 2);
    raw.slot_count = 4;
    trace1.table_id = 2;
    trace2.table_id = 2;
    env.mem.aw_stall_pct = 10;
    env.mem.w_stall_pct  = 10;

    // Two histograms of 16,384 cells, a record every two frames
    start_hist(1, trace1, hist_set(1, 10, 4, 6, 1400, 2, 0, 16), 8);
    start_hist(2, trace2, hist_set(2, 10, 4, 6, 1400, 2, 16, 16), 8);
    set_stream(0, 2);
    prepare(0, raw, 0, 0);
    env.dig.start(1);
    env.dig.start(2);

    for (int round = 0; round < rounds; round++) begin
      longint unsigned start, last_busy, stalls_at, took, allowed;
      int unsigned first_burst, hist_bursts;
      bit [31:0] status;
      bit seen;
      bit over = 0;

      // Run the raw channel until its frames are on the engines, at a phase that moves each round
      enable(0, 1, ok);
      if (!ok) begin
        tb_log::error("drain_hist: the raw channel was not enabled");
        break;
      end
      env.dig.start(0);
      begin
        bit [31:0] frames_at, frames;
        int unsigned waited = 0;
        env.read_counter(0, C_FRAMES, frames_at);
        do begin
          env.wait_cycles(500);
          waited += 500;
          env.read_counter(0, C_FRAMES, frames);
        end while (frames < frames_at + 2 && waited < 200000);
        tb_log::check(frames >= frames_at + 2, $sformatf(
                      "drain_hist: round %0d, %0d raw frames after %0d cycles", round,
                      frames - frames_at, waited));
      end
      env.wait_cycles(1700 * round);
      wait_readout(1 + round % 2, 20000, seen);
      tb_log::check(seen, $sformatf("drain_hist: round %0d, no histogram burst in flight", round));

      // Disable and time the drain
      env.dig.stop(0);
      env.dig.wait_quiet(0);
      begin
        bit [31:0] frames, drops, sample_drops;
        env.read_counter(0, C_FRAMES, frames);
        env.read_counter(0, C_FRAME_DROPS, drops);
        env.read_counter(0, C_SAMPLE_DROPS, sample_drops);
        tb_log::info($sformatf(
                     "drain_hist: round %0d, ch0 has %0d samples, %0d frames, %0d dropped, %0d samples dropped, %0d records",
                     round, env.dig.accepted(0), frames, drops, sample_drops, env.sb.published[0]));
      end
      first_burst = env.mem.bursts;
      stalls_at = env.mem.stall_cycles;
      env.apb.wr(ch_addr(0, C_CTRL), 32'h0);
      start = env.dig.cycle;
      hth_m_disable(0);
      last_busy = start;
      forever begin
        longint unsigned asked = env.dig.cycle;
        env.ch_status(0, status);
        if (!status[ST_DRAINING]) break;
        last_busy = asked;
        allowed = DRAIN_BOUND + (env.mem.stall_cycles - stalls_at);
        if (last_busy - start > allowed) begin
          over = 1;
          break;
        end
        env.sb.check_ring(0);
      end
      took = last_busy - start;
      hist_bursts = hist_bursts_since(first_burst);
      tb_log::check(!over, $sformatf(
                    "drain_hist: round %0d, still draining %0d cycles after the enable fell, bound %0d (%0d stalled)",
                    round, took, DRAIN_BOUND + (env.mem.stall_cycles - stalls_at),
                    env.mem.stall_cycles - stalls_at));
      tb_log::check(hist_bursts != 0, $sformatf(
                    "drain_hist: round %0d, no histogram burst during the drain", round));
      tb_log::info($sformatf(
                   "drain_hist: round %0d, drained in at most %0d cycles, %0d stalled, %0d bursts of which %0d histogram",
                   round, took, env.mem.stall_cycles - stalls_at, env.mem.bursts - first_burst,
                   hist_bursts));
      if (took > drain_max) drain_max = took;
      if (env.mem.stall_cycles - stalls_at > stalled_max) stalled_max = env.mem.stall_cycles - stalls_at;
      if (hist_bursts < hist_min) hist_min = hist_bursts;
      hist_total += hist_bursts;

      // Check the raw records published during the drain, then free the ring
      hth_m_drained(0);
      env.sb.check_ring(0);
      tb_log::check(env.sb.mismatched[0] == 0, $sformatf(
                    "drain_hist: round %0d, %0d raw records differ", round, env.sb.mismatched[0]));
      env.sb.active[0] = 0;
      env.mem.remove_regions(0);
    end

    // Close the histogram channels and check every record
    foreach (chans[i]) env.dig.stop(chans[i]);
    foreach (chans[i]) env.dig.wait_quiet(chans[i]);
    foreach (chans[i]) begin
      wait_traces(chans[i]);
      finish_hist(chans[i], "drain_hist");
    end
    tb_log::result("drain_hist_max", $sformatf("%0d", drain_max), "cycles",
                   $sformatf("<= 32768 + stalled cycles (at most %0d stalled)", stalled_max));
    tb_log::result("drain_hist_hist_bursts", $sformatf("%0d", hist_total), "bursts",
                   $sformatf("at least 1 in every drain (fewest %0d)", hist_min));
    hist_results("drain_hist", chans);
  endtask
endclass
