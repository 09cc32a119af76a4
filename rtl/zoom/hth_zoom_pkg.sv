// Zoom unit types

package hth_zoom_pkg;
  import hth_pkg::*;
  import hth_zoom_tables_pkg::*;

  // Pipeline depths of the arithmetic cores
  localparam int unsigned MIX_LAT = ZOOM_MIX_LAT;
  localparam int unsigned EARLY_LAT = ZOOM_EARLY_LAT;
  localparam int unsigned FINAL_LAT = ZOOM_FINAL_LAT;
  localparam int unsigned GAIN_LAT = ZOOM_GAIN_LAT;

  // Port to intake: mixer from the input register, merge register, gain
  localparam int unsigned PASS_LAT = MIX_LAT + 1 + GAIN_LAT;

  // Lines: taps, slack and length by filter
  localparam int unsigned S_TAPS = ZOOM_HS_TAPS;
  localparam int unsigned M_TAPS = ZOOM_HM_TAPS;
  localparam int unsigned L_TAPS = ZOOM_HL_TAPS;
  localparam int unsigned S_SLACK = 5;
  localparam int unsigned M_SLACK = 5;
  localparam int unsigned L_SLACK = 17;
  localparam int unsigned S_LEN = S_TAPS + S_SLACK;
  localparam int unsigned M_LEN = M_TAPS + M_SLACK;
  localparam int unsigned L_LEN = L_TAPS + L_SLACK;
  localparam int unsigned S_LINES = LOG2D_MAX - 2;
  localparam int unsigned FILL_W = 7;
  localparam int unsigned WCNT_W = 5;
  localparam int unsigned STAGE_W = 4;

  // Job pools, merge queue and the deadline clock
  localparam int unsigned EPOOL = 48;
  localparam int unsigned FPOOL = 8;
  localparam int unsigned MQ_BOUND = 96;
  localparam int unsigned MQ_DEPTH = 128;
  localparam int unsigned DL_W = 14;
  localparam int unsigned DL_SCALE = 32;
  localparam int unsigned DL_FINAL_SCALE = 8;
  localparam int unsigned DL_FINAL_MIN = 32;

  // Where a sample goes after the mixer
  typedef enum logic [1:0] {
    ROUTE_PASS   = 2'd0,
    ROUTE_DIRECT = 2'd1,
    ROUTE_CHAIN  = 2'd2
  } route_e;

  // Filter of a stage
  typedef enum logic [1:0] {
    ROLE_S = 2'd0,
    ROLE_M = 2'd1,
    ROLE_L = 2'd2
  } role_e;

  // Sample on its way through the mixer
  typedef struct packed {
    route_e            route;
    logic [CH_W-1:0]   ch;
    logic              epoch;
    logic [GAIN_W-1:0] gain;
    logic [TS_W-1:0]   ts;
    sample_t           raw;
  } lane_t;

  // Line write: a mixed sample for stage 1, or a stage output for the next stage
  typedef struct packed {
    logic [CH_W-1:0]    ch;
    logic [STAGE_W-1:0] stage;
    logic               epoch;
    logic [TS_W-1:0]    ts;
    zline_t             data;
  } lwr_t;

  // Due stage output; wcnt is its line's write count when it became due
  typedef struct packed {
    logic [CH_W-1:0]    ch;
    logic [STAGE_W-1:0] stage;
    logic [WCNT_W-1:0]  wcnt;
    logic               epoch;
    logic [TS_W-1:0]    ts;
  } job_t;

  // Zoomed or passed sample at the merge
  typedef struct packed {
    logic              zoomed;
    logic              chain;
    logic [CH_W-1:0]   ch;
    logic              epoch;
    logic [GAIN_W-1:0] gain;
    logic [TS_W-1:0]   ts;
    sample_t           raw;
    zline_t            data;
  } mitem_t;

  // Filter of stage j in a chain of k stages
  function automatic role_e role_of(input logic [STAGE_W-1:0] stage,
                                    input logic [LOG2D_W-1:0] log2d);
    if (stage == STAGE_W'(log2d)) return ROLE_L;
    if (stage + 1'b1 == STAGE_W'(log2d)) return ROLE_M;
    return ROLE_S;
  endfunction

  function automatic int unsigned slack_of(input role_e role);
    return (role == ROLE_L) ? L_SLACK : (role == ROLE_M) ? M_SLACK : S_SLACK;
  endfunction

  // Latency deadline of a stage-j output in clocks after it became due: a multiple of the
  // spacing of its line's samples at the channel's full rate, DL_SCALE for the early stages
  // and DL_FINAL_SCALE for the final one, which eight channels at k = 1 need at least
  // DL_FINAL_MIN clocks
  function automatic logic [DL_W-1:0] rel_deadline(input logic [STAGE_W-1:0] stage,
                                                   input logic final_stage);
    int unsigned clocks;
    clocks = (final_stage ? DL_FINAL_SCALE : DL_SCALE) << (stage - 1);
    if (final_stage && clocks < DL_FINAL_MIN) clocks = DL_FINAL_MIN;
    return DL_W'(clocks - 1);
  endfunction

  // Merge queue entry
  typedef struct packed {
    logic [CH_W-1:0]   ch;
    logic              epoch;
    logic [GAIN_W-1:0] gain;
    logic [TS_W-1:0]   ts;
    zline_t            data;
  } qitem_t;

  // Worst port to intake latency of a zoomed sample, with every job chosen by its latency
  // deadline and at most MQ_BOUND - 1 queued samples ahead of it; clocks in which fixed-latency
  // samples hold the output are not counted
  function automatic int unsigned chain_latency(input int unsigned log2d);
    int unsigned lat;
    if (log2d == 0) return PASS_LAT;
    lat = MIX_LAT;
    for (int unsigned j = 1; j < log2d; j++) begin
      lat += 32'(rel_deadline(STAGE_W'(j), 1'b0)) + 3 + EARLY_LAT;
    end
    lat += 32'(rel_deadline(STAGE_W'(log2d), 1'b1)) + 3 + FINAL_LAT;
    return lat + 2 + GAIN_LAT + MQ_BOUND - 1;
  endfunction

endpackage
