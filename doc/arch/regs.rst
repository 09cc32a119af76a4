Registers
=========

The register block (``hth_regs``) is the APB4 slave. It holds every channel's
enable, draining state, static fields, shadow and committed sets (with their
histogram and zoom fields), reservation fields, event bits and counters. It checks enables, commits and reservations,
including admission, and forwards coefficient and mask writes. The register
map and its rules are those of the interface specification. This page covers
how the block implements them.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - ``hth_regs``
     - Access sequence, register storage, execution of writes, interrupt
   * - ``hth_regs_pkg``
     - Offsets, event and counter positions, packing of register words
   * - ``hth_regs_gather``
     - The addressed channel's fields, partition overlap (frame store, trace
       store and histogram store) and coefficient users
   * - ``hth_regs_check``
     - Configuration checks of an enable or commit, with the histogram checks
   * - ``hth_regs_adm``
     - Admission engine and the sums shown in ``ADM_USED`` and ``ADM_BEATS``
   * - ``hth_regs_adm_terms``
     - Terms of the channel under test, from both of its sets
   * - ``hth_regs_hold``
     - The old set of each channel after a running commit that admission checked
   * - ``hth_regs_hist_hold``
     - Hold of a pending histogram change while the histogram unit rebuilds
       the pages
   * - ``hth_regs_drain``
     - Draining state of each channel
   * - ``hth_regs_evt``
     - Event bits and counters
   * - ``hth_regs_read``
     - Read multiplexer

Access timing
-------------

The block serves one access at a time. It latches the transfer in the first
cycle of the access phase, gathers the addressed channel's fields in the
second, runs the configuration checks in the third and decides in the fourth
whether the access needs the admission engine. An access that does not is
executed in the fifth cycle, and ``PREADY`` rises in the sixth. A coefficient
or mask write waits in addition for ``i_coef_wr_ready`` or
``i_mask_wr_ready``, and an assertion requires that to come within 24 cycles.

An enable, a commit, a reservation write or a read of ``ADM_USED`` or
``ADM_BEATS`` that needs the engine waits for it before it executes. A read
of the sums completes in 24 cycles and a checked write in 84, as measured by
``make test-regs_adm`` (``regs_adm_sums_read_max`` and
``regs_adm_checked_access_max``). Assertions in ``hth_regs`` require every
access to complete within 160 cycles and every access other than a checked
write within 32. The engine is reset with the rest of the block, so a check
cut by a reset changes nothing.

The block's logic takes its reset from an ``hth_rst_dist`` of two stages, so
no path starts at ``i_rst_n`` except the one to ``PREADY``. The logic enters
reset one cycle after ``i_rst_n`` falls and leaves it at E2, the second edge
after E0 (see Reset in the interface specification). ``PREADY`` is the
registered ready ANDed with both ``i_rst_n`` and the distributed reset, so it
is low while either is asserted. An access whose access phase starts before
E2 is latched at E2 and completes like any other access, with ``PREADY`` at
E7 for a plain access.

The decision on a write (its configuration refusal, and whether its channel
drains) is registered in the fourth cycle and used at the execution. A
drain that ends in between cannot turn an enable refused for draining into
one that skips the engine.

Enable and commit
-----------------

A write to ``CTRL`` is checked as a whole. A write refused for its
configuration changes nothing and sets ``CFG_ERR``, with one exception: a
write that clears ``ENABLE`` of an enabled channel and sets ``COMMIT`` still
disables the channel, and only the commit is refused. A write that passes the
configuration checks and needs admission is then checked by the engine, and a
refusal changes nothing and sets ``ADM_REFUSED``.

.. list-table::
   :header-rows: 1

   * - Write
     - Channel
     - Effect
   * - COMMIT
     - disabled
     - The shadow set is copied at once and ``o_rearm`` pulses
   * - COMMIT
     - draining
     - Refused with ``CFG_ERR``
   * - COMMIT
     - enabled
     - ``o_commit_req`` rises and stays high until ``i_commit_ack``, which
       copies the shadow set on the same edge. ``o_rearm`` pulses one cycle
       later. A change of N, HOP, RAW, P, ARM, PRE, ZOOM_EN or LOG2D is
       checked by admission first
   * - ENABLE 0 to 1
     - disabled
     - Checked by admission. ``o_ch_reset`` and ``o_rearm`` pulse, the
       counters and ``CONS_IDX`` are cleared
   * - ENABLE 0 to 1
     - draining
     - Refused with ``CFG_ERR``
   * - ENABLE and COMMIT together
     - disabled
     - The commit is applied first and the enable is checked against the new
       set
   * - ENABLE 1 to 0
     - enabled
     - ``o_enable`` falls with the access and the channel drains. A pending
       commit is applied at once, as on a disabled channel
   * - ENABLE 1 to 0 with COMMIT
     - enabled
     - The channel is disabled as above, including a pending commit, and the
       commit written with it is refused with ``CFG_ERR``
   * - RESTART
     - any
     - ``o_restart_req`` pulses

A commit is checked on the shadow set and a plain enable on the committed set.
Besides the rules of the specification, the configuration checks refuse an
armed set with RAW set. An enable, or a commit on an enabled channel, is
refused when its frame is larger than its frame store partition (``N > 512 *
COUNT``), and when its set is armed and either needs a capture window of more
than ``CAP_SIZE`` bytes or has more frame and PRE samples than the partition
holds (``N + PRE > 512 * COUNT``). The window needed is ``64 + 16 *
ceil((PRE + POST) / 4)`` bytes. These compares run in the check stage beside
the other checks, so they add no cycle to the access. A commit thus never
puts in force a set that the enable would refuse, and an assertion in
``hth_regs`` requires that the committed set of every enabled channel, and a
pending set, fit its partition. For an armed set the frame compare is implied
by the ``N + PRE`` compare. A set that fails the
partition compare gets ``CFG_ERR`` alone, even when admission would refuse it
too, because admission runs only after the configuration checks pass. The
partition overlap check compares the frame store and trace store partitions
with those of every other enabled or draining channel, and a coefficient
write is refused when an enabled or draining channel uses the entry.

