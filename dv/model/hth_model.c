/* Heath-RTSA reference model */

#include "hth_model.h"

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define NMAX 8192
#define LOG2NMAX 13
#define LOG2PMAX 12
#define SMAX 7
#define CHANNELS 8
#define TABLES 4
#define TABLE_SIZE 2048
#define MASK_POINTS 8192
#define HDR_BYTES 64
#define REC_MAX (HDR_BYTES + 8 * NMAX)
#define PEAKS 8
#define BIN_MAX 131071

#define PI 3.14159265358979323846

/* Register offsets */
#define R_FS_PART 0x10
#define R_TR_PART 0x14
#define R_RING_BASE 0x18
#define R_RING_CFG 0x1C
#define R_CAP_BASE 0x20
#define R_CAP_SIZE 0x24
#define R_RESERVE 0x28
#define R_PERIOD 0x2C
#define R_QUANTUM 0x30
#define R_FFT_CFG 0x40
#define R_HOP 0x44
#define R_DET_CFG 0x48
#define R_TRIG_CFG 0x4C
#define R_PRE 0x50
#define R_POST 0x54
#define R_HIST_CFG 0x58
#define R_HIST_PERIOD 0x5C
#define R_ZOOM_CFG 0x60
#define R_ZOOM_FREQ 0x64
#define R_ZOOM_COMMITTED 0xA8
#define R_COMMITTED 0x80
#define R_CONS_IDX 0xE4

#define SHADOW_REGS 10
#define STATIC_REGS 9

enum { KIND_TRACE = 1, KIND_RAW = 2, KIND_CAPTURE = 3 };

/* Admission limits */
#define ADM_WINDOW 65536
#define ADM_LIMIT 117964
#define ADM_BEAT_LIMIT 58982
#define ADM_LATENCY_SLACK 4000
#define ADM_QUEUE_PERIODS 63
#define TRIG_LAT 64
#define ZOOM_PASS_LAT 9
#define CAP_INTERVAL 32
#define ADM_VERDICTS 16
#define RAW_QUEUE_BEATS 2048
#define TRACE_BEATS_MAX 516
#define LATE_MAX 32
#define CAP_MAX (0x7FFF + 0xFFFF)

enum {
  FLAG_DISCONT = 1 << 0,
  FLAG_HIT = 1 << 1,
  FLAG_RESTART = 1 << 2,
  FLAG_FIRED = 1 << 3,
  FLAG_TRUNCATED = 1 << 4,
  FLAG_ZOOM_CUT = 1 << 7
};

enum { MODE_CLEAR, MODE_EXP, MODE_BLOCK, MODE_MAX, MODE_MIN };

static const uint32_t shadow_mask[SHADOW_REGS] = {0x003F031Fu, 0x00003FFFu, 0x0000F73Fu,
                                                   0x00000001u, 0x00007FFFu, 0x0000FFFFu,
                                                   0xFFFF0FF1u, 0x0000FFFFu, 0x000007F1u,
                                                   0xFFFFFFFFu};
static const uint32_t shadow_reset[SHADOW_REGS] = {0x6u, 64u, 0x3u, 0u, 0u, 0u, 0x40u, 1u, 0u, 0u};
static const uint32_t static_mask[STATIC_REGS] = {0x00007F3Fu, 0x3FFF1FFFu, 0xFFFFFFFFu,
                                                   0xFFFF001Fu, 0xFFFFFFFFu, 0xFFFFFFFFu,
                                                   0x000007FFu, 0x000FFFFFu, 0x0000FFFFu};

/* The old sets of a channel still counted beside its new one, as one envelope */
typedef struct {
  int log2n, raw, log2p, hop, arm, pre;
  int log2n_min;
  int zoom_lat;
} adm_env_t;

/* Decoded configuration */
typedef struct {
  int log2n, raw, win_table, win_base;
  int hop;
  int log2p, detector, mode, avg_shift;
  int arm, pre, post;
  int zoom_set;
} cfg_t;

typedef struct {
  uint32_t stat[STATIC_REGS];
  uint32_t cons_idx;
  uint32_t shadow[SHADOW_REGS];
  uint32_t committed[SHADOW_REGS];
  uint32_t staged[SHADOW_REGS];
  int pending;
  int enabled, draining;

  /* admission: the set in force once accepted commits land, and queued decisions */
  uint32_t adm_set[SHADOW_REGS];
  uint32_t adm_prior[SHADOW_REGS];
  int prior_valid;

  /* sets in flight: the old set counted beside the new one until a new frame is dispatched */
  adm_env_t adm_old;
  int old_valid;
  adm_env_t prior_old;
  int prior_old_valid;
  int verdicts[ADM_VERDICTS];
  int verdict_count;
  int refusal;
  int fired;
  int late_seq[LATE_MAX];
  int late_count;

  /* set of the frames still draining after a disable took a pending commit */
  uint32_t drain_set[SHADOW_REGS];
  int drain_frames;
  int restart_pending;
  uint32_t block_count;
  int carried_flags;

  /* zoom restarts since the reset, and the cut of the next capture */
  uint32_t zoom_count;
  uint32_t fire_count;
  int cut_flag;
  uint32_t cut_offset;
  int32_t trace[NMAX];
  int32_t sample[NMAX];

  /* last frame */
  int bexp;
  int32_t bin[NMAX][2];
  uint16_t logv[NMAX];
  uint16_t live[NMAX];
  uint16_t point[NMAX];
  int hit, fire;
  uint8_t rec[REC_MAX];
  int rec_len;

  /* capture of the last firing frame */
  uint32_t fire_set[SHADOW_REGS];
  int fire_seq;
  long long fire_stamp;
  uint32_t cap_sample[CAP_MAX];
  uint8_t cap_rec[HDR_BYTES + 4 * CAP_MAX];
  int cap_len;
} chan_t;

/* FFT state */
static int32_t fft_in[NMAX][2];
static int32_t fft_stage[SMAX + 1][NMAX][2];
static int32_t fft_out[NMAX][2];
static int fft_sh[SMAX + 1];
static int fft_bound[SMAX + 1];
static int fft_peak[SMAX + 1];
static int fft_s;
static int fft_e;

/* Constant tables */
static int tables_ready;
static int32_t tw_re[NMAX];
static int32_t tw_im[NMAX];
static int32_t logt[1024];

/* Block state */
static uint16_t win_table[TABLES][TABLE_SIZE];
static uint16_t mask_mem[MASK_POINTS];
static chan_t chan[CHANNELS];
static int hist_busy[CHANNELS];

/* Floor shift, independent of how the compiler shifts negative values */
static int64_t asr(int64_t v, int k) {
  if (v >= 0) return v >> k;
  return -((-(v + 1)) >> k) - 1;
}

static int64_t iabs64(int64_t v) { return v < 0 ? -v : v; }

static int round_half_away(double x) { return (int)(x < 0.0 ? -floor(-x + 0.5) : floor(x + 0.5)); }

static void build_tables(void) {
  int i;
  if (tables_ready) return;

  /* Round the circle, then pull both parts in until the magnitude is at most 1 */
  for (i = 0; i < NMAX; i++) {
    double angle = 2.0 * PI * (double)i / (double)NMAX;
    int64_t re = round_half_away(65536.0 * cos(angle));
    int64_t im = round_half_away(-65536.0 * sin(angle));
    while (re * re + im * im > ((int64_t)1 << 32)) {
      re -= (re > 0) - (re < 0);
      im -= (im > 0) - (im < 0);
    }
    tw_re[i] = (int32_t)re;
    tw_im[i] = (int32_t)im;
  }

  for (i = 0; i < 1024; i++) logt[i] = round_half_away(640.0 * log10(1.0 + (double)i / 1024.0));

  tables_ready = 1;
}

/* FFT */

void hth_m_fft_clear(void) { memset(fft_in, 0, sizeof(fft_in)); }

void hth_m_fft_put(int idx, int re, int im) {
  if (idx < 0 || idx >= NMAX) return;
  fft_in[idx][0] = re;
  fft_in[idx][1] = im;
}

static int64_t stage_round(int64_t v, int sh) {
  int64_t biased = v + ((int64_t)1 << (15 + sh));
  int64_t q = asr(biased, 16 + sh);
  int64_t low = biased & (((int64_t)1 << (16 + sh)) - 1);
  /* A tie rounds to the even neighbour */
  return low == 0 ? q & ~(int64_t)1 : q;
}

static int bound_m(int64_t re, int64_t im) {
  int64_t a = iabs64(re);
  int64_t b = iabs64(im);
  int64_t hi = a > b ? a : b;
  int64_t lo = a > b ? b : a;
  return (int)(hi + asr(7 * lo + 15, 4));
}

static int shift_for(int bound, int gain) {
  int sh = 0;
  while ((int64_t)gain * bound > (int64_t)BIN_MAX << sh) sh++;
  return sh;
}

void hth_m_fft_run(int log2n) {
  static int64_t x[NMAX][2];
  static int64_t y[NMAX][2];
  int n_points;
  int s, pos;

  build_tables();
  if (log2n < 1) log2n = 1;
  if (log2n > LOG2NMAX) log2n = LOG2NMAX;
  n_points = 1 << log2n;
  fft_s = (log2n + 1) / 2;

  /* Round the window products to the 18-bit stage-1 input */
  for (pos = 0; pos < n_points; pos++) {
    x[pos][0] = stage_round(fft_in[pos][0], -2);
    x[pos][1] = stage_round(fft_in[pos][1], -2);
    fft_stage[0][pos][0] = (int32_t)x[pos][0];
    fft_stage[0][pos][1] = (int32_t)x[pos][1];
  }

  fft_sh[1] = 3;
  for (s = 1; s <= fft_s; s++) {
    int block = n_points >> (2 * (s - 1));
    int radix = block >= 4 ? 4 : 2;
    int quarter = block / radix;
    int sh = fft_sh[s];
    int b, n, k, q;
    int peak = 0;
    int bound = 0;

    for (b = 0; b < n_points; b += block) {
      for (n = 0; n < quarter; n++) {
        int64_t a[4][2];
        int64_t sum[4][2];
        for (q = 0; q < radix; q++) {
          a[q][0] = x[b + n + q * quarter][0];
          a[q][1] = x[b + n + q * quarter][1];
        }

        /* Form the butterfly sums */
        if (radix == 4) {
          sum[0][0] = a[0][0] + a[1][0] + a[2][0] + a[3][0];
          sum[0][1] = a[0][1] + a[1][1] + a[2][1] + a[3][1];
          /* y1 = a0 - j*a1 - a2 + j*a3 */
          sum[1][0] = a[0][0] + a[1][1] - a[2][0] - a[3][1];
          sum[1][1] = a[0][1] - a[1][0] - a[2][1] + a[3][0];
          sum[2][0] = a[0][0] - a[1][0] + a[2][0] - a[3][0];
          sum[2][1] = a[0][1] - a[1][1] + a[2][1] - a[3][1];
          /* y3 = a0 + j*a1 - a2 - j*a3 */
          sum[3][0] = a[0][0] - a[1][1] - a[2][0] + a[3][1];
          sum[3][1] = a[0][1] + a[1][0] - a[2][1] - a[3][0];
        } else {
          sum[0][0] = a[0][0] + a[1][0];
          sum[0][1] = a[0][1] + a[1][1];
          sum[1][0] = a[0][0] - a[1][0];
          sum[1][1] = a[0][1] - a[1][1];
        }

        /* Rotate and round */
        for (k = 0; k < radix; k++) {
          int index = (radix == 4) ? (n * k * (NMAX / block)) % NMAX : 0;
          int64_t tr = tw_re[index];
          int64_t ti = tw_im[index];
          int64_t re = sum[k][0] * tr - sum[k][1] * ti;
          int64_t im = sum[k][0] * ti + sum[k][1] * tr;
          int out = b + n + k * quarter;
          y[out][0] = stage_round(re, sh);
          y[out][1] = stage_round(im, sh);
        }
      }
    }

    for (pos = 0; pos < n_points; pos++) {
      int m = bound_m(y[pos][0], y[pos][1]);
      int a0 = (int)iabs64(y[pos][0]);
      int a1 = (int)iabs64(y[pos][1]);
      if (m > bound) bound = m;
      if (a0 > peak) peak = a0;
      if (a1 > peak) peak = a1;
      x[pos][0] = y[pos][0];
      x[pos][1] = y[pos][1];
      fft_stage[s][pos][0] = (int32_t)y[pos][0];
      fft_stage[s][pos][1] = (int32_t)y[pos][1];
    }
    fft_bound[s] = bound;
    fft_peak[s] = peak;

    /* Choose the next stage shift */
    if (s < fft_s) {
      int next_block = block >> 2;
      int gain = next_block >= 4 ? 4 : 2;
      fft_sh[s + 1] = shift_for(bound, gain);
    }
  }

  fft_e = -2;
  for (s = 1; s <= fft_s; s++) fft_e += fft_sh[s];

  /* Undo the mixed-radix digit reversal */
  for (pos = 0; pos < n_points; pos++) {
    int freq = 0;
    int weight = 1;
    for (s = 1; s <= fft_s; s++) {
      int block = n_points >> (2 * (s - 1));
      int radix = block >= 4 ? 4 : 2;
      int digit = (pos % block) / (block / radix);
      freq += digit * weight;
      weight *= radix;
    }
    fft_out[freq][0] = (int32_t)x[pos][0];
    fft_out[freq][1] = (int32_t)x[pos][1];
  }
}

