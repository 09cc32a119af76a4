// Persistence histograms

module hth_persist
  import hth_pkg::*;
  import hth_persist_pkg::*;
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

  logic rst_n;

  // Registered reset
  hth_rst_dist u_rst_dist (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_n)
  );

  localparam int unsigned ROW_W = $clog2(HS_BANK_CELLS);
  localparam int unsigned NUM_LANES = NUM_ENG * LANES_UPD;

  // Wheel ports
  logic        [  WHEEL_W-1:0]                                       wheel;
  logic        [    PORTS-1:0]                                       port_en;
  logic        [    PORTS-1:0]                                       port_we;
  logic        [    PORTS-1:0][    ROW_W-1:0]                        port_addr;
  logic        [    PORTS-1:0][  HCELL_W-1:0]                        port_wdata;
  logic        [    PORTS-1:0][  HCELL_W-1:0]                        port_rdata;

  // Intake and lanes
  hist_first_t [  NUM_ENG-1:0]                                       first;
  logic        [  NUM_ENG-1:0]                                       room;
  hist_dec_t   [  NUM_ENG-1:0]                                       dec;
  logic        [  NUM_ENG-1:0][    ENT_W-1:0]                        resv_ent;
  logic        [  NUM_ENG-1:0][LANES_UPD-1:0]                        lane_wr;
  logic        [  NUM_ENG-1:0][LANES_UPD-1:0][      3:0][CELL_W-1:0] lane_cells;
  logic        [  NUM_ENG-1:0][LANES_UPD-1:0][ENT_W-1:0]             lane_rd_ent;
  logic        [  NUM_ENG-1:0][LANES_UPD-1:0][ENT_W-1:0]             lane_done_ent;
  logic        [NUM_LANES-1:0]                                       upd_rd_en;
  logic        [NUM_LANES-1:0][    ROW_W-1:0]                        upd_rd_addr;
  logic        [NUM_LANES-1:0]                                       upd_wr_en;
  logic        [NUM_LANES-1:0][    ROW_W-1:0]                        upd_wr_addr;
  logic        [NUM_LANES-1:0][  HCELL_W-1:0]                        upd_wr_data;

  // Channel controls
  hist_dec_t   [   NUM_CH-1:0]                                       ch_dec;
  logic        [   NUM_CH-1:0]                                       clear_req;
  logic        [   NUM_CH-1:0]                                       clear_done;
  logic        [   NUM_CH-1:0]                                       job_req;
  hist_hdr_t   [   NUM_CH-1:0]                                       job_hdr;
  logic        [   NUM_CH-1:0]                                       job_grant;
  logic        [   NUM_CH-1:0]                                       job_done;

  // Clearing
  logic                                                              clr_start;
  logic        [     CH_W-1:0]                                       clr_pick;
  logic        [     CH_W-1:0]                                       clr_ch_r;
  logic                                                              clr_busy;
  logic                                                              clr_done;
  logic        [          3:0]                                       clr_en;
  logic        [          3:0][    ROW_W-1:0]                        clr_addr;

  // Readout
  logic                                                              ro_start;
  logic        [     CH_W-1:0]                                       ro_pick;
  logic        [     CH_W-1:0]                                       ro_last_r;
  logic                                                              ro_busy;
  logic                                                              ro_page_done;
  logic        [     CH_W-1:0]                                       ro_page_ch;
  logic                                                              ro_rd_en;
  logic        [    ROW_W-1:0]                                       ro_rd_addr;
  logic                                                              ro_wr_en;
  logic        [    ROW_W-1:0]                                       ro_wr_addr;

  hth_persist_banks #(
      .ROW_W(ROW_W)
  ) u_banks (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .o_wheel(wheel),
      .i_en   (port_en),
      .i_we   (port_we),
      .i_addr (port_addr),
      .i_wdata(port_wdata),
      .o_rdata(port_rdata)
  );

  // Take the points of each pipeline
  for (genvar p = 0; p < NUM_ENG; p++) begin : g_pipe
    hth_persist_in #(
        .ROW_W(ROW_W)
    ) u_in (
        .i_clk        (i_clk),
        .i_rst_n      (rst_n),
        .i_pt         (i_hist_pt[p]),
        .o_first      (first[p]),
        .o_room       (room[p]),
        .i_dec        (dec[p]),
        .o_resv_ent   (resv_ent[p]),
        .o_lane_wr    (lane_wr[p]),
        .o_lane_cells (lane_cells[p]),
        .i_lane_rd_ent(lane_rd_ent[p])
    );

    assign dec[p] = ch_dec[first[p].ch];

    // Pipeline p reads at ports 8p and 8p + 1 and writes back six ports earlier
    for (genvar l = 0; l < LANES_UPD; l++) begin : g_lane
      hth_persist_lane #(
          .ROW_W (ROW_W),
          .RD_OFF(BANK_W'(8 * p + l))
      ) u_lane (
          .i_clk     (i_clk),
          .i_rst_n   (rst_n),
          .i_wheel   (wheel),
          .i_wr_valid(lane_wr[p][l]),
          .i_wr_cells(lane_cells[p][l]),
          .o_rd_ent  (lane_rd_ent[p][l]),
          .o_done_ent(lane_done_ent[p][l]),
          .o_rd_en   (upd_rd_en[2*p+l]),
          .o_rd_addr (upd_rd_addr[2*p+l]),
          .i_rdata   (port_rdata[8*p+l]),
          .o_wr_en   (upd_wr_en[2*p+l]),
          .o_wr_addr (upd_wr_addr[2*p+l]),
          .o_wr_data (upd_wr_data[2*p+l])
      );
    end
  end

  // Control each channel's pages
  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    hth_persist_chan #(
        .CH(CH_W'(c))
    ) u_chan (
        .i_clk       (i_clk),
        .i_rst_n     (rst_n),
        .i_enable    (i_enable[c]),
        .i_ch_busy   (i_ch_busy[c]),
        .i_hist_cfg  (i_hist_cfg[c]),
        .i_part_base (i_hist_static[c].base),
        .i_part_count(i_hist_static[c].count),
        .i_hist_take (i_hist_take[c]),
        .i_arm_seq   (i_arm_seq[c]),
        .i_first     (first),
        .i_room      (room),
        .o_dec       (ch_dec[c]),
        .i_resv_ent  (resv_ent),
        .i_done_ent  (lane_done_ent),
        .o_clear_req (clear_req[c]),
        .i_clear_done(clear_done[c]),
        .o_job_req   (job_req[c]),
        .o_job_hdr   (job_hdr[c]),
        .i_job_grant (job_grant[c]),
        .i_job_done  (job_done[c]),
        .i_hist_done (i_hist_done[c]),
        .o_geom_busy (o_geom_busy[c]),
        .o_hist_busy (o_hist_busy[c]),
        .o_evt       (o_evt[c])
    );
  end

  // Clear one channel's partition at a time, round robin after the channel cleared last
  always_comb begin
    clr_pick = clr_ch_r;
    for (int k = NUM_CH; k >= 1; k--) begin
      logic [CH_W-1:0] c;
      c = clr_ch_r + CH_W'(k);
      if (clear_req[c]) begin
        clr_pick = c;
      end
    end
  end

  // Skip the cycle of a done, when the finished channel still asks
  assign clr_start = |clear_req && !clr_busy && !clr_done;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      clr_ch_r <= '0;
    end else if (clr_start) begin
      clr_ch_r <= clr_pick;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      clear_done[c] = clr_done && clr_ch_r == CH_W'(c);
    end
  end

  hth_persist_clear #(
      .ROW_W(ROW_W)
  ) u_clear (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_start    (clr_start),
      .i_row_first(ROW_W'(i_hist_static[clr_pick].base) << 7),
      .i_rows     ((ROW_W + 1)'(i_hist_static[clr_pick].count) << 7),
      .o_busy     (clr_busy),
      .o_done     (clr_done),
      .o_en       (clr_en),
      .o_addr     (clr_addr)
  );

  // Pick the next readout round robin, after the channel read last
  always_comb begin
    ro_pick = ro_last_r;
    for (int k = NUM_CH; k >= 1; k--) begin
      logic [CH_W-1:0] c;
      c = ro_last_r + CH_W'(k);
      if (job_req[c]) begin
        ro_pick = c;
      end
    end
  end

  assign ro_start = |job_req && !ro_busy;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      ro_last_r <= '0;
    end else if (ro_start) begin
      ro_last_r <= ro_pick;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      job_grant[c] = ro_start && ro_pick == CH_W'(c);
      job_done[c]  = ro_page_done && ro_page_ch == CH_W'(c);
    end
  end

  hth_persist_rdout #(
      .ROW_W(ROW_W)
  ) u_rdout (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_wheel     (wheel),
      .i_start     (ro_start),
      .i_ch        (ro_pick),
      .i_hdr       (job_hdr[ro_pick]),
      .i_part_base (i_hist_static[ro_pick].base),
      .i_part_count(i_hist_static[ro_pick].count),
      .o_busy      (ro_busy),
      .o_page_done (ro_page_done),
      .o_page_ch   (ro_page_ch),
      .o_rd_en     (ro_rd_en),
      .o_rd_addr   (ro_rd_addr),
      .i_rdata     ({port_rdata[OFF_RO_RD+1], port_rdata[OFF_RO_RD]}),
      .o_wr_en     (ro_wr_en),
      .o_wr_addr   (ro_wr_addr),
      .o_valid     (o_hist_valid),
      .i_ready     (i_hist_ready),
      .o_beat      (o_hist)
  );

  // The ring fields are the DMA's
  logic ring_unused;
  always_comb begin
    ring_unused = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      ring_unused ^= ^{i_hist_static[c].ring_base, i_hist_static[c].slot_log2,
                       i_hist_static[c].slot_count};
    end
  end

  // Place every client on its wheel port
  always_comb begin
    port_en    = '0;
    port_we    = '0;
    port_addr  = '0;
    port_wdata = '0;
    for (int p = 0; p < NUM_ENG; p++) begin
      for (int l = 0; l < LANES_UPD; l++) begin
        logic [BANK_W-1:0] rd_port;
        logic [BANK_W-1:0] wr_port;
        rd_port = BANK_W'(8 * p + l);
        wr_port = rd_port - BANK_W'(2 * UPD_LAT);
        port_en[rd_port]    = upd_rd_en[2*p+l];
        port_addr[rd_port]  = upd_rd_addr[2*p+l];
        port_en[wr_port]    = upd_wr_en[2*p+l];
        port_we[wr_port]    = upd_wr_en[2*p+l];
        port_addr[wr_port]  = upd_wr_addr[2*p+l];
        port_wdata[wr_port] = upd_wr_data[2*p+l];
      end
    end
    for (int k = 0; k < 2; k++) begin
      port_en[OFF_RO_RD+BANK_W'(k)]   = ro_rd_en;
      port_addr[OFF_RO_RD+BANK_W'(k)] = ro_rd_addr;
      port_en[OFF_RO_WR+BANK_W'(k)]   = ro_wr_en;
      port_we[OFF_RO_WR+BANK_W'(k)]   = ro_wr_en;
      port_addr[OFF_RO_WR+BANK_W'(k)] = ro_wr_addr;
    end
    for (int k = 0; k < 4; k++) begin
      port_en[OFF_CLR+BANK_W'(k)]   = clr_en[k];
      port_we[OFF_CLR+BANK_W'(k)]   = clr_en[k];
      port_addr[OFF_CLR+BANK_W'(k)] = clr_addr[k];
    end
  end

`ifndef SYNTHESIS
  // Cells of the update lanes with a read-modify-write in flight
  logic [NUM_LANES-1:0][UPD_LAT-1:0]             fl_valid_r;
  logic [NUM_LANES-1:0][UPD_LAT-1:0][CELL_W-1:0] fl_cell_r;
  logic [NUM_LANES-1:0][ CELL_W-1:0]             iss_cell;

  always_comb begin
    for (int u = 0; u < NUM_LANES; u++) begin
      iss_cell[u] = {upd_rd_addr[u], BANK_W'({wheel, 1'b0} + BANK_W'(8 * (u / 2) + (u % 2)))};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      fl_valid_r <= '0;
    end else begin
      for (int u = 0; u < NUM_LANES; u++) begin
        fl_valid_r[u] <= {fl_valid_r[u][UPD_LAT-2:0], upd_rd_en[u]};
        fl_cell_r[u]  <= {fl_cell_r[u][UPD_LAT-2:0], iss_cell[u]};
      end
    end
  end

  // An update reads no cell whose earlier update has not been written back
  for (genvar u = 0; u < NUM_LANES; u++) begin : g_hazard
    for (genvar v = 0; v < NUM_LANES; v++) begin : g_other
      for (genvar s = 0; s < UPD_LAT; s++) begin : g_stage
        a_no_overlap :
        assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
          !(upd_rd_en[u] && fl_valid_r[v][s] && fl_cell_r[v][s] == iss_cell[u]))
        else
          $error(
              "hth_persist: lane %0d reads cell %0h while lane %0d updates it", u, iss_cell[u], v
          );
      end
    end
  end

  // Follow every cell write, so that each write-back can be checked to add exactly one to the
  // value the cell had
  logic [  HCELL_W-1:0]              shadow_r      [HS_CELLS];
  logic                              shadow_known_r[HS_CELLS];
  logic [NUM_LANES-1:0][ CELL_W-1:0] wb_cell;
  logic [NUM_LANES-1:0]              wb_known;
  logic [NUM_LANES-1:0][HCELL_W-1:0] wb_before;

  always_comb begin
    for (int u = 0; u < NUM_LANES; u++) begin
      wb_cell[u] = {
        upd_wr_addr[u],
        BANK_W'({wheel, 1'b0} + BANK_W'(8 * (u / 2) + (u % 2)) - BANK_W'(2 * UPD_LAT))
      };
      wb_known[u] = shadow_known_r[wb_cell[u]];
      wb_before[u] = wb_known[u] ? shadow_r[wb_cell[u]] : '0;
    end
  end

  // Forget the cells at a reset, whose first cycle can still write back
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      for (int c = 0; c < HS_CELLS; c++) begin
        shadow_known_r[c] <= 1'b0;
      end
    end else begin
      for (int o = 0; o < PORTS; o++) begin
        if (port_we[o]) begin
          shadow_r[{port_addr[o], BANK_W'({wheel, 1'b0}+BANK_W'(o))}] <= port_wdata[o];
          shadow_known_r[{port_addr[o], BANK_W'({wheel, 1'b0}+BANK_W'(o))}] <= 1'b1;
        end
      end
    end
  end

  for (genvar u = 0; u < NUM_LANES; u++) begin : g_increment
    a_increment :
    assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
      upd_wr_en[u] && wb_known[u] |-> upd_wr_data[u] == wb_before[u] + 1'b1)
    else
      $error(
          "hth_persist: lane %0d writes %0d to cell %0h, which held %0d",
          u,
          upd_wr_data[u],
          wb_cell[u],
          wb_before[u]
      );
  end

  a_hist_hold :
  assert property (@(posedge i_clk) disable iff (!rst_n || !i_rst_n)
    o_hist_valid && !i_hist_ready |=> o_hist_valid && $stable(
      o_hist
  ))
  else $error("hth_persist: record beat changed while stalled");
`endif

endmodule
