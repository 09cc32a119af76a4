// Register map

// Global registers
localparam bit [15:0] R_ID = 16'h0000;
localparam bit [15:0] R_VERSION = 16'h0004;
localparam bit [15:0] R_CH_STATE = 16'h0008;
localparam bit [15:0] R_IRQ_STATUS = 16'h000C;
localparam bit [15:0] R_ADM_USED = 16'h0010;
localparam bit [15:0] R_ADM_LIMIT = 16'h0014;
localparam bit [15:0] R_ADM_BEATS = 16'h0018;
localparam bit [15:0] R_COST = 16'h0020;

localparam bit [31:0] ID_VALUE = 32'h4852_5441;
localparam bit [31:0] VERSION_VALUE = 32'h0001_0000;
localparam bit [31:0] ADM_LIMIT_VALUE = 32'd117964;
localparam bit [31:0] ADM_BEAT_LIMIT = 32'd58982;
localparam int ADM_CHECK_CYCLES = 160;

// Channel registers
localparam bit [7:0] C_CTRL = 8'h00;
localparam bit [7:0] C_STATUS = 8'h04;
localparam bit [7:0] C_EVENTS = 8'h08;
localparam bit [7:0] C_IRQ_EN = 8'h0C;
localparam bit [7:0] C_FS_PART = 8'h10;
localparam bit [7:0] C_TR_PART = 8'h14;
localparam bit [7:0] C_RING_BASE = 8'h18;
localparam bit [7:0] C_RING_CFG = 8'h1C;
localparam bit [7:0] C_CAP_BASE = 8'h20;
localparam bit [7:0] C_CAP_SIZE = 8'h24;
localparam bit [7:0] C_RESERVE = 8'h28;
localparam bit [7:0] C_PERIOD = 8'h2C;
localparam bit [7:0] C_QUANTUM = 8'h30;
localparam bit [7:0] C_FFT_CFG = 8'h40;
localparam bit [7:0] C_HOP = 8'h44;
localparam bit [7:0] C_DET_CFG = 8'h48;
localparam bit [7:0] C_TRIG_CFG = 8'h4C;
localparam bit [7:0] C_PRE = 8'h50;
localparam bit [7:0] C_POST = 8'h54;
localparam bit [7:0] C_COMMITTED = 8'h80;
localparam bit [7:0] C_DISCARDS = 8'hC0;
localparam bit [7:0] C_SAMPLE_DROPS = 8'hC4;
localparam bit [7:0] C_FRAME_DROPS = 8'hC8;
localparam bit [7:0] C_RECORD_DROPS = 8'hCC;
localparam bit [7:0] C_AXI_ERRORS = 8'hD0;
localparam bit [7:0] C_RECORDS = 8'hD4;
localparam bit [7:0] C_TRIGGERS = 8'hD8;
localparam bit [7:0] C_FRAMES = 8'hDC;
localparam bit [7:0] C_PROD_IDX = 8'hE0;
localparam bit [7:0] C_CONS_IDX = 8'hE4;
localparam bit [7:0] C_CAPTURES = 8'hE8;
localparam bit [7:0] C_CAP_SKIPS = 8'hEC;

// Control, status and event bits
localparam int CTRL_ENABLE = 0;
localparam int CTRL_COMMIT = 1;
localparam int CTRL_RESTART = 2;

localparam int ST_ENABLED = 0;
localparam int ST_DRAINING = 1;
localparam int ST_COMMIT_PENDING = 2;
localparam int ST_ARMED = 3;
localparam int ST_FIRED = 4;
localparam int ST_CAPTURE_ACTIVE = 5;

localparam int EV_REC_DONE = 0;
localparam int EV_TRIGGER = 1;
localparam int EV_CAP_DONE = 2;
localparam int EV_FRAME_DROP = 3;
localparam int EV_SAMPLE_DROP = 4;
localparam int EV_REC_DROP = 5;
localparam int EV_CFG_ERR = 6;
localparam int EV_AXI_ERR = 7;
localparam int EV_ADM_REFUSED = 8;
localparam int EV_CAP_SKIPPED = 9;
localparam int EV_DISCARD = 10;
localparam int EV_COUNT = 11;