int hth_m_fft_re(int k) { return (k >= 0 && k < NMAX) ? fft_out[k][0] : 0; }
int hth_m_fft_im(int k) { return (k >= 0 && k < NMAX) ? fft_out[k][1] : 0; }
int hth_m_fft_bexp(void) { return fft_e; }
int hth_m_fft_shift(int s) { return (s >= 1 && s <= fft_s) ? fft_sh[s] : 0; }
int hth_m_fft_stages(void) { return fft_s; }
int hth_m_fft_stage_bound(int s) { return (s >= 1 && s <= fft_s) ? fft_bound[s] : 0; }
int hth_m_fft_stage_peak(int s) { return (s >= 1 && s <= fft_s) ? fft_peak[s] : 0; }

int hth_m_fft_stage_re(int s, int pos) {
  return (s >= 0 && s <= fft_s && pos >= 0 && pos < NMAX) ? fft_stage[s][pos][0] : 0;
}

int hth_m_fft_stage_im(int s, int pos) {
  return (s >= 0 && s <= fft_s && pos >= 0 && pos < NMAX) ? fft_stage[s][pos][1] : 0;
}

/* Numeric primitives */

int hth_m_twiddle_re(int i) {
  build_tables();
  return tw_re[i & (NMAX - 1)];
}

int hth_m_twiddle_im(int i) {
  build_tables();
  return tw_im[i & (NMAX - 1)];
}

int hth_m_logt(int f) {
  build_tables();
  return logt[f & 1023];
}

int hth_m_log(int re, int im, int bexp) {
  int64_t power = (int64_t)re * re + (int64_t)im * im;
  int e = 0;
  int f;
  int64_t level;

  build_tables();
  if (power == 0) return 0;
  while ((power >> (e + 1)) != 0) e++;
  if (e >= 10)
    f = (int)(power >> (e - 10)) - 1024;
  else
    f = (int)(power << (10 - e)) - 1024;
  level = asr((int64_t)(e + 2 * bexp) * 49321 + 128, 8) + logt[f];
  return (int)(level & 0xFFFF);
}

int hth_m_window(int table, int log2n, int win_base, int n) {
  int n_points = 1 << log2n;
  int mirror = n < n_points - 1 - n ? n : n_points - 1 - n;
  int entry = 32 * win_base + mirror;

  /* Run an 8192-point half-window from its table on into the next one */
  if (n_points == NMAX) {
    table += mirror / TABLE_SIZE;
    entry = 32 * win_base + mirror % TABLE_SIZE;
  }
  if (table < 0 || table >= TABLES || entry < 0 || entry >= TABLE_SIZE) return 0;
  return win_table[table][entry];
}

/* Model state */

static void channel_reset(chan_t *c) {
  memset(c, 0, sizeof(*c));
  memcpy(c->shadow, shadow_reset, sizeof(shadow_reset));
  memcpy(c->committed, shadow_reset, sizeof(shadow_reset));
  memcpy(c->adm_set, shadow_reset, sizeof(shadow_reset));
}

void hth_m_reset(void) {
  int ch;
  build_tables();
  memset(hist_busy, 0, sizeof(hist_busy));
  for (ch = 0; ch < CHANNELS; ch++) channel_reset(&chan[ch]);
}

void hth_m_table_write(int table, int entry, int coef) {
  if (table < 0 || table >= TABLES || entry < 0 || entry >= TABLE_SIZE) return;
  win_table[table][entry] = (uint16_t)coef;
}

void hth_m_mask_write(int point, int value) {
  if (point < 0 || point >= MASK_POINTS) return;
  mask_mem[point] = (uint16_t)value;
}

int hth_m_mask_read(int point) { return (point >= 0 && point < MASK_POINTS) ? mask_mem[point] : 0; }

/* Channel registers */

static chan_t *chan_at(int ch) { return (ch >= 0 && ch < CHANNELS) ? &chan[ch] : 0; }

void hth_m_reg_write(int ch, int offset, int value) {
  chan_t *c = chan_at(ch);
  uint32_t word = (uint32_t)value;
  if (!c) return;
  if (offset >= R_FS_PART && offset <= R_QUANTUM && (offset & 3) == 0) {
    int i = (offset - R_FS_PART) / 4;
    c->stat[i] = word & static_mask[i];
  } else if (offset >= R_FFT_CFG && offset <= R_ZOOM_FREQ && (offset & 3) == 0) {
    int i = (offset - R_FFT_CFG) / 4;
    c->shadow[i] = word & shadow_mask[i];
  } else if (offset == R_CONS_IDX) {
    c->cons_idx = word & 0xFFFFu;
  }
}

int hth_m_reg_read(int ch, int offset) {
  chan_t *c = chan_at(ch);
  if (!c) return 0;
  if (offset >= R_FS_PART && offset <= R_QUANTUM && (offset & 3) == 0)
    return (int)c->stat[(offset - R_FS_PART) / 4];
  if (offset >= R_FFT_CFG && offset <= R_ZOOM_FREQ && (offset & 3) == 0)
    return (int)c->shadow[(offset - R_FFT_CFG) / 4];
  if (offset >= R_COMMITTED && offset <= R_COMMITTED + R_HIST_PERIOD - R_FFT_CFG && (offset & 3) == 0)
    return (int)c->committed[(offset - R_COMMITTED) / 4];
  if (offset == R_ZOOM_COMMITTED || offset == R_ZOOM_COMMITTED + 4)
    return (int)c->committed[(R_ZOOM_CFG - R_FFT_CFG + offset - R_ZOOM_COMMITTED) / 4];
  if (offset == R_CONS_IDX) return (int)c->cons_idx;
  return 0;
}

static void decode(const uint32_t *set, cfg_t *cfg) {
  cfg->log2n = set[0] & 0xF;
  cfg->raw = (set[0] >> 4) & 1;
  cfg->win_table = (set[0] >> 8) & 3;
  cfg->win_base = (set[0] >> 16) & 0x3F;
  cfg->hop = set[1] & 0x3FFF;
  cfg->log2p = set[2] & 0xF;
  cfg->detector = (set[2] >> 4) & 3;
  cfg->mode = (set[2] >> 8) & 7;
  cfg->avg_shift = (set[2] >> 12) & 0xF;
  cfg->arm = set[3] & 1;
  cfg->pre = set[4] & 0x7FFF;
  cfg->post = set[5] & 0xFFFF;
  cfg->zoom_set = (set[8] & 1) | ((set[8] >> 3) & 0x1E) | ((set[8] >> 3) & 0xE0);
}

static int payload_bytes(const cfg_t *cfg) {
  return cfg->raw ? 8 << cfg->log2n : 2 << cfg->log2p;
}

static int set_valid(const uint32_t *set) {
  cfg_t cfg;
  int n_points;
  decode(set, &cfg);
  if (cfg.log2n < 6 || cfg.log2n > LOG2NMAX) return 0;
  n_points = 1 << cfg.log2n;
  if (cfg.hop < n_points / 4 || cfg.hop > n_points) return 0;
  if (cfg.log2p < 3 || cfg.log2p > cfg.log2n || cfg.log2p > LOG2PMAX) return 0;
  if (cfg.detector > 2 || cfg.mode > MODE_MIN) return 0;
  if (cfg.mode == MODE_BLOCK && cfg.avg_shift > 8) return 0;
  if (n_points == NMAX && ((cfg.win_table & 1) != 0 || cfg.win_base != 0)) return 0;
  if (n_points < NMAX && 32 * cfg.win_base + n_points / 2 > TABLE_SIZE) return 0;
  if (cfg.arm && cfg.raw) return 0;
  if (((set[8] >> 4) & 0xF) > 8) return 0;
  return 1;
}

/* Checks of a set against the channel's static fields */
static int set_fits(const chan_t *c, const uint32_t *set) {
  cfg_t cfg;
  int slot_log2 = c->stat[(R_RING_CFG - R_FS_PART) / 4] & 0x1F;
  int tr_size = (c->stat[(R_TR_PART - R_FS_PART) / 4] >> 16) & 0x3FFF;
  uint32_t granules = (c->stat[(R_FS_PART - R_FS_PART) / 4] >> 8) & 0x7F;
  decode(set, &cfg);
  if (slot_log2 > 20) return 0;
  if (HDR_BYTES + payload_bytes(&cfg) > (1 << slot_log2)) return 0;
  if ((1 << cfg.log2p) > tr_size) return 0;

  /* Check that the partition holds a whole frame, armed or not */
  if ((1u << cfg.log2n) > 512u * granules) return 0;

  /* An armed set's capture must fit the capture window, and its PRE the partition */
  if (cfg.arm) {
    uint32_t cap_size = c->stat[(R_CAP_SIZE - R_FS_PART) / 4];
    uint32_t words = ((uint32_t)cfg.pre + (uint32_t)cfg.post + 3) / 4;
    if ((uint64_t)HDR_BYTES + 16u * words > cap_size) return 0;
    if ((1u << cfg.log2n) + (uint32_t)cfg.pre > 512u * granules) return 0;
  }
  return 1;
}

static int zoom_changed(const uint32_t *old_set, const uint32_t *new_set) {
  return old_set[8] != new_set[8] || old_set[9] != new_set[9];
}

static int restart_needed(const uint32_t *old_set, const uint32_t *new_set) {
  cfg_t a, b;
  decode(old_set, &a);
  decode(new_set, &b);
  return a.log2n != b.log2n || a.log2p != b.log2p || a.detector != b.detector || a.mode != b.mode ||
         (b.mode == MODE_BLOCK && a.avg_shift != b.avg_shift) || zoom_changed(old_set, new_set);
}

static void take_set(chan_t *c, const uint32_t *set) {
  if (restart_needed(c->committed, set)) c->restart_pending = 1;
  memcpy(c->committed, set, sizeof(c->committed));
  c->fired = 0;
}

/* Admission */

enum { REFUSED_CFG = 1, REFUSED_ADM = 2 };

enum {
  ADM_OVER_ENGINES = 1 << 0,
  ADM_OVER_BEATS = 1 << 1,
  ADM_SHORT_RESERVE = 1 << 2,
  ADM_OVER_LATENCY = 1 << 3,
  ADM_OVER_QUEUE = 1 << 4,
  ADM_SHORT_PARTITION = 1 << 5
};

typedef struct {
  int counted;
  int log2n, raw, log2p, hop, arm, pre;
  int zoom_en, log2d, zoom_lat;
  int hist, busy;
  int granules;
  int64_t reserve, period, quantum;
  int in_flight;
  adm_env_t old;
} adm_chan_t;

typedef struct {
  int64_t used, beats;
  int64_t cost[CHANNELS], bound[CHANNELS], latency[CHANNELS];
  int64_t gcost[CHANNELS], wait[CHANNELS];
  int reasons;
  int first_channel;
  int share;
} adm_result_t;

static adm_result_t adm_last;
static int adm_request_rules;
static adm_chan_t mix_chan[CHANNELS];
static adm_result_t mix_last;

/*
 * ZOOM_CHAIN_LAT by LOG2D, from the table Chain latency per k of the Zoom section. A test can
 * change an entry with hth_m_zoom_chain_lat, and a zoomed set with no entry (LOG2D above 8 or an
 * entry set to -1) is counted in hth_m_zoom_lat_missing.
 */
static int zoom_chain_lat[9] = {0, 136, 175, 246, 413, 740, 1387, 2674, 5241};
static int zoom_lat_missing;

void hth_m_zoom_chain_lat(int log2d, int cycles) {
  if (log2d >= 0 && log2d <= 8) zoom_chain_lat[log2d] = cycles;
}

int hth_m_zoom_lat_missing(void) { return zoom_lat_missing; }

/* Time Z that a set's samples spend in the zoom unit */
static int zoom_time(int zoom_en, int log2d) {
  if (!zoom_en) return ZOOM_PASS_LAT;
  if (log2d > 8 || zoom_chain_lat[log2d] < 0) {
    zoom_lat_missing++;
    return ZOOM_PASS_LAT;
  }
  return ZOOM_PASS_LAT + zoom_chain_lat[log2d];
}

static void load_set(adm_chan_t *a, const uint32_t *set) {
  cfg_t cfg;
  decode(set, &cfg);
  a->log2n = cfg.log2n;
  a->raw = cfg.raw;
  a->log2p = cfg.log2p;
  a->hop = cfg.hop;
  a->arm = cfg.arm;
  a->pre = cfg.pre;
  a->hist = (int)(set[6] & 1);
  a->zoom_en = (int)(set[8] & 1);
  a->log2d = (int)((set[8] >> 4) & 0xF);
  a->zoom_lat = zoom_time(a->zoom_en, a->log2d);
}

/* The set of a channel as an envelope of one set */
static adm_env_t env_of(const adm_chan_t *a) {
  adm_env_t e;
  e.log2n = a->log2n;
  e.raw = a->raw;
  e.log2p = a->log2p;
  e.hop = a->hop;
  e.arm = a->arm;
  e.pre = a->pre;
  e.log2n_min = a->log2n;
  e.zoom_lat = a->zoom_lat;
  return e;
}

