Frame scheduler
===============

The frame scheduler (``hth_sched``) keeps a ready queue of frame descriptors
for every channel and hands the frames to the two FFT engines. Reserved
channels are served by credits and earliest deadline first, and every other
head by deficit round robin, as the interface specification describes under
Reservations and admission. The scheduler also tells the intake which samples
are still needed, through one hold per channel, and tells the channel state
logic which channels it still holds. It takes its reset from two registers
of its own (``hth_rst_dist``), so reset in this chapter starts one cycle
after ``i_rst_n`` falls and ends two cycles after it rises (Reset in the
interface specification).

The scheduler is split into these modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``hth_sched``
     - Time counter, engine rules, picks and offers, engine and predecessor
       tracking
   * - ``hth_sched_queue``
     - Ready queues, head registers and drop reports
   * - ``hth_sched_resv``
     - Credits, deadlines and the deadline compare matrix
   * - ``hth_sched_drr``
     - Deficits and the round-robin pointer
   * - ``hth_sched_hold``
     - Hold points, the list of undecided armed frames and part of the busy
       flags
   * - ``hth_sched_arb``
     - Round-robin pick from a pointer

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``i_enable``
     - in
     - Channel enables. A low enable empties the channel's queue
   * - ``i_resv_cfg``
     - in
     - ``RESERVE``, ``PERIOD`` and ``QUANTUM`` of every channel
   * - ``i_frm_valid``, ``i_frm_desc``
     - in
     - A completed frame from the intake
   * - ``o_disp_valid``, ``i_disp_ready``, ``o_disp_desc``
     - out, in, out
     - Offer of a frame to each engine
   * - ``i_eng_stat``
     - in
     - Engine status (``eng_stat_t``)
   * - ``o_hold_valid``, ``o_hold_cnt``
     - out
     - Oldest hold point of each channel
   * - ``i_decided``
     - in
     - One pulse per decided frame of an armed channel, in frame order
   * - ``o_busy``
     - out
     - High while the scheduler holds any state of the channel, one cycle
       late
   * - ``o_evt``
     - out
     - ``frame_queued`` and ``frame_drop`` events

The parameters keep their full-size values in the design. The formal harness
sets smaller ones.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``DEPTH``
     - 64
     - Frames per ready queue
   * - ``WINDOW_W``
     - 16
     - Window of 2^WINDOW_W cycles for the credits
   * - ``ROW_SHIFT``
     - 3
     - A stage of N points takes N >> ROW_SHIFT cycles
   * - ``GAP``, ``SETUP``
     - 16, 32
     - Stage gap and frame setup of the cost model
   * - ``ARM_DEPTH``
     - 4
     - Undecided armed frames per channel
   * - ``RAW_UNLOAD_MAX``
     - 7808
     - Unload U of raw bins at the largest N, charged as in the Admission
       table of unloads

Ready queues
------------

Each channel has a queue of 64 entries. An entry holds the 220-bit descriptor
and the 24-bit time at which the frame entered the queue (its ready time r).
The queues share one RAM of 512 entries (channel in the upper address bits),
built from four 64-bit two-port RAMs. The intake's push writes the RAM and a
refill reads it, so the RAM sees one write and one read per clock. The oldest
frame of every channel sits in a head register, and the dispatch logic sees
only the heads. A head is refilled two cycles after it leaves, and a frame
pushed into an empty queue reaches its head three cycles after the push.

A push counts ``frame_queued``. A push to a full queue (64 frames, head
included) or to a disabled channel is dropped and counts ``frame_drop``. While
``i_enable`` of a channel is low, its queue is emptied and every frame in it is
counted as dropped. The drops are reported at most six a cycle (plus one for a
push in the same cycle), so a full queue takes up to eleven cycles to report.
A head already offered to an engine when the enable falls is not withdrawn and
is dispatched.

Credits and deadlines
---------------------

A 24-bit counter runs from reset. A window starts whenever its low 16 bits
are zero. The counter is 0 in the first cycle after reset, so a window starts
in that cycle.

