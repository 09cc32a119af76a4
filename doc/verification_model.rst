Reference model
===============

The reference model is one C99 file, ``dv/model/hth_model.c``, with its
interface in ``dv/model/hth_model.h``. It needs only libc and libm, and every
call takes and returns scalars (``int`` and ``long long``), so you import the
calls into a SystemVerilog testbench as plain DPI-C functions. The model
computes, bit for bit, what the interface specification defines under
Numeric processing and Records: the window products, the block floating-point
FFT with its twiddles, stage shifts and block exponent, the power and log
values, the three detectors, the five trace modes with restart, the top-eight
peaks, the mask comparison and trigger firing, and the header and payload of
trace, raw and capture records.

The model works at the level of frames and records. It does not model time,
so it has no notion of deficit round robin, frame store occupancy, ring
occupancy, ``PROD_IDX``, AXI bursts, events or counters. You decide in the
testbench which frame a commit or a restart applies to, which frames are
dropped, which frames make their mask decision after a re-arm point, and
whether a record finds a free slot. Admission is modelled at the level of
requests. Every reservation write, enable and commit is decided on the
channels' register words with the rules of Admission, and the model gives
the charged costs, the bounds B and L of every reserved channel and the wait
bound V of every unreserved one (Scheduling) for the state it admitted. For V
the model takes the unreserved channels as the ones that can have heads
outside the reserved class, which assumes that every reserved channel keeps
to its ``PERIOD`` and was not enabled in a window whose credit waits for the
next window start.

Interface
---------

Byte accessors return an ``int`` from 0 to 255. The header file has a short
description of every call.

.. list-table::
   :header-rows: 1

   * - Group
     - Calls
     - Use
   * - FFT engine
     - ``hth_m_fft_clear``, ``hth_m_fft_put``, ``hth_m_fft_run``,
       ``hth_m_fft_re``, ``hth_m_fft_im``, ``hth_m_fft_bexp``,
       ``hth_m_fft_shift``
     - Transform N window products and read the natural-order bins, E and
       every stage shift
   * - FFT stages
     - ``hth_m_fft_stages``, ``hth_m_fft_stage_bound``,
       ``hth_m_fft_stage_peak``, ``hth_m_fft_stage_re``,
       ``hth_m_fft_stage_im``
     - Read S, B_s and the stored output of any stage
   * - Primitives
     - ``hth_m_twiddle_re``, ``hth_m_twiddle_im``, ``hth_m_logt``,
       ``hth_m_log``, ``hth_m_window``
     - Check one table entry or one conversion
   * - Block state
     - ``hth_m_reset``, ``hth_m_table_write``, ``hth_m_mask_write``,
       ``hth_m_mask_read``
     - Reset, load coefficient tables and masks
   * - Channel registers
     - ``hth_m_reg_write``, ``hth_m_reg_read``, ``hth_m_commit``,
       ``hth_m_commit_pending``, ``hth_m_enable``, ``hth_m_disable``,
       ``hth_m_drained``, ``hth_m_restart``, ``hth_m_status``
     - Mirror the register writes of a channel. Commit and enable return 0
       when the specification's checks refuse them
   * - Frames
     - ``hth_m_frame_sample``, ``hth_m_frame_run``, ``hth_m_frame_late``
     - Pass the N samples of a frame, then process it with its sequence
       number, time stamp and discontinuity flag. Mark beforehand a frame
       that is decided after a re-arm point, which never fires
   * - Records
     - ``hth_m_rec_len``, ``hth_m_rec_byte``
     - Read the expected trace or raw record of the channel's last frame
   * - Frame details
     - ``hth_m_frame_bexp``, ``hth_m_frame_bin_re``, ``hth_m_frame_bin_im``,
       ``hth_m_frame_bin_log``, ``hth_m_frame_point``, ``hth_m_frame_trace``,
       ``hth_m_frame_hit``, ``hth_m_frame_fired``
     - Locate a mismatch inside the last frame
   * - Admission
     - ``hth_m_resv_write``, ``hth_m_commit_request``, ``hth_m_follow_enable``,
       ``hth_m_refusal``, ``hth_m_request_rules``, ``hth_m_adm_admitted``,
       ``hth_m_adm_used``, ``hth_m_adm_beats``, ``hth_m_adm_reasons``,
       ``hth_m_adm_cost``, ``hth_m_adm_gcost``, ``hth_m_adm_bound``,
       ``hth_m_adm_latency``, ``hth_m_adm_wait``
     - Decide a request as the block must, and read ``ADM_USED``,
       ``ADM_BEATS``, c, g, B, L and V of the admitted state
   * - Trial mixes
     - ``hth_m_mix_clear``, ``hth_m_mix_set``, ``hth_m_mix_quantum``,
       ``hth_m_mix_drop``, ``hth_m_mix_eval`` and the ``hth_m_mix_`` readers
     - Evaluate a mix outside the model state, to size reservations and
       partitions before any register is written
   * - Captures
     - ``hth_m_capture_sample``, ``hth_m_capture_run``, ``hth_m_cap_len``,
       ``hth_m_cap_byte``, ``hth_m_capture_pre``, ``hth_m_capture_post``
     - Build the capture record of the last firing frame from the samples
       you captured