/* Merge a set into an old envelope: the largest sizes, HOP and PRE, RAW or ARM of any */
static adm_env_t env_merge(adm_env_t e, adm_env_t f) {
  if (f.log2n > e.log2n) e.log2n = f.log2n;
  if (f.log2p > e.log2p) e.log2p = f.log2p;
  if (f.hop > e.hop) e.hop = f.hop;
  if (f.pre > e.pre) e.pre = f.pre;
  if (f.log2n_min < e.log2n_min) e.log2n_min = f.log2n_min;
  if (f.zoom_lat > e.zoom_lat) e.zoom_lat = f.zoom_lat;
  e.raw |= f.raw;
  e.arm |= f.arm;
  return e;
}

/* Count an old set beside the channel's set in force */
static void add_old(adm_chan_t *a, adm_env_t old) {
  a->old = a->in_flight ? env_merge(a->old, old) : old;
  a->in_flight = 1;
}

/* Take the admission view of every channel from the model state */
static void gather(adm_chan_t *mix) {
  int ch;
  for (ch = 0; ch < CHANNELS; ch++) {
    const chan_t *c = &chan[ch];
    adm_chan_t *a = &mix[ch];
    load_set(a, c->adm_set);
    a->hist |= (int)(c->committed[6] & 1);
    a->busy = hist_busy[ch];
    a->in_flight = c->old_valid;
    a->old = c->adm_old;
    a->counted = c->enabled || c->draining;
    a->granules = (int)((c->stat[(R_FS_PART - R_FS_PART) / 4] >> 8) & 0x7F);
    a->reserve = c->stat[(R_RESERVE - R_FS_PART) / 4];
    a->period = c->stat[(R_PERIOD - R_FS_PART) / 4];
    a->quantum = c->stat[(R_QUANTUM - R_FS_PART) / 4];
  }
}

static int64_t ceil_div(int64_t num, int64_t den) { return num <= 0 ? 0 : (num + den - 1) / den; }

/* Port-sharing terms of the raw unload: others' cycles per grant and the phase allowance */
static const int64_t share_per_grant[2] = {32, 35};
static const int64_t share_phase[2] = {64, 86};

static int64_t raw_beats(int64_t n_points) { return n_points / 2 + 4; }
static int64_t raw_grants(int64_t n_points) { return n_points / 32 + (n_points + 511) / 512 + 1; }

/* Cycles of the frame's stages after the first, which overlap its unload */
static int64_t later_stages(int log2n) {
  int64_t n_points = (int64_t)1 << log2n;
  return ((log2n + 1) / 2 - 1) * (n_points / 8 + 8);
}

/*
 * Port cycles per beat of the costliest content that a full queue can hold, by smallest N, as
 * a fraction, for 32 and 35 cycles a grant (Unload). dv/units/dma/raw_unload.py prints them.
 */
static const int64_t queue_cost[2][8][2] = {
    {{313, 65}, {265, 68}, {6391, 1775}, {5389, 1597}, {283267, 88787}, {809, 257}, {1609, 513},
     {3209, 1025}},
    {{9196, 1601}, {256, 59}, {3868, 983}, {11446, 3151}, {85958, 25183}, {3443, 1028},
     {6847, 2052}, {2731, 820}}};

static const int64_t *queue_cost_of(int log2m, int64_t per_grant) {
  return queue_cost[per_grant > 32 ? 1 : 0][log2m - (LOG2NMAX - 7)];
}

/* Stage-2 wait that a trace record left in the queue can cause, beside a smallest N of 2^log2m */
static int64_t trace_wait(int log2m, int64_t per_grant, int64_t phase) {
  int64_t b_m = queue_cost_of(log2m, per_grant)[1];
  int64_t per = queue_cost_of(log2m, per_grant)[0];
  int64_t worst = 0;
  int log2n;
  for (log2n = log2m; log2n <= LOG2NMAX; log2n++) {
    int64_t record = ((int64_t)1 << log2n) / 8 + 4;
    int64_t wait;
    if (record > TRACE_BEATS_MAX) record = TRACE_BEATS_MAX;
    wait = (record * per + b_m - 1) / b_m + phase - later_stages(log2n);
    if (wait > worst) worst = wait;
  }
  return worst;
}

/*
 * Unload cycles U of a frame (Unload). A trace frame unloads at a row a cycle. A raw frame's
 * queue drains at the port's shared rate, whose cost per beat follows from the costliest content
 * that a queue can hold beside the smallest N of the mix, and beyond a full queue from its own N.
 */
static int64_t unload_terms(int log2n, int raw, int log2m, int64_t per_grant, int64_t phase) {
  int64_t n_points = (int64_t)1 << log2n;
  int64_t half = n_points / 2, first, rest, b_m, b_n, per_m, per_n, num, den, own;
  if (!raw) return n_points / 8;
  if (log2m > log2n) log2m = log2n;
  first = half < RAW_QUEUE_BEATS ? half : RAW_QUEUE_BEATS;
  rest = half > RAW_QUEUE_BEATS ? half - RAW_QUEUE_BEATS : 0;
  b_m = queue_cost_of(log2m, per_grant)[1];
  b_n = raw_beats(n_points);
  per_m = queue_cost_of(log2m, per_grant)[0];
  per_n = b_n + per_grant * raw_grants(n_points);

  /* Round the sum of the two ratios up once */
  num = per_m * first * b_n + per_n * rest * b_m;
  den = b_m * b_n;
  own = (num + den - 1) / den + phase - later_stages(log2n);
  if (own < half) own = half;
  return own + trace_wait(log2m, per_grant, phase);
}

static int64_t unload_cycles(int log2n, int raw, int log2m, int share) {
  share = share ? 1 : 0;
  return unload_terms(log2n, raw, log2m, share_per_grant[share], share_phase[share]);
}

/* Set v of a counted channel: 0 its set in force, 1 its old set while one is in flight */
static adm_env_t set_of(const adm_chan_t *a, int v) {
  return v == 0 ? env_of(a) : a->old;
}

static int sets_of(const adm_chan_t *a) { return a->counted ? 1 + a->in_flight : 0; }

/*
 * Wait bound V_u of a backlogged unreserved channel u (Scheduling). The sum of S_j runs over the
 * channels that can have heads outside the reserved class, taken here as the unreserved ones:
 * the model assumes that every reserved channel keeps to its PERIOD and was not enabled in a
 * window whose credit waits for the next one.
 */
static int64_t wait_bound(const adm_chan_t *mix, const adm_result_t *r, const int64_t *own,
                          int64_t u_max, int u) {
  int64_t g_max = 0, sum_s = 0, n_u, num, den;
  int64_t eighth = ((int64_t)1 << mix[u].log2n) / 8;
  int64_t q_u = mix[u].quantum < 1 ? 1 : mix[u].quantum;
  int j;
  if (r->used >= 2 * ADM_WINDOW) return -1;

  /* Quanta added before u's deficit is back at 0 */
  n_u = 2 * r->cost[u] / q_u + 2;
  for (j = 0; j < CHANNELS; j++) {
    int64_t q = mix[j].quantum < 1 ? 1 : mix[j].quantum;
    if (!mix[j].counted) continue;
    if (r->gcost[j] > g_max) g_max = r->gcost[j];
    if (mix[j].reserve >= 1 || j == u) continue;
    sum_s += (n_u + 2) * q + r->cost[j] + r->gcost[j];
  }

  /* ceil(X / (2 - A/65536)) = ceil(65536 * X / (131072 - A)) */
  num = ADM_WINDOW * (2 * g_max + 2 * r->used + sum_s);
  den = 2 * ADM_WINDOW - r->used;
  return own[u] + (u_max > eighth ? u_max - eighth : 0) + ceil_div(num, den);
}

/*
 * The rules of Admission in the interface specification, evaluated on a
 * whole mix. Returns 1 when the mix is admitted.
 */
static int adm_eval(const adm_chan_t *mix, adm_result_t *r) {
  int64_t unload[CHANNELS], beats[CHANNELS], own[CHANNELS];
  int64_t n_min = 0, sum_cost = 0, b_max = 0, u_max = 0;
  int i, j, v, log2m = LOG2NMAX, share = 0;

  memset(r, 0, sizeof(*r));
  r->first_channel = -1;

  /* Smallest N of the counted channels, both N of a channel with sets in flight */
  for (j = 0; j < CHANNELS; j++)
    for (v = 0; v < sets_of(&mix[j]); v++)
      if (set_of(&mix[j], v).log2n_min < log2m) log2m = set_of(&mix[j], v).log2n_min;
  n_min = (int64_t)1 << log2m;

  /* The histogram share is on while a counted channel has a histogram or any channel is busy */
  for (j = 0; j < CHANNELS; j++)
    if ((mix[j].counted && mix[j].hist) || mix[j].busy) share = 1;
  r->share = share;

  /* Charged costs, unloads, own waits and record beats, the larger of the old and new sets */
  for (j = 0; j < CHANNELS; j++) {
    if (!mix[j].counted) continue;
    r->cost[j] = unload[j] = beats[j] = own[j] = 0;
    for (v = 0; v < sets_of(&mix[j]); v++) {
      adm_env_t set = set_of(&mix[j], v);
      int64_t n_points = (int64_t)1 << set.log2n;
      int64_t set_stages = (set.log2n + 1) / 2;
      int64_t set_unload = unload_cycles(set.log2n, set.raw, log2m, share);
      int64_t wait = set_unload - n_min / 8;
      int64_t cost = set_stages * (n_points / 8 + 16) + 32 + (wait > 0 ? wait : 0);
      int64_t set_beats = set.raw ? 4 + n_points / 2 : 4 + ((int64_t)1 << set.log2p) / 8;
      if (cost > r->cost[j]) r->cost[j] = cost;
      if (set_unload > unload[j]) unload[j] = set_unload;
      if (set_beats > beats[j]) beats[j] = set_beats;
      if (cost + set_unload - set_stages * n_points / 8 > own[j]) own[j] = cost + set_unload - set_stages * n_points / 8;
    }
    if (beats[j] > b_max) b_max = beats[j];
    if (mix[j].reserve >= 1) {
      r->used += mix[j].reserve * r->cost[j];
      r->beats += mix[j].reserve * beats[j];
      sum_cost += r->cost[j];
    }
  }

  /* Cost with unload wait: the stage-2 wait that the longest unload can add to a frame */
  for (j = 0; j < CHANNELS; j++)
    if (mix[j].counted && unload[j] > u_max) u_max = unload[j];
  for (j = 0; j < CHANNELS; j++) {
    r->gcost[j] = 0;
    for (v = 0; v < sets_of(&mix[j]); v++) {
      adm_env_t set = set_of(&mix[j], v);
      int64_t n_points = (int64_t)1 << set.log2n;
      int64_t wait = unload_cycles(set.log2n, set.raw, log2m, share) - n_min / 8;
      int64_t extra = u_max - n_points / 8;
      int64_t g = ((set.log2n + 1) / 2) * (n_points / 8 + 16) + 32 + (wait > 0 ? wait : 0);
      g += extra > 0 ? extra : 0;
      if (g > r->gcost[j]) r->gcost[j] = g;
    }
  }

  if (r->used > ADM_LIMIT) r->reasons |= ADM_OVER_ENGINES;
  if (r->beats > ADM_BEAT_LIMIT) r->reasons |= ADM_OVER_BEATS;

  /* Wait bound of every unreserved channel, no reason to refuse */
  for (j = 0; j < CHANNELS; j++)
    if (mix[j].counted && mix[j].reserve < 1) r->wait[j] = wait_bound(mix, r, own, u_max, j);

  /* Each reserved channel */
  for (i = 0; i < CHANNELS; i++) {
    const adm_chan_t *a = &mix[i];
    int64_t other_max = 0, bound, latency, spread, zoom_lat = 0;
    int64_t frame_span = 0, hop_max = 0, hold_extra = 0;
    int reasons = 0;
    if (!a->counted || a->reserve < 1) continue;
    for (v = 0; v < sets_of(a); v++)
      if (set_of(a, v).zoom_lat > zoom_lat) zoom_lat = set_of(a, v).zoom_lat;

    for (j = 0; j < CHANNELS; j++)
      if (j != i && mix[j].counted && r->gcost[j] > other_max) other_max = r->gcost[j];
    spread = ceil_div(a->period * (r->used - a->reserve * r->cost[i]), ADM_WINDOW);
    bound = own[i] + other_max + (sum_cost - r->cost[i]) + spread;
    latency = bound + r->cost[i] + unload[i] + 64 + 3 * (b_max + beats[i]);

    /* While the share is on, a histogram burst can take one grant in 17 of the writes */
    if (share) latency += 16 * ((3 * (b_max + beats[i]) + 255) / 256);
    latency += zoom_lat;
    r->bound[i] = bound;
    r->latency[i] = latency;

    /* Credit is taken at dispatch, so a window's frames can have arrived over 65536 + B cycles */
    if (a->period < 1 || (a->reserve - 1) * a->period < ADM_WINDOW + bound) reasons |= ADM_SHORT_RESERVE;
    if (latency > 2 * a->period + ADM_LATENCY_SLACK) reasons |= ADM_OVER_LATENCY;
    if (bound > ADM_QUEUE_PERIODS * a->period) reasons |= ADM_OVER_QUEUE;

    /* Partition against the samples that arrive while frames wait, the largest terms of the sets */
    for (v = 0; v < sets_of(a); v++) {
      adm_env_t set = set_of(a, v);
      int64_t n_points = (int64_t)1 << set.log2n;
      int64_t set_unload = unload_cycles(set.log2n, set.raw, log2m, share);
      int64_t wait = set_unload - n_min / 8;
      int64_t cost = ((set.log2n + 1) / 2) * (n_points / 8 + 16) + 32 + (wait > 0 ? wait : 0);
      int64_t span = n_points + (set.arm ? set.pre : 0);
      int64_t extra = n_points / 8 + 32;
      if (set.arm) extra += cost + set_unload + TRIG_LAT + CAP_INTERVAL;
      if (span > frame_span) frame_span = span;
      if (set.hop > hop_max) hop_max = set.hop;
      if (extra > hold_extra) hold_extra = extra;
    }
    if ((int64_t)512 * a->granules * a->period < frame_span * a->period + hop_max * (bound + hold_extra))
      reasons |= ADM_SHORT_PARTITION;

    if (reasons != 0 && r->first_channel < 0) r->first_channel = i;
    r->reasons |= reasons;
  }
  return r->reasons == 0;
}

