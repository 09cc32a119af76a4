// Persistence histogram types

package hth_persist_pkg;
  import hth_pkg::*;

  // Cells and the access wheel
  localparam int unsigned CELL_W = 16;
  localparam int unsigned BANK_W = 4;
  localparam int unsigned WHEEL_W = 3;
  localparam int unsigned PORTS = 16;
  localparam int unsigned LANES_UPD = 2;
  localparam int unsigned UPD_LAT = 3;

  // Port offsets on the wheel: port o reaches bank (2 * wheel + o) mod 16
  localparam logic [BANK_W-1:0] OFF_RO_WR = 4'd4;
  localparam logic [BANK_W-1:0] OFF_RO_RD = 4'd6;
  localparam logic [BANK_W-1:0] OFF_CLR = 4'd12;

  // Point buffer of one update lane, four cells a row
  localparam int unsigned LB_ROWS = 256;
  localparam int unsigned LB_ENT = 4 * LB_ROWS;
  localparam int unsigned ENT_W = 12;

  // Closed-record header fields, also the running accumulator of the active page
  typedef struct packed {
    logic [LOG2N_W-1:0]   log2n;
    logic                 w_known;
    logic [LOG2P_W-1:0]   log2w;
    logic [SEQ_W-1:0]     first_seq;
    logic [TS_W-1:0]      first_ts;
    logic [SEQ_W-1:0]     last_seq;
    logic [TS_W-1:0]      last_ts;
    logic [HCELL_W-1:0]   counted;
    logic [31:0]          skipped;
    logic [HSTEP_W-1:0]   step;
    logic [LOG2R_W-1:0]   log2r;
    logic [TVAL_W-1:0]    floor;
    logic [HPERIOD_W-1:0] period;
    logic                 early;
    logic                 final_rec;
    logic                 page;
  } hist_hdr_t;

  // First beat of a frame, as the channel control sees it
  typedef struct packed {
    logic               valid;
    logic [CH_W-1:0]    ch;
    logic [SEQ_W-1:0]   seq;
    logic [TS_W-1:0]    ts;
    logic [LOG2N_W-1:0] log2n;
    logic [LOG2P_W-1:0] log2p;
  } hist_first_t;

  // Decision for a frame: page and geometry of its cells
  typedef struct packed {
    logic               count;
    logic [CELL_W-1:0]  page_base;
    logic [TVAL_W-1:0]  floor;
    logic [HSTEP_W-1:0] step;
    logic [LOG2R_W-1:0] log2r;
    logic [LOG2P_W-1:0] log2w;
  } hist_dec_t;

  // Wrapped order of sequence numbers: a at or after b
  function automatic logic seq_ge(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;
    diff = a - b;
    return !diff[SEQ_W-1];
  endfunction

  // First cell of a page
  function automatic logic [CELL_W-1:0] page_base_of(
      input logic [HGRAN_W-1:0] gran, input logic [HGCNT_W-1:0] count, input logic page);
    logic [CELL_W-1:0] base;
    logic [CELL_W-1:0] half;
    base = CELL_W'(gran) << 11;
    half = CELL_W'(count) << 10;
    return page ? base + half : base;
  endfunction

endpackage