A commit on an enabled channel stays pending in the model until the next
call of ``hth_m_frame_run`` on that channel. Call ``hth_m_frame_run`` in
frame start order, and place ``hth_m_commit`` before the first frame that
starts after the commit was written.

The model decides the mask of each frame in that order, so a frame's
decision always comes after the decisions of the frames before it. Whether
it also comes after a later frame start that takes a commit (a re-arm point)
depends on time, so you mark such a frame with ``hth_m_frame_late`` before
you run it. A marked frame never fires. An unmarked frame fires when it hits
its mask and the trigger is armed and not fired. The marks are cleared by an
enable. A commit pending at ``hth_m_disable`` takes effect there, and its
re-arm point comes after every frame already started, so the frames you run
after that call until ``hth_m_drained`` keep the old set and never fire. Run
the frames decided before the disable first.

A running commit is refused when N exceeds ``512 * COUNT`` of the channel's
partition, whether the set is armed or not, as the enable is.

Readings of the specification
-----------------------------

The model takes the following readings where the interface specification
leaves a choice.

- Blocks are counted with the current AVG_SHIFT in the frames that you run,
  so you run only the frames that reach the detectors.
- A block-average record carries the sequence number, time stamp and E of the
  last frame of its block. Its flags are those of every frame since the
  channel's previous trace record, so the restart, mask-hit, fired and
  discontinuity flags of a frame without a record appear in the next one.
- The restart that follows an enable, a commit or ``CTRL.RESTART`` is kept
  pending until the next trace frame that you run. A frame that you do not
  run, because it was dropped, and a raw frame leave it pending. Place
  ``hth_m_restart`` before the first frame that takes the write.
- Raw frames are not compared with the mask and never fire the trigger.
- A raw record has every peak entry unused and carries the committed
  detector, trace mode, AVG_SHIFT and window table in bytes 24 to 27.
- A capture record takes the channel, log2 N, sequence number and time
  stamp of its firing frame, with log2 P = 0, E = 0, the fired flag and,
  when it was truncated, the truncated flag. Bytes 24 to 29 hold PRE, POST
  and HOP of the firing frame's configuration and bytes 30 to 63 are 0.
  ``hth_m_cap_byte`` returns 0 past the record, as the rest of its last
  beat must be.
- ``STATUS.ARMED`` is read as an enabled channel with ``TRIG_CFG.ARM`` set
  that has not fired.

Self-test
---------

``make test-model_selftest`` runs ``dv/model/tb_model.sv``, which calls the
check groups of ``dv/model/hth_model_selftest.c`` one per clock cycle and
prints each group's count of checks and failures.

