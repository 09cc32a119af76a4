// Frame store capture reader

module hth_fstore_cap
  import hth_pkg::*;
#(
    parameter int unsigned FS_ROW_W  = 9,
    parameter int unsigned FS_BANK_W = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input static_cfg_t [NUM_CH-1:0] i_static_cfg,

    // Wheel hand and banks that may take a write in this cycle
    input logic [FS_BANK_W-1:0] i_hand,
    input logic [ FS_BANKS-1:0] i_wr_pending,

    input logic    [NUM_CH-1:0]              i_enable,
    input logic    [NUM_CH-1:0][ SCNT_W-1:0] i_wr_cnt,
    input ch_evt_t [NUM_CH-1:0]              i_intake_evt,
    input logic    [NUM_CH-1:0][ZRCNT_W-1:0] i_zoom_restarts,

    input  logic     i_job_valid,
    output logic     o_job_ready,
    input  cap_job_t i_job,

    output logic [NUM_CH-1:0]             o_hold_valid,
    output logic [NUM_CH-1:0][SCNT_W-1:0] o_hold_cnt,

    // Bank read, data two cycles later
    output logic                 o_rd_valid,
    output logic [FS_BANK_W-1:0] o_rd_bank,
    output logic [ FS_ROW_W-1:0] o_rd_row,
    input  logic [FS_WORD_W-1:0] i_rd_data,

    output logic                   o_cap_valid,
    input  logic      [NUM_CH-1:0] i_cap_ready,
    output cap_beat_t              o_cap,

    output ch_evt_t [NUM_CH-1:0] o_evt
);

  localparam int unsigned LEN_W = 17;
  localparam int unsigned STEP_W = 16;
  localparam int unsigned NEED_W = 18;
  localparam int unsigned SIZE_W = FS_SADDR_W + 1;
  localparam int unsigned WSIZE_W = FS_WADDR_W + 1;
  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned WAIT_W = 6;
  localparam int unsigned SETTLE = 25;
  localparam int unsigned SETTLE_W = 5;
  localparam logic [LEN_W-1:0] NEED_MAX = '1;
  localparam int unsigned SETS = 4;
  localparam int unsigned SET_W = 2;

  typedef logic [FS_SPW-1:0][2*SAMPLE_W-1:0] word_t;

  // Header fields of the firing frame
  typedef struct packed {
    logic [SEQ_W-1:0]   seq;
    logic [TS_W-1:0]    ts;
    logic [LOG2N_W-1:0] log2n;
    logic [HOP_W-1:0]   hop;
    logic [14:0]        pre;
    logic [15:0]        post;
    zset_t              zset;
    logic [14:0]        cut_off;
  } hdr_t;

  // Enable history and the write offset of each channel's next sample
  logic [NUM_CH-1:0]                 en_d1_r;
  logic [NUM_CH-1:0]                 en_d2_r;
  logic [NUM_CH-1:0][           1:0] cnt_lo_r;
  logic [NUM_CH-1:0][FS_SADDR_W-1:0] woff_r;
  logic [NUM_CH-1:0][    SIZE_W-1:0] part_size;
  logic [NUM_CH-1:0][   WSIZE_W-1:0] part_words;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      part_size[c]  = SIZE_W'({i_static_cfg[c].fs_count, 9'd0});
      part_words[c] = WSIZE_W'({i_static_cfg[c].fs_count, 7'd0});
    end
  end

  // Follow the intake's offset: it restarts at the enable and steps with the count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      en_d1_r  <= '0;
      en_d2_r  <= '0;
      cnt_lo_r <= '0;
      woff_r   <= '0;
    end else begin
      en_d1_r <= i_enable;
      en_d2_r <= en_d1_r;
      for (int c = 0; c < NUM_CH; c++) begin
        cnt_lo_r[c] <= i_wr_cnt[c][1:0];
        if (en_d1_r[c] && !en_d2_r[c]) begin
          cnt_lo_r[c] <= '0;
          woff_r[c]   <= '0;
        end else if (i_wr_cnt[c][1:0] != cnt_lo_r[c]) begin
          woff_r[c] <= (SIZE_W'(woff_r[c]) + 1'b1 == part_size[c]) ? '0 : woff_r[c] + 1'b1;
        end
      end
    end
  end

  // The intake writes a disabled channel's partial word within SETTLE cycles
  logic [NUM_CH-1:0][SETTLE_W-1:0] settle_r;
  logic [NUM_CH-1:0]               partial_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (en_d1_r[c]) begin
          settle_r[c] <= '0;
        end else if (!partial_ok[c]) begin
          settle_r[c] <= settle_r[c] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      partial_ok[c] = (32'(settle_r[c]) == SETTLE);
    end
  end

  // A sample drop or a disabled channel cuts a capture at the stored count
  logic [NUM_CH-1:0] cut;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      cut[c] = i_intake_evt[c].sample_drop || !en_d1_r[c];
    end
  end

  // Stored count at each channel's last sample drop
  logic [NUM_CH-1:0]             drop_seen_r;
  logic [NUM_CH-1:0][SCNT_W-1:0] drop_cnt_r;

  // Forget the drop at the enable, and once it is a partition behind so that no distance wraps
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_seen_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (en_d1_r[c] && !en_d2_r[c]) begin
          drop_seen_r[c] <= 1'b0;
        end else if (i_intake_evt[c].sample_drop) begin
          drop_seen_r[c] <= 1'b1;
        end else if (drop_seen_r[c] && (i_wr_cnt[c] - drop_cnt_r[c] >= SCNT_W'(part_size[c]))) begin
          drop_seen_r[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      if (i_intake_evt[c].sample_drop) begin
        drop_cnt_r[c] <= i_wr_cnt[c];
      end
    end
  end

  // Start counts of each channel's last four zoom sets
  // The intake changes its restart count when a set ends, and its stored count is then the
  // first count of the next set. A capture's set ends where the next one starts.
  logic [NUM_CH-1:0][ZRCNT_W-1:0]             zcnt_r;
  logic [NUM_CH-1:0][   SETS-1:0][SCNT_W-1:0] zstart_r;
  logic [NUM_CH-1:0]                          zend;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      zend[c] = (i_zoom_restarts[c] != zcnt_r[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zcnt_r <= '0;
    end else begin
      zcnt_r <= i_zoom_restarts;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      if (zend[c]) begin
        zstart_r[c][i_zoom_restarts[c][SET_W-1:0]] <= i_wr_cnt[c];
      end
    end
  end

  // Capture slots, one per channel
  logic [ NUM_CH-1:0]                   act_r;
  logic [ NUM_CH-1:0][      SCNT_W-1:0] first_r;
  logic [ NUM_CH-1:0][       LEN_W-1:0] len_r;
  logic [ NUM_CH-1:0]                   trunc_r;
  logic [ NUM_CH-1:0]                   zcut_r;
  logic [ NUM_CH-1:0][      STEP_W-1:0] step_r;
  logic [ NUM_CH-1:0][  FS_WADDR_W-1:0] roff_r;
  logic [ NUM_CH-1:0][      SCNT_W-1:0] hold_r;
  hdr_t [ NUM_CH-1:0]                   hdr_r;
  logic [ NUM_CH-1:0][             1:0] hdr_idx_r;
  logic [ NUM_CH-1:0][       LEN_W-1:0] avail_r;
  logic [ NUM_CH-1:0]                   go_r;
  logic [ NUM_CH-1:0]                   flush_r;
  logic [ NUM_CH-1:0]                   done_r;
  logic [ NUM_CH-1:0]                   reads_done_r;
  logic [ NUM_CH-1:0]                   stepped_r;
  logic [ NUM_CH-1:0][3*SAMPLE_W*2-1:0] carry_r;

  // Job stage
  logic                                 stage_valid_r;
  hdr_t                                 stage_hdr_r;
  logic [   CH_W-1:0]                   stage_ch_r;
  logic [ SCNT_W-1:0]                   stage_first_r;
  logic                                 stage_keep_r;
  logic [  LEN_W-1:0]                   stage_samples_r;
  logic [ SCNT_W-1:0]                   stage_span_r;
  logic [ SCNT_W-1:0]                   stage_set_len_r;
  logic                                 stage_set_over_r;
  logic                                 stage_zend_r;
  logic                                 stage_cut_r;
  logic [ SIZE_W-1:0]                   stage_dist_r;
  logic                                 stage_trunc;
  logic                                 stage_zcut;
  logic [  LEN_W-1:0]                   stage_len;
  logic                                 job_take;
  logic [ SCNT_W-1:0]                   job_dist;
  logic [ SCNT_W-1:0]                   job_drop_dist;
  logic                                 job_joins;
  logic                                 job_keep;
  logic [ZRCNT_W-1:0]                   job_sets_on;
  logic                                 job_set_over;
  logic                                 job_set_lost;
  logic [ SCNT_W-1:0]                   job_set_len;

  // Take no job in the cycle after one was taken
  // The ready does not look at the job's channel. The trigger offers no job for a channel whose
  // capture is active, so the slot is free, and an assertion checks it.
  logic                                 job_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_ready_r <= 1'b0;
    end else begin
      job_ready_r <= !job_take;
    end
  end

  assign o_job_ready = job_ready_r;
  assign job_take = i_job_valid && o_job_ready;
  assign job_dist = i_wr_cnt[i_job.ch] - i_job.first_cnt;

  // Refuse a job that starts after a drop and reaches back before it
  assign job_drop_dist = i_wr_cnt[i_job.ch] - drop_cnt_r[i_job.ch];
  assign job_joins = drop_seen_r[i_job.ch] && (job_dist > job_drop_dist);
  // Find whether the job's zoom set has ended, and how many of its samples the set holds
  assign job_sets_on = zcnt_r[i_job.ch] - i_job.zset.restarts;
  assign job_set_over = (job_sets_on != '0);
  assign job_set_lost = (job_sets_on >= ZRCNT_W'(SETS));
  assign job_set_len = zstart_r[i_job.ch][SET_W'(i_job.zset.restarts+1'b1)] - i_job.first_cnt;

  assign job_keep = !i_job.never_stored && !job_joins && !job_set_lost
      && (job_dist <= SCNT_W'(part_size[i_job.ch]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
    end else begin
      stage_valid_r <= job_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_take) begin
      stage_ch_r          <= i_job.ch;
      stage_first_r       <= i_job.first_cnt;
      stage_hdr_r.seq     <= i_job.seq;
      stage_hdr_r.ts      <= i_job.ts;
      stage_hdr_r.log2n   <= i_job.log2n;
      stage_hdr_r.hop     <= i_job.hop;
      stage_hdr_r.pre     <= i_job.pre;
      stage_hdr_r.post    <= i_job.post;
      stage_hdr_r.zset    <= i_job.zset;
      stage_hdr_r.cut_off <= i_job.cut_off;
      stage_keep_r        <= job_keep;
      stage_dist_r        <= SIZE_W'(job_dist);
      stage_samples_r     <= i_job.samples;
      stage_span_r        <= job_dist;
      stage_set_len_r     <= job_set_len;
      stage_set_over_r    <= job_set_over;
      stage_zend_r        <= zend[i_job.ch];
      stage_cut_r         <= cut[i_job.ch];
    end
  end

  // Cut the staged length at the end of its zoom set, at a set that ended, or at a drop
  // The compares work on the job's counts as they were when it was taken, and are made in the
  // stage and not before it, because on the job's input path they missed the clock.
  always_comb begin
    logic dist_short;
    dist_short  = (stage_span_r < SCNT_W'(stage_samples_r));
    stage_len   = stage_samples_r;
    stage_trunc = 1'b0;
    stage_zcut  = (stage_hdr_r.cut_off != '0);
    if (stage_set_over_r && (stage_set_len_r < SCNT_W'(stage_samples_r))) begin
      stage_len  = LEN_W'(stage_set_len_r);
      stage_zcut = 1'b1;
    end else if (stage_zend_r && dist_short) begin
      stage_len  = LEN_W'(stage_span_r);
      stage_zcut = 1'b1;
    end
    if (stage_cut_r && dist_short && !(stage_set_over_r && (stage_set_len_r <= stage_span_r))) begin
      stage_len   = LEN_W'(stage_span_r);
      stage_trunc = 1'b1;
    end
  end

  // Start offset of the staged capture in its partition
  logic [  CH_W-1:0] stage_ch;
  logic [SIZE_W-1:0] stage_off;
  logic [SCNT_W-1:0] stage_rel;
  logic              stage_cut;
  logic              stage_zend;
  logic              stage_start;

  always_comb begin
    stage_ch  = stage_ch_r;
    stage_off = SIZE_W'(woff_r[stage_ch]) - stage_dist_r;
    if (SIZE_W'(woff_r[stage_ch]) < stage_dist_r) begin
      stage_off = stage_off + part_size[stage_ch];
    end
    stage_rel   = i_wr_cnt[stage_ch] - stage_first_r;
    stage_cut   = cut[stage_ch] && (stage_rel < SCNT_W'(stage_len));
    stage_zend  = zend[stage_ch] && (stage_rel < SCNT_W'(stage_len));
    stage_start = stage_valid_r && stage_keep_r;
  end

  // Slot selection for a read
  logic [NUM_CH-1:0]                                room;
  logic [NUM_CH-1:0]                                bank_ok;
  logic [NUM_CH-1:0]                                eligible;
  logic [NUM_CH-1:0]                                step_now;
  logic [  CH_W-1:0]                                step_ch;
  logic                                             step_any;
  logic [  CH_W-1:0]                                step_last_r;

  // Read data stage and beat stage
  logic                                             ram_valid_r;
  logic [  CH_W-1:0]                                ram_ch_r;
  logic                                             ram_read_r;
  logic                                             ram_emit_r;
  logic [       2:0]                                ram_lanes_r;
  logic [       1:0]                                ram_rot_r;
  logic                                             b_valid_r;
  logic [  CH_W-1:0]                                b_ch_r;
  logic                                             b_read_r;
  logic                                             b_emit_r;
  logic [       2:0]                                b_lanes_r;
  logic [       1:0]                                b_rot_r;

  // Beat FIFOs
  logic [NUM_CH-1:0][FIFO_DEPTH-1:0][FS_WORD_W-1:0] fifo_r;
  logic [NUM_CH-1:0]                                fifo_rd_r;
  logic [NUM_CH-1:0]                                fifo_wr_r;
  logic [NUM_CH-1:0][           1:0]                fifo_cnt_r;
  logic [NUM_CH-1:0]                                fifo_push;
  logic [NUM_CH-1:0]                                fifo_pop;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      logic [FS_BANK_W-1:0] bank;
      logic [          1:0] rel;
      bank = roff_r[c][FS_BANK_W-1:0];
      rel = 2'(bank - i_hand);
      bank_ok[c] = (rel != 2'd0) && !i_wr_pending[bank];
      room[c]     = (32'(fifo_cnt_r[c]) + 32'(ram_valid_r && ram_emit_r && (ram_ch_r == CH_W'(c)))
          + 32'(b_valid_r && b_emit_r && (b_ch_r == CH_W'(c)))) < FIFO_DEPTH;
      eligible[c] = go_r[c] && !stepped_r[c] && room[c] && (flush_r[c] || bank_ok[c]);
    end
  end

  // Count how long a ready slot has waited, and serve the longest wait first
  logic [NUM_CH-1:0][WAIT_W-1:0] wait_r;
  logic [NUM_CH-1:0][WAIT_W-1:0] wait_key;
  logic [NUM_CH-1:0]             pick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (!go_r[c] || step_now[c]) begin
          wait_r[c] <= '0;
        end else if (room[c] && (wait_r[c] != '1)) begin
          wait_r[c] <= wait_r[c] + 1'b1;
        end
      end
    end
  end

  // Find the longest wait by a tree of pairwise maxima
  always_comb begin
    logic [NUM_CH/2-1:0][WAIT_W-1:0] level1;
    logic [NUM_CH/4-1:0][WAIT_W-1:0] level2;
    logic [WAIT_W-1:0] top;
    for (int c = 0; c < NUM_CH; c++) begin
      wait_key[c] = eligible[c] ? wait_r[c] : '0;
    end
    for (int k = 0; k < NUM_CH / 2; k++) begin
      level1[k] = (wait_key[2*k] > wait_key[2*k+1]) ? wait_key[2*k] : wait_key[2*k+1];
    end
    for (int k = 0; k < NUM_CH / 4; k++) begin
      level2[k] = (level1[2*k] > level1[2*k+1]) ? level1[2*k] : level1[2*k+1];
    end
    top = (level2[0] > level2[1]) ? level2[0] : level2[1];
    for (int c = 0; c < NUM_CH; c++) begin
      pick[c] = eligible[c] && (wait_key[c] == top);
    end
  end

  // Serve the picked slots in turn
  always_comb begin
    step_now = '0;
    step_ch  = '0;
    step_any = 1'b0;
    for (int k = 1; k <= NUM_CH; k++) begin
      logic [CH_W-1:0] c;
      c = CH_W'(step_last_r + CH_W'(k));
      if (pick[c] && !step_any) begin
        step_any    = 1'b1;
        step_ch     = c;
        step_now[c] = 1'b1;
      end
    end
  end

  // Read the slot's next word
  logic [FS_WADDR_W-1:0] rd_word;
  logic [           1:0] step_rot;
  logic [     LEN_W-1:0] step_rem;
  logic                  step_emit;

  always_comb begin
    rd_word    = FS_WADDR_W'({i_static_cfg[step_ch].fs_base, 7'd0}) + roff_r[step_ch];
    o_rd_valid = step_any && !flush_r[step_ch];
    o_rd_bank  = rd_word[FS_BANK_W-1:0];
    o_rd_row   = rd_word[FS_WADDR_W-1:FS_BANK_W];
    step_rot   = first_r[step_ch][1:0];
    step_emit  = (step_rot == 2'd0) || (step_r[step_ch] != '0);
    if (step_rot == 2'd0) begin
      step_rem = len_r[step_ch] - LEN_W'({step_r[step_ch], 2'b00});
    end else begin
      step_rem = len_r[step_ch] - LEN_W'({step_r[step_ch], 2'b00}) + LEN_W'(4);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_valid_r <= 1'b0;
      b_valid_r   <= 1'b0;
      step_last_r <= '0;
      stepped_r   <= '0;
    end else begin
      ram_valid_r <= step_any;
      b_valid_r   <= ram_valid_r;
      stepped_r   <= step_now;
      if (step_any) begin
        step_last_r <= step_ch;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_any) begin
      ram_ch_r    <= step_ch;
      ram_read_r  <= !flush_r[step_ch];
      ram_emit_r  <= step_emit;
      ram_lanes_r <= (step_rem >= LEN_W'(4)) ? 3'd4 : 3'(step_rem);
      ram_rot_r   <= step_rot;
    end
    if (ram_valid_r) begin
      b_ch_r    <= ram_ch_r;
      b_read_r  <= ram_read_r;
      b_emit_r  <= ram_emit_r;
      b_lanes_r <= ram_lanes_r;
      b_rot_r   <= ram_rot_r;
    end
  end

  // Realign into a beat: sample k of the capture goes to lane k mod 4
  typedef logic [2*FS_SPW-1:0][2*SAMPLE_W-1:0] pair_t;

  word_t b_word;
  pair_t b_pair;
  word_t b_beat;

  always_comb begin
    b_word = b_read_r ? word_t'(i_rd_data) : '0;
    b_pair = pair_t'({b_word, carry_r[b_ch_r], 32'd0});
    for (int k = 0; k < FS_SPW; k++) begin
      logic [2:0] lane;
      lane      = (b_rot_r == 2'd0) ? 3'(4 + k) : 3'(b_rot_r) + 3'(k);
      b_beat[k] = (k < int'(b_lanes_r)) ? b_pair[lane] : '0;
    end
  end

  always_comb begin
    fifo_push = '0;
    if (b_valid_r && b_emit_r) begin
      fifo_push[b_ch_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_valid_r) begin
      carry_r[b_ch_r] <= {b_word[3], b_word[2], b_word[1]};
    end
    for (int c = 0; c < NUM_CH; c++) begin
      if (fifo_push[c]) begin
        fifo_r[c][fifo_wr_r[c]] <= b_beat;
      end
    end
  end

  // Load the output queue in turn over the channels, payload first and then the header
  // The queue holds two beats and is loaded only from registered state, so the DMA's ready,
  // which is gated by the reset, reaches only the queue's read side. A channel is passed over
  // while it has a beat in the queue or had one taken in the last cycle, because its ready can
  // fall after a take and a beat loaded for it then would hold up every other channel.
  localparam int unsigned OUT_DEPTH = 2;

  logic      [   NUM_CH-1:0] hdr_phase;
  logic      [   NUM_CH-1:0] offer;
  logic      [     CH_W-1:0] out_ch;
  logic                      out_any;
  logic                      out_load;
  logic                      out_take;
  logic      [     CH_W-1:0] out_last_r;
  cap_beat_t [OUT_DEPTH-1:0] out_q_r;
  logic      [OUT_DEPTH-1:0] out_used_r;
  logic                      out_rd_r;
  logic                      out_wr_r;
  logic                      out_valid_r;
  logic      [   NUM_CH-1:0] out_queued;
  logic      [   NUM_CH-1:0] ready_r;
  logic      [   NUM_CH-1:0] taken_r;
  logic      [FS_WORD_W-1:0] hdr_beat;
  cap_beat_t                 out_beat;
  cap_beat_t                 out_head_r;
  cap_beat_t                 head_stay;
  cap_beat_t                 head_next;

  assign out_take = out_valid_r && i_cap_ready[out_head_r.ch];

  always_comb begin
    out_queued = '0;
    for (int k = 0; k < OUT_DEPTH; k++) begin
      if (out_used_r[k]) begin
        out_queued[out_q_r[k].ch] = 1'b1;
      end
    end
    for (int c = 0; c < NUM_CH; c++) begin
      hdr_phase[c] = act_r[c] && done_r[c] && (fifo_cnt_r[c] == '0)
          && !(ram_valid_r && (ram_ch_r == CH_W'(c))) && !(b_valid_r && (b_ch_r == CH_W'(c)));
      offer[c] = ready_r[c] && !out_queued[c] && !taken_r[c]
          && ((fifo_cnt_r[c] != '0) || hdr_phase[c]);
    end
    out_ch  = '0;
    out_any = 1'b0;
    for (int k = 1; k <= NUM_CH; k++) begin
      logic [CH_W-1:0] c;
      c = CH_W'(out_last_r + CH_W'(k));
      if (offer[c] && !out_any) begin
        out_any = 1'b1;
        out_ch  = c;
      end
    end
    out_load = out_any && !out_used_r[out_wr_r];
  end

  // Build the capture record header
  always_comb begin
    hdr_t        h;
    logic [15:0] flags;
    logic [31:0] bytes;
    h                      = hdr_r[out_ch];
    flags                  = '0;
    flags[FLAG_TRIG_FIRED] = 1'b1;
    flags[FLAG_CAP_TRUNC]  = trunc_r[out_ch];
    flags[FLAG_CAP_CUT]    = zcut_r[out_ch];
    bytes                  = 32'({len_r[out_ch], 2'b00});
    hdr_beat               = '0;
    case (hdr_idx_r[out_ch])
      2'd0:    hdr_beat = {h.ts, h.seq, 8'd0, 4'd0, h.log2n, 5'd0, out_ch, REC_CAPTURE};
      2'd1:
      hdr_beat = {h.zset, 2'd0, h.hop, h.post, 1'b0, h.pre, bytes, flags, 16'd0};
      2'd2:    hdr_beat = {96'd0, 17'd0, h.cut_off};
      default: hdr_beat = '0;
    endcase
  end

  always_comb begin
    fifo_pop = '0;
    if (out_load && !hdr_phase[out_ch]) begin
      fifo_pop[out_ch] = 1'b1;
    end
  end

  // Offer the queue's head until the DMA takes it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_used_r  <= '0;
      out_rd_r    <= 1'b0;
      out_wr_r    <= 1'b0;
      out_valid_r <= 1'b0;
      ready_r     <= '0;
      taken_r     <= '0;
    end else begin
      logic [OUT_DEPTH-1:0] used;
      used = out_used_r;
      if (out_take) begin
        used[out_rd_r] = 1'b0;
        out_rd_r <= !out_rd_r;
      end
      if (out_load) begin
        used[out_wr_r] = 1'b1;
        out_wr_r <= !out_wr_r;
      end
      out_used_r  <= used;
      out_valid_r <= (used != '0);
      ready_r     <= i_cap_ready;
      taken_r     <= '0;
      if (out_take) begin
        taken_r[out_head_r.ch] <= 1'b1;
      end
    end
  end

  always_comb begin
    out_beat.ch   = out_ch;
    out_beat.hdr  = hdr_phase[out_ch];
    out_beat.last = hdr_phase[out_ch] && (hdr_idx_r[out_ch] == 2'd3);
    out_beat.data = hdr_phase[out_ch] ? hdr_beat : fifo_r[out_ch][fifo_rd_r[out_ch]];
  end

  always_ff @(posedge i_clk) begin
    if (out_load) begin
      out_q_r[out_wr_r] <= out_beat;
    end
  end

  // Prefetch the head into a register that drives the port
  // The head register always holds the entry at the read pointer. Both of its next values are
  // formed from registered state, so the DMA's ready only chooses between them.
  always_comb begin
    head_stay = out_head_r;
    head_next = out_q_r[!out_rd_r];
    if (out_load && (out_wr_r == out_rd_r)) begin
      head_stay = out_beat;
    end
    if (out_load && (out_wr_r != out_rd_r)) begin
      head_next = out_beat;
    end
  end

  always_ff @(posedge i_clk) begin
    out_head_r <= out_take ? head_next : head_stay;
  end

  assign o_cap_valid = out_valid_r;
  assign o_cap       = out_head_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_last_r <= '0;
      fifo_rd_r  <= '0;
      fifo_wr_r  <= '0;
      fifo_cnt_r <= '0;
    end else begin
      if (out_load) begin
        out_last_r <= out_ch;
      end
      for (int c = 0; c < NUM_CH; c++) begin
        if (fifo_push[c]) begin
          fifo_wr_r[c] <= !fifo_wr_r[c];
        end
        if (fifo_pop[c]) begin
          fifo_rd_r[c] <= !fifo_rd_r[c];
        end
        fifo_cnt_r[c] <= fifo_cnt_r[c] + 2'(fifo_push[c]) - 2'(fifo_pop[c]);
      end
    end
  end

  // Compare the step with the capture's length
  // Both step limits are compared as four times the step against the length plus the lane
  // term, not as step counts, because counting the steps first put two adders in front of the
  // compare on the path from len_r into go_r, which missed the clock.
  logic [NUM_CH-1:0] steps_left;
  logic [NUM_CH-1:0] reads_over;
  logic [NUM_CH-1:0] word_in;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      logic [       1:0] rot;
      logic [NEED_W-1:0] step4;
      logic [NEED_W-1:0] tail;
      logic [NEED_W-1:0] span;
      rot = first_r[c][1:0];
      step4 = NEED_W'({step_r[c], 2'b00});
      tail = NEED_W'(len_r[c]) + NEED_W'(rot);
      span = NEED_W'(len_r[c]) + NEED_W'({rot != 2'd0, 2'b00});
      steps_left[c] = (len_r[c] != '0) && (step4 < span);
      reads_over[c] = (len_r[c] == '0) || (step4 >= tail);
      // Read a word once full, and a disabled channel's last word once its partial write is in
      word_in[c] = (STEP_W'(avail_r[c][LEN_W-1:2]) > step_r[c])
          || (partial_ok[c] && (NEED_W'(avail_r[c]) >= tail));
    end
  end

  // Slot state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_r        <= '0;
      go_r         <= '0;
      flush_r      <= '0;
      done_r       <= '0;
      reads_done_r <= '0;
      hdr_idx_r    <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        go_r[c]         <= act_r[c] && steps_left[c] && (reads_over[c] || word_in[c]);
        flush_r[c]      <= reads_over[c];
        done_r[c]       <= act_r[c] && !steps_left[c];
        reads_done_r[c] <= act_r[c] && reads_over[c];
        if (out_load && (out_ch == CH_W'(c)) && hdr_phase[c]) begin
          hdr_idx_r[c] <= hdr_idx_r[c] + 1'b1;
          if (hdr_idx_r[c] == 2'd3) begin
            act_r[c]  <= 1'b0;
            go_r[c]   <= 1'b0;
            done_r[c] <= 1'b0;
          end
        end
        if (stage_start && (stage_ch == CH_W'(c))) begin
          act_r[c]        <= 1'b1;
          go_r[c]         <= 1'b0;
          done_r[c]       <= 1'b0;
          reads_done_r[c] <= 1'b0;
          hdr_idx_r[c]    <= '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      logic [SCNT_W-1:0] avail;
      logic [SCNT_W-1:0] rel;
      avail = i_wr_cnt[c] - {first_r[c][SCNT_W-1:2], 2'b00};
      avail_r[c] <= (avail > SCNT_W'(NEED_MAX)) ? NEED_MAX : LEN_W'(avail);
      rel = i_wr_cnt[c] - first_r[c];
      if (act_r[c] && (cut[c] || zend[c]) && (rel < SCNT_W'(len_r[c]))) begin
        len_r[c] <= LEN_W'(rel);
        if (cut[c]) begin
          trunc_r[c] <= 1'b1;
        end
        if (zend[c]) begin
          zcut_r[c] <= 1'b1;
        end
      end
      if (step_now[c]) begin
        step_r[c] <= step_r[c] + 1'b1;
        roff_r[c] <= (WSIZE_W'(roff_r[c]) + 1'b1 == part_words[c]) ? '0 : roff_r[c] + 1'b1;
        // The first step rounds the hold count up to the next word, later ones add a word
        hold_r[c] <= {hold_r[c][SCNT_W-1:2] + 1'b1, 2'b00};
      end
      if (stage_start && (stage_ch == CH_W'(c))) begin
        first_r[c] <= stage_first_r;
        len_r[c]   <= (stage_cut || stage_zend) ? LEN_W'(stage_rel) : stage_len;
        trunc_r[c] <= stage_trunc || stage_cut;
        zcut_r[c]  <= stage_zcut || stage_zend;
        step_r[c]  <= '0;
        roff_r[c]  <= FS_WADDR_W'(stage_off >> 2);
        hold_r[c]  <= stage_first_r;
        avail_r[c] <= '0;
        hdr_r[c]   <= stage_hdr_r;
      end
    end
  end

  // Pin every sample that the capture has not read
  logic [NUM_CH-1:0]             hold_valid_nxt;
  logic [NUM_CH-1:0][SCNT_W-1:0] hold_cnt_nxt;
  logic [NUM_CH-1:0]             hold_valid_r;
  logic [NUM_CH-1:0][SCNT_W-1:0] hold_cnt_r;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      hold_valid_nxt[c] = act_r[c] && !reads_done_r[c];
      hold_cnt_nxt[c]   = hold_r[c];
    end
    if (stage_valid_r && stage_keep_r) begin
      hold_valid_nxt[stage_ch] = 1'b1;
      hold_cnt_nxt[stage_ch]   = stage_first_r;
    end
  end

  // Register the hold, which the frame's pin still covers in its first cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= '0;
    end else begin
      hold_valid_r <= hold_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    hold_cnt_r <= hold_cnt_nxt;
  end

  assign o_hold_valid = hold_valid_r;
  assign o_hold_cnt   = hold_cnt_r;

  // Skip a capture whose first sample is not stored or lies before a drop
  ch_evt_t [NUM_CH-1:0] evt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_r <= '0;
    end else begin
      evt_r <= '0;
      if (stage_valid_r && !stage_keep_r) begin
        evt_r[stage_ch].cap_skipped <= 1'b1;
      end
    end
  end

  assign o_evt = evt_r;

`ifndef SYNTHESIS
  // Service interval, bank use, output and count steps
  for (genvar c = 0; c < NUM_CH; c++) begin : g_chk
    a_interval :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wait_r[c]) < CAP_INTERVAL)
    else $error("hth_fstore_cap: channel %0d capture waited %0d cycles", c, wait_r[c]);
    a_count_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      en_d1_r[c] && en_d2_r[c] |-> 2'(i_wr_cnt[c][1:0] - cnt_lo_r[c]) <= 2'd1)
    else $error("hth_fstore_cap: channel %0d count moved by more than one", c);
    a_one_set :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      act_r[c] && (ZRCNT_W'(zcnt_r[c] - hdr_r[c].zset.restarts) inside {[1 : SETS - 1]})
          |-> SCNT_W'(len_r[c])
          <= zstart_r[c][SET_W'(hdr_r[c].zset.restarts+1'b1)] - first_r[c])
    else $error("hth_fstore_cap: channel %0d capture reaches past the end of its zoom set", c);
    a_hold_aligned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      act_r[c] && step_r[c] != '0 |-> hold_r[c][1:0] == '0)
    else $error("hth_fstore_cap: channel %0d hold count off a word after its first step", c);
    a_step_fits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) step_now[c] |-> step_r[c] != '1)
    else $error("hth_fstore_cap: channel %0d step count wraps", c);
    a_fifo_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(fifo_cnt_r[c]) <= FIFO_DEPTH)
    else $error("hth_fstore_cap: channel %0d beat FIFO overflow", c);
    a_one_side :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      act_r[c] && drop_seen_r[c] && (drop_cnt_r[c] != first_r[c])
          && (drop_cnt_r[c] - first_r[c] <= SCNT_W'(part_size[c]))
          |-> SCNT_W'(len_r[c]) <= drop_cnt_r[c] - first_r[c])
    else $error("hth_fstore_cap: channel %0d capture reaches across a sample drop", c);
  end
  a_read_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_valid |-> (2'(o_rd_bank - i_hand) != 2'd0) && !i_wr_pending[o_rd_bank])
  else $error("hth_fstore_cap: read of bank %0d while it is owned or written", o_rd_bank);
  a_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cap_valid && !i_cap_ready[o_cap.ch] |=> o_cap_valid && $stable(
      o_cap
  ))
  else $error("hth_fstore_cap: beat of channel %0d changed before it was taken", $past(o_cap.ch));
  a_head_mirror :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_used_r[out_rd_r] |-> out_head_r == out_q_r[out_rd_r])
  else $error("hth_fstore_cap: head register differs from the queue entry it mirrors");
  a_job_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_take |-> !act_r[i_job.ch])
  else $error("hth_fstore_cap: job of channel %0d taken while its slot is busy", i_job.ch);
  a_stage_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_start |-> !act_r[stage_ch])
  else $error("hth_fstore_cap: capture of channel %0d started on a busy slot", stage_ch);
`endif

endmodule
