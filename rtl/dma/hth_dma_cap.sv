// Capture buffer and burst former

module hth_dma_cap
  import hth_pkg::*;
#(
    parameter int unsigned SEG_DEPTH = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    input static_cfg_t [NUM_CH-1:0] i_static_cfg,

    // Capture beats from the reader
    input  logic                   i_cap_valid,
    output logic      [NUM_CH-1:0] o_cap_ready,
    input  cap_beat_t              i_cap,

    // Next burst
    output logic                  o_cand_valid,
    output logic [AXI_ADDR_W-1:0] o_cand_addr,
    output logic [           4:0] o_cand_len,
    output logic [      CH_W-1:0] o_cand_ch,
    output logic                  o_cand_last,
    output logic                  o_cand_in_window,
    input  logic                  i_cand_grant,

    // Beat reads in grant order, data one cycle later
    input  logic                  i_rd_en,
    output logic [AXI_DATA_W-1:0] o_rd_data
);

  localparam int unsigned SEG_W = $clog2(SEG_DEPTH);
  localparam int unsigned CNT_W = $clog2(SEG_DEPTH + 1);
  localparam int unsigned BUF_DEPTH = NUM_CH * SEG_DEPTH;
  localparam int unsigned BUF_ADDR_W = CH_W + SEG_W;
  localparam int unsigned HDR_CNT_W = $clog2(HDR_BEATS + 1);
  localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - 4;

  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic [4:0]      len;
  } grant_ent_t;

  // Input stage
  logic                                       take;
  logic                                       in_valid_r;
  cap_beat_t                                  in_r;
  logic       [    NUM_CH-1:0]                take_ch;
  logic       [    NUM_CH-1:0]                write_ch;

  // Channel segments
  logic       [    NUM_CH-1:0][    SEG_W-1:0] wr_ptr_r;
  logic       [    NUM_CH-1:0][    SEG_W-1:0] rd_ptr_r;
  logic       [    NUM_CH-1:0][    CNT_W-1:0] held_r;
  logic       [    NUM_CH-1:0][    CNT_W-1:0] held_nxt;
  logic       [    NUM_CH-1:0]                room_r;
  logic       [    NUM_CH-1:0][    CNT_W-1:0] pay_avail_r;
  logic       [    NUM_CH-1:0]                pay_end_r;
  logic       [    NUM_CH-1:0][HDR_CNT_W-1:0] hdr_cnt_r;
  logic       [    NUM_CH-1:0]                open_r;
  logic       [    NUM_CH-1:0][BEAT_ADDR_W:0] addr_r;
  logic       [    NUM_CH-1:0][ AXI_ADDR_W:0] win_end_r;

  // Channel pick
  logic       [    NUM_CH-1:0]                hdr_phase;
  logic       [    NUM_CH-1:0][          4:0] need;
  logic       [    NUM_CH-1:0][          4:0] len;
  logic       [    NUM_CH-1:0]                req;
  logic       [    NUM_CH-1:0]                pick;
  logic       [      CH_W-1:0]                pick_ch;
  logic                                       pick_go;
  logic       [      CH_W-1:0]                rr_r;
  logic                                       pick_valid_r;
  logic       [      CH_W-1:0]                pick_ch_r;
  logic       [           4:0]                pick_len_r;
  logic       [ BEAT_ADDR_W:0]                pick_addr_r;
  logic                                       pick_hdr_r;

  // Burst candidate
  logic       [  AXI_ADDR_W:0]                form_addr;
  logic       [  AXI_ADDR_W:0]                form_end;
  logic                                       form_in_window;
  logic                                       cand_load;
  logic                                       cand_valid_r;
  logic       [AXI_ADDR_W-1:0]                cand_addr_r;
  logic       [           4:0]                cand_len_r;
  logic       [      CH_W-1:0]                cand_ch_r;
  logic                                       cand_last_r;
  logic                                       cand_in_window_r;

  // Reads
  grant_ent_t                                 grant_in;
  grant_ent_t                                 grant_head;
  logic                                       grant_ready;
  logic                                       grant_valid;
  logic                                       grant_pop;
  logic       [           3:0]                grant_count;
  logic       [           3:0]                rd_cnt_r;
  logic       [    NUM_CH-1:0]                read_ch;

  // Take a beat while its channel's segment has room. The room comes from a register, so the
  // ready does not depend on the reader's valid.
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      o_cap_ready[c] = i_rst_n && room_r[c];
      held_nxt[c] = held_r[c] + CNT_W'(take_ch[c]) - CNT_W'(read_ch[c]);
    end
  end

  assign take = i_cap_valid && o_cap_ready[i_cap.ch];

  always_comb begin
    take_ch = '0;
    write_ch = '0;
    read_ch = '0;
    take_ch[i_cap.ch] = take;
    write_ch[in_r.ch] = in_valid_r;
    read_ch[grant_head.ch] = i_rd_en;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      in_r <= i_cap;
    end
  end

  // Buffer, one segment of SEG_DEPTH beats a channel
  hth_ram_tp #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_buf (
      .i_clk  (i_clk),
      .i_re   (i_rd_en),
      .i_raddr({grant_head.ch, rd_ptr_r[grant_head.ch]}),
      .o_rdata(o_rd_data),
      .i_we   (in_valid_r),
      .i_waddr(BUF_ADDR_W'({in_r.ch, wr_ptr_r[in_r.ch]})),
      .i_wdata(in_r.data)
  );

  // Capture window ends, summed a cycle after the static fields
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      win_end_r[c] <= {1'b0, i_static_cfg[c].cap_base} + {1'b0, i_static_cfg[c].cap_size};
    end
  end

  // Find the next burst of each channel: the payload up to the page end or 16 beats, then the
  // header once all four of its beats are in
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      hdr_phase[c] = pay_end_r[c] && (pay_avail_r[c] == '0);
      if (addr_r[c][7:4] == 4'hF) begin
        need[c] = 5'd16 - 5'(addr_r[c][3:0]);
      end else begin
        need[c] = 5'(AXI_MAX_BURST);
      end
      if (hdr_phase[c]) begin
        len[c] = 5'(HDR_BEATS);
        req[c] = (hdr_cnt_r[c] == HDR_CNT_W'(HDR_BEATS));
      end else if (pay_avail_r[c] >= CNT_W'(need[c])) begin
        len[c] = need[c];
        req[c] = 1'b1;
      end else begin
        len[c] = 5'(pay_avail_r[c]);
        req[c] = pay_end_r[c];
      end
    end
  end

  // Pick channels in turn, starting after the last one picked
  always_comb begin
    pick_ch = rr_r;
    for (int i = NUM_CH; i >= 1; i--) begin
      if (req[rr_r+CH_W'(i)]) begin
        pick_ch = rr_r + CH_W'(i);
      end
    end
  end

  assign pick_go = (req != '0) && (!pick_valid_r || cand_load);

  always_comb begin
    pick = '0;
    pick[pick_ch] = pick_go;
  end

  // Claim the picked beats
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_r         <= CH_W'(NUM_CH - 1);
      pick_valid_r <= 1'b0;
    end else begin
      if (pick_go) begin
        rr_r <= pick_ch;
      end
      if (pick_go) begin
        pick_valid_r <= 1'b1;
      end else if (cand_load) begin
        pick_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_go) begin
      pick_ch_r   <= pick_ch;
      pick_len_r  <= len[pick_ch];
      pick_addr_r <= addr_r[pick_ch];
      pick_hdr_r  <= hdr_phase[pick_ch];
    end
  end

  // Count beats held, stored and claimed in each segment
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r    <= '0;
      rd_ptr_r    <= '0;
      held_r      <= '0;
      room_r      <= '1;
      pay_avail_r <= '0;
      pay_end_r   <= '0;
      hdr_cnt_r   <= '0;
      open_r      <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        held_r[c] <= held_nxt[c];
        room_r[c] <= (held_nxt[c] != CNT_W'(SEG_DEPTH));
        if (write_ch[c]) begin
          wr_ptr_r[c] <= wr_ptr_r[c] + 1'b1;
          open_r[c]   <= 1'b1;
        end
        if (read_ch[c]) begin
          rd_ptr_r[c] <= rd_ptr_r[c] + 1'b1;
        end
        if (pick[c] && hdr_phase[c]) begin
          pay_end_r[c] <= 1'b0;
          hdr_cnt_r[c] <= '0;
          open_r[c]    <= 1'b0;
        end else if (write_ch[c]) begin
          // A header beat also ends the payload, whether or not the last payload beat was marked
          if (in_r.hdr) begin
            hdr_cnt_r[c] <= hdr_cnt_r[c] + 1'b1;
          end
          if (in_r.hdr || in_r.last) begin
            pay_end_r[c] <= 1'b1;
          end
        end
        pay_avail_r[c] <= pay_avail_r[c] + CNT_W'(write_ch[c] && !in_r.hdr)
            - ((pick[c] && !hdr_phase[c]) ? CNT_W'(len[c]) : '0);
      end
    end
  end

  // Start each capture's payload 64 bytes into its window. The beat address is reset because
  // the burst length of an idle channel is formed from it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (write_ch[c] && !open_r[c]) begin
          addr_r[c] <= {1'b0, i_static_cfg[c].cap_base[AXI_ADDR_W-1:4]} +
              (BEAT_ADDR_W + 1)'(HDR_BEATS);
        end else if (pick[c] && !hdr_phase[c]) begin
          addr_r[c] <= addr_r[c] + (BEAT_ADDR_W + 1)'(len[c]);
        end
      end
    end
  end

  // Check the burst against the capture window, the header at CAP_BASE. A burst never
  // straddles 2^32, which is a page boundary, so one that starts below it ends below it.
  assign form_addr = pick_hdr_r ? {1'b0, i_static_cfg[pick_ch_r].cap_base} : {pick_addr_r, 4'b0000};
  assign form_end = form_addr + {{(AXI_ADDR_W - 8) {1'b0}}, pick_len_r, 4'b0000};
  assign form_in_window = !form_addr[AXI_ADDR_W] &&
      (form_addr >= {1'b0, i_static_cfg[pick_ch_r].cap_base}) &&
      (form_end <= win_end_r[pick_ch_r]);
  assign cand_load = pick_valid_r && (!cand_valid_r || i_cand_grant);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
    end else if (cand_load) begin
      cand_valid_r <= 1'b1;
    end else if (i_cand_grant) begin
      cand_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cand_load) begin
      cand_addr_r      <= form_addr[AXI_ADDR_W-1:0];
      cand_len_r       <= pick_len_r;
      cand_ch_r        <= pick_ch_r;
      cand_last_r      <= pick_hdr_r;
      cand_in_window_r <= form_in_window;
    end
  end

  assign o_cand_valid     = cand_valid_r;
  assign o_cand_addr      = cand_addr_r;
  assign o_cand_len       = cand_len_r;
  assign o_cand_ch        = cand_ch_r;
  assign o_cand_last      = cand_last_r;
  assign o_cand_in_window = cand_in_window_r;

  // Granted bursts, read in the same order
  assign grant_in.ch      = cand_ch_r;
  assign grant_in.len     = cand_len_r;
  assign grant_pop        = i_rd_en && (5'(rd_cnt_r) == grant_head.len - 1'b1);

  hth_fifo #(
      .WIDTH($bits(grant_ent_t)),
      .DEPTH(AXI_MAX_OUTSTANDING)
  ) u_grants (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_cand_grant),
      .o_ready(grant_ready),
      .i_data (grant_in),
      .o_valid(grant_valid),
      .i_ready(grant_pop),
      .o_data (grant_head),
      .o_count(grant_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_cnt_r <= '0;
    end else if (grant_pop) begin
      rd_cnt_r <= '0;
    end else if (i_rd_en) begin
      rd_cnt_r <= rd_cnt_r + 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cand_grant |-> cand_valid_r)
  else $error("hth_dma_cap: grant without a burst");
  a_grant_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cand_grant |-> grant_ready)
  else $error("hth_dma_cap: more than %0d granted bursts unread", AXI_MAX_OUTSTANDING);
  a_grant_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(grant_count) <= AXI_MAX_OUTSTANDING)
  else $error("hth_dma_cap: %0d granted bursts unread", grant_count);
  a_read_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> grant_valid)
  else $error("hth_dma_cap: read without a granted burst");
  a_take_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> 32'(held_r[i_cap.ch]) < SEG_DEPTH)
  else $error("hth_dma_cap: beat taken into the full segment of channel %0d", i_cap.ch);
  a_hdr_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_valid_r && in_r.hdr |-> 32'(hdr_cnt_r[in_r.ch]) < HDR_BEATS)
  else $error("hth_dma_cap: more than four header beats on channel %0d", in_r.ch);
  a_hdr_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_valid_r && in_r.hdr && in_r.last |-> 32'(hdr_cnt_r[in_r.ch]) == HDR_BEATS - 1)
  else $error("hth_dma_cap: header of channel %0d ends early", in_r.ch);
  a_payload_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_valid_r && !in_r.hdr |-> !pay_end_r[in_r.ch])
  else $error("hth_dma_cap: payload beat of channel %0d after its end", in_r.ch);
  a_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pick_go && hdr_phase[pick_ch] |-> !write_ch[pick_ch])
  else $error("hth_dma_cap: next capture of channel %0d before the header left", pick_ch);
  a_cand_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cand_valid_r |-> ({1'b0, cand_addr_r[11:0]} + {4'd0, cand_len_r, 4'b0000}) <= 13'd4096)
  else $error("hth_dma_cap: burst at %h of %0d beats crosses 4 KB", cand_addr_r, cand_len_r);
  a_cand_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cand_valid_r |-> cand_len_r != '0 && 32'(cand_len_r) <= AXI_MAX_BURST)
  else $error("hth_dma_cap: burst of %0d beats", cand_len_r);

  for (genvar c = 0; c < NUM_CH; c++) begin : g_room_check
    a_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      room_r[c] == (held_r[c] != CNT_W'(SEG_DEPTH)))
    else $error("hth_dma_cap: room of channel %0d out of step", c);
  end
`endif

endmodule
