// Event bits and counters

module hth_regs_evt
  import hth_pkg::*;
  import hth_regs_pkg::*;
(
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    input  ch_evt_t   [NUM_CH-1:0]                              i_intake_evt,
    input  ch_evt_t   [NUM_CH-1:0]                              i_sched_evt,
    input  ch_evt_t   [NUM_CH-1:0]                              i_trig_evt,
    input  ch_evt_t   [NUM_CH-1:0]                              i_dma_evt,
    input  ch_evt_t   [NUM_CH-1:0]                              i_fstore_evt,
    input  hist_evt_t [NUM_CH-1:0]                              i_persist_evt,
    input  hist_evt_t [NUM_CH-1:0]                              i_dma_hist_evt,
    input  logic      [NUM_CH-1:0]                              i_zoom_sat,
    input  logic      [NUM_CH-1:0][  EVT_W-1:0]                 i_local_set,
    input  logic      [NUM_CH-1:0][  EVT_W-1:0]                 i_clear_evt,
    input  logic      [NUM_CH-1:0]                              i_clear_cnt,
    output logic      [NUM_CH-1:0][  EVT_W-1:0]                 o_events,
    output logic      [NUM_CH-1:0][NUM_CNT-1:0][APB_DATA_W-1:0] o_counters
);

  localparam int unsigned INC_W = 5;

  localparam int unsigned NUM_UNITS = 5;
  localparam int unsigned NUM_HIST_UNITS = 2;

  ch_evt_t   [NUM_CH-1:0][     NUM_UNITS-1:0]                 unit_evt;
  hist_evt_t [NUM_CH-1:0][NUM_HIST_UNITS-1:0]                 hist_evt;
  logic      [NUM_CH-1:0][       NUM_CNT-1:0][     INC_W-1:0] inc_nxt;
  logic      [NUM_CH-1:0][       NUM_CNT-1:0][     INC_W-1:0] inc_r;
  logic      [NUM_CH-1:0][         EVT_W-1:0]                 set_nxt;
  logic      [NUM_CH-1:0][         EVT_W-1:0]                 set_r;
  logic      [NUM_CH-1:0][         EVT_W-1:0]                 events_r;
  logic      [NUM_CH-1:0][       NUM_CNT-1:0][APB_DATA_W-1:0] counters_r;

  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      unit_evt[ch][0] = i_intake_evt[ch];
      unit_evt[ch][1] = i_sched_evt[ch];
      unit_evt[ch][2] = i_trig_evt[ch];
      unit_evt[ch][3] = i_dma_evt[ch];
      unit_evt[ch][4] = i_fstore_evt[ch];
      hist_evt[ch][0] = i_persist_evt[ch];
      hist_evt[ch][1] = i_dma_hist_evt[ch];
    end
  end

  // Add up the events of all units in this cycle
  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      inc_nxt[ch] = '0;
      set_nxt[ch] = '0;
      for (int unsigned u = 0; u < NUM_UNITS; u++) begin
        inc_nxt[ch][CNT_DISCARDS] += INC_W'(unit_evt[ch][u].discard);
        inc_nxt[ch][CNT_SAMPLE_DROPS] += INC_W'(unit_evt[ch][u].sample_drop);
        inc_nxt[ch][CNT_FRAME_DROPS] += INC_W'(unit_evt[ch][u].frame_drop);
        inc_nxt[ch][CNT_RECORD_DROPS] += INC_W'(unit_evt[ch][u].record_drop);
        inc_nxt[ch][CNT_AXI_ERRORS] += INC_W'(unit_evt[ch][u].axi_err);
        inc_nxt[ch][CNT_RECORDS] += INC_W'(unit_evt[ch][u].record_done);
        inc_nxt[ch][CNT_TRIGGERS] += INC_W'(unit_evt[ch][u].trigger);
        inc_nxt[ch][CNT_FRAMES] += INC_W'(unit_evt[ch][u].frame_queued);
        inc_nxt[ch][CNT_CAPTURES] += INC_W'(unit_evt[ch][u].cap_done);
        inc_nxt[ch][CNT_CAP_SKIPS] += INC_W'(unit_evt[ch][u].cap_skipped);
        set_nxt[ch][EV_REC_DONE] |= unit_evt[ch][u].record_done;
        set_nxt[ch][EV_TRIGGER] |= unit_evt[ch][u].trigger;
        set_nxt[ch][EV_FRAME_DROP] |= (unit_evt[ch][u].frame_drop != '0);
        set_nxt[ch][EV_SAMPLE_DROP] |= unit_evt[ch][u].sample_drop;
        set_nxt[ch][EV_REC_DROP] |= unit_evt[ch][u].record_drop;
        set_nxt[ch][EV_CFG_ERR] |= unit_evt[ch][u].cfg_err;
        set_nxt[ch][EV_AXI_ERR] |= unit_evt[ch][u].axi_err;
        set_nxt[ch][EV_DISCARD] |= unit_evt[ch][u].discard;
        set_nxt[ch][EV_CAP_DONE] |= unit_evt[ch][u].cap_done;
        set_nxt[ch][EV_CAP_SKIPPED] |= unit_evt[ch][u].cap_skipped;
      end
      for (int unsigned u = 0; u < NUM_HIST_UNITS; u++) begin
        inc_nxt[ch][CNT_HIST_SKIPS] += INC_W'(hist_evt[ch][u].frame_skip);
        inc_nxt[ch][CNT_HIST_RECORDS] += INC_W'(hist_evt[ch][u].record_done);
        inc_nxt[ch][CNT_HIST_DROPS] += INC_W'(hist_evt[ch][u].record_drop);
        set_nxt[ch][EV_HIST_DONE] |= hist_evt[ch][u].record_done;
        set_nxt[ch][EV_HIST_DROP] |= hist_evt[ch][u].record_drop;
        set_nxt[ch][EV_HIST_SKIP] |= hist_evt[ch][u].frame_skip;
        set_nxt[ch][EV_HIST_FREE] |= hist_evt[ch][u].freed;
      end
      inc_nxt[ch][CNT_ZOOM_SATS] = INC_W'(i_zoom_sat[ch]);
      set_nxt[ch][EV_ZOOM_SAT]   = i_zoom_sat[ch];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inc_r      <= '0;
      set_r      <= '0;
      events_r   <= '0;
      counters_r <= '0;
    end else begin
      inc_r <= inc_nxt;
      set_r <= set_nxt;
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        // Let a set win over a clear in the same cycle
        events_r[ch] <= (events_r[ch] & ~i_clear_evt[ch]) | set_r[ch] | i_local_set[ch];
        for (int unsigned k = 0; k < NUM_CNT; k++) begin
          if (i_clear_cnt[ch]) begin
            counters_r[ch][k] <= '0;
          end else begin
            counters_r[ch][k] <= counters_r[ch][k] + APB_DATA_W'(inc_r[ch][k]);
          end
        end
      end
    end
  end

  assign o_events   = events_r;
  assign o_counters = counters_r;

`ifndef SYNTHESIS
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_check
    a_set_wins :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (set_r[ch] | i_local_set[ch]) != '0 |=> (events_r[ch] & $past(
        set_r[ch] | i_local_set[ch]
    )) == $past(
        set_r[ch] | i_local_set[ch]
    ))
    else $error("hth_regs_evt: event of channel %0d lost to a clear", ch);
  end
`endif

endmodule
