// Channel intake testbench

`timescale 1ns / 1ps

module tb_intake;
  import hth_pkg::*;

  localparam int unsigned WATCHDOG = 2_000_000;
  localparam int unsigned VISIBLE_AFTER = 8;
  localparam int unsigned POST_HELD = 16;
  localparam int unsigned HOLD_LAG = 2;

  logic                                   clk = 1'b0;
  logic                                   rst_n = 1'b0;
  logic                                   s_tvalid;
  logic                                   s_tready;
  logic        [       31:0]              s_tdata;
  logic        [   CH_W-1:0]              s_tdest;
  logic        [   TS_W-1:0]              s_tuser;
  logic        [ NUM_CH-1:0]              enable;
  static_cfg_t [ NUM_CH-1:0]              static_cfg;
  shadow_cfg_t [ NUM_CH-1:0]              shadow;
  shadow_cfg_t [ NUM_CH-1:0]              committed;
  logic        [ NUM_CH-1:0]              commit_req;
  logic        [ NUM_CH-1:0]              commit_ack;
  logic        [ NUM_CH-1:0][  SEQ_W-1:0] arm_seq;
  logic        [ NUM_CH-1:0]              restart_req;
  zoom_cfg_t   [ NUM_CH-1:0]              zoom_shadow;
  zoom_cfg_t   [ NUM_CH-1:0]              zoom_committed;
  logic        [ NUM_CH-1:0]              zoom_restart;
  logic        [ NUM_CH-1:0][ZRCNT_W-1:0] zoom_restarts;
  logic                                   smp_valid;
  zsmp_t                                  smp;
  logic                                   fs_wr_valid;
  fs_wr_t                                 fs_wr;
  logic                                   frm_valid;
  frame_desc_t                            frm_desc;
  logic        [ NUM_CH-1:0]              hold_valid;
  logic        [ NUM_CH-1:0][ SCNT_W-1:0] hold_cnt;
  rd_prog_t    [NUM_ENG-1:0]              rd_prog;
  ch_evt_t     [ NUM_CH-1:0]              evt;

  always #6.25 clk = !clk;

  // The unit's logic leaves reset two edges after the port and enters it one edge after
  logic [1:0] rst_stage = '0;
  logic       unit_rst_n;

  always @(posedge clk) rst_stage <= rst_n ? {rst_stage[0], 1'b1} : 2'b00;
  assign unit_rst_n = rst_stage[1];

  logic [NUM_CH-1:0]             cap_hold_valid = '0;
  logic [NUM_CH-1:0][SCNT_W-1:0] cap_hold_cnt = '0;
  logic [NUM_CH-1:0][SCNT_W-1:0] wr_cnt;
  logic [NUM_CH-1:0]             busy;

  // Zoom unit stand-in: every channel passes through after ZOOM_DELAY cycles, and a requested
  // restart flips the channel's epoch at its next input sample while the channel is enabled
  localparam int unsigned ZOOM_DELAY = 7;

  logic        [    NUM_CH-1:0] z_pend;
  logic        [    NUM_CH-1:0] z_epoch;
  logic        [ZOOM_DELAY-1:0] z_valid;
  zsmp_t       [ZOOM_DELAY-1:0] z_line;
  int unsigned                  z_flips = 0;

  assign s_tready  = rst_n && unit_rst_n;
  assign smp_valid = z_valid[ZOOM_DELAY-1];
  assign smp       = z_line[ZOOM_DELAY-1];

  always @(posedge clk) begin
    if (!unit_rst_n) begin
      z_pend  <= '0;
      z_epoch <= '0;
      z_valid <= '0;
    end else begin
      logic  [NUM_CH-1:0] pend;
      logic  [NUM_CH-1:0] epoch;
      zsmp_t              in;
      pend  = z_pend | zoom_restart;
      epoch = z_epoch;
      if (s_tvalid && s_tready && enable[s_tdest] && pend[s_tdest]) begin
        pend[s_tdest]  = 1'b0;
        epoch[s_tdest] = !epoch[s_tdest];
        z_flips++;
      end
      in.ch    = s_tdest;
      in.data  = s_tdata;
      in.ts    = s_tuser;
      in.epoch = epoch[s_tdest];
      z_pend  <= pend;
      z_epoch <= epoch;
      z_valid <= {z_valid[ZOOM_DELAY-2:0], s_tvalid && s_tready};
      z_line  <= {z_line[ZOOM_DELAY-2:0], in};
    end
  end

  hth_intake dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_smp_valid     (smp_valid),
      .i_smp           (smp),
      .i_enable        (enable),
      .i_static_cfg    (static_cfg),
      .i_shadow_cfg    (shadow),
      .i_committed_cfg (committed),
      .i_commit_req    (commit_req),
      .o_commit_ack    (commit_ack),
      .o_arm_seq       (arm_seq),
      .i_restart_req   (restart_req),
      .i_zoom_shadow   (zoom_shadow),
      .i_zoom_cfg      (zoom_committed),
      .o_zoom_restart  (zoom_restart),
      .o_zoom_restarts (zoom_restarts),
      .o_fs_wr_valid   (fs_wr_valid),
      .o_fs_wr         (fs_wr),
      .o_frm_valid     (frm_valid),
      .o_frm_desc      (frm_desc),
      .i_hold_valid    (hold_valid),
      .i_hold_cnt      (hold_cnt),
      .i_rd_prog       (rd_prog),
      .i_cap_hold_valid(cap_hold_valid),
      .i_cap_hold_cnt  (cap_hold_cnt),
      .o_wr_cnt        (wr_cnt),
      .o_busy          (busy),
      .o_evt           (evt)
  );

  int unsigned errors = 0;
  longint unsigned cycle = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors < 30) $display("ERROR at cycle %0d: %s", cycle, msg);
  endtask

  // Reference model of one channel, from the specification's frame rules
  typedef struct {
    frame_desc_t d;
    longint unsigned close_cycle;
  } frame_t;

  // A closed frame held by the intake until its descriptor has left
  typedef struct {
    int unsigned     start_cnt;
    int unsigned     raw_cnt;
    longint unsigned last_cycle;
  } post_t;

  typedef struct {
    logic                          valid;
    logic [CH_W-1:0]               ch;
    logic [31:0]                   data;
    logic [TS_W-1:0]               ts;
    logic                          epoch;
    logic [NUM_CH-1:0]             en;
    logic [NUM_CH-1:0]             hold_valid;
    logic [NUM_CH-1:0][SCNT_W-1:0] hold_cnt;
    logic [NUM_CH-1:0]             cap_valid;
    logic [NUM_CH-1:0][SCNT_W-1:0] cap_cnt;
    rd_prog_t [NUM_ENG-1:0]        rd_prog;
  } record_t;

  logic m_en[NUM_CH];
  int unsigned m_cnt[NUM_CH];
  int unsigned m_woff[NUM_CH];
  int unsigned m_seq[NUM_CH];
  int unsigned m_next_start[NUM_CH];
  logic m_draining[NUM_CH];
  logic m_restart_pend[NUM_CH];
  logic m_disc_pend[NUM_CH];
  int unsigned m_grid_log2n[NUM_CH];
  int unsigned m_grid_hop[NUM_CH];
  frame_t m_open[NUM_CH][$];
  frame_t m_closed[NUM_CH][$];
  post_t m_post[NUM_CH][$];
  logic [31:0] m_hist[NUM_CH][int unsigned];

  // Zoom sets of the model: a restart waits for the next epoch, and an enable that finds one
  // waiting asks for another after it
  logic m_zwait[NUM_CH];
  logic m_zcur[NUM_CH];
  logic m_zagain[NUM_CH];
  logic m_zdrain[NUM_CH];
  zset_t m_zset[NUM_CH];
  int unsigned m_set_cnt[NUM_CH];
  logic [NUM_CH-1:0] m_zreq_prev = '0;
  logic [NUM_CH-1:0][ZRCNT_W-1:0] m_zcount_prev = '0;
  int unsigned zoom_commit_pct = 25;
  int unsigned zoom_restarts_seen = 0;
  int unsigned zoom_ends_by_drop = 0;
  int unsigned zoom_agains = 0;
  int unsigned zoom_keeps = 0;
  // A waiting restart is certainly not taken once the channel has been disabled for longer
  // than the zoom unit's pass-through latency and its set has no zoom, or an old-epoch sample
  // came in after that
  localparam int unsigned ZQUIET = ZOOM_PASS_LAT + 4;
  int unsigned m_zquiet[NUM_CH];
  logic m_zold[NUM_CH];
  int unsigned zoom_ends_at_once = 0;
  int unsigned zoom_sets_saturated = 0;

  // Totals, expected and seen
  int unsigned exp_discard[NUM_CH];
  int unsigned exp_sample_drop[NUM_CH];
  int unsigned exp_frame_drop[NUM_CH];
  int unsigned got_discard[NUM_CH];
  int unsigned got_sample_drop[NUM_CH];
  int unsigned got_frame_drop[NUM_CH];
  int unsigned frames_seen[NUM_CH];
  int unsigned frames_opened[NUM_CH];
  int unsigned commits_seen = 0;
  int unsigned arm_checks = 0;
  logic [NUM_CH-1:0] ack_prev = '0;
  int unsigned ack_seq[NUM_CH];
  int unsigned grid_commits = 0;
  int unsigned restarts_seen = 0;
  int unsigned restarts_reowed = 0;
  int unsigned raw_kept = 0;
  int unsigned avg_restarts = 0;
  int unsigned raw_seen = 0;
  int unsigned raw_restarts = 0;
  int unsigned disc_seen = 0;
  int unsigned post_drops = 0;
  int unsigned cap_drops = 0;
  int unsigned pin_drops = 0;
  int unsigned flush_checks = 0;
  int unsigned busy_max = 0;
  int unsigned resets_seen = 0;
  bit in_reset = 1'b0;
  bit ran = 1'b0;

  // Pace one channel: never two samples in a row, and none for 15 cycles
  // after a frame closes. The design's hold timer stops in every cycle in
  // which the channel takes a sample (the full-rate test shows it), so the
  // paced channel leaves it to run, and its next sample lands in the last
  // cycles of the hold.
  int unsigned pace_ch = NUM_CH;
  int unsigned pace_pause = 0;
  logic pace_last = 1'b0;
  ch_evt_t [NUM_CH-1:0] evt_expect;
  logic [NUM_CH-1:0] evt_check;
  logic [NUM_CH-1:0] ack_expect;

  // Frame store image built from the writes
  logic [31:0] fs_image[FS_BANKS*FS_ROWS*FS_SPW];
  longint unsigned fs_written[FS_BANKS*FS_ROWS*FS_SPW];

  function automatic int unsigned part_size(input int unsigned c);
    return static_cfg[c].fs_count * FS_GRAN_SAMPLES;
  endfunction

  function automatic int unsigned frame_n(input shadow_cfg_t cfg);
    return 1 << cfg.log2n;
  endfunction

  // A commit restarts the trace when it changes N, P, the detector or the mode, or AVG_SHIFT
  // of a block average
  function automatic logic cfg_restarts(input shadow_cfg_t a, input shadow_cfg_t b);
    return (a.log2n != b.log2n) || (a.log2p != b.log2p) || (a.det_mode != b.det_mode)
        || (a.trace_mode != b.trace_mode)
        || (a.trace_mode == TRACE_BLOCK && a.avg_shift != b.avg_shift);
  endfunction

  // First sample an open or just-closed frame holds: PRE earlier for an armed frame,
  // as far as the partition leaves room beside the frame
  function automatic int unsigned pinned_start(input int unsigned c, input frame_desc_t d);
    int unsigned pin;
    pin = 0;
    if (d.cfg.arm && part_size(c) > frame_n(d.cfg)) begin
      pin = d.cfg.pre;
      if (pin > part_size(c) - frame_n(d.cfg)) pin = part_size(c) - frame_n(d.cfg);
    end
    return (d.start_cnt < pin) ? 0 : d.start_cnt - pin;
  endfunction

  function automatic logic zoom_differs(input zoom_cfg_t a, input zoom_cfg_t b);
    return (a.en != b.en) || (a.log2d != b.log2d) || (a.gain != b.gain) || (a.freq != b.freq);
  endfunction

  task automatic model_zoom_reset(input int unsigned c);
    m_zquiet[c] = 0;
    m_zold[c]   = 1'b0;
    m_zwait[c]  = 1'b0;
    m_zcur[c]   = 1'b0;
    m_zagain[c] = 1'b0;
    m_zdrain[c] = 1'b0;
    m_zset[c]   = '0;
  endtask

  task automatic model_reset(input int unsigned c);
    m_set_cnt[c] = 0;
    m_zdrain[c] = 1'b0;
    m_cnt[c] = 0;
    m_woff[c] = 0;
    m_seq[c] = 0;
    m_next_start[c] = 0;
    m_draining[c] = 1'b0;
    m_restart_pend[c] = 1'b1;
    m_disc_pend[c] = 1'b0;
    m_open[c].delete();
    m_post[c].delete();
    m_hist[c].delete();
  endtask

  // One accepted sample of an enabled channel
  task automatic model_sample(input record_t r, output logic acked, output logic end_set,
                              output logic zoom_commit);
    int unsigned c;
    int unsigned size;
    logic drop;
    logic post_drop;
    logic pin_drop;
    logic raw_drop;
    logic had_open;
    c = r.ch;
    acked = 1'b0;
    end_set = 1'b0;
    zoom_commit = 1'b0;
    size = part_size(c);

    // Overflow against every holder
    drop = 1'b0;
    pin_drop = 1'b0;
    foreach (m_open[c][k]) begin
      if (m_cnt[c] - pinned_start(c, m_open[c][k].d) >= size) begin
        drop = 1'b1;
        if (m_cnt[c] - m_open[c][k].d.start_cnt < size) pin_drop = 1'b1;
      end
    end
    if (r.hold_valid[c] && m_cnt[c] - r.hold_cnt[c] >= size) drop = 1'b1;
    raw_drop = drop && !pin_drop;
    if (r.cap_valid[c] && m_cnt[c] - r.cap_cnt[c] >= size) begin
      drop = 1'b1;
      cap_drops++;
    end
    for (int e = 0; e < NUM_ENG; e++) begin
      if (r.rd_prog[e].active && r.rd_prog[e].ch == CH_W'(c) && m_cnt[c] - r.rd_prog[e].pos_cnt >= size)
        drop = 1'b1;
    end

    // The frame that closed last, as the intake saw it two cycles earlier
    while (m_post[c].size() > 0 && m_post[c][0].last_cycle < cycle) void'(m_post[c].pop_front());
    post_drop = 1'b0;
    foreach (m_post[c][k]) begin
      if (m_cnt[c] - m_post[c][k].start_cnt >= size) begin
        post_drop = 1'b1;
        if (m_cnt[c] - m_post[c][k].raw_cnt < size) pin_drop = 1'b1;
      end
    end
    if (pin_drop && !raw_drop) pin_drops++;
    if (post_drop && !drop) post_drops++;
    drop = drop || post_drop;
    if (drop) begin
      // A dropped frame that carried the restart leaves it owed to the next trace frame
      foreach (m_open[c][k]) begin
        if (m_open[c][k].d.restart && !m_restart_pend[c]) begin
          m_restart_pend[c] = 1'b1;
          restarts_reowed++;
        end
      end
      exp_sample_drop[c]++;
      exp_frame_drop[c] += m_open[c].size();
      evt_expect[c].sample_drop = 1'b1;
      evt_expect[c].frame_drop  = 3'(m_open[c].size());
      m_open[c].delete();
      m_draining[c]   = 1'b0;
      m_next_start[c] = m_cnt[c];
      m_disc_pend[c]  = 1'b1;
      if (m_zdrain[c]) begin
        end_set = 1'b1;
        zoom_ends_by_drop++;
      end
      return;
    end

    m_hist[c][m_cnt[c]] = r.data;
    had_open = (m_open[c].size() > 0);

    // Frames whose last sample this is
    if (had_open && m_open[c][0].d.start_cnt + frame_n(m_open[c][0].d.cfg) - 1 == m_cnt[c]) begin
      frame_t f;
      f = m_open[c].pop_front();
      f.close_cycle = cycle;
      m_closed[c].push_back(f);
      m_post[c].push_back('{start_cnt: pinned_start(c, f.d), raw_cnt: f.d.start_cnt,
                          last_cycle: cycle + POST_HELD + HOLD_LAG});
      if (c == pace_ch) pace_pause = POST_HELD - 1;
    end
    for (int k = 0; k < m_open[c].size(); k++) begin
      if (m_open[c][k].d.start_cnt + frame_n(m_open[c][k].d.cfg) - 1 == m_cnt[c])
        fail($sformatf("model: channel %0d frames out of order", c));
    end

    // A frame start on the grid, with any pending commit
    if (!m_draining[c] && m_cnt[c] == m_next_start[c]) begin
      shadow_cfg_t cfg;
      logic restart;
      logic open_now;
      cfg = committed[c];
      restart = m_restart_pend[c];
      open_now = 1'b1;
      if (commit_req[c]) begin
        logic zchange;
        acked = 1'b1;
        cfg = shadow[c];
        if (!restart && shadow[c].trace_mode == TRACE_BLOCK
            && shadow[c].trace_mode == committed[c].trace_mode
            && shadow[c].log2n == committed[c].log2n && shadow[c].log2p == committed[c].log2p
            && shadow[c].det_mode == committed[c].det_mode
            && shadow[c].avg_shift != committed[c].avg_shift)
          avg_restarts++;
        restart = restart || cfg_restarts(shadow[c], committed[c]);
        zchange = zoom_differs(zoom_shadow[c], zoom_committed[c]);
        zoom_commit = zchange;
        if ((shadow[c].log2n != m_grid_log2n[c] || shadow[c].hop != m_grid_hop[c] || zchange)
            && had_open) begin
          open_now = 1'b0;
          m_draining[c] = 1'b1;
          m_zdrain[c] = zchange;
          m_restart_pend[c] = restart;
        end else if (zchange) begin
          open_now = 1'b0;
          end_set  = 1'b1;
          zoom_ends_at_once++;
        end
      end
      if (open_now) begin
        frame_t f;
        f.d = '0;
        f.d.ch = CH_W'(c);
        f.d.seq = m_seq[c];
        f.d.ts = r.ts;
        f.d.start_cnt = m_cnt[c];
        f.d.start_off = FS_SADDR_W'(m_woff[c]);
        f.d.disc = m_disc_pend[c];
        // A raw frame carries no trace, so the restart stays owed to the next trace frame
        f.d.restart = restart && !cfg.out_raw;
        f.d.zset = m_zset[c];
        f.d.set_pre = SET_PRE_W'((m_set_cnt[c] > 32767) ? 32767 : m_set_cnt[c]);
        if (m_set_cnt[c] > 32767) zoom_sets_saturated++;
        f.d.cfg = cfg;
        m_open[c].push_back(f);
        m_seq[c]++;
        frames_opened[c]++;
        m_grid_log2n[c] = cfg.log2n;
        m_grid_hop[c] = cfg.hop;
        m_next_start[c] = m_cnt[c] + cfg.hop;
        m_restart_pend[c] = restart && cfg.out_raw;
        if (restart && cfg.out_raw) raw_kept++;
        m_disc_pend[c] = 1'b0;
        if (m_open[c].size() > MAX_OPEN)
          fail($sformatf("model: channel %0d over four open frames", c));
      end
    end

    // The old grid has closed, so the new one starts with the next sample
    if (m_draining[c] && m_open[c].size() == 0) begin
      m_draining[c]   = 1'b0;
      m_next_start[c] = m_cnt[c] + 1;
      if (m_zdrain[c]) end_set = 1'b1;
    end
    m_set_cnt[c]++;
    m_cnt[c]++;
    m_woff[c] = (m_woff[c] + 1) % size;
  endtask

  // Stream and register emulation, driven at the falling edge
  record_t rec_prev;

  // The intake sees the holders one cycle before the sample
  logic [NUM_CH-1:0] hold_valid_prev = '0;
  logic [NUM_CH-1:0][SCNT_W-1:0] hold_cnt_prev = '0;
  rd_prog_t [NUM_ENG-1:0] rd_prog_prev = '0;
  logic [NUM_CH-1:0] cap_valid_prev = '0;
  logic [NUM_CH-1:0][SCNT_W-1:0] cap_cnt_prev = '0;
  logic [NUM_CH-1:0] busy_prev = '0;
  logic [NUM_CH-1:0] quiet = '0;
  longint unsigned busy_since[NUM_CH];
  logic [NUM_CH-1:0] en_prev;
  logic [NUM_CH-1:0] fall_seen;
  int unsigned traffic_on = 0;
  int unsigned traffic_pct = 90;
  int unsigned weight[NUM_CH];

  function automatic int unsigned pick_channel();
    int unsigned total;
    int unsigned x;
    total = 0;
    for (int c = 0; c < NUM_CH; c++) total += weight[c];
    x = $urandom_range(0, total - 1);
    for (int c = 0; c < NUM_CH; c++) begin
      if (x < weight[c]) return c;
      x -= weight[c];
    end
    return 0;
  endfunction

  always @(negedge clk) begin
    if (rst_n && pace_ch < NUM_CH) begin
      logic send;
      send = (pace_pause == 0) && !pace_last;
      if (pace_pause != 0) pace_pause--;
      pace_last = send;
      s_tvalid <= send;
      s_tdest  <= CH_W'(pace_ch);
      s_tdata  <= $urandom();
      s_tuser  <= {32'(cycle), 32'($urandom())};
    end else if (rst_n && traffic_on != 0 && $urandom_range(1, 100) <= traffic_pct) begin
      s_tvalid <= 1'b1;
      s_tdest  <= CH_W'(pick_channel());
      s_tdata  <= $urandom();
      s_tuser  <= {32'(cycle), 32'($urandom())};
    end else begin
      s_tvalid <= $urandom_range(0, 1);
      s_tdest  <= CH_W'($urandom());
      s_tdata  <= $urandom();
      s_tuser  <= '0;
      if (!rst_n || traffic_on == 0) s_tvalid <= 1'b0;
    end
  end

  // Check a descriptor against the model and the written frame store
  task automatic check_desc(input frame_desc_t d);
    int unsigned c;
    frame_t f;
    c = d.ch;
    frames_seen[c]++;
    if (d.cfg.log2n == 13) frames_8192++;
    if (m_closed[c].size() == 0) begin
      fail($sformatf("channel %0d: descriptor seq %0d not expected", c, d.seq));
      return;
    end
    f = m_closed[c].pop_front();
    if (d !== f.d) begin
      fail($sformatf(
           "channel %0d: descriptor seq %0d/%0d ts %0h/%0h cnt %0d/%0d off %0d/%0d disc %0b/%0b restart %0b/%0b cfg %0h/%0h",
           c,
           d.seq,
           f.d.seq,
           d.ts,
           f.d.ts,
           d.start_cnt,
           f.d.start_cnt,
           d.start_off,
           f.d.start_off,
           d.disc,
           f.d.disc,
           d.restart,
           f.d.restart,
           d.cfg,
           f.d.cfg
           ));
    end
    if (d.restart) restarts_seen++;
    if (d.cfg.out_raw) raw_seen++;
    if (d.cfg.out_raw && d.restart) raw_restarts++;
    if (d.disc) disc_seen++;
    for (int k = 0; k < int'(frame_n(f.d.cfg)); k++) begin
      int unsigned abs;
      abs = static_cfg[c].fs_base * FS_GRAN_SAMPLES + (f.d.start_off + k) % part_size(c);
      if (fs_image[abs] !== m_hist[c][f.d.start_cnt+k]) begin
        fail($sformatf(
             "channel %0d seq %0d sample %0d: store %08h want %08h",
             c,
             f.d.seq,
             k,
             fs_image[abs],
             m_hist[c][f.d.start_cnt+k]
             ));
        break;
      end
      if (cycle < fs_written[abs] + VISIBLE_AFTER)
        fail($sformatf(
             "channel %0d seq %0d: descriptor %0d cycles after its last write",
             c,
             f.d.seq,
             cycle - fs_written[abs]
             ));
    end
  endtask

  // Cycle monitor: model, outputs and register updates
  always @(posedge clk) begin
    record_t r;
    logic [NUM_CH-1:0] zreq_m;
    logic [NUM_CH-1:0] zsrc_shadow;
    logic [NUM_CH-1:0] znew_m;
    logic [NUM_CH-1:0] zcur_before;
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED watchdog at cycle %0d", cycle);
      $finish;
    end
    if (!unit_rst_n) begin
      // Outputs registered before the reset edge still count; the model then restarts. The
      // unit's reset register holds no value before the first edge, so the check of the
      // cleared outputs starts at the third.
      if (!in_reset && ran) begin
        for (int c = 0; c < NUM_CH; c++) begin
          got_discard[c] += evt[c].discard;
          got_sample_drop[c] += evt[c].sample_drop;
          got_frame_drop[c] += evt[c].frame_drop;
        end
        if (frm_valid) check_desc(frm_desc);
        for (int c = 0; c < NUM_CH; c++) begin
          frames_opened[c] -= m_open[c].size() + m_closed[c].size();
          m_open[c].delete();
          m_closed[c].delete();
          model_reset(c);
          model_zoom_reset(c);
          m_en[c] = 1'b0;
        end
        fall_seen = '0;
        busy_prev = '0;
        quiet = '0;
        resets_seen++;
      end else if (in_reset && cycle > 2 && (busy != '0 || wr_cnt != '0 || evt != '0 || frm_valid
                                || fs_wr_valid)) begin
        fail("busy, count, event, descriptor or write after a reset edge");
      end
      in_reset = 1'b1;
      rec_prev = '{default: '0};
      en_prev = '0;
      evt_check = '0;
      ack_expect = '0;
      m_zreq_prev = '0;
      m_zcount_prev = '0;
    end else begin
      in_reset = 1'b0;
      ran = 1'b1;

      // Stored counts, and busy until every report and partial word of a disable is out
      for (int c = 0; c < NUM_CH; c++) begin
        if (wr_cnt[c] !== SCNT_W'(m_cnt[c]))
          fail($sformatf("channel %0d: stored count %0d want %0d", c, wr_cnt[c], m_cnt[c]));
        if (quiet[c] && (evt[c].frame_drop != '0 || evt[c].sample_drop))
          fail($sformatf("channel %0d: drop reported after busy fell", c));
        if ((evt[c].frame_drop != '0 || evt[c].sample_drop) && !busy[c])
          fail($sformatf("channel %0d: drop report out while not busy", c));
        if ((rec_prev.en[c] || en_prev[c]) && !busy[c])
          fail($sformatf("channel %0d: not busy while enabled", c));
      end

      // Registered events of the previous cycle
      for (int c = 0; c < NUM_CH; c++) begin
        got_discard[c] += evt[c].discard;
        got_sample_drop[c] += evt[c].sample_drop;
        got_frame_drop[c] += evt[c].frame_drop;
        if (evt_check[c] && (evt[c].discard !== evt_expect[c].discard
            || evt[c].sample_drop !== evt_expect[c].sample_drop
            || evt[c].frame_drop !== evt_expect[c].frame_drop))
          fail($sformatf(
               "channel %0d: events %0b/%0b/%0d want %0b/%0b/%0d",
               c,
               evt[c].discard,
               evt[c].sample_drop,
               evt[c].frame_drop,
               evt_expect[c].discard,
               evt_expect[c].sample_drop,
               evt_expect[c].frame_drop
               ));
      end

      // Frame store writes
      if (fs_wr_valid) begin
        for (int k = 0; k < FS_SPW; k++) begin
          if (fs_wr.smask[k]) begin
            fs_image[4*fs_wr.waddr+k]   = fs_wr.data[32*k+:32];
            fs_written[4*fs_wr.waddr+k] = cycle;
          end
        end
      end
      if (frm_valid) check_desc(frm_desc);

      // A disabled channel's last samples are in the store once busy falls
      for (int c = 0; c < NUM_CH; c++) begin
        if (busy_prev[c] && !busy[c]) begin
          for (int k = m_cnt[c] - m_cnt[c] % 4; k < int'(m_cnt[c]); k++) begin
            int unsigned abs;
            abs = static_cfg[c].fs_base * FS_GRAN_SAMPLES +
                (m_woff[c] + part_size(c) - (m_cnt[c] - k)) % part_size(c);
            if (fs_image[abs] !== m_hist[c][k])
              fail($sformatf("channel %0d: sample %0d not in the store when busy fell", c, k));
            flush_checks++;
          end
          if (cycle - busy_since[c] > busy_max) busy_max = cycle - busy_since[c];
          quiet[c] = 1'b1;
        end
        if (enable[c]) quiet[c] = 1'b0;
        if (enable[c] || !busy_prev[c]) busy_since[c] = cycle;
        busy_prev[c] = busy[c];
      end

      // Check the sequence number offered for a rearm, before the model takes this cycle
      for (int c = 0; c < NUM_CH; c++) begin
        int unsigned want;
        want = m_seq[c];
        if (ack_prev[c]) want = ack_seq[c];
        else if (enable[c] && !rec_prev.en[c]) want = 0;
        if (arm_seq[c] !== SEQ_W'(want))
          fail($sformatf("channel %0d: arm sequence %0d want %0d", c, arm_seq[c], want));
        if (ack_prev[c]) arm_checks++;
      end

      // Zoom restart requests and counts of the previous cycle's model
      if (zoom_restart !== m_zreq_prev)
        fail($sformatf("zoom restart requests %08b want %08b", zoom_restart, m_zreq_prev));
      if (zoom_restarts !== m_zcount_prev) fail("zoom restart counts differ from the model");

      // Model the sample taken in the previous cycle
      r = rec_prev;
      evt_expect = '0;
      evt_check = '1;
      ack_expect = '0;
      zreq_m = '0;
      zsrc_shadow = '0;
      for (int c = 0; c < NUM_CH; c++) begin
        znew_m[c] = r.valid && (r.ch == CH_W'(c)) && m_zwait[c] && (r.epoch != m_zcur[c]);
        zcur_before[c] = m_zcur[c];
      end
      for (int c = 0; c < NUM_CH; c++) begin
        if (r.en[c] && !en_prev[c]) begin
          model_reset(c);
          m_en[c] = 1'b1;
          // The enable restarts the zoom set, takes over a waiting restart that is certainly not
          // taken, or asks for one more restart after a waiting one
          if (!m_zwait[c] || znew_m[c]) zreq_m[c] = 1'b1;
          else if (m_zquiet[c] == ZQUIET && (!m_zset[c].en || m_zold[c])) begin
            m_zset[c].restarts = m_zset[c].restarts + 1'b1;
            m_zset[c].en = zoom_committed[c].en;
            m_zset[c].log2d = zoom_committed[c].log2d;
            m_zset[c].gain = zoom_committed[c].gain;
            zoom_keeps++;
          end else begin
            m_zagain[c] = 1'b1;
            zoom_agains++;
          end
          if (znew_m[c]) m_zcur[c] = r.epoch;
        end
        if (!r.en[c] && en_prev[c]) begin
          exp_frame_drop[c] += m_open[c].size();
          m_open[c].delete();
          m_post[c].delete();
          m_en[c] = 1'b0;
          m_zdrain[c] = 1'b0;
          fall_seen[c] = 1'b1;
          evt_check[c] = 1'b0;
        end
      end
      if (r.valid) begin
        logic acked;
        logic end_set;
        logic zoom_commit;
        acked = 1'b0;
        end_set = 1'b0;
        zoom_commit = 1'b0;
        if (!r.en[r.ch]) begin
          exp_discard[r.ch]++;
          evt_expect[r.ch].discard = 1'b1;
          if (znew_m[r.ch]) begin
            m_zcur[r.ch]   = r.epoch;
            m_zwait[r.ch]  = 1'b0;
            m_zagain[r.ch] = 1'b0;
          end
        end else if (!en_prev[r.ch]) begin
          // Skipped at the enable
        end else if (m_zwait[r.ch]) begin
          // Skipped until the first sample of the next epoch
          if (znew_m[r.ch]) begin
            m_zcur[r.ch] = r.epoch;
            if (m_zagain[r.ch]) begin
              zreq_m[r.ch] = 1'b1;
            end else begin
              m_zwait[r.ch] = 1'b0;
              ack_seq[r.ch] = m_seq[r.ch];
              model_sample(r, acked, end_set, zoom_commit);
            end
          end
        end else begin
          ack_seq[r.ch] = m_seq[r.ch];
          model_sample(r, acked, end_set, zoom_commit);
        end
        ack_expect[r.ch] = acked;
        if (end_set) zreq_m[r.ch] = 1'b1;
        zsrc_shadow[r.ch] = zoom_commit;
      end
      for (int c = 0; c < NUM_CH; c++) begin
        if (zreq_m[c]) begin
          zoom_cfg_t src;
          src = zsrc_shadow[c] ? zoom_shadow[c] : zoom_committed[c];
          m_zwait[c] = 1'b1;
          m_zagain[c] = 1'b0;
          m_zdrain[c] = 1'b0;
          m_zset[c].restarts = m_zset[c].restarts + 1'b1;
          m_zset[c].en = src.en;
          m_zset[c].log2d = src.log2d;
          m_zset[c].gain = src.gain;
          m_set_cnt[c] = 0;
          m_restart_pend[c] = 1'b1;
          m_draining[c] = 1'b0;
          m_next_start[c] = m_cnt[c];
          zoom_restarts_seen++;
        end
        m_zcount_prev[c] = m_zset[c].restarts;
        if (r.en[c]) begin
          m_zquiet[c] = 0;
          m_zold[c]   = 1'b0;
        end else if (m_zquiet[c] != ZQUIET) begin
          m_zquiet[c]++;
        end else if (r.valid && r.ch == CH_W'(c) && r.epoch == zcur_before[c]) begin
          m_zold[c] = 1'b1;
        end
      end
      m_zreq_prev = zreq_m;
      for (int c = 0; c < NUM_CH; c++) begin
        if (restart_req[c] && r.en[c]) m_restart_pend[c] = 1'b1;
      end
      en_prev = r.en;

      // Commit handshake as the registers do it
      if (commit_ack !== ack_expect)
        fail($sformatf("commit ack %08b want %08b", commit_ack, ack_expect));
      for (int c = 0; c < NUM_CH; c++) begin
        if (commit_ack[c]) begin
          commits_seen++;
          if (shadow[c].log2n != committed[c].log2n || shadow[c].hop != committed[c].hop)
            grid_commits++;
          if (shadow[c].log2n != committed[c].log2n && (shadow[c].log2n == 13 || committed[c].log2n == 13))
            grid_8192++;
          committed[c] <= shadow[c];
          zoom_committed[c] <= zoom_shadow[c];
          commit_req[c] <= 1'b0;
        end
      end
      ack_prev = commit_ack;
    end

    // Capture this cycle's inputs for the next step
    rec_prev.valid = smp_valid && unit_rst_n;
    rec_prev.ch = smp.ch;
    rec_prev.data = smp.data;
    rec_prev.ts = smp.ts;
    rec_prev.epoch = smp.epoch;
    rec_prev.en = enable;
    rec_prev.hold_valid = hold_valid_prev;
    rec_prev.hold_cnt = hold_cnt_prev;
    rec_prev.cap_valid = cap_valid_prev;
    rec_prev.cap_cnt = cap_cnt_prev;
    cap_valid_prev = cap_hold_valid;
    cap_cnt_prev = cap_hold_cnt;
    rec_prev.rd_prog = rd_prog_prev;
    hold_valid_prev = hold_valid;
    hold_cnt_prev = hold_cnt;
    rd_prog_prev = rd_prog;
  end

  // Stimulus helpers
  function automatic shadow_cfg_t make_cfg(input int unsigned log2n, input int unsigned hop);
    shadow_cfg_t cfg;
    cfg = '0;
    cfg.log2n = LOG2N_W'(log2n);
    cfg.hop = HOP_W'(hop);
    cfg.win_table = 2'($urandom());
    cfg.win_base = '0;
    cfg.log2p = LOG2P_W'($urandom_range(3, (log2n > LOG2P_MAX) ? LOG2P_MAX : log2n));
    cfg.det_mode = det_mode_e'($urandom_range(0, 2));
    cfg.trace_mode = trace_mode_e'($urandom_range(0, 4));
    cfg.avg_shift = AVG_W'($urandom_range(0, 8));
    if (armed_cfgs) begin
      cfg.arm  = $urandom_range(0, 2) != 0;
      cfg.pre  = 15'(($urandom_range(0, 3) == 0) ? $urandom() : $urandom_range(0, 1500));
      cfg.post = 16'($urandom());
    end
    return cfg;
  endfunction

  function automatic int unsigned random_hop(input int unsigned log2n);
    int unsigned n;
    n = 1 << log2n;
    case ($urandom_range(
        0, 5
    ))
      0: return n / 4;
      1: return n;
      2: return n - 1;
      3: return n / 4 + 1;
      default: return $urandom_range(n / 4, n) | 1;
    endcase
  endfunction

  // Largest frame a partition holds with room for the writer
  int unsigned log2n_cap = 12;
  function automatic int unsigned max_log2n(input int unsigned c);
    int unsigned l;
    l = 6;
    while (l < log2n_cap && (2 << l) + 64 <= part_size(c)) l++;
    return l;
  endfunction

  task automatic enable_channel(input int unsigned c, input shadow_cfg_t cfg);
    @(negedge clk);
    shadow[c] = cfg;
    committed[c] = cfg;
    if ($urandom_range(0, 1) == 0) zoom_committed[c] = random_zoom(zoom_committed[c]);
    zoom_shadow[c] = zoom_committed[c];
    enable[c] = 1'b1;
  endtask

  task automatic disable_channel(input int unsigned c);
    @(negedge clk);
    enable[c] = 1'b0;
    commit_req[c] = 1'b0;
  endtask

  function automatic zoom_cfg_t random_zoom(input zoom_cfg_t z);
    case ($urandom_range(
        0, 3
    ))
      0: z.en = !z.en;
      1: z.log2d = LOG2D_W'($urandom_range(0, LOG2D_MAX));
      2: z.gain = GAIN_W'($urandom());
      default: z.freq = $urandom();
    endcase
    return z;
  endfunction

  // Some commits also change a zoom field, which ends the grid and restarts the set
  task automatic request_commit(input int unsigned c, input shadow_cfg_t cfg);
    @(negedge clk);
    if (!enable[c] || commit_req[c]) return;
    shadow[c] = cfg;
    zoom_shadow[c] = zoom_committed[c];
    if ($urandom_range(1, 100) <= zoom_commit_pct) zoom_shadow[c] = random_zoom(zoom_committed[c]);
    commit_req[c] = 1'b1;
  endtask

  task automatic run(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Scheduler hold a little behind the writer, so that drops happen
  task automatic squeeze(input int unsigned c, input int unsigned slack, input int unsigned cycles);
    @(negedge clk);
    hold_valid[c] = 1'b1;
    hold_cnt[c]   = SCNT_W'(m_cnt[c] + slack - part_size(c));
    run(cycles);
    @(negedge clk);
    hold_valid[c] = 1'b0;
  endtask

  // Engine progress as a holder
  task automatic engine_hold(input int unsigned e, input int unsigned c, input int unsigned slack,
                             input int unsigned cycles);
    @(negedge clk);
    rd_prog[e].active = 1'b1;
    rd_prog[e].ch = CH_W'(c);
    rd_prog[e].pos_cnt = SCNT_W'(m_cnt[c] + slack - part_size(c));
    repeat (cycles) begin
      @(negedge clk);
      if ($urandom_range(0, 3) == 0) rd_prog[e].pos_cnt = rd_prog[e].pos_cnt + 1;
    end
    rd_prog[e].active = 1'b0;
  endtask

  task automatic check_totals(input string phase);
    for (int c = 0; c < NUM_CH; c++) begin
      if (got_discard[c] != exp_discard[c])
        fail($sformatf(
             "%s: channel %0d discards %0d want %0d", phase, c, got_discard[c], exp_discard[c]));
      if (got_sample_drop[c] != exp_sample_drop[c])
        fail($sformatf(
             "%s: channel %0d sample drops %0d want %0d",
             phase,
             c,
             got_sample_drop[c],
             exp_sample_drop[c]
             ));
    end
  endtask

  // Frames never described after a disable are counted as dropped
  task automatic settle_disabled();
    run(20);
    for (int c = 0; c < NUM_CH; c++) begin
      if (fall_seen[c]) begin
        if (m_closed[c].size() > 1)
          fail($sformatf("channel %0d: %0d completed frames lost at disable", c, m_closed[c].size()
               ));
        exp_frame_drop[c] += m_closed[c].size();
        m_closed[c].delete();
        fall_seen[c] = 1'b0;
      end
    end
  endtask

  logic full_rate;
  logic n8192;
  bit   armed_cfgs = 1'b0;

  // Capture reader hold a little behind the writer
  task automatic cap_squeeze(input int unsigned c, input int unsigned slack,
                             input int unsigned cycles);
    @(negedge clk);
    cap_hold_valid[c] = 1'b1;
    cap_hold_cnt[c]   = SCNT_W'(m_cnt[c] + slack - part_size(c));
    repeat (cycles) begin
      @(negedge clk);
      if ($urandom_range(0, 63) == 0) cap_hold_cnt[c] = cap_hold_cnt[c] + 4;
    end
    cap_hold_valid[c] = 1'b0;
  endtask
  // Frames of 8192 points: every hop class, commits to and from 8192, holds, pins, a disable
  // in mid-frame and a frame as large as its partition
  int unsigned frames_8192 = 0;
  int unsigned grid_8192 = 0;

  // Compare the totals with no sample in flight
  task automatic check_quiet(input string phase);
    traffic_on = 0;
    run(4 + ZOOM_DELAY);
    check_totals(phase);
    traffic_on = 1;
  endtask

  task automatic run_8192();
    shadow_cfg_t cfg;
    int unsigned drops_before;
    int unsigned grans_8192[NUM_CH] = '{36, 4, 4, 4, 4, 4, 4, 4};
    int unsigned next_gran;
    log2n_cap = 13;
    next_gran = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      static_cfg[c].fs_base  = GRAN_W'(next_gran);
      static_cfg[c].fs_count = GCNT_W'(grans_8192[c]);
      next_gran += grans_8192[c];
      weight[c] = (c == 0) ? 60 : 1;
    end

    $display("tb_intake: 8192 points, hops N/4, N, N-1 and odd");
    for (int k = 0; k < 4; k++) begin
      int unsigned hop;
      hop = (k == 0) ? 2048 : (k == 1) ? 8192 : (k == 2) ? 8191 : ($urandom_range(2048, 8192) | 1);
      enable_channel(0, make_cfg(13, hop));
      for (int c = 1; c < NUM_CH; c++) begin
        if (!enable[c]) enable_channel(c, make_cfg(max_log2n(c), random_hop(max_log2n(c))));
      end
      run(45000);
      disable_channel(0);
      run($urandom_range(5, 200));
      settle_disabled();
      check_quiet($sformatf("8192 points, hop %0d", hop));
    end

    $display("tb_intake: commits between 8192 points and smaller frames");
    enable_channel(0, make_cfg(13, 4096));
    run(20000);
    repeat (12) begin
      int unsigned l;
      cfg = committed[0];
      case ($urandom_range(
          0, 3
      ))
        0: l = 13;
        1: l = 6;
        2: l = 12;
        default: l = $urandom_range(6, 13);
      endcase
      if (cfg.log2n != 13) l = 13;
      cfg.log2n = LOG2N_W'(l);
      cfg.hop   = HOP_W'(random_hop(l));
      if (cfg.log2p > cfg.log2n) cfg.log2p = cfg.log2n;
      request_commit(0, cfg);
      run($urandom_range(12000, 30000));
    end
    run(20000);
    check_quiet("8192-point commits");

    $display("tb_intake: holds, engine progress and capture holds at 8192 points");
    drops_before = exp_sample_drop[0];
    cfg = committed[0];
    cfg.log2n = 13;
    cfg.hop = HOP_W'(random_hop(13));
    request_commit(0, cfg);
    run(30000);
    squeeze(0, $urandom_range(0, 40), $urandom_range(200, 600));
    run(20000);
    engine_hold(0, 0, $urandom_range(0, 40), $urandom_range(200, 600));
    run(20000);
    cap_squeeze(0, $urandom_range(0, 40), $urandom_range(200, 600));
    run(20000);
    check_quiet("8192-point drops");
    if (exp_sample_drop[0] == drops_before) fail("no sample dropped at 8192 points");

    $display("tb_intake: armed 8192-point frames with PRE");
    armed_cfgs = 1'b1;
    disable_channel(0);
    settle_disabled();
    cfg = make_cfg(13, 2048);
    cfg.arm = 1'b1;
    cfg.pre = 15'($urandom_range(1000, 9000));
    enable_channel(0, cfg);
    run(40000);
    squeeze(0, $urandom_range(0, 40), $urandom_range(200, 600));
    run(30000);
    drops_before = pin_drops;
    disable_channel(0);
    settle_disabled();
    cfg.pre = 15'h7fff;
    enable_channel(0, cfg);
    run(40000);
    if (pin_drops == drops_before) fail("no 8192-point sample met the pin of a PRE above the room");
    armed_cfgs = 1'b0;
    check_quiet("armed 8192 points");

    $display("tb_intake: disable in mid-frame at 8192 points");
    repeat (3) begin
      disable_channel(0);
      settle_disabled();
      enable_channel(0, make_cfg(13, random_hop(13)));
      run($urandom_range(3000, 20000));
    end
    disable_channel(0);
    settle_disabled();
    check_quiet("8192-point disable");

    $display("tb_intake: 8192-point frames as large as their partition");
    for (int c = 0; c < NUM_CH; c++) begin
      disable_channel(c);
      weight[c] = 0;
    end
    settle_disabled();
    static_cfg[0].fs_base = GRAN_W'(0);
    static_cfg[0].fs_count = GCNT_W'(16);
    weight[0] = 1;
    drops_before = post_drops;
    enable_channel(0, make_cfg(13, random_hop(13)));
    pace_ch = 0;
    run(60000);
    pace_ch = NUM_CH;
    run(40);
    disable_channel(0);
    settle_disabled();
    check_quiet("8192-point frames as large as the partition");
    if (post_drops == drops_before) fail("no 8192-point sample met the closed-frame hold");
  endtask

  // Close the 8192-point run and account for every frame
  task automatic finish_8192();
    traffic_on = 0;
    run(40);
    for (int c = 0; c < NUM_CH; c++) disable_channel(c);
    settle_disabled();
    run(40);
    check_totals("end of the 8192-point run");
    for (int c = 0; c < NUM_CH; c++) begin
      if (frames_seen[c] + got_frame_drop[c] != frames_opened[c])
        fail($sformatf(
             "channel %0d: %0d described + %0d dropped != %0d opened",
             c,
             frames_seen[c],
             got_frame_drop[c],
             frames_opened[c]
             ));
      if (got_frame_drop[c] != exp_frame_drop[c])
        fail($sformatf(
             "channel %0d: frame drops %0d want %0d", c, got_frame_drop[c], exp_frame_drop[c]));
    end
    $display("tb_intake: %0d frames of 8192 points described, %0d commits to or from 8192 points",
             frames_8192, grid_8192);
    $display("tb_intake: %0d rearm sequence numbers checked after a commit", arm_checks);
    $display("RESULT intake_frames_8192 %0d frames (target none)", frames_8192);
    if (frames_8192 < 40 || grid_8192 < 6 || arm_checks == 0)
      fail("8192-point stimulus did not reach every case");
    if (errors == 0) $display("TEST PASSED tb_intake: 8192-point frames");
    else $display("TEST FAILED tb_intake: %0d errors", errors);
    $finish;
  endtask

  // Trace restarts on one channel: a restart whose frame is dropped with the samples, restarts
  // across raw frames, and commits of AVG_SHIFT in block averaging
  function automatic logic [LOG2P_W-1:0] other_log2p(input shadow_cfg_t cfg);
    logic [LOG2P_W-1:0] p;
    do p = LOG2P_W'($urandom_range(3, cfg.log2n)); while (p == cfg.log2p);
    return p;
  endfunction

  task automatic pulse_restart(input int unsigned c);
    @(negedge clk);
    restart_req[c] = 1'b1;
    @(negedge clk);
    restart_req[c] = 1'b0;
  endtask

  task automatic run_restart(input string kind);
    shadow_cfg_t cfg;
    for (int c = 0; c < NUM_CH; c++) weight[c] = (c == 0) ? 1 : 0;
    traffic_on = 1;

    if (kind == "drop") begin
      $display("tb_intake: restarts whose frame is dropped with the samples");
      enable_channel(0, make_cfg(8, 64));
      run(3000);
      repeat (40) begin
        // Ask for a restart by a write of RESTART or by a commit of P
        if ($urandom_range(0, 1) == 0) begin
          pulse_restart(0);
        end else begin
          cfg = committed[0];
          cfg.log2p = other_log2p(cfg);
          request_commit(0, cfg);
        end

        // Wait for the frame that takes it and drop it while it is open
        for (int k = 0; k < 5000; k++) begin
          if (m_open[0].size() != 0 && m_open[0][m_open[0].size()-1].d.restart) break;
          @(negedge clk);
        end
        squeeze(0, $urandom_range(0, 40), $urandom_range(5, 200));
        run($urandom_range(500, 3000));
      end
    end else if (kind == "raw") begin
      $display("tb_intake: restarts across raw frames");
      cfg = make_cfg(8, 128);
      cfg.out_raw = 1'b1;
      enable_channel(0, cfg);
      run(3000);
      cfg.out_raw = 1'b0;
      request_commit(0, cfg);
      run(3000);
      repeat (50) begin
        cfg = committed[0];
        case ($urandom_range(0, 3))
          0: cfg.out_raw = !cfg.out_raw;
          1: begin
            cfg.out_raw = !cfg.out_raw;
            cfg.log2p   = other_log2p(cfg);
          end
          2: pulse_restart(0);
          default: cfg.det_mode = det_mode_e'((cfg.det_mode + 1) % 3);
        endcase
        request_commit(0, cfg);
        run($urandom_range(300, 3000));
      end
    end else if (kind == "avg") begin
      $display("tb_intake: commits of AVG_SHIFT in block averaging");
      cfg = make_cfg(8, 256);
      cfg.trace_mode = TRACE_BLOCK;
      cfg.avg_shift = 2;
      enable_channel(0, cfg);
      run(3000);
      repeat (50) begin
        cfg = committed[0];
        case ($urandom_range(0, 3))
          0, 1: begin
            if (cfg.trace_mode == TRACE_BLOCK) begin
              logic [AVG_W-1:0] shift;
              do shift = AVG_W'($urandom_range(0, 8)); while (shift == cfg.avg_shift);
              cfg.avg_shift = shift;
            end else begin
              cfg.trace_mode = TRACE_BLOCK;
            end
          end
          // AVG_SHIFT of an exponential average keeps the trace
          2: begin
            if (cfg.trace_mode == TRACE_EXP) cfg.avg_shift = AVG_W'($urandom_range(0, 8));
            else cfg.trace_mode = TRACE_EXP;
          end
          default: cfg.win_table = 2'($urandom());
        endcase
        request_commit(0, cfg);
        run($urandom_range(300, 3000));
      end
    end else begin
      fail($sformatf("unknown restart case %s", kind));
    end
    finish_restart(kind);
  endtask

  // Close a restart run and account for every frame
  task automatic finish_restart(input string kind);
    traffic_on = 0;
    run(40);
    for (int c = 0; c < NUM_CH; c++) disable_channel(c);
    settle_disabled();
    run(40);
    check_totals($sformatf("end of the %s restart run", kind));
    for (int c = 0; c < NUM_CH; c++) begin
      if (frames_seen[c] + got_frame_drop[c] != frames_opened[c])
        fail($sformatf(
             "channel %0d: %0d described + %0d dropped != %0d opened",
             c,
             frames_seen[c],
             got_frame_drop[c],
             frames_opened[c]
             ));
      if (got_frame_drop[c] != exp_frame_drop[c])
        fail($sformatf(
             "channel %0d: frame drops %0d want %0d", c, got_frame_drop[c], exp_frame_drop[c]));
    end
    $display("tb_intake: %0d frames described, %0d restarts, %0d commits", frames_seen[0],
             restarts_seen, commits_seen);
    $display("tb_intake: %0d restarts owed again after a drop, %0d kept over a raw frame,",
             restarts_reowed, raw_kept);
    $display("tb_intake:   %0d raw frames, %0d of them with the restart, %0d AVG_SHIFT restarts",
             raw_seen, raw_restarts, avg_restarts);
    if (raw_restarts != 0) fail("a raw frame carried the trace restart");
    if (kind == "drop" && restarts_reowed < 20) fail("fewer than 20 restarts met a sample drop");
    if (kind == "raw" && (raw_kept < 10 || raw_seen == 0))
      fail("fewer than 10 restarts were kept over a raw frame");
    if (kind == "avg" && avg_restarts < 10) fail("fewer than 10 commits of AVG_SHIFT alone");
    if (errors == 0) $display("TEST PASSED tb_intake: %s restarts", kind);
    else $display("TEST FAILED tb_intake: %0d errors", errors);
    $finish;
  endtask

  int unsigned grans[NUM_CH] = '{9, 9, 9, 9, 5, 5, 2, 2};
  int unsigned log2n_start[NUM_CH] = '{12, 11, 10, 9, 8, 7, 6, 6};

  initial begin
    int unsigned next_gran;
    string restart_kind;
    $display("tb_intake: start");
    full_rate = $test$plusargs("full_rate");
    n8192 = $test$plusargs("n8192");
    s_tvalid = 1'b0;
    enable = '0;
    commit_req = '0;
    restart_req = '0;
    hold_valid = '0;
    hold_cnt = '0;
    rd_prog = '0;
    fall_seen = '0;
    next_gran = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      static_cfg[c] = '0;
      static_cfg[c].fs_base = GRAN_W'(next_gran);
      static_cfg[c].fs_count = GCNT_W'(grans[c]);
      next_gran += grans[c];
      shadow[c] = make_cfg(6, 64);
      committed[c] = shadow[c];
      zoom_shadow[c] = '0;
      zoom_committed[c] = '0;
      model_zoom_reset(c);
      m_set_cnt[c] = 0;
      weight[c] = 1 + (12 - log2n_start[c]) * 2;
      m_en[c] = 1'b0;
      exp_discard[c] = 0;
      exp_sample_drop[c] = 0;
      exp_frame_drop[c] = 0;
      got_discard[c] = 0;
      got_sample_drop[c] = 0;
      got_frame_drop[c] = 0;
      frames_seen[c] = 0;
      frames_opened[c] = 0;
    end
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // Discards before any channel is enabled
    traffic_on = 1;
    run(200);

    if (n8192) begin
      run_8192();
      finish_8192();
    end
    if ($value$plusargs("restart=%s", restart_kind)) run_restart(restart_kind);

    // Grid: every N, hops from N/4 to N, odd hops included
    $display("tb_intake: grid and hops");
    for (int c = 0; c < NUM_CH; c++) begin
      int unsigned l;
      l = (log2n_start[c] > max_log2n(c)) ? max_log2n(c) : log2n_start[c];
      enable_channel(c, make_cfg(l, random_hop(l)));
      run($urandom_range(0, 5));
    end
    run(60000);
    check_totals("grid");

    // Commits with and without a grid change, and trace restarts
    $display("tb_intake: commits and restarts");
    repeat (60) begin
      int unsigned c;
      int unsigned l;
      shadow_cfg_t cfg;
      c   = $urandom_range(0, NUM_CH - 1);
      cfg = committed[c];
      case ($urandom_range(
          0, 3
      ))
        0: begin
          cfg.win_table = 2'($urandom());
          cfg.win_base  = WIN_BASE_W'($urandom_range(0, 3));
        end
        1: begin
          cfg.log2p = LOG2P_W'($urandom_range(3, cfg.log2n));
          cfg.det_mode = det_mode_e'($urandom_range(0, 2));
        end
        2: cfg.hop = HOP_W'(random_hop(cfg.log2n));
        default: begin
          l = $urandom_range(6, max_log2n(c));
          cfg.log2n = LOG2N_W'(l);
          cfg.hop = HOP_W'(random_hop(l));
          if (cfg.log2p > cfg.log2n) cfg.log2p = cfg.log2n;
        end
      endcase
      request_commit(c, cfg);
      if ($urandom_range(0, 3) == 0) begin
        @(negedge clk);
        restart_req[$urandom_range(0, NUM_CH-1)] = 1'b1;
        @(negedge clk);
        restart_req = '0;
      end
      run($urandom_range(200, 3000));
    end
    run(9000);
    check_totals("commits");

    // Zoom restarts: commits that change a zoom field, a second one as soon as the first is
    // taken, drops while the old grid closes, and enables that meet a restart still waiting
    // for its first sample
    $display("tb_intake: zoom restarts");
    zoom_commit_pct = 100;
    repeat (60) begin
      int unsigned c;
      c = $urandom_range(0, NUM_CH - 1);
      case ($urandom_range(
          0, 3
      ))
        0: request_commit(c, committed[c]);
        1: begin
          request_commit(c, committed[c]);
          for (int k = 0; k < 20000 && commit_req[c]; k++) @(negedge clk);
          request_commit(c, committed[c]);
        end
        2: begin
          request_commit(c, committed[c]);
          squeeze(c, $urandom_range(0, 20), $urandom_range(50, 400));
        end
        default: begin
          shadow_cfg_t cfg;
          cfg = committed[c];
          disable_channel(c);
          settle_disabled();
          traffic_on = 0;
          run(ZOOM_DELAY + 2);
          enable_channel(c, cfg);
          run($urandom_range(1, 3));
          disable_channel(c);
          settle_disabled();
          traffic_on = 1;
          enable_channel(c, cfg);
        end
      endcase
      run($urandom_range(200, 3000));
    end
    zoom_commit_pct = 25;
    run(9000);
    traffic_on = 0;
    run(4 + ZOOM_DELAY);
    check_totals("zoom restarts");
    traffic_on = 1;

    // The mid-stream grid change of 4096 points, hop 1024, to 256 points, hop 64
    $display("tb_intake: 4096/1024 to 256/64 commit");
    begin
      shadow_cfg_t cfg;
      disable_channel(0);
      settle_disabled();
      cfg = make_cfg(12, 1024);
      enable_channel(0, cfg);
      weight[0] = 40;
      run(9000);
      cfg.log2n = 8;
      cfg.hop   = 64;
      cfg.log2p = 3;
      request_commit(0, cfg);
      run(9000);
      weight[0] = 1;
    end
    check_totals("grid change");

    // Drops from the scheduler's hold and from engine progress
    $display("tb_intake: overflow drops");
    repeat (60) begin
      int unsigned c;
      int unsigned kind;
      c = $urandom_range(0, NUM_CH - 1);
      kind = $urandom_range(0, 2);
      if (kind == 2) cap_squeeze(c, $urandom_range(0, 40), $urandom_range(50, 600));
      else if (kind == 0) squeeze(c, $urandom_range(0, 40), $urandom_range(50, 600));
      else engine_hold($urandom_range(0, 1), c, $urandom_range(0, 40), $urandom_range(50, 600));
      run($urandom_range(100, 2000));
    end
    run(9000);
    check_totals("drops");

    // Armed channels pin PRE samples before each frame, with commits of PRE and ARM
    $display("tb_intake: armed channels");
    armed_cfgs = 1'b1;
    for (int c = 0; c < NUM_CH; c++) begin
      disable_channel(c);
    end
    settle_disabled();
    for (int c = 0; c < NUM_CH; c++) begin
      int unsigned l;
      l = $urandom_range(6, max_log2n(c));
      enable_channel(c, make_cfg(l, random_hop(l)));
    end
    repeat (40) begin
      int unsigned c;
      shadow_cfg_t cfg;
      c = $urandom_range(0, NUM_CH - 1);
      cfg = committed[c];
      cfg.arm = $urandom_range(0, 2) != 0;
      cfg.pre = 15'(($urandom_range(0, 3) == 0) ? $urandom() : $urandom_range(0, 1500));
      if ($urandom_range(0, 1) == 0) cfg.hop = HOP_W'(random_hop(cfg.log2n));
      request_commit(c, cfg);
      run($urandom_range(100, 2000));
      if ($urandom_range(0, 2) == 0) squeeze(c, $urandom_range(0, 40), $urandom_range(50, 300));
    end
    run(9000);
    check_totals("armed");
    begin
      shadow_cfg_t cfg;
      $display("tb_intake: armed channel with PRE above the partition's room");
      cfg = make_cfg(8, 256);
      cfg.arm = 1'b1;
      cfg.pre = 15'h7fff;
      disable_channel(6);
      settle_disabled();
      enable_channel(6, cfg);
      weight[6] = 60;
      run(6000);
      weight[6] = 1 + (12 - log2n_start[6]) * 2;
      run(2000);
      check_totals("armed, PRE clamped");
    end
    armed_cfgs = 1'b0;

    // Disable and enable while samples flow
    $display("tb_intake: disable and enable");
    repeat (30) begin
      int unsigned c;
      c = $urandom_range(0, NUM_CH - 1);
      disable_channel(c);
      run($urandom_range(5, 400));
      settle_disabled();
      begin
        int unsigned l;
        l = $urandom_range(6, max_log2n(c));
        enable_channel(c, make_cfg(l, random_hop(l)));
      end
      run($urandom_range(100, 3000));
    end

    // Partitions that end at the top of the store: channel 3 over all of it,
    // then channel 5 on the top granule beside channel 0 on the rest
    $display("tb_intake: partitions ending at the top of the store");
    traffic_on = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      disable_channel(c);
      weight[c] = 0;
    end
    settle_disabled();
    check_totals("before top partitions");
    static_cfg[3].fs_base = GRAN_W'(0);
    static_cfg[3].fs_count = GCNT_W'(FS_GRANULES);
    weight[3] = 1;
    enable_channel(3, make_cfg(12, 2048));
    traffic_on = 1;
    run(80000);
    squeeze(3, 20, 300);
    engine_hold(1, 3, 30, 300);
    run(9000);
    traffic_on = 0;
    disable_channel(3);
    settle_disabled();
    check_totals("partition of the whole store");
    static_cfg[0].fs_base = GRAN_W'(0);
    static_cfg[0].fs_count = GCNT_W'(FS_GRANULES - 1);
    static_cfg[5].fs_base = GRAN_W'(FS_GRANULES - 1);
    static_cfg[5].fs_count = GCNT_W'(1);
    weight[3] = 0;
    weight[0] = 4;
    weight[5] = 1;
    enable_channel(0, make_cfg(12, 1024));
    enable_channel(5, make_cfg(max_log2n(5), random_hop(max_log2n(5))));
    traffic_on = 1;
    run(20000);
    squeeze(5, 10, 200);
    run(6000);
    // Let the last events out before the totals are compared
    traffic_on = 0;
    run(4 + ZOOM_DELAY);
    check_totals("top granule");
    traffic_on = 1;

    // A frame as large as its partition, so that only the hold of the frame
    // that closed last keeps the writer off its first samples
    $display("tb_intake: frames as large as the partition");
    traffic_on = 0;
    disable_channel(0);
    disable_channel(5);
    settle_disabled();
    check_totals("before full-size frames");
    weight[0] = 0;
    weight[5] = 1;
    begin
      int unsigned drops_before;
      drops_before = post_drops;
      enable_channel(5, make_cfg(9, random_hop(9)));
      if (full_rate) begin
        traffic_pct = 100;
        traffic_on  = 1;
      end else begin
        pace_ch = 5;
      end
      run(20000);
      traffic_on = 0;
      pace_ch = NUM_CH;
      run(40);
      check_totals("full-size frames");
      $display("tb_intake: %0d samples dropped by the closed-frame hold alone",
               post_drops - drops_before);
      if (post_drops == drops_before) fail("no sample met the closed-frame hold");
    end

    // Reset in mid-traffic, with samples in the first cycle after it
    $display("tb_intake: reset in mid-traffic");
    traffic_pct = 100;
    traffic_on  = 1;
    run($urandom_range(50, 500));
    @(negedge clk);
    rst_n = 1'b0;
    enable = '0;
    commit_req = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    run(300);
    traffic_on = 0;
    run(4 + ZOOM_DELAY);
    check_totals("after reset");
    traffic_on = 1;
    // Enable every channel again on the first partition layout
    for (int c = 0; c < NUM_CH; c++) begin
      int unsigned l;
      static_cfg[c].fs_base = GRAN_W'(0);
      for (int k = 0; k < c; k++) static_cfg[c].fs_base += GRAN_W'(grans[k]);
      static_cfg[c].fs_count = GCNT_W'(grans[c]);
      weight[c] = 1 + (12 - log2n_start[c]) * 2;
      l = $urandom_range(6, max_log2n(c));
      enable_channel(c, make_cfg(l, random_hop(l)));
    end
    run(20000);
    check_totals("enabled after reset");
    traffic_pct = 90;
    if (resets_seen == 0) fail("no reset in mid-traffic");

    // Close down and account for every frame
    traffic_on = 0;
    run(40);
    for (int c = 0; c < NUM_CH; c++) disable_channel(c);
    settle_disabled();
    run(40);
    check_totals("end");
    for (int c = 0; c < NUM_CH; c++) begin
      if (frames_seen[c] + got_frame_drop[c] != frames_opened[c])
        fail($sformatf(
             "channel %0d: %0d described + %0d dropped != %0d opened",
             c,
             frames_seen[c],
             got_frame_drop[c],
             frames_opened[c]
             ));
      if (got_frame_drop[c] != exp_frame_drop[c])
        fail($sformatf(
             "channel %0d: frame drops %0d want %0d", c, got_frame_drop[c], exp_frame_drop[c]));
    end

    begin
      int unsigned seen;
      int unsigned drops;
      int unsigned fdrops;
      seen   = 0;
      drops  = 0;
      fdrops = 0;
      for (int c = 0; c < NUM_CH; c++) begin
        seen += frames_seen[c];
        drops += got_sample_drop[c];
        fdrops += got_frame_drop[c];
      end
      $display("tb_intake: %0d frames described, %0d commits (%0d grid), %0d restarts, %0d disc",
               seen, commits_seen, grid_commits, restarts_seen, disc_seen);
      $display("tb_intake: %0d rearm sequence numbers checked after a commit", arm_checks);
      $display("RESULT intake_frames %0d frames (target none)", seen);
      $display("RESULT intake_sample_drops %0d samples (target none)", drops);
      $display("RESULT intake_frame_drops %0d frames (target none)", fdrops);
      $display("tb_intake: drops by a capture hold %0d, by an armed pin alone %0d", cap_drops,
               pin_drops);
      $display("tb_intake: %0d last samples checked in the store after a disable", flush_checks);
      $display("RESULT intake_busy_after_disable %0d cycles (target none)", busy_max);
      $display("tb_intake: %0d zoom restarts, %0d epoch flips, %0d sets ended at their commit,",
               zoom_restarts_seen, z_flips, zoom_ends_at_once);
      $display(
          "tb_intake:   %0d by a drop, %0d enables meeting a waiting restart, %0d frames with a saturated set count",
          zoom_ends_by_drop, zoom_agains, zoom_sets_saturated);
      $display("tb_intake: %0d enables took over a waiting restart", zoom_keeps);
      if (seen < 1000 || commits_seen < 20 || grid_commits < 5 || drops == 0 || disc_seen == 0
          || arm_checks == 0)
        fail("stimulus did not reach every case");
      if (zoom_restarts_seen == 0 || zoom_ends_at_once == 0 || zoom_agains == 0
          || zoom_keeps == 0 || zoom_sets_saturated == 0)
        fail("zoom restarts at a commit, at an enable or with a saturated set count not exercised");
      if (cap_drops == 0 || pin_drops == 0 || flush_checks == 0)
        fail("capture hold, armed pin or partial word of a disable not exercised");
    end
    if (errors == 0) $display("TEST PASSED tb_intake");
    else $display("TEST FAILED tb_intake: %0d errors", errors);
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
