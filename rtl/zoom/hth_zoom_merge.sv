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
    input qitem_t i_push,

    output logic   o_valid,
    output mitem_t o_item
);

  localparam int unsigned PTR_W = $clog2(MQ_DEPTH);
  localparam int unsigned CNT_W = $clog2(MQ_DEPTH + 1);

  function automatic logic [PTR_W-1:0] next(input logic [PTR_W-1:0] ptr);
    return (32'(ptr) == MQ_DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  // Queue of final-stage outputs: payload in a RAM, channel and live bit in flip-flops so that
  // a restart can squash entries; a squashed entry stays as a hole until it is popped
  logic   [MQ_DEPTH-1:0]           live_r;
  logic   [MQ_DEPTH-1:0][CH_W-1:0] qch_r;
  logic   [   PTR_W-1:0]           head_r;
  logic   [   PTR_W-1:0]           head_nxt;
  logic   [   PTR_W-1:0]           tail_r;
  logic   [   CNT_W-1:0]           count_r;
  logic                            push;
  logic                            pop;
  qitem_t                          ram_rdata;
  qitem_t                          byp_r;
  logic                            use_byp_r;
  qitem_t                          head_item;

  assign push     = i_push_valid && !i_squash[i_push.ch];
  assign pop      = !i_dir_valid && count_r != '0;
  assign head_nxt = pop ? next(head_r) : head_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r  <= '0;
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      for (int e = 0; e < MQ_DEPTH; e++) begin
        if (i_squash[qch_r[e]]) live_r[e] <= 1'b0;
      end
      if (pop) live_r[head_r] <= 1'b0;
      if (push) begin
        live_r[tail_r] <= 1'b1;
        tail_r <= next(tail_r);
      end
      head_r  <= head_nxt;
      count_r <= count_r + CNT_W'(push) - CNT_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) qch_r[tail_r] <= i_push.ch;
  end

  // Read the next head every clock; a push into that entry in the same clock goes around
  hth_ram_tp #(
      .DEPTH(MQ_DEPTH),
      .WIDTH($bits(qitem_t))
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (i_rst_n),
      .i_raddr(head_nxt),
      .o_rdata(ram_rdata),
      .i_we   (push),
      .i_waddr(tail_r),
      .i_wdata(i_push)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      use_byp_r <= 1'b0;
    end else begin
      use_byp_r <= push && tail_r == head_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) byp_r <= i_push;
  end

  assign head_item = use_byp_r ? byp_r : ram_rdata;

  // The fixed-latency lane goes first; queued outputs take the free clocks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= i_dir_valid || (pop && live_r[head_r] && !i_squash[qch_r[head_r]]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_dir_valid) begin
      o_item <= i_dir;
    end else begin
      o_item <= '{
          zoomed: 1'b1,
          chain: 1'b1,
          ch: head_item.ch,
          epoch: head_item.epoch,
          gain: head_item.gain,
          ts: head_item.ts,
          raw: '0,
          data: head_item.data
      };
    end
  end

`ifndef SYNTHESIS
  a_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= MQ_BOUND)
  else $error("hth_zoom_merge: merge queue holds %0d, above its bound", count_r);
  a_dir_not_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dir_valid |-> !i_dir.chain)
  else $error("hth_zoom_merge: chain output on the fixed-latency lane");
  a_head_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pop && live_r[head_r] |-> head_item.ch == qch_r[head_r])
  else $error("hth_zoom_merge: queue head read out of step");
`endif

endmodule
