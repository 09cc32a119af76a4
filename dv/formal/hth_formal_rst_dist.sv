// Reset distribution seen by the proofs

// The proofs reset the unit once, at their start, and check it from then on. They read
// this module in place of the unit's registered reset distribution, so the unit leaves
// reset with the harness, as it did before the distribution. The distribution's own
// delay and its assertion are checked in simulation.
module hth_rst_dist #(
    parameter int unsigned STAGES = 2
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_rst_n
);

  assign o_rst_n = i_rst_n;

  logic unused;
  assign unused = ^{i_clk, 32'(STAGES)};

endmodule
