/* Reference model self-test */

#include <math.h>
#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "hth_model.h"

#define PI 3.14159265358979323846
#define NMAX 8192
#define BIN_MAX 131071
#define SQNR_POINTS 4096

#ifdef __cplusplus
extern "C" {
#endif
int hth_mt_count(void);
const char *hth_mt_name(int group);
int hth_mt_run(int group);
double hth_mt_sqnr(const char *cases);
#ifdef __cplusplus
}
#endif

static int failures;
static int checks;

static void fail(const char *format, ...) {
  va_list args;
  printf("  error: ");
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
  fflush(stdout);
  failures++;
}

#define CHECK(cond, ...)            \
  do {                              \
    checks++;                       \
    if (!(cond)) fail(__VA_ARGS__); \
  } while (0)

/* Small deterministic generator, independent of libc rand */
static uint32_t lcg_state = 1;

static void lcg_seed(uint32_t seed) { lcg_state = seed * 2654435761u + 1u; }

static int32_t lcg_range(int32_t low, int32_t high) {
  lcg_state = lcg_state * 1664525u + 1013904223u;
  return low + (int32_t)((uint64_t)(lcg_state >> 8) * (uint64_t)(high - low + 1) >> 24);
}

/* Double-precision references */
/* Divide by 2^k and round to nearest, ties to even, from the remainder */
static int64_t round_even_div(int64_t v, int k) {
  int64_t unit = (int64_t)1 << k;
  int64_t q = v >= 0 ? v / unit : -((-v + unit - 1) / unit);
  int64_t r = v - q * unit;
  if (2 * r > unit || (2 * r == unit && (q & 1))) q++;
  return q;
}

static double ref_re[NMAX];
static double ref_im[NMAX];
static int32_t in_re[NMAX];
static int32_t in_im[NMAX];

static void load_input(int log2n) {
  int n;
  hth_m_fft_clear();
  for (n = 0; n < (1 << log2n); n++) hth_m_fft_put(n, in_re[n], in_im[n]);
}

/*
 * Plain O(N^2) DFT of p[n]/65536, or with rounded set of x[n]/4, the
 * rounded stage-1 input on the same scale. The input rounding is checked
 * bit for bit on its own, so the error bound covers the stages only.
 */
static void plain_dft(int log2n, int rounded) {
  static double cosine[NMAX];
  static double sine[NMAX];
  int n_points = 1 << log2n;
  int n, k;
  for (n = 0; n < n_points; n++) {
    cosine[n] = cos(2.0 * PI * n / n_points);
    sine[n] = sin(2.0 * PI * n / n_points);
  }
  for (k = 0; k < n_points; k++) {
    double sum_re = 0.0;
    double sum_im = 0.0;
    for (n = 0; n < n_points; n++) {
      int index = (int)(((int64_t)n * k) % n_points);
      double re = rounded ? (double)round_even_div(in_re[n], 14) / 4.0 : in_re[n] / 65536.0;
      double im = rounded ? (double)round_even_div(in_im[n], 14) / 4.0 : in_im[n] / 65536.0;
      sum_re += re * cosine[index] + im * sine[index];
      sum_im += im * cosine[index] - re * sine[index];
    }
    ref_re[k] = sum_re;
    ref_im[k] = sum_im;
  }
}

/* Largest twiddle error relative to the unit circle */
static double twiddle_error(void) {
  double worst = 0.0;
  int i;
  for (i = 0; i < NMAX; i++) {
    double dr = hth_m_twiddle_re(i) - 65536.0 * cos(2.0 * PI * i / NMAX);
    double di = hth_m_twiddle_im(i) + 65536.0 * sin(2.0 * PI * i / NMAX);
    double d = sqrt(dr * dr + di * di) / 65536.0;
    if (d > worst) worst = d;
  }
  return worst;
}

/*
 * Bound on the norm of the output error of the last run against the DFT of
 * the stage-1 input, in output units. Stage s with exact twiddles and no
 * rounding scales the norm by sqrt(radix)/2^sh. Its own error is at most
 * delta times its exact output norm from the twiddles plus sqrt(N/2) from
 * rounding, and every later stage passes that error on with its gain.
 */
static double error_bound(int log2n) {
  int n_points = 1 << log2n;
  int stages = hth_m_fft_stages();
  double delta = twiddle_error();
  double in_norm = 0.0;
  double bound = 0.0;
  int s, pos;

  for (pos = 0; pos < n_points; pos++) {
    double re = (double)round_even_div(in_re[pos], 14);
    double im = (double)round_even_div(in_im[pos], 14);
    in_norm += re * re + im * im;
  }
  in_norm = sqrt(in_norm);

  for (s = 1; s <= stages; s++) {
    int radix = (n_points >> (2 * (s - 1))) >= 4 ? 4 : 2;
    double gain = sqrt((double)radix) / ldexp(1.0, hth_m_fft_shift(s));
    double exact_norm = gain * in_norm;
    double out_norm = 0.0;
    bound = bound * gain + delta * exact_norm + sqrt(0.5 * n_points);
    for (pos = 0; pos < n_points; pos++) {
      double re = hth_m_fft_stage_re(s, pos);
      double im = hth_m_fft_stage_im(s, pos);
      out_norm += re * re + im * im;
    }
    in_norm = sqrt(out_norm);
  }
  return bound;
}

/* Compare the last run with the plain DFT, bin by bin and in total */
static void compare_dft(int log2n, const char *what) {
  int n_points = 1 << log2n;
  double scale = ldexp(1.0, hth_m_fft_bexp());
  double bound = error_bound(log2n) * scale;
  double err = 0.0;
  double ref = 0.0;
  double out = 0.0;
  double worst = 0.0;
  int worst_bin = 0;
  int k;

  plain_dft(log2n, 1);
  for (k = 0; k < n_points; k++) {
    double dr = hth_m_fft_re(k) * scale - ref_re[k];
    double di = hth_m_fft_im(k) * scale - ref_im[k];
    double d = sqrt(dr * dr + di * di);
    err += d * d;
    ref += ref_re[k] * ref_re[k] + ref_im[k] * ref_im[k];
    out += pow(hth_m_fft_re(k) * scale, 2) + pow(hth_m_fft_im(k) * scale, 2);
    if (d > worst) {
      worst = d;
      worst_bin = k;
    }
  }
  bound += 1e-9 * sqrt(ref);

  CHECK(sqrt(err) <= bound, "%s N=%d: error norm %.4g above bound %.4g", what, n_points, sqrt(err), bound);
  CHECK(worst <= bound, "%s N=%d: bin %d error %.4g above bound %.4g", what, n_points, worst_bin, worst,
        bound);
  CHECK(fabs(sqrt(out) - sqrt(ref)) <= bound, "%s N=%d: Parseval norm %.6g against %.6g, bound %.4g", what,
        n_points, sqrt(out), sqrt(ref), bound);

  /* Keep the bound well below the error of a misplaced bin */
  CHECK(ref == 0.0 || bound <= 0.05 * sqrt(ref), "%s N=%d: bound %.4g too loose for norm %.4g", what,
        n_points, bound, sqrt(ref));
}

/* Stage outputs and the shift rule of the last run */
static void check_stages(int log2n, const char *what) {
  int n_points = 1 << log2n;
  int stages = hth_m_fft_stages();
  int total = 0;
  int s, pos;

  CHECK(stages == (log2n + 1) / 2, "%s N=%d: %d stages", what, n_points, stages);
  CHECK(hth_m_fft_shift(1) == 3, "%s N=%d: sh_1 is %d", what, n_points, hth_m_fft_shift(1));

  /* Check the stage-1 input against the rounded products */
  for (pos = 0; pos < n_points; pos++) {
    int64_t want_re = round_even_div(in_re[pos], 14);
    int64_t want_im = round_even_div(in_im[pos], 14);
    CHECK(hth_m_fft_stage_re(0, pos) == want_re && hth_m_fft_stage_im(0, pos) == want_im,
          "%s N=%d: input %d is (%d, %d), want (%lld, %lld)", what, n_points, pos, hth_m_fft_stage_re(0, pos),
          hth_m_fft_stage_im(0, pos), (long long)want_re, (long long)want_im);
    CHECK(abs(hth_m_fft_stage_re(0, pos)) <= 131070 && abs(hth_m_fft_stage_im(0, pos)) <= 131070,
          "%s N=%d: input %d outside plus or minus 131070", what, n_points, pos);
  }
  for (s = 1; s <= stages; s++) {
    int bound = 0;
    int peak = 0;
    total += hth_m_fft_shift(s);
    for (pos = 0; pos < n_points; pos++) {
      int re = abs(hth_m_fft_stage_re(s, pos));
      int im = abs(hth_m_fft_stage_im(s, pos));
      int hi = re > im ? re : im;
      int lo = re > im ? im : re;
      int m = hi + ((7 * lo + 15) >> 4);
      if (m > bound) bound = m;
      if (hi > peak) peak = hi;
    }
    CHECK(peak <= BIN_MAX, "%s N=%d: stage %d output %d outside 18 bits", what, n_points, s, peak);
    CHECK(bound == hth_m_fft_stage_bound(s), "%s N=%d: stage %d bound %d, model %d", what, n_points, s,
          bound, hth_m_fft_stage_bound(s));
    if (s < stages) {
      int gain = (n_points >> (2 * s)) >= 4 ? 4 : 2;
      int sh = hth_m_fft_shift(s + 1);
      int64_t limit = (int64_t)BIN_MAX << sh;
      CHECK((int64_t)gain * bound <= limit, "%s N=%d: sh_%d = %d too small", what, n_points, s + 1, sh);
      CHECK(sh == 0 || (int64_t)gain * bound > (limit >> 1), "%s N=%d: sh_%d = %d not the smallest", what,
            n_points, s + 1, sh);
    }
  }
  CHECK(hth_m_fft_bexp() == total - 2, "%s N=%d: E %d, shifts sum to %d", what, n_points, hth_m_fft_bexp(),
        total);
  CHECK(hth_m_fft_bexp() >= 1, "%s N=%d: E %d below 1", what, n_points, hth_m_fft_bexp());
}

