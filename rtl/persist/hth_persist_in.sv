// Point intake of one detector pipeline

module hth_persist_in
  import hth_pkg::*;
  import hth_persist_pkg::*;
#(
    parameter int unsigned ROW_W   = 12,
    parameter int unsigned CELL_AW = ROW_W + BANK_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input trig_pt_t i_pt,

    // First beat to the channel control and its decision in the same cycle
    output hist_first_t o_first,
    output logic        o_room,
    input  hist_dec_t   i_dec,

    // Entries reserved for accepted frames
    output logic [ENT_W-1:0] o_resv_ent,

    // Buffer rows of the even and odd columns
    output logic [LANES_UPD-1:0]                         o_lane_wr,
    output logic [LANES_UPD-1:0][      3:0][CELL_AW-1:0] o_lane_cells,
    input  logic [LANES_UPD-1:0][ENT_W-1:0]              i_lane_rd_ent
);

  localparam int unsigned ROW_MAX_W = 8;
  localparam int unsigned COL_W = HIST_LOG2P_MAX;

  // Beat register
  logic                                       in_frame_r;
  logic                                       s1_valid_r;
  logic                                       s1_first_r;
  logic        [    LANES-1:0][   TVAL_W-1:0] s1_value_r;
  frame_desc_t                                s1_desc_r;

  // Frame decision, kept for the frame's later beats
  hist_dec_t                                  ctx_r;
  hist_dec_t                                  ctx;
  logic        [    COL_W-1:0]                col_r;
  logic        [    COL_W-1:0]                col;

  // Band of each point
  logic                                       s2_valid_r;
  hist_dec_t                                  s2_ctx_r;
  logic        [    COL_W-1:0]                s2_col_r;
  logic        [    LANES-1:0][   TVAL_W-1:0] s2_value_r;
  logic        [    LANES-1:0][   TVAL_W-1:0] band;

  // Line and cell of each point
  logic                                       s3_valid_r;
  hist_dec_t                                  s3_ctx_r;
  logic        [    COL_W-1:0]                s3_col_r;
  logic        [    LANES-1:0][   TVAL_W-1:0] s3_band_r;
  logic        [    LANES-1:0][ROW_MAX_W-1:0] line;
  logic                                       s4_valid_r;
  hist_dec_t                                  s4_ctx_r;
  logic        [    COL_W-1:0]                s4_col_r;
  logic        [    LANES-1:0][ROW_MAX_W-1:0] s4_line_r;
  logic        [    LANES-1:0][  CELL_AW-1:0] cell_addr;

  logic                                       s5_valid_r;
  logic        [    LANES-1:0][  CELL_AW-1:0] s5_cell_r;

  // Reservation
  logic        [    ENT_W-1:0]                resv_r;
  logic        [    ENT_W-1:0]                need;
  logic        [LANES_UPD-1:0]                lane_room;

  // Register the beat and mark the first of a frame
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r <= 1'b0;
      s1_valid_r <= 1'b0;
      s1_first_r <= 1'b0;
    end else begin
      s1_valid_r <= i_pt.valid;
      s1_first_r <= i_pt.valid && !in_frame_r;
      if (i_pt.valid) begin
        in_frame_r <= !i_pt.last;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    s1_value_r <= i_pt.value;
    s1_desc_r  <= i_pt.desc;
  end

  assign o_first.valid = s1_valid_r && s1_first_r;
  assign o_first.ch = s1_desc_r.ch;
  assign o_first.seq = s1_desc_r.seq;
  assign o_first.ts = s1_desc_r.ts;
  assign o_first.log2n = s1_desc_r.cfg.log2n;
  assign o_first.log2p = s1_desc_r.cfg.log2p;

  // Check room for the whole frame in both lanes
  assign need = (s1_desc_r.cfg.log2p >= LOG2P_W'(1) && s1_desc_r.cfg.log2p <= LOG2P_W'(HIST_LOG2P_MAX)) ?
      ENT_W'(1) << (s1_desc_r.cfg.log2p - 1'b1) : ENT_W'(LB_ENT);
  always_comb begin
    for (int l = 0; l < LANES_UPD; l++) begin
      lane_room[l] = ENT_W'(LB_ENT) - ENT_W'(resv_r - i_lane_rd_ent[l]) >= need;
    end
  end
  assign o_room = &lane_room;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resv_r <= '0;
    end else if (o_first.valid && i_dec.count) begin
      resv_r <= resv_r + need;
    end
  end

  assign o_resv_ent = resv_r;

  // Take the decision at the first beat and count columns
  assign ctx = s1_first_r ? i_dec : ctx_r;
  assign col = s1_first_r ? '0 : col_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_r <= '0;
      col_r <= '0;
    end else if (s1_valid_r) begin
      ctx_r <= ctx;
      col_r <= col + COL_W'(LANES);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
      s5_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r && ctx.count;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
      s5_valid_r <= s4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_ctx_r   <= ctx;
    s2_col_r   <= col;
    s2_value_r <= s1_value_r;
  end

  // Find each point's band above FLOOR, zero below it
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic [TVAL_W:0] diff;
      diff = {1'b0, s2_value_r[i]} - {1'b0, s2_ctx_r.floor};
      band[i] = diff[TVAL_W] ? '0 : diff[TVAL_W-1:0] >> s2_ctx_r.step;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_ctx_r  <= s2_ctx_r;
    s3_col_r  <= s2_col_r;
    s3_band_r <= band;
  end

  // Clamp to row R - 1 and count lines from the top, line = R - 1 - row
  always_comb begin
    logic [TVAL_W-1:0] top;
    top = (TVAL_W'(1) << s3_ctx_r.log2r) - 1'b1;
    for (int i = 0; i < LANES; i++) begin
      line[i] = (s3_band_r[i] > top) ? '0 : ROW_MAX_W'(top) - ROW_MAX_W'(s3_band_r[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    s4_ctx_r  <= s3_ctx_r;
    s4_col_r  <= s3_col_r;
    s4_line_r <= line;
  end

  // Place the cell at page base + line * W + column
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic [CELL_AW-1:0] offset;
      offset = (CELL_AW'(s4_line_r[i]) << s4_ctx_r.log2w) + CELL_AW'(s4_col_r) + CELL_AW'(i);
      cell_addr[i] = CELL_AW'(s4_ctx_r.page_base) + offset;
    end
  end

  always_ff @(posedge i_clk) begin
    s5_cell_r <= cell_addr;
  end

  // Split even and odd columns between the two lanes
  always_comb begin
    for (int l = 0; l < LANES_UPD; l++) begin
      o_lane_wr[l] = s5_valid_r;
      for (int k = 0; k < 4; k++) begin
        o_lane_cells[l][k] = s5_cell_r[2*k+l];
      end
    end
  end

  // Beat fields that the histogram does not use
  logic pt_unused;
  assign pt_unused = ^{i_pt.ch, i_pt.armed, i_pt.mask, s1_desc_r.start_cnt, s1_desc_r.start_off,
                       s1_desc_r.disc, s1_desc_r.restart, s1_desc_r.zset, s1_desc_r.set_pre,
                       s1_desc_r.cfg, s3_ctx_r, s4_ctx_r.count,
                       s4_ctx_r.floor, s4_ctx_r.step, s4_ctx_r.log2r};

`ifndef SYNTHESIS
  a_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pt.valid |-> i_pt.live == '1)
  else $error("hth_persist_in: beat without eight live points");
  a_frame_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r && ctx.count && s1_desc_r.cfg.log2p <= LOG2P_W'(HIST_LOG2P_MAX)
        |-> 32'(col) < (32'd1 << s1_desc_r.cfg.log2p))
  else $error("hth_persist_in: frame longer than its trace");
`endif

endmodule
