/* Zoom arithmetic reference for the arithmetic's unit testbench */

#include <math.h>
#include <stdint.h>

#include "zoom_arith_tables.h"

/* Verilator compiles this file as C++; the DPI imports have C linkage */
#ifdef __cplusplus
extern "C" {
#endif

#define HS_TAPS 11
#define HM_TAPS 19
#define HL_TAPS 59
#define COEF_FRAC 18
#define OSC_AMP 131071
#define OUT_MAX 32767

static int64_t tap_re[HL_TAPS];
static int64_t tap_im[HL_TAPS];
static int64_t result_re;
static int64_t result_im;
static int result_sat;

/* Divide by 2^m and round to nearest, ties to even; count the ties */
static int64_t round_even(int64_t value, int m, int *ties)
{
    int64_t biased = value + ((int64_t)1 << (m - 1));
    int64_t q = biased >> m;
    if ((biased & (((int64_t)1 << m) - 1)) == 0) {
        q &= ~(int64_t)1;
        (*ties)++;
    }
    return q;
}

static int64_t round_up(int64_t value, int m)
{
    return (value + ((int64_t)1 << (m - 1))) >> m;
}

/* Table entry from its defining formula */
static int64_t table_value(int index, int sine)
{
    double angle = (2.0 * index + 1.0) * M_PI / 4096.0;
    double scaled = 524284.0 * (sine ? sin(angle) : cos(angle));
    return (int64_t)floor(scaled + 0.5);
}

/* 1 when the package's table entry and coefficients match the formulas and the header */
int zoom_ref_table_check(int index, int cos_entry, int sin_entry)
{
    return table_value(index, 0) == cos_entry && table_value(index, 1) == sin_entry
        && zoom_osc_cos[index] == cos_entry && zoom_osc_sin[index] == sin_entry;
}

int zoom_ref_coef(int filter, int tap)
{
    if (filter == 0) return (int)zoom_hs[tap];
    if (filter == 1) return (int)zoom_hm[tap];
    return (int)zoom_hl[tap];
}

int zoom_ref_taps(int filter)
{
    return filter == 0 ? HS_TAPS : filter == 1 ? HM_TAPS : HL_TAPS;
}

/* Oscillator: cosine and sine of an unsigned 32-bit phase */
static void osc(uint32_t phase, int64_t *c, int64_t *s)
{
    int quadrant = (int)(phase >> 30);
    int index = (int)((phase >> 20) & 1023);
    int64_t fine = (phase >> 6) & 16383;
    int64_t d = 2 * fine + 1 - 16384;
    int64_t t = (d * 25736) >> 12;
    int64_t ct = table_value(index, 0);
    int64_t st = table_value(index, 1);
    int64_t s1 = round_up(st * ((int64_t)1 << 27) + t * ct, 29);
    int64_t c1 = round_up(ct * ((int64_t)1 << 27) - t * st, 29);
    switch (quadrant) {
    case 0: *c = c1; *s = s1; break;
    case 1: *c = -s1; *s = c1; break;
    case 2: *c = -c1; *s = -s1; break;
    default: *c = s1; *s = -c1; break;
    }
}

int zoom_ref_osc(int phase)
{
    int64_t c, s;
    osc((uint32_t)phase, &c, &s);
    result_re = c;
    result_im = s;
    return 0;
}

/* Mixer: x * (cos - j sin), rounded to a line sample; returns the number of ties */
int zoom_ref_mix(int phase, int i, int q)
{
    int64_t c, s;
    int ties = 0;
    osc((uint32_t)phase, &c, &s);
    result_re = round_even((int64_t)i * c + (int64_t)q * s, 15, &ties);
    result_im = round_even((int64_t)q * c - (int64_t)i * s, 15, &ties);
    return ties;
}

void zoom_ref_tap_put(int entry, int re, int im)
{
    tap_re[entry] = re;
    tap_im[entry] = im;
}

/* One halfband output from taps 0 .. L-1, oldest first; returns the number of ties */
int zoom_ref_fir(int filter)
{
    const long long *coef = filter == 0 ? zoom_hs : filter == 1 ? zoom_hm : zoom_hl;
    int taps = zoom_ref_taps(filter);
    int64_t sum_re = 0, sum_im = 0;
    int ties = 0;
    for (int n = 0; n < taps; n++) {
        sum_re += coef[n] * tap_re[n];
        sum_im += coef[n] * tap_im[n];
    }
    result_re = round_even(sum_re, COEF_FRAC, &ties);
    result_im = round_even(sum_im, COEF_FRAC, &ties);
    return ties;
}

static int64_t clip(int64_t value, int *sat)
{
    if (value > OUT_MAX) { *sat = 1; return OUT_MAX; }
    if (value < -OUT_MAX - 1) { *sat = 1; return -OUT_MAX - 1; }
    return value;
}

/* Output shift, rounding and saturation; returns the number of ties */
int zoom_ref_gain(int re, int im, int gain)
{
    int ties = 0;
    result_sat = 0;
    result_re = clip(round_even((int64_t)re * (1 << gain), 2, &ties), &result_sat);
    result_im = clip(round_even((int64_t)im * (1 << gain), 2, &ties), &result_sat);
    return ties;
}

int zoom_ref_re(void) { return (int)result_re; }
int zoom_ref_im(void) { return (int)result_im; }
int zoom_ref_sat(void) { return result_sat; }

#ifdef __cplusplus
}
#endif
