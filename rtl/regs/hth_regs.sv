// Configuration and status registers

module hth_regs
  import hth_pkg::*;
(
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_psel,
    input  logic                                         i_penable,
    input  logic                                         i_pwrite,
    // Address bits 1:0 and the protection type are ignored by the specification
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [APB_ADDR_W-1:0]                 i_paddr,
    input  logic        [APB_DATA_W-1:0]                 i_pwdata,
    input  logic        [           3:0]                 i_pstrb,
    input  logic        [           2:0]                 i_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                         o_pready,
    output logic        [APB_DATA_W-1:0]                 o_prdata,
    output logic                                         o_pslverr,
    output logic        [    NUM_CH-1:0]                 o_enable,
    output static_cfg_t [    NUM_CH-1:0]                 o_static_cfg,
    output shadow_cfg_t [    NUM_CH-1:0]                 o_shadow_cfg,
    output shadow_cfg_t [    NUM_CH-1:0]                 o_committed_cfg,
    output resv_cfg_t   [    NUM_CH-1:0]                 o_resv_cfg,
    output logic        [    NUM_CH-1:0]                 o_commit_req,
    input  logic        [    NUM_CH-1:0]                 i_commit_ack,
    output logic        [    NUM_CH-1:0]                 o_restart_req,
    output logic        [    NUM_CH-1:0]                 o_ch_reset,
    output logic        [    NUM_CH-1:0]                 o_rearm,
    input  logic        [    NUM_CH-1:0]                 i_fired,
    output logic        [    NUM_CH-1:0][RING_IDX_W-1:0] o_cons_idx,
    input  logic        [    NUM_CH-1:0][RING_IDX_W-1:0] i_prod_idx,
    output logic                                         o_coef_wr_valid,
    input  logic                                         i_coef_wr_ready,
    output coef_wr_t                                     o_coef_wr,
    output logic                                         o_mask_wr_valid,
    input  logic                                         i_mask_wr_ready,
    output mask_wr_t                                     o_mask_wr,
    input  ch_evt_t     [    NUM_CH-1:0]                 i_intake_evt,
    input  ch_evt_t     [    NUM_CH-1:0]                 i_sched_evt,
    input  ch_evt_t     [    NUM_CH-1:0]                 i_trig_evt,
    input  ch_evt_t     [    NUM_CH-1:0]                 i_dma_evt,
    input  ch_evt_t     [    NUM_CH-1:0]                 i_fstore_evt,
    input  logic        [    NUM_CH-1:0]                 i_ch_busy,
    input  logic        [    NUM_CH-1:0]                 i_cap_active,
    output logic                                         o_irq
);

  localparam int unsigned EVT_W = 11;
  localparam int unsigned RING_END_W = AXI_ADDR_W + 6;
  localparam int unsigned NUM_CNT = 10;
  localparam int unsigned EV_CFG_ERR = 6;
  localparam int unsigned QUIET_CYCLES = 8;
  localparam int unsigned QUIET_W = 4;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4852_5441;
  localparam logic [APB_DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;

  // Channel register offsets
  localparam logic [7:0] OFF_CTRL = 8'h00;
  localparam logic [7:0] OFF_STATUS = 8'h04;
  localparam logic [7:0] OFF_EVENTS = 8'h08;
  localparam logic [7:0] OFF_IRQ_EN = 8'h0C;
  localparam logic [7:0] OFF_FS_PART = 8'h10;
  localparam logic [7:0] OFF_TR_PART = 8'h14;
  localparam logic [7:0] OFF_RING_BASE = 8'h18;
  localparam logic [7:0] OFF_RING_CFG = 8'h1C;
  localparam logic [7:0] OFF_CAP_BASE = 8'h20;
  localparam logic [7:0] OFF_CAP_SIZE = 8'h24;
  localparam logic [7:0] OFF_RESERVE = 8'h28;
  localparam logic [7:0] OFF_PERIOD = 8'h2C;
  localparam logic [7:0] OFF_QUANTUM = 8'h30;
  localparam logic [7:0] OFF_SHADOW = 8'h40;
  localparam logic [7:0] OFF_COMMITTED = 8'h80;
  localparam logic [7:0] OFF_COUNTERS = 8'hC0;
  localparam logic [7:0] OFF_PROD_IDX = 8'hE0;
  localparam logic [7:0] OFF_CONS_IDX = 8'hE4;
  localparam logic [7:0] OFF_CAPTURES = 8'hE8;
  localparam logic [7:0] OFF_CAP_SKIPS = 8'hEC;

  // Global register offsets
  localparam logic [7:0] OFF_ID = 8'h00;
  localparam logic [7:0] OFF_VERSION = 8'h04;
  localparam logic [7:0] OFF_CH_STATE = 8'h08;
  localparam logic [7:0] OFF_IRQ_STATUS = 8'h0C;
  localparam logic [7:0] OFF_ADM_USED = 8'h10;
  localparam logic [7:0] OFF_ADM_LIMIT = 8'h14;
  localparam logic [7:0] OFF_ADM_BEATS = 8'h18;
  localparam logic [7:0] OFF_COST = 8'h20;

  typedef enum logic [2:0] {
    ACC_IDLE  = 3'd0,
    ACC_MUX   = 3'd1,
    ACC_CHECK = 3'd2,
    ACC_EXEC  = 3'd3,
    ACC_TABLE = 3'd4,
    ACC_DONE  = 3'd5
  } acc_state_e;

  typedef enum logic [2:0] {
    REGION_NONE    = 3'd0,
    REGION_GLOBAL  = 3'd1,
    REGION_CHANNEL = 3'd2,
    REGION_TABLE   = 3'd3,
    REGION_MASK    = 3'd4
  } region_e;

  // Pack the shadowed fields into their register words
  function automatic logic [APB_DATA_W-1:0] shadow_word(input shadow_cfg_t cfg,
                                                        input logic [2:0] idx);
    logic [APB_DATA_W-1:0] word;
    word = '0;
    case (idx)
      3'd0: begin
        word[3:0]   = cfg.log2n;
        word[4]     = cfg.out_raw;
        word[9:8]   = cfg.win_table;
        word[21:16] = cfg.win_base;
      end
      3'd1: word[12:0] = cfg.hop;
      3'd2: begin
        word[3:0]   = cfg.log2p;
        word[5:4]   = cfg.det_mode;
        word[10:8]  = cfg.trace_mode;
        word[15:12] = cfg.avg_shift;
      end
      3'd3: word[0] = cfg.arm;
      3'd4: word[14:0] = cfg.pre;
      3'd5: word[15:0] = cfg.post;
      default: word = '0;
    endcase
    return word;
  endfunction

  // Unpack one shadowed register word into the set
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic shadow_cfg_t shadow_merge(input shadow_cfg_t cfg, input logic [2:0] idx,
                                               input logic [APB_DATA_W-1:0] word);
    shadow_cfg_t result;
    result = cfg;
    case (idx)
      3'd0: begin
        result.log2n     = word[3:0];
        result.out_raw   = word[4];
        result.win_table = word[9:8];
        result.win_base  = word[21:16];
      end
      3'd1:    result.hop = word[12:0];
      3'd2: begin
        result.log2p      = word[3:0];
        result.det_mode   = det_mode_e'(word[5:4]);
        result.trace_mode = trace_mode_e'(word[10:8]);
        result.avg_shift  = word[15:12];
      end
      3'd3:    result.arm = word[0];
      3'd4:    result.pre = word[14:0];
      3'd5:    result.post = word[15:0];
      default: result = cfg;
    endcase
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Pack the static and reservation fields into their register words
  function automatic logic [APB_DATA_W-1:0] static_word(
      input static_cfg_t cfg, input resv_cfg_t resv, input logic [7:0] offset);
    logic [APB_DATA_W-1:0] word;
    word = '0;
    case (offset)
      OFF_FS_PART: begin
        word[5:0]  = cfg.fs_base;
        word[14:8] = cfg.fs_count;
      end
      OFF_TR_PART: begin
        word[12:0]  = cfg.tr_base;
        word[29:16] = cfg.tr_size;
      end
      OFF_RING_BASE: word = cfg.ring_base;
      OFF_RING_CFG: begin
        word[4:0]   = cfg.slot_log2;
        word[31:16] = cfg.slot_count;
      end
      OFF_CAP_BASE: word = cfg.cap_base;
      OFF_CAP_SIZE: word = cfg.cap_size;
      OFF_RESERVE: word[10:0] = resv.frames;
      OFF_PERIOD: word[19:0] = resv.period;
      OFF_QUANTUM: word[15:0] = resv.quantum;
      default: word = '0;
    endcase
    return word;
  endfunction

  // Charged engine cost of a trace frame and of a raw frame
  function automatic logic [APB_DATA_W-1:0] cost_word(input logic [LOG2N_W-1:0] log2n);
    logic [APB_DATA_W-1:0] word;
    logic [    COST_W-1:0] trace_cost;
    trace_cost  = cost_of(log2n);
    word        = '0;
    word[12:0]  = trace_cost;
    word[28:16] = trace_cost + COST_W'((3 << log2n) >> 3);
    return word;
  endfunction

  // Configuration registers
  logic        [    NUM_CH-1:0]                                 enable_r;
  logic        [    NUM_CH-1:0]                                 pending_r;
  logic        [    NUM_CH-1:0]                                 draining_r;
  logic        [    NUM_CH-1:0][   QUIET_W-1:0]                 quiet_r;
  logic        [    NUM_CH-1:0]                                 drain_end;
  logic        [    NUM_CH-1:0][     EVT_W-1:0]                 irq_en_r;
  static_cfg_t [    NUM_CH-1:0]                                 static_r;
  resv_cfg_t   [    NUM_CH-1:0]                                 resv_r;
  shadow_cfg_t [    NUM_CH-1:0]                                 shadow_r;
  shadow_cfg_t [    NUM_CH-1:0]                                 committed_r;
  logic        [    NUM_CH-1:0][RING_IDX_W-1:0]                 cons_r;
  logic        [    NUM_CH-1:0]                                 restart_r;
  logic        [    NUM_CH-1:0]                                 ch_reset_r;
  logic        [    NUM_CH-1:0]                                 rearm_r;
  logic                                                         irq_r;

  // Events and counters
  logic        [    NUM_CH-1:0][     EVT_W-1:0]                 events;
  logic        [    NUM_CH-1:0][   NUM_CNT-1:0][APB_DATA_W-1:0] counters;
  logic        [    NUM_CH-1:0][     EVT_W-1:0]                 local_set;
  logic        [    NUM_CH-1:0][     EVT_W-1:0]                 clear_evt;
  logic        [    NUM_CH-1:0]                                 clear_cnt;
  logic        [    NUM_CH-1:0]                                 irq_status;

  // Access in progress
  acc_state_e                                                   state_r;
  logic                                                         write_r;
  logic        [APB_ADDR_W-1:2]                                 addr_r;
  logic        [APB_DATA_W-1:0]                                 wdata_r;
  logic        [           3:0]                                 strb_r;
  logic        [APB_DATA_W-1:0]                                 bytemask;
  logic        [           1:0]                                 entry_en;
  region_e                                                      region;
  logic        [      CH_W-1:0]                                 acc_ch;
  logic        [           7:0]                                 acc_off;
  logic                                                         pready_r;
  logic        [APB_DATA_W-1:0]                                 prdata_r;
  logic                                                         pslverr_r;
  logic                                                         coef_valid_r;
  logic                                                         mask_valid_r;

  // Check pipeline
  static_cfg_t                                                  chk_static_r;
  shadow_cfg_t                                                  chk_cfg_r;
  logic                                                         chk_free_r;
  logic        [RING_END_W-1:0]                                 chk_ring_span_r;
  logic        [    NUM_CH-1:0]                                 chk_coef_busy_r;
  logic                                                         cfg_ok;
  logic                                                         fit_ok;
  logic                                                         static_ok;
  logic                                                         cfg_ok_r;
  logic                                                         fit_ok_r;
  logic                                                         static_ok_r;

  // Decode the latched address
  always_comb begin
    region  = REGION_NONE;
    acc_ch  = addr_r[8+:CH_W];
    acc_off = {addr_r[7:2], 2'b00};
    case (addr_r[15:12])
      4'h0: region = (addr_r[11:8] == 4'h0) ? REGION_GLOBAL : REGION_NONE;
      4'h1: region = (addr_r[11] == 1'b0) ? REGION_CHANNEL : REGION_NONE;
      4'h4, 4'h5, 4'h6, 4'h7: region = REGION_TABLE;
      4'h8, 4'h9, 4'hA, 4'hB: region = REGION_MASK;
      default: region = REGION_NONE;
    endcase
    for (int unsigned b = 0; b < 4; b++) begin
      bytemask[8*b+:8] = {8{strb_r[b]}};
    end
    entry_en = {strb_r[3] && strb_r[2], strb_r[1] && strb_r[0]};
  end

  // Step an access through decode, checks and execution
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ACC_IDLE;
      pready_r     <= 1'b0;
      coef_valid_r <= 1'b0;
      mask_valid_r <= 1'b0;
      write_r      <= 1'b0;
      addr_r       <= '0;
      wdata_r      <= '0;
      strb_r       <= '0;
    end else begin
      pready_r <= 1'b0;
      case (state_r)
        ACC_IDLE: begin
          if (i_psel && i_penable) begin
            state_r <= ACC_MUX;
            write_r <= i_pwrite;
            addr_r  <= i_paddr[APB_ADDR_W-1:2];
            wdata_r <= i_pwdata;
            strb_r  <= i_pwrite ? i_pstrb : 4'h0;
          end
        end
        ACC_MUX:   state_r <= ACC_CHECK;
        ACC_CHECK: state_r <= ACC_EXEC;
        ACC_EXEC: begin
          if (write_r && entry_en != '0 && region == REGION_TABLE && chk_coef_busy_r == '0) begin
            coef_valid_r <= 1'b1;
            state_r      <= ACC_TABLE;
          end else if (write_r && entry_en != '0 && region == REGION_MASK) begin
            mask_valid_r <= 1'b1;
            state_r      <= ACC_TABLE;
          end else begin
            pready_r <= 1'b1;
            state_r  <= ACC_DONE;
          end
        end
        ACC_TABLE: begin
          if ((coef_valid_r && i_coef_wr_ready) || (mask_valid_r && i_mask_wr_ready)) begin
            coef_valid_r <= 1'b0;
            mask_valid_r <= 1'b0;
            pready_r     <= 1'b1;
            state_r      <= ACC_DONE;
          end
        end
        default:   state_r <= ACC_IDLE;
      endcase
    end
  end

  // Gather the addressed channel's fields and the coefficient users
  always_ff @(posedge i_clk) begin
    if (state_r == ACC_MUX) begin
      chk_static_r <= static_r[acc_ch];
      // Shift the ring size here so that the check stage only adds and compares
      chk_ring_span_r <= RING_END_W'(static_r[acc_ch].slot_count) << static_r[acc_ch].slot_log2;
      // Check the committed set for a plain enable, the shadow set otherwise
      if ((acc_off == OFF_CTRL) && strb_r[0] && wdata_r[0] && !wdata_r[1] && !enable_r[acc_ch]) begin
        chk_cfg_r <= committed_r[acc_ch];
      end else begin
        chk_cfg_r <= shadow_r[acc_ch];
      end
      chk_free_r <= 1'b1;
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        logic [GCNT_W:0] fs_lo_a;
        logic [GCNT_W:0] fs_hi_a;
        logic [GCNT_W:0] fs_lo_b;
        logic [GCNT_W:0] fs_hi_b;
        logic [TPSZ_W:0] tr_lo_a;
        logic [TPSZ_W:0] tr_hi_a;
        logic [TPSZ_W:0] tr_lo_b;
        logic [TPSZ_W:0] tr_hi_b;
        fs_lo_a = (GCNT_W + 1)'(static_r[acc_ch].fs_base);
        fs_hi_a = fs_lo_a + (GCNT_W + 1)'(static_r[acc_ch].fs_count);
        fs_lo_b = (GCNT_W + 1)'(static_r[ch].fs_base);
        fs_hi_b = fs_lo_b + (GCNT_W + 1)'(static_r[ch].fs_count);
        tr_lo_a = (TPSZ_W + 1)'(static_r[acc_ch].tr_base);
        tr_hi_a = tr_lo_a + (TPSZ_W + 1)'(static_r[acc_ch].tr_size);
        tr_lo_b = (TPSZ_W + 1)'(static_r[ch].tr_base);
        tr_hi_b = tr_lo_b + (TPSZ_W + 1)'(static_r[ch].tr_size);
        if (32'(acc_ch) != ch && (enable_r[ch] || draining_r[ch]) &&
            (((fs_lo_a < fs_hi_b) && (fs_lo_b < fs_hi_a)) ||
             ((tr_lo_a < tr_hi_b) && (tr_lo_b < tr_hi_a)))) begin
          chk_free_r <= 1'b0;
        end
      end
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        chk_coef_busy_r[ch] <= (enable_r[ch] || draining_r[ch]) &&
            (window_uses(committed_r[ch], addr_r[13:12], addr_r[11:2], entry_en) ||
             (pending_r[ch] && window_uses(shadow_r[ch], addr_r[13:12], addr_r[11:2], entry_en)));
      end
    end
  end

  // Whether a set's half-window covers an enabled entry of a coefficient pair
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic window_uses(input shadow_cfg_t cfg, input logic [1:0] table_sel,
                                       input logic [WIN_IDX_W-2:0] pair, input logic [1:0] enable);
    logic [12:0] lo;
    logic [12:0] hi;
    logic [12:0] first;
    logic        uses_low;
    logic        uses_high;
    lo        = 13'(WIN_BASE_UNIT) * 13'(cfg.win_base);
    hi        = lo + ((cfg.log2n <= 4'(LOG2N_MAX)) ? (13'd1 << (cfg.log2n - 4'd1)) : 13'd0);
    first     = {2'b00, pair, 1'b0};
    uses_low  = enable[0] && (first >= lo) && (first < hi);
    uses_high = enable[1] && (first + 13'd1 >= lo) && (first + 13'd1 < hi);
    return (cfg.win_table == table_sel) && (uses_low || uses_high);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  hth_regs_check #(
      .RING_END_W(RING_END_W)
  ) u_check (
      .i_static   (chk_static_r),
      .i_cfg      (chk_cfg_r),
      .i_ring_span(chk_ring_span_r),
      .o_cfg_ok   (cfg_ok),
      .o_fit_ok   (fit_ok),
      .o_static_ok(static_ok)
  );

  always_ff @(posedge i_clk) begin
    if (state_r == ACC_CHECK) begin
      cfg_ok_r    <= cfg_ok;
      fit_ok_r    <= fit_ok;
      static_ok_r <= static_ok && chk_free_r;
    end
  end

  // Execute the access on the channel registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r   <= '0;
      pending_r  <= '0;
      draining_r <= '0;
      irq_en_r   <= '0;
      static_r   <= '0;
      resv_r     <= '0;
      cons_r     <= '0;
      restart_r  <= '0;
      ch_reset_r <= '0;
      rearm_r    <= '0;
      local_set  <= '0;
      clear_evt  <= '0;
      clear_cnt  <= '0;
      pslverr_r  <= 1'b0;
      prdata_r   <= '0;
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        shadow_r[ch]    <= shadow_reset();
        committed_r[ch] <= shadow_reset();
      end
    end else begin
      restart_r  <= '0;
      ch_reset_r <= '0;
      rearm_r    <= '0;
      local_set  <= '0;
      clear_evt  <= '0;
      clear_cnt  <= '0;

      // End draining once the channel has been quiet long enough
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        if (drain_end[ch]) begin
          draining_r[ch] <= 1'b0;
        end
      end

      // Take a commit at the intake's frame start
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        if (pending_r[ch] && enable_r[ch] && i_commit_ack[ch]) begin
          committed_r[ch] <= shadow_r[ch];
          pending_r[ch]   <= 1'b0;
          rearm_r[ch]     <= 1'b1;
        end
      end

      if (state_r == ACC_EXEC) begin
        pslverr_r <= 1'b0;
        prdata_r  <= read_word();
        case (region)
          REGION_NONE: begin
            pslverr_r <= 1'b1;
            prdata_r  <= '0;
          end
          REGION_GLOBAL: begin
            if (!global_mapped(acc_off)) begin
              pslverr_r <= 1'b1;
              prdata_r  <= '0;
            end
          end
          REGION_TABLE: begin
            prdata_r <= '0;
            if (write_r && chk_coef_busy_r != '0) begin
              pslverr_r <= 1'b1;
              for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
                local_set[ch][EV_CFG_ERR] <= chk_coef_busy_r[ch];
              end
            end
          end
          REGION_MASK: prdata_r <= '0;
          default: begin
            if (!channel_mapped(acc_off)) begin
              pslverr_r <= 1'b1;
              prdata_r  <= '0;
            end else if (write_r) begin
              channel_write();
            end
          end
        endcase
      end
    end
  end

  function automatic shadow_cfg_t shadow_reset();
    shadow_cfg_t cfg;
    cfg       = '0;
    cfg.log2n = 4'(LOG2N_MIN);
    cfg.hop   = HOP_W'(64);
    cfg.log2p = 4'(LOG2P_MIN);
    return cfg;
  endfunction

  function automatic logic global_mapped(input logic [7:0] offset);
    return (offset <= OFF_ADM_BEATS) ||
        ((offset >= OFF_COST) && (offset <= OFF_COST + 8'(4 * (LOG2N_MAX - LOG2N_MIN))));
  endfunction

  function automatic logic channel_mapped(input logic [7:0] offset);
    return (offset <= OFF_QUANTUM) || ((offset >= OFF_SHADOW) && (offset <= OFF_SHADOW + 8'h14)) ||
        ((offset >= OFF_COMMITTED) && (offset <= OFF_COMMITTED + 8'h14)) ||
        ((offset >= OFF_COUNTERS) && (offset <= OFF_CAP_SKIPS));
  endfunction

  // Counters sit at 0xC0 to 0xDC and, after the ring indices, at 0xE8 and 0xEC
  function automatic logic [3:0] counter_index(input logic [7:0] offset);
    return (offset >= OFF_CAPTURES) ? (4'd8 + 4'(offset[2])) : 4'(offset[4:2]);
  endfunction

  // Read any mapped register of the latched address
  function automatic logic [APB_DATA_W-1:0] read_word();
    logic [APB_DATA_W-1:0] word;
    word = '0;
    if (region == REGION_GLOBAL) begin
      case (acc_off)
        OFF_ID:         word = ID_VALUE;
        OFF_VERSION:    word = VERSION_VALUE;
        OFF_CH_STATE:   word[2*NUM_CH-1:0] = {draining_r, enable_r};
        OFF_IRQ_STATUS: word[NUM_CH-1:0] = irq_status;
        OFF_ADM_USED:   word = '0;
        OFF_ADM_LIMIT:  word = APB_DATA_W'(ADMIT_LIMIT);
        OFF_ADM_BEATS:  word = '0;
        default: begin
          if (acc_off >= OFF_COST) begin
            word = cost_word(LOG2N_W'(acc_off[7:2] - OFF_COST[7:2]) + LOG2N_W'(LOG2N_MIN));
          end
        end
      endcase
    end else if (region == REGION_CHANNEL) begin
      case (acc_off)
        OFF_CTRL: begin
          word[0] = enable_r[acc_ch];
          word[1] = pending_r[acc_ch];
        end
        OFF_STATUS: begin
          word[0] = enable_r[acc_ch];
          word[1] = draining_r[acc_ch];
          word[2] = pending_r[acc_ch];
          word[3] = enable_r[acc_ch] && committed_r[acc_ch].arm && !i_fired[acc_ch];
          word[4] = i_fired[acc_ch];
          word[5] = i_cap_active[acc_ch];
        end
        OFF_EVENTS:   word[EVT_W-1:0] = events[acc_ch];
        OFF_IRQ_EN:   word[EVT_W-1:0] = irq_en_r[acc_ch];
        OFF_PROD_IDX: word[RING_IDX_W-1:0] = i_prod_idx[acc_ch];
        OFF_CONS_IDX: word[RING_IDX_W-1:0] = cons_r[acc_ch];
        default: begin
          if (acc_off >= OFF_COUNTERS) begin
            word = counters[acc_ch][counter_index(acc_off)];
          end else if (acc_off >= OFF_COMMITTED) begin
            word = shadow_word(committed_r[acc_ch], acc_off[4:2]);
          end else if (acc_off >= OFF_SHADOW) begin
            word = shadow_word(shadow_r[acc_ch], acc_off[4:2]);
          end else begin
            word = static_word(static_r[acc_ch], resv_r[acc_ch], acc_off);
          end
        end
      endcase
    end
    return word;
  endfunction

  // Write one channel register, refusing what the rules forbid
  task automatic channel_write();
    logic [APB_DATA_W-1:0] merged;
    logic                  enabled;
    logic                  en_bit;
    logic                  commit_bit;
    logic                  refuse;
    enabled = enable_r[acc_ch];
    case (acc_off)
      OFF_CTRL: begin
        if (strb_r[0]) begin
          en_bit     = wdata_r[0];
          commit_bit = wdata_r[1];
          refuse     = 1'b0;
          if (commit_bit && !cfg_ok_r) refuse = 1'b1;
          if (commit_bit && enabled && en_bit && !fit_ok_r) refuse = 1'b1;
          if (en_bit && !enabled && !(cfg_ok_r && fit_ok_r && static_ok_r)) refuse = 1'b1;
          if (en_bit && draining_r[acc_ch]) refuse = 1'b1;
          if (refuse) begin
            pslverr_r <= 1'b1;
            local_set[acc_ch][EV_CFG_ERR] <= 1'b1;
          end else begin
            enable_r[acc_ch] <= en_bit;
            if (enabled && !en_bit) begin
              draining_r[acc_ch] <= 1'b1;
            end
            if (en_bit && !enabled) begin
              ch_reset_r[acc_ch] <= 1'b1;
              rearm_r[acc_ch]    <= 1'b1;
              clear_cnt[acc_ch]  <= 1'b1;
              cons_r[acc_ch]     <= '0;
            end
            // A commit, or one left pending at a disable, applies at once on a disabled channel
            if ((commit_bit || pending_r[acc_ch]) && !(enabled && en_bit)) begin
              committed_r[acc_ch] <= shadow_r[acc_ch];
              pending_r[acc_ch]   <= 1'b0;
              rearm_r[acc_ch]     <= 1'b1;
            end else if (commit_bit) begin
              pending_r[acc_ch] <= 1'b1;
            end
            if (wdata_r[2]) begin
              restart_r[acc_ch] <= 1'b1;
            end
          end
        end
      end
      OFF_EVENTS: clear_evt[acc_ch] <= EVT_W'(wdata_r & bytemask);
      OFF_IRQ_EN: begin
        merged = (APB_DATA_W'(irq_en_r[acc_ch]) & ~bytemask) | (wdata_r & bytemask);
        irq_en_r[acc_ch] <= merged[EVT_W-1:0];
      end
      OFF_CONS_IDX: begin
        merged = (APB_DATA_W'(cons_r[acc_ch]) & ~bytemask) | (wdata_r & bytemask);
        cons_r[acc_ch] <= merged[RING_IDX_W-1:0];
      end
      OFF_FS_PART, OFF_TR_PART, OFF_RING_BASE, OFF_RING_CFG, OFF_CAP_BASE, OFF_CAP_SIZE: begin
        if (enabled || draining_r[acc_ch]) begin
          pslverr_r <= 1'b1;
          local_set[acc_ch][EV_CFG_ERR] <= draining_r[acc_ch];
        end else begin
          merged = (static_word(static_r[acc_ch], resv_r[acc_ch], acc_off) & ~bytemask) |
              (wdata_r & bytemask);
          static_r[acc_ch] <= static_merge(static_r[acc_ch], acc_off, merged);
        end
      end
      OFF_RESERVE, OFF_PERIOD, OFF_QUANTUM: begin
        merged = (static_word(static_r[acc_ch], resv_r[acc_ch], acc_off) & ~bytemask) |
            (wdata_r & bytemask);
        resv_r[acc_ch] <= resv_merge(resv_r[acc_ch], acc_off, merged);
      end
      default: begin
        if (acc_off >= OFF_SHADOW && acc_off < OFF_COMMITTED) begin
          if (pending_r[acc_ch]) begin
            pslverr_r <= 1'b1;
          end else begin
            merged = (shadow_word(shadow_r[acc_ch], acc_off[4:2]) & ~bytemask) |
                (wdata_r & bytemask);
            shadow_r[acc_ch] <= shadow_merge(shadow_r[acc_ch], acc_off[4:2], merged);
          end
        end
      end
    endcase
  endtask

  function automatic static_cfg_t static_merge(input static_cfg_t cfg, input logic [7:0] offset,
                                               input logic [APB_DATA_W-1:0] word);
    static_cfg_t result;
    result = cfg;
    case (offset)
      OFF_FS_PART: begin
        result.fs_base  = word[5:0];
        result.fs_count = word[14:8];
      end
      OFF_TR_PART: begin
        result.tr_base = word[12:0];
        result.tr_size = word[29:16];
      end
      OFF_RING_BASE: result.ring_base = word;
      OFF_RING_CFG: begin
        result.slot_log2  = word[4:0];
        result.slot_count = word[31:16];
      end
      OFF_CAP_BASE: result.cap_base = word;
      OFF_CAP_SIZE: result.cap_size = word;
      default: result = cfg;
    endcase
    return result;
  endfunction

  // Only the low bits of a reservation word are fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic resv_cfg_t resv_merge(input resv_cfg_t cfg, input logic [7:0] offset,
                                           input logic [APB_DATA_W-1:0] word);
    resv_cfg_t result;
    result = cfg;
    case (offset)
      OFF_RESERVE: result.frames = word[10:0];
      OFF_PERIOD:  result.period = word[19:0];
      OFF_QUANTUM: result.quantum = word[15:0];
      default:     result = cfg;
    endcase
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  hth_regs_evt #(
      .EVT_W  (EVT_W),
      .NUM_CNT(NUM_CNT)
  ) u_evt (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_intake_evt(i_intake_evt),
      .i_sched_evt (i_sched_evt),
      .i_trig_evt  (i_trig_evt),
      .i_dma_evt   (i_dma_evt),
      .i_fstore_evt(i_fstore_evt),
      .i_local_set (local_set),
      .i_clear_evt (clear_evt),
      .i_clear_cnt (clear_cnt),
      .o_events    (events),
      .o_counters  (counters)
  );

  // Count quiet cycles of each draining channel
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r <= '0;
    end else begin
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        if (!draining_r[ch] || i_ch_busy[ch]) begin
          quiet_r[ch] <= '0;
        end else if (!drain_end[ch]) begin
          quiet_r[ch] <= quiet_r[ch] + QUIET_W'(1);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      drain_end[ch] = draining_r[ch] && !i_ch_busy[ch] && (quiet_r[ch] == QUIET_W'(QUIET_CYCLES - 1));
    end
  end

  // Interrupt
  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      irq_status[ch] = |(events[ch] & irq_en_r[ch]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_r <= 1'b0;
    end else begin
      irq_r <= |irq_status;
    end
  end

  // Outputs
  assign o_pready        = pready_r && i_rst_n;
  assign o_prdata        = prdata_r;
  assign o_pslverr       = pslverr_r && pready_r;
  assign o_enable        = enable_r;
  assign o_static_cfg    = static_r;
  assign o_shadow_cfg    = shadow_r;
  assign o_committed_cfg = committed_r;
  assign o_resv_cfg      = resv_r;
  assign o_commit_req    = pending_r & enable_r;
  assign o_restart_req   = restart_r;
  assign o_ch_reset      = ch_reset_r;
  assign o_rearm         = rearm_r;
  assign o_cons_idx      = cons_r;
  assign o_irq           = irq_r;
  assign o_coef_wr_valid = coef_valid_r;
  assign o_mask_wr_valid = mask_valid_r;

  always_comb begin
    o_coef_wr           = '0;
    o_coef_wr.table_sel = addr_r[13:12];
    o_coef_wr.pair      = addr_r[11:2];
    o_coef_wr.entry_en  = entry_en;
    o_coef_wr.data      = wdata_r;
    o_mask_wr           = '0;
    o_mask_wr.pair      = addr_r[13:2];
    o_mask_wr.entry_en  = entry_en;
    o_mask_wr.data      = wdata_r;
  end

`ifndef SYNTHESIS
  a_table_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ACC_TABLE |-> ##[0:24] state_r != ACC_TABLE)
  else $error("hth_regs: table or mask write not accepted within 24 cycles");
  a_coef_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_coef_wr_valid && !i_coef_wr_ready |=> o_coef_wr_valid && $stable(
      o_coef_wr
  ))
  else $error("hth_regs: coefficient write changed while waiting");
  a_mask_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mask_wr_valid && !i_mask_wr_ready |=> o_mask_wr_valid && $stable(
      o_mask_wr
  ))
  else $error("hth_regs: mask write changed while waiting");
  a_commit_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_commit_req & ~o_enable) == '0)
  else $error("hth_regs: commit requested on a disabled channel");
  a_pready_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |=> !o_pready)
  else $error("hth_regs: PREADY held for two cycles");
`endif

endmodule