A set with LOG2D above 8 is refused at every commit, and a plain enable checks
the committed zoom set in the same way. ``hth_regs_gather`` registers the
zoom set that the access checks beside the other fields, and whether the
shadow set changes ZOOM_EN or LOG2D, which makes a running commit run the
admission check.

An enable is refused unless ``RING_BASE`` is a multiple of
``min(2^SLOT_LOG2, 4096)``. The check stage masks the low 12 bits of the
base with the slot size, so it adds no cycle. The histogram ring and the
capture window keep the rule of a multiple of 64 (see Rings in the interface
specification).

A set of 8192 points passes the window check only with an even
``WIN_TABLE`` and ``WIN_BASE`` 0, and for smaller N the check is ``32 *
WIN_BASE + N/2 <= 2048`` as before. The coefficient check counts such a set
as using every entry of tables ``WIN_TABLE`` and ``WIN_TABLE + 1``, which it
finds by comparing bit 1 of the table numbers. LOG2P above 12 is refused
for every N.

Admission
---------

The engine checks the state that the request would make. Every enabled or
draining channel is counted, and the target of an enable is counted too. Each
counted channel takes its committed set, or its shadow set while a commit is
pending, because that set is in force from its next frame. The target of a
commit takes its shadow set and the target of a reservation write takes the
written value. A read of ``ADM_USED`` or ``ADM_BEATS`` runs the sums on the
state in force instead, with the committed set of every counted channel.

The engine reads the channels through a multiplexer on the live registers.
No register write can happen during a check, and a commit that the intake
acknowledges during a check leaves the set under test unchanged. The counted
channels are sampled when the check starts, so a channel whose draining ends
during a check is still counted.

Old sets
~~~~~~~~

``hth_regs_hold`` keeps, for each channel, the old set that the
specification counts after a running commit that changes N, HOP, RAW, P,
ARM, PRE, ZOOM_EN or LOG2D, the fields that admission checks. Of the zoom
fields it keeps only the chain latency that admission counts,
``ZOOM_CHAIN_LAT[LOG2D]`` for a set with ZOOM_EN 1 and 0 otherwise, and an
envelope takes the larger of the two.
When the intake acknowledges such a commit, the committed set before the
copy becomes the old set, together with its LOG2N as the smallest N. A
further such commit while an old set is kept widens it to the envelope
(largest LOG2N, LOG2P, HOP and PRE, RAW or ARM of either, smallest N of
either). In the next cycle the block takes ``i_arm_seq``, which the intake
sets to the sequence number of the frame that took the commit. The old set
stops counting in the cycle after an engine accepts a frame of the channel
(``i_disp_valid`` and ``i_disp_ready``) whose sequence number is at or after
that one, compared in wrapped 32-bit arithmetic. Frames of one channel are
dispatched in order, so every older frame has then been dispatched or
dropped. A disable, and an enable, clear the old set.

The old set must not change in the middle of a check, because the sums and
bounds passes read the channels at different times. A dispatch that ends an
old set while the engine is busy is therefore remembered and applied in the
first cycle after the check, and an assertion checks that no old set ends
during a check. An acknowledge during a check changes nothing that the
check sees: before it the channel's pending set is counted with the
committed set as its old set, and after it the same two sets are counted as
the committed and the old set.

Each counted channel enters the engine with its current set (committed, or
shadow while a commit is pending or under check) and, when it has one, its
old set. A shadow set that changes one of those fields has the committed set as
its old set, widened by a kept old set. The target of an enable has none.
Both sets take part in ``N_min`` and ``U_max``. ``hth_regs_adm_terms``
derives c, U, g, b, W, the hold time constant and ``N + a PRE`` of both sets
in one cycle, registers them, and takes the larger of each (and the larger
HOP and chain latency) in the next. The latency constant ``c + U + 64 + 3b +
Z``, with ``Z = ZOOM_PASS_LAT`` plus the chain latency, and the partition
slack are formed from the merged terms. This stage adds one cycle to each
pass.

Unload and widths
~~~~~~~~~~~~~~~~~

A trace unload is N/8 cycles. The raw unload depends on N, on the smallest
N of the mix and on the histogram share. It is a pair of tables in
``hth_pkg`` (``RAW_UNLOAD_OFF`` and ``RAW_UNLOAD_ON``), indexed by
``log2(N_min)`` and ``log2(N)`` and read through ``charged_unload``, which the
scheduler's charges use too, so both take the same values. The values are those
of the admission rules that the DMA's port model gives, and
``dv/units/dma/raw_unload.py`` prints them. Because every unload depends on
``N_min``, the engine finds ``N_min`` in its first cycle, through a tree of
three levels of compares over the eight channels, looks up each counted
channel's unload with it in the second, keeping the larger of the channel's
two sets, and takes ``U_max`` from the eight registered values in the third
through a tree of the same shape. The kind and target of the check are
decoded into one set of select bits per channel when the check starts, so
the channel compare is not repeated on the way to ``N_min``. ``hth_regs_adm_terms``
looks up the unload of the selected channel with the registered ``N_min``
and share.

.. list-table:: Admission fields
   :header-rows: 1

   * - Value
     - Largest value
     - Field width
   * - c (COST register fields, ``COST_W``)
     - 20,233
     - 15
   * - g
     - 32,138
     - 15
   * - W
     - 25,994
     - 15
   * - U
     - 12,929
     - 14
   * - b
     - 4,100
     - 13
   * - Latency constant ``c + U + 64 + 3b + Z``
     - 41,909, that of raw 8192-point frames with ``ZOOM_PASS_LAT`` (9)
       and ``ZOOM_CHAIN_LAT_TOP`` (400)
     - 17
   * - Histogram term of the latency
     - 1,552
     - 11
   * - Hold time constant, of an envelope with RAW and ARM
     - 30,288
     - 16
   * - A, sum of ``R c``
     - 298,370,720
     - 29
   * - Q, sum of ``R b``
     - 67,141,600
     - 28
   * - C, sum of c
     - 145,760
     - 18

