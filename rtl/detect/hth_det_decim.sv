// Bin decimation with peak, sample and average detectors

module hth_det_decim
  import hth_pkg::*;
#(
    parameter int unsigned WORD_ADDR_W = TP_W - 3,
    parameter int unsigned ROW_W = LOG2N_MAX - 3
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                         i_clear,
    input logic                         i_valid,
    input logic                         i_last,
    input logic [ROW_W-1:0]             i_row,
    input logic [LANES-1:0][TVAL_W-1:0] i_log,

    input logic      [    LOG2N_W-1:0] i_log2d,
    input det_mode_e                   i_det_mode,
    input logic      [WORD_ADDR_W-1:0] i_word_base,

    output logic                               o_word_valid,
    output logic [WORD_ADDR_W-1:0]             o_word_addr,
    output logic                               o_word_first,
    output logic                               o_word_last,
    output logic [      LANES-1:0][TVAL_W-1:0] o_word
);

  localparam int unsigned LVL_W = TVAL_W + 3;
  // Hold the sum of the largest group, N_MAX / 2^LOG2P_MIN values of TVAL_W bits
  localparam int unsigned ACC_W = TVAL_W + LOG2N_MAX - LOG2P_MIN;

  // Group reduction
  logic [            3:0][ LVL_W-1:0] pair_val;
  logic [            1:0][ LVL_W-1:0] quad_val;
  logic [            3:0][ LVL_W-1:0] red_pair_r;
  logic [            1:0][ LVL_W-1:0] red_quad_r;
  logic [      LANES-1:0][TVAL_W-1:0] red_log_r;
  logic                               red_valid_r;
  logic                               red_last_r;
  logic [      ROW_W-1:0]             red_row_r;
  logic [      LVL_W-1:0]             oct_val;
  logic [      LANES-1:0][ LVL_W-1:0] lvl_val;
  logic [      LANES-1:0][ LVL_W-1:0] d1_val_r;
  logic                               d1_valid_r;
  logic                               d1_last_r;
  logic [      ROW_W-1:0]             d1_row_r;

  // Points
  logic [      ROW_W-1:0]             grp_mask;
  logic                               grp_first;
  logic                               grp_last;
  logic [      ACC_W-1:0]             acc_r;
  logic [      ACC_W-1:0]             acc_nxt;
  logic [      LANES-1:0][TVAL_W-1:0] pts;
  logic                               pts_valid;
  logic [            1:0]             kcode;
  logic [      LANES-1:0][TVAL_W-1:0] d2_pts_r;
  logic                               d2_valid_r;
  logic                               d2_last_r;
  logic [            1:0]             d2_kcode_r;

  // Words
  logic [      LANES-1:1][TVAL_W-1:0] word_r;
  logic [      LANES-1:0][TVAL_W-1:0] word_nxt;
  logic [            3:0]             fill_r;
  logic [            3:0]             npts;
  logic                               word_done;
  logic [WORD_ADDR_W-1:0]             word_idx_r;

  // Reduce groups of two, four and eight bins
  function automatic logic [LVL_W-1:0] combine(input det_mode_e mode, input logic [LVL_W-1:0] a,
                                               input logic [LVL_W-1:0] b);
    case (mode)
      DET_PEAK:    return (b > a) ? b : a;
      DET_AVERAGE: return a + b;
      default:     return a;
    endcase
  endfunction

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      pair_val[i] = combine(i_det_mode, LVL_W'(i_log[2*i]), LVL_W'(i_log[2*i+1]));
    end
    for (int i = 0; i < 2; i++) begin
      quad_val[i] = combine(i_det_mode, pair_val[2*i], pair_val[2*i+1]);
    end
  end

  // Register pairs and quads, then finish the octet and pick the level
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      red_valid_r <= 1'b0;
    end else begin
      red_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    red_log_r  <= i_log;
    red_pair_r <= pair_val;
    red_quad_r <= quad_val;
    red_last_r <= i_last;
    red_row_r  <= i_row;
  end

  always_comb begin
    oct_val = combine(i_det_mode, red_quad_r[0], red_quad_r[1]);
    lvl_val = '0;
    case (i_log2d)
      4'd0: begin
        for (int i = 0; i < LANES; i++) begin
          lvl_val[i] = LVL_W'(red_log_r[i]);
        end
      end
      4'd1: begin
        for (int i = 0; i < 4; i++) begin
          lvl_val[i] = red_pair_r[i];
        end
      end
      4'd2: begin
        lvl_val[0] = red_quad_r[0];
        lvl_val[1] = red_quad_r[1];
      end
      default: lvl_val[0] = oct_val;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d1_valid_r <= 1'b0;
    end else begin
      d1_valid_r <= red_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    d1_val_r  <= lvl_val;
    d1_last_r <= red_last_r;
    d1_row_r  <= red_row_r;
  end

  // Accumulate over rows when a point spans more than one row
  assign grp_mask  = ROW_W'((1 << (i_log2d - 4'd3)) - 1);
  assign grp_first = (d1_row_r & grp_mask) == '0;
  assign grp_last  = (d1_row_r & grp_mask) == grp_mask;

  always_comb begin
    if (grp_first) begin
      acc_nxt = ACC_W'(d1_val_r[0]);
    end else begin
      case (i_det_mode)
        DET_PEAK:    acc_nxt = (ACC_W'(d1_val_r[0]) > acc_r) ? ACC_W'(d1_val_r[0]) : acc_r;
        DET_AVERAGE: acc_nxt = acc_r + ACC_W'(d1_val_r[0]);
        default:     acc_nxt = acc_r;
      endcase
    end
  end

  always_comb begin
    pts = '0;
    if (i_log2d <= 4'd3) begin
      for (int i = 0; i < LANES; i++) begin
        pts[i] = (i_det_mode == DET_AVERAGE) ? TVAL_W'(d1_val_r[i] >> i_log2d) :
            TVAL_W'(d1_val_r[i]);
      end
      pts_valid = d1_valid_r;
      kcode = (i_log2d == 4'd3) ? 2'd0 : 2'(2'd3 - i_log2d[1:0]);
    end else begin
      pts[0] = (i_det_mode == DET_AVERAGE) ? TVAL_W'(acc_nxt >> i_log2d) : TVAL_W'(acc_nxt);
      pts_valid = d1_valid_r && grp_last;
      kcode = 2'd0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d2_valid_r <= 1'b0;
    end else begin
      d2_valid_r <= pts_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (d1_valid_r) begin
      acc_r <= acc_nxt;
    end
    d2_pts_r   <= pts;
    d2_last_r  <= d1_last_r;
    d2_kcode_r <= kcode;
  end

  // Shift points into eight-point words
  assign npts = 4'd1 << d2_kcode_r;
  always_comb begin
    case (d2_kcode_r)
      2'd3:    word_nxt = d2_pts_r;
      2'd2:    word_nxt = {d2_pts_r[3:0], word_r[7:4]};
      2'd1:    word_nxt = {d2_pts_r[1:0], word_r[7:2]};
      default: word_nxt = {d2_pts_r[0], word_r[7:1]};
    endcase
  end
  assign word_done    = d2_valid_r && (fill_r + npts == 4'd8);

  assign o_word_valid = word_done;
  assign o_word_addr  = i_word_base + word_idx_r;
  assign o_word_first = (word_idx_r == '0);
  assign o_word_last  = d2_last_r;
  assign o_word       = word_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r     <= '0;
      word_idx_r <= '0;
    end else begin
      if (i_clear) begin
        fill_r     <= '0;
        word_idx_r <= '0;
      end else if (d2_valid_r) begin
        fill_r <= word_done ? '0 : fill_r + npts;
        if (word_done) begin
          word_idx_r <= word_idx_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (d2_valid_r) begin
      word_r <= word_nxt[LANES-1:1];
    end
  end


`ifndef SYNTHESIS
  a_group_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> 32'(i_log2d) <= LOG2N_MAX - LOG2P_MIN)
  else $error("hth_det_decim: groups of 2^%0d bins overflow the sum", i_log2d);
  a_word_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) d2_valid_r && d2_last_r |-> word_done)
  else $error("hth_det_decim: frame ended inside a word");
`endif

endmodule
