// Channel activity in the DMA

module hth_dma_busy
  import hth_pkg::*;
#(
    parameter int unsigned HELD_W = 11
) (
    input logic i_clk,
    input logic i_rst_n,

    // Beats taken
    input logic      [NUM_ENG-1:0] i_rec_take,
    input rec_beat_t [NUM_ENG-1:0] i_rec,
    input logic                    i_cap_take,
    input logic      [   CH_W-1:0] i_cap_ch,

    // Records dropped after their last beat, records published and captures retired
    input logic [NUM_ENG-1:0]           i_drop_end,
    input logic [NUM_ENG-1:0][CH_W-1:0] i_drop_ch,
    input logic [ NUM_CH-1:0]           i_rec_pub,
    input logic                         i_cap_retire,
    input logic [   CH_W-1:0]           i_retire_ch,

    output logic [NUM_CH-1:0] o_busy
);

  logic [NUM_CH-1:0][HELD_W-1:0] rec_held_r;
  logic [NUM_CH-1:0][HELD_W-1:0] rec_held_nxt;
  logic [NUM_CH-1:0]             cap_open_r;
  logic [NUM_CH-1:0]             cap_open_nxt;
  logic [NUM_CH-1:0]             take_ch;
  logic [NUM_CH-1:0]             busy_r;

  // Mark the channels whose beats are taken in this cycle
  always_comb begin
    take_ch = '0;
    for (int s = 0; s < NUM_ENG; s++) begin
      if (i_rec_take[s]) begin
        take_ch[i_rec[s].ch] = 1'b1;
      end
    end
    if (i_cap_take) begin
      take_ch[i_cap_ch] = 1'b1;
    end
  end

  // Count records from their first beat to their drop or their publication
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      rec_held_nxt[c] = rec_held_r[c];
      for (int s = 0; s < NUM_ENG; s++) begin
        if (i_rec_take[s] && i_rec[s].first && i_rec[s].ch == CH_W'(c)) begin
          rec_held_nxt[c] = rec_held_nxt[c] + 1'b1;
        end
        if (i_drop_end[s] && i_drop_ch[s] == CH_W'(c)) begin
          rec_held_nxt[c] = rec_held_nxt[c] - 1'b1;
        end
      end
      if (i_rec_pub[c]) begin
        rec_held_nxt[c] = rec_held_nxt[c] - 1'b1;
      end
    end
  end

  // Hold a capture from its first beat until its header burst retires
  always_comb begin
    cap_open_nxt = cap_open_r;
    for (int c = 0; c < NUM_CH; c++) begin
      if (i_cap_take && i_cap_ch == CH_W'(c)) begin
        cap_open_nxt[c] = 1'b1;
      end else if (i_cap_retire && i_retire_ch == CH_W'(c)) begin
        cap_open_nxt[c] = 1'b0;
      end
    end
  end

  // Register busy, which starts in the cycle after the first beat is taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_held_r <= '0;
      cap_open_r <= '0;
      busy_r     <= '0;
    end else begin
      rec_held_r <= rec_held_nxt;
      cap_open_r <= cap_open_nxt;
      for (int c = 0; c < NUM_CH; c++) begin
        busy_r[c] <= (rec_held_nxt[c] != '0) || cap_open_nxt[c] || take_ch[c];
      end
    end
  end

  assign o_busy = busy_r;

`ifndef SYNTHESIS
  for (genvar c = 0; c < NUM_CH; c++) begin : g_pub_check
    a_rec_pub_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_pub[c] |-> rec_held_r[c] != '0)
    else $error("hth_dma_busy: record of channel %0d published but none held", c);
  end
  a_cap_retire_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cap_retire |-> cap_open_r[i_retire_ch])
  else $error("hth_dma_busy: capture of channel %0d retired but none held", i_retire_ch);
  a_cap_one_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cap_take && i_cap_retire |-> i_cap_ch != i_retire_ch)
  else $error("hth_dma_busy: capture of channel %0d starts as the last one retires", i_cap_ch);
  a_held_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_rec_take[0] || rec_held_r[i_rec[0].ch] != '1) &&
    (!i_rec_take[1] || rec_held_r[i_rec[1].ch] != '1))
  else $error("hth_dma_busy: record count overflow");
`endif

endmodule
