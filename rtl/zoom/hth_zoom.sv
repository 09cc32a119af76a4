// Zoom unit

module hth_zoom
  import hth_pkg::*;
  import hth_zoom_tables_pkg::*;
  import hth_zoom_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic            i_s_tvalid,
    output logic            o_s_tready,
    input  logic [    31:0] i_s_tdata,
    input  logic [CH_W-1:0] i_s_tdest,
    input  logic [TS_W-1:0] i_s_tuser,

    input logic      [NUM_CH-1:0] i_enable,
    input zoom_cfg_t [NUM_CH-1:0] i_zoom_cfg,
    input logic      [NUM_CH-1:0] i_restart,

    output logic               o_smp_valid,
    output zsmp_t              o_smp,
    output logic  [NUM_CH-1:0] o_sat
);

  // Distributed reset
  logic rst_n;

  hth_rst_dist #(
      .STAGES(2)
  ) u_rst (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_n)
  );

  assign o_s_tready = rst_n && i_rst_n;

  // Input register
  logic                 in_valid_r;
  logic      [CH_W-1:0] in_ch_r;
  logic      [    31:0] in_data_r;
  logic      [TS_W-1:0] in_ts_r;
  zoom_cfg_t            in_cfg_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_s_tvalid && o_s_tready;
    end
  end

  always_ff @(posedge i_clk) begin
    in_ch_r   <= i_s_tdest;
    in_data_r <= i_s_tdata;
    in_ts_r   <= i_s_tuser;
    in_cfg_r  <= i_zoom_cfg[i_s_tdest];
  end

  // Channel state
  logic      [NUM_CH-1:0]             en_r;
  logic      [NUM_CH-1:0]             pend_r;
  logic      [NUM_CH-1:0]             pend_nxt;
  logic      [NUM_CH-1:0]             epoch_r;
  logic      [NUM_CH-1:0]             epoch_nxt;
  zoom_cfg_t [NUM_CH-1:0]             set_r;
  zoom_cfg_t [NUM_CH-1:0]             set_nxt;
  logic      [NUM_CH-1:0][FREQ_W-1:0] phase_r;
  logic      [NUM_CH-1:0][FREQ_W-1:0] phase_nxt;
  logic      [NUM_CH-1:0]             squash;

  logic                               take;
  logic                               in_en;
  zoom_cfg_t                          in_set;
  logic                               in_epoch;
  logic      [FREQ_W-1:0]             in_phase;
  route_e                             in_route;

  // Restart at the channel's next enabled sample
  assign take     = in_valid_r && en_r[in_ch_r] && pend_r[in_ch_r];
  assign in_en    = en_r[in_ch_r];
  assign in_set   = take ? in_cfg_r : set_r[in_ch_r];
  assign in_epoch = epoch_r[in_ch_r] ^ take;
  assign in_phase = take ? '0 : phase_r[in_ch_r];

  always_comb begin
    if (!in_en || !in_set.en) begin
      in_route = ROUTE_PASS;
    end else if (in_set.log2d == '0) begin
      in_route = ROUTE_DIRECT;
    end else begin
      in_route = ROUTE_CHAIN;
    end
  end

  // Take sets, flip epochs, advance phases, drop the zoom state of disabled channels
  always_comb begin
    pend_nxt  = (pend_r & ~(NUM_CH'(take) << in_ch_r)) | i_restart;
    epoch_nxt = epoch_r;
    set_nxt   = set_r;
    phase_nxt = phase_r;
    squash    = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (!en_r[c] && set_r[c].en) begin
        set_nxt[c].en = 1'b0;
        squash[c]     = 1'b1;
      end
    end
    if (take) begin
      epoch_nxt[in_ch_r] = in_epoch;
      set_nxt[in_ch_r]   = in_set;
      squash[in_ch_r]    = 1'b1;
    end
    if (in_valid_r && in_route != ROUTE_PASS) begin
      phase_nxt[in_ch_r] = in_phase + in_set.freq;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      en_r    <= '0;
      pend_r  <= '0;
      epoch_r <= '0;
      set_r   <= '0;
      phase_r <= '0;
    end else begin
      en_r    <= i_enable;
      pend_r  <= pend_nxt;
      epoch_r <= epoch_nxt;
      set_r   <= set_nxt;
      phase_r <= phase_nxt;
    end
  end

  logic [NUM_CH-1:0][LOG2D_W-1:0] log2d;
  logic [NUM_CH-1:0][ GAIN_W-1:0] gain;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      log2d[c] = set_r[c].log2d;
      gain[c]  = set_r[c].gain;
    end
  end

  // Mixer and the lane beside it
  logic   [MIX_LAT-1:0] lane_valid_r;
  lane_t  [MIX_LAT-1:0] lane_r;
  lane_t                in_lane;
  logic                 mix_valid;
  zline_t               mix_line;
  logic   [   CH_W-1:0] mix_tag;

  assign in_lane = '{
          route: in_route,
          ch: in_ch_r,
          epoch: in_epoch,
          gain: in_set.gain,
          ts: in_ts_r,
          raw: in_data_r
      };

  hth_zoom_mixer #(
      .TAG_W(CH_W)
  ) u_mixer (
      .i_clk   (i_clk),
      .i_rst_n (rst_n),
      .i_valid (in_valid_r && in_route != ROUTE_PASS),
      .i_phase (in_phase),
      .i_sample(in_data_r),
      .i_tag   (in_ch_r),
      .o_valid (mix_valid),
      .o_line  (mix_line),
      .o_tag   (mix_tag)
  );

  // Drop the chain samples of a restarted channel; the lane's other samples keep their slot
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      lane_valid_r <= '0;
    end else begin
      lane_valid_r[0] <= in_valid_r;
      for (int s = 1; s < MIX_LAT; s++) begin
        lane_valid_r[s] <= lane_valid_r[s-1] &&
            !(lane_r[s-1].route == ROUTE_CHAIN && squash[lane_r[s-1].ch]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    lane_r <= {lane_r[MIX_LAT-2:0], in_lane};
  end

  // Lane end: stage-1 line write or the fixed-latency lane
  lane_t  lane_end;
  logic   lane_end_valid;
  logic   mix_wr_valid;
  lwr_t   mix_wr;
  logic   dir_valid;
  mitem_t dir_item;

  assign lane_end = lane_r[MIX_LAT-1];
  assign lane_end_valid = lane_valid_r[MIX_LAT-1];
  assign mix_wr_valid = lane_end_valid && lane_end.route == ROUTE_CHAIN;
  assign mix_wr = '{
          ch: lane_end.ch,
          stage: STAGE_W'(1),
          epoch: lane_end.epoch,
          ts: lane_end.ts,
          data: mix_line
      };
  assign dir_valid = lane_end_valid && lane_end.route != ROUTE_CHAIN;
  assign dir_item = '{
          zoomed: lane_end.route == ROUTE_DIRECT,
          chain: 1'b0,
          ch: lane_end.ch,
          epoch: lane_end.epoch,
          gain: lane_end.gain,
          ts: lane_end.ts,
          raw: lane_end.raw,
          data: mix_line
      };

  // Delay lines and job order
  logic   [       1:0]              wr_valid;
  logic   [       1:0][   CH_W-1:0] wr_ch;
  logic   [       1:0][STAGE_W-1:0] wr_stage;
  logic   [       1:0]              due_valid;
  job_t   [       1:0]              due;
  logic                             res_wr_valid;
  lwr_t                             res_wr;
  logic                             eiss_valid;
  job_t                             eiss;
  logic                             fiss_valid;
  job_t                             fiss;
  zline_t [M_TAPS-1:0]              etaps;
  zline_t [L_TAPS-1:0]              ftaps;

  hth_zoom_lines u_lines (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_log2d    (log2d),
      .i_epoch    (epoch_r),
      .i_squash   (squash),
      .i_mix_valid(mix_wr_valid),
      .i_mix      (mix_wr),
      .i_res_valid(res_wr_valid),
      .i_res      (res_wr),
      .o_due_valid(due_valid),
      .o_due      (due),
      .o_wr_valid (wr_valid),
      .o_wr_ch    (wr_ch),
      .o_wr_stage (wr_stage),
      .i_erd_valid(eiss_valid),
      .i_erd      (eiss),
      .o_etaps    (etaps),
      .i_frd_valid(fiss_valid),
      .i_frd      (fiss),
      .o_ftaps    (ftaps)
  );

  hth_zoom_sched u_sched (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_log2d     (log2d),
      .i_squash    (squash),
      .i_due_valid (due_valid),
      .i_due       (due),
      .i_wr_valid  (wr_valid),
      .i_wr_ch     (wr_ch),
      .i_wr_stage  (wr_stage),
      .o_eiss_valid(eiss_valid),
      .o_eiss      (eiss),
      .o_fiss_valid(fiss_valid),
      .o_fiss      (fiss)
  );

  // Early datapath: snapshot and taps, then the core
  logic              etap_valid;
  logic   [CH_W-1:0] etap_ch;
  job_t              etap_job;
  logic              eres_valid;
  logic   [CH_W-1:0] eres_ch;
  job_t              eres_job;
  logic              ecore_valid;
  zline_t            ecore_line;
  logic   [CH_W-1:0] ecore_tag;

  hth_zoom_track #(
      .DEPTH(2),
      .WIDTH($bits(job_t))
  ) u_etap (
      .i_clk   (i_clk),
      .i_rst_n (rst_n),
      .i_squash(squash),
      .i_valid (eiss_valid),
      .i_ch    (eiss.ch),
      .i_data  (eiss),
      .o_valid (etap_valid),
      .o_ch    (etap_ch),
      .o_data  (etap_job)
  );

  hth_zoom_fir_early #(
      .TAG_W(CH_W)
  ) u_early (
      .i_clk   (i_clk),
      .i_rst_n (rst_n),
      .i_valid (etap_valid),
      .i_use_hm(role_of(etap_job.stage, log2d[etap_ch]) == ROLE_M),
      .i_taps  (etaps),
      .i_tag   (etap_ch),
      .o_valid (ecore_valid),
      .o_line  (ecore_line),
      .o_tag   (ecore_tag)
  );

  hth_zoom_track #(
      .DEPTH(EARLY_LAT),
      .WIDTH($bits(job_t))
  ) u_eres (
      .i_clk   (i_clk),
      .i_rst_n (rst_n),
      .i_squash(squash),
      .i_valid (etap_valid),
      .i_ch    (etap_ch),
      .i_data  (etap_job),
      .o_valid (eres_valid),
      .o_ch    (eres_ch),
      .o_data  (eres_job)
  );

  assign res_wr_valid = eres_valid;
  assign res_wr = '{
          ch: eres_ch,
          stage: eres_job.stage,
          epoch: eres_job.epoch,
          ts: eres_job.ts,
          data: ecore_line
      };

  // Final datapath
  logic              ftap_valid;
  logic   [CH_W-1:0] ftap_ch;
  job_t              ftap_job;
  logic              fres_valid;
  logic   [CH_W-1:0] fres_ch;
  job_t              fres_job;
  logic              fcore_valid;
  zline_t            fcore_line;
  logic   [CH_W-1:0] fcore_tag;
  qitem_t            fres_item;

  hth_zoom_track #(
      .DEPTH(2),
      .WIDTH($bits(job_t))
  ) u_ftap (
      .i_clk   (i_clk),
      .i_rst_n (rst_n),
      .i_squash(squash),
      .i_valid (fiss_valid),
      .i_ch    (fiss.ch),
      .i_data  (fiss),
      .o_valid (ftap_valid),
      .o_ch    (ftap_ch),
      .o_data  (ftap_job)
  );

  hth_zoom_fir_final #(
      .TAG_W(CH_W)
  ) u_final (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_valid(ftap_valid),
      .i_taps (ftaps),
      .i_tag  (ftap_ch),
      .o_valid(fcore_valid),
      .o_line (fcore_line),
      .o_tag  (fcore_tag)
  );

  hth_zoom_track #(
      .DEPTH(FINAL_LAT),
      .WIDTH($bits(job_t))
  ) u_fres (
      .i_clk   (i_clk),
      .i_rst_n (rst_n),
      .i_squash(squash),
      .i_valid (ftap_valid),
      .i_ch    (ftap_ch),
      .i_data  (ftap_job),
      .o_valid (fres_valid),
      .o_ch    (fres_ch),
      .o_data  (fres_job)
  );

  assign fres_item = '{
          ch: fres_ch,
          epoch: fres_job.epoch,
          gain: gain[fres_ch],
          ts: fres_job.ts,
          data: fcore_line
      };

  // Merge with the fixed-latency lane
  logic   mrg_valid;
  mitem_t mrg;

  hth_zoom_merge u_merge (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_squash    (squash),
      .i_dir_valid (dir_valid),
      .i_dir       (dir_item),
      .i_push_valid(fres_valid),
      .i_push      (fres_item),
      .o_valid     (mrg_valid),
      .o_item      (mrg)
  );

  // Gain, with passed samples beside it
  logic    [GAIN_LAT-1:0] out_valid_r;
  mitem_t  [GAIN_LAT-1:0] out_r;
  logic                   gain_valid;
  sample_t                gain_sample;
  logic                   gain_sat;
  logic    [    CH_W-1:0] gain_tag;
  sample_t                gain_sample_nxt;
  logic                   gain_sat_nxt;
  mitem_t                 last;
  logic                   last_keep;
  mitem_t                 out;

  hth_zoom_gain #(
      .TAG_W(CH_W)
  ) u_gain (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_valid     (mrg_valid && mrg.zoomed),
      .i_gain      (mrg.gain),
      .i_line      (mrg.data),
      .i_tag       (mrg.ch),
      .o_valid     (gain_valid),
      .o_sample    (gain_sample),
      .o_sat       (gain_sat),
      .o_tag       (gain_tag),
      .o_sample_nxt(gain_sample_nxt),
      .o_sat_nxt   (gain_sat_nxt)
  );

  assign last = out_r[GAIN_LAT-2];
  assign last_keep = out_valid_r[GAIN_LAT-2] && !(last.chain && squash[last.ch]);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      out_valid_r <= '0;
    end else begin
      out_valid_r[0] <= mrg_valid && !(mrg.chain && squash[mrg.ch]);
      for (int s = 1; s < GAIN_LAT - 1; s++) begin
        out_valid_r[s] <= out_valid_r[s-1] && !(out_r[s-1].chain && squash[out_r[s-1].ch]);
      end
      out_valid_r[GAIN_LAT-1] <= last_keep;
    end
  end

  always_ff @(posedge i_clk) begin
    out_r <= {out_r[GAIN_LAT-2:0], mrg};
  end

  // Port registers: choose the sample and build the saturation mask a clock ahead, because
  // the port's output budget leaves no room for logic behind the last register
  sample_t              smp_data_r;
  logic    [NUM_CH-1:0] sat_r;

  always_ff @(posedge i_clk) begin
    smp_data_r <= last.zoomed ? gain_sample_nxt : last.raw;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      sat_r <= '0;
    end else begin
      sat_r <= (last_keep && last.zoomed && gain_sat_nxt) ? NUM_CH'(1) << last.ch : '0;
    end
  end

  assign out = out_r[GAIN_LAT-1];
  assign o_smp_valid = out_valid_r[GAIN_LAT-1];
  assign o_smp = '{ch: out.ch, data: smp_data_r, ts: out.ts, epoch: out.epoch};
  assign o_sat = sat_r;

  logic job_unused;
  assign job_unused = ^{eres_job.ch, eres_job.wcnt, fres_job.ch, fres_job.stage, fres_job.wcnt,
                        last.epoch, last.gain, last.ts, last.data, out.chain, out.gain, out.data,
                        out.raw};