static int adm_state_eval(void) {
  adm_chan_t mix[CHANNELS];
  gather(mix);
  return adm_eval(mix, &adm_last);
}

/* The state with channel ch's last accepted running commit not yet taken */
static void prior_eval(int ch, adm_result_t *r) {
  adm_chan_t mix[CHANNELS];
  gather(mix);
  if (ch >= 0 && ch < CHANNELS && chan[ch].prior_valid) {
    load_set(&mix[ch], chan[ch].adm_prior);
    mix[ch].in_flight = chan[ch].prior_old_valid;
    mix[ch].old = chan[ch].prior_old;
  }
  adm_eval(mix, r);
}

int hth_m_adm_used_prior(int ch) {
  adm_result_t r;
  prior_eval(ch, &r);
  return (int)r.used;
}

int hth_m_adm_beats_prior(int ch) {
  adm_result_t r;
  prior_eval(ch, &r);
  return (int)r.beats;
}

/* Reservation write: checked on an enabled channel, stored as it is otherwise */
int hth_m_resv_write(int ch, int offset, int value) {
  chan_t *c = chan_at(ch);
  adm_chan_t mix[CHANNELS];
  adm_result_t result;
  int i;
  if (!c || offset < R_RESERVE || offset > R_QUANTUM || (offset & 3) != 0) return 0;
  i = (offset - R_FS_PART) / 4;
  c->refusal = 0;

  /* A draining channel's reservation still counts, so it cannot change */
  if (c->draining) {
    c->refusal = REFUSED_CFG;
    return 0;
  }
  if (c->enabled) {
    gather(mix);
    if (offset == R_RESERVE) mix[ch].reserve = (uint32_t)value & static_mask[i];
    if (offset == R_PERIOD) mix[ch].period = (uint32_t)value & static_mask[i];
    adm_request_rules = adm_eval(mix, &result) ? 0 : result.reasons;
    if (adm_request_rules != 0) {
      c->refusal = REFUSED_ADM;
      return 0;
    }
  }
  c->stat[i] = (uint32_t)value & static_mask[i];
  return 1;
}

/*
 * Decide a CTRL.COMMIT write with the shadow words it commits. Returns 0
 * when accepted, REFUSED_CFG or REFUSED_ADM. On an enabled channel the
 * decision is queued for the frame side's hth_m_commit.
 */
int hth_m_commit_request(int ch, int fft_cfg, int hop, int det_cfg, int trig_cfg, int pre, int post) {
  chan_t *c = chan_at(ch);
  uint32_t set[SHADOW_REGS];
  int verdict = 0;
  int i;
  if (!c) return REFUSED_CFG;
  set[0] = (uint32_t)fft_cfg;
  set[1] = (uint32_t)hop;
  set[2] = (uint32_t)det_cfg;
  set[3] = (uint32_t)trig_cfg;
  set[4] = (uint32_t)pre;
  set[5] = (uint32_t)post;
  set[6] = c->shadow[6];
  set[7] = c->shadow[7];
  set[8] = c->shadow[8];
  set[9] = c->shadow[9];
  for (i = 0; i < SHADOW_REGS; i++) set[i] &= shadow_mask[i];

  if (c->draining || !set_valid(set) || (c->enabled && !set_fits(c, set))) {
    verdict = REFUSED_CFG;
  } else if (c->enabled) {
    adm_chan_t mix[CHANNELS];
    adm_chan_t now;
    adm_result_t result;
    int regrid, hist_on;
    gather(mix);
    now = mix[ch];
    load_set(&mix[ch], set);
    hist_on = (set[6] & 1) && !(c->adm_set[6] & 1);
    mix[ch].hist |= (int)(c->committed[6] & 1);

    /* A change of N, HOP or RAW counts the set in force, and any old set, beside the new one */
    regrid = now.log2n != mix[ch].log2n || now.hop != mix[ch].hop || now.raw != mix[ch].raw ||
             now.zoom_en != mix[ch].zoom_en || now.log2d != mix[ch].log2d;
    if (regrid) add_old(&mix[ch], env_of(&now));
    if (regrid || hist_on || now.log2p != mix[ch].log2p || now.arm != mix[ch].arm ||
        now.pre != mix[ch].pre) {
      adm_request_rules = adm_eval(mix, &result) ? 0 : result.reasons;
      if (adm_request_rules != 0) verdict = REFUSED_ADM;
    }
    if (verdict == 0) {
      memcpy(c->adm_prior, c->adm_set, sizeof(c->adm_prior));
      c->prior_valid = 1;
      c->prior_old = c->adm_old;
      c->prior_old_valid = c->old_valid;
      if (regrid) {
        c->adm_old = mix[ch].old;
        c->old_valid = 1;
      }
      memcpy(c->adm_set, set, sizeof(c->adm_set));
    }
  }

  if (c->enabled && c->verdict_count < ADM_VERDICTS) c->verdicts[c->verdict_count++] = verdict;
  c->refusal = verdict;
  return verdict;
}

int hth_m_request_rules(void) { return adm_request_rules; }

void hth_m_adm_dispatched(int ch) {
  chan_t *c = chan_at(ch);
  if (!c) return;
  c->old_valid = 0;
  c->prior_old_valid = 0;
}

int hth_m_adm_old_sets(int ch) {
  chan_t *c = chan_at(ch);
  return c ? c->old_valid : 0;
}

/* The state with every old set dispatched */
static void settled_eval(adm_result_t *r) {
  adm_chan_t mix[CHANNELS];
  int ch;
  gather(mix);
  for (ch = 0; ch < CHANNELS; ch++) mix[ch].in_flight = 0;
  adm_eval(mix, r);
}

int hth_m_adm_used_settled(void) {
  adm_result_t r;
  settled_eval(&r);
  return (int)r.used;
}

int hth_m_adm_beats_settled(void) {
  adm_result_t r;
  settled_eval(&r);
  return (int)r.beats;
}

int hth_m_unload_in(int log2n, int raw, int log2n_min, int share) {
  if (log2n < 6 || log2n > LOG2NMAX || log2n_min < 6) return 0;
  return (int)unload_cycles(log2n, raw, log2n_min, share);
}

int hth_m_unload(int log2n, int raw) { return hth_m_unload_in(log2n, raw, log2n, 0); }

int hth_m_cost_in(int log2n, int raw, int log2n_min, int share) {
  int64_t n_points = (int64_t)1 << log2n;
  int64_t wait;
  if (log2n < 6 || log2n > LOG2NMAX || log2n_min < 6) return 0;
  wait = unload_cycles(log2n, raw, log2n_min, share) - ((int64_t)1 << log2n_min) / 8;
  return (int)(((log2n + 1) / 2) * (n_points / 8 + 16) + 32 + (wait > 0 ? wait : 0));
}

int hth_m_cost(int log2n, int raw, int log2n_min) { return hth_m_cost_in(log2n, raw, log2n_min, 0); }

void hth_m_hist_busy(int ch, int busy) {
  if (ch >= 0 && ch < CHANNELS) hist_busy[ch] = busy ? 1 : 0;
}

int hth_m_adm_share(void) {
  adm_state_eval();
  return adm_last.share;
}

/* Follow the block after it decided a request differently, so later checks stay meaningful */
void hth_m_follow_enable(int ch, int enabled) {
  chan_t *c = chan_at(ch);
  if (!c) return;
  if (enabled && !c->enabled) {
    memcpy(c->adm_set, c->committed, sizeof(c->adm_set));
    c->enabled = 1;
    c->draining = 0;
    c->restart_pending = 1;
    c->verdict_count = 0;
    c->old_valid = 0;
  } else if (!enabled && c->enabled) {
    c->enabled = 0;
    c->draining = 0;
  }
}

int hth_m_refusal(int ch) {
  chan_t *c = chan_at(ch);
  return c ? c->refusal : 0;
}

int hth_m_adm_admitted(void) { return adm_state_eval(); }

int hth_m_adm_used(void) {
  adm_state_eval();
  return (int)adm_last.used;
}

int hth_m_adm_beats(void) {
  adm_state_eval();
  return (int)adm_last.beats;
}

int hth_m_adm_reasons(void) {
  adm_state_eval();
  return adm_last.reasons;
}

int hth_m_adm_cost(int ch) {
  adm_state_eval();
  return (ch >= 0 && ch < CHANNELS) ? (int)adm_last.cost[ch] : 0;
}

int hth_m_adm_bound(int ch) {
  adm_state_eval();
  return (ch >= 0 && ch < CHANNELS) ? (int)adm_last.bound[ch] : 0;
}

int hth_m_adm_latency(int ch) {
  adm_state_eval();
  return (ch >= 0 && ch < CHANNELS) ? (int)adm_last.latency[ch] : 0;
}

int hth_m_adm_gcost(int ch) {
  adm_state_eval();
  return (ch >= 0 && ch < CHANNELS) ? (int)adm_last.gcost[ch] : 0;
}

long long hth_m_adm_wait(int ch) {
  adm_state_eval();
  return (ch >= 0 && ch < CHANNELS) ? (long long)adm_last.wait[ch] : 0;
}

/* A mix outside the model state, for drawing configurations */
void hth_m_mix_clear(void) { memset(mix_chan, 0, sizeof(mix_chan)); }

void hth_m_mix_set(int ch, int log2n, int raw, int log2p, int hop, int arm, int pre, int granules,
                   int reserve, int period) {
  adm_chan_t *a;
  if (ch < 0 || ch >= CHANNELS) return;
  a = &mix_chan[ch];
  a->counted = 1;
  a->zoom_en = 0;
  a->log2d = 0;
  a->zoom_lat = ZOOM_PASS_LAT;
  a->log2n = log2n;
  a->raw = raw;
  a->log2p = log2p;
  a->hop = hop;
  a->arm = arm;
  a->pre = pre;
  a->granules = granules;
  a->reserve = reserve;
  a->period = period;
  a->in_flight = 0;
}

void hth_m_mix_old(int ch, int log2n, int raw, int log2p, int hop) {
  adm_env_t old;
  if (ch < 0 || ch >= CHANNELS) return;
  old.log2n = log2n;
  old.raw = raw;
  old.log2p = log2p;
  old.hop = hop;
  old.arm = 0;
  old.pre = 0;
  old.log2n_min = log2n;
  old.zoom_lat = ZOOM_PASS_LAT;
  add_old(&mix_chan[ch], old);
}

void hth_m_mix_zoom(int ch, int zoom_en, int log2d) {
  if (ch < 0 || ch >= CHANNELS) return;
  mix_chan[ch].zoom_en = zoom_en ? 1 : 0;
  mix_chan[ch].log2d = log2d;
  mix_chan[ch].zoom_lat = zoom_time(mix_chan[ch].zoom_en, log2d);
}

void hth_m_mix_hist(int ch, int on) {
  if (ch >= 0 && ch < CHANNELS) mix_chan[ch].hist = on ? 1 : 0;
}

void hth_m_mix_busy(int ch, int busy) {
  if (ch >= 0 && ch < CHANNELS) mix_chan[ch].busy = busy ? 1 : 0;
}

int hth_m_mix_share(void) { return mix_last.share; }

void hth_m_mix_quantum(int ch, int quantum) {
  if (ch >= 0 && ch < CHANNELS) mix_chan[ch].quantum = quantum;
}

void hth_m_mix_drop(int ch) {
  if (ch >= 0 && ch < CHANNELS) mix_chan[ch].counted = 0;
}

int hth_m_mix_eval(void) { return adm_eval(mix_chan, &mix_last); }
int hth_m_mix_reasons(void) { return mix_last.reasons; }
int hth_m_mix_first(void) { return mix_last.first_channel; }
int hth_m_mix_used(void) { return (int)mix_last.used; }
int hth_m_mix_beats(void) { return (int)mix_last.beats; }
int hth_m_mix_cost(int ch) { return (ch >= 0 && ch < CHANNELS) ? (int)mix_last.cost[ch] : 0; }
int hth_m_mix_bound(int ch) { return (ch >= 0 && ch < CHANNELS) ? (int)mix_last.bound[ch] : 0; }
int hth_m_mix_latency(int ch) { return (ch >= 0 && ch < CHANNELS) ? (int)mix_last.latency[ch] : 0; }
int hth_m_mix_gcost(int ch) { return (ch >= 0 && ch < CHANNELS) ? (int)mix_last.gcost[ch] : 0; }
long long hth_m_mix_wait(int ch) {
  return (ch >= 0 && ch < CHANNELS) ? (long long)mix_last.wait[ch] : 0;
}

