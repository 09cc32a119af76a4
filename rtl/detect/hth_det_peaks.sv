// Top-8 local maxima of a trace

module hth_det_peaks
  import hth_pkg::*;
#(
    parameter int unsigned PEAKS = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                         i_clear,
    input logic                         i_valid,
    input logic                         i_first,
    input logic                         i_last,
    input logic [LANES-1:0][TVAL_W-1:0] i_word,

    output logic [PEAKS-1:0]             o_peak_valid,
    output logic [PEAKS-1:0][  TP_W-2:0] o_peak_idx,
    output logic [PEAKS-1:0][TVAL_W-1:0] o_peak_val
);

  localparam int unsigned IDX_W = TP_W - 1;
  localparam int unsigned CANDS = LANES / 2;
  localparam int unsigned ITEMS = PEAKS + CANDS;
  localparam int unsigned RANK_W = $clog2(ITEMS);

  // Word waiting for its right neighbour
  logic [ LANES-1:0][TVAL_W-1:0] held_r;
  logic                          held_valid_r;
  logic                          held_first_r;
  logic                          held_last_r;
  logic [ IDX_W-1:0]             held_base_r;
  logic [TVAL_W-1:0]             left_r;
  logic [ IDX_W-4:0]             word_cnt_r;
  logic                          eval;
  logic                          right_ok;
  logic [TVAL_W-1:0]             right_val;
  logic [ LANES-1:0]             is_max;

  // Candidates, at most one in each pair of lanes
  logic [ CANDS-1:0]             cand_valid_r;
  logic [ CANDS-1:0][ IDX_W-1:0] cand_idx_r;
  logic [ CANDS-1:0][TVAL_W-1:0] cand_val_r;

  // Sorted list
  logic [ PEAKS-1:0]             list_valid_r;
  logic [ PEAKS-1:0][ IDX_W-1:0] list_idx_r;
  logic [ PEAKS-1:0][TVAL_W-1:0] list_val_r;
  logic [ ITEMS-1:0]             item_valid;
  logic [ ITEMS-1:0][ IDX_W-1:0] item_idx;
  logic [ ITEMS-1:0][TVAL_W-1:0] item_val;
  logic [ ITEMS-1:0][RANK_W-1:0] rank;
  logic [ PEAKS-1:0]             list_valid_nxt;
  logic [ PEAKS-1:0][ IDX_W-1:0] list_idx_nxt;
  logic [ PEAKS-1:0][TVAL_W-1:0] list_val_nxt;

  // Judge the held word when the next word arrives, or at once if it is the last
  assign eval      = held_valid_r && (i_valid || held_last_r);
  assign right_ok  = !held_last_r;
  assign right_val = i_word[0];

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic left_above;
      logic right_above;
      if (l == 0) begin
        left_above = held_first_r || (held_r[l] > left_r);
      end else begin
        left_above = held_r[l] > held_r[l-1];
      end
      if (l == LANES - 1) begin
        right_above = !right_ok || (held_r[l] > right_val);
      end else begin
        right_above = held_r[l] > held_r[l+1];
      end
      is_max[l] = left_above && right_above;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      held_valid_r <= 1'b0;
      word_cnt_r   <= '0;
      cand_valid_r <= '0;
    end else begin
      if (i_valid) begin
        held_valid_r <= 1'b1;
        word_cnt_r   <= word_cnt_r + 1'b1;
      end else if (eval) begin
        held_valid_r <= 1'b0;
      end
      for (int c = 0; c < CANDS; c++) begin
        cand_valid_r[c] <= eval && (is_max[2*c] || is_max[2*c+1]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      held_r       <= i_word;
      held_first_r <= i_first;
      held_last_r  <= i_last;
      held_base_r  <= {word_cnt_r, 3'd0};
      left_r       <= held_r[LANES-1];
    end
    for (int c = 0; c < CANDS; c++) begin
      cand_idx_r[c] <= held_base_r + IDX_W'(is_max[2*c] ? 2 * c : 2 * c + 1);
      cand_val_r[c] <= is_max[2*c] ? held_r[2*c] : held_r[2*c+1];
    end
  end

  // Rank the list and the new candidates, larger value first, then lower index
  always_comb begin
    for (int i = 0; i < PEAKS; i++) begin
      item_valid[i] = list_valid_r[i];
      item_idx[i]   = list_idx_r[i];
      item_val[i]   = list_val_r[i];
    end
    for (int c = 0; c < CANDS; c++) begin
      item_valid[PEAKS+c] = cand_valid_r[c];
      item_idx[PEAKS+c]   = cand_idx_r[c];
      item_val[PEAKS+c]   = cand_val_r[c];
    end
    for (int i = 0; i < ITEMS; i++) begin
      rank[i] = '0;
      for (int j = 0; j < ITEMS; j++) begin
        if (j != i && item_valid[j] && (!item_valid[i] || item_val[j] > item_val[i] ||
            (item_val[j] == item_val[i] && item_idx[j] < item_idx[i]))) begin
          rank[i] = rank[i] + 1'b1;
        end
      end
    end
    list_valid_nxt = '0;
    list_idx_nxt   = '0;
    list_val_nxt   = '0;
    for (int k = 0; k < PEAKS; k++) begin
      for (int i = 0; i < ITEMS; i++) begin
        if (item_valid[i] && rank[i] == RANK_W'(k)) begin
          list_valid_nxt[k] = 1'b1;
          list_idx_nxt[k]   = item_idx[i];
          list_val_nxt[k]   = item_val[i];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      list_valid_r <= '0;
    end else if (cand_valid_r != '0) begin
      list_valid_r <= list_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cand_valid_r != '0) begin
      list_idx_r <= list_idx_nxt;
      list_val_r <= list_val_nxt;
    end
  end

  assign o_peak_valid = list_valid_r;
  assign o_peak_idx   = list_idx_r;
  assign o_peak_val   = list_val_r;

`ifndef SYNTHESIS
  a_no_adjacent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) eval |-> (is_max & (is_max >> 1)) == '0)
  else $error("hth_det_peaks: adjacent local maxima");
  for (genvar k = 1; k < PEAKS; k++) begin : g_sorted
    a_sorted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      list_valid_r[k] |-> list_valid_r[k-1] && list_val_r[k-1] >= list_val_r[k])
    else $error("hth_det_peaks: list out of order at entry %0d", k);
  end
`endif

endmodule
