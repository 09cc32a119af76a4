// Register unit testbench: admission, draining and reset

module tb_regs_adm;
  import hth_pkg::*;
  import hth_regs_pkg::*;

  localparam int unsigned WATCHDOG = 3000000;
  localparam int unsigned CHECKED_MAX = 160;
  localparam int unsigned PLAIN_MAX = 32;
  localparam longint SPEC_ADM_LIMIT = 117964;
  localparam longint SPEC_BEATS_LIMIT = 58982;
  localparam longint WIDE_ENGINE_LIMIT = 262143;
  // Raw unload of N points (column) beside a smallest N of N_min (row), without and with the
  // histogram share, as admission takes it
  // verilog_format: off
  localparam longint SPEC_RAW_UNLOAD[6:13][6:13] = '{
      '{343, 457, 717, 1165, 2142, 3831, 7482, 10302},
      '{ -1, 327, 528,  859, 1601, 2820, 5531,  8350},
      '{ -1,  -1, 479,  772, 1438, 2505, 4912,  7732},
      '{ -1,  -1,  -1,  646, 1254, 2206, 4381,  7201},
      '{ -1,  -1,  -1,   -1, 1154, 2011, 3998,  6818},
      '{ -1,  -1,  -1,   -1,   -1, 1968, 3911,  6731},
      '{ -1,  -1,  -1,   -1,   -1,   -1, 3888,  6708},
      '{ -1,  -1,  -1,   -1,   -1,   -1,   -1,  6696}
  };
  localparam longint SPEC_RAW_UNLOAD_SHARE[6:13][6:13] = '{
      '{688, 832, 1152, 1719, 2933, 5098, 9700, 12929},
      '{ -1, 415,  645, 1032, 1887, 3333, 6496,  9725},
      '{ -1,  -1,  578,  914, 1665, 2904, 5653,  8882},
      '{ -1,  -1,   -1,  774, 1448, 2532, 4972,  8201},
      '{ -1,  -1,   -1,   -1, 1290, 2262, 4477,  7706},
      '{ -1,  -1,   -1,   -1,   -1, 2196, 4346,  7575},
      '{ -1,  -1,   -1,   -1,   -1,   -1, 4320,  7549},
      '{ -1,  -1,   -1,   -1,   -1,   -1,   -1,  7536}
  };
  // verilog_format: on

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
  logic         [    NUM_CH-1:0]                 fired;
  logic         [    NUM_CH-1:0][RING_IDX_W-1:0] cons_idx;
  logic         [    NUM_CH-1:0][RING_IDX_W-1:0] prod_idx;
  logic                                          coef_wr_valid;
  logic                                          coef_wr_ready;
  coef_wr_t                                      coef_wr;
  logic                                          mask_wr_valid;
  logic                                          mask_wr_ready;
  mask_wr_t                                      mask_wr;
  ch_evt_t      [    NUM_CH-1:0]                 intake_evt;
  ch_evt_t      [    NUM_CH-1:0]                 sched_evt;
  ch_evt_t      [    NUM_CH-1:0]                 trig_evt;
  ch_evt_t      [    NUM_CH-1:0]                 dma_evt;
  ch_evt_t      [    NUM_CH-1:0]                 fstore_evt;
  logic         [    NUM_CH-1:0]                 ch_busy;
  logic         [    NUM_CH-1:0]                 cap_active;
  logic         [    NUM_CH-1:0][     SEQ_W-1:0] arm_seq;
  logic         [   NUM_ENG-1:0]                 disp_valid;
  logic         [   NUM_ENG-1:0]                 disp_ready;
  frame_desc_t  [   NUM_ENG-1:0]                 disp_desc;
  hist_cfg_t    [    NUM_CH-1:0]                 hist_cfg;
  hist_static_t [    NUM_CH-1:0]                 hist_static;
  logic         [    NUM_CH-1:0]                 hist_take;
  logic                                          hist_share;
  logic         [    NUM_CH-1:0]                 geom_busy;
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
      .i_arm_seq      (arm_seq),
      .i_disp_valid   (disp_valid),
      .i_disp_ready   (disp_ready),
      .i_disp_desc    (disp_desc),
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

  // Second engine with the engine limit raised, so that the beats limit and the queue bound can
  // be the only reason for a refusal. The testbench drives its inputs with whole states.
  logic                                        wide_start;
  logic        [     CH_W-1:0]                 wide_target;
  resv_cfg_t                                   wide_resv_new;
  logic        [   NUM_CH-1:0]                 wide_counted;
  shadow_cfg_t [   NUM_CH-1:0]                 wide_cfg;
  resv_cfg_t   [   NUM_CH-1:0]                 wide_resv;
  logic        [   NUM_CH-1:0][    GCNT_W-1:0] wide_fs_count;
  logic        [   NUM_CH-1:0]                 wide_hold;
  shadow_cfg_t [   NUM_CH-1:0]                 wide_old_cfg;
  logic        [   NUM_CH-1:0][   LOG2N_W-1:0] wide_old_nmin;
  logic        [   NUM_CH-1:0]                 wide_hist_on;
  logic        [   NUM_CH-1:0]                 wide_hist_busy;
  zoom_cfg_t   [   NUM_CH-1:0]                 wide_zoom;
  logic        [   NUM_CH-1:0][ADM_ZLAT_W-1:0] wide_old_zoom_lat;
  logic                                        wide_busy;
  logic                                        wide_done;
  logic                                        wide_admit;
  logic        [ADM_SUM_W-1:0]                 wide_used;
  logic        [ADM_SUM_W-1:0]                 wide_beats;

  hth_regs_adm #(
      .ENGINE_LIMIT(WIDE_ENGINE_LIMIT)
  ) u_wide (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_start          (wide_start),
      .i_kind           (ADM_RESV),
      .i_target         (wide_target),
      .i_target_shadow  (1'b0),
      .i_resv_new       (wide_resv_new),
      .i_counted        (wide_counted),
      .i_pending        ('0),
      .i_committed      (wide_cfg),
      .i_shadow         (wide_cfg),
      .i_zoom_committed (wide_zoom),
      .i_zoom_shadow    (wide_zoom),
      .i_hist_on        (wide_hist_on),
      .i_hist_pending_on('0),
      .i_hist_busy      (wide_hist_busy),
      .i_resv           (wide_resv),
      .i_fs_count       (wide_fs_count),
      .i_hold           (wide_hold),
      .i_old_cfg        (wide_old_cfg),
      .i_old_nmin       (wide_old_nmin),
      .i_old_zoom_lat   (wide_old_zoom_lat),
      .o_busy           (wide_busy),
      .o_done           (wide_done),
      .o_admit          (wide_admit),
      .o_used           (wide_used),
      .o_beats          (wide_beats)
  );

  // Third engine at the specification's limit, driven with the same whole states
  logic                 spec_busy;
  logic                 spec_done;
  logic                 spec_admit_seen;
  logic [ADM_SUM_W-1:0] spec_used;
  logic [ADM_SUM_W-1:0] spec_beats;

  hth_regs_adm u_spec (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_start          (wide_start),
      .i_kind           (ADM_RESV),
      .i_target         (wide_target),
      .i_target_shadow  (1'b0),
      .i_resv_new       (wide_resv_new),
      .i_counted        (wide_counted),
      .i_pending        ('0),
      .i_committed      (wide_cfg),
      .i_shadow         (wide_cfg),
      .i_zoom_committed (wide_zoom),
      .i_zoom_shadow    (wide_zoom),
      .i_hist_on        (wide_hist_on),
      .i_hist_pending_on('0),
      .i_hist_busy      (wide_hist_busy),
      .i_resv           (wide_resv),
      .i_fs_count       (wide_fs_count),
      .i_hold           (wide_hold),
      .i_old_cfg        (wide_old_cfg),
      .i_old_nmin       (wide_old_nmin),
      .i_old_zoom_lat   (wide_old_zoom_lat),
      .o_busy           (spec_busy),
      .o_done           (spec_done),
      .o_admit          (spec_admit_seen),
      .o_used           (spec_used),
      .o_beats          (spec_beats)
  );

  // Testbench view of one channel
  typedef struct {
    bit enabled;
    bit draining;
    int log2n;
    bit raw;
    int log2p;
    int hop;
    bit arm;
    int pre;
    int post;
    int frames;
    int period;
    int quantum;
    int fs_base;
    int fs_count;
    // Old set still counted after a commit that changed N, HOP or RAW
    bit has_old;
    int old_log2n;
    int old_nmin;
    bit old_raw;
    int old_log2p;
    int old_hop;
    bit old_arm;
    int old_pre;
    // HIST_EN of the set in force or pending, which turns the histogram share on
    bit hist;
    // STATUS.HIST_BUSY, which turns the share on also for a channel that is not counted
    bit hist_busy;
    // ZOOM_EN and LOG2D, and the largest chain latency of the old sets
    bit zoom;
    int log2d;
    longint old_zoom_lat;
  } chan_t;

  // Admission terms of one set
  typedef struct {
    longint n;
    longint s;
    longint u;
    longint c;
    longint g;
    longint b;
    longint w;
    longint hold;
    longint pin;
    longint hop;
    longint z;
  } set_cost_t;

  typedef chan_t state_t[NUM_CH];

  state_t      model;
  longint      lat_margin            [NUM_CH];
  longint      rate_margin           [NUM_CH];
  longint      blocking_term         [NUM_CH];
  longint      part_margin           [NUM_CH];
  longint      hold_time             [NUM_CH];
  longint      queue_margin          [NUM_CH];
  bit          ceil_inexact          [NUM_CH];
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycle = 0;
  int unsigned max_plain = 0;
  int unsigned max_checked = 0;
  int unsigned max_sums = 0;
  int unsigned drain_refusals = 0;
  int unsigned frame_refusals = 0;
  int unsigned wide_checks = 0;
  int unsigned wide_refusals = 0;
  int unsigned wide_beats_only = 0;
  int unsigned wide_queue_only = 0;
  int unsigned held_checks = 0;
  int unsigned spec_state_admits = 0;
  int unsigned big_states = 0;
  int unsigned held_refusals = 0;
  int unsigned releases = 0;
  int unsigned share_checks = 0;
  int unsigned share_refusals = 0;
  bit          keep_old = 0;
  int          next_seq              [NUM_CH];
  int          first_seq             [NUM_CH];
  state_t      last_cand;
  int          last_target = -1;
  state_t      edge_states           [     $];
  int          edge_targets          [     $];
  int          edge_wants            [     $];
  string       edge_reasons          [     $];
  int unsigned admitted              [     3];
  int unsigned refused               [     3];
  int unsigned fit_refused           [     3];
  string       kind_name             [     3] = '{"reservation", "enable", "commit"};

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED regs_adm: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // An old set must stay counted for the whole of a check; the simulator's assertion messages
  // do not fail the test, so the testbench watches this itself
  always @(posedge clk) begin
    if (rst_n && dut.u_adm.o_busy && dut.u_hold.i_freeze) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (dut.hold[ch] && !dut.u_hold.i_clear[ch]) begin
          #1;
          if (!dut.hold[ch]) fail($sformatf("old set of channel %0d dropped during a check", ch));
        end
      end
    end
  end

  // Histogram unit model: a rebuild of three cycles after each take that changes the geometry
  hist_cfg_t   [NUM_CH-1:0] hist_before;
  int unsigned              geom_left   [NUM_CH];

  always @(posedge clk) begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (rst_n && hist_take[ch] && (hist_cfg[ch].en != hist_before[ch].en ||
          hist_cfg[ch].log2r != hist_before[ch].log2r || hist_cfg[ch].step != hist_before[ch].step ||
          hist_cfg[ch].floor != hist_before[ch].floor)) begin
        geom_busy[ch] <= 1'b1;
        geom_left[ch] = 3;
      end else if (geom_left[ch] > 0) begin
        geom_left[ch]--;
        if (geom_left[ch] == 0) geom_busy[ch] <= 1'b0;
      end
    end
    hist_before = hist_cfg;
  end

  always @(posedge clk) begin
    coef_wr_ready <= coef_wr_valid && !coef_wr_ready;
    mask_wr_ready <= mask_wr_valid && !mask_wr_ready;
  end

  task automatic fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  task automatic expect_eq(string what, longint got, longint want);
    checks++;
    if (got != want) fail($sformatf("%s: got %0d, expected %0d", what, got, want));
  endtask

  // Charged unload of a set, from the Unload table of the specification
  function automatic longint unload_cycles(int log2n, bit raw, int nmin_log, bit share);
    longint u;
    if (!raw) return (64'd1 << log2n) / 8;
    u = share ? SPEC_RAW_UNLOAD_SHARE[nmin_log][log2n] : SPEC_RAW_UNLOAD[nmin_log][log2n];
    if (u < 0) $fatal(1, "no raw unload of %0d points beside %0d", 1 << log2n, 1 << nmin_log);
    return u;
  endfunction

  // Chain latency of a zoom set
  function automatic longint zoom_chain(bit zoom, int log2d);
    return zoom ? longint'(ZOOM_CHAIN_LAT[log2d>8?8 : log2d]) : 0;
  endfunction

  function automatic set_cost_t set_cost(int log2n, bit raw, int log2p, int hop, bit arm, int pre,
                                         longint nmin, longint umax, bit share,
                                         longint zoom_lat = 0);
    set_cost_t t;
    longint    a;
    t.n    = 64'd1 << log2n;
    t.s    = (log2n + 1) / 2;
    t.u    = unload_cycles(log2n, raw, $clog2(nmin), share);
    t.c    = t.s * (t.n / 8 + 16) + 32 + ((t.u > nmin / 8) ? t.u - nmin / 8 : 0);
    t.g    = t.c + ((umax > t.n / 8) ? umax - t.n / 8 : 0);
    t.b    = raw ? 4 + t.n / 2 : 4 + (64'd1 << log2p) / 8;
    t.w    = t.c + t.u - t.s * t.n / 8;
    a      = arm ? 1 : 0;
    t.hold = t.n / 8 + 32 + a * (t.c + t.u + 64 + 32);
    t.pin  = t.n + a * pre;
    t.hop  = hop;
    t.z    = ZOOM_PASS_LAT + zoom_lat;
    return t;
  endfunction

  function automatic longint max2(longint x, longint y);
    return (x > y) ? x : y;
  endfunction

  // Admission written from the formulas of the specification
  function automatic bit spec_admit(input state_t st, output longint a_sum, output longint q_sum,
                                    output string why, input longint engine_limit = SPEC_ADM_LIMIT);
    set_cost_t t     [NUM_CH];
    longint    nmin;
    longint    umax;
    longint    c_sum;
    longint    b_max;
    bit        any;
    bit        ok;
    bit        share;
    ok    = 1;
    why   = "";
    a_sum = 0;
    q_sum = 0;
    c_sum = 0;
    b_max = 0;
    nmin  = 8192;
    umax  = 0;
    any   = 0;
    share = share_of(st);
    for (int j = 0; j < NUM_CH; j++) begin
      if (st[j].enabled || st[j].draining) begin
        any  = 1;
        nmin = (64'd1 << st[j].log2n) < nmin ? (64'd1 << st[j].log2n) : nmin;
        if (st[j].has_old) begin
          nmin = (64'd1 << st[j].old_nmin) < nmin ? (64'd1 << st[j].old_nmin) : nmin;
        end
      end
    end
    // The raw unload depends on the smallest N, so the largest unload follows it
    for (int j = 0; j < NUM_CH; j++) begin
      if (st[j].enabled || st[j].draining) begin
        umax = max2(umax, unload_cycles(st[j].log2n, st[j].raw, $clog2(nmin), share));
        if (st[j].has_old) begin
          umax = max2(umax, unload_cycles(st[j].old_log2n, st[j].old_raw, $clog2(nmin), share));
        end
      end
    end
    if (!any) return 1;
    // A channel with an old set takes the larger of each term of its two sets
    for (int j = 0; j < NUM_CH; j++) begin
      if (!(st[j].enabled || st[j].draining)) continue;
      t[j] = set_cost(
          st[j].log2n,
          st[j].raw,
          st[j].log2p,
          st[j].hop,
          st[j].arm,
          st[j].pre,
          nmin,
          umax,
          share,
          zoom_chain(
              st[j].zoom, st[j].log2d)
      );
      if (st[j].has_old) begin
        set_cost_t o;
        o = set_cost(
            st[j].old_log2n,
            st[j].old_raw,
            st[j].old_log2p,
            st[j].old_hop,
            st[j].old_arm,
            st[j].old_pre,
            nmin,
            umax,
            share,
            st[j].old_zoom_lat
        );
        t[j].u = max2(t[j].u, o.u);
        t[j].c = max2(t[j].c, o.c);
        t[j].g = max2(t[j].g, o.g);
        t[j].b = max2(t[j].b, o.b);
        t[j].w = max2(t[j].w, o.w);
        t[j].hold = max2(t[j].hold, o.hold);
        t[j].pin = max2(t[j].pin, o.pin);
        t[j].hop = max2(t[j].hop, o.hop);
        t[j].z = max2(t[j].z, o.z);
      end
      if (t[j].b > b_max) b_max = t[j].b;
      if (st[j].frames >= 1) begin
        a_sum += st[j].frames * t[j].c;
        q_sum += st[j].frames * t[j].b;
        c_sum += t[j].c;
      end
    end
    if (a_sum > engine_limit) begin
      ok  = 0;
      why = {why, " engine"};
    end
    if (q_sum > SPEC_BEATS_LIMIT) begin
      ok  = 0;
      why = {why, " beats"};
    end
    for (int i = 0; i < NUM_CH; i++) begin
      longint p;
      longint k;
      longint bound;
      longint latency;
      longint hold;
      if (!(st[i].enabled || st[i].draining) || st[i].frames < 1) continue;
      p = st[i].period;
      k = 0;
      for (int j = 0; j < NUM_CH; j++) begin
        if (j != i && (st[j].enabled || st[j].draining) && t[j].g > k) k = t[j].g;
      end
      blocking_term[i] = k;
      bound = t[i].w + k + (c_sum - t[i].c) + (p * (a_sum - st[i].frames * t[i].c) + 65535) / 65536;
      rate_margin[i] = (st[i].frames - 1) * p - (65536 + bound);
      if (p < 1 || rate_margin[i] < 0) begin
        ok  = 0;
        why = {why, $sformatf(" rate%0d", i)};
      end
      latency = bound + t[i].c + t[i].u + 64 + 3 * (b_max + t[i].b) +
          (share ? 16 * ((3 * (b_max + t[i].b) + 255) / 256) : 0) + t[i].z;
      if (latency > 2 * p + 4000) begin
        ok  = 0;
        why = {why, $sformatf(" latency%0d", i)};
      end
      queue_margin[i] = bound - 63 * p;
      if (bound > 63 * p) begin
        ok  = 0;
        why = {why, $sformatf(" queue%0d", i)};
      end
      lat_margin[i] = latency - (2 * p + 4000);
      ceil_inexact[i] = ((p * (a_sum - st[i].frames * t[i].c)) % 65536) != 0;
      hold = bound + t[i].hold;
      hold_time[i] = hold;
      part_margin[i] = t[i].pin * p + t[i].hop * hold - 512 * st[i].fs_count * p;
      if (512 * st[i].fs_count * p < t[i].pin * p + t[i].hop * hold) begin
        ok  = 0;
        why = {why, $sformatf(" partition%0d", i)};
      end
    end
    return ok;
  endfunction

  // A commit that admission checks adds the committed set to the channel's old set
  function automatic chan_t open_old(input chan_t now, input chan_t next);
    chan_t c;
    c              = next;
    c.has_old      = now.has_old;
    c.old_log2n    = now.old_log2n;
    c.old_nmin     = now.old_nmin;
    c.old_raw      = now.old_raw;
    c.old_log2p    = now.old_log2p;
    c.old_hop      = now.old_hop;
    c.old_arm      = now.old_arm;
    c.old_pre      = now.old_pre;
    c.old_zoom_lat = now.old_zoom_lat;
    if (now.log2n == next.log2n && now.hop == next.hop && now.raw == next.raw &&
        now.log2p == next.log2p && now.arm == next.arm && now.pre == next.pre &&
        now.zoom == next.zoom && now.log2d == next.log2d)
      return c;
    c.has_old = 1;
    if (!now.has_old) begin
      c.old_log2n = now.log2n;
      c.old_nmin = now.log2n;
      c.old_raw = now.raw;
      c.old_log2p = now.log2p;
      c.old_hop = now.hop;
      c.old_arm = now.arm;
      c.old_pre = now.pre;
      c.old_zoom_lat = zoom_chain(now.zoom, now.log2d);
    end else begin
      c.old_log2n = now.old_log2n > now.log2n ? now.old_log2n : now.log2n;
      c.old_nmin = now.old_nmin < now.log2n ? now.old_nmin : now.log2n;
      c.old_raw = now.old_raw || now.raw;
      c.old_log2p = now.old_log2p > now.log2p ? now.old_log2p : now.log2p;
      c.old_hop = now.old_hop > now.hop ? now.old_hop : now.hop;
      c.old_arm = now.old_arm || now.arm;
      c.old_pre = now.old_pre > now.pre ? now.old_pre : now.pre;
      c.old_zoom_lat = max2(now.old_zoom_lat, zoom_chain(now.zoom, now.log2d));
    end
    return c;
  endfunction

  // The frame, and an armed set's frame and PRE samples, must fit the frame store partition
  function automatic bit spec_fits(input chan_t c);
    return ((1 << c.log2n) <= 512 * c.fs_count) &&
        (!c.arm || ((1 << c.log2n) + c.pre <= 512 * c.fs_count));
  endfunction

  // The histogram share of a state: a counted channel with HIST_EN in a set it may use
  function automatic bit share_of(input state_t st);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (((st[ch].enabled || st[ch].draining) && st[ch].hist) || st[ch].hist_busy) return 1;
    end
    return 0;
  endfunction

  task automatic count_share(input state_t st, input bit refused_now);
    if (share_of(st)) begin
      share_checks++;
      if (refused_now) share_refusals++;
    end
  endtask

  // Smallest PERIOD of channel ch that admission takes in a state, or -1 when none is
  function automatic int period_edge(input state_t st, input int ch);
    state_t probe;
    longint a_sum;
    longint q_sum;
    string  why;
    int     lo;
    int     hi;
    probe = st;
    lo = 1;
    hi = (1 << PERIOD_W) - 1;
    probe[ch].period = hi;
    if (!spec_admit(probe, a_sum, q_sum, why)) return -1;
    while (lo < hi) begin
      int mid;
      mid = (lo + hi) / 2;
      probe[ch].period = mid;
      if (spec_admit(probe, a_sum, q_sum, why)) hi = mid;
      else lo = mid + 1;
    end
    return lo;
  endfunction

  // Run a whole state through the second engine and compare it with the formulas at its limit
  task automatic wide_check(input state_t st, input int target, input int want = -1,
                            input string want_why = "");
    longint      a_sum;
    longint      q_sum;
    string       why;
    bit          admit;
    int unsigned waited;
    admit = spec_admit(st, a_sum, q_sum, why, WIDE_ENGINE_LIMIT);
    count_share(st, 0);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      wide_counted[ch]         = st[ch].enabled || st[ch].draining;
      wide_cfg[ch]             = shadow_reset();
      wide_cfg[ch].log2n       = LOG2N_W'(st[ch].log2n);
      wide_cfg[ch].out_raw     = st[ch].raw;
      wide_cfg[ch].log2p       = LOG2P_W'(st[ch].log2p);
      wide_cfg[ch].hop         = HOP_W'(st[ch].hop);
      wide_cfg[ch].arm         = st[ch].arm;
      wide_cfg[ch].pre         = 15'(st[ch].pre);
      wide_cfg[ch].post        = 16'(st[ch].post);
      wide_resv[ch].frames     = RESV_W'(st[ch].frames);
      wide_resv[ch].period     = PERIOD_W'(st[ch].period);
      wide_resv[ch].quantum    = QUANTUM_W'(st[ch].quantum);
      wide_fs_count[ch]        = GCNT_W'(st[ch].fs_count);
      wide_hold[ch]            = st[ch].has_old;
      wide_hist_on[ch]         = st[ch].hist;
      wide_hist_busy[ch]       = st[ch].hist_busy;
      wide_old_cfg[ch]         = shadow_reset();
      wide_old_cfg[ch].log2n   = LOG2N_W'(st[ch].old_log2n);
      wide_old_cfg[ch].out_raw = st[ch].old_raw;
      wide_old_cfg[ch].log2p   = LOG2P_W'(st[ch].old_log2p);
      wide_old_cfg[ch].hop     = HOP_W'(st[ch].old_hop);
      wide_old_cfg[ch].arm     = st[ch].old_arm;
      wide_old_cfg[ch].pre     = 15'(st[ch].old_pre);
      wide_old_nmin[ch]        = LOG2N_W'(st[ch].old_nmin);
      wide_zoom[ch]            = '0;
      wide_zoom[ch].en         = st[ch].zoom;
      wide_zoom[ch].log2d      = LOG2D_W'(st[ch].log2d);
      wide_zoom[ch].gain       = GAIN_W'($urandom);
      wide_zoom[ch].freq       = $urandom;
      wide_old_zoom_lat[ch]    = ADM_ZLAT_W'(st[ch].old_zoom_lat);
    end
    wide_target   = CH_W'(target);
    wide_resv_new = wide_resv[target];
    @(posedge clk);
    wide_start <= 1'b1;
    @(posedge clk);
    wide_start <= 1'b0;
    waited = 0;
    while (!wide_done && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (!wide_done) fail("raised-limit engine gave no decision within 200 cycles");
    #1;
    checks++;
    if (spec_busy) fail("engine at the specification's limit not done with the other");
    begin
      longint a_spec;
      longint q_spec;
      string  why_spec;
      bit     admit_spec;
      admit_spec = spec_admit(st, a_spec, q_spec, why_spec);
      expect_eq($sformatf(
                "decision at the specification's limit on channel %0d,%s", target, why_spec),
                spec_admit_seen, admit_spec);
      expect_eq("A at the specification's limit", spec_used, a_spec > 131071 ? 131071 : a_spec);
      expect_eq("Q at the specification's limit", spec_beats, q_spec > 131071 ? 131071 : q_spec);
      if (admit_spec) spec_state_admits++;
    end
    wide_checks++;
    expect_eq($sformatf("decision of the raised-limit engine on channel %0d,%s", target, why),
              wide_admit, admit);
    expect_eq("A of the raised-limit engine", wide_used, a_sum > 131071 ? 131071 : a_sum);
    expect_eq("Q of the raised-limit engine", wide_beats, q_sum > 131071 ? 131071 : q_sum);
    if (!admit) wide_refusals++;
    if (why == " beats") wide_beats_only++;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (why == $sformatf(" queue%0d", ch)) wide_queue_only++;
    end
    if (want >= 0) begin
      expect_eq($sformatf("specification decision at the raised limit,%s", why), admit, want);
      checks++;
      if (why != want_why) fail($sformatf("refused for%s, expected%s", why, want_why));
    end
  endtask

  function automatic logic [15:0] ch_addr(int ch, int offset);
    return 16'h1000 + 16'(ch * 16'h100) + 16'(offset);
  endfunction

  // Enables, commits, reservation writes and the admission sums may run the check
  function automatic bit may_check(input bit write, input logic [15:0] addr);
    if (!write) return addr == 16'h0010 || addr == 16'h0018;
    return addr[15:12] == 4'h1 && (addr[7:0] == 8'h00 || addr[7:0] == 8'h28 ||
                                   addr[7:0] == 8'h2C || addr[7:0] == 8'h30);
  endfunction

  // One APB transfer, timed from the access phase
  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     output logic [31:0] rd, output logic err, input bit now = 0);
    int unsigned waited;
    if (!now) @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= data;
    pstrb   <= write ? 4'hF : 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!pready && waited < 400);
    if (!write && may_check(write, addr) && waited > max_sums) max_sums = waited;
    if (may_check(write, addr)) begin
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

  task automatic wr(input logic [15:0] addr, input logic [31:0] data, input bit want_err = 0);
    logic [31:0] rd;
    logic        err;
    apb(1'b1, addr, data, rd, err);
    checks++;
    if (err !== want_err) begin
      fail($sformatf("write 0x%08h to 0x%04h: PSLVERR %0d, expected %0d", data, addr, err, want_err
           ));
    end
  endtask

  task automatic rd_get(input logic [15:0] addr, output logic [31:0] value);
    logic err;
    apb(1'b0, addr, '0, value, err);
    checks++;
    if (err !== 1'b0) fail($sformatf("read 0x%04h: PSLVERR", addr));
  endtask

  task automatic rd_expect(input logic [15:0] addr, input logic [31:0] want, input string what);
    logic [31:0] value;
    rd_get(addr, value);
    expect_eq($sformatf("%s (0x%04h)", what, addr), value, want);
  endtask

  // Read and clear a channel's events, expecting ADM_REFUSED and CFG_ERR as given
  task automatic expect_events(int ch, bit adm_refused, bit cfg_err, string what);
    logic [31:0] value;
    rd_get(ch_addr(ch, 'h08), value);
    expect_eq($sformatf("%s: ADM_REFUSED of channel %0d", what, ch), value[8], adm_refused);
    expect_eq($sformatf("%s: CFG_ERR of channel %0d", what, ch), value[6], cfg_err);
    wr(ch_addr(ch, 'h08), 32'h7FF);
  endtask

  // Compare ADM_USED and ADM_BEATS with the state in force
  task automatic check_sums(string what);
    longint a_sum;
    longint q_sum;
    string  why;
    void'(spec_admit(model, a_sum, q_sum, why));
    rd_expect(16'h0010, 32'(a_sum > 131071 ? 131071 : a_sum), {what, ": ADM_USED"});
    rd_expect(16'h0018, 32'(q_sum > 131071 ? 131071 : q_sum), {what, ": ADM_BEATS"});
    expect_eq({what, ": o_hist_share"}, hist_share, share_of(model));
  endtask

  function automatic chan_t blank_channel(int ch);
    chan_t c;
    c.enabled = 0;
    c.draining = 0;
    c.log2n = 6;
    c.raw = 0;
    c.log2p = 3;
    c.hop = 64;
    c.arm = 0;
    c.pre = 0;
    c.post = 0;
    c.frames = 0;
    c.period = 0;
    c.quantum = 0;
    c.fs_base = 8 * ch;
    c.fs_count = 8;
    c.has_old = 0;
    c.old_log2n = 6;
    c.old_nmin = 6;
    c.old_raw = 0;
    c.old_log2p = 3;
    c.old_hop = 64;
    c.old_arm = 0;
    c.old_pre = 0;
    c.hist = 0;
    c.hist_busy = 0;
    c.zoom = 0;
    c.log2d = 0;
    c.old_zoom_lat = 0;
    return c;
  endfunction

  // One frame of a channel taken by an engine; a frame of the new set ends the old set's count
  task automatic dispatch(int ch, int seq, int engine = 0);
    @(posedge clk);
    disp_valid[engine]    <= 1'b1;
    disp_ready[engine]    <= 1'b1;
    disp_desc[engine]     <= '0;
    disp_desc[engine].ch  <= CH_W'(ch);
    disp_desc[engine].seq <= SEQ_W'(seq);
    @(posedge clk);
    disp_valid[engine] <= 1'b0;
    disp_ready[engine] <= $urandom_range(1);
    if (model[ch].has_old && (seq - first_seq[ch]) >= 0) begin
      model[ch].has_old = 0;
      releases++;
    end
  endtask

  // Write the shadow set of a channel
  task automatic write_shadow(int ch, chan_t c);
    wr(ch_addr(ch, 'h40), 32'(c.log2n) | (32'(c.raw) << 4));
    wr(ch_addr(ch, 'h44), 32'(c.hop));
    wr(ch_addr(ch, 'h48), 32'(c.log2p));
    wr(ch_addr(ch, 'h4C), 32'(c.arm));
    wr(ch_addr(ch, 'h50), 32'(c.pre));
    wr(ch_addr(ch, 'h54), 32'(c.post));
    wr(ch_addr(ch, 'h58), 32'(c.hist) | 32'h40);
    wr(ch_addr(ch, 'h60), 32'(c.zoom) | (32'(c.log2d) << 4) | (32'($urandom_range(7)) << 8));
  endtask

  // Configure a disabled channel in full: static fields, committed set and reservation
  task automatic setup_channel(int ch, chan_t c);
    wr(ch_addr(ch, 'h10), 32'(c.fs_base) | (32'(c.fs_count) << 8));
    wr(ch_addr(ch, 'h14), 32'(1024 * ch) | (32'd1024 << 16));
    wr(ch_addr(ch, 'h18), 32'(ch) << 24);
    wr(ch_addr(ch, 'h1C), 32'd16 | (32'd4 << 16));
    wr(ch_addr(ch, 'h20), (32'(ch) << 24) | 32'h0080_0000);
    wr(ch_addr(ch, 'h24), 32'h0010_0000);
    // Four histogram granules and a ring of 64 KB slots for 256 columns of 16 rows
    wr(ch_addr(ch, 'h34), 32'(4 * ch) | (32'd4 << 8));
    wr(ch_addr(ch, 'h38), (32'(ch) << 24) | 32'h0040_0000);
    wr(ch_addr(ch, 'h3C), 32'd16 | (32'd4 << 16));
    write_shadow(ch, c);
    wr(ch_addr(ch, 'h00), 32'h2);
    wr(ch_addr(ch, 'h28), 32'(c.frames));
    wr(ch_addr(ch, 'h2C), 32'(c.period));
    wr(ch_addr(ch, 'h30), 32'(c.quantum));
    c.enabled  = 0;
    c.draining = model[ch].draining;
    model[ch]  = c;
  endtask

  // Reservation write: checked on an enabled channel, stored otherwise
  task automatic req_resv(int ch, int field, int value, int want = -1);
    state_t        cand;
    longint        a_sum;
    longint        q_sum;
    string         why;
    bit            admit;
    int            offset;
    logic   [31:0] readback;
    cand = model;
    case (field)
      0: cand[ch].frames = value & 'h7FF;
      1: cand[ch].period = value & 'hF_FFFF;
      default: cand[ch].quantum = value & 'hFFFF;
    endcase
    offset = 'h28 + 4 * field;
    why    = "";
    admit  = model[ch].enabled ? spec_admit(cand, a_sum, q_sum, why) : !model[ch].draining;
    last_cand   = cand;
    last_target = ch;
    count_share(cand, model[ch].enabled && !admit);
    if (want >= 0)
      expect_eq($sformatf(
                "specification decision on %0d to 0x%02h of channel %0d", value, offset, ch), admit,
                want);
    if (model[ch].enabled) begin
      if (admit) admitted[0]++;
      else refused[0]++;
    end
    if (model[ch].draining) drain_refusals++;
    wr(ch_addr(ch, offset), 32'(value), !admit);
    expect_events(ch, !admit && !model[ch].draining, model[ch].draining, $sformatf(
                  "reservation write%s", model[ch].draining ? " while draining" : why));
    if (admit) model = cand;
    case (field)
      0: readback = 32'(model[ch].frames);
      1: readback = 32'(model[ch].period);
      default: readback = 32'(model[ch].quantum);
    endcase
    rd_expect(ch_addr(ch, offset), readback, "reservation read back");
  endtask

  // Enable of a disabled channel whose configuration passes the other checks
  task automatic req_enable(int ch, int want = -1);
    state_t cand;
    longint a_sum;
    longint q_sum;
    string  why;
    bit     fits;
    bit     admit;
    cand = model;
    cand[ch].enabled = 1;
    fits = spec_fits(model[ch]);
    admit = spec_admit(cand, a_sum, q_sum, why) && fits;
    last_cand = cand;
    last_target = ch;
    count_share(cand, fits && !admit);
    if (!fits) why = " frame or N + PRE above the partition";
    if (want >= 0)
      expect_eq($sformatf("specification decision on the enable of channel %0d", ch), admit, want);
    if (!fits) fit_refused[1]++;
    else if (admit) admitted[1]++;
    else refused[1]++;
    wr(ch_addr(ch, 'h00), 32'h1, !admit);
    expect_events(ch, fits && !admit, !fits, $sformatf("enable%s", why));
    if (admit) model = cand;
    rd_expect(ch_addr(ch, 'h04),
              32'(model[ch].enabled) | (32'(model[ch].enabled && model[ch].arm) << 3),
              "STATUS after an enable");
  endtask

  // Commit on an enabled channel; an admitted one is acknowledged at once
  task automatic req_commit(int ch, chan_t c, int want = -1);
    state_t cand;
    longint a_sum;
    longint q_sum;
    string  why;
    bit     fits;
    bit     admit;
    bit     changes;
    cand = model;
    cand[ch].log2n = c.log2n;
    cand[ch].raw = c.raw;
    cand[ch].log2p = c.log2p;
    cand[ch].hop = c.hop;
    cand[ch].arm = c.arm;
    cand[ch].pre = c.pre;
    cand[ch].post = c.post;
    cand[ch].zoom = c.zoom;
    cand[ch].log2d = c.log2d;
    cand[ch] = open_old(model[ch], cand[ch]);
    // The committed set stays in force until the commit is taken, so either HIST_EN counts
    cand[ch].hist = c.hist || model[ch].hist;
    changes = (c.log2n != model[ch].log2n) || (c.raw != model[ch].raw) ||
        (c.log2p != model[ch].log2p) || (c.hop != model[ch].hop) || (c.arm != model[ch].arm) ||
        (c.pre != model[ch].pre) || (c.hist && !model[ch].hist) || (c.zoom != model[ch].zoom) ||
        (c.log2d != model[ch].log2d);
    why = "";
    fits = spec_fits(cand[ch]);
    admit = (changes ? spec_admit(cand, a_sum, q_sum, why) : 1'b1) && fits;
    last_cand = cand;
    last_target = ch;
    if (changes) count_share(cand, fits && !admit);
    if (!fits) why = " frame or N + PRE above the partition";
    if (want >= 0)
      expect_eq($sformatf("specification decision on the commit of channel %0d", ch), admit, want);
    if ((1 << c.log2n) > 512 * model[ch].fs_count) frame_refusals++;
    if (!fits) begin
      fit_refused[2]++;
    end else if (changes) begin
      if (admit) admitted[2]++;
      else refused[2]++;
    end
    write_shadow(ch, c);
    wr(ch_addr(ch, 'h00), 32'h3, !admit);
    expect_events(ch, fits && !admit, !fits, $sformatf("commit%s", why));
    if (cand[ch].has_old) held_checks++;
    if (cand[ch].has_old && !admit) held_refusals++;
    if (admit) begin
      checks++;
      if (!commit_req[ch]) fail($sformatf("no commit request on channel %0d", ch));
      take_commit(ch);
      model = cand;
      model[ch].hist = c.hist;
      if (cand[ch].has_old && !model[ch].has_old) fail("old set lost at a commit");
      // Dispatch the first frame of the new set at once, unless the case keeps the old set
      if (!keep_old && model[ch].has_old) dispatch(ch, first_seq[ch], $urandom_range(1));
      check_held(ch);
    end else begin
      rd_expect(ch_addr(ch, 'h04), 32'h1 | (32'(model[ch].arm) << 3),
                "STATUS after a refused commit");
      write_shadow(ch, model[ch]);
    end
    expect_committed(ch, "after a commit");
  endtask

  // Acknowledge a pending commit at a frame start whose sequence number the intake gives a
  // cycle later
  task automatic take_commit(int ch);
    first_seq[ch] = next_seq[ch];
    next_seq[ch] += 1 + $urandom_range(3);
    @(posedge clk);
    commit_ack[ch] <= 1'b1;
    arm_seq[ch]    <= SEQ_W'($urandom);
    @(posedge clk);
    commit_ack[ch] <= 1'b0;
    arm_seq[ch]    <= SEQ_W'(first_seq[ch]);
    @(posedge clk);
    arm_seq[ch] <= SEQ_W'($urandom);
  endtask

  // The register block's count with the old set against the testbench's
  task automatic check_held(int ch);
    @(posedge clk);
    #1;
    checks++;
    if (dut.hold[ch] !== model[ch].has_old) begin
      fail($sformatf(
           "channel %0d counted with its old set %0d, expected %0d",
           ch,
           dut.hold[ch],
           model[ch].has_old
           ));
    end
  endtask

  task automatic expect_committed(int ch, string what);
    rd_expect(ch_addr(ch, 'h80), 32'(model[ch].log2n) | (32'(model[ch].raw) << 4), {
              what, ": committed FFT_CFG"});
    rd_expect(ch_addr(ch, 'h84), 32'(model[ch].hop), {what, ": committed HOP"});
    rd_expect(ch_addr(ch, 'h8C), 32'(model[ch].arm), {what, ": committed TRIG_CFG"});
    rd_expect(ch_addr(ch, 'h90), 32'(model[ch].pre), {what, ": committed PRE"});
  endtask

  // Commit on a draining channel, refused for its configuration with the sets kept
  task automatic req_commit_draining(int ch, chan_t c, logic [31:0] ctrl);
    write_shadow(ch, c);
    drain_refusals++;
    wr(ch_addr(ch, 'h00), ctrl, 1);
    expect_events(ch, 0, 1, $sformatf("CTRL 0x%0h while draining", ctrl));
    rd_expect(ch_addr(ch, 'h04), 32'h2, "STATUS after a commit refused while draining");
    expect_committed(ch, "commit refused while draining");
    write_shadow(ch, model[ch]);
  endtask

  // Disable with the channel held busy, so that it keeps draining
  task automatic req_disable(int ch);
    ch_busy[ch] <= 1'b1;
    wr(ch_addr(ch, 'h00), 32'h0);
    model[ch].enabled  = 0;
    model[ch].draining = 1;
    model[ch].has_old  = 0;
    rd_expect(ch_addr(ch, 'h04), 32'h2, "STATUS of a draining channel");
    check_held(ch);
  endtask

  task automatic release_channel(int ch);
    ch_busy[ch] <= 1'b0;
    repeat (10) @(posedge clk);
    model[ch].draining = 0;
    rd_expect(ch_addr(ch, 'h04), 32'h0, "STATUS after draining");
  endtask

  // Random channel configuration that passes every check but admission and, when armed, the
  // partition fit of N + PRE
  function automatic chan_t random_channel(int ch);
    chan_t c;
    int    period_log;
    c = blank_channel(ch);
    c.log2n = 6 + $urandom_range(7);
    c.raw = ($urandom_range(4) == 0);
    c.log2p = 3 + $urandom_range((c.log2n > 10 ? 10 : c.log2n) - 3);
    c.hop = (1 << c.log2n) / 4 + $urandom_range((1 << c.log2n) * 3 / 4);
    c.arm = !c.raw && ($urandom_range(3) == 0);
    c.pre = c.arm ? $urandom_range(2000) : 0;
    c.post = $urandom_range(2000);
    // An 8192-point set needs 16 granules, more than a channel's eight here, so it is refused
    if (c.log2n > 12) c.fs_count = 1 + $urandom_range(7);
    else
      c.fs_count = ((1 << c.log2n) + 511) / 512 + $urandom_range(8 - ((1 << c.log2n) + 511) / 512);
    period_log = 6 + $urandom_range(11);
    c.period   = (1 << period_log) + $urandom_range(1 << period_log);
    c.frames   = (65536 + $urandom_range(6000) + c.period - 1) / c.period + $urandom_range(2);
    if (c.frames < 1) c.frames = 1;
    if (c.frames > 2047) c.frames = 2047;
    if ($urandom_range(3) == 0) c.frames = 0;
    if ($urandom_range(15) == 0) c.period = 0;
    c.quantum = $urandom_range(65535);
    c.hist = !c.raw && c.log2p <= 8 && ($urandom_range(5) == 0);
    c.zoom = ($urandom_range(3) == 0);
    c.log2d = $urandom_range(8);
    return c;
  endfunction

  // Edge of one parameter: the last admitted value and the first refused one
  task automatic directed_edges();
    state_t probe;
    longint a_sum;
    longint q_sum;
    string  why;
    chan_t  c;
    int     edge_value;

    $display("regs_adm: engine limit, admitted at the largest sum below it");
    c = blank_channel(0);
    c.log2n = 10;
    c.log2p = 7;
    c.hop = 1024;
    c.frames = 11;
    c.period = 8000;
    setup_channel(0, c);
    c = blank_channel(1);
    c.log2n = 6;
    c.log2p = 6;
    c.hop = 16;
    c.frames = 1041;
    c.period = 70;
    setup_channel(1, c);
    req_enable(0, 1);
    req_enable(1, 1);
    req_resv(1, 0, 1042, 1);
    check_sums("engine limit");
    rd_expect(16'h0010, 32'd117960, "ADM_USED at the engine limit");
    $display("regs_adm: engine limit, one more frame refused");
    req_resv(1, 0, 1043, 0);
    rd_expect(16'h0010, 32'd117960, "ADM_USED after the refused frame");
    req_resv(1, 2, 77, 1);
    req_disable(0);
    req_disable(1);
    release_channel(0);
    release_channel(1);
    check_sums("after the engine limit");

    // Every RESERVE that keeps A within its limit also misses the rate rule here
    $display("regs_adm: 64-point channel with PERIOD 200 beside two 4096-point raw channels");
    c = blank_channel(0);
    c.log2n = 12;
    c.raw = 1;
    c.log2p = 3;
    c.hop = 4096;
    c.frames = 4;
    c.period = 60000;
    c.fs_base = 0;
    c.fs_count = 24;
    setup_channel(0, c);
    c.fs_base = 24;
    setup_channel(1, c);
    c = blank_channel(2);
    c.log2n = 6;
    c.log2p = 6;
    c.frames = 313;
    c.period = 200;
    c.fs_base = 48;
    c.fs_count = 12;
    setup_channel(2, c);
    req_enable(0, 1);
    req_enable(1, 1);
    probe = model;
    probe[2].enabled = 1;
    checks++;
    if (spec_admit(
            probe, a_sum, q_sum, why
        ) || a_sum > SPEC_ADM_LIMIT ||
            why != " latency0 latency1 rate2 latency2 queue2 partition2") begin
      fail($sformatf(
           "64-point case is not refused by its rate, latency and queue: A %0d,%s", a_sum, why));
    end
    req_enable(2, 0);
    check_sums("latency refusal");
    req_disable(0);
    req_disable(1);
    release_channel(0);
    release_channel(1);

    $display("regs_adm: 4096-point raw channel at 80 MS/s and 50%% overlap with 32 frames");
    c = blank_channel(0);
    c.log2n = 12;
    c.raw = 1;
    c.log2p = 3;
    c.hop = 2048;
    c.frames = 32;
    c.period = 2048;
    c.fs_count = 16;
    setup_channel(0, c);
    req_enable(0, 0);
    c.frames = 0;
    setup_channel(0, c);
    req_enable(0, 1);
    req_resv(0, 1, 2048, 1);
    req_resv(0, 0, 32, 0);
    req_resv(0, 0, 31, 0);
    req_disable(0);
    release_channel(0);

    $display("regs_adm: beats sum of the most raw 4096-point frames admitted");
    c = blank_channel(0);
    c.log2n = 12;
    c.raw = 1;
    c.log2p = 3;
    c.hop = 4096;
    c.frames = 17;
    c.period = 14000;
    c.fs_count = 16;
    setup_channel(0, c);
    req_enable(0, 1);
    rd_expect(16'h0018, 32'd34884, "ADM_BEATS of 17 raw 4096-point frames");
    rd_expect(16'h0010, 32'd111792, "ADM_USED of 17 raw 4096-point frames");
    req_resv(0, 0, 18, 0);
    req_disable(0);
    release_channel(0);

    $display("regs_adm: rate edge of a raw 1024-point channel, (R - 1) P = 65536 + B");
    c = blank_channel(0);
    c.log2n = 10;
    c.raw = 1;
    c.log2p = 3;
    c.hop = 1024;
    c.frames = 5;
    c.period = 20000;
    c.fs_count = 16;
    setup_channel(0, c);
    req_enable(0, 1);
    req_resv(0, 1, 16957, 1);
    expect_eq("rate margin at RESERVE 5 and PERIOD 16957", rate_margin[0], 0);
    probe = model;
    probe[0].period = 16956;
    checks++;
    if (spec_admit(probe, a_sum, q_sum, why) || why != " rate0") begin
      fail($sformatf("rate edge is not refused by the rate alone:%s", why));
    end
    req_resv(0, 1, 16956, 0);
    req_resv(0, 0, 4, 0);
    req_resv(0, 0, 17, 1);

    $display("regs_adm: latency edge found by the testbench's own formulas");
    req_resv(0, 1, 8000, 1);
    req_resv(0, 0, 66, 1);
    req_resv(0, 0, 67, 0);
    edge_value = 8000;
    probe = model;
    while (edge_value > 700) begin
      probe[0].period = edge_value - 1;
      if (!spec_admit(probe, a_sum, q_sum, why)) break;
      edge_value--;
    end
    checks++;
    if (why != " latency0") fail($sformatf("latency edge refused for%s", why));
    $display("regs_adm: latency edge at PERIOD %0d", edge_value);
    req_resv(0, 1, edge_value - 1, 0);
    req_resv(0, 1, edge_value, 1);
    req_disable(0);
    release_channel(0);

    $display("regs_adm: partition edge of an armed channel");
    c = blank_channel(0);
    c.log2n = 11;
    c.log2p = 9;
    c.hop = 1024;
    c.arm = 1;
    c.pre = 3000;
    c.post = 100;
    c.frames = 22;
    c.period = 3277;
    edge_value = 16;
    probe = model;
    probe[0] = c;
    probe[0].enabled = 1;
    while (edge_value > 4) begin
      probe[0].fs_count = edge_value - 1;
      if (!spec_admit(probe, a_sum, q_sum, why)) break;
      edge_value--;
    end
    checks++;
    if (why != " partition0") fail($sformatf("partition edge refused for%s", why));
    $display("regs_adm: partition edge at COUNT %0d", edge_value);
    c.fs_count = edge_value - 1;
    setup_channel(0, c);
    req_enable(0, 0);
    c.fs_count = edge_value;
    setup_channel(0, c);
    req_enable(0, 1);
    $display("regs_adm: commit refused by admission, commits that change nothing checked");
    c.hop = 2048;
    req_commit(0, c, 0);
    c.hop  = 1024;
    c.post = 7;
    req_commit(0, c, 1);
    c.log2p = 8;
    req_commit(0, c, 1);

    $display("regs_adm: commits that change only PRE, at the edge of the partition bound");
    probe = model;
    edge_value = model[0].pre;
    while (edge_value < 32767) begin
      probe[0].pre = edge_value + 1;
      if (!spec_admit(probe, a_sum, q_sum, why)) break;
      edge_value++;
    end
    checks++;
    if (edge_value >= 32767 || why != " partition0") begin
      fail($sformatf("no PRE edge of the partition bound, last admitted %0d:%s", edge_value, why));
    end
    $display("regs_adm: partition met at PRE %0d, missed at %0d", edge_value, edge_value + 1);
    c.pre = edge_value + 1;
    req_commit(0, c, 0);
    c.pre = edge_value;
    req_commit(0, c, 1);
    c.pre = 8000;
    req_commit(0, c, 0);
    c.pre = 3000;
    req_commit(0, c, 1);
    req_disable(0);
    release_channel(0);

    // The rate rule refuses every state that the queue bound refuses within the engine limit
    $display("regs_adm: queue bound refused beside an unreserved 4096-point channel");
    c = blank_channel(0);
    c.log2n = 12;
    c.log2p = 3;
    c.hop = 4096;
    setup_channel(0, c);
    req_enable(0, 1);
    c = blank_channel(1);
    c.log2n = 6;
    c.log2p = 3;
    c.hop = 16;
    c.frames = 1093;
    c.period = 60;
    setup_channel(1, c);
    probe = model;
    probe[1].enabled = 1;
    checks++;
    if (spec_admit(probe, a_sum, q_sum, why) || why != " rate1 queue1") begin
      fail($sformatf("queue case is not refused by the queue bound and the rate:%s", why));
    end
    req_enable(1, 0);
    c.frames = 1120;
    c.period = 62;
    setup_channel(1, c);
    req_enable(1, 1);
    req_disable(1);
    req_disable(0);
    release_channel(1);
    release_channel(0);
  endtask

  // N + PRE of an armed set at the edge of its partition, on enable and commit
  task automatic partition_fit_edges();
    state_t probe;
    longint a_sum;
    longint q_sum;
    string  why;
    chan_t  c;
    $display("regs_adm: N + PRE of an unreserved armed channel at its four granules");
    c = blank_channel(3);
    c.log2n = 10;
    c.log2p = 7;
    c.hop = 1024;
    c.arm = 1;
    c.pre = 1025;
    c.post = 100;
    c.fs_base = 24;
    c.fs_count = 4;
    setup_channel(3, c);
    req_enable(3, 0);
    c.pre = 1024;
    setup_channel(3, c);
    req_enable(3, 1);
    c.pre = 1025;
    req_commit(3, c, 0);
    c.log2n = 9;
    c.hop   = 512;
    c.pre   = 1537;
    req_commit(3, c, 0);
    c.pre = 1536;
    req_commit(3, c, 1);
    c.log2n = 10;
    c.hop   = 1024;
    req_commit(3, c, 0);
    c.arm = 0;
    req_commit(3, c, 1);
    req_disable(3);
    release_channel(3);

    // Admission would refuse it too, but the configuration check comes first
    $display("regs_adm: reserved armed channel one sample past its partition, CFG_ERR alone");
    c = blank_channel(3);
    c.log2n = 10;
    c.log2p = 7;
    c.hop = 1024;
    c.arm = 1;
    c.pre = 1025;
    c.post = 100;
    c.frames = 10;
    c.period = 8000;
    c.fs_base = 24;
    c.fs_count = 4;
    probe = model;
    probe[3] = c;
    probe[3].enabled = 1;
    checks++;
    if (spec_admit(probe, a_sum, q_sum, why)) fail("reserved fit case admitted by admission");
    setup_channel(3, c);
    req_enable(3, 0);
  endtask

  // The beats limit and the queue bound at their edges, on the engine with the raised limit
  task automatic wide_limit_edges();
    state_t st;
    longint a_sum;
    longint q_sum;
    string  why;
    $display("regs_adm: beats limit with the engine limit raised to %0d", WIDE_ENGINE_LIMIT);
    for (int ch = 0; ch < NUM_CH; ch++) st[ch] = blank_channel(ch);
    // A raw 1024-point channel has the most beats per engine cycle
    st[0].enabled = 1;
    st[0].log2n = 10;
    st[0].raw = 1;
    st[0].hop = 1024;
    st[0].frames = 114;
    st[0].period = 1000000;
    st[0].fs_count = 16;
    void'(spec_admit(st, a_sum, q_sum, why, WIDE_ENGINE_LIMIT));
    expect_eq("Q of 114 raw 1024-point frames", q_sum, 58824);
    add_case(st, 0, 1, "");
    st[0].frames = 115;
    add_case(st, 0, 0, " beats");
    // Two raw channels share the frames, so that each one's latency bound holds the other's work
    st[0].frames = 57;
    st[1] = st[0];
    st[1].fs_base = 16;
    void'(spec_admit(st, a_sum, q_sum, why, WIDE_ENGINE_LIMIT));
    expect_eq("Q of two channels of 57 raw 1024-point frames", q_sum, 58824);
    add_case(st, 1, 1, "");
    st[1].frames = 58;
    void'(spec_admit(st, a_sum, q_sum, why, WIDE_ENGINE_LIMIT));
    expect_eq("Q of 57 and 58 raw 1024-point frames", q_sum, 59340);
    add_case(st, 1, 0, " beats");

    // Raw 8192-point records of 4,100 beats, which a 12-bit beat count would hold as 4
    for (int ch = 0; ch < NUM_CH; ch++) st[ch] = blank_channel(ch);
    st[0].enabled = 1;
    st[0].log2n = 13;
    st[0].raw = 1;
    st[0].hop = 8192;
    st[0].frames = 14;
    st[0].period = 1000000;
    st[0].fs_count = 20;
    void'(spec_admit(st, a_sum, q_sum, why, WIDE_ENGINE_LIMIT));
    expect_eq("Q of 14 raw 8192-point frames", q_sum, 57400);
    add_case(st, 0, 1, "");
    st[0].frames = 15;
    void'(spec_admit(st, a_sum, q_sum, why, WIDE_ENGINE_LIMIT));
    expect_eq("A of 15 raw 8192-point frames", a_sum, 194760);
    add_case(st, 0, 0, " beats");

    $display("regs_adm: queue bound with the engine limit raised to %0d", WIDE_ENGINE_LIMIT);
    for (int ch = 0; ch < NUM_CH; ch++) st[ch] = blank_channel(ch);
    // A 64-point channel at PERIOD 62 whose bound comes from an unreserved 4096-point channel
    st[0].enabled = 1;
    st[0].hop = 16;
    st[0].frames = 1140;
    st[0].period = 62;
    st[1].enabled = 1;
    st[1].hop = 16;
    st[1].frames = 101;
    st[1].period = 100000;
    st[2].enabled = 1;
    st[2].log2n = 12;
    st[2].hop = 4096;
    st[2].fs_base = 16;
    st[2].fs_count = 16;
    void'(spec_admit(st, a_sum, q_sum, why, WIDE_ENGINE_LIMIT));
    expect_eq("queue margin of channel 0 at RESERVE 101 of channel 1", queue_margin[0], 0);
    add_case(st, 1, 1, "");
    st[1].frames = 102;
    void'(spec_admit(st, a_sum, q_sum, why, WIDE_ENGINE_LIMIT));
    expect_eq("queue margin of channel 0 at RESERVE 102 of channel 1", queue_margin[0], 1);
    add_case(st, 1, 0, " queue0");
    // The same state refused through the period of channel 0
    st[1].frames = 101;
    st[0].period = 61;
    add_case(st, 0, 0, " queue0");
    st[0].period = 62;
    add_case(st, 0, 1, "");
    // Run the cases from one call, which keeps the simulator's build small
    foreach (edge_states[k])
      wide_check(edge_states[k], edge_targets[k], edge_wants[k], edge_reasons[k]);
  endtask

  task automatic add_case(input state_t st, input int target, input int want, input string reason);
    edge_states.push_back(st);
    edge_targets.push_back(target);
    edge_wants.push_back(want);
    edge_reasons.push_back(reason);
  endtask

  // Latency bound met with no cycle to spare, and missed by one cycle of a rounded-up term
  task automatic tight_latency_edge();
    state_t probe;
    longint a_sum;
    longint q_sum;
    string  why;
    chan_t  c;
    int     period_admit;
    int     period_refuse;
    $display("regs_adm: latency bound met exactly and missed by one cycle");
    c = blank_channel(0);
    c.log2n = 10;
    c.raw = 1;
    c.log2p = 3;
    c.hop = 1024;
    c.frames = 40;
    c.period = 6000;
    c.fs_count = 16;
    setup_channel(0, c);
    c = blank_channel(1);
    c.log2n = 10;
    c.log2p = 7;
    c.hop = 1024;
    c.frames = 41;
    c.period = 6000;
    c.fs_base = 16;
    setup_channel(1, c);
    req_enable(0, 1);
    req_enable(1, 1);
    // Both edges need the right parity of the latency, so try a few reservations of channel 1
    for (int frames = 41; frames < 60; frames++) begin
      period_admit = -1;
      period_refuse = -1;
      probe = model;
      probe[1].frames = frames;
      for (int p = 1100; p < 8000; p++) begin
        bit admit;
        probe[0].period = p;
        admit = spec_admit(probe, a_sum, q_sum, why);
        if (admit && lat_margin[0] == 0) period_admit = p;
        if (!admit && why == " latency0" && lat_margin[0] == 1 && ceil_inexact[0])
          period_refuse = p;
      end
      if (period_admit >= 0 && period_refuse >= 0) begin
        if (frames != model[1].frames) req_resv(1, 0, frames, 1);
        break;
      end
    end
    checks++;
    if (period_admit < 0 || period_refuse < 0) begin
      fail("no period meets the latency bound exactly or misses it by one cycle");
    end else begin
      $display("regs_adm: latency met exactly at PERIOD %0d, missed by one at PERIOD %0d",
               period_admit, period_refuse);
      req_resv(0, 1, period_admit, 1);
      req_resv(0, 1, period_refuse, 0);
    end
    req_disable(0);
    req_disable(1);
    release_channel(0);
    release_channel(1);

    $display("regs_adm: partition bound of an armed channel edged by HOP");
    c = blank_channel(2);
    c.log2n = 11;
    c.log2p = 9;
    c.hop = 512;
    c.arm = 1;
    c.pre = 3000;
    c.post = 100;
    c.frames = 22;
    c.period = 3277;
    c.fs_base = 24;
    c.fs_count = 13;
    setup_channel(2, c);
    req_enable(2, 1);
    probe = model;
    period_admit = -1;
    for (int hop = 512; hop <= 2048; hop++) begin
      probe[2].hop = hop;
      if (spec_admit(probe, a_sum, q_sum, why)) period_admit = hop;
    end
    probe[2].hop = period_admit + 1;
    checks++;
    if (period_admit < 512 || period_admit >= 2048 || spec_admit(
            probe, a_sum, q_sum, why
        ) || why != " partition2") begin
      fail($sformatf("no HOP edge of the partition bound, last admitted %0d", period_admit));
    end else begin
      $display("regs_adm: partition met at HOP %0d, missed at %0d by %0d sample-cycles",
               period_admit, period_admit + 1, part_margin[2]);
      c.hop = period_admit + 1;
      req_commit(2, c, 0);
      c.hop = period_admit;
      req_commit(2, c, 1);
    end
    req_disable(2);
    release_channel(2);

    // The hold time of a lone reserved channel does not depend on HOP or PRE, so both can be
    // solved for a partition margin of exactly 0 and exactly 1
    $display("regs_adm: partition bound met exactly and missed by one");
    c = blank_channel(4);
    c.log2n = 10;
    c.log2p = 7;
    c.hop = 1024;
    c.arm = 1;
    c.frames = 22;
    c.fs_count = 8;
    begin
      int     found_exact[3];
      int     found_one  [3];
      longint slack_base;
      found_exact = '{-1, -1, -1};
      found_one = '{-1, -1, -1};
      c.period = 4000;
      probe = model;
      probe[4] = c;
      probe[4].enabled = 1;
      void'(spec_admit(probe, a_sum, q_sum, why));
      slack_base = 512 * c.fs_count - 1024;
      for (int p = 3300; p < 9000; p++) begin
        for (int hop = 256; hop <= 1024; hop++) begin
          longint rest;
          rest = slack_base * p - hop * hold_time[4];
          if (found_exact[0] < 0 && rest >= 0 && rest % p == 0 && rest / p <= 30000) begin
            found_exact = '{p, hop, int'(rest / p)};
          end
          if (found_one[0] < 0 && rest + 1 >= 0 && (rest + 1) % p == 0 && (rest + 1) / p <= 30000)
          begin
            found_one = '{p, hop, int'((rest + 1) / p)};
          end
        end
      end
      checks++;
      if (found_exact[0] < 0 || found_one[0] < 0) begin
        fail("no PERIOD, HOP and PRE put the partition margin at exactly 0 and 1");
      end else begin
        $display(
            "regs_adm: margin 0 at PERIOD %0d HOP %0d PRE %0d, margin 1 at PERIOD %0d HOP %0d PRE %0d",
            found_exact[0], found_exact[1], found_exact[2], found_one[0], found_one[1],
            found_one[2]);
        for (int k = 0; k < 2; k++) begin
          c.period = (k == 0) ? found_exact[0] : found_one[0];
          c.hop    = (k == 0) ? found_exact[1] : found_one[1];
          c.pre    = (k == 0) ? found_exact[2] : found_one[2];
          probe[4] = c;
          probe[4].enabled = 1;
          void'(spec_admit(probe, a_sum, q_sum, why));
          expect_eq("partition margin of the edge case", part_margin[4], k);
          setup_channel(4, c);
          req_enable(4, k == 0);
          if (model[4].enabled) begin
            req_disable(4);
            release_channel(4);
          end
        end
      end
    end

    $display("regs_adm: rate edge of a lone 64-point channel at (R - 1) P = 65536 + B");
    c = blank_channel(5);
    c.log2p = 6;
    c.frames = 105;
    c.period = 630;
    setup_channel(5, c);
    req_enable(5, 0);
    c.period = 631;
    setup_channel(5, c);
    req_enable(5, 1);
    expect_eq("rate margin at RESERVE 105 and PERIOD 631", rate_margin[5], 0);
    req_resv(5, 0, 104, 0);
    req_resv(5, 1, 630, 0);
    req_resv(5, 1, 0, 0);
    req_resv(5, 0, 106, 1);
    req_resv(5, 1, 625, 1);
    req_resv(5, 1, 624, 0);
    req_disable(5);
    release_channel(5);
  endtask

  // A pending commit is checked as in force for later requests, but the sums follow the intake
  task automatic pending_commit();
    state_t after;
    state_t probe;
    longint a_sum;
    longint q_sum;
    longint a_after;
    string  why;
    chan_t  c;
    $display("regs_adm: sums and checks while a commit is pending");
    c = blank_channel(0);
    c.log2n = 8;
    c.log2p = 5;
    c.hop = 256;
    c.frames = 60;
    c.period = 1200;
    c.fs_count = 16;
    setup_channel(0, c);
    req_enable(0, 1);
    after = model;
    after[0].log2n = 11;
    after[0].log2p = 8;
    after[0].hop = 1024;
    checks++;
    if (!spec_admit(after, a_after, q_sum, why)) fail($sformatf("pending case refused:%s", why));
    c = after[0];
    write_shadow(0, c);
    wr(ch_addr(0, 'h00), 32'h3);
    expect_events(0, 0, 0, "pending commit");
    rd_expect(ch_addr(0, 'h04), 32'h5, "STATUS with a commit pending");
    check_sums("commit pending, old set in force");
    // A reservation that fits the old set but not the pending one is refused
    probe = model;
    probe[0].frames = 80;
    after[0].frames = 80;
    checks++;
    if (!spec_admit(probe, a_sum, q_sum, why) || spec_admit(after, a_sum, q_sum, why)) begin
      fail("pending case does not separate the old and the new set");
    end
    wr(ch_addr(0, 'h28), 32'd80, 1);
    expect_events(0, 1, 0, "reservation checked against the pending set");
    rd_expect(ch_addr(0, 'h28), 32'd60, "RESERVE after the refusal");
    take_commit(0);
    after[0].frames = 60;
    model[0] = open_old(model[0], after[0]);
    check_held(0);
    check_sums("commit taken, old set still counted");
    $display("regs_adm: old frame dispatched, then the first frame of the new set");
    dispatch(0, first_seq[0] - 1, 1);
    check_held(0);
    check_sums("old frame dispatched");
    dispatch(0, first_seq[0], 0);
    check_held(0);
    check_sums("first new frame dispatched");
    rd_expect(16'h0010, 32'(a_after), "ADM_USED once the old set has gone");
    req_disable(0);
    release_channel(0);
  endtask

  // Draining rules
  task automatic draining_rules();
    chan_t c;
    int    quiet_end;
    $display("regs_adm: draining state and its refusals");
    c = blank_channel(0);
    c.log2n = 10;
    c.log2p = 7;
    c.hop = 1024;
    c.frames = 80;
    c.period = 1000;
    setup_channel(0, c);
    req_enable(0, 1);
    ch_busy[0] <= 1'b1;
    wr(ch_addr(0, 'h00), 32'h0);
    model[0].enabled  = 0;
    model[0].draining = 1;
    checks++;
    if (enable[0] !== 1'b0) fail("o_enable still high after the disable");
    rd_expect(ch_addr(0, 'h04), 32'h2, "STATUS.DRAINING");
    rd_expect(16'h0008, 32'h0000_0100, "CH_STATE with channel 0 draining");
    check_sums("draining channel counts");
    wr(ch_addr(0, 'h10), 32'h0000_0800, 1);
    expect_events(0, 0, 1, "static write while draining");
    wr(ch_addr(0, 'h00), 32'h1, 1);
    expect_events(0, 0, 1, "enable while draining");
    rd_expect(ch_addr(0, 'h04), 32'h2, "STATUS after the refused enable");

    $display("regs_adm: reservation writes and commits refused while draining");
    req_resv(0, 0, 10, 0);
    req_resv(0, 1, 5000, 0);
    req_resv(0, 2, 300, 0);
    req_resv(0, 0, 80, 0);
    c = model[0];
    c.hop = 512;
    c.pre = 9;
    req_commit_draining(0, c, 32'h2);
    req_commit_draining(0, c, 32'h6);
    req_commit_draining(0, c, 32'h3);
    check_sums("draining channel after the refused writes");
    // Another channel on the draining channel's granules is refused for its configuration
    c = blank_channel(1);
    c.fs_base = 4;
    c.fs_count = 8;
    setup_channel(1, c);
    wr(ch_addr(1, 'h00), 32'h1, 1);
    expect_events(1, 0, 1, "enable over a draining partition");
    // A channel beside it that would break the engine limit with it is refused by admission
    c = blank_channel(1);
    c.log2n = 10;
    c.log2p = 7;
    c.hop = 1024;
    c.frames = 80;
    c.period = 1000;
    setup_channel(1, c);
    req_enable(1, 0);
    // Draining ends only after eight quiet cycles in a row
    repeat (3) begin
      ch_busy[0] <= 1'b0;
      repeat (7) @(posedge clk);
      ch_busy[0] <= 1'b1;
      @(posedge clk);
    end
    checks++;
    if (dut.draining[0] !== 1'b1) fail("draining ended after seven quiet cycles");
    ch_busy[0] <= 1'b0;
    quiet_end = -1;
    for (int k = 1; k <= 12; k++) begin
      @(posedge clk);
      #1;
      if (dut.draining[0] === 1'b0 && quiet_end < 0) quiet_end = k;
    end
    expect_eq("quiet cycles before draining ends", quiet_end, 8);
    model[0].draining = 0;
    rd_expect(16'h0008, 32'h0, "CH_STATE after draining");
    req_enable(1, 1);
    check_sums("after draining");
    // The reservation of a disabled channel is stored unchecked
    req_resv(0, 0, 2047, 1);
    req_resv(0, 1, 1, 1);
    req_enable(0, 0);

    $display("regs_adm: disable written together with a commit");
    c = model[1];
    c.hop = 512;
    write_shadow(1, c);
    ch_busy[1] <= 1'b1;
    drain_refusals++;
    wr(ch_addr(1, 'h00), 32'h2, 1);
    model[1].enabled  = 0;
    model[1].draining = 1;
    expect_events(1, 0, 1, "disable written with a commit");
    rd_expect(ch_addr(1, 'h04), 32'h2, "STATUS after a disable written with a commit");
    rd_expect(ch_addr(1, 'h44), 32'd512, "shadow HOP after the refused commit");
    expect_committed(1, "disable written with a commit");
    check_sums("disable written with a commit");
    write_shadow(1, model[1]);
    release_channel(1);

    // The disable applies a commit left pending, and refuses the one written with it
    $display("regs_adm: disable written with a commit while another commit is pending");
    req_enable(1, 1);
    c = model[1];
    c.hop = 768;
    write_shadow(1, c);
    wr(ch_addr(1, 'h00), 32'h3);
    expect_events(1, 0, 0, "commit left pending");
    rd_expect(ch_addr(1, 'h04), 32'h5, "STATUS with a commit pending");
    ch_busy[1] <= 1'b1;
    drain_refusals++;
    wr(ch_addr(1, 'h00), 32'h2, 1);
    model[1].enabled  = 0;
    model[1].draining = 1;
    model[1].hop      = 768;
    expect_events(1, 0, 1, "disable written with a commit over a pending one");
    rd_expect(ch_addr(1, 'h04), 32'h2, "STATUS after the disable");
    expect_committed(1, "pending commit applied by the disable");
    check_sums("pending commit applied by the disable");
    release_channel(1);
    req_resv(0, 0, 0, 1);
  endtask

  // Enables and reservation writes whose access spans the end of draining
  task automatic drain_end_race();
    chan_t c;
    int    accepted;
    int    refused_here;
    $display("regs_adm: enables and reservation writes around the end of draining");
    c = blank_channel(6);
    c.log2n = 10;
    c.log2p = 7;
    c.hop = 1024;
    c.frames = 80;
    c.period = 1000;
    setup_channel(6, c);
    accepted = 0;
    refused_here = 0;
    // Release the channel d cycles before the access, so that draining ends around its decision
    for (int d = 0; d < 16; d++) begin
      logic        [31:0] value;
      logic               err;
      int unsigned        start;
      req_enable(6, 1);
      req_disable(6);
      ch_busy[6] <= 1'b0;
      repeat (d) @(posedge clk);
      start = cycle;
      apb(1'b1, ch_addr(6, 'h00), 32'h1, value, err);
      repeat (10) @(posedge clk);
      model[6].draining = 0;
      rd_get(ch_addr(6, 'h08), value);
      wr(ch_addr(6, 'h08), 32'h7FF);
      checks++;
      if (err) begin
        refused_here++;
        if (!value[6] || value[8] || enable[6]) begin
          fail($sformatf(
               "enable refused at the drain end %0d: events 0x%0h, enable %0d", d, value, enable[6]
               ));
        end
      end else begin
        accepted++;
        model[6].enabled = 1;
        // An enable that is accepted must have waited for the admission check
        if (value[6] || value[8] || !enable[6] || cycle - start < 40) begin
          fail($sformatf(
               "enable accepted at the drain end %0d: events 0x%0h, %0d cycles",
               d,
               value,
               cycle - start
               ));
        end
      end
      if (!model[6].enabled) req_enable(6, 1);
      req_disable(6);
      ch_busy[6] <= 1'b0;
      repeat (d) @(posedge clk);
      apb(1'b1, ch_addr(6, 'h30), 32'(100 + d), value, err);
      repeat (10) @(posedge clk);
      model[6].draining = 0;
      if (!err) model[6].quantum = 100 + d;
      rd_expect(ch_addr(6, 'h30), 32'(model[6].quantum), "QUANTUM written at the drain end");
      rd_get(ch_addr(6, 'h08), value);
      wr(ch_addr(6, 'h08), 32'h7FF);
      expect_eq($sformatf("CFG_ERR of a reservation write at the drain end %0d", d), value[6], err);
    end
    $display("regs_adm: %0d enables refused while draining, %0d admitted after it", refused_here,
             accepted);
    checks++;
    if (accepted == 0 || refused_here == 0) fail("the enables did not straddle the drain end");
  endtask

  // Blocking term of the other channels, and the rate rule of a 4096-point trace channel
  task automatic blocking_term_cases();
    state_t probe;
    longint a_sum;
    longint q_sum;
    string  why;
    chan_t  c;
    int     edge_value;
    $display("regs_adm: 4096-point trace channel, HOP 2048, PERIOD 2048, RESERVE 34");
    c = blank_channel(0);
    c.log2n = 12;
    c.log2p = 10;
    c.hop = 2048;
    c.frames = 34;
    c.period = 2048;
    c.fs_base = 0;
    c.fs_count = 10;
    setup_channel(0, c);
    probe = model;
    probe[0].enabled = 1;
    checks++;
    if (spec_admit(probe, a_sum, q_sum, why) || why != " partition0") begin
      fail($sformatf("10 granules not refused by the partition alone:%s", why));
    end
    req_enable(0, 0);
    c.fs_count = 11;
    setup_channel(0, c);
    req_enable(0, 1);
    expect_eq("blocking term of a lone channel", blocking_term[0], 0);
    probe = model;
    probe[0].frames = 33;
    checks++;
    if (spec_admit(probe, a_sum, q_sum, why) || why != " rate0") begin
      fail($sformatf("RESERVE 33 not refused by the rate alone:%s", why));
    end
    req_resv(0, 0, 33, 0);
    req_disable(0);
    release_channel(0);
    c.frames = 33;
    setup_channel(0, c);
    req_enable(0, 0);

    $display("regs_adm: the trace channel at the rate edge, RESERVE 33 and PERIOD 2068");
    c.period = 2068;
    setup_channel(0, c);
    req_enable(0, 1);
    expect_eq("rate margin at RESERVE 33 and PERIOD 2068", rate_margin[0], 0);
    req_resv(0, 1, 2067, 0);
    req_disable(0);
    release_channel(0);

    // Both channel orders, so that the largest cost is found first and last
    for (int order = 0; order < 2; order++) begin
      int costly;
      int cheap;
      costly = order;
      cheap  = 1 - order;
      $display("regs_adm: blocking term of 4096-point channel %0d from unreserved channel %0d",
               costly, cheap);
      c = blank_channel(cheap);
      c.log2n = 10;
      c.log2p = 7;
      c.hop = 1024;
      c.fs_base = 16;
      setup_channel(cheap, c);
      req_enable(cheap, 1);
      c = blank_channel(costly);
      c.log2n = 12;
      c.log2p = 10;
      c.hop = 4096;
      c.frames = 17;
      c.period = 4230;
      c.fs_base = 0;
      c.fs_count = 16;
      setup_channel(costly, c);
      probe = model;
      probe[costly].enabled = 1;
      checks++;
      if (spec_admit(probe, a_sum, q_sum, why) || why != $sformatf(" rate%0d", costly)) begin
        fail($sformatf("PERIOD 4230 not refused by the rate alone:%s", why));
      end
      req_enable(costly, 0);
      c.period = 4231;
      setup_channel(costly, c);
      req_enable(costly, 1);
      // The 1024-point frame holds an engine for its cost of 752 and 384 cycles of unload wait
      expect_eq("blocking term of the 4096-point channel", blocking_term[costly], 1136);
      expect_eq("rate margin at PERIOD 4231", rate_margin[costly], 0);

      $display("regs_adm: blocking term of the 1024-point channel from the 4096-point channel");
      req_resv(costly, 1, 8000, 1);
      req_resv(cheap, 0, 10, 0);
      probe = model;
      probe[cheap].frames = 10;
      edge_value = 60000;
      while (edge_value > 1) begin
        probe[cheap].period = edge_value - 1;
        if (!spec_admit(probe, a_sum, q_sum, why)) break;
        edge_value--;
      end
      checks++;
      if (why != $sformatf(" rate%0d", cheap) || blocking_term[cheap] != 3584) begin
        fail($sformatf("no rate edge of the 1024-point channel: k %0d,%s", blocking_term[cheap], why
             ));
      end
      $display("regs_adm: rate met at PERIOD %0d, missed at %0d", edge_value, edge_value - 1);
      req_resv(cheap, 1, edge_value - 1, 1);
      req_resv(cheap, 0, 10, 0);
      req_resv(cheap, 1, edge_value, 1);
      req_resv(cheap, 0, 10, 1);
      req_resv(cheap, 1, edge_value - 1, 0);
      req_disable(0);
      req_disable(1);
      release_channel(0);
      release_channel(1);
    end

    // Two channels of the same cost each take the other's as their blocking term
    $display("regs_adm: blocking term of two 1024-point channels of equal cost");
    for (int ch = 0; ch < 2; ch++) begin
      c = blank_channel(ch);
      c.log2n = 10;
      c.log2p = 7;
      c.hop = 1024;
      c.frames = 10;
      c.period = 20000;
      c.fs_base = 16 * ch;
      setup_channel(ch, c);
      req_enable(ch, 1);
    end
    expect_eq("blocking term of channel 1 beside an equal channel", blocking_term[1], 752);
    probe = model;
    edge_value = 20000;
    while (edge_value > 1) begin
      probe[1].period = edge_value - 1;
      if (!spec_admit(probe, a_sum, q_sum, why)) break;
      edge_value--;
    end
    checks++;
    if (why != " rate1" || blocking_term[1] != 752 || blocking_term[0] != 752) begin
      fail($sformatf(
           "no rate edge beside an equal channel: k %0d and %0d,%s",
           blocking_term[0],
           blocking_term[1],
           why
           ));
    end
    $display("regs_adm: rate met at PERIOD %0d, missed at %0d", edge_value, edge_value - 1);
    req_resv(1, 1, edge_value - 1, 0);
    req_resv(1, 1, edge_value, 1);
    req_disable(0);
    req_disable(1);
    release_channel(0);
    release_channel(1);

    // Each raw frame can hold an engine for its cost and 3,376 cycles of unload wait (g = 9,952),
    // which puts the latency of both channels 822 cycles and the zoom pass-through latency over
    // their bound
    $display("regs_adm: two raw 4096-point channels blocked by each other's unload wait");
    for (int ch = 0; ch < 2; ch++) begin
      c = blank_channel(ch);
      c.log2n = 12;
      c.raw = 1;
      c.hop = 4096;
      c.frames = 6;
      c.period = 30000;
      c.fs_base = 20 * ch;
      c.fs_count = 20;
      setup_channel(ch, c);
    end
    req_enable(0, 1);
    probe = model;
    probe[1].enabled = 1;
    checks++;
    if (spec_admit(
            probe, a_sum, q_sum, why
        ) || why != " latency0 latency1" || blocking_term[1] != 9952 ||
            lat_margin[1] != 822 + ZOOM_PASS_LAT) begin
      fail($sformatf("raw pair not refused by the latency of both: k %0d,%s", blocking_term[1], why
           ));
    end
    req_enable(1, 0);
    rd_expect(16'h0010, 32'd39456, "ADM_USED after the refused raw channel");
    req_disable(0);
    release_channel(0);
  endtask

  // Random requests on fixed seeds, each state also run on the second engine
  task automatic random_mix(int count);
    $display("regs_adm: %0d random requests", count);
    for (int k = 0; k < count; k++) begin
      int    ch;
      int    op;
      chan_t c;
      ch = $urandom_range(NUM_CH - 1);
      op = $urandom_range(9);
      if (model[ch].draining) begin
        if (op < 3) begin
          req_resv(ch, $urandom_range(2), $urandom_range(3000));
        end else if (op < 5) begin
          c = random_channel(ch);
          req_commit_draining(ch, c, $urandom_range(1) ? 32'h2 : 32'h6);
        end else begin
          release_channel(ch);
        end
      end else if (!model[ch].enabled) begin
        if (op < 2) begin
          req_resv(ch, $urandom_range(2), $urandom_range(3000));
        end else begin
          c = random_channel(ch);
          setup_channel(ch, c);
          req_enable(ch);
        end
      end else begin
        if (op < 3) begin
          c = random_channel(ch);
          case ($urandom_range(
              2
          ))
            0: req_resv(ch, 0, c.frames);
            1: req_resv(ch, 1, c.period);
            default: req_resv(ch, 2, c.quantum);
          endcase
        end else if (op < 7) begin
          c = random_channel(ch);
          c.frames = model[ch].frames;
          c.period = model[ch].period;
          c.quantum = model[ch].quantum;
          c.fs_count = model[ch].fs_count;
          // Keep one commit in four that may not fit the partition
          if ($urandom_range(3) != 0) begin
            while ((1 << c.log2n) > 512 * c.fs_count) c.log2n--;
          end
          if (c.log2p > c.log2n) c.log2p = c.log2n;
          c.hop = (1 << c.log2n) / 4 + $urandom_range((1 << c.log2n) * 3 / 4);
          keep_old = $urandom_range(1);
          req_commit(ch, c);
          keep_old = 0;
        end else if (op < 8 && model[ch].has_old) begin
          // Old frames first, then the first frame of the new set
          dispatch(ch, first_seq[ch] - 1 - $urandom_range(3), $urandom_range(1));
          check_held(ch);
          if ($urandom_range(1)) dispatch(ch, first_seq[ch] + $urandom_range(2), $urandom_range(1));
          check_held(ch);
        end else if (op < 9) begin
          check_sums("random mix");
        end else begin
          req_disable(ch);
        end
      end
      if (last_target >= 0) begin
        wide_check(last_cand, last_target);
        last_target = -1;
      end
    end
  endtask

  // An 8192-point channel beside a 64-point channel, whose cost, beat and sum fields must not wrap
  task automatic wide_fields_8192();
    chan_t c;
    $display("regs_adm: COST registers of every frame size");
    for (int log2n = 6; log2n <= 13; log2n++) begin
      longint n;
      longint trace;
      n = 64'd1 << log2n;
      trace = ((log2n + 1) / 2) * (n / 8 + 16) + 32;
      rd_expect(16'h0020 + 16'(4 * (log2n - 6)), 32'(trace) | (32'(trace + unload_cycles(
                log2n, 1, log2n, 0) - n / 8) << 16), $sformatf("COST of %0d points", n));
    end
    rd_expect(16'h003C, 32'h32B8_1C90, "COST of 8192 points, 7,312 and 12,984");

    $display("regs_adm: 8192-point trace channel beside a 64-point channel, cost 8,328");
    c = blank_channel(2);
    c.frames = 4;
    c.period = 70000;
    c.fs_base = 40;
    c.fs_count = 1;
    setup_channel(2, c);
    req_enable(2, 1);
    c = blank_channel(0);
    c.log2n = 13;
    c.log2p = 10;
    c.hop = 4096;
    c.frames = 14;
    c.period = 6000;
    c.fs_base = 0;
    c.fs_count = 32;
    setup_channel(0, c);
    req_enable(0, 1);
    rd_expect(16'h0010, 32'd117008, "ADM_USED of 14 frames of 8,328 and 4 of 104");
    // A 13-bit cost field would hold 8,328 as 136 and admit both
    req_resv(0, 0, 15, 0);
    req_resv(0, 0, 16, 0);
    rd_expect(16'h0010, 32'd117008, "ADM_USED after the refusals");
    req_disable(0);
    release_channel(0);

    $display(
        "regs_adm: raw 8192-point channel beside a 64-point channel, cost 17,606, 4,100 beats");
    c.raw = 1;
    c.log2p = 3;
    c.frames = 4;
    c.period = 42000;
    setup_channel(0, c);
    wr(ch_addr(0, 'h1C), 32'd17 | (32'd4 << 16));
    req_enable(0, 1);
    rd_expect(16'h0010, 32'd70840, "ADM_USED of 4 raw 8192-point frames and 4 of 104");
    rd_expect(16'h0018, 32'd16420, "ADM_BEATS of 4 records of 4,100 beats and 4 of 5");
    req_resv(0, 0, 8, 0);
    req_disable(0);
    req_disable(2);
    release_channel(0);
    release_channel(2);
  endtask

  // Read the COST registers of every N for a mix with the histogram share off or on
  task automatic check_cost_table(bit share, string what);
    for (int log2n = 6; log2n <= 13; log2n++) begin
      longint n;
      longint trace;
      n = 64'd1 << log2n;
      trace = ((log2n + 1) / 2) * (n / 8 + 16) + 32;
      rd_expect(16'h0020 + 16'(4 * (log2n - 6)), 32'(trace) | (32'(trace + unload_cycles(
                log2n, 1, log2n, share) - n / 8) << 16), $sformatf("%s: COST of %0d points", what, n
                ));
    end
  endtask

  // A histogram turned on beside a raw 8192-point channel admitted at the edge of its bounds
  task automatic hist_share_cases();
    state_t probe;
    chan_t  c;
    chan_t  h;
    chan_t  t;
    int     edge_off;
    int     edge_on;
    $display("regs_adm: histogram share beside a raw 8192-point channel at its limit");
    c = blank_channel(2);
    c.frames = 4;
    c.period = 90000;
    c.fs_base = 40;
    c.fs_count = 1;
    setup_channel(2, c);
    req_enable(2, 1);

    // The raw channel's smallest PERIOD with the share off and on
    c = blank_channel(0);
    c.log2n = 13;
    c.raw = 1;
    c.log2p = 3;
    c.hop = 4096;
    c.frames = 4;
    c.fs_base = 0;
    c.fs_count = 32;
    probe = model;
    probe[0] = c;
    probe[0].enabled = 1;
    edge_off = period_edge(probe, 0);
    probe[2].hist = 1;
    edge_on = period_edge(probe, 0);
    $display(
        "regs_adm: raw 8192-point channel with RESERVE 4 admitted from PERIOD %0d, %0d with the share",
        edge_off, edge_on);
    checks++;
    if (edge_off < 1 || edge_on <= edge_off) begin
      fail("the histogram share does not raise the raw 8192-point channel's smallest PERIOD");
    end

    // Histograms off: the figures of the 8192-point case stand, and the edge is exact
    c.period = edge_off - 1;
    setup_channel(0, c);
    wr(ch_addr(0, 'h1C), 32'd17 | (32'd4 << 16));
    req_enable(0, 0);
    c.period = edge_off;
    setup_channel(0, c);
    wr(ch_addr(0, 'h1C), 32'd17 | (32'd4 << 16));
    req_enable(0, 1);
    rd_expect(16'h0010, 32'd70840,
              "ADM_USED of 4 raw 8192-point frames and 4 of 104, no histogram");
    rd_expect(16'h0018, 32'd16420, "ADM_BEATS with no histogram");
    check_cost_table(0, "no histogram");

    // Turning a histogram on at this edge is refused, at a commit and at an enable
    h = model[2];
    h.hist = 1;
    req_commit(2, h, 0);
    rd_expect(ch_addr(2, 'h98), 32'h40, "committed HIST_CFG after the refused commit");
    check_sums("after the refused histogram commit");
    t = blank_channel(3);
    t.fs_base = 56;
    t.hist = 1;
    setup_channel(3, t);
    req_enable(3, 0);
    t.hist = 0;
    setup_channel(3, t);
    req_enable(3, 1);
    req_disable(3);
    release_channel(3);

    // At the share's edge the histogram commit is admitted, and one cycle less is refused
    req_resv(0, 1, edge_on, 1);
    req_commit(2, h, 1);
    rd_expect(ch_addr(2, 'h98), 32'h41, "committed HIST_CFG after the admitted commit");
    check_sums("with the histogram share");
    check_cost_table(1, "with the histogram share");
    req_resv(0, 1, edge_on - 1, 0);
    req_resv(0, 0, 5, -1);

    // A commit that turns the histogram off again is not checked. The share stays on while the
    // final record holds HIST_BUSY, and ends when it clears.
    h.hist = 0;
    req_commit(2, h, 1);
    hist_busy[2] = 1'b1;
    model[2].hist_busy = 1;
    check_sums("while the final histogram record is held");
    check_cost_table(1, "while the final histogram record is held");
    req_resv(0, 1, edge_off, 0);
    hist_busy[2] = 1'b0;
    model[2].hist_busy = 0;
    check_sums("after the histogram is turned off");
    check_cost_table(0, "after the histogram is turned off");
    req_resv(0, 1, edge_off, 1);
    req_disable(0);
    req_disable(2);
    release_channel(0);
    release_channel(2);
  endtask

  // Running commit from 8192 to 64 points near the limit, then a raised RESERVE elsewhere
  task automatic old_set_sequence();
    state_t probe;
    longint a_sum;
    longint q_sum;
    string  why;
    chan_t  c;
    $display("regs_adm: commit from 8192 to 64 points with the old frames still queued");
    c = blank_channel(2);
    c.frames = 4;
    c.period = 70000;
    c.fs_base = 40;
    c.fs_count = 1;
    setup_channel(2, c);
    req_enable(2, 1);
    c = blank_channel(0);
    c.log2n = 13;
    c.log2p = 10;
    c.hop = 4096;
    c.frames = 14;
    c.period = 6000;
    c.fs_base = 0;
    c.fs_count = 32;
    setup_channel(0, c);
    req_enable(0, 1);

    // Its new set alone meets the latency bound, the larger of the two sets' terms does not
    probe = model;
    probe[0].log2n = 10;
    probe[0].raw = 1;
    probe[0].log2p = 3;
    probe[0].hop = 1024;
    checks++;
    if (!spec_admit(probe, a_sum, q_sum, why))
      fail($sformatf("raw 1024 set alone refused:%s", why));
    c.log2n = 10;
    c.raw   = 1;
    c.log2p = 3;
    c.hop   = 1024;
    req_commit(0, c, 0);
    c.raw = 0;
    c.log2n = 6;
    c.log2p = 3;
    c.hop = 64;
    keep_old = 1;
    req_commit(0, c, 1);
    keep_old = 0;
    rd_expect(16'h0010, 32'd117008, "ADM_USED with the 8192-point set still counted");
    // Without the old set A would be 14 * 104 + 20 * 104 = 3,536
    req_resv(2, 0, 20, 0);
    dispatch(0, first_seq[0] - 2, 0);
    dispatch(0, first_seq[0] - 1, 1);
    check_held(0);
    req_resv(2, 0, 20, 0);

    $display("regs_adm: first new frame dispatched while a check runs");
    fork
      req_resv(2, 0, 20, 0);
      begin
        wait (dut.u_adm.o_busy === 1'b1);
        repeat (5) @(posedge clk);
        dispatch(0, first_seq[0], 1);
      end
    join
    check_held(0);
    rd_expect(16'h0010, 32'd1872, "ADM_USED once the old set has gone");
    req_resv(2, 0, 20, 1);

    $display("regs_adm: a second commit while the first one's old set is counted");
    c.log2n = 10;
    c.raw = 1;
    c.hop = 700;
    keep_old = 1;
    req_commit(0, c, -1);
    c.log2n = 13;
    c.raw   = 0;
    c.log2p = 10;
    c.hop   = 8192;
    req_commit(0, c, -1);
    c.log2n = 7;
    c.log2p = 4;
    c.hop   = 100;
    req_commit(0, c, -1);
    keep_old = 0;
    check_sums("old set as the envelope of two earlier sets");
    req_disable(0);
    check_sums("old set ended by the disable");
    req_disable(2);
    release_channel(0);
    release_channel(2);
  endtask

  // Window table rules of an 8192-point set
  task automatic window_tables_8192();
    chan_t c;
    $display("regs_adm: 8192-point window on an odd table or at a non-zero base refused");
    c = blank_channel(5);
    c.log2n = 13;
    c.log2p = 10;
    c.hop = 8192;
    c.fs_base = 0;
    c.fs_count = 16;
    setup_channel(5, c);
    wr(ch_addr(5, 'h40), 32'd13 | (32'd1 << 8));
    wr(ch_addr(5, 'h00), 32'h2, 1);
    expect_events(5, 0, 1, "commit of an 8192-point set on table 1");
    wr(ch_addr(5, 'h40), 32'd13 | (32'd2 << 8) | (32'd1 << 16));
    wr(ch_addr(5, 'h00), 32'h2, 1);
    expect_events(5, 0, 1, "commit of an 8192-point set at base 1");
    wr(ch_addr(5, 'h40), 32'd13 | (32'd3 << 8));
    wr(ch_addr(5, 'h00), 32'h3, 1);
    expect_events(5, 0, 1, "enable with a commit of an 8192-point set on table 3");
    rd_expect(ch_addr(5, 'h04), 32'h0, "STATUS after the refused enable");
    wr(ch_addr(5, 'h40), 32'd12 | (32'd3 << 8));
    wr(ch_addr(5, 'h44), 32'd4096);
    wr(ch_addr(5, 'h00), 32'h2);
    rd_expect(ch_addr(5, 'h80), 32'd12 | (32'd3 << 8), "committed 4096-point set on table 3");
    wr(ch_addr(5, 'h40), 32'd13 | (32'd2 << 8));
    wr(ch_addr(5, 'h44), 32'd8192);
    wr(ch_addr(5, 'h00), 32'h2);
    rd_expect(ch_addr(5, 'h80), 32'd13 | (32'd2 << 8), "committed 8192-point set on table 2");
    req_enable(5, 1);

    $display("regs_adm: coefficient writes to both tables of an 8192-point channel refused");
    wr(16'h7000, 32'h1234_5678, 1);
    expect_events(5, 0, 1, "write to table 3 entry 0");
    wr(16'h7FFC, 32'h1234_5678, 1);
    expect_events(5, 0, 1, "write to table 3 entry 2047");
    wr(16'h6800, 32'h1234_5678, 1);
    expect_events(5, 0, 1, "write to table 2 entry 1024");
    wr(16'h4000, 32'h1234_5678);
    wr(16'h5FFC, 32'h1234_5678);
    expect_events(5, 0, 0, "writes to tables 0 and 1");

    $display("regs_adm: running commit to table 1 refused at 8192 points, accepted at 4096");
    wr(ch_addr(5, 'h40), 32'd13 | (32'd1 << 8));
    wr(ch_addr(5, 'h00), 32'h3, 1);
    expect_events(5, 0, 1, "running commit of an 8192-point set on table 1");
    wr(ch_addr(5, 'h40), 32'd12 | (32'd1 << 8));
    wr(ch_addr(5, 'h44), 32'd4096);
    wr(ch_addr(5, 'h00), 32'h3);
    rd_expect(ch_addr(5, 'h04), 32'h5, "STATUS with the 4096-point commit pending");
    wr(16'h5000, 32'h1234_5678, 1);
    expect_events(5, 0, 1, "write to table 1 with the pending set on it");
    wr(16'h7000, 32'h1234_5678, 1);
    expect_events(5, 0, 1, "write to table 3 with the committed set on it");
    wr(16'h4000, 32'h1234_5678);
    expect_events(5, 0, 0, "write to table 0 with the commit pending");
    wr(ch_addr(5, 'h00), 32'h0);
    model[5].enabled  = 0;
    model[5].draining = 1;
    release_channel(5);
    wr(16'h7000, 32'h1234_5678);
    expect_events(5, 0, 0, "write to table 3 after the channel has drained");
  endtask

  // A trace of 4096 points, the largest P, against its slot and trace partition
  task automatic trace_fit_4096();
    chan_t c;
    $display(
        "regs_adm: 4096-point trace of an 8192-point set against its slot and trace partition");
    c = blank_channel(5);
    c.log2n = 13;
    c.log2p = 12;
    c.hop = 8192;
    c.fs_base = 0;
    c.fs_count = 16;
    setup_channel(5, c);
    rd_expect(ch_addr(5, 'h88), 32'd12, "committed LOG2P 12");
    // The record takes 64 + 8192 bytes, so an 8 KB slot is too small
    wr(ch_addr(5, 'h14), 32'd0 | (32'd4096 << 16));
    wr(ch_addr(5, 'h1C), 32'd13 | (32'd4 << 16));
    wr(ch_addr(5, 'h00), 32'h1, 1);
    expect_events(5, 0, 1, "enable with a 4096-point trace in an 8 KB slot");
    wr(ch_addr(5, 'h1C), 32'd14 | (32'd4 << 16));
    wr(ch_addr(5, 'h14), 32'd0 | (32'd4095 << 16));
    wr(ch_addr(5, 'h00), 32'h1, 1);
    expect_events(5, 0, 1, "enable with a 4096-point trace in 4,095 trace points");
    wr(ch_addr(5, 'h14), 32'd0 | (32'd4096 << 16));
    req_enable(5, 1);

    $display("regs_adm: running commits of a 4096-point trace against the slot");
    c.log2p = 10;
    req_commit(5, c, 1);
    req_disable(5);
    release_channel(5);
    wr(ch_addr(5, 'h1C), 32'd13 | (32'd4 << 16));
    req_enable(5, 1);
    c.log2p = 12;
    write_shadow(5, c);
    wr(ch_addr(5, 'h00), 32'h3, 1);
    expect_events(5, 0, 1, "running commit of a 4096-point trace into an 8 KB slot");
    expect_committed(5, "after the refused commit of a 4096-point trace");
    c.log2p = 13;
    write_shadow(5, c);
    wr(ch_addr(5, 'h00), 32'h3, 1);
    expect_events(5, 0, 1, "running commit of LOG2P 13");
    c.log2p = 10;
    write_shadow(5, c);
    req_disable(5);
    release_channel(5);
  endtask

  // Random whole states with 8192-point channels and old sets, on the two engines without registers
  task automatic random_states(int count);
    state_t st;
    $display("regs_adm: %0d random whole states with 8192-point channels and old sets", count);
    for (int k = 0; k < count; k++) begin
      int target;
      bit big;
      big = 0;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        chan_t c;
        c = blank_channel(ch);
        c.enabled = ($urandom_range(2) != 0);
        c.log2n = 6 + $urandom_range(7);
        c.raw = ($urandom_range(3) == 0);
        c.log2p = 3 + $urandom_range((c.log2n > 12 ? 12 : c.log2n) - 3);
        c.hop = (1 << c.log2n) / 4 + $urandom_range((1 << c.log2n) * 3 / 4);
        c.arm = !c.raw && ($urandom_range(3) == 0);
        c.pre = c.arm ? $urandom_range(32767) : 0;
        c.fs_count = 1 + $urandom_range(63);
        c.period = $urandom_range(3) == 0 ? $urandom_range(1 << 20) : 2000 + $urandom_range(80000);
        c.frames = $urandom_range(3) == 0 ? $urandom_range(2047) :
            (c.period == 0 ? 1 : (65536 + c.period - 1) / c.period + 1 + $urandom_range(3));
        if (c.frames > 2047) c.frames = 2047;
        if ($urandom_range(3) == 0) c.frames = 0;
        if (c.enabled && $urandom_range(2) == 0) begin
          c.has_old = 1;
          c.old_log2n = 6 + $urandom_range(7);
          c.old_nmin = 6 + $urandom_range(c.old_log2n - 6);
          c.old_raw = ($urandom_range(3) == 0);
          c.old_log2p = 3 + $urandom_range((c.old_log2n > 12 ? 12 : c.old_log2n) - 3);
          c.old_hop = (1 << c.old_log2n) / 4 + $urandom_range((1 << c.old_log2n) * 3 / 4);
          c.old_arm = ($urandom_range(3) == 0);
          c.old_pre = c.old_arm ? $urandom_range(32767) : 0;
          c.old_zoom_lat = zoom_chain($urandom_range(1), $urandom_range(8));
        end
        c.zoom = ($urandom_range(3) == 0);
        c.log2d = $urandom_range(8);
        c.hist = ($urandom_range(4) == 0);
        c.hist_busy = ($urandom_range(19) == 0);
        if (c.enabled && (c.log2n == 13 || (c.has_old && c.old_log2n == 13))) big = 1;
        st[ch] = c;
      end
      target = $urandom_range(NUM_CH - 1);
      st[target].enabled = 1;
      if (big) big_states++;
      wide_check(st, target);
    end
  endtask

  // A zoom commit at the latency limit of a raw 8192-point channel: admitted with zoom off,
  // refused with LOG2D 8, and counted with its larger old term until a new frame is dispatched
  task automatic zoom_latency_edge();
    state_t        probe;
    chan_t         c;
    chan_t         z;
    int            edge_off;
    int            edge_zoom;
    logic   [31:0] value;
    $display("regs_adm: zoom commits at the latency limit of a raw 8192-point channel");
    c = blank_channel(0);
    c.log2n = 13;
    c.raw = 1;
    c.log2p = 3;
    c.hop = 4096;
    c.frames = 5;
    c.period = 60000;
    c.fs_base = 0;
    c.fs_count = 32;
    setup_channel(0, c);
    wr(ch_addr(0, 'h1C), 32'd17 | (32'd4 << 16));
    req_enable(0, 1);
    probe = model;
    edge_off = period_edge(probe, 0);
    probe[0].zoom = 1;
    probe[0].log2d = 8;
    edge_zoom = period_edge(probe, 0);
    $display("regs_adm: smallest PERIOD %0d with zoom off, %0d with LOG2D 8", edge_off, edge_zoom);
    checks++;
    if (edge_off < 1 || edge_zoom <= edge_off) fail("LOG2D 8 does not raise the smallest PERIOD");

    // The edge with zoom off holds the pass-through latency, and a zoom commit there is refused
    req_resv(0, 1, edge_off - 1, 0);
    req_resv(0, 1, edge_off, 1);
    checks++;
    if (lat_margin[0] > 0 || lat_margin[0] < -1)
      fail($sformatf("zoom-off edge not set by the latency bound, margin %0d", lat_margin[0]));
    z = model[0];
    z.zoom = 1;
    z.log2d = 8;
    req_commit(0, z, 0);
    rd_get(ch_addr(0, 'hA8), value);
    expect_eq("committed ZOOM_CFG after a refused zoom commit", value[0], 0);

    // GAIN and FREQ alone change no admission term, so their commit is not checked
    z = model[0];
    req_commit(0, z, 1);

    // At the zoomed edge the commit is admitted, and the old zoom-off set counts beside it
    req_resv(0, 1, edge_zoom, 1);
    z = model[0];
    z.zoom = 1;
    z.log2d = 8;
    req_commit(0, z, 1);
    rd_get(ch_addr(0, 'hA8), value);
    expect_eq("committed ZOOM_EN after the admitted zoom commit", value[0], 1);
    expect_eq("committed LOG2D after the admitted zoom commit", value[7:4], 8);
    req_resv(0, 1, edge_zoom - 1, 0);

    // Back to zoom off: the zoomed set stays counted until a frame of the new set is dispatched
    keep_old = 1;
    z = model[0];
    z.zoom = 0;
    req_commit(0, z, 1);
    keep_old = 0;
    checks++;
    if (!model[0].has_old) fail("no old zoom set after the commit back to zoom off");
    req_resv(0, 1, edge_zoom - 1, 0);
    dispatch(0, first_seq[0]);
    check_held(0);
    req_resv(0, 1, edge_off, 1);
    req_disable(0);
    release_channel(0);
  endtask

  // Reset in the middle of a checked access, then an access in the first cycle out of reset
  task automatic reset_mid_check();
    logic  [31:0] value;
    logic         err;
    chan_t        c;
    $display("regs_adm: reset during a checked access, with channel 2 draining");
    c = blank_channel(2);
    c.frames = 200;
    c.period = 400;
    setup_channel(2, c);
    req_enable(2, 1);
    req_disable(2);
    c = blank_channel(3);
    c.log2n = 8;
    c.log2p = 5;
    c.hop = 256;
    c.frames = 300;
    c.period = 300;
    setup_channel(3, c);
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= ch_addr(3, 'h00);
    pwdata  <= 32'h1;
    pstrb   <= 4'hF;
    @(posedge clk);
    penable <= 1'b1;
    repeat (20) @(posedge clk);
    checks++;
    if (dut.u_adm.o_busy !== 1'b1) fail("admission engine not busy 20 cycles into an enable");
    ch_busy <= '1;
    rst_n   <= 1'b0;
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    repeat (3) begin
      @(posedge clk);
      checks++;
      if (pready !== 1'b0) fail("PREADY high in reset");
    end
    // Start the setup phase in the cycle in which reset ends
    rst_n <= 1'b1;
    for (int ch = 0; ch < NUM_CH; ch++) model[ch] = blank_channel(ch);
    apb(1'b0, 16'h0000, '0, value, err, 1);
    expect_eq("ID in the first access after reset", value, 32'h4852_5441);
    expect_eq("PSLVERR of the first access after reset", err, 0);
    ch_busy <= '0;
    rd_expect(16'h0008, 32'h0, "CH_STATE after reset");
    rd_expect(16'h0010, 32'h0, "ADM_USED after reset");
    rd_expect(ch_addr(3, 'h28), 32'h0, "RESERVE after reset");
    rd_expect(ch_addr(3, 'h04), 32'h0, "STATUS after reset");
    checks++;
    if (dut.u_adm.o_busy !== 1'b0) fail("admission engine busy after reset");
    rd_get(ch_addr(3, 'h08), value);
    expect_eq("events after reset", value, 0);
  endtask

  // Search many states with the specification's formulas for a refusal by the beats limit or the
  // queue bound alone, which the argument in the register notes rules out
  initial begin
    int    states;
    int    rc;
    string command;
    if ($value$plusargs("search=%d", states)) begin
      command = $sformatf("python3 dv/scripts/adm_check.py --search %0d --seed %0d", states,
                          $urandom_range(1000000));
      $display("regs_adm: search for refusals by the beats limit or the queue bound alone: %s",
               command);
      $fflush();
      rc = $system(command);
      $display("RESULT regs_adm_search_states %0d states of each of three kinds", states);
      if (rc == 0) $display("TEST PASSED regs_adm search");
      else $display("TEST FAILED regs_adm search, '%s' exited with %0d", command, rc);
      $finish;
    end
  end

  initial begin
    if ($test$plusargs("search")) wait (0);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    commit_ack = '0;
    arm_seq = '0;
    disp_valid = '0;
    disp_ready = '0;
    disp_desc = '0;
    wide_hold = '0;
    wide_old_cfg = '0;
    wide_old_nmin = '0;
    fired = '0;
    intake_evt = '0;
    sched_evt = '0;
    trig_evt = '0;
    dma_evt = '0;
    fstore_evt = '0;
    ch_busy = '0;
    cap_active = '0;
    prod_idx = '0;
    geom_busy = '0;
    hist_busy = '0;
    hist_prod_idx = '0;
    persist_evt = '0;
    dma_hist_evt = '0;
    wide_hist_on = '0;
    wide_hist_busy = '0;
    wide_start = 1'b0;
    wide_target = '0;
    wide_resv_new = '0;
    wide_counted = '0;
    wide_cfg = '0;
    wide_resv = '0;
    wide_fs_count = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      model[ch]     = blank_channel(ch);
      next_seq[ch]  = 1000 * ch;
      first_seq[ch] = 0;
    end
    for (int k = 0; k < 3; k++) begin
      admitted[k]    = 0;
      refused[k]     = 0;
      fit_refused[k] = 0;
    end

    $display("regs_adm: reset");
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    check_sums("after reset");

    directed_edges();
    partition_fit_edges();
    wide_limit_edges();
    tight_latency_edge();
    blocking_term_cases();
    pending_commit();
    wide_fields_8192();
    old_set_sequence();
    window_tables_8192();
    trace_fit_4096();
    hist_share_cases();
    zoom_latency_edge();
    draining_rules();
    drain_end_race();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (model[ch].enabled) req_disable(ch);
      if (model[ch].draining) release_channel(ch);
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (model[ch].enabled) req_disable(ch);
      if (model[ch].draining) release_channel(ch);
    end
    random_states(600);
    random_mix(600);
    check_sums("end of the random mix");
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (model[ch].enabled) req_disable(ch);
      if (model[ch].draining) release_channel(ch);
    end
    reset_mid_check();
    random_mix(100);

    for (int k = 0; k < 3; k++) begin
      $display("regs_adm: %s requests %0d admitted, %0d refused", kind_name[k], admitted[k],
               refused[k]);
      checks++;
      if (admitted[k] < 5 || refused[k] < 5) begin
        fail($sformatf("too few admitted or refused %s requests to compare", kind_name[k]));
      end
    end
    for (int k = 1; k < 3; k++) begin
      $display("regs_adm: %s requests %0d refused for N or N + PRE above the partition",
               kind_name[k], fit_refused[k]);
      checks++;
      if (fit_refused[k] < 2)
        fail($sformatf("too few %s requests refused for the fit", kind_name[k]));
    end
    $display("regs_adm: %0d commits refused for N above the partition", frame_refusals);
    checks++;
    if (frame_refusals < 5) fail("too few commits refused for N above the partition");
    $display(
        "regs_adm: raised-limit engine %0d states, %0d refused, %0d for beats alone, %0d for the queue alone",
        wide_checks, wide_refusals, wide_beats_only, wide_queue_only);
    checks++;
    if (wide_beats_only < 3 || wide_queue_only < 2) begin
      fail("too few states refused by the beats limit or the queue bound alone");
    end
    $display(
        "regs_adm: %0d whole states admitted at the specification's limit, %0d with 8192 points",
        spec_state_admits, big_states);
    checks++;
    if (spec_state_admits < 20 || big_states < 100) fail("too few admitted or 8192-point states");
    $display("regs_adm: %0d checks with an old set, %0d refused, %0d old sets ended by dispatch",
             held_checks, held_refusals, releases);
    checks++;
    if (held_checks < 20 || held_refusals < 3 || releases < 20) begin
      fail("too few checks with an old set, refusals with one, or ends of one");
    end
    $display("regs_adm: %0d checks with the histogram share, %0d requests refused with it",
             share_checks, share_refusals);
    checks++;
    if (share_checks < 50 || share_refusals < 5) begin
      fail("too few checks or refusals with the histogram share");
    end
    $display("regs_adm: %0d requests refused while draining", drain_refusals);
    checks++;
    if (drain_refusals < 20) fail("too few requests refused while draining");
    $display("regs_adm: %0d checks, longest plain access %0d cycles, longest checked access %0d",
             checks, max_plain, max_checked);
    $display("RESULT regs_adm_checked_access_max %0d cycles (target <= 160)", max_checked);
    $display("RESULT regs_adm_sums_read_max %0d cycles (target <= 32)", max_sums);
    checks++;
    if (max_sums > PLAIN_MAX) fail($sformatf("a read of the sums took %0d cycles", max_sums));
    if (errors == 0) $display("TEST PASSED regs_adm: %0d checks", checks);
    else $display("TEST FAILED regs_adm: %0d errors", errors);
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