/* Twiddle table */
static void test_twiddles(void) {
  int i;
  CHECK(hth_m_twiddle_re(0) == 65536 && hth_m_twiddle_im(0) == 0, "T(0) is (%d, %d)", hth_m_twiddle_re(0),
        hth_m_twiddle_im(0));
  for (i = 0; i < NMAX; i++) {
    int64_t re = hth_m_twiddle_re(i);
    int64_t im = hth_m_twiddle_im(i);
    int64_t re_out = re + (re > 0) - (re < 0);
    int64_t im_out = im + (im > 0) - (im < 0);
    double exact_re = 65536.0 * cos(2.0 * PI * i / NMAX);
    double exact_im = -65536.0 * sin(2.0 * PI * i / NMAX);
    int pulled = re != llround(exact_re) || im != llround(exact_im);
    CHECK(re * re + im * im <= ((int64_t)1 << 32), "T index %d magnitude above 1", i);
    CHECK(re >= -131072 && re <= 131071 && im >= -131072 && im <= 131071, "T index %d outside 18 bits", i);
    CHECK(fabs(re - exact_re) < 2.5 && fabs(im - exact_im) < 2.5, "T index %d far from the circle", i);
    CHECK(!pulled || re_out * re_out + im_out * im_out > ((int64_t)1 << 32),
          "T index %d pulled in further than needed", i);
    CHECK(hth_m_twiddle_re((i + NMAX / 4) % NMAX) == im && hth_m_twiddle_im((i + NMAX / 4) % NMAX) == -re,
          "T index %d not a quarter turn from index %d", (i + NMAX / 4) % NMAX, i);
  }

  /* Compare every even index with the pair of the 4096-point circle of the first release */
  for (i = 0; i < NMAX; i += 2) {
    int64_t re = llround(65536.0 * cos(2.0 * PI * (i / 2) / 4096));
    int64_t im = llround(-65536.0 * sin(2.0 * PI * (i / 2) / 4096));
    while (re * re + im * im > ((int64_t)1 << 32)) {
      re -= (re > 0) - (re < 0);
      im -= (im > 0) - (im < 0);
    }
    CHECK(hth_m_twiddle_re(i) == re && hth_m_twiddle_im(i) == im,
          "T index %d is (%d, %d), the 4096-point circle gives (%lld, %lld) at %d", i, hth_m_twiddle_re(i),
          hth_m_twiddle_im(i), (long long)re, (long long)im, i / 2);
  }
}

/* LOGT and the log value */
static void test_log(void) {
  int f, trial;
  double worst = 0.0;
  double worst_truncated = 0.0;
  CHECK(hth_m_logt(0) == 0, "LOGT[0] is %d", hth_m_logt(0));
  for (f = 0; f < 1024; f++) {
    double exact = 640.0 * log10(1.0 + f / 1024.0);
    CHECK(fabs(hth_m_logt(f) - exact) <= 0.5, "LOGT[%d] = %d, exact %.3f", f, hth_m_logt(f), exact);
    CHECK(f == 0 || hth_m_logt(f) >= hth_m_logt(f - 1), "LOGT not monotonic at %d", f);
  }
  CHECK(hth_m_log(0, 0, 5) == 0, "log of zero power is %d", hth_m_log(0, 0, 5));

  /*
   * L rounds twice (LOGT and the shift by 8) and 49321/256 exceeds
   * 640*log10(2) by about 0.001, so the distance to the exact log of the
   * truncated power may pass one unit by that excess times (e + 2E). The
   * truncated mantissa costs up to 640*log10(1+1/1024) more against the
   * true power.
   */
  lcg_seed(7);
  for (trial = 0; trial < 200000; trial++) {
    int re = lcg_range(-131072, 131071);
    int im = lcg_range(-131072, 131071);
    int bexp = lcg_range(1, 20);
    int shift = lcg_range(0, 17);
    int64_t power;
    int e = 0;
    double mantissa, level, exact, slope;
    re >>= shift;
    im >>= shift;
    power = (int64_t)re * re + (int64_t)im * im;
    if (power == 0) continue;
    while ((power >> (e + 1)) != 0) e++;
    mantissa = floor(ldexp((double)power, 10 - e)) / 1024.0;
    level = hth_m_log(re, im, bexp);
    exact = 640.0 * (log10(mantissa) + (e + 2.0 * bexp) * log10(2.0));
    slope = (e + 2.0 * bexp) * (49321.0 / 256.0 - 640.0 * log10(2.0));
    if (fabs(level - exact) > worst_truncated) worst_truncated = fabs(level - exact);
    CHECK(fabs(level - exact) <= 1.0 + slope, "L(%d, %d, E=%d) = %.0f, exact %.3f", re, im, bexp, level, exact);
    exact = 640.0 * (log10((double)power) + 2.0 * bexp * log10(2.0));
    if (fabs(level - exact) > worst) worst = fabs(level - exact);
    CHECK(fabs(level - exact) <= 1.0 + slope + 640.0 * log10(1.0 + 1.0 / 1024.0),
          "L(%d, %d, E=%d) = %.0f, true power %.3f", re, im, bexp, level, exact);
  }
  printf("  largest log error %.3f units against the truncated power\n", worst_truncated);
  printf("  largest log error %.3f units against the true power\n", worst);
}

/* DC input */
static void test_dc(void) {
  int log2n, n, k;
  for (log2n = 6; log2n <= 13; log2n++) {
    int n_points = 1 << log2n;
    int nonzero = 0;
    for (n = 0; n < n_points; n++) {
      in_re[n] = -32768 * 65535;
      in_im[n] = 12345 * 40000;
    }
    load_input(log2n);
    hth_m_fft_run(log2n);
    check_stages(log2n, "DC");
    compare_dft(log2n, "DC");
    for (k = 1; k < n_points; k++) nonzero += hth_m_fft_re(k) != 0 || hth_m_fft_im(k) != 0;
    CHECK(nonzero == 0, "DC N=%d: %d bins other than 0 are not zero", n_points, nonzero);
  }
}

/* On-bin tones */
static void test_tone(void) {
  int log2n, n, k;
  for (log2n = 6; log2n <= 13; log2n++) {
    int n_points = 1 << log2n;
    int tone = (n_points * 3) / 8 + 1;
    double amplitude = 30000.0 * 65535.0;
    int best = 0;
    double best_power = -1.0;
    double expected, level;
    for (n = 0; n < n_points; n++) {
      double angle = 2.0 * PI * (double)(((int64_t)tone * n) % n_points) / n_points;
      in_re[n] = (int32_t)lround(amplitude * cos(angle));
      in_im[n] = (int32_t)lround(amplitude * sin(angle));
    }
    load_input(log2n);
    hth_m_fft_run(log2n);
    check_stages(log2n, "tone");
    compare_dft(log2n, "tone");
    for (k = 0; k < n_points; k++) {
      double p = pow(hth_m_fft_re(k), 2) + pow(hth_m_fft_im(k), 2);
      if (p > best_power) {
        best_power = p;
        best = k;
      }
    }
    CHECK(best == tone, "tone N=%d: peak at bin %d, expected %d", n_points, best, tone);

    /* Level in 1/64 dB of N * amplitude / 65536 */
    expected = 1280.0 * log10(n_points * amplitude / 65536.0);
    level = hth_m_log(hth_m_fft_re(tone), hth_m_fft_im(tone), hth_m_fft_bexp());
    CHECK(fabs(level - expected) <= 2.0, "tone N=%d: level %.0f, expected %.2f", n_points, level, expected);
  }
}

/* Random frames against the plain DFT */
static void test_random(void) {
  int log2n, trial, n;
  for (log2n = 6; log2n <= 13; log2n++) {
    for (trial = 0; trial < (log2n < 11 ? 4 : 1); trial++) {
      int32_t limit = trial == 0 ? 32768 : (32768 >> (3 * trial));
      lcg_seed((uint32_t)(log2n * 16 + trial));
      for (n = 0; n < (1 << log2n); n++) {
        in_re[n] = lcg_range(-limit, limit - 1) * lcg_range(0, 65535);
        in_im[n] = lcg_range(-limit, limit - 1) * lcg_range(0, 65535);
      }
      load_input(log2n);
      hth_m_fft_run(log2n);
      check_stages(log2n, "random");
      compare_dft(log2n, "random");
    }
  }
}

/* Full-scale square waves and other worst cases */
static void test_overflow(void) {
  static const int periods[] = {0, 2, 4, 8, 16};
  int log2n, case_index, n;
  int64_t top = round_even_div((int64_t)-32768 * 65535, 14);
  int64_t hi;
  int sh = 0;

  /* Stage 1 shift from the rule for the largest input */
  top = top < 0 ? -top : top;
  hi = top + ((7 * top + 15) >> 4);
  CHECK(top == 131070, "largest stage-1 input is %lld", (long long)top);
  while (4 * hi > ((int64_t)BIN_MAX << sh)) sh++;
  CHECK(sh == 3, "rule gives sh_1 = %d for the largest input", sh);

  for (log2n = 6; log2n <= 13; log2n++) {
    int n_points = 1 << log2n;
    for (case_index = 0; case_index < 7; case_index++) {
      for (n = 0; n < n_points; n++) {
        int period = case_index < 5 ? periods[case_index] : 0;
        int high;
        if (case_index == 0)
          high = n < n_points / 2;
        else if (case_index == 5)
          high = 0;
        else if (case_index == 6)
          high = ((n * 5) / 3) % 2;
        else
          high = (n % period) < period / 2;
        in_re[n] = high ? 32767 * 65535 : -32768 * 65535;
        in_im[n] = (case_index == 6) != high ? 32767 * 65535 : -32768 * 65535;
      }
      load_input(log2n);
      hth_m_fft_run(log2n);
      check_stages(log2n, "square");
      compare_dft(log2n, "square");
    }
  }
}

/* Record helpers */
static int rec16(int ch, int at) { return hth_m_rec_byte(ch, at) | hth_m_rec_byte(ch, at + 1) << 8; }

static uint32_t rec32(int ch, int at) { return (uint32_t)rec16(ch, at) | (uint32_t)rec16(ch, at + 2) << 16; }

static void set_channel(int ch, int fft_cfg, int hop, int det_cfg, int arm) {
  hth_m_reg_write(ch, 0x40, fft_cfg);
  hth_m_reg_write(ch, 0x44, hop);
  hth_m_reg_write(ch, 0x48, det_cfg);
  hth_m_reg_write(ch, 0x4C, arm);
}

static void feed_tone(int ch, int n_points, int bin, int amplitude) {
  int n;
  for (n = 0; n < n_points; n++) {
    double angle = 2.0 * PI * (double)((bin * n) % n_points) / n_points;
    int i_part = (int)lround(amplitude * cos(angle));
    int q_part = (int)lround(amplitude * sin(angle));
    hth_m_frame_sample(ch, n, (int)((uint32_t)(i_part & 0xFFFF) << 16 | (uint32_t)(q_part & 0xFFFF)));
  }
}

