// Zoom unit types

package hth_zoom_pkg;
  import hth_pkg::*;

  // Pipeline depths of the arithmetic cores
  localparam int unsigned MIX_LAT = 5;
  localparam int unsigned GAIN_LAT = 2;

  // Port to intake: mixer from the input register, merge register, gain
  localparam int unsigned PASS_LAT = MIX_LAT + 1 + GAIN_LAT;

  // Where a sample goes after the mixer
  typedef enum logic [1:0] {
    ROUTE_PASS   = 2'd0,
    ROUTE_DIRECT = 2'd1,
    ROUTE_CHAIN  = 2'd2
  } route_e;

  // Sample on its way through the mixer
  typedef struct packed {
    route_e            route;
    logic [CH_W-1:0]   ch;
    logic              epoch;
    logic [GAIN_W-1:0] gain;
    logic [TS_W-1:0]   ts;
    sample_t           raw;
  } lane_t;

endpackage