.. list-table::
   :header-rows: 1

   * - Group
     - Checks
   * - Twiddle table
     - T(0), magnitude at most 2^32, 18-bit range, distance from the circle,
       no step more than needed, quarter-turn symmetry
   * - LOGT and log value
     - LOGT within 0.5 of ``640*log10(1+f/1024)`` and monotonic, L of 200,000
       random bins against double-precision log10
   * - DC input, on-bin tones
     - Only bin 0 is non-zero for DC, the tone's bin is the peak and its
       level is within 2 units of ``1280*log10(N*A/65536)``, for every N
   * - Random frames
     - Every bin against a plain O(N^2) DFT of ``p[n]/65536`` and Parseval's
       sum, within a bound derived from the stage shifts, twiddle error and
       rounding of the run
   * - Full-scale square waves
     - Every stage output within 131071, each shift the smallest the rule
       allows, sh_1 = 3 from the rule for the largest stage-1 input
   * - Trace records
     - Every detector in every mode, recomputed outside the model, with the
       header, flags, payload and peaks
   * - Trace restarts
     - A block average of four frames whose AVG_SHIFT is lowered to 0 in its
       third block and raised from 1 to 3 in a block, each restarting with
       the next frame as a new block, an exponential average that keeps its
       trace when AVG_SHIFT changes, and a max hold whose restart waits
       through raw frames after a commit that changes P
   * - Mask and trigger, raw records, checks
     - Hit and fire once, re-arm on commit, no firing of a frame marked as
       decided after a re-arm point, capture record, raw payload, refused
       commits and enables, and running commits refused for an N larger
       than the partition
   * - Admission
     - Costs, sums, bounds and refusal reasons of mixes worked out by hand,
       the blocking term from the cost with unload wait (B of 2,174 and 9,305
       for a 4096-point and a 64-point channel), and the wait bound V_u of an
       unreserved channel beside reserved channels (22,884, whatever their
       quanta), beside a second unreserved channel (23,574 and 24,423 for
       the two), and for three unreserved channels of 64, 1024 and 4096
       points beside a reserved one (37,355, 39,029 and 31,777)

The log check allows 1 unit plus ``(e + 2E) * (49321/256 - 640*log10(2))``
against the log of the truncated power, because the specification's constant
49321/256 is about 0.001 above ``640*log10(2)``. The largest distance seen is
1.04 units against the truncated power and 1.17 units against the true power.

SQNR stimulus
-------------

The SQNR figure is measured on one 4096-point frame of 16 complex tones of
equal amplitude. The frequencies are drawn uniform in [0, 4096) bins and then
the phases uniform in [0, 2pi), both from ``numpy.random.default_rng(78)``.
The sum of the tones is scaled so that ``I = round(Re * 32767 / M)`` and
``Q = round(Im * 32767 / M)``, where M is the largest ``max(|Re|, |Im|)`` over
the frame. The window is SciPy's ``hann(4096, sym=True)`` quantized to
``min(65535, round(65536 * w))``, and its first 2048 entries are loaded into
table 0 with ``WIN_BASE`` = 0.

``dv/tests/cases/gen_multitone.py`` writes the stimulus into
``dv/tests/cases/``. Both files start with comment lines, which
``$readmemh`` skips.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``multitone_4096_iq.hex``
     - 4096 words of eight hex digits in the format of ``i_s_tdata``
   * - ``multitone_4096_win.hex``
     - 2048 coefficients of four hex digits, table 0 entries 0 to 2047

The SQNR is

``SQNR = 10*log10(sum |X_ref|^2 / sum |X_dut * 2^E - X_ref|^2)``

with ``X_ref = numpy.fft.fft((I + jQ) * w_int / 65536)`` in complex128.

``dv/scripts/sqnr.py BINS`` prints ``RESULT sqnr_4096 <value> dB (target >= 78)``.
BINS is a text file whose first line is ``bexp <E>``, followed by 4096 lines
``<re> <im>`` in decimal, bin 0 first. Lines starting with ``#`` or ``//``
are skipped. The script exits with 0 when the target is met, 1 when it is
not, and 2 when a file is missing or malformed.
``dv/scripts/model_bins.c`` writes the model's bins in this format.

Model result
------------

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Model
     - Measured by
   * - ``model_sqnr_4096``
     - >= 78 dB
     - 80.10 dB
     - ``make test-model_sqnr``

``dv/scripts/bfp_check.py`` is a second implementation of the stage
recursion in numpy. It checks that the model's bins are identical to its own
and prints the SQNR of the same recursion with exact twiddles and with no
rounding at all, which shows that the loss comes from rounding every stage
output to 18 bits with the shifts that the block floating-point rule chooses
(3, 0, 1, 1, 2, 1 on this frame).

.. code-block:: sh

   gcc -std=c99 -O2 -Idv/model -o build/model/model_bins \
       dv/scripts/model_bins.c dv/model/hth_model.c -lm
   build/model/model_bins dv/tests/cases build/model/multitone_bins.txt
   python3 dv/scripts/sqnr.py build/model/multitone_bins.txt
   python3 dv/scripts/bfp_check.py build/model/multitone_bins.txt
