// Commit hold during a histogram rebuild

module hth_regs_hist_hold
  import hth_pkg::*;
  import hth_regs_pkg::*;
#(
    parameter int unsigned RISE_CYCLES = 3
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic      [NUM_CH-1:0] i_enable,
    input  logic      [NUM_CH-1:0] i_take,
    input  hist_cfg_t [NUM_CH-1:0] i_shadow,
    input  hist_cfg_t [NUM_CH-1:0] i_committed,
    input  logic      [NUM_CH-1:0] i_geom_busy,
    input  logic      [NUM_CH-1:0] i_hist_busy,
    output logic      [NUM_CH-1:0] o_block
);

  localparam int unsigned WAIT_W = $clog2(RISE_CYCLES + 2);

  logic [NUM_CH-1:0]             geom_busy_r;
  logic [NUM_CH-1:0]             hist_busy_r;
  logic [NUM_CH-1:0]             wait_r;
  logic [NUM_CH-1:0]             seen_r;
  logic [NUM_CH-1:0][WAIT_W-1:0] count_r;
  logic [NUM_CH-1:0]             geom_take;

  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      geom_take[ch] = i_take[ch] && hist_geom_change(i_shadow[ch], i_committed[ch]);
    end
  end

  // Register the histogram unit's rebuild busy and the held partition
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      geom_busy_r <= '0;
      hist_busy_r <= '0;
    end else begin
      geom_busy_r <= i_geom_busy;
      hist_busy_r <= i_hist_busy;
    end
  end

  // Wait from the take of a geometry change until the rebuild has been seen to start and end.
  // The histogram unit raises its busy within two cycles of the take pulse, so the wait also ends
  // if the registered copy stays low past that, and an assertion flags it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r  <= '0;
      seen_r  <= '0;
      count_r <= '0;
    end else begin
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        if (!i_enable[ch]) begin
          wait_r[ch]  <= 1'b0;
          seen_r[ch]  <= 1'b0;
          count_r[ch] <= '0;
        end else if (geom_take[ch]) begin
          wait_r[ch]  <= 1'b1;
          seen_r[ch]  <= 1'b0;
          count_r[ch] <= '0;
        end else if (wait_r[ch]) begin
          if (geom_busy_r[ch]) begin
            seen_r[ch] <= 1'b1;
          end else if (seen_r[ch] || count_r[ch] == WAIT_W'(RISE_CYCLES + 1)) begin
            wait_r[ch] <= 1'b0;
          end
          if (count_r[ch] != WAIT_W'(RISE_CYCLES + 1)) begin
            count_r[ch] <= count_r[ch] + WAIT_W'(1);
          end
        end
      end
    end
  end

  // Hold a geometry change during the rebuild, and a histogram turned on while the last is held
  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      o_block[ch] = (hist_geom_change(i_shadow[ch], i_committed[ch]) &&
                     (wait_r[ch] || geom_busy_r[ch])) ||
          (i_shadow[ch].en && !i_committed[ch].en && hist_busy_r[ch]);
    end
  end

`ifndef SYNTHESIS
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_check
    a_rebuild_starts :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      geom_take[ch] |-> ##[1:RISE_CYCLES] i_geom_busy[ch] || !i_enable[ch])
    else $error("hth_regs_hist_hold: no rebuild of channel %0d after a geometry change", ch);
  end
`endif

endmodule
