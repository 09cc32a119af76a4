// Service bound checker of reserved channels

module hth_formal_sched_bound
  import hth_pkg::*;
#(
    parameter int unsigned WAIT_W = 20
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic        [ NUM_CH-1:0]             i_check,
    input  logic        [ NUM_CH-1:0][WAIT_W-1:0] i_bound,
    input  logic        [NUM_ENG-1:0]             i_disp_valid,
    input  logic        [NUM_ENG-1:0]             i_disp_ready,
    input  frame_desc_t [NUM_ENG-1:0]             i_disp_desc,
    input  ch_evt_t     [ NUM_CH-1:0]             i_evt,
    output logic        [ NUM_CH-1:0][WAIT_W-1:0] o_wait
);

  localparam int unsigned CNT_W = 8;

  logic [NUM_CH-1:0][ CNT_W-1:0] queued_r;
  logic [NUM_CH-1:0][WAIT_W-1:0] wait_r;
  logic [NUM_CH-1:0]             taken;

  // Find the dispatches of every channel
  always_comb begin
    taken = '0;
    for (int unsigned e = 0; e < NUM_ENG; e++) begin
      if (i_disp_valid[e] && i_disp_ready[e]) begin
        taken[i_disp_desc[e].ch] = 1'b1;
      end
    end
  end

  // Count the frames taken into each queue and the age of its head
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_r <= '0;
      wait_r   <= '0;
    end else begin
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        logic [CNT_W-1:0] count;
        count = queued_r[ch] + CNT_W'(i_evt[ch].frame_queued) - CNT_W'(taken[ch]);
        if (!i_check[ch]) begin
          count = '0;
        end
        queued_r[ch] <= count;

        // The queued event trails the push by one cycle, so a new head starts one cycle old
        if (!i_check[ch] || count == '0) begin
          wait_r[ch] <= '0;
        end else if (taken[ch]) begin
          wait_r[ch] <= WAIT_W'(1);
        end else if (queued_r[ch] == '0) begin
          wait_r[ch] <= WAIT_W'(2);
        end else if (wait_r[ch] != '1) begin
          wait_r[ch] <= wait_r[ch] + 1'b1;
        end
      end
    end
  end

  assign o_wait = wait_r;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_check
    a_sched_bound :
    assert property (@(posedge i_clk) !i_rst_n || !i_check[ch] || wait_r[ch] <= i_bound[ch]);
  end

endmodule
