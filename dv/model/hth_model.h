/* Heath-RTSA reference model */

#ifndef HTH_MODEL_H
#define HTH_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/*
 * Every call takes and returns scalars only, so the SystemVerilog side
 * imports them as plain DPI-C functions with int and longint arguments.
 * Byte accessors return an int from 0 to 255.
 */

/* FFT engine */

void hth_m_fft_clear(void);                  /* zero all 8192 input products */
void hth_m_fft_put(int idx, int re, int im); /* window product p[idx], 32-bit components */
void hth_m_fft_run(int log2n);               /* transform p[0 .. N-1], N = 2^log2n, 6..13 */
int hth_m_fft_re(int k);                     /* bin k, natural order, 18-bit real part */
int hth_m_fft_im(int k);                     /* bin k, natural order, 18-bit imaginary part */
int hth_m_fft_bexp(void);                    /* block exponent E of the last run */
int hth_m_fft_shift(int s);                  /* sh_s of the last run, s = 1..S */

int hth_m_fft_stages(void);       /* S of the last run */
int hth_m_fft_stage_bound(int s); /* B_s, largest m(I,Q) over the outputs of stage s */
int hth_m_fft_stage_peak(int s);  /* largest |I| or |Q| over the outputs of stage s */
int hth_m_fft_stage_re(int s, int pos); /* stage s output at position pos, storage order, s = 0 the input x */
int hth_m_fft_stage_im(int s, int pos);

/* Numeric primitives */

int hth_m_twiddle_re(int i);               /* Tr of index i of the 8192-point circle */
int hth_m_twiddle_im(int i);               /* Ti of index i */
int hth_m_logt(int f);                     /* LOGT[f], f = 0..1023 */
int hth_m_log(int re, int im, int bexp);   /* log value L of one bin */
int hth_m_window(int table, int log2n, int win_base, int n); /* w[n] for a table and base */

/* Model state */

void hth_m_reset(void);                           /* block reset: channels disabled, registers at reset values */
void hth_m_table_write(int table, int entry, int coef); /* coefficient table entry, 16 bits */
void hth_m_mask_write(int point, int value);      /* mask point 0..8191, 16 bits */
int hth_m_mask_read(int point);                   /* mask point as stored */

/* Channel registers */

/*
 * offset is the channel register offset of the register map (0x10 to 0x30
 * static and reservation, 0x40 to 0x64 shadowed, 0xE4 CONS_IDX). The value
 * is the whole 32-bit word with reserved bits ignored. A write is applied
 * as given: the model leaves PSLVERR timing (static field of an enabled
 * channel, shadow write while a commit is pending) to the caller.
 * hth_m_reg_read also returns the committed set at 0x80 to 0x9C and the
 * committed zoom set at 0xA8 and 0xAC.
 */
void hth_m_reg_write(int ch, int offset, int value);
int hth_m_reg_read(int ch, int offset);

/*
 * Commit: returns 1 when the commit is accepted and 0 when the specification's
 * commit checks refuse it. On a disabled channel the set takes effect at once.
 * On an enabled one it is pending and is taken by the next frame passed to
 * hth_m_frame_run, so call it in frame start order.
 */
int hth_m_commit(int ch);
int hth_m_commit_pending(int ch);         /* 1 while an accepted commit waits for a frame */

int hth_m_enable(int ch);                 /* 1 accepted, 0 refused by the enable checks or admission */
/*
 * Disable: the channel goes to draining and a pending commit takes effect at
 * once. Its re-arm point comes after every frame already started, so the
 * frames passed to hth_m_frame_run until hth_m_drained keep the old set and
 * never fire. Run the frames decided before the disable first.
 */
void hth_m_disable(int ch);
void hth_m_drained(int ch);               /* draining has ended, partitions released */
void hth_m_restart(int ch);               /* CTRL.RESTART, taken by the next trace frame */
int hth_m_status(int ch);                 /* STATUS bits 0 ENABLED .. 4 FIRED as the model sees them */

/* Admission */

/*
 * A reservation write (RESERVE, PERIOD or QUANTUM). On an enabled channel it
 * is checked by admission and stored only when admitted, on a draining one
 * it is refused (CFG_ERR), and on a disabled one it is stored unchecked.
 * Returns 1 when stored.
 */
int hth_m_resv_write(int ch, int offset, int value);

/*
 * A write of CTRL.COMMIT with the shadow words it commits. Returns 0 when
 * accepted, 1 when the commit checks refuse it (CFG_ERR) and 2 when
 * admission refuses it (ADM_REFUSED). On an enabled channel the decision is
 * queued and taken by the hth_m_commit that the frame side makes for it.
 */
int hth_m_commit_request(int ch, int fft_cfg, int hop, int det_cfg, int trig_cfg, int pre, int post);

int hth_m_request_rules(void); /* rules broken by the last refused admission request, 0 when admitted */

