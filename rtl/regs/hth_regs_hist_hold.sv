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

  logic [NUM_CH-1:0] geom_busy_r;
  logic [NUM_CH-1:0] hist_busy_r;
  logic [NUM_CH-1:0] geom_take;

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

  // Hold a geometry change during the rebuild, and a histogram turned on while the last is held.
  // The registered busy alone covers the rebuild's start, because the next geometry change needs
  // a shadow write and a commit write after the take, and its request comes after the busy.
  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      o_block[ch] = (hist_geom_change(i_shadow[ch], i_committed[ch]) && geom_busy_r[ch]) ||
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