`ifndef SYNTHESIS
  // Epoch order per channel: once a sample of the new epoch has left, no older one follows
  logic [NUM_CH-1:0] new_seen_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      new_seen_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (take && in_ch_r == CH_W'(c)) begin
          new_seen_r[c] <= 1'b0;
        end else if (o_smp_valid && o_smp.ch == CH_W'(c) && o_smp.epoch == epoch_r[c]) begin
          new_seen_r[c] <= 1'b1;
        end
      end
    end
  end

  initial begin
    assert (PASS_LAT == ZOOM_PASS_LAT)
    else $error("hth_zoom: pass-through latency %0d, package says %0d", PASS_LAT, ZOOM_PASS_LAT);
    for (int k = 0; k <= LOG2D_MAX; k++) begin
      assert (ZOOM_PASS_LAT + ZOOM_CHAIN_LAT[k] == chain_latency(k))
      else
        $error(
            "hth_zoom: chain latency at k %0d is %0d, package says %0d",
            k,
            chain_latency(
                k
            ),
            ZOOM_PASS_LAT + ZOOM_CHAIN_LAT[k]
        );
    end
    assert (ZOOM_CHAIN_LAT_TOP == ZOOM_CHAIN_LAT[LOG2D_MAX])
    else $error("hth_zoom: ZOOM_CHAIN_LAT_TOP is not the largest chain latency");
  end

  a_tready_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_s_tready)
  else $error("hth_zoom: TREADY high in reset");
  a_restart_enabled :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n) take |-> in_en)
  else $error("hth_zoom: restart of a disabled channel");
  a_epoch_order :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
    o_smp_valid && o_smp.epoch != epoch_r[o_smp.ch] |-> !new_seen_r[o_smp.ch])
  else $error("hth_zoom: old-epoch sample of channel %0d after a new-epoch one", o_smp.ch);
  a_mix_aligned :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
    mix_wr_valid |-> mix_valid && mix_tag == lane_end.ch)
  else $error("hth_zoom: mixer output out of step with its lane");
  a_early_aligned :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
    eres_valid |-> ecore_valid && ecore_tag == eres_ch)
  else $error("hth_zoom: early core output out of step with its job");
  a_final_aligned :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
    fres_valid |-> fcore_valid && fcore_tag == fres_ch)
  else $error("hth_zoom: final core output out of step with its job");
  a_gain_aligned :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
    o_smp_valid && out.zoomed |-> gain_valid && gain_tag == out.ch)
  else $error("hth_zoom: gain output out of step with its sample");
  a_port_sample :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
    o_smp_valid |-> o_smp.data == (out.zoomed ? gain_sample : out.raw))
  else $error("hth_zoom: port register holds another sample than the gain stage");
  a_port_sat :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
    o_sat == ((o_smp_valid && out.zoomed && gain_sat) ? NUM_CH'(1) << out.ch : '0))
  else $error("hth_zoom: saturation mask %0h out of step with its sample", o_sat);
  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n) !(dir_valid && mix_wr_valid))
  else $error("hth_zoom: lane end both written and passed");
`endif

endmodule
