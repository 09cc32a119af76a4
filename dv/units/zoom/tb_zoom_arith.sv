// Zoom arithmetic testbench

`timescale 1ns / 1ps

module tb_zoom_arith;
  import hth_pkg::*;
  import hth_zoom_tables_pkg::*;

  import "DPI-C" function int zoom_ref_table_check(
    input int index,
    input int cos_entry,
    input int sin_entry
  );
  import "DPI-C" function int zoom_ref_coef(
    input int filter,
    input int tap
  );
  import "DPI-C" function int zoom_ref_taps(input int filter);
  import "DPI-C" function int zoom_ref_osc(input int phase);
  import "DPI-C" function int zoom_ref_mix(
    input int phase,
    input int i,
    input int q
  );
  import "DPI-C" function void zoom_ref_tap_put(
    input int entry,
    input int re,
    input int im
  );
  import "DPI-C" function int zoom_ref_fir(input int filter);
  import "DPI-C" function int zoom_ref_gain(
    input int re,
    input int im,
    input int gain
  );
  import "DPI-C" function int zoom_ref_re();
  import "DPI-C" function int zoom_ref_im();
  import "DPI-C" function int zoom_ref_sat();

  localparam int unsigned TAG_W = 32;
  localparam int unsigned WATCHDOG = 2_000_000;
  localparam int FILTER_S = 0;
  localparam int FILTER_M = 1;
  localparam int FILTER_L = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int unsigned errors = 0;

  always #6.25 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED tb_zoom_arith: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  function automatic void fail(input string msg);
    errors++;
    if (errors < 30) $display("ERROR at cycle %0d: %s", cycle, msg);
  endfunction

  // Expected results by tag, with the cycle each input was given
  typedef struct {
    int              re;
    int              im;
    bit              sat;
    longint unsigned given;
  } expect_t;

  // Devices under test
  logic                       mix_valid = 1'b0;
  logic    [      FREQ_W-1:0] mix_phase = '0;
  sample_t                    mix_sample = '0;
  logic    [       TAG_W-1:0] mix_tag = '0;
  logic                       mix_out_valid;
  zline_t                     mix_line;
  logic    [       TAG_W-1:0] mix_out_tag;

  logic                       early_valid = 1'b0;
  logic                       early_use_hm = 1'b0;
  zline_t  [ZOOM_HM_TAPS-1:0] early_taps = '0;
  logic    [       TAG_W-1:0] early_tag = '0;
  logic                       early_out_valid;
  zline_t                     early_line;
  logic    [       TAG_W-1:0] early_out_tag;

  logic                       final_valid = 1'b0;
  zline_t  [ZOOM_HL_TAPS-1:0] final_taps = '0;
  logic    [       TAG_W-1:0] final_tag = '0;
  logic                       final_out_valid;
  zline_t                     final_line;
  logic    [       TAG_W-1:0] final_out_tag;

  logic                       gain_valid = 1'b0;
  logic    [      GAIN_W-1:0] gain_shift = '0;
  zline_t                     gain_line = '0;
  logic    [       TAG_W-1:0] gain_tag = '0;
  logic                       gain_out_valid;
  sample_t                    gain_sample;
  logic                       gain_sat;
  logic    [       TAG_W-1:0] gain_out_tag;

  hth_zoom_mixer #(
      .TAG_W(TAG_W)
  ) u_mixer (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_valid (mix_valid),
      .i_phase (mix_phase),
      .i_sample(mix_sample),
      .i_tag   (mix_tag),
      .o_valid (mix_out_valid),
      .o_line  (mix_line),
      .o_tag   (mix_out_tag)
  );

  hth_zoom_fir_early #(
      .TAG_W(TAG_W)
  ) u_early (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_valid (early_valid),
      .i_use_hm(early_use_hm),
      .i_taps  (early_taps),
      .i_tag   (early_tag),
      .o_valid (early_out_valid),
      .o_line  (early_line),
      .o_tag   (early_out_tag)
  );

  hth_zoom_fir_final #(
      .TAG_W(TAG_W)
  ) u_final (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(final_valid),
      .i_taps (final_taps),
      .i_tag  (final_tag),
      .o_valid(final_out_valid),
      .o_line (final_line),
      .o_tag  (final_out_tag)
  );

  hth_zoom_gain #(
      .TAG_W(TAG_W)
  ) u_gain (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_valid (gain_valid),
      .i_gain  (gain_shift),
      .i_line  (gain_line),
      .i_tag   (gain_tag),
      .o_valid (gain_out_valid),
      .o_sample(gain_sample),
      .o_sat   (gain_sat),
      .o_tag   (gain_out_tag)
  );

  // Check every output against its expected value and its fixed latency
  expect_t mix_expect[int];
  expect_t early_expect[int];
  expect_t final_expect[int];
  expect_t gain_expect[int];
  int mix_checked = 0;
  int early_checked = 0;
  int final_checked = 0;
  int gain_checked = 0;

  function automatic void check_out(input string name, ref expect_t expected[int], input int tag,
                                    input int re, input int im, input bit sat, input int latency,
                                    ref int checked);
    if (!expected.exists(tag)) begin
      fail($sformatf("%s: output with unknown tag %0d", name, tag));
      return;
    end
    if (cycle - expected[tag].given != longint'(latency)) begin
      fail($sformatf(
           "%s: tag %0d after %0d clocks, not %0d", name, tag, cycle - expected[tag].given, latency
           ));
    end
    if (re != expected[tag].re || im != expected[tag].im || sat != expected[tag].sat) begin
      fail($sformatf(
           "%s: tag %0d gave (%0d, %0d, sat %0b), expected (%0d, %0d, sat %0b)",
           name,
           tag,
           re,
           im,
           sat,
           expected[tag].re,
           expected[tag].im,
           expected[tag].sat
           ));
    end
    expected.delete(tag);
    checked++;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (mix_out_valid) begin
        check_out("mixer", mix_expect, mix_out_tag, mix_line.re, mix_line.im, 1'b0, ZOOM_MIX_LAT,
                  mix_checked);
      end
      if (early_out_valid) begin
        check_out("early", early_expect, early_out_tag, early_line.re, early_line.im, 1'b0,
                  ZOOM_EARLY_LAT, early_checked);
      end
      if (final_out_valid) begin
        check_out("final", final_expect, final_out_tag, final_line.re, final_line.im, 1'b0,
                  ZOOM_FINAL_LAT, final_checked);
      end
      if (gain_out_valid) begin
        check_out("gain", gain_expect, gain_out_tag, gain_sample.i, gain_sample.q, gain_sat,
                  ZOOM_GAIN_LAT, gain_checked);
      end
      if (gain_sat && !gain_out_valid) fail("gain: saturation flag without a sample");
    end
  end

  // Check the oscillator inside the mixer at its quadrant-fold register
  int unsigned osc_phase[int];
  int osc_checked = 0;

  always @(posedge clk) begin
    if (rst_n && u_mixer.valid_r[2]) begin
      int tag;
      tag = u_mixer.tag_r[2];
      void'(zoom_ref_osc(osc_phase[tag]));
      if (u_mixer.cos3_r != zoom_ref_re() || u_mixer.sin3_r != zoom_ref_im()) begin
        fail($sformatf(
             "oscillator: phase %08h gave (%0d, %0d), expected (%0d, %0d)",
             osc_phase[tag],
             u_mixer.cos3_r,
             u_mixer.sin3_r,
             zoom_ref_re(),
             zoom_ref_im()
             ));
      end
      osc_phase.delete(tag);
      osc_checked++;
    end
  end

  // Stimulus helpers
  int ties_mix = 0;
  int ties_early = 0;
  int ties_final = 0;
  int ties_gain = 0;
  int sats = 0;

  function automatic int rand_range(input int limit);
    return int'($urandom_range(2 * limit)) - limit;
  endfunction

  task automatic idle(input int clocks);
    repeat (clocks) @(posedge clk);
  endtask

  task automatic mix_put(input int unsigned phase, input int i, input int q);
    int tag;
    tag = mix_tag + 1;
    ties_mix += zoom_ref_mix(phase, i, q);
    mix_expect[tag] = '{re: zoom_ref_re(), im: zoom_ref_im(), sat: 1'b0, given: cycle + 1};
    osc_phase[tag]  = phase;
    mix_valid <= 1'b1;
    mix_phase <= phase;
    mix_sample <= '{i: SAMPLE_W'(i), q: SAMPLE_W'(q)};
    mix_tag <= tag;
    @(posedge clk);
    // Drop valid only for a gap, and leave it high from one input to the next.
    // With --timing, the Verilator bench keeps the first of two nonblocking
    // writes to one variable in a time step from a resumed process, so a drop
    // followed by the next input's raise held valid low on back-to-back inputs.
    if ($urandom_range(4) == 0) begin
      mix_valid <= 1'b0;
      @(posedge clk);
    end
  endtask

  // Largest input magnitude per filter that keeps every output within its bound
  function automatic int safe_input(input int filter);
    longint l1;
    longint out_max;
    l1 = 0;
    for (int n = 0; n < zoom_ref_taps(filter); n++) begin
      l1 += longint
          '(zoom_ref_coef(filter, n) < 0 ? -zoom_ref_coef(filter, n) : zoom_ref_coef(filter, n));
    end
    out_max = filter == FILTER_S ? ZOOM_HS_OUT_MAX : filter == FILTER_M ? ZOOM_HM_OUT_MAX :
        ZOOM_HL_OUT_MAX;
    return int'((out_max <<< ZOOM_COEF_FRAC) / l1);
  endfunction

  // Tap patterns: 0 random, 1 worst case with the coefficients' signs, 2 its negation,
  // 3 centre tap only with an odd value (a tie)
  function automatic void fill_taps(input int filter, input int pattern, input int limit,
                                    output int re[ZOOM_HL_TAPS], output int im[ZOOM_HL_TAPS]);
    int taps;
    taps = zoom_ref_taps(filter);
    for (int n = 0; n < ZOOM_HL_TAPS; n++) begin
      int sign;
      sign = zoom_ref_coef(filter, n % taps) < 0 ? -1 : 1;
      case (pattern)
        1: begin
          re[n] = sign * limit;
          im[n] = -sign * limit;
        end
        2: begin
          re[n] = -sign * limit;
          im[n] = sign * limit;
        end
        3: begin
          re[n] = n == (taps - 1) / 2 ? 2 * rand_range(limit / 2) + 1 : 0;
          im[n] = n == (taps - 1) / 2 ? 2 * rand_range(limit / 2) - 1 : 0;
        end
        default: begin
          re[n] = rand_range(limit);
          im[n] = rand_range(limit);
        end
      endcase
    end
  endfunction

  task automatic early_put(input bit use_hm, input int pattern);
    int filter;
    int offset;
    int re[ZOOM_HL_TAPS];
    int im[ZOOM_HL_TAPS];
    int tag;
    filter = use_hm ? FILTER_M : FILTER_S;
    offset = use_hm ? 0 : ZOOM_HM_TAPS - ZOOM_HS_TAPS;
    fill_taps(filter, pattern, safe_input(filter), re, im);
    for (int n = 0; n < zoom_ref_taps(filter); n++) zoom_ref_tap_put(n, re[n], im[n]);
    tag = early_tag + 1;
    ties_early += zoom_ref_fir(filter);
    early_expect[tag] = '{re: zoom_ref_re(), im: zoom_ref_im(), sat: 1'b0, given: cycle + 1};
    // H_S must ignore the older entries, so they carry full-range values
    for (int e = 0; e < ZOOM_HM_TAPS; e++) begin
      if (e < offset) begin
        early_taps[e] <= '{re: ZOOM_LINE_W'($urandom), im: ZOOM_LINE_W'($urandom)};
      end else begin
        early_taps[e] <= '{re: ZOOM_LINE_W'(re[e-offset]), im: ZOOM_LINE_W'(im[e-offset])};
      end
    end
    early_valid <= 1'b1;
    early_use_hm <= use_hm;
    early_tag <= tag;
    @(posedge clk);
    if ($urandom_range(4) == 0) begin
      early_valid <= 1'b0;
      @(posedge clk);
    end
  endtask

  task automatic final_put(input int pattern);
    int re  [ZOOM_HL_TAPS];
    int im  [ZOOM_HL_TAPS];
    int tag;
    fill_taps(FILTER_L, pattern, safe_input(FILTER_L), re, im);
    for (int n = 0; n < ZOOM_HL_TAPS; n++) zoom_ref_tap_put(n, re[n], im[n]);
    tag = final_tag + 1;
    ties_final += zoom_ref_fir(FILTER_L);
    final_expect[tag] = '{re: zoom_ref_re(), im: zoom_ref_im(), sat: 1'b0, given: cycle + 1};
    for (int e = 0; e < ZOOM_HL_TAPS; e++) begin
      final_taps[e] <= '{re: ZOOM_LINE_W'(re[e]), im: ZOOM_LINE_W'(im[e])};
    end
    final_valid <= 1'b1;
    final_tag   <= tag;
    @(posedge clk);
    final_valid <= 1'b0;
    @(posedge clk);
    if ($urandom_range(3) == 0) @(posedge clk);
  endtask

  task automatic gain_put(input int re, input int im, input int gain);
    int tag;
    tag = gain_tag + 1;
    ties_gain += zoom_ref_gain(re, im, gain);
    sats += zoom_ref_sat();
    gain_expect[tag] = '{
        re: zoom_ref_re(),
        im: zoom_ref_im(),
        sat: zoom_ref_sat() != 0,
        given: cycle + 1
    };
    gain_valid <= 1'b1;
    gain_shift <= GAIN_W'(gain);
    gain_line  <= '{re: ZOOM_LINE_W'(re), im: ZOOM_LINE_W'(im)};
    gain_tag   <= tag;
    @(posedge clk);
    if ($urandom_range(4) == 0) begin
      gain_valid <= 1'b0;
      @(posedge clk);
    end
  endtask

  // Tables of the package against the specification's formulas and the generator's header
  task automatic check_tables();
    logic [2*ZOOM_OSC_TAB_W-1:0] entry;
    for (int index = 0; index < (1 << ZOOM_OSC_IDX_W); index++) begin
      entry = ZOOM_OSC_TABLE[index];
      if (zoom_ref_table_check(
              index, int'(entry[2*ZOOM_OSC_TAB_W-1:ZOOM_OSC_TAB_W]), int'(entry[ZOOM_OSC_TAB_W-1:0])
          ) == 0) begin
        fail($sformatf("table: entry %0d differs from its formula", index));
      end
    end
    for (int p = 0; p < ZOOM_HL_PAIRS; p++) begin
      if (p < ZOOM_HS_PAIRS && (ZOOM_HS_COEF[p] != zoom_ref_coef(
              FILTER_S, 2 * p
          ) || ZOOM_HS_COEF[p] != zoom_ref_coef(
              FILTER_S, ZOOM_HS_TAPS - 1 - 2 * p
          ))) begin
        fail($sformatf("table: H_S pair %0d", p));
      end
      if (p < ZOOM_HM_PAIRS && (ZOOM_HM_COEF[p] != zoom_ref_coef(
              FILTER_M, 2 * p
          ) || ZOOM_HM_COEF[p] != zoom_ref_coef(
              FILTER_M, ZOOM_HM_TAPS - 1 - 2 * p
          ))) begin
        fail($sformatf("table: H_M pair %0d", p));
      end
      if (ZOOM_HL_COEF[p] != zoom_ref_coef(
              FILTER_L, 2 * p
          ) || ZOOM_HL_COEF[p] != zoom_ref_coef(
              FILTER_L, ZOOM_HL_TAPS - 1 - 2 * p
          )) begin
        fail($sformatf("table: H_L pair %0d", p));
      end
    end
    $display("tb_zoom_arith: oscillator table and coefficients match the formulas and the header");
  endtask

  task automatic run_mixer();
    int unsigned freqs[$];
    int found;
    int corner[4] = '{-32768, 32767, -1, 0};

    // Every table step in every quadrant, at both ends and the middle of the step
    for (int quadrant = 0; quadrant < 4; quadrant++) begin
      for (int index = 0; index < (1 << ZOOM_OSC_IDX_W); index++) begin
        foreach (corner[c]) begin
          int unsigned fine;
          fine = c == 0 ? 0 : c == 1 ? 32'hfffff : c == 2 ? 32'h80000 : $urandom_range(32'hfffff);
          mix_put((quadrant << 30) | (index << 20) | fine, rand_range(32767), rand_range(32767));
        end
      end
    end
    $display("tb_zoom_arith: mixer, %0d table steps given", 4 << ZOOM_OSC_IDX_W);

    // Full-scale corners of the input at random phases
    for (int n = 0; n < 2000; n++) begin
      mix_put($urandom, corner[$urandom_range(3)], corner[$urandom_range(3)]);
    end

    // Phase sequences n * FREQ, negative FREQ included
    freqs = '{
        32'd1,
        32'h12345678,
        32'hedcba988,
        32'h80000000,
        32'h40000000,
        32'h00080000,
        32'hfff00001
    };
    foreach (freqs[f]) begin
      for (int unsigned n = 0; n < 1000; n++) begin
        mix_put(n * freqs[f], rand_range(32767), rand_range(32767));
      end
    end

    // Random phases and samples
    for (int n = 0; n < 20000; n++) begin
      mix_put($urandom, int'($urandom_range(65535)) - 32768, int'($urandom_range(65535)) - 32768);
    end

    // Look for inputs that round on a tie, at most 400,000 tries
    found = 0;
    for (int n = 0; n < 400_000 && found < 16; n++) begin
      int unsigned phase;
      int i, q;
      phase = $urandom;
      i = rand_range(32767);
      q = rand_range(32767);
      if (zoom_ref_mix(phase, i, q) != 0) begin
        mix_put(phase, i, q);
        found++;
      end
    end
    mix_valid <= 1'b0;
    idle(ZOOM_MIX_LAT + 2);
    $display("tb_zoom_arith: mixer done, %0d outputs checked, %0d oscillator values, %0d ties",
             mix_checked, osc_checked, ties_mix);
  endtask

  task automatic run_early();
    for (int n = 0; n < 20000; n++) early_put($urandom_range(1), 0);
    for (int n = 0; n < 400; n++) early_put($urandom_range(1), 1 + $urandom_range(2));
    early_valid <= 1'b0;
    idle(ZOOM_EARLY_LAT + 2);
    $display("tb_zoom_arith: early stages done, %0d outputs checked, %0d ties", early_checked,
             ties_early);
  endtask

  task automatic run_final();
    for (int n = 0; n < 10000; n++) final_put(0);
    for (int n = 0; n < 400; n++) final_put(1 + $urandom_range(2));
    idle(ZOOM_FINAL_LAT + 2);
    $display("tb_zoom_arith: final stage done, %0d outputs checked, %0d ties", final_checked,
             ties_final);
  endtask

  task automatic run_gain();
    int edge_value;
    for (int n = 0; n < 20000; n++) begin
      int gain;
      int limit;
      gain  = $urandom_range(7);
      limit = n % 2 == 0 ? ZOOM_LINE_MAX : (131072 >> gain);
      gain_put(rand_range(limit), rand_range(limit), gain);
    end
    // Around the saturation points and halfway values of every shift
    for (int gain = 0; gain < 8; gain++) begin
      edge_value = ((32767 * 4) + 2) >> gain;
      for (int delta = -4; delta <= 4; delta++) begin
        gain_put(edge_value + delta, -edge_value - delta, gain);
        gain_put(-edge_value - delta - 2, edge_value + delta, gain);
      end
      for (int n = 0; n < 64; n++)
      gain_put(2 * rand_range(1000) + 1, 4 * rand_range(1000) + 2, gain);
    end
    gain_put(ZOOM_LINE_MAX, -ZOOM_LINE_MAX, 7);
    gain_put(-ZOOM_LINE_MAX, ZOOM_LINE_MAX, 0);
    gain_valid <= 1'b0;
    idle(ZOOM_GAIN_LAT + 2);
    $display("tb_zoom_arith: gain done, %0d outputs checked, %0d ties, %0d saturated",
             gain_checked, ties_gain, sats);
  endtask

  initial begin
    $display("tb_zoom_arith: start");
    idle(4);
    rst_n <= 1'b1;
    idle(2);
    check_tables();
    fork
      run_mixer();
      run_early();
      run_final();
      run_gain();
    join
    idle(4);

    // Every input gave exactly one output, and every rounding path saw a tie
    if (mix_expect.size() != 0) fail($sformatf("mixer: %0d outputs missing", mix_expect.size()));
    if (early_expect.size() != 0)
      fail($sformatf("early: %0d outputs missing", early_expect.size()));
    if (final_expect.size() != 0)
      fail($sformatf("final: %0d outputs missing", final_expect.size()));
    if (gain_expect.size() != 0) fail($sformatf("gain: %0d outputs missing", gain_expect.size()));
    if (osc_phase.size() != 0) fail($sformatf("oscillator: %0d values not seen", osc_phase.size()));
    if (ties_mix == 0) fail("mixer: no tie was rounded");
    if (ties_early == 0) fail("early: no tie was rounded");
    if (ties_final == 0) fail("final: no tie was rounded");
    if (ties_gain == 0) fail("gain: no tie was rounded");
    if (sats == 0) fail("gain: no output saturated");

    $display("RESULT zoom_arith mixer %0d, oscillator %0d, early %0d, final %0d, gain %0d checked",
             mix_checked, osc_checked, early_checked, final_checked, gain_checked);
    if (errors == 0) $display("TEST PASSED tb_zoom_arith");
    else $display("TEST FAILED tb_zoom_arith: %0d errors", errors);
    $finish;
  end

endmodule