// Address windows
localparam bit [15:0] TABLE_BASE = 16'h4000;
localparam bit [15:0] MASK_BASE = 16'h8000;

function automatic bit [15:0] ch_addr(int ch, bit [7:0] offset);
  return 16'h1000 + 16'(ch) * 16'h0100 + 16'(offset);
endfunction

// Field packing
function automatic bit [31:0] fft_cfg_word(int log2n, bit raw, int table_id, int win_base);
  return (32'(log2n) & 32'hF) | (32'(raw) << 4) | ((32'(table_id) & 32'h3) << 8) |
      ((32'(win_base) & 32'h3F) << 16);
endfunction

function automatic bit [31:0] det_cfg_word(int log2p, int detector, int trace_mode, int avg_shift);
  return (32'(log2p) & 32'hF) | ((32'(detector) & 32'h3) << 4) |
      ((32'(trace_mode) & 32'h7) << 8) | ((32'(avg_shift) & 32'hF) << 12);
endfunction

function automatic bit [31:0] fs_part_word(int base, int count);
  return (32'(base) & 32'h3F) | ((32'(count) & 32'h7F) << 8);
endfunction

function automatic bit [31:0] tr_part_word(int base, int size);
  return (32'(base) & 32'h1FFF) | ((32'(size) & 32'h3FFF) << 16);
endfunction

function automatic bit [31:0] ring_cfg_word(int slot_log2, int slot_count);
  return (32'(slot_log2) & 32'h1F) | ((32'(slot_count) & 32'hFFFF) << 16);
endfunction

// Persistence histogram registers, fields and events
localparam bit [7:0] C_HIST_PART = 8'h34;
localparam bit [7:0] C_HIST_RING_BASE = 8'h38;
localparam bit [7:0] C_HIST_RING_CFG = 8'h3C;
localparam bit [7:0] C_HIST_CFG = 8'h58;
localparam bit [7:0] C_HIST_PERIOD = 8'h5C;
localparam bit [7:0] C_HIST_SKIPS = 8'hA0;
localparam bit [7:0] C_HIST_PROD_IDX = 8'hF0;
localparam bit [7:0] C_HIST_CONS_IDX = 8'hF4;
localparam bit [7:0] C_HIST_RECORDS = 8'hF8;
localparam bit [7:0] C_HIST_DROPS = 8'hFC;

localparam bit [31:0] HIST_CFG_RESET = 32'h40;
localparam bit [31:0] HIST_PERIOD_RESET = 32'h1;

localparam int ST_HIST_BUSY = 6;

localparam int EV_HIST_DONE = 11;
localparam int EV_HIST_DROP = 12;
localparam int EV_HIST_SKIP = 13;
localparam int EV_HIST_FREE = 14;
localparam int EV_ALL_COUNT = 16;

function automatic bit [31:0] hist_cfg_word(bit en, int log2r, int step, int floor);
  return 32'(en) | ((32'(log2r) & 32'hF) << 4) | ((32'(step) & 32'hF) << 8) |
      ((32'(floor) & 32'hFFFF) << 16);
endfunction

function automatic bit [31:0] hist_part_word(int base, int count);
  return (32'(base) & 32'h1F) | ((32'(count) & 32'h3F) << 8);
endfunction

// Zoom registers, fields and event
localparam bit [7:0] C_ZOOM_CFG = 8'h60;
localparam bit [7:0] C_ZOOM_FREQ = 8'h64;
localparam bit [7:0] C_ZOOM_COMMITTED = 8'hA8;
localparam bit [7:0] C_ZOOM_SATS = 8'hB0;
localparam bit [7:0] C_ZOOM_STATUS = 8'hB4;

localparam int EV_ZOOM_SAT = 15;

// A pass-through sample taken at edge T is offered to the intake in the cycle
// that begins at edge T + ZOOM_PASS_LAT, so the intake takes it one edge later.
localparam int ZOOM_PASS_LAT = 9;

function automatic bit [31:0] zoom_cfg_word(bit en, int log2d, int gain);
  return 32'(en) | ((32'(log2d) & 32'hF) << 4) | ((32'(gain) & 32'h7) << 8);
endfunction
