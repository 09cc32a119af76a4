// Earliest deadline first choice

module hth_zoom_edf #(
    parameter int unsigned ENTRIES = 8,
    parameter int unsigned KEY_W   = 16,
    parameter int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input  logic [ENTRIES-1:0]            i_valid,
    input  logic [ENTRIES-1:0][KEY_W-1:0] i_key,
    output logic                          o_any,
    output logic [INDEX_W-1:0]            o_index
);

  localparam int unsigned LEVELS = $clog2(ENTRIES);
  localparam int unsigned LEAVES = 1 << LEVELS;

  // Tree of pairwise minima; the lower index wins a tie
  logic [2*LEAVES-1:1]              node_valid;
  logic [2*LEAVES-1:1][  KEY_W-1:0] node_key;
  logic [2*LEAVES-1:1][INDEX_W-1:0] node_index;

  always_comb begin
    for (int n = 0; n < LEAVES; n++) begin
      node_valid[LEAVES+n] = (n < ENTRIES) ? i_valid[n] : 1'b0;
      node_key[LEAVES+n]   = (n < ENTRIES) ? i_key[n] : '1;
      node_index[LEAVES+n] = INDEX_W'(n);
    end
    for (int n = LEAVES - 1; n >= 1; n--) begin
      if (node_valid[2*n] && (!node_valid[2*n+1] || node_key[2*n] <= node_key[2*n+1])) begin
        node_valid[n] = 1'b1;
        node_key[n]   = node_key[2*n];
        node_index[n] = node_index[2*n];
      end else begin
        node_valid[n] = node_valid[2*n+1];
        node_key[n]   = node_key[2*n+1];
        node_index[n] = node_index[2*n+1];
      end
    end
  end

  assign o_any   = node_valid[1];
  assign o_index = node_index[1];

endmodule