/* Detector of point j recomputed from the bin log values */
static int expected_point(int ch, int log2n, int log2p, int detector, int j) {
  int span = 1 << (log2n - log2p);
  int k, best = 0;
  uint32_t sum = 0;
  for (k = j * span; k < (j + 1) * span; k++) {
    int v = hth_m_frame_bin_log(ch, k);
    if (v > best) best = v;
    sum += (uint32_t)v;
  }
  if (detector == 0) return best;
  if (detector == 1) return hth_m_frame_bin_log(ch, j * span);
  return (int)(sum >> (log2n - log2p));
}

static void check_peaks(int ch, int points) {
  int i, j, count = 0;
  int expected_count = 0;
  for (j = 0; j < points; j++) {
    int v = hth_m_frame_trace(ch, j);
    int left = j == 0 || v > hth_m_frame_trace(ch, j - 1);
    int right = j == points - 1 || v > hth_m_frame_trace(ch, j + 1);
    expected_count += left && right;
  }
  if (expected_count > 8) expected_count = 8;
  for (i = 0; i < 8; i++) {
    int index = rec16(ch, 32 + 4 * i);
    int value = rec16(ch, 34 + 4 * i);
    if (index == 0xFFFF) {
      CHECK(value == 0, "peak %d unused with value %d", i, value);
      continue;
    }
    count++;
    CHECK(index < points && value == hth_m_frame_trace(ch, index), "peak %d index %d value %d", i, index,
          value);
    if (i > 0 && rec16(ch, 32 + 4 * (i - 1)) != 0xFFFF) {
      int prev_index = rec16(ch, 28 + 4 * i);
      int prev_value = rec16(ch, 30 + 4 * i);
      CHECK(prev_value > value || (prev_value == value && prev_index < index), "peaks %d and %d out of order",
            i - 1, i);
    }
  }
  CHECK(count == expected_count, "%d peaks, expected %d", count, expected_count);
}

/* Whether the record of frame covers a flag raised on frame marked */
static int same_record(int mode, int block, int frame, int marked) {
  return mode == 2 ? frame / block == marked / block : frame == marked;
}

/* Trace records through all modes */
static void test_trace(void) {
  static const int mode_shift[5] = {0, 3, 2, 0, 0};
  static int32_t state[NMAX];
  const int ch = 3;
  const int log2n = 8;
  const int log2p = 6;
  const int points = 1 << log2p;
  const long long stamp = 0x0123456789ABCDEFLL;
  int mode, detector, frame, j, k;
  int seq = 0;

  hth_m_reset();
  for (k = 0; k < 128; k++) hth_m_table_write(1, 64 + k, 65535 - 3 * k);
  hth_m_reg_write(ch, 0x10, 0x0400);
  hth_m_reg_write(ch, 0x14, 0x00400008);
  hth_m_reg_write(ch, 0x1C, 0x0010000A);

  for (mode = 0; mode <= 4; mode++) {
    for (detector = 0; detector <= 2; detector++) {
      int shift = mode_shift[mode];
      int block = 1 << shift;
      int det_cfg = log2p | detector << 4 | mode << 8 | shift << 12;
      int fft_cfg = log2n | 1 << 8 | 2 << 16;

      /* Set up and enable with a fresh trace */
      set_channel(ch, fft_cfg, 200, det_cfg, 0);
      CHECK(hth_m_commit(ch), "mode %d: commit refused", mode);
      if (mode == 0 && detector == 0) CHECK(hth_m_enable(ch), "enable refused");
      if (mode == 0 && detector == 0) hth_m_restart(ch);

      for (frame = 0; frame < 12; frame++) {
        int produced;
        int amplitude = 2000 + 2500 * ((frame * 7) % 11);
        int bin = 40 + 9 * (frame % 3);
        int restart = frame == 0;
        int record_expected = mode != 2 || frame % block == block - 1;
        feed_tone(ch, 1 << log2n, bin, amplitude);
        produced = hth_m_frame_run(ch, seq, stamp + seq, frame == 5);
        seq++;
        CHECK(produced == record_expected, "mode %d frame %d: record %d, expected %d", mode, frame, produced,
              record_expected);

        /* Recompute the live values and the trace state */
        for (j = 0; j < points; j++) {
          int v = hth_m_frame_point(ch, j);
          int32_t live = v << 8;
          int out;
          CHECK(v == expected_point(ch, log2n, log2p, detector, j), "mode %d frame %d point %d: live %d", mode,
                frame, j, v);
          if (restart || mode == 0)
            state[j] = mode == 2 ? v : live;
          else if (mode == 1)
            state[j] += (int32_t)floor((double)(live - state[j]) / (1 << shift));
          else if (mode == 2)
            state[j] = frame % block == 0 ? v : state[j] + v;
          else if (mode == 3)
            state[j] = live > state[j] ? live : state[j];
          else
            state[j] = live < state[j] ? live : state[j];
          out = mode == 2 ? state[j] >> shift : state[j] >> 8;
          CHECK(hth_m_frame_trace(ch, j) == out, "mode %d frame %d point %d: trace %d, expected %d", mode, frame,
                j, hth_m_frame_trace(ch, j), out);
        }
        for (k = 0; k < (1 << log2n); k++)
          CHECK(hth_m_frame_bin_log(ch, k) ==
                    hth_m_log(hth_m_frame_bin_re(ch, k), hth_m_frame_bin_im(ch, k), hth_m_frame_bexp(ch)),
                "bin %d log value", k);
        if (!produced) continue;

        /* Header */
        CHECK(hth_m_rec_len(ch) == 64 + 2 * points, "record length %d", hth_m_rec_len(ch));
        CHECK(hth_m_rec_byte(ch, 0) == 1 && hth_m_rec_byte(ch, 1) == ch, "kind or channel");
        CHECK(hth_m_rec_byte(ch, 2) == log2n && hth_m_rec_byte(ch, 3) == log2p, "log2 N or P");
        CHECK(rec32(ch, 4) == (uint32_t)(seq - 1), "sequence %u", rec32(ch, 4));
        CHECK(rec32(ch, 8) == (uint32_t)(stamp + seq - 1) && rec32(ch, 12) == (uint32_t)((stamp + seq - 1) >> 32),
              "time stamp");
        CHECK(rec16(ch, 16) == hth_m_frame_bexp(ch), "exponent %d", rec16(ch, 16));
        CHECK(rec32(ch, 20) == (uint32_t)(2 * points), "payload length %u", rec32(ch, 20));
        CHECK(hth_m_rec_byte(ch, 24) == detector && hth_m_rec_byte(ch, 25) == mode &&
                  hth_m_rec_byte(ch, 26) == shift && hth_m_rec_byte(ch, 27) == 1,
              "detector, mode, shift or table");
        CHECK(rec16(ch, 28) == 200 && hth_m_rec_byte(ch, 30) == 0 &&
                  hth_m_rec_byte(ch, 31) == hth_m_zoom_count(ch) && hth_m_zoom_count(ch) >= 1,
              "HOP, zoom set or restart count");
        CHECK((rec16(ch, 18) & 4) == (same_record(mode, block, frame, 0) ? 4 : 0), "mode %d frame %d: restart flag",
              mode, frame);
        CHECK((rec16(ch, 18) & 1) == (same_record(mode, block, frame, 5) ? 1 : 0),
              "mode %d frame %d: discontinuity flag", mode, frame);
        CHECK((rec16(ch, 18) & ~0xF) == 0, "reserved flags");
        for (j = 0; j < points; j++)
          CHECK(rec16(ch, 64 + 2 * j) == hth_m_frame_trace(ch, j), "payload point %d", j);
        check_peaks(ch, points);
      }
    }
  }
}

