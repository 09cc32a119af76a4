// Coefficient streams of one engine

module hth_window_coef
  import hth_pkg::*;
#(
    parameter int unsigned ENG_ID = 0,
    parameter int unsigned CW_W = 4,
    parameter int unsigned CADDR_W = 11
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [CW_W-1:0] i_wheel,

    input logic                  i_go,
    input logic [   LOG2N_W-1:0] i_log2n,
    input logic [           1:0] i_win_table,
    input logic [WIN_BASE_W-1:0] i_win_base,

    // Word reads on the coefficient wheel, one per quarter
    output logic [3:0]              o_rd_valid,
    output logic [3:0][CADDR_W-1:0] o_rd_addr,
    input  logic [3:0]              i_rd_valid,
    input  logic [3:0][       63:0] i_rd_data,

    // Coefficients of the current pair, lane 2q+b
    input  logic                         i_take,
    output logic [LANES-1:0][COEF_W-1:0] o_coef
);

  localparam int unsigned NQ = 4;
  localparam int unsigned GO_CNT_W = 6;
  localparam int unsigned WORDS_W = LOG2N_MAX - 3;
  localparam int unsigned DEEP = 10;
  localparam int unsigned SHALLOW = 6;
  localparam int unsigned SEARCH_SMALL = 9;
  localparam int unsigned SEARCH_LARGE = 1;
  localparam int unsigned SECOND_GAP = 8;

  logic                              busy_r;
  logic                              small_r;
  logic [GO_CNT_W-1:0]               gcnt_r;
  logic [ WORDS_W-1:0]               words_r;
  logic [      NQ-1:0][ CADDR_W-1:0] addr_r;
  logic [      NQ-1:0][ WORDS_W-1:0] left_r;
  logic [      NQ-1:0]               iss_r;
  logic [      NQ-1:0]               started_r;
  logic [         1:0]               first_on_r;
  logic [         1:0][GO_CNT_W-1:0] first_at_r;
  logic                              half_r;

  logic [    CW_W-1:0]               wheel_nxt;
  logic [         2:0]               hand_nxt;
  logic [GO_CNT_W-1:0]               gcnt_nxt;
  logic                              asc_ok;
  logic                              desc_ok;
  logic [      NQ-1:0]               start;
  logic [      NQ-1:0]               iss_nxt;

  assign wheel_nxt = i_wheel + 1'b1;
  assign hand_nxt  = wheel_nxt[3:1];
  assign gcnt_nxt  = gcnt_r + 1'b1;

  // Cycles in which the first word of each direction meets an owned slot
  always_comb begin
    logic [1:0] asc_rel;
    logic [1:0] desc_rel;
    asc_rel  = 2'(hand_nxt + 3'(2 * ENG_ID));
    desc_rel = 2'(hand_nxt - 3'(2 * ENG_ID + 1));
    asc_ok   = !wheel_nxt[0] && (asc_rel == 2'd0);
    desc_ok  = wheel_nxt[0] && (desc_rel == 2'd0);
  end

  // Start each quarter stream
  always_comb begin
    logic search;
    search = busy_r && (gcnt_nxt >= (small_r ? GO_CNT_W'(SEARCH_SMALL) : GO_CNT_W'(SEARCH_LARGE)));
    start  = '0;
    if (search && !first_on_r[0] && asc_ok) begin
      start[0] = 1'b1;
      start[1] = small_r;
    end
    if (search && !first_on_r[1] && desc_ok) begin
      start[2] = 1'b1;
      start[3] = small_r;
    end
    if (busy_r && !small_r && first_on_r[0] && (gcnt_nxt == first_at_r[0] + GO_CNT_W'(SECOND_GAP))) begin
      start[1] = 1'b1;
    end
    if (busy_r && !small_r && first_on_r[1] && (gcnt_nxt == first_at_r[1] + GO_CNT_W'(SECOND_GAP))) begin
      start[3] = 1'b1;
    end
    for (int q = 0; q < NQ; q++) begin
      iss_nxt[q] = start[q] || ((left_r[q] != '0) && !iss_r[q]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r     <= 1'b0;
      gcnt_r     <= '0;
      first_on_r <= '0;
      started_r  <= '0;
      left_r     <= '0;
      iss_r      <= '0;
    end else begin
      iss_r <= iss_nxt;
      if (i_go) begin
        busy_r     <= 1'b1;
        gcnt_r     <= '0;
        first_on_r <= '0;
        started_r  <= '0;
      end else if (busy_r) begin
        if (gcnt_r != '1) begin
          gcnt_r <= gcnt_nxt;
        end
        started_r <= started_r | start;
        if (start[0]) begin
          first_on_r[0] <= 1'b1;
        end
        if (start[2]) begin
          first_on_r[1] <= 1'b1;
        end
        if (&(started_r | start)) begin
          busy_r <= 1'b0;
        end
      end
      for (int q = 0; q < NQ; q++) begin
        if (start[q]) begin
          left_r[q] <= words_r - 1'b1;
        end else if (iss_nxt[q]) begin
          left_r[q] <= left_r[q] - 1'b1;
        end
      end
    end
  end

  // First word of each quarter and its direction
  // Tables lie one after another in the word space, so the half-window of an 8192-point frame
  // on an even table at base 0 runs on into the next table without a special case.
  always_ff @(posedge i_clk) begin
    if (i_go) begin
      logic [CADDR_W-1:0] base;
      logic [CADDR_W-1:0] quarter;
      base    = CADDR_W'({i_win_table, 9'(i_win_base) << 3});
      quarter = CADDR_W'(((LOG2N_MAX + 1)'(1) << i_log2n) >> 4);
      small_r   <= (i_log2n == 4'd6);
      words_r   <= WORDS_W'(quarter);
      addr_r[0] <= base;
      addr_r[1] <= base + quarter;
      addr_r[2] <= base + (quarter << 1) - 1'b1;
      addr_r[3] <= base + quarter - 1'b1;
    end else begin
      for (int q = 0; q < NQ; q++) begin
        if (iss_r[q]) begin
          addr_r[q] <= (q < 2) ? addr_r[q] + 1'b1 : addr_r[q] - 1'b1;
        end
      end
    end
    if (start[0]) begin
      first_at_r[0] <= gcnt_nxt;
    end
    if (start[2]) begin
      first_at_r[1] <= gcnt_nxt;
    end
  end

  assign o_rd_valid = iss_r;
  assign o_rd_addr  = addr_r;

  // Hold fetched words until their pairs arrive
  logic [NQ-1:0][63:0] head;
  logic [NQ-1:0]       head_valid;
  logic [NQ-1:0]       fifo_ready;
  logic [NQ-1:0][ 3:0] fifo_count;

  for (genvar q = 0; q < NQ; q++) begin : g_fifo
    hth_fifo #(
        .WIDTH(64),
        .DEPTH((q % 2 == 0) ? DEEP : SHALLOW),
        .CNT_W(4)
    ) u_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_rd_valid[q]),
        .o_ready(fifo_ready[q]),
        .i_data (i_rd_data[q]),
        .o_valid(head_valid[q]),
        .i_ready(i_take && half_r),
        .o_data (head[q]),
        .o_count(fifo_count[q])
    );
  end

  // Select two coefficients per quarter, mirrored for the descending half
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_r <= 1'b0;
    end else if (i_go) begin
      half_r <= 1'b0;
    end else if (i_take) begin
      half_r <= !half_r;
    end
  end

  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      for (int b = 0; b < 2; b++) begin
        int unsigned entry;
        if (q < 2) begin
          entry = 2 * int'(half_r) + b;
        end else begin
          entry = 3 - 2 * int'(half_r) - b;
        end
        o_coef[2*q+b] = head[q][16*entry+:16];
      end
    end
  end

`ifndef SYNTHESIS
  // Coefficients ready in time and buffers never full
  for (genvar q = 0; q < NQ; q++) begin : g_chk
    a_in_time :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> head_valid[q])
    else $error("hth_window_coef %0d: quarter %0d coefficient late", ENG_ID, q);
    a_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid[q] |-> fifo_ready[q])
    else $error("hth_window_coef %0d: quarter %0d buffer full (%0d)", ENG_ID, q, fifo_count[q]);
  end
  a_table_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_go && (32'(i_log2n) == LOG2N_MAX) |-> !i_win_table[0] && (i_win_base == '0))
  else
    $error(
        "hth_window_coef %0d: 8192-point frame on table %0d base %0d",
        ENG_ID,
        i_win_table,
        i_win_base
    );
  a_go_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_go |-> (left_r == '0))
  else $error("hth_window_coef %0d: go while streams run", ENG_ID);
`endif

endmodule
