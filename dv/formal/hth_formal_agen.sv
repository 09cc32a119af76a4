// Address generator proof harness

module hth_formal_agen
  import hth_pkg::*;
  import hth_engine_pkg::*;
#(
    parameter int unsigned ADDR_W = 12,
    parameter int unsigned LOG2N  = 8
) (
    input logic               i_clk,
    input logic [STAGE_W-1:0] i_stage,
    input logic [ ADDR_W-1:0] i_probe_addr,
    input logic [        2:0] i_probe_bank,
    input logic [ ADDR_W-4:0] i_probe_row
);

  localparam int unsigned N = 1 << LOG2N;
  localparam int unsigned GROUPS = N / 8;
  localparam int unsigned STAGES = (LOG2N + 1) / 2;
  localparam int unsigned ROW_W = ADDR_W - 3;
  localparam int unsigned CYC_W = 8;
  localparam int unsigned FIRST = 2;
  localparam int unsigned DONE = FIRST + GROUPS;

  // Reference bank: bank bit 2 is x[0], bits 1:0 fold the two-bit digits
  function automatic logic [2:0] ref_bank(input logic [ADDR_W-1:0] x);
    logic [1:0] fold;
    fold = '0;
    for (int t = 0; t < ADDR_W / 2; t++) fold ^= x[2*t+:2];
    return {x[0], fold};
  endfunction

  // Reference bin of a last-stage position: radix-4 digits from the top, radix-2 last
  function automatic logic [ADDR_W-1:0] ref_reverse(input logic [ADDR_W-1:0] p);
    logic [ADDR_W-1:0] k;
    k = '0;
    for (int s = 0; s < STAGES; s++) begin
      if (2 * s + 1 < LOG2N) begin
        k[2*s]   = p[LOG2N-2-2*s];
        k[2*s+1] = p[LOG2N-1-2*s];
      end else begin
        k[2*s] = p[0];
      end
    end
    return k;
  endfunction

  // Position of a lane by the group definitions, with shifts for the powers of two
  function automatic logic [ADDR_W-1:0] ref_position(input int stage_num, input int group,
                                                     input int lane);
    int span;
    int per_block;
    int b;
    int q;
    int pos;
    b = lane & 1;
    q = lane >> 1;
    if (stage_num < STAGES) begin
      span = N >> (2 * (stage_num - 1));
      per_block = span >> 3;
      pos = (group / per_block) * span + 2 * (group % per_block) + b + q * (span >> 2);
    end else if (LOG2N % 2 == 0) begin
      pos = 4 * (group % (N >> 4)) + b * (N >> 2) + (group / (N >> 4)) * (N >> 1) + q;
    end else begin
      pos = 2 * group + q * (N >> 2) + b;
    end
    return ADDR_W'(pos);
  endfunction

  function automatic logic [ADDR_W-1:0] lane_addr(input logic [ADDR_W-1:0] base,
                                                  input logic [ADDR_W-1:0] pair,
                                                  input logic [ADDR_W-1:0] digit, input int lane);
    return base | (lane[0] ? pair : '0) | (lane[1] ? digit : '0) | (lane[2] ? digit << 1 : '0);
  endfunction

  // Drive one stage: reset, clear, then one group per clock
  logic [CYC_W-1:0] cyc_r = '0;
  logic             rst_n;
  logic             clear;
  logic             advance;

  always_ff @(posedge i_clk) begin
    if (cyc_r != '1) cyc_r <= cyc_r + 1'b1;
  end

  assign rst_n   = (cyc_r != '0);
  assign clear   = (cyc_r == CYC_W'(1));
  assign advance = (cyc_r >= CYC_W'(FIRST)) && (cyc_r < CYC_W'(DONE));

  // Hold the free stage and probes from the first cycle on
  logic [STAGE_W-1:0] stage;
  logic [ ADDR_W-1:0] probe_addr;
  logic [        2:0] probe_bank;
  logic [  ROW_W-1:0] probe_row;

  always_ff @(posedge i_clk) begin
    if (cyc_r == '0) begin
      stage      <= i_stage;
      probe_addr <= i_probe_addr;
      probe_bank <= i_probe_bank;
      probe_row  <= i_probe_row;
    end
  end

  logic last;
  logic radix2;
  logic [ADDR_W-1:0] rd_free, rd_pair, rd_digit;
  logic wr_reverse;
  logic [ADDR_W-1:0] wr_free, wr_pair, wr_digit;
  logic [TW_CNT_W-1:0] tw_step, tw_half;
  logic [ADDR_W-1:0] ul_free;

  hth_fft_stage_cfg #(
      .ADDR_W(ADDR_W)
  ) u_cfg (
      .i_log2n     (LOG2N_W'(LOG2N)),
      .i_stage     (stage),
      .o_last      (last),
      .o_radix2    (radix2),
      .o_rd_free   (rd_free),
      .o_rd_pair   (rd_pair),
      .o_rd_digit  (rd_digit),
      .o_wr_reverse(wr_reverse),
      .o_wr_free   (wr_free),
      .o_wr_pair   (wr_pair),
      .o_wr_digit  (wr_digit),
      .o_tw_step   (tw_step),
      .o_tw_half   (tw_half)
  );

  assign ul_free = ADDR_W'(N - 1) & ~ADDR_W'(7);

  logic [ADDR_W-1:0] rd_addr, wr_addr, ul_addr;
  logic [7:0][2:0] rd_bol, rd_lob, wr_bol, wr_lob, ul_bol, ul_lob;
  logic [7:0][ROW_W-1:0] rd_rows, wr_rows, ul_rows;
  logic rd_rank_ok, wr_rank_ok, ul_rank_ok;

  hth_fft_agen #(
      .ADDR_W(ADDR_W)
  ) u_rd (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_clear       (clear),
      .i_advance     (advance),
      .i_free        (rd_free),
      .i_reverse     (1'b0),
      .i_pair        (rd_pair),
      .i_digit       (rd_digit),
      .o_addr        (rd_addr),
      .o_bank_of_lane(rd_bol),
      .o_lane_of_bank(rd_lob),
      .o_row_of_bank (rd_rows),
      .o_rank_ok     (rd_rank_ok)
  );

  hth_fft_agen #(
      .ADDR_W(ADDR_W)
  ) u_wr (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_clear       (clear),
      .i_advance     (advance),
      .i_free        (wr_free),
      .i_reverse     (wr_reverse),
      .i_pair        (wr_pair),
      .i_digit       (wr_digit),
      .o_addr        (wr_addr),
      .o_bank_of_lane(wr_bol),
      .o_lane_of_bank(wr_lob),
      .o_row_of_bank (wr_rows),
      .o_rank_ok     (wr_rank_ok)
  );

  hth_fft_agen #(
      .ADDR_W(ADDR_W)
  ) u_ul (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_clear       (clear),
      .i_advance     (advance),
      .i_free        (ul_free),
      .i_reverse     (1'b0),
      .i_pair        (ADDR_W'(1)),
      .i_digit       (ADDR_W'(2)),
      .o_addr        (ul_addr),
      .o_bank_of_lane(ul_bol),
      .o_lane_of_bank(ul_lob),
      .o_row_of_bank (ul_rows),
      .o_rank_ok     (ul_rank_ok)
  );

  // Lane addresses of the current group
  logic [7:0][ADDR_W-1:0] rd_x, wr_x, ul_x;

  always_comb begin
    for (int lane = 0; lane < 8; lane++) begin
      rd_x[lane] = lane_addr(rd_addr, rd_pair, rd_digit, lane);
      wr_x[lane] = lane_addr(wr_addr, wr_pair, wr_digit, lane);
      ul_x[lane] = lane_addr(ul_addr, ADDR_W'(1), ADDR_W'(2), lane);
    end
  end

  // Group checks: distinct banks, inverse maps, rows and banks of every lane
  function automatic logic distinct(input logic [7:0][2:0] map);
    logic ok;
    ok = 1'b1;
    for (int i = 0; i < 8; i++) for (int j = i + 1; j < 8; j++) if (map[i] == map[j]) ok = 1'b0;
    return ok;
  endfunction

  function automatic logic consistent(input logic [7:0][ADDR_W-1:0] x, input logic [7:0][2:0] bol,
                                      input logic [7:0][2:0] lob,
                                      input logic [7:0][ROW_W-1:0] rows);
    logic ok;
    ok = 1'b1;
    for (int lane = 0; lane < 8; lane++) begin
      if (bol[lane] != ref_bank(x[lane])) ok = 1'b0;
      if (lob[bol[lane]] != 3'(lane)) ok = 1'b0;
      if (rows[bol[lane]] != x[lane][ADDR_W-1:3]) ok = 1'b0;
      if (32'(x[lane]) >= N) ok = 1'b0;
    end
    return ok;
  endfunction

  logic rd_banks_ok, wr_banks_ok, ul_banks_ok;
  logic rd_map_ok, wr_map_ok, ul_map_ok;
  logic order_ok;

  assign rd_banks_ok = distinct(rd_bol) && rd_rank_ok;
  assign wr_banks_ok = distinct(wr_bol) && wr_rank_ok;
  assign ul_banks_ok = distinct(ul_bol) && ul_rank_ok;
  assign rd_map_ok   = consistent(rd_x, rd_bol, rd_lob, rd_rows);
  assign wr_map_ok   = consistent(wr_x, wr_bol, wr_lob, wr_rows);
  assign ul_map_ok   = consistent(ul_x, ul_bol, ul_lob, ul_rows);

  // Reads follow the group definitions, middle stages write in place and the
  // last stage writes the digit-reversed position
  logic [7:0][ADDR_W-1:0] def_x;
  logic def_ok;

  always_comb begin
    order_ok = 1'b1;
    def_ok   = 1'b1;
    for (int lane = 0; lane < 8; lane++) begin
      def_x[lane] = ref_position(int'(stage), int'(cyc_r) - FIRST, lane);
      if (rd_x[lane] != def_x[lane]) def_ok = 1'b0;
      if (last) begin
        if (wr_x[lane] != ref_reverse(def_x[lane])) order_ok = 1'b0;
      end else begin
        if (wr_x[lane] != def_x[lane]) order_ok = 1'b0;
      end
    end
  end

  // Count the probe's accesses, by position or bin and by bank and row
  logic [1:0] rd_hits_r = '0, wr_hits_r = '0, ul_hits_r = '0;
  logic [1:0] rd_pins_r = '0, wr_pins_r = '0, ul_pins_r = '0;
  logic rd_hit, wr_hit, ul_hit;

  always_comb begin
    rd_hit = 1'b0;
    wr_hit = 1'b0;
    ul_hit = 1'b0;
    for (int lane = 0; lane < 8; lane++) begin
      if (rd_x[lane] == probe_addr) rd_hit = 1'b1;
      if (wr_x[lane] == probe_addr) wr_hit = 1'b1;
      if (ul_x[lane] == probe_addr) ul_hit = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      rd_hits_r <= rd_hits_r + 2'(rd_hit);
      wr_hits_r <= wr_hits_r + 2'(wr_hit);
      ul_hits_r <= ul_hits_r + 2'(ul_hit);
      rd_pins_r <= rd_pins_r + 2'(rd_rows[probe_bank] == probe_row);
      wr_pins_r <= wr_pins_r + 2'(wr_rows[probe_bank] == probe_row);
      ul_pins_r <= ul_pins_r + 2'(ul_rows[probe_bank] == probe_row);
    end
  end

`ifdef FORMAL
  // Restrict the stage and probes to the frame
  always_comb begin
    if (cyc_r != '0) assume (stage >= STAGE_W'(1) && 32'(stage) <= STAGES);
    if (cyc_r != '0) assume (32'(probe_addr) < N);
    if (cyc_r != '0) assume (32'(probe_row) < GROUPS);
  end

  // Eight banks per group for reads, writes and the unload
  a_rd_banks :
  assert property (@(posedge i_clk) !advance || rd_banks_ok);
  a_wr_banks :
  assert property (@(posedge i_clk) !advance || wr_banks_ok);
  a_ul_banks :
  assert property (@(posedge i_clk) !advance || ul_banks_ok);

  // Bank, row and lane maps agree with the lane addresses
  a_rd_maps :
  assert property (@(posedge i_clk) !advance || rd_map_ok);
  a_wr_maps :
  assert property (@(posedge i_clk) !advance || wr_map_ok);
  a_ul_maps :
  assert property (@(posedge i_clk) !advance || ul_map_ok);
  a_ul_one_row :
  assert property (@(posedge i_clk) !advance || ul_rows == {8{ul_rows[0]}});

  // Read positions and write order against the definitions
  a_rd_order :
  assert property (@(posedge i_clk) !advance || def_ok);
  a_wr_order :
  assert property (@(posedge i_clk) !advance || order_ok);

  // Every address and every bank row exactly once per stage
  a_rd_once :
  assert property (@(posedge i_clk) rd_hits_r <= 2'd1 && rd_pins_r <= 2'd1);
  a_wr_once :
  assert property (@(posedge i_clk) wr_hits_r <= 2'd1 && wr_pins_r <= 2'd1);
  a_ul_once :
  assert property (@(posedge i_clk) ul_hits_r <= 2'd1 && ul_pins_r <= 2'd1);
  a_rd_all :
  assert property (@(posedge i_clk) cyc_r != CYC_W'(DONE) || (rd_hits_r == 2'd1 && rd_pins_r == 2'd1));
  a_wr_all :
  assert property (@(posedge i_clk) cyc_r != CYC_W'(DONE) || (wr_hits_r == 2'd1 && wr_pins_r == 2'd1));
  a_ul_all :
  assert property (@(posedge i_clk) cyc_r != CYC_W'(DONE) || (ul_hits_r == 2'd1 && ul_pins_r == 2'd1));

  // Reach the end of a stage
  c_done :
  cover property (@(posedge i_clk) cyc_r == CYC_W'(DONE));
`endif

endmodule