The largest values are those of 8192-point raw frames beside a 64-point
channel with the histogram share on, with ``RESERVE`` 2047 on all eight
channels for the sums. Each term
is computed 32 bits wide and narrowed, and assertions in
``hth_regs_adm_terms`` and ``hth_regs_adm`` check that every term, sum and
bound fits its field.

.. list-table:: Engine passes
   :header-rows: 1

   * - Pass
     - Cycles
     - Work
   * - Smallest N
     - 1
     - The smallest counted N
   * - Unloads
     - 1
     - The larger unload of each channel's two sets, by that N and the share
   * - Largest unload
     - 1
     - ``U_max`` from the eight channel unloads through a tree of compares
   * - Sums
     - 13
     - One channel a cycle: cost c, cost with unload wait g, record beats b,
       the products R c and R b, then A, Q, C, the two largest g with the
       channel of the largest, and the largest b
   * - Bounds
     - 60
     - One channel every seven cycles: R c and R P, then P (A - R c), then
       B, then L and the rate rule, then HOP T and the partition slack
       times P
   * - Decision
     - 1
     - A and Q against their limits, with the refusals of every reserved
       channel

Two multipliers of 20 by 23 bits are shared by the passes. Each has
registered operands and a registered product, so a product takes one full
cycle. A channel's bound pipeline is ten cycles long, and the next channel
enters it seven cycles later, after the last use of the first channel's
terms. The blocking term k of a channel is the second largest g when the
channel holds the largest, and the largest otherwise, with ``g = c +
max(0, U_max - N/8)``. A value equal to the largest moves into second place,
so two channels of equal largest g each take the other's. B is added in two
steps. Its terms other than the round-up are added in the cycle before the
product ``P (A - R c)`` is ready, and the round-up is added to them in the
next. The rate rule ``(R - 1) P >= 65536 + B`` is compared as ``R P - 65536 -
P >= B``, because R P is still in the second product when B is ready. The
left side, the latency terms other than B and the limits of the latency and
queue rules are registered in the cycle in which B is added, so only the
compares with B are left for the cycle after. The histogram term of the latency, ``16 * ceil(3 (b_max + b) / 256)``
while the share is on, is registered in the fourth cycle of a channel's
bound pipeline from the largest record and the channel's own, with an add
and shifts. The cross-multiplied compares need no division. The round-up of
``P (A - R c) / 65536`` is an add and a shift. When ``A - R c`` exceeds 17
bits, A is over its limit anyway, so the engine clamps it to keep the
multiplier narrow. The longest checked access is 84 cycles. The compare ``512 COUNT P >= (N + a PRE) P + HOP T`` is
formed as ``(512 COUNT - N - a PRE) P >= HOP T``, and a negative left factor
refuses the channel.

``ADM_USED`` and ``ADM_BEATS`` saturate at 2^17 - 1. A check writes neither,
because an admitted commit is not in force until the intake takes it.

Histogram share
~~~~~~~~~~~~~~~

The engine takes the histogram share as one bit when a check starts and
holds it to the end. The share is on when a counted channel has HIST_EN 1 in
its committed set, or in its shadow set while a commit is pending, and while
any channel, counted or not, has ``STATUS.HIST_BUSY`` set, because its last
histogram record still takes the port. The target of a commit counts with
either of its sets, because the committed set stays in force until the
intake takes the commit, and the target of an enable counts with the set
that the enable checks. A read of ``ADM_USED`` or ``ADM_BEATS`` takes the
share of the state in force in the same way. The share selects the raw
unload table and adds the histogram term to the latency.

``o_hist_share`` is the share of the state in force, registered, for the
scheduler's charges. The ``COST`` registers read with the same register, so
they show the raw cost of the share in force, each for a mix whose smallest
N is its own N.

An enable always runs the engine. A commit on an enabled channel runs it
when it changes N, HOP, RAW, P, ARM, PRE, ZOOM_EN or LOG2D, and also when it
turns HIST_EN on, because the share can then turn on for every counted channel. A commit
that turns HIST_EN off is not checked, because it can only lower the terms.

The engine limit is the parameter ``ENGINE_LIMIT`` of ``hth_regs_adm``, whose
default is the specification's 117,964. The clamp of ``A - R c`` and the
widths of the bound and the second multiplier operand follow it, so at the
default the engine is the one described above. The block never sets the
parameter. The admission testbench runs a second engine with a raised limit
(see Testbenches).

Draining
--------

A disable that executes sets the channel's draining bit on the same edge on
which ``o_enable`` falls. The bit clears after ``i_ch_busy`` of the channel
has been low for eight cycles in a row, counted from the cycle after the
disable. While it is set, ``STATUS.DRAINING`` and ``CH_STATE`` bit 8 + ch read
1, static writes, reservation writes, commits and an enable of the channel
get ``PSLVERR`` and ``CFG_ERR`` and change nothing, the channel's partitions
block overlapping enables and its reservation counts in admission. A static write to an enabled channel gets
``PSLVERR`` alone, as before.

At 8192 points draining still ends within the specification's 32,768
cycles for a memory that takes every beat at once. The longest case is a
raw 8192-point frame of the channel taken by an engine whose raw 8192-point
unload of another channel has just started. Its stage 2 waits for that
unload, up to about 6,200 cycles with the port shared three ways, then
stages 2 to 7 take about 6,240 cycles, and its own record leaves the queue
within about 12,400 cycles of its unload's start. A beat-by-beat model of
the arbitration described in the output path notes, with both other
sources always holding a burst, puts the last beat at 24,809 cycles after
the disable, which leaves about 7,900 cycles for the last response and the
eight quiet cycles. With the histogram share on, a histogram burst after
every 16 grants of the other sources, the last beat comes 26,264 cycles
after the disable. The model is ``dv/units/regs/unload_model.py``, which you
run from the repository root. It also checks the raw unload charges of the
register package against its own unloads. A raw 8192-point unload from an
empty queue takes 6,197 cycles against a charge of 6,696, and every frame
kind that follows it on the same engine ends within the leading frame's
charge for the mix of the two. For every N and smallest N, with the share
off and on, it keeps a queue full of the costliest content of Unload (a
filling kind, and the draining kind wherever the queue stays full without
the filling one) and then unloads a raw frame after its stages. Every such
unload stays within its charge less the part for a following trace frame,
the closest at 302 cycles of 443 (N = 256 beside 128 points, share off), and
a raw 4096-point unload beside 64-point frames takes 6,222 cycles against
9,700 with the share on. The model is not part of the test suite, and no
simulation drains a channel at 8192 points from this unit. ``make
test-regs_unload_tables`` recomputes the closed-form charges of Unload in
simulation and checks every entry of the package against them.

