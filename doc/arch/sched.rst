Frame scheduler
===============

The frame scheduler (``hth_sched``) keeps a ready queue of frame descriptors
for every channel and hands the frames to the two FFT engines. It also tells
the intake which samples are still needed, through one hold per channel.

Ready queues
------------

Each channel has a queue of 64 descriptors. The queues share one RAM of 512
entries (channel in the upper address bits), built from four 64-bit two-port
RAMs because a descriptor is 219 bits wide. The intake's push writes the RAM
and a refill reads it, so the RAM sees one write and one read per clock. The
oldest frame of every channel sits in a head register, and the dispatch logic
sees only the heads. A head is refilled two cycles after it leaves, and a
frame pushed into an empty queue reaches its head three cycles after the push.

A push counts ``frame_queued``. A push to a full queue (64 frames, head
included) or to a disabled channel is dropped and counts ``frame_drop``. While
``i_enable`` of a channel is low, its queue is emptied and every frame in it is
counted as dropped. The drops are reported at most six a cycle (plus one for a
push in the same cycle), so a full queue takes up to eleven cycles to report.
A head already offered to an engine when the enable falls is not withdrawn and
is dispatched.

Dispatch
--------

An engine is free from the time it reports ``frame_done`` until it accepts a
new frame. For every head and every free engine the scheduler checks the two
dispatch rules below and registers the result. In the next cycle it picks one
frame by round robin over the channels and offers it to that engine, and
``o_disp_valid`` stays high until the engine takes it. When both engines are
free the scheduler alternates between them. A frame is offered two cycles
after it is eligible.

Frames of one channel leave in queue order, because only the head can go. The
two rules are:

.. list-table::
   :header-rows: 1

   * - Rule
     - Check
   * - A frame cannot finish before its predecessor's unload ends
     - The frame's shortest compute time, S x N/8, is at least the predecessor's
       remaining time
   * - An unreserved frame outlasts the engine's unload with its stage 1
     - N/8 is larger than what is left of the engine's unload

The predecessor is the channel's last dispatched frame. Its remaining time
starts at ``cost_of`` (S x (N/8 + 16) + 16) plus its unload time when the engine
takes it, and counts down. At ``frame_done`` it is reloaded with the unload
time alone (N/8 cycles, N/2 for raw bins), and at ``unload_done`` the
predecessor is retired. If the count runs out before the engine reports the
event, the channel waits for the event. The engine's remaining unload is the
larger of the same countdown and ``unload_rows_left`` from ``eng_stat_t``
(four cycles a row for raw bins).

A head that may go by the first rule but finds no engine for 4,096 cycles is
marked as starving. While any head is starving, only starving heads are
offered, even if an engine waits for its unload to shrink. Without this, a
channel of small frames can wait for ever behind channels of large frames,
because an engine that has just finished a large frame is always in a long
unload.

Holds
-----

``o_hold_cnt`` is the start count of the oldest frame of the channel that is
queued or dispatched, and ``o_hold_valid`` is high while there is one. A
dispatched frame is held until two cycles after its engine's ``s1_issued``
pulse. The output is registered and shows the state of the previous cycle,
which gives these latencies:

.. list-table::
   :header-rows: 1

   * - Event in cycle t
     - Hold output
   * - ``i_frm_valid`` with a frame the queue takes
     - Held from cycle t + 1
   * - ``s1_issued`` of the engine that has the frame
     - Held up to cycle t + 2, released from t + 3
   * - Enable low, queue emptied
     - Released from cycle t + 2

While a new head is read from the RAM, the hold stays on the frame that has
just left, so the hold can be up to three cycles older than the oldest frame.
It is never newer.

Not built
---------

Reservations, earliest-deadline-first service of reserved frames, deficit
round robin with ``QUANTUM`` and the admission check are not built.
``i_resv_cfg`` is not used, and every frame is treated as unreserved. The
eligibility stage is where the reserved class, its credits and deadlines
would be added.

Testbench
---------

``dv/units/sched/tb_sched.sv`` pushes random frames on eight channels with
different frame sizes (one channel alternates 4096 and 64 points), fills the
queues, toggles enables and pushes into disabled channels. Two engine models
follow the ``eng_stat_t`` contract: a wheel wait of 0 to 14 cycles, stages of
N/8 plus a random gap of up to 16 cycles, stage 2 held until the previous
result has unloaded, and an unload of one row a cycle (four for raw bins). The
testbench checks in-order dispatch per channel, that every pushed frame is
either dispatched or counted as dropped exactly once, the queue-full drops,
the first dispatch rule at every ``frame_done``, the second at every accept,
the hold in every cycle (never missing, never newer than the oldest frame,
never older than the oldest of the last four cycles, released within three
cycles of the last frame) and the longest wait of a head for dispatch.

.. list-table::
   :header-rows: 1

   * - Make target
     - Setting
     - Figure
   * - ``test-sched_rand``
     - seed 1
     - ``sched_head_wait_max``, the longest wait of a head, against the bound
       of round robin with aging
   * - ``test-sched_rand_s2``
     - seed 2
     - as above
   * - ``test-sched_stall``
     - seed 3, unloads stall one cycle in four
     - ``sched_dr2_late_with_stalls``, frames that finished before their
       predecessor's unload ended

With stalled unloads the first rule is an estimate, so the stall test counts
late frames and does not fail on them. The detector pipelines keep the frame
order in that case.
