// Frequency-mask trigger

module hth_trigger
  import hth_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  trig_pt_t  [NUM_ENG-1:0] i_trig_pt,
    output trig_res_t [NUM_ENG-1:0] o_trig_res,

    input  logic [NUM_CH-1:0] i_rearm,
    output logic [NUM_CH-1:0] o_fired,

    output logic                  o_cap_job_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                  i_cap_job_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    output cap_job_t              o_cap_job,
    output logic     [NUM_CH-1:0] o_decided,
    output logic     [NUM_CH-1:0] o_cap_active,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [NUM_CH-1:0] i_cap_end,
    /* verilator lint_on UNUSEDSIGNAL */

    output ch_evt_t [NUM_CH-1:0] o_evt
);

  // Compare stage
  logic      [NUM_ENG-1:0][LANES-1:0] lane_above;
  logic      [NUM_ENG-1:0]            cmp_valid_r;
  logic      [NUM_ENG-1:0]            cmp_last_r;
  logic      [NUM_ENG-1:0]            cmp_above_r;
  logic      [NUM_ENG-1:0][ CH_W-1:0] cmp_ch_r;
  logic      [NUM_ENG-1:0]            cmp_armed_r;

  // Frame accumulation
  logic      [NUM_ENG-1:0]            hit_acc_r;
  logic      [NUM_ENG-1:0]            hit_acc_nxt;
  logic      [NUM_ENG-1:0]            frame_end;
  logic      [NUM_ENG-1:0]            frame_hit;
  logic      [NUM_ENG-1:0]            frame_fire;

  // Per-channel state
  logic      [ NUM_CH-1:0]            fired_r;
  logic      [ NUM_CH-1:0]            fired_nxt;
  logic      [ NUM_CH-1:0]            fire_set;

  trig_res_t [NUM_ENG-1:0]            res_r;
  trig_res_t [NUM_ENG-1:0]            res_nxt;
  ch_evt_t   [ NUM_CH-1:0]            evt_r;
  ch_evt_t   [ NUM_CH-1:0]            evt_nxt;

  // Compare every live point of a beat with its mask
  always_comb begin
    for (int p = 0; p < NUM_ENG; p++) begin
      for (int l = 0; l < LANES; l++) begin
        lane_above[p][l] = i_trig_pt[p].live[l] && (i_trig_pt[p].value[l] > i_trig_pt[p].mask[l]);
      end
    end
  end

  // Register the comparison of each beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmp_valid_r <= '0;
      cmp_last_r  <= '0;
      cmp_above_r <= '0;
      cmp_armed_r <= '0;
    end else begin
      for (int p = 0; p < NUM_ENG; p++) begin
        cmp_valid_r[p] <= i_trig_pt[p].valid;
        cmp_last_r[p]  <= i_trig_pt[p].valid && i_trig_pt[p].last;
        cmp_armed_r[p] <= i_trig_pt[p].armed;
        cmp_above_r[p] <= i_trig_pt[p].valid && i_trig_pt[p].armed && (lane_above[p] != '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_ENG; p++) begin
      if (i_trig_pt[p].valid) begin
        cmp_ch_r[p] <= i_trig_pt[p].ch;
      end
    end
  end

  // Accumulate the hit over the frame and decide at its last point
  always_comb begin
    for (int p = 0; p < NUM_ENG; p++) begin
      frame_end[p]   = cmp_valid_r[p] && cmp_last_r[p];
      frame_hit[p]   = hit_acc_r[p] || cmp_above_r[p];
      frame_fire[p]  = frame_end[p] && frame_hit[p] && cmp_armed_r[p] && !fired_r[cmp_ch_r[p]];
      hit_acc_nxt[p] = hit_acc_r[p];
      if (frame_end[p]) begin
        hit_acc_nxt[p] = 1'b0;
      end else if (cmp_valid_r[p]) begin
        hit_acc_nxt[p] = frame_hit[p];
      end
    end
  end

  // Set fired on a firing frame, clear it on a rearm
  always_comb begin
    fire_set = '0;
    evt_nxt  = '0;
    for (int p = 0; p < NUM_ENG; p++) begin
      if (frame_fire[p]) begin
        fire_set[cmp_ch_r[p]] = 1'b1;
        evt_nxt[cmp_ch_r[p]].trigger = 1'b1;
      end
    end
    fired_nxt = (fired_r & ~i_rearm) | fire_set;
  end

  always_comb begin
    for (int p = 0; p < NUM_ENG; p++) begin
      res_nxt[p].valid = frame_end[p];
      res_nxt[p].hit   = frame_end[p] && frame_hit[p];
      res_nxt[p].fired = frame_fire[p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_acc_r <= '0;
      fired_r   <= '0;
      res_r     <= '0;
      evt_r     <= '0;
    end else begin
      hit_acc_r <= hit_acc_nxt;
      fired_r   <= fired_nxt;
      res_r     <= res_nxt;
      evt_r     <= evt_nxt;
    end
  end

  // Decide every armed frame; captures are not offered yet
  logic [NUM_CH-1:0] decided_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decided_r <= '0;
    end else begin
      decided_r <= '0;
      for (int p = 0; p < NUM_ENG; p++) begin
        if (frame_end[p] && cmp_armed_r[p]) begin
          decided_r[cmp_ch_r[p]] <= 1'b1;
        end
      end
    end
  end

  assign o_decided       = decided_r;
  assign o_cap_job_valid = 1'b0;
  assign o_cap_job       = '0;
  assign o_cap_active    = '0;

  assign o_trig_res      = res_r;
  assign o_fired         = fired_r;
  assign o_evt           = evt_r;

`ifndef SYNTHESIS
  // Two pipelines never finish frames of one channel in the same cycle
  a_one_frame_per_ch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_end[0] && frame_end[1] |-> cmp_ch_r[0] != cmp_ch_r[1])
  else $error("hth_trigger: both pipelines end a frame of channel %0d", cmp_ch_r[0]);

  for (genvar p = 0; p < NUM_ENG; p++) begin : g_chk
    // The channel of a frame holds from its first to its last point
    a_ch_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmp_valid_r[p] && !cmp_last_r[p] && i_trig_pt[p].valid |-> i_trig_pt[p].ch == cmp_ch_r[p])
    else $error("hth_trigger: channel changed inside a frame on pipeline %0d", p);
  end
`endif

endmodule
