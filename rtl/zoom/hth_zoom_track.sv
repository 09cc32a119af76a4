// Zoom job tracking beside a fixed pipeline

module hth_zoom_track
  import hth_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_CH-1:0] i_squash,

    input  logic             i_valid,
    input  logic [ CH_W-1:0] i_ch,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    output logic [ CH_W-1:0] o_ch,
    output logic [WIDTH-1:0] o_data
);

  logic [DEPTH-1:0]            valid_r;
  logic [DEPTH-1:0][ CH_W-1:0] ch_r;
  logic [DEPTH-1:0][WIDTH-1:0] data_r;

  // Advance, dropping the jobs of a restarted channel
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r[0] <= i_valid && !i_squash[i_ch];
      for (int s = 1; s < DEPTH; s++) begin
        valid_r[s] <= valid_r[s-1] && !i_squash[ch_r[s-1]];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    ch_r   <= {ch_r[DEPTH-2:0], i_ch};
    data_r <= {data_r[DEPTH-2:0], i_data};
  end

  assign o_valid = valid_r[DEPTH-1] && !i_squash[ch_r[DEPTH-1]];
  assign o_ch    = ch_r[DEPTH-1];
  assign o_data  = data_r[DEPTH-1];

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2)
    else $error("hth_zoom_track: DEPTH must be at least 2");
  end
`endif

endmodule
