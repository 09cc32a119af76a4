// Partition space check per channel

module hth_intake_space
  import hth_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input static_cfg_t [ NUM_CH-1:0]             i_static_cfg,
    input logic        [ NUM_CH-1:0][SCNT_W-1:0] i_wr_cnt,
    input logic        [ NUM_CH-1:0]             i_open_valid,
    input logic        [ NUM_CH-1:0][SCNT_W-1:0] i_open_cnt,
    input logic        [ NUM_CH-1:0]             i_post_valid,
    input logic        [ NUM_CH-1:0][SCNT_W-1:0] i_post_cnt,
    input logic        [ NUM_CH-1:0]             i_hold_valid,
    input logic        [ NUM_CH-1:0][SCNT_W-1:0] i_hold_cnt,
    input logic        [ NUM_CH-1:0]             i_cap_valid,
    input logic        [ NUM_CH-1:0][SCNT_W-1:0] i_cap_cnt,
    input rd_prog_t    [NUM_ENG-1:0]             i_rd_prog,

    // Full for the next sample, and for the two after it
    output logic [NUM_CH-1:0] o_full0,
    output logic [NUM_CH-1:0] o_full1,
    output logic [NUM_CH-1:0] o_full2
);

  localparam int unsigned HOLDERS = 4 + NUM_ENG;
  localparam int unsigned SIZE_W = FS_SADDR_W + 1;

  // Distance from the writer to every holder, saturated above the largest partition
  logic [NUM_CH-1:0][HOLDERS-1:0]             held_r;
  logic [NUM_CH-1:0][HOLDERS-1:0]             far_r;
  logic [NUM_CH-1:0][HOLDERS-1:0][SIZE_W-1:0] near_r;
  logic [NUM_CH-1:0]                          full0_r;
  logic [NUM_CH-1:0]                          full1_r;
  logic [NUM_CH-1:0]                          full2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        held_r[c][0] <= i_open_valid[c];
        held_r[c][1] <= i_post_valid[c];
        held_r[c][2] <= i_hold_valid[c];
        held_r[c][3] <= i_cap_valid[c];
        for (int e = 0; e < NUM_ENG; e++) begin
          held_r[c][4+e] <= i_rd_prog[e].active && (i_rd_prog[e].ch == CH_W'(c));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      logic [HOLDERS-1:0][SCNT_W-1:0] cnt;
      cnt[0] = i_open_cnt[c];
      cnt[1] = i_post_cnt[c];
      cnt[2] = i_hold_cnt[c];
      cnt[3] = i_cap_cnt[c];
      for (int e = 0; e < NUM_ENG; e++) begin
        cnt[4+e] = i_rd_prog[e].pos_cnt;
      end
      for (int k = 0; k < HOLDERS; k++) begin
        logic [SCNT_W-1:0] distance;
        distance = i_wr_cnt[c] - cnt[k];
        far_r[c][k]  <= (distance[SCNT_W-1:SIZE_W] != '0);
        near_r[c][k] <= distance[SIZE_W-1:0];
      end
    end
  end

  // Compare with the partition size, less the samples stored meanwhile
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full0_r <= '0;
      full1_r <= '0;
      full2_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        logic [SIZE_W:0] size;
        size = (SIZE_W + 1)'({i_static_cfg[c].fs_count, 9'd0});
        full0_r[c] <= 1'b0;
        full1_r[c] <= 1'b0;
        full2_r[c] <= 1'b0;
        for (int k = 0; k < HOLDERS; k++) begin
          if (held_r[c][k]) begin
            if (far_r[c][k] || ((SIZE_W + 1)'(near_r[c][k]) >= size)) begin
              full0_r[c] <= 1'b1;
            end
            if (far_r[c][k] || ((SIZE_W + 1)'(near_r[c][k]) + 1'b1 >= size)) begin
              full1_r[c] <= 1'b1;
            end
            if (far_r[c][k] || ((SIZE_W + 1)'(near_r[c][k]) + (SIZE_W + 1)'(2) >= size)) begin
              full2_r[c] <= 1'b1;
            end
          end
        end
      end
    end
  end

  assign o_full0 = full0_r;
  assign o_full1 = full1_r;
  assign o_full2 = full2_r;

`ifndef SYNTHESIS
  // A holder never lies ahead of the writer
  for (genvar c = 0; c < NUM_CH; c++) begin : g_chk
    a_open_behind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_open_valid[c] |-> (i_wr_cnt[c] - i_open_cnt[c]) <= SCNT_W'(1 << SIZE_W))
    else $error("hth_intake_space: channel %0d open frame ahead of writer", c);
  end
`endif

endmodule
