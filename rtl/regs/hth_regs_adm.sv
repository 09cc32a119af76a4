// Admission engine

module hth_regs_adm
  import hth_pkg::*;
  import hth_regs_pkg::*;
#(
    parameter int unsigned ENGINE_LIMIT = ADMIT_LIMIT
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_start,
    input  adm_kind_e                                   i_kind,
    input  logic        [     CH_W-1:0]                 i_target,
    input  logic                                        i_target_shadow,
    input  resv_cfg_t                                   i_resv_new,
    input  logic        [   NUM_CH-1:0]                 i_counted,
    input  logic        [   NUM_CH-1:0]                 i_pending,
    input  shadow_cfg_t [   NUM_CH-1:0]                 i_committed,
    input  shadow_cfg_t [   NUM_CH-1:0]                 i_shadow,
    input  zoom_cfg_t   [   NUM_CH-1:0]                 i_zoom_committed,
    input  zoom_cfg_t   [   NUM_CH-1:0]                 i_zoom_shadow,
    input  logic        [   NUM_CH-1:0]                 i_hist_on,
    input  logic        [   NUM_CH-1:0]                 i_hist_pending_on,
    input  logic        [   NUM_CH-1:0]                 i_hist_busy,
    input  resv_cfg_t   [   NUM_CH-1:0]                 i_resv,
    input  logic        [   NUM_CH-1:0][    GCNT_W-1:0] i_fs_count,
    input  logic        [   NUM_CH-1:0]                 i_hold,
    input  shadow_cfg_t [   NUM_CH-1:0]                 i_old_cfg,
    input  logic        [   NUM_CH-1:0][   LOG2N_W-1:0] i_old_nmin,
    input  logic        [   NUM_CH-1:0][ADM_ZLAT_W-1:0] i_old_zoom_lat,
    output logic                                        o_busy,
    output logic                                        o_done,
    output logic                                        o_admit,
    output logic        [ADM_SUM_W-1:0]                 o_used,
    output logic        [ADM_SUM_W-1:0]                 o_beats
);

  localparam int unsigned N_W = LOG2N_MAX + 1;
  localparam int unsigned OTHERS_W = $clog2(ENGINE_LIMIT + 1);
  localparam int unsigned B_W = OTHERS_W + PERIOD_W - 15;
  localparam int unsigned OP_A_W = PERIOD_W;
  localparam int unsigned OP_B_W = B_W + 1;
  localparam int unsigned PROD_W = OP_A_W + OP_B_W;
  localparam int unsigned A_W = 29;
  localparam int unsigned A_LOW_W = 15;
  localparam int unsigned Q_W = 28;
  localparam int unsigned C_W = 18;
  localparam int unsigned CH_INTERVAL = 7;
  localparam int unsigned BOUND_PHASES = 10;
  localparam int unsigned SUM_PHASES = 5;
  localparam int unsigned STEP_W = 7;
  localparam int unsigned LATENCY_SLACK = 4000;
  localparam int unsigned QUEUE_PERIODS = 63;
  localparam int unsigned CHECK_CYCLES_MAX = 80;

  typedef enum logic [2:0] {
    ADM_IDLE = 3'd0,
    ADM_MIN = 3'd1,
    ADM_UMAX = 3'd5,
    ADM_UNLOAD = 3'd6,
    ADM_SUM = 3'd2,
    ADM_BOUND = 3'd3,
    ADM_END = 3'd4
  } adm_state_e;


  adm_state_e                                  state_r;
  adm_kind_e                                   kind_r;
  logic       [      NUM_CH-1:0]               shadow_forced_r;
  logic       [      NUM_CH-1:0]               shadow_pending_r;
  logic       [      NUM_CH-1:0]               opens_allowed_r;
  logic       [      NUM_CH-1:0]               resv_new_hit_r;
  resv_cfg_t                                   resv_new_r;
  logic       [      NUM_CH-1:0]               counted_r;
  logic                                        share;
  logic                                        share_r;
  logic       [      STEP_W-1:0]               step_r;
  logic       [             2:0]               phase_r;
  logic       [          CH_W:0]               chan_r;
  logic       [        CH_W-1:0]               sel_ch;
  logic       [        CH_W-1:0]               sel_ch_r;
  logic                                        sel_go;
  logic       [  SUM_PHASES-1:0]               sum_tok_r;
  logic       [BOUND_PHASES-1:0]               bound_tok_r;

  adm_ch_t    [      NUM_CH-1:0]               cand;
  logic       [      NUM_CH-1:0][ LOG2N_W-1:0] nmin_key;
  logic       [             3:0][ LOG2N_W-1:0] nmin_pair;
  logic       [             1:0][ LOG2N_W-1:0] nmin_quad;
  logic       [     LOG2N_W-1:0]               nmin;
  logic       [      NUM_CH-1:0][UNLOAD_W-1:0] ch_unload;
  logic       [      NUM_CH-1:0][UNLOAD_W-1:0] ch_unload_r;
  logic       [             3:0][UNLOAD_W-1:0] umax_pair;
  logic       [             1:0][UNLOAD_W-1:0] umax_quad;
  logic       [    UNLOAD_W-1:0]               umax_all;
  logic       [    UNLOAD_W-1:0]               nmin8_r;
  logic       [     LOG2N_W-1:0]               nmin_r;
  logic       [    UNLOAD_W-1:0]               umax_r;
  // The smallest N of the selected channel is used only in the first pass
  /* verilator lint_off UNUSEDSIGNAL */
  adm_ch_t                                     sel_r;
  /* verilator lint_on UNUSEDSIGNAL */
  adm_term_t                                   term_r;

  // Multipliers and their operands
  logic       [      OP_A_W-1:0]               op0_a_r;
  logic       [      OP_B_W-1:0]               op0_b_r;
  logic       [      OP_A_W-1:0]               op1_a_r;
  logic       [      OP_B_W-1:0]               op1_b_r;
  logic       [      PROD_W-1:0]               prod0_r;
  logic       [      PROD_W-1:0]               prod1_r;

  // Sums and their pipeline tags
  logic                                        ops_counted_r;
  logic                                        ops_reserved_r;
  logic       [        CH_W-1:0]               ops_chan_r;
  logic       [      COST_W-1:0]               ops_cost_r;
  logic       [      COST_W-1:0]               ops_busy_r;
  logic       [  ADM_BEAT_W-1:0]               ops_beats_r;
  logic                                        prod_counted_r;
  logic                                        prod_reserved_r;
  logic       [        CH_W-1:0]               prod_chan_r;
  logic       [      COST_W-1:0]               prod_cost_r;
  logic       [      COST_W-1:0]               prod_busy_r;
  logic       [  ADM_BEAT_W-1:0]               prod_beats_r;
  logic       [         A_W-1:0]               sum_a_r;
  logic       [         Q_W-1:0]               sum_q_r;
  logic       [         A_W-1:0]               sum_a_next;
  logic       [         C_W-1:0]               sum_c_r;
  logic       [      COST_W-1:0]               busy_max_r;
  logic       [        CH_W-1:0]               busy_max_ch_r;
  logic       [      COST_W-1:0]               busy_next_r;
  logic       [  ADM_BEAT_W-1:0]               beats_max_r;

  // Bounds of the channel in flight
  logic       [    OTHERS_W-1:0]               others;
  logic       [      COST_W-1:0]               blocking;
  logic       [         B_W-1:0]               bound_r;
  logic       [         B_W-1:0]               bound_base_r;
  logic       [         B_W-1:0]               ceil_term;
  logic       [        PROD_W:0]               rate_room_r;
  logic       [       B_W+1-1:0]               latency;
  logic       [       B_W+1-1:0]               latency_rest_r;
  logic       [       B_W+1-1:0]               latency_limit_r;
  logic       [            31:0]               queue_limit_r;
  logic       [  ADM_HLAT_W-1:0]               hist_lat_r;
  logic       [       B_W+1-1:0]               hold_time;
  logic                                        fail_rate_r;
  logic                                        fail_bound_r;
  logic                                        bound_resv_r;
  logic                                        refuse_r;
  logic                                        admit_r;
  logic                                        done_r;
  logic       [   ADM_SUM_W-1:0]               used_r;
  logic       [   ADM_SUM_W-1:0]               beats_r;

  // Admission view of one set
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic adm_set_t set_of(input shadow_cfg_t cfg,
                                      input logic [ADM_ZLAT_W-1:0] zoom_lat);
    adm_set_t set;
    set.log2n    = (cfg.log2n > LOG2N_W'(LOG2N_MAX)) ? LOG2N_W'(LOG2N_MAX) : cfg.log2n;
    set.out_raw  = cfg.out_raw;
    set.log2p    = (cfg.log2p > LOG2P_W'(LOG2P_MAX)) ? LOG2P_W'(LOG2P_MAX) : cfg.log2p;
    set.hop      = cfg.hop;
    set.arm      = cfg.arm;
    set.pre      = cfg.pre;
    set.zoom_lat = zoom_lat;
    return set;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Build the state under test from the live registers
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      shadow_cfg_t                  cfg;
      shadow_cfg_t                  old_cfg;
      resv_cfg_t                    resv;
      logic                         use_shadow;
      logic                         opens_old;
      logic        [   LOG2N_W-1:0] old_nmin;
      zoom_cfg_t                    zoom;
      logic        [ADM_ZLAT_W-1:0] old_zoom_lat;
      use_shadow = shadow_forced_r[ch] || (shadow_pending_r[ch] && i_pending[ch]);
      cfg = use_shadow ? i_shadow[ch] : i_committed[ch];
      zoom = use_shadow ? i_zoom_shadow[ch] : i_zoom_committed[ch];
      resv = resv_new_hit_r[ch] ? resv_new_r : i_resv[ch];
      // A pending set that admission checks counts beside the committed one, as it will once taken
      opens_old = use_shadow && opens_allowed_r[ch] &&
          (adm_change(i_shadow[ch], i_committed[ch]) ||
           zoom_adm_change(i_zoom_shadow[ch], i_zoom_committed[ch]));
      old_cfg = i_committed[ch];
      old_nmin = i_committed[ch].log2n;
      old_zoom_lat = zoom_latency_of(i_zoom_committed[ch]);
      if (i_hold[ch] && opens_old) begin
        old_cfg = set_envelope(i_old_cfg[ch], i_committed[ch]);
        old_nmin = (i_committed[ch].log2n < i_old_nmin[ch]) ? i_committed[ch].log2n :
            i_old_nmin[ch];
        old_zoom_lat = (i_old_zoom_lat[ch] > old_zoom_lat) ? i_old_zoom_lat[ch] : old_zoom_lat;
      end else if (i_hold[ch]) begin
        old_cfg = i_old_cfg[ch];
        old_nmin = i_old_nmin[ch];
        old_zoom_lat = i_old_zoom_lat[ch];
      end
      cand[ch].counted = counted_r[ch];
      cand[ch].cur = set_of(cfg, zoom_latency_of(zoom));
      cand[ch].has_old = counted_r[ch] && (i_hold[ch] || opens_old);
      cand[ch].old = set_of(old_cfg, old_zoom_lat);
      cand[ch].nmin_log = (cand[ch].has_old && old_nmin < cand[ch].cur.log2n) ? old_nmin :
          cand[ch].cur.log2n;
      cand[ch].frames = resv.frames;
      cand[ch].period = resv.period;
      cand[ch].fs_count = i_fs_count[ch];
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Find the smallest counted frame size through a tree of compares
  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      nmin_key[ch] = cand[ch].counted ? cand[ch].nmin_log : LOG2N_W'(LOG2N_MAX);
    end
    for (int unsigned k = 0; k < 4; k++) begin
      nmin_pair[k] = (nmin_key[2*k+1] < nmin_key[2*k]) ? nmin_key[2*k+1] : nmin_key[2*k];
    end
    for (int unsigned k = 0; k < 2; k++) begin
      nmin_quad[k] = (nmin_pair[2*k+1] < nmin_pair[2*k]) ? nmin_pair[2*k+1] : nmin_pair[2*k];
    end
    nmin = (nmin_quad[1] < nmin_quad[0]) ? nmin_quad[1] : nmin_quad[0];
  end

  // Look up each channel's larger unload of its two sets, which depends on the smallest N
  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      logic [UNLOAD_W-1:0] cur_unload;
      logic [UNLOAD_W-1:0] old_unload;
      cur_unload = charged_unload(cand[ch].cur.log2n, cand[ch].cur.out_raw, nmin_r, share_r);
      old_unload = cand[ch].has_old ?
          charged_unload(cand[ch].old.log2n, cand[ch].old.out_raw, nmin_r, share_r) : '0;
      ch_unload[ch] = !cand[ch].counted ? '0 : (old_unload > cur_unload) ? old_unload : cur_unload;
    end
  end

  // Take the largest unload of the mix through a tree of compares, a cycle later
  always_comb begin
    for (int unsigned k = 0; k < 4; k++) begin
      umax_pair[k] = (ch_unload_r[2*k+1] > ch_unload_r[2*k]) ? ch_unload_r[2*k+1] :
          ch_unload_r[2*k];
    end
    for (int unsigned k = 0; k < 2; k++) begin
      umax_quad[k] = (umax_pair[2*k+1] > umax_pair[2*k]) ? umax_pair[2*k+1] : umax_pair[2*k];
    end
    umax_all = (umax_quad[1] > umax_quad[0]) ? umax_quad[1] : umax_quad[0];
  end

  // Step the passes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= ADM_IDLE;
      step_r      <= '0;
      phase_r     <= '0;
      chan_r      <= '0;
      sum_tok_r   <= '0;
      bound_tok_r <= '0;
      done_r      <= 1'b0;
    end else begin
      done_r      <= 1'b0;
      sum_tok_r   <= {sum_tok_r[SUM_PHASES-2:0], 1'b0};
      bound_tok_r <= {bound_tok_r[BOUND_PHASES-2:0], 1'b0};
      case (state_r)
        ADM_IDLE: begin
          if (i_start) begin
            state_r <= ADM_MIN;
          end
        end
        ADM_MIN: state_r <= ADM_UNLOAD;
        ADM_UNLOAD: state_r <= ADM_UMAX;
        ADM_UMAX: begin
          state_r <= ADM_SUM;
          step_r  <= '0;
          phase_r <= '0;
          chan_r  <= '0;
        end
        ADM_SUM: begin
          step_r       <= step_r + STEP_W'(1);
          sum_tok_r[0] <= (step_r < STEP_W'(NUM_CH));
          if (step_r == STEP_W'(NUM_CH + SUM_PHASES - 1)) begin
            step_r  <= '0;
            state_r <= (kind_r == ADM_SUMS) ? ADM_END : ADM_BOUND;
          end
        end
        ADM_BOUND: begin
          step_r         <= step_r + STEP_W'(1);
          bound_tok_r[0] <= sel_go;
          if (phase_r == 3'(CH_INTERVAL - 1)) begin
            phase_r <= '0;
            chan_r  <= chan_r + 1'b1;
          end else begin
            phase_r <= phase_r + 3'd1;
          end
          if (step_r == STEP_W'(CH_INTERVAL * (NUM_CH - 1) + BOUND_PHASES)) begin
            state_r <= ADM_END;
          end
        end
        default: begin
          done_r  <= 1'b1;
          state_r <= ADM_IDLE;
        end
      endcase
    end
  end

  // Turn the histogram share on when a counted channel has a histogram in a set it may use, or
  // while any channel's last histogram record is still held
  always_comb begin
    share = |i_hist_busy;
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      logic counted;
      logic on;
      counted = i_counted[ch];
      on = i_hist_on[ch] || (i_pending[ch] && i_hist_pending_on[ch]);
      if (CH_W'(ch) == i_target) begin
        case (i_kind)
          ADM_ENABLE: begin
            counted = 1'b1;
            on = i_target_shadow ? i_hist_pending_on[ch] : i_hist_on[ch];
          end
          ADM_COMMIT: on = i_hist_on[ch] || i_hist_pending_on[ch];
          default: on = on;
        endcase
      end
      share = share || (counted && on);
    end
  end

  // Hold the request for the whole check
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kind_r     <= ADM_SUMS;
      resv_new_r <= '0;
      counted_r  <= '0;
      share_r    <= 1'b0;
    end else if (state_r == ADM_IDLE && i_start) begin
      kind_r     <= i_kind;
      resv_new_r <= i_resv_new;
      counted_r  <= i_counted;
      share_r    <= share;
      if (i_kind == ADM_ENABLE) begin
        counted_r[i_target] <= 1'b1;
      end
    end
  end

  // Decode the request per channel when it is taken, to keep the target compare off the live sets
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_forced_r  <= '0;
      shadow_pending_r <= '0;
      opens_allowed_r  <= '1;
      resv_new_hit_r   <= '0;
    end else if (state_r == ADM_IDLE && i_start) begin
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        logic is_target;
        is_target = (CH_W'(ch) == i_target);
        // Others take their pending set, which is in force from their next frame
        shadow_forced_r[ch] <= is_target &&
            (i_kind == ADM_COMMIT || (i_kind == ADM_ENABLE && i_target_shadow));
        shadow_pending_r[ch] <= (i_kind != ADM_SUMS) && (!is_target || i_kind == ADM_RESV);
        opens_allowed_r[ch] <= !(is_target && i_kind == ADM_ENABLE);
        resv_new_hit_r[ch] <= is_target && i_kind == ADM_RESV;
      end
    end
  end

  // Select one channel a cycle in the sums pass and one every seven in the bounds pass
  always_comb begin
    sel_go = 1'b0;
    sel_ch = '0;
    if (state_r == ADM_SUM && step_r < STEP_W'(NUM_CH)) begin
      sel_go = 1'b1;
      sel_ch = CH_W'(step_r);
    end else if (state_r == ADM_BOUND && chan_r < (CH_W + 1)'(NUM_CH)) begin
      sel_go = (phase_r == '0);
      sel_ch = chan_r[CH_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ADM_MIN) begin
      nmin8_r <= UNLOAD_W'((N_W'(1) << nmin) >> 3);
      nmin_r  <= nmin;
    end
    if (state_r == ADM_UNLOAD) begin
      ch_unload_r <= ch_unload;
    end
    if (state_r == ADM_UMAX) begin
      umax_r <= umax_all;
    end
    if (sel_go) begin
      sel_r    <= cand[sel_ch];
      sel_ch_r <= sel_ch;
    end
  end

  // Derive the terms of the selected channel from both of its sets
  hth_regs_adm_terms u_terms (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_load_set (sum_tok_r[0] || bound_tok_r[0]),
      .i_load_term(sum_tok_r[1] || bound_tok_r[1]),
      .i_sel      (sel_r),
      .i_sel_ch   (sel_ch_r),
      .i_nmin8    (nmin8_r),
      .i_umax     (umax_r),
      .i_nmin     (nmin_r),
      .i_share    (share_r),
      .o_term     (term_r)
  );

  // Load the multiplier operands
  always_comb begin
    others = (sum_a_r - A_W'(prod0_r) > A_W'({OTHERS_W{1'b1}})) ? '1 :
        OTHERS_W'(sum_a_r - A_W'(prod0_r));
  end

  always_ff @(posedge i_clk) begin
    if (sum_tok_r[2]) begin
      op0_a_r <= OP_A_W'(term_r.frames);
      op0_b_r <= OP_B_W'(term_r.cost);
      op1_a_r <= OP_A_W'(term_r.frames);
      op1_b_r <= OP_B_W'(term_r.beats);
    end
    if (bound_tok_r[2]) begin
      op0_a_r <= OP_A_W'(term_r.frames);
      op0_b_r <= OP_B_W'(term_r.cost);
      op1_a_r <= OP_A_W'(term_r.frames);
      op1_b_r <= OP_B_W'(term_r.period);
    end
    if (bound_tok_r[4]) begin
      op0_a_r <= term_r.period;
      op0_b_r <= OP_B_W'(others);
    end
    if (bound_tok_r[7]) begin
      op0_a_r <= OP_A_W'(term_r.hop);
      op0_b_r <= OP_B_W'(hold_time);
      op1_a_r <= term_r.period;
      op1_b_r <= term_r.slack[ADM_SLACK_W-1] ? '0 : OP_B_W'(term_r.slack);
    end
  end

  always_ff @(posedge i_clk) begin
    prod0_r <= op0_a_r * op0_b_r;
    prod1_r <= op1_a_r * op1_b_r;
  end

  // Carry the tags of the sums pass beside the products
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ops_counted_r   <= 1'b0;
      ops_reserved_r  <= 1'b0;
      prod_counted_r  <= 1'b0;
      prod_reserved_r <= 1'b0;
    end else begin
      ops_counted_r   <= sum_tok_r[2] && term_r.counted;
      ops_reserved_r  <= sum_tok_r[2] && term_r.reserved;
      prod_counted_r  <= ops_counted_r;
      prod_reserved_r <= ops_reserved_r;
    end
  end

  always_ff @(posedge i_clk) begin
    ops_chan_r   <= term_r.chan;
    ops_cost_r   <= term_r.cost;
    ops_busy_r   <= term_r.busy;
    ops_beats_r  <= term_r.beats;
    prod_chan_r  <= ops_chan_r;
    prod_cost_r  <= ops_cost_r;
    prod_busy_r  <= ops_busy_r;
    prod_beats_r <= ops_beats_r;
  end

  // Add the low half of A and the high half for both carries, then select
  always_comb begin
    logic [A_LOW_W:0] low;
    logic [A_W-A_LOW_W-1:0] high;
    logic [A_W-A_LOW_W-1:0] high_carry;
    low = (A_LOW_W + 1)'(sum_a_r[A_LOW_W-1:0]) + (A_LOW_W + 1)'(prod0_r[A_LOW_W-1:0]);
    high = sum_a_r[A_W-1:A_LOW_W] + prod0_r[A_W-1:A_LOW_W];
    // The low pair of ones adds the carry in without a second adder behind the first
    high_carry = (A_W - A_LOW_W)'(({sum_a_r[A_W-1:A_LOW_W], 1'b1} +
        {prod0_r[A_W-1:A_LOW_W], 1'b1}) >> 1);
    sum_a_next = {low[A_LOW_W] ? high_carry : high, low[A_LOW_W-1:0]};
  end

  // Add up the reserved work, the two longest engine holds and the largest record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_a_r       <= '0;
      sum_q_r       <= '0;
      sum_c_r       <= '0;
      busy_max_r    <= '0;
      busy_max_ch_r <= '0;
      busy_next_r   <= '0;
      beats_max_r   <= '0;
    end else if (state_r == ADM_MIN) begin
      sum_a_r       <= '0;
      sum_q_r       <= '0;
      sum_c_r       <= '0;
      busy_max_r    <= '0;
      busy_max_ch_r <= '0;
      busy_next_r   <= '0;
      beats_max_r   <= '0;
    end else if (sum_tok_r[4]) begin
      if (prod_reserved_r) begin
        sum_a_r <= sum_a_next;
        sum_q_r <= sum_q_r + Q_W'(prod1_r);
        sum_c_r <= sum_c_r + C_W'(prod_cost_r);
      end
      // A tie with the largest moves into the second place, so both places hold that value
      if (prod_counted_r && prod_busy_r > busy_max_r) begin
        busy_max_r    <= prod_busy_r;
        busy_max_ch_r <= prod_chan_r;
        busy_next_r   <= busy_max_r;
      end else if (prod_counted_r && prod_busy_r > busy_next_r) begin
        busy_next_r <= prod_busy_r;
      end
      if (prod_counted_r && prod_beats_r > beats_max_r) begin
        beats_max_r <= prod_beats_r;
      end
    end
  end

  // Service bound, latency and hold time of the channel in flight
  always_comb begin
    blocking  = (term_r.chan == busy_max_ch_r) ? busy_next_r : busy_max_r;
    ceil_term = B_W'((prod0_r + PROD_W'(WINDOW_CYCLES - 1)) >> 16);
    latency   = (B_W + 1)'(bound_r) + latency_rest_r;
    hold_time = (B_W + 1)'(bound_r) + (B_W + 1)'(term_r.hold_const);
  end

  // Add the histogram bursts' share of the latency, from the largest record and the channel's own
  always_ff @(posedge i_clk) begin
    if (bound_tok_r[3]) begin
      hist_lat_r <= ADM_HLAT_W'(hist_latency_of(share_r, beats_max_r, term_r.beats));
    end
  end

  // Add the bound's terms a cycle before the round-up of the product is ready
  always_ff @(posedge i_clk) begin
    if (bound_tok_r[5]) begin
      bound_base_r <= B_W'(term_r.own_wait) + B_W'(blocking) + B_W'(sum_c_r) - B_W'(term_r.cost);
    end
    if (bound_tok_r[6]) begin
      bound_r <= bound_base_r + ceil_term;
    end
  end

  // Form the other sides of the rate and bound rules while the bound is added
  always_ff @(posedge i_clk) begin
    if (bound_tok_r[6]) begin
      rate_room_r     <= (PROD_W + 1)'(prod1_r) - (PROD_W + 1)'(WINDOW_CYCLES) -
          (PROD_W + 1)'(term_r.period);
      latency_rest_r  <= (B_W + 1)'(term_r.lat_const) + (B_W + 1)'(hist_lat_r) +
          (B_W + 1)'(3) * (B_W + 1)'(beats_max_r);
      latency_limit_r <= (B_W + 1)'(2 * term_r.period) + (B_W + 1)'(LATENCY_SLACK);
      queue_limit_r <= QUEUE_PERIODS * 32'(term_r.period);
    end
  end

  // Decide the channel and gather the refusals
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_rate_r  <= 1'b0;
      fail_bound_r <= 1'b0;
      bound_resv_r <= 1'b0;
      refuse_r     <= 1'b0;
    end else begin
      if (state_r == ADM_MIN) begin
        refuse_r <= 1'b0;
      end
      // R P still sits in the second product, so (R - 1) P >= 65536 + B is R P - 65536 - P >= B
      if (bound_tok_r[7]) begin
        fail_rate_r <= (term_r.period == '0) || rate_room_r[PROD_W] ||
            (rate_room_r[PROD_W-1:0] < PROD_W'(bound_r));
        bound_resv_r <= term_r.reserved;
        fail_bound_r <= (latency > latency_limit_r) || (32'(bound_r) > queue_limit_r) ||
            term_r.slack[ADM_SLACK_W-1];
      end
      if (bound_tok_r[BOUND_PHASES-1] && bound_resv_r) begin
        if (fail_rate_r || fail_bound_r || (prod0_r > prod1_r)) begin
          refuse_r <= 1'b1;
        end
      end
    end
  end

  // Report the decision and the sums
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      admit_r <= 1'b0;
      used_r  <= '0;
      beats_r <= '0;
    end else if (state_r == ADM_END) begin
      admit_r <= !refuse_r && (sum_a_r <= A_W'(ENGINE_LIMIT)) && (sum_q_r <= Q_W'(BEATS_LIMIT));
      used_r  <= (sum_a_r > A_W'({ADM_SUM_W{1'b1}})) ? '1 : ADM_SUM_W'(sum_a_r);
      beats_r <= (sum_q_r > Q_W'({ADM_SUM_W{1'b1}})) ? '1 : ADM_SUM_W'(sum_q_r);
    end
  end

  assign o_busy  = (state_r != ADM_IDLE);
  assign o_done  = done_r;
  assign o_admit = admit_r;
  assign o_used  = used_r;
  assign o_beats = beats_r;

`ifndef SYNTHESIS
  initial begin
    if (NUM_CH != 8) $error("hth_regs_adm: the unload compare tree is built for eight channels");
  end

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ADM_IDLE)
  else $error("hth_regs_adm: start while a check runs");
  a_check_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> ##[1:CHECK_CYCLES_MAX] o_done)
  else $error("hth_regs_adm: check did not finish within %0d cycles", CHECK_CYCLES_MAX);
  a_rate_product :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bound_tok_r[7] |-> prod1_r == PROD_W'(term_r.frames) * PROD_W'(term_r.period))
  else $error("hth_regs_adm: rate check without R P in the second product");
  a_busy_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_next_r <= busy_max_r)
  else $error("hth_regs_adm: second longest engine hold above the longest");
  a_two_channels_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(bound_tok_r) <= 2)
  else $error("hth_regs_adm: more than two channels in the bounds pipeline");

  // Every sum must fit its field
  logic [63:0] bound_wide;
  logic [63:0] sum_a_wide;
  logic [63:0] sum_q_wide;
  logic [63:0] sum_c_wide;

  always_comb begin
    bound_wide = 64'(term_r.own_wait) + 64'(blocking) + 64'(sum_c_r) + 64'(ceil_term);
    sum_a_wide = 64'(sum_a_r) + 64'(prod0_r);
    sum_q_wide = 64'(sum_q_r) + 64'(prod1_r);
    sum_c_wide = 64'(sum_c_r) + 64'(prod_cost_r);
  end

  a_sums_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sum_tok_r[4] && prod_reserved_r |->
        sum_a_wide < (64'd1 << A_W) && sum_q_wide < (64'd1 << Q_W) && sum_c_wide < (64'd1 << C_W))
  else $error("hth_regs_adm: a reserved sum left its field");
  a_hist_latency_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bound_tok_r[3] |-> hist_latency_of(
      share_r, beats_max_r, term_r.beats
  ) < (1 << ADM_HLAT_W))
  else $error("hth_regs_adm: histogram latency term too wide");
  a_bound_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bound_tok_r[6] |-> bound_wide < (64'd1 << B_W))
  else $error("hth_regs_adm: service bound too wide");

  // Terms formed a cycle early must equal those formed where they are used
  a_bound_base_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bound_tok_r[6] |-> bound_base_r == B_W'(term_r.own_wait) + B_W'(blocking) + B_W'(sum_c_r) -
        B_W'(term_r.cost))
  else $error("hth_regs_adm: bound terms changed between their add and the round-up");
  a_rules_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bound_tok_r[7] |->
        rate_room_r == (PROD_W + 1)'(prod1_r) - (PROD_W + 1)'(WINDOW_CYCLES) -
            (PROD_W + 1)'(term_r.period) &&
        latency_rest_r == (B_W + 1)'(term_r.lat_const) + (B_W + 1)'(hist_lat_r) +
            (B_W + 1)'(3) * (B_W + 1)'(beats_max_r) &&
        latency_limit_r == (B_W + 1)'(2 * term_r.period) + (B_W + 1)'(LATENCY_SLACK) &&
        queue_limit_r == QUEUE_PERIODS * 32'(term_r.period))
  else $error("hth_regs_adm: rate or bound rule terms changed before the rules");
`endif

endmodule