/* Mask hits, firing and re-arming */
static void test_trigger(void) {
  const int ch = 5;
  const int tr_base = 256;
  int j, frame;
  hth_m_reset();
  for (j = 0; j < 32; j++) hth_m_table_write(0, j, 65535);
  for (j = 0; j < 8192; j++) hth_m_mask_write(j, 0xFFFF);
  hth_m_reg_write(ch, 0x10, 0x0100);
  hth_m_reg_write(ch, 0x14, 0x00100000 | tr_base);
  hth_m_reg_write(ch, 0x1C, 0x00040008);
  set_channel(ch, 6, 64, 3, 1);

  /* An armed enable needs room for the capture header */
  CHECK(hth_m_commit(ch) && !hth_m_enable(ch), "armed enable without a capture window accepted");
  hth_m_reg_write(ch, 0x24, 64);
  CHECK(hth_m_enable(ch), "setup refused");

  /* No point above a full mask */
  feed_tone(ch, 64, 8, 20000);
  hth_m_frame_run(ch, 0, 0, 0);
  CHECK(!hth_m_frame_hit(ch) && !hth_m_frame_fired(ch), "hit against a full mask");

  /* Lower the mask of the tone's point */
  hth_m_mask_write(tr_base + 1, hth_m_frame_point(ch, 1) - 1);
  for (frame = 1; frame < 4; frame++) {
    feed_tone(ch, 64, 8, 20000);
    hth_m_frame_run(ch, frame, 0, 0);
    CHECK(hth_m_frame_hit(ch) && (rec16(ch, 18) & 2), "frame %d: no mask hit", frame);
    CHECK(hth_m_frame_fired(ch) == (frame == 1) && ((rec16(ch, 18) & 8) != 0) == (frame == 1),
          "frame %d: fired %d", frame, hth_m_frame_fired(ch));
  }
  CHECK((hth_m_status(ch) & 0x18) == 0x10, "status after firing 0x%x", hth_m_status(ch));

  /* Capture record of the firing frame */
  for (j = 0; j < 10; j++) hth_m_capture_sample(ch, j, (int)(0x80000001u + 0x01010101u * (uint32_t)j));
  CHECK(hth_m_capture_run(ch, 10, 1) == 64 + 40 && hth_m_cap_len(ch) == 104, "capture length");
  CHECK(hth_m_cap_byte(ch, 0) == 3 && hth_m_cap_byte(ch, 1) == ch && hth_m_cap_byte(ch, 2) == 6 &&
            hth_m_cap_byte(ch, 3) == 0 && hth_m_cap_byte(ch, 4) == 1,
        "capture kind, channel, sizes or sequence");
  CHECK(hth_m_cap_byte(ch, 16) == 0 && hth_m_cap_byte(ch, 17) == 0 && hth_m_cap_byte(ch, 18) == 0x18,
        "capture exponent or flags");
  CHECK(hth_m_cap_byte(ch, 24) == 0 && hth_m_cap_byte(ch, 26) == 0 && hth_m_cap_byte(ch, 28) == 64 &&
            hth_m_cap_byte(ch, 29) == 0,
        "capture PRE, POST or HOP");
  CHECK(hth_m_cap_byte(ch, 30) == 0 && hth_m_cap_byte(ch, 31) == hth_m_zoom_count(ch),
        "capture zoom set or restart count");
  for (j = 32; j < 64; j++) CHECK(hth_m_cap_byte(ch, j) == 0, "capture header byte %d not 0", j);
  CHECK(hth_m_capture_run(ch, 10, 0) == 104 && hth_m_cap_byte(ch, 18) == 0x08 && hth_m_cap_byte(ch, 104) == 0,
        "untruncated capture flags or padding");
  CHECK(hth_m_cap_byte(ch, 20) == 40 && hth_m_cap_byte(ch, 64) == 0x01 && hth_m_cap_byte(ch, 67) == 0x80 &&
            hth_m_cap_byte(ch, 100) == 0x0A && hth_m_cap_byte(ch, 103) == 0x89,
        "capture payload");

  /* A value equal to the mask is not above it */
  hth_m_mask_write(tr_base + 1, hth_m_frame_point(ch, 1));
  feed_tone(ch, 64, 8, 20000);
  hth_m_frame_run(ch, 4, 0, 0);
  CHECK(!hth_m_frame_hit(ch), "hit on a value equal to the mask");

  /* A commit re-arms at the next frame */
  hth_m_mask_write(tr_base + 1, 0);
  CHECK(hth_m_commit(ch), "commit refused");
  CHECK(hth_m_commit_pending(ch), "commit not pending on an enabled channel");
  feed_tone(ch, 64, 8, 20000);
  hth_m_frame_run(ch, 5, 0, 0);
  CHECK(hth_m_frame_fired(ch) && !hth_m_commit_pending(ch), "no firing after a commit");
  CHECK((rec16(ch, 18) & 4) == 0, "commit without a change restarted the trace");

  /* A frame decided after a later re-arm point never fires, the re-arming frame does */
  CHECK(hth_m_commit(ch), "commit refused");
  hth_m_frame_late(ch, 40);
  hth_m_frame_late(ch, 20);
  feed_tone(ch, 64, 8, 20000);
  hth_m_frame_run(ch, 20, 0, 0);
  CHECK(hth_m_frame_hit(ch) && !hth_m_frame_fired(ch) && (rec16(ch, 18) & 0xA) == 0x2,
        "late frame: hit %d fired %d flags 0x%x", hth_m_frame_hit(ch), hth_m_frame_fired(ch), rec16(ch, 18));
  CHECK((hth_m_status(ch) & 0x18) == 0x08, "status after a late frame 0x%x", hth_m_status(ch));
  CHECK(hth_m_commit(ch), "commit refused");
  feed_tone(ch, 64, 8, 20000);
  hth_m_frame_run(ch, 21, 0, 0);
  CHECK(hth_m_frame_fired(ch) && (rec16(ch, 18) & 8), "re-arming frame did not fire");
  CHECK(hth_m_capture_run(ch, 0, 0) == 64 && rec32(ch, 4) == 21 && hth_m_cap_byte(ch, 4) == 21,
        "capture of the re-arming frame");

  /* A mark taken by one frame leaves the next one free to fire */
  CHECK(hth_m_commit(ch), "commit refused");
  hth_m_frame_late(ch, 22);
  feed_tone(ch, 64, 8, 20000);
  hth_m_frame_run(ch, 22, 0, 0);
  CHECK(!hth_m_frame_fired(ch), "marked frame fired");
  feed_tone(ch, 64, 8, 20000);
  hth_m_frame_run(ch, 22, 0, 0);
  CHECK(hth_m_frame_fired(ch), "a frame with a used mark did not fire");

  /* A disarmed channel never hits */
  hth_m_reg_write(ch, 0x4C, 0);
  CHECK(hth_m_commit(ch), "commit refused");
  feed_tone(ch, 64, 8, 20000);
  hth_m_frame_run(ch, 6, 0, 0);
  CHECK(!hth_m_frame_hit(ch) && !hth_m_frame_fired(ch), "hit while disarmed");

  /* A change of detector restarts the trace */
  hth_m_reg_write(ch, 0x48, 0x13);
  CHECK(hth_m_commit(ch), "commit refused");
  feed_tone(ch, 64, 8, 20000);
  hth_m_frame_run(ch, 7, 0, 0);
  CHECK((rec16(ch, 18) & 4) != 0, "detector change without restart");
}

/* Run one frame of a tone and return whether it gave a record */
static int run_tone(int ch, int log2n, int seq, int bin, int amplitude) {
  feed_tone(ch, 1 << log2n, bin, amplitude);
  return hth_m_frame_run(ch, seq, seq, 0);
}

/* Check that the last record restarted and holds the last frame's own values */
static void check_own_frame(int ch, int points, const char *what) {
  int j;
  CHECK((rec16(ch, 18) & 4) != 0, "%s: no restart flag", what);
  for (j = 0; j < points; j++)
    CHECK(rec16(ch, 64 + 2 * j) == hth_m_frame_point(ch, j), "%s: point %d is %d, its frame's value %d", what, j,
          rec16(ch, 64 + 2 * j), hth_m_frame_point(ch, j));
}

/* Trace restarts at AVG_SHIFT commits and across raw frames */
static void test_restarts(void) {
  static int32_t sum[NMAX];
  const int ch = 4;
  const int log2n = 8;
  const int log2p = 4;
  const int points = 1 << log2p;
  int seq = 0;
  int frame, j;

  /* Enable a block average of four frames */
  hth_m_reset();
  hth_m_reg_write(ch, 0x10, 0x0400);
  hth_m_reg_write(ch, 0x14, 0x00400000);
  hth_m_reg_write(ch, 0x1C, 0x0010000C);
  set_channel(ch, log2n, 256, log2p | 2 << 8 | 2 << 12, 0);
  CHECK(hth_m_commit(ch) && hth_m_enable(ch), "block average refused");
  for (frame = 0; frame < 9; frame++)
    CHECK(run_tone(ch, log2n, seq++, 30, 20000) == (frame % 4 == 3), "block of four: frame %d record", frame);

  /* Lower AVG_SHIFT in the third block */
  hth_m_reg_write(ch, 0x48, log2p | 2 << 8);
  CHECK(hth_m_commit(ch), "AVG_SHIFT 0 refused");
  CHECK(run_tone(ch, log2n, seq++, 30, 600), "AVG_SHIFT 0: no record");
  check_own_frame(ch, points, "AVG_SHIFT lowered");

  /* Raise AVG_SHIFT in a block of two */
  hth_m_reg_write(ch, 0x48, log2p | 2 << 8 | 1 << 12);
  CHECK(hth_m_commit(ch), "AVG_SHIFT 1 refused");
  for (frame = 0; frame < 3; frame++) CHECK(run_tone(ch, log2n, seq++, 30, 9000) == (frame % 2 == 1), "pair");
  hth_m_reg_write(ch, 0x48, log2p | 2 << 8 | 3 << 12);
  CHECK(hth_m_commit(ch), "AVG_SHIFT 3 refused");
  memset(sum, 0, sizeof(sum));
  for (frame = 0; frame < 8; frame++) {
    int produced = run_tone(ch, log2n, seq++, 30, 1000 + 300 * frame);
    CHECK(produced == (frame == 7), "AVG_SHIFT raised: frame %d record %d", frame, produced);
    for (j = 0; j < points; j++) sum[j] += hth_m_frame_point(ch, j);
  }
  CHECK((rec16(ch, 18) & 4) != 0, "AVG_SHIFT raised: no restart flag");
  for (j = 0; j < points; j++)
    CHECK(rec16(ch, 64 + 2 * j) == sum[j] >> 3, "AVG_SHIFT raised: point %d is %d, expected %d", j,
          rec16(ch, 64 + 2 * j), sum[j] >> 3);

  /* Keep the trace of an exponential average whose AVG_SHIFT changes */
  hth_m_reg_write(ch, 0x48, log2p | 1 << 8 | 2 << 12);
  CHECK(hth_m_commit(ch), "exponential average refused");
  CHECK(run_tone(ch, log2n, seq++, 30, 20000), "exponential average: no record");
  hth_m_reg_write(ch, 0x48, log2p | 1 << 8 | 4 << 12);
  CHECK(hth_m_commit(ch), "AVG_SHIFT 4 refused");
  CHECK(run_tone(ch, log2n, seq++, 30, 20000), "exponential average: no record");
  CHECK((rec16(ch, 18) & 4) == 0, "AVG_SHIFT change restarted an exponential average");

  /* Keep a restart pending across raw frames */
  hth_m_reg_write(ch, 0x48, log2p | 3 << 8);
  CHECK(hth_m_commit(ch), "max hold refused");
  CHECK(run_tone(ch, log2n, seq++, 30, 30000), "max hold: no record");
  set_channel(ch, log2n | 1 << 4, 256, (log2p + 1) | 3 << 8, 0);
  CHECK(hth_m_commit(ch), "raw commit refused");
  CHECK(run_tone(ch, log2n, seq++, 30, 30000) && hth_m_rec_byte(ch, 0) == 2, "no raw record");
  CHECK(run_tone(ch, log2n, seq++, 30, 30000) && (rec16(ch, 18) & 4) == 0, "restart flag on a raw record");
  set_channel(ch, log2n, 256, (log2p + 1) | 3 << 8, 0);
  CHECK(hth_m_commit(ch), "trace commit refused");
  CHECK(run_tone(ch, log2n, seq++, 30, 800) && hth_m_rec_byte(ch, 0) == 1, "no trace record after raw frames");
  check_own_frame(ch, 2 * points, "trace after raw frames");
}

/* Raw records */
static void test_raw(void) {
  const int ch = 1;
  int k;
  hth_m_reset();
  for (k = 0; k < 512; k++) hth_m_table_write(2, k, 40000 + k);
  set_channel(ch, 10 | 1 << 4 | 2 << 8, 1024, 0x3 | 2 << 8 | 4 << 12, 1);
  CHECK(!hth_m_commit(ch), "armed raw commit accepted");
  set_channel(ch, 10 | 1 << 4 | 2 << 8, 1024, 0x3 | 2 << 8 | 4 << 12, 0);
  CHECK(hth_m_commit(ch), "commit refused");
  feed_tone(ch, 1024, 100, -30000);
  CHECK(hth_m_frame_run(ch, 77, -2, 1) == 1, "no raw record");
  CHECK(hth_m_rec_len(ch) == 64 + 8 * 1024 && rec32(ch, 20) == 8 * 1024, "raw record length");
  CHECK(hth_m_rec_byte(ch, 0) == 2 && hth_m_rec_byte(ch, 2) == 10 && hth_m_rec_byte(ch, 3) == 0, "raw kind or sizes");
  CHECK(rec32(ch, 4) == 77 && rec32(ch, 8) == 0xFFFFFFFEu && rec32(ch, 12) == 0xFFFFFFFFu, "raw sequence or stamp");
  CHECK(rec16(ch, 18) == 1, "raw flags 0x%x", rec16(ch, 18));
  for (k = 0; k < 8; k++) CHECK(rec32(ch, 32 + 4 * k) == 0xFFFF, "raw peak entry %d", k);
  for (k = 0; k < 1024; k++) {
    CHECK((int32_t)rec32(ch, 64 + 8 * k) == hth_m_frame_bin_re(ch, k), "raw bin %d real", k);
    CHECK((int32_t)rec32(ch, 68 + 8 * k) == hth_m_frame_bin_im(ch, k), "raw bin %d imaginary", k);
  }
}