/*
 * A running commit is decided when CTRL.COMMIT is written, but the frame
 * side applies it later, at the stream position of the write. A decision
 * made by hth_m_commit_request is queued here and taken by that commit.
 */
static int pop_verdict(chan_t *c) {
  int v = c->verdicts[0];
  memmove(c->verdicts, c->verdicts + 1, sizeof(c->verdicts[0]) * (ADM_VERDICTS - 1));
  c->verdict_count--;
  return v;
}

int hth_m_commit(int ch) {
  chan_t *c = chan_at(ch);
  if (!c || c->draining) return 0;
  if (c->enabled && c->verdict_count > 0 && pop_verdict(c) != 0) return 0;
  if (!set_valid(c->shadow)) return 0;
  if (c->enabled && !set_fits(c, c->shadow)) return 0;
  if (c->enabled) {
    /* A commit taken at the frame start that takes this one has no frame of its own */
    if (c->pending) {
      if (zoom_changed(c->committed, c->staged)) c->zoom_count = (c->zoom_count + 1) & 0xFF;
      take_set(c, c->staged);
    }
    memcpy(c->staged, c->shadow, sizeof(c->staged));
    c->pending = 1;
  } else {
    take_set(c, c->shadow);
    memcpy(c->adm_set, c->committed, sizeof(c->adm_set));
  }
  return 1;
}

int hth_m_commit_pending(int ch) {
  chan_t *c = chan_at(ch);
  return c ? c->pending : 0;
}

static int ranges_overlap(uint32_t a_base, uint32_t a_size, uint32_t b_base, uint32_t b_size) {
  if (a_size == 0 || b_size == 0) return 0;
  return a_base < b_base + b_size && b_base < a_base + a_size;
}

int hth_m_enable(int ch) {
  chan_t *c = chan_at(ch);
  cfg_t cfg;
  uint32_t fs, tr, fs_base, fs_count, tr_base, tr_size;
  uint32_t ring_base, ring_cfg, slot_log2, slot_count;
  int other;

  if (!c) return 0;
  c->refusal = REFUSED_CFG;
  if (c->enabled) {
    c->refusal = 0;
    return 1;
  }
  if (c->draining) return 0;

  /* Check the static fields */
  decode(c->committed, &cfg);
  fs = c->stat[(R_FS_PART - R_FS_PART) / 4];
  tr = c->stat[(R_TR_PART - R_FS_PART) / 4];
  fs_base = fs & 0x3F;
  fs_count = (fs >> 8) & 0x7F;
  tr_base = tr & 0x1FFF;
  tr_size = (tr >> 16) & 0x3FFF;
  ring_base = c->stat[(R_RING_BASE - R_FS_PART) / 4];
  ring_cfg = c->stat[(R_RING_CFG - R_FS_PART) / 4];
  slot_log2 = ring_cfg & 0x1F;
  slot_count = ring_cfg >> 16;

  if (!set_valid(c->committed)) return 0;
  if (fs_count < 1 || fs_base + fs_count > 64 || fs_count * 512 < (1u << cfg.log2n)) return 0;
  if ((tr_base & 7) != 0 || tr_base + tr_size > MASK_POINTS || tr_size < (1u << cfg.log2p)) return 0;
  if ((ring_base & 63) != 0 || (c->stat[(R_CAP_BASE - R_FS_PART) / 4] & 63) != 0) return 0;
  if (slot_log2 < 6 || slot_log2 > 20 || slot_count < 2) return 0;
  if ((ring_base & ((slot_log2 < 12 ? 1u << slot_log2 : 4096u) - 1)) != 0) return 0;
  if ((uint64_t)ring_base + ((uint64_t)slot_count << slot_log2) > ((uint64_t)1 << 32)) return 0;
  if (!set_fits(c, c->committed)) return 0;

  /* Check the partitions of the other active channels */
  for (other = 0; other < CHANNELS; other++) {
    const chan_t *o = &chan[other];
    uint32_t ofs, otr;
    if (other == ch || !(o->enabled || o->draining)) continue;
    ofs = o->stat[0];
    otr = o->stat[1];
    if (ranges_overlap(fs_base, fs_count, ofs & 0x3F, (ofs >> 8) & 0x7F)) return 0;
    if (ranges_overlap(tr_base, tr_size, otr & 0x1FFF, (otr >> 16) & 0x3FFF)) return 0;
  }

  /* Admit the mix with this channel counted */
  {
    adm_chan_t mix[CHANNELS];
    adm_result_t result;
    gather(mix);
    load_set(&mix[ch], c->committed);
    mix[ch].counted = 1;
    adm_request_rules = adm_eval(mix, &result) ? 0 : result.reasons;
    if (adm_request_rules != 0) {
      c->refusal = REFUSED_ADM;
      return 0;
    }
  }

  memcpy(c->adm_set, c->committed, sizeof(c->adm_set));
  c->enabled = 1;
  c->fired = 0;
  c->late_count = 0;
  c->drain_frames = 0;
  c->restart_pending = 1;
  c->zoom_count = (c->zoom_count + 1) & 0xFF;
  c->block_count = 0;
  c->carried_flags = 0;
  c->cons_idx = 0;
  c->verdict_count = 0;
  c->prior_valid = 0;
  c->old_valid = 0;
  c->prior_old_valid = 0;
  c->refusal = 0;
  return 1;
}

void hth_m_disable(int ch) {
  chan_t *c = chan_at(ch);
  if (!c || !c->enabled) return;
  c->enabled = 0;
  c->draining = 1;
  c->verdict_count = 0;
  c->prior_valid = 0;

  /* Queued frames are dropped at the disable, so no old frame is left to dispatch */
  c->old_valid = 0;
  c->prior_old_valid = 0;

  /*
   * A pending commit takes effect at once, as on a disabled channel. Its
   * re-arm point comes after every frame already started, so keep the old
   * set and the trace restart for those frames.
   */
  if (c->pending) {
    int restart = c->restart_pending;
    memcpy(c->drain_set, c->committed, sizeof(c->drain_set));
    c->drain_frames = 1;
    take_set(c, c->staged);
    c->restart_pending = restart;
    c->pending = 0;
  }
}

void hth_m_drained(int ch) {
  chan_t *c = chan_at(ch);
  if (!c) return;
  c->draining = 0;
  c->drain_frames = 0;
}

void hth_m_restart(int ch) {
  chan_t *c = chan_at(ch);
  if (c) c->restart_pending = 1;
}

int hth_m_status(int ch) {
  chan_t *c = chan_at(ch);
  int armed;
  if (!c) return 0;
  armed = c->enabled && (c->committed[3] & 1) && !c->fired;
  return c->enabled | (c->draining << 1) | (c->pending << 2) | (armed << 3) | (c->fired << 4);
}

/* Frames and records */

void hth_m_frame_sample(int ch, int n, int tdata) {
  chan_t *c = chan_at(ch);
  if (c && n >= 0 && n < NMAX) c->sample[n] = tdata;
}

static void put16(uint8_t *p, uint32_t v) {
  p[0] = (uint8_t)v;
  p[1] = (uint8_t)(v >> 8);
}

static void put32(uint8_t *p, uint32_t v) {
  put16(p, v);
  put16(p + 2, v >> 16);
}

static void build_header(uint8_t *h, const chan_t *c, int ch, const cfg_t *cfg, int kind, int seq,
                         long long stamp, int flags) {
  int i;
  memset(h, 0, HDR_BYTES);
  h[0] = (uint8_t)kind;
  h[1] = (uint8_t)ch;
  h[2] = (uint8_t)cfg->log2n;
  h[3] = (uint8_t)(kind == KIND_TRACE ? cfg->log2p : 0);
  put32(h + 4, (uint32_t)seq);
  put32(h + 8, (uint32_t)((unsigned long long)stamp & 0xFFFFFFFFu));
  put32(h + 12, (uint32_t)((unsigned long long)stamp >> 32));
  put16(h + 16, kind == KIND_CAPTURE ? 0u : (uint32_t)(c->bexp & 0xFFFF));
  put16(h + 18, (uint32_t)flags);
  put32(h + 20, kind == KIND_CAPTURE ? 0u : (uint32_t)payload_bytes(cfg));
  h[24] = (uint8_t)cfg->detector;
  h[25] = (uint8_t)cfg->mode;
  h[26] = (uint8_t)cfg->avg_shift;
  h[27] = (uint8_t)cfg->win_table;
  put16(h + 28, (uint32_t)cfg->hop);
  h[30] = (uint8_t)cfg->zoom_set;
  for (i = 0; i < PEAKS; i++) put32(h + 32 + 4 * i, 0x0000FFFFu);
}

/* Pick the eight largest local maxima, lower index first on equal values */
static void write_peaks(chan_t *c, int points) {
  int index[PEAKS];
  int count = 0;
  int j, i;
  for (j = 0; j < points; j++) {
    uint16_t v = c->point[j];
    int left = j == 0 || v > c->point[j - 1];
    int right = j == points - 1 || v > c->point[j + 1];
    if (!(left && right)) continue;
    for (i = count; i > 0 && c->point[index[i - 1]] < v; i--)
      if (i < PEAKS) index[i] = index[i - 1];
    if (i < PEAKS) {
      index[i] = j;
      if (count < PEAKS) count++;
    }
  }
  for (i = 0; i < count; i++) {
    put16(c->rec + 32 + 4 * i, (uint32_t)index[i]);
    put16(c->rec + 34 + 4 * i, c->point[index[i]]);
  }
}

static int detect(const chan_t *c, const cfg_t *cfg, int j) {
  int log2d = cfg->log2n - cfg->log2p;
  int span = 1 << log2d;
  int first = j * span;
  int k;
  uint32_t best = 0;
  uint32_t sum = 0;
  if (cfg->detector == 1) return c->logv[first];

  for (k = first; k < first + span; k++) {
    if (c->logv[k] > best) best = c->logv[k];
    sum += c->logv[k];
  }
  return cfg->detector == 0 ? (int)best : (int)(sum >> log2d);
}

void hth_m_frame_late(int ch, int seq) {
  chan_t *c = chan_at(ch);
  if (c && c->late_count < LATE_MAX) c->late_seq[c->late_count++] = seq;
}

/* Take the mark of a frame decided after a re-arm point */
static int take_late(chan_t *c, int seq) {
  int i;
  for (i = 0; i < c->late_count; i++) {
    if (c->late_seq[i] != seq) continue;
    c->late_seq[i] = c->late_seq[--c->late_count];
    return 1;
  }
  return 0;
}

int hth_m_frame_run(int ch, int seq, long long stamp, int discont) {
  chan_t *c = chan_at(ch);
  cfg_t cfg;
  int n_points, points, tr_base;
  int n, k, j;
  int restart, record, flags, late;
  const uint32_t *set;
  uint32_t block_len = 1;

  if (!c) return 0;
  late = take_late(c, seq) || c->drain_frames;

  /* Take a pending commit at this frame start */
  if (c->pending) {
    if (zoom_changed(c->committed, c->staged)) c->zoom_count = (c->zoom_count + 1) & 0xFF;
    take_set(c, c->staged);
    c->pending = 0;
  }
  set = c->drain_frames ? c->drain_set : c->committed;
  decode(set, &cfg);
  n_points = 1 << cfg.log2n;

  /* Window and transform */
  hth_m_fft_clear();
  for (n = 0; n < n_points; n++) {
    int32_t i_part = (int16_t)((uint32_t)c->sample[n] >> 16);
    int32_t q_part = (int16_t)((uint32_t)c->sample[n] & 0xFFFF);
    int32_t w = hth_m_window(cfg.win_table, cfg.log2n, cfg.win_base, n);
    hth_m_fft_put(n, i_part * w, q_part * w);
  }
  hth_m_fft_run(cfg.log2n);
  c->bexp = fft_e;
  for (k = 0; k < n_points; k++) {
    c->bin[k][0] = fft_out[k][0];
    c->bin[k][1] = fft_out[k][1];
  }
  c->hit = 0;
  c->fire = 0;

  /* Raw bins */
  if (cfg.raw) {
    build_header(c->rec, c, ch, &cfg, KIND_RAW, seq, stamp, discont ? FLAG_DISCONT : 0);
    c->rec[31] = (uint8_t)c->zoom_count;
    for (k = 0; k < n_points; k++) {
      put32(c->rec + HDR_BYTES + 8 * k, (uint32_t)c->bin[k][0]);
      put32(c->rec + HDR_BYTES + 8 * k + 4, (uint32_t)c->bin[k][1]);
    }
    c->rec_len = HDR_BYTES + payload_bytes(&cfg);
    return 1;
  }

  /* Log, detector and mask */
  points = 1 << cfg.log2p;
  tr_base = c->stat[1] & 0x1FFF;
  for (k = 0; k < n_points; k++) c->logv[k] = (uint16_t)hth_m_log(c->bin[k][0], c->bin[k][1], c->bexp);
  for (j = 0; j < points; j++) {
    int v = detect(c, &cfg, j);
    c->live[j] = (uint16_t)v;
    if (cfg.arm && v > mask_mem[(tr_base + j) % MASK_POINTS]) c->hit = 1;
  }
  /*
   * A frame fires only when the trigger was armed and not fired from its
   * start to its decision with no re-arm point between the two.
   */
  if (c->hit && !c->fired && !late) {
    c->fire = 1;
    c->fired = 1;
    memcpy(c->fire_set, set, sizeof(c->fire_set));
    c->fire_count = c->zoom_count;
    c->fire_seq = seq;
    c->fire_stamp = stamp;
  }

  /* Update the trace state */
  restart = c->restart_pending;
  c->restart_pending = 0;
  if (restart) c->block_count = 0;
  if (cfg.mode == MODE_BLOCK) block_len = 1u << cfg.avg_shift;
  record = 1;
  for (j = 0; j < points; j++) {
    int32_t v = c->live[j];
    int32_t live = v << 8;
    int32_t *s = &c->trace[j];
    switch (cfg.mode) {
      case MODE_EXP:
        *s = restart ? live : *s + (int32_t)asr((int64_t)live - *s, cfg.avg_shift);
        break;
      case MODE_BLOCK:
        *s = (c->block_count % block_len == 0) ? v : *s + v;
        break;
      case MODE_MAX:
        *s = (restart || live > *s) ? live : *s;
        break;
      case MODE_MIN:
        *s = (restart || live < *s) ? live : *s;
        break;
      default:
        *s = live;
        break;
    }
    c->point[j] = (uint16_t)(cfg.mode == MODE_BLOCK ? *s >> cfg.avg_shift : *s >> 8);
  }
  if (cfg.mode == MODE_BLOCK) record = (c->block_count % block_len) == block_len - 1;
  c->block_count++;

  /* Carry the flags of frames without a record into the next record */
  flags = c->carried_flags | (discont ? FLAG_DISCONT : 0) | (c->hit ? FLAG_HIT : 0) |
          (restart ? FLAG_RESTART : 0) | (c->fire ? FLAG_FIRED : 0);
  if (!record) {
    c->carried_flags = flags;
    return 0;
  }
  c->carried_flags = 0;

  build_header(c->rec, c, ch, &cfg, KIND_TRACE, seq, stamp, flags);
  c->rec[31] = (uint8_t)c->zoom_count;
  write_peaks(c, points);
  for (j = 0; j < points; j++) put16(c->rec + HDR_BYTES + 2 * j, c->point[j]);
  c->rec_len = HDR_BYTES + payload_bytes(&cfg);
  return 1;
}

