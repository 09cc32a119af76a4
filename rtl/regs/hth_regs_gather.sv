// Addressed channel's fields for the checks

module hth_regs_gather
  import hth_pkg::*;
  import hth_regs_pkg::*;
#(
    parameter int unsigned RING_END_W = AXI_ADDR_W + 6
) (
    input  logic                          i_clk,
    input  logic                          i_load,
    input  logic         [      CH_W-1:0] i_acc_ch,
    input  logic                          i_plain_enable,
    input  logic         [    NUM_CH-1:0] i_in_use,
    input  logic         [    NUM_CH-1:0] i_pending,
    input  static_cfg_t  [    NUM_CH-1:0] i_static,
    input  shadow_cfg_t  [    NUM_CH-1:0] i_shadow,
    input  shadow_cfg_t  [    NUM_CH-1:0] i_committed,
    input  hist_static_t [    NUM_CH-1:0] i_hist_static,
    input  hist_cfg_t    [    NUM_CH-1:0] i_hist_shadow,
    input  hist_cfg_t    [    NUM_CH-1:0] i_hist_committed,
    input  zoom_cfg_t    [    NUM_CH-1:0] i_zoom_shadow,
    input  zoom_cfg_t    [    NUM_CH-1:0] i_zoom_committed,
    input  logic         [    NUM_CH-1:0] i_hist_busy,
    input  logic         [           1:0] i_table_sel,
    input  logic         [ WIN_IDX_W-2:0] i_pair,
    input  logic         [           1:0] i_entry_en,
    output static_cfg_t                   o_static,
    output logic         [RING_END_W-1:0] o_ring_span,
    output shadow_cfg_t                   o_cfg,
    output logic                          o_changes,
    output logic                          o_free,
    output logic         [    NUM_CH-1:0] o_coef_busy,
    output hist_static_t                  o_hist_static,
    output hist_cfg_t                     o_hist_cfg,
    output logic         [RING_END_W-1:0] o_hist_span,
    output logic                          o_hist_free,
    output logic                          o_hist_turns_on,
    output zoom_cfg_t                     o_zoom_cfg,
    output logic                          o_zoom_changes
);

  static_cfg_t                   static_r;
  logic         [RING_END_W-1:0] ring_span_r;
  shadow_cfg_t                   cfg_r;
  logic                          changes_r;
  logic                          free_r;
  logic         [    NUM_CH-1:0] coef_busy_r;
  hist_static_t                  hist_static_r;
  hist_cfg_t                     hist_cfg_r;
  logic         [RING_END_W-1:0] hist_span_r;
  logic                          hist_free_r;
  logic                          hist_turns_on_r;
  zoom_cfg_t                     zoom_cfg_r;
  logic                          zoom_changes_r;
  hist_cfg_t                     hist_sel;
  logic         [    NUM_CH-1:0] hist_holder;
  logic         [    NUM_CH-1:0] hist_overlap;

  // Whether a set's half-window covers an enabled entry of a coefficient pair
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic window_uses(input shadow_cfg_t cfg, input logic [1:0] table_sel,
                                       input logic [WIN_IDX_W-2:0] pair, input logic [1:0] enable);
    logic [12:0] lo;
    logic [12:0] hi;
    logic [12:0] first;
    logic        uses_low;
    logic        uses_high;
    lo        = 13'(WIN_BASE_UNIT) * 13'(cfg.win_base);
    hi        = lo + ((cfg.log2n < 4'(LOG2N_MAX)) ? (13'd1 << (cfg.log2n - 4'd1)) : 13'd0);
    first     = {2'b00, pair, 1'b0};
    uses_low  = enable[0] && (first >= lo) && (first < hi);
    uses_high = enable[1] && (first + 13'd1 >= lo) && (first + 13'd1 < hi);
    // An 8192-point half-window fills its even table and the odd one after it
    if (cfg.log2n == 4'(LOG2N_MAX)) begin
      return (cfg.win_table[1] == table_sel[1]) && (enable != 2'b00);
    end
    return (cfg.win_table == table_sel) && (uses_low || uses_high);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Find the histogram partitions that another channel holds and that overlap the addressed one
  always_comb begin
    hist_sel = i_plain_enable ? i_hist_committed[i_acc_ch] : i_hist_shadow[i_acc_ch];
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      logic [HGCNT_W:0] lo_a;
      logic [HGCNT_W:0] hi_a;
      logic [HGCNT_W:0] lo_b;
      logic [HGCNT_W:0] hi_b;
      lo_a = (HGCNT_W + 1)'(i_hist_static[i_acc_ch].base);
      hi_a = lo_a + (HGCNT_W + 1)'(i_hist_static[i_acc_ch].count);
      lo_b = (HGCNT_W + 1)'(i_hist_static[ch].base);
      hi_b = lo_b + (HGCNT_W + 1)'(i_hist_static[ch].count);
      hist_holder[ch] = i_hist_busy[ch] ||
          (i_in_use[ch] && (i_hist_committed[ch].en || (i_pending[ch] && i_hist_shadow[ch].en)));
      hist_overlap[ch] = (32'(i_acc_ch) != ch) && hist_holder[ch] && (lo_a < hi_b) && (lo_b < hi_a);
    end
  end

  // Register the addressed channel's fields, its partition overlaps and the coefficient users
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      static_r <= i_static[i_acc_ch];
      // Shift the ring size here so that the check stage only adds and compares
      ring_span_r <= RING_END_W'(i_static[i_acc_ch].slot_count) << i_static[i_acc_ch].slot_log2;
      // Check the committed set for a plain enable, the shadow set otherwise
      cfg_r <= i_plain_enable ? i_committed[i_acc_ch] : i_shadow[i_acc_ch];
      changes_r <= (i_shadow[i_acc_ch].log2n != i_committed[i_acc_ch].log2n) ||
          (i_shadow[i_acc_ch].hop != i_committed[i_acc_ch].hop) ||
          (i_shadow[i_acc_ch].out_raw != i_committed[i_acc_ch].out_raw) ||
          (i_shadow[i_acc_ch].log2p != i_committed[i_acc_ch].log2p) ||
          (i_shadow[i_acc_ch].arm != i_committed[i_acc_ch].arm) ||
          (i_shadow[i_acc_ch].pre != i_committed[i_acc_ch].pre);
      free_r <= 1'b1;
      hist_static_r <= i_hist_static[i_acc_ch];
      hist_span_r <= RING_END_W'(i_hist_static[i_acc_ch].slot_count) <<
          i_hist_static[i_acc_ch].slot_log2;
      hist_cfg_r <= hist_sel;
      hist_free_r <= !hist_sel.en || (hist_overlap == '0);
      hist_turns_on_r <= i_hist_shadow[i_acc_ch].en && !i_hist_committed[i_acc_ch].en;
      zoom_cfg_r <= i_plain_enable ? i_zoom_committed[i_acc_ch] : i_zoom_shadow[i_acc_ch];
      zoom_changes_r <= zoom_adm_change(i_zoom_shadow[i_acc_ch], i_zoom_committed[i_acc_ch]);
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        logic [GCNT_W:0] fs_lo_a;
        logic [GCNT_W:0] fs_hi_a;
        logic [GCNT_W:0] fs_lo_b;
        logic [GCNT_W:0] fs_hi_b;
        logic [TPSZ_W:0] tr_lo_a;
        logic [TPSZ_W:0] tr_hi_a;
        logic [TPSZ_W:0] tr_lo_b;
        logic [TPSZ_W:0] tr_hi_b;
        fs_lo_a = (GCNT_W + 1)'(i_static[i_acc_ch].fs_base);
        fs_hi_a = fs_lo_a + (GCNT_W + 1)'(i_static[i_acc_ch].fs_count);
        fs_lo_b = (GCNT_W + 1)'(i_static[ch].fs_base);
        fs_hi_b = fs_lo_b + (GCNT_W + 1)'(i_static[ch].fs_count);
        tr_lo_a = (TPSZ_W + 1)'(i_static[i_acc_ch].tr_base);
        tr_hi_a = tr_lo_a + (TPSZ_W + 1)'(i_static[i_acc_ch].tr_size);
        tr_lo_b = (TPSZ_W + 1)'(i_static[ch].tr_base);
        tr_hi_b = tr_lo_b + (TPSZ_W + 1)'(i_static[ch].tr_size);
        if (32'(i_acc_ch) != ch && i_in_use[ch] &&
            (((fs_lo_a < fs_hi_b) && (fs_lo_b < fs_hi_a)) ||
             ((tr_lo_a < tr_hi_b) && (tr_lo_b < tr_hi_a)))) begin
          free_r <= 1'b0;
        end
      end
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        coef_busy_r[ch] <= i_in_use[ch] &&
            (window_uses(i_committed[ch], i_table_sel, i_pair, i_entry_en) ||
             (i_pending[ch] && window_uses(i_shadow[ch], i_table_sel, i_pair, i_entry_en)));
      end
    end
  end

  assign o_static        = static_r;
  assign o_ring_span     = ring_span_r;
  assign o_cfg           = cfg_r;
  assign o_changes       = changes_r;
  assign o_free          = free_r;
  assign o_coef_busy     = coef_busy_r;
  assign o_hist_static   = hist_static_r;
  assign o_hist_cfg      = hist_cfg_r;
  assign o_hist_span     = hist_span_r;
  assign o_hist_free     = hist_free_r;
  assign o_hist_turns_on = hist_turns_on_r;
  assign o_zoom_cfg      = zoom_cfg_r;
  assign o_zoom_changes  = zoom_changes_r;

endmodule
