// Scheduler order and accounting checker for simulation

module hth_sched_sva
  import hth_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic        [ NUM_CH-1:0] i_enable,
    input logic                      i_frm_valid,
    input frame_desc_t               i_frm_desc,
    input logic        [NUM_ENG-1:0] o_disp_valid,
    input logic        [NUM_ENG-1:0] i_disp_ready,
    input frame_desc_t [NUM_ENG-1:0] o_disp_desc,
    input logic        [ NUM_CH-1:0] o_busy,
    input ch_evt_t     [ NUM_CH-1:0] o_evt
);

  // New offers: no offer was left waiting on the engine
  logic [NUM_ENG-1:0] wait_r;
  logic [NUM_ENG-1:0] offer;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wait_r <= '0;
    else wait_r <= o_disp_valid & ~i_disp_ready;
  end

  assign offer = o_disp_valid & ~wait_r;

  // Per channel: last offered number, counts and the pushed numbers not yet offered
  bit                any_r     [NUM_CH];
  logic [ SEQ_W-1:0] last_r    [NUM_CH];
  int                pushed_r  [NUM_CH];
  int                offered_r [NUM_CH];
  int                dropped_r [NUM_CH];
  bit                kept_r    [NUM_CH];
  logic [ SEQ_W-1:0] pending_q [NUM_CH] [$];
  bit   [NUM_CH-1:0] order_ok;
  bit   [NUM_CH-1:0] skip_ok;
  bit   [NUM_CH-1:0] count_ok;
  bit   [NUM_CH-1:0] one_offer;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      int offers;
      order_ok[ch] = 1'b1;
      skip_ok[ch]  = 1'b1;
      offers       = 0;
      for (int e = 0; e < NUM_ENG; e++) begin
        if (offer[e] && int'(o_disp_desc[e].ch) == ch) begin
          offers++;
          if (any_r[ch] && int'(o_disp_desc[e].seq - last_r[ch]) <= 0) order_ok[ch] = 1'b0;
          if (kept_r[ch] && dropped_r[ch] == 0
              && (pending_q[ch].size() == 0 || pending_q[ch][0] != o_disp_desc[e].seq)) begin
            skip_ok[ch] = 1'b0;
          end
        end
      end
      one_offer[ch] = (offers <= 1);
      count_ok[ch]  = (offered_r[ch] + dropped_r[ch] <= pushed_r[ch]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        any_r[ch]     <= 1'b0;
        pushed_r[ch]  <= 0;
        offered_r[ch] <= 0;
        dropped_r[ch] <= 0;
        kept_r[ch]    <= 1'b1;
        pending_q[ch].delete();
      end
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (!i_enable[ch]) kept_r[ch] <= 1'b0;
        dropped_r[ch] <= dropped_r[ch] + int'(o_evt[ch].frame_drop);
        for (int e = 0; e < NUM_ENG; e++) begin
          if (offer[e] && int'(o_disp_desc[e].ch) == ch) begin
            any_r[ch]     <= 1'b1;
            last_r[ch]    <= o_disp_desc[e].seq;
            offered_r[ch] <= offered_r[ch] + 1;
            if (pending_q[ch].size() != 0) void'(pending_q[ch].pop_front());
          end
        end
      end
      if (i_frm_valid) begin
        pushed_r[i_frm_desc.ch] <= pushed_r[i_frm_desc.ch] + 1;
        pending_q[i_frm_desc.ch].push_back(i_frm_desc.seq);
      end
    end
  end

  // One new offer of a channel at a time, in push order
  a_sva_sched_one_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &one_offer);
  a_sva_sched_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &order_ok);

  // Offers hold until taken
  for (genvar e = 0; e < NUM_ENG; e++) begin : g_engine
    a_sva_sched_offer_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_disp_valid[e] && !i_disp_ready[e] |=> o_disp_valid[e] && $stable(
        o_disp_desc[e]
    ));
  end

  // A channel with a push is busy in the next cycle, and one with an offer at once
  logic [NUM_CH-1:0] busy_ok;
  logic              push_r;
  logic [  CH_W-1:0] push_ch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) push_r <= 1'b0;
    else push_r <= i_frm_valid;
    push_ch_r <= i_frm_desc.ch;
  end

  always_comb begin
    busy_ok = '1;
    if (push_r && !o_busy[push_ch_r]) busy_ok[push_ch_r] = 1'b0;
    for (int e = 0; e < NUM_ENG; e++) begin
      if (o_disp_valid[e] && !o_busy[o_disp_desc[e].ch]) busy_ok[o_disp_desc[e].ch] = 1'b0;
    end
  end

  a_sva_sched_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &busy_ok);

  // Offers and reported drops never outnumber the pushes
  a_sva_sched_accounting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &count_ok);

  // While a channel stayed enabled and lost nothing, each offer is its next push
  a_sva_sched_no_skip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &skip_ok);

endmodule

bind hth_sched hth_sched_sva u_sched_sva (.*);