int hth_m_rec_len(int ch) {
  chan_t *c = chan_at(ch);
  return c ? c->rec_len : 0;
}

int hth_m_rec_byte(int ch, int i) {
  chan_t *c = chan_at(ch);
  return (c && i >= 0 && i < c->rec_len) ? c->rec[i] : 0;
}

int hth_m_frame_bexp(int ch) {
  chan_t *c = chan_at(ch);
  return c ? c->bexp : 0;
}

int hth_m_frame_bin_re(int ch, int k) {
  chan_t *c = chan_at(ch);
  return (c && k >= 0 && k < NMAX) ? c->bin[k][0] : 0;
}

int hth_m_frame_bin_im(int ch, int k) {
  chan_t *c = chan_at(ch);
  return (c && k >= 0 && k < NMAX) ? c->bin[k][1] : 0;
}

int hth_m_frame_bin_log(int ch, int k) {
  chan_t *c = chan_at(ch);
  return (c && k >= 0 && k < NMAX) ? c->logv[k] : 0;
}

int hth_m_frame_point(int ch, int j) {
  chan_t *c = chan_at(ch);
  return (c && j >= 0 && j < NMAX) ? c->live[j] : 0;
}

int hth_m_frame_trace(int ch, int j) {
  chan_t *c = chan_at(ch);
  return (c && j >= 0 && j < NMAX) ? c->point[j] : 0;
}

int hth_m_frame_hit(int ch) {
  chan_t *c = chan_at(ch);
  return c ? c->hit : 0;
}

int hth_m_frame_fired(int ch) {
  chan_t *c = chan_at(ch);
  return c ? c->fire : 0;
}

/* Captures */

void hth_m_capture_sample(int ch, int i, int tdata) {
  chan_t *c = chan_at(ch);
  if (c && i >= 0 && i < CAP_MAX) c->cap_sample[i] = (uint32_t)tdata;
}

int hth_m_capture_run(int ch, int count, int truncated) {
  chan_t *c = chan_at(ch);
  cfg_t cfg;
  int i;
  if (!c) return 0;
  decode(c->fire_set, &cfg);
  if (count < 0) count = 0;
  if (count > CAP_MAX) count = CAP_MAX;
  build_header(c->cap_rec, c, ch, &cfg, KIND_CAPTURE, c->fire_seq, c->fire_stamp,
               FLAG_FIRED | (truncated ? FLAG_TRUNCATED : 0) | (c->cut_flag ? FLAG_ZOOM_CUT : 0));
  put32(c->cap_rec + 20, (uint32_t)(4 * count));

  /* Replace the trace fields with PRE, POST and HOP, and clear the peaks */
  memset(c->cap_rec + 24, 0, HDR_BYTES - 24);
  put16(c->cap_rec + 24, (uint32_t)cfg.pre);
  put16(c->cap_rec + 26, (uint32_t)cfg.post);
  put16(c->cap_rec + 28, (uint32_t)cfg.hop);
  c->cap_rec[30] = (uint8_t)cfg.zoom_set;
  c->cap_rec[31] = (uint8_t)c->fire_count;
  put32(c->cap_rec + 32, c->cut_offset);
  c->cut_flag = 0;
  c->cut_offset = 0;
  for (i = 0; i < count; i++) put32(c->cap_rec + HDR_BYTES + 4 * i, c->cap_sample[i]);
  c->cap_len = HDR_BYTES + 4 * count;
  return c->cap_len;
}

int hth_m_cap_len(int ch) {
  chan_t *c = chan_at(ch);
  return c ? c->cap_len : 0;
}

int hth_m_cap_byte(int ch, int i) {
  chan_t *c = chan_at(ch);
  return (c && i >= 0 && i < c->cap_len) ? c->cap_rec[i] : 0;
}

int hth_m_capture_pre(int ch) {
  chan_t *c = chan_at(ch);
  return c ? (int)(c->fire_set[4] & 0x7FFF) : 0;
}

int hth_m_capture_post(int ch) {
  chan_t *c = chan_at(ch);
  return c ? (int)(c->fire_set[5] & 0xFFFF) : 0;
}

void hth_m_capture_cut(int ch, int offset) {
  chan_t *c = chan_at(ch);
  if (!c) return;
  c->cut_flag = 1;
  c->cut_offset = (uint32_t)offset;
}

int hth_m_zoom_count(int ch) {
  chan_t *c = chan_at(ch);
  return c ? (int)c->zoom_count : 0;
}

/* Round-robin turn order */

/*
 * The deficits, the eligibility of each head and the cycle of each addition of quanta are not
 * visible at the interfaces between units. The checker therefore keeps sets of states of the
 * round robin (worlds, each deficit a range) that cover every state the dispatches seen so far
 * allow, and at each round-robin offer keeps only the worlds in which the Scheduling rules can
 * pick that channel, narrowed to the deficits for which they do. An offer that no world allows
 * breaks the rules. When there are many worlds, those with the same last channel served are
 * merged into their hull, which keeps the cover and loses only precision.
 */
#define TURN_WORLDS 4096
#define TURN_MERGE 64
#define TURN_WINDOW 10
#define TURN_EMPTY 3
#define TURN_SETTLE 6
#define TURN_ARMED 50000
#define TURN_ADD_MAX (1 << 18)
#define TURN_ADDS_MAX 3
#define TURN_ENGINES 2
#define TURN_FIFO 8
#define TURN_QUEUE 128

/* A set of round-robin states: each deficit within lo to hi, each last charge within its range */
typedef struct {
  int lo[CHANNELS], hi[CHANNELS];
  int clast_lo[CHANNELS], clast_hi[CHANNELS];
  int cprev_lo[CHANNELS], cprev_hi[CHANNELS];
  int last;
} turn_world_t;

typedef struct {
  int en, reserve, quantum, q;
  int new_reserve, new_quantum;
  long long en_since;
  int count, unloads, offered;
  long long armed_at;
  int grant, taken, credit;
  long long credit_at;
  long long ce_since, maybe_at;
  int empty_run, empty_unsure;
  int pending_log2n, pending_raw, pushed_log2n, has_push;
  long long charged_at;
  int charge;
  long long yes_at, no_at, maybe_at_head;
  int head_nmin;
  unsigned char queue_log2n[TURN_QUEUE], queue_raw[TURN_QUEUE];
  int queue_head, queue_n;
  int pred_id, pred_log2n, pred_raw, pred_eng, pred_done;
  long long pred_done_at;
} turn_ch_t;

typedef struct {
  int valid, took, ch, log2n, raw, arm, rr;
  int fifo[TURN_FIFO], fifo_id[TURN_FIFO], fifo_done[TURN_FIFO];
  int fifo_n, rows;
} turn_eng_t;

static turn_world_t *turn_w, *turn_next;
static int turn_n, turn_next_n;
static uint32_t *turn_hash;
static turn_ch_t turn_c[CHANNELS];
static turn_eng_t turn_e[TURN_ENGINES];
static long long turn_t;
static int turn_out_of_reset, turn_following, turn_spent;
static int turn_nmin, turn_nmin_prev;
static long long turn_nmin_at;
static long long turn_first_head, turn_any_head_at;
static int turn_charged[CHANNELS], turn_charge_n[CHANNELS];
static long long turn_judged, turn_passed, turn_ordered;
static int turn_worlds_max, turn_errors, turn_ids;
static long long turn_merges;
static char turn_msg[1024], turn_why[512];

static void turn_stop(const char *why) {
  if (!turn_following) return;
  turn_following = 0;
  snprintf(turn_why, sizeof(turn_why), "cycle %lld: %s", turn_t, why);
}

static uint32_t turn_key(const turn_world_t *w) {
  const unsigned char *b = (const unsigned char *)w;
  uint32_t h = 2166136261u;
  size_t i;
  for (i = 0; i < sizeof(*w); i++) h = (h ^ b[i]) * 16777619u;
  return h;
}

static void turn_hull(turn_world_t *into, const turn_world_t *w);

/* Merge the next set into one world for each last channel served, in place */
static void turn_squeeze(void) {
  turn_world_t merged[CHANNELS + 1];
  int have[CHANNELS + 1] = {0}, i, slot, n = 0;
  for (i = 0; i < turn_next_n; i++) {
    slot = turn_next[i].last + 1;
    if (!have[slot]) merged[slot] = turn_next[i];
    else turn_hull(&merged[slot], &turn_next[i]);
    have[slot] = 1;
  }
  memset(turn_hash, 0, sizeof(uint32_t) * 2 * TURN_WORLDS);
  turn_next_n = 0;
  for (slot = 0; slot <= CHANNELS; slot++) {
    uint32_t at;
    if (!have[slot]) continue;
    turn_next[n] = merged[slot];
    at = turn_key(&merged[slot]) & (2 * TURN_WORLDS - 1);
    while (turn_hash[at]) at = (at + 1) & (2 * TURN_WORLDS - 1);
    turn_hash[at] = (uint32_t)++n;
  }
  turn_next_n = n;
  turn_merges++;
}

/* Add a world to the next set unless it is there already */
static void turn_keep(const turn_world_t *w) {
  uint32_t slot;
  if (turn_next_n >= TURN_WORLDS) turn_squeeze();
  slot = turn_key(w) & (2 * TURN_WORLDS - 1);
  while (turn_hash[slot]) {
    if (!memcmp(&turn_next[turn_hash[slot] - 1], w, sizeof(*w))) return;
    slot = (slot + 1) & (2 * TURN_WORLDS - 1);
  }
  turn_next[turn_next_n] = *w;
  turn_hash[slot] = (uint32_t)++turn_next_n;
}

static void turn_begin(void) {
  turn_next_n = 0;
  memset(turn_hash, 0, sizeof(uint32_t) * 2 * TURN_WORLDS);
}

static void turn_hull(turn_world_t *into, const turn_world_t *w) {
  int ch;
  for (ch = 0; ch < CHANNELS; ch++) {
    if (w->lo[ch] < into->lo[ch]) into->lo[ch] = w->lo[ch];
    if (w->hi[ch] > into->hi[ch]) into->hi[ch] = w->hi[ch];
    if (w->clast_lo[ch] < into->clast_lo[ch]) into->clast_lo[ch] = w->clast_lo[ch];
    if (w->clast_hi[ch] > into->clast_hi[ch]) into->clast_hi[ch] = w->clast_hi[ch];
    if (w->cprev_lo[ch] < into->cprev_lo[ch]) into->cprev_lo[ch] = w->cprev_lo[ch];
    if (w->cprev_hi[ch] > into->cprev_hi[ch]) into->cprev_hi[ch] = w->cprev_hi[ch];
  }
}

static void turn_commit(void) {
  turn_world_t *swap;

  /* Merge the worlds of each last channel served when they grow many */
  if (turn_next_n > TURN_MERGE) turn_squeeze();
  swap = turn_w;
  turn_w = turn_next;
  turn_next = swap;
  turn_n = turn_next_n;

  if (turn_n > turn_worlds_max) turn_worlds_max = turn_n;
}

