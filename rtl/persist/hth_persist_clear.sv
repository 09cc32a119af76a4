// Clearing of a histogram partition, four cells a clock

module hth_persist_clear
  import hth_pkg::*;
  import hth_persist_pkg::*;
#(
    parameter int unsigned ROW_W = 12
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic             i_start,
    input  logic [ROW_W-1:0] i_row_first,
    input  logic [  ROW_W:0] i_rows,
    output logic             o_busy,
    output logic             o_done,

    // Ports 12 to 15 of the wheel
    output logic [3:0]            o_en,
    output logic [3:0][ROW_W-1:0] o_addr
);

  logic             busy_r;
  logic [      2:0] step_r;
  logic [ROW_W-1:0] row_r;
  logic [  ROW_W:0] left_r;
  logic             done_r;

  // Clear two rows of all sixteen banks in every eight cycles: ports 12 and 13 sweep the
  // even and odd banks of the first row, ports 14 and 15 those of the second
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      step_r <= '0;
      row_r  <= '0;
      left_r <= '0;
      done_r <= 1'b0;
    end else begin
      done_r <= 1'b0;
      if (!busy_r) begin
        if (i_start) begin
          busy_r <= (i_rows != '0);
          done_r <= (i_rows == '0);
          step_r <= '0;
          row_r  <= i_row_first;
          left_r <= i_rows;
        end
      end else begin
        step_r <= step_r + 1'b1;
        if (step_r == 3'd7) begin
          row_r  <= row_r + ROW_W'(2);
          left_r <= left_r - (ROW_W + 1)'(2);
          if (left_r == (ROW_W + 1)'(2)) begin
            busy_r <= 1'b0;
            done_r <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      o_en[k]   = busy_r;
      o_addr[k] = row_r + ROW_W'(k >> 1);
    end
  end

  assign o_busy = busy_r;
  assign o_done = done_r;

`ifndef SYNTHESIS
  a_rows_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start && !busy_r |-> !i_rows[0])
  else $error("hth_persist_clear: odd row count");
`endif

endmodule
