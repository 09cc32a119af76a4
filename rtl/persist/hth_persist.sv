// Persistence histograms

module hth_persist
  import hth_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic         [ NUM_CH-1:0]            i_enable,
    input  logic         [ NUM_CH-1:0]            i_ch_busy,
    input  hist_cfg_t    [ NUM_CH-1:0]            i_hist_cfg,
    input  hist_static_t [ NUM_CH-1:0]            i_hist_static,
    input  logic         [ NUM_CH-1:0]            i_hist_take,
    input  logic         [ NUM_CH-1:0][SEQ_W-1:0] i_arm_seq,
    input  trig_pt_t     [NUM_ENG-1:0]            i_hist_pt,
    output logic                                  o_hist_valid,
    input  logic                                  i_hist_ready,
    output rec_beat_t                             o_hist,
    input  logic         [ NUM_CH-1:0]            i_hist_done,
    output logic         [ NUM_CH-1:0]            o_geom_busy,
    output logic         [ NUM_CH-1:0]            o_hist_busy,
    output hist_evt_t    [ NUM_CH-1:0]            o_evt
);

  // Hold the outputs idle
  assign o_hist_valid = 1'b0;
  assign o_hist       = '0;
  assign o_geom_busy  = '0;
  assign o_hist_busy  = '0;
  assign o_evt        = '0;

  logic unused;
  assign unused = ^{i_clk, i_rst_n, i_enable, i_ch_busy, i_hist_cfg, i_hist_static, i_hist_take,
                    i_arm_seq, i_hist_pt, i_hist_ready, i_hist_done};

endmodule