Table and mask writes
---------------------

A write to the table or mask region is forwarded as ``coef_wr_t`` or
``mask_wr_t`` with the pair index, the whole data word and a two-bit
``entry_en``. Bit 0 enables entry 2i and is set when strobes 1:0 are both
set, and bit 1 enables entry 2i+1 in the same way from strobes 3:2. The
window unit and the trace store write only the enabled entries through the
RAM bit masks. A write that enables no entry is not forwarded and completes
without an error. The in-use check of a coefficient write looks only at the
enabled entries.

Histograms
----------

The histogram fields are kept beside the frame's fields, not in them. Each
channel has a shadow and a committed ``hist_cfg_t`` (``HIST_CFG`` and
``HIST_PERIOD``), a static ``hist_static_t`` (``HIST_PART``,
``HIST_RING_BASE`` and ``HIST_RING_CFG``) and ``HIST_CONS_IDX``, so
``shadow_cfg_t`` and the frame descriptor keep their width. Every commit
copies both sets on the same edge, and ``o_hist_cfg`` and ``o_hist_static``
are the committed and static registers. ``HIST_CONS_IDX`` is cleared by an
enable, like ``CONS_IDX``.

.. list-table:: Histogram ports
   :header-rows: 1

   * - Port
     - Use
   * - ``o_hist_cfg``, ``o_hist_static``
     - Committed histogram set and static histogram fields
   * - ``o_hist_take``
     - One-cycle pulse in the cycle after the intake takes a commit of an
       enabled channel, when ``o_hist_cfg`` already shows the new set
   * - ``o_hist_share``
     - Histogram share in force, registered (see Admission)
   * - ``i_geom_busy``
     - The histogram unit's rebuild of a channel's pages, which holds a
       pending change of HIST_EN, LOG2R, STEP or FLOOR
   * - ``i_hist_busy``
     - ``STATUS.HIST_BUSY``, which holds the channel's histogram partition
       and ring, and a commit that turns HIST_EN on
   * - ``o_hist_cons_idx``, ``i_hist_prod_idx``
     - Indices of the histogram ring
   * - ``i_persist_evt``, ``i_dma_hist_evt``
     - Histogram events and counts

``hth_regs_hist_hold`` holds a commit with registers of its own, so that
``o_commit_req`` stays a function of registers and no path runs from
``i_geom_busy`` to it. It registers ``i_geom_busy`` and ``i_hist_busy``.
While the registered rebuild busy is high, ``o_commit_req`` is low for a
pending set that differs from the committed one in HIST_EN, LOG2R, STEP or
FLOOR. A pending set that turns HIST_EN on is held in the same way while the
registered ``STATUS.HIST_BUSY`` of its channel is set.

The registered busy alone covers the start of a rebuild. Call t the cycle
in which the intake takes a commit that changes the geometry. The histogram
unit raises ``i_geom_busy`` in one of the cycles t + 1 to t + 3, which an
assertion in ``hth_regs_hist_hold`` requires, so its register is high by
t + 4. At t the committed set becomes the shadow set, so a further change
needs a shadow write, and a shadow write that executes while the commit is
still pending, at t or before, is refused. The write executes at t + 1 at
the earliest, and the commit write that follows it is latched no earlier
than two cycles after that execution, even by a master that skips the setup
phase. It then takes three more cycles to execute and sets
``CTRL.COMMIT`` at its end, so the request of the new change rises at
t + 7 at the earliest, after the registered busy. A commit write executed
at t itself keeps the request pending, but with the shadow set equal to the
committed one, so it asks for no change. An assertion in ``hth_regs``
(``a_geom_request_late``) checks that no request of a geometry change rises
in the four cycles after such a take, so the block keeps no wait flag for
those cycles.

A held commit stays pending, with ``CTRL.COMMIT`` and
``STATUS.COMMIT_PENDING`` reading 1, and it is taken only when the intake's
acknowledge meets a raised request. A change of PERIOD alone, or of fields
outside the histogram, is not held. A disable applies a held commit at once,
as it does any pending commit, and gives no take pulse. ``o_hist_take`` is
registered from the taken commit, in the same cycle as ``o_rearm``.


Assertions in ``hth_regs`` require that no request is raised while it is
held and that every take pulse follows a taken commit with the new set on
``o_hist_cfg``.

The histogram checks run beside the other configuration checks in the same
cycle, on the set that the access checks (the committed set for a plain
enable, the shadow set otherwise), so they add no cycle. A set with
HIST_EN 1 needs LOG2R 4 to 8, PERIOD at least 1, RAW 0 and LOG2P at most 10
at every commit and enable. At an enable, and at a commit on an enabled
channel, it also needs ``W R <= 1024 COUNT``, a histogram slot of at least
``64 + 2 W R`` bytes, a valid histogram partition and ring, and no overlap
with the histogram partition of another channel that holds one. A channel
holds its partition while its ``STATUS.HIST_BUSY`` is set, and while it is
enabled or draining with HIST_EN 1 in its committed set or in a pending one.
``hth_regs_gather`` compares the partitions in the gather cycle, as it does
for the frame store and trace store. An enable is refused while the
channel's own ``STATUS.HIST_BUSY`` is set, with or without a histogram.
Every refusal gets ``PSLVERR`` and ``CFG_ERR``, and a set without HIST_EN is
not checked against any histogram field.

A write to ``HIST_PART``, ``HIST_RING_BASE`` or ``HIST_RING_CFG`` is refused
like any static write, with ``PSLVERR`` alone on an enabled channel and with
``CFG_ERR`` while the channel drains. It is also refused with ``PSLVERR`` and
``CFG_ERR`` while ``STATUS.HIST_BUSY`` is set. ``STATUS.HIST_BUSY`` is
sampled with the draining state in the decision cycle.