Each channel has a grant, the frames it may take from credit in the current
window, and a count of the frames it has taken. Credit is a registered
compare of the two, and a reserved dispatch adds one to the count when the
engine accepts the frame. At a window start the counts are cleared and every
enabled channel's grant is set to its ``RESERVE``. A take in that cycle was
offered in the old window, so the clear wins. Between window starts the
grant of a disabled channel is 0, a lowered ``RESERVE`` is copied at once,
and a raised ``RESERVE`` or an enable is copied unless the window is marked
spent. The mark is set when a channel with frames taken is disabled or its
``RESERVE`` falls below the frames taken, and it is cleared at the next
window start. The grant is registered in the cycle after the change and the
credit in the cycle after that. The class of a frame is fixed when it is
offered.

The deadline of a head is ``max(r, d') + PERIOD`` in wrapped 24-bit time,
where d' is the deadline of the channel's last reserved dispatch. d' is
forgotten when the channel is disabled, and also once it has passed while the
channel's queue is empty, because every later frame then has r beyond it. A
d' that runs more than 2^22 cycles ahead of r (a channel that sends far more
than its reservation for a long time) is clamped to r + 2^22, so that every
live deadline stays within half of the wrapped range of the others.

Deadlines are registered one cycle after a head loads. In the next cycle all
28 pairs of deadlines are compared at once and the results are registered.
A head is in the reserved competition from its third cycle on, when both
registers describe it. The winner is the requesting head that comes first
against every other requesting head, ties going to the lower channel, so the
requests of the current cycle are applied to the registered compares and no
stale winner can be picked.

Deficit round robin
-------------------

Every channel has a 19-bit signed deficit. A channel has a round-robin head
while its queue holds frames and it has no credit, and the deficit is kept
while the next head is read from the RAM, because the queue is not empty
then. A positive deficit is cleared when the channel has no round-robin head,
a negative one is kept, and a disabled channel's deficit is 0.

Among the eligible round-robin heads for a free engine, the round robin
takes the next one after the last channel it served whose deficit is not
negative. When every eligible head is short but some channel with a
round-robin head has a deficit of 0 or more (its head is held by the first
engine rule, a full armed list or an offer), a second arbiter on the same
pointer takes the next eligible head whose debt is at most one quantum. That
test needs no compare of its own, because it is the k = 0 mark of the
doubling marks described below. Both arbiters run in parallel and a
multiplexer after them chooses, so the pick path grows by one gate. The
served channel is charged the frame's charged cost one cycle after the
engine accepts it, from a register that holds the engine, channel and cost
of the accept, and the cost is kept per channel as its last charge.

When no eligible head can be picked by either arbiter, quanta are added in
two steps. Every cycle, each channel registers which of the 18 values
``QUANTUM << k`` (k = 0 to 17) cover the debt of its next deficit, so the
marks always match the deficits. In a cycle in which the condition holds
and no addition is under way, the smallest k marked by any eligible head is
found by an OR per k and a priority encoder and registered. In the next
cycle ``QUANTUM << k``, limited to 2^18, is added to every channel with a
round-robin head, eligible or held. The sum is cut at ``QUANTUM`` plus
the channel's last charge, and a deficit already above that is left as it is.
A frame served in that cycle is charged after the addition. A ``QUANTUM`` of
0 is used as 1. Each quantum and its two cuts are registered, because they
change only with a ``QUANTUM`` write or a charge, so a ``QUANTUM`` write
takes effect one cycle later and the chain from the addition to the
doubling marks starts at flip-flops.

The deficits therefore stay within ``QUANTUM + c`` of zero, c being the
channel's largest charged cost, and never within 50,000 cycles of the
saturation at plus and minus 2^17, which stays as a safeguard. A second cut
in every cycle, at ``QUANTUM`` plus the largest charged cost of the block
(20,233), acts only after ``QUANTUM`` is lowered, so the bound holds at once.
Assertions check both bounds, that the saturation is never reached, that
every charge finds a deficit of at least ``-QUANTUM`` and that an addition
raises no deficit past its cut. The formal harness of the service bound also
asserts that every deficit stays within ``QUANTUM + c`` of zero and never
saturates, which is proved by induction with one reserved channel
(``sched_bound_induct``) and to depth 48 with two (``sched_bound_two``), for
the harness's small frames only.