/*
 * Sets in flight: an accepted commit that changes N, HOP or RAW of an
 * enabled channel counts the channel with its old set (the envelope of its
 * earlier sets still in flight) beside the new one, in every check from the
 * request on and in ADM_USED and ADM_BEATS from the frame start that takes
 * it, until a frame of the new set has been dispatched. The model has no
 * time, so the caller ends this with hth_m_adm_dispatched once it knows
 * (at the latest when a record of the new set is published). An enable and
 * a disable end it as well. hth_m_adm_used_prior gives the sums before the
 * frame start that takes the channel's last accepted commit.
 */
void hth_m_adm_dispatched(int ch);
int hth_m_adm_old_sets(int ch); /* old sets still counted for the channel */
int hth_m_adm_used_settled(void);  /* ADM_USED once every old set has been dispatched */
int hth_m_adm_beats_settled(void); /* ADM_BEATS the same way */

/*
 * Unload U and charged cost c of a frame in a mix whose smallest N is 2^log2n_min, with the
 * histogram share off (0) or on (1). hth_m_unload gives U of a frame alone with the share off,
 * and hth_m_cost c with the share off.
 */
int hth_m_unload_in(int log2n, int raw, int log2n_min, int share);
int hth_m_cost_in(int log2n, int raw, int log2n_min, int share);
int hth_m_unload(int log2n, int raw);
int hth_m_cost(int log2n, int raw, int log2n_min);

/*
 * STATUS.HIST_BUSY of a channel, which turns the histogram share on while it is set. The model
 * has no time, so the caller sets and clears it. HIST_EN comes from HIST_CFG (0x58) of the
 * committed and pending sets, written with hth_m_reg_write and committed with the rest of the
 * shadow set.
 */
void hth_m_hist_busy(int ch, int busy);
int hth_m_adm_share(void); /* 1 while the histogram share is on in the current state */

/*
 * Make the model follow the block's decision on an enable (1 enabled, 0
 * not enabled) when the two differ, so that later requests are compared
 * on the state the block is in.
 */
void hth_m_follow_enable(int ch, int enabled);

int hth_m_refusal(int ch);   /* cause of the channel's last refused request: 0, 1 CFG_ERR, 2 ADM_REFUSED */
int hth_m_adm_admitted(void); /* 1 when the current state passes admission */
int hth_m_adm_used(void);     /* ADM_USED, engine cycles reserved per window */
int hth_m_adm_beats(void);    /* ADM_BEATS, output beats reserved per window */
int hth_m_adm_reasons(void);  /* rules the current state breaks: bit 0 A, 1 Q, 2 RESERVE * PERIOD, 3 L, 4 B, 5 partition */
int hth_m_adm_used_prior(int ch);  /* ADM_USED with channel ch's last accepted running commit not yet taken */
int hth_m_adm_beats_prior(int ch); /* ADM_BEATS the same way */
int hth_m_adm_cost(int ch);   /* charged cost c of a counted channel */
int hth_m_adm_bound(int ch);  /* service bound B of a reserved channel */
int hth_m_adm_latency(int ch); /* latency bound L of a reserved channel */
int hth_m_adm_gcost(int ch);   /* cost with unload wait g of a counted channel */
long long hth_m_adm_wait(int ch); /* wait bound V of an unreserved channel, -1 when unbounded */

/* A trial mix outside the model state, to draw admissible configurations */
void hth_m_mix_clear(void);
void hth_m_mix_set(int ch, int log2n, int raw, int log2p, int hop, int arm, int pre, int granules,
                   int reserve, int period);
void hth_m_mix_quantum(int ch, int quantum); /* QUANTUM of a trial channel, 0 after hth_m_mix_clear */
void hth_m_mix_hist(int ch, int on);         /* HIST_EN of a trial channel, 0 after hth_m_mix_clear */
void hth_m_mix_zoom(int ch, int zoom_en, int log2d); /* zoom set of a trial channel, off after hth_m_mix_set */

/*
 * ZOOM_CHAIN_LAT of the latency bound's zoom term, by LOG2D, preset to the specification's
 * table. hth_m_zoom_lat_missing counts the zoomed sets evaluated with no value (-1), which are
 * counted with ZOOM_PASS_LAT alone.
 */
void hth_m_zoom_chain_lat(int log2d, int cycles);
int hth_m_zoom_lat_missing(void);
void hth_m_mix_busy(int ch, int busy);       /* STATUS.HIST_BUSY of a trial channel */
int hth_m_mix_share(void);                   /* histogram share of the last evaluated mix */
void hth_m_mix_drop(int ch);
void hth_m_mix_old(int ch, int log2n, int raw, int log2p, int hop); /* an old set in flight, after hth_m_mix_set */
int hth_m_mix_eval(void);     /* 1 when admitted */
int hth_m_mix_reasons(void);
int hth_m_mix_first(void);    /* first channel that breaks a rule, -1 for none */
int hth_m_mix_used(void);
int hth_m_mix_beats(void);
int hth_m_mix_cost(int ch);
int hth_m_mix_bound(int ch);
int hth_m_mix_latency(int ch);
int hth_m_mix_gcost(int ch);
long long hth_m_mix_wait(int ch);