Zoom
----

Each channel has a shadow and a committed ``zoom_cfg_t`` (``ZOOM_CFG`` and
``ZOOM_FREQ``), kept beside the frame's fields like the histogram fields.
Shadow writes are refused while a commit is pending, and every commit copies
the zoom set on the same edge as the other sets. The registers read back as
written, with LOG2D stored in full so that a value above 8 reads back and is
refused at the commit.

.. list-table:: Zoom ports
   :header-rows: 1

   * - Port
     - Use
   * - ``o_zoom_shadow``, ``o_zoom_cfg``
     - Shadow and committed zoom sets, to the intake, which compares them
       at a frame start, and to the zoom unit, which takes the committed set
       at a restart
   * - ``i_zoom_sat``
     - One cycle for each zoomed sample of the channel that saturated
   * - ``i_zoom_restarts``
     - The intake's restart count of the zoom set it stores, read in
       ``ZOOM_STATUS``

Events and counters
-------------------

Each unit's ``ch_evt_t`` reaches the event bits and counters one cycle after
the pulse. The counters add the events of all five sources in a cycle (intake,
scheduler, trigger, DMA and frame store), so two events in one cycle count
twice, and they wrap at 32 bits. A set wins over a write-1-to-clear in the
same cycle. ``o_irq`` is registered.

.. list-table::
   :header-rows: 1

   * - Event bit
     - Source
   * - REC_DONE, TRIGGER, SAMPLE_DROP, REC_DROP, AXI_ERR, DISCARD
     - The field of the same meaning from any source
   * - CAP_DONE
     - ``cap_done`` from any source (the DMA sends it)
   * - CAP_SKIPPED
     - ``cap_skipped`` from any source (the frame store and the trigger send
       it)
   * - FRAME_DROP
     - A nonzero ``frame_drop`` from any source
   * - CFG_ERR
     - ``cfg_err`` from any source, a refused enable or commit, a static
       write, reservation write, commit or enable while draining, and a
       refused table write (on every channel that uses the entries)
   * - ADM_REFUSED
     - A reservation write, enable or commit refused by admission
   * - HIST_DONE, HIST_DROP
     - ``record_done`` and ``record_drop`` of either ``hist_evt_t`` source
       (the DMA sends them)
   * - HIST_SKIP
     - ``frame_skip`` of either ``hist_evt_t`` source (the histogram unit
       sends it)
   * - HIST_FREE
     - ``freed`` of either ``hist_evt_t`` source (the histogram unit sends it)
   * - ZOOM_SAT
     - ``i_zoom_sat`` of the channel (the zoom unit sends it)

The histogram events come on two ``hist_evt_t`` inputs, ``i_persist_evt``
and ``i_dma_hist_evt``, added up like the other sources. ``HIST_SKIPS``,
``HIST_RECORDS`` and ``HIST_DROPS`` count ``frame_skip``, ``record_done`` and
``record_drop``, and they are cleared by an enable like the other counters.
``CAPTURES`` counts ``cap_done`` and ``CAP_SKIPS`` counts ``cap_skipped``.
``ZOOM_SATS`` counts the cycles of ``i_zoom_sat``, one for each saturated
zoomed sample, one cycle after them like the other counters, and it is
cleared by an enable. ``ZOOM_STATUS`` reads ``i_zoom_restarts`` of the
channel.
``STATUS.ARMED`` reads 1 while the channel is enabled, its committed ARM is 1
and ``i_fired`` is low. ``STATUS.CAPTURE_ACTIVE`` is ``i_cap_active`` and
``STATUS.HIST_BUSY`` is ``i_hist_busy``. A
write to a read-only register in the map completes without an error and
changes nothing.

Testbenches
-----------

``dv/units/sched/tb_regs.sv`` (``make test-regs_rules``) checks the reset
values, ID, VERSION, the COST table, unmapped addresses, reserved bits and
strobes, refused enables and commits for every configuration check,
pending commits and their acknowledge, refused shadow and static writes,
partition overlap, coefficient and mask writes, writes to read-only
registers, counters and the interrupt, set-over-clear of event bits, the
clearing of counters on enable, arming with raw bins, the capture window
check at enable and commit, the capture events and counters,
``STATUS.CAPTURE_ACTIVE``, the reservation writes, commits and disable
with a commit of a draining channel, and ``N + PRE`` of an armed set
against its two-granule partition. That last case takes PRE at the edge and
one sample past it at an enable, at commits of a 64-point and a 128-point
set on the enabled channel and at an enable written with a commit, and an
unarmed set with PRE 30000. It then checks running commits against the frame
store partition on an unreserved channel of one granule: commits of 1024 and
2048 points are refused with ``CFG_ERR`` alone, leaving the committed set in
force, nothing pending and the shadow set writable, and a commit of 512
points is accepted. The same channel armed with PRE 0 is refused at 1024
points with its armed set kept, and accepted once it has two granules.

The same testbench resets the block and starts an access in the first cycle
out of reset, a read and a write each with its setup phase at E0 and with
its setup phase in reset, and requires ``PREADY`` at E7 and the right data.
It checks the zoom registers: their reset values, fields, reserved bits and
strobes, writes to the read-only copies, the unmapped offsets beside them, a
commit with LOG2D 9 refused with ``CFG_ERR`` on a disabled and on an enabled
channel with the committed set kept, a commit with LOG2D 8 read back from
0xA8 and 0xAC and on ``o_zoom_cfg``, a running zoom commit that is pending
with its shadow writes refused until the acknowledge, ``ZOOM_SATS`` of two
channels with saturations in one cycle, the ``ZOOM_SAT`` event with its
interrupt and its clear, the counter cleared by an enable, and
``ZOOM_STATUS``. Last, it enables a channel with ring bases at and off the
alignment of slots of 128 bytes, 1 KB, 4 KB, 8 KB and 1 MB, the last two of
which need only a multiple of 4 KB. It reports ``regs_access_max`` (target
32 cycles or less) and ``regs_checked_access_max`` (target 160 or less).

