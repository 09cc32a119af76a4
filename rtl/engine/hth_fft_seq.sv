// FFT sequencer and address generators

module hth_fft_seq
  import hth_pkg::*;
  import hth_engine_pkg::*;
#(
    parameter int unsigned ENG_ID = 0
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    // Dispatch and stage-1 request
    input  logic                                       i_disp_valid,
    output logic                                       o_disp_ready,
    input  frame_desc_t                                i_disp_desc,
    output logic                                       o_s1_req_valid,
    input  logic                                       i_s1_req_ready,
    output s1_req_t                                    o_s1_req,
    input  logic                                       i_s1_valid,
    input  logic                                       i_s1_last,
    // Butterfly and twiddle control
    output logic                                       o_bf_valid,
    output logic                                       o_bf_last,
    output logic                                       o_bf_radix2,
    output logic                                       o_bf_stream,
    output logic        [  SHIFT_W-1:0]                o_bf_shift,
    input  logic                                       i_bf_out_valid,
    input  logic                                       i_bf_out_last,
    input  logic                                       i_bf_shift_busy,
    input  logic                                       i_bf_bound_valid,
    input  logic        [  BOUND_W-1:0]                i_bf_bound,
    output logic                                       o_tw_clear,
    output logic        [ TW_CNT_W-1:0]                o_tw_step,
    output logic        [ TW_CNT_W-1:0]                o_tw_half,
    // Stage reads, on the RAM pins and one cycle later at the read data
    output logic                                       o_rd_en,
    output logic                                       o_rd_set,
    output logic        [ENG_BANKS-1:0][ENG_ROW_W-1:0] o_rd_row,
    output logic                                       o_rd_data_set,
    output logic        [ENG_BANKS-1:0][   BANK_W-1:0] o_rd_data_bank,
    // Stage writes; o_wr_sel picks the lane of each bank for the data register
    output logic                                       o_wr_en,
    output logic                                       o_wr_set,
    output logic        [ENG_BANKS-1:0][ENG_ROW_W-1:0] o_wr_row,
    output logic        [ENG_BANKS-1:0][   BANK_W-1:0] o_wr_sel,
    // Unload reads
    output logic                                       o_ul_en,
    output logic                                       o_ul_set,
    output logic        [ENG_ROW_W-1:0]                o_ul_row,
    output logic                                       o_ul_push,
    output logic                                       o_ul_push_first,
    output logic                                       o_ul_push_last,
    output logic                                       o_ul_data_set,
    output logic        [ENG_BANKS-1:0][   BANK_W-1:0] o_ul_data_bank,
    input  logic        [          2:0]                i_ul_count,
    input  logic                                       i_ul_pop,
    output ul_info_t                                   o_ul_info,
    output eng_stat_t                                  o_stat
);

  localparam int unsigned UL_DEPTH = 4;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_REQ,
    ST_STREAM,
    ST_STAGES
  } state_e;

  state_e                    state_r;
  frame_desc_t               desc_r;
  logic        [LOG2N_W-1:0] log2n_r;
  logic        [STAGE_W-1:0] stages_r;
  logic        [STAGE_W-1:0] stage_r;
  logic        [GROUP_W-1:0] groups;
  logic        [GROUP_W-1:0] beat_cnt_r;
  logic                      first_set_r;
  logic                      s1_req_valid_r;
  logic                      disp_ready_r;
  s1_req_t                   s1_req_r;
  logic                      s1_issued_r;
  logic                      accept;
  logic                      s1_take;
  logic                      stage_end;
  logic                      stage_next;

  // Stage configuration
  logic        [LOG2N_W-1:0] cfg_log2n;
  logic        [STAGE_W-1:0] cfg_stage;
  logic                      cfg_load;
  logic                      cfg_last;
  logic                      cfg_radix2;
  logic [ENG_ADDR_W-1:0] cfg_rd_free, cfg_rd_pair, cfg_rd_digit;
  logic cfg_wr_reverse;
  logic [ENG_ADDR_W-1:0] cfg_wr_free, cfg_wr_pair, cfg_wr_digit;
  logic [TW_CNT_W-1:0] cfg_tw_step, cfg_tw_half;
  logic radix2_r;
  logic [ENG_ADDR_W-1:0] rd_free_r, rd_pair_r, rd_digit_r;
  logic wr_reverse_r;
  logic [ENG_ADDR_W-1:0] wr_free_r, wr_pair_r, wr_digit_r;
  logic [TW_CNT_W-1:0] tw_step_r, tw_half_r;

  // Reads and writes
  logic               start_pend_r;
  logic               rd_go;
  logic               rd_issue;
  logic               rd_busy_r;
  logic [GROUP_W-1:0] rd_cnt_r;
  logic rd_en_r, rd_last_r, rd_set_r;
  logic [ENG_BANKS-1:0][ENG_ROW_W-1:0] rd_row_r;
  logic [ENG_BANKS-1:0][   BANK_W-1:0] rd_bank_r;
  logic rd_dv_r, rd_dlast_r, rd_dset_r;
  logic [ENG_BANKS-1:0][BANK_W-1:0] rd_dbank_r;
  logic wr_en_r, wr_set_r;
  logic [ENG_BANKS-1:0][ENG_ROW_W-1:0] wr_row_r;
  logic                                done_pend_r;
  logic                                frame_done_r;
  logic [ENG_ADDR_W-1:0] rd_addr, wr_addr;
  logic [ENG_BANKS-1:0][BANK_W-1:0] rd_bol, rd_lob, wr_bol, wr_lob;
  logic [ENG_BANKS-1:0][ENG_ROW_W-1:0] rd_rows, wr_rows;
  logic rd_rank_ok, wr_rank_ok;
  logic                      gen_clear;

  // Block floating point
  logic        [SHIFT_W-1:0] shift_r;
  logic        [SHIFT_W-1:0] shift_nxt;
  logic                      bound_pend_r;
  logic signed [ BEXP_W-1:0] bexp_r;

  // Result and unload
  logic                      res_held_r;
  logic                      res_set_r;
  logic        [LOG2N_W-1:0] ul_log2n_r;
  logic        [GROUP_W-1:0] ul_groups;
  logic        [GROUP_W-1:0] rows_left_r;
  logic        [GROUP_W-1:0] ul_cnt_r;
  ul_info_t                  ul_info_r;
  logic                      unload_done_r;
  logic                      ul_issue;
  logic ul_en_r, ul_first_r, ul_last_r;
  logic [ENG_ROW_W-1:0]             ul_row_r;
  logic [ENG_BANKS-1:0][BANK_W-1:0] ul_bank_r;
  logic ul_dv_r, ul_dfirst_r, ul_dlast_r, ul_dset_r, ul_set_r;
  logic [ ENG_BANKS-1:0][BANK_W-1:0] ul_dbank_r;
  logic [ENG_ADDR_W-1:0]             ul_free;
  logic [ENG_ADDR_W-1:0]             ul_addr;
  logic [ENG_BANKS-1:0][BANK_W-1:0] ul_bol, ul_lob;
  logic [ENG_BANKS-1:0][ENG_ROW_W-1:0] ul_rows;
  logic                                ul_rank_ok;
  logic                                ul_clear;
  logic [          3:0]                ul_space;

  assign accept     = o_disp_ready && i_disp_valid;
  assign s1_take    = s1_req_valid_r && i_s1_req_ready;
  assign groups     = GROUP_W'(1) << (log2n_r - LOG2N_W'(3));
  assign ul_groups  = GROUP_W'(1) << (ul_log2n_r - LOG2N_W'(3));
  assign stage_end  = i_bf_out_valid && i_bf_out_last;
  assign stage_next = stage_end && (stage_r != stages_r);

  // Frame control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= ST_IDLE;
      s1_req_valid_r <= 1'b0;
      s1_issued_r    <= 1'b0;
      beat_cnt_r     <= '0;
      stage_r        <= '0;
      stages_r       <= '0;
      log2n_r        <= LOG2N_W'(LOG2N_MIN);
      first_set_r    <= 1'b0;
      done_pend_r    <= 1'b0;
      frame_done_r   <= 1'b0;
    end else begin
      s1_issued_r  <= s1_take;
      frame_done_r <= done_pend_r;
      done_pend_r  <= 1'b0;
      unique case (state_r)
        ST_IDLE: begin
          if (accept) begin
            state_r        <= ST_REQ;
            s1_req_valid_r <= 1'b1;
            log2n_r        <= i_disp_desc.cfg.log2n;
            stages_r       <= stages_of(i_disp_desc.cfg.log2n);
            stage_r        <= 3'd1;
            first_set_r    <= ~res_set_r;
            beat_cnt_r     <= '0;
          end
        end
        ST_REQ: begin
          if (s1_take) begin
            s1_req_valid_r <= 1'b0;
            state_r        <= ST_STREAM;
          end
        end
        ST_STREAM: begin
          if (i_s1_valid) begin
            beat_cnt_r <= beat_cnt_r + 1'b1;
            if (beat_cnt_r == groups - 1'b1) begin
              state_r <= ST_STAGES;
            end
          end
        end
        default: begin
          if (stage_next) begin
            stage_r <= stage_r + 1'b1;
          end
          if (stage_end && !stage_next) begin
            done_pend_r <= 1'b1;
          end
          if (done_pend_r) begin
            state_r <= ST_IDLE;
          end
        end
      endcase
    end
  end

  // Latch the descriptor and the stage-1 request
  always_ff @(posedge i_clk) begin
    if (accept) begin
      desc_r             <= i_disp_desc;
      s1_req_r.ch        <= i_disp_desc.ch;
      s1_req_r.start_off <= i_disp_desc.start_off;
      s1_req_r.start_cnt <= i_disp_desc.start_cnt;
      s1_req_r.log2n     <= i_disp_desc.cfg.log2n;
      s1_req_r.win_table <= i_disp_desc.cfg.win_table;
      s1_req_r.win_base  <= i_disp_desc.cfg.win_base;
    end
  end

  // Register the dispatch ready, so it stays low in reset without a gate on the late reset net
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      disp_ready_r <= 1'b0;
    end else if (state_r == ST_IDLE) begin
      disp_ready_r <= !accept;
    end else begin
      disp_ready_r <= done_pend_r;
    end
  end

  assign o_disp_ready   = disp_ready_r;
  assign o_s1_req_valid = s1_req_valid_r;
  assign o_s1_req       = s1_req_r;

  // Decode the next stage: stage 1 on accept, stage s+1 when stage s is written
  assign cfg_log2n      = accept ? i_disp_desc.cfg.log2n : log2n_r;
  assign cfg_stage      = accept ? 3'd1 : stage_r + 1'b1;
  assign cfg_load       = accept || stage_next;

  hth_fft_stage_cfg #(
      .ADDR_W(ENG_ADDR_W)
  ) u_stage_cfg (
      .i_log2n     (cfg_log2n),
      .i_stage     (cfg_stage),
      .o_last      (cfg_last),
      .o_radix2    (cfg_radix2),
      .o_rd_free   (cfg_rd_free),
      .o_rd_pair   (cfg_rd_pair),
      .o_rd_digit  (cfg_rd_digit),
      .o_wr_reverse(cfg_wr_reverse),
      .o_wr_free   (cfg_wr_free),
      .o_wr_pair   (cfg_wr_pair),
      .o_wr_digit  (cfg_wr_digit),
      .o_tw_step   (cfg_tw_step),
      .o_tw_half   (cfg_tw_half)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      radix2_r     <= 1'b0;
      rd_free_r    <= '0;
      rd_pair_r    <= '0;
      rd_digit_r   <= '0;
      wr_reverse_r <= 1'b0;
      wr_free_r    <= '0;
      wr_pair_r    <= '0;
      wr_digit_r   <= '0;
      tw_step_r    <= '0;
      tw_half_r    <= '0;
    end else if (cfg_load) begin
      radix2_r     <= cfg_radix2;
      rd_free_r    <= cfg_rd_free;
      rd_pair_r    <= cfg_rd_pair;
      rd_digit_r   <= cfg_rd_digit;
      wr_reverse_r <= cfg_wr_reverse;
      wr_free_r    <= cfg_wr_free;
      wr_pair_r    <= cfg_wr_pair;
      wr_digit_r   <= cfg_wr_digit;
      tw_step_r    <= cfg_tw_step;
      tw_half_r    <= cfg_tw_half;
    end
  end

  assign gen_clear  = cfg_load;
  assign o_tw_clear = cfg_load;
  assign o_tw_step  = tw_step_r;
  assign o_tw_half  = tw_half_r;

  // Stage read and write generators
  hth_fft_agen #(
      .ADDR_W(ENG_ADDR_W),
      .ROW_W (ENG_ROW_W)
  ) u_rd_gen (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (gen_clear),
      .i_advance     (rd_issue),
      .i_free        (rd_free_r),
      .i_reverse     (1'b0),
      .i_pair        (rd_pair_r),
      .i_digit       (rd_digit_r),
      .o_addr        (rd_addr),
      .o_bank_of_lane(rd_bol),
      .o_lane_of_bank(rd_lob),
      .o_row_of_bank (rd_rows),
      .o_rank_ok     (rd_rank_ok)
  );

  hth_fft_agen #(
      .ADDR_W(ENG_ADDR_W),
      .ROW_W (ENG_ROW_W)
  ) u_wr_gen (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (gen_clear),
      .i_advance     (i_bf_out_valid),
      .i_free        (wr_free_r),
      .i_reverse     (wr_reverse_r),
      .i_pair        (wr_pair_r),
      .i_digit       (wr_digit_r),
      .o_addr        (wr_addr),
      .o_bank_of_lane(wr_bol),
      .o_lane_of_bank(wr_lob),
      .o_row_of_bank (wr_rows),
      .o_rank_ok     (wr_rank_ok)
  );

  // Start stage s+1 once stage s is written; stage 2 also waits for the unload
  assign rd_go    = (state_r == ST_STAGES) && start_pend_r && !(stage_r == 3'd2 && res_held_r);
  assign rd_issue = rd_go || rd_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_pend_r <= 1'b0;
      rd_busy_r    <= 1'b0;
      rd_cnt_r     <= '0;
      rd_en_r      <= 1'b0;
      rd_last_r    <= 1'b0;
      rd_dv_r      <= 1'b0;
      rd_dlast_r   <= 1'b0;
      wr_en_r      <= 1'b0;
    end else begin
      if (stage_next) begin
        start_pend_r <= 1'b1;
        rd_cnt_r     <= '0;
      end else if (rd_go) begin
        start_pend_r <= 1'b0;
      end
      if (rd_issue) begin
        rd_cnt_r  <= rd_cnt_r + 1'b1;
        rd_busy_r <= (rd_cnt_r != groups - 1'b1);
      end
      rd_en_r    <= rd_issue;
      rd_last_r  <= rd_issue && (rd_cnt_r == groups - 1'b1);
      rd_dv_r    <= rd_en_r;
      rd_dlast_r <= rd_last_r;
      wr_en_r    <= i_bf_out_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_issue) begin
      rd_row_r  <= rd_rows;
      rd_bank_r <= rd_bol;
      rd_set_r  <= first_set_r ^ stage_r[0];
    end
    rd_dbank_r <= rd_bank_r;
    rd_dset_r  <= rd_set_r;
    if (i_bf_out_valid) begin
      wr_row_r <= wr_rows;
      wr_set_r <= first_set_r ^ ~stage_r[0];
    end
  end

  assign o_rd_en        = rd_en_r;
  assign o_rd_set       = rd_set_r;
  assign o_rd_row       = rd_row_r;
  assign o_rd_data_set  = rd_dset_r;
  assign o_rd_data_bank = rd_dbank_r;
  assign o_wr_en        = wr_en_r;
  assign o_wr_set       = wr_set_r;
  assign o_wr_row       = wr_row_r;
  assign o_wr_sel       = wr_lob;

  // Feed the butterfly from the stream in stage 1 and from the set afterwards
  assign o_bf_stream    = (state_r == ST_STREAM);
  assign o_bf_valid     = (o_bf_stream && i_s1_valid) || rd_dv_r;
  assign o_bf_last      = o_bf_stream ? (beat_cnt_r == groups - 1'b1) : rd_dlast_r;
  assign o_bf_radix2    = radix2_r;
  assign o_bf_shift     = shift_r;

  // Next shift: smallest sh with G * B_s <= 131071 * 2^sh
  always_comb begin
    logic [BOUND_W+1:0] grown;
    grown = radix2_r ? ((BOUND_W + 2)'(i_bf_bound) << 1) : ((BOUND_W + 2)'(i_bf_bound) << 2);
    if (grown <= (BOUND_W + 2)'(DATA_MAX)) begin
      shift_nxt = SHIFT_W'(0);
    end else if (grown <= (BOUND_W + 2)'(DATA_MAX) << 1) begin
      shift_nxt = SHIFT_W'(1);
    end else if (grown <= (BOUND_W + 2)'(DATA_MAX) << 2) begin
      shift_nxt = SHIFT_W'(2);
    end else begin
      shift_nxt = SHIFT_W'(3);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shift_r      <= SHIFT_W'(STAGE1_SHIFT);
      bexp_r       <= '0;
      bound_pend_r <= 1'b0;
    end else begin
      if (accept) begin
        shift_r <= SHIFT_W'(STAGE1_SHIFT);
        bexp_r  <= BEXP_W'(STAGE1_SHIFT + WPROD_DROP - TW_FRAC);
      end else if (i_bf_bound_valid && bound_pend_r) begin
        shift_r <= shift_nxt;
        bexp_r  <= bexp_r + BEXP_W'(shift_nxt);
      end
      if (stage_next) begin
        bound_pend_r <= 1'b1;
      end else if (i_bf_bound_valid) begin
        bound_pend_r <= 1'b0;
      end
    end
  end

  // Result hand-over and unload
  assign ul_free = ((ENG_ADDR_W'(1) << ul_log2n_r) - 1'b1) & ~ENG_ADDR_W'(7);
  assign ul_clear = frame_done_r;
  assign ul_space = 4'(i_ul_count) + 4'(ul_en_r) + 4'(ul_dv_r);
  assign ul_issue = res_held_r && !frame_done_r && (ul_cnt_r != ul_groups)
      && (ul_space < 4'(UL_DEPTH));

  hth_fft_agen #(
      .ADDR_W(ENG_ADDR_W),
      .ROW_W (ENG_ROW_W)
  ) u_ul_gen (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (ul_clear),
      .i_advance     (ul_issue),
      .i_free        (ul_free),
      .i_reverse     (1'b0),
      .i_pair        (ENG_ADDR_W'(1)),
      .i_digit       (ENG_ADDR_W'(2)),
      .o_addr        (ul_addr),
      .o_bank_of_lane(ul_bol),
      .o_lane_of_bank(ul_lob),
      .o_row_of_bank (ul_rows),
      .o_rank_ok     (ul_rank_ok)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_held_r    <= 1'b0;
      res_set_r     <= 1'b0;
      ul_log2n_r    <= LOG2N_W'(LOG2N_MIN);
      rows_left_r   <= '0;
      ul_cnt_r      <= '0;
      unload_done_r <= 1'b0;
      ul_en_r       <= 1'b0;
      ul_first_r    <= 1'b0;
      ul_last_r     <= 1'b0;
      ul_dv_r       <= 1'b0;
      ul_dfirst_r   <= 1'b0;
      ul_dlast_r    <= 1'b0;
    end else begin
      unload_done_r <= 1'b0;
      if (done_pend_r) begin
        res_held_r  <= 1'b1;
        res_set_r   <= first_set_r ^ ~stages_r[0];
        ul_log2n_r  <= log2n_r;
        rows_left_r <= groups;
        ul_cnt_r    <= '0;
      end else if (i_ul_pop) begin
        rows_left_r <= rows_left_r - 1'b1;
        if (rows_left_r == GROUP_W'(1)) begin
          res_held_r    <= 1'b0;
          unload_done_r <= 1'b1;
        end
      end
      if (ul_issue) begin
        ul_cnt_r <= ul_cnt_r + 1'b1;
      end
      ul_en_r     <= ul_issue;
      ul_first_r  <= ul_issue && (ul_cnt_r == '0);
      ul_last_r   <= ul_issue && (ul_cnt_r == ul_groups - 1'b1);
      ul_dv_r     <= ul_en_r;
      ul_dfirst_r <= ul_first_r;
      ul_dlast_r  <= ul_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ul_issue) begin
      ul_row_r  <= ul_rows[0];
      ul_bank_r <= ul_bol;
      ul_set_r  <= res_set_r;
    end
    ul_dbank_r <= ul_bank_r;
    ul_dset_r  <= ul_set_r;
    if (done_pend_r) begin
      ul_info_r.desc <= desc_r;
      ul_info_r.bexp <= bexp_r;
    end
  end

  assign o_ul_en         = ul_en_r;
  assign o_ul_set        = ul_set_r;
  assign o_ul_row        = ul_row_r;
  assign o_ul_push       = ul_dv_r;
  assign o_ul_push_first = ul_dfirst_r;
  assign o_ul_push_last  = ul_dlast_r;
  assign o_ul_data_set   = ul_dset_r;
  assign o_ul_data_bank  = ul_dbank_r;
  assign o_ul_info       = ul_info_r;

  // Status to the scheduler
  always_comb begin
    o_stat                  = '0;
    o_stat.accept           = o_disp_ready;
    o_stat.computing        = (state_r != ST_IDLE);
    o_stat.ch_compute       = desc_r.ch;
    o_stat.result_held      = res_held_r;
    o_stat.ch_result        = ul_info_r.desc.ch;
    o_stat.unload_rows_left = UL_ROWS_W'(rows_left_r);
    o_stat.s1_issued        = s1_issued_r;
    o_stat.frame_done       = frame_done_r;
    o_stat.unload_done      = unload_done_r;
  end

`ifndef SYNTHESIS
  // Accesses of each stage, for the permutation checks. They are reported by concurrent
  // assertions, whose reset is also in force in the first clock of a reset, when the state
  // can still be that of power-up.
  bit rd_seen[ENG_BANKS][ENG_ROWS];
  bit wr_seen[ENG_BANKS][ENG_ROWS];
  int rd_total;
  int wr_total;
  logic wr_last_r;
  logic wr_late_r;
  logic [ENG_BANKS-1:0] rd_twice;
  logic [ENG_BANKS-1:0] wr_twice;
  logic rd_count_bad;
  logic wr_count_bad;

  always_ff @(posedge i_clk) begin
    wr_last_r <= stage_end;
    wr_late_r <= (stage_r != 3'd1);
  end

  always_comb begin
    for (int bank = 0; bank < ENG_BANKS; bank++) begin
      rd_twice[bank] = rd_en_r && rd_seen[bank][rd_row_r[bank]];
      wr_twice[bank] = wr_en_r && wr_seen[bank][wr_row_r[bank]];
    end
    rd_count_bad = rd_en_r && rd_last_r && (rd_total + ENG_BANKS != (1 << log2n_r));
    wr_count_bad = wr_en_r && wr_last_r && (wr_total + ENG_BANKS != (1 << log2n_r));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_total <= 0;
      wr_total <= 0;
      for (int bank = 0; bank < ENG_BANKS; bank++) begin
        for (int row = 0; row < ENG_ROWS; row++) begin
          rd_seen[bank][row] <= 1'b0;
          wr_seen[bank][row] <= 1'b0;
        end
      end
    end else begin
      if (rd_en_r) begin
        for (int bank = 0; bank < ENG_BANKS; bank++) begin
          rd_seen[bank][rd_row_r[bank]] <= 1'b1;
        end
        if (rd_last_r) begin
          for (int bank = 0; bank < ENG_BANKS; bank++) begin
            for (int row = 0; row < ENG_ROWS; row++) begin
              rd_seen[bank][row] <= 1'b0;
            end
          end
          rd_total <= 0;
        end else begin
          rd_total <= rd_total + ENG_BANKS;
        end
      end
      if (wr_en_r) begin
        for (int bank = 0; bank < ENG_BANKS; bank++) begin
          wr_seen[bank][wr_row_r[bank]] <= 1'b1;
        end
        if (wr_last_r) begin
          for (int bank = 0; bank < ENG_BANKS; bank++) begin
            for (int row = 0; row < ENG_ROWS; row++) begin
              wr_seen[bank][row] <= 1'b0;
            end
          end
          wr_total <= 0;
        end else begin
          wr_total <= wr_total + ENG_BANKS;
        end
      end
    end
  end

  a_rd_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_twice == '0)
  else
    $error(
        "hth_fft_seq %0d: stage %0d reads a row twice in banks %b",
        ENG_ID,
        $sampled(
            stage_r
        ),
        $sampled(
            rd_twice
        )
    );
  a_rd_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rd_count_bad)
  else
    $error(
        "hth_fft_seq %0d: stage %0d read %0d words",
        ENG_ID,
        $sampled(
            stage_r
        ),
        $sampled(
            rd_total
        ) + ENG_BANKS
    );
  a_wr_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_twice == '0)
  else $error("hth_fft_seq %0d: stage writes a row twice in banks %b", ENG_ID, $sampled(wr_twice));
  a_wr_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !wr_count_bad)
  else $error("hth_fft_seq %0d: stage wrote %0d words", ENG_ID, $sampled(wr_total) + ENG_BANKS);

  function automatic bit inverse_pair(logic [ENG_BANKS-1:0][BANK_W-1:0] bank_of_lane,
                                      logic [ENG_BANKS-1:0][BANK_W-1:0] lane_of_bank);
    bit ok;
    ok = 1'b1;
    for (int lane = 0; lane < ENG_BANKS; lane++) begin
      if (lane_of_bank[bank_of_lane[lane]] != BANK_W'(lane)) ok = 1'b0;
    end
    return ok;
  endfunction

  function automatic bit one_row(logic [ENG_BANKS-1:0][ENG_ROW_W-1:0] rows);
    bit ok;
    ok = 1'b1;
    for (int bank = 1; bank < ENG_BANKS; bank++) begin
      if (rows[bank] != rows[0]) ok = 1'b0;
    end
    return ok;
  endfunction

  function automatic bit all_banks(logic [ENG_BANKS-1:0][BANK_W-1:0] map);
    logic [ENG_BANKS-1:0] hit;
    hit = '0;
    for (int i = 0; i < ENG_BANKS; i++) begin
      hit[map[i]] = 1'b1;
    end
    return &hit;
  endfunction

  // Eight different banks in every access group
  a_read_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_issue |-> rd_rank_ok && all_banks(
      rd_bol
  ))
  else $error("hth_fft_seq %0d: read group hits one bank twice", ENG_ID);

  a_write_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bf_out_valid |-> wr_rank_ok && all_banks(
      wr_lob
  ))
  else $error("hth_fft_seq %0d: write group hits one bank twice", ENG_ID);

  a_unload_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ul_issue |-> ul_rank_ok && all_banks(
      ul_bol
  ))
  else $error("hth_fft_seq %0d: unload row hits one bank twice", ENG_ID);

  // Lane and bank maps are inverse, and every base address lies inside the frame
  a_read_maps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_issue |-> inverse_pair(
      rd_bol, rd_lob
  ) && 32'(rd_addr) < (1 << log2n_r))
  else $error("hth_fft_seq %0d: read maps inconsistent", ENG_ID);

  a_write_maps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bf_out_valid |-> inverse_pair(
      wr_bol, wr_lob
  ) && 32'(wr_addr) < (1 << log2n_r))
  else $error("hth_fft_seq %0d: write maps inconsistent", ENG_ID);

  a_unload_maps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ul_issue |-> inverse_pair(
      ul_bol, ul_lob
  ) && one_row(
      ul_rows
  ) && 32'(ul_addr) < (1 << ul_log2n_r))
  else $error("hth_fft_seq %0d: unload maps inconsistent", ENG_ID);

  a_last_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_next |-> cfg_last == (cfg_stage == stages_r))
  else $error("hth_fft_seq %0d: last-stage decode differs from the stage count", ENG_ID);

  // Stages 2 to S never meet the previous result's unload
  a_stage2_interlock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rd_en_r || (wr_en_r && wr_late_r)) |-> !res_held_r)
  else $error("hth_fft_seq %0d: stage 2 or later runs while a result is held", ENG_ID);

  // The butterfly samples the shift while a group is in its multiply stages
  a_shift_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bf_shift_busy |=> $stable(shift_r))
  else $error("hth_fft_seq %0d: shift changed under a stage", ENG_ID);

  a_bound_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bf_shift_busy |-> !bound_pend_r)
  else $error("hth_fft_seq %0d: stage started before its shift was known", ENG_ID);

  a_bound_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bf_bound_valid && bound_pend_r |-> ((BOUND_W + 2)'(i_bf_bound) << 2) <= (BOUND_W + 2)'(DATA_MAX) << 3)
  else $error("hth_fft_seq %0d: bound %0d needs a shift above 3", ENG_ID, i_bf_bound);

  // Stream contract: N/8 consecutive beats, last on the final one
  a_stream_only_when_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_s1_valid |-> state_r == ST_STREAM)
  else $error("hth_fft_seq %0d: stage-1 beat outside the stream window", ENG_ID);

  a_stream_consecutive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_STREAM && beat_cnt_r != '0 |-> i_s1_valid)
  else $error("hth_fft_seq %0d: stage-1 stream stalled", ENG_ID);

  a_stream_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s1_valid |-> (i_s1_last == (beat_cnt_r == groups - 1'b1)))
  else $error("hth_fft_seq %0d: stage-1 last flag misplaced", ENG_ID);

  // Handshakes hold until taken
  a_s1_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s1_req_valid && !i_s1_req_ready |=> o_s1_req_valid && $stable(
      o_s1_req
  ))
  else $error("hth_fft_seq %0d: stage-1 request dropped before it was taken", ENG_ID);

  a_ul_info_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) res_held_r && !done_pend_r |=> $stable(
      ul_info_r
  ))
  else $error("hth_fft_seq %0d: unload info changed during the unload", ENG_ID);

  a_frame_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> i_disp_desc.cfg.log2n >= LOG2N_W'(LOG2N_MIN) && i_disp_desc.cfg.log2n <= LOG2N_W'(LOG2N_MAX))
  else $error("hth_fft_seq %0d: frame size 2^%0d not supported", ENG_ID, i_disp_desc.cfg.log2n);

  // Ready while idle, from the second cycle after reset on
  a_ready_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) disp_ready_r |-> state_r == ST_IDLE)
  else $error("hth_fft_seq %0d: ready while a frame is computing", ENG_ID);

  a_idle_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_IDLE && $past(
      i_rst_n
  ) |-> disp_ready_r)
  else $error("hth_fft_seq %0d: idle but not ready", ENG_ID);

  a_one_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_pend_r |-> !res_held_r)
  else $error("hth_fft_seq %0d: second result while one is held", ENG_ID);
`endif

endmodule
