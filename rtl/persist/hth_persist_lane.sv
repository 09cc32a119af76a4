// Point buffer and update pipeline of one lane

module hth_persist_lane
  import hth_pkg::*;
  import hth_persist_pkg::*;
#(
    parameter int unsigned              ROW_W   = 12,
    parameter int unsigned              ROWS    = LB_ROWS,
    parameter logic        [BANK_W-1:0] RD_OFF  = '0,
    parameter int unsigned              CELL_AW = ROW_W + BANK_W
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic [WHEEL_W-1:0] i_wheel,

    // One buffer row of four cells a beat
    input logic                    i_wr_valid,
    input logic [3:0][CELL_AW-1:0] i_wr_cells,

    // Entries taken from the buffer and entries written back
    output logic [ENT_W-1:0] o_rd_ent,
    output logic [ENT_W-1:0] o_done_ent,

    // Read and write-back on the wheel
    output logic               o_rd_en,
    output logic [  ROW_W-1:0] o_rd_addr,
    input  logic [HCELL_W-1:0] i_rdata,
    output logic               o_wr_en,
    output logic [  ROW_W-1:0] o_wr_addr,
    output logic [HCELL_W-1:0] o_wr_data
);

  localparam int unsigned PTR_W = $clog2(ROWS);
  localparam int unsigned RCNT_W = ENT_W - 2;

  logic [   RCNT_W-1:0]              wr_cnt_r;
  logic [   RCNT_W-1:0]              rd_cnt_r;
  logic                              ram_re;
  logic [4*CELL_AW-1:0]              ram_rdata;
  logic                              pend_r;

  // Prefetch rows
  logic [          3:0][CELL_AW-1:0] cur_r;
  logic                              cur_valid_r;
  logic [          1:0]              cur_idx_r;
  logic [          3:0][CELL_AW-1:0] nxt_r;
  logic                              nxt_valid_r;
  logic [   BANK_W-1:0]              lane_bank;
  logic [  CELL_AW-1:0]              head;
  logic                              issue;
  logic                              cur_end;

  // Update pipeline, read at t and write back at t + 3
  logic                              s1_valid_r;
  logic [    ROW_W-1:0]              s1_addr_r;
  logic                              s2_valid_r;
  logic [    ROW_W-1:0]              s2_addr_r;
  logic [  HCELL_W-1:0]              s2_data_r;
  logic                              s3_valid_r;
  logic [    ROW_W-1:0]              s3_addr_r;
  logic [  HCELL_W-1:0]              s3_data_r;
  logic [    ENT_W-1:0]              done_r;

  hth_ram_tp #(
      .DEPTH(ROWS),
      .WIDTH(4 * CELL_AW)
  ) u_buf (
      .i_clk  (i_clk),
      .i_re   (ram_re),
      .i_raddr(rd_cnt_r[PTR_W-1:0]),
      .o_rdata(ram_rdata),
      .i_we   (i_wr_valid),
      .i_waddr(wr_cnt_r[PTR_W-1:0]),
      .i_wdata(i_wr_cells)
  );

  // Fetch a row while the next-row register is free
  assign ram_re = (wr_cnt_r != rd_cnt_r) && !nxt_valid_r && !pend_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_cnt_r <= '0;
      rd_cnt_r <= '0;
      pend_r   <= 1'b0;
    end else begin
      if (i_wr_valid) begin
        wr_cnt_r <= wr_cnt_r + 1'b1;
      end
      if (ram_re) begin
        rd_cnt_r <= rd_cnt_r + 1'b1;
      end
      pend_r <= ram_re;
    end
  end

  // Issue the head cell when the wheel brings its bank
  assign lane_bank = {i_wheel, 1'b0} + RD_OFF;
  assign head = cur_r[cur_idx_r];
  assign issue = cur_valid_r && (head[BANK_W-1:0] == lane_bank);
  assign cur_end = !cur_valid_r || (issue && cur_idx_r == 2'd3);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
      cur_idx_r   <= '0;
      nxt_valid_r <= 1'b0;
    end else begin
      if (issue) begin
        cur_idx_r <= cur_idx_r + 1'b1;
      end
      if (cur_end) begin
        cur_idx_r <= '0;
        if (pend_r && !nxt_valid_r) begin
          cur_valid_r <= 1'b1;
        end else if (nxt_valid_r) begin
          cur_valid_r <= 1'b1;
          nxt_valid_r <= pend_r;
        end else begin
          cur_valid_r <= 1'b0;
        end
      end else if (pend_r) begin
        nxt_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cur_end) begin
      if (nxt_valid_r) begin
        cur_r <= nxt_r;
      end else if (pend_r) begin
        cur_r <= ram_rdata;
      end
    end
    if (pend_r && (!cur_end || nxt_valid_r)) begin
      nxt_r <= ram_rdata;
    end
  end

  // Read, take the cell, add one and write it back
  assign o_rd_en   = issue;
  assign o_rd_addr = head[CELL_AW-1:BANK_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      done_r     <= '0;
    end else begin
      s1_valid_r <= issue;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      if (s3_valid_r) begin
        done_r <= done_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    s1_addr_r <= o_rd_addr;
    s2_addr_r <= s1_addr_r;
    s2_data_r <= i_rdata;
    s3_addr_r <= s2_addr_r;
    s3_data_r <= s2_data_r + 1'b1;
  end

  assign o_wr_en    = s3_valid_r;
  assign o_wr_addr  = s3_addr_r;
  assign o_wr_data  = s3_data_r;
  assign o_rd_ent   = {rd_cnt_r, 2'b00};
  assign o_done_ent = done_r;

`ifndef SYNTHESIS
  a_lb_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid |-> RCNT_W'(wr_cnt_r - rd_cnt_r) < RCNT_W'(ROWS))
  else $error("hth_persist_lane: point buffer overflow");
  a_lb_parity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> head[0] == RD_OFF[0])
  else $error("hth_persist_lane: cell of the other lane's bank parity");
  a_cell_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_en |-> o_wr_data != '0)
  else $error("hth_persist_lane: cell count wrapped");
`endif

endmodule
