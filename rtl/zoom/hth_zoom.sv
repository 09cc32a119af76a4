// Zoom unit

module hth_zoom
  import hth_pkg::*;
  import hth_zoom_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic            i_s_tvalid,
    output logic            o_s_tready,
    input  logic [    31:0] i_s_tdata,
    input  logic [CH_W-1:0] i_s_tdest,
    input  logic [TS_W-1:0] i_s_tuser,

    input logic      [NUM_CH-1:0] i_enable,
    input zoom_cfg_t [NUM_CH-1:0] i_zoom_cfg,
    input logic      [NUM_CH-1:0] i_restart,

    output logic               o_smp_valid,
    output zsmp_t              o_smp,
    output logic  [NUM_CH-1:0] o_sat
);

  // Distributed reset
  logic rst_n;

  hth_rst_dist #(
      .STAGES(2)
  ) u_rst (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_n)
  );

  assign o_s_tready = rst_n && i_rst_n;

  // Input register
  logic            in_valid_r;
  logic [CH_W-1:0] in_ch_r;
  logic [    31:0] in_data_r;
  logic [TS_W-1:0] in_ts_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_s_tvalid && o_s_tready;
    end
  end

  always_ff @(posedge i_clk) begin
    in_ch_r   <= i_s_tdest;
    in_data_r <= i_s_tdata;
    in_ts_r   <= i_s_tuser;
  end

  // Channel state
  logic      [NUM_CH-1:0]             en_r;
  logic      [NUM_CH-1:0]             pend_r;
  logic      [NUM_CH-1:0]             pend_nxt;
  logic      [NUM_CH-1:0]             epoch_r;
  logic      [NUM_CH-1:0]             epoch_nxt;
  zoom_cfg_t [NUM_CH-1:0]             set_r;
  zoom_cfg_t [NUM_CH-1:0]             set_nxt;
  logic      [NUM_CH-1:0][FREQ_W-1:0] phase_r;
  logic      [NUM_CH-1:0][FREQ_W-1:0] phase_nxt;

  logic                               take;
  logic                               in_en;
  zoom_cfg_t                          in_set;
  logic                               in_epoch;
  logic      [FREQ_W-1:0]             in_phase;
  route_e                             in_route;

  // Restart at the channel's next enabled sample
  assign take     = in_valid_r && en_r[in_ch_r] && pend_r[in_ch_r];
  assign in_en    = en_r[in_ch_r];
  assign in_set   = take ? i_zoom_cfg[in_ch_r] : set_r[in_ch_r];
  assign in_epoch = epoch_r[in_ch_r] ^ take;
  assign in_phase = take ? '0 : phase_r[in_ch_r];

  always_comb begin
    if (!in_en || !in_set.en) begin
      in_route = ROUTE_PASS;
    end else if (in_set.log2d == '0) begin
      in_route = ROUTE_DIRECT;
    end else begin
      in_route = ROUTE_CHAIN;
    end
  end

  // Take sets, flip epochs, advance phases, drop the zoom state of disabled channels
  always_comb begin
    pend_nxt  = (pend_r & ~(NUM_CH'(take) << in_ch_r)) | i_restart;
    epoch_nxt = epoch_r;
    set_nxt   = set_r;
    phase_nxt = phase_r;
    for (int c = 0; c < NUM_CH; c++) begin
      if (!en_r[c] && set_r[c].en) begin
        set_nxt[c].en = 1'b0;
      end
    end
    if (take) begin
      epoch_nxt[in_ch_r] = in_epoch;
      set_nxt[in_ch_r]   = in_set;
    end
    if (in_valid_r && in_route != ROUTE_PASS) begin
      phase_nxt[in_ch_r] = in_phase + in_set.freq;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      en_r    <= '0;
      pend_r  <= '0;
      epoch_r <= '0;
      set_r   <= '0;
      phase_r <= '0;
    end else begin
      en_r    <= i_enable;
      pend_r  <= pend_nxt;
      epoch_r <= epoch_nxt;
      set_r   <= set_nxt;
      phase_r <= phase_nxt;
    end
  end

  // Mixer lane
  logic  [MIX_LAT-1:0] lane_valid_r;
  lane_t [MIX_LAT-1:0] lane_r;
  lane_t               in_lane;

  assign in_lane = '{
          route: in_route,
          ch: in_ch_r,
          epoch: in_epoch,
          gain: in_set.gain,
          ts: in_ts_r,
          raw: in_data_r
      };

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      lane_valid_r <= '0;
    end else begin
      lane_valid_r <= {lane_valid_r[MIX_LAT-2:0], in_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    lane_r <= {lane_r[MIX_LAT-2:0], in_lane};
  end

  // Merge register
  logic  mrg_valid_r;
  lane_t mrg_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      mrg_valid_r <= 1'b0;
    end else begin
      mrg_valid_r <= lane_valid_r[MIX_LAT-1] && lane_r[MIX_LAT-1].route == ROUTE_PASS;
    end
  end

  always_ff @(posedge i_clk) begin
    mrg_r <= lane_r[MIX_LAT-1];
  end

  // Gain stages
  logic  [GAIN_LAT-1:0] out_valid_r;
  lane_t [GAIN_LAT-1:0] out_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      out_valid_r <= '0;
    end else begin
      out_valid_r <= {out_valid_r[GAIN_LAT-2:0], mrg_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    out_r <= {out_r[GAIN_LAT-2:0], mrg_r};
  end

  assign o_smp_valid = out_valid_r[GAIN_LAT-1];
  assign o_smp = '{
          ch: out_r[GAIN_LAT-1].ch,
          data: out_r[GAIN_LAT-1].raw,
          ts: out_r[GAIN_LAT-1].ts,
          epoch: out_r[GAIN_LAT-1].epoch
      };
  assign o_sat = '0;

`ifndef SYNTHESIS
  initial begin
    assert (PASS_LAT == ZOOM_PASS_LAT)
    else $error("hth_zoom: pass-through latency %0d, package says %0d", PASS_LAT, ZOOM_PASS_LAT);
  end

  a_tready_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_s_tready)
  else $error("hth_zoom: TREADY high in reset");
  a_restart_enabled :
  assert property (@(posedge i_clk) disable iff (!rst_n) take |-> in_en)
  else $error("hth_zoom: restart of a disabled channel");
`endif

endmodule
