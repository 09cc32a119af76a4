// Test plan cover points at the block's ports

module hth_cov_points
  import hth_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic            i_s_tvalid,
    input logic            o_s_tready,
    input logic [CH_W-1:0] i_s_tdest,

    input logic                  i_psel,
    input logic                  i_penable,
    input logic                  i_pwrite,
    input logic [APB_ADDR_W-1:0] i_paddr,
    input logic [APB_DATA_W-1:0] i_pwdata,
    input logic                  o_pready,
    input logic [APB_DATA_W-1:0] o_prdata,
    input logic                  o_pslverr,

    input logic       o_m_awvalid,
    input logic       i_m_awready,
    input logic       o_m_wvalid,
    input logic       i_m_wready,
    input logic       o_m_wlast,
    input logic       i_m_bvalid,
    input logic       o_m_bready,
    input logic [1:0] i_m_bresp
);

  localparam logic [7:0] OFS_CTRL = 8'h00;
  localparam logic [7:0] OFS_STATUS = 8'h04;
  localparam logic [7:0] OFS_FFT_CFG = 8'h40;
  localparam logic [7:0] OFS_HOP = 8'h44;
  localparam logic [7:0] OFS_DET_CFG = 8'h48;
  localparam logic [7:0] OFS_RECORD_DROPS = 8'hCC;
  localparam logic [7:0] OFS_CONS_IDX = 8'hE4;
  localparam int unsigned OUTSTANDING_W = 5;

  typedef enum logic [2:0] {
    HOP_QUARTER,
    HOP_HALF,
    HOP_FULL,
    HOP_ODD,
    HOP_OTHER
  } hop_kind_e;

  typedef enum logic [2:0] {
    ERR_UNMAPPED,
    ERR_STATIC,
    ERR_RESERVATION,
    ERR_ENABLE,
    ERR_COMMIT,
    ERR_SHADOW,
    ERR_TABLE,
    ERR_OTHER
  } err_kind_e;

  // Decode the APB transfer
  logic apb_done;
  logic apb_write_ok;
  logic channel_access;
  logic [CH_W-1:0] channel;
  logic [7:0] offset;

  assign apb_done = i_psel && i_penable && o_pready;
  assign apb_write_ok = apb_done && i_pwrite && !o_pslverr;
  assign channel_access = i_paddr[15:11] == 5'b00010;
  assign channel = i_paddr[8+:CH_W];
  assign offset = i_paddr[7:0];

  // Track the shadow and committed grid of each channel
  logic [NUM_CH-1:0][LOG2N_W-1:0] shadow_log2n;
  logic [NUM_CH-1:0][HOP_W-1:0] shadow_hop;
  logic [NUM_CH-1:0][LOG2N_W-1:0] committed_log2n;
  logic [NUM_CH-1:0][HOP_W-1:0] committed_hop;
  logic [NUM_CH-1:0] drop_seen;
  logic [NUM_CH-1:0] fired_seen;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        shadow_log2n[ch] <= LOG2N_W'(LOG2N_MIN);
        shadow_hop[ch] <= HOP_W'(64);
        committed_log2n[ch] <= LOG2N_W'(LOG2N_MIN);
        committed_hop[ch] <= HOP_W'(64);
      end
      drop_seen  <= '0;
      fired_seen <= '0;
    end else if (apb_done && channel_access) begin
      if (apb_write_ok && offset == OFS_FFT_CFG) shadow_log2n[channel] <= i_pwdata[3:0];
      if (apb_write_ok && offset == OFS_HOP) shadow_hop[channel] <= i_pwdata[HOP_W-1:0];
      if (apb_write_ok && offset == OFS_CTRL && i_pwdata[1]) begin
        committed_log2n[channel] <= shadow_log2n[channel];
        committed_hop[channel] <= shadow_hop[channel];
        fired_seen[channel] <= 1'b0;
      end
      if (!i_pwrite && offset == OFS_RECORD_DROPS && o_prdata != '0) drop_seen[channel] <= 1'b1;
      if (!i_pwrite && offset == OFS_STATUS && o_prdata[4]) fired_seen[channel] <= 1'b1;
    end
  end

  // Classify the hop of the committed shadow
  hop_kind_e hop_kind;
  logic [HOP_W:0] frame_len;

  always_comb begin
    frame_len = (HOP_W + 1)'(1) << shadow_log2n[channel];
    if (shadow_hop[channel][0]) hop_kind = HOP_ODD;
    else if ({1'b0, shadow_hop[channel]} == frame_len >> 2) hop_kind = HOP_QUARTER;
    else if ({1'b0, shadow_hop[channel]} == frame_len >> 1) hop_kind = HOP_HALF;
    else if ({1'b0, shadow_hop[channel]} == frame_len) hop_kind = HOP_FULL;
    else hop_kind = HOP_OTHER;
  end

  // Classify a transfer that got PSLVERR
  err_kind_e err_kind;

  always_comb begin
    err_kind = ERR_OTHER;
    if (i_paddr[15:14] == 2'b01) err_kind = ERR_TABLE;
    else if (!channel_access) err_kind = ERR_UNMAPPED;
    else if (offset >= 8'h10 && offset <= 8'h24) err_kind = ERR_STATIC;
    else if (offset >= 8'h28 && offset <= 8'h30) err_kind = ERR_RESERVATION;
    else if (offset >= 8'h40 && offset <= 8'h54) err_kind = ERR_SHADOW;
    else if (offset == OFS_CTRL && i_pwrite && i_pwdata[1]) err_kind = ERR_COMMIT;
    else if (offset == OFS_CTRL && i_pwrite && i_pwdata[0]) err_kind = ERR_ENABLE;
    else if (offset > 8'hE4 || offset[1:0] != 2'b00) err_kind = ERR_UNMAPPED;
  end

  // Count the AXI bursts in flight
  logic aw_done;
  logic w_last_done;
  logic b_done;
  logic [OUTSTANDING_W-1:0] outstanding;
  logic signed [OUTSTANDING_W:0] w_ahead;

  assign aw_done = o_m_awvalid && i_m_awready;
  assign w_last_done = o_m_wvalid && i_m_wready && o_m_wlast;
  assign b_done = i_m_bvalid && o_m_bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding <= '0;
      w_ahead <= '0;
    end else begin
      outstanding <= outstanding + OUTSTANDING_W'(aw_done) - OUTSTANDING_W'(b_done);
      w_ahead <= w_ahead + (OUTSTANDING_W + 1)'(w_last_done) - (OUTSTANDING_W + 1)'(aw_done);
    end
  end

  // Remember what was in flight when reset came
  logic rst_n_r;
  logic burst_in_flight;

  always_ff @(posedge i_clk) rst_n_r <= i_rst_n;

  assign burst_in_flight = outstanding != '0 || o_m_awvalid || o_m_wvalid;

  // Flags sampled by the covergroups
  logic grid_changed;
  logic rearm_after_fired;
  logic commit_refused;
  logic restart_taken;

  assign grid_changed = shadow_log2n[channel] != committed_log2n[channel]
      || shadow_hop[channel] != committed_hop[channel];
  assign rearm_after_fired = fired_seen[channel];
  assign commit_refused = i_pwdata[1] && o_pslverr;
  assign restart_taken = i_pwdata[2] && !o_pslverr;

  // Grid and detector settings taken by a commit
  covergroup cg_commit;
    cp_log2n: coverpoint shadow_log2n[channel] {bins log2n[] = {[6 : 12]};}
    cp_hop: coverpoint hop_kind {
      bins quarter = {HOP_QUARTER};
      bins half = {HOP_HALF};
      bins full = {HOP_FULL};
      bins odd = {HOP_ODD};
    }
    cx_grid: cross cp_log2n, cp_hop;
    cp_grid_change: coverpoint grid_changed {bins kept = {1'b0}; bins changed = {1'b1};}
    cp_rearm: coverpoint rearm_after_fired {bins after_fired = {1'b1};}
  endgroup

  // Detector, trace mode, window table and raw records written
  covergroup cg_detector;
    cp_detector: coverpoint i_pwdata[5:4] {bins detector[] = {[0 : 2]};}
    cp_trace_mode: coverpoint i_pwdata[10:8] {bins mode[] = {[0 : 4]};}
  endgroup

  covergroup cg_fft_cfg;
    cp_raw: coverpoint i_pwdata[4] {bins trace = {1'b0}; bins raw = {1'b1};}
    cp_table: coverpoint i_pwdata[9:8] {bins table_index[] = {[0 : 3]};}
  endgroup

  // Refused and restarting control writes
  covergroup cg_ctrl;
    cp_commit: coverpoint commit_refused {bins refused = {1'b1};}
    cp_restart: coverpoint restart_taken {bins restart = {1'b1};}
  endgroup

  // Every kind of PSLVERR
  covergroup cg_pslverr;
    cp_kind: coverpoint err_kind {
      bins unmapped = {ERR_UNMAPPED};
      bins static_field = {ERR_STATIC};
      bins reservation = {ERR_RESERVATION};
      bins enable = {ERR_ENABLE};
      bins commit = {ERR_COMMIT};
      bins shadow_pending = {ERR_SHADOW};
      bins table_in_use = {ERR_TABLE};
    }
    cp_direction: coverpoint i_pwrite {bins read = {1'b0}; bins write = {1'b1};}
  endgroup

  // AXI write channel
  covergroup cg_axi;
    cp_outstanding: coverpoint outstanding {bins depth[] = {[0 : 8]};}
    cp_aw_stalled_w_ahead: coverpoint {
      o_m_awvalid && !i_m_awready && w_ahead > 0
    } {
      bins seen = {1'b1};
    }
    cp_w_during_aw_stall: coverpoint {
      o_m_awvalid && !i_m_awready && o_m_wvalid && i_m_wready
    } {
      bins seen = {1'b1};
    }
  endgroup

  covergroup cg_bresp;
    cp_resp: coverpoint i_m_bresp {
      bins okay = {2'b00}; bins slverr = {2'b10}; bins decerr = {2'b11};
    }
  endgroup

  // Ring full and the consumer catching up
  covergroup cg_ring;
    cp_drop_read: coverpoint {
      !i_pwrite && offset == OFS_RECORD_DROPS && o_prdata != '0
    } {
      bins seen = {1'b1};
    }
    cp_catch_up: coverpoint {
      i_pwrite && offset == OFS_CONS_IDX && drop_seen[channel]
    } {
      bins seen = {1'b1};
    }
  endgroup

  // Transfers in flight at reset
  covergroup cg_reset;
    cp_burst: coverpoint burst_in_flight {bins in_flight = {1'b1};}
    cp_apb: coverpoint i_psel {bins in_flight = {1'b1};}
    cp_stream: coverpoint i_s_tvalid {bins in_flight = {1'b1};}
  endgroup

  cg_commit cg_commit_inst = new();
  cg_detector cg_detector_inst = new();
  cg_fft_cfg cg_fft_cfg_inst = new();
  cg_ctrl cg_ctrl_inst = new();
  cg_pslverr cg_pslverr_inst = new();
  cg_axi cg_axi_inst = new();
  cg_bresp cg_bresp_inst = new();
  cg_ring cg_ring_inst = new();
  cg_reset cg_reset_inst = new();

  // Sample each group in the clock of its event. A group's own clocking event was
  // sampled by Verilator after the registers of that edge had been loaded, so a
  // commit saw its new grid, a refused commit its cleared PSLVERR and a reset its
  // cleared bursts. An always_ff block reads every value as it was before the edge.
  always_ff @(posedge i_clk) begin
    if (apb_write_ok && channel_access && offset == OFS_CTRL && i_pwdata[1]) cg_commit_inst.sample();
    if (apb_write_ok && channel_access && offset == OFS_DET_CFG) cg_detector_inst.sample();
    if (apb_write_ok && channel_access && offset == OFS_FFT_CFG) cg_fft_cfg_inst.sample();
    if (apb_done && i_pwrite && channel_access && offset == OFS_CTRL) cg_ctrl_inst.sample();
    if (apb_done && o_pslverr) cg_pslverr_inst.sample();
    if (i_rst_n) cg_axi_inst.sample();
    if (i_rst_n && b_done) cg_bresp_inst.sample();
    if (apb_done && channel_access && !o_pslverr) cg_ring_inst.sample();
    if (rst_n_r && !i_rst_n) cg_reset_inst.sample();
  end

endmodule

bind hth_rtsa hth_cov_points u_cov_points (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_s_tvalid(i_s_tvalid),
    .o_s_tready(o_s_tready),
    .i_s_tdest(i_s_tdest),
    .i_psel(i_psel),
    .i_penable(i_penable),
    .i_pwrite(i_pwrite),
    .i_paddr(i_paddr),
    .i_pwdata(i_pwdata),
    .o_pready(o_pready),
    .o_prdata(o_prdata),
    .o_pslverr(o_pslverr),
    .o_m_awvalid(o_m_awvalid),
    .i_m_awready(i_m_awready),
    .o_m_wvalid(o_m_wvalid),
    .i_m_wready(i_m_wready),
    .o_m_wlast(o_m_wlast),
    .i_m_bvalid(i_m_bvalid),
    .o_m_bready(o_m_bready),
    .i_m_bresp(i_m_bresp)
);
