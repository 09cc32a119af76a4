// Sequencer address checker for simulation

module hth_fft_seq_sva
  import hth_pkg::*;
  import hth_engine_pkg::*;
(
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic [   LOG2N_W-1:0]                log2n_r,
    input logic [   LOG2N_W-1:0]                ul_log2n_r,
    input logic [   STAGE_W-1:0]                stages_r,
    input logic [   STAGE_W-1:0]                stage_r,
    input logic                                 rd_issue,
    input logic [   GROUP_W-1:0]                rd_cnt_r,
    input logic [ENG_ADDR_W-1:0]                rd_addr,
    input logic [ENG_ADDR_W-1:0]                rd_pair_r,
    input logic [ENG_ADDR_W-1:0]                rd_digit_r,
    input logic [ ENG_BANKS-1:0][   BANK_W-1:0] rd_bol,
    input logic [ ENG_BANKS-1:0][   BANK_W-1:0] rd_lob,
    input logic [ ENG_BANKS-1:0][ENG_ROW_W-1:0] rd_rows,
    input logic                                 rd_rank_ok,
    input logic                                 i_bf_out_valid,
    input logic                                 i_bf_out_last,
    input logic [ENG_ADDR_W-1:0]                wr_addr,
    input logic [ENG_ADDR_W-1:0]                wr_pair_r,
    input logic [ENG_ADDR_W-1:0]                wr_digit_r,
    input logic [ ENG_BANKS-1:0][   BANK_W-1:0] wr_bol,
    input logic [ ENG_BANKS-1:0][   BANK_W-1:0] wr_lob,
    input logic [ ENG_BANKS-1:0][ENG_ROW_W-1:0] wr_rows,
    input logic                                 wr_rank_ok,
    input logic                                 ul_issue,
    input logic [ENG_ADDR_W-1:0]                ul_addr,
    input logic [ ENG_BANKS-1:0][   BANK_W-1:0] ul_bol,
    input logic [ ENG_BANKS-1:0][   BANK_W-1:0] ul_lob,
    input logic [ ENG_BANKS-1:0][ENG_ROW_W-1:0] ul_rows,
    input logic                                 ul_rank_ok,
    input logic                                 o_rd_en,
    input logic                                 o_rd_set,
    input logic [ ENG_BANKS-1:0][ENG_ROW_W-1:0] o_rd_row,
    input logic                                 o_wr_en,
    input logic                                 o_wr_set,
    input logic [ ENG_BANKS-1:0][ENG_ROW_W-1:0] o_wr_row,
    input logic                                 o_ul_en,
    input logic                                 o_ul_set,
    input logic [ ENG_ROW_W-1:0]                o_ul_row
);

  localparam int unsigned W = ENG_ADDR_W;

  function automatic logic [2:0] ref_bank(input logic [W-1:0] x);
    logic [1:0] fold;
    fold = '0;
    for (int t = 0; t < W / 2; t++) fold ^= x[2*t+:2];
    return {x[0], fold};
  endfunction

  // Bin of a last-stage position: radix-4 digits from the top, radix-2 last
  function automatic logic [W-1:0] ref_reverse(input logic [W-1:0] p, input int m);
    logic [W-1:0] k;
    k = '0;
    for (int s = 0; s < (m + 1) / 2; s++) begin
      if (2 * s + 1 < m) begin
        k[2*s]   = p[m-2-2*s];
        k[2*s+1] = p[m-1-2*s];
      end else begin
        k[2*s] = p[0];
      end
    end
    return k;
  endfunction

  // Position of a lane by the group definitions
  function automatic logic [W-1:0] ref_position(input int m, input int stage_num, input int group,
                                                input int lane);
    int n;
    int span;
    int per_block;
    int b;
    int q;
    n = 1 << m;
    b = lane & 1;
    q = lane >> 1;
    if (stage_num < (m + 1) / 2) begin
      span = n >> (2 * (stage_num - 1));
      per_block = span >> 3;
      return W'((group / per_block) * span + 2 * (group % per_block) + b + q * (span >> 2));
    end else if (m % 2 == 0) begin
      return W'(4 * (group % (n >> 4)) + b * (n >> 2) + (group / (n >> 4)) * (n >> 1) + q);
    end
    return W'(2 * group + q * (n >> 2) + b);
  endfunction

  function automatic logic [W-1:0] lane_addr(input logic [W-1:0] base, input logic [W-1:0] pair,
                                             input logic [W-1:0] digit, input int lane);
    return base | (lane[0] ? pair : '0) | (lane[1] ? digit : '0) | (lane[2] ? digit << 1 : '0);
  endfunction

  function automatic bit distinct(input logic [ENG_BANKS-1:0][BANK_W-1:0] map);
    for (int i = 0; i < ENG_BANKS; i++)
    for (int j = i + 1; j < ENG_BANKS; j++) if (map[i] == map[j]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit consistent(
      input logic [W-1:0] base, input logic [W-1:0] pair, input logic [W-1:0] digit,
      input logic [ENG_BANKS-1:0][BANK_W-1:0] bol, input logic [ENG_BANKS-1:0][BANK_W-1:0] lob,
      input logic [ENG_BANKS-1:0][ENG_ROW_W-1:0] rows, input int m);
    logic [W-1:0] x;
    for (int lane = 0; lane < ENG_BANKS; lane++) begin
      x = lane_addr(base, pair, digit, lane);
      if (bol[lane] != ref_bank(x) || lob[bol[lane]] != 3'(lane)) return 1'b0;
      if (rows[bol[lane]] != x[W-1:3] || 32'(x) >= (1 << m)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit read_order(input logic [W-1:0] base, input logic [W-1:0] pair,
                                    input logic [W-1:0] digit, input int m, input int stage_num,
                                    input int group);
    for (int lane = 0; lane < ENG_BANKS; lane++) begin
      if (lane_addr(base, pair, digit, lane) != ref_position(m, stage_num, group, lane)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit write_order(input logic [W-1:0] base, input logic [W-1:0] pair,
                                     input logic [W-1:0] digit, input int m, input int stage_num,
                                     input int group);
    logic [W-1:0] x;
    for (int lane = 0; lane < ENG_BANKS; lane++) begin
      x = ref_position(m, stage_num, group, lane);
      if (stage_num == (m + 1) / 2) x = ref_reverse(x, m);
      if (lane_addr(base, pair, digit, lane) != x) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Count write groups of the current stage
  int wr_group_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wr_group_r <= 0;
    else if (i_bf_out_valid) wr_group_r <= i_bf_out_last ? 0 : wr_group_r + 1;
  end

  // Bank rows seen in the current run of N/8 accesses on each stream
  bit rd_seen[ENG_BANKS] [ENG_ROWS];
  bit wr_seen[ENG_BANKS] [ENG_ROWS];
  bit ul_seen[ ENG_ROWS];
  int rd_n_r, wr_n_r, ul_n_r;
  bit rd_twice, wr_twice, ul_twice;
  bit rd_end, wr_end, ul_end;

  always_comb begin
    rd_twice = 1'b0;
    wr_twice = 1'b0;
    for (int bank = 0; bank < ENG_BANKS; bank++) begin
      if (rd_seen[bank][o_rd_row[bank]]) rd_twice = 1'b1;
      if (wr_seen[bank][o_wr_row[bank]]) wr_twice = 1'b1;
    end
    ul_twice = ul_seen[o_ul_row];
    rd_end   = o_rd_en && (rd_n_r == (1 << log2n_r) / 8 - 1);
    wr_end   = o_wr_en && (wr_n_r == (1 << log2n_r) / 8 - 1);
    ul_end   = o_ul_en && (ul_n_r == (1 << ul_log2n_r) / 8 - 1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_n_r  <= 0;
      wr_n_r  <= 0;
      ul_n_r  <= 0;
      rd_seen <= '{default: '0};
      wr_seen <= '{default: '0};
      ul_seen <= '{default: '0};
    end else begin
      if (o_rd_en) begin
        rd_n_r <= rd_end ? 0 : rd_n_r + 1;
        for (int bank = 0; bank < ENG_BANKS; bank++) rd_seen[bank][o_rd_row[bank]] <= !rd_end;
        if (rd_end) rd_seen <= '{default: '0};
      end
      if (o_wr_en) begin
        wr_n_r <= wr_end ? 0 : wr_n_r + 1;
        for (int bank = 0; bank < ENG_BANKS; bank++) wr_seen[bank][o_wr_row[bank]] <= !wr_end;
        if (wr_end) wr_seen <= '{default: '0};
      end
      if (o_ul_en) begin
        ul_n_r <= ul_end ? 0 : ul_n_r + 1;
        ul_seen[o_ul_row] <= !ul_end;
        if (ul_end) ul_seen <= '{default: '0};
      end
    end
  end

  // Eight banks per group
  a_sva_rd_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_issue |-> rd_rank_ok && distinct(
      rd_bol
  ));
  a_sva_wr_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bf_out_valid |-> wr_rank_ok && distinct(
      wr_bol
  ));
  a_sva_ul_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ul_issue |-> ul_rank_ok && distinct(
      ul_bol
  ));

  // Bank, row and lane maps agree with the lane addresses
  a_sva_rd_maps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_issue |-> consistent(
      rd_addr, rd_pair_r, rd_digit_r, rd_bol, rd_lob, rd_rows, int'(log2n_r)
  ));
  a_sva_wr_maps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bf_out_valid |-> consistent(
      wr_addr, wr_pair_r, wr_digit_r, wr_bol, wr_lob, wr_rows, int'(log2n_r)
  ));
  a_sva_ul_maps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ul_issue |-> consistent(
      ul_addr, W'(1), W'(2), ul_bol, ul_lob, ul_rows, int'(ul_log2n_r)
  ) && ul_rows == {ENG_BANKS{ul_rows[0]}});

  // Read positions and write order against the definitions
  a_sva_rd_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_issue |-> read_order(
      rd_addr, rd_pair_r, rd_digit_r, int'(log2n_r), int'(stage_r), int'(rd_cnt_r)
  ));
  a_sva_wr_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bf_out_valid |-> write_order(
      wr_addr, wr_pair_r, wr_digit_r, int'(log2n_r), int'(stage_r), wr_group_r
  ));

  // Every bank row once per run of N/8 accesses
  a_sva_rd_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_en |-> !rd_twice);
  a_sva_wr_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_en |-> !wr_twice);
  a_sva_ul_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ul_en |-> !ul_twice);

  // Stage reads come in one unbroken run of N/8 groups
  a_sva_rd_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_en && !rd_end |=> o_rd_en);

  // One stream per set in a cycle
  a_sva_set_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_rd_en && o_wr_en && o_rd_set == o_wr_set) && !(o_ul_en && o_wr_en && o_ul_set == o_wr_set)
      && !(o_ul_en && o_rd_en && o_ul_set == o_rd_set));

endmodule

bind hth_fft_seq hth_fft_seq_sva u_seq_sva (.*);