``dv/units/regs/tb_regs_hist.sv`` (``make test-regs_hist``) checks the
histogram registers. It covers the reset values, reserved bits and byte
strobes of every histogram register, the committed copies, ``HIST_PROD_IDX``
and ``HIST_CONS_IDX``, writes to read-only registers, the unmapped offsets
0xA4, 0xB8 and 0xBC and a commit on a disabled channel. Each enable check of a set
with HIST_EN 1 is refused alone, with every other field in range, and
accepted at its edge where the rule has one: LOG2R 3 and 9, PERIOD 0, RAW 1,
LOG2P 11 of a 4096-point set and 10 accepted, ``W R`` one granule over the
partition and equal to it, a slot of 8 KB for a record of 8,256 bytes,
COUNT 0, ``BASE + COUNT`` of 33 and of 32, a ring base off 64 bytes,
SLOT_LOG2 5 and 21, SLOT_COUNT 1, and a ring past 2^32 and one ending at
it. A set without HIST_EN is accepted with bad histogram fields. The
partition overlap is checked against an enabled channel, at the partition's
first granule and at both neighbours, against a pending set with HIST_EN,
against another channel's HIST_BUSY and against its own, at enables and at
running commits. Running commits refused for the set and fit checks keep
the committed set and leave nothing pending, and the fit checks do not apply
on a disabled channel. Shadow writes are refused while a commit is pending,
and static histogram writes while enabled (``PSLVERR`` alone), draining and
HIST_BUSY. A model of the histogram unit raises ``i_geom_busy`` after each
take that changes the geometry. The commit hold is checked for a second
change of each of LOG2R, STEP, FLOOR and HIST_EN after a taken one, with an
acknowledge offered during the hold, for PERIOD and HOP, which are not
held, for a rebuild of the histogram unit's own, for a commit turning
HIST_EN on while HIST_BUSY is set and for a held commit applied by a
disable. A monitor compares ``o_hist_take`` in every cycle with the taken
commit of the cycle before and checks ``o_hist_cfg`` and ``o_rearm`` beside
it, and another fails any geometry change requested during a rebuild that
follows a take. The access time of running commits shows that only a commit
that turns HIST_EN on runs the admission check among the histogram changes.
The test also covers the three counters with both sources in
one cycle, each histogram event bit with its own interrupt enable, a set that
meets its clear, the clearing of the counters and ``HIST_CONS_IDX`` at an
enable, ``STATUS.HIST_BUSY`` and ``o_hist_share``. It reports
``regs_hist_access_max`` and ``regs_hist_checked_access_max`` (targets 32
and 160 cycles).

``dv/units/regs/tb_regs_adm.sv`` (``make test-regs_adm``, with seeds 2 and 3
in ``regs_adm_s2`` and ``regs_adm_s3``) compares every admission decision and
every read of ``ADM_USED`` and ``ADM_BEATS`` with its own implementation of
the specification's formulas, written with division and without the
engine's widths. It runs these cases:

- the engine limit, admitted at A = 117960 and refused one frame later,
- a 64-point channel with a 200-cycle period beside two 4096-point raw
  channels reserving 4 frames each, refused with A within its limit,
- a 4096-point raw channel at 80 MS/s and 50% overlap reserving 32 frames,
  refused,
- the beats sum of the most raw 4096-point frames that the engine limit
  admits, ``ADM_BEATS`` 34,884 and ``ADM_USED`` 111,792 at RESERVE 17, and
  RESERVE 18 refused,
- the rate rule ``(R - 1) P >= 65536 + B`` met with no cycle to spare and
  missed, on a raw 1024-point channel (RESERVE 5, PERIOD 16,957), a 64-point
  channel and a 4096-point trace channel, and a period of 0,
- the latency edge of a raw 1024-point channel with RESERVE 66, found by the
  testbench's formulas, and RESERVE 67 refused by the engine limit,
- a 4096-point trace channel with HOP 2048, PERIOD 2048 and RESERVE 34,
  admitted with 11 granules and refused with 10, and refused by the rate
  rule with RESERVE 33,
- the blocking term at the edge of the rate rule: a 4096-point channel
  blocked by an unreserved 1024-point channel (g = 1136, its cost of 752
  and 384 cycles of the 4096-point unload), that channel blocked by the
  4096-point one, in both channel orders, and two channels of equal cost,
- two raw 4096-point channels with RESERVE 6 and PERIOD 30000, where the
  second enable is refused because g = 9,952 puts both latencies 831 cycles
  (822 and ``ZOOM_PASS_LAT``) over their bound, and ``ADM_USED`` stays 39,456,
- the latency bound met with no cycle to spare and missed by one cycle, on
  the first RESERVE from 41 of a second channel at which both edges exist,
  because the parity of the latency decides whether a margin of exactly 0
  can occur,
- the queue bound, refused together with the rate rule,
- the partition bound edged by COUNT, by HOP, by PRE in a commit that
  changes only PRE, and by a margin of exactly 0 and 1,
- ``N + PRE`` of an unreserved armed channel at its four-granule partition,
  at the edge and one sample past it, at enable and at commit, and a
  reserved channel one sample past it, which admission would also refuse and
  which gets ``CFG_ERR`` alone,
- the beats limit and the queue bound on the second engine (below),
- a commit refused by admission, and commits that change none of N, HOP,
  RAW, P, ARM and PRE, which are not checked,
- the sums while a commit is pending, and a reservation write that fits the
  committed set but not the pending one, which is refused,
- draining, its refusals of static writes, reservation writes, commits and
  enables, a disable written with a commit (also over a pending commit), its
  end after eight quiet cycles and a channel admitted only once another has
  drained,
- an enable and a reservation write started 0 to 15 cycles after the
  draining channel goes quiet, so that draining ends before, during and after
  their decision. An accepted enable must have waited for the engine,
- a reset in the middle of a check while another channel drains, followed by
  an access that starts in the first cycle after the reset,
