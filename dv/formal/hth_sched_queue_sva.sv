// Ready queue conservation checker for simulation

module hth_sched_queue_sva
  import hth_pkg::*;
#(
    parameter int unsigned CNT_W  = $clog2(RQ_DEPTH + 1),
    parameter int unsigned OWED_W = CNT_W + 1
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                                 i_push_valid,
    input frame_desc_t                          i_push_desc,
    input logic        [NUM_CH-1:0]             i_pop,
    input logic        [NUM_CH-1:0][ CNT_W-1:0] ram_cnt_r,
    input logic        [NUM_CH-1:0]             fill_busy,
    input logic        [NUM_CH-1:0]             head_valid_r,
    input logic        [NUM_CH-1:0][OWED_W-1:0] owed_r,
    input logic        [NUM_CH-1:0][       2:0] evt_drop_r
);

  // Pushes, pops and reported drops of every channel
  int pushed_r[NUM_CH];
  int popped_r[NUM_CH];
  int dropped_r[NUM_CH];
  bit [NUM_CH-1:0] conserve_ok;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      conserve_ok[ch] = (pushed_r[ch] == popped_r[ch] + dropped_r[ch] + int'(evt_drop_r[ch])
          + int'(owed_r[ch]) + int'(ram_cnt_r[ch]) + int'(fill_busy[ch]) + int'(head_valid_r[ch]));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!i_rst_n) begin
        pushed_r[ch]  <= 0;
        popped_r[ch]  <= 0;
        dropped_r[ch] <= 0;
      end else begin
        pushed_r[ch]  <= pushed_r[ch] + int'(i_push_valid && int'(i_push_desc.ch) == ch);
        popped_r[ch]  <= popped_r[ch] + int'(i_pop[ch]);
        dropped_r[ch] <= dropped_r[ch] + int'(evt_drop_r[ch]);
      end
    end
  end

  // Every push is popped, held or reported dropped, exactly once
  a_sva_queue_conserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &conserve_ok);

endmodule

bind hth_sched_queue hth_sched_queue_sva u_queue_sva (.*);
