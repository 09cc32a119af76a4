// Sequencer access proof harness

module hth_formal_seq
  import hth_pkg::*;
  import hth_engine_pkg::*;
#(
    parameter int unsigned LOG2N = 6
) (
    input logic                        i_clk,
    input logic                        i_disp_valid,
    input frame_desc_t                 i_disp_desc,
    input logic                        i_s1_req_ready,
    input logic                        i_s1_go,
    input logic                        i_bf_bound_valid,
    input logic        [  BOUND_W-1:0] i_bf_bound,
    input logic                        i_ul_ready,
    input logic        [          2:0] i_probe_bank,
    input logic        [ENG_ROW_W-1:0] i_probe_row
);

  localparam int unsigned GROUPS = (1 << LOG2N) / 8;
  localparam int unsigned GRP_W = $clog2(GROUPS) + 1;
  localparam int unsigned BF_DELAY = 6;
  localparam int unsigned UL_DEPTH = 4;

  logic rst_n = 1'b0;

  always_ff @(posedge i_clk) rst_n <= 1'b1;

  // Hold the probed bank row
  logic [          2:0] probe_bank;
  logic [ENG_ROW_W-1:0] probe_row;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      probe_bank <= i_probe_bank;
      probe_row  <= i_probe_row;
    end
  end

  frame_desc_t desc;

  always_comb begin
    desc           = i_disp_desc;
    desc.cfg.log2n = LOG2N_W'(LOG2N);
  end

  logic disp_ready;
  logic s1_req_valid;
  s1_req_t s1_req;
  logic s1_valid, s1_last;
  logic bf_valid, bf_last, bf_radix2, bf_stream;
  logic [SHIFT_W-1:0] bf_shift;
  logic [TW_CNT_W-1:0] tw_step, tw_half;
  logic tw_clear;
  logic rd_en, rd_set, rd_data_set;
  logic [7:0][ENG_ROW_W-1:0] rd_row, wr_row;
  logic [7:0][2:0] rd_data_bank, wr_sel, ul_data_bank;
  logic wr_en, wr_set;
  logic ul_en, ul_set, ul_push, ul_push_first, ul_push_last, ul_data_set;
  logic [ENG_ROW_W-1:0] ul_row;
  logic [2:0] ul_count;
  logic ul_pop;
  ul_info_t ul_info;
  eng_stat_t stat;

  // Butterfly pipeline: valid and last six cycles after the input
  logic [BF_DELAY-1:0] bf_valid_pipe, bf_last_pipe;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      bf_valid_pipe <= '0;
      bf_last_pipe  <= '0;
    end else begin
      bf_valid_pipe <= {bf_valid_pipe[BF_DELAY-2:0], bf_valid};
      bf_last_pipe  <= {bf_last_pipe[BF_DELAY-2:0], bf_valid && bf_last};
    end
  end

  // Stage-1 stream: N/8 consecutive beats from a free start
  logic [GRP_W-1:0] beats_r;

  assign s1_valid = bf_stream && (beats_r != '0 || i_s1_go);
  assign s1_last  = s1_valid && (beats_r == GRP_W'(GROUPS - 1));

  always_ff @(posedge i_clk) begin
    if (!rst_n) beats_r <= '0;
    else if (s1_valid) beats_r <= (beats_r == GRP_W'(GROUPS - 1)) ? '0 : beats_r + 1'b1;
  end

  // Unload FIFO occupancy
  logic [2:0] fifo_r;

  assign ul_pop   = (fifo_r != '0) && i_ul_ready;
  assign ul_count = fifo_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) fifo_r <= '0;
    else fifo_r <= fifo_r + 3'(ul_push) - 3'(ul_pop);
  end

  hth_fft_seq u_seq (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_disp_valid    (i_disp_valid),
      .o_disp_ready    (disp_ready),
      .i_disp_desc     (desc),
      .o_s1_req_valid  (s1_req_valid),
      .i_s1_req_ready  (i_s1_req_ready),
      .o_s1_req        (s1_req),
      .i_s1_valid      (s1_valid),
      .i_s1_last       (s1_last),
      .o_bf_valid      (bf_valid),
      .o_bf_last       (bf_last),
      .o_bf_radix2     (bf_radix2),
      .o_bf_stream     (bf_stream),
      .o_bf_shift      (bf_shift),
      .i_bf_out_valid  (bf_valid_pipe[BF_DELAY-1]),
      .i_bf_out_last   (bf_last_pipe[BF_DELAY-1]),
      .i_bf_shift_busy (|bf_valid_pipe[BF_DELAY-2:BF_DELAY-4]),
      .i_bf_bound_valid(i_bf_bound_valid),
      .i_bf_bound      (i_bf_bound),
      .o_tw_clear      (tw_clear),
      .o_tw_step       (tw_step),
      .o_tw_half       (tw_half),
      .o_rd_en         (rd_en),
      .o_rd_set        (rd_set),
      .o_rd_row        (rd_row),
      .o_rd_data_set   (rd_data_set),
      .o_rd_data_bank  (rd_data_bank),
      .o_wr_en         (wr_en),
      .o_wr_set        (wr_set),
      .o_wr_row        (wr_row),
      .o_wr_sel        (wr_sel),
      .o_ul_en         (ul_en),
      .o_ul_set        (ul_set),
      .o_ul_row        (ul_row),
      .o_ul_push       (ul_push),
      .o_ul_push_first (ul_push_first),
      .o_ul_push_last  (ul_push_last),
      .o_ul_data_set   (ul_data_set),
      .o_ul_data_bank  (ul_data_bank),
      .i_ul_count      (ul_count),
      .i_ul_pop        (ul_pop),
      .o_ul_info       (ul_info),
      .o_stat          (stat)
  );

  function automatic logic distinct(input logic [7:0][2:0] map);
    logic ok;
    ok = 1'b1;
    for (int i = 0; i < 8; i++) for (int j = i + 1; j < 8; j++) if (map[i] == map[j]) ok = 1'b0;
    return ok;
  endfunction

  // Count the probe's accesses per run of N/8 accesses on each stream
  logic [GRP_W-1:0] rd_n_r, wr_n_r, ul_n_r;
  logic [1:0] rd_hits_r, wr_hits_r, ul_hits_r;
  logic rd_hit, wr_hit, ul_hit;
  logic rd_end, wr_end, ul_end;

  assign rd_hit = rd_en && (rd_row[probe_bank] == probe_row);
  assign wr_hit = wr_en && (wr_row[probe_bank] == probe_row);
  assign ul_hit = ul_en && (ul_row == probe_row);
  assign rd_end = rd_en && (rd_n_r == GRP_W'(GROUPS - 1));
  assign wr_end = wr_en && (wr_n_r == GRP_W'(GROUPS - 1));
  assign ul_end = ul_en && (ul_n_r == GRP_W'(GROUPS - 1));

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      rd_n_r    <= '0;
      wr_n_r    <= '0;
      ul_n_r    <= '0;
      rd_hits_r <= '0;
      wr_hits_r <= '0;
      ul_hits_r <= '0;
    end else begin
      if (rd_en) begin
        rd_n_r    <= rd_end ? '0 : rd_n_r + 1'b1;
        rd_hits_r <= rd_end ? '0 : rd_hits_r + 2'(rd_hit);
      end
      if (wr_en) begin
        wr_n_r    <= wr_end ? '0 : wr_n_r + 1'b1;
        wr_hits_r <= wr_end ? '0 : wr_hits_r + 2'(wr_hit);
      end
      if (ul_en) begin
        ul_n_r    <= ul_end ? '0 : ul_n_r + 1'b1;
        ul_hits_r <= ul_end ? '0 : ul_hits_r + 2'(ul_hit);
      end
    end
  end

  // Track an unbroken run of stage reads
  logic rd_run_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      rd_run_r <= 1'b0;
    end else begin
      rd_run_r <= rd_en && !rd_end;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) assume (32'(probe_row) < GROUPS);
  end

  // Lanes of every read, write and unload group sit in eight banks
  a_seq_rd_banks :
  assert property (@(posedge i_clk) !rst_n || !bf_valid || bf_stream || distinct(rd_data_bank));
  a_seq_wr_banks :
  assert property (@(posedge i_clk) !rst_n || !bf_valid_pipe[BF_DELAY-1] || distinct(wr_sel));
  a_seq_ul_banks :
  assert property (@(posedge i_clk) !rst_n || !ul_push || distinct(ul_data_bank));

  // Every bank row once per stage on reads and writes, once per result on the unload
  a_seq_rd_once :
  assert property (@(posedge i_clk) !rst_n || (rd_hits_r + 2'(rd_hit) <= 2'd1)
      && (!rd_end || rd_hits_r + 2'(rd_hit) == 2'd1));
  a_seq_wr_once :
  assert property (@(posedge i_clk) !rst_n || (wr_hits_r + 2'(wr_hit) <= 2'd1)
      && (!wr_end || wr_hits_r + 2'(wr_hit) == 2'd1));
  a_seq_ul_once :
  assert property (@(posedge i_clk) !rst_n || (ul_hits_r + 2'(ul_hit) <= 2'd1)
      && (!ul_end || ul_hits_r + 2'(ul_hit) == 2'd1));

  // Stage reads come in one unbroken run of N/8 groups
  a_seq_rd_run :
  assert property (@(posedge i_clk) !rst_n || !rd_run_r || rd_en);

  // One stream per set in a cycle, and the unload FIFO never overflows
  a_seq_set_exclusive :
  assert property (@(posedge i_clk) !rst_n || (!(rd_en && wr_en && rd_set == wr_set)
      && !(ul_en && wr_en && ul_set == wr_set) && !(ul_en && rd_en && ul_set == rd_set)));
  a_seq_fifo_room :
  assert property (@(posedge i_clk) !rst_n || !ul_push || fifo_r < 3'(UL_DEPTH));

  // Reach the end of an unload
  logic [1:0] frames_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) frames_r <= '0;
    else if (ul_end && frames_r != 2'd3) frames_r <= frames_r + 1'b1;
  end

  c_unload :
  cover property (@(posedge i_clk) rst_n && frames_r == 2'd1);
`endif

endmodule