The addition is arranged for timing, without changing its results. Each
doubling is limited to 2^18 before the registered k selects it. The balance
with the quanta added and the balance without them are both charged and
marked, and the compare of the quanta with the room left below the first cut
only picks one of the two. The room cannot wrap, because both cuts stay
below 2^17, as an assertion checks. The marks compare the deficit with the
complement of each doubling instead of negating the deficit, and the
saturation and the drops are applied to the marks of each balance as they
are to the deficit.

The charged cost is registered for every head from its size and format and
from N_min, following the Admission formula with the stage gap and setup of
the cost model. Raw bins are charged the unload that Admission gives them
(``charged_unload`` in the package, from N, N_min and the histogram share,
which the registers drive on ``i_hist_share``), while the order rule below
times their unload at four cycles a row. The largest charge is 20,233 cycles
within the 15-bit charge field and the largest time estimate 11,408 within
the 14-bit time fields, which an assertion checks, as it checks every charge
and estimate. The scheduler takes N_min as the smallest N among the last
frames pushed by the channels that are enabled or still have frames in the
scheduler. A channel enabled without a frame yet is left out, and after a
commit that changes N the new N counts from the channel's first frame with
it.

Dispatch
--------

Every cycle the scheduler forms one pick for each free engine. An engine is
free from its ``frame_done`` until it accepts a new frame. A head may be
picked when its channel is enabled, its deadline has settled, it passes the
first engine rule and, for an armed frame, the channel's armed list has room.
The reserved class goes first, earliest deadline first. The round robin
picks only when no reserved head may be picked, and then for any free
engine, also one that still unloads. The picks are registered. In the next
cycle the picks are checked again against that cycle's heads, offers and
engines, and one of them is offered. A reserved pick alternates between the
engines when both have one, and a round-robin pick goes to the engine with
less unload left, compared a cycle earlier. ``o_disp_valid`` stays high until
the engine takes the frame. The offered descriptor is copied from the head
into a register of the engine's offer in the same cycle as ``o_disp_valid``,
so both ports are driven straight from flip-flops. The picks of a cycle in
which an offer was made are dropped, because they were formed before that
offer. A frame is offered two cycles after it is picked, and an addition of
quanta delays the pick by two cycles.

The first engine rule checks that the frame's shortest compute time, S x N/8,
is at least the predecessor's remaining time. A frame that takes an engine
during an unload needs no check of its own, because the engine holds its
stage 2 until the unload ends.

The predecessor is the channel's last dispatched frame. Its remaining time
starts at S x (N/8 + 16) + 32 plus its unload time when the engine takes it,
and counts down. While the predecessor's engine still unloads an older result,
the predecessor's stage 2 cannot start and its time is unknown, so no
successor is picked. When that unload ends, the remaining time is raised to
at least the predecessor's later stages, (S - 1) x (N/8 + 16) + 32, plus its
unload. At ``frame_done`` the remaining time is set to the unload time (N/8
cycles, N/2 for raw bins), and from then on it never falls below the live
unload count of the engine (``unload_rows_left``, four cycles a row for raw
bins). At ``unload_done`` the predecessor is retired. If the count runs out
before the engine reports the event, the channel waits for the event.

Because a stalled row keeps the live count, a successor is never picked early
for stalls that happened before it was picked. Stalls of the predecessor's
unload after that can still let the successor finish early, by at most the
number of stalled cycles, as the specification allows.

Holds
-----

