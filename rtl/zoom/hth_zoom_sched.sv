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

    input logic [1:0]              i_wr_valid,
    input logic [1:0][   CH_W-1:0] i_wr_ch,
    input logic [1:0][STAGE_W-1:0] i_wr_stage,

    output logic o_eiss_valid,
    output job_t o_eiss,
    output logic o_fiss_valid,
    output job_t o_fiss
);

  localparam int unsigned KEY_W = DL_W + 1 + STAGE_W;
  localparam int unsigned REM_W = $clog2(L_SLACK + 1);

  logic [$clog2(EPOOL+1)-1:0] ecount;
  logic [$clog2(FPOOL+1)-1:0] fcount;

  // Route each due output to its datapath's pool, with its deadline
  logic [1:0] to_final;
  logic [1:0] to_early;
  logic signed [DL_W:0] due_tl[2];
  logic [REM_W-1:0] due_rem[2];

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      role_e role;
      role = role_of(i_due[p].stage, i_log2d[i_due[p].ch]);
      to_final[p] = i_due_valid[p] && role == ROLE_L;
      to_early[p] = i_due_valid[p] && role != ROLE_L;
      due_tl[p] = $signed((DL_W + 1)'(rel_deadline(i_due[p].stage, role == ROLE_L))) - 1;
      due_rem[p] = REM_W'(slack_of(role));
    end
  end

  // Early pool
  logic        [        EPOOL-1:0]            evalid_r;
  job_t        [        EPOOL-1:0]            ejob_r;
  logic signed [           DL_W:0]            etl_r    [EPOOL];
  logic        [        REM_W-1:0]            erem_r   [EPOOL];
  logic                                       esel_any;
  logic        [$clog2(EPOOL)-1:0]            esel;

  logic        [        EPOOL-1:0]            eready;
  logic        [        EPOOL-1:0][KEY_W-1:0] ekey;

  assign eready = evalid_r & ~squashed(ejob_r, i_squash);


  hth_zoom_edf #(
      .ENTRIES(EPOOL),
      .KEY_W  (KEY_W)
  ) u_eedf (
      .i_valid(eready),
      .i_key  (ekey),
      .o_any  (esel_any),
      .o_index(esel)
  );

  // Final pool, one issue every second clock
  logic        [        FPOOL-1:0]            fvalid_r;
  job_t        [        FPOOL-1:0]            fjob_r;
  logic signed [           DL_W:0]            ftl_r    [FPOOL];
  logic        [        REM_W-1:0]            frem_r   [FPOOL];
  logic                                       fsel_any;
  logic        [$clog2(FPOOL)-1:0]            fsel;
  logic                                       fgap_r;

  logic        [        FPOOL-1:0]            fready;
  logic        [        FPOOL-1:0][KEY_W-1:0] fkey;

  assign fready = fvalid_r & ~fsquashed(fjob_r, i_squash);


  hth_zoom_edf #(
      .ENTRIES(FPOOL),
      .KEY_W  (KEY_W)
  ) u_fedf (
      .i_valid(fready),
      .i_key  (fkey),
      .o_any  (fsel_any),
      .o_index(fsel)
  );

  function automatic logic [EPOOL-1:0] squashed(input job_t [EPOOL-1:0] jobs,
                                                input logic [NUM_CH-1:0] squash);
    for (int e = 0; e < EPOOL; e++) squashed[e] = squash[jobs[e].ch];
  endfunction

  function automatic logic [FPOOL-1:0] fsquashed(input job_t [FPOOL-1:0] jobs,
                                                 input logic [NUM_CH-1:0] squash);
    for (int e = 0; e < FPOOL; e++) fsquashed[e] = squash[jobs[e].ch];
  endfunction

  // Sort key: clocks left to the earlier of two deadlines, then the stage. The line deadline
  // assumes a write in every clock from now on, so a job whose line can take rem more samples
  // must be chosen within rem - 1 clocks. The latency deadline keeps a job whose line is no
  // longer fed from waiting behind busier lines without end. Keys are registered, so that the
  // choice starts from flip-flops.
  function automatic logic [KEY_W-1:0] key_of(input logic [REM_W-1:0] rem,
                                              input logic signed [DL_W:0] time_left,
                                              input logic [STAGE_W-1:0] stage);
    logic signed [DL_W:0] by_line;
    logic signed [DL_W:0] left;
    by_line = $signed((DL_W + 1)'(rem)) - 1;
    left    = (by_line < time_left) ? by_line : time_left;
    return {~left[DL_W], left[DL_W-1:0], stage};
  endfunction

  function automatic logic signed [DL_W:0] count_down(input logic signed [DL_W:0] time_left);
    return (time_left == $signed({1'b1, DL_W'(0)})) ? time_left : time_left - 1;
  endfunction

  // Writes to the line of a pooled job
  function automatic logic [1:0] line_hits(input logic [CH_W-1:0] ch,
                                           input logic [STAGE_W-1:0] stage);
    for (int p = 0; p < 2; p++) begin
      line_hits[p] = i_wr_valid[p] && i_wr_ch[p] == ch && i_wr_stage[p] == stage;
    end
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

  // Pool entries: the passing clock and writes to their lines bring the deadlines nearer
  job_t        [EPOOL-1:0] ejob_nxt;
  logic        [REM_W-1:0] erem_nxt [EPOOL];
  logic signed [   DL_W:0] etl_nxt  [EPOOL];
  job_t        [FPOOL-1:0] fjob_nxt;
  logic        [REM_W-1:0] frem_nxt [FPOOL];
  logic signed [   DL_W:0] ftl_nxt  [FPOOL];

  always_comb begin
    ejob_nxt = ejob_r;
    fjob_nxt = fjob_r;
    for (int e = 0; e < EPOOL; e++) begin
      erem_nxt[e] = erem_r[e];
      if (line_hits(ejob_r[e].ch, ejob_r[e].stage) != '0 && erem_r[e] != '0)
        erem_nxt[e] = erem_r[e] - 1'b1;
      etl_nxt[e] = count_down(etl_r[e]);
    end
    for (int e = 0; e < FPOOL; e++) begin
      frem_nxt[e] = frem_r[e];
      if (line_hits(fjob_r[e].ch, fjob_r[e].stage) != '0 && frem_r[e] != '0)
        frem_nxt[e] = frem_r[e] - 1'b1;
      ftl_nxt[e] = count_down(ftl_r[e]);
    end
    for (int p = 0; p < 2; p++) begin
      if (to_early[p]) begin
        ejob_nxt[efree[p==1&&to_early[0]]] = i_due[p];
        erem_nxt[efree[p==1&&to_early[0]]] = due_rem[p];
        etl_nxt[efree[p==1&&to_early[0]]]  = due_tl[p];
      end
      if (to_final[p]) begin
        fjob_nxt[ffree[p==1&&to_final[0]]] = i_due[p];
        frem_nxt[ffree[p==1&&to_final[0]]] = due_rem[p];
        ftl_nxt[ffree[p==1&&to_final[0]]]  = due_tl[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    ejob_r <= ejob_nxt;
    fjob_r <= fjob_nxt;
    for (int e = 0; e < EPOOL; e++) begin
      erem_r[e] <= erem_nxt[e];
      etl_r[e]  <= etl_nxt[e];
      ekey[e]   <= key_of(erem_nxt[e], etl_nxt[e], ejob_nxt[e].stage);
    end
    for (int e = 0; e < FPOOL; e++) begin
      frem_r[e] <= frem_nxt[e];
      ftl_r[e]  <= ftl_nxt[e];
      fkey[e]   <= key_of(frem_nxt[e], ftl_nxt[e], fjob_nxt[e].stage);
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
    o_eiss <= (32'(esel) < EPOOL) ? ejob_r[esel] : '0;
    o_fiss <= fjob_r[fsel];
  end

  always_comb begin
    ecount = '0;
    fcount = '0;
    for (int e = 0; e < EPOOL; e++) ecount += evalid_r[e];
    for (int e = 0; e < FPOOL; e++) fcount += fvalid_r[e];
  end

`ifndef SYNTHESIS
  // Write count of each line's last chosen job: a line's jobs must leave in order, two samples
  // apart, until its channel restarts
  localparam int unsigned LINES = NUM_CH * (LOG2D_MAX + 1);

  logic [LINES-1:0]             seen_r;
  logic [LINES-1:0][WCNT_W-1:0] last_r;
  logic                         eorder_ok;
  logic                         forder_ok;
  job_t                         ejob;
  job_t                         fjob;
  logic                         order_unused;

  assign ejob = ejob_r[esel];
  assign fjob = fjob_r[fsel];
  assign order_unused = ^{ejob.epoch, ejob.ts, fjob.epoch, fjob.ts};
  assign eorder_ok = !seen_r[32'(ejob.ch)*(LOG2D_MAX+1)+32'(ejob.stage)] ||
      ejob.wcnt == WCNT_W'(last_r[32'(ejob.ch)*(LOG2D_MAX+1)+32'(ejob.stage)] + 2);
  assign forder_ok = !seen_r[32'(fjob.ch)*(LOG2D_MAX+1)+32'(fjob.stage)] ||
      fjob.wcnt == WCNT_W'(last_r[32'(fjob.ch)*(LOG2D_MAX+1)+32'(fjob.stage)] + 2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= '0;
    end else begin
      if (esel_any) begin
        seen_r[32'(ejob.ch)*(LOG2D_MAX+1)+32'(ejob.stage)] <= 1'b1;
        last_r[32'(ejob.ch)*(LOG2D_MAX+1)+32'(ejob.stage)] <= ejob.wcnt;
      end
      if (fiss) begin
        seen_r[32'(fjob.ch)*(LOG2D_MAX+1)+32'(fjob.stage)] <= 1'b1;
        last_r[32'(fjob.ch)*(LOG2D_MAX+1)+32'(fjob.stage)] <= fjob.wcnt;
      end
      for (int c = 0; c < NUM_CH; c++) begin
        if (i_squash[c]) begin
          for (int j = 0; j <= LOG2D_MAX; j++) seen_r[c*(LOG2D_MAX+1)+j] <= 1'b0;
        end
      end
    end
  end

  // The chosen entry has the earliest deadline of the pool
  function automatic logic earliest_e(input logic [$clog2(EPOOL)-1:0] sel,
                                      input logic [EPOOL-1:0] ready,
                                      input logic [EPOOL-1:0][KEY_W-1:0] key);
    earliest_e = 1'b1;
    for (int e = 0; e < EPOOL; e++) begin
      if (ready[e] && key[e] < key[sel]) earliest_e = 1'b0;
    end
  endfunction

  function automatic logic earliest_f(input logic [$clog2(FPOOL)-1:0] sel,
                                      input logic [FPOOL-1:0] ready,
                                      input logic [FPOOL-1:0][KEY_W-1:0] key);
    earliest_f = 1'b1;
    for (int e = 0; e < FPOOL; e++) begin
      if (ready[e] && key[e] < key[sel]) earliest_f = 1'b0;
    end
  endfunction

  a_early_edf :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) esel_any |-> eready[esel] && earliest_e(
      esel, eready, ekey
  ))
  else $error("hth_zoom_sched: early job chosen ahead of an earlier deadline");
  a_final_edf :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fsel_any |-> fready[fsel] && earliest_f(
      fsel, fready, fkey
  ))
  else $error("hth_zoom_sched: final job chosen ahead of an earlier deadline");
  a_early_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) esel_any == (eready != '0))
  else $error("hth_zoom_sched: early pool holds a job but none is chosen");
  a_early_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) esel_any |-> eorder_ok)
  else
    $error("hth_zoom_sched: early jobs of channel %0d stage %0d out of order", ejob.ch, ejob.stage);
  a_final_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fiss |-> forder_ok)
  else $error("hth_zoom_sched: final jobs of channel %0d out of order", fjob.ch);


  a_early_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(ecount) + to_early[0] + to_early[1] <= EPOOL)
  else $error("hth_zoom_sched: early pool overflow");
  a_final_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(fcount) + to_final[0] + to_final[1] <= FPOOL)
  else $error("hth_zoom_sched: final pool overflow");
  a_early_deadline :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) esel_any |-> etl_r[esel] >= 0)
  else $error("hth_zoom_sched: early job chosen after its latency deadline");
  a_final_deadline :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fiss |-> ftl_r[fsel] >= 0)
  else $error("hth_zoom_sched: final job chosen after its latency deadline");
  a_early_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    esel_any |-> erem_r[esel] != '0 || line_hits(
      ejob_r[esel].ch, ejob_r[esel].stage
  ) == '0)
  else $error("hth_zoom_sched: early job chosen as its line overwrites its oldest tap");
  a_final_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fiss |-> frem_r[fsel] != '0 || line_hits(
      fjob_r[fsel].ch, fjob_r[fsel].stage
  ) == '0)
  else $error("hth_zoom_sched: final job chosen as its line overwrites its oldest tap");
  a_early_two_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid[0] && i_wr_valid[1] |-> i_wr_ch[0] != i_wr_ch[1] || i_wr_stage[0] != i_wr_stage[1])
  else $error("hth_zoom_sched: two writes to one line in a clock");
  a_final_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fiss_valid |=> !o_fiss_valid)
  else $error("hth_zoom_sched: final datapath issued in two clocks in a row");
`endif

endmodule
