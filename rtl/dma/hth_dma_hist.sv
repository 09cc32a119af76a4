// Histogram record source

module hth_dma_hist
  import hth_pkg::*;
#(
    parameter int unsigned DEPTH       = 32,
    parameter int unsigned ORDER_DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input hist_static_t [NUM_CH-1:0] i_hist_static,
    input logic         [NUM_CH-1:0] i_ch_reset,

    // Records from the histogram unit
    input  logic                                   i_hist_valid,
    output logic                                   o_hist_ready,
    input  rec_beat_t                              i_hist,
    input  logic      [NUM_CH-1:0][RING_IDX_W-1:0] i_cons_idx,
    output logic      [NUM_CH-1:0][RING_IDX_W-1:0] o_prod_idx,
    output logic      [NUM_CH-1:0]                 o_done,
    output hist_evt_t [NUM_CH-1:0]                 o_evt,

    // Oversized record, in the cycle of its slot decision
    output logic            o_cfg_err,
    output logic [CH_W-1:0] o_cfg_err_ch,

    // Next burst
    output logic                  o_cand_valid,
    output logic [AXI_ADDR_W-1:0] o_cand_addr,
    output logic [           4:0] o_cand_len,
    output logic [      CH_W-1:0] o_cand_ch,
    output logic                  o_cand_last,
    output logic                  o_cand_in_ring,
    input  logic                  i_cand_grant,

    // Beat reads, data one cycle later, and the last response of a record
    input  logic                  i_rd_en,
    output logic [AXI_DATA_W-1:0] o_rd_data,
    input  logic                  i_retire
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned ORDER_CNT_W = $clog2(ORDER_DEPTH + 1);

  typedef enum logic [2:0] {
    ST_RUN    = 3'd0,
    ST_DECIDE = 3'd1,
    ST_OFFSET = 3'd2,
    ST_BASE   = 3'd3,
    ST_FIRST  = 3'd4
  } start_state_e;

  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic            keep;
  } order_ent_t;

  // Ring set-up, registered at the port
  hist_static_t [     NUM_CH-1:0]                 static_r;
  logic         [     NUM_CH-1:0][RING_IDX_W-1:0] resv_idx_r;
  logic         [     NUM_CH-1:0][RING_IDX_W-1:0] prod_idx_r;

  // Record start
  start_state_e                                   state_r;
  start_state_e                                   state_nxt;
  logic         [       CH_W-1:0]                 first_ch_r;
  logic         [REC_BEATS_W-1:0]                 first_beats_r;
  logic         [ AXI_DATA_W-1:0]                 first_data_r;
  logic                                           drop_r;
  logic                                           ready_r;
  logic                                           ready_nxt;
  logic                                           accept;
  logic                                           take_first;
  logic                                           take_run;
  logic                                           no_payload;
  logic         [ RING_IDX_W-1:0]                 dec_count;
  logic         [ RING_IDX_W-1:0]                 dec_base;
  logic         [ RING_IDX_W-1:0]                 dec_next;
  logic                                           dec_full;
  logic                                           dec_big;
  logic                                           dec_keep;
  logic         [ RING_IDX_W-1:0]                 slot_idx_r;
  logic         [ AXI_ADDR_W-1:0]                 slot_off_r;

  // Burst former
  logic         [ AXI_ADDR_W-1:0]                 slot_addr_r;
  logic         [ AXI_ADDR_W-1:0]                 cur_addr_r;
  logic         [ AXI_ADDR_W-1:0]                 burst_addr_r;
  logic         [            4:0]                 burst_len_r;
  logic         [REC_BEATS_W-1:0]                 seg_left_r;
  logic                                           seg_header_r;
  logic         [       CH_W-1:0]                 form_ch_r;
  logic         [ AXI_ADDR_W-1:0]                 form_base_r;
  logic         [   AXI_ADDR_W:0]                 form_span_r;
  logic         [   AXI_ADDR_W:0]                 form_end_r;
  logic                                           form_beat;
  logic         [ AXI_ADDR_W-1:0]                 form_addr;
  logic         [            4:0]                 form_len;
  logic                                           form_seg_last;
  logic                                           form_close;
  logic                                           close_r;
  logic         [ AXI_ADDR_W-1:0]                 close_addr_r;
  logic         [   AXI_ADDR_W:0]                 close_end_r;
  logic         [            4:0]                 close_len_r;
  logic                                           close_last_r;
  logic                                           burst_wait;

  // Burst candidate
  logic                                           cand_valid_r;
  logic         [ AXI_ADDR_W-1:0]                 cand_addr_r;
  logic         [            4:0]                 cand_len_r;
  logic         [       CH_W-1:0]                 cand_ch_r;
  logic                                           cand_last_r;
  logic                                           cand_in_ring_r;

  // Beat buffer
  logic                                           wr_en_r;
  logic         [ AXI_DATA_W-1:0]                 wr_data_r;
  logic         [      PTR_W-1:0]                 wr_ptr_r;
  logic         [      PTR_W-1:0]                 rd_ptr_r;
  logic         [      CNT_W-1:0]                 held_r;
  logic         [      CNT_W-1:0]                 held_nxt;

  // Record order
  order_ent_t                                     order_in;
  order_ent_t                                     order_head;
  logic                                           order_push;
  logic                                           order_valid;
  logic                                           order_pop;
  logic                                           order_ready;
  logic         [ORDER_CNT_W-1:0]                 order_count;
  logic         [ORDER_CNT_W-1:0]                 order_count_nxt;
  logic         [ORDER_CNT_W-1:0]                 retired_r;
  logic                                           publish;

  logic         [     NUM_CH-1:0]                 done_r;
  hist_evt_t    [     NUM_CH-1:0]                 evt_r;

  function automatic logic [RING_IDX_W-1:0] ring_next(input logic [RING_IDX_W-1:0] idx,
                                                      input logic [RING_IDX_W-1:0] count);
    return (idx == count - 1'b1) ? '0 : idx + 1'b1;
  endfunction

  // Register the static fields at the port, so that no path starts at another unit
  always_ff @(posedge i_clk) begin
    static_r <= i_hist_static;
  end

  assign o_hist_ready = i_rst_n && ready_r;
  assign accept = i_hist_valid && o_hist_ready;
  assign take_first = accept && i_hist.first;
  assign take_run = accept && !i_hist.first;

  // Decide on the slot of a record from its held first beat
  assign dec_count = static_r[first_ch_r].slot_count;
  assign dec_base = resv_idx_r[first_ch_r];
  assign dec_next = ring_next(dec_base, dec_count);
  assign dec_full = (dec_next == i_cons_idx[first_ch_r]);
  assign dec_big = ({17'd0, first_beats_r, 4'b0000} > (34'd1 << static_r[first_ch_r].slot_log2));
  assign dec_keep = !dec_full && !dec_big;

  // Step through a record's start: decision, slot offset, slot address, first beat
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_RUN: begin
        if (take_first) begin
          state_nxt = ST_DECIDE;
        end
      end
      ST_DECIDE: state_nxt = dec_keep ? ST_OFFSET : ST_RUN;
      ST_OFFSET: state_nxt = ST_BASE;
      ST_BASE:   state_nxt = ST_FIRST;
      default: begin
        if (!burst_wait) begin
          state_nxt = ST_RUN;
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_RUN;
      drop_r  <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (state_r == ST_DECIDE) begin
        drop_r <= !dec_keep;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_first) begin
      first_ch_r    <= i_hist.ch;
      first_beats_r <= i_hist.beats;
      first_data_r  <= i_hist.data;
    end
    if (state_r == ST_DECIDE) begin
      slot_idx_r <= dec_base;
    end
    // Shift for the slot offset and the ring's span, then add for the ring end
    if (state_r == ST_OFFSET) begin
      slot_off_r <= AXI_ADDR_W'(slot_idx_r) << static_r[first_ch_r].slot_log2;
      form_span_r <= (AXI_ADDR_W + 1)'(static_r[first_ch_r].slot_count) <<
          static_r[first_ch_r].slot_log2;
      form_base_r <= static_r[first_ch_r].ring_base;
      form_ch_r <= first_ch_r;
    end
    if (state_r == ST_BASE) begin
      form_end_r <= {1'b0, form_base_r} + form_span_r;
    end
  end

  // Reserve and publish slots in each channel's histogram ring
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resv_idx_r <= '0;
      prod_idx_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (i_ch_reset[c]) begin
          resv_idx_r[c] <= '0;
          prod_idx_r[c] <= '0;
        end else begin
          if (state_r == ST_DECIDE && dec_keep && first_ch_r == CH_W'(c)) begin
            resv_idx_r[c] <= dec_next;
          end
          if (publish && order_head.ch == CH_W'(c)) begin
            prod_idx_r[c] <= ring_next(prod_idx_r[c], static_r[c].slot_count);
          end
        end
      end
    end
  end

  assign o_prod_idx = prod_idx_r;

  // Form bursts as beats arrive: the payload from offset 64, then the header. A burst ends
  // at 16 beats, before a 4 KB boundary or at the end of its segment.
  assign form_beat = (take_run && !drop_r) || (state_r == ST_FIRST && !burst_wait);
  assign form_addr = (burst_len_r == '0) ? cur_addr_r : burst_addr_r;
  assign no_payload = (first_beats_r == REC_BEATS_W'(HDR_BEATS));
  assign form_len = burst_len_r + 1'b1;
  assign form_seg_last = (seg_left_r == REC_BEATS_W'(1));
  assign form_close = (form_len == 5'(AXI_MAX_BURST)) || (cur_addr_r[11:4] == 8'hFF) ||
      form_seg_last;

  always_ff @(posedge i_clk) begin
    // A record without payload, a final record of no frame, starts with its header
    if (state_r == ST_BASE) begin
      slot_addr_r <= form_base_r + slot_off_r;
      cur_addr_r <= form_base_r + slot_off_r + (no_payload ? '0 : AXI_ADDR_W'(HDR_BYTES));
      seg_left_r <= no_payload ? REC_BEATS_W'(HDR_BEATS) : first_beats_r - REC_BEATS_W'(HDR_BEATS);
      seg_header_r <= no_payload;
    end else if (form_beat) begin
      if (form_seg_last && !seg_header_r) begin
        cur_addr_r   <= slot_addr_r;
        seg_left_r   <= REC_BEATS_W'(HDR_BEATS);
        seg_header_r <= 1'b1;
      end else begin
        cur_addr_r <= cur_addr_r + AXI_ADDR_W'(BEAT_BYTES);
        seg_left_r <= seg_left_r - 1'b1;
      end
    end
    if (form_beat) begin
      burst_addr_r <= form_addr;
    end
    if (form_beat && form_close) begin
      close_addr_r <= form_addr;
      close_end_r  <= {1'b0, cur_addr_r} + (AXI_ADDR_W + 1)'(BEAT_BYTES);
      close_len_r  <= form_len;
      close_last_r <= form_seg_last && seg_header_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_len_r <= '0;
      close_r     <= 1'b0;
    end else begin
      close_r <= form_beat && form_close;
      if (state_r == ST_BASE) begin
        burst_len_r <= '0;
      end else if (form_beat) begin
        burst_len_r <= form_close ? '0 : form_len;
      end
    end
  end

  // Offer the closed burst after its ring check, and take no beat while it waits
  assign burst_wait = close_r || (cand_valid_r && !i_cand_grant);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
    end else if (close_r) begin
      cand_valid_r <= 1'b1;
    end else if (i_cand_grant) begin
      cand_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (close_r) begin
      cand_addr_r    <= close_addr_r;
      cand_len_r     <= close_len_r;
      cand_ch_r      <= form_ch_r;
      cand_last_r    <= close_last_r;
      cand_in_ring_r <= (close_addr_r >= form_base_r) && (close_end_r <= form_end_r);
    end
  end

  assign o_cand_valid   = cand_valid_r;
  assign o_cand_addr    = cand_addr_r;
  assign o_cand_len     = cand_len_r;
  assign o_cand_ch      = cand_ch_r;
  assign o_cand_last    = cand_last_r;
  assign o_cand_in_ring = cand_in_ring_r;

  // Beat buffer, written one cycle after the beat enters the former
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en_r <= 1'b0;
    end else begin
      wr_en_r <= form_beat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (form_beat) begin
      wr_data_r <= (state_r == ST_FIRST) ? first_data_r : i_hist.data;
    end
  end

  hth_ram_tp #(
      .DEPTH(DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_beats (
      .i_clk  (i_clk),
      .i_re   (i_rd_en),
      .i_raddr(rd_ptr_r),
      .o_rdata(o_rd_data),
      .i_we   (wr_en_r),
      .i_waddr(wr_ptr_r),
      .i_wdata(wr_data_r)
  );

  // Count beats from the former until they are read
  always_comb begin
    held_nxt = held_r;
    if (form_beat) begin
      held_nxt = held_nxt + 1'b1;
    end
    if (i_rd_en) begin
      held_nxt = held_nxt - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      held_r   <= '0;
    end else begin
      held_r <= held_nxt;
      if (wr_en_r) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (i_rd_en) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
    end
  end

  // Take beats while the buffer and the order queue have room, no burst waits and no
  // record start is being decided
  assign order_count_nxt = order_count + ORDER_CNT_W'(order_push) - ORDER_CNT_W'(order_pop);
  assign ready_nxt = (state_nxt == ST_RUN) && !(form_beat && form_close) && !close_r &&
      !(cand_valid_r && !i_cand_grant) && (32'(held_nxt) < DEPTH) &&
      (32'(order_count_nxt) < ORDER_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b1;
    end else begin
      ready_r <= ready_nxt;
    end
  end

  // Record outcomes in arrival order. A dropped record is done at once, a kept one after
  // its last response, so the done pulses of a channel follow its record order.
  assign order_push    = (state_r == ST_DECIDE);
  assign order_in.ch   = first_ch_r;
  assign order_in.keep = dec_keep;

  hth_fifo #(
      .WIDTH($bits(order_ent_t)),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(order_push),
      .o_ready(order_ready),
      .i_data (order_in),
      .o_valid(order_valid),
      .i_ready(order_pop),
      .o_data (order_head),
      .o_count(order_count)
  );

  assign publish   = order_valid && order_head.keep && (retired_r != '0);
  assign order_pop = order_valid && (!order_head.keep || (retired_r != '0));

  // Count kept records whose last response has arrived and that wait for publication
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retired_r <= '0;
    end else begin
      retired_r <= retired_r + ORDER_CNT_W'(i_retire) - ORDER_CNT_W'(publish);
    end
  end

  // Done pulses and events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= '0;
      evt_r  <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        done_r[c] <= order_pop && (order_head.ch == CH_W'(c));
        evt_r[c].record_done <= publish && (order_head.ch == CH_W'(c));
        evt_r[c].record_drop  <= (state_r == ST_DECIDE) && dec_full && !dec_big &&
            (first_ch_r == CH_W'(c));
        evt_r[c].frame_skip <= 1'b0;
        evt_r[c].freed <= 1'b0;
      end
    end
  end

  assign o_done       = done_r;
  assign o_evt        = evt_r;
  assign o_cfg_err    = (state_r == ST_DECIDE) && dec_big;
  assign o_cfg_err_ch = first_ch_r;

`ifndef SYNTHESIS
  logic [REC_BEATS_W-1:0] in_rec_cnt_r;

  // Track the position inside the incoming record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_rec_cnt_r <= '0;
    end else if (accept) begin
      in_rec_cnt_r <= i_hist.last ? '0 : in_rec_cnt_r + 1'b1;
    end
  end

  a_first_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> (i_hist.first == (in_rec_cnt_r == '0)))
  else $error("hth_dma_hist: first flag at beat %0d", in_rec_cnt_r);
  a_last_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> (i_hist.last == (in_rec_cnt_r == i_hist.beats - 1'b1)))
  else $error("hth_dma_hist: last flag at beat %0d of %0d", in_rec_cnt_r, i_hist.beats);
  a_min_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && i_hist.first |-> i_hist.beats >= REC_BEATS_W'(HDR_BEATS))
  else $error("hth_dma_hist: record of %0d beats", i_hist.beats);
  a_run_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> state_r == ST_RUN)
  else $error("hth_dma_hist: beat taken while a record start is decided");
  a_one_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close_r |-> !cand_valid_r)
  else $error("hth_dma_hist: second burst closed while one waits");
  a_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cand_grant |-> cand_valid_r)
  else $error("hth_dma_hist: grant without a burst");
  a_held_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(held_r) <= DEPTH)
  else $error("hth_dma_hist: %0d beats held", held_r);
  a_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> held_r != '0)
  else $error("hth_dma_hist: read from an empty buffer");
  a_order_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_push |-> order_ready)
  else $error("hth_dma_hist: order queue overflow");
  a_retire_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(retired_r) <= 32'(order_count))
  else $error("hth_dma_hist: %0d records retired, %0d in the order queue", retired_r, order_count);
  a_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cand_valid_r |-> ({1'b0, cand_addr_r[11:0]} + {4'd0, cand_len_r, 4'b0000}) <= 13'd4096)
  else $error("hth_dma_hist: burst at %h of %0d beats crosses 4 KB", cand_addr_r, cand_len_r);
`endif

endmodule