A frame's hold point is its start count, or its start count minus ``PRE``
when the frame is armed (wrapped 32-bit). An armed point is never placed
before count 0, the first sample stored after the enable, until the
channel's count wraps. The scheduler notes the wrap when the top bit of the
pushed start counts falls and forgets it at the disable, because the count
restarts at the enable. ``o_hold_cnt`` is the oldest hold
point of the channel among these frames, and ``o_hold_valid`` is high while
there is one:

- frames in the queue,
- a frame just pushed,
- dispatched frames until two cycles after their engine's ``s1_issued``,
- dispatched armed frames until two cycles after their ``i_decided`` pulse.

The candidates are reduced through a tree of wrapped compares and the result
is registered, so the output shows the state of the previous cycle:

.. list-table::
   :header-rows: 1

   * - Event in cycle t
     - Hold output
   * - ``i_frm_valid`` with a frame the queue takes
     - Held from cycle t + 1
   * - ``s1_issued`` of the engine that has an unarmed frame
     - Held up to cycle t + 2, released from t + 3
   * - ``i_decided`` of an armed frame
     - Held up to cycle t + 2, released from t + 3
   * - Enable low, queue emptied
     - Released from cycle t + 2

Dispatched armed frames enter a list of ``ARM_DEPTH`` (4) entries per channel,
in dispatch order. Every ``i_decided`` pulse removes the oldest entry. When a
frame enters, every entry ahead of it takes the older of its own point and
the new one, so the first entry always holds the oldest point of the list. An
armed head is not picked while its channel's list is full.

The hold points of a channel's queued frames grow with the frames, except
after a commit that raises ``PRE`` or arms the channel. A frame pushed with an
older point than the frame before it is a dip. The scheduler keeps the oldest
dip point until the last dip frame has left the queue, so the hold is never
newer than any queued frame without a search of the RAM. While a new head is
read from the RAM, the hold stays on the previous value. The hold can
therefore be older than the oldest frame for up to three cycles, and for as
long as a dip frame is queued. It is never newer.

Busy flags
----------

``o_busy`` of a channel is high one cycle after every cycle in which a frame
of the channel is pushed and taken or dropped, the queue holds frames (the
head under offer included), drops are still to be reported, a dispatched
frame is held for its stage-1 read or the armed list holds a frame or a
decision is being applied. The flag is registered to meet the output budget
of the unit. The cycle of delay lies well within the eight quiet cycles
that end draining, and the intake's busy flag covers a frame up to its push.
A dispatched frame is handed to its engine in the cycle it is accepted, and
the engine reports its own busy state from then on.

Why the bounds hold
-------------------

The arguments below use two facts of the cost model. The unload of a frame
never lasts longer than its stages (``U_j <= S_j * (N_j/8 + 16) + 32``), and
every cycle in which an engine holds a frame, from the accept to its
``frame_done``, is either a cycle of that frame's own work or a cycle in
which its stage 2 waits for the unload of the frame before it. A frame that
takes an engine with ``l`` unload cycles still to come waits at most
``l - N/8`` cycles, and ``l <= U_max``, so its time on the engine is at most
its stages plus ``max(0, U_max - N/8)``. Its own unload can then hold the
next frame on the engine for at most ``max(0, U - N_min/8)``, the last term
of its c. Both together are g.

Blocking term of the service bound. Let F be a head of reserved channel i
with credit, eligible from cycle t1 on and dispatched at D. From t1 no head
outside the reserved class takes an engine, because F is eligible, and every
frame dispatched before D is a reserved frame whose deadline is not later
than F's. Each engine holds at t1 at most one frame x that took it earlier,
and x holds it for at most ``g_x <= k_i`` more cycles, its stage-2 wait
included. Because heads outside the reserved class take engines during an
unload, x can be an unreserved frame that waits up to ``U_max - N_x/8``
cycles, which c_x does not contain and which C does not cover. Two raw 4096-point
unreserved channels show the difference. Each engine takes one of their
frames into the other's 2,048-cycle unload, so each stays busy 4,736 cycles
before its ``frame_done``, and two other reserved 64-point channels with
earlier deadlines then take both engines and wait another 2,040 cycles for
the raw unloads. F of a third 64-point channel is dispatched 6,880 cycles
after t1, while ``k_i = c`` gave a bound near 5,640. With ``k_i`` the largest
g the bound is 7,176.

