// Admission terms of the selected channel

module hth_regs_adm_terms
  import hth_pkg::*;
  import hth_regs_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_load_set,
    input  logic                     i_load_term,
    // The smallest N of the selected channel is used only in the first pass
    /* verilator lint_off UNUSEDSIGNAL */
    input  adm_ch_t                  i_sel,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [    CH_W-1:0] i_sel_ch,
    input  logic      [UNLOAD_W-1:0] i_nmin8,
    input  logic      [UNLOAD_W-1:0] i_umax,
    input  logic      [ LOG2N_W-1:0] i_nmin,
    input  logic                     i_share,
    output adm_term_t                o_term
);

  adm_set_wide_t                   cur_wide;
  adm_set_wide_t                   old_wide;
  adm_set_term_t                   cur_set_r;
  adm_set_term_t                   old_set_r;
  logic                            has_old_r;
  logic          [       CH_W-1:0] set_chan_r;
  logic                            set_counted_r;
  logic          [     RESV_W-1:0] set_frames_r;
  logic          [   PERIOD_W-1:0] set_period_r;
  logic          [ADM_SLACK_W-1:0] set_fs_r;
  adm_set_term_t                   merged;
  adm_term_t                       term_nxt;
  adm_term_t                       term_r;

  // Terms of one set against the smallest N and the largest unload of the mix
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic adm_set_wide_t set_terms(input adm_set_t set, input logic [UNLOAD_W-1:0] nmin8,
                                              input logic [UNLOAD_W-1:0] umax,
                                              input logic [LOG2N_W-1:0] nmin, input logic share);
    adm_set_wide_t                  wide;
    logic          [ADM_WIDE_W-1:0] n_samples;
    logic          [ADM_WIDE_W-1:0] n8;
    logic          [ADM_WIDE_W-1:0] extra;
    logic          [ADM_WIDE_W-1:0] stage_count;
    n_samples   = ADM_WIDE_W'(1) << set.log2n;
    n8          = n_samples >> 3;
    stage_count = ADM_WIDE_W'(stages_of(set.log2n));
    wide.unload = ADM_WIDE_W'(charged_unload(set.log2n, set.out_raw, nmin, share));
    extra       = (wide.unload > ADM_WIDE_W'(nmin8)) ? (wide.unload - ADM_WIDE_W'(nmin8)) : '0;
    wide.cost   = ADM_WIDE_W'(cost_of(set.log2n)) + extra;
    // A frame that holds an engine can also wait in stage 2 for the longest unload of the mix
    wide.busy   = wide.cost + ((ADM_WIDE_W'(umax) > n8) ? (ADM_WIDE_W'(umax) - n8) : '0);
    if (set.out_raw) begin
      wide.beats = ADM_WIDE_W'(HDR_BEATS) + (n_samples >> 1);
    end else begin
      wide.beats = ADM_WIDE_W'(HDR_BEATS) + ((ADM_WIDE_W'(1) << set.log2p) >> 3);
    end
    // W = c + U - S N/8 reduces to 16 S + 32 + U plus the stage-2 wait term
    wide.own_wait   = (stage_count << 4) + ADM_WIDE_W'(FRAME_SETUP) + extra + wide.unload;
    wide.hold_const = n8 + ADM_WIDE_W'(32);
    if (set.arm) begin
      wide.hold_const = wide.hold_const + wide.cost + wide.unload + ADM_WIDE_W'(TRIG_LAT) +
          ADM_WIDE_W'(CAP_INTERVAL);
    end
    wide.pin = n_samples + (set.arm ? ADM_WIDE_W'(set.pre) : '0);
    return wide;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic adm_set_term_t set_narrow(input adm_set_wide_t wide,
                                               input logic [HOP_W-1:0] hop,
                                               input logic [ADM_ZLAT_W-1:0] zoom_lat);
    adm_set_term_t term;
    term.unload     = UNLOAD_W'(wide.unload);
    term.cost       = COST_W'(wide.cost);
    term.busy       = COST_W'(wide.busy);
    term.beats      = ADM_BEAT_W'(wide.beats);
    term.own_wait   = COST_W'(wide.own_wait);
    term.hold_const = ADM_TCONST_W'(wide.hold_const);
    term.pin        = ADM_PIN_W'(wide.pin);
    term.hop        = hop;
    term.zoom_lat   = zoom_lat;
    return term;
  endfunction

  // Derive the terms of each set of the selected channel
  always_comb begin
    cur_wide = set_terms(i_sel.cur, i_nmin8, i_umax, i_nmin, i_share);
    old_wide = set_terms(i_sel.old, i_nmin8, i_umax, i_nmin, i_share);
  end

  always_ff @(posedge i_clk) begin
    if (i_load_set) begin
      cur_set_r     <= set_narrow(cur_wide, i_sel.cur.hop, i_sel.cur.zoom_lat);
      old_set_r     <= set_narrow(old_wide, i_sel.old.hop, i_sel.old.zoom_lat);
      has_old_r     <= i_sel.has_old;
      set_chan_r    <= i_sel_ch;
      set_counted_r <= i_sel.counted;
      set_frames_r  <= i_sel.frames;
      set_period_r  <= i_sel.period;
      set_fs_r      <= ADM_SLACK_W'(i_sel.fs_count) << 9;
    end
  end

  // Take the larger term of the two sets, then the channel's constants
  always_comb begin
    merged = cur_set_r;
    if (has_old_r) begin
      if (old_set_r.unload > merged.unload) merged.unload = old_set_r.unload;
      if (old_set_r.cost > merged.cost) merged.cost = old_set_r.cost;
      if (old_set_r.busy > merged.busy) merged.busy = old_set_r.busy;
      if (old_set_r.beats > merged.beats) merged.beats = old_set_r.beats;
      if (old_set_r.own_wait > merged.own_wait) merged.own_wait = old_set_r.own_wait;
      if (old_set_r.hold_const > merged.hold_const) merged.hold_const = old_set_r.hold_const;
      if (old_set_r.pin > merged.pin) merged.pin = old_set_r.pin;
      if (old_set_r.hop > merged.hop) merged.hop = old_set_r.hop;
      if (old_set_r.zoom_lat > merged.zoom_lat) merged.zoom_lat = old_set_r.zoom_lat;
    end

    term_nxt.chan = set_chan_r;
    term_nxt.counted = set_counted_r;
    term_nxt.reserved = set_counted_r && (set_frames_r != '0);
    term_nxt.cost = merged.cost;
    term_nxt.busy = merged.busy;
    term_nxt.beats = merged.beats;
    term_nxt.own_wait = merged.own_wait;
    // The zoom unit's pass-through latency counts for every channel, its chain for a zoomed one
    term_nxt.lat_const = ADM_LCONST_W'(merged.cost) + ADM_LCONST_W'(merged.unload) +
        ADM_LCONST_W'(64) + ADM_LCONST_W'(3) * ADM_LCONST_W'(merged.beats) +
        ADM_LCONST_W'(ZOOM_PASS_LAT) + ADM_LCONST_W'(merged.zoom_lat);
    term_nxt.hold_const = merged.hold_const;
    term_nxt.slack = $signed(set_fs_r - ADM_SLACK_W'(merged.pin));
    term_nxt.frames = set_frames_r;
    term_nxt.period = set_period_r;
    term_nxt.hop = merged.hop;
  end

  always_ff @(posedge i_clk) begin
    if (i_load_term) begin
      term_r <= term_nxt;
    end
  end

  assign o_term = term_r;

`ifndef SYNTHESIS
  function automatic logic wide_fits(input adm_set_wide_t wide);
    return (wide.unload < (ADM_WIDE_W'(1) << UNLOAD_W)) && (wide.cost < (ADM_WIDE_W'(1) << COST_W)) &&
        (wide.busy < (ADM_WIDE_W'(1) << COST_W)) && (wide.beats < (ADM_WIDE_W'(1) << ADM_BEAT_W)) &&
        (wide.own_wait < (ADM_WIDE_W'(1) << COST_W)) &&
        (wide.hold_const < (ADM_WIDE_W'(1) << ADM_TCONST_W)) && (wide.pin < (ADM_WIDE_W'(1) << ADM_PIN_W));
  endfunction

  logic [63:0] lat_wide;

  always_comb begin
    lat_wide = 64'(merged.cost) + 64'(merged.unload) + 64'd64 + 64'd3 * 64'(merged.beats) +
        64'(ZOOM_PASS_LAT) + 64'(merged.zoom_lat);
  end

  a_set_terms_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load_set |-> wide_fits(
      cur_wide
  ) && (!i_sel.has_old || wide_fits(
      old_wide
  )))
  else
    $error(
        "hth_regs_adm_terms: a cost, unload, beat or hold term of channel %0d is too wide", i_sel_ch
    );
  a_latency_const_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load_term |-> lat_wide < (64'd1 << ADM_LCONST_W))
  else $error("hth_regs_adm_terms: latency constant too wide");
`endif

endmodule
