// Heath-RTSA shared types

package hth_pkg;

  // Channels and samples
  localparam int unsigned NUM_CH = 8;
  localparam int unsigned CH_W = 3;
  localparam int unsigned SAMPLE_W = 16;
  localparam int unsigned TS_W = 64;
  localparam int unsigned SCNT_W = 32;
  localparam int unsigned SEQ_W = 32;

  // Frame sizes
  localparam int unsigned LOG2N_W = 4;
  localparam int unsigned LOG2N_MIN = 6;
  localparam int unsigned LOG2N_MAX = 13;
  localparam int unsigned N_MAX = 8192;
  localparam int unsigned HOP_W = 14;
  localparam int unsigned MAX_OPEN = 4;

  // Frame store
  localparam int unsigned FS_BANKS = 16;
  localparam int unsigned FS_ROWS = 512;
  localparam int unsigned FS_SPW = 4;
  localparam int unsigned FS_WORD_W = 128;
  localparam int unsigned FS_WADDR_W = 13;
  localparam int unsigned FS_SADDR_W = 15;
  localparam int unsigned FS_GRAN_SAMPLES = 512;
  localparam int unsigned FS_GRANULES = 64;
  localparam int unsigned GRAN_W = 6;
  localparam int unsigned GCNT_W = 7;

  // Window tables
  localparam int unsigned WIN_TABLES = 4;
  localparam int unsigned WIN_ENTRIES = 2048;
  localparam int unsigned WIN_IDX_W = 11;
  localparam int unsigned WIN_BASE_W = 6;
  localparam int unsigned WIN_BASE_UNIT = 32;
  localparam int unsigned COEF_W = 16;
  localparam int unsigned WPROD_W = 32;
  localparam int unsigned WPROD_DROP = 14;

  // Engines
  localparam int unsigned NUM_ENG = 2;
  localparam int unsigned LANES = 8;
  localparam int unsigned DATA_W = 18;
  localparam int unsigned TW_W = 18;
  localparam int signed TW_ONE = 65536;
  localparam int unsigned TW_FRAC = 16;
  localparam int unsigned STAGE1_SHIFT = 3;
  localparam int unsigned BEXP_W = 8;
  localparam int unsigned STAGE_GAP_MAX = 16;
  localparam int unsigned UL_ROWS_W = 11;
  // Wheel wait, request and stream latency to the first window product (44 cycles measured)
  localparam int unsigned FRAME_SETUP = 32;

  // Detectors and trace store
  localparam int unsigned TRACE_POINTS = 8192;
  localparam int unsigned TP_W = 13;
  localparam int unsigned TPSZ_W = 14;
  localparam int unsigned LOG2P_W = 4;
  localparam int unsigned LOG2P_MIN = 3;
  localparam int unsigned LOG2P_MAX = 12;
  localparam int unsigned TVAL_W = 16;
  localparam int unsigned TSTATE_W = 24;
  localparam int unsigned MASK_W = 16;
  localparam int unsigned AVG_W = 4;

  // AXI4 write master and records
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_MAX_BURST = 16;
  localparam int unsigned AXI_MAX_OUTSTANDING = 8;
  localparam int unsigned HDR_BEATS = 4;
  localparam int unsigned HDR_BYTES = 64;
  localparam int unsigned BEAT_BYTES = 16;
  localparam int unsigned REC_BEATS_W = 13;
  localparam int unsigned SLOT_LOG2_W = 5;
  localparam int unsigned RING_IDX_W = 16;

  // APB4 slave
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  // Scheduling
  localparam int unsigned WINDOW_CYCLES = 65536;
  localparam int unsigned ADMIT_LIMIT = 117964;
  localparam int unsigned RQ_DEPTH = 64;
  localparam int unsigned RESV_W = 11;
  localparam int unsigned PERIOD_W = 20;
  localparam int unsigned QUANTUM_W = 16;
  localparam int unsigned COST_W = 15;

  // Persistence histograms
  localparam int unsigned HS_CELLS = 65536;
  localparam int unsigned HS_BANKS = 16;
  localparam int unsigned HS_BANK_CELLS = 4096;
  localparam int unsigned HS_GRAN_CELLS = 2048;
  localparam int unsigned HS_GRANULES = 32;
  localparam int unsigned HGRAN_W = 5;
  localparam int unsigned HGCNT_W = 6;
  localparam int unsigned HCELL_W = 16;
  localparam int unsigned HIST_LOG2P_MAX = 10;
  localparam int unsigned LOG2R_W = 4;
  localparam int unsigned LOG2R_MIN = 4;
  localparam int unsigned LOG2R_MAX = 8;
  localparam int unsigned HSTEP_W = 4;
  localparam int unsigned HPERIOD_W = 16;
  localparam int unsigned HFRAMES_MAX = 65535;
  // A histogram burst is granted at least once in every HIST_SHARE + 1 grants
  localparam int unsigned HIST_SHARE = 16;

  // Zoom
  localparam int unsigned LOG2D_W = 4;
  localparam int unsigned LOG2D_MAX = 8;
  localparam int unsigned GAIN_W = 3;
  localparam int unsigned FREQ_W = 32;
  localparam int unsigned ZRCNT_W = 8;
  localparam int unsigned SET_PRE_W = 15;
  // Port to intake latency of a pass-through sample, and the chain's worst added latency per k,
  // in cycles, as counted by admission's latency bound
  localparam int unsigned ZOOM_PASS_LAT = 9;
  // verilog_format: off
  localparam int unsigned ZOOM_CHAIN_LAT[0:LOG2D_MAX] = '{
      0, 136, 175, 246, 413, 740, 1387, 2674, 5241
  };
  // verilog_format: on
  localparam int unsigned ZOOM_CHAIN_LAT_TOP = 5241;

  // Samples and complex values
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] i;
    logic signed [SAMPLE_W-1:0] q;
  } sample_t;

  typedef struct packed {
    logic signed [DATA_W-1:0] re;
    logic signed [DATA_W-1:0] im;
  } cplx_t;

  typedef struct packed {
    logic signed [TW_W-1:0] re;
    logic signed [TW_W-1:0] im;
  } twid_t;

  // Per-channel configuration
  typedef enum logic [1:0] {
    DET_PEAK    = 2'd0,
    DET_SAMPLE  = 2'd1,
    DET_AVERAGE = 2'd2
  } det_mode_e;

  typedef enum logic [2:0] {
    TRACE_CLEAR = 3'd0,
    TRACE_EXP   = 3'd1,
    TRACE_BLOCK = 3'd2,
    TRACE_MAX   = 3'd3,
    TRACE_MIN   = 3'd4
  } trace_mode_e;

  typedef struct packed {
    logic [LOG2N_W-1:0]    log2n;
    logic                  out_raw;
    logic [1:0]            win_table;
    logic [WIN_BASE_W-1:0] win_base;
    logic [HOP_W-1:0]      hop;
    logic [LOG2P_W-1:0]    log2p;
    det_mode_e             det_mode;
    trace_mode_e           trace_mode;
    logic [AVG_W-1:0]      avg_shift;
    logic                  arm;
    logic [14:0]           pre;
    logic [15:0]           post;
  } shadow_cfg_t;

  typedef struct packed {
    logic [GRAN_W-1:0]      fs_base;
    logic [GCNT_W-1:0]      fs_count;
    logic [TP_W-1:0]        tr_base;
    logic [TPSZ_W-1:0]      tr_size;
    logic [AXI_ADDR_W-1:0]  ring_base;
    logic [SLOT_LOG2_W-1:0] slot_log2;
    logic [RING_IDX_W-1:0]  slot_count;
    logic [AXI_ADDR_W-1:0]  cap_base;
    logic [AXI_ADDR_W-1:0]  cap_size;
  } static_cfg_t;

  typedef struct packed {
    logic [RESV_W-1:0]    frames;
    logic [PERIOD_W-1:0]  period;
    logic [QUANTUM_W-1:0] quantum;
  } resv_cfg_t;

  // Histogram fields, shadowed and committed like shadow_cfg_t but not carried by frames
  typedef struct packed {
    logic                 en;
    logic [LOG2R_W-1:0]   log2r;
    logic [HSTEP_W-1:0]   step;
    logic [TVAL_W-1:0]    floor;
    logic [HPERIOD_W-1:0] period;
  } hist_cfg_t;

  // Static histogram partition and ring
  typedef struct packed {
    logic [HGRAN_W-1:0]     base;
    logic [HGCNT_W-1:0]     count;
    logic [AXI_ADDR_W-1:0]  ring_base;
    logic [SLOT_LOG2_W-1:0] slot_log2;
    logic [RING_IDX_W-1:0]  slot_count;
  } hist_static_t;

  // Zoom set, shadowed and committed like shadow_cfg_t; taken by the zoom unit at a restart
  typedef struct packed {
    logic                     en;
    logic [LOG2D_W-1:0]       log2d;
    logic [GAIN_W-1:0]        gain;
    logic signed [FREQ_W-1:0] freq;
  } zoom_cfg_t;

  // Zoom set of a frame as its record header shows it (bytes 30 and 31)
  typedef struct packed {
    logic [ZRCNT_W-1:0] restarts;
    logic [GAIN_W-1:0]  gain;
    logic [LOG2D_W-1:0] log2d;
    logic               en;
  } zset_t;

  // Zoom unit to intake, at most one sample a clock
  typedef struct packed {
    logic [CH_W-1:0] ch;
    sample_t         data;
    logic [TS_W-1:0] ts;
    logic            epoch;
  } zsmp_t;

  // Frame descriptor, fixed at the frame's first sample; set_pre counts the samples of the
  // frame's zoom set stored before its first sample, saturated
  typedef struct packed {
    logic [CH_W-1:0]       ch;
    logic [SEQ_W-1:0]      seq;
    logic [TS_W-1:0]       ts;
    logic [SCNT_W-1:0]     start_cnt;
    logic [FS_SADDR_W-1:0] start_off;
    logic                  disc;
    logic                  restart;
    zset_t                 zset;
    logic [SET_PRE_W-1:0]  set_pre;
    shadow_cfg_t           cfg;
  } frame_desc_t;

  // Intake to frame store
  typedef struct packed {
    logic [FS_WADDR_W-1:0] waddr;
    logic [FS_SPW-1:0]     smask;
    logic [FS_WORD_W-1:0]  data;
  } fs_wr_t;

  // Engine to frame store, stage-1 read request
  typedef struct packed {
    logic [CH_W-1:0]       ch;
    logic [FS_SADDR_W-1:0] start_off;
    logic [SCNT_W-1:0]     start_cnt;
    logic [LOG2N_W-1:0]    log2n;
    logic [1:0]            win_table;
    logic [WIN_BASE_W-1:0] win_base;
  } s1_req_t;

  // Frame store to intake, stage-1 read progress per engine
  typedef struct packed {
    logic              active;
    logic [CH_W-1:0]   ch;
    logic [SCNT_W-1:0] pos_cnt;
  } rd_prog_t;

  // Frame store to window unit, per engine
  typedef struct packed {
    logic                go;
    s1_req_t             req;
    logic                valid;
    logic                last;
    sample_t [LANES-1:0] samples;
  } fs_stream_t;

  // Window unit to engine, per engine; lane 2q+b holds input x[n+b+qN/4]
  typedef struct packed {
    logic              valid;
    logic              last;
    cplx_t [LANES-1:0] prod;
  } s1_stream_t;

  // Engine status to the scheduler
  typedef struct packed {
    logic            accept;
    logic            computing;
    logic [CH_W-1:0] ch_compute;
    logic            result_held;
    logic [CH_W-1:0] ch_result;
    logic [UL_ROWS_W-1:0] unload_rows_left;
    logic            s1_issued;
    logic            frame_done;
    logic            unload_done;
  } eng_stat_t;

  // Engine unload to detector pipeline, info stable through the frame
  typedef struct packed {
    frame_desc_t              desc;
    logic signed [BEXP_W-1:0] bexp;
  } ul_info_t;

  // Detector pipeline to trigger, up to eight live points a beat
  typedef struct packed {
    logic                         valid;
    logic [CH_W-1:0]              ch;
    logic                         armed;
    logic                         last;
    logic [LANES-1:0]             live;
    logic [LANES-1:0][TVAL_W-1:0] value;
    logic [LANES-1:0][MASK_W-1:0] mask;
    frame_desc_t                  desc;
  } trig_pt_t;

  // Capture job from the trigger to the capture reader; first_cnt is s - PRE + cut_off, where
  // cut_off is non-zero when the frame's zoom set started less than PRE samples before s
  typedef struct packed {
    logic [CH_W-1:0]    ch;
    logic               never_stored;
    logic [SCNT_W-1:0]  first_cnt;
    logic [16:0]        samples;
    logic [SEQ_W-1:0]   seq;
    logic [TS_W-1:0]    ts;
    logic [LOG2N_W-1:0] log2n;
    logic [HOP_W-1:0]   hop;
    logic [14:0]        pre;
    logic [15:0]        post;
    zset_t              zset;
    logic [14:0]        cut_off;
  } cap_job_t;

  // Capture beat to the DMA; payload beats in order, then four header beats
  typedef struct packed {
    logic [CH_W-1:0]       ch;
    logic                  hdr;
    logic                  last;
    logic [AXI_DATA_W-1:0] data;
  } cap_beat_t;

  // Trigger decision per detector pipeline frame
  typedef struct packed {
    logic valid;
    logic hit;
    logic fired;
  } trig_res_t;

  // Record kinds
  typedef enum logic [7:0] {
    REC_TRACE   = 8'd1,
    REC_RAW     = 8'd2,
    REC_CAPTURE = 8'd3,
    REC_HIST    = 8'd4
  } rec_kind_e;

  // Record beat to the DMA; ch and beats hold through the record
  typedef struct packed {
    logic [CH_W-1:0]        ch;
    logic [REC_BEATS_W-1:0] beats;
    logic                   first;
    logic                   last;
    logic [AXI_DATA_W-1:0]  data;
  } rec_beat_t;

  // Per-channel events counted by the registers
  typedef struct packed {
    logic       discard;
    logic       sample_drop;
    logic [2:0] frame_drop;
    logic       frame_queued;
    logic       record_done;
    logic       record_drop;
    logic       cfg_err;
    logic       axi_err;
    logic       trigger;
    logic       cap_done;
    logic       cap_skipped;
  } ch_evt_t;

  // Per-channel histogram events: frame_skip and freed from hth_persist, the rest from hth_dma
  typedef struct packed {
    logic frame_skip;
    logic freed;
    logic record_done;
    logic record_drop;
  } hist_evt_t;

  // Table and mask writes from the registers; entry_en[b] writes entry 2 * pair + b
  typedef struct packed {
    logic [1:0]           table_sel;
    logic [WIN_IDX_W-2:0] pair;
    logic [1:0]           entry_en;
    logic [2*COEF_W-1:0]  data;
  } coef_wr_t;

  typedef struct packed {
    logic [TP_W-2:0]     pair;
    logic [1:0]          entry_en;
    logic [2*MASK_W-1:0] data;
  } mask_wr_t;

  // Record header flags
  localparam int unsigned FLAG_DISC = 0;
  localparam int unsigned FLAG_TRIG_HIT = 1;
  localparam int unsigned FLAG_RESTART = 2;
  localparam int unsigned FLAG_TRIG_FIRED = 3;
  localparam int unsigned FLAG_CAP_TRUNC = 4;
  localparam int unsigned FLAG_HIST_EARLY = 5;
  localparam int unsigned FLAG_HIST_FINAL = 6;
  localparam int unsigned FLAG_CAP_CUT = 7;

  // Capture reading and trigger decision bounds
  localparam int unsigned CAP_INTERVAL = 32;
  localparam int unsigned TRIG_LAT = 64;

  // Raw unload of N points (column) in a mix whose smallest N is N_min (row), in engine cycles,
  // without and with the histogram share. It covers the output queue's wait for the shared port
  // and the stall that the unload leaves to the next frame on its engine. N is never below N_min.
  // Both tables are generated, as dv/units/dma/raw_unload.py prints them.
  // verilog_format: off
  localparam int unsigned RAW_UNLOAD_OFF[LOG2N_MIN:LOG2N_MAX][LOG2N_MIN:LOG2N_MAX] = '{
      '{343, 457, 717, 1165, 2142, 3831, 7482, 10302},
      '{  0, 327, 528,  859, 1601, 2820, 5531,  8350},
      '{  0,   0, 479,  772, 1438, 2505, 4912,  7732},
      '{  0,   0,   0,  646, 1254, 2206, 4381,  7201},
      '{  0,   0,   0,    0, 1154, 2011, 3998,  6818},
      '{  0,   0,   0,    0,    0, 1968, 3911,  6731},
      '{  0,   0,   0,    0,    0,    0, 3888,  6708},
      '{  0,   0,   0,    0,    0,    0,    0,  6696}
  };
  localparam int unsigned RAW_UNLOAD_ON[LOG2N_MIN:LOG2N_MAX][LOG2N_MIN:LOG2N_MAX] = '{
      '{688, 832, 1152, 1719, 2933, 5098, 9700, 12929},
      '{  0, 415,  645, 1032, 1887, 3333, 6496,  9725},
      '{  0,   0,  578,  914, 1665, 2904, 5653,  8882},
      '{  0,   0,    0,  774, 1448, 2532, 4972,  8201},
      '{  0,   0,    0,    0, 1290, 2262, 4477,  7706},
      '{  0,   0,    0,    0,    0, 2196, 4346,  7575},
      '{  0,   0,    0,    0,    0,    0, 4320,  7549},
      '{  0,   0,    0,    0,    0,    0,    0,  7536}
  };
  // verilog_format: on
  localparam int unsigned RAW_UNLOAD_TOP = 12929;
  localparam int unsigned CHARGED_UNLOAD_W = 14;

  // Charged unload U of a frame in a mix of smallest N 2^nmin, histogram share off or on
  function automatic logic [CHARGED_UNLOAD_W-1:0] charged_unload(input logic [LOG2N_W-1:0] log2n,
                                                         input logic raw,
                                                         input logic [LOG2N_W-1:0] nmin,
                                                         input logic share);
    logic [CHARGED_UNLOAD_W-1:0] unload;
    logic [         LOG2N_W-1:0] row;
    unload = CHARGED_UNLOAD_W'(1) << (log2n - LOG2N_W'(3));
    row    = (nmin > log2n) ? log2n : nmin;
    for (int unsigned k = LOG2N_MIN; k <= LOG2N_MAX; k++) begin
      for (int unsigned m = LOG2N_MIN; m <= k; m++) begin
        if (raw && log2n == LOG2N_W'(k) && row == LOG2N_W'(m)) begin
          unload = CHARGED_UNLOAD_W'(share ? RAW_UNLOAD_ON[m][k] : RAW_UNLOAD_OFF[m][k]);
        end
      end
    end
    return unload;
  endfunction

  // Stage count for a frame size
  function automatic logic [2:0] stages_of(input logic [LOG2N_W-1:0] log2n);
    return 3'((log2n + 4'd1) >> 1);
  endfunction

  // Charged engine cost of a trace frame, S x (N/8 + L) + setup
  function automatic logic [COST_W-1:0] cost_of(input logic [LOG2N_W-1:0] log2n);
    logic [COST_W-1:0] per_stage;
    per_stage = COST_W'((1 << log2n) >> 3) + COST_W'(STAGE_GAP_MAX);
    return COST_W'(stages_of(log2n)) * per_stage + COST_W'(FRAME_SETUP);
  endfunction

endpackage
