// FFT engine

module hth_engine
  import hth_pkg::*;
  import hth_engine_pkg::*;
#(
    parameter int unsigned ENG_ID = 0
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_disp_valid,
    output logic                     o_disp_ready,
    input  frame_desc_t              i_disp_desc,
    output logic                     o_s1_req_valid,
    input  logic                     i_s1_req_ready,
    output s1_req_t                  o_s1_req,
    input  s1_stream_t               i_s1,
    output logic                     o_ul_valid,
    input  logic                     i_ul_ready,
    output cplx_t       [ LANES-1:0] o_ul_row,
    output logic                     o_ul_first,
    output logic                     o_ul_last,
    output ul_info_t                 o_ul_info,
    output eng_stat_t                o_stat,
    output logic        [NUM_CH-1:0] o_busy
);

  logic rst_n;

  // Registered reset
  hth_rst_dist u_rst_dist (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_n)
  );

  localparam int unsigned NUM_SETS = 2;
  localparam int unsigned UL_DEPTH = 4;
  localparam int unsigned UL_W = LANES * WORD_W + 2;

  // Sequencer to datapath
  logic                                                bf_valid;
  logic                                                bf_last;
  logic                                                bf_radix2;
  logic                                                bf_stream;
  logic  [  SHIFT_W-1:0]                               bf_shift;
  logic                                                bf_out_valid;
  logic                                                bf_out_last;
  cplx_t [    LANES-1:0]                               bf_out;
  logic                                                bf_shift_busy;
  logic                                                bf_bound_valid;
  logic  [  BOUND_W-1:0]                               bf_bound;
  cplx_t [    LANES-1:0]                               bf_in;
  logic                                                tw_clear;
  logic  [ TW_CNT_W-1:0]                               tw_step;
  logic  [ TW_CNT_W-1:0]                               tw_half;
  twid_t [ NUM_TWID-1:0]                               twid;

  // Set ports
  logic                                                rd_en;
  logic                                                rd_set;
  logic  [ENG_BANKS-1:0][ENG_ROW_W-1:0]                rd_row;
  logic                                                rd_data_set;
  logic  [ENG_BANKS-1:0][   BANK_W-1:0]                rd_data_bank;
  logic                                                wr_en;
  logic                                                wr_set;
  logic  [ENG_BANKS-1:0][ENG_ROW_W-1:0]                wr_row;
  logic  [ENG_BANKS-1:0][   BANK_W-1:0]                wr_sel;
  logic  [ENG_BANKS-1:0][   WORD_W-1:0]                wr_data_r;
  logic                                                ul_en;
  logic                                                ul_set;
  logic  [ENG_ROW_W-1:0]                               ul_row;
  logic                                                ul_push;
  logic                                                ul_push_first;
  logic                                                ul_push_last;
  logic                                                ul_data_set;
  logic  [ENG_BANKS-1:0][   BANK_W-1:0]                ul_data_bank;
  logic  [          2:0]                               ul_count;
  logic                                                ul_pop;
  logic  [ NUM_SETS-1:0][ENG_BANKS-1:0][   WORD_W-1:0] rdata;
  logic  [ NUM_SETS-1:0][ENG_BANKS-1:0]                ram_en;
  logic  [ NUM_SETS-1:0][ENG_BANKS-1:0]                ram_we;
  logic  [ NUM_SETS-1:0][ENG_BANKS-1:0][ENG_ROW_W-1:0] ram_addr;
  logic  [    LANES-1:0][   WORD_W-1:0]                rd_lane;
  logic  [    LANES-1:0][   WORD_W-1:0]                ul_lane;
  logic  [     UL_W-1:0]                               ul_push_data;
  logic  [     UL_W-1:0]                               ul_pop_data;
  logic                                                ul_fifo_ready;
  logic                                                ul_fifo_valid;

  hth_fft_seq #(
      .ENG_ID(ENG_ID)
  ) u_seq (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_disp_valid    (i_disp_valid),
      .o_disp_ready    (o_disp_ready),
      .i_disp_desc     (i_disp_desc),
      .o_s1_req_valid  (o_s1_req_valid),
      .i_s1_req_ready  (i_s1_req_ready),
      .o_s1_req        (o_s1_req),
      .i_s1_valid      (i_s1.valid),
      .i_s1_last       (i_s1.last),
      .o_bf_valid      (bf_valid),
      .o_bf_last       (bf_last),
      .o_bf_radix2     (bf_radix2),
      .o_bf_stream     (bf_stream),
      .o_bf_shift      (bf_shift),
      .i_bf_out_valid  (bf_out_valid),
      .i_bf_out_last   (bf_out_last),
      .i_bf_shift_busy (bf_shift_busy),
      .i_bf_bound_valid(bf_bound_valid),
      .i_bf_bound      (bf_bound),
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
      .o_ul_info       (o_ul_info),
      .o_stat          (o_stat)
  );

  hth_twiddle u_twiddle (
      .i_clk    (i_clk),
      .i_rst_n  (rst_n),
      .i_clear  (tw_clear),
      .i_advance(bf_valid),
      .i_step   (tw_step),
      .i_half   (tw_half),
      .o_twid   (twid)
  );

  // Route the read data of each lane from its bank
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      rd_lane[lane] = rdata[rd_data_set][rd_data_bank[lane]];
      ul_lane[lane] = rdata[ul_data_set][ul_data_bank[lane]];
    end
  end

  // Take the stage-1 inputs from the stream and the set's words afterwards
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (bf_stream) begin
        bf_in[lane] = i_s1.prod[lane];
      end else begin
        bf_in[lane].re = rd_lane[lane][WORD_W-1:DATA_W];
        bf_in[lane].im = rd_lane[lane][DATA_W-1:0];
      end
    end
  end

  hth_bfly u_bfly (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_valid      (bf_valid),
      .i_last       (bf_last),
      .i_radix2     (bf_radix2),
      .i_lane       (bf_in),
      .i_twid       (twid),
      .i_shift      (bf_shift),
      .o_valid      (bf_out_valid),
      .o_last       (bf_out_last),
      .o_lane       (bf_out),
      .o_shift_busy (bf_shift_busy),
      .o_bound_valid(bf_bound_valid),
      .o_bound      (bf_bound)
  );

  // Register each bank's write word from its lane
  always_ff @(posedge i_clk) begin
    if (bf_out_valid) begin
      for (int bank = 0; bank < ENG_BANKS; bank++) begin
        wr_data_r[bank] <= bf_out[wr_sel[bank]];
      end
    end
  end

  // Give each set to the one stream that uses it in this cycle
  always_comb begin
    for (int set = 0; set < NUM_SETS; set++) begin
      for (int bank = 0; bank < ENG_BANKS; bank++) begin
        ram_we[set][bank] = wr_en && (wr_set == set[0]);
        ram_en[set][bank] = ram_we[set][bank] || (rd_en && (rd_set == set[0]))
            || (ul_en && (ul_set == set[0]));
        if (ram_we[set][bank]) begin
          ram_addr[set][bank] = wr_row[bank];
        end else if (rd_en && (rd_set == set[0])) begin
          ram_addr[set][bank] = rd_row[bank];
        end else begin
          ram_addr[set][bank] = ul_row;
        end
      end
    end
  end

  for (genvar set = 0; set < NUM_SETS; set++) begin : g_set
    for (genvar bank = 0; bank < ENG_BANKS; bank++) begin : g_bank
      hth_ram_sp #(
          .DEPTH(ENG_ROWS),
          .WIDTH(WORD_W)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (ram_en[set][bank]),
          .i_we   (ram_we[set][bank]),
          .i_addr (ram_addr[set][bank]),
          .i_wdata(wr_data_r[bank]),
          .i_wmask({WORD_W{1'b1}}),
          .o_rdata(rdata[set][bank])
      );
    end
  end

  // Unload rows through a small FIFO, so back-pressure never stalls a RAM read
  assign ul_push_data = {ul_push_first, ul_push_last, ul_lane};

  hth_fifo #(
      .WIDTH(UL_W),
      .DEPTH(UL_DEPTH)
  ) u_ul_fifo (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_valid(ul_push),
      .o_ready(ul_fifo_ready),
      .i_data (ul_push_data),
      .o_valid(ul_fifo_valid),
      .i_ready(i_ul_ready),
      .o_data (ul_pop_data),
      .o_count(ul_count)
  );

  // Mark the channels of the accepted, computing and held frames, and none in reset
  always_comb begin
    o_busy = '0;
    if (i_disp_valid && o_disp_ready) begin
      o_busy[i_disp_desc.ch] = 1'b1;
    end
    if (o_stat.computing) begin
      o_busy[o_stat.ch_compute] = 1'b1;
    end
    if (o_stat.result_held) begin
      o_busy[o_stat.ch_result] = 1'b1;
    end
    if (!rst_n) begin
      o_busy = '0;
    end
  end

  // Offer rows straight from the FIFO, which is empty from the first edge in reset
  assign o_ul_valid = ul_fifo_valid;
  assign ul_pop     = o_ul_valid && i_ul_ready;
  assign o_ul_first = ul_pop_data[UL_W-1];
  assign o_ul_last  = ul_pop_data[UL_W-2];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_ul_row[lane].re = ul_pop_data[lane*WORD_W+DATA_W+:DATA_W];
      o_ul_row[lane].im = ul_pop_data[lane*WORD_W+:DATA_W];
    end
  end

`ifndef SYNTHESIS
  // One stream per set in a cycle, so no bank sees two accesses
  a_set_exclusive :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
      32'(wr_en && wr_set == 1'b0) + 32'(rd_en && rd_set == 1'b0) + 32'(ul_en && ul_set == 1'b0) <= 1
      && 32'(wr_en && wr_set == 1'b1) + 32'(rd_en && rd_set == 1'b1) + 32'(ul_en && ul_set == 1'b1) <= 1)
  else $error("hth_engine %0d: two streams on one set", ENG_ID);

  a_ul_fifo_room :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n) ul_push |-> ul_fifo_ready)
  else $error("hth_engine %0d: unload FIFO overflow", ENG_ID);

  a_stream_exclusive :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n) !(i_s1.valid && !bf_stream))
  else $error("hth_engine %0d: stage-1 beat while not streaming", ENG_ID);

  a_ul_stable :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
      o_ul_valid && !i_ul_ready |=> o_ul_valid && $stable(
      o_ul_row
  ) && $stable(
      o_ul_first
  ) && $stable(
      o_ul_last
  ))
  else $error("hth_engine %0d: unload row changed while stalled", ENG_ID);

  // Busy covers every frame from its accept to its last unloaded row
  a_busy_accept :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
      i_disp_valid && o_disp_ready |-> o_busy[i_disp_desc.ch])
  else $error("hth_engine %0d: accepted frame not marked busy", ENG_ID);

  a_busy_unload :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n) o_ul_valid |-> o_busy[o_ul_info.desc.ch])
  else $error("hth_engine %0d: unload row of a channel not marked busy", ENG_ID);

  a_busy_held :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
      o_stat.computing || o_stat.result_held |-> o_busy != '0)
  else $error("hth_engine %0d: frame held with no channel busy", ENG_ID);

  a_disp_accept :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n) o_stat.accept == o_disp_ready)
  else $error("hth_engine %0d: accept differs from ready", ENG_ID);
`endif

endmodule
