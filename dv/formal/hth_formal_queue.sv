// Ready queue order and conservation proof harness

module hth_formal_queue
  import hth_pkg::*;
#(
    parameter bit KEEP_ENABLE = 1'b0
) (
    input logic                     i_clk,
    input logic        [NUM_CH-1:0] i_enable,
    input logic                     i_push_valid,
    input frame_desc_t              i_push_desc,
    input logic        [NUM_CH-1:0] i_pop,
    input logic        [NUM_CH-1:0] i_head_keep,
    input logic        [  CH_W-1:0] i_probe_ch
);

  localparam int unsigned TAG_W = 8;
  localparam int unsigned SUM_W = 10;

  logic rst_n = 1'b0;

  always_ff @(posedge i_clk) rst_n <= 1'b1;

  // Hold the probed channel
  logic [CH_W-1:0] probe_ch;

  always_ff @(posedge i_clk) begin
    if (!rst_n) probe_ch <= i_probe_ch;
  end

  // Number the probed channel's pushes in the top bits of the sequence field
  logic [TAG_W-1:0] tag_r;
  frame_desc_t push_desc;
  logic probe_push;

  assign probe_push = i_push_valid && (i_push_desc.ch == probe_ch);

  always_comb begin
    push_desc = i_push_desc;
    if (i_push_desc.ch == probe_ch) push_desc.seq[SEQ_W-1-:TAG_W] = tag_r;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) tag_r <= '0;
    else if (probe_push) tag_r <= tag_r + 1'b1;
  end

  logic        [NUM_CH-1:0]      head_valid;
  frame_desc_t [NUM_CH-1:0]      head_desc;
  logic        [NUM_CH-1:0]      pending;
  logic        [NUM_CH-1:0]      push_taken;
  logic        [NUM_CH-1:0]      evt_queued;
  logic        [NUM_CH-1:0][2:0] evt_drop;
  logic        [NUM_CH-1:0][23:0] head_ready;
  logic        [NUM_CH-1:0][$clog2(RQ_DEPTH + 1)-1:0] count;
  logic        [NUM_CH-1:0]      drop_owed;

  hth_sched_queue u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_enable    (i_enable),
      .i_now       ('0),
      .i_push_valid(i_push_valid),
      .i_push_desc (push_desc),
      .i_pop       (i_pop),
      .i_head_keep (i_head_keep),
      .o_head_valid(head_valid),
      .o_head_desc (head_desc),
      .o_head_ready(head_ready),
      .o_pending   (pending),
      .o_count     (count),
      .o_push_taken(push_taken),
      .o_evt_queued(evt_queued),
      .o_evt_drop  (evt_drop),
      .o_drop_owed (drop_owed)
  );

  // Pops of the probed channel and the running counts
  logic             pop;
  logic [TAG_W-1:0] pop_tag;
  logic             any_r;
  logic [TAG_W-1:0] last_r;
  logic [SUM_W-1:0] pushed_r, popped_r, dropped_r;
  logic [SUM_W-1:0] held;

  assign pop     = i_pop[probe_ch];
  assign pop_tag = head_desc[probe_ch].seq[SEQ_W-1-:TAG_W];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      any_r     <= 1'b0;
      last_r    <= '0;
      pushed_r  <= '0;
      popped_r  <= '0;
      dropped_r <= '0;
    end else begin
      if (pop) begin
        any_r  <= 1'b1;
        last_r <= pop_tag;
      end
      pushed_r  <= pushed_r + SUM_W'(probe_push);
      popped_r  <= popped_r + SUM_W'(pop);
      dropped_r <= dropped_r + SUM_W'(evt_drop[probe_ch]);
    end
  end

  // Frames still inside the queue: RAM, refill, head and drops not yet reported
  assign held = SUM_W'(u_queue.ram_cnt_r[probe_ch]) + SUM_W'(u_queue.fill_busy[probe_ch])
      + SUM_W'(head_valid[probe_ch]) + SUM_W'(u_queue.owed_r[probe_ch])
      + SUM_W'(evt_drop[probe_ch]);

`ifdef FORMAL
  // Keep only a valid head and pop only a kept one, as the dispatch does
  always_comb begin
    if (rst_n) begin
      assume ((i_pop & ~i_head_keep) == '0);
      assume ((i_head_keep & ~head_valid) == '0);
      if (KEEP_ENABLE) assume (i_enable[probe_ch]);
    end
  end

  // Heads leave in push order
  a_queue_order :
  assert property (@(posedge i_clk) !rst_n || !pop || !any_r || pop_tag > last_r);

  // Every push is popped, held or reported dropped, exactly once
  a_queue_conserve :
  assert property (@(posedge i_clk) !rst_n || pushed_r == popped_r + dropped_r + held);

  // With the channel kept enabled, no push is skipped
  a_queue_no_skip :
  assert property (@(posedge i_clk) !rst_n || !KEEP_ENABLE || !pop
      || pop_tag == (any_r ? last_r + 1'b1 : '0));

  c_second_pop :
  cover property (@(posedge i_clk) rst_n && any_r && pop);
`endif

endmodule
