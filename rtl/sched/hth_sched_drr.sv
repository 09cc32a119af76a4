// Deficit round robin of heads outside the reserved class

module hth_sched_drr
  import hth_pkg::*;
#(
    parameter int unsigned CHARGE_W = 14
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  resv_cfg_t [ NUM_CH-1:0]               i_resv_cfg,
    input  logic      [ NUM_CH-1:0]               i_drr_head,
    input  logic      [NUM_ENG-1:0][  NUM_CH-1:0] i_req,
    output logic      [NUM_ENG-1:0]               o_pick_valid,
    output logic      [NUM_ENG-1:0][    CH_W-1:0] o_pick_ch,
    output logic      [NUM_ENG-1:0]               o_pick_refill,
    input  logic                                  i_grant,
    input  logic      [   CH_W-1:0]               i_grant_ch,
    input  logic                                  i_grant_refill,
    input  logic      [ NUM_CH-1:0]               i_charge,
    input  logic      [ NUM_CH-1:0][CHARGE_W-1:0] i_charge_cost
);

  localparam int unsigned DEF_W = 19;
  localparam int unsigned SUM_W = DEF_W + 1;
  localparam int signed DEF_LIMIT = 1 << 17;

  logic [ NUM_CH-1:0][ DEF_W-1:0] deficit_r;
  logic [ NUM_CH-1:0][ DEF_W-1:0] deficit_nxt;
  logic [   CH_W-1:0]             ptr_r;
  logic [ NUM_CH-1:0]             positive;
  logic [NUM_ENG-1:0][NUM_CH-1:0] cand;
  logic [NUM_ENG-1:0]             cand_valid;
  logic [NUM_ENG-1:0][  CH_W-1:0] cand_ch;
  logic [NUM_ENG-1:0]             any_valid;
  logic [NUM_ENG-1:0][  CH_W-1:0] any_ch;

  // Prefer heads whose deficit is not negative
  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      positive[ch] = !deficit_r[ch][DEF_W-1];
    end
    for (int unsigned e = 0; e < NUM_ENG; e++) begin
      cand[e] = i_req[e] & positive;
    end
  end

  for (genvar e = 0; e < NUM_ENG; e++) begin : g_pick
    hth_sched_arb #(
        .WIDTH(NUM_CH)
    ) u_cand_arb (
        .i_req  (cand[e]),
        .i_ptr  (ptr_r),
        .o_valid(cand_valid[e]),
        .o_idx  (cand_ch[e])
    );

    hth_sched_arb #(
        .WIDTH(NUM_CH)
    ) u_any_arb (
        .i_req  (i_req[e]),
        .i_ptr  (ptr_r),
        .o_valid(any_valid[e]),
        .o_idx  (any_ch[e])
    );

    // Take the next head anyway when every deficit is negative
    assign o_pick_valid[e]  = any_valid[e];
    assign o_pick_ch[e]     = cand_valid[e] ? cand_ch[e] : any_ch[e];
    assign o_pick_refill[e] = !cand_valid[e];
  end

  // Add the quantum on a refill, charge the served frame and saturate
  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      logic signed [SUM_W-1:0] sum;
      sum = SUM_W'($signed(deficit_r[ch]));
      if (i_grant && i_grant_refill && i_drr_head[ch]) begin
        sum = sum + $signed(SUM_W'(i_resv_cfg[ch].quantum));
      end
      if (i_charge[ch]) begin
        sum = sum - $signed(SUM_W'(i_charge_cost[ch]));
      end
      if (sum > SUM_W'(DEF_LIMIT)) begin
        sum = SUM_W'(DEF_LIMIT);
      end else if (sum < -SUM_W'(DEF_LIMIT)) begin
        sum = -SUM_W'(DEF_LIMIT);
      end
      deficit_nxt[ch] = DEF_W'(sum);

      // Clear the deficit of a channel with no head outside the reserved class
      if (!i_drr_head[ch] && !i_charge[ch]) begin
        deficit_nxt[ch] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deficit_r <= '0;
      ptr_r     <= '0;
    end else begin
      deficit_r <= deficit_nxt;
      if (i_grant) begin
        ptr_r <= i_grant_ch + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_check
    a_deficit_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'($signed(
        deficit_r[ch]
    )) <= DEF_LIMIT && 32'($signed(
        deficit_r[ch]
    )) >= -DEF_LIMIT)
    else $error("hth_sched_drr: deficit of channel %0d out of range", ch);
    a_idle_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_drr_head[ch] && !i_charge[ch] |=> deficit_r[ch] == '0)
    else $error("hth_sched_drr: deficit of channel %0d kept without a head", ch);
  end
  for (genvar e = 0; e < NUM_ENG; e++) begin : g_check_pick
    a_pick_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pick_valid[e] |-> i_req[e][o_pick_ch[e]])
    else $error("hth_sched_drr: pick without a request on engine %0d", e);
  end
`endif

endmodule
