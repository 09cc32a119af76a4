Interfaces between units
========================

The types named here are in ``hth_pkg``. Every interface is synchronous to
``i_clk`` and every unit leaves reset with its outputs idle.

Configuration
-------------

``hth_regs`` drives, per channel, ``o_enable``, the static fields
(``static_cfg_t``), the shadow and committed sets (``shadow_cfg_t``) and the
reservation fields (``resv_cfg_t``). Static fields change only while the
channel is disabled. ``o_commit_req`` is high while a commit is pending on an
enabled channel. The intake answers with a one-cycle ``o_commit_ack`` at the
frame start that takes the commit, and the registers copy the shadow set into
the committed set on the same clock edge. That frame's descriptor carries the
shadow set. ``o_restart_req`` is a one-cycle pulse for a trace restart.
``o_ch_reset`` pulses in the cycle a channel is enabled, and ``o_rearm``
pulses when a commit takes effect and when a channel is enabled. In the
cycle of each rearm pulse the intake's ``o_arm_seq[ch]`` gives the trigger
the sequence number of the channel's first frame that may fire after it.

Frame store writes
------------------

The intake writes at most one word per cycle (``o_fs_wr_valid``, ``fs_wr_t``)
with a sample mask. Sample i of a word sits in bits ``32*i+31 : 32*i`` with I
in the upper half. The word address is the absolute frame store word, which
the intake computes from the channel's partition. The frame store has no
back-pressure. Its write buffer must never overflow, which an assertion
checks.

Frame descriptors and holds
---------------------------

The intake pulses ``o_frm_valid`` with a ``frame_desc_t`` once the frame's
last word is visible to a stage-1 read. The scheduler pushes it into the
channel's ready queue or drops it when the queue is full.

A sample is overwritten only when no frame holds it. Three units report what
they hold, and the hand-offs overlap by at least one cycle so that a frame is
never left unheld:

- the intake holds its open frames, and every frame for four cycles after
  its descriptor is sent,
- the scheduler reports per channel (``o_hold_valid``, ``o_hold_cnt``) the
  start count of the oldest frame that is queued or dispatched, a dispatched
  frame being held until two cycles after its engine's ``s1_issued`` pulse,
- the frame store reports per engine (``rd_prog_t``) the channel and the
  count of the first first-quarter sample not yet read, from the cycle after
  it accepts the stage-1 request until that quarter has been read.

Counts are the channel's 32-bit running sample counts, so the distance from
the write count decides which holder is oldest.

Dispatch and engines
--------------------

The scheduler offers a descriptor to an engine with ``o_disp_valid`` and the
engine takes it with ``o_disp_ready``. The engine then requests its stage-1
stream from the frame store (``s1_req_t``). Once the request is accepted the
frame store and window unit deliver ``s1_stream_t`` for exactly N/8
consecutive cycles, lane ``2q+b`` holding the rounded 18-bit stage-1 input x of sample
``n + b + q*N/4`` for groups n = 0, 2, 4 and so on. The stream never stalls.

``eng_stat_t`` reports ``accept`` (the same as ``o_disp_ready``),
``computing`` and its channel, ``result_held`` with the channel of the
result that is waiting or unloading and the rows left to unload, and one-cycle
pulses ``s1_issued`` (stage-1 request accepted), ``frame_done`` (last stage
written) and ``unload_done`` (last row taken).

Unload
------

An engine unloads its result in natural order, one row of eight bins per
beat (``o_ul_row[i]`` is bin ``8*r + i``), with valid and ready.
``o_ul_info`` carries the descriptor and block exponent and is stable from the
first to the last row. ``o_ul_first`` and ``o_ul_last`` mark rows 0 and N/8-1.

Trigger
-------

A detector pipeline sends the live points of an armed frame to the trigger
as beats of up to eight points (``trig_pt_t``), one beat a cycle with no
back-pressure. ``live[i]`` marks lane i as a point, with its value in
``value[i]`` and its mask in ``mask[i]``, and ``last`` marks the beat that
holds the frame's last point. The pipeline gets one ``trig_res_t`` for the
frame within eight cycles of that beat: whether a live point was above its
mask and whether the trigger fired on this frame.

Records
-------

A detector pipeline sends each record to the DMA as 128-bit beats with valid
and ready. ``ch`` and ``beats`` (the record's total beats) are valid with every
beat and ``first`` and ``last`` mark its ends. The payload beats come first in
address order, then the four header beats. The DMA decides at the first beat
whether the record has a slot. If it has none, the DMA takes the record's
beats and discards them, so they never occupy the queue. ``o_fifo_free`` tells
each pipeline how many beats its queue can take.

Events
------

Each unit drives a ``ch_evt_t`` per channel with one-cycle pulses, and the
registers add up all units' events of a cycle into the counters and event
bits.

Histograms
----------

``hth_regs`` drives per channel the committed histogram fields
(``o_hist_cfg``, ``hist_cfg_t``) and the static histogram partition and ring
(``o_hist_static``, ``hist_static_t``). They are not part of
``shadow_cfg_t`` and travel with no frame descriptor. ``o_hist_take[ch]``
pulses in the cycle after a commit is taken on an enabled channel, when
``o_hist_cfg`` already shows the new set and the intake's ``o_arm_seq[ch]``
gives the sequence number of its first frame. The histogram unit compares
the new set with the last one it holds, so a take that changes no
histogram field changes nothing. ``o_commit_req[ch]`` stays low while
``hth_persist``'s ``o_geom_busy[ch]`` is high and the pending set differs
from the committed one in HIST_EN, LOG2R, STEP or FLOOR.

A detector pipeline sends the live points of every trace frame (armed or
not, never a raw frame) on ``o_hist_pt`` as ``trig_pt_t`` beats of eight
points with no back-pressure, the same beats, values and descriptor as it
sends the trigger for an armed frame, and with ``last`` on the frame's last
beat. The frames of one channel arrive in sequence order, and one pipeline
holds no frame of a channel while the other holds one.

``hth_persist`` sends each histogram record to the DMA as ``rec_beat_t``
beats with valid and ready (``o_hist_valid``, ``i_hist_ready``, ``o_hist``),
the payload in address order first and then the four header beats, with
``ch`` and ``beats`` valid on every beat, as a detector pipeline sends
records. The DMA decides at the first beat whether the record has a slot in
the histogram ring and discards the beats of one that has none. It holds at
most one burst of histogram beats. It pulses ``o_hist_done[ch]`` at a
histogram record's last write response and at its drop, in record order,
and drives ``o_hist_evt`` (``record_done``, ``record_drop``) and
``o_hist_prod_idx``. ``hth_persist`` drives ``o_hist_evt`` (``frame_skip``,
``freed``), ``o_hist_busy[ch]`` (``STATUS.HIST_BUSY``) and
``o_geom_busy[ch]``, and takes the block's per-channel ``ch_busy`` to know
when a disabled channel's frames have all passed the detectors.
