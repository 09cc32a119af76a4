/* Heath-RTSA histogram model */

#ifndef HTH_MODEL_HIST_H
#define HTH_MODEL_HIST_H

#ifdef __cplusplus
extern "C" {
#endif

/*
 * Frames are kept per channel by sequence number, with the live value of
 * every trace point as the main model computed it. A record is then built
 * over the frame range its header states, and its cells read one by one.
 * Every call takes and returns scalars, for plain DPI-C imports.
 */

void hth_mh_reset(void);      /* forget every stored frame of every channel */
void hth_mh_clear(int ch);    /* forget the stored frames of one channel */

/*
 * Store frame seq of channel ch with the live values of points 0 .. 2^log2p - 1
 * of the main model's last frame of that channel (hth_m_frame_point). Call it
 * right after hth_m_frame_run of that frame. Returns the number of points.
 */
int hth_mh_take_frame(int ch, int seq, int log2p);

void hth_mh_forget(int ch, int seq); /* forget the frames before seq */
int hth_mh_has(int ch, int seq);     /* 1 when frame seq is stored */
int hth_mh_point(int ch, int seq, int j); /* stored live value, -1 when absent */

/* Row of a live value: min(R - 1, max(0, (v - FLOOR) >> STEP)) */
int hth_mh_row(int v, int floor, int step, int log2r);

/*
 * Build the expected page over the stored frames first .. last of channel
 * ch, less the excluded ones, with W = 2^log2w columns and R = 2^log2r rows.
 * The first skip_lead and the last skip_tail of those frames are given to
 * the page without counting, and only counted frames need W points.
 * Returns the number of frames counted, or -1 when a frame of the range that
 * is not excluded is missing or a counted one has another width.
 */
int hth_mh_build(int ch, int first, int last, int skip_lead, int skip_tail, int log2w, int log2r,
                 int step, int floor);
int hth_mh_present(void);        /* frames of the range found by the last build */

/* Frames that a build leaves out, because they were dropped before an engine */
void hth_mh_exclude_clear(void);
void hth_mh_exclude(int seq);
int hth_mh_cell(int r, int j);   /* expected cell of row r and column j */
int hth_mh_byte(int i);          /* byte i of the expected payload, display order */

#ifdef __cplusplus
}
#endif

#endif
