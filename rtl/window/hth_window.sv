// Window unit

module hth_window
  import hth_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  fs_stream_t [NUM_ENG-1:0] i_stream,
    output s1_stream_t [NUM_ENG-1:0] o_s1,

    input  logic     i_coef_wr_valid,
    output logic     o_coef_wr_ready,
    input  coef_wr_t i_coef_wr
);

  logic rst_n;

  // Registered reset
  hth_rst_dist u_rst_dist (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_n)
  );

  localparam int unsigned CW_W = 4;
  localparam int unsigned CADDR_W = 11;
  localparam int unsigned CBANKS = 8;
  localparam int unsigned CROWS = 256;
  localparam int unsigned CROW_W = 8;
  localparam int unsigned CWORD_W = 64;
  localparam int unsigned GO_LEAD = 20;
  localparam int unsigned NRD = NUM_ENG * 4;

  // Coefficient wheel
  logic [CW_W-1:0] wheel_r;
  logic [     2:0] hand;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      wheel_r <= '0;
    end else begin
      wheel_r <= wheel_r + 1'b1;
    end
  end

  assign hand = wheel_r[3:1];

  // Coefficient streams per engine
  logic [    NRD-1:0]                          rd_valid;
  logic [    NRD-1:0][CADDR_W-1:0]             rd_addr;
  logic [    NRD-1:0]                          ret_valid_r;
  logic [    NRD-1:0][        2:0]             ret_bank_r;
  logic [    NRD-1:0][CWORD_W-1:0]             ret_data;
  logic [NUM_ENG-1:0][  LANES-1:0][COEF_W-1:0] coef;

  for (genvar e = 0; e < NUM_ENG; e++) begin : g_coef
    hth_window_coef #(
        .ENG_ID (e),
        .CW_W   (CW_W),
        .CADDR_W(CADDR_W)
    ) u_coef (
        .i_clk      (i_clk),
        .i_rst_n    (rst_n),
        .i_wheel    (wheel_r),
        .i_go       (i_stream[e].go),
        .i_log2n    (i_stream[e].req.log2n),
        .i_win_table(i_stream[e].req.win_table),
        .i_win_base (i_stream[e].req.win_base),
        .o_rd_valid (rd_valid[4*e+:4]),
        .o_rd_addr  (rd_addr[4*e+:4]),
        .i_rd_valid (ret_valid_r[4*e+:4]),
        .i_rd_data  (ret_data[4*e+:4]),
        .i_take     (i_stream[e].valid),
        .o_coef     (coef[e])
    );
  end

  // Table writes wait in one register for a bank off the wheel
  logic                wr_valid_r;
  logic [ CADDR_W-1:0] wr_addr_r;
  logic                wr_half_r;
  logic [         1:0] wr_entry_en_r;
  logic [2*COEF_W-1:0] wr_data_r;
  logic [  CBANKS-1:0] bank_free;
  logic                wr_go;

  always_comb begin
    for (int b = 0; b < CBANKS; b++) begin
      bank_free[b] = (1'(b) != hand[0]);
    end
  end

  assign wr_go           = wr_valid_r && bank_free[wr_addr_r[2:0]];
  assign o_coef_wr_ready = !wr_valid_r && rst_n;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      wr_valid_r <= 1'b0;
    end else if (i_coef_wr_valid && o_coef_wr_ready) begin
      wr_valid_r <= 1'b1;
    end else if (wr_go) begin
      wr_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_coef_wr_valid && o_coef_wr_ready) begin
      wr_addr_r <= {i_coef_wr.table_sel, i_coef_wr.pair[WIN_IDX_W-2:1]};
      wr_half_r <= i_coef_wr.pair[0];
      wr_entry_en_r <= i_coef_wr.entry_en;
      wr_data_r <= i_coef_wr.data;
    end
  end

  // Bank ports
  logic [ CBANKS-1:0]              ram_en;
  logic [ CBANKS-1:0]              ram_we;
  logic [ CBANKS-1:0][ CROW_W-1:0] ram_addr;
  logic [ CBANKS-1:0][CWORD_W-1:0] ram_wmask;
  logic [ CBANKS-1:0][CWORD_W-1:0] ram_rdata;
  logic [CWORD_W-1:0]              wr_wmask;

  // Write only the enabled entries of the pair
  assign wr_wmask = CWORD_W'({{COEF_W{wr_entry_en_r[1]}}, {COEF_W{wr_entry_en_r[0]}}})
      << (2 * COEF_W * int'(wr_half_r));

  always_comb begin
    for (int b = 0; b < CBANKS; b++) begin
      ram_en[b]    = 1'b0;
      ram_we[b]    = 1'b0;
      ram_addr[b]  = '0;
      ram_wmask[b] = '0;
      for (int r = 0; r < NRD; r++) begin
        if (rd_valid[r] && (rd_addr[r][2:0] == 3'(b))) begin
          ram_en[b]   = 1'b1;
          ram_addr[b] = rd_addr[r][CADDR_W-1:3];
        end
      end
      if (wr_go && (wr_addr_r[2:0] == 3'(b))) begin
        ram_en[b]    = 1'b1;
        ram_we[b]    = 1'b1;
        ram_addr[b]  = wr_addr_r[CADDR_W-1:3];
        ram_wmask[b] = wr_wmask;
      end
    end
  end

  for (genvar b = 0; b < CBANKS; b++) begin : g_bank
    hth_ram_sp #(
        .DEPTH(CROWS),
        .WIDTH(CWORD_W)
    ) u_bank (
        .i_clk  (i_clk),
        .i_en   (ram_en[b]),
        .i_we   (ram_we[b]),
        .i_addr (ram_addr[b]),
        .i_wdata({wr_data_r, wr_data_r}),
        .i_wmask(ram_wmask[b]),
        .o_rdata(ram_rdata[b])
    );
  end

  // Return words to their streams
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      ret_valid_r <= '0;
    end else begin
      ret_valid_r <= rd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < NRD; r++) begin
      ret_bank_r[r] <= rd_addr[r][2:0];
    end
  end

  always_comb begin
    for (int r = 0; r < NRD; r++) begin
      ret_data[r] = ram_rdata[ret_bank_r[r]];
    end
  end

  // Multiply in two steps, by the low and high coefficient bytes, then add
  localparam int unsigned PART_W = SAMPLE_W + COEF_W / 2 + 1;

  typedef logic signed [PART_W-1:0] part_t;

  // Round a product to the stage-1 input: drop 14 bits, ties to even
  function automatic logic signed [DATA_W-1:0] round_product(input part_t hi, input part_t lo);
    logic signed [WPROD_W-1:0] biased;
    logic        [ DATA_W-1:0] q;
    logic                      tie;
    biased = (WPROD_W'(hi) <<< (COEF_W / 2)) + WPROD_W'(lo) + (WPROD_W'(1) <<< (WPROD_DROP - 1));
    q = DATA_W'(biased >>> WPROD_DROP);
    tie = biased[WPROD_DROP-1:0] == '0;
    return {q[DATA_W-1:1], q[0] & !tie};
  endfunction

  logic       [NUM_ENG-1:0]                             in_valid_r;
  logic       [NUM_ENG-1:0]                             in_last_r;
  sample_t    [NUM_ENG-1:0][LANES-1:0]                  in_smp_r;
  logic       [NUM_ENG-1:0][LANES-1:0][COEF_W-1:0]      in_coef_r;
  logic       [NUM_ENG-1:0]                             part_valid_r;
  logic       [NUM_ENG-1:0]                             part_last_r;
  part_t      [NUM_ENG-1:0][LANES-1:0][       1:0][1:0] part_r;
  s1_stream_t [NUM_ENG-1:0]                             out_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      in_valid_r   <= '0;
      in_last_r    <= '0;
      part_valid_r <= '0;
      part_last_r  <= '0;
      out_r        <= '0;
    end else begin
      for (int e = 0; e < NUM_ENG; e++) begin
        in_valid_r[e]   <= i_stream[e].valid;
        in_last_r[e]    <= i_stream[e].valid && i_stream[e].last;
        part_valid_r[e] <= in_valid_r[e];
        part_last_r[e]  <= in_last_r[e];
        out_r[e].valid  <= part_valid_r[e];
        out_r[e].last   <= part_last_r[e];
      end
    end
    for (int e = 0; e < NUM_ENG; e++) begin
      in_smp_r[e]  <= i_stream[e].samples;
      in_coef_r[e] <= coef[e];
      for (int l = 0; l < LANES; l++) begin
        logic signed [COEF_W/2:0] c_lo;
        logic signed [COEF_W/2:0] c_hi;
        c_lo = $signed({1'b0, in_coef_r[e][l][COEF_W/2-1:0]});
        c_hi = $signed({1'b0, in_coef_r[e][l][COEF_W-1:COEF_W/2]});
        part_r[e][l][0][0]  <= in_smp_r[e][l].i * c_lo;
        part_r[e][l][0][1]  <= in_smp_r[e][l].i * c_hi;
        part_r[e][l][1][0]  <= in_smp_r[e][l].q * c_lo;
        part_r[e][l][1][1]  <= in_smp_r[e][l].q * c_hi;
        out_r[e].prod[l].re <= round_product(part_r[e][l][0][1], part_r[e][l][0][0]);
        out_r[e].prod[l].im <= round_product(part_r[e][l][1][1], part_r[e][l][1][0]);
      end
    end
  end

  // Offer nothing in reset
  always_comb begin
    o_s1 = out_r;
    for (int e = 0; e < NUM_ENG; e++) begin
      o_s1[e].valid = out_r[e].valid && rst_n;
      o_s1[e].last  = out_r[e].last && rst_n;
    end
  end

`ifndef SYNTHESIS
  // Wheel ownership and stream timing
  for (genvar r = 0; r < NRD; r++) begin : g_rd_chk
    localparam int unsigned ENG = r / 4;
    localparam int unsigned QTR = r % 4;
    logic [1:0] rel;
    assign rel = (QTR < 2) ? 2'(rd_addr[r][2:0] - hand - 3'(2 * ENG))
                           : 2'(rd_addr[r][2:0] + hand - 3'(2 * ENG));
    a_owned :
    assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
      rd_valid[r] |-> (rel == 2'd0) && (wheel_r[0] == 1'(QTR >= 2)))
    else $error("hth_window: stream %0d read off its slot", r);
  end
  for (genvar b = 0; b < CBANKS; b++) begin : g_bank_chk
    logic [NRD-1:0] readers;
    always_comb begin
      for (int r = 0; r < NRD; r++) begin
        readers[r] = rd_valid[r] && (rd_addr[r][2:0] == 3'(b));
      end
    end
    a_one_access :
    assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n) $onehot0(
        {readers, wr_go && (wr_addr_r[2:0] == 3'(b))}
    ))
    else $error("hth_window: bank %0d accessed twice", b);
  end
  for (genvar e = 0; e < NUM_ENG; e++) begin : g_eng_chk
    a_lead :
    assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
      i_stream[e].go |-> ##GO_LEAD i_stream[e].valid)
    else $error("hth_window: engine %0d data not %0d cycles after go", e, GO_LEAD);
  end
  // Every stage-1 input lies within +/-131070
  for (genvar e = 0; e < NUM_ENG; e++) begin : g_range_chk
    logic in_range;
    always_comb begin
      in_range = 1'b1;
      for (int l = 0; l < LANES; l++) begin
        if (out_r[e].prod[l].re > 18'sd131070 || out_r[e].prod[l].re < -18'sd131070
            || out_r[e].prod[l].im > 18'sd131070 || out_r[e].prod[l].im < -18'sd131070) begin
          in_range = 1'b0;
        end
      end
    end
    a_input_range :
    assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n) out_r[e].valid |-> in_range)
    else $error("hth_window: engine %0d stage-1 input outside +/-131070", e);
  end
  a_wr_hold :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
    i_coef_wr_valid && !o_coef_wr_ready |=> i_coef_wr_valid && $stable(
      i_coef_wr
  ))
  else $error("hth_window: table write changed while waiting");
`endif

endmodule