With the frames dispatched between t1 and D in the set Y, whose c sum to at
most ``I = (C - c_i) + ceil(P_i * (A - R_i * c_i) / 65536)`` as in the
earliest-deadline argument of the service bound, three cases remain. When no
frame of Y goes to an engine, F takes the first engine that x releases, at
most ``g_x - max(0, U_x - N_min/8) <= k_i`` after t1. When Y uses one
engine only, F takes the other one, again within ``k_i``. When Y uses both,
both engines are busy from t1 to D, so ``2 * (D - t1)`` is at most the two
x terms plus the c of Y, and ``D - t1 <= k_i + I / 2``. In every case
``D - t1 <= k_i + I``, and with ``t1 - t0 <= W_i`` the bound B_i holds. A
frame of Y waits at most the unload term of the frame before it on its
engine, which that frame's g or c contains, so Y adds no waits of its own.

Wait bound of an unreserved channel. Let u be backlogged, unarmed and
without reservation, with its head from t0 on. Its predecessor can itself
have waited ``max(0, U_max - N_u/8)`` in an unload, so the head is eligible
from at most ``W_u + max(0, U_max - N_u/8)`` after t0, at t1. From t1 to
the dispatch D, no engine stays free, so the two engines do ``2 * (D - t1)``
cycles of work, which is at most the sum of

- the frames that hold the engines at t1, at most ``2 * G``,
- the reserved frames dispatched from t1 to D. Credit allows at most A of
  them per window, and ``D - t1`` touches at most ``(D - t1) / 65536 + 2``
  windows,
- the charges of every other channel j that takes part in the round robin. A
  reserved channel whose frames keep to its ``PERIOD`` has credit for every
  head, so it adds nothing here. A frame's engine time is
  its stages plus its wait, and the wait is covered by the c of the frame
  before it on the engine, which is counted in one of these terms.

Every deficit lies within ``Q_j + c_j`` of zero, because a frame is charged
only to a deficit of at least ``-Q_j`` and an addition stops at ``Q_j + c_j``.
From t1 on, u is eligible, so no quanta are added once its deficit is 0 or
more. Before that, k is the smallest value that brings some eligible head to
0, so every addition that leaves u short adds less than its remaining debt,
and the last one adds less than twice the debt (or one quantum for k = 0).
u's debt is at most ``Q_u + c_u``, so the additions before D sum to less than
``2 * (Q_u + c_u)``, at most ``n_u = floor(2 * c_u / Q_u) + 2`` quanta. The
engine cycles charged to another channel j between t1 and D are its deficit
at t1 (at most ``Q_j + c_j``) less its deficit at D plus its additions. Its
last frame was charged to a deficit of at least ``-Q_j``, so the charges before
that frame are at most ``(n_u + 2) * Q_j + c_j``, and the frame itself takes
the engine for at most g_j, together ``S_j``. This holds whether j was served
by deficit or in debt, and in any order. Solving ``2 * (D - t1) <= 2 * G + A *
((D - t1) / 65536 + 2) + sum S_j`` for ``D - t1`` gives V_u.

An eligible head is short at every addition, with a debt of at most
``Q_j + c_j``. If k = 0 the addition leaves it below ``Q_j``, and otherwise
2^(k-1) quanta did not cover its debt, so the addition leaves it below that
debt. Either way
the cut at ``Q_j + c_j`` does not act, and a channel that is eligible at an
addition receives it in full, which the share statement of the
specification needs.

The few cycles between an engine's ``frame_done`` and its next accept, and
the cycle in which an addition of quanta is made, lie within the setup term
of c, which the engine model of the testbench leaves partly unused (its
wheel wait is at most 14 cycles and its stage gaps at most 16). The
arguments were written for this design and checked by the assertions of the
testbench, not proved.

Limits
------

