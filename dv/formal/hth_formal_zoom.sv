// Zoom chain counting and bounds proof harness

module hth_formal_zoom
  import hth_pkg::*;
  import hth_zoom_pkg::*;
#(
    parameter int unsigned CHANNELS = 2,
    parameter int unsigned PROBES   = 1,
    parameter int unsigned KMAX     = 2
) (
    input logic                   i_clk,
    input logic                   i_s_tvalid,
    input logic      [      31:0] i_s_tdata,
    input logic      [  CH_W-1:0] i_s_tdest,
    input logic      [  TS_W-1:0] i_s_tuser,
    input logic      [NUM_CH-1:0] i_enable,
    input zoom_cfg_t [NUM_CH-1:0] i_zoom_cfg,
    input logic      [NUM_CH-1:0] i_restart
);

  localparam int unsigned CNT_W = 10;

  logic rst_n = 1'b0;

  always_ff @(posedge i_clk) rst_n <= 1'b1;

  // Arrivals: the first CHANNELS channels only, k up to KMAX
  always_comb begin
    assume (32'(i_s_tdest) < CHANNELS);
    for (int c = 0; c < NUM_CH; c++) begin
      assume (32'(i_zoom_cfg[c].log2d) <= KMAX);
      if (c >= CHANNELS) assume (!i_enable[c] && !i_restart[c]);
    end
  end

  logic               o_s_tready;
  logic               smp_valid;
  zsmp_t              smp;
  logic  [NUM_CH-1:0] sat;

  hth_zoom u_zoom (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_s_tvalid (i_s_tvalid),
      .o_s_tready (o_s_tready),
      .i_s_tdata  (i_s_tdata),
      .i_s_tdest  (i_s_tdest),
      .i_s_tuser  (i_s_tuser),
      .i_enable   (i_enable),
      .i_zoom_cfg (i_zoom_cfg),
      .i_restart  (i_restart),
      .o_smp_valid(smp_valid),
      .o_smp      (smp),
      .o_sat      (sat)
  );

  // Check from the end of the unit's own reset, which trails the harness's by two clocks
  logic zrst_n;

  assign zrst_n = rst_n && u_zoom.rst_n;

  // Taps of stage j in a chain of k stages
  function automatic int unsigned taps_of(input int unsigned stage, input int unsigned k);
    if (stage == k) return L_TAPS;
    if (stage + 1 == k) return M_TAPS;
    return S_TAPS;
  endfunction

  // Outputs due after n writes: on the L-th write and every second one after
  function automatic logic [CNT_W-1:0] due_count(input logic [CNT_W-1:0] n,
                                                 input int unsigned taps);
    if (32'(n) < taps) return '0;
    return CNT_W'((32'(n) - taps) / 2 + 1);
  endfunction

  function automatic int unsigned stage_of(input job_t job);
    return 32'(job.stage);
  endfunction

  // Events and pending items of each checked channel's current set
  logic [PROBES-1:0]                       squash;
  logic [PROBES-1:0][      3:0]            k;
  logic [PROBES-1:0]                       in_chain;
  logic [PROBES-1:0][CNT_W-1:0]            in_lane;
  logic [PROBES-1:0][   KMAX:1][      1:0] wr;
  logic [PROBES-1:0][   KMAX:1][      1:0] due;
  logic [PROBES-1:0][   KMAX:1]            done;
  logic [PROBES-1:0][   KMAX:1][CNT_W-1:0] held;
  logic [PROBES-1:0][CNT_W-1:0]            queued;
  logic [PROBES-1:0]                       out;

  always_comb begin
    for (int c = 0; c < PROBES; c++) begin
      squash[c] = u_zoom.squash[c];
      k[c] = u_zoom.set_r[c].log2d;
      in_chain[c] = u_zoom.in_valid_r && u_zoom.in_route == ROUTE_CHAIN && 32'(u_zoom.in_ch_r) == c;

      // Chain samples in the mixer lane
      in_lane[c] = '0;
      for (int s = 0; s < MIX_LAT; s++) begin
        in_lane[c] += CNT_W'(u_zoom.lane_valid_r[s] && u_zoom.lane_r[s].route == ROUTE_CHAIN &&
                         32'(u_zoom.lane_r[s].ch) == c);
      end

      for (int j = 1; j <= KMAX; j++) begin
        wr[c][j]  = '0;
        due[c][j] = '0;
        for (int p = 0; p < 2; p++) begin
          wr[c][j] += 2'(u_zoom.wr_valid[p] && 32'(u_zoom.wr_ch[p]) == c &&
                         32'(u_zoom.wr_stage[p]) == j);
          due[c][j] += 2'(u_zoom.due_valid[p] && 32'(u_zoom.due[p].ch) == c &&
                          32'(u_zoom.due[p].stage) == j);
        end

        // Results leaving either core
        done[c][j] = (u_zoom.eres_valid && 32'(u_zoom.eres_ch) == c &&
                      32'(u_zoom.eres_job.stage) == j) ||
            (u_zoom.fres_valid && 32'(u_zoom.fres_ch) == c && 32'(u_zoom.fres_job.stage) == j);

        // Jobs in the pools, issue registers and the tracking beside the cores
        held[c][j] = '0;
        for (int e = 0; e < EPOOL; e++) begin
          held[c][j] += CNT_W'(u_zoom.u_sched.evalid_r[e] &&
                               32'(u_zoom.u_sched.ejob_r[e].ch) == c &&
                               32'(u_zoom.u_sched.ejob_r[e].stage) == j);
        end
        for (int e = 0; e < FPOOL; e++) begin
          held[c][j] += CNT_W'(u_zoom.u_sched.fvalid_r[e] &&
                               32'(u_zoom.u_sched.fjob_r[e].ch) == c &&
                               32'(u_zoom.u_sched.fjob_r[e].stage) == j);
        end
        held[c][j] += CNT_W'(u_zoom.eiss_valid && 32'(u_zoom.eiss.ch) == c &&
                             32'(u_zoom.eiss.stage) == j);
        held[c][j] += CNT_W'(u_zoom.fiss_valid && 32'(u_zoom.fiss.ch) == c &&
                             32'(u_zoom.fiss.stage) == j);
        for (int s = 0; s < 2; s++) begin
          held[c][j] += CNT_W'(u_zoom.u_etap.valid_r[s] && 32'(u_zoom.u_etap.ch_r[s]) == c &&
                               stage_of(
              u_zoom.u_etap.data_r[s]
          ) == j);
          held[c][j] += CNT_W'(u_zoom.u_ftap.valid_r[s] && 32'(u_zoom.u_ftap.ch_r[s]) == c &&
                               stage_of(
              u_zoom.u_ftap.data_r[s]
          ) == j);
        end
        for (int s = 0; s < EARLY_LAT; s++) begin
          held[c][j] += CNT_W'(u_zoom.u_eres.valid_r[s] && 32'(u_zoom.u_eres.ch_r[s]) == c &&
                               stage_of(u_zoom.u_eres.data_r[s]) == j);
        end
        for (int s = 0; s < FINAL_LAT; s++) begin
          held[c][j] += CNT_W'(u_zoom.u_fres.valid_r[s] && 32'(u_zoom.u_fres.ch_r[s]) == c &&
                               stage_of(u_zoom.u_fres.data_r[s]) == j);
        end
      end

      // Final outputs in the merge queue, the merge register and the gain stage
      queued[c] = '0;
      for (int e = 0; e < MQ_DEPTH; e++) begin
        queued[c] += CNT_W'(u_zoom.u_merge.live_r[e] && 32'(u_zoom.u_merge.qch_r[e]) == c);
      end
      queued[c] += CNT_W'(u_zoom.mrg_valid && u_zoom.mrg.chain && 32'(u_zoom.mrg.ch) == c);
      for (int s = 0; s < GAIN_LAT; s++) begin
        queued[c] += CNT_W'(u_zoom.out_valid_r[s] && u_zoom.out_r[s].chain &&
                            32'(u_zoom.out_r[s].ch) == c);
      end
      out[c] = smp_valid && u_zoom.out.chain && 32'(smp.ch) == c;
    end
  end

  // Counts since the channel's last restart or drop; a restart's own sample is counted
  logic [PROBES-1:0][CNT_W-1:0]            taken_r;
  logic [PROBES-1:0][   KMAX:1][CNT_W-1:0] wr_r;
  logic [PROBES-1:0][   KMAX:1][CNT_W-1:0] due_r;
  logic [PROBES-1:0][   KMAX:1][CNT_W-1:0] done_r;
  logic [PROBES-1:0][CNT_W-1:0]            out_r;

  always_ff @(posedge i_clk) begin
    if (!zrst_n) begin
      taken_r <= '0;
      wr_r    <= '0;
      due_r   <= '0;
      done_r  <= '0;
      out_r   <= '0;
    end else begin
      for (int c = 0; c < PROBES; c++) begin
        if (squash[c]) begin
          taken_r[c] <= CNT_W'(in_chain[c]);
          wr_r[c]    <= '0;
          due_r[c]   <= '0;
          done_r[c]  <= '0;
          out_r[c]   <= '0;
        end else begin
          taken_r[c] <= taken_r[c] + CNT_W'(in_chain[c]);
          for (int j = 1; j <= KMAX; j++) begin
            wr_r[c][j]   <= wr_r[c][j] + CNT_W'(wr[c][j]);
            due_r[c][j]  <= due_r[c][j] + CNT_W'(due[c][j]);
            done_r[c][j] <= done_r[c][j] + CNT_W'(done[c][j]);
          end
          out_r[c] <= out_r[c] + CNT_W'(out[c]);
        end
      end
    end
  end

  // Line offsets at each read, one clock after the choice
  logic erd_r;
  logic frd_r;

  always_ff @(posedge i_clk) begin
    if (!zrst_n) begin
      erd_r <= 1'b0;
      frd_r <= 1'b0;
    end else begin
      erd_r <= u_zoom.eiss_valid;
      frd_r <= u_zoom.fiss_valid;
    end
  end

  // Per channel and stage: samples taken, line writes, due outputs, results
  for (genvar c = 0; c < PROBES; c++) begin : g_ch
    a_zoom_lane :
    assert property (@(posedge i_clk) !zrst_n || squash[c] ||
        taken_r[c] == wr_r[c][1] + CNT_W'(in_lane[c]));

    for (genvar j = 1; j <= KMAX; j++) begin : g_stage
      a_zoom_due :
      assert property (@(posedge i_clk) !zrst_n || squash[c] || 32'(k[c]) < j ||
          due_r[c][j] == due_count(
          wr_r[c][j], taps_of(j, 32'(k[c]))
      ));
      a_zoom_jobs :
      assert property (@(posedge i_clk) !zrst_n || squash[c] ||
          due_r[c][j] == done_r[c][j] + held[c][j]);
      a_zoom_idle :
      assert property (@(posedge i_clk) !zrst_n || squash[c] || 32'(k[c]) >= j || wr_r[c][j] == '0);
      if (j < KMAX) begin : g_next
        a_zoom_link :
        assert property (@(posedge i_clk) !zrst_n || squash[c] || 32'(k[c]) == j ||
            wr_r[c][j+1] == done_r[c][j]);
      end
      a_zoom_final :
      assert property (@(posedge i_clk) !zrst_n || squash[c] || 32'(k[c]) != j ||
          done_r[c][j] == out_r[c] + queued[c]);
    end

  end

  // Bounds: pool room, merge queue, line offsets within the slack
  a_zoom_epool :
  assert property (@(posedge i_clk) !zrst_n ||
      32'(u_zoom.u_sched.ecount) + u_zoom.u_sched.to_early[0] + u_zoom.u_sched.to_early[1] <=
      EPOOL);
  a_zoom_fpool :
  assert property (@(posedge i_clk) !zrst_n ||
      32'(u_zoom.u_sched.fcount) + u_zoom.u_sched.to_final[0] + u_zoom.u_sched.to_final[1] <=
      FPOOL);
  a_zoom_mqueue :
  assert property (@(posedge i_clk) !zrst_n || 32'(u_zoom.u_merge.count_r) <= MQ_BOUND);
  a_zoom_eslack :
  assert property (@(posedge i_clk) !zrst_n || !erd_r ||
      32'(u_zoom.u_lines.eoff_r) <= (u_zoom.u_lines.eshort_r ? S_SLACK : M_SLACK));
  a_zoom_fslack :
  assert property (@(posedge i_clk) !zrst_n || !frd_r || 32'(u_zoom.u_lines.foff_r) <= L_SLACK);

  // Situations: a restart with samples of the old set in flight, the other channel writing its
  // line after channel 0 has written, and a chain of KMAX stages taking samples
  cover property (@(posedge i_clk) zrst_n && squash[0] && (wr_r[0][1] != '0 || in_lane[0] != '0));
  cover property (@(posedge i_clk) zrst_n && wr_r[0][1] != '0 && u_zoom.wr_valid[0] &&
                  u_zoom.wr_ch[0] == CH_W'(CHANNELS - 1));
  cover property (@(posedge i_clk) zrst_n && 32'(k[0]) == KMAX && wr_r[0][1] > 1);

endmodule
