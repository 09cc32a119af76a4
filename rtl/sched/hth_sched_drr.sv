// Deficit round robin of heads outside the reserved class

module hth_sched_drr
  import hth_pkg::*;
#(
    parameter int unsigned CHARGE_W   = 14,
    parameter int unsigned CHARGE_MAX = 11400
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic      [ NUM_CH-1:0]               i_enable,
    input  resv_cfg_t [ NUM_CH-1:0]               i_resv_cfg,
    input  logic      [ NUM_CH-1:0]               i_drr_head,
    input  logic      [NUM_ENG-1:0][  NUM_CH-1:0] i_req,
    output logic      [NUM_ENG-1:0]               o_pick_valid,
    output logic      [NUM_ENG-1:0][    CH_W-1:0] o_pick_ch,
    input  logic                                  i_grant,
    input  logic      [   CH_W-1:0]               i_grant_ch,
    input  logic      [ NUM_CH-1:0]               i_charge,
    input  logic      [ NUM_CH-1:0][CHARGE_W-1:0] i_charge_cost
);

  localparam int unsigned DEF_W = 19;
  localparam int unsigned SUM_W = DEF_W + 2;
  localparam int unsigned LIMIT_LOG2 = 17;
  localparam int signed DEF_LIMIT = 1 << LIMIT_LOG2;
  localparam int unsigned SHIFT_MAX = LIMIT_LOG2;
  localparam int unsigned SHIFT_W = $clog2(SHIFT_MAX + 1);
  localparam int unsigned ADD_W = LIMIT_LOG2 + 2;
  localparam int unsigned WIDE_W = QUANTUM_W + SHIFT_MAX;
  localparam int unsigned BANK_MAX = (1 << QUANTUM_W) - 1 + CHARGE_MAX;

  logic [ NUM_CH-1:0][    DEF_W-1:0] deficit_r;
  logic [ NUM_CH-1:0][    DEF_W-1:0] deficit_nxt;
  logic [   CH_W-1:0]                ptr_r;
  logic [ NUM_CH-1:0]                short;
  logic [ NUM_CH-1:0][QUANTUM_W-1:0] quantum;
  logic [ NUM_CH-1:0][    SUM_W-1:0] bank;
  logic [ NUM_CH-1:0][    SUM_W-1:0] bank_top;
  logic [ NUM_CH-1:0][ CHARGE_W-1:0] last_cost_r;
  logic [ NUM_CH-1:0][ CHARGE_W-1:0] last_cost_nxt;
  logic [ NUM_CH-1:0][QUANTUM_W-1:0] quantum_nxt;
  logic [ NUM_CH-1:0][QUANTUM_W-1:0] quantum_r;
  logic [ NUM_CH-1:0][    SUM_W-1:0] bank_r;
  logic [ NUM_CH-1:0][    SUM_W-1:0] bank_top_r;
  logic [NUM_ENG-1:0][   NUM_CH-1:0] cand;
  logic [NUM_ENG-1:0]                cand_valid;
  logic [NUM_ENG-1:0][     CH_W-1:0] cand_ch;
  logic [NUM_ENG-1:0][   NUM_CH-1:0] debt;
  logic [NUM_ENG-1:0]                debt_valid;
  logic [NUM_ENG-1:0][     CH_W-1:0] debt_ch;
  logic [ NUM_CH-1:0]                lendable;
  logic                              held;
  logic [ NUM_CH-1:0]                req_any;
  logic [ NUM_CH-1:0]                saturated;
  logic [ NUM_CH-1:0][  SHIFT_MAX:0] covers_r;
  logic [ NUM_CH-1:0][  SHIFT_MAX:0] covers_nxt;
  logic [SHIFT_MAX:0]                covered;
  logic                              jump_go;
  logic [SHIFT_W-1:0]                jump_shift;
  logic                              jump_r;
  logic [SHIFT_W-1:0]                jump_shift_r;
  logic [ NUM_CH-1:0]                jump_set_r;

  // Register each quantum and its banks, which change only with QUANTUM or a charge
  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      quantum_nxt[ch]   = (i_resv_cfg[ch].quantum == '0) ? QUANTUM_W'(1) : i_resv_cfg[ch].quantum;
      last_cost_nxt[ch] = last_cost_r[ch];
      if (!i_enable[ch]) begin
        last_cost_nxt[ch] = '0;
      end else if (i_charge[ch]) begin
        last_cost_nxt[ch] = i_charge_cost[ch];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quantum_r   <= {NUM_CH{QUANTUM_W'(1)}};
      last_cost_r <= '0;
      bank_r      <= {NUM_CH{SUM_W'(1)}};
      bank_top_r  <= {NUM_CH{SUM_W'(1 + CHARGE_MAX)}};
    end else begin
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        quantum_r[ch]   <= quantum_nxt[ch];
        last_cost_r[ch] <= last_cost_nxt[ch];
        bank_r[ch]      <= SUM_W'(quantum_nxt[ch]) + SUM_W'(last_cost_nxt[ch]);
        bank_top_r[ch]  <= SUM_W'(quantum_nxt[ch]) + SUM_W'(CHARGE_MAX);
      end
    end
  end

  // Find eligible heads with a deficit and short ones within one quantum of debt
  always_comb begin
    req_any = '0;
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      short[ch]    = deficit_r[ch][DEF_W-1];
      quantum[ch]  = quantum_r[ch];
      bank[ch]     = bank_r[ch];
      bank_top[ch] = bank_top_r[ch];
      // The mark of one quantum covering the debt is exactly a debt of at most one quantum
      lendable[ch] = short[ch] && covers_r[ch][0];
    end
    for (int unsigned e = 0; e < NUM_ENG; e++) begin
      cand[e] = i_req[e] & ~short;
      debt[e] = i_req[e] & lendable;
      req_any = req_any | i_req[e];
    end
    held = |(i_drr_head & ~short);
  end

  // Pick by deficit first, else in turn within the debt limit while a held channel has a deficit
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
    ) u_debt_arb (
        .i_req  (debt[e]),
        .i_ptr  (ptr_r),
        .o_valid(debt_valid[e]),
        .o_idx  (debt_ch[e])
    );

    assign o_pick_valid[e] = cand_valid[e] || (held && debt_valid[e]);
    assign o_pick_ch[e]    = cand_valid[e] ? cand_ch[e] : debt_ch[e];
  end

  // Doublings of a quantum that would cover a debt, one compare each
  function automatic logic [SHIFT_MAX:0] covers_of(input logic [QUANTUM_W-1:0] quant,
                                                   input logic [DEF_W-1:0] deficit);
    logic [DEF_W-1:0] owed;
    owed = -deficit;
    for (int unsigned k = 0; k <= SHIFT_MAX; k++) begin
      covers_of[k] = (WIDE_W'(quant) << k) >= WIDE_W'(owed);
    end
  endfunction

  // Doublings of a quantum that would cover a debt, the same marks without negating the deficit
  function automatic logic [SHIFT_MAX:0] marks_of(input logic [QUANTUM_W-1:0] quant,
                                                  input logic [DEF_W-1:0] deficit);
    for (int unsigned k = 0; k <= SHIFT_MAX; k++) begin
      logic [WIDE_W-1:0] step;
      step = WIDE_W'(quant) << k;
      marks_of[k] = step[WIDE_W-1:DEF_W] != '0 || deficit == '0 || deficit > ~step[DEF_W-1:0];
    end
  endfunction

  // Marks of a charged deficit, taken after its saturation and drops as the next deficit is
  function automatic logic [SHIFT_MAX:0] marks_after(input logic [QUANTUM_W-1:0] quant,
                                                     input logic signed [SUM_W-1:0] left,
                                                     input logic keep, input logic enable);
    marks_after = marks_of(quant, DEF_W'(left));
    if (left > SUM_W'(DEF_LIMIT)) begin
      marks_after = marks_of(quant, DEF_W'(DEF_LIMIT));
    end else if (left < -SUM_W'(DEF_LIMIT)) begin
      marks_after = marks_of(quant, DEF_W'(-DEF_LIMIT));
    end
    if (!enable || (!keep && left > 0)) begin
      marks_after = '1;
    end
  endfunction

  // Register the marks of the next deficits, so that they match the deficits in every cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      covers_r <= '1;
    end else begin
      covers_r <= covers_nxt;
    end
  end

  // Add quanta when an eligible head can be served neither by deficit nor within the debt limit
  always_comb begin
    jump_go = (req_any != '0) && ((req_any & ~short) == '0) &&
        !(held && (req_any & lendable) != '0) && !jump_r;
    for (int unsigned k = 0; k <= SHIFT_MAX; k++) begin
      covered[k] = 1'b0;
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        covered[k] = covered[k] || (req_any[ch] && covers_r[ch][k]);
      end
    end
    jump_shift = SHIFT_W'(SHIFT_MAX);
    for (int k = SHIFT_MAX; k >= 0; k--) begin
      if (covered[k]) begin
        jump_shift = SHIFT_W'(k);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jump_r       <= 1'b0;
      jump_shift_r <= '0;
      jump_set_r   <= '0;
    end else begin
      jump_r <= jump_go;
      if (jump_go) begin
        jump_shift_r <= jump_shift;
        jump_set_r   <= req_any;
      end
    end
  end

  // Add the quanta to every backlogged channel, limit the bank and charge the served frame
  always_comb begin
    saturated = '0;
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      logic        [ADD_W-1:0] add;
      logic signed [SUM_W-1:0] sum;
      logic signed [SUM_W-1:0] cost;
      logic signed [SUM_W-1:0] raised;
      logic signed [SUM_W-1:0] kept;
      logic signed [SUM_W-1:0] topped;
      logic                    fits;
      logic                    cut;

      // Limit every doubling to 2^18 ahead of the select by the shift
      add = '0;
      for (int unsigned k = 0; k < 2 ** SHIFT_W; k++) begin
        logic [WIDE_W-1:0] wide;
        wide = WIDE_W'(quantum[ch]) << k;
        if (jump_shift_r == SHIFT_W'(k)) begin
          add = (wide >= WIDE_W'(1 << (ADD_W - 1))) ? ADD_W'(1 << (ADD_W - 1)) : ADD_W'(wide);
        end
      end

      // Cut to the largest bank in every cycle, which only a lowered QUANTUM can reach. A cut
      // balance sits at or above the bank and so takes no quanta: it is charged beside the
      // others, and the compare with the largest bank only picks it.
      sum = SUM_W'($signed(deficit_r[ch]));
      cut = sum > $signed(bank_top[ch]);

      // Raise no deficit above the quantum plus the last charge, lower none at an addition and
      // charge the served frame
      //
      // The raised and the kept balance are charged apart, and each is marked on its own,
      // so that the compare of the quanta with the room below the bank only picks results.
      // The room depends on registers alone and cannot wrap, because both banks stay below 2^17.
      cost = i_charge[ch] ? $signed(SUM_W'(i_charge_cost[ch])) : '0;
      topped = $signed(bank_top[ch]) - cost;
      fits = jump_r && i_drr_head[ch] && $signed(SUM_W'(add)) <= $signed(bank[ch]) - sum;
      raised = sum + $signed(SUM_W'(add)) - cost;
      kept = sum - cost;
      if (jump_r && i_drr_head[ch] && sum < $signed(bank[ch])) begin
        kept = $signed(bank[ch]) - cost;
      end
      covers_nxt[ch] = cut ?
          marks_after(quantum[ch], topped, i_drr_head[ch] || i_charge[ch], i_enable[ch]) :
          fits ? marks_after(quantum[ch], raised, i_drr_head[ch] || i_charge[ch], i_enable[ch]) :
          marks_after(quantum[ch], kept, i_drr_head[ch] || i_charge[ch], i_enable[ch]);
      sum = cut ? topped : fits ? raised : kept;

      // Saturate as a safeguard only, the cap and the charge rule keep the deficit inside
      if (sum > SUM_W'(DEF_LIMIT)) begin
        sum           = SUM_W'(DEF_LIMIT);
        saturated[ch] = 1'b1;
      end else if (sum < -SUM_W'(DEF_LIMIT)) begin
        sum           = -SUM_W'(DEF_LIMIT);
        saturated[ch] = 1'b1;
      end

      // Drop a credit balance without a head, keep a debt until the channel is disabled
      if (!i_drr_head[ch] && !i_charge[ch] && sum > 0) begin
        sum = '0;
      end
      if (!i_enable[ch]) begin
        sum = '0;
      end
      deficit_nxt[ch] = DEF_W'(sum);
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
  a_bank_fits :
  assert property (@(posedge i_clk) BANK_MAX < DEF_LIMIT)
  else $error("hth_sched_drr: bank limit %0d reaches the saturation limit", BANK_MAX);
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_check
    a_bank_below_top :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $signed(
        bank[ch]
    ) <= $signed(
        bank_top[ch]
    ) && quantum[ch] != '0)
    else $error("hth_sched_drr: bank of channel %0d above its largest bank", ch);
    a_bank_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bank[ch] < SUM_W'(DEF_LIMIT) && bank_top[ch] < SUM_W'(DEF_LIMIT))
    else
      $error("hth_sched_drr: bank of channel %0d reaches 2^17, where the room compare wraps", ch);
    a_deficit_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'($signed(
        deficit_r[ch]
    )) >= -int'(quantum[ch]) - int'(CHARGE_MAX) && (!$stable(
        quantum[ch]
    ) || int'($signed(
        deficit_r[ch]
    )) <= int'(bank_top[ch])))
    else
      $error(
          "hth_sched_drr: deficit %0d of channel %0d outside its bounds", $signed(deficit_r[ch]), ch
      );
    a_addition_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      jump_r && i_drr_head[ch] && i_enable[ch] && int'($signed(
        deficit_r[ch]
    )) < int'(bank[ch]) |=> int'($signed(
        deficit_r[ch]
    )) <= int'($past(
        bank[ch]
    )))
    else $error("hth_sched_drr: addition raised channel %0d above its bank", ch);
    a_no_saturation :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !saturated[ch])
    else $error("hth_sched_drr: deficit of channel %0d reached the saturation limit", ch);
    a_charge_covered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_charge[ch] && $stable(
        quantum[ch]
    ) |-> !short[ch] || lendable[ch])
    else $error("hth_sched_drr: channel %0d charged beyond one quantum of debt", ch);
    a_charge_fits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_charge[ch] |-> 32'(i_charge_cost[ch]) <= CHARGE_MAX)
    else $error("hth_sched_drr: charge %0d of channel %0d above its limit", i_charge_cost[ch], ch);
    a_idle_debt :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_drr_head[ch] && !i_charge[ch] |=> !($signed(
        deficit_r[ch]
    ) > 0))
    else $error("hth_sched_drr: channel %0d kept a credit balance without a head", ch);
    a_disabled_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_enable[ch] |=> deficit_r[ch] == '0)
    else $error("hth_sched_drr: deficit of disabled channel %0d not cleared", ch);
    a_covers_fresh :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $stable(
        quantum[ch]
    ) |-> covers_r[ch] == covers_of(
        quantum[ch], deficit_r[ch]
    ))
    else $error("hth_sched_drr: doubling marks of channel %0d stale at an addition", ch);
  end
  for (genvar e = 0; e < NUM_ENG; e++) begin : g_check_pick
    a_pick_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pick_valid[e] |-> i_req[e][o_pick_ch[e]] &&
        (!short[o_pick_ch[e]] || (held && lendable[o_pick_ch[e]])))
    else $error("hth_sched_drr: pick without a request or beyond the debt limit on engine %0d", e);
    a_pick_deficit_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_req[e] & ~short) != '0 |-> o_pick_valid[e] && !short[o_pick_ch[e]])
    else $error("hth_sched_drr: head with a deficit passed over on engine %0d", e);
    a_no_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req[e] != '0 && !o_pick_valid[e] |-> jump_go || jump_r)
    else $error("hth_sched_drr: engine %0d left without a pick or an addition of quanta", e);
  end
  // Leave out additions met by a charge or a lost head
  a_jump_reaches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    jump_r && (jump_set_r & i_drr_head & i_enable) == jump_set_r && (jump_set_r & i_charge) == '0
    |=> (jump_set_r & ~short) != '0)
  else $error("hth_sched_drr: an addition of quanta left every eligible head short");
  a_jump_smallest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    jump_go |-> covered[jump_shift] && (jump_shift == '0 || !covered[jump_shift-1'b1]))
  else $error("hth_sched_drr: addition not the smallest that covers an eligible head");
  a_jump_short :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    jump_go |-> (req_any & ~short) == '0 && (!held || (req_any & lendable) == '0))
  else $error("hth_sched_drr: quanta added while an eligible head could be served");
`endif

endmodule
