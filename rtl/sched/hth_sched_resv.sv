// Reservation credits and deadlines

module hth_sched_resv
  import hth_pkg::*;
#(
    parameter int unsigned TIME_W   = 24,
    parameter int unsigned WINDOW_W = 16,
    parameter int unsigned HORIZON  = 1 << 22
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic      [NUM_CH-1:0]             i_enable,
    input  resv_cfg_t [NUM_CH-1:0]             i_resv_cfg,
    input  logic      [TIME_W-1:0]             i_now,
    input  logic      [NUM_CH-1:0]             i_head_valid,
    input  logic      [NUM_CH-1:0][TIME_W-1:0] i_head_ready,
    input  logic      [NUM_CH-1:0]             i_queued,
    input  logic      [NUM_CH-1:0]             i_req,
    input  logic      [NUM_CH-1:0]             i_take,
    output logic      [NUM_CH-1:0]             o_credit,
    output logic      [NUM_CH-1:0]             o_settled,
    output logic                               o_win_valid,
    output logic      [  CH_W-1:0]             o_win_ch
);

  localparam int unsigned SETTLE = 2;
  localparam int unsigned AGE_W = 2;

  logic                          window_start;
  logic [NUM_CH-1:0]             enable_r;
  logic [NUM_CH-1:0][RESV_W-1:0] grant_r;
  logic [NUM_CH-1:0][RESV_W-1:0] taken_r;
  logic [NUM_CH-1:0][RESV_W-1:0] taken_nxt;
  logic [NUM_CH-1:0]             credit_r;
  logic                          spent_r;
  logic                          spent_set;
  logic [NUM_CH-1:0]             last_valid_r;
  logic [NUM_CH-1:0][TIME_W-1:0] last_dl_r;
  logic [NUM_CH-1:0][TIME_W-1:0] dl_r;
  logic [NUM_CH-1:0][TIME_W-1:0] dl_nxt;
  logic [NUM_CH-1:0][ AGE_W-1:0] age_r;
  logic [NUM_CH-1:0][NUM_CH-1:0] first_r;
  logic [NUM_CH-1:0][NUM_CH-1:0] first_nxt;
  logic [NUM_CH-1:0]             win;

  // Start a window when the low time bits wrap
  assign window_start = (i_now[WINDOW_W-1:0] == '0);

  // Count the frames each channel took from credit in this window
  always_comb begin
    spent_set = 1'b0;
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      taken_nxt[ch] = taken_r[ch];
      if (window_start) begin
        // A take in the refill cycle was offered in the old window and is charged to it
        taken_nxt[ch] = '0;
      end else if (i_take[ch] && taken_r[ch] != '1) begin
        taken_nxt[ch] = taken_r[ch] + 1'b1;
      end

      // Note frames taken that admission no longer counts, by a disable or a lowered RESERVE
      if (taken_r[ch] != '0 && ((enable_r[ch] && !i_enable[ch]) ||
                                (i_enable[ch] && i_resv_cfg[ch].frames < taken_r[ch]))) begin
        spent_set = 1'b1;
      end
    end
  end

  // Grant RESERVE at window starts, at an enable and at a raise, unless spent frames must age out
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= '0;
      grant_r  <= '0;
      taken_r  <= '0;
      credit_r <= '0;
      spent_r  <= 1'b0;
    end else begin
      enable_r <= i_enable;
      taken_r  <= taken_nxt;
      spent_r  <= !window_start && (spent_r || spent_set);
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        if (!i_enable[ch]) begin
          grant_r[ch] <= '0;
        end else if (window_start || i_resv_cfg[ch].frames <= grant_r[ch] || !spent_r) begin
          grant_r[ch] <= i_resv_cfg[ch].frames;
        end
        if (window_start) begin
          credit_r[ch] <= i_enable[ch] && (i_resv_cfg[ch].frames != '0);
        end else begin
          credit_r[ch] <= grant_r[ch] > taken_nxt[ch];
        end
      end
    end
  end

  // Form each head's deadline from its ready time and the last reserved deadline
  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      logic [TIME_W-1:0] ahead;
      ahead = last_dl_r[ch] - i_head_ready[ch];
      // Add the period to each base beside the compares, which then only pick a deadline
      dl_nxt[ch] = i_head_ready[ch] + TIME_W'(i_resv_cfg[ch].period);
      if (last_valid_r[ch] && $signed(ahead) > 0) begin
        dl_nxt[ch] = last_dl_r[ch] + TIME_W'(i_resv_cfg[ch].period);
        // Clamp a deadline that ran far ahead so that live deadlines stay comparable
        if (ahead > TIME_W'(HORIZON)) begin
          dl_nxt[ch] = i_head_ready[ch] + TIME_W'(HORIZON) + TIME_W'(i_resv_cfg[ch].period);
        end
      end
    end
  end

  // Keep the last reserved deadline until it has passed on an empty queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r <= '0;
      last_dl_r    <= '0;
    end else begin
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        if (!i_enable[ch]) begin
          last_valid_r[ch] <= 1'b0;
        end else if (i_take[ch]) begin
          last_valid_r[ch] <= 1'b1;
          last_dl_r[ch]    <= dl_r[ch];
        end else if (!i_queued[ch] && $signed(i_now - last_dl_r[ch]) >= 0) begin
          last_valid_r[ch] <= 1'b0;
        end
      end
    end
  end

  // Register deadlines and count the cycles since each head arrived
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dl_r  <= '0;
      age_r <= '0;
    end else begin
      dl_r <= dl_nxt;
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        if (!i_head_valid[ch] || i_take[ch]) begin
          age_r[ch] <= '0;
        end else if (age_r[ch] != AGE_W'(SETTLE)) begin
          age_r[ch] <= age_r[ch] + 1'b1;
        end
      end
    end
  end

  // Compare every pair of deadlines, ties to the lower channel
  always_comb begin
    first_nxt = '0;
    for (int unsigned i = 0; i < NUM_CH; i++) begin
      for (int unsigned j = i + 1; j < NUM_CH; j++) begin
        first_nxt[i][j] = $signed(dl_r[i] - dl_r[j]) <= 0;
        first_nxt[j][i] = !first_nxt[i][j];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= '0;
    end else begin
      first_r <= first_nxt;
    end
  end

  // Pick the request that comes first against every other request
  always_comb begin
    o_win_valid = 1'b0;
    o_win_ch    = '0;
    for (int unsigned i = 0; i < NUM_CH; i++) begin
      win[i] = i_req[i];
      for (int unsigned j = 0; j < NUM_CH; j++) begin
        if (j != i && i_req[j] && !first_r[i][j]) begin
          win[i] = 1'b0;
        end
      end
      if (win[i]) begin
        o_win_valid = 1'b1;
        o_win_ch    = CH_W'(i);
      end
    end

    // Fall back to the lowest request if wrapped deadlines ever lose their order
    if (!o_win_valid) begin
      for (int i = NUM_CH - 1; i >= 0; i--) begin
        if (i_req[i]) begin
          o_win_valid = 1'b1;
          o_win_ch    = CH_W'(i);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      o_credit[ch]  = credit_r[ch];
      o_settled[ch] = i_head_valid[ch] && (age_r[ch] == AGE_W'(SETTLE));
    end
  end


`ifndef SYNTHESIS
  a_one_winner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(win))
  else $error("hth_sched_resv: more than one earliest deadline");
  a_winner_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_win_valid |-> i_req[o_win_ch])
  else $error("hth_sched_resv: winner without a request");
  a_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |i_req |-> |win)
  else $error("hth_sched_resv: requested deadlines out of wrapped order");
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_check
    a_take_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req[ch] |-> taken_r[ch] < $past(
        grant_r[ch]
    ) || $past(
        window_start
    ))
    else $error("hth_sched_resv: reserved request of channel %0d without credit", ch);
    a_taken_within :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !spent_r && i_enable[ch] && $past(
        i_enable[ch]
    ) && $stable(
        i_resv_cfg[ch].frames
    ) |-> taken_r[ch] <= i_resv_cfg[ch].frames)
    else $error("hth_sched_resv: channel %0d took more frames than its RESERVE", ch);
    a_take_settled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req[ch] |-> o_settled[ch])
    else $error("hth_sched_resv: request of channel %0d before its deadline settled", ch);
  end
`endif

endmodule