- ``R x PERIOD >= 65536`` alone does not keep a channel in the reserved class.
  Frames that arrive at exactly ``PERIOD`` but are dispatched late can place
  ``RESERVE`` + 1 dispatches in one window, and the last of them waits in the
  round robin. The testbench reserves two frames more than the period needs.
- A round-robin frame that takes an engine during an unload holds the engine
  for the rest of the unload beyond its stage 1, and a reserved head that
  becomes eligible meanwhile waits for it. The blocking term of the service
  bound counts this wait through g, so admission takes less reserved work in
  mixes with long unloads than before this rule.
- The unreserved wait bound V_u lies well above the waits seen, through the
  term of A where much is reserved and through the banks and debt limits of
  the other channels. The testbench measured at most 3,447 cycles in
  phases 5 and 6 against 109,544, at most 1,760 in phase 7 against 9,296 to
  11,024 (``test-sched_rand``) and at most 4,806 in the held case against
  31,777 (``test-sched_drr_held``). Before the deficits were bounded the
  bound was 6,832,108 in phase 5 and 3,057,224 in phase 7. It holds for a
  mix that does not change, and the testbench checks it only where the
  frame sizes are fixed.
- A channel enabled or raised in a window after a channel with frames taken
  was disabled, or a ``RESERVE`` was lowered below the frames taken, gets its
  credit only at the next window start, up to 65,535 cycles later.
- A channel that is held at an addition keeps receiving quanta only up to
  ``QUANTUM + c``. A channel held often, such as one of 64-point frames or
  one whose armed list stays full, stops there and takes what it can use,
  and two backlogged 64-point channels are served about alternately
  whatever their quanta.
- An armed frame stays in the armed list until its ``i_decided`` pulse. If a
  decision never comes, the channel stays busy.

Testbench
---------

``dv/units/sched/tb_sched.sv`` pushes random frames on eight channels and runs
two engine models that follow the ``eng_stat_t`` contract: a wheel wait of 0
to 14 cycles, stages of N/8 plus a random gap of up to 16 cycles, stage 2 held
until the previous result has unloaded, and an unload of one row a cycle (four
for raw bins), with an optional stall in one cycle of four. A decision model
pulses ``i_decided`` for each armed frame 1 to 64 cycles after its unload, in
frame order. The testbench runs these phases:

.. list-table::
   :header-rows: 1

   * - Phase
     - Traffic
   * - 1 to 4
     - Unreserved mixed sizes at moderate load, in overload with full
       queues, with enables toggled, and into disabled channels. Channels 3
       and 6 switch arming now and then, with a random ``PRE``
   * - 5
     - Four reserved channels (1024, 256, 4096 and 64 points, the last one
       armed) arriving no faster than their period, with two frames of
       margin in ``RESERVE``, and four unreserved channels of 512 points in
       overload. The reserved channels are disabled, get their reservations
       and are enabled between 12,288 and 16,383 cycles into a window
   * - 6
     - As phase 5, with channel 1 arriving twice as fast as its reservation
   * - 7
     - Four unreserved channels of 512 points in overload, channels 6 and 7
       with raw bins, whose charged cost is 1.44 times that of a trace frame.
       ``QUANTUM`` is 1024 unless ``+quantum`` sets it, and twice that on
       channels 5 and 7 with ``+weighted=1``
   * - 8
     - One armed channel with decisions up to 5,000 cycles late, beyond the
       trigger's bound, to fill the armed list
   * - 9
     - Load, a reset in mid-traffic with pushes during the reset, and a push
       in the first cycle after it
   * - Held case (``+held=1``, alone)
     - Channel 0 reserved at 1024 points every 4,096 cycles, channel 1 of
       64-point frames held by its own frames with ``QUANTUM`` 1024 (or
       ``+held_quantum``), and channels 2 and 3 of 1024 and 4096 points with
       ``QUANTUM`` 1024 and 3072, all three in overload, for 28 windows
   * - Long hold (``+long_hold=1``, alone)
     - Channel 0 armed at 256 points with ``QUANTUM`` 2048 and decisions up
       to 5,000 cycles late, so its armed list stays full for long
       stretches, beside channels 4 and 5 of 512 points with ``QUANTUM`` 1024
       and 2048 and channel 6 of 64 points, for 7 windows