void hth_m_turn_reset(void) {
  int ch;
  if (!turn_w) {
    turn_w = (turn_world_t *)calloc(TURN_WORLDS, sizeof(turn_world_t));
    turn_next = (turn_world_t *)calloc(TURN_WORLDS, sizeof(turn_world_t));
    turn_hash = (uint32_t *)calloc(2 * TURN_WORLDS, sizeof(uint32_t));
  }
  memset(turn_c, 0, sizeof(turn_c));
  memset(turn_e, 0, sizeof(turn_e));
  for (ch = 0; ch < CHANNELS; ch++) {
    turn_c[ch].q = 1;
    turn_c[ch].armed_at = -1;
    turn_c[ch].ce_since = -1;
    turn_c[ch].maybe_at = -1000000;
    turn_c[ch].charged_at = -1000000;
    turn_c[ch].yes_at = turn_c[ch].no_at = turn_c[ch].maybe_at_head = -1000000;
  }
  memset(&turn_w[0], 0, sizeof(turn_world_t));
  turn_w[0].last = -1;
  turn_merges = 0;
  turn_n = 1;
  turn_t = -1;
  turn_out_of_reset = 0;
  turn_following = 1;
  turn_spent = 0;
  turn_nmin = turn_nmin_prev = -1;
  turn_nmin_at = -1000000;
  turn_first_head = -1;
  turn_any_head_at = -1000000;
  memset(turn_charged, 0, sizeof(turn_charged));
  memset(turn_charge_n, 0, sizeof(turn_charge_n));
  turn_why[0] = 0;
}

/* Reservation fields as the registers drive them, taken at the next step */
void hth_m_turn_resv(int ch, int reserve, int quantum) {
  if (ch < 0 || ch >= CHANNELS) return;
  turn_c[ch].new_reserve = reserve;
  turn_c[ch].new_quantum = quantum;
}

static void turn_set_credit(int ch) {
  turn_ch_t *c = &turn_c[ch];
  int credit = c->grant > c->taken;
  if (credit != c->credit) {
    c->credit = credit;
    c->credit_at = turn_t;
  }
}

/* Class of a channel's head: 0 round robin, 1 reserved, -1 not certain */
static int turn_class(int ch) {
  turn_ch_t *c = &turn_c[ch];
  long long phase = turn_t & (ADM_WINDOW - 1);
  int next_credit = c->en && c->reserve > 0;
  if (turn_t - c->credit_at < TURN_SETTLE) return -1;
  if (phase >= ADM_WINDOW - TURN_SETTLE && next_credit != c->credit) return -1;
  return c->credit ? 1 : 0;
}

static int turn_between(int last, int h, int x) {
  int step;
  if (last < 0) return 0;
  for (step = 1; step < CHANNELS; step++) {
    int ch = (last + step) % CHANNELS;
    if (ch == x) return 0;
    if (ch == h) return 1;
  }
  return 0;
}

static int turn_add_value(int d, int q, int cap, int k) {
  long long amount = (long long)q << k;
  if (amount > TURN_ADD_MAX) amount = TURN_ADD_MAX;
  if (d >= cap) return d;
  return (long long)d + amount > cap ? cap : d + (int)amount;
}

static int turn_k_for(int d, int q) {
  int k;
  for (k = 0; k < 17; k++) {
    long long amount = (long long)q << k;
    if (amount > TURN_ADD_MAX) amount = TURN_ADD_MAX;
    if (d + amount >= 0) return k;
  }
  return 17;
}

/*
 * Range of a channel's deficit after an addition of QUANTUM << k. The addition is cut at QUANTUM
 * plus the last charge and lowers nothing, so it is monotone in the deficit and in the cut, and
 * the ends of the ranges give the ends of the result. A channel whose head may have come or gone
 * since the last pick may have had it, and may have lost a positive deficit after it, and the
 * addition can come before the charge of a frame accepted since then.
 */
static void turn_add_range(const turn_world_t *w, int ch, int k, int *lo, int *hi) {
  turn_ch_t *c = &turn_c[ch];
  long long from = turn_first_head;
  int recipient = c->yes_at >= from && c->no_at < from && c->maybe_at_head < from;
  int never = from < 0 || (c->yes_at < from && c->maybe_at_head < from);
  int may_cut = c->no_at >= from || c->maybe_at_head >= from;
  int low, high;
  *lo = w->lo[ch];
  *hi = w->hi[ch];
  if (never) return;
  low = turn_add_value(w->lo[ch], c->q, c->q + w->clast_lo[ch], k);
  high = turn_add_value(w->hi[ch], c->q, c->q + w->clast_hi[ch], k);
  if (turn_charge_n[ch] == 1) {
    int pre_lo = turn_add_value(w->lo[ch] + turn_charged[ch], c->q, c->q + w->cprev_lo[ch], k) -
                 turn_charged[ch];
    int pre_hi = turn_add_value(w->hi[ch] + turn_charged[ch], c->q, c->q + w->cprev_hi[ch], k) -
                 turn_charged[ch];
    if (pre_lo < low) low = pre_lo;
    if (pre_hi > high) high = pre_hi;
  }
  if (may_cut && low > 0) low = 0;
  if (!recipient) {
    if (w->lo[ch] < low) low = w->lo[ch];
    if (w->hi[ch] > high) high = w->hi[ch];
  }
  *lo = low;
  *hi = high;
}

/* Smallest k that each possible eligible head could have brought to 0, as a mask of k */
static unsigned turn_k_set(const turn_world_t *w, int x) {
  unsigned ks = 0;
  int ch;
  for (ch = 0; ch < CHANNELS; ch++) {
    int q = turn_c[ch].q, top = w->hi[ch] < -1 ? w->hi[ch] : -1, k;
    if (ch != x && (turn_first_head < 0 || (turn_c[ch].yes_at < turn_first_head &&
                                             turn_c[ch].maybe_at_head < turn_first_head)))
      continue;
    if (w->lo[ch] < 0)
      for (k = turn_k_for(top, q); k <= turn_k_for(w->lo[ch], q); k++) ks |= 1u << k;
    if (turn_charge_n[ch] == 1 && w->lo[ch] + turn_charged[ch] < 0) {
      int pre_top = w->hi[ch] + turn_charged[ch] < -1 ? w->hi[ch] + turn_charged[ch] : -1;
      for (k = turn_k_for(pre_top, q); k <= turn_k_for(w->lo[ch] + turn_charged[ch], q); k++)
        ks |= 1u << k;
    }
  }
  return ks;
}

typedef struct {
  int x;
  unsigned ce, held;
} turn_pick_t;

/* Keep the parts of world w in which the rules pick channel x, narrowed to them */
static void turn_pick_in(const turn_world_t *w, const turn_pick_t *p) {
  int x = p->x, h;
  turn_world_t o;

  /* By deficit: x has one of at least 0 and every certainly eligible head before it is short */
  if (w->hi[x] >= 0) {
    int ok = 1;
    o = *w;
    if (o.lo[x] < 0) o.lo[x] = 0;
    for (h = 0; h < CHANNELS; h++) {
      if (h == x || !(p->ce & (1u << h)) || !turn_between(w->last, h, x)) continue;
      if (w->lo[h] >= 0) ok = 0;
      if (o.hi[h] > -1) o.hi[h] = -1;
    }
    if (ok) {
      o.last = x;
      turn_keep(&o);
    }
  }

  /* In debt: every eligible head short, a held head with a deficit, x within one quantum */
  if (w->lo[x] <= -1 && w->hi[x] >= -turn_c[x].q) {
    int ok = 1, held = 0;
    o = *w;
    if (o.lo[x] < -turn_c[x].q) o.lo[x] = -turn_c[x].q;
    if (o.hi[x] > -1) o.hi[x] = -1;
    for (h = 0; h < CHANNELS; h++) {
      unsigned bit = 1u << h;
      if (p->ce & bit) {
        int top = (h != x && turn_between(w->last, h, x)) ? -turn_c[h].q - 1 : -1;
        if (w->lo[h] > top) ok = 0;
        if (o.hi[h] > top) o.hi[h] = top;
      } else if (h != x && (p->held & bit)) {
        if (w->hi[h] >= 0) held = 1;
        if (turn_t - turn_c[h].charged_at <= TURN_WINDOW && w->hi[h] + turn_c[h].charge >= 0) held = 1;
      }
    }
    if (ok && held) {
      o.last = x;
      turn_keep(&o);
    }
  }
}

/* Keep w, after adds more additions, where the rules pick x in it */
static void turn_try(const turn_world_t *w, const turn_pick_t *p, int adds) {
  turn_world_t o;
  unsigned ks;
  int k, ch;
  if (!turn_following) return;
  if (adds == 0) {
    turn_pick_in(w, p);
    return;
  }
  ks = turn_k_set(w, p->x);
  for (k = 0; k <= 17; k++) {
    if (!(ks & (1u << k))) continue;
    o = *w;
    for (ch = 0; ch < CHANNELS; ch++) turn_add_range(w, ch, k, &o.lo[ch], &o.hi[ch]);
    turn_try(&o, p, adds - 1);
  }
}

static void turn_judge(int x) {
  turn_pick_t p;
  int i, adds, ch;
  p.x = x;
  p.ce = 0;
  p.held = 0;
  for (ch = 0; ch < CHANNELS; ch++) {
    turn_ch_t *c = &turn_c[ch];
    if (c->ce_since >= 0 && c->ce_since <= turn_t - TURN_WINDOW) p.ce |= 1u << ch;
    if (c->maybe_at >= turn_t - TURN_WINDOW) p.held |= 1u << ch;
  }
  p.held &= ~p.ce;

  /* Count the picks whose order the rule constrained */
  turn_judged++;
  for (i = 0; i < turn_n; i++) {
    if (turn_w[i].last < 0) break;
  }
  if (i == turn_n) {
    turn_ordered++;
    for (ch = 0; ch < CHANNELS; ch++) {
      if (ch != x && (p.ce & (1u << ch)) && turn_between(turn_w[0].last, ch, x)) {
        turn_passed++;
        break;
      }
    }
  }

  /* Try no addition of quanta and one first, and more only when none of those explains the pick */
  for (adds = 1; adds <= TURN_ADDS_MAX && turn_following; adds++) {
    turn_begin();
    for (i = 0; i < turn_n && turn_following; i++) {
      if (adds == 1) turn_try(&turn_w[i], &p, 0);
      turn_try(&turn_w[i], &p, adds);
    }
    if (turn_next_n > 0) break;
  }
  if (!turn_following) return;
  if (turn_next_n == 0) {
    int n = 0;
    n += snprintf(turn_msg + n, sizeof(turn_msg) - n,
                  "round robin: ch%d offered after ch%d, which no state of the round robin allows;"
                  " certainly eligible",
                  x, turn_w[0].last);
    for (ch = 0; ch < CHANNELS && n < (int)sizeof(turn_msg) - 64; ch++) {
      int lo = 1 << 30, hi = -(1 << 30);
      if (!(p.ce & (1u << ch)) && ch != x) continue;
      for (i = 0; i < turn_n; i++) {
        if (turn_w[i].lo[ch] < lo) lo = turn_w[i].lo[ch];
        if (turn_w[i].hi[ch] > hi) hi = turn_w[i].hi[ch];
      }
      n += snprintf(turn_msg + n, sizeof(turn_msg) - n, " %sch%d deficit %d to %d",
                    ch == x ? "(offered) " : "", ch, lo, hi);
    }
    if (!p.ce) snprintf(turn_msg + n, sizeof(turn_msg) - n, " none");
    turn_errors++;
    turn_stop("a round-robin offer broke the turn order");
    return;
  }
  turn_commit();
  memset(turn_charged, 0, sizeof(turn_charged));
  memset(turn_charge_n, 0, sizeof(turn_charge_n));

  /* An addition before the next pick comes once some head can be eligible, or just before now */
  turn_first_head = turn_any_head_at >= turn_t - 4 ? turn_t - 4 : -1;
}

static void turn_set_charge(turn_world_t *w, int ch, int low, int high) {
  w->cprev_lo[ch] = w->clast_lo[ch];
  w->cprev_hi[ch] = w->clast_hi[ch];
  w->lo[ch] -= high;
  w->hi[ch] -= low;
  w->clast_lo[ch] = low;
  w->clast_hi[ch] = high;
}

/* Apply an event to every world */
static void turn_each(int ch, int kind, int value) {
  int i;
  turn_begin();
  for (i = 0; i < turn_n && turn_following; i++) {
    turn_world_t w = turn_w[i];
    switch (kind) {
      case 0: /* a certain cut of a positive deficit */
        if (w.lo[ch] > 0) w.lo[ch] = 0;
        if (w.hi[ch] > 0) w.hi[ch] = 0;
        break;
      case 1: /* a cut that may or may not have happened */
        if (w.lo[ch] > 0) w.lo[ch] = 0;
        break;
      case 3: /* a disable, after which the last charge may be kept or cleared */
        w.lo[ch] = w.hi[ch] = 0;
        w.clast_lo[ch] = 0;
        w.cprev_lo[ch] = 0;
        break;
      case 4: /* a lowered QUANTUM, cut at any of the largest charged costs the rules have had */
        if (w.lo[ch] > value + 15112) w.lo[ch] = value + 15112;
        if (w.hi[ch] > value + 20233) w.hi[ch] = value + 20233;
        break;
      default: /* a charge within a range */
      {
        int a = value & 0xFFFF, b = value >> 16;
        turn_set_charge(&w, ch, a < b ? a : b, a < b ? b : a);
        break;
      }
    }
    turn_keep(&w);
  }
  if (turn_following) turn_commit();
}

