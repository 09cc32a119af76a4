// Registered reset distribution

module hth_rst_dist #(
    parameter int unsigned STAGES = 2
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_rst_n
);

  logic [STAGES-1:0] stage_r;

  // Enter reset with the port, leave it STAGES clocks later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[STAGES-2:0], 1'b1};
    end
  end

  assign o_rst_n = stage_r[STAGES-1];

`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 2)
    else $error("hth_rst_dist: STAGES must be at least 2");
  end

  a_follows_port :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_rst_n)
  else $error("hth_rst_dist: reset not distributed in the clock after the port");
`endif

endmodule