/* Commit and enable checks */
static void test_checks(void) {
  const int ch = 2;
  int j;
  hth_m_reset();
  set_channel(ch, 5, 64, 3, 0);
  CHECK(!hth_m_commit(ch), "LOG2N 5 accepted");
  set_channel(ch, 8, 63, 3, 0);
  CHECK(!hth_m_commit(ch), "HOP below N/4 accepted");
  set_channel(ch, 8, 64, 9, 0);
  CHECK(!hth_m_commit(ch), "LOG2P above LOG2N accepted");
  set_channel(ch, 8, 64, 3 | 2 << 8 | 9 << 12, 0);
  CHECK(!hth_m_commit(ch), "AVG_SHIFT 9 in block average accepted");
  set_channel(ch, 8, 64, 3 | 1 << 8 | 9 << 12, 0);
  CHECK(hth_m_commit(ch), "AVG_SHIFT 9 in exponential average refused");
  set_channel(ch, 12 | 33 << 16, 4096, 3, 0);
  CHECK(!hth_m_commit(ch), "window past the table accepted");
  set_channel(ch, 8, 256, 6, 0);
  CHECK(hth_m_commit(ch), "valid commit refused");
  CHECK(hth_m_reg_read(ch, 0x80) == 8 && hth_m_reg_read(ch, 0x88) == 6, "committed set not copied");

  /* Enable checks */
  hth_m_reg_write(ch, 0x10, 0x0100);
  hth_m_reg_write(ch, 0x14, 0x00400000);
  hth_m_reg_write(ch, 0x1C, 0x00020008);
  CHECK(hth_m_enable(ch), "valid enable refused");
  hth_m_reg_write(4, 0x10, 0x0100);
  hth_m_reg_write(4, 0x14, 0x00400040);
  hth_m_reg_write(4, 0x1C, 0x00020007);
  CHECK(!hth_m_enable(4), "overlapping frame store partition accepted");
  hth_m_reg_write(4, 0x10, 0x0101);
  hth_m_reg_write(4, 0x14, 0x00400038);
  CHECK(!hth_m_enable(4), "overlapping trace partition accepted");
  hth_m_reg_write(4, 0x14, 0x00400040);
  hth_m_reg_write(4, 0x1C, 0x00020006);
  CHECK(!hth_m_enable(4), "record larger than its slot accepted");
  hth_m_reg_write(4, 0x1C, 0x00020007);
  hth_m_reg_write(4, 0x18, 0xFFFFFF40);
  CHECK(!hth_m_enable(4), "ring past 2^32 accepted");
  hth_m_reg_write(4, 0x18, 0x1000);
  CHECK(hth_m_enable(4), "valid enable refused");

  /* A running commit needs a partition of N samples, armed or not */
  set_channel(ch, 10, 1024, 6, 0);
  CHECK(hth_m_commit_request(ch, 10, 1024, 6, 0, 0, 0) == 1 && !hth_m_commit(ch),
        "running commit of N = 1024 into 512 samples accepted");
  CHECK(!hth_m_commit_pending(ch) && hth_m_reg_read(ch, 0x80) == 8, "refused commit changed the set");
  hth_m_reg_write(ch, 0x24, 64);
  set_channel(ch, 10, 1024, 6, 1);
  CHECK(!hth_m_commit(ch), "armed running commit of N = 1024 into 512 samples accepted");
  set_channel(ch, 9, 512, 6, 1);
  CHECK(hth_m_commit_request(ch, 9, 512, 6, 1, 0, 0) == 0 && hth_m_commit(ch) && hth_m_commit_pending(ch),
        "running commit of N = 512 into 512 samples refused");
  hth_m_frame_run(ch, 0, 0, 0);
  CHECK(hth_m_reg_read(ch, 0x80) == 9 && !hth_m_commit_pending(ch), "N = 512 not taken at the frame start");

  /* A commit pending at the disable takes effect at once */
  set_channel(ch, 8, 128, 5, 0);
  CHECK(hth_m_commit(ch) && hth_m_commit_pending(ch), "commit not pending on an enabled channel");
  hth_m_disable(ch);
  CHECK(!hth_m_commit_pending(ch) && hth_m_reg_read(ch, 0x84) == 128 && hth_m_reg_read(ch, 0x88) == 5,
        "pending commit not taken at the disable");
  CHECK((hth_m_status(ch) & 3) == 2, "disable does not drain");

  /* Frames still draining keep the old set and never fire after the disable's re-arm point */
  for (j = 0; j < 64; j++) hth_m_mask_write(j, 0);
  feed_tone(ch, 512, 8, 20000);
  hth_m_frame_run(ch, 1, 0, 0);
  CHECK(hth_m_rec_byte(ch, 2) == 9 && rec16(ch, 28) == 512, "draining frame with log2 N %d and HOP %d",
        hth_m_rec_byte(ch, 2), rec16(ch, 28));
  CHECK(hth_m_frame_hit(ch) && !hth_m_frame_fired(ch), "draining frame: hit %d fired %d", hth_m_frame_hit(ch),
        hth_m_frame_fired(ch));
  CHECK(!hth_m_enable(ch), "enable while draining accepted");
}

/* 8192-point frames: the window across two tables, the commit rules and the records */
static void test_8192(void) {
  const int ch = 6;
  int n, k, j;
  int best = 0;
  double best_power = -1.0;

  hth_m_reset();
  for (k = 0; k < 2048; k++) {
    hth_m_table_write(2, k, 1000 + k);
    hth_m_table_write(3, k, 40000 + k);
  }

  /* Entry m of the half-window is entry m mod 2048 of table 2 + m / 2048 */
  for (n = 0; n < NMAX; n++) {
    int m = n < NMAX - 1 - n ? n : NMAX - 1 - n;
    int want = m < 2048 ? 1000 + m : 40000 + m - 2048;
    CHECK(hth_m_window(2, 13, 0, n) == want, "8192-point window at %d is %d, expected %d", n,
          hth_m_window(2, 13, 0, n), want);
  }
  CHECK(hth_m_window(2, 12, 0, 2048) == 1000 + 2047 && hth_m_window(3, 12, 0, 5) == 40005,
        "4096-point window changed");

  /* Commit checks at 8192 points */
  set_channel(ch, 13 | 1 << 8, 4096, 12, 0);
  CHECK(!hth_m_commit(ch), "8192 points with an odd table accepted");
  set_channel(ch, 13 | 3 << 8, 4096, 12, 0);
  CHECK(!hth_m_commit(ch), "8192 points with table 3 accepted");
  set_channel(ch, 13 | 2 << 8 | 1 << 16, 4096, 12, 0);
  CHECK(!hth_m_commit(ch), "8192 points with WIN_BASE 1 accepted");
  set_channel(ch, 13 | 2 << 8, 4096, 13, 0);
  CHECK(!hth_m_commit(ch), "8192 points with P 8192 accepted");
  set_channel(ch, 13 | 2 << 8, 2047, 12, 0);
  CHECK(!hth_m_commit(ch), "8192 points with HOP 2047 accepted");
  set_channel(ch, 13 | 2 << 8, 8193, 12, 0);
  CHECK(!hth_m_commit(ch), "8192 points with HOP 8193 accepted");
  set_channel(ch, 14 | 2 << 8, 8192, 12, 0);
  CHECK(!hth_m_commit(ch), "LOG2N 14 accepted");
  set_channel(ch, 12 | 1 << 8 | 32 << 16, 4096, 12, 0);
  CHECK(!hth_m_commit(ch), "4096 points at base 32 accepted");
  set_channel(ch, 12 | 1 << 8, 4096, 12, 0);
  CHECK(hth_m_commit(ch), "4096 points with an odd table refused");
  set_channel(ch, 13 | 2 << 8, 8192, 12, 0);
  CHECK(hth_m_commit(ch), "8192 points with table 2, base 0, HOP 8192 and P 4096 refused");
  set_channel(ch, 13 | 2 << 8, 2048, 4, 0);
  CHECK(hth_m_commit(ch), "8192 points with HOP 2048 and P 16 refused");

  /* A slot of 2^16 bytes is too small for a raw record of 65,600 bytes */
  hth_m_reg_write(ch, 0x10, 0x1000);
  hth_m_reg_write(ch, 0x14, 0x10000000);
  hth_m_reg_write(ch, 0x1C, 0x00020010);
  set_channel(ch, 13 | 1 << 4 | 2 << 8, 4096, 12, 0);
  CHECK(hth_m_commit(ch) && !hth_m_enable(ch), "raw 8192-point record in a 64 KB slot accepted");
  hth_m_reg_write(ch, 0x1C, 0x00020011);
  CHECK(hth_m_enable(ch), "raw 8192-point enable with a 128 KB slot refused");

  /* A raw tone, checked against the plain DFT of its window products */
  feed_tone(ch, NMAX, 3001, 25000);
  CHECK(hth_m_frame_run(ch, 9, 5, 0) == 1, "no raw 8192-point record");
  CHECK(hth_m_rec_len(ch) == 65600 && rec32(ch, 20) == 65536 && hth_m_rec_byte(ch, 2) == 13,
        "raw 8192-point record of %d bytes", hth_m_rec_len(ch));
  for (k = 0; k < NMAX; k++) {
    double p = pow(hth_m_frame_bin_re(ch, k), 2) + pow(hth_m_frame_bin_im(ch, k), 2);
    CHECK((int32_t)rec32(ch, 64 + 8 * k) == hth_m_frame_bin_re(ch, k) &&
              (int32_t)rec32(ch, 68 + 8 * k) == hth_m_frame_bin_im(ch, k),
          "raw 8192-point bin %d", k);
    if (p > best_power) {
      best_power = p;
      best = k;
    }
  }
  CHECK(best == 3001, "raw 8192-point tone at bin %d", best);
  for (n = 0; n < NMAX; n++) {
    int32_t sample = 0;
    int w = hth_m_window(2, 13, 0, n);
    double angle = 2.0 * PI * (double)((3001 * n) % NMAX) / NMAX;
    sample = (int32_t)lround(25000 * cos(angle));
    in_re[n] = sample * w;
    in_im[n] = (int32_t)lround(25000 * sin(angle)) * w;
  }
  load_input(13);
  hth_m_fft_run(13);
  CHECK(hth_m_fft_stages() == 7 && hth_m_fft_bexp() == hth_m_frame_bexp(ch), "8192 points: %d stages, E %d",
        hth_m_fft_stages(), hth_m_fft_bexp());
  check_stages(13, "windowed tone");
  compare_dft(13, "windowed tone");

  /* A trace of 4096 points decimates by two */
  hth_m_disable(ch);
  hth_m_drained(ch);
  hth_m_reg_write(ch, 0x14, 0x10000000);
  hth_m_reg_write(ch, 0x1C, 0x00020010);
  set_channel(ch, 13 | 2 << 8, 4096, 12 | 2 << 4, 0);
  CHECK(hth_m_commit(ch) && hth_m_enable(ch), "8192-point trace refused");
  feed_tone(ch, NMAX, 5000, 12000);
  CHECK(hth_m_frame_run(ch, 0, 0, 0) == 1 && hth_m_rec_len(ch) == 64 + 8192, "8192-point trace record");
  for (j = 0; j < 4096; j++)
    CHECK(hth_m_frame_point(ch, j) == expected_point(ch, 13, 12, 2, j), "8192-point trace point %d", j);
  check_peaks(ch, 4096);
}

