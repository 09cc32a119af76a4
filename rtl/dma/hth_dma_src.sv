// Record queue and burst former of one source

module hth_dma_src
  import hth_pkg::*;
#(
    parameter int unsigned DEPTH      = 2048,
    parameter int unsigned DESC_DEPTH = 512,
    parameter int unsigned POS_W      = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                      i_rec_valid,
    output logic                      o_rec_ready,
    input  rec_beat_t                 i_rec,
    output logic      [REC_BEATS_W:0] o_fifo_free,

    // Slot decision on a record's first beat
    output logic                   o_stg_first,
    output logic [       CH_W-1:0] o_stg_ch,
    output logic [REC_BEATS_W-1:0] o_stg_beats,
    output logic                   o_drop_end,
    output logic [       CH_W-1:0] o_drop_ch,
    input  logic                   i_stg_keep,
    input  logic [ RING_IDX_W-1:0] i_stg_idx,
    // Reorder position of the record whose descriptor is written in this cycle
    input  logic [      POS_W-1:0] i_push_pos,

    input static_cfg_t [NUM_CH-1:0]               i_static_cfg,
    input logic        [NUM_CH-1:0][AXI_ADDR_W:0] i_ring_end,

    // Next burst
    output logic                  o_cand_valid,
    output logic [AXI_ADDR_W-1:0] o_cand_addr,
    output logic [           4:0] o_cand_len,
    output logic [      CH_W-1:0] o_cand_ch,
    output logic [     POS_W-1:0] o_cand_pos,
    output logic                  o_cand_rec_last,
    output logic                  o_cand_in_ring,
    input  logic                  i_cand_grant,

    // Slot of the offered burst and of the record being formed, and whether the offered
    // burst was loaded in the last cycle
    output logic [RING_IDX_W-1:0] o_cand_idx,
    output logic [      CH_W-1:0] o_cur_ch,
    output logic [RING_IDX_W-1:0] o_cur_idx,
    output logic                  o_cand_fresh,

    // Beat reads, data one cycle later
    input  logic                  i_rd_en,
    output logic [AXI_DATA_W-1:0] o_rd_data
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned DPTR_W = $clog2(DESC_DEPTH);
  localparam int unsigned DCNT_W = $clog2(DESC_DEPTH + 1);
  localparam int unsigned DESC_W = CH_W + RING_IDX_W + POS_W + REC_BEATS_W;
  localparam int unsigned ROOM_W = AXI_ADDR_W + 2;
  localparam int unsigned LOW_W = ROOM_W / 2;
  localparam int unsigned HIGH_W = ROOM_W - LOW_W;
  localparam int unsigned STEP_W = 10;
  localparam int unsigned STEP_HIGH_W = ROOM_W - STEP_W;
  localparam logic [ROOM_W-1:0] ROOM_BIAS = ROOM_W'(1) - ROOM_W'(HDR_BYTES);

  typedef struct packed {
    logic [CH_W-1:0]        ch;
    logic [RING_IDX_W-1:0]  idx;
    logic [POS_W-1:0]       pos;
    logic [REC_BEATS_W-1:0] beats;
  } desc_t;

  typedef enum logic [1:0] {
    LD_IDLE   = 2'd0,
    LD_READ   = 2'd1,
    LD_OFFSET = 2'd2,
    LD_BASE   = 2'd3
  } load_state_e;

  // Input stage
  logic                          stg_valid_r;
  rec_beat_t                     stg_beat_r;
  logic                          drop_r;
  logic                          drop_beat_r;
  logic                          drop_end_r;
  logic        [       CH_W-1:0] drop_ch_r;
  logic                          accept;
  logic                          keep;
  logic                          ram_we;
  logic        [ AXI_DATA_W-1:0] wr_data_r;

  // Queue pointers and counts
  logic        [      PTR_W-1:0] wr_ptr_r;
  logic        [      PTR_W-1:0] rd_ptr_r;
  logic        [      CNT_W-1:0] count_r;
  logic        [      CNT_W-1:0] count_nxt;
  logic        [      CNT_W-1:0] avail_r;
  logic        [      CNT_W-1:0] avail_nxt;
  logic                          ready_r;
  logic        [  REC_BEATS_W:0] free_r;
  logic        [  REC_BEATS_W:0] free_nxt;

  // Descriptor queue
  logic        [     DPTR_W-1:0] desc_wr_ptr_r;
  logic        [     DPTR_W-1:0] desc_rd_ptr_r;
  logic        [     DCNT_W-1:0] desc_count_r;
  logic                          desc_push;
  logic                          desc_pop;
  logic        [       CH_W-1:0] desc_ch_r;
  logic        [ RING_IDX_W-1:0] desc_idx_r;
  logic        [REC_BEATS_W-1:0] desc_beats_r;
  desc_t                         desc_in;
  logic        [     DESC_W-1:0] desc_rdata;
  desc_t                         desc_out;

  // Current record
  load_state_e                   load_state_r;
  logic                          rec_active_r;
  logic        [       CH_W-1:0] cur_ch_r;
  logic        [ RING_IDX_W-1:0] cur_idx_r;
  logic        [      POS_W-1:0] cur_pos_r;
  logic        [REC_BEATS_W-1:0] cur_beats_r;
  logic        [ AXI_ADDR_W-1:0] slot_off_r;
  logic        [ AXI_ADDR_W-1:0] slot_addr_r;
  logic        [ AXI_ADDR_W-1:0] cur_addr_r;
  logic        [ AXI_ADDR_W-1:0] ring_base_r;
  logic        [   AXI_ADDR_W:0] ring_end_r;
  logic signed [     ROOM_W-1:0] ring_span_r;
  logic        [REC_BEATS_W-1:0] seg_left_r;
  logic                          seg_header_r;

  // Burst candidate
  logic                          cand_valid_r;
  logic        [ AXI_ADDR_W-1:0] cand_addr_r;
  logic        [            4:0] cand_len_r;
  logic        [       CH_W-1:0] cand_ch_r;
  logic        [ RING_IDX_W-1:0] cand_idx_r;
  logic        [      POS_W-1:0] cand_pos_r;
  logic                          cand_rec_last_r;
  logic                          cand_in_ring_r;
  logic                          cand_load;
  logic                          cand_fresh_r;
  logic        [            8:0] to_page;
  logic        [            4:0] burst_len;
  logic                          seg_end;
  logic                          len_page;
  logic                          len_max;
  logic        [   AXI_ADDR_W:0] end_seg;
  logic        [   AXI_ADDR_W:0] end_max;
  logic        [   AXI_ADDR_W:0] end_page;
  logic        [REC_BEATS_W-1:0] left_page;
  logic        [REC_BEATS_W-1:0] left_max;
  logic        [ AXI_ADDR_W-1:0] burst_end_addr;
  logic        [   AXI_ADDR_W:0] burst_end;
  logic                          burst_in_ring;
  logic signed [     ROOM_W-1:0] room_r;
  logic signed [     ROOM_W-1:0] hdr_room_r;
  logic        [            8:0] burst_bytes;
  logic        [     ROOM_W-1:0] slot_off_wide;
  logic        [     ROOM_W-1:0] room_sum_bits;
  logic        [     ROOM_W-2:0] room_carry_bits;
  logic        [     ROOM_W-1:0] room_carry_up;
  logic        [        LOW_W:0] room_low;
  logic        [     HIGH_W-1:0] room_high;
  logic        [     HIGH_W-1:0] room_high_more;
  logic signed [      LOW_W+1:0] hdr_room_low;
  logic        [     HIGH_W-1:0] hdr_room_high;
  logic        [     HIGH_W-1:0] hdr_room_high_less;
  logic signed [     ROOM_W-1:0] room_start;
  logic signed [     ROOM_W-1:0] hdr_room_start;
  logic signed [       STEP_W:0] step_low;
  logic        [STEP_HIGH_W-1:0] step_high_less;
  logic signed [     ROOM_W-1:0] room_step;

  assign o_rec_ready = i_rst_n && ready_r;
  assign o_fifo_free = free_r;
  assign accept      = i_rec_valid && o_rec_ready;

  // Capture one beat per cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stg_valid_r <= 1'b0;
    end else begin
      stg_valid_r <= accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      stg_beat_r <= i_rec;
    end
  end

  assign o_stg_first = stg_valid_r && stg_beat_r.first;
  assign o_stg_ch    = stg_beat_r.ch;
  assign o_stg_beats = stg_beat_r.beats;

  // Keep or drop the beat, the record decision coming from its first beat
  assign keep = stg_beat_r.first ? i_stg_keep : !drop_r;

  // Count a dropped beat and report a dropped record's end a cycle later, which keeps the slot
  // decision of the other source off the count and busy adders
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_beat_r <= 1'b0;
      drop_end_r  <= 1'b0;
    end else begin
      drop_beat_r <= stg_valid_r && !keep;
      drop_end_r  <= stg_valid_r && stg_beat_r.last && !keep;
    end
  end

  always_ff @(posedge i_clk) begin
    drop_ch_r <= stg_beat_r.ch;
  end

  assign o_drop_end = drop_end_r;
  assign o_drop_ch  = drop_ch_r;

  // Register the decision before the queue write, which keeps the slot chain off the RAM pins
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_we    <= 1'b0;
      desc_push <= 1'b0;
    end else begin
      ram_we    <= stg_valid_r && keep;
      desc_push <= o_stg_first && i_stg_keep;
    end
  end

  // Stage every beat's data, the keep decision gating only the write. This keeps the other
  // source's slot decision off the 128 data enables, where the unit layout missed setup.
  always_ff @(posedge i_clk) begin
    if (stg_valid_r) begin
      wr_data_r <= stg_beat_r.data;
    end
    if (o_stg_first && i_stg_keep) begin
      desc_ch_r    <= stg_beat_r.ch;
      desc_idx_r   <= i_stg_idx;
      desc_beats_r <= stg_beat_r.beats;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r <= 1'b0;
    end else if (o_stg_first) begin
      drop_r <= !i_stg_keep;
    end
  end

  // Beat queue
  hth_ram_tp #(
      .DEPTH(DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_beats (
      .i_clk  (i_clk),
      .i_re   (i_rd_en),
      .i_raddr(rd_ptr_r),
      .o_rdata(o_rd_data),
      .i_we   (ram_we),
      .i_waddr(wr_ptr_r),
      .i_wdata(wr_data_r)
  );

  // Count accepted beats until they are read, dropped ones until decided
  always_comb begin
    count_nxt = count_r;
    if (accept) begin
      count_nxt = count_nxt + 1'b1;
    end
    if (drop_beat_r) begin
      count_nxt = count_nxt - 1'b1;
    end
    if (i_rd_en) begin
      count_nxt = count_nxt - 1'b1;
    end
  end

  // Count the free places beside the count, so the free count adds no subtractor to its path
  always_comb begin
    free_nxt = free_r;
    if (accept) begin
      free_nxt = free_nxt - 1'b1;
    end
    if (drop_beat_r) begin
      free_nxt = free_nxt + 1'b1;
    end
    if (i_rd_en) begin
      free_nxt = free_nxt + 1'b1;
    end
  end

  // Count stored beats that no burst has claimed yet
  always_comb begin
    avail_nxt = avail_r;
    if (ram_we) begin
      avail_nxt = avail_nxt + 1'b1;
    end
    if (i_cand_grant) begin
      avail_nxt = avail_nxt - CNT_W'(cand_len_r);
    end
  end

  // Register the ready and the free count from the next count, so both ports leave a flop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      avail_r  <= '0;
      ready_r  <= 1'b1;
      free_r   <= (REC_BEATS_W + 1)'(DEPTH);
    end else begin
      count_r <= count_nxt;
      avail_r <= avail_nxt;
      ready_r <= (count_nxt < CNT_W'(DEPTH));
      free_r  <= free_nxt;
      if (ram_we) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (i_rd_en) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
    end
  end

  // Descriptor queue, the reorder position joining in the write cycle
  always_comb begin
    desc_in.ch    = desc_ch_r;
    desc_in.idx   = desc_idx_r;
    desc_in.pos   = i_push_pos;
    desc_in.beats = desc_beats_r;
  end

  assign desc_pop = (load_state_r == LD_IDLE) && !rec_active_r && (desc_count_r != '0);
  assign desc_out = desc_t'(desc_rdata);

  hth_ram_tp #(
      .DEPTH(DESC_DEPTH),
      .WIDTH(DESC_W)
  ) u_desc (
      .i_clk  (i_clk),
      .i_re   (desc_pop),
      .i_raddr(desc_rd_ptr_r),
      .o_rdata(desc_rdata),
      .i_we   (desc_push),
      .i_waddr(desc_wr_ptr_r),
      .i_wdata(desc_in)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_wr_ptr_r <= '0;
      desc_rd_ptr_r <= '0;
      desc_count_r  <= '0;
    end else begin
      if (desc_push) begin
        desc_wr_ptr_r <= desc_wr_ptr_r + 1'b1;
      end
      if (desc_pop) begin
        desc_rd_ptr_r <= desc_rd_ptr_r + 1'b1;
      end
      case ({
        desc_push, desc_pop
      })
        2'b10:   desc_count_r <= desc_count_r + 1'b1;
        2'b01:   desc_count_r <= desc_count_r - 1'b1;
        default: desc_count_r <= desc_count_r;
      endcase
    end
  end

  // Form the next burst, the payload from offset 64 and then the header. The burst is the
  // segment's rest, the longest burst or the rest of the 4 KB page, whichever is least.
  assign to_page = 9'd256 - {1'b0, cur_addr_r[11:4]};
  assign len_page = (seg_left_r > REC_BEATS_W'(to_page)) &&
      (REC_BEATS_W'(AXI_MAX_BURST) > REC_BEATS_W'(to_page));
  assign len_max = !len_page && (seg_left_r > REC_BEATS_W'(AXI_MAX_BURST));
  assign seg_end = !len_page && !len_max;

  always_comb begin
    if (len_page) begin
      burst_len = 5'(to_page);
    end else if (len_max) begin
      burst_len = 5'(AXI_MAX_BURST);
    end else begin
      burst_len = seg_left_r[4:0];
    end
  end

  // Add each of the three lengths beside the compares, then pick
  assign end_seg = {1'b0, cur_addr_r} + {{(AXI_ADDR_W - 8) {1'b0}}, seg_left_r[4:0], 4'b0000};
  assign end_max = {1'b0, cur_addr_r} + ((AXI_ADDR_W + 1)'(AXI_MAX_BURST) << 4);
  assign end_page = {{1'b0, cur_addr_r[AXI_ADDR_W-1:12]} + 1'b1, 8'd0, cur_addr_r[3:0]};
  assign burst_end = len_page ? end_page : (len_max ? end_max : end_seg);
  assign burst_end_addr = burst_end[AXI_ADDR_W-1:0];
  assign left_page = seg_left_r - REC_BEATS_W'(to_page);
  assign left_max = seg_left_r - REC_BEATS_W'(AXI_MAX_BURST);
  // Compare the burst with the room left to the ring end, kept beside the address, so that the
  // check does not follow the address adder
  assign burst_bytes = {burst_len, 4'b0000};
  assign burst_in_ring = (cur_addr_r >= ring_base_r) && !room_r[ROOM_W-1] &&
      (room_r >= ROOM_W'(burst_bytes));
  assign cand_load = rec_active_r && (!cand_valid_r || i_cand_grant);

  // Split the room subtractions at the middle and pick the upper half by the lower half's
  // carry, because a carry chain over all 34 bits missed the period at the block level. The
  // room first goes through one carry-save level (ring_span + ~slot_off + ROOM_BIAS), so that
  // its lower half carries at most one.
  assign slot_off_wide = ROOM_W'(slot_off_r);
  assign room_sum_bits = ring_span_r ^ ~slot_off_wide ^ ROOM_BIAS;
  assign room_carry_bits = (ROOM_W - 1)'((ring_span_r & ~slot_off_wide) |
      (ring_span_r & ROOM_BIAS) | (~slot_off_wide & ROOM_BIAS));
  assign room_carry_up = {room_carry_bits, 1'b0};
  assign room_low = {1'b0, room_sum_bits[LOW_W-1:0]} + {1'b0, room_carry_up[LOW_W-1:0]};
  assign room_high = room_sum_bits[ROOM_W-1:LOW_W] + room_carry_up[ROOM_W-1:LOW_W];
  assign room_high_more = room_sum_bits[ROOM_W-1:LOW_W] - ~room_carry_up[ROOM_W-1:LOW_W];
  assign room_start = {room_low[LOW_W] ? room_high_more : room_high, room_low[LOW_W-1:0]};

  assign hdr_room_low = $signed(
      {2'b00, ring_span_r[LOW_W-1:0]}
  ) - $signed(
      {2'b00, slot_off_wide[LOW_W-1:0]}
  );
  assign hdr_room_high = ring_span_r[ROOM_W-1:LOW_W] - slot_off_wide[ROOM_W-1:LOW_W];
  assign hdr_room_high_less = ring_span_r[ROOM_W-1:LOW_W] + ~slot_off_wide[ROOM_W-1:LOW_W];
  assign hdr_room_start = {
    hdr_room_low[LOW_W+1] ? hdr_room_high_less : hdr_room_high, hdr_room_low[LOW_W-1:0]
  };

  // Take a burst off the room's low bits, with the upper bits less one formed beside them
  assign step_low = $signed({1'b0, room_r[STEP_W-1:0]}) - $signed((STEP_W + 1)'(burst_bytes));
  assign step_high_less = room_r[ROOM_W-1:STEP_W] - 1'b1;
  assign room_step = {
    step_low[STEP_W] ? step_high_less : room_r[ROOM_W-1:STEP_W], step_low[STEP_W-1:0]
  };

  // Load a record over three cycles (descriptor, slot offset, slot address)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_state_r <= LD_IDLE;
      rec_active_r <= 1'b0;
      cand_valid_r <= 1'b0;
      cand_fresh_r <= 1'b0;
    end else begin
      case (load_state_r)
        LD_IDLE: begin
          if (desc_pop) begin
            load_state_r <= LD_READ;
          end
        end
        LD_READ:   load_state_r <= LD_OFFSET;
        LD_OFFSET: load_state_r <= LD_BASE;
        default: begin
          load_state_r <= LD_IDLE;
          rec_active_r <= 1'b1;
        end
      endcase
      if (cand_load && seg_end && seg_header_r) begin
        rec_active_r <= 1'b0;
      end
      cand_fresh_r <= cand_load;
      if (cand_load) begin
        cand_valid_r <= 1'b1;
      end else if (i_cand_grant) begin
        cand_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_state_r == LD_READ) begin
      cur_ch_r    <= desc_out.ch;
      cur_idx_r   <= desc_out.idx;
      cur_pos_r   <= desc_out.pos;
      cur_beats_r <= desc_out.beats;
    end
    // Latch the channel's ring bounds once, so that no burst path reads the shared configuration.
    // The ring size is taken from the same fields, so that the room below subtracts only the
    // slot offset.
    if (load_state_r == LD_OFFSET) begin
      slot_off_r <= AXI_ADDR_W'(cur_idx_r) << i_static_cfg[cur_ch_r].slot_log2;
      ring_base_r <= i_static_cfg[cur_ch_r].ring_base;
      ring_end_r <= i_ring_end[cur_ch_r];
      ring_span_r <= $signed(
          {1'b0, i_ring_end[cur_ch_r]}
      ) - $signed(
          ROOM_W'(i_static_cfg[cur_ch_r].ring_base)
      );
    end
    if (load_state_r == LD_BASE) begin
      slot_addr_r <= ring_base_r + slot_off_r;
      cur_addr_r <= ring_base_r + slot_off_r + AXI_ADDR_W'(HDR_BYTES);
      hdr_room_r <= hdr_room_start;
      room_r <= room_start;
      seg_left_r <= cur_beats_r - REC_BEATS_W'(HDR_BEATS);
      seg_header_r <= 1'b0;
    end else if (cand_load) begin
      if (seg_end) begin
        cur_addr_r   <= slot_addr_r;
        room_r       <= hdr_room_r;
        seg_left_r   <= REC_BEATS_W'(HDR_BEATS);
        seg_header_r <= 1'b1;
      end else begin
        cur_addr_r <= burst_end_addr;
        room_r     <= room_step;
        seg_left_r <= len_page ? left_page : left_max;
      end
    end
    if (cand_load) begin
      cand_addr_r     <= cur_addr_r;
      cand_len_r      <= burst_len;
      cand_ch_r       <= cur_ch_r;
      cand_idx_r      <= cur_idx_r;
      cand_pos_r      <= cur_pos_r;
      cand_rec_last_r <= seg_end && seg_header_r;
      cand_in_ring_r  <= burst_in_ring;
    end
  end

  assign o_cand_valid    = cand_valid_r && (avail_r >= CNT_W'(cand_len_r));
  assign o_cand_addr     = cand_addr_r;
  assign o_cand_len      = cand_len_r;
  assign o_cand_ch       = cand_ch_r;
  assign o_cand_pos      = cand_pos_r;
  assign o_cand_idx      = cand_idx_r;
  assign o_cur_ch        = cur_ch_r;
  assign o_cur_idx       = cur_idx_r;
  assign o_cand_fresh    = cand_fresh_r;
  assign o_cand_rec_last = cand_rec_last_r;
  assign o_cand_in_ring  = cand_in_ring_r;

`ifndef SYNTHESIS
  logic [REC_BEATS_W-1:0] in_rec_cnt_r;

  // Track the position inside the incoming record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_rec_cnt_r <= '0;
    end else if (accept) begin
      in_rec_cnt_r <= i_rec.last ? '0 : in_rec_cnt_r + 1'b1;
    end
  end

  a_first_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> (i_rec.first == (in_rec_cnt_r == '0)))
  else $error("hth_dma_src: first flag at beat %0d", in_rec_cnt_r);
  a_last_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> (i_rec.last == (in_rec_cnt_r == i_rec.beats - 1'b1)))
  else $error("hth_dma_src: last flag at beat %0d of %0d", in_rec_cnt_r, i_rec.beats);
  a_min_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && i_rec.first |-> i_rec.beats > REC_BEATS_W'(HDR_BEATS))
  else $error("hth_dma_src: record of %0d beats", i_rec.beats);
  a_stage_first_not_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stg_first |-> !stg_beat_r.last)
  else $error("hth_dma_src: one-beat record");
  a_ready_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ready_r == (count_r < CNT_W'(DEPTH)) && 32'(free_r) == DEPTH - 32'(count_r))
  else $error("hth_dma_src: ready or free count out of step with count %0d", count_r);
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH)
  else $error("hth_dma_src: count %0d above depth", count_r);
  a_desc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    desc_push |-> 32'(desc_count_r) < DESC_DEPTH)
  else $error("hth_dma_src: descriptor queue overflow");
  a_avail_le_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) avail_r <= count_r)
  else $error("hth_dma_src: %0d claimable beats above %0d stored", avail_r, count_r);
  a_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cand_grant |-> o_cand_valid)
  else $error("hth_dma_src: grant without a burst");
  a_room_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_state_r == LD_BASE |-> room_start == ring_span_r - $signed(
      slot_off_wide
  ) - $signed(
      ROOM_W'(HDR_BYTES)
  ) && hdr_room_start == ring_span_r - $signed(
      slot_off_wide
  ))
  else
    $error(
        "hth_dma_src: split room %0d or %0d differs from the whole subtraction",
        room_start,
        hdr_room_start
    );
  a_room_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_active_r |-> room_step == room_r - $signed(
      ROOM_W'(burst_bytes)
  ))
  else $error("hth_dma_src: split burst step %0d differs from the whole subtraction", room_step);
  a_ring_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_state_r == LD_BASE |-> ring_span_r == $signed(
      {1'b0, ring_end_r}
  ) - $signed(
      ROOM_W'(ring_base_r)
  ))
  else $error("hth_dma_src: ring size %0d out of step with the ring bounds", ring_span_r);
  a_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_active_r |-> room_r == $signed(
      {1'b0, ring_end_r}
  ) - $signed(
      ROOM_W'(cur_addr_r)
  ))
  else $error("hth_dma_src: room %0d to the ring end out of step", room_r);
  a_in_ring_same :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_active_r |-> burst_in_ring == ((cur_addr_r >= ring_base_r) && (burst_end <= ring_end_r)))
  else $error("hth_dma_src: ring check differs from the address compare");
  a_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cand_valid |-> ({1'b0, cand_addr_r[11:0]} + {4'd0, cand_len_r, 4'b0000}) <= 13'd4096)
  else $error("hth_dma_src: burst at %h of %0d beats crosses 4 KB", cand_addr_r, cand_len_r);
`endif

endmodule
