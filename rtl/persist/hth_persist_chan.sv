// Page and record control of one channel

module hth_persist_chan
  import hth_pkg::*;
  import hth_persist_pkg::*;
#(
    parameter logic [CH_W-1:0] CH = '0
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                    i_enable,
    input logic                    i_ch_busy,
    input hist_cfg_t               i_hist_cfg,
    input logic      [HGRAN_W-1:0] i_part_base,
    input logic      [HGCNT_W-1:0] i_part_count,
    input logic                    i_hist_take,
    input logic      [  SEQ_W-1:0] i_arm_seq,

    // Frame decisions
    input  hist_first_t [NUM_ENG-1:0] i_first,
    input  logic        [NUM_ENG-1:0] i_room,
    output hist_dec_t                 o_dec,

    // Buffer progress for the tickets of closed pages
    input logic [NUM_ENG-1:0][    ENT_W-1:0]            i_resv_ent,
    input logic [NUM_ENG-1:0][LANES_UPD-1:0][ENT_W-1:0] i_done_ent,

    // Clearing of both pages
    output logic o_clear_req,
    input  logic i_clear_done,

    // Readout of the oldest closed page
    output logic      o_job_req,
    output hist_hdr_t o_job_hdr,
    input  logic      i_job_grant,
    input  logic      i_job_done,

    input  logic      i_hist_done,
    output logic      o_geom_busy,
    output logic      o_hist_busy,
    output hist_evt_t o_evt
);

  localparam int unsigned GIVEN_W = HPERIOD_W + 1;
  localparam logic [HCELL_W-1:0] COUNT_MAX = HCELL_W'(HFRAMES_MAX);

  // Committed and pending histogram sets
  logic                                                en_prev_r;
  logic                                                cur_en_r;
  logic                                                cur_en_nxt;
  logic        [  LOG2R_W-1:0]                         cur_log2r_r;
  logic        [  LOG2R_W-1:0]                         cur_log2r_nxt;
  logic        [  HSTEP_W-1:0]                         cur_step_r;
  logic        [  HSTEP_W-1:0]                         cur_step_nxt;
  logic        [   TVAL_W-1:0]                         cur_floor_r;
  logic        [   TVAL_W-1:0]                         cur_floor_nxt;
  logic        [  LOG2P_W-1:0]                         log2w_r;
  logic        [  LOG2P_W-1:0]                         log2w_nxt;
  logic                                                w_known_r;
  logic                                                w_known_nxt;
  logic                                                pend_valid_r;
  logic                                                pend_valid_nxt;
  logic        [    SEQ_W-1:0]                         pend_seq_r;
  logic        [    SEQ_W-1:0]                         pend_seq_nxt;
  hist_cfg_t                                           pend_r;
  hist_cfg_t                                           pend_nxt;

  // Mode state
  logic                                                drain_r;
  logic                                                drain_nxt;
  logic                                                owe_r;
  logic                                                owe_nxt;
  logic                                                fin_req_r;
  logic                                                fin_req_nxt;
  logic                                                fin_closed_r;
  logic                                                fin_closed_nxt;
  logic                                                hist_busy_r;
  logic                                                hist_busy_nxt;
  logic                                                clear_req_r;
  logic                                                clear_req_nxt;
  logic                                                wait_r;
  logic                                                wait_nxt;
  logic        [          2:0]                         busy_d_r;

  // Active page
  hist_hdr_t                                           acc_r;
  hist_hdr_t                                           acc_nxt;
  logic        [  GIVEN_W-1:0]                         given_r;
  logic        [  GIVEN_W-1:0]                         given_nxt;

  // Closed pages
  logic        [          1:0]                         page_busy_r;
  logic        [          1:0]                         page_busy_nxt;
  logic        [          1:0]                         page_read_r;
  logic        [          1:0]                         page_read_nxt;
  logic        [          1:0]                         page_ready_r;
  logic        [          1:0]                         page_ready_nxt;
  logic                                                older_r;
  logic                                                older_nxt;
  hist_hdr_t   [          1:0]                         snap_r;
  logic        [          1:0][NUM_ENG-1:0][ENT_W-1:0] ticket_r;
  logic        [          3:0]                         open_r;
  logic        [          3:0]                         open_nxt;

  // Decision of this cycle
  logic        [  NUM_ENG-1:0]                         mine;
  hist_first_t                                         frame;
  logic                                                hit;
  logic                                                room;
  logic                                                quiet;
  logic                                                live;
  logic                                                apply;
  logic                                                new_en;
  logic        [  LOG2R_W-1:0]                         new_log2r;
  logic        [  HSTEP_W-1:0]                         new_step;
  logic        [   TVAL_W-1:0]                         new_floor;
  logic                                                geo_change;
  logic                                                size_ok;
  logic                                                given;
  logic                                                count;
  logic                                                fresh;
  logic                                                fresh_page;
  logic                                                close;
  logic                                                close_early;
  logic                                                close_final;
  logic                                                cand;
  logic        [          1:0]                         met;
  logic                                                skip_evt_r;
  logic                                                freed_evt_r;
  logic                                                skip_evt_nxt;
  logic                                                freed_evt_nxt;
  hist_cfg_t                                           held_r;
  logic        [HPERIOD_W-1:0]                         period_r;
  logic                                                take_change;

  // Select this channel's first beat
  always_comb begin
    frame = '0;
    for (int p = 0; p < NUM_ENG; p++) begin
      mine[p] = i_first[p].valid && i_first[p].ch == CH;
      if (mine[p]) begin
        frame = i_first[p];
      end
    end
  end

  assign hit = |mine;
  assign room = |(mine & i_room);
  // Take the block's activity from registers only, because it arrives late in the cycle
  assign quiet = busy_d_r == '0;
  assign live = i_enable || drain_r;
  assign apply = pend_valid_r && seq_ge(frame.seq, pend_seq_r);
  assign new_en = apply ? pend_r.en : cur_en_r;
  assign new_log2r = (apply && pend_r.en) ? pend_r.log2r : cur_log2r_r;
  assign new_step = (apply && pend_r.en) ? pend_r.step : cur_step_r;
  assign new_floor = (apply && pend_r.en) ? pend_r.floor : cur_floor_r;
  assign geo_change = (new_log2r != cur_log2r_r) || (new_step != cur_step_r) ||
      (new_floor != cur_floor_r) || (w_known_r && frame.log2p != log2w_r);
  assign size_ok = frame.log2p >= LOG2P_W'(LOG2P_MIN) && frame.log2p <= LOG2P_W'(HIST_LOG2P_MAX);
  assign take_change = i_enable && i_hist_take && (i_hist_cfg.en != held_r.en ||
      i_hist_cfg.log2r != held_r.log2r || i_hist_cfg.step != held_r.step ||
      i_hist_cfg.floor != held_r.floor);

  // Check the tickets of closed pages against the lanes' write-backs
  always_comb begin
    for (int g = 0; g < 2; g++) begin
      met[g] = 1'b1;
      for (int p = 0; p < NUM_ENG; p++) begin
        for (int l = 0; l < LANES_UPD; l++) begin
          logic [ENT_W-1:0] ahead;
          ahead = i_done_ent[p][l] - ticket_r[g][p];
          if (ahead[ENT_W-1]) begin
            met[g] = 1'b0;
          end
        end
      end
    end
  end

  // Offer the oldest closed page once its frames are written back
  assign cand = (page_busy_r == 2'b11) ? older_r : page_busy_r[1];
  assign o_job_req = page_busy_r[cand] && !page_read_r[cand] && page_ready_r[cand];
  assign o_job_hdr = snap_r[cand];

  always_comb begin
    cur_en_nxt     = cur_en_r;
    cur_log2r_nxt  = cur_log2r_r;
    cur_step_nxt   = cur_step_r;
    cur_floor_nxt  = cur_floor_r;
    log2w_nxt      = log2w_r;
    w_known_nxt    = w_known_r;
    pend_valid_nxt = pend_valid_r;
    pend_seq_nxt   = pend_seq_r;
    pend_nxt       = pend_r;
    drain_nxt      = drain_r;
    owe_nxt        = owe_r;
    fin_req_nxt    = fin_req_r;
    fin_closed_nxt = fin_closed_r;
    hist_busy_nxt  = hist_busy_r;
    clear_req_nxt  = clear_req_r;
    wait_nxt       = wait_r;
    acc_nxt        = acc_r;
    given_nxt      = given_r;
    page_busy_nxt  = page_busy_r;
    page_read_nxt  = page_read_r;
    page_ready_nxt = page_ready_r | (page_busy_r & met);
    older_nxt      = older_r;
    open_nxt       = open_r;
    skip_evt_nxt   = 1'b0;
    freed_evt_nxt  = 1'b0;
    given          = 1'b0;
    count          = 1'b0;
    fresh          = 1'b0;
    fresh_page     = 1'b0;
    close          = 1'b0;
    close_early    = 1'b0;
    close_final    = 1'b0;

    // Leave the clearing once both pages are read out
    if (wait_r && page_busy_r == '0) begin
      wait_nxt = 1'b0;
    end
    if (i_clear_done) begin
      clear_req_nxt = 1'b0;
    end

    // Give the frame a page at its first beat
    if (hit && live && !fin_req_r) begin
      if (apply) begin
        pend_valid_nxt = 1'b0;
        cur_en_nxt     = pend_r.en;
        cur_log2r_nxt  = new_log2r;
        cur_step_nxt   = new_step;
        cur_floor_nxt  = new_floor;
      end
      if (cur_en_r && !new_en) begin
        fin_req_nxt = 1'b1;
      end else if (new_en) begin
        given = 1'b1;
        log2w_nxt = frame.log2p;
        w_known_nxt = 1'b1;
        if (!cur_en_r) begin
          fresh = 1'b1;
        end else if (geo_change && !clear_req_r && !wait_r && given_r != '0) begin
          close       = 1'b1;
          close_early = given_r < GIVEN_W'(period_r);
          fresh       = 1'b1;
          wait_nxt    = 1'b1;
        end else if (!clear_req_r && !wait_r && given_r >= GIVEN_W'(period_r) &&
                     !page_busy_r[!acc_r.page]) begin
          close      = 1'b1;
          fresh      = 1'b1;
          fresh_page = !acc_r.page;
        end
        count = !clear_req_r && !wait_nxt && room && size_ok &&
            (fresh || acc_r.counted != COUNT_MAX);
      end
    end

    // Leave a histogram that turns off when the channel has no frame left
    if (pend_valid_r && !pend_r.en && quiet && !hit) begin
      pend_valid_nxt = 1'b0;
      if (cur_en_r) begin
        cur_en_nxt  = 1'b0;
        fin_req_nxt = 1'b1;
      end
    end

    // End the drain of a disable
    if (drain_r && quiet && !hit) begin
      drain_nxt = 1'b0;
      if (owe_r) begin
        fin_req_nxt = 1'b1;
      end
      // Drop a geometry that no frame reached, and take a histogram that was to turn on
      pend_valid_nxt = 1'b0;
      if (pend_valid_r && pend_r.en && !cur_en_r) begin
        cur_en_nxt    = 1'b1;
        cur_log2r_nxt = pend_r.log2r;
        cur_step_nxt  = pend_r.step;
        cur_floor_nxt = pend_r.floor;
      end
    end

    // Close the active page as the final record
    if (fin_req_r && !clear_req_r && !page_busy_r[acc_r.page]) begin
      close          = 1'b1;
      close_final    = 1'b1;
      fin_req_nxt    = 1'b0;
      fin_closed_nxt = 1'b1;
      owe_nxt        = 1'b0;
      cur_en_nxt     = 1'b0;
      fresh          = 1'b1;
    end

    // Start a fresh record
    if (fresh) begin
      acc_nxt      = '0;
      acc_nxt.page = fresh_page;
      given_nxt    = '0;
    end

    // Add the frame to its record
    if (given) begin
      if (fresh || given_r == '0) begin
        acc_nxt.first_seq = frame.seq;
        acc_nxt.first_ts  = frame.ts;
      end
      acc_nxt.last_seq = frame.seq;
      acc_nxt.last_ts  = frame.ts;
      acc_nxt.log2n    = frame.log2n;
      if (count) begin
        acc_nxt.counted = acc_nxt.counted + 1'b1;
      end else begin
        acc_nxt.skipped = acc_nxt.skipped + 1'b1;
        skip_evt_nxt    = 1'b1;
      end
      if (given_nxt != '1) begin
        given_nxt = given_nxt + 1'b1;
      end
    end

    // Hand the closed page to the readout
    if (close) begin
      page_busy_nxt[acc_r.page] = 1'b1;
      page_read_nxt[acc_r.page] = 1'b0;
      page_ready_nxt[acc_r.page] = 1'b0;
      older_nxt = page_busy_r[!acc_r.page] ? !acc_r.page : acc_r.page;
      open_nxt = open_nxt + 1'b1;
    end
    if (i_job_grant) begin
      page_read_nxt[cand] = 1'b1;
    end
    if (i_job_done) begin
      for (int g = 0; g < 2; g++) begin
        if (page_read_r[g]) begin
          page_busy_nxt[g] = 1'b0;
          page_read_nxt[g] = 1'b0;
        end
      end
    end
    if (i_hist_done) begin
      open_nxt = open_nxt - 1'b1;
    end

    // Take a commit that changes a histogram field other than PERIOD
    if (take_change) begin
      pend_valid_nxt = 1'b1;
      pend_seq_nxt   = i_arm_seq;
      pend_nxt       = i_hist_cfg;
      if (i_hist_cfg.en && !held_r.en) begin
        clear_req_nxt = 1'b1;
      end
      if (!i_hist_cfg.en && held_r.en) begin
        owe_nxt       = 1'b1;
        hist_busy_nxt = 1'b1;
      end
    end

    // Release the partition after the final record
    if (hist_busy_r && fin_closed_r && open_r == '0 && !owe_r && !fin_req_r) begin
      hist_busy_nxt  = 1'b0;
      fin_closed_nxt = 1'b0;
      freed_evt_nxt  = 1'b1;
    end

    // Enable and disable
    if (i_enable && !en_prev_r) begin
      cur_en_nxt     = i_hist_cfg.en;
      cur_log2r_nxt  = i_hist_cfg.log2r;
      cur_step_nxt   = i_hist_cfg.step;
      cur_floor_nxt  = i_hist_cfg.floor;
      w_known_nxt    = 1'b0;
      pend_valid_nxt = 1'b0;
      drain_nxt      = 1'b0;
      owe_nxt        = 1'b0;
      fin_req_nxt    = 1'b0;
      wait_nxt       = 1'b0;
      clear_req_nxt  = i_hist_cfg.en;
      acc_nxt        = '0;
      given_nxt      = '0;
    end
    if (!i_enable && en_prev_r) begin
      drain_nxt = 1'b1;
      if (pend_valid_r ? pend_r.en : cur_en_r) begin
        owe_nxt       = 1'b1;
        hist_busy_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      en_prev_r    <= 1'b0;
      cur_en_r     <= 1'b0;
      cur_log2r_r  <= '0;
      cur_step_r   <= '0;
      cur_floor_r  <= '0;
      log2w_r      <= '0;
      w_known_r    <= 1'b0;
      pend_valid_r <= 1'b0;
      pend_seq_r   <= '0;
      pend_r       <= '0;
      drain_r      <= 1'b0;
      owe_r        <= 1'b0;
      fin_req_r    <= 1'b0;
      fin_closed_r <= 1'b0;
      hist_busy_r  <= 1'b0;
      clear_req_r  <= 1'b0;
      wait_r       <= 1'b0;
      busy_d_r     <= '0;
      acc_r        <= '0;
      given_r      <= '0;
      page_busy_r  <= '0;
      page_read_r  <= '0;
      page_ready_r <= '0;
      older_r      <= 1'b0;
      open_r       <= '0;
      skip_evt_r   <= 1'b0;
      freed_evt_r  <= 1'b0;
    end else begin
      en_prev_r    <= i_enable;
      cur_en_r     <= cur_en_nxt;
      cur_log2r_r  <= cur_log2r_nxt;
      cur_step_r   <= cur_step_nxt;
      cur_floor_r  <= cur_floor_nxt;
      log2w_r      <= log2w_nxt;
      w_known_r    <= w_known_nxt;
      pend_valid_r <= pend_valid_nxt;
      pend_seq_r   <= pend_seq_nxt;
      pend_r       <= pend_nxt;
      drain_r      <= drain_nxt;
      owe_r        <= owe_nxt;
      fin_req_r    <= fin_req_nxt;
      fin_closed_r <= fin_closed_nxt;
      hist_busy_r  <= hist_busy_nxt;
      clear_req_r  <= clear_req_nxt;
      wait_r       <= wait_nxt;
      busy_d_r     <= {busy_d_r[1:0], i_ch_busy};
      acc_r        <= acc_nxt;
      given_r      <= given_nxt;
      page_busy_r  <= page_busy_nxt;
      page_read_r  <= page_read_nxt;
      page_ready_r <= page_ready_nxt;
      older_r      <= older_nxt;
      open_r       <= open_nxt;
      skip_evt_r   <= skip_evt_nxt;
      freed_evt_r  <= freed_evt_nxt;
    end
  end

  // Register PERIOD, which every swap decision reads
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      period_r <= '0;
    end else begin
      period_r <= i_hist_cfg.period;
    end
  end

  // Keep the last set taken, against which a take is compared
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else if ((i_enable && !en_prev_r) || take_change) begin
      held_r <= i_hist_cfg;
    end
  end

  // Snapshot the header and the tickets of a closing page
  always_ff @(posedge i_clk) begin
    if (close) begin
      snap_r[acc_r.page]           <= acc_r;
      snap_r[acc_r.page].step      <= cur_step_r;
      snap_r[acc_r.page].log2r     <= cur_log2r_r;
      snap_r[acc_r.page].floor     <= cur_floor_r;
      snap_r[acc_r.page].log2w     <= log2w_r;
      snap_r[acc_r.page].w_known   <= w_known_r;
      snap_r[acc_r.page].period    <= period_r;
      snap_r[acc_r.page].early     <= close_early;
      snap_r[acc_r.page].final_rec <= close_final;
      ticket_r[acc_r.page]         <= i_resv_ent;
    end
  end

  // Fields that the decision does not use
  logic ref_unused;
  assign ref_unused = ^{frame.valid, frame.ch, held_r.period};

  // Decision to the frame's pipeline
  assign o_dec.count = count;
  assign o_dec.page_base = page_base_of(i_part_base, i_part_count, fresh ? fresh_page : acc_r.page);
  assign o_dec.floor = new_floor;
  assign o_dec.step = new_step;
  assign o_dec.log2r = new_log2r;
  assign o_dec.log2w = frame.log2p;

  assign o_clear_req = clear_req_r;
  assign o_geom_busy = pend_valid_r;
  assign o_hist_busy = hist_busy_r;

  always_comb begin
    o_evt            = '0;
    o_evt.frame_skip = skip_evt_r;
    o_evt.freed      = freed_evt_r;
  end

`ifndef SYNTHESIS
  a_one_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(mine))
  else $error("hth_persist_chan: frames of channel %0d start on both pipelines", CH);
  a_one_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_change |-> !pend_valid_r)
  else $error("hth_persist_chan: second histogram change taken while one waits");
  a_geom_busy_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_change |=> o_geom_busy)
  else $error("hth_persist_chan: channel %0d geometry busy not raised after a take", CH);
  a_enable_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_enable && !en_prev_r |-> !hist_busy_r && page_busy_r == '0)
  else $error("hth_persist_chan: channel %0d enabled while its partition is held", CH);
  a_open_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_hist_done && open_r == '0) && !(close && open_r == '1))
  else $error("hth_persist_chan: record count of channel %0d out of range", CH);
  a_page_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count |-> (32'd1 << (frame.log2p + new_log2r)) <= (32'(i_part_count) << 10))
  else $error("hth_persist_chan: histogram of channel %0d larger than its page", CH);
  a_grant_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_grant |-> o_job_req)
  else $error("hth_persist_chan: readout granted without a request");
`endif

endmodule
