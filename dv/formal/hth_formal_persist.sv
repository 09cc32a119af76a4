// Histogram update proof harness

module hth_formal_persist
  import hth_pkg::*;
  import hth_persist_pkg::*;
#(
    parameter int unsigned ROW_W   = 3,
    parameter int unsigned LB      = 4,
    parameter int unsigned CELL_AW = ROW_W + BANK_W
) (
    input logic                                           i_clk,
    input logic [NUM_ENG*LANES_UPD-1:0]                   i_wr_valid,
    input logic [NUM_ENG*LANES_UPD-1:0][3:0][CELL_AW-1:0] i_wr_cells,
    input logic [          CELL_AW-1:0]                   i_watch
);

  localparam int unsigned NUM_LANES = NUM_ENG * LANES_UPD;
  localparam int unsigned CNT_W = 6;

  logic rst_n = 1'b0;

  always_ff @(posedge i_clk) rst_n <= 1'b1;

  logic [  WHEEL_W-1:0]              wheel;
  logic [    PORTS-1:0]              port_en;
  logic [    PORTS-1:0]              port_we;
  logic [    PORTS-1:0][  ROW_W-1:0] port_addr;
  logic [    PORTS-1:0][HCELL_W-1:0] port_wdata;
  logic [    PORTS-1:0][HCELL_W-1:0] port_rdata;
  logic [NUM_LANES-1:0]              rd_en;
  logic [NUM_LANES-1:0][  ROW_W-1:0] rd_addr;
  logic [NUM_LANES-1:0]              wr_en;
  logic [NUM_LANES-1:0][  ROW_W-1:0] wr_addr;
  logic [NUM_LANES-1:0][HCELL_W-1:0] wr_data;
  logic [NUM_LANES-1:0][  ENT_W-1:0] rd_ent;
  logic [NUM_LANES-1:0][  ENT_W-1:0] done_ent;
  logic [NUM_LANES-1:0][  ENT_W-3:0] wr_rows_r;

  hth_persist_banks #(
      .ROW_W(ROW_W)
  ) u_banks (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .o_wheel(wheel),
      .i_en   (port_en),
      .i_we   (port_we),
      .i_addr (port_addr),
      .i_wdata(port_wdata),
      .o_rdata(port_rdata)
  );

  // Four update lanes on the ports of the unit; readout and clearing stay off
  for (genvar u = 0; u < NUM_LANES; u++) begin : g_lane
    hth_persist_lane #(
        .ROW_W (ROW_W),
        .ROWS  (LB),
        .RD_OFF(BANK_W'(8 * (u / 2) + (u % 2)))
    ) u_lane (
        .i_clk     (i_clk),
        .i_rst_n   (rst_n),
        .i_wheel   (wheel),
        .i_wr_valid(i_wr_valid[u] && rst_n),
        .i_wr_cells(i_wr_cells[u]),
        .o_rd_ent  (rd_ent[u]),
        .o_done_ent(done_ent[u]),
        .o_rd_en   (rd_en[u]),
        .o_rd_addr (rd_addr[u]),
        .i_rdata   (port_rdata[8*(u/2)+(u%2)]),
        .o_wr_en   (wr_en[u]),
        .o_wr_addr (wr_addr[u]),
        .o_wr_data (wr_data[u])
    );
  end

  always_comb begin
    port_en    = '0;
    port_we    = '0;
    port_addr  = '0;
    port_wdata = '0;
    for (int u = 0; u < NUM_LANES; u++) begin
      logic [BANK_W-1:0] rd_port;
      logic [BANK_W-1:0] wr_port;
      rd_port = BANK_W'(8 * (u / 2) + (u % 2));
      wr_port = rd_port - BANK_W'(2 * UPD_LAT);
      port_en[rd_port]    = rd_en[u];
      port_addr[rd_port]  = rd_addr[u];
      port_en[wr_port]    = wr_en[u];
      port_we[wr_port]    = wr_en[u];
      port_addr[wr_port]  = wr_addr[u];
      port_wdata[wr_port] = wr_data[u];
    end
  end

  // Feed each lane cells of its bank parity and never more rows than its buffer holds
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      wr_rows_r <= '0;
    end else begin
      for (int u = 0; u < NUM_LANES; u++) begin
        if (i_wr_valid[u]) begin
          wr_rows_r[u] <= wr_rows_r[u] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int u = 0; u < NUM_LANES; u++) begin
      for (int k = 0; k < 4; k++) begin
        assume (i_wr_cells[u][k][0] == 1'(u % 2));
      end
      assume (!i_wr_valid[u] || (ENT_W - 2)'(wr_rows_r[u] - rd_ent[u][ENT_W-1:2]) < (ENT_W - 2)'(LB));
    end
  end

  // Watch one cell chosen by the solver in the reset cycle
  logic [CELL_AW-1:0] watch_cell;

  always_ff @(posedge i_clk) begin
    if (!rst_n) watch_cell <= i_watch;
  end

  logic               known_r;
  logic [HCELL_W-1:0] shadow_r;
  logic [  CNT_W-1:0] reads_r;
  logic [  CNT_W-1:0] writes_r;
  logic               cell_rd;
  logic               cell_wr;
  logic [HCELL_W-1:0] cell_wdata;
  logic               cell_any_wr;
  logic [HCELL_W-1:0] cell_any_wdata;
  logic [NUM_ENG-1:0] pipe_rd_r;

  always_comb begin
    cell_rd = 1'b0;
    cell_wr = 1'b0;
    cell_wdata = '0;
    cell_any_wr = 1'b0;
    cell_any_wdata = '0;
    for (int u = 0; u < NUM_LANES; u++) begin
      logic [BANK_W-1:0] rd_bank;
      logic [BANK_W-1:0] wr_bank;
      rd_bank = {wheel, 1'b0} + BANK_W'(8 * (u / 2) + (u % 2));
      wr_bank = rd_bank - BANK_W'(2 * UPD_LAT);
      if (rd_en[u] && {rd_addr[u], rd_bank} == watch_cell) cell_rd = 1'b1;
      if (wr_en[u] && {wr_addr[u], wr_bank} == watch_cell) begin
        cell_wr = 1'b1;
        cell_wdata = wr_data[u];
      end
    end
    for (int o = 0; o < PORTS; o++) begin
      logic [BANK_W-1:0] bank;
      bank = {wheel, 1'b0} + BANK_W'(o);
      if (port_we[o] && {port_addr[o], bank} == watch_cell) begin
        cell_any_wr = 1'b1;
        cell_any_wdata = port_wdata[o];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      known_r   <= 1'b0;
      reads_r   <= '0;
      writes_r  <= '0;
      pipe_rd_r <= '0;
    end else begin
      if (cell_any_wr) begin
        known_r  <= 1'b1;
        shadow_r <= cell_any_wdata;
      end
      if (cell_rd) reads_r <= reads_r + 1'b1;
      if (cell_wr) writes_r <= writes_r + 1'b1;
      for (int p = 0; p < NUM_ENG; p++) begin
        if (rd_en[2*p] && {rd_addr[2*p], {wheel, 1'b0} + BANK_W'(8 * p)} == watch_cell)
          pipe_rd_r[p] <= 1'b1;
      end
    end
  end

  // Every write-back adds exactly one to the value the cell had
  a_increment :
  assert property (@(posedge i_clk) !rst_n || !cell_wr || !known_r || cell_wdata == shadow_r + 1'b1);

  // At most one update of the cell is between its read and its write-back
  a_one_in_flight :
  assert property (@(posedge i_clk) !rst_n || (reads_r - writes_r) <= CNT_W'(1));

  // No write-back without its read
  a_no_duplicate :
  assert property (@(posedge i_clk) !rst_n || writes_r <= reads_r);

  // Both pipelines update the cell, and one update follows the other's write-back closely
  c_both_pipes :
  cover property (@(posedge i_clk) rst_n && pipe_rd_r == '1 && writes_r >= CNT_W'(3));

endmodule
