// Zoom job order

module hth_zoom_sched
  import hth_pkg::*;
  import hth_zoom_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_CH-1:0][LOG2D_W-1:0] i_log2d,
    input logic [NUM_CH-1:0]              i_squash,

    input logic [1:0] i_due_valid,
    input job_t [1:0] i_due,

    output logic o_eiss_valid,
    output job_t o_eiss,
    output logic o_fiss_valid,
    output job_t o_fiss
);

  localparam int unsigned KEY_W = DL_W + STAGE_W;

  logic [$clog2(EPOOL+1)-1:0] ecount;
  logic [$clog2(FPOOL+1)-1:0] fcount;

  // Deadline clock
  logic [DL_W-1:0] now_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + 1'b1;
    end
  end

  // Route each due output to its datapath's pool, with its deadline
  logic [1:0] to_final;
  logic [1:0] to_early;
  logic [DL_W-1:0] due_dl[2];

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      role_e role;
      role = role_of(i_due[p].stage, i_log2d[i_due[p].ch]);
      to_final[p] = i_due_valid[p] && role == ROLE_L;
      to_early[p] = i_due_valid[p] && role != ROLE_L;
      due_dl[p] = now_r + rel_deadline(role, i_due[p].stage);
    end
  end

  // Early pool
  logic [        EPOOL-1:0] evalid_r;
  job_t [        EPOOL-1:0] ejob_r;
  logic [         DL_W-1:0] edl_r    [EPOOL];
  logic                     esel_any;
  logic [$clog2(EPOOL)-1:0] esel;

  hth_zoom_edf #(
      .ENTRIES(EPOOL),
      .KEY_W  (KEY_W)
  ) u_eedf (
      .i_valid(evalid_r & ~squashed(ejob_r)),
      .i_key  (keys(edl_r, ejob_r)),
      .o_any  (esel_any),
      .o_index(esel)
  );

  // Final pool, one issue every second clock
  logic [        FPOOL-1:0] fvalid_r;
  job_t [        FPOOL-1:0] fjob_r;
  logic [         DL_W-1:0] fdl_r    [FPOOL];
  logic                     fsel_any;
  logic [$clog2(FPOOL)-1:0] fsel;
  logic                     fgap_r;

  hth_zoom_edf #(
      .ENTRIES(FPOOL),
      .KEY_W  (KEY_W)
  ) u_fedf (
      .i_valid(fvalid_r & ~fsquashed(fjob_r)),
      .i_key  (fkeys(fdl_r, fjob_r)),
      .o_any  (fsel_any),
      .o_index(fsel)
  );

  function automatic logic [EPOOL-1:0] squashed(input job_t [EPOOL-1:0] jobs);
    for (int e = 0; e < EPOOL; e++) squashed[e] = i_squash[jobs[e].ch];
  endfunction

  function automatic logic [FPOOL-1:0] fsquashed(input job_t [FPOOL-1:0] jobs);
    for (int e = 0; e < FPOOL; e++) fsquashed[e] = i_squash[jobs[e].ch];
  endfunction

  // Sort key: time left to the deadline, then the stage
  function automatic logic [KEY_W-1:0] key_of(input logic [DL_W-1:0] dl,
                                              input logic [STAGE_W-1:0] stage);
    logic [DL_W-1:0] left;
    left = dl - now_r;
    return {~left[DL_W-1], left[DL_W-2:0], stage};
  endfunction

  function automatic logic [EPOOL-1:0][KEY_W-1:0] keys(input logic [DL_W-1:0] dl[EPOOL],
                                                       input job_t [EPOOL-1:0] jobs);
    for (int e = 0; e < EPOOL; e++) keys[e] = key_of(dl[e], jobs[e].stage);
  endfunction

  function automatic logic [FPOOL-1:0][KEY_W-1:0] fkeys(input logic [DL_W-1:0] dl[FPOOL],
                                                        input job_t [FPOOL-1:0] jobs);
    for (int e = 0; e < FPOOL; e++) fkeys[e] = key_of(dl[e], jobs[e].stage);
  endfunction

  // Free entries for up to two insertions
  function automatic logic [1:0][$clog2(EPOOL)-1:0] two_free_e(input logic [EPOOL-1:0] used);
    two_free_e = '0;
    for (int e = EPOOL - 1; e >= 0; e--) begin
      if (!used[e]) two_free_e[0] = $clog2(EPOOL)'(e);
    end
    for (int e = EPOOL - 1; e >= 0; e--) begin
      if (!used[e] && $clog2(EPOOL)'(e) != two_free_e[0]) two_free_e[1] = $clog2(EPOOL)'(e);
    end
  endfunction

  function automatic logic [1:0][$clog2(FPOOL)-1:0] two_free_f(input logic [FPOOL-1:0] used);
    two_free_f = '0;
    for (int e = FPOOL - 1; e >= 0; e--) begin
      if (!used[e]) two_free_f[0] = $clog2(FPOOL)'(e);
    end
    for (int e = FPOOL - 1; e >= 0; e--) begin
      if (!used[e] && $clog2(FPOOL)'(e) != two_free_f[0]) two_free_f[1] = $clog2(FPOOL)'(e);
    end
  endfunction

  logic [1:0][$clog2(EPOOL)-1:0] efree;
  logic [1:0][$clog2(FPOOL)-1:0] ffree;
  logic                          fiss;

  assign efree = two_free_e(evalid_r);
  assign ffree = two_free_f(fvalid_r);
  assign fiss  = fsel_any && !fgap_r;

  // Pools: insert, issue, squash
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evalid_r <= '0;
      fvalid_r <= '0;
      fgap_r   <= 1'b0;
    end else begin
      if (esel_any) evalid_r[esel] <= 1'b0;
      if (fiss) fvalid_r[fsel] <= 1'b0;
      fgap_r <= fiss;
      for (int e = 0; e < EPOOL; e++) begin
        if (i_squash[ejob_r[e].ch]) evalid_r[e] <= 1'b0;
      end
      for (int e = 0; e < FPOOL; e++) begin
        if (i_squash[fjob_r[e].ch]) fvalid_r[e] <= 1'b0;
      end
      if (to_early[0]) evalid_r[efree[0]] <= 1'b1;
      if (to_early[1]) evalid_r[efree[to_early[0]]] <= 1'b1;
      if (to_final[0]) fvalid_r[ffree[0]] <= 1'b1;
      if (to_final[1]) fvalid_r[ffree[to_final[0]]] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (to_early[0]) begin
      ejob_r[efree[0]] <= i_due[0];
      edl_r[efree[0]]  <= due_dl[0];
    end
    if (to_early[1]) begin
      ejob_r[efree[to_early[0]]] <= i_due[1];
      edl_r[efree[to_early[0]]]  <= due_dl[1];
    end
    if (to_final[0]) begin
      fjob_r[ffree[0]] <= i_due[0];
      fdl_r[ffree[0]]  <= due_dl[0];
    end
    if (to_final[1]) begin
      fjob_r[ffree[to_final[0]]] <= i_due[1];
      fdl_r[ffree[to_final[0]]]  <= due_dl[1];
    end
  end

  // Issue registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_eiss_valid <= 1'b0;
      o_fiss_valid <= 1'b0;
    end else begin
      o_eiss_valid <= esel_any;
      o_fiss_valid <= fiss;
    end
  end

  always_ff @(posedge i_clk) begin
    o_eiss <= ejob_r[esel];
    o_fiss <= fjob_r[fsel];
  end

  always_comb begin
    ecount = '0;
    fcount = '0;
    for (int e = 0; e < EPOOL; e++) ecount += evalid_r[e];
    for (int e = 0; e < FPOOL; e++) fcount += fvalid_r[e];
  end

`ifndef SYNTHESIS
  logic [DL_W-1:0] esel_left;
  logic [DL_W-1:0] fsel_left;

  assign esel_left = edl_r[esel] - now_r;
  assign fsel_left = fdl_r[fsel] - now_r;

  a_early_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(ecount) + to_early[0] + to_early[1] <= EPOOL)
  else $error("hth_zoom_sched: early pool overflow");
  a_final_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(fcount) + to_final[0] + to_final[1] <= FPOOL)
  else $error("hth_zoom_sched: final pool overflow");
  a_early_deadline :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) esel_any |-> !esel_left[DL_W-1])
  else $error("hth_zoom_sched: early job chosen after its deadline");
  a_final_deadline :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fiss |-> !fsel_left[DL_W-1])
  else $error("hth_zoom_sched: final job chosen after its deadline");
  a_final_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fiss_valid |=> !o_fiss_valid)
  else $error("hth_zoom_sched: final datapath issued in two clocks in a row");
`endif

endmodule
