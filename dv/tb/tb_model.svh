// Reference model calls

import "DPI-C" function void hth_m_reset();
import "DPI-C" function void hth_m_table_write(
  int table_id,
  int entry,
  int coef
);
import "DPI-C" function void hth_m_mask_write(
  int point,
  int value
);
import "DPI-C" function int hth_m_mask_read(int point);
import "DPI-C" function int hth_m_window(
  int table_id,
  int log2n,
  int win_base,
  int n
);

import "DPI-C" function void hth_m_reg_write(
  int ch,
  int offset,
  int value
);
import "DPI-C" function int hth_m_reg_read(
  int ch,
  int offset
);
import "DPI-C" function int hth_m_commit(int ch);
import "DPI-C" function int hth_m_commit_pending(int ch);
import "DPI-C" function int hth_m_enable(int ch);
import "DPI-C" function void hth_m_disable(int ch);
import "DPI-C" function void hth_m_drained(int ch);
import "DPI-C" function void hth_m_restart(int ch);
import "DPI-C" function int hth_m_status(int ch);

import "DPI-C" function int hth_m_resv_write(
  int ch,
  int offset,
  int value
);
import "DPI-C" function int hth_m_commit_request(
  int ch,
  int fft_cfg,
  int hop,
  int det_cfg,
  int trig_cfg,
  int pre,
  int post
);
import "DPI-C" function int hth_m_refusal(int ch);
import "DPI-C" function int hth_m_request_rules();
import "DPI-C" function void hth_m_follow_enable(
  int ch,
  int enabled
);
import "DPI-C" function int hth_m_adm_admitted();
import "DPI-C" function int hth_m_adm_used();
import "DPI-C" function int hth_m_adm_beats();
import "DPI-C" function int hth_m_adm_used_prior(int ch);
import "DPI-C" function void hth_m_adm_dispatched(int ch);
import "DPI-C" function int hth_m_adm_old_sets(int ch);
import "DPI-C" function int hth_m_adm_beats_prior(int ch);
import "DPI-C" function int hth_m_adm_reasons();
import "DPI-C" function int hth_m_adm_cost(int ch);
import "DPI-C" function int hth_m_adm_bound(int ch);
import "DPI-C" function int hth_m_adm_latency(int ch);
import "DPI-C" function int hth_m_adm_gcost(int ch);
import "DPI-C" function longint hth_m_adm_wait(int ch);
import "DPI-C" function void hth_m_mix_clear();
import "DPI-C" function void hth_m_mix_set(
  int ch,
  int log2n,
  int raw,
  int log2p,
  int hop,
  int arm,
  int pre,
  int granules,
  int reserve,
  int period
);
import "DPI-C" function void hth_m_mix_quantum(
  int ch,
  int quantum
);
import "DPI-C" function void hth_m_mix_drop(int ch);
import "DPI-C" function int hth_m_mix_eval();
import "DPI-C" function int hth_m_mix_reasons();
import "DPI-C" function int hth_m_mix_first();
import "DPI-C" function int hth_m_mix_used();
import "DPI-C" function int hth_m_mix_beats();
import "DPI-C" function int hth_m_mix_cost(int ch);
import "DPI-C" function int hth_m_mix_bound(int ch);
import "DPI-C" function int hth_m_mix_latency(int ch);
import "DPI-C" function int hth_m_mix_gcost(int ch);
import "DPI-C" function longint hth_m_mix_wait(int ch);

import "DPI-C" function void hth_m_frame_sample(
  int ch,
  int n,
  int tdata
);
import "DPI-C" function int hth_m_frame_run(
  int ch,
  int seq,
  longint stamp,
  int discont
);
import "DPI-C" function int hth_m_rec_len(int ch);
import "DPI-C" function int hth_m_rec_byte(
  int ch,
  int i
);
import "DPI-C" function int hth_m_frame_bexp(int ch);
import "DPI-C" function int hth_m_frame_bin_re(
  int ch,
  int k
);
import "DPI-C" function int hth_m_frame_bin_im(
  int ch,
  int k
);
import "DPI-C" function int hth_m_frame_point(
  int ch,
  int j
);
import "DPI-C" function int hth_m_frame_hit(int ch);
import "DPI-C" function int hth_m_frame_fired(int ch);
import "DPI-C" function void hth_m_capture_sample(
  int ch,
  int i,
  int tdata
);
import "DPI-C" function int hth_m_capture_run(
  int ch,
  int count,
  int truncated
);
import "DPI-C" function int hth_m_cap_len(int ch);
import "DPI-C" function int hth_m_cap_byte(
  int ch,
  int i
);
import "DPI-C" function int hth_m_capture_pre(int ch);
import "DPI-C" function int hth_m_capture_post(int ch);
import "DPI-C" function void hth_m_fft_clear();
import "DPI-C" function void hth_m_fft_put(
  int idx,
  int re,
  int im
);
import "DPI-C" function void hth_m_fft_run(int log2n);
import "DPI-C" function int hth_m_fft_re(int k);
import "DPI-C" function int hth_m_fft_im(int k);
import "DPI-C" function int hth_m_fft_bexp();
import "DPI-C" function int hth_m_fft_shift(int s);
import "DPI-C" function int hth_m_fft_stages();

import "DPI-C" function void hth_m_capture_cut(
  int ch,
  int offset
);
import "DPI-C" function int hth_m_zoom_count(int ch);
import "DPI-C" function void hth_mz_reset();
import "DPI-C" function void hth_mz_restart(
  int ch,
  int zoom_cfg,
  int freq
);
import "DPI-C" function int hth_mz_push(
  int ch,
  int tdata
);
import "DPI-C" function int hth_mz_out(int ch);
import "DPI-C" function int hth_mz_out_sat(int ch);
import "DPI-C" function int hth_mz_fill(int zoom_cfg);
