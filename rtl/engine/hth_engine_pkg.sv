// Engine constants and types

package hth_engine_pkg;

  import hth_pkg::*;

  // Sets and banks
  localparam int unsigned ENG_BANKS = 8;
  localparam int unsigned BANK_W = 3;
  // Keep the address width even, so the digit maps see whole digits at m = 13
  localparam int unsigned ENG_ADDR_W = 14;
  localparam int unsigned ENG_ROWS = N_MAX / ENG_BANKS;
  localparam int unsigned ENG_ROW_W = $clog2(ENG_ROWS);
  localparam int unsigned WORD_W = 2 * DATA_W;
  localparam int unsigned GROUP_W = ENG_ROW_W + 1;

  // Stage control
  localparam int unsigned STAGE_W = 3;
  localparam int unsigned SHIFT_W = 2;
  localparam int unsigned BOUND_W = 18;
  localparam int signed DATA_MAX = 131071;

  // Butterfly arithmetic
  localparam int unsigned SUM_W = DATA_W + 2;
  localparam int unsigned PROD_W = SUM_W + TW_W;
  localparam int unsigned ACC_W = PROD_W + 1;

  // Twiddles
  localparam int unsigned NUM_TWID = 6;
  localparam int unsigned TW_CNT_W = 11;
  localparam int unsigned TW_IDX_W = 13;
  localparam int unsigned TW_OCT_W = 11;
  localparam int unsigned TW_COS_W = 17;
  localparam int unsigned TW_SIN_W = 16;
  localparam int unsigned TW_ROM_W = TW_COS_W + TW_SIN_W;

  typedef logic [BANK_W-1:0] bank_t;

endpackage
