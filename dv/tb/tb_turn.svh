// Round-robin turn order

import "DPI-C" function void hth_m_turn_reset();
import "DPI-C" function void hth_m_turn_resv(
  int ch,
  int reserve,
  int quantum
);
import "DPI-C" function int hth_m_turn_step(
  int rst_n,
  int en_mask,
  int queued_mask,
  int frm_valid,
  int frm_ch,
  int frm_log2n,
  int frm_raw,
  int v0,
  int r0,
  int ch0,
  int l0,
  int raw0,
  int arm0,
  int fd0,
  int ud0,
  int rows0,
  int v1,
  int r1,
  int ch1,
  int l1,
  int raw1,
  int arm1,
  int fd1,
  int ud1,
  int rows1
);
import "DPI-C" function string hth_m_turn_message();
import "DPI-C" function string hth_m_turn_stop_reason();
import "DPI-C" function int hth_m_turn_following();
import "DPI-C" function longint hth_m_turn_judged();
import "DPI-C" function longint hth_m_turn_ordered();
import "DPI-C" function longint hth_m_turn_passed();
import "DPI-C" function int hth_m_turn_worlds();
import "DPI-C" function longint hth_m_turn_merges();

// The top module feeds the checker every cycle from the interfaces between units, and the
// environment reports it when a test finishes
class tb_turn;
  static bit stop_noted = 0;

  static function void sample(bit rst_n, bit [7:0] enable, bit [7:0] queued, bit frm_valid,
                              int frm_ch, int frm_log2n, bit frm_raw, bit [1:0] disp_valid,
                              bit [1:0] disp_ready, int ch[2], int log2n[2], bit [1:0] raw,
                              bit [1:0] arm, bit [1:0] frame_done, bit [1:0] unload_done,
                              int rows[2]);
    int fresh;
    fresh = hth_m_turn_step(
        rst_n, enable, queued, frm_valid, frm_ch, frm_log2n, frm_raw,
        disp_valid[0], disp_ready[0], ch[0], log2n[0], raw[0], arm[0], frame_done[0],
        unload_done[0], rows[0],
        disp_valid[1], disp_ready[1], ch[1], log2n[1], raw[1], arm[1], frame_done[1],
        unload_done[1], rows[1]);
    if (fresh != 0) tb_log::error(hth_m_turn_message());
    if (!rst_n) stop_noted = 0;

    // Say once when the checker stops following, with its reason
    if (rst_n && !stop_noted && hth_m_turn_following() == 0) begin
      stop_noted = 1;
      tb_log::info($sformatf("turn order: not judged from %s", hth_m_turn_stop_reason()));
    end
  endfunction

  // Print what was judged
  static function void report();
    longint judged = hth_m_turn_judged();
    string state = hth_m_turn_following() != 0 ? "followed to the end" :
        $sformatf("stopped at %s", hth_m_turn_stop_reason());
    tb_log::info($sformatf(
                 "turn order: %0d round-robin offers judged, %0d with the last channel served known, %0d passing over a certainly eligible head, at most %0d worlds, merged %0d times, %s",
                 judged,
                 hth_m_turn_ordered(),
                 hth_m_turn_passed(),
                 hth_m_turn_worlds(),
                 hth_m_turn_merges(),
                 state
                 ));
  endfunction
endclass