- the COST registers of every N, 0x03C reading 7,312 and 12,984,
- an 8192-point trace channel with RESERVE 14 beside a 64-point channel,
  ``ADM_USED`` 117,008, and RESERVE 15 and 16 refused (a 13-bit cost field
  would hold 8,328 as 136), then a raw 8192-point channel with RESERVE 4
  and PERIOD 42,000, ``ADM_USED`` 70,840 and ``ADM_BEATS`` 16,420
  (4,100-beat records), and RESERVE 8 refused,
- the old-set sequence: with that trace channel beside the 64-point one, a
  commit to raw 1024 points refused although its new set alone is admitted,
  a commit to 64 points admitted and taken, ``ADM_USED`` staying 117,008,
  a raise of the 64-point channel's RESERVE from 4 to 20 refused, still
  refused after two old frames are dispatched, refused when the first new
  frame is dispatched during the check, and admitted after it with
  ``ADM_USED`` 1,872, then three commits while an old set is kept (its
  envelope) and a disable that ends it,
- the window rules at 8192 points: commits and an enable with a commit on
  table 1 or 3 or at base 1 refused with ``CFG_ERR``, table 2 accepted,
  coefficient writes to tables 2 and 3 refused on the enabled channel and
  accepted to tables 0 and 1, a running commit to table 1 refused at 8192
  points and pending at 4096 points, with writes to table 1 and 3 refused
  while it is pending, and table 3 writable once the channel has drained,
- a 4096-point trace of an 8192-point set refused at enable in an 8 KB slot
  and with ``TR_PART.SIZE`` 4,095, accepted in a 16 KB slot with 4,096
  points, and refused as a running commit into an 8 KB slot, as is LOG2P
  13,
- the histogram share beside a raw 8192-point channel with RESERVE 4 and
  HOP 4096 and a 64-point channel with RESERVE 4 and PERIOD 90,000. The
  testbench finds the raw channel's smallest admitted PERIOD with the share
  off (40,039) and on (47,406), and the case fails if the share does not
  raise it. At the first
  PERIOD the enable is admitted and one cycle less refused, with
  ``ADM_USED`` 70,840, ``ADM_BEATS`` 16,420 and the COST registers as
  without histograms. A commit that turns HIST_EN on for the 64-point
  channel is then refused with ``ADM_REFUSED`` and the committed set kept,
  as is the enable of a third channel with HIST_EN 1, while the same enable
  without it is admitted. After a PERIOD raise to the second edge the
  commit is admitted, the sums and every COST register take the share's
  figures, and one cycle less is refused. A commit that turns HIST_EN off
  again is not checked. While the channel's final record holds HIST_BUSY the
  share stays on and the first PERIOD is refused, and once HIST_BUSY clears
  it is admitted again,
- zoom commits on a raw 8192-point channel with RESERVE 5 alone. The
  testbench finds its smallest PERIOD with zoom off (26,433 with
  ``ZOOM_PASS_LAT`` 9) and with LOG2D 8, and the case fails unless the
  second is larger. At the first, one cycle less is refused by the latency
  rule, and a commit of ZOOM_EN 1 with LOG2D 8 is refused with
  ``ADM_REFUSED`` and the committed zoom set kept. A commit that changes
  only GAIN and FREQ is not checked. At the second edge the zoom commit is
  admitted and read back, and one cycle less is refused. A commit back to
  zoom off, with its old set kept, still refuses that PERIOD until a frame
  of the new set is dispatched, after which the first edge is admitted,
- 600 random whole states with N up to 8192, random old sets, HIST_EN in
  one channel in five, HIST_BUSY in one in twenty, and ZOOM_EN with a
  random LOG2D in one channel in four, run on the second
  engine and on a third engine at the specification's limit, both driven
  directly, with their decisions, A and Q compared,
- 700 random reservation writes, enables, commits, disables, reads,
  dispatches of old and new frames and requests to draining channels. One
  random commit in four keeps an N that may exceed the channel's partition,
  half of the admitted commits keep their old set until a later dispatch,
  one trace set in six of at most 256 points has HIST_EN 1, and one set in
  four has ZOOM_EN 1 with a random LOG2D. The
  testbench's old set of each channel is compared with the block's after
  every commit, dispatch and disable, and ``o_hist_share`` with the
  testbench's share at every read of the sums.

A small model of the histogram unit in the testbench raises
``i_geom_busy`` for three cycles after each take that changes the
histogram's geometry, as the histogram unit must.

The testbench's own model refuses a set with ``N > 512 * COUNT``, and an
armed set with ``N + PRE > 512 * COUNT``, for its configuration before it
applies the admission formulas. It requires at least five admitted and five
refused requests of each kind, two enables and two commits refused for the
partition, five commits refused for N alone, 20 requests refused while
draining, 20 admitted whole states and 100 with an 8192-point set, and 20
checks with an old set, three of them refused, and 20 old sets ended by a
dispatch, and 50 checks with the histogram share on, five of them refused.
It reports ``regs_adm_checked_access_max`` (target 160 cycles or less). The
testbench also checks, each cycle, that no old set ends during a check.
``dv/units/regs/adm_mutants.sh`` applies nine deliberate test bugs of the
8192-point rules, one at a time, to copies of the register RTL and the
shared package and runs ``regs_adm`` on each. Every copy fails it (run on the register RTL of
commit 5f62fb9 with the testbench as committed with it).

Within the engine limit of the specification, the beats limit and the queue
bound never refuse a request on their own (see Known limits). The testbench
therefore instantiates a second ``hth_regs_adm`` with ``ENGINE_LIMIT`` set to
262,143 and drives its inputs with whole states. The state that each random
request makes is checked on it against the testbench's formulas at that
limit, including ``ADM_USED`` and ``ADM_BEATS``, and so are these cases at
the edges of the two terms:

.. list-table:: Edges on the second engine
   :header-rows: 1

   * - State
     - Admitted
     - Refused
   * - Raw 1024-point channel alone
     - RESERVE 114, Q = 58,824
     - RESERVE 115, Q = 59,340, beats alone
   * - Two raw 1024-point channels, one with RESERVE 57
     - RESERVE 57 of the other, Q = 58,824
     - RESERVE 58, Q = 59,340, beats alone
   * - Raw 8192-point channel alone
     - RESERVE 14, Q = 57,400
     - RESERVE 15, Q = 61,500, beats alone
   * - 64-point channel with RESERVE 1140 and PERIOD 62, a second 64-point
       channel with PERIOD 100,000 and an unreserved 4096-point channel
     - RESERVE 101 of the second channel, ``B = 63 P`` exactly
     - RESERVE 102, ``B = 63 P + 1``, queue bound alone
   * - The same with RESERVE 101
     - PERIOD 62 of the first channel
     - PERIOD 61, queue bound alone

