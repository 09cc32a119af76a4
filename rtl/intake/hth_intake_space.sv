// Partition space check per channel

module hth_intake_space
  import hth_pkg::*;
#(
    parameter int unsigned PRE_W = 15
) (
    input logic i_clk,
    input logic i_rst_n,

    input static_cfg_t [ NUM_CH-1:0]                           i_static_cfg,
    input logic        [ NUM_CH-1:0][  SCNT_W-1:0]             i_wr_cnt,
    input logic        [ NUM_CH-1:0][MAX_OPEN-1:0]             i_open_valid,
    input logic        [ NUM_CH-1:0][MAX_OPEN-1:0][SCNT_W-1:0] i_open_start,
    input logic        [ NUM_CH-1:0][MAX_OPEN-1:0][ PRE_W-1:0] i_open_pin,
    input logic        [ NUM_CH-1:0]                           i_post_valid,
    input logic        [ NUM_CH-1:0][  SCNT_W-1:0]             i_post_start,
    input logic        [ NUM_CH-1:0][   PRE_W-1:0]             i_post_pin,
    input logic        [ NUM_CH-1:0]                           i_hold_valid,
    input logic        [ NUM_CH-1:0][  SCNT_W-1:0]             i_hold_cnt,
    input logic        [ NUM_CH-1:0]                           i_cap_valid,
    input logic        [ NUM_CH-1:0][  SCNT_W-1:0]             i_cap_cnt,
    input rd_prog_t    [NUM_ENG-1:0]                           i_rd_prog,

    // Full for the next sample, and for the two after it
    output logic [NUM_CH-1:0] o_full0,
    output logic [NUM_CH-1:0] o_full1,
    output logic [NUM_CH-1:0] o_full2
);

  localparam int unsigned POST = MAX_OPEN;
  localparam int unsigned SCHED = MAX_OPEN + 1;
  localparam int unsigned CAP = MAX_OPEN + 2;
  localparam int unsigned ENG = MAX_OPEN + 3;
  localparam int unsigned HOLDERS = ENG + NUM_ENG;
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
        for (int j = 0; j < MAX_OPEN; j++) begin
          held_r[c][j] <= i_open_valid[c][j];
        end
        held_r[c][POST]  <= i_post_valid[c];
        held_r[c][SCHED] <= i_hold_valid[c];
        held_r[c][CAP]   <= i_cap_valid[c];
        for (int e = 0; e < NUM_ENG; e++) begin
          held_r[c][ENG+e] <= i_rd_prog[e].active && (i_rd_prog[e].ch == CH_W'(c));
        end
      end
    end
  end

  // Measure the distance from the writer to every holder
  // A frame of the intake's own lies less than 2^SIZE_W samples behind the writer, even with
  // its pin, so its distance is formed in SIZE_W bits and is far only when the pin stops at
  // count 0. An assertion checks the bound. Other holders take the full count difference.
  logic [NUM_CH-1:0][HOLDERS-1:0][SCNT_W-1:0] cnt;
  logic [NUM_CH-1:0][HOLDERS-1:0][ PRE_W-1:0] pin;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      pin[c] = '0;
      for (int j = 0; j < MAX_OPEN; j++) begin
        cnt[c][j] = i_open_start[c][j];
        pin[c][j] = i_open_pin[c][j];
      end
      cnt[c][POST]  = i_post_start[c];
      pin[c][POST]  = i_post_pin[c];
      cnt[c][SCHED] = i_hold_cnt[c];
      cnt[c][CAP]   = i_cap_cnt[c];
      for (int e = 0; e < NUM_ENG; e++) begin
        cnt[c][ENG+e] = i_rd_prog[e].pos_cnt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int k = 0; k < HOLDERS; k++) begin
        logic [SCNT_W-1:0] distance;
        if (k > POST) begin
          distance = i_wr_cnt[c] - cnt[c][k];
        end else if (cnt[c][k] < SCNT_W'(pin[c][k])) begin
          distance = i_wr_cnt[c];
        end else begin
          distance = {
            {(SCNT_W - SIZE_W) {1'b0}},
            i_wr_cnt[c][SIZE_W-1:0] - cnt[c][k][SIZE_W-1:0] + SIZE_W'(pin[c][k])
          };
        end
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
    for (genvar k = 0; k <= POST; k++) begin : g_own
      logic own_valid;
      if (k < MAX_OPEN) begin : g_open
        assign own_valid = i_open_valid[c][k];
      end else begin : g_post
        assign own_valid = i_post_valid[c];
      end
      a_own_near :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        own_valid && (cnt[c][k] >= SCNT_W'(pin[c][k]))
          |-> i_wr_cnt[c] - cnt[c][k] + SCNT_W'(pin[c][k]) < SCNT_W'(1 << SIZE_W))
      else $error("hth_intake_space: channel %0d holder %0d too far behind the writer", c, k);
    end
    for (genvar j = 0; j < MAX_OPEN; j++) begin : g_slot
      a_open_behind :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_open_valid[c][j] |-> (i_wr_cnt[c] - i_open_start[c][j]) <= SCNT_W'(1 << SIZE_W))
      else $error("hth_intake_space: channel %0d open frame %0d ahead of writer", c, j);
    end
  end
`endif

endmodule