/* Frames and records */

void hth_m_frame_sample(int ch, int n, int tdata); /* sample n of the channel's next frame, i_s_tdata format */

/*
 * Process the frame held for channel ch with the committed set (after taking
 * a pending commit). seq and stamp are the frame's sequence number and time
 * stamp, discont is 1 when the frame carries the discontinuity flag. Returns
 * 1 when the frame produces a record and 0 when it does not (a block-average
 * frame that is not the last of its block). The trace and trigger state are
 * updated in both cases.
 */
int hth_m_frame_run(int ch, int seq, long long stamp, int discont);

/*
 * Mark frame seq of channel ch as decided after a re-arm point, that is after
 * a later frame start that took a commit. Such a frame never fires. The model
 * has no time, so the caller decides this from the stream and marks the frame
 * before passing it to hth_m_frame_run. An enable clears the marks.
 */
void hth_m_frame_late(int ch, int seq);

int hth_m_rec_len(int ch);           /* bytes of the channel's last record, header and payload */
int hth_m_rec_byte(int ch, int i);   /* byte i of that record */

int hth_m_frame_bexp(int ch);        /* E of the channel's last frame */
int hth_m_frame_bin_re(int ch, int k);
int hth_m_frame_bin_im(int ch, int k);
int hth_m_frame_bin_log(int ch, int k); /* L of bin k, trace frames only */
int hth_m_frame_point(int ch, int j);   /* live value v of point j, trace frames only */
int hth_m_frame_trace(int ch, int j);   /* output point j of the last trace frame */
int hth_m_frame_hit(int ch);            /* 1 when the last frame had a point above its mask */
int hth_m_frame_fired(int ch);          /* 1 when the last frame fired the trigger */

/* Captures */

/*
 * The capture record of the channel's last firing frame. Pass the captured
 * samples in order, sample 0 being PRE samples before the firing frame's
 * first sample, then build the record with the number of samples actually
 * written (PRE + POST, or fewer when truncated). The header takes the firing
 * frame's sequence number, time stamp, log2 N, PRE, POST and HOP, with E = 0,
 * the fired flag, and the truncated flag when truncated is 1. hth_m_cap_byte
 * gives 0 past the record, as in the rest of its last beat.
 */
void hth_m_capture_sample(int ch, int i, int tdata);
int hth_m_capture_run(int ch, int count, int truncated); /* returns the record length */
int hth_m_cap_len(int ch);
int hth_m_cap_byte(int ch, int i);
int hth_m_capture_pre(int ch);  /* PRE of the firing frame's configuration */
int hth_m_capture_post(int ch); /* POST of the firing frame's configuration */

/*
 * Mark the next capture record as cut at a zoom restart, with offset the
 * samples between the count s - PRE and its first sample (0 for a cut at
 * its end only).
 */
void hth_m_capture_cut(int ch, int offset);

/* Zoom restarts of the channel since the reset, enables included, modulo 256 */
int hth_m_zoom_count(int ch);

/* Round-robin turn order */

/*
 * A checker of the turn order of the round robin, fed once a cycle with what the interfaces
 * between units show: the enables, the frames pushed and queued, each engine's offer (valid,
 * ready and the descriptor's channel, log2 N, raw and arm bits), its frame_done and
 * unload_done pulses and its rows left to unload.
 * hth_m_turn_resv gives each channel's RESERVE and QUANTUM before the step of its cycle.
 * hth_m_turn_step returns the number of new violations, described by hth_m_turn_message. The
 * checker stops following when it can no longer tell the class of an offer, and
 * hth_m_turn_stop_reason then says why.
 */
void hth_m_turn_reset(void);
void hth_m_turn_resv(int ch, int reserve, int quantum);
int hth_m_turn_step(int rst_n, int en_mask, int queued_mask, int frm_valid, int frm_ch,
                    int frm_log2n, int frm_raw, int v0, int r0, int ch0, int l0, int raw0,
                    int arm0, int fd0, int ud0, int rows0, int v1, int r1, int ch1, int l1,
                    int raw1, int arm1, int fd1, int ud1, int rows1);
const char *hth_m_turn_message(void);
const char *hth_m_turn_stop_reason(void);
int hth_m_turn_following(void);
long long hth_m_turn_judged(void);  /* round-robin offers judged */
long long hth_m_turn_ordered(void); /* of those, offers with the last channel served known */
long long hth_m_turn_passed(void);  /* of those, offers that passed over a certainly eligible head */
int hth_m_turn_worlds(void);        /* most worlds kept at once */
long long hth_m_turn_merges(void);  /* times the worlds were merged into their hulls */

#ifdef __cplusplus
}
#endif

#endif