The channels of the beats cases have PERIOD 1,000,000, so that the latency
rule admits a share of the other channels' work close to two windows. The
latency rule limits every reserved channel's view of the others' work to
about 131,072 engine cycles, and the raw unloads of admission make raw
frames dear, so a reserved channel of small records cannot bring Q to within
a few beats of the limit beside the raw ones. The cases of the first release
that did so, at Q of 58,978, 58,980 and 58,983, are therefore gone, and the
acceptance edge is shown only at the coarser steps above. The run requires
three states refused by the beats limit alone and two by the queue bound
alone, and reports how many states the second engine checked.

Known limits
------------

- The beats limit ``Q <= 58982`` never refuses a request that the engine
  limit admits. A raw record of N points has ``4 + N/2`` beats and a charged
  cost of ``S (N/8 + 16) + 32 + U - N_min/8``. In every column of both raw
  unload tables ``U - N_min/8`` falls as ``N_min`` grows, and every entry
  with the share on is larger than the one with it off, so the cost is least
  at ``N_min = N`` with the share off. Over the eight sizes the ratio of
  beats to cost is then largest at 8192 points, 4,100 beats for 12,984
  cycles (0.316). A trace record has at most ``4 + N/8`` beats for at least
  ``S (N/8 + 16) + 32`` cycles, at most 0.116. A channel counted with two
  sets takes the larger b and the larger c, whose ratio is at most the larger
  of the two sets' ratios. So ``Q <= 4100 A / 12984``, and ``A <= 117964``
  keeps Q at or below 37,250. The zoom term changes neither b nor c. The
  check is kept for the AXI port's own limit, and the second engine of the
  admission testbench shows that it works.
- The queue bound ``B <= 63 P`` never refuses a request on its own either,
  with the raw unload tables, the histogram share and the zoom term.
  Suppose it refuses reserved channel i of a state that meets every other
  rule. Every frame has c of at least 104 and U of at least 8, a record has
  at least 5 beats, H is at least 0 and Z at least ``ZOOM_PASS_LAT``, so
  the latency rule gives ``B <= 2 P + 4000 - 104 - 8 - 64 - 30 = 2 P +
  3794``. With ``B > 63 P`` this leaves ``P <= 62``. The rate rule then
  needs ``R - 1 > 65536 / P + 63``, so ``R >= 1122``, and ``R c <= 117964``
  leaves only c of at most 105. The only such frame is a 64-point trace
  beside ``N_min = 64`` (c = 104, W = 88, U = 8), so ``R <= 1134``, and the
  rate rule ``(R - 64) P > 65536`` gives ``P >= 62``, so P is 62 and B at
  least 3,907. The latency rule at ``P = 62`` then gives ``3 (b_max + b_i)
  <= 4124 - 176 - 3907 - H - Z = 41 - H - Z``, so ``b_max <= 8``. No raw
  channel is counted (its records have at least 36 beats), every counted
  trace has P of at most 32, and the histogram share is off, because with it
  on H is at least 16 and leaves ``b_max + b_i`` below 10. With trace frames
  only, ``U_max`` is ``N_max / 8`` for the largest counted N, and a trace
  channel of N points has ``g = S (N/8 + 16) + 24 + N_max / 8``. The
  blocking term is the g of a channel of ``N_max`` points: 104 at 64
  points, 1,912 at 2048, 3,704 at 4096 and 8,328 at 8192. Now ``B = 88 + k +
  (C - c_i) + ceil(62 X / 65536)`` with ``X = A - R c_i <= 1276``. Each other
  reserved channel has ``R >= 2`` by its own rate rule, so their costs add
  up to at most 638 and the rounded-up term is at most 2, which needs k from
  3,179 to ``3830 - Z``. Only ``N_max = 4096`` gives such a k (3,704), and
  ``C - c_i`` plus the rounded-up term must then be 115 to ``126 - Z``. The
  4096-point channel costs 3,704, so it is not reserved, and the other
  reserved channels give 0 with none, at most 106 with one 64-point trace
  channel (R of at most 12) and at least 168 with any other, so no state
  meets it. A channel counted with two sets takes terms at least those of
  either set, so each step above holds for it too. The
  search of ``make test-regs_adm_search`` (``dv/scripts/adm_check.py
  --search``) checks the same with the specification's formulas. It draws
  200,000 states of each of three kinds: one to five channels of every frame
  kind reserved near their rate rule, a reserved 64-point trace channel at
  PERIOD 55 to 70 with R near its largest beside up to four others, and raw
  channels of 1024 points or more near the engine limit, all with random
  zoom sets and histogram bits. It fails if any state is refused by the
  beats limit or the queue bound alone, and also unless, with the engine
  limit raised to 262,143, it finds states refused by each of them alone,
  which shows that its draws reach both edges.
- The histogram share is one bit for the whole mix. A channel that turns
  its histogram on raises the raw charges of every counted channel, and
  admission refuses it when another channel's bound would break, but the
  figures in force change only when the intake takes the commit. The share
  of a read of ``ADM_USED`` and of ``o_hist_share`` follows the registers a
  cycle later.
- A channel's old set stops counting only when a frame of its new set is
  dispatched or the channel is disabled. If the stream stops after the
  commit, or every new frame is dropped, the channel stays counted with
  both sets, which refuses more than needed and never less.
- A read of ``ADM_USED`` or ``ADM_BEATS`` during which the intake takes a
  commit can take ``N_min`` and ``U_max`` from before the commit and the
  channel's sets from after it.
- The coefficient check looks at the committed and the pending set, not at
  the old set, so after a running commit to another table the old table can
  be rewritten while frames of the old set still wait for an engine.
