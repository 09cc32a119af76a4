// Sample holds of queued, dispatched and undecided frames

module hth_sched_hold
  import hth_pkg::*;
#(
    parameter int unsigned ARM_DEPTH = 4,
    parameter int unsigned CNT_W     = 7
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic        [ NUM_CH-1:0]             i_enable,
    input  logic        [ NUM_CH-1:0]             i_push_taken,
    input  frame_desc_t                           i_push_desc,
    input  logic        [ NUM_CH-1:0]             i_head_valid,
    input  frame_desc_t [ NUM_CH-1:0]             i_head_desc,
    input  logic        [ NUM_CH-1:0]             i_pending,
    input  logic        [ NUM_CH-1:0][ CNT_W-1:0] i_count,
    input  logic        [ NUM_CH-1:0]             i_pop,
    input  logic        [NUM_ENG-1:0]             i_accept,
    input  logic        [NUM_ENG-1:0][  CH_W-1:0] i_accept_ch,
    input  frame_desc_t [NUM_ENG-1:0]             i_accept_desc,
    input  eng_stat_t   [NUM_ENG-1:0]             i_eng_stat,
    input  logic        [ NUM_CH-1:0]             i_decided,
    output logic        [ NUM_CH-1:0]             o_armed_full,
    output logic        [ NUM_CH-1:0]             o_busy,
    output logic        [ NUM_CH-1:0]             o_hold_valid,
    output logic        [ NUM_CH-1:0][SCNT_W-1:0] o_hold_cnt
);

  localparam int unsigned ARM_CNT_W = $clog2(ARM_DEPTH + 1);

  typedef struct packed {
    logic              valid;
    logic [SCNT_W-1:0] cnt;
  } point_t;

  // Hold point of a frame, PRE samples early when it is armed
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SCNT_W-1:0] point_of(input frame_desc_t desc, input logic wrapped);
    if (!desc.cfg.arm) return desc.start_cnt;
    // Pin no earlier than count 0, the first sample stored after the enable, until the count wraps
    if (!wrapped && desc.start_cnt < SCNT_W'(desc.cfg.pre)) return '0;
    return desc.start_cnt - SCNT_W'(desc.cfg.pre);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Older of two points in wrapped time
  function automatic point_t older(input point_t a, input point_t b);
    if (!a.valid) return b;
    if (!b.valid) return a;
    return ($signed(b.cnt - a.cnt) < 0) ? b : a;
  endfunction

  // Dispatched frames held per engine until their stage-1 read is issued
  logic   [NUM_ENG-1:0]                            eng_hold_r;
  logic   [NUM_ENG-1:0]                            eng_release_r;
  logic   [NUM_ENG-1:0][     CH_W-1:0]             eng_hold_ch_r;
  logic   [NUM_ENG-1:0][   SCNT_W-1:0]             eng_hold_cnt_r;

  // Dispatched armed frames held until their decision
  logic   [ NUM_CH-1:0][ARM_CNT_W-1:0]             arm_cnt_r;
  logic   [ NUM_CH-1:0][ARM_DEPTH-1:0][SCNT_W-1:0] arm_point_r;
  logic   [ NUM_CH-1:0]                            arm_push;
  logic   [ NUM_CH-1:0][   SCNT_W-1:0]             arm_push_point;
  logic   [ NUM_CH-1:0]                            decided_r;

  // Queued frames pushed with an older point than the frame before them
  logic   [ NUM_CH-1:0][   SCNT_W-1:0]             last_point_r;
  logic   [ NUM_CH-1:0]                            dip_valid_r;
  logic   [ NUM_CH-1:0][   SCNT_W-1:0]             dip_point_r;
  logic   [ NUM_CH-1:0][    CNT_W-1:0]             dip_left_r;

  logic   [ NUM_CH-1:0]                            hold_valid_r;
  logic   [ NUM_CH-1:0][   SCNT_W-1:0]             hold_cnt_r;
  point_t [ NUM_CH-1:0]                            hold_nxt;
  logic   [ SCNT_W-1:0]                            push_point;

  // Channels whose sample count has wrapped since the enable
  logic   [ NUM_CH-1:0]                            count_top_r;
  logic   [ NUM_CH-1:0]                            wrapped_r;
  logic                                            push_wrapped;

  assign push_wrapped = wrapped_r[i_push_desc.ch] ||
      (count_top_r[i_push_desc.ch] && !i_push_desc.start_cnt[SCNT_W-1]);
  assign push_point = point_of(i_push_desc, push_wrapped);

  // Note a wrap when the top bit of the pushed start counts falls, because HOP is far below 2^31
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_top_r <= '0;
      wrapped_r   <= '0;
    end else begin
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        if (!i_enable[ch]) begin
          count_top_r[ch] <= 1'b0;
          wrapped_r[ch]   <= 1'b0;
        end else if (i_push_taken[ch]) begin
          count_top_r[ch] <= i_push_desc.start_cnt[SCNT_W-1];
          wrapped_r[ch]   <= push_wrapped;
        end
      end
    end
  end

  // Follow each engine's frame until two cycles after s1_issued
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eng_hold_r     <= '0;
      eng_release_r  <= '0;
      eng_hold_ch_r  <= '0;
      eng_hold_cnt_r <= '0;
    end else begin
      for (int unsigned e = 0; e < NUM_ENG; e++) begin
        if (i_accept[e]) begin
          eng_hold_r[e]     <= 1'b1;
          eng_release_r[e]  <= 1'b0;
          eng_hold_ch_r[e]  <= i_accept_ch[e];
          eng_hold_cnt_r[e] <= point_of(i_accept_desc[e], wrapped_r[i_accept_ch[e]]);
        end else if (eng_release_r[e]) begin
          eng_hold_r[e]    <= 1'b0;
          eng_release_r[e] <= 1'b0;
        end else if (i_eng_stat[e].s1_issued && eng_hold_r[e]) begin
          eng_release_r[e] <= 1'b1;
        end
      end
    end
  end

  // Find armed frames taken by an engine
  always_comb begin
    arm_push       = '0;
    arm_push_point = '0;
    for (int unsigned e = 0; e < NUM_ENG; e++) begin
      if (i_accept[e] && i_accept_desc[e].cfg.arm) begin
        arm_push[i_accept_ch[e]]       = 1'b1;
        arm_push_point[i_accept_ch[e]] = point_of(i_accept_desc[e], wrapped_r[i_accept_ch[e]]);
      end
    end
  end

  // Keep the oldest point of the armed frames in the first entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arm_cnt_r   <= '0;
      arm_point_r <= '0;
      decided_r   <= '0;
    end else begin
      decided_r <= i_decided;
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        logic [ARM_DEPTH-1:0][SCNT_W-1:0] entry;
        logic [ARM_CNT_W-1:0]             count;
        entry = arm_point_r[ch];
        count = arm_cnt_r[ch];

        // Release an entry two cycles after its decision
        if (decided_r[ch] && count != '0) begin
          for (int unsigned k = 0; k + 1 < ARM_DEPTH; k++) begin
            entry[k] = entry[k+1];
          end
          count = count - 1'b1;
        end

        // Add a dispatched armed frame and age the entries ahead of it
        if (arm_push[ch]) begin
          for (int unsigned k = 0; k < ARM_DEPTH; k++) begin
            if (32'(k) < 32'(count) && $signed(arm_push_point[ch] - entry[k]) < 0) begin
              entry[k] = arm_push_point[ch];
            end else if (32'(k) == 32'(count)) begin
              entry[k] = arm_push_point[ch];
            end
          end
          count = count + 1'b1;
        end
        arm_cnt_r[ch]   <= count;
        arm_point_r[ch] <= entry;
      end
    end
  end

  // Track the last point pushed and the oldest dip still queued
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_point_r <= '0;
      dip_valid_r  <= '0;
      dip_point_r  <= '0;
      dip_left_r   <= '0;
    end else begin
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        logic queued;
        queued = i_head_valid[ch] || i_pending[ch];
        if (i_pop[ch] && dip_left_r[ch] != '0) begin
          dip_left_r[ch] <= dip_left_r[ch] - 1'b1;
          if (dip_left_r[ch] == CNT_W'(1)) begin
            dip_valid_r[ch] <= 1'b0;
          end
        end
        if (i_push_taken[ch]) begin
          last_point_r[ch] <= push_point;
          if (queued && $signed(push_point - last_point_r[ch]) < 0) begin
            dip_valid_r[ch] <= 1'b1;
            dip_left_r[ch]  <= i_count[ch] + 1'b1 - CNT_W'(i_pop[ch]);
            if (!dip_valid_r[ch] || $signed(push_point - dip_point_r[ch]) < 0) begin
              dip_point_r[ch] <= push_point;
            end
          end
        end
        if (!i_enable[ch]) begin
          dip_valid_r[ch] <= 1'b0;
          dip_left_r[ch]  <= '0;
        end
      end
    end
  end

  // Take the oldest point of each channel through a tree of compares
  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      point_t eng_point  [NUM_ENG];
      point_t engines;
      point_t armed;
      point_t head;
      point_t carry;
      point_t dip;
      point_t push;
      point_t dispatched;
      point_t queued;
      for (int unsigned e = 0; e < NUM_ENG; e++) begin
        eng_point[e].valid = eng_hold_r[e] && 32'(eng_hold_ch_r[e]) == ch;
        eng_point[e].cnt   = eng_hold_cnt_r[e];
      end
      engines = eng_point[0];
      for (int unsigned e = 1; e < NUM_ENG; e++) begin
        engines = older(engines, eng_point[e]);
      end
      armed.valid  = (arm_cnt_r[ch] != '0);
      armed.cnt    = arm_point_r[ch][0];
      head.valid   = i_head_valid[ch];
      head.cnt     = point_of(i_head_desc[ch], wrapped_r[ch]);

      // Keep the last hold while the next head is read from the RAM
      carry.valid  = !i_head_valid[ch] && i_pending[ch] && hold_valid_r[ch];
      carry.cnt    = hold_cnt_r[ch];
      dip.valid    = dip_valid_r[ch];
      dip.cnt      = dip_point_r[ch];
      push.valid   = i_push_taken[ch];
      push.cnt     = push_point;

      dispatched   = older(engines, armed);
      queued       = older(older(head, carry), older(dip, push));
      hold_nxt[ch] = older(dispatched, queued);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= '0;
      hold_cnt_r   <= '0;
    end else begin
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        hold_valid_r[ch] <= hold_nxt[ch].valid;
        if (hold_nxt[ch].valid) begin
          hold_cnt_r[ch] <= hold_nxt[ch].cnt;
        end
      end
    end
  end

  // Flag channels with dispatched frames still held
  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      o_armed_full[ch] = (arm_cnt_r[ch] == ARM_CNT_W'(ARM_DEPTH));
      o_busy[ch]       = (arm_cnt_r[ch] != '0) || decided_r[ch];
      for (int unsigned e = 0; e < NUM_ENG; e++) begin
        if (eng_hold_r[e] && 32'(eng_hold_ch_r[e]) == ch) begin
          o_busy[ch] = 1'b1;
        end
      end
    end
  end

  assign o_hold_valid = hold_valid_r;
  assign o_hold_cnt   = hold_cnt_r;

`ifndef SYNTHESIS
  for (genvar e = 0; e < NUM_ENG; e++) begin : g_check_eng
    a_s1_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_eng_stat[e].s1_issued |-> eng_hold_r[e] && !eng_release_r[e])
    else $error("hth_sched_hold: s1_issued without a dispatched frame on engine %0d", e);
  end
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_check_ch
    a_decided_armed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_decided[ch] |-> arm_cnt_r[ch] != '0)
    else $error("hth_sched_hold: decision on channel %0d without an armed frame", ch);
    a_armed_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arm_push[ch] |-> !o_armed_full[ch] || decided_r[ch])
    else $error("hth_sched_hold: armed frame of channel %0d dispatched with no room", ch);
    a_hold_no_gap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_head_valid[ch] || i_pending[ch] || arm_cnt_r[ch] != '0 |=> hold_valid_r[ch])
    else $error("hth_sched_hold: channel %0d holds frames and no hold", ch);
  end
`endif

endmodule
