// Round-robin pick

module hth_sched_arb #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned IDX_W = $clog2(WIDTH)
) (
    input  logic [WIDTH-1:0] i_req,
    input  logic [IDX_W-1:0] i_ptr,
    output logic             o_valid,
    output logic [IDX_W-1:0] o_idx
);

  logic [WIDTH-1:0] upper;

  // Keep the requests at or above the pointer
  always_comb begin
    for (int unsigned k = 0; k < WIDTH; k++) begin
      upper[k] = i_req[k] && (k >= 32'(i_ptr));
    end
  end

  // Take the lowest request above the pointer, else the lowest overall
  always_comb begin
    o_valid = |i_req;
    o_idx   = '0;
    for (int k = WIDTH - 1; k >= 0; k--) begin
      if (i_req[k]) begin
        o_idx = IDX_W'(k);
      end
    end
    if (|upper) begin
      for (int k = WIDTH - 1; k >= 0; k--) begin
        if (upper[k]) begin
          o_idx = IDX_W'(k);
        end
      end
    end
  end

endmodule
