// Read multiplexer of the register map

module hth_regs_read
  import hth_pkg::*;
  import hth_regs_pkg::*;
(
    input  logic                                                          i_global,
    input  logic                                                          i_channel,
    input  logic         [           7:0]                                 i_offset,
    input  logic         [      CH_W-1:0]                                 i_ch,
    input  logic         [    NUM_CH-1:0]                                 i_enable,
    input  logic         [    NUM_CH-1:0]                                 i_draining,
    input  logic         [    NUM_CH-1:0]                                 i_pending,
    input  logic         [    NUM_CH-1:0]                                 i_irq_status,
    input  logic         [ ADM_SUM_W-1:0]                                 i_adm_used,
    input  logic         [ ADM_SUM_W-1:0]                                 i_adm_beats,
    input  logic         [    NUM_CH-1:0]                                 i_fired,
    input  logic         [    NUM_CH-1:0]                                 i_cap_active,
    input  logic         [    NUM_CH-1:0][     EVT_W-1:0]                 i_events,
    input  logic         [    NUM_CH-1:0][     EVT_W-1:0]                 i_irq_en,
    input  logic         [    NUM_CH-1:0][RING_IDX_W-1:0]                 i_prod_idx,
    input  logic         [    NUM_CH-1:0][RING_IDX_W-1:0]                 i_cons_idx,
    input  logic         [    NUM_CH-1:0][   NUM_CNT-1:0][APB_DATA_W-1:0] i_counters,
    input  static_cfg_t  [    NUM_CH-1:0]                                 i_static,
    input  resv_cfg_t    [    NUM_CH-1:0]                                 i_resv,
    input  shadow_cfg_t  [    NUM_CH-1:0]                                 i_shadow,
    input  shadow_cfg_t  [    NUM_CH-1:0]                                 i_committed,
    input  logic         [    NUM_CH-1:0]                                 i_hist_busy,
    input  logic                                                          i_hist_share,
    input  logic         [    NUM_CH-1:0][RING_IDX_W-1:0]                 i_hist_prod_idx,
    input  logic         [    NUM_CH-1:0][RING_IDX_W-1:0]                 i_hist_cons_idx,
    input  hist_static_t [    NUM_CH-1:0]                                 i_hist_static,
    input  hist_cfg_t    [    NUM_CH-1:0]                                 i_hist_shadow,
    input  hist_cfg_t    [    NUM_CH-1:0]                                 i_hist_committed,
    input  zoom_cfg_t    [    NUM_CH-1:0]                                 i_zoom_shadow,
    input  zoom_cfg_t    [    NUM_CH-1:0]                                 i_zoom_committed,
    input  logic         [    NUM_CH-1:0][   ZRCNT_W-1:0]                 i_zoom_restarts,
    output logic         [APB_DATA_W-1:0]                                 o_word
);

  always_comb begin
    o_word = '0;
    if (i_global) begin
      case (i_offset)
        OFF_ID:         o_word = ID_VALUE;
        OFF_VERSION:    o_word = VERSION_VALUE;
        OFF_CH_STATE:   o_word[2*NUM_CH-1:0] = {i_draining, i_enable};
        OFF_IRQ_STATUS: o_word[NUM_CH-1:0] = i_irq_status;
        OFF_ADM_USED:   o_word[ADM_SUM_W-1:0] = i_adm_used;
        OFF_ADM_LIMIT:  o_word = APB_DATA_W'(ADMIT_LIMIT);
        OFF_ADM_BEATS:  o_word[ADM_SUM_W-1:0] = i_adm_beats;
        default: begin
          if (i_offset >= OFF_COST) begin
            o_word = cost_word(LOG2N_W'(i_offset[7:2] - OFF_COST[7:2]) + LOG2N_W'(LOG2N_MIN),
                               i_hist_share);
          end
        end
      endcase
    end else if (i_channel) begin
      case (i_offset)
        OFF_CTRL: begin
          o_word[0] = i_enable[i_ch];
          o_word[1] = i_pending[i_ch];
        end
        OFF_STATUS: begin
          o_word[0] = i_enable[i_ch];
          o_word[1] = i_draining[i_ch];
          o_word[2] = i_pending[i_ch];
          o_word[3] = i_enable[i_ch] && i_committed[i_ch].arm && !i_fired[i_ch];
          o_word[4] = i_fired[i_ch];
          o_word[5] = i_cap_active[i_ch];
          o_word[6] = i_hist_busy[i_ch];
        end
        OFF_EVENTS: o_word[EVT_W-1:0] = i_events[i_ch];
        OFF_IRQ_EN: o_word[EVT_W-1:0] = i_irq_en[i_ch];
        OFF_PROD_IDX: o_word[RING_IDX_W-1:0] = i_prod_idx[i_ch];
        OFF_CONS_IDX: o_word[RING_IDX_W-1:0] = i_cons_idx[i_ch];
        OFF_HIST_PROD_IDX: o_word[RING_IDX_W-1:0] = i_hist_prod_idx[i_ch];
        OFF_HIST_CONS_IDX: o_word[RING_IDX_W-1:0] = i_hist_cons_idx[i_ch];
        OFF_ZOOM_CFG: o_word = zoom_word(i_zoom_shadow[i_ch], 1'b0);
        OFF_ZOOM_FREQ: o_word = zoom_word(i_zoom_shadow[i_ch], 1'b1);
        OFF_ZOOM_CFG_COMMITTED: o_word = zoom_word(i_zoom_committed[i_ch], 1'b0);
        OFF_ZOOM_FREQ_COMMITTED: o_word = zoom_word(i_zoom_committed[i_ch], 1'b1);
        OFF_ZOOM_STATUS: o_word[ZRCNT_W-1:0] = i_zoom_restarts[i_ch];
        default: begin
          if (counter_mapped(i_offset)) begin
            o_word = i_counters[i_ch][counter_index(i_offset)];
          end else if (i_offset >= OFF_COMMITTED && hist_offset(i_offset)) begin
            o_word = hist_word(i_hist_committed[i_ch], hist_period_offset(i_offset));
          end else if (i_offset >= OFF_COMMITTED) begin
            o_word = shadow_word(i_committed[i_ch], i_offset[4:2]);
          end else if (i_offset >= OFF_SHADOW && hist_offset(i_offset)) begin
            o_word = hist_word(i_hist_shadow[i_ch], hist_period_offset(i_offset));
          end else if (i_offset >= OFF_SHADOW) begin
            o_word = shadow_word(i_shadow[i_ch], i_offset[4:2]);
          end else if (i_offset >= OFF_HIST_PART) begin
            o_word = hist_static_word(i_hist_static[i_ch], i_offset);
          end else begin
            o_word = static_word(i_static[i_ch], i_resv[i_ch], i_offset);
          end
        end
      endcase
    end
  end

endmodule
