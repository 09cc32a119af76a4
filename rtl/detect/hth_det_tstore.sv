// Trace store with a four-slot wheel

module hth_det_tstore
  import hth_pkg::*;
#(
    parameter int unsigned GROUPS = 4,
    parameter int unsigned WORD_ADDR_W = TP_W - 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // Read slot, read and write-back of each pipeline
    output logic [NUM_ENG-1:0][               1:0] o_rd_group,
    input  logic [NUM_ENG-1:0]                     i_rd_en,
    input  logic [NUM_ENG-1:0][   WORD_ADDR_W-1:0] i_rd_addr,
    output logic [NUM_ENG-1:0][LANES*TSTATE_W-1:0] o_rd_state,
    output logic [NUM_ENG-1:0][  LANES*MASK_W-1:0] o_rd_mask,
    input  logic [NUM_ENG-1:0]                     i_wr_en,
    input  logic [NUM_ENG-1:0][   WORD_ADDR_W-1:0] i_wr_addr,
    input  logic [NUM_ENG-1:0][LANES*TSTATE_W-1:0] i_wr_state,

    // Mask write, registered here while none waits
    input  logic     i_mask_wr_valid,
    output logic     o_mask_wr_ready,
    input  mask_wr_t i_mask_wr
);

  localparam int unsigned ROW_W = WORD_ADDR_W - 2;
  localparam int unsigned ROWS = 1 << ROW_W;
  localparam int unsigned STATE_W = LANES * TSTATE_W;
  localparam int unsigned MWORD_W = LANES * MASK_W;
  localparam int unsigned MBYTES = MWORD_W / 8;
  localparam int unsigned ENTRY_BYTES = MASK_W / 8;
  localparam int unsigned MDATA_W = 2 * MASK_W;

  logic [        1:0]              wheel_r;
  logic [NUM_ENG-1:0][        1:0] wr_group;
  logic [NUM_ENG-1:0][        1:0] rd_group_d_r;

  logic [ GROUPS-1:0]              st_en;
  logic [ GROUPS-1:0]              st_we;
  logic [ GROUPS-1:0][  ROW_W-1:0] st_addr;
  logic [ GROUPS-1:0][STATE_W-1:0] st_wdata;
  logic [ GROUPS-1:0][STATE_W-1:0] st_rdata;
  logic [ GROUPS-1:0]              mk_en;
  logic [ GROUPS-1:0]              mk_we;
  logic [ GROUPS-1:0][  ROW_W-1:0] mk_addr;
  logic [ GROUPS-1:0][MWORD_W-1:0] mk_rdata;

  logic [        1:0]              mask_group_r;
  logic [  ROW_W-1:0]              mask_row_r;
  logic [ MBYTES-1:0]              mask_bytes;

  // Keep the equal copies of each group apart. Joined, one register would drive the mask or data
  // pins of every group through a single net.
  (* keep *)
  logic [ GROUPS-1:0][ MBYTES-1:0] mask_bytes_r;
  (* keep *)
  logic [ GROUPS-1:0][MDATA_W-1:0] mask_data_r;

  logic [ GROUPS-1:0][MWORD_W-1:0] mask_wdata;
  logic [ GROUPS-1:0][MWORD_W-1:0] mask_wmask;
  logic                            mask_write;

  // Turn the wheel. Pipeline p reads group wheel + 2p and writes back the group before it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wheel_r <= '0;
    end else begin
      wheel_r <= wheel_r + 1'b1;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_ENG; p++) begin
      o_rd_group[p] = wheel_r + 2'(2 * p);
      wr_group[p]   = wheel_r + 2'(2 * p) - 2'd1;
    end
  end

  // Decode the written entries into byte enables of the mask word
  assign mask_bytes = MBYTES'({{ENTRY_BYTES{i_mask_wr.entry_en[1]}},
                               {ENTRY_BYTES{i_mask_wr.entry_en[0]}}})
      << (2 * ENTRY_BYTES * i_mask_wr.pair[1:0]);

  // Register the mask write in every cycle in which none waits, so that the registers hold the
  // write that the handshake takes and their load enable does not wait for the port's valid
  always_ff @(posedge i_clk) begin
    if (!i_mask_wr_valid) begin
      mask_group_r <= i_mask_wr.pair[3:2];
      mask_row_r   <= i_mask_wr.pair[TP_W-2:4];
    end
  end

  // Copy the data and byte enables into every group, so that no copy drives more than eight
  // macro pins
  always_ff @(posedge i_clk) begin
    if (!i_mask_wr_valid) begin
      for (int g = 0; g < GROUPS; g++) begin
        mask_data_r[g]  <= i_mask_wr.data;
        mask_bytes_r[g] <= mask_bytes;
      end
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_mask_word
    assign mask_wdata[g] = {(LANES / 2) {mask_data_r[g]}};

    for (genvar b = 0; b < MBYTES; b++) begin : g_byte
      assign mask_wmask[g][8*b+:8] = {8{mask_bytes_r[g][b]}};
    end
  end

  // Mask writes use a group that no pipeline reads in this cycle. Leave the ready ungated by the
  // reset and gate the RAM write instead, so that a request the registers still hold in the
  // first cycle of a reset writes no mask.
  assign o_mask_wr_ready = (mask_group_r[0] != wheel_r[0]);
  assign mask_write = i_mask_wr_valid && o_mask_wr_ready && i_rst_n;

  // Route reads, write-backs and mask writes to the groups
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      st_en[g]    = 1'b0;
      st_we[g]    = 1'b0;
      st_addr[g]  = '0;
      st_wdata[g] = '0;
      mk_en[g]    = 1'b0;
      mk_we[g]    = 1'b0;
      mk_addr[g]  = '0;
      for (int p = 0; p < NUM_ENG; p++) begin
        if (i_rd_en[p] && o_rd_group[p] == 2'(g)) begin
          st_en[g]   = 1'b1;
          st_addr[g] = i_rd_addr[p][WORD_ADDR_W-1:2];
          mk_en[g]   = 1'b1;
          mk_addr[g] = i_rd_addr[p][WORD_ADDR_W-1:2];
        end
        if (i_wr_en[p] && wr_group[p] == 2'(g)) begin
          st_en[g]    = 1'b1;
          st_we[g]    = 1'b1;
          st_addr[g]  = i_wr_addr[p][WORD_ADDR_W-1:2];
          st_wdata[g] = i_wr_state[p];
        end
      end
      if (mask_write && mask_group_r == 2'(g)) begin
        mk_en[g]   = 1'b1;
        mk_we[g]   = 1'b1;
        mk_addr[g] = mask_row_r;
      end
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    hth_ram_sp #(
        .DEPTH(ROWS),
        .WIDTH(STATE_W)
    ) u_state (
        .i_clk  (i_clk),
        .i_en   (st_en[g]),
        .i_we   (st_we[g]),
        .i_addr (st_addr[g]),
        .i_wdata(st_wdata[g]),
        .i_wmask({STATE_W{1'b1}}),
        .o_rdata(st_rdata[g])
    );

    hth_ram_sp #(
        .DEPTH(ROWS),
        .WIDTH(MWORD_W)
    ) u_mask (
        .i_clk  (i_clk),
        .i_en   (mk_en[g]),
        .i_we   (mk_we[g]),
        .i_addr (mk_addr[g]),
        .i_wdata(mask_wdata[g]),
        .i_wmask(mask_wmask[g]),
        .o_rdata(mk_rdata[g])
    );
  end

  // Return read data from the group read in the previous cycle
  always_ff @(posedge i_clk) begin
    rd_group_d_r <= o_rd_group;
  end

  always_comb begin
    for (int p = 0; p < NUM_ENG; p++) begin
      o_rd_state[p] = st_rdata[rd_group_d_r[p]];
      o_rd_mask[p]  = mk_rdata[rd_group_d_r[p]];
    end
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < NUM_ENG; p++) begin : g_chk
    a_rd_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_en[p] |-> i_rd_addr[p][1:0] == o_rd_group[p])
    else
      $error("hth_det_tstore: pipeline %0d reads group %0d outside its slot", p, i_rd_addr[p][1:0]);
    a_wr_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_en[p] |-> i_wr_addr[p][1:0] == wr_group[p])
    else
      $error(
          "hth_det_tstore: pipeline %0d writes group %0d outside its slot", p, i_wr_addr[p][1:0]
      );
  end
  a_mask_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mask_wr_valid && !o_mask_wr_ready |=> i_mask_wr_valid && o_mask_wr_ready)
  else $error("hth_det_tstore: mask write withdrawn or kept waiting past its slot");
  for (genvar g = 1; g < GROUPS; g++) begin : g_copy_chk
    a_mask_copies :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mask_wr_valid |-> mask_data_r[g] == mask_data_r[0] && mask_bytes_r[g] == mask_bytes_r[0])
    else $error("hth_det_tstore: mask write copy of group %0d differs from group 0", g);
  end
`endif

endmodule
