// Page readout, zero written behind, and record beats

module hth_persist_rdout
  import hth_pkg::*;
  import hth_persist_pkg::*;
#(
    parameter int unsigned ROW_W = 12,
    parameter int unsigned OUT_DEPTH = 8
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic [WHEEL_W-1:0] i_wheel,

    // Job from the channel controls
    input  logic                    i_start,
    input  logic      [   CH_W-1:0] i_ch,
    input  hist_hdr_t               i_hdr,
    input  logic      [HGRAN_W-1:0] i_part_base,
    input  logic      [HGCNT_W-1:0] i_part_count,
    output logic                    o_busy,
    output logic                    o_page_done,
    output logic      [   CH_W-1:0] o_page_ch,

    // Ports 4 to 7 of the wheel
    output logic                          o_rd_en,
    output logic [ROW_W-1:0]              o_rd_addr,
    input  logic [      1:0][HCELL_W-1:0] i_rdata,
    output logic                          o_wr_en,
    output logic [ROW_W-1:0]              o_wr_addr,

    // Record beats to the DMA
    output logic      o_valid,
    input  logic      i_ready,
    output rec_beat_t o_beat
);

  localparam int unsigned CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned ROWS_W = 12;

  typedef enum logic [1:0] {
    RO_IDLE   = 2'd0,
    RO_LOAD   = 2'd1,
    RO_SWEEP  = 2'd2,
    RO_HEADER = 2'd3
  } ro_state_e;

  ro_state_e                                state_r;
  logic      [       CH_W-1:0]              ch_r;
  hist_hdr_t                                hdr_r;
  logic      [    HGRAN_W-1:0]              part_base_r;
  logic      [    HGCNT_W-1:0]              part_count_r;
  logic      [      ROW_W-1:0]              row_r;
  logic      [     ROWS_W-1:0]              left_r;
  logic      [REC_BEATS_W-1:0]              beats_r;
  logic                                     first_r;
  logic      [            1:0]              hdr_idx_r;
  logic                                     run_r;
  logic      [            2:0]              step_r;
  logic                                     rev_start;
  logic                                     rev_end;
  logic                                     aligned;
  logic                                     sweep_end;
  logic                                     d1_valid_r;
  logic      [            1:0]              d1_step_r;
  logic      [      ROW_W-1:0]              d1_row_r;
  logic                                     d2_valid_r;
  logic      [            1:0]              d2_step_r;
  logic      [            1:0][HCELL_W-1:0] d2_rdata_r;
  logic      [            5:0][HCELL_W-1:0] asm_r;

  // Output queue
  logic                                     push;
  rec_beat_t                                push_beat;
  logic                                     fifo_ready;
  logic      [      CNT_W-1:0]              fifo_count;
  logic                                     head_valid;
  logic                                     head_ready;
  rec_beat_t                                head_beat;
  logic      [          127:0]              header       [HDR_BEATS];
  logic      [           15:0]              width;
  logic      [           15:0]              height;
  logic      [     ROWS_W+3:0]              cells;

  // Size the record at the start of a job
  assign width = hdr_r.w_known ? (16'd1 << hdr_r.log2w) : 16'd0;
  assign cells = (ROWS_W + 4)'(width) << hdr_r.log2r;

  // Start a revolution when the read ports reach bank 0 in the next cycle and the queue has
  // room for two beats
  assign aligned = ({i_wheel + 1'b1, 1'b0} + OFF_RO_RD) == '0;
  assign rev_end = run_r && step_r == 3'd7;
  assign rev_start = (state_r == RO_SWEEP) && aligned && (left_r != ROWS_W'(rev_end)) &&
      (32'(fifo_count) + 4 <= OUT_DEPTH);

  // End the sweep once the last pair has left the read pipeline
  assign sweep_end = left_r == '0 && !run_r && !d1_valid_r && !d2_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= RO_IDLE;
      run_r      <= 1'b0;
      step_r     <= '0;
      d1_valid_r <= 1'b0;
      d2_valid_r <= 1'b0;
      first_r    <= 1'b0;
      hdr_idx_r  <= '0;
      left_r     <= '0;
    end else begin
      d1_valid_r <= run_r;
      d2_valid_r <= d1_valid_r;
      case (state_r)
        RO_IDLE: begin
          if (i_start) begin
            state_r <= RO_LOAD;
          end
        end
        RO_LOAD: begin
          state_r <= RO_SWEEP;
          left_r  <= ROWS_W'(cells >> 4);
          first_r <= 1'b1;
        end
        RO_SWEEP: begin
          if (run_r) begin
            step_r <= step_r + 1'b1;
          end
          if (rev_end) begin
            run_r  <= 1'b0;
            left_r <= left_r - 1'b1;
          end
          if (rev_start) begin
            run_r  <= 1'b1;
            step_r <= '0;
          end
          if (push) begin
            first_r <= 1'b0;
          end
          if (sweep_end) begin
            state_r   <= RO_HEADER;
            hdr_idx_r <= '0;
          end
        end
        RO_HEADER: begin
          if (push) begin
            first_r   <= 1'b0;
            hdr_idx_r <= hdr_idx_r + 1'b1;
            if (hdr_idx_r == 2'(HDR_BEATS - 1)) begin
              state_r <= RO_IDLE;
            end
          end
        end
        default: state_r <= RO_IDLE;
      endcase
    end
  end

  // Keep the job; the row advances after each revolution
  always_ff @(posedge i_clk) begin
    if (state_r == RO_IDLE && i_start) begin
      ch_r         <= i_ch;
      hdr_r        <= i_hdr;
      part_base_r  <= i_part_base;
      part_count_r <= i_part_count;
    end
    if (state_r == RO_LOAD) begin
      row_r   <= ROW_W'(page_base_of(part_base_r, part_count_r, hdr_r.page) >> BANK_W);
      beats_r <= REC_BEATS_W'(cells >> 3) + REC_BEATS_W'(HDR_BEATS);
    end else if (rev_end) begin
      row_r <= row_r + 1'b1;
    end
  end

  // Read two cells a clock and write zero behind them one cycle later
  assign o_rd_en   = run_r;
  assign o_rd_addr = row_r;
  assign o_wr_en   = d1_valid_r;
  assign o_wr_addr = d1_row_r;

  always_ff @(posedge i_clk) begin
    d1_step_r <= step_r[1:0];
    d1_row_r  <= row_r;
  end

  // Register the two cells before the assembly. The bank macros give their read data late in
  // the cycle, so only the bank select may stand between them and a register.
  always_ff @(posedge i_clk) begin
    d2_step_r  <= d1_step_r;
    d2_rdata_r <= i_rdata;
    if (d2_valid_r && d2_step_r != 2'd3) begin
      asm_r[{d2_step_r, 1'b0}] <= d2_rdata_r[0];
      asm_r[{d2_step_r, 1'b1}] <= d2_rdata_r[1];
    end
  end

  // Build the header
  assign height = 16'd1 << hdr_r.log2r;
  always_comb begin
    logic [15:0] w;
    logic [15:0] flags;
    logic [31:0] bytes;
    w = hdr_r.w_known ? (16'd1 << hdr_r.log2w) : 16'd0;
    flags = '0;
    flags[FLAG_HIST_EARLY] = hdr_r.early;
    flags[FLAG_HIST_FINAL] = hdr_r.final_rec;
    bytes = 32'(w) * 32'(height) * 32'd2;
    header[0] = {
      hdr_r.first_ts,
      hdr_r.first_seq,
      hdr_r.w_known ? 8'(hdr_r.log2w) : 8'd0,
      8'(hdr_r.log2n),
      8'(ch_r),
      REC_HIST
    };
    header[1] = {32'(hdr_r.counted), hdr_r.last_seq, bytes, flags, 8'(hdr_r.log2r), 8'(hdr_r.step)};
    header[2] = {w, hdr_r.floor, hdr_r.skipped, hdr_r.last_ts};
    header[3] = {88'd0, 7'd0, hdr_r.page, hdr_r.period, height};
  end

  // Queue a beat after every fourth pair, then the four header beats
  always_comb begin
    push_beat       = '0;
    push_beat.ch    = ch_r;
    push_beat.beats = beats_r;
    push_beat.first = first_r;
    push            = 1'b0;
    if (state_r == RO_SWEEP && d2_valid_r && d2_step_r == 2'd3) begin
      push = 1'b1;
      push_beat.data = {
        d2_rdata_r[1], d2_rdata_r[0], asm_r[5], asm_r[4], asm_r[3], asm_r[2], asm_r[1], asm_r[0]
      };
    end else if (state_r == RO_HEADER && fifo_ready) begin
      push = 1'b1;
      push_beat.last = (hdr_idx_r == 2'(HDR_BEATS - 1));
      push_beat.data = header[hdr_idx_r];
    end
  end

  hth_fifo #(
      .WIDTH($bits(rec_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(push),
      .o_ready(fifo_ready),
      .i_data (push_beat),
      .o_valid(head_valid),
      .i_ready(head_ready),
      .o_data (head_beat),
      .o_count(fifo_count)
  );

  // Drive the beats to the DMA straight from a register
  hth_skid #(
      .WIDTH($bits(rec_beat_t))
  ) u_port (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(head_valid),
      .o_ready(head_ready),
      .i_data (head_beat),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_beat)
  );

  // The page is clear once the sweep has written its last zero
  assign o_busy      = (state_r != RO_IDLE);
  assign o_page_done = (state_r == RO_SWEEP) && sweep_end;
  assign o_page_ch   = ch_r;

`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> fifo_ready)
  else $error("hth_persist_rdout: beat pushed into a full queue");
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_beat
  ))
  else $error("hth_persist_rdout: beat changed while stalled");
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == RO_IDLE)
  else $error("hth_persist_rdout: job started while busy");
`endif

endmodule
