// Channel intake

module hth_intake
  import hth_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic  i_smp_valid,
    input zsmp_t i_smp,

    input  logic        [NUM_CH-1:0]            i_enable,
    input  static_cfg_t [NUM_CH-1:0]            i_static_cfg,
    input  shadow_cfg_t [NUM_CH-1:0]            i_shadow_cfg,
    input  shadow_cfg_t [NUM_CH-1:0]            i_committed_cfg,
    input  logic        [NUM_CH-1:0]            i_commit_req,
    output logic        [NUM_CH-1:0]            o_commit_ack,
    output logic        [NUM_CH-1:0][SEQ_W-1:0] o_arm_seq,
    input  logic        [NUM_CH-1:0]            i_restart_req,

    input  zoom_cfg_t [NUM_CH-1:0]              i_zoom_shadow,
    input  zoom_cfg_t [NUM_CH-1:0]              i_zoom_cfg,
    output logic      [NUM_CH-1:0]              o_zoom_restart,
    output logic      [NUM_CH-1:0][ZRCNT_W-1:0] o_zoom_restarts,

    output logic   o_fs_wr_valid,
    output fs_wr_t o_fs_wr,

    output logic        o_frm_valid,
    output frame_desc_t o_frm_desc,

    input logic     [ NUM_CH-1:0]             i_hold_valid,
    input logic     [ NUM_CH-1:0][SCNT_W-1:0] i_hold_cnt,
    input rd_prog_t [NUM_ENG-1:0]             i_rd_prog,
    input logic     [ NUM_CH-1:0]             i_cap_hold_valid,
    input logic     [ NUM_CH-1:0][SCNT_W-1:0] i_cap_hold_cnt,

    output logic    [NUM_CH-1:0][SCNT_W-1:0] o_wr_cnt,
    output logic    [NUM_CH-1:0]             o_busy,
    output ch_evt_t [NUM_CH-1:0]             o_evt
);

  localparam int unsigned SLOT_W = 3;
  localparam int unsigned DESC_ADDR_W = CH_W + SLOT_W;
  localparam int unsigned DESC_RAM_ADDR_W = 8;
  localparam int unsigned DESC_RAM_DEPTH = 1 << DESC_RAM_ADDR_W;
  localparam int unsigned DESC_DELAY = 9;
  localparam int unsigned POST_HOLD = DESC_DELAY + 6;
  localparam int unsigned POST_W = 5;
  localparam int unsigned SIZE_W = FS_SADDR_W + 1;
  localparam int unsigned PRE_W = 15;

  typedef struct packed {
    logic [SCNT_W-1:0]               cnt;
    logic [FS_SADDR_W-1:0]           woff;
    logic [FS_WORD_W-1:0]            stage;
    logic [FS_SPW-1:0]               flushed;
    logic [HOP_W-1:0]                gap;
    logic [SEQ_W-1:0]                seq;
    logic [2:0]                      n_open;
    logic [SCNT_W-1:0]               open_start;
    logic [SLOT_W-1:0]               slot_next;
    logic [LOG2N_W-1:0]              grid_log2n;
    logic [HOP_W-1:0]                grid_hop;
    logic                            draining;
    logic                            restart_pend;
    logic                            disc_pend;
    logic                            post_valid;
    logic [SCNT_W-1:0]               post_start;
    logic [POST_W-1:0]               post_timer;
    logic [MAX_OPEN-1:0][PRE_W-1:0]  pin;
    logic [MAX_OPEN-1:0][SCNT_W-1:0] start;
    logic [MAX_OPEN-1:0]             slot_restart;
    logic [PRE_W-1:0]                post_pin;
    logic                            zdrain;
    logic [SET_PRE_W-1:0]            set_cnt;
  } ch_state_t;

  typedef struct packed {
    logic              valid;
    logic [CH_W-1:0]   ch;
    logic [SLOT_W-1:0] slot;
  } close_t;

  // Registered reset of the unit's logic
  logic rst_n;

  hth_rst_dist #(
      .STAGES(2)
  ) u_rst (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_n)
  );

  // Sample input register
  logic            in_valid_r;
  logic [CH_W-1:0] in_ch_r;
  logic [    31:0] in_data_r;
  logic [TS_W-1:0] in_ts_r;
  logic            in_epoch_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_smp_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    in_ch_r    <= i_smp.ch;
    in_data_r  <= i_smp.data;
    in_ts_r    <= i_smp.ts;
    in_epoch_r <= i_smp.epoch;
  end

  // Enable as seen with each sample, and its edges
  logic [NUM_CH-1:0] en_r;
  logic [NUM_CH-1:0] en_prev_r;
  logic [NUM_CH-1:0] en_rise;
  logic [NUM_CH-1:0] en_fall;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      en_r      <= '0;
      en_prev_r <= '0;
    end else begin
      en_r      <= i_enable;
      en_prev_r <= en_r;
    end
  end

  assign en_rise = en_r & ~en_prev_r;
  assign en_fall = ~en_r & en_prev_r;

  // Channel state
  ch_state_t [NUM_CH-1:0] st_r;
  ch_state_t [NUM_CH-1:0] st_nxt;
  logic      [NUM_CH-1:0] stored_r;
  logic      [NUM_CH-1:0] stored_prev_r;
  logic      [NUM_CH-1:0] full0;
  logic      [NUM_CH-1:0] full1;
  logic      [NUM_CH-1:0] full2;

  function automatic ch_state_t fresh_state();
    ch_state_t s;
    s              = '0;
    s.restart_pend = 1'b1;
    return s;
  endfunction

  // Pin of an armed frame, PRE samples before its start where the partition allows
  function automatic logic [PRE_W-1:0] pin_of(input logic arm, input logic [PRE_W-1:0] pre,
                                              input logic [LOG2N_W-1:0] log2n,
                                              input logic [SIZE_W-1:0] size);
    logic [SIZE_W:0] room;
    room = (SIZE_W + 1)'(size) - ((SIZE_W + 1)'(1) << log2n);
    if (!arm || room[SIZE_W]) return '0;
    return ((SIZE_W + 1)'(pre) < room) ? pre : PRE_W'(room);
  endfunction

  // Space for the next sample of each channel
  logic [NUM_CH-1:0][MAX_OPEN-1:0]             open_valid;
  logic [NUM_CH-1:0][MAX_OPEN-1:0][SCNT_W-1:0] open_start;
  logic [NUM_CH-1:0][MAX_OPEN-1:0][ PRE_W-1:0] open_pin;
  logic [NUM_CH-1:0]                           post_valid;
  logic [NUM_CH-1:0][  SCNT_W-1:0]             post_start;
  logic [NUM_CH-1:0][   PRE_W-1:0]             post_pin;
  logic [NUM_CH-1:0][  SCNT_W-1:0]             wr_cnt;

  // Hold every open frame from its own pin
  // Each slot keeps its frame's start, so the space check sees one holder a slot and no
  // minimum over the slots lies in front of it.
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      logic [1:0] oldest;
      logic [1:0] k;
      oldest = 2'(st_r[c].slot_next - SLOT_W'(st_r[c].n_open));
      for (int j = 0; j < MAX_OPEN; j++) begin
        k = 2'(2'(j) - oldest);
        open_valid[c][j] = en_r[c] && (3'(k) < st_r[c].n_open);
        open_start[c][j] = st_r[c].start[j];
        open_pin[c][j] = st_r[c].pin[j];
      end
      post_valid[c] = en_r[c] && st_r[c].post_valid;
      post_start[c] = st_r[c].post_start;
      post_pin[c]   = st_r[c].post_pin;
      wr_cnt[c]     = st_r[c].cnt;
    end
  end

  hth_intake_space #(
      .PRE_W(PRE_W)
  ) u_space (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_static_cfg(i_static_cfg),
      .i_wr_cnt    (wr_cnt),
      .i_open_valid(open_valid),
      .i_open_start(open_start),
      .i_open_pin  (open_pin),
      .i_post_valid(post_valid),
      .i_post_start(post_start),
      .i_post_pin  (post_pin),
      .i_hold_valid(i_hold_valid),
      .i_hold_cnt  (i_hold_cnt),
      .i_cap_valid (i_cap_hold_valid),
      .i_cap_cnt   (i_cap_hold_cnt),
      .i_rd_prog   (i_rd_prog),
      .o_full0     (full0),
      .o_full1     (full1),
      .o_full2     (full2)
  );

  // Follow each channel's zoom epochs
  // A restart request waits for the first sample of the next epoch, and the channel's samples
  // are skipped until it arrives. An enable that finds a request still waiting asks for one
  // more restart after it, because the zoom unit may already have taken the older set.
  logic      [NUM_CH-1:0] zwait_r;
  logic      [NUM_CH-1:0] zcur_r;
  logic      [NUM_CH-1:0] zagain_r;
  logic      [NUM_CH-1:0] zreq_r;
  zset_t     [NUM_CH-1:0] zset_r;
  logic      [NUM_CH-1:0] znew;
  logic      [NUM_CH-1:0] zskip;
  logic      [NUM_CH-1:0] zdiffers;
  logic      [NUM_CH-1:0] zreq;
  zoom_cfg_t [NUM_CH-1:0] zsrc;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      znew[c] = in_valid_r && (in_ch_r == CH_W'(c)) && zwait_r[c] && (in_epoch_r != zcur_r[c]);
      zskip[c] = en_r[c] && (en_rise[c] || (zwait_r[c] && (!znew[c] || zagain_r[c])));
      zdiffers[c] = (i_zoom_shadow[c].en != i_zoom_cfg[c].en)
          || (i_zoom_shadow[c].log2d != i_zoom_cfg[c].log2d)
          || (i_zoom_shadow[c].gain != i_zoom_cfg[c].gain)
          || (i_zoom_shadow[c].freq != i_zoom_cfg[c].freq);
    end
  end

  // One sample against its channel's state
  ch_state_t                    view;
  ch_state_t                    upd;
  shadow_cfg_t                  shadow;
  shadow_cfg_t                  committed;
  shadow_cfg_t                  snap;
  logic                         smp_on;
  logic                         smp_discard;
  logic                         smp_full;
  logic                         smp_drop;
  logic                         smp_store;
  logic                         at_start;
  logic                         commit;
  logic                         grid_change;
  logic                         cfg_restart;
  logic                         restart_due;
  logic                         zoom_change;
  logic                         end_set;
  logic                         opens;
  logic                         enter_drain;
  logic                         closing;
  logic        [           2:0] n_left;
  logic        [    SIZE_W-1:0] part_size;
  logic        [           1:0] lane;
  logic                         word_full;
  logic        [    FS_SPW-1:0] filled;
  logic        [    FS_SPW-1:0] wr_mask;
  logic        [FS_WADDR_W-1:0] wr_addr;
  logic        [    SLOT_W-1:0] close_slot;
  frame_desc_t                  new_desc;

  // Find every channel's grid start and closing frame
  // Both are formed for every channel ahead of the select by the sample's channel, which
  // keeps their compares off the path through the channel state.
  logic        [    NUM_CH-1:0] start_at;
  logic        [    NUM_CH-1:0] closing_at;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      start_at[c] = !st_r[c].draining && (st_r[c].gap == '0);
      closing_at[c] = (st_r[c].n_open != '0)
          && (st_r[c].cnt == st_r[c].open_start + (SCNT_W'(1) << st_r[c].grid_log2n) - 1'b1);
    end
  end

  always_comb begin
    view = en_rise[in_ch_r] ? fresh_state() : st_r[in_ch_r];
    shadow = i_shadow_cfg[in_ch_r];
    committed = i_committed_cfg[in_ch_r];
    part_size = SIZE_W'({i_static_cfg[in_ch_r].fs_count, 9'd0});

    smp_on = in_valid_r && en_r[in_ch_r] && !zskip[in_ch_r];
    smp_discard = in_valid_r && !en_r[in_ch_r];
    // The flags are two cycles old, so count the samples stored since
    case ({
      stored_r[in_ch_r], stored_prev_r[in_ch_r]
    })
      2'b00:   smp_full = full0[in_ch_r];
      2'b11:   smp_full = full2[in_ch_r];
      default: smp_full = full1[in_ch_r];
    endcase
    smp_drop = smp_on && !en_rise[in_ch_r] && smp_full;
    smp_store = smp_on && !smp_drop;

    // Frame close, grid start and commit
    closing = !en_rise[in_ch_r] && closing_at[in_ch_r];
    n_left = view.n_open - 3'(closing);
    at_start = en_rise[in_ch_r] || start_at[in_ch_r];
    commit = at_start && i_commit_req[in_ch_r];
    zoom_change = commit && zdiffers[in_ch_r];
    grid_change = commit && ((shadow.log2n != view.grid_log2n) || (shadow.hop != view.grid_hop)
        || zoom_change);
    cfg_restart = commit && ((shadow.log2n != committed.log2n) || (shadow.log2p != committed.log2p)
        || (shadow.det_mode != committed.det_mode) || (shadow.trace_mode != committed.trace_mode)
        || ((shadow.trace_mode == TRACE_BLOCK) && (shadow.avg_shift != committed.avg_shift)));
    opens = at_start && !(grid_change && (view.n_open != '0)) && !zoom_change;
    enter_drain = at_start && grid_change && (view.n_open != '0);
    end_set = (smp_store && (view.zdrain || zoom_change) && (n_left == '0))
        || (smp_drop && view.zdrain);
    snap = commit ? shadow : committed;
    restart_due = view.restart_pend || cfg_restart;

    // Staging word
    lane = view.woff[1:0];
    word_full = (lane == 2'd3);
    filled = FS_SPW'((5'd2 << lane) - 1'b1);
    wr_mask = filled & ~view.flushed;
    wr_addr = FS_WADDR_W'({i_static_cfg[in_ch_r].fs_base, 7'd0}) + FS_WADDR_W'(view.woff >> 2);
    close_slot = view.slot_next - SLOT_W'(view.n_open);

    new_desc = '0;
    new_desc.ch = in_ch_r;
    new_desc.seq = view.seq;
    new_desc.ts = in_ts_r;
    new_desc.start_cnt = view.cnt;
    new_desc.start_off = view.woff;
    new_desc.disc = view.disc_pend;
    new_desc.restart = restart_due && !snap.out_raw;
    new_desc.zset = zset_r[in_ch_r];
    new_desc.set_pre = view.set_cnt;
    new_desc.cfg = snap;

    upd = view;
    if (smp_drop) begin
      upd.n_open    = '0;
      upd.gap       = '0;
      upd.draining  = 1'b0;
      upd.disc_pend = 1'b1;

      // Owe the restart again when a dropped frame carried it
      if (view.slot_restart != '0) begin
        upd.restart_pend = 1'b1;
      end
      upd.slot_restart = '0;
    end else if (smp_store) begin
      upd.stage[32*lane+:32] = in_data_r;
      upd.cnt                = view.cnt + 1'b1;
      if (view.set_cnt != '1) begin
        upd.set_cnt = view.set_cnt + 1'b1;
      end
      upd.woff = (SIZE_W'(view.woff) + 1'b1 == part_size) ? '0 : view.woff + 1'b1;
      if (word_full) begin
        upd.flushed = '0;
      end else if (closing) begin
        upd.flushed = view.flushed | wr_mask;
      end

      // Close the oldest frame and hold it until its descriptor has left
      if (closing) begin
        upd.open_start = view.open_start + SCNT_W'(view.grid_hop);
        upd.post_valid = 1'b1;
        upd.post_start = view.open_start;
        upd.post_pin   = view.pin[close_slot[1:0]];
        upd.post_timer = POST_W'(POST_HOLD);
        upd.slot_restart[close_slot[1:0]] = 1'b0;
      end

      // Open a frame, or wait for the old grid to close
      // A raw frame carries no trace, so it leaves the restart owed to the next trace frame.
      if (opens) begin
        upd.seq                               = view.seq + 1'b1;
        upd.slot_next                         = view.slot_next + 1'b1;
        upd.grid_log2n                        = snap.log2n;
        upd.grid_hop                          = snap.hop;
        upd.gap                               = snap.hop - 1'b1;
        upd.restart_pend                      = restart_due && snap.out_raw;
        upd.pin[view.slot_next[1:0]]          = pin_of(snap.arm, snap.pre, snap.log2n, part_size);
        upd.start[view.slot_next[1:0]]        = view.cnt;
        upd.slot_restart[view.slot_next[1:0]] = new_desc.restart;
        upd.disc_pend                         = 1'b0;
        if (n_left == '0) begin
          upd.open_start = view.cnt;
        end
      end else if ((view.draining || enter_drain) && (n_left == '0)) begin
        upd.draining = 1'b0;
        upd.gap      = '0;
      end else if (enter_drain) begin
        upd.draining = 1'b1;
      end else if (view.gap != '0) begin
        upd.gap = view.gap - 1'b1;
      end
      if (enter_drain && cfg_restart) begin
        upd.restart_pend = 1'b1;
      end
      if (enter_drain && zoom_change) begin
        upd.zdrain = 1'b1;
      end
      upd.n_open = n_left + 3'(opens);
    end

    // End the zoom set once the old grid has closed; the next set starts a grid of its own
    if (end_set) begin
      upd.zdrain       = 1'b0;
      upd.draining     = 1'b0;
      upd.gap          = '0;
      upd.restart_pend = 1'b1;
      upd.set_cnt      = '0;
    end
  end

  // Per-channel updates, sample last
  always_comb begin
    logic              hold_valid_keep;
    logic [POST_W-1:0] hold_timer_keep;
    hold_valid_keep = 1'b0;
    hold_timer_keep = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      st_nxt[c] = st_r[c];
      if (en_rise[c]) begin
        st_nxt[c] = fresh_state();
      end
      if (st_nxt[c].post_valid) begin
        if (st_nxt[c].post_timer == '0) begin
          st_nxt[c].post_valid = 1'b0;
        end else begin
          st_nxt[c].post_timer = st_nxt[c].post_timer - 1'b1;
        end
      end
      if (i_restart_req[c] && en_r[c]) begin
        st_nxt[c].restart_pend = 1'b1;
      end
      // Keep the hold countdown running through samples that close no frame
      if (smp_on && (in_ch_r == CH_W'(c))) begin
        hold_valid_keep = st_nxt[c].post_valid;
        hold_timer_keep = st_nxt[c].post_timer;
        st_nxt[c] = upd;
        if (!(smp_store && closing)) begin
          st_nxt[c].post_valid = hold_valid_keep;
          st_nxt[c].post_timer = hold_timer_keep;
        end
        if (i_restart_req[c]) begin
          st_nxt[c].restart_pend = 1'b1;
        end
      end
      if (en_fall[c]) begin
        st_nxt[c].n_open       = '0;
        st_nxt[c].slot_restart = '0;
        st_nxt[c].post_valid   = 1'b0;
        st_nxt[c].draining     = 1'b0;
        st_nxt[c].zdrain       = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        st_r[c] <= fresh_state();
      end
      stored_r <= '0;
      stored_prev_r <= '0;
    end else begin
      st_r          <= st_nxt;
      stored_prev_r <= stored_r;
      stored_r      <= '0;
      if (smp_store) begin
        stored_r[in_ch_r] <= 1'b1;
      end
    end
  end

  // Acknowledge a commit from per-channel flags
  // The registers take the acknowledgement in the same cycle, so it is formed from the grid-start
  // flag of each channel rather than through the channel state. It equals smp_store && commit,
  // which an assertion checks.
  logic [NUM_CH-1:0] full_now;
  logic [NUM_CH-1:0] ack_ok;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      case ({
        stored_r[c], stored_prev_r[c]
      })
        2'b00:   full_now[c] = full0[c];
        2'b11:   full_now[c] = full2[c];
        default: full_now[c] = full1[c];
      endcase
      ack_ok[c] = en_r[c] && !zskip[c] && start_at[c] && !full_now[c];
      o_commit_ack[c] = in_valid_r && (in_ch_r == CH_W'(c)) && ack_ok[c] && i_commit_req[c];
    end
  end

  // Keep the sequence number of the frame that took a commit for the rearm a cycle later.
  // An enable restarts the numbering, and a rearm of a disabled channel covers every frame
  // opened so far. The number is registered per channel, so only the enable passes through.
  logic [NUM_CH-1:0]            ack_r;
  logic [NUM_CH-1:0][SEQ_W-1:0] arm_base_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      ack_r      <= '0;
      arm_base_r <= '0;
    end else begin
      ack_r <= o_commit_ack;
      for (int c = 0; c < NUM_CH; c++) begin
        arm_base_r[c] <= o_commit_ack[c] ? view.seq : st_nxt[c].seq;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      o_arm_seq[c] = (i_enable[c] && !en_r[c] && !ack_r[c]) ? '0 : arm_base_r[c];
    end
  end

  // Find waiting restarts that the zoom unit has certainly not taken
  // The zoom unit restarts a channel only at an enabled input sample. Once a channel has been
  // disabled for longer than the pass-through latency, a taken restart of a set without zoom
  // would have shown its new epoch here, and any sample of the old epoch entered the zoom unit
  // while the channel was disabled. Either way the waiting request still stands in the zoom
  // unit, and an enable can count it as its own restart without asking again.
  localparam int unsigned ZQUIET = ZOOM_PASS_LAT + 4;
  localparam int unsigned ZQUIET_W = $clog2(ZQUIET + 1);

  logic [NUM_CH-1:0][ZQUIET_W-1:0] zquiet_r;
  logic [NUM_CH-1:0]               zold_r;
  logic [NUM_CH-1:0]               zsure;
  logic [NUM_CH-1:0]               zkeep;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      zsure[c] = (32'(zquiet_r[c]) == ZQUIET) && (!zset_r[c].en || zold_r[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      zquiet_r <= '0;
      zold_r   <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (en_r[c]) begin
          zquiet_r[c] <= '0;
          zold_r[c]   <= 1'b0;
        end else if (32'(zquiet_r[c]) != ZQUIET) begin
          zquiet_r[c] <= zquiet_r[c] + 1'b1;
        end else if (in_valid_r && (in_ch_r == CH_W'(c)) && (in_epoch_r == zcur_r[c])) begin
          zold_r[c] <= 1'b1;
        end
      end
    end
  end

  // Request zoom restarts: at an enable, at the end of a set, and once more after a waiting
  // restart's first sample when an enable came in between
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      zkeep[c] = 1'b0;
      zreq[c]  = 1'b0;
      if (en_rise[c]) begin
        zreq[c]  = !zwait_r[c] || znew[c];
        zkeep[c] = zwait_r[c] && !znew[c] && zsure[c];
      end else if (en_r[c] && zagain_r[c] && znew[c]) begin
        zreq[c] = 1'b1;
      end
      if (end_set && (in_ch_r == CH_W'(c))) begin
        zreq[c] = 1'b1;
      end
      // A set ended by the commit it takes is the shadow set, which the registers copy now
      zsrc[c] = (zoom_change && (in_ch_r == CH_W'(c))) ? i_zoom_shadow[c] : i_zoom_cfg[c];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      zwait_r  <= '0;
      zcur_r   <= '0;
      zagain_r <= '0;
      zreq_r   <= '0;
      zset_r   <= '0;
    end else begin
      zreq_r <= zreq;
      for (int c = 0; c < NUM_CH; c++) begin
        if (znew[c]) begin
          zcur_r[c] <= in_epoch_r;
        end
        if (zreq[c]) begin
          zwait_r[c]         <= 1'b1;
          zagain_r[c]        <= 1'b0;
          zset_r[c].restarts <= zset_r[c].restarts + 1'b1;
          zset_r[c].en       <= zsrc[c].en;
          zset_r[c].log2d    <= zsrc[c].log2d;
          zset_r[c].gain     <= zsrc[c].gain;
        end else if (znew[c]) begin
          zwait_r[c]  <= 1'b0;
          zagain_r[c] <= 1'b0;
        end else if (zkeep[c]) begin
          zset_r[c].restarts <= zset_r[c].restarts + 1'b1;
          zset_r[c].en       <= i_zoom_cfg[c].en;
          zset_r[c].log2d    <= i_zoom_cfg[c].log2d;
          zset_r[c].gain     <= i_zoom_cfg[c].gain;
        end else if (en_rise[c] && zwait_r[c]) begin
          zagain_r[c] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      o_zoom_restarts[c] = zset_r[c].restarts;
    end
  end

  assign o_zoom_restart = zreq_r;

  // Frame store write of full words and of words ending a frame
  fs_wr_t              wr_r;
  logic                wr_valid_r;
  logic                smp_write;
  logic   [NUM_CH-1:0] flush_pend_r;
  logic   [NUM_CH-1:0] flush_take;
  logic   [  CH_W-1:0] flush_ch;
  logic   [FS_SPW-1:0] flush_mask;

  assign smp_write = smp_store && (word_full || closing);

  // Write a disabled channel's partial word in a cycle free of sample writes, so that a
  // capture can read the channel's last samples
  always_comb begin
    flush_take = '0;
    flush_ch   = '0;
    for (int c = NUM_CH - 1; c >= 0; c--) begin
      if (flush_pend_r[c]) begin
        flush_ch = CH_W'(c);
      end
    end
    if (!smp_write && (flush_pend_r != '0)) begin
      flush_take[flush_ch] = 1'b1;
    end
    flush_mask = FS_SPW'((5'd1 << st_r[flush_ch].woff[1:0]) - 1'b1) & ~st_r[flush_ch].flushed;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      wr_valid_r   <= 1'b0;
      flush_pend_r <= '0;
    end else begin
      wr_valid_r <= smp_write || (flush_pend_r != '0);
      for (int c = 0; c < NUM_CH; c++) begin
        if (en_fall[c]) begin
          flush_pend_r[c] <= (FS_SPW'((5'd1 << st_r[c].woff[1:0]) - 1'b1) & ~st_r[c].flushed) != '0;
        end else if (flush_take[c]) begin
          flush_pend_r[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (smp_write) begin
      wr_r.waddr <= wr_addr;
      wr_r.smask <= word_full ? ~view.flushed : wr_mask;
      wr_r.data  <= upd.stage;
    end else if (flush_pend_r != '0) begin
      wr_r.waddr <= FS_WADDR_W'({i_static_cfg[flush_ch].fs_base, 7'd0})
          + FS_WADDR_W'(st_r[flush_ch].woff >> 2);
      wr_r.smask <= flush_mask;
      wr_r.data <= st_r[flush_ch].stage;
    end
  end

  assign o_fs_wr_valid = wr_valid_r;
  assign o_fs_wr       = wr_r;

  // Descriptor store, written at the first sample and read once visible.
  // It is declared as deep as the smallest SRAM macro (256 words) and only
  // its lowest 64 words are used, because the macro wrapper selects eight
  // address bits even for a shallower array.
  close_t      [ DESC_DELAY-1:0]      close_r;
  logic                               desc_re;
  logic        [DESC_ADDR_W-1:0]      desc_raddr;
  logic        [     NUM_CH-1:0][2:0] killed;
  logic                               frm_valid_r;
  logic                               frm_out_valid_r;
  frame_desc_t                        frm_desc_r;
  frame_desc_t                        desc_rdata;

  always_comb begin
    killed = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int k = 0; k < DESC_DELAY; k++) begin
        if (close_r[k].valid && (close_r[k].ch == CH_W'(c)) && en_fall[c]) begin
          killed[c] = killed[c] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      close_r     <= '0;
      frm_valid_r <= 1'b0;
    end else begin
      close_r[0].valid <= smp_store && closing;
      close_r[0].ch    <= in_ch_r;
      close_r[0].slot  <= close_slot;
      for (int k = 1; k < DESC_DELAY; k++) begin
        close_r[k] <= close_r[k-1];
      end
      for (int k = 0; k < DESC_DELAY; k++) begin
        if (close_r[k].valid && en_fall[close_r[k].ch]) begin
          if (k + 1 < DESC_DELAY) begin
            close_r[k+1].valid <= 1'b0;
          end
        end
      end
      frm_valid_r <= desc_re;
    end
  end

  assign desc_re    = close_r[DESC_DELAY-1].valid && !en_fall[close_r[DESC_DELAY-1].ch];
  assign desc_raddr = {close_r[DESC_DELAY-1].ch, close_r[DESC_DELAY-1].slot};

  hth_ram_tp #(
      .DEPTH (DESC_RAM_DEPTH),
      .WIDTH ($bits(frame_desc_t)),
      .ADDR_W(DESC_RAM_ADDR_W)
  ) u_desc (
      .i_clk  (i_clk),
      .i_re   (desc_re),
      .i_raddr(DESC_RAM_ADDR_W'(desc_raddr)),
      .o_rdata(desc_rdata),
      .i_we   (smp_store && opens),
      .i_waddr(DESC_RAM_ADDR_W'({in_ch_r, view.slot_next})),
      .i_wdata(new_desc)
  );

  // Register the descriptor once more, so that the scheduler's hold logic
  // does not start at the RAM's output
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      frm_out_valid_r <= 1'b0;
    end else begin
      frm_out_valid_r <= frm_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (frm_valid_r) begin
      frm_desc_r <= desc_rdata;
    end
  end

  assign o_frm_valid = frm_out_valid_r;
  assign o_frm_desc  = frm_desc_r;

  // Events
  ch_evt_t [NUM_CH-1:0] evt_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      evt_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        evt_r[c] <= '0;
        if (in_valid_r && (in_ch_r == CH_W'(c))) begin
          evt_r[c].discard     <= smp_discard;
          evt_r[c].sample_drop <= smp_drop;
          if (smp_drop) begin
            evt_r[c].frame_drop <= view.n_open;
          end
        end
        if (en_fall[c]) begin
          evt_r[c].frame_drop <= st_r[c].n_open + killed[c];
        end
      end
    end
  end

  assign o_evt = evt_r;
  assign o_wr_cnt = wr_cnt;

  // Busy while a descriptor or a drop report of the channel is still here
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      o_busy[c] = en_r[c] || en_prev_r[c] || flush_pend_r[c] || (evt_r[c].frame_drop != '0)
          || evt_r[c].sample_drop;
      for (int k = 0; k < DESC_DELAY; k++) begin
        if (close_r[k].valid && (close_r[k].ch == CH_W'(c))) begin
          o_busy[c] = 1'b1;
        end
      end
      if ((frm_valid_r && desc_rdata.ch == CH_W'(c)) || (frm_out_valid_r && frm_desc_r.ch == CH_W'(c)))
      begin
        o_busy[c] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Bounds, open frames and descriptor slots
  a_wr_in_partition :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
    smp_store |-> (SIZE_W'(view.woff) < part_size)
      && (wr_addr >= FS_WADDR_W'({i_static_cfg[in_ch_r].fs_base, 7'd0}))
      && (32'(wr_addr) < 32'({i_static_cfg[in_ch_r].fs_base, 7'd0})
          + 32'({i_static_cfg[in_ch_r].fs_count, 7'd0})))
  else $error("hth_intake: write outside channel %0d partition", in_ch_r);
  a_open_limit :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n) smp_store |-> upd.n_open <= 3'(MAX_OPEN))
  else $error("hth_intake: channel %0d has more than %0d open frames", in_ch_r, MAX_OPEN);
  logic [NUM_CH-1:0][4:0] flush_wait_r;
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      flush_wait_r[c] <= flush_pend_r[c] ? flush_wait_r[c] + 1'b1 : '0;
    end
  end
  // The capture reader waits 24 cycles after the enable falls before it reads a partial word
  for (genvar c = 0; c < NUM_CH; c++) begin : g_flush_chk
    a_flush_wait :
    assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n) flush_wait_r[c] < 5'd16)
    else $error("hth_intake: channel %0d partial word waited %0d cycles", c, flush_wait_r[c]);
  end
  a_flush_disabled :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n) (flush_pend_r & en_r) == '0)
  else $error("hth_intake: partial word flush pending on an enabled channel");
  a_one_desc :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n) $onehot0(o_commit_ack))
  else $error("hth_intake: two commits acknowledged at once");
  // The open frames share one grid, so frame k starts k hops after the oldest one
  for (genvar c = 0; c < NUM_CH; c++) begin : g_grid_chk
    for (genvar j = 0; j < MAX_OPEN; j++) begin : g_slot
      a_slot_start :
      assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
        open_valid[c][j] |-> st_r[c].start[j] == st_r[c].open_start
            + SCNT_W'(2'(2'(j) - 2'(st_r[c].slot_next - SLOT_W'(st_r[c].n_open))))
            * SCNT_W'(st_r[c].grid_hop))
      else $error("hth_intake: channel %0d slot %0d start off the grid", c, j);
    end
  end
  a_ack_exact :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
    o_commit_ack == ((smp_store && commit) ? NUM_CH'(1) << in_ch_r : '0))
  else $error("hth_intake: commit acknowledgement differs from the sample's commit");
  a_zoom_one_request :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n) (zreq & zwait_r & ~znew) == '0)
  else $error("hth_intake: zoom restart requested while an earlier one still waits");
  a_zoom_no_old_store :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
    smp_store |-> !zwait_r[in_ch_r] || (znew[in_ch_r] && !zagain_r[in_ch_r]))
  else $error("hth_intake: channel %0d stored a sample while its zoom restart waits", in_ch_r);
  a_raw_no_restart :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
    smp_store && opens && snap.out_raw |-> !new_desc.restart && (upd.restart_pend || !restart_due))
  else $error("hth_intake: channel %0d raw frame took the trace restart", in_ch_r);
  // Only an open frame may hold the restart, or a sample drop would lose it
  for (genvar c = 0; c < NUM_CH; c++) begin : g_restart_chk
    a_restart_slot_open :
    assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
      !en_r[c] || ((st_r[c].slot_restart & ~open_valid[c]) == '0))
    else $error("hth_intake: channel %0d restart held by a slot without an open frame", c);
  end
  a_desc_slot_free :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
    desc_re && smp_store && opens |-> desc_raddr != {in_ch_r, view.slot_next})
  else $error("hth_intake: descriptor slot reused before it was read");
`endif

endmodule