/*
 * Admission on mixes whose figures were worked out by hand from the rules
 * of Admission in the interface specification.
 */
/* Raw unload tables of Unload, histogram share off and on, rows N_min 64 to 8192 */
static const int raw_unload_table[2][8][8] = {
    {{343, 457, 717, 1165, 2142, 3831, 7482, 10302},
     {0, 327, 528, 859, 1601, 2820, 5531, 8350},
     {0, 0, 479, 772, 1438, 2505, 4912, 7732},
     {0, 0, 0, 646, 1254, 2206, 4381, 7201},
     {0, 0, 0, 0, 1154, 2011, 3998, 6818},
     {0, 0, 0, 0, 0, 1968, 3911, 6731},
     {0, 0, 0, 0, 0, 0, 3888, 6708},
     {0, 0, 0, 0, 0, 0, 0, 6696}},
    {{688, 832, 1152, 1719, 2933, 5098, 9700, 12929},
     {0, 415, 645, 1032, 1887, 3333, 6496, 9725},
     {0, 0, 578, 914, 1665, 2904, 5653, 8882},
     {0, 0, 0, 774, 1448, 2532, 4972, 8201},
     {0, 0, 0, 0, 1290, 2262, 4477, 7706},
     {0, 0, 0, 0, 0, 2196, 4346, 7575},
     {0, 0, 0, 0, 0, 0, 4320, 7549},
     {0, 0, 0, 0, 0, 0, 0, 7536}}};

static void test_unload(void) {
  int share, log2m, log2n;
  for (share = 0; share < 2; share++)
    for (log2m = 6; log2m <= 13; log2m++)
      for (log2n = log2m; log2n <= 13; log2n++) {
        int want = raw_unload_table[share][log2m - 6][log2n - 6];
        int seen = hth_m_unload_in(log2n, 1, log2m, share);
        CHECK(seen == want, "raw unload of N %d beside N_min %d, share %d: %d, expected %d", 1 << log2n,
              1 << log2m, share, seen, want);
        CHECK(hth_m_unload_in(log2n, 0, log2m, share) == (1 << log2n) / 8, "trace unload of N %d", 1 << log2n);
      }
}

