// Configuration checks for enable and commit

module hth_regs_check
  import hth_pkg::*;
#(
    parameter int unsigned RING_END_W = AXI_ADDR_W + 6
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  static_cfg_t                   i_static,
    input  shadow_cfg_t                   i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [RING_END_W-1:0] i_ring_span,
    input  hist_static_t                  i_hist_static,
    /* verilator lint_off UNUSEDSIGNAL */
    input  hist_cfg_t                     i_hist_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [RING_END_W-1:0] i_hist_span,
    /* verilator lint_off UNUSEDSIGNAL */
    input  zoom_cfg_t                     i_zoom_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          o_cfg_ok,
    output logic                          o_fit_ok,
    output logic                          o_static_ok
);

  localparam int unsigned N_W = LOG2N_MAX + 1;
  localparam int unsigned REC_BYTES_W = N_W + 4;

  logic [        N_W-1:0] n_samples;
  logic [        N_W-1:0] p_points;
  logic [REC_BYTES_W-1:0] record_bytes;
  logic [           31:0] slot_bytes;
  logic [        N_W-1:0] win_end;
  logic                   win_ok;
  logic [       GCNT_W:0] fs_end;
  logic [       TPSZ_W:0] tr_end;
  logic [ RING_END_W-1:0] ring_end;
  logic [           17:0] cap_words;
  logic [           31:0] cap_bytes;
  logic [           16:0] pin_reach;
  logic [           16:0] part_samples;
  logic                   hist_cfg_ok;
  logic                   hist_fit_ok;
  logic [            4:0] cells_log2;
  logic [           20:0] cells;
  logic [           22:0] hist_record_bytes;
  logic [           31:0] hist_slot_bytes;
  logic [      HGCNT_W:0] hist_part_end;
  logic [ RING_END_W-1:0] hist_ring_end;
  logic [           11:0] ring_align_mask;

  // Sizes of the configured frame and trace
  always_comb begin
    n_samples = (i_cfg.log2n <= 4'(LOG2N_MAX)) ? (N_W'(1) << i_cfg.log2n) : '0;
    p_points  = (i_cfg.log2p <= 4'(LOG2P_MAX)) ? (N_W'(1) << i_cfg.log2p) : '0;
    win_end   = N_W'(WIN_BASE_UNIT) * N_W'(i_cfg.win_base) + (n_samples >> 1);
    if (i_cfg.out_raw) begin
      record_bytes = REC_BYTES_W'(HDR_BYTES) + (REC_BYTES_W'(n_samples) << 3);
    end else begin
      record_bytes = REC_BYTES_W'(HDR_BYTES) + (REC_BYTES_W'(p_points) << 1);
    end
  end

  // Half-window within one table, or at 8192 points two tables from an even one
  always_comb begin
    if (i_cfg.log2n == 4'(LOG2N_MAX)) begin
      win_ok = !i_cfg.win_table[0] && (i_cfg.win_base == '0);
    end else begin
      win_ok = (win_end <= N_W'(WIN_ENTRIES));
    end
    slot_bytes = (i_static.slot_log2 <= 5'd20) ? (32'd1 << i_static.slot_log2) : 32'd0;
  end

  // Capture record of PRE + POST samples, four to a beat, behind its header
  always_comb begin
    cap_words = (18'(i_cfg.pre) + 18'(i_cfg.post) + 18'd3) >> 2;
    cap_bytes = 32'(HDR_BYTES) + (32'(cap_words) << 4);
  end

  // Compare the frame and its PRE samples with the frame store partition
  always_comb begin
    pin_reach    = 17'(n_samples) + 17'(i_cfg.pre);
    part_samples = 17'(i_static.fs_count) << 9;
  end

  // Shadow or committed set on its own
  always_comb begin
    o_cfg_ok = (i_cfg.log2n >= 4'(LOG2N_MIN)) && (i_cfg.log2n <= 4'(LOG2N_MAX)) &&
        (N_W'(i_cfg.hop) >= (n_samples >> 2)) && (N_W'(i_cfg.hop) <= n_samples) &&
        (i_cfg.log2p >= 4'(LOG2P_MIN)) && (i_cfg.log2p <= i_cfg.log2n) &&
        (i_cfg.log2p <= 4'(LOG2P_MAX)) && (i_cfg.det_mode <= DET_AVERAGE) &&
        (i_cfg.trace_mode <= TRACE_MIN) &&
        ((i_cfg.trace_mode != TRACE_BLOCK) || (i_cfg.avg_shift <= 4'd8)) && win_ok &&
        !(i_cfg.arm && i_cfg.out_raw) && hist_cfg_ok && (i_zoom_cfg.log2d <= LOG2D_W'(LOG2D_MAX));
  end

  // Record fits a slot, the trace and the frame their partitions, and an armed capture its window
  assign o_fit_ok = (32'(record_bytes) <= slot_bytes) &&
      (32'(i_static.tr_size) >= 32'(p_points)) &&
      (17'(n_samples) <= part_samples) &&
      (!i_cfg.arm || ((cap_bytes <= i_static.cap_size) && (pin_reach <= part_samples))) &&
      hist_fit_ok;

  // Histogram set on its own: rows, period, trace output and at most 1,024 columns
  always_comb begin
    hist_cfg_ok = !i_hist_cfg.en ||
        ((i_hist_cfg.log2r >= 4'(LOG2R_MIN)) && (i_hist_cfg.log2r <= 4'(LOG2R_MAX)) &&
         (i_hist_cfg.period != '0) && !i_cfg.out_raw && (i_cfg.log2p <= 4'(HIST_LOG2P_MAX)));
  end

  // Pages, histogram record and histogram ring of a histogram set
  always_comb begin
    cells_log2 = 5'(i_cfg.log2p) + 5'(i_hist_cfg.log2r);
    cells = (cells_log2 <= 5'd20) ? (21'd1 << cells_log2) : '1;
    hist_record_bytes = 23'(HDR_BYTES) + (23'(cells) << 1);
    hist_slot_bytes = (i_hist_static.slot_log2 <= 5'd20) ? (32'd1 << i_hist_static.slot_log2) :
        32'd0;
    hist_part_end = (HGCNT_W + 1)'(i_hist_static.base) + (HGCNT_W + 1)'(i_hist_static.count);
    hist_ring_end = RING_END_W'(i_hist_static.ring_base) + i_hist_span;
    hist_fit_ok = !i_hist_cfg.en ||
        ((32'(cells) <= (32'(i_hist_static.count) << 10)) &&
         (32'(hist_record_bytes) <= hist_slot_bytes) &&
         (i_hist_static.count != '0) && (32'(hist_part_end) <= HS_GRANULES) &&
         (i_hist_static.ring_base[5:0] == 6'd0) && (i_hist_static.slot_log2 >= 5'd6) &&
         (i_hist_static.slot_log2 <= 5'd20) && (i_hist_static.slot_count >= 16'd2) &&
         (hist_ring_end <= (RING_END_W'(1) << AXI_ADDR_W)));
  end

  // Static fields checked on enable, with the ring base aligned to its slot up to 4 KB
  always_comb begin
    ring_align_mask = (i_static.slot_log2 >= 5'd12) ? 12'hFFF : ~(12'hFFF << i_static.slot_log2);
    fs_end = (GCNT_W + 1)'(i_static.fs_base) + (GCNT_W + 1)'(i_static.fs_count);
    tr_end = (TPSZ_W + 1)'(i_static.tr_base) + (TPSZ_W + 1)'(i_static.tr_size);
    ring_end = RING_END_W'(i_static.ring_base) + i_ring_span;
    o_static_ok = (i_static.fs_count != '0) && (32'(fs_end) <= FS_GRANULES) &&
        ((20'(i_static.fs_count) << 9) >= 20'(n_samples)) &&
        (i_static.tr_base[2:0] == 3'd0) && (32'(tr_end) <= TRACE_POINTS) &&
        ((i_static.ring_base[11:0] & ring_align_mask) == 12'd0) &&
        (i_static.ring_base[5:0] == 6'd0) && (i_static.cap_base[5:0] == 6'd0) &&
        (i_static.slot_log2 >= 5'd6) && (i_static.slot_log2 <= 5'd20) &&
        (i_static.slot_count >= 16'd2) && (ring_end <= (RING_END_W'(1) << AXI_ADDR_W));
  end

endmodule
