/* Heath-RTSA zoom unit model */

#ifndef HTH_MODEL_ZOOM_H
#define HTH_MODEL_ZOOM_H

#ifdef __cplusplus
extern "C" {
#endif

/*
 * One chain per channel. zoom_cfg is the ZOOM_CFG word and freq the ZOOM_FREQ
 * word of a committed zoom set. Samples are in the format of i_s_tdata.
 */
void hth_mz_reset(void);
void hth_mz_restart(int ch, int zoom_cfg, int freq); /* phase 0, every stage empty */
int hth_mz_push(int ch, int tdata);  /* one input sample, 1 when it completes a zoomed sample */
int hth_mz_out(int ch);              /* that zoomed sample */
int hth_mz_out_sat(int ch);          /* 1 when its I or Q saturated */
int hth_mz_fill(int zoom_cfg);       /* input samples from a restart up to the first zoomed sample */

/* Oscillator value at a phase, for the spur figure */
int hth_mz_osc_re(unsigned phase);
int hth_mz_osc_im(unsigned phase);

#ifdef __cplusplus
}
#endif

#endif