static void test_admission(void) {
  /* 4096-point trace, P = 1024, HOP 2048 at a sample a cycle, 34 frames */
  hth_m_mix_clear();
  hth_m_mix_set(0, 12, 0, 10, 2048, 0, 0, 11, 34, 2048);
  CHECK(hth_m_mix_eval(), "80 MS/s trace in 11 granules refused, rules 0x%x", hth_m_mix_reasons());
  CHECK(hth_m_mix_cost(0) == 3200, "cost %d, expected 3200", hth_m_mix_cost(0));
  CHECK(hth_m_mix_used() == 108800 && hth_m_mix_beats() == 4488, "A %d Q %d, expected 108800 and 4488",
        hth_m_mix_used(), hth_m_mix_beats());
  CHECK(hth_m_mix_bound(0) == 640 && hth_m_mix_latency(0) == 5217, "B %d L %d, expected 640 and 5217",
        hth_m_mix_bound(0), hth_m_mix_latency(0));
  hth_m_mix_set(0, 12, 0, 10, 2048, 0, 0, 10, 34, 2048);
  CHECK(!hth_m_mix_eval() && hth_m_mix_reasons() == 0x20, "10 granules: rules 0x%x, expected 0x20",
        hth_m_mix_reasons());

  /* (R - 1) * PERIOD must cover 65536 + B = 66176 cycles */
  hth_m_mix_set(0, 12, 0, 10, 2048, 0, 0, 11, 33, 2048);
  CHECK(!hth_m_mix_eval() && hth_m_mix_reasons() == 0x4, "33 frames of 2048 cycles: rules 0x%x",
        hth_m_mix_reasons());
  hth_m_mix_set(0, 12, 0, 10, 2048, 0, 0, 11, 34, 0);
  CHECK(!hth_m_mix_eval() && (hth_m_mix_reasons() & 0x4), "PERIOD 0 admitted");

  /* The same as raw bins: over both engine and beat limits, U 3888 alone */
  hth_m_mix_set(0, 12, 1, 12, 2048, 0, 0, 64, 32, 2048);
  CHECK(!hth_m_mix_eval() && (hth_m_mix_reasons() & 3) == 3, "80 MS/s raw: rules 0x%x, expected 0x3 set",
        hth_m_mix_reasons());
  CHECK(hth_m_mix_cost(0) == 3200 + 3888 - 512 && hth_m_mix_used() == 32 * 6576 && hth_m_mix_beats() == 65664,
        "raw: c %d A %d Q %d", hth_m_mix_cost(0), hth_m_mix_used(), hth_m_mix_beats());

  /* A 64-point channel lowers N_min and raises the unload and cost of a raw neighbour */
  hth_m_mix_clear();
  hth_m_mix_set(0, 12, 1, 12, 4096, 0, 0, 16, 8, 32768);
  hth_m_mix_set(1, 6, 0, 3, 64, 0, 0, 1, 0, 0);
  hth_m_mix_eval();
  CHECK(hth_m_mix_cost(0) == 3200 + 7482 - 8 && hth_m_mix_cost(1) == 104, "costs %d and %d",
        hth_m_mix_cost(0), hth_m_mix_cost(1));

  /* Unreserved channels only: always admitted, nothing used */
  hth_m_mix_clear();
  hth_m_mix_set(3, 12, 1, 12, 1024, 0, 0, 8, 0, 0);
  hth_m_mix_set(4, 6, 0, 3, 16, 0, 0, 1, 0, 7);
  CHECK(hth_m_mix_eval() && hth_m_mix_used() == 0 && hth_m_mix_beats() == 0, "unreserved mix: rules 0x%x",
        hth_m_mix_reasons());

  /* Blocking term from the cost with unload wait: the 4096-point unload adds 504 to the 64-point g */
  hth_m_mix_clear();
  hth_m_mix_set(0, 12, 0, 8, 2048, 0, 0, 64, 4, 20000);
  hth_m_mix_set(1, 6, 0, 3, 64, 0, 0, 1, 10, 8000);
  hth_m_mix_eval();
  CHECK(hth_m_mix_used() == 15856 && hth_m_mix_gcost(0) == 3704 && hth_m_mix_gcost(1) == 608,
        "A %d g %d and %d, expected 15856, 3704 and 608", hth_m_mix_used(), hth_m_mix_gcost(0),
        hth_m_mix_gcost(1));
  CHECK(hth_m_mix_bound(0) == 2174 && hth_m_mix_bound(1) == 9305, "B %d and %d, expected 2174 and 9305",
        hth_m_mix_bound(0), hth_m_mix_bound(1));

  /* Wait bound of an unreserved 256-point channel: reserved channels count through A and G only */
  hth_m_mix_set(2, 8, 0, 5, 256, 0, 0, 2, 0, 0);
  hth_m_mix_quantum(2, 300);
  hth_m_mix_eval();
  CHECK(hth_m_mix_gcost(2) == 728 && hth_m_mix_bound(0) == 2294, "g %d B %d, expected 728 and 2294",
        hth_m_mix_gcost(2), hth_m_mix_bound(0));
  CHECK(hth_m_mix_wait(2) == 22884, "V %lld, expected 22884", hth_m_mix_wait(2));
  hth_m_mix_quantum(0, 3704);
  hth_m_mix_eval();
  CHECK(hth_m_mix_wait(2) == 22884, "V %lld with a reserved quantum, expected 22884", hth_m_mix_wait(2));

  /* A second unreserved channel enters the sum with S_3 = (3 + 2) * 100 + 104 + 608 */
  hth_m_mix_set(3, 6, 0, 3, 16, 0, 0, 1, 0, 0);
  hth_m_mix_quantum(3, 100);
  hth_m_mix_eval();
  CHECK(hth_m_mix_gcost(3) == 608 && hth_m_mix_wait(2) == 23574, "g %d V %lld, expected 608 and 23574",
        hth_m_mix_gcost(3), hth_m_mix_wait(2));
  CHECK(hth_m_mix_wait(3) == 24423, "V of the 64-point channel %lld, expected 24423", hth_m_mix_wait(3));

  /* Wait bounds of three unreserved channels of 64, 1024 and 4096 points beside a reserved one */
  hth_m_mix_clear();
  hth_m_mix_set(0, 10, 0, 5, 1024, 0, 0, 8, 18, 4096);
  hth_m_mix_set(1, 6, 0, 3, 16, 0, 0, 1, 0, 0);
  hth_m_mix_set(2, 10, 0, 5, 256, 0, 0, 8, 0, 0);
  hth_m_mix_set(3, 12, 0, 5, 1024, 0, 0, 16, 0, 0);
  hth_m_mix_quantum(1, 1024);
  hth_m_mix_quantum(2, 1024);
  hth_m_mix_quantum(3, 3072);
  hth_m_mix_eval();
  CHECK(hth_m_mix_used() == 15696 && hth_m_mix_wait(1) == 37355 && hth_m_mix_wait(2) == 39029 &&
            hth_m_mix_wait(3) == 31777,
        "A %d V %lld, %lld and %lld, expected 15696, 37355, 39029 and 31777", hth_m_mix_used(),
        hth_m_mix_wait(1), hth_m_mix_wait(2), hth_m_mix_wait(3));

  /* Model state: a refused reservation keeps the old value */
  hth_m_reset();
  hth_m_reg_write(1, 0x10, 0x0B00);
  hth_m_reg_write(1, 0x14, 0x04000000);
  hth_m_reg_write(1, 0x1C, 0x00020010);
  set_channel(1, 12, 2048, 10, 0);
  CHECK(hth_m_commit(1), "4096-point commit refused");
  CHECK(hth_m_resv_write(1, 0x28, 34) && hth_m_resv_write(1, 0x2C, 2048), "write to a disabled channel refused");
  CHECK(hth_m_enable(1) && hth_m_refusal(1) == 0, "80 MS/s enable refused");
  CHECK(hth_m_adm_used() == 108800 && hth_m_adm_beats() == 4488, "ADM_USED %d ADM_BEATS %d",
        hth_m_adm_used(), hth_m_adm_beats());
  CHECK(!hth_m_resv_write(1, 0x28, 33) && hth_m_refusal(1) == 2, "RESERVE 33 admitted");
  CHECK(hth_m_reg_read(1, 0x28) == 34, "refused RESERVE stored");
  CHECK(hth_m_resv_write(1, 0x30, 9999) && hth_m_reg_read(1, 0x30) == 9999, "QUANTUM refused");
  CHECK(hth_m_commit_request(1, 12 | 1 << 4, 2048, 10, 0, 0, 0) == 2, "raw commit not refused by admission");
  CHECK(hth_m_commit_request(1, 12, 1024, 10, 0, 0, 0) == 0, "HOP 1024 commit refused");
  CHECK(hth_m_commit_request(1, 12, 4096, 10, 0, 0, 0) == 2, "HOP 4096 commit not refused by admission");
  CHECK(hth_m_commit_request(1, 12, 2048, 9, 0, 0, 0) == 0, "P 512 commit refused");
  CHECK(hth_m_commit_request(1, 12, 8192, 9, 0, 0, 0) == 1, "HOP past N not refused by the commit checks");

  /* The HOP change keeps the set of P 1024 counted until its frames are dispatched */
  CHECK(hth_m_adm_old_sets(1) == 1 && hth_m_adm_beats() == 34 * 132, "ADM_BEATS %d after P 512 with old frames",
        hth_m_adm_beats());
  CHECK(hth_m_adm_beats_prior(1) == 34 * 132, "ADM_BEATS %d before P 512 is taken", hth_m_adm_beats_prior(1));
  hth_m_adm_dispatched(1);
  CHECK(hth_m_adm_old_sets(1) == 0 && hth_m_adm_beats() == 34 * 68, "ADM_BEATS %d after P 512",
        hth_m_adm_beats());

  /* The frame side takes the five decisions in order */
  CHECK(!hth_m_commit(1) && hth_m_commit(1) && !hth_m_commit(1) && hth_m_commit(1) && !hth_m_commit(1),
        "queued decisions not taken in order by the frame side");

  /* A draining channel still counts and takes no reservation write or commit */
  hth_m_disable(1);
  CHECK(hth_m_adm_used() == 108800, "draining channel not counted");
  CHECK(!hth_m_resv_write(1, 0x28, 40) && hth_m_refusal(1) == 1, "reservation write while draining taken");
  CHECK(hth_m_commit_request(1, 12, 2048, 9, 0, 0, 0) == 1, "commit while draining not refused");
  CHECK(!hth_m_commit(1), "frame-side commit while draining taken");
  hth_m_drained(1);
  CHECK(hth_m_adm_used() == 0 && hth_m_adm_beats() == 0, "drained channel still counted");

  /* 8192-point trace, P = 4096, HOP 4096: c = 7312, B = 1168, L = 1168 + 7312 + 1024 + 64 + 3 * 1032 + 9 */
  hth_m_mix_clear();
  hth_m_mix_set(0, 13, 0, 12, 4096, 0, 0, 21, 16, 4447);
  CHECK(hth_m_mix_eval(), "8192 points at PERIOD 4447 refused, rules 0x%x", hth_m_mix_reasons());
  CHECK(hth_m_mix_cost(0) == 7312 && hth_m_mix_used() == 116992 && hth_m_mix_beats() == 8256,
        "8192 points: c %d A %d Q %d", hth_m_mix_cost(0), hth_m_mix_used(), hth_m_mix_beats());
  CHECK(hth_m_mix_bound(0) == 1168 && hth_m_mix_latency(0) == 12673, "8192 points: B %d L %d",
        hth_m_mix_bound(0), hth_m_mix_latency(0));
  hth_m_mix_set(0, 13, 0, 12, 4096, 0, 0, 21, 16, 4446);
  CHECK(!hth_m_mix_eval() && hth_m_mix_reasons() == 0x4, "8192 points at PERIOD 4446: rules 0x%x",
        hth_m_mix_reasons());
  hth_m_mix_set(0, 13, 0, 12, 4096, 0, 0, 20, 16, 4447);
  CHECK(!hth_m_mix_eval() && hth_m_mix_reasons() == 0x20, "8192 points in 20 granules: rules 0x%x",
        hth_m_mix_reasons());
  hth_m_mix_set(0, 13, 0, 12, 4096, 0, 0, 21, 17, 4447);
  CHECK(!hth_m_mix_eval() && hth_m_mix_reasons() == 0x1, "8192 points with RESERVE 17: rules 0x%x",
        hth_m_mix_reasons());
  hth_m_mix_set(0, 13, 0, 12, 2048, 0, 0, 19, 16, 4447);
  CHECK(hth_m_mix_eval(), "8192 points at 75%% overlap refused, rules 0x%x", hth_m_mix_reasons());
  hth_m_mix_set(0, 13, 0, 12, 2048, 0, 0, 18, 16, 4447);
  CHECK(!hth_m_mix_eval() && hth_m_mix_reasons() == 0x20, "8192 points at 75%% overlap in 18 granules: 0x%x",
        hth_m_mix_reasons());

  /* No reservation admits a frame every 4096 cycles */
  {
    int reserve, admitted = 0;
    for (reserve = 1; reserve <= 2047; reserve++) {
      hth_m_mix_set(0, 13, 0, 12, 4096, 0, 0, 64, reserve, 4096);
      admitted += hth_m_mix_eval();
    }
    CHECK(admitted == 0, "8192 points at 80 MS/s admitted with %d reservations", admitted);
  }

  /* An old 8192-point set in flight counts at its cost with the unload wait of a 64-point N_min */
  hth_m_mix_clear();
  hth_m_mix_set(0, 6, 0, 3, 64, 0, 0, 21, 16, 4447);
  CHECK(hth_m_mix_eval() && hth_m_mix_cost(0) == 104, "64 points: c %d", hth_m_mix_cost(0));
  hth_m_mix_old(0, 13, 0, 12, 4096);
  hth_m_mix_eval();
  CHECK(hth_m_mix_cost(0) == 7312 + 1016 && hth_m_mix_beats() == 16 * 516 && hth_m_mix_gcost(0) == 7312 + 1016,
        "64 points after 8192: c %d Q %d g %d", hth_m_mix_cost(0), hth_m_mix_beats(), hth_m_mix_gcost(0));
  CHECK(hth_m_mix_bound(0) == 8328 + 1024 - 7168, "64 points after 8192: B %d, the larger W", hth_m_mix_bound(0));
  CHECK(!hth_m_mix_eval() && (hth_m_mix_reasons() & 0x1), "64 points after 8192 with RESERVE 16: rules 0x%x",
        hth_m_mix_reasons());

  /* Old sets in flight merge into one envelope: the largest N with RAW from the other set */
  hth_m_mix_set(0, 6, 0, 3, 64, 0, 0, 64, 2, 40000);
  hth_m_mix_old(0, 13, 0, 12, 8192);
  hth_m_mix_old(0, 7, 1, 7, 128);
  hth_m_mix_eval();
  CHECK(hth_m_mix_cost(0) == 7312 + 10302 - 8 && hth_m_mix_beats() == 2 * 4100,
        "envelope of 8192-point trace and 128-point raw: c %d Q %d", hth_m_mix_cost(0), hth_m_mix_beats());

  /*
   * Raw 8192-point frames alone: U 6696, c 12984, B = W = 12984 + 6696 - 7168 and
   * L = 12512 + 12984 + 6696 + 64 + 3 * 8200 + ZOOM_PASS_LAT, which needs
   * 2 * PERIOD + 4000 >= 56865
   */
  hth_m_mix_clear();
  hth_m_mix_set(0, 13, 1, 12, 4096, 0, 0, 64, 4, 26433);
  CHECK(hth_m_mix_eval(), "raw 8192 points at PERIOD 26433 refused, rules 0x%x", hth_m_mix_reasons());
  CHECK(hth_m_mix_cost(0) == 12984 && hth_m_mix_bound(0) == 12512 && hth_m_mix_latency(0) == 56865,
        "raw 8192 points: c %d B %d L %d", hth_m_mix_cost(0), hth_m_mix_bound(0), hth_m_mix_latency(0));
  hth_m_mix_set(0, 13, 1, 12, 4096, 0, 0, 64, 4, 26432);
  CHECK(!hth_m_mix_eval() && hth_m_mix_reasons() == 0x8, "raw 8192 points at PERIOD 26432: rules 0x%x",
        hth_m_mix_reasons());
  CHECK(hth_m_unload(13, 1) == 6696 && hth_m_unload(13, 0) == 1024 && hth_m_unload(12, 1) == 3888,
        "unloads %d %d %d", hth_m_unload(13, 1), hth_m_unload(13, 0), hth_m_unload(12, 1));
  CHECK(hth_m_cost(13, 1, 13) == 12984 && hth_m_cost(13, 1, 6) == 17606 && hth_m_cost(13, 0, 6) == 8328,
        "raw 8192-point costs %d and %d", hth_m_cost(13, 1, 13), hth_m_cost(13, 1, 6));
  CHECK(hth_m_cost_in(13, 1, 13, 1) == 13824 && hth_m_cost_in(13, 1, 6, 1) == 20233,
        "raw 8192-point costs with the histogram share %d and %d", hth_m_cost_in(13, 1, 13, 1),
        hth_m_cost_in(13, 1, 6, 1));

  /* The histogram share raises the raw unload to 7536 and adds H = 16 * ceil(3 * 8200 / 256) to L */
  hth_m_mix_busy(5, 1);
  hth_m_mix_set(0, 13, 1, 12, 4096, 0, 0, 64, 4, 28889);
  CHECK(hth_m_mix_eval() && hth_m_mix_share() == 1, "raw 8192 points with the share at PERIOD 28889: rules 0x%x",
        hth_m_mix_reasons());
  CHECK(hth_m_mix_cost(0) == 13824 && hth_m_mix_bound(0) == 13824 + 7536 - 7168 &&
            hth_m_mix_latency(0) == 14192 + 13824 + 7536 + 64 + 24600 + 1552 + 9,
        "raw 8192 points with the share: c %d B %d L %d", hth_m_mix_cost(0), hth_m_mix_bound(0),
        hth_m_mix_latency(0));
  hth_m_mix_set(0, 13, 1, 12, 4096, 0, 0, 64, 4, 28888);
  CHECK(!hth_m_mix_eval() && hth_m_mix_reasons() == 0x8, "raw 8192 points with the share at PERIOD 28888: 0x%x",
        hth_m_mix_reasons());
  hth_m_mix_busy(5, 0);
  hth_m_mix_hist(3, 1);
  hth_m_mix_eval();
  CHECK(hth_m_mix_share() == 0, "share on for a histogram of a channel that is not counted");
  hth_m_mix_set(3, 8, 0, 5, 256, 0, 0, 2, 0, 0);
  hth_m_mix_hist(3, 1);
  hth_m_mix_eval();
  CHECK(hth_m_mix_share() == 1 && hth_m_mix_cost(0) == 7312 + 8882 - 32, "share of a counted histogram: c %d",
        hth_m_mix_cost(0));
  hth_m_mix_set(0, 13, 0, 12, 4096, 0, 0, 64, 14, 100000);
  hth_m_mix_set(1, 6, 0, 3, 64, 0, 0, 1, 0, 0);
  CHECK(hth_m_mix_eval() && hth_m_mix_used() == 14 * 8328, "14 frames of 8192 points beside 64: A %d rules 0x%x",
        hth_m_mix_used(), hth_m_mix_reasons());
  hth_m_mix_set(0, 13, 0, 12, 4096, 0, 0, 64, 15, 100000);
  CHECK(!hth_m_mix_eval() && hth_m_mix_reasons() == 0x1, "15 frames of 8192 points beside 64: rules 0x%x",
        hth_m_mix_reasons());

  /* PRE alone is checked on an armed channel: 752 samples do not fit two granules beside a frame */
  hth_m_reg_write(2, 0x10, 0x0228);
  hth_m_reg_write(2, 0x14, 0x00400800);
  hth_m_reg_write(2, 0x1C, 0x00020009);
  hth_m_reg_write(2, 0x24, 65536);
  set_channel(2, 8, 256, 5, 1);
  hth_m_reg_write(2, 0x50, 100);
  CHECK(hth_m_commit(2), "armed 256-point commit refused");
  CHECK(hth_m_resv_write(2, 0x28, 11) && hth_m_resv_write(2, 0x2C, 8192), "write to a disabled channel refused");
  CHECK(hth_m_enable(2), "armed 256-point enable refused, rules 0x%x", hth_m_request_rules());
  CHECK(hth_m_commit_request(2, 8, 256, 5, 1, 769, 0) == 1, "PRE 769 past the partition not refused by the checks");
  CHECK(hth_m_commit_request(2, 8, 256, 5, 1, 752, 0) == 2, "PRE 752 commit not refused by admission");
  CHECK(hth_m_commit_request(2, 8, 256, 5, 1, 700, 0) == 0, "PRE 700 commit refused");

  /* A zoomed channel adds ZOOM_CHAIN_LAT[k] (246 at k = 3) beside ZOOM_PASS_LAT, and an unset
     entry is counted */
  {
    int missing = hth_m_zoom_lat_missing();
    hth_m_mix_clear();
    hth_m_mix_set(0, 12, 0, 10, 2048, 0, 0, 11, 34, 2048);
    hth_m_mix_zoom(0, 1, 3);
    CHECK(hth_m_mix_eval() && hth_m_mix_latency(0) == 5217 + 246, "zoomed at k = 3: L %d, expected %d",
          hth_m_mix_latency(0), 5217 + 246);
    CHECK(hth_m_zoom_lat_missing() == missing, "zoom latency counted as missing");
    hth_m_zoom_chain_lat(3, -1);
    hth_m_mix_zoom(0, 1, 3);
    CHECK(hth_m_zoom_lat_missing() == missing + 1 && hth_m_mix_eval() && hth_m_mix_latency(0) == 5217,
          "unset zoom latency: missing %d, L %d", hth_m_zoom_lat_missing() - missing, hth_m_mix_latency(0));
    hth_m_zoom_chain_lat(3, 246);
  }

  /* HIST_CFG is shadowed and committed, and a busy histogram turns the share on */
  hth_m_reset();
  CHECK(hth_m_reg_read(4, 0x58) == 0x40 && hth_m_reg_read(4, 0x5C) == 1 && hth_m_reg_read(4, 0x98) == 0x40,
        "HIST_CFG %x, HIST_PERIOD %x, committed HIST_CFG %x at reset", hth_m_reg_read(4, 0x58),
        hth_m_reg_read(4, 0x5C), hth_m_reg_read(4, 0x98));
  hth_m_reg_write(4, 0x10, 0x4000);
  hth_m_reg_write(4, 0x14, 0x10000000);
  hth_m_reg_write(4, 0x1C, 0x00020011);
  set_channel(4, 13 | 1 << 4, 4096, 12, 0);
  CHECK(hth_m_commit(4), "raw 8192-point commit refused");
  CHECK(hth_m_resv_write(4, 0x28, 4) && hth_m_resv_write(4, 0x2C, 26433), "write to a disabled channel refused");
  CHECK(hth_m_enable(4) && hth_m_adm_share() == 0 && hth_m_adm_used() == 4 * 12984,
        "raw 8192-point enable: refusal %d share %d A %d", hth_m_refusal(4), hth_m_adm_share(), hth_m_adm_used());
  hth_m_hist_busy(6, 1);
  CHECK(hth_m_adm_share() == 1 && hth_m_adm_used() == 4 * 13824 && hth_m_adm_latency(4) > 2 * 26433 + 4000,
        "busy histogram of another channel: share %d A %d L %d", hth_m_adm_share(), hth_m_adm_used(),
        hth_m_adm_latency(4));
  hth_m_hist_busy(6, 0);
  CHECK(hth_m_adm_share() == 0 && hth_m_reg_read(4, 0x80 + 0x18) == 0x40, "share %d after the busy bit cleared",
        hth_m_adm_share());
}

