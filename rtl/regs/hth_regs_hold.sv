// Old sets still in flight after a commit

module hth_regs_hold
  import hth_pkg::*;
  import hth_regs_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic        [ NUM_CH-1:0]                 i_take,
    input  shadow_cfg_t [ NUM_CH-1:0]                 i_committed,
    input  shadow_cfg_t [ NUM_CH-1:0]                 i_shadow,
    input  zoom_cfg_t   [ NUM_CH-1:0]                 i_zoom_committed,
    input  zoom_cfg_t   [ NUM_CH-1:0]                 i_zoom_shadow,
    input  logic        [ NUM_CH-1:0]                 i_clear,
    input  logic                                      i_freeze,
    input  logic        [ NUM_CH-1:0][     SEQ_W-1:0] i_arm_seq,
    input  logic        [NUM_ENG-1:0]                 i_disp_valid,
    input  logic        [NUM_ENG-1:0]                 i_disp_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_desc_t [NUM_ENG-1:0]                 i_disp_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [ NUM_CH-1:0]                 o_hold,
    output shadow_cfg_t [ NUM_CH-1:0]                 o_old_cfg,
    output logic        [ NUM_CH-1:0][   LOG2N_W-1:0] o_old_nmin,
    output logic        [ NUM_CH-1:0][ADM_ZLAT_W-1:0] o_old_zoom_lat
);

  logic        [NUM_CH-1:0]                 hold_r;
  logic        [NUM_CH-1:0]                 seq_wait_r;
  logic        [NUM_CH-1:0]                 done_r;
  logic        [NUM_CH-1:0][     SEQ_W-1:0] first_seq_r;
  shadow_cfg_t [NUM_CH-1:0]                 old_r;
  logic        [NUM_CH-1:0][   LOG2N_W-1:0] old_nmin_r;
  logic        [NUM_CH-1:0]                 new_seen;
  logic        [NUM_CH-1:0]                 opens;
  logic        [NUM_CH-1:0][ADM_ZLAT_W-1:0] old_zoom_lat_r;
  logic        [NUM_CH-1:0][ADM_ZLAT_W-1:0] committed_zoom_lat;

  // A taken commit that changes an admission field or the zoom term opens an old set
  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      opens[ch] = i_take[ch] && (adm_change(i_shadow[ch], i_committed[ch]) ||
                                 zoom_adm_change(i_zoom_shadow[ch], i_zoom_committed[ch]));
      committed_zoom_lat[ch] = zoom_latency_of(i_zoom_committed[ch]);
    end
  end

  // Find a dispatched frame of the new set; frames of a channel leave in sequence order
  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      logic [SEQ_W-1:0] first;
      first = seq_wait_r[ch] ? i_arm_seq[ch] : first_seq_r[ch];
      new_seen[ch] = 1'b0;
      for (int unsigned e = 0; e < NUM_ENG; e++) begin
        if (i_disp_valid[e] && i_disp_ready[e] && (i_disp_desc[e].ch == CH_W'(ch)) &&
            !(i_disp_desc[e].seq - first >= (SEQ_W'(1) << (SEQ_W - 1)))) begin
          new_seen[ch] = 1'b1;
        end
      end
    end
  end

  // Open, widen and close each channel's count with its old set
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r     <= '0;
      seq_wait_r <= '0;
      done_r     <= '0;
    end else begin
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        seq_wait_r[ch] <= 1'b0;
        if (i_clear[ch]) begin
          hold_r[ch] <= 1'b0;
          done_r[ch] <= 1'b0;
        end else if (opens[ch]) begin
          hold_r[ch]     <= 1'b1;
          done_r[ch]     <= 1'b0;
          seq_wait_r[ch] <= 1'b1;
        end else if (hold_r[ch] && (done_r[ch] || new_seen[ch]) && i_freeze) begin
          done_r[ch] <= 1'b1;
        end else if (hold_r[ch] && (done_r[ch] || new_seen[ch])) begin
          hold_r[ch] <= 1'b0;
          done_r[ch] <= 1'b0;
        end
      end
    end
  end

  // Keep the sets that the old frames may still use, and the sequence number of the first new one
  always_ff @(posedge i_clk) begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      if (seq_wait_r[ch]) begin
        first_seq_r[ch] <= i_arm_seq[ch];
      end
      if (!i_clear[ch] && opens[ch]) begin
        if (hold_r[ch]) begin
          old_r[ch] <= set_envelope(old_r[ch], i_committed[ch]);
          old_nmin_r[ch] <= (i_committed[ch].log2n < old_nmin_r[ch]) ? i_committed[ch].log2n :
              old_nmin_r[ch];
          old_zoom_lat_r[ch] <= (committed_zoom_lat[ch] > old_zoom_lat_r[ch]) ?
              committed_zoom_lat[ch] : old_zoom_lat_r[ch];
        end else begin
          old_r[ch]          <= i_committed[ch];
          old_nmin_r[ch]     <= i_committed[ch].log2n;
          old_zoom_lat_r[ch] <= committed_zoom_lat[ch];
        end
      end
    end
  end

  assign o_hold         = hold_r;
  assign o_old_cfg      = old_r;
  assign o_old_nmin     = old_nmin_r;
  assign o_old_zoom_lat = old_zoom_lat_r;

`ifndef SYNTHESIS
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_check
    a_frozen_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_freeze && hold_r[ch] && !i_clear[ch] |=> hold_r[ch])
    else $error("hth_regs_hold: channel %0d left its old set during an admission check", ch);
    a_old_covers :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold_r[ch] |-> old_nmin_r[ch] <= old_r[ch].log2n)
    else $error("hth_regs_hold: smallest old N of channel %0d above its envelope", ch);
    a_seq_after_take :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) seq_wait_r[ch] |-> hold_r[ch])
    else $error("hth_regs_hold: sequence number taken without an old set on channel %0d", ch);
  end
`endif

endmodule
