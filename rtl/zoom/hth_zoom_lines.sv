// Zoom delay lines

module hth_zoom_lines
  import hth_pkg::*;
  import hth_zoom_tables_pkg::*;
  import hth_zoom_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_CH-1:0][LOG2D_W-1:0] i_log2d,
    input logic [NUM_CH-1:0]              i_epoch,
    input logic [NUM_CH-1:0]              i_squash,

    input logic i_mix_valid,
    input lwr_t i_mix,
    input logic i_res_valid,
    input lwr_t i_res,

    output logic [1:0] o_due_valid,
    output job_t [1:0] o_due,

    output logic [1:0]              o_wr_valid,
    output logic [1:0][   CH_W-1:0] o_wr_ch,
    output logic [1:0][STAGE_W-1:0] o_wr_stage,

    input  logic                i_erd_valid,
    input  job_t                i_erd,
    output zline_t [M_TAPS-1:0] o_etaps,

    input  logic                i_frd_valid,
    input  job_t                i_frd,
    output zline_t [L_TAPS-1:0] o_ftaps
);

  localparam int unsigned SIDX_W = $clog2(NUM_CH * S_LINES);

  function automatic logic s_ok(input logic [SIDX_W-1:0] sidx);
    return 32'(sidx) < NUM_CH * S_LINES;
  endfunction

  // Line storage, newest sample first
  zline_t [ S_LEN-1:0] sline_r [NUM_CH*S_LINES];
  zline_t [ M_LEN-1:0] mline_r [        NUM_CH];
  zline_t [ L_LEN-1:0] lline_r [        NUM_CH];

  // Counts per line: writes, fill of the current set, parity of that fill
  logic   [WCNT_W-1:0] swcnt_r [NUM_CH*S_LINES];
  logic   [FILL_W-1:0] sfill_r [NUM_CH*S_LINES];
  logic                spar_r  [NUM_CH*S_LINES];
  logic   [WCNT_W-1:0] mwcnt_r [        NUM_CH];
  logic   [FILL_W-1:0] mfill_r [        NUM_CH];
  logic                mpar_r  [        NUM_CH];
  logic   [WCNT_W-1:0] lwcnt_r [        NUM_CH];
  logic   [FILL_W-1:0] lfill_r [        NUM_CH];
  logic                lpar_r  [        NUM_CH];

  // Target of each write port
  logic   [       1:0] wr_ok;
  lwr_t   [       1:0] wr;
  role_e  [       1:0] wr_role;
  logic   [SIDX_W-1:0] wr_sidx [             2];

  always_comb begin
    wr_ok[0] = i_mix_valid && !i_squash[i_mix.ch] && i_mix.epoch == i_epoch[i_mix.ch];
    wr[0]    = i_mix;
    wr_ok[1] = i_res_valid && !i_squash[i_res.ch] && i_res.epoch == i_epoch[i_res.ch];
    wr[1]    = i_res;
    wr[1].stage = i_res.stage + 1'b1;
    for (int p = 0; p < 2; p++) begin
      wr_role[p] = role_of(wr[p].stage, i_log2d[wr[p].ch]);
      wr_sidx[p] = SIDX_W'(32'(wr[p].ch) * S_LINES + 32'(wr[p].stage) - 1);
    end
  end

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      o_wr_valid[p] = wr_ok[p];
      o_wr_ch[p]    = wr[p].ch;
      o_wr_stage[p] = wr[p].stage;
    end
  end

  // Shift the written lines
  for (genvar n = 0; n < NUM_CH * S_LINES; n++) begin : g_sline
    always_ff @(posedge i_clk) begin
      for (int p = 0; p < 2; p++) begin
        if (wr_ok[p] && wr_role[p] == ROLE_S && wr_sidx[p] == SIDX_W'(n)) begin
          sline_r[n] <= {sline_r[n][S_LEN-2:0], wr[p].data};
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ml
    always_ff @(posedge i_clk) begin
      for (int p = 0; p < 2; p++) begin
        if (wr_ok[p] && wr[p].ch == CH_W'(c) && wr_role[p] == ROLE_M) begin
          mline_r[c] <= {mline_r[c][M_LEN-2:0], wr[p].data};
        end
        if (wr_ok[p] && wr[p].ch == CH_W'(c) && wr_role[p] == ROLE_L) begin
          lline_r[c] <= {lline_r[c][L_LEN-2:0], wr[p].data};
        end
      end
    end
  end

  // Count writes and raise due outputs
  function automatic logic [FILL_W-1:0] fill_up(input logic [FILL_W-1:0] fill,
                                                input int unsigned taps);
    return (32'(fill) >= taps) ? fill : fill + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_CH * S_LINES; n++) begin
        swcnt_r[n] <= '0;
        sfill_r[n] <= '0;
        spar_r[n]  <= 1'b0;
      end
      for (int c = 0; c < NUM_CH; c++) begin
        mwcnt_r[c] <= '0;
        mfill_r[c] <= '0;
        mpar_r[c]  <= 1'b0;
        lwcnt_r[c] <= '0;
        lfill_r[c] <= '0;
        lpar_r[c]  <= 1'b0;
      end
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (wr_ok[p]) begin
          case (wr_role[p])
            ROLE_S: begin
              for (int n = 0; n < NUM_CH * S_LINES; n++) begin
                if (wr_sidx[p] == SIDX_W'(n)) begin
                  swcnt_r[n] <= swcnt_r[n] + 1'b1;
                  sfill_r[n] <= fill_up(sfill_r[n], S_TAPS);
                  spar_r[n]  <= !spar_r[n];
                end
              end
            end
            ROLE_M: begin
              mwcnt_r[wr[p].ch] <= mwcnt_r[wr[p].ch] + 1'b1;
              mfill_r[wr[p].ch] <= fill_up(mfill_r[wr[p].ch], M_TAPS);
              mpar_r[wr[p].ch]  <= !mpar_r[wr[p].ch];
            end
            default: begin
              lwcnt_r[wr[p].ch] <= lwcnt_r[wr[p].ch] + 1'b1;
              lfill_r[wr[p].ch] <= fill_up(lfill_r[wr[p].ch], L_TAPS);
              lpar_r[wr[p].ch]  <= !lpar_r[wr[p].ch];
            end
          endcase
        end
      end
      // Empty every line of a restarted or disabled channel
      for (int c = 0; c < NUM_CH; c++) begin
        if (i_squash[c]) begin
          for (int s = 0; s < S_LINES; s++) begin
            sfill_r[c*S_LINES+s] <= '0;
            spar_r[c*S_LINES+s]  <= 1'b0;
          end
          mfill_r[c] <= '0;
          mpar_r[c]  <= 1'b0;
          lfill_r[c] <= '0;
          lpar_r[c]  <= 1'b0;
        end
      end
    end
  end

  // An output is due on the line's L-th sample of the set and every second one after
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      logic        [FILL_W-1:0] fill;
      logic                     par;
      logic        [WCNT_W-1:0] wcnt;
      int unsigned              taps;
      case (wr_role[p])
        ROLE_S: begin
          fill = s_ok(wr_sidx[p]) ? sfill_r[wr_sidx[p]] : '0;
          par  = s_ok(wr_sidx[p]) ? spar_r[wr_sidx[p]] : 1'b0;
          wcnt = s_ok(wr_sidx[p]) ? swcnt_r[wr_sidx[p]] : '0;
          taps = S_TAPS;
        end
        ROLE_M: begin
          fill = mfill_r[wr[p].ch];
          par  = mpar_r[wr[p].ch];
          wcnt = mwcnt_r[wr[p].ch];
          taps = M_TAPS;
        end
        default: begin
          fill = lfill_r[wr[p].ch];
          par  = lpar_r[wr[p].ch];
          wcnt = lwcnt_r[wr[p].ch];
          taps = L_TAPS;
        end
      endcase
      o_due_valid[p] = wr_ok[p] && 32'(fill) + 1 >= taps && !par;
      o_due[p] = '{
          ch: wr[p].ch,
          stage: wr[p].stage,
          wcnt: wcnt + 1'b1,
          epoch: wr[p].epoch,
          ts: wr[p].ts
      };
    end
  end

  // Early read: snapshot of the line, then the taps at the offset of the writes since due
  zline_t [ M_LEN-1:0] esnap_r;
  logic   [WCNT_W-1:0] eoff_r;
  logic                eshort_r;
  zline_t [M_TAPS-1:0] etaps_r;
  role_e               erd_role;
  logic   [SIDX_W-1:0] erd_sidx;

  assign erd_role = role_of(i_erd.stage, i_log2d[i_erd.ch]);
  assign erd_sidx = SIDX_W'(32'(i_erd.ch) * S_LINES + 32'(i_erd.stage) - 1);

  zline_t [ M_LEN-1:0] esel;
  logic   [WCNT_W-1:0] ewcnt;

  always_comb begin
    esel = '0;
    if (erd_role == ROLE_M) begin
      esel  = mline_r[i_erd.ch];
      ewcnt = mwcnt_r[i_erd.ch];
    end else begin
      esel[S_LEN-1:0] = s_ok(erd_sidx) ? sline_r[erd_sidx] : '0;
      ewcnt           = s_ok(erd_sidx) ? swcnt_r[erd_sidx] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_erd_valid) begin
      esnap_r  <= esel;
      eoff_r   <= ewcnt - i_erd.wcnt;
      eshort_r <= erd_role != ROLE_M;
    end
  end

  // Limit the offset to the slack, which the assertions below check, so that no read
  // passes the end of the snapshot
  logic [WCNT_W-1:0] eoff_lim;

  assign eoff_lim = (32'(eoff_r) > M_SLACK) ? WCNT_W'(M_SLACK) : eoff_r;

  // Taps oldest first with the newest in the last entry; H_S leaves the first entries unused
  always_ff @(posedge i_clk) begin
    for (int t = 0; t < M_TAPS; t++) begin
      etaps_r[t] <= '0;
      if (!eshort_r || t >= M_TAPS - S_TAPS) begin
        for (int o = 0; o <= M_SLACK; o++) begin
          if (eoff_lim == WCNT_W'(o)) etaps_r[t] <= esnap_r[M_TAPS-1-t+o];
        end
      end
    end
  end

  assign o_etaps = etaps_r;

  // Final read
  zline_t [ L_LEN-1:0] fsnap_r;
  logic   [WCNT_W-1:0] foff_r;
  zline_t [L_TAPS-1:0] ftaps_r;

  always_ff @(posedge i_clk) begin
    if (i_frd_valid) begin
      fsnap_r <= lline_r[i_frd.ch];
      foff_r  <= lwcnt_r[i_frd.ch] - i_frd.wcnt;
    end
  end

  logic [WCNT_W-1:0] foff_lim;

  assign foff_lim = (32'(foff_r) > L_SLACK) ? WCNT_W'(L_SLACK) : foff_r;

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < L_TAPS; t++) begin
      ftaps_r[t] <= '0;
      for (int o = 0; o <= L_SLACK; o++) begin
        if (foff_lim == WCNT_W'(o)) ftaps_r[t] <= fsnap_r[L_TAPS-1-t+o];
      end
    end
  end

  assign o_ftaps = ftaps_r;

  logic job_unused;
  assign job_unused = ^{i_erd.epoch, i_erd.ts, i_frd.epoch, i_frd.ts};

`ifndef SYNTHESIS
  logic erd_valid_r;
  logic frd_valid_r;
  logic eshort_chk_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      erd_valid_r <= 1'b0;
      frd_valid_r <= 1'b0;
    end else begin
      erd_valid_r <= i_erd_valid;
      frd_valid_r <= i_frd_valid;
    end
  end

  assign eshort_chk_r = eshort_r;

  a_two_writes_one_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_ok[0] && wr_ok[1] |-> wr[0].ch != wr[1].ch || wr_role[0] != wr_role[1] ||
      (wr_role[0] == ROLE_S && wr_sidx[0] != wr_sidx[1]))
  else $error("hth_zoom_lines: two writes to one line in a clock");
  a_stage_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_ok[1] |-> wr[1].stage >= 2 && 32'(wr[1].stage) <= 32'(i_log2d[wr[1].ch]))
  else $error("hth_zoom_lines: stage output written past the last stage");
  a_mix_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_ok[0] |-> wr[0].stage == 1 && i_log2d[wr[0].ch] != '0)
  else $error("hth_zoom_lines: mixed sample not for stage 1 of a chain");
  a_early_slack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    erd_valid_r |-> 32'(eoff_r) <= (eshort_chk_r ? S_SLACK : M_SLACK))
  else $error("hth_zoom_lines: early line overwrote a tap of a due output (offset %0d)", eoff_r);
  a_final_slack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frd_valid_r |-> 32'(foff_r) <= L_SLACK)
  else $error("hth_zoom_lines: final line overwrote a tap of a due output (offset %0d)", foff_r);
  a_early_role :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_erd_valid |-> erd_role != ROLE_L)
  else $error("hth_zoom_lines: early read of a final line");
  a_final_role :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_frd_valid |-> role_of(
      i_frd.stage, i_log2d[i_frd.ch]
  ) == ROLE_L)
  else $error("hth_zoom_lines: final read of an early line");
`endif

endmodule
