// Frame store stage-1 reader, one per engine

module hth_fstore_rd
  import hth_pkg::*;
#(
    parameter int unsigned ENG_ID = 0,
    parameter int unsigned WHEEL_W = 5,
    parameter int unsigned GO_LEAD = 20,
    parameter int unsigned FS_ROW_W = 9,
    parameter int unsigned FS_BANK_W = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic        [WHEEL_W-1:0] i_wheel,
    input static_cfg_t [ NUM_CH-1:0] i_static_cfg,

    input  logic    i_req_valid,
    output logic    o_req_ready,
    input  s1_req_t i_req,

    // Slot 0 reads bank h + BANK_BASE, slot 1 bank h + BANK_BASE + 8
    output logic [1:0]                o_slot_valid,
    output logic [1:0][ FS_ROW_W-1:0] o_slot_row,
    output logic [1:0][FS_BANK_W-1:0] o_slot_bank,
    input  logic [1:0][FS_WORD_W-1:0] i_slot_rdata,

    output fs_stream_t o_stream,
    output rd_prog_t   o_rd_prog
);

  localparam int unsigned NQ = 4;
  localparam int unsigned CNT_W = 11;
  localparam int unsigned WORDS_W = LOG2N_MAX - 3;
  localparam int unsigned PAIR_W = LOG2N_MAX - 2;
  localparam int unsigned BANK_BASE = 4 * ENG_ID;
  localparam int unsigned SIZE_W = FS_WADDR_W + 1;

  // Quarter skews and realignment delays, small frames and the rest. Small
  // frames are delayed four cycles more than their skews need, so that go can
  // lead them by GO_LEAD without a later slot search.
  localparam int unsigned SKEW_SMALL[NQ] = '{0, 9, 0, 9};
  localparam int unsigned SKEW_LARGE[NQ] = '{16, 17, 0, 1};
  localparam int unsigned DLY_SMALL[NQ] = '{13, 4, 13, 4};
  localparam int unsigned DLY_LARGE[NQ] = '{1, 0, 17, 16};
  localparam int unsigned DLY_LEN[NQ] = '{13, 4, 17, 16};
  localparam int unsigned RD_LAT = 2;
  localparam int unsigned PICK_START = RD_LAT + 3;
  localparam int unsigned LAT_SMALL = 20;
  localparam int unsigned LAT_LARGE = 24;
  localparam int unsigned PRE_SMALL = (GO_LEAD + 2 > LAT_SMALL + 2) ? GO_LEAD + 2 - LAT_SMALL : 2;
  localparam int unsigned PRE_LARGE = 2;

  typedef logic [1:0][SAMPLE_W*2-1:0] pair_t;

  // Request and timing state
  logic                                     busy_r;
  logic                                     busy_nxt;
  logic                                     ready_r;
  s1_req_t                                  req_r;
  logic                                     small_r;
  logic       [  CNT_W-1:0]                 cnt_r;
  logic       [  CNT_W-1:0]                 t0_r;
  logic       [  CNT_W-1:0]                 vstart_r;
  logic       [  CNT_W-1:0]                 vend_r;
  logic       [        1:0]                 align_r;
  logic       [ GRAN_W-1:0]                 base_r;
  logic       [ SIZE_W-1:0]                 size_w_r;
  logic       [ PAIR_W-1:0]                 pairs_r;

  // Per-quarter stream state
  logic       [     NQ-1:0]                 iss_r;
  logic       [     NQ-1:0][FS_WADDR_W-1:0] off_r;
  logic       [     NQ-1:0][   WORDS_W-1:0] left_r;
  logic       [     NQ-1:0][     CNT_W-1:0] qstart_r;
  logic       [     NQ-1:0][ FS_WORD_W-1:0] win_hi_r;
  logic       [     NQ-1:0][ FS_WORD_W-1:0] win_lo_r;
  logic       [     NQ-1:0]                 pair_on_r;
  logic       [     NQ-1:0][    PAIR_W-1:0] pair_idx_r;
  pair_t      [     NQ-1:0]                 pair_r;
  pair_t      [     NQ-1:0]                 aligned;

  // Slot pipeline
  logic       [        1:0]                 slot_valid_r;
  logic       [        1:0][  FS_ROW_W-1:0] slot_row_r;
  logic       [        1:0][           1:0] slot_q_r;
  logic       [        1:0]                 ram_valid_r;
  logic       [        1:0][           1:0] ram_q_r;
  logic       [        1:0]                 data_valid_r;
  logic       [        1:0][           1:0] data_q_r;

  // Progress through the first quarter
  logic       [ PAIR_W+1:0]                 released_r;
  logic       [ SCNT_W-1:0]                 pos_r;
  logic                                     prog_on_r;
  logic                                     first_rel_r;

  // Output
  fs_stream_t                               stream_r;

  logic       [  CNT_W-1:0]                 cnt_nxt;
  logic       [WHEEL_W-1:0]                 wheel_nxt;
  logic                                     accept;

  logic       [     NQ-1:0]                 iss_nxt;
  logic       [     NQ-1:0]                 start_hit;
  logic       [     NQ-1:0][           3:0] iss_rel;

  assign accept      = i_req_valid && !busy_r;
  assign o_req_ready = ready_r;
  assign cnt_nxt     = cnt_r + 1'b1;
  assign wheel_nxt   = i_wheel + 1'b1;

  // Slot wait at acceptance
  logic                  req_small;
  logic [     CNT_W-1:0] pre_cycles;
  logic [   WHEEL_W-1:0] c_min;
  logic [           2:0] h_even;
  logic [           2:0] phase_gap;
  logic [     CNT_W-1:0] wait_cycles;
  logic [           2:0] req_bank;
  logic [    SIZE_W-1:0] req_size_w;
  logic [FS_WADDR_W-1:0] req_word;
  logic [    PAIR_W-1:0] req_pairs;

  always_comb begin
    req_small   = (i_req.log2n == 4'd6);
    pre_cycles  = req_small ? CNT_W'(PRE_SMALL) : CNT_W'(PRE_LARGE);
    c_min       = i_wheel + WHEEL_W'(pre_cycles);
    h_even      = 3'((c_min + WHEEL_W'(c_min[0])) >> 1);
    req_word    = FS_WADDR_W'(i_req.start_off >> 2);
    req_bank    = req_word[2:0];
    phase_gap   = 3'(req_bank - 3'(BANK_BASE) - h_even);
    wait_cycles = pre_cycles + CNT_W'(c_min[0]) + CNT_W'({phase_gap, 1'b0});
    req_size_w  = SIZE_W'({i_static_cfg[i_req.ch].fs_count, 7'd0});
    req_pairs   = PAIR_W'(((LOG2N_MAX + 1)'(1) << i_req.log2n) >> 3);
  end

  // Register the ready, which is the complement of busy
  assign busy_nxt = accept || (busy_r && (cnt_r != vend_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b1;
    end else begin
      ready_r <= !busy_nxt;
    end
  end

  // Request, counters and stream windows
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r    <= 1'b0;
      cnt_r     <= '0;
      stream_r  <= '0;
      prog_on_r <= 1'b0;
    end else begin
      stream_r.go    <= busy_r && (cnt_nxt == vstart_r - CNT_W'(GO_LEAD));
      stream_r.valid <= busy_r && (cnt_nxt >= vstart_r) && (cnt_nxt <= vend_r);
      stream_r.last  <= busy_r && (cnt_nxt == vend_r);
      if (accept) begin
        busy_r    <= 1'b1;
        cnt_r     <= '0;
        prog_on_r <= 1'b1;
      end else if (busy_r) begin
        cnt_r <= cnt_nxt;
        if (cnt_r == vend_r) begin
          busy_r <= 1'b0;
        end
        if (released_r == (PAIR_W + 2)'({pairs_r, 1'b0})) begin
          prog_on_r <= 1'b0;
        end
      end
      stream_r.samples <= aligned;
      stream_r.req     <= req_r;
    end
  end

  // Latch the request and the first word of each quarter
  always_ff @(posedge i_clk) begin
    if (accept) begin
      req_r <= i_req;
      small_r <= req_small;
      t0_r <= wait_cycles - 1'b1;
      vstart_r <= wait_cycles - 1'b1 + (req_small ? CNT_W'(LAT_SMALL) : CNT_W'(LAT_LARGE));
      vend_r   <= wait_cycles - 1'b1 + (req_small ? CNT_W'(LAT_SMALL) : CNT_W'(LAT_LARGE))
          + CNT_W'(req_pairs) - 1'b1;
      align_r <= i_req.start_off[1:0];
      base_r <= i_static_cfg[i_req.ch].fs_base;
      size_w_r <= req_size_w;
      pairs_r <= req_pairs;
      for (int q = 0; q < NQ; q++) begin
        logic [SIZE_W-1:0] first_word;
        first_word = SIZE_W'(req_word) + SIZE_W'(q) * SIZE_W'(req_pairs[PAIR_W-1:1]);
        if (first_word >= req_size_w) begin
          first_word = first_word - req_size_w;
        end
        off_r[q] <= FS_WADDR_W'(first_word);
        qstart_r[q] <= wait_cycles - 1'b1
            + (req_small ? CNT_W'(SKEW_SMALL[q]) : CNT_W'(SKEW_LARGE[q]));
      end
    end else begin
      for (int q = 0; q < NQ; q++) begin
        if (iss_nxt[q]) begin
          off_r[q] <= (SIZE_W'(off_r[q]) + 1'b1 == size_w_r) ? '0 : off_r[q] + 1'b1;
        end
      end
    end
  end

  // Issue one word every other cycle per quarter

  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      start_hit[q] = busy_r && !accept && (cnt_nxt == qstart_r[q]);
      iss_nxt[q]   = start_hit[q] || (busy_r && (left_r[q] != '0) && !iss_r[q]);
      iss_rel[q]   = off_r[q][3:0] - 4'(BANK_BASE) - wheel_nxt[4:1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iss_r  <= '0;
      left_r <= '0;
    end else begin
      for (int q = 0; q < NQ; q++) begin
        iss_r[q] <= iss_nxt[q];
        if (accept) begin
          left_r[q] <= '0;
        end else if (start_hit[q]) begin
          left_r[q] <= WORDS_W'((pairs_r >> 1) + 1'b1) - 1'b1;
        end else if (iss_nxt[q]) begin
          left_r[q] <= left_r[q] - 1'b1;
        end
      end
    end
  end

  // Map issuing quarters onto the two owned slots
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
      data_valid_r <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        slot_valid_r[s] <= 1'b0;
        for (int q = 0; q < NQ; q++) begin
          if (iss_nxt[q] && (iss_rel[q][3] == 1'(s))) begin
            slot_valid_r[s] <= 1'b1;
          end
        end
      end
      ram_valid_r  <= slot_valid_r;
      data_valid_r <= ram_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < 2; s++) begin
      for (int q = 0; q < NQ; q++) begin
        if (iss_nxt[q] && (iss_rel[q][3] == 1'(s))) begin
          slot_row_r[s] <= 9'((FS_WADDR_W'({base_r, 7'd0}) + off_r[q]) >> 4);
          slot_q_r[s]   <= 2'(q);
        end
      end
    end
    ram_q_r  <= slot_q_r;
    data_q_r <= ram_q_r;
  end

  assign o_slot_valid = slot_valid_r;
  assign o_slot_row   = slot_row_r;
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      o_slot_bank[s] = 4'(i_wheel[4:1] + 4'(BANK_BASE) + 4'(8 * s));
    end
  end

  // Shift returned words into each quarter's two-word window
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < 2; s++) begin
      if (data_valid_r[s]) begin
        win_hi_r[data_q_r[s]] <= i_slot_rdata[s];
        win_lo_r[data_q_r[s]] <= win_hi_r[data_q_r[s]];
      end
    end
  end

  // Pick two adjacent samples per cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_on_r <= '0;
    end else begin
      for (int q = 0; q < NQ; q++) begin
        if (busy_r && !accept && (cnt_nxt == qstart_r[q] + CNT_W'(PICK_START))) begin
          pair_on_r[q]  <= 1'b1;
          pair_idx_r[q] <= '0;
        end else if (pair_on_r[q]) begin
          pair_idx_r[q] <= pair_idx_r[q] + 1'b1;
          if (pair_idx_r[q] == pairs_r - 1'b1) begin
            pair_on_r[q] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < NQ; q++) begin
      logic [2*FS_WORD_W-1:0] window;
      logic [2:0] pos;
      window = {win_hi_r[q], win_lo_r[q]};
      pos = 3'(align_r) + {1'b0, pair_idx_r[q][0], 1'b0};
      pair_r[q] <= pair_t'(window[32*pos+:64]);
    end
  end

  // Realign the quarters
  for (genvar q = 0; q < NQ; q++) begin : g_dly
    pair_t dly_r[DLY_LEN[q]];
    always_ff @(posedge i_clk) begin
      dly_r[0] <= pair_r[q];
      for (int i = 1; i < int'(DLY_LEN[q]); i++) begin
        dly_r[i] <= dly_r[i-1];
      end
    end
    pair_t tap_small;
    pair_t tap_large;
    if (DLY_SMALL[q] == 0) begin : g_small0
      assign tap_small = pair_r[q];
    end else begin : g_small
      assign tap_small = dly_r[DLY_SMALL[q]-1];
    end
    if (DLY_LARGE[q] == 0) begin : g_large0
      assign tap_large = pair_r[q];
    end else begin : g_large
      assign tap_large = dly_r[DLY_LARGE[q]-1];
    end
    assign aligned[q] = small_r ? tap_small : tap_large;
  end

  assign o_stream = stream_r;

  // Release first-quarter samples as their words are read
  always_ff @(posedge i_clk) begin
    if (accept) begin
      released_r  <= '0;
      first_rel_r <= 1'b1;
      pos_r       <= i_req.start_cnt;
    end else begin
      if (iss_r[0] && (released_r != (PAIR_W + 2)'({pairs_r, 1'b0}))) begin
        logic [PAIR_W+1:0] step;
        logic [PAIR_W+1:0] next_rel;
        step     = first_rel_r ? (PAIR_W + 2)'(3'd4 - 3'(align_r)) : (PAIR_W + 2)'(4);
        next_rel = released_r + step;
        if (next_rel > (PAIR_W + 2)'({pairs_r, 1'b0})) begin
          next_rel = (PAIR_W + 2)'({pairs_r, 1'b0});
        end
        released_r  <= next_rel;
        first_rel_r <= 1'b0;
      end
      pos_r <= req_r.start_cnt + SCNT_W'(released_r);
    end
  end

  assign o_rd_prog.active  = prog_on_r;
  assign o_rd_prog.ch      = req_r.ch;
  assign o_rd_prog.pos_cnt = pos_r;

`ifndef SYNTHESIS
  // Wheel, bounds and stream invariants
  for (genvar q = 0; q < NQ; q++) begin : g_chk
    a_slot_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) iss_nxt[q] |-> iss_rel[q][2:0] == 3'd0)
    else $error("hth_fstore_rd %0d: quarter %0d off its slot", ENG_ID, q);
    a_in_partition :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) iss_nxt[q] |-> SIZE_W'(off_r[q]) < size_w_r)
    else $error("hth_fstore_rd %0d: read outside partition", ENG_ID);
  end
  a_slot_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(iss_nxt & {4{1'b1}}) <= 2)
  else $error("hth_fstore_rd %0d: more than two reads in a cycle", ENG_ID);
  for (genvar s = 0; s < 2; s++) begin : g_slot_chk
    logic [NQ-1:0] on_slot;
    always_comb begin
      for (int q = 0; q < NQ; q++) begin
        on_slot[q] = iss_nxt[q] && (iss_rel[q][3] == 1'(s));
      end
    end
    a_slot_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(on_slot))
    else $error("hth_fstore_rd %0d: two quarters on slot %0d", ENG_ID, s);
  end
  a_ready_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_r == !busy_r)
  else $error("hth_fstore_rd %0d: ready register disagrees with busy", ENG_ID);
  a_start_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy_r && !accept && cnt_nxt == t0_r |-> !wheel_nxt[0])
  else $error("hth_fstore_rd %0d: stage 1 starts on an odd cycle", ENG_ID);
  a_start_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> SIZE_W'(i_req.start_off >> 2) < req_size_w)
  else $error("hth_fstore_rd %0d: start offset outside partition", ENG_ID);
  a_go_after_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> wait_cycles + (req_small ? CNT_W'(LAT_SMALL) : CNT_W'(LAT_LARGE))
      > CNT_W'(GO_LEAD + 1))
  else $error("hth_fstore_rd %0d: go would precede acceptance", ENG_ID);
`endif

endmodule
