// Engine testbench against the unit reference

module tb_engine;

  import hth_pkg::*;

  import "DPI-C" function void hth_m_fft_clear();
  import "DPI-C" function void hth_m_fft_put(
    input int idx,
    input int re,
    input int im
  );
  import "DPI-C" function void hth_m_fft_run(input int log2n);
  import "DPI-C" function int hth_m_fft_re(input int k);
  import "DPI-C" function int hth_m_fft_im(input int k);
  import "DPI-C" function int hth_m_fft_bexp();
  import "DPI-C" function int hth_m_fft_stage_re(
    input int s,
    input int pos
  );
  import "DPI-C" function int hth_m_fft_stage_im(
    input int s,
    input int pos
  );

  localparam longint WATCHDOG = 3_000_000;
  localparam int CIRCLE = 8192;
  localparam int STAGES_MAX = (LOG2N_MAX + 1) / 2;
  localparam longint BIN_MAX = 131071;
  localparam real PI = 3.14159265358979323846;

  typedef enum int {
    DATA_RANDOM,
    DATA_TONE,
    DATA_SQUARE,
    DATA_DC,
    DATA_NYQUIST
  } data_e;

  typedef struct {
    int          log2n;
    frame_desc_t desc;
    int          bexp;
    int          re[];
    int          im[];
    longint      accept_cycle;
    longint      first_beat_cycle;
  } frame_t;

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  longint                   cycle = 0;

  logic                     disp_valid;
  logic                     disp_ready;
  frame_desc_t              disp_desc;
  logic                     s1_req_valid;
  logic                     s1_req_ready;
  s1_req_t                  s1_req;
  s1_stream_t               s1;
  logic                     ul_valid;
  logic                     ul_ready;
  cplx_t       [ LANES-1:0] ul_row;
  logic                     ul_first;
  logic                     ul_last;
  ul_info_t                 ul_info;
  eng_stat_t                stat;
  logic        [NUM_CH-1:0] busy;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  hth_engine #(
      .ENG_ID(0)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_disp_valid  (disp_valid),
      .o_disp_ready  (disp_ready),
      .i_disp_desc   (disp_desc),
      .o_s1_req_valid(s1_req_valid),
      .i_s1_req_ready(s1_req_ready),
      .o_s1_req      (s1_req),
      .i_s1          (s1),
      .o_ul_valid    (ul_valid),
      .i_ul_ready    (ul_ready),
      .o_ul_row      (ul_row),
      .o_ul_first    (ul_first),
      .o_ul_last     (ul_last),
      .o_ul_info     (ul_info),
      .o_stat        (stat),
      .o_busy        (busy)
  );

  int errors = 0;
  int frames_sent = 0;
  int frames_checked = 0;
  int model_frames[int];
  int ready_percent = 100;
  int stream_delay_max = 16;
  int stream_delay_fixed = -1;
  frame_t pending[$];
  frame_t computing[$];
  longint done_cycles[int];
  longint stream_cycles[int];
  int done_count[int];

  int products_r[];
  int products_i[];

  logic [10:0] rom_index;
  logic [32:0] rom_data;

  hth_twiddle_rom u_rom (
      .i_index(rom_index),
      .o_entry(rom_data)
  );

  task automatic fail(string what);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // Unit reference, written from the FFT and block floating point rules
  int ref_re[];
  int ref_im[];
  int ref_in_re[];
  int ref_in_im[];
  int ref_shift[STAGES_MAX+1];
  int ref_bexp;

  function automatic int nearest(real x);
    return (x >= 0.0) ? int'($floor(x + 0.5)) : -int'($floor(-x + 0.5));
  endfunction

  // Twiddle of the 8192-point circle, pulled in until its magnitude is at most 1
  function automatic void ref_twiddle(int index, output longint re, output longint im);
    real angle;
    angle = 2.0 * PI * real'(index) / real'(CIRCLE);
    re = nearest(65536.0 * $cos(angle));
    im = nearest(-65536.0 * $sin(angle));
    while (re * re + im * im > 64'd1 << 32) begin
      re -= (re > 0) - (re < 0);
      im -= (im > 0) - (im < 0);
    end
  endfunction

  // Divide by 2^(16+sh) and round to nearest, ties to even
  function automatic longint ref_round(longint v, int sh);
    longint biased;
    longint q;
    biased = v + (64'sd1 <<< (15 + sh));
    q = biased >>> (16 + sh);
    if ((biased & ((64'sd1 <<< (16 + sh)) - 1)) == 0) q &= ~64'sd1;
    return q;
  endfunction

  function automatic longint ref_abs(longint v);
    return (v < 0) ? -v : v;
  endfunction

  task automatic ref_fft(int log2n, int pr[], int pi[]);
    int n = 1 << log2n;
    int stages = (log2n + 1) / 2;
    longint x_re[], x_im[], y_re[], y_im[];
    x_re = new[n];
    x_im = new[n];
    y_re = new[n];
    y_im = new[n];
    ref_in_re = new[n];
    ref_in_im = new[n];

    // Round the window products to the stage-1 inputs
    for (int i = 0; i < n; i++) begin
      x_re[i] = ref_round(longint'(pr[i]), -2);
      x_im[i] = ref_round(longint'(pi[i]), -2);
      ref_in_re[i] = int'(x_re[i]);
      ref_in_im[i] = int'(x_im[i]);
    end

    ref_shift[1] = STAGE1_SHIFT;
    for (int s = 1; s <= stages; s++) begin
      int     block = n >> (2 * (s - 1));
      bit     radix2 = (s == stages) && (log2n % 2 == 1);
      int     span = radix2 ? 1 : block / 4;
      longint bound = 0;
      for (int b = 0; b < n; b += block) begin
        for (int j = 0; j < span; j++) begin
          longint a_re[4], a_im[4], v_re[4], v_im[4];
          if (radix2) begin
            v_re[0] = x_re[b] + x_re[b+1];
            v_im[0] = x_im[b] + x_im[b+1];
            v_re[1] = x_re[b] - x_re[b+1];
            v_im[1] = x_im[b] - x_im[b+1];
          end else begin
            for (int q = 0; q < 4; q++) begin
              a_re[q] = x_re[b+j+q*span];
              a_im[q] = x_im[b+j+q*span];
            end

            // Radix-4 butterfly, -j*a = (a_im, -a_re)
            v_re[0] = a_re[0] + a_re[1] + a_re[2] + a_re[3];
            v_im[0] = a_im[0] + a_im[1] + a_im[2] + a_im[3];
            v_re[1] = a_re[0] + a_im[1] - a_re[2] - a_im[3];
            v_im[1] = a_im[0] - a_re[1] - a_im[2] + a_re[3];
            v_re[2] = a_re[0] - a_re[1] + a_re[2] - a_re[3];
            v_im[2] = a_im[0] - a_im[1] + a_im[2] - a_im[3];
            v_re[3] = a_re[0] - a_im[1] - a_re[2] + a_im[3];
            v_im[3] = a_im[0] + a_re[1] - a_im[2] - a_re[3];
          end

          // Rotate by T(j*k*N/Ns), taken at index j*k*8192/Ns, and round
          for (int k = 0; k < (radix2 ? 2 : 4); k++) begin
            longint t_re, t_im;
            int out = radix2 ? b + k : b + j + k * span;
            ref_twiddle(radix2 ? 0 : j * k * (CIRCLE / block), t_re, t_im);
            y_re[out] = ref_round(v_re[k] * t_re - v_im[k] * t_im, ref_shift[s]);
            y_im[out] = ref_round(v_re[k] * t_im + v_im[k] * t_re, ref_shift[s]);
          end
        end
      end

      // Bound the outputs and pick the next shift
      for (int i = 0; i < n; i++) begin
        longint hi = ref_abs(y_re[i]);
        longint lo = ref_abs(y_im[i]);
        longint m;
        if (lo > hi) begin
          m  = hi;
          hi = lo;
          lo = m;
        end
        m = hi + ((7 * lo + 15) >>> 4);
        if (m > bound) bound = m;
        x_re[i] = y_re[i];
        x_im[i] = y_im[i];
      end
      if (s < stages) begin
        int gain = (s + 1 == stages && log2n % 2 == 1) ? 2 : 4;
        ref_shift[s+1] = 0;
        while (gain * bound > longint'(BIN_MAX) << ref_shift[s+1]) ref_shift[s+1]++;
      end
    end

    ref_bexp = -2;
    for (int s = 1; s <= stages; s++) ref_bexp += ref_shift[s];

    // Put position p at its bin by the mixed-radix digits
    ref_re = new[n];
    ref_im = new[n];
    for (int p = 0; p < n; p++) begin
      int k = 0;
      int weight = 1;
      int rest = n;
      for (int s = 1; s <= stages; s++) begin
        int radix = (s == stages && log2n % 2 == 1) ? 2 : 4;
        rest /= radix;
        k += ((p / rest) % radix) * weight;
        weight *= radix;
      end
      ref_re[k] = int'(x_re[p]);
      ref_im[k] = int'(x_im[p]);
    end
  endtask

  // Window product of a 16-bit sample and a 16-bit coefficient
  function automatic int product(int sample, int coef);
    return sample * coef;
  endfunction

  function automatic int clip16(real value);
    int v = $rtoi(value >= 0.0 ? value + 0.5 : value - 0.5);
    if (v > 32767) v = 32767;
    if (v < -32768) v = -32768;
    return v;
  endfunction

  // Build one frame's products and its expected bins
  task automatic make_frame(int log2n, data_e kind, ref frame_t f);
    int n = 1 << log2n;
    int differ = 0;
    int pr[], pi[];
    int  bin = $urandom_range(n - 1);
    real phase = ($urandom_range(1000) / 1000.0) * 6.283185307;
    pr = new[n];
    pi = new[n];
    for (int i = 0; i < n; i++) begin
      int coef;
      int si, sq;
      unique case (kind)
        DATA_RANDOM: begin
          coef = $urandom_range(65535);
          si   = int'($urandom_range(65535)) - 32768;
          sq   = int'($urandom_range(65535)) - 32768;
        end
        DATA_TONE: begin
          real w = 0.5 - 0.5 * $cos(6.283185307 * i / n);
          real a = 6.283185307 * bin * i / n + phase;
          coef = $rtoi(w * 65535.0);
          si   = clip16(32767.0 * $cos(a));
          sq   = clip16(32767.0 * $sin(a));
        end
        DATA_SQUARE: begin
          coef = 65535;
          si   = (i < n / 2) ? 32767 : -32768;
          sq   = ((i + n / 4) % n < n / 2) ? 32767 : -32768;
        end
        DATA_DC: begin
          coef = 65535;
          si   = -32768;
          sq   = -32768;
        end
        default: begin
          coef = 65535;
          si   = (i % 2 == 0) ? 32767 : -32768;
          sq   = (i % 2 == 0) ? -32768 : 32767;
        end
      endcase
      pr[i] = product(si, coef);
      pi[i] = product(sq, coef);
    end
    ref_fft(log2n, pr, pi);
    f.log2n = log2n;
    f.re = ref_re;
    f.im = ref_im;
    f.bexp = ref_bexp;

    // Hold the unit reference to the model
    hth_m_fft_clear();
    for (int i = 0; i < n; i++) hth_m_fft_put(i, pr[i], pi[i]);
    hth_m_fft_run(log2n);
    for (int i = 0; i < n; i++) begin
      if (hth_m_fft_re(i) != ref_re[i] || hth_m_fft_im(i) != ref_im[i]) differ++;
      if (hth_m_fft_stage_re(0, i) != ref_in_re[i] || hth_m_fft_stage_im(0, i) != ref_in_im[i])
        differ++;
    end
    if (hth_m_fft_bexp() != ref_bexp) differ++;
    if (differ != 0)
      fail($sformatf("N=%0d: unit reference differs from the model in %0d values", n, differ));
    model_frames[log2n]++;

    // Stream the rounded stage-1 inputs, as the window unit forms them
    for (int i = 0; i < n; i++) begin
      pr[i] = ref_in_re[i];
      pi[i] = ref_in_im[i];
      if (pr[i] > 131070 || pr[i] < -131070 || pi[i] > 131070 || pi[i] < -131070)
        fail($sformatf("N=%0d input %0d outside +/-131070", n, i));
    end

    // Check that the full-scale square waves grow in every stage
    if (kind == DATA_NYQUIST || kind == DATA_DC || kind == DATA_SQUARE) begin
      for (int s = 2; s <= (log2n + 1) / 2; s++) begin
        if (ref_shift[s] == 0) fail($sformatf("N=%0d square wave: no growth in stage %0d", n, s));
      end
    end
    f.desc = '0;
    f.desc.ch = CH_W'($urandom);
    f.desc.seq = SEQ_W'(frames_sent);
    f.desc.ts = {$urandom, $urandom};
    f.desc.start_cnt = $urandom;
    f.desc.start_off = FS_SADDR_W'($urandom);
    f.desc.disc = 1'($urandom);
    f.desc.cfg.log2n = LOG2N_W'(log2n);
    f.desc.cfg.win_table = 2'($urandom);
    f.desc.cfg.win_base = WIN_BASE_W'($urandom);
    f.desc.cfg.hop = HOP_W'($urandom);
    products_r = pr;
    products_i = pi;
  endtask

  // Dispatch a frame, answer its stage-1 request and stream its products
  task automatic run_frame(int log2n, data_e kind, int idle_max);
    frame_t f;
    int n = 1 << log2n;
    int delay;
    make_frame(log2n, kind, f);
    repeat ($urandom_range(idle_max)) @(posedge clk);
    disp_valid <= 1'b1;
    disp_desc  <= f.desc;
    @(posedge clk iff disp_ready);
    f.accept_cycle = cycle;
    disp_valid <= 1'b0;
    disp_desc  <= '0;
    frames_sent++;
    pending.push_back(f);
    @(posedge clk iff s1_req_valid);
    if (s1_req.ch != f.desc.ch || s1_req.log2n != f.desc.cfg.log2n
        || s1_req.start_off != f.desc.start_off || s1_req.start_cnt != f.desc.start_cnt
        || s1_req.win_table != f.desc.cfg.win_table || s1_req.win_base != f.desc.cfg.win_base)
      fail("stage-1 request fields differ from the descriptor");
    if (stream_delay_fixed < 0) repeat ($urandom_range(2)) @(posedge clk);
    s1_req_ready <= 1'b1;
    @(posedge clk);
    s1_req_ready <= 1'b0;
    delay = (stream_delay_fixed >= 0) ? stream_delay_fixed : $urandom_range(1, stream_delay_max);
    repeat (delay) @(posedge clk);
    pending[$].first_beat_cycle = cycle;
    computing.push_back(pending[$]);
    for (int g = 0; g < n / 8; g++) begin
      s1.valid <= 1'b1;
      s1.last  <= (g == n / 8 - 1);
      for (int q = 0; q < 4; q++) begin
        for (int b = 0; b < 2; b++) begin
          s1.prod[2*q+b].re <= products_r[2*g+b+q*(n/4)];
          s1.prod[2*q+b].im <= products_i[2*g+b+q*(n/4)];
        end
      end
      @(posedge clk);
    end
    s1.valid <= 1'b0;
    s1.last  <= 1'b0;
    s1.prod  <= '0;
  endtask

  // Model the unit's registered reset, which starts a clock after rst_n falls and ends two
  // clocks after it rises
  logic [1:0] reset_lag_r = '0;
  logic       unit_rst_n;
  always @(posedge clk) reset_lag_r <= rst_n ? {reset_lag_r[0], 1'b1} : 2'b00;
  assign unit_rst_n = reset_lag_r[1];

  // Nothing is offered or taken in reset after its first edge, and busy is low throughout
  int   reset_cycles = 0;
  logic rst_n_past = 1'b0;
  always @(posedge clk) begin
    rst_n_past <= unit_rst_n;
    if (!unit_rst_n && cycle > 8) begin
      reset_cycles++;
      if (busy != '0) fail("busy in reset");
      if (!rst_n_past && (disp_ready || s1_req_valid || ul_valid))
        fail("engine offers or takes a transfer after the first edge in reset");
    end
  end

  // Check busy against the frames between accept and their last unloaded row
  int busy_cycles = 0;
  task automatic check_busy();
    logic [NUM_CH-1:0] expected = '0;
    foreach (pending[i]) expected[pending[i].desc.ch] = 1'b1;
    if (disp_valid && disp_ready) expected[disp_desc.ch] = 1'b1;
    if (busy != expected) fail($sformatf("busy %b, expected %b", busy, expected));
    if (busy != '0) busy_cycles++;
  endtask

  // Sink the unload with random back-pressure and compare every bin
  int row_index = 0;
  always @(posedge clk) begin
    if (unit_rst_n) begin
      check_busy();
      if (ul_valid && ul_ready) begin
        if (pending.size() == 0) begin
          fail("unload row with no frame expected");
        end else begin
          automatic frame_t f = pending[0];
          automatic int rows = (1 << f.log2n) / 8;
          if (ul_first != (row_index == 0)) fail("first flag misplaced");
          if (ul_last != (row_index == rows - 1)) fail("last flag misplaced");
          if (ul_info.desc != f.desc)
            fail($sformatf("frame %0d: unload descriptor differs", f.desc.seq));
          if (int'(ul_info.bexp) != f.bexp)
            fail($sformatf(
                 "frame %0d N=%0d: block exponent %0d, reference %0d",
                 f.desc.seq,
                 1 << f.log2n,
                 ul_info.bexp,
                 f.bexp
                 ));
          for (int i = 0; i < LANES; i++) begin
            automatic int k = row_index * 8 + i;
            if (int'(ul_row[i].re) != f.re[k] || int'(ul_row[i].im) != f.im[k])
              fail($sformatf(
                   "frame %0d N=%0d bin %0d: (%0d,%0d), reference (%0d,%0d)",
                   f.desc.seq,
                   1 << f.log2n,
                   k,
                   ul_row[i].re,
                   ul_row[i].im,
                   f.re[k],
                   f.im[k]
                   ));
          end
          if (stat.unload_rows_left != UL_ROWS_W'(rows - row_index)) fail("rows left differs");
          if (!stat.result_held || stat.ch_result != f.desc.ch) fail("result status differs");
          if (row_index == rows - 1) begin
            row_index <= 0;
            frames_checked++;
            void'(pending.pop_front());
          end else begin
            row_index <= row_index + 1;
          end
        end
      end
      ul_ready <= ($urandom_range(99) < ready_percent);
    end else begin
      row_index <= 0;
    end
  end

  // Time each frame from its stream to frame_done
  always @(posedge clk) begin
    if (unit_rst_n && stat.frame_done) begin
      if (computing.size() == 0) begin
        fail("frame_done with no frame computing");
      end else begin
        automatic frame_t f = computing.pop_front();
        done_cycles[f.log2n]   = cycle - f.accept_cycle;
        stream_cycles[f.log2n] = cycle - f.first_beat_cycle;
        done_count[f.log2n]++;
      end
    end
  end

  // Count the status pulses
  int issued = 0;
  int done = 0;
  int unloaded = 0;
  always @(posedge clk) begin
    if (unit_rst_n) begin
      issued += stat.s1_issued;
      done += stat.frame_done;
      unloaded += stat.unload_done;
      if (stat.accept != disp_ready) fail("accept differs from ready");
      if (stat.computing && disp_ready) fail("computing while ready");
      if (!stat.computing && !disp_ready && rst_n_past) fail("idle but not ready");
    end
  end

  task automatic wait_idle();
    @(posedge clk iff (disp_ready && pending.size() == 0));
    @(posedge clk);
  endtask

  // Check every table entry against the reference twiddles
  task automatic check_twiddle_table();
    logic [32:0] entry;
    int bad = 0;
    for (int o = 0; o <= CIRCLE / 8; o++) begin
      longint re, im;
      rom_index = 11'(o);
      #1;
      entry = rom_data;
      ref_twiddle(o, re, im);
      if (longint'(entry[32:16]) != re || longint'(entry[15:0]) != -im) bad++;
    end
    if (bad != 0) fail($sformatf("%0d twiddle table entries differ from the reference", bad));
    else $display("twiddle table: %0d entries equal the reference", CIRCLE / 8 + 1);
  endtask


  // Reset in mid-frame, then dispatch in the first cycle after reset
  int checked_before_reset = 0;
  task automatic reset_mid_traffic(int log2n, int hold);
    fork
      begin : traffic
        run_frame(log2n, DATA_RANDOM, 0);
        run_frame(LOG2N_MIN, DATA_RANDOM, 0);
      end
      begin
        repeat (hold) @(posedge clk);
      end
    join_any

    // Stop the traffic a clock after the port reset falls, when the engine's registered reset
    // takes hold. The stage-1 source in the block has the same reset lag. A stream cut at the
    // port edge stalls a stream that the engine still runs for one clock, and whether that
    // edge's assertions are disabled then depends on the simulator.
    rst_n <= 1'b0;
    @(posedge clk);
    disable fork;
    disp_valid <= 1'b0;
    s1_req_ready <= 1'b0;
    s1 <= '0;
    repeat (2) @(posedge clk);
    if (disp_ready || stat.computing || stat.result_held || ul_valid || s1_req_valid || busy != '0)
      fail("engine not idle in reset");
    pending.delete();
    computing.delete();
    checked_before_reset += frames_checked;
    frames_checked = 0;
    frames_sent = 0;
    issued = 0;
    done = 0;
    unloaded = 0;
    rst_n <= 1'b1;
    $display("reset after %0d cycles of traffic", hold);
  endtask

  int back_to_back[14] = '{12, 6, 7, 11, 8, 10, 9, 6, 12, 12, 6, 6, 7, 12};
  int long_short  [12] = '{13, 6, 13, 13, 7, 6, 13, 12, 13, 8, 6, 13};

  initial begin
    int frames;
    if (!$value$plusargs("frames=%d", frames)) frames = 20;
    disp_valid = 1'b0;
    disp_desc = '0;
    s1_req_ready = 1'b0;
    s1 = '0;
    ul_ready = 1'b0;
    $display("engine: bit-exact test against the unit reference, held to the model");
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Every size with random products
    ready_percent = 70;
    for (int m = LOG2N_MIN; m <= LOG2N_MAX; m++) begin
      run_frame(m, DATA_RANDOM, 4);
      $display("random N=%0d dispatched", 1 << m);
    end

    // Tones and full-scale waves that grow in every stage
    for (int m = LOG2N_MIN; m <= LOG2N_MAX; m++) begin
      run_frame(m, DATA_TONE, 4);
      run_frame(m, DATA_SQUARE, 4);
      run_frame(m, DATA_DC, 4);
      run_frame(m, DATA_NYQUIST, 4);
      $display("tone and square N=%0d dispatched", 1 << m);
    end

    // Back-to-back sizes, large before small with a slow unload
    ready_percent = 30;
    foreach (back_to_back[i]) begin
      run_frame(back_to_back[i], (i % 3 == 0) ? DATA_SQUARE : DATA_RANDOM, 0);
    end
    $display("back-to-back sizes dispatched");

    // Back-to-back 8192 and small frames, odd and even stage counts, slow unload
    foreach (long_short[i]) begin
      run_frame(long_short[i], (i % 4 == 1) ? DATA_NYQUIST : DATA_RANDOM, 0);
    end
    $display("back-to-back 8192-point and small frames dispatched");

    // Random mix
    ready_percent = 50;
    for (int i = 0; i < frames; i++) begin
      run_frame($urandom_range(LOG2N_MAX, LOG2N_MIN), data_e'($urandom_range(4)), 8);
    end
    $display("random mix of %0d frames dispatched", frames);

    // Reset in stage 1, in later stages and during an unload
    reset_mid_traffic(12, 200);
    run_frame(9, DATA_RANDOM, 0);
    reset_mid_traffic(10, 400);
    run_frame(12, DATA_TONE, 0);
    reset_mid_traffic(12, 3300);
    run_frame(LOG2N_MIN, DATA_SQUARE, 0);
    reset_mid_traffic(13, 5000);
    run_frame(7, DATA_RANDOM, 0);

    // Engine cycles per frame on an idle engine, stream after 16 cycles
    wait_idle();
    ready_percent = 100;
    stream_delay_fixed = 16;
    for (int m = LOG2N_MIN; m <= LOG2N_MAX; m++) begin
      wait_idle();
      run_frame(m, DATA_RANDOM, 0);
    end
    wait_idle();
    check_twiddle_table();

    if (issued != frames_sent || done != frames_sent || unloaded != frames_sent)
      fail($sformatf(
           "pulses: %0d issued, %0d done, %0d unloaded for %0d frames",
           issued,
           done,
           unloaded,
           frames_sent
           ));
    if (frames_checked != frames_sent || frames_checked == 0) fail("not every frame was unloaded");
    if (busy_cycles == 0) fail("busy never seen");
    if (reset_cycles == 0) fail("no cycle checked in reset");
    $display("busy checked every cycle, high in %0d cycles", busy_cycles);
    for (int m = LOG2N_MIN; m <= LOG2N_MAX; m++) begin
      if (model_frames[m] == 0) fail($sformatf("no %0d-point frame held to the model", 1 << m));
      else
        $display(
            "unit reference equal to the model in %0d frames of N=%0d", model_frames[m], 1 << m
        );
    end
    for (int m = LOG2N_MIN; m <= LOG2N_MAX; m++) begin
      automatic int n = 1 << m;
      automatic int s = (m + 1) / 2;
      automatic int cost = s * (n / 8 + STAGE_GAP_MAX) + FRAME_SETUP;
      automatic int gap = (stream_cycles[m] - s * (n / 8) + s - 1) / s;
      $display("RESULT eng_cycles_N%0d %0d cycles (target <= %0d)", n, done_cycles[m], cost);
      $display("RESULT eng_stage_overhead_N%0d %0d cycles (target <= %0d)", n, gap, STAGE_GAP_MAX);
      if (cost != int'(cost_of(LOG2N_W'(m))))
        fail($sformatf("N=%0d cost %0d, the package charges %0d", n, cost, cost_of(LOG2N_W'(m))));
      if (done_count[m] == 0) fail($sformatf("N=%0d never timed", n));
      if (done_cycles[m] > cost)
        fail($sformatf("N=%0d takes %0d cycles, cost %0d", n, done_cycles[m], cost));
      if (gap > STAGE_GAP_MAX) fail($sformatf("N=%0d stage overhead %0d", n, gap));
    end
    if (errors == 0)
      $display(
          "TEST PASSED engine: %0d frames bit-exact, 4 resets under traffic",
          frames_checked + checked_before_reset
      );
    else $display("TEST FAILED engine: %0d errors over %0d frames", errors, frames_sent);
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED engine: watchdog at cycle %0d, %0d of %0d frames checked", cycle,
               frames_checked, frames_sent);
      $finish;
    end
  end

  // Hold assertions off for the first clocks of the power-up reset. The unit's registered
  // reset distribution starts from a random value, so before the port reset reaches it an
  // assertion sees the unit's random state.
  initial begin
    $assertoff;
    repeat (4) @(posedge clk);
    $asserton;
  end

endmodule