/*
 * Charged cost of a frame as the round robin charges it, the Admission formula. The raw unload
 * changed from N/2 (7,808 at 8192 points) to the port-sharing tables, whose allowance for the
 * place in the port's turn was 32 and 48 cycles at first and is 64 and 86 now, with the histogram
 * share off and on. Neither the share nor the table in force is seen here, so a raw frame is
 * charged the range of all five.
 */
static void turn_charge(int log2n, int raw, int log2n_min, int *low, int *high) {
  static const int64_t per_grant[4] = {32, 35, 32, 35};
  static const int64_t phase[4] = {32, 48, 64, 86};
  int64_t n_points = (int64_t)1 << log2n;
  int64_t first = raw ? (n_points == NMAX ? 7808 : n_points / 2) : n_points / 8;
  int64_t base = ((log2n + 1) / 2) * (n_points / 8 + 16) + 32;
  int rule;
  *low = 1 << 30;
  *high = 0;
  for (rule = 0; rule < 5; rule++) {
    int64_t unload = rule == 0 ? first :
        unload_terms(log2n, raw, log2n_min, per_grant[rule - 1], phase[rule - 1]);
    int64_t wait = unload - ((int64_t)1 << log2n_min) / 8;
    int cost = (int)(base + (wait > 0 ? wait : 0));
    if (cost < *low) *low = cost;
    if (cost > *high) *high = cost;
  }
}

/* Time left before the channel's last dispatched frame ends its unload, -1 when not known */
static int turn_remaining(const turn_ch_t *c) {
  int unload, left, live;
  if (!c->pred_done || turn_t - c->pred_done_at < 2) return -1;
  unload = c->pred_raw ? (1 << c->pred_log2n) / 2 : (1 << c->pred_log2n) / 8;
  left = unload - (int)(turn_t - c->pred_done_at);
  live = turn_e[c->pred_eng].rows * (c->pred_raw ? 4 : 1);
  return left > live ? left : live;
}

int hth_m_turn_step(int rst_n, int en_mask, int queued_mask, int frm_valid, int frm_ch,
                    int frm_log2n, int frm_raw, int v0, int r0, int ch0, int l0, int raw0,
                    int arm0, int fd0, int ud0, int rows0, int v1, int r1, int ch1, int l1,
                    int raw1, int arm1, int fd1, int ud1, int rows1) {
  int valid[TURN_ENGINES] = {v0, v1}, ready[TURN_ENGINES] = {r0, r1};
  int dch[TURN_ENGINES] = {ch0, ch1}, dl[TURN_ENGINES] = {l0, l1};
  int draw[TURN_ENGINES] = {raw0, raw1}, darm[TURN_ENGINES] = {arm0, arm1};
  int fdone[TURN_ENGINES] = {fd0, fd1}, udone[TURN_ENGINES] = {ud0, ud1};
  int rows[TURN_ENGINES] = {rows0, rows1};
  int errors = turn_errors, ch, e, nmin;

  if (!turn_w) hth_m_turn_reset();
  if (!rst_n) {
    if (turn_out_of_reset) hth_m_turn_reset();
    return 0;
  }
  turn_out_of_reset = 1;
  turn_t++;

  /* Start a window: clear the takes and grant every enabled channel its RESERVE */
  if ((turn_t & (ADM_WINDOW - 1)) == 0) {
    turn_spent = 0;
    for (ch = 0; ch < CHANNELS; ch++) {
      turn_c[ch].taken = 0;
      turn_c[ch].grant = turn_c[ch].en ? turn_c[ch].reserve : 0;
      turn_set_credit(ch);
    }
  }

  /* Follow enables and reservation writes */
  for (ch = 0; ch < CHANNELS; ch++) {
    turn_ch_t *c = &turn_c[ch];
    int en = (en_mask >> ch) & 1;
    int q = c->new_quantum == 0 ? 1 : c->new_quantum;
    if (c->new_reserve != c->reserve) {
      if (c->en && c->new_reserve < c->reserve) {
        if (c->new_reserve < c->taken) turn_spent = 1;
        c->grant = c->new_reserve;
      } else if (c->en && !turn_spent) {
        c->grant = c->new_reserve;
      }
      c->reserve = c->new_reserve;
    }
    if (q != c->q) {
      c->quantum = c->new_quantum;
      if (q < c->q) turn_each(ch, 4, q);
      c->q = q;
    }
    if (en && !c->en) {
      c->en = 1;
      c->en_since = turn_t;
      c->has_push = 0;
      if (!turn_spent) c->grant = c->reserve;
    } else if (!en && c->en) {
      c->en = 0;
      c->count = 0;
      c->queue_n = 0;
      if (c->taken > 0) turn_spent = 1;
      c->grant = 0;
      turn_each(ch, 3, 0);
    }
    turn_set_credit(ch);
  }

  /* Judge each new offer, made one at a time */
  for (e = 0; e < TURN_ENGINES; e++) {
    turn_eng_t *g = &turn_e[e];
    if (valid[e] && (!g->valid || g->took)) {
      int cls;
      ch = dch[e] & (CHANNELS - 1);
      g->ch = ch;
      g->log2n = dl[e];
      g->raw = draw[e];
      g->arm = darm[e];
      cls = turn_class(ch);
      if (cls < 0 && turn_following) {
        char why[160];
        snprintf(why, sizeof(why), "the class of an offer of ch%d is not certain near a change of its credit",
                 ch);
        turn_stop(why);
      }
      g->rr = cls == 0;
      if (g->rr && turn_following) turn_judge(ch);
      turn_c[ch].offered++;
    }
  }

  /* Charge the accepted round-robin frames and count the reserved takes */
  for (e = 0; e < TURN_ENGINES; e++) {
    turn_eng_t *g = &turn_e[e];
    g->took = 0;
    if (valid[e] && ready[e]) {
      turn_ch_t *c = &turn_c[g->ch];
      g->took = 1;
      if (c->offered > 0) c->offered--;
      if (g->rr) {
        /* The cost is registered for the head, so N_min can be the one of its loading */
        int low, high, other_low, other_high;
        int nmin = turn_nmin < 0 ? g->log2n : turn_nmin;
        int other = nmin;
        if (c->head_nmin != turn_nmin) other = c->head_nmin < 0 ? g->log2n : c->head_nmin;
        else if (turn_t - turn_nmin_at <= TURN_SETTLE && turn_nmin_prev >= 0) other = turn_nmin_prev;
        if (nmin > g->log2n) nmin = g->log2n;
        if (other > g->log2n) other = g->log2n;
        turn_charge(g->log2n, g->raw, nmin, &low, &high);
        turn_charge(g->log2n, g->raw, other, &other_low, &other_high);
        if (other_low < low) low = other_low;
        if (other_high > high) high = other_high;
        if (turn_following) turn_each(g->ch, 5, low | (high << 16));
        turn_charged[g->ch] = low;
        turn_charge_n[g->ch] += low == high ? 1 : 2;
        c->charged_at = turn_t;
        c->charge = high;
      } else {
        c->taken++;
        turn_set_credit(g->ch);
      }
      c->unloads++;
      c->pred_id = ++turn_ids;
      c->pred_log2n = g->log2n;
      c->pred_raw = g->raw;
      c->pred_eng = e;
      c->pred_done = 0;
      if (g->fifo_n < TURN_FIFO) {
        g->fifo[g->fifo_n] = g->ch;
        g->fifo_id[g->fifo_n] = c->pred_id;
        g->fifo_done[g->fifo_n++] = 0;
      }
      if (c->count > 0) c->count--;
      c->head_nmin = turn_nmin;
      if (c->queue_n > 0) {
        c->queue_head = (c->queue_head + 1) % TURN_QUEUE;
        c->queue_n--;
      }
      if (g->arm) c->armed_at = turn_t;
    }
    g->valid = valid[e];
  }

  /* End transforms and unloads in engine order */
  for (e = 0; e < TURN_ENGINES; e++) {
    turn_eng_t *g = &turn_e[e];
    int i;
    g->rows = rows[e];
    if (fdone[e]) {
      for (i = 0; i < g->fifo_n && g->fifo_done[i]; i++) {
      }
      if (i < g->fifo_n) {
        turn_ch_t *c = &turn_c[g->fifo[i]];
        g->fifo_done[i] = 1;
        if (c->pred_id == g->fifo_id[i]) {
          c->pred_done = 1;
          c->pred_done_at = turn_t;
        }
      }
    }
    if (udone[e] && g->fifo_n > 0) {
      if (turn_c[g->fifo[0]].unloads > 0) turn_c[g->fifo[0]].unloads--;
      memmove(g->fifo, g->fifo + 1, sizeof(int) * (TURN_FIFO - 1));
      memmove(g->fifo_id, g->fifo_id + 1, sizeof(int) * (TURN_FIFO - 1));
      memmove(g->fifo_done, g->fifo_done + 1, sizeof(int) * (TURN_FIFO - 1));
      g->fifo_n--;
    }
  }

  /* Count the frames queued, whose event trails the push by a cycle */
  for (ch = 0; ch < CHANNELS; ch++) {
    turn_ch_t *c = &turn_c[ch];
    if (((queued_mask >> ch) & 1) && c->en) {
      if (c->count == 0) c->head_nmin = -2;
      c->count++;
      c->pushed_log2n = c->pending_log2n;
      c->has_push = 1;
      if (c->queue_n < TURN_QUEUE) {
        int slot = (c->queue_head + c->queue_n++) % TURN_QUEUE;
        c->queue_log2n[slot] = (unsigned char)c->pending_log2n;
        c->queue_raw[slot] = (unsigned char)c->pending_raw;
      }
    }
  }
  if (frm_valid && frm_ch >= 0 && frm_ch < CHANNELS) {
    turn_c[frm_ch].pending_log2n = frm_log2n;
    turn_c[frm_ch].pending_raw = frm_raw;
  }

  /* N_min of the last frames pushed by channels that are enabled or still hold frames */
  nmin = -1;
  for (ch = 0; ch < CHANNELS; ch++) {
    turn_ch_t *c = &turn_c[ch];
    if (!c->has_push || !(c->en || c->count > 0 || c->offered > 0)) continue;
    if (nmin < 0 || c->pushed_log2n < nmin) nmin = c->pushed_log2n;
  }
  if (nmin != turn_nmin) {
    turn_nmin_prev = turn_nmin;
    turn_nmin = nmin;
    turn_nmin_at = turn_t;
  }
  for (ch = 0; ch < CHANNELS; ch++)
    if (turn_c[ch].head_nmin == -2) turn_c[ch].head_nmin = turn_nmin;

  /* Note which channels certainly, possibly or never had a round-robin head */
  for (ch = 0; ch < CHANNELS; ch++) {
    turn_ch_t *c = &turn_c[ch];
    int cls = turn_class(ch);
    int yes = c->en && c->count > 0 && cls == 0;
    int no = !c->en || c->count == 0 || cls == 1;
    int ce;
    if (yes) c->yes_at = turn_t;
    else if (no) c->no_at = turn_t;
    else c->maybe_at_head = turn_t;
    if (!no) {
      c->maybe_at = turn_t;
      turn_any_head_at = turn_t;
      if (turn_first_head < 0) turn_first_head = turn_t;
    }

    /* Cut a positive deficit once the channel has certainly had no head for a while */
    if (no && !yes) {
      c->empty_run++;
      if (c->empty_run == TURN_EMPTY && turn_following) turn_each(ch, 0, 0);
    } else {
      if (yes && ((c->empty_run > 0 && c->empty_run < TURN_EMPTY) || c->empty_unsure) &&
          turn_following)
        turn_each(ch, 1, 0);
      c->empty_run = 0;
      c->empty_unsure = !yes;
    }

    /*
     * A head is certainly eligible once every earlier frame of its channel has unloaded, or once
     * its shortest compute time S x N/8 covers what is left of the last one's unload (the first
     * engine rule as the scheduler notes time it), with two cycles to spare. Near the end of the
     * unload the channel can wait for unload_done, so that stretch is not counted.
     */
    ce = yes && c->offered == 0 && (c->armed_at < 0 || turn_t - c->armed_at > TURN_ARMED);
    if (ce && c->unloads > 0) {
      int left = turn_remaining(c);
      int log2n = c->queue_n == c->count && c->count > 0 ? c->queue_log2n[c->queue_head] : -1;
      ce = c->unloads == 1 && left > 2 && log2n >= 0 &&
           left + 2 <= ((log2n + 1) / 2) * ((1 << log2n) / 8);
    }
    if (!ce) c->ce_since = -1;
    else if (c->ce_since < 0) c->ce_since = turn_t;
  }
  return turn_errors - errors;
}

const char *hth_m_turn_message(void) { return turn_msg; }
const char *hth_m_turn_stop_reason(void) { return turn_following ? "" : turn_why; }
int hth_m_turn_following(void) { return turn_following; }
long long hth_m_turn_judged(void) { return turn_judged; }
long long hth_m_turn_ordered(void) { return turn_ordered; }
long long hth_m_turn_passed(void) { return turn_passed; }
int hth_m_turn_worlds(void) { return turn_worlds_max; }
long long hth_m_turn_merges(void) { return turn_merges; }
