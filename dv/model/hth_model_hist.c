/* Heath-RTSA histogram model */

#include "hth_model_hist.h"

#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "hth_model.h"

#define CHANNELS 8
#define LOG2W_MAX 10
#define LOG2R_MAX 8
#define CELLS_MAX ((1 << LOG2W_MAX) << LOG2R_MAX)
#define EXCLUDE_MAX 64

typedef struct {
  int seq;
  int points;
  uint16_t *live;
} hist_frame_t;

typedef struct {
  hist_frame_t *frames;
  int count;
  int size;
} hist_chan_t;

static hist_chan_t chans[CHANNELS];
static uint32_t page[CELLS_MAX];
static int page_w;
static int page_r;
static int page_present;
static int excluded[EXCLUDE_MAX];
static int excluded_count;

static int is_excluded(int seq) {
  int i;
  for (i = 0; i < excluded_count; i++)
    if (excluded[i] == seq) return 1;
  return 0;
}

void hth_mh_exclude_clear(void) { excluded_count = 0; }

void hth_mh_exclude(int seq) {
  if (excluded_count < EXCLUDE_MAX) excluded[excluded_count++] = seq;
}

static hist_chan_t *chan_at(int ch) { return (ch >= 0 && ch < CHANNELS) ? &chans[ch] : 0; }

static hist_frame_t *find(hist_chan_t *c, int seq) {
  int lo = 0;
  int hi = c->count - 1;

  /* Frames are stored in sequence order */
  while (lo <= hi) {
    int mid = (lo + hi) / 2;
    if (c->frames[mid].seq == seq) return &c->frames[mid];
    if (c->frames[mid].seq < seq) lo = mid + 1;
    else hi = mid - 1;
  }
  return 0;
}

void hth_mh_clear(int ch) {
  hist_chan_t *c = chan_at(ch);
  int i;
  if (!c) return;
  for (i = 0; i < c->count; i++) free(c->frames[i].live);
  free(c->frames);
  c->frames = 0;
  c->count = 0;
  c->size = 0;
}

void hth_mh_reset(void) {
  int ch;
  for (ch = 0; ch < CHANNELS; ch++) hth_mh_clear(ch);
  page_w = 0;
  page_r = 0;
  page_present = 0;
  excluded_count = 0;
}

int hth_mh_take_frame(int ch, int seq, int log2p) {
  hist_chan_t *c = chan_at(ch);
  hist_frame_t *f;
  int points, j;
  if (!c || log2p < 0 || log2p > 12) return 0;
  points = 1 << log2p;

  /* Replace a frame of the same number, which only a restarted channel gives */
  if (c->count != 0 && c->frames[c->count - 1].seq >= seq) hth_mh_clear(ch);
  if (c->count == c->size) {
    int size = c->size ? 2 * c->size : 64;
    hist_frame_t *grown = (hist_frame_t *)realloc(c->frames, (size_t)size * sizeof(*grown));
    if (!grown) return 0;
    c->frames = grown;
    c->size = size;
  }
  f = &c->frames[c->count];
  f->live = (uint16_t *)malloc((size_t)points * sizeof(uint16_t));
  if (!f->live) return 0;
  f->seq = seq;
  f->points = points;
  for (j = 0; j < points; j++) f->live[j] = (uint16_t)hth_m_frame_point(ch, j);
  c->count++;
  return points;
}

void hth_mh_forget(int ch, int seq) {
  hist_chan_t *c = chan_at(ch);
  int keep = 0;
  int i;
  if (!c) return;
  while (keep < c->count && c->frames[keep].seq < seq) keep++;
  for (i = 0; i < keep; i++) free(c->frames[i].live);
  memmove(c->frames, c->frames + keep, (size_t)(c->count - keep) * sizeof(hist_frame_t));
  c->count -= keep;
}

int hth_mh_has(int ch, int seq) {
  hist_chan_t *c = chan_at(ch);
  return (c && find(c, seq)) ? 1 : 0;
}

int hth_mh_point(int ch, int seq, int j) {
  hist_chan_t *c = chan_at(ch);
  hist_frame_t *f = c ? find(c, seq) : 0;
  if (!f || j < 0 || j >= f->points) return -1;
  return f->live[j];
}

int hth_mh_row(int v, int floor, int step, int log2r) {
  /* The difference is signed, so a level below FLOOR lands in row 0 */
  int32_t diff = (int32_t)(v & 0xFFFF) - (int32_t)(floor & 0xFFFF);
  int32_t row = diff < 0 ? 0 : (diff >> (step & 0xF));
  int32_t rows = 1 << log2r;
  return row > rows - 1 ? rows - 1 : (int)row;
}

int hth_mh_build(int ch, int first, int last, int skip_lead, int skip_tail, int log2w, int log2r,
                 int step, int floor) {
  hist_chan_t *c = chan_at(ch);
  int width, rows, i, j, counted = 0, index = 0, present = 0;
  memset(page, 0, sizeof(page));
  page_present = 0;
  if (!c || log2w < 0 || log2w > LOG2W_MAX || log2r < 0 || log2r > LOG2R_MAX) return -1;
  width = 1 << log2w;
  rows = 1 << log2r;
  page_w = width;
  page_r = rows;

  /* Count the frames of the range first, so trailing skips can be placed */
  for (i = 0; i < c->count; i++)
    if (c->frames[i].seq >= first && c->frames[i].seq <= last && !is_excluded(c->frames[i].seq))
      present++;
  page_present = present;
  for (i = first; i <= last; i++)
    if (!is_excluded(i) && !find(c, i)) return -1;

  for (i = 0; i < c->count; i++) {
    hist_frame_t *f = &c->frames[i];
    if (f->seq < first || f->seq > last || is_excluded(f->seq)) continue;

    /* Skip the frames given while the pages were cleared or the page was full */
    if (index < skip_lead || index >= present - skip_tail) {
      index++;
      continue;
    }
    if (f->points != width) return -1;
    for (j = 0; j < width; j++) page[hth_mh_row(f->live[j], floor, step, log2r) * width + j]++;
    counted++;
    index++;
  }
  return counted;
}

int hth_mh_present(void) { return page_present; }

int hth_mh_cell(int r, int j) {
  if (r < 0 || r >= page_r || j < 0 || j >= page_w) return -1;
  return (int)(page[r * page_w + j] & 0xFFFF);
}

int hth_mh_byte(int i) {
  int cell, r, j;
  if (i < 0 || i >= 2 * page_w * page_r) return 0;

  /* Row R - 1 comes first, columns ascending in each row */
  cell = i / 2;
  r = page_r - 1 - cell / page_w;
  j = cell % page_w;
  return (i & 1) ? (hth_mh_cell(r, j) >> 8) & 0xFF : hth_mh_cell(r, j) & 0xFF;
}