/* Multitone SQNR of the model, in dB */
static int read_hex(const char *path, uint32_t *words, int count) {
  FILE *file = fopen(path, "r");
  char line[256];
  int n = 0;
  if (!file) return -1;
  while (fgets(line, sizeof(line), file)) {
    char *end;
    unsigned long value;
    if (line[0] == '/' || line[0] == '#' || line[0] == '\n') continue;
    value = strtoul(line, &end, 16);
    if (end == line || n >= count) break;
    words[n++] = (uint32_t)value;
  }
  fclose(file);
  return n == count ? 0 : -1;
}

double hth_mt_sqnr(const char *cases) {
  static uint32_t samples[SQNR_POINTS];
  static uint32_t half[SQNR_POINTS / 2];
  char path[1024];
  double signal = 0.0;
  double noise = 0.0;
  double scale;
  int n, k;

  snprintf(path, sizeof(path), "%s/multitone_4096_iq.hex", cases);
  if (read_hex(path, samples, SQNR_POINTS)) {
    printf("  error: cannot read %s\n", path);
    fflush(stdout);
    return -1.0;
  }
  snprintf(path, sizeof(path), "%s/multitone_4096_win.hex", cases);
  if (read_hex(path, half, SQNR_POINTS / 2)) {
    printf("  error: cannot read %s\n", path);
    fflush(stdout);
    return -1.0;
  }

  /* Run a raw frame and the plain DFT of the same products */
  hth_m_reset();
  for (k = 0; k < SQNR_POINTS / 2; k++) hth_m_table_write(0, k, (int)half[k]);
  set_channel(0, 12 | 1 << 4, SQNR_POINTS, 12, 0);
  if (!hth_m_commit(0)) return -1.0;
  for (n = 0; n < SQNR_POINTS; n++) {
    int w = (int)half[n < SQNR_POINTS / 2 ? n : SQNR_POINTS - 1 - n];
    hth_m_frame_sample(0, n, (int)samples[n]);
    in_re[n] = (int16_t)(samples[n] >> 16) * w;
    in_im[n] = (int16_t)(samples[n] & 0xFFFF) * w;
  }
  hth_m_frame_run(0, 0, 0, 0);
  plain_dft(12, 0);

  scale = ldexp(1.0, hth_m_frame_bexp(0));
  for (k = 0; k < SQNR_POINTS; k++) {
    double dr = hth_m_frame_bin_re(0, k) * scale - ref_re[k];
    double di = hth_m_frame_bin_im(0, k) * scale - ref_im[k];
    signal += ref_re[k] * ref_re[k] + ref_im[k] * ref_im[k];
    noise += dr * dr + di * di;
  }
  if (noise == 0.0) return 1000.0;
  return 10.0 * log10(signal / noise);
}

/* Groups */
typedef struct {
  const char *name;
  void (*run)(void);
} group_t;

static const group_t groups[] = {
    {"twiddle table", test_twiddles},
    {"LOGT and log value", test_log},
    {"DC input", test_dc},
    {"on-bin tones", test_tone},
    {"random frames against the plain DFT", test_random},
    {"full-scale square waves", test_overflow},
    {"trace records in every mode", test_trace},
    {"mask and trigger", test_trigger},
    {"trace restarts", test_restarts},
    {"raw records", test_raw},
    {"commit and enable checks", test_checks},
    {"8192-point frames", test_8192},
    {"raw unload tables", test_unload},
    {"admission", test_admission},
};

int hth_mt_count(void) { return (int)(sizeof(groups) / sizeof(groups[0])); }

const char *hth_mt_name(int group) { return (group >= 0 && group < hth_mt_count()) ? groups[group].name : ""; }

int hth_mt_run(int group) {
  if (group < 0 || group >= hth_mt_count()) return 1;
  failures = 0;
  checks = 0;
  groups[group].run();
  printf("  %d checks, %d failed\n", checks, failures);
  fflush(stdout);
  return failures;
}
