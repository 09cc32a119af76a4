// Draining state of the channels

module hth_regs_drain
  import hth_pkg::*;
#(
    parameter int unsigned QUIET_CYCLES = 8
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic [NUM_CH-1:0] i_disable,
    input  logic [NUM_CH-1:0] i_ch_busy,
    output logic [NUM_CH-1:0] o_draining
);

  localparam int unsigned QUIET_W = $clog2(QUIET_CYCLES + 1);

  logic [NUM_CH-1:0]              draining_r;
  logic [NUM_CH-1:0][QUIET_W-1:0] quiet_r;
  logic [NUM_CH-1:0]              drain_end;

  // End draining in the cycle that completes the run of quiet cycles
  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      drain_end[ch] = draining_r[ch] && !i_ch_busy[ch] &&
          (quiet_r[ch] == QUIET_W'(QUIET_CYCLES - 1));
    end
  end

  // Count the quiet cycles of each draining channel
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      draining_r <= '0;
      quiet_r    <= '0;
    end else begin
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        if (i_disable[ch]) begin
          draining_r[ch] <= 1'b1;
          quiet_r[ch]    <= '0;
        end else if (drain_end[ch]) begin
          draining_r[ch] <= 1'b0;
          quiet_r[ch]    <= '0;
        end else if (!draining_r[ch] || i_ch_busy[ch]) begin
          quiet_r[ch] <= '0;
        end else begin
          quiet_r[ch] <= quiet_r[ch] + QUIET_W'(1);
        end
      end
    end
  end

  assign o_draining = draining_r;

`ifndef SYNTHESIS
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_check
    a_quiet_ends :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (draining_r[ch] && !i_ch_busy[ch])[*QUIET_CYCLES] |=> !draining_r[ch])
    else
      $error("hth_regs_drain: channel %0d still draining after %0d quiet cycles", ch, QUIET_CYCLES);
    a_busy_holds :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      draining_r[ch] && i_ch_busy[ch] |=> draining_r[ch])
    else $error("hth_regs_drain: channel %0d left draining while busy", ch);
  end
`endif

endmodule