Phases 5 and 7 and the two cases start with every channel disabled for four
cycles, so that no debt from frames of other sizes carries into the mix for
which the wait bounds are computed.

The testbench checks:

- in-order dispatch per channel, and that every pushed frame is dispatched
  or counted as dropped exactly once, before and after the reset,
- the queue-full drops and the ``frame_queued`` events,
- the first engine rule at every ``frame_done``. With stalls, a frame that
  finishes before its predecessor's unload ends must do so by at most the
  stall cycles of that unload, counted in the engine model, and by at most
  the stall cycles from three cycles before its own accept on,
- at every accept of a round-robin frame into an unload longer than its
  stage 1, that no reserved head had been free to go for 8 cycles, and that
  at least one such accept happened,
- the class of every dispatch against a credit model of the Scheduling
  section (grants at window starts, enables and ``RESERVE`` changes, the
  spent mark), except within 4 cycles after a window start or a change of
  the channel's enable or ``RESERVE``, where the class was fixed at the
  offer,
- that the first dispatch of each of the four channels enabled inside a
  window in phase 5 is reserved,
- the deadline order of every reserved dispatch against each reserved head
  that has waited 8 cycles with its predecessor unloaded,
- the longest head-to-dispatch wait of each reserved channel against B_i,
  computed from the Admission formula for the phase's mix, both in the
  testbench and by the concurrent assertion of ``hth_formal_sched_bound``
  (which is off in the stall test, where the testbench adds the stall
  cycles to the bound),
- that the channel arriving too fast takes exactly ``RESERVE`` reserved
  dispatches in every full window and that the other reserved channels lose
  no frame and keep their bound,
- the longest head-to-dispatch wait of each unreserved channel in phases 5
  to 7 and in the two cases against V_u of the Scheduling section for the
  mix, in the
  testbench (with the stall cycles added in the stall test) and by a second
  instance of ``hth_formal_sched_bound`` (off in the stall test),
- the engine cycles served to each round-robin channel in phase 7, counted
  in charged costs and divided by the channel's quantum, within 10% of their
  mean,
- the turn of every round-robin offer against the rule of the Scheduling
  section, read from the scheduler's eligibility and deficits two cycles
  before the offer,
- every deficit in every cycle: at least minus ``QUANTUM`` and the largest
  charge of the channel's last round-robin frame, at most ``QUANTUM`` plus
  the largest charged cost (20,233), and at most ``QUANTUM + c`` while the
  mix is fixed (phases 5 to 7 and the two cases),
- in the held case, the engine cycles of channels 2 and 3 within 5% of 1:3
  over the whole run and over its last quarter, at least 640 frames of 1024
  points, and at least one addition of quanta that found a held channel
  with a deficit,
- in the long-hold case, the engine cycles of channels 4 and 5 within 5% of
  1:2, that the armed list filled and that the held channel banked more
  than its quantum,
- with ``+wrap=1``, phases 5 and 6 run across the wrap of the 24-bit time,
  and at least one reserved deadline wraps,
- the hold in every cycle (never missing, never newer than the oldest frame,
  never older than the oldest of the last four cycles or a queued dip,
  released within three cycles of the last frame),
- ``o_busy`` one cycle after every cycle in which the model holds a queued
  frame, a drop still to be reported, a dispatched frame before its stage-1
  read or decision, or a push, and low after the drain,
