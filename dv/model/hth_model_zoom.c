/* Heath-RTSA zoom unit model */

#include "hth_model_zoom.h"

#include <math.h>
#include <stdint.h>
#include <string.h>

#define ZOOM_CHANNELS 8
#define ZOOM_STAGES 8
#define TAPS_MAX 59
#define OSC_STEPS 1024
#define LINE_SCALE 2
#define OUT_MAX 32767
#define OUT_MIN (-32768)

enum { FILTER_S, FILTER_M, FILTER_L, FILTERS };

static const int filter_taps[FILTERS] = {11, 19, 59};
static const int32_t filter_even[FILTERS][15] = {
    {1738, -13378, 77176},
    {173, -1383, 5934, -19413, 80225},
    {9, -32, 83, -183, 360, -650, 1103, -1780, 2765, -4184, 6252, -9411, 14803, -26644, 83046}};

typedef struct {
  const int32_t *h;
  int taps;
  int64_t line[TAPS_MAX][2];
  long long received;
} stage_t;

typedef struct {
  int en, log2d, gain;
  uint32_t freq;
  uint32_t phase;
  stage_t stage[ZOOM_STAGES];
  uint32_t out;
  int sat;
} zoom_chan_t;

static zoom_chan_t zoom[ZOOM_CHANNELS];
static int32_t coef[FILTERS][TAPS_MAX];
static int32_t osc_c[OSC_STEPS];
static int32_t osc_s[OSC_STEPS];
static int tables_ready;

static zoom_chan_t *zoom_at(int ch) { return (ch >= 0 && ch < ZOOM_CHANNELS) ? &zoom[ch] : 0; }

/* Divide by 2^m, nearest with ties to even */
static int64_t round_even(int64_t v, int m) {
  int64_t biased = v + ((int64_t)1 << (m - 1));
  int64_t q = biased >> m;
  if ((biased & (((int64_t)1 << m) - 1)) == 0) q &= ~(int64_t)1;
  return q;
}

/* Divide by 2^m, nearest with halves upwards */
static int64_t round_up(int64_t v, int m) { return (v + ((int64_t)1 << (m - 1))) >> m; }

static void build_tables(void) {
  int f, p, i;
  if (tables_ready) return;

  /* Expand the even taps into symmetric filters with a centre of one half */
  for (f = 0; f < FILTERS; f++) {
    int taps = filter_taps[f];
    memset(coef[f], 0, sizeof(coef[f]));
    for (p = 0; p <= (taps - 3) / 4; p++) {
      coef[f][2 * p] = filter_even[f][p];
      coef[f][taps - 1 - 2 * p] = filter_even[f][p];
    }
    coef[f][(taps - 1) / 2] = 131072;
  }

  /* Quarter-wave table at the centre of each step */
  for (i = 0; i < OSC_STEPS; i++) {
    double angle = (2.0 * i + 1.0) * M_PI / 4096.0;
    osc_c[i] = (int32_t)floor(524284.0 * cos(angle) + 0.5);
    osc_s[i] = (int32_t)floor(524284.0 * sin(angle) + 0.5);
  }
  tables_ready = 1;
}

static void oscillator(uint32_t phase, int64_t *cos_out, int64_t *sin_out) {
  int q = (int)(phase >> 30);
  int i = (int)((phase >> 20) & 0x3FF);
  int64_t u = (phase >> 6) & 0x3FFF;
  int64_t d = 2 * u + 1 - 16384;
  int64_t t = (d * 25736) >> 12;
  int64_t c = osc_c[i];
  int64_t s = osc_s[i];
  int64_t s1 = round_up(s * ((int64_t)1 << 27) + t * c, 29);
  int64_t c1 = round_up(c * ((int64_t)1 << 27) - t * s, 29);
  switch (q) {
    case 0:
      *cos_out = c1;
      *sin_out = s1;
      break;
    case 1:
      *cos_out = -s1;
      *sin_out = c1;
      break;
    case 2:
      *cos_out = -c1;
      *sin_out = -s1;
      break;
    default:
      *cos_out = s1;
      *sin_out = -c1;
      break;
  }
}

int hth_mz_osc_re(unsigned phase) {
  int64_t c, s;
  build_tables();
  oscillator((uint32_t)phase, &c, &s);
  return (int)c;
}

