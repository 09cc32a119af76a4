// Zoom chain counting and bounds checker for simulation

module hth_zoom_sva
  import hth_pkg::*;
  import hth_zoom_pkg::*;
(
    input logic                                  i_clk,
    input logic                                  rst_n,
    input logic      [  NUM_CH-1:0]              squash,
    input zoom_cfg_t [  NUM_CH-1:0]              set_r,
    input logic                                  in_valid_r,
    input route_e                                in_route,
    input logic      [    CH_W-1:0]              in_ch_r,
    input logic      [ MIX_LAT-1:0]              lane_valid_r,
    input lane_t     [ MIX_LAT-1:0]              lane_r,
    input logic      [         1:0]              wr_valid,
    input logic      [         1:0][   CH_W-1:0] wr_ch,
    input logic      [         1:0][STAGE_W-1:0] wr_stage,
    input logic      [         1:0]              due_valid,
    input job_t      [         1:0]              due,
    input logic                                  eiss_valid,
    input job_t                                  eiss,
    input logic                                  fiss_valid,
    input job_t                                  fiss,
    input logic                                  eres_valid,
    input logic      [    CH_W-1:0]              eres_ch,
    input job_t                                  eres_job,
    input logic                                  fres_valid,
    input logic      [    CH_W-1:0]              fres_ch,
    input job_t                                  fres_job,
    input logic                                  mrg_valid,
    input mitem_t                                mrg,
    input logic      [GAIN_LAT-1:0]              out_valid_r,
    input mitem_t    [GAIN_LAT-1:0]              out_r,
    input logic                                  o_smp_valid,
    input mitem_t                                out
);

  localparam int unsigned STAGES = LOG2D_MAX + 1;

  function automatic int unsigned taps_of(input int unsigned stage, input int unsigned k);
    if (stage == k) return L_TAPS;
    if (stage + 1 == k) return M_TAPS;
    return S_TAPS;
  endfunction

  function automatic int due_count(input int n, input int unsigned taps);
    if (n < int'(taps)) return 0;
    return (n - int'(taps)) / 2 + 1;
  endfunction

  function automatic int stage_of(input job_t job);
    return int'(job.stage);
  endfunction

  // Events and pending items by channel and stage
  int in_lane[NUM_CH];
  int wr     [NUM_CH] [STAGES];
  int dues   [NUM_CH] [STAGES];
  int done   [NUM_CH] [STAGES];
  int held   [NUM_CH] [STAGES];
  int queued [NUM_CH];

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      in_lane[c] = 0;
      queued[c]  = 0;
      for (int j = 0; j < STAGES; j++) begin
        wr[c][j]   = 0;
        dues[c][j] = 0;
        done[c][j] = 0;
        held[c][j] = 0;
      end
    end

    // Chain samples in the mixer lane
    for (int s = 0; s < MIX_LAT; s++) begin
      if (lane_valid_r[s] && lane_r[s].route == ROUTE_CHAIN) in_lane[lane_r[s].ch]++;
    end

    // Line writes and due outputs
    for (int p = 0; p < 2; p++) begin
      if (wr_valid[p] && 32'(wr_stage[p]) < STAGES) wr[wr_ch[p]][wr_stage[p]]++;
      if (due_valid[p] && 32'(due[p].stage) < STAGES) dues[due[p].ch][due[p].stage]++;
    end

    // Results leaving the cores
    if (eres_valid && 32'(eres_job.stage) < STAGES) done[eres_ch][eres_job.stage]++;
    if (fres_valid && 32'(fres_job.stage) < STAGES) done[fres_ch][fres_job.stage]++;

    // Jobs in the pools, issue registers and the tracking beside the cores
    for (int e = 0; e < EPOOL; e++) begin
      if (u_sched.evalid_r[e] && 32'(u_sched.ejob_r[e].stage) < STAGES)
        held[u_sched.ejob_r[e].ch][u_sched.ejob_r[e].stage]++;
    end
    for (int e = 0; e < FPOOL; e++) begin
      if (u_sched.fvalid_r[e] && 32'(u_sched.fjob_r[e].stage) < STAGES)
        held[u_sched.fjob_r[e].ch][u_sched.fjob_r[e].stage]++;
    end
    if (eiss_valid && 32'(eiss.stage) < STAGES) held[eiss.ch][eiss.stage]++;
    if (fiss_valid && 32'(fiss.stage) < STAGES) held[fiss.ch][fiss.stage]++;
    for (int s = 0; s < 2; s++) begin
      if (u_etap.valid_r[s] && stage_of(u_etap.data_r[s]) < STAGES)
        held[u_etap.ch_r[s]][stage_of(u_etap.data_r[s])]++;
      if (u_ftap.valid_r[s] && stage_of(u_ftap.data_r[s]) < STAGES)
        held[u_ftap.ch_r[s]][stage_of(u_ftap.data_r[s])]++;
    end
    for (int s = 0; s < EARLY_LAT; s++) begin
      if (u_eres.valid_r[s] && stage_of(u_eres.data_r[s]) < STAGES)
        held[u_eres.ch_r[s]][stage_of(u_eres.data_r[s])]++;
    end
    for (int s = 0; s < FINAL_LAT; s++) begin
      if (u_fres.valid_r[s] && stage_of(u_fres.data_r[s]) < STAGES)
        held[u_fres.ch_r[s]][stage_of(u_fres.data_r[s])]++;
    end

    // Final outputs in the merge queue, the merge register and the gain stage
    for (int e = 0; e < MQ_DEPTH; e++) begin
      if (u_merge.live_r[e]) queued[u_merge.qch_r[e]]++;
    end
    if (mrg_valid && mrg.chain) queued[mrg.ch]++;
    for (int s = 0; s < GAIN_LAT; s++) begin
      if (out_valid_r[s] && out_r[s].chain) queued[out_r[s].ch]++;
    end
  end

  // Counts since each channel's last restart or drop; a restart's own sample is counted
  int taken_r[NUM_CH];
  int wr_r   [NUM_CH] [STAGES];
  int due_r  [NUM_CH] [STAGES];
  int done_r [NUM_CH] [STAGES];
  int left_r [NUM_CH];

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      logic in_chain;
      logic leave;
      in_chain = in_valid_r && in_route == ROUTE_CHAIN && 32'(in_ch_r) == c;
      leave = o_smp_valid && out.chain && 32'(out.ch) == c;
      if (!rst_n || squash[c]) begin
        taken_r[c] <= (rst_n && in_chain) ? 1 : 0;
        left_r[c]  <= 0;
        for (int j = 0; j < STAGES; j++) begin
          wr_r[c][j]   <= 0;
          due_r[c][j]  <= 0;
          done_r[c][j] <= 0;
        end
      end else begin
        taken_r[c] <= taken_r[c] + int'(in_chain);
        left_r[c]  <= left_r[c] + int'(leave);
        for (int j = 0; j < STAGES; j++) begin
          wr_r[c][j]   <= wr_r[c][j] + wr[c][j];
          due_r[c][j]  <= due_r[c][j] + dues[c][j];
          done_r[c][j] <= done_r[c][j] + done[c][j];
        end
      end
    end
  end

  // Line reads one clock after the choice
  logic erd_r;
  logic frd_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      erd_r <= 1'b0;
      frd_r <= 1'b0;
    end else begin
      erd_r <= eiss_valid;
      frd_r <= fiss_valid;
    end
  end

  // Per channel and stage: samples taken, line writes, due outputs, results, outputs
  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    a_sva_zoom_lane :
    assert property (@(posedge i_clk) disable iff (!rst_n)
        !squash[c] |-> taken_r[c] == wr_r[c][1] + in_lane[c])
    else
      $error(
          "hth_zoom_sva: channel %0d took %0d chain samples, wrote %0d, %0d in the lane",
          c,
          taken_r[c],
          wr_r[c][1],
          in_lane[c]
      );

    for (genvar j = 1; j < STAGES; j++) begin : g_stage
      a_sva_zoom_due :
      assert property (@(posedge i_clk) disable iff (!rst_n)
          !squash[c] && 32'(set_r[c].log2d) >= j |->
          due_r[c][j] == due_count(
          wr_r[c][j], taps_of(j, 32'(set_r[c].log2d))
      ))
      else
        $error(
            "hth_zoom_sva: channel %0d stage %0d raised %0d outputs from %0d writes",
            c,
            j,
            due_r[c][j],
            wr_r[c][j]
        );
      a_sva_zoom_jobs :
      assert property (@(posedge i_clk) disable iff (!rst_n)
          !squash[c] |-> due_r[c][j] == done_r[c][j] + held[c][j])
      else
        $error(
            "hth_zoom_sva: channel %0d stage %0d due %0d, done %0d, held %0d",
            c,
            j,
            due_r[c][j],
            done_r[c][j],
            held[c][j]
        );
      a_sva_zoom_idle :
      assert property (@(posedge i_clk) disable iff (!rst_n)
          !squash[c] && 32'(set_r[c].log2d) < j |-> wr_r[c][j] == 0)
      else $error("hth_zoom_sva: channel %0d stage %0d written past k", c, j);
      if (j + 1 < STAGES) begin : g_next
        a_sva_zoom_link :
        assert property (@(posedge i_clk) disable iff (!rst_n)
            !squash[c] && 32'(set_r[c].log2d) != j |-> wr_r[c][j+1] == done_r[c][j])
        else
          $error(
              "hth_zoom_sva: channel %0d stage %0d results %0d, next line took %0d",
              c,
              j,
              done_r[c][j],
              wr_r[c][j+1]
          );
      end
      a_sva_zoom_final :
      assert property (@(posedge i_clk) disable iff (!rst_n)
          !squash[c] && 32'(set_r[c].log2d) == j |-> done_r[c][j] == left_r[c] + queued[c])
      else
        $error(
            "hth_zoom_sva: channel %0d final results %0d, left %0d, queued %0d",
            c,
            done_r[c][j],
            left_r[c],
            queued[c]
        );
    end
  end

  // Bounds: pool room, merge queue, line offsets within the slack
  a_sva_zoom_epool :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      32'(u_sched.ecount) + u_sched.to_early[0] + u_sched.to_early[1] <= EPOOL)
  else $error("hth_zoom_sva: early pool overflow");
  a_sva_zoom_fpool :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      32'(u_sched.fcount) + u_sched.to_final[0] + u_sched.to_final[1] <= FPOOL)
  else $error("hth_zoom_sva: final pool overflow");
  a_sva_zoom_mqueue :
  assert property (@(posedge i_clk) disable iff (!rst_n) 32'(u_merge.count_r) <= MQ_BOUND)
  else $error("hth_zoom_sva: merge queue holds %0d", u_merge.count_r);
  a_sva_zoom_eslack :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      erd_r |-> 32'(u_lines.eoff_r) <= (u_lines.eshort_r ? S_SLACK : M_SLACK))
  else $error("hth_zoom_sva: early read at offset %0d", u_lines.eoff_r);
  a_sva_zoom_fslack :
  assert property (@(posedge i_clk) disable iff (!rst_n) frd_r |-> 32'(u_lines.foff_r) <= L_SLACK)
  else $error("hth_zoom_sva: final read at offset %0d", u_lines.foff_r);

endmodule

bind hth_zoom hth_zoom_sva u_zoom_sva (.*);