- that no engine stays idle for 12 cycles while a head has been free to go
  for 12 cycles (enabled, not under offer, room in the armed list, and its
  predecessor unloaded or unloading for at least 12 cycles less than the
  head's shortest compute time), outside the 12 cycles after a window start,
- the charge of every round-robin frame against the Admission formula for
  its N and kind, the histogram share and the scheduler's ``N_min``, once
  ``N_min`` has held for eight cycles, with at least one raw frame checked
  when the share is on,
- no offer during the reset, and the push in the first cycle after it.

.. list-table::
   :header-rows: 1

   * - Make target
     - Setting
     - Figures
   * - ``test-sched_rand``
     - seed 1
     - ``sched_resv_wait_chN`` and ``sched_oversend_wait_chN``, the longest
       wait of each reserved head against B_i, ``sched_free_wait_chN``, the
       longest wait of each unreserved head against V_u, and
       ``sched_drr_share``
   * - ``test-sched_rand_s2``
     - seed 2
     - as above
   * - ``test-sched_stall``
     - seed 3, unloads stall one cycle in four, and a phase in which one
       channel is backlogged with raw 4096-point frames, so that each
       successor is picked while its predecessor still computes and races
       the predecessor's stalled unload. The phase fails with fewer than 10
       frames that finish early (43 at seed 3, 48 at seed 4 in
       ``test-sched_stall_s4``)
     - as above, and ``sched_early_finish_max``, the most cycles a frame
       finished before its predecessor's unload ended
   * - ``test-sched_wrap``
     - seed 4, reserved phases across the time wrap
     - as ``test-sched_rand``
   * - ``test-sched_resv_raw``
     - seed 5, raw frames of 2048 points as the background of phases 5 and 6
     - as ``test-sched_rand``
   * - ``test-sched_resv_raw_share``
     - as ``test-sched_resv_raw`` with ``i_hist_share`` high, so raw frames
       are charged the unloads for the share on
     - as ``test-sched_rand``
   * - ``test-sched_rand_share``
     - seed 7, ``i_hist_share`` high
     - as ``test-sched_rand``
   * - ``test-sched_drr_small_quantum``
     - seed 4, ``QUANTUM`` 512 in phase 7, below the largest charged cost
       (624)
     - as ``test-sched_rand``
   * - ``test-sched_drr_weighted``
     - seed 2, ``QUANTUM`` 1024 and 2048 in phase 7
     - as ``test-sched_rand``
   * - ``test-sched_drr_held``
     - seed 7, held case
     - ``sched_held_share`` and ``sched_held_share_last``, the engine cycles
       of channel 3 against three times those of channel 2 in permille,
       ``sched_held_free_wait_chN`` against V_u and
       ``sched_held_resv_wait_ch0`` against B_i
   * - ``test-sched_drr_held_big``
     - seed 8, held case with ``QUANTUM`` 16384 on channel 1, 36 windows.
       The round robin before the bounded deficits failed it, with deficits
       down to -130,048 and about 100 permille of 1:3 by the middle of the
       run
     - as ``test-sched_drr_held``
   * - ``test-sched_drr_long_hold``
     - seed 9, long hold
     - ``sched_hold_share``, channel 5 against twice channel 4 in permille,
       ``sched_hold_bank_ch0``, the largest deficit of the held channel
       against ``QUANTUM + c``, and ``sched_hold_free_wait_chN`` against V_u

The table below lists deliberate test bugs of the round robin. Each is
applied to a copy of the design by ``dv/units/sched/run_delay_bugs.sh`` and
run in ``test-sched_drr_long_hold``, to show which delays the wait bound
check catches. None of them is a switch in the design.

.. list-table::
   :header-rows: 1

   * - Bug
     - Edit in the copy
     - Longest wait of channel 4 against V_u
     - Caught by
   * - ``starve_ch4``
     - Channel 4 is picked only when no other head is eligible
     - never dispatched, against 10,820
     - the wait bound assertion, the turn-order check and
       ``a_pick_deficit_first``
   * - ``skip8_ch4``
     - Channel 4 receives one addition of quanta in eight
     - 17,421 against 10,820
     - the wait bound, in the testbench and the assertion
   * - ``skip2_ch4``
     - Channel 4 receives one addition of quanta in two, a delay of about
       one round
     - 3,924 against 10,820
     - not the wait bound. The 1:2 share check and ``a_jump_reaches`` fail