int hth_mz_osc_im(unsigned phase) {
  int64_t c, s;
  build_tables();
  oscillator((uint32_t)phase, &c, &s);
  return (int)s;
}

void hth_mz_reset(void) {
  build_tables();
  memset(zoom, 0, sizeof(zoom));
}

void hth_mz_restart(int ch, int zoom_cfg, int freq) {
  zoom_chan_t *z = zoom_at(ch);
  int j;
  if (!z) return;
  build_tables();
  memset(z, 0, sizeof(*z));
  z->en = zoom_cfg & 1;
  z->log2d = (zoom_cfg >> 4) & 0xF;
  z->gain = (zoom_cfg >> 8) & 7;
  z->freq = (uint32_t)freq;

  /* Stage j uses H_L last, H_M next to last and H_S before them */
  for (j = 1; j <= z->log2d && j <= ZOOM_STAGES; j++) {
    int f = j == z->log2d ? FILTER_L : j == z->log2d - 1 ? FILTER_M : FILTER_S;
    z->stage[j - 1].h = coef[f];
    z->stage[j - 1].taps = filter_taps[f];
  }
}

/* Take one line sample into a stage; 1 when it completes an output */
static int stage_push(stage_t *st, int64_t *v) {
  int n, part;
  int64_t sum[2] = {0, 0};
  memmove(st->line[0], st->line[1], sizeof(st->line[0]) * (size_t)(st->taps - 1));
  st->line[st->taps - 1][0] = v[0];
  st->line[st->taps - 1][1] = v[1];
  st->received++;
  if (st->received < st->taps || (st->received - st->taps) % 2 != 0) return 0;
  for (n = 0; n < st->taps; n++)
    for (part = 0; part < 2; part++) sum[part] += (int64_t)st->h[n] * st->line[n][part];
  v[0] = round_even(sum[0], 18);
  v[1] = round_even(sum[1], 18);
  return 1;
}

static int32_t saturate(int64_t v, int *clipped) {
  if (v > OUT_MAX) {
    *clipped = 1;
    return OUT_MAX;
  }
  if (v < OUT_MIN) {
    *clipped = 1;
    return OUT_MIN;
  }
  return (int32_t)v;
}

int hth_mz_push(int ch, int tdata) {
  zoom_chan_t *z = zoom_at(ch);
  int64_t in_i, in_q, c, s, v[2];
  int32_t out_i, out_q;
  int clipped = 0;
  int j;
  if (!z) return 0;

  /* Pass the sample of a channel with zoom off unchanged */
  if (!z->en) {
    z->out = (uint32_t)tdata;
    z->sat = 0;
    return 1;
  }

  /* Mix with the oscillator at this sample's phase */
  in_i = (int16_t)((uint32_t)tdata >> 16);
  in_q = (int16_t)((uint32_t)tdata & 0xFFFF);
  oscillator(z->phase, &c, &s);
  z->phase += z->freq;
  v[0] = round_even(in_i * c + in_q * s, 15);
  v[1] = round_even(in_q * c - in_i * s, 15);

  /* Halfband stages, each passing on every second output */
  for (j = 0; j < z->log2d; j++)
    if (!stage_push(&z->stage[j], v)) return 0;

  /* Output shift, rounding and saturation */
  out_i = saturate(round_even(v[0] * ((int64_t)1 << z->gain), LINE_SCALE), &clipped);
  out_q = saturate(round_even(v[1] * ((int64_t)1 << z->gain), LINE_SCALE), &clipped);
  z->out = ((uint32_t)(uint16_t)out_i << 16) | (uint16_t)out_q;
  z->sat = clipped;
  return 1;
}

int hth_mz_out(int ch) {
  zoom_chan_t *z = zoom_at(ch);
  return z ? (int)z->out : 0;
}

int hth_mz_out_sat(int ch) {
  zoom_chan_t *z = zoom_at(ch);
  return z ? z->sat : 0;
}

int hth_mz_fill(int zoom_cfg) {
  int log2d = (zoom_cfg >> 4) & 0xF;
  int fill = 1;
  int j;
  if (!(zoom_cfg & 1)) return 1;
  for (j = 1; j <= log2d; j++) {
    int f = j == log2d ? FILTER_L : j == log2d - 1 ? FILTER_M : FILTER_S;
    fill += (filter_taps[f] - 1) << (j - 1);
  }
  return fill;
}
