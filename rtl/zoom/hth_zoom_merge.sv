// Zoom output merge

module hth_zoom_merge
  import hth_pkg::*;
  import hth_zoom_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_CH-1:0] i_squash,

    input logic   i_dir_valid,
    input mitem_t i_dir,
    input logic   i_push_valid,
    input mitem_t i_push,

    output logic   o_valid,
    output mitem_t o_item
);

  localparam int unsigned PTR_W = $clog2(MQ_DEPTH);
  localparam int unsigned CNT_W = $clog2(MQ_DEPTH + 1);

  function automatic logic [PTR_W-1:0] next(input logic [PTR_W-1:0] ptr);
    return (32'(ptr) == MQ_DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  // Queue of final-stage outputs; a squashed entry stays as a hole until it is popped
  logic   [MQ_DEPTH-1:0] live_r;
  mitem_t [MQ_DEPTH-1:0] item_r;
  logic   [   PTR_W-1:0] head_r;
  logic   [   PTR_W-1:0] tail_r;
  logic   [   CNT_W-1:0] count_r;
  logic                  push;
  logic                  pop;

  assign push = i_push_valid && !i_squash[i_push.ch];
  assign pop  = !i_dir_valid && count_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r  <= '0;
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      for (int e = 0; e < MQ_DEPTH; e++) begin
        if (i_squash[item_r[e].ch]) live_r[e] <= 1'b0;
      end
      if (pop) begin
        live_r[head_r] <= 1'b0;
        head_r <= next(head_r);
      end
      if (push) begin
        live_r[tail_r] <= 1'b1;
        tail_r <= next(tail_r);
      end
      count_r <= count_r + CNT_W'(push) - CNT_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) item_r[tail_r] <= i_push;
  end

  // The fixed-latency lane goes first; queued outputs take the free clocks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= i_dir_valid || (pop && live_r[head_r] && !i_squash[item_r[head_r].ch]);
    end
  end

  always_ff @(posedge i_clk) begin
    o_item <= i_dir_valid ? i_dir : item_r[head_r];
  end

`ifndef SYNTHESIS
  a_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= MQ_BOUND)
  else $error("hth_zoom_merge: merge queue holds %0d, above its bound", count_r);
  a_dir_not_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dir_valid |-> !i_dir.chain)
  else $error("hth_zoom_merge: chain output on the fixed-latency lane");
  a_push_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_valid |-> i_push.chain)
  else $error("hth_zoom_merge: queued output not from the chain");
`endif

endmodule
