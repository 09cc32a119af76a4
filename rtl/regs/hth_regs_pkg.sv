// Register map of the APB slave

package hth_regs_pkg;
  import hth_pkg::*;

  localparam int unsigned EVT_W = 16;
  localparam int unsigned NUM_CNT = 14;

  // Event bits
  localparam int unsigned EV_REC_DONE = 0;
  localparam int unsigned EV_TRIGGER = 1;
  localparam int unsigned EV_CAP_DONE = 2;
  localparam int unsigned EV_FRAME_DROP = 3;
  localparam int unsigned EV_SAMPLE_DROP = 4;
  localparam int unsigned EV_REC_DROP = 5;
  localparam int unsigned EV_CFG_ERR = 6;
  localparam int unsigned EV_AXI_ERR = 7;
  localparam int unsigned EV_ADM_REFUSED = 8;
  localparam int unsigned EV_CAP_SKIPPED = 9;
  localparam int unsigned EV_DISCARD = 10;
  localparam int unsigned EV_HIST_DONE = 11;
  localparam int unsigned EV_HIST_DROP = 12;
  localparam int unsigned EV_HIST_SKIP = 13;
  localparam int unsigned EV_HIST_FREE = 14;
  localparam int unsigned EV_ZOOM_SAT = 15;

  // Counter positions
  localparam int unsigned CNT_DISCARDS = 0;
  localparam int unsigned CNT_SAMPLE_DROPS = 1;
  localparam int unsigned CNT_FRAME_DROPS = 2;
  localparam int unsigned CNT_RECORD_DROPS = 3;
  localparam int unsigned CNT_AXI_ERRORS = 4;
  localparam int unsigned CNT_RECORDS = 5;
  localparam int unsigned CNT_TRIGGERS = 6;
  localparam int unsigned CNT_FRAMES = 7;
  localparam int unsigned CNT_CAPTURES = 8;
  localparam int unsigned CNT_CAP_SKIPS = 9;
  localparam int unsigned CNT_HIST_SKIPS = 10;
  localparam int unsigned CNT_HIST_RECORDS = 11;
  localparam int unsigned CNT_HIST_DROPS = 12;
  localparam int unsigned CNT_ZOOM_SATS = 13;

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
  localparam logic [7:0] OFF_HIST_PART = 8'h34;
  localparam logic [7:0] OFF_HIST_RING_BASE = 8'h38;
  localparam logic [7:0] OFF_HIST_RING_CFG = 8'h3C;
  localparam logic [7:0] OFF_SHADOW = 8'h40;
  localparam logic [7:0] OFF_HIST_CFG = 8'h58;
  localparam logic [7:0] OFF_HIST_PERIOD = 8'h5C;
  localparam logic [7:0] OFF_SHADOW_LAST = 8'h5C;
  localparam logic [7:0] OFF_ZOOM_CFG = 8'h60;
  localparam logic [7:0] OFF_ZOOM_FREQ = 8'h64;
  localparam logic [7:0] OFF_COMMITTED = 8'h80;
  localparam logic [7:0] OFF_COMMITTED_LAST = 8'h9C;
  localparam logic [7:0] OFF_HIST_SKIPS = 8'hA0;
  localparam logic [7:0] OFF_ZOOM_CFG_COMMITTED = 8'hA8;
  localparam logic [7:0] OFF_ZOOM_FREQ_COMMITTED = 8'hAC;
  localparam logic [7:0] OFF_ZOOM_SATS = 8'hB0;
  localparam logic [7:0] OFF_ZOOM_STATUS = 8'hB4;
  localparam logic [7:0] OFF_COUNTERS = 8'hC0;
  localparam logic [7:0] OFF_PROD_IDX = 8'hE0;
  localparam logic [7:0] OFF_CONS_IDX = 8'hE4;
  localparam logic [7:0] OFF_CAPTURES = 8'hE8;
  localparam logic [7:0] OFF_CAP_SKIPS = 8'hEC;
  localparam logic [7:0] OFF_HIST_PROD_IDX = 8'hF0;
  localparam logic [7:0] OFF_HIST_CONS_IDX = 8'hF4;
  localparam logic [7:0] OFF_HIST_RECORDS = 8'hF8;
  localparam logic [7:0] OFF_HIST_DROPS = 8'hFC;

  // Global register offsets
  localparam logic [7:0] OFF_ID = 8'h00;
  localparam logic [7:0] OFF_VERSION = 8'h04;
  localparam logic [7:0] OFF_CH_STATE = 8'h08;
  localparam logic [7:0] OFF_IRQ_STATUS = 8'h0C;
  localparam logic [7:0] OFF_ADM_USED = 8'h10;
  localparam logic [7:0] OFF_ADM_LIMIT = 8'h14;
  localparam logic [7:0] OFF_ADM_BEATS = 8'h18;
  localparam logic [7:0] OFF_COST = 8'h20;
  localparam logic [7:0] OFF_COST_LAST = 8'h3C;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4852_5441;
  localparam logic [APB_DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;

  // Admission
  localparam int unsigned ADM_SUM_W = 17;
  localparam int unsigned BEATS_LIMIT = 58982;
  localparam int unsigned UNLOAD_W = CHARGED_UNLOAD_W;
  // Histogram bursts lengthen a record's latency by 16 cycles per 256 beats of the two records
  localparam int unsigned HIST_LAT_BEATS = 256;
  localparam int unsigned HIST_LAT_CYCLES = 16;

  // Widths of the admission terms, with room above the largest 8192-point raw-bin figures
  localparam int unsigned ADM_WIDE_W = 32;
  localparam int unsigned ADM_BEAT_W = REC_BEATS_W;
  localparam int unsigned ADM_PIN_W = 17;
  localparam int unsigned ADM_LCONST_W = 17;
  localparam int unsigned ADM_TCONST_W = 16;
  localparam int unsigned ADM_SLACK_W = 18;
  localparam int unsigned ADM_HLAT_W = 11;
  localparam int unsigned ADM_ZLAT_W = $clog2(ZOOM_CHAIN_LAT_TOP + 1);

  // One set of a channel
  typedef struct packed {
    logic [LOG2N_W-1:0]    log2n;
    logic                  out_raw;
    logic [LOG2P_W-1:0]    log2p;
    logic [HOP_W-1:0]      hop;
    logic                  arm;
    logic [14:0]           pre;
    logic [ADM_ZLAT_W-1:0] zoom_lat;
  } adm_set_t;

  // One channel of the state under test, with the old set its frames may still use
  typedef struct packed {
    logic                counted;
    adm_set_t            cur;
    logic                has_old;
    adm_set_t            old;
    logic [LOG2N_W-1:0]  nmin_log;
    logic [RESV_W-1:0]   frames;
    logic [PERIOD_W-1:0] period;
    logic [GCNT_W-1:0]   fs_count;
  } adm_ch_t;

  // Terms of one set, computed wide so that each field can be checked to fit
  typedef struct packed {
    logic [ADM_WIDE_W-1:0] unload;
    logic [ADM_WIDE_W-1:0] cost;
    logic [ADM_WIDE_W-1:0] busy;
    logic [ADM_WIDE_W-1:0] beats;
    logic [ADM_WIDE_W-1:0] own_wait;
    logic [ADM_WIDE_W-1:0] hold_const;
    logic [ADM_WIDE_W-1:0] pin;
  } adm_set_wide_t;

  typedef struct packed {
    logic [UNLOAD_W-1:0] unload;
    logic [COST_W-1:0]   cost;
    logic [COST_W-1:0]   busy;
    logic [ADM_BEAT_W-1:0]   beats;
    logic [COST_W-1:0]   own_wait;
    logic [ADM_TCONST_W-1:0] hold_const;
    logic [ADM_PIN_W-1:0]    pin;
    logic [HOP_W-1:0]    hop;
    logic [ADM_ZLAT_W-1:0]   zoom_lat;
  } adm_set_term_t;

  // Terms of one channel that do not depend on the sums
  typedef struct packed {
    logic [CH_W-1:0]               chan;
    logic                          counted;
    logic                          reserved;
    logic [COST_W-1:0]             cost;
    logic [COST_W-1:0]             busy;
    logic [ADM_BEAT_W-1:0]         beats;
    logic [COST_W-1:0]             own_wait;
    logic [ADM_LCONST_W-1:0]       lat_const;
    logic [ADM_TCONST_W-1:0]       hold_const;
    logic signed [ADM_SLACK_W-1:0] slack;
    logic [RESV_W-1:0]             frames;
    logic [PERIOD_W-1:0]           period;
    logic [HOP_W-1:0]              hop;
  } adm_term_t;

  typedef enum logic [1:0] {
    ADM_SUMS   = 2'd0,
    ADM_RESV   = 2'd1,
    ADM_ENABLE = 2'd2,
    ADM_COMMIT = 2'd3
  } adm_kind_e;

  // Reset value of a shadow or committed set
  function automatic shadow_cfg_t shadow_reset();
    shadow_cfg_t cfg;
    cfg       = '0;
    cfg.log2n = 4'(LOG2N_MIN);
    cfg.hop   = HOP_W'(64);
    cfg.log2p = 4'(LOG2P_MIN);
    return cfg;
  endfunction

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
      3'd1: word[HOP_W-1:0] = cfg.hop;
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
      3'd1:    result.hop = word[HOP_W-1:0];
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

  // Reset value of a histogram shadow or committed set
  function automatic hist_cfg_t hist_reset();
    hist_cfg_t cfg;
    cfg        = '0;
    cfg.log2r  = LOG2R_W'(LOG2R_MIN);
    cfg.period = HPERIOD_W'(1);
    return cfg;
  endfunction

  // Pack HIST_CFG (sel 0) or HIST_PERIOD (sel 1)
  function automatic logic [APB_DATA_W-1:0] hist_word(input hist_cfg_t cfg, input logic sel);
    logic [APB_DATA_W-1:0] word;
    word = '0;
    if (sel) begin
      word[HPERIOD_W-1:0] = cfg.period;
    end else begin
      word[0]     = cfg.en;
      word[7:4]   = cfg.log2r;
      word[11:8]  = cfg.step;
      word[31:16] = cfg.floor;
    end
    return word;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic hist_cfg_t hist_merge(input hist_cfg_t cfg, input logic sel,
                                           input logic [APB_DATA_W-1:0] word);
    hist_cfg_t result;
    result = cfg;
    if (sel) begin
      result.period = word[HPERIOD_W-1:0];
    end else begin
      result.en    = word[0];
      result.log2r = word[7:4];
      result.step  = word[11:8];
      result.floor = word[31:16];
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Pack the static histogram partition and ring into their register words
  function automatic logic [APB_DATA_W-1:0] hist_static_word(input hist_static_t cfg,
                                                             input logic [7:0] offset);
    logic [APB_DATA_W-1:0] word;
    word = '0;
    case (offset)
      OFF_HIST_PART: begin
        word[4:0]  = cfg.base;
        word[13:8] = cfg.count;
      end
      OFF_HIST_RING_BASE: word = cfg.ring_base;
      OFF_HIST_RING_CFG: begin
        word[4:0]   = cfg.slot_log2;
        word[31:16] = cfg.slot_count;
      end
      default: word = '0;
    endcase
    return word;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic hist_static_t hist_static_merge(
      input hist_static_t cfg, input logic [7:0] offset, input logic [APB_DATA_W-1:0] word);
    hist_static_t result;
    result = cfg;
    case (offset)
      OFF_HIST_PART: begin
        result.base  = word[4:0];
        result.count = word[13:8];
      end
      OFF_HIST_RING_BASE: result.ring_base = word;
      OFF_HIST_RING_CFG: begin
        result.slot_log2  = word[4:0];
        result.slot_count = word[31:16];
      end
      default: result = cfg;
    endcase
    return result;
  endfunction

  // A change of these fields makes the histogram unit rebuild its pages
  function automatic logic hist_geom_change(input hist_cfg_t next, input hist_cfg_t prev);
    return (next.en != prev.en) || (next.log2r != prev.log2r) || (next.step != prev.step) ||
        (next.floor != prev.floor);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Latency that histogram bursts add to a record while the share is on, from the beats of the
  // largest record of the mix and of the channel's own
  function automatic logic [ADM_WIDE_W-1:0] hist_latency_of(input logic share,
                                                            input logic [ADM_BEAT_W-1:0] beats_max,
                                                            input logic [ADM_BEAT_W-1:0] beats);
    logic [ADM_WIDE_W-1:0] both;
    both = ADM_WIDE_W'(3) * (ADM_WIDE_W'(beats_max) + ADM_WIDE_W'(beats));
    both = (both + ADM_WIDE_W'(HIST_LAT_BEATS - 1)) >> $clog2(HIST_LAT_BEATS);
    return share ? ADM_WIDE_W'(HIST_LAT_CYCLES) * both : '0;
  endfunction

  // Charged engine cost of a trace frame and of a raw frame, each in a mix of smallest N this N
  function automatic logic [APB_DATA_W-1:0] cost_word(input logic [LOG2N_W-1:0] log2n,
                                                      input logic share);
    logic [APB_DATA_W-1:0] word;
    logic [    COST_W-1:0] trace_cost;
    trace_cost = cost_of(log2n);
    word = '0;
    word[COST_W-1:0] = trace_cost;
    word[16+:COST_W] = trace_cost + COST_W'(charged_unload(log2n, 1'b1, log2n, share)) -
        COST_W'(charged_unload(log2n, 1'b0, log2n, share));
    return word;
  endfunction

  // A commit that admission checks leaves frames of the old set in flight
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic adm_change(input shadow_cfg_t next, input shadow_cfg_t prev);
    return (next.log2n != prev.log2n) || (next.hop != prev.hop) ||
        (next.out_raw != prev.out_raw) || (next.log2p != prev.log2p) || (next.arm != prev.arm) ||
        (next.pre != prev.pre);
  endfunction

  // Envelope of two sets: each admission term of the result is at least that of either set
  function automatic shadow_cfg_t set_envelope(input shadow_cfg_t a, input shadow_cfg_t b);
    shadow_cfg_t result;
    result         = a;
    result.log2n   = (b.log2n > a.log2n) ? b.log2n : a.log2n;
    result.out_raw = a.out_raw || b.out_raw;
    result.log2p   = (b.log2p > a.log2p) ? b.log2p : a.log2p;
    result.hop     = (b.hop > a.hop) ? b.hop : a.hop;
    result.arm     = a.arm || b.arm;
    result.pre     = (b.pre > a.pre) ? b.pre : a.pre;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Pack ZOOM_CFG (sel 0) or ZOOM_FREQ (sel 1)
  function automatic logic [APB_DATA_W-1:0] zoom_word(input zoom_cfg_t cfg, input logic sel);
    logic [APB_DATA_W-1:0] word;
    word = '0;
    if (sel) begin
      word = cfg.freq;
    end else begin
      word[0]    = cfg.en;
      word[7:4]  = cfg.log2d;
      word[10:8] = cfg.gain;
    end
    return word;
  endfunction

  function automatic zoom_cfg_t zoom_merge(input zoom_cfg_t cfg, input logic sel,
                                           input logic [APB_DATA_W-1:0] word);
    zoom_cfg_t result;
    result = cfg;
    if (sel) begin
      result.freq = word;
    end else begin
      result.en    = word[0];
      result.log2d = word[7:4];
      result.gain  = word[10:8];
    end
    return result;
  endfunction

  // Chain latency that admission counts for a zoom set, on top of the pass-through latency
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ADM_ZLAT_W-1:0] zoom_latency_of(input zoom_cfg_t cfg);
    logic [LOG2D_W-1:0] log2d;
    log2d = (cfg.log2d > LOG2D_W'(LOG2D_MAX)) ? LOG2D_W'(LOG2D_MAX) : cfg.log2d;
    return cfg.en ? ADM_ZLAT_W'(ZOOM_CHAIN_LAT[log2d]) : '0;
  endfunction

  // A change of these zoom fields changes the admission terms
  function automatic logic zoom_adm_change(input zoom_cfg_t next, input zoom_cfg_t prev);
    return (next.en != prev.en) || (next.log2d != prev.log2d);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic global_mapped(input logic [7:0] offset);
    return (offset <= OFF_ADM_BEATS) || ((offset >= OFF_COST) && (offset <= OFF_COST_LAST));
  endfunction

  function automatic logic channel_mapped(input logic [7:0] offset);
    return (offset <= OFF_ZOOM_FREQ) ||
        ((offset >= OFF_COMMITTED) && (offset <= OFF_COMMITTED_LAST)) ||
        (offset == OFF_HIST_SKIPS) || (offset >= OFF_COUNTERS) ||
        ((offset >= OFF_ZOOM_CFG_COMMITTED) && (offset <= OFF_ZOOM_STATUS));
  endfunction

  // HIST_CFG and HIST_PERIOD close both the shadow and the committed block
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic hist_offset(input logic [7:0] offset);
    return offset[4:3] == OFF_HIST_CFG[4:3];
  endfunction

  function automatic logic hist_period_offset(input logic [7:0] offset);
    return offset[2] == OFF_HIST_PERIOD[2];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Counters sit at 0xA0, 0xB0, at 0xC0 to 0xDC, at 0xE8 and 0xEC, and at 0xF8 and 0xFC
  function automatic logic [3:0] counter_index(input logic [7:0] offset);
    logic [3:0] index;
    if (offset == OFF_HIST_SKIPS) begin
      index = 4'(CNT_HIST_SKIPS);
    end else if (offset == OFF_ZOOM_SATS) begin
      index = 4'(CNT_ZOOM_SATS);
    end else if (offset >= OFF_HIST_RECORDS) begin
      index = 4'(CNT_HIST_RECORDS) + 4'(offset[2]);
    end else if (offset >= OFF_CAPTURES) begin
      index = 4'(CNT_CAPTURES) + 4'(offset[2]);
    end else begin
      index = 4'(offset[4:2]);
    end
    return index;
  endfunction

  function automatic logic counter_mapped(input logic [7:0] offset);
    return (offset == OFF_HIST_SKIPS) || (offset == OFF_ZOOM_SATS) ||
        ((offset >= OFF_COUNTERS) && (offset < OFF_PROD_IDX)) ||
        (offset == OFF_CAPTURES) || (offset == OFF_CAP_SKIPS) ||
        (offset == OFF_HIST_RECORDS) || (offset == OFF_HIST_DROPS);
  endfunction

endpackage
