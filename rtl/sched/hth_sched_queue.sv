// Per-channel ready queues

module hth_sched_queue
  import hth_pkg::*;
#(
    parameter int unsigned DEPTH  = RQ_DEPTH,
    parameter int unsigned TIME_W = 24,
    parameter int unsigned CNT_W  = $clog2(DEPTH + 1)
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic        [NUM_CH-1:0]             i_enable,
    input  logic        [TIME_W-1:0]             i_now,
    input  logic                                 i_push_valid,
    input  frame_desc_t                          i_push_desc,
    input  logic        [NUM_CH-1:0]             i_pop,
    input  logic        [NUM_CH-1:0]             i_head_keep,
    output logic        [NUM_CH-1:0]             o_head_valid,
    output frame_desc_t [NUM_CH-1:0]             o_head_desc,
    output logic        [NUM_CH-1:0][TIME_W-1:0] o_head_ready,
    output logic        [NUM_CH-1:0]             o_pending,
    output logic        [NUM_CH-1:0][ CNT_W-1:0] o_count,
    output logic        [NUM_CH-1:0]             o_push_taken,
    output logic        [NUM_CH-1:0]             o_evt_queued,
    output logic        [NUM_CH-1:0][       2:0] o_evt_drop,
    output logic        [NUM_CH-1:0]             o_drop_owed
);

  localparam int unsigned DESC_W = $bits(frame_desc_t);
  localparam int unsigned ENTRY_W = DESC_W + TIME_W;
  localparam int unsigned SLICE_W = 64;
  localparam int unsigned SLICES = (ENTRY_W + SLICE_W - 1) / SLICE_W;
  localparam int unsigned PAD_W = SLICES * SLICE_W;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned RAM_DEPTH = NUM_CH * DEPTH;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned OWED_W = CNT_W + 1;
  localparam int unsigned DROP_BURST = 6;

  // Queue state
  logic        [    NUM_CH-1:0][ PTR_W-1:0] wr_ptr_r;
  logic        [    NUM_CH-1:0][ PTR_W-1:0] wr_ptr_nxt;
  logic        [    NUM_CH-1:0][ PTR_W-1:0] rd_ptr_r;
  logic        [    NUM_CH-1:0][ PTR_W-1:0] rd_ptr_nxt;
  logic        [    NUM_CH-1:0][ CNT_W-1:0] ram_cnt_r;
  logic        [    NUM_CH-1:0][ CNT_W-1:0] ram_cnt_nxt;
  logic        [    NUM_CH-1:0]             head_valid_r;
  logic        [    NUM_CH-1:0]             head_valid_nxt;
  frame_desc_t [    NUM_CH-1:0]             head_desc_r;
  logic        [    NUM_CH-1:0][TIME_W-1:0] head_ready_r;
  logic        [    NUM_CH-1:0][OWED_W-1:0] owed_r;
  logic        [    NUM_CH-1:0][OWED_W-1:0] owed_nxt;
  logic        [    NUM_CH-1:0]             evt_queued_r;
  logic        [    NUM_CH-1:0][       2:0] evt_drop_r;
  logic        [    NUM_CH-1:0][       2:0] evt_drop_nxt;
  logic        [    NUM_CH-1:0]             restart_owed_r;

  // Head refill
  logic                                     fill_valid_r;
  logic        [      CH_W-1:0]             fill_ch_r;
  logic        [      CH_W-1:0]             fill_ptr_r;
  logic        [    NUM_CH-1:0]             fill_need;
  logic                                     fill_go;
  logic        [      CH_W-1:0]             fill_ch;
  logic        [    NUM_CH-1:0]             fill_busy;
  logic        [    NUM_CH-1:0]             fill_land;

  // Push and flush
  logic        [      CH_W-1:0]             push_ch;
  logic        [    NUM_CH-1:0]             push_here;
  logic        [    NUM_CH-1:0]             push_drop;
  logic        [    NUM_CH-1:0][ CNT_W-1:0] flushed;
  logic        [    NUM_CH-1:0][       2:0] emitted;

  // Descriptor RAM
  frame_desc_t                              store_desc;
  logic        [     PAD_W-1:0]             ram_wdata;
  // The pad bits above the ready time are written as zero and never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [     PAD_W-1:0]             ram_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [RAM_ADDR_W-1:0]             ram_waddr;
  logic        [RAM_ADDR_W-1:0]             ram_raddr;

  assign push_ch = i_push_desc.ch;

  // Track frames on the way to each head
  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      fill_busy[ch] = fill_valid_r && (32'(fill_ch_r) == ch);
      fill_land[ch] = fill_busy[ch] && i_enable[ch];
      fill_need[ch] = i_enable[ch] && (ram_cnt_r[ch] != '0) && !head_valid_r[ch] && !fill_busy[ch];
    end
  end

  // Accept a push unless the channel is disabled or its queue is full
  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      logic [CNT_W:0] total;
      total = (CNT_W + 1)'(ram_cnt_r[ch]) + (CNT_W + 1)'(fill_busy[ch]) +
          (CNT_W + 1)'(head_valid_r[ch]);
      push_here[ch] = i_push_valid && (32'(push_ch) == ch) && i_enable[ch] && (32'(total) < DEPTH);
      push_drop[ch] = i_push_valid && (32'(push_ch) == ch) && !push_here[ch];
    end
  end

  assign o_push_taken = push_here;

  // Pick one head to refill per cycle
  hth_sched_arb #(
      .WIDTH(NUM_CH)
  ) u_fill_arb (
      .i_req  (fill_need),
      .i_ptr  (fill_ptr_r),
      .o_valid(fill_go),
      .o_idx  (fill_ch)
  );

  // Update pointers, counts and heads
  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      logic fill_here;
      fill_here          = fill_go && (32'(fill_ch) == ch);
      wr_ptr_nxt[ch]     = wr_ptr_r[ch] + PTR_W'(push_here[ch]);
      rd_ptr_nxt[ch]     = rd_ptr_r[ch] + PTR_W'(fill_here);
      ram_cnt_nxt[ch]    = ram_cnt_r[ch] + CNT_W'(push_here[ch]) - CNT_W'(fill_here);
      head_valid_nxt[ch] = head_valid_r[ch];
      if (fill_land[ch]) begin
        head_valid_nxt[ch] = 1'b1;
      end else if (i_pop[ch]) begin
        head_valid_nxt[ch] = 1'b0;
      end
      flushed[ch] = '0;

      // Drop everything queued on a disabled channel except an offered head
      if (!i_enable[ch]) begin
        flushed[ch] = ram_cnt_r[ch] + CNT_W'(fill_busy[ch]) +
            CNT_W'(head_valid_r[ch] && !i_head_keep[ch]);
        rd_ptr_nxt[ch] = wr_ptr_r[ch];
        ram_cnt_nxt[ch] = '0;
        if (!i_head_keep[ch]) begin
          head_valid_nxt[ch] = 1'b0;
        end
      end

      // Report drops at most a few a cycle
      emitted[ch] = (owed_r[ch] > OWED_W'(DROP_BURST)) ? 3'(DROP_BURST) : 3'(owed_r[ch]);
      owed_nxt[ch] = owed_r[ch] - OWED_W'(emitted[ch]) + OWED_W'(flushed[ch]);
      evt_drop_nxt[ch] = emitted[ch] + 3'(push_drop[ch]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r     <= '0;
      rd_ptr_r     <= '0;
      ram_cnt_r    <= '0;
      head_valid_r <= '0;
      owed_r       <= '0;
      fill_valid_r <= 1'b0;
      fill_ch_r    <= '0;
      fill_ptr_r   <= '0;
      evt_queued_r <= '0;
      evt_drop_r   <= '0;
    end else begin
      wr_ptr_r     <= wr_ptr_nxt;
      rd_ptr_r     <= rd_ptr_nxt;
      ram_cnt_r    <= ram_cnt_nxt;
      head_valid_r <= head_valid_nxt;
      owed_r       <= owed_nxt;
      fill_valid_r <= fill_go;
      if (fill_go) begin
        fill_ch_r  <= fill_ch;
        fill_ptr_r <= fill_ch + 1'b1;
      end
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        evt_queued_r[ch] <= push_here[ch];
      end
      evt_drop_r <= evt_drop_nxt;
    end
  end

  // Owe a trace restart whose frame was dropped to the channel's next stored trace frame.
  // The owed bit only sets the stored restart bit, which keeps it off the paths from the
  // pushed descriptor into the hold counts.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart_owed_r <= '0;
    end else begin
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        if (!i_enable[ch]) begin
          restart_owed_r[ch] <= 1'b0;
        end else if (push_drop[ch] && i_push_desc.restart) begin
          restart_owed_r[ch] <= 1'b1;
        end else if (push_here[ch] && !i_push_desc.cfg.out_raw) begin
          restart_owed_r[ch] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    store_desc = i_push_desc;
    if (restart_owed_r[push_ch] && !i_push_desc.cfg.out_raw) begin
      store_desc.restart = 1'b1;
    end
  end

  // Load a head from the RAM
  always_ff @(posedge i_clk) begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      if (fill_land[ch]) begin
        head_desc_r[ch]  <= frame_desc_t'(ram_rdata[DESC_W-1:0]);
        head_ready_r[ch] <= ram_rdata[DESC_W+:TIME_W];
      end
    end
  end

  // Store the ready time above the descriptor and split the entry over several RAMs
  assign ram_wdata = PAD_W'({i_now, store_desc});
  assign ram_waddr = {push_ch, wr_ptr_r[push_ch]};
  assign ram_raddr = {fill_ch, rd_ptr_r[fill_ch]};

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    hth_ram_tp #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(SLICE_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (fill_go),
        .i_raddr(ram_raddr),
        .o_rdata(ram_rdata[s*SLICE_W+:SLICE_W]),
        .i_we   (|push_here),
        .i_waddr(ram_waddr),
        .i_wdata(ram_wdata[s*SLICE_W+:SLICE_W])
    );
  end

  assign o_head_valid = head_valid_r;
  assign o_head_desc  = head_desc_r;
  assign o_head_ready = head_ready_r;
  assign o_evt_queued = evt_queued_r;
  assign o_evt_drop   = evt_drop_r;

  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      o_pending[ch]   = (ram_cnt_r[ch] != '0) || fill_busy[ch];
      o_count[ch]     = ram_cnt_r[ch] + CNT_W'(fill_busy[ch]) + CNT_W'(head_valid_r[ch]);
      o_drop_owed[ch] = (owed_r[ch] != '0) || (evt_drop_r[ch] != '0) || push_drop[ch];
    end
  end

`ifndef SYNTHESIS
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_check
    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(ram_cnt_r[ch]) + 32'(fill_busy[ch]) + 32'(head_valid_r[ch]) <= DEPTH)
    else $error("hth_sched_queue: channel %0d holds more than the queue depth", ch);
    a_pop_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop[ch] |-> head_valid_r[ch])
    else $error("hth_sched_queue: pop of an empty head on channel %0d", ch);
    a_pop_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop[ch] |-> i_head_keep[ch])
    else $error("hth_sched_queue: pop of a head that is not kept on channel %0d", ch);
    a_fill_empty_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_busy[ch] |-> !head_valid_r[ch])
    else $error("hth_sched_queue: refill onto a full head on channel %0d", ch);
    a_ptr_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      PTR_W'(wr_ptr_r[ch] - rd_ptr_r[ch]) == PTR_W'(ram_cnt_r[ch]))
    else $error("hth_sched_queue: pointers and count disagree on channel %0d", ch);
  end
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_check_owed
    a_owed_from_drop :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $rose(restart_owed_r[ch]) |-> $past(push_drop[ch] && i_push_desc.restart && i_enable[ch]))
    else $error("hth_sched_queue: channel %0d owes a restart that no dropped frame carried", ch);
    a_owed_given :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push_here[ch] && !i_push_desc.cfg.out_raw |=> !restart_owed_r[ch])
    else $error("hth_sched_queue: channel %0d still owes a restart after a stored trace frame", ch);
  end
  a_fill_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_go && (|push_here) |-> ram_raddr != ram_waddr)
  else $error("hth_sched_queue: refill reads the entry being written");
  a_push_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_push_valid))
  else $error("hth_sched_queue: push valid unknown");
`endif

endmodule
