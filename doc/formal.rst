Formal proofs
=============

The formal proofs run in SymbiYosys on small harnesses in ``dv/formal``. A
harness instantiates the RTL unchanged, drives its inputs from free values
under the assumptions the unit's neighbours guarantee, and states each
property as a clocked assertion of one expression. Yosys reads the RTL with
``SYNTHESIS`` defined, so the RTL's own assertion sections stay out of the
proofs.

Every property is also written as a concurrent assertion in a checker module
that is bound into the unit and runs with the unit's simulation testbench.
The invariants of the unbounded scheduler proof are the exception. They need
the harness's abstract engines, so they run in simulation inside the
harness, which its own testbench drives.

Running the proofs
------------------

Run ``dv/formal/run_formal.sh`` from anywhere in the repository, or ``make
formal``. It runs every proof of its list, the longest first, prints a line as
each one starts and ends, and closes with each proof's time against its limit
and ``formal: N passed, N failed``. It exits non-zero when any proof fails,
errors, times out or ends undecided, when ``sby`` or ``yosys`` is missing, and
when a listed task does not exist. Every task of every ``.sby`` file in
``dv/formal`` is a proof. A task that the list leaves out runs after the
listed ones, named after its file and task (for example ``zoom_k1``), with
the default limit, and the report names it. Give a new proof its line in the
list, with a name, the ``.sby`` file, the task and a limit, once its time is
known.

Every listed proof has a wall-clock limit of its own, at least three
times the longest time that it took on a loaded machine (see the results
below), and a proof stopped at its limit fails. You can set these variables:

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``JOBS``
     - 4
     - Proofs run at the same time
   * - ``FORMAL_LIMIT``
     - 300
     - Limit in seconds of a listed proof that has none of its own
   * - ``FORMAL_OUT``
     - ``build/formal``
     - Work folders, logs, ``NAME.result``, ``NAME.summary`` and
       ``NAME.time``

The script also takes ``--list``, which prints the proof names in start
order, ``--only NAME,NAME``, which runs the named proofs, and ``--report``,
which counts the results in ``FORMAL_OUT`` and fails on a proof that has
none. ``make ci`` runs each proof as a job of its own with ``--only`` and
counts them with ``--report`` at the end.

``NAME.summary`` holds the solver's summary, including the failed assertion,
its step and the path of the counterexample trace (VCD).

Techniques
----------

A probe (an address, a bank row or a channel) is taken from a free input in
the first cycle and then held, which gives an arbitrary but fixed value. A
harness counts the probe's accesses and asserts the count, so a proof for the
probe holds for every value of it.

Where a RAM's read data cannot affect a property, the read data is replaced by
a free value (a cut point), so the RAM drops out of the model. This widens the
behaviour the proof covers, so a pass still holds for the real RAM.

The scheduler and DMA harnesses reset the unit in their first cycle only. They
read a reset distribution without stages (``dv/formal/hth_formal_rst_dist.sv``)
in place of the unit's registered one, so the unit leaves reset with the
harness. The two-stage release of the real distribution is checked in
simulation only. The zoom harness reads the real distribution.

Address generators
------------------

``hth_formal_agen`` instantiates ``hth_fft_stage_cfg`` and three
``hth_fft_agen`` instances (reads, writes and the unload) for one N. It clears
the generators, advances them once per clock for the N/8 groups of one stage
and then stops. The stage (1 to S) and the probes are free. The depth covers
the whole stage, so the bounded run is exhaustive for the harness.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_rd_banks``, ``a_wr_banks``, ``a_ul_banks``
     - The eight lanes of every group lie in eight different banks, and the
       rank flag is set
   * - ``a_rd_maps``, ``a_wr_maps``, ``a_ul_maps``, ``a_ul_one_row``
     - The bank of every lane equals the bank function of its address, the
       lane-of-bank map inverts the bank-of-lane map, the row of each bank is
       the lane's address without its three low bits, every address is below
       N, and an unload group reads one row
   * - ``a_rd_order``
     - Every read lane is at the position given by the group definitions in
       the engine description
   * - ``a_wr_order``
     - Writes of stages below S go to the read position, and the last stage
       writes the mixed-radix digit reversal of that position
   * - ``a_rd_once``, ``a_wr_once``, ``a_ul_once``, ``a_rd_all``,
       ``a_wr_all``, ``a_ul_all``
     - The probe address, and separately the probe bank row, is accessed at
       most once during the stage and exactly once by its end

Sequencer
---------

``hth_formal_seq`` runs ``hth_fft_seq`` for N = 64 with the butterfly modelled
as a six-cycle delay of valid and last, a stage-1 stream of N/8 consecutive
beats from a free start, and a four-row unload FIFO drained by a free ready.
Descriptors, the engine's bound inputs and the probe bank row are free. A
stream's accesses are grouped into runs of N/8.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_seq_rd_banks``, ``a_seq_wr_banks``, ``a_seq_ul_banks``
     - The lane-to-bank routing of every read, write and unload group uses
       eight different banks
   * - ``a_seq_rd_once``, ``a_seq_wr_once``, ``a_seq_ul_once``
     - The probe bank row is accessed at most once per run and exactly once by
       the run's last access
   * - ``a_seq_rd_run``
     - Stage reads come in one unbroken run of N/8 groups
   * - ``a_seq_set_exclusive``
     - No two of the read, write and unload streams use one set in a cycle
   * - ``a_seq_fifo_room``
     - The unload never pushes into a full FIFO

Ready queue
-----------

``hth_formal_queue`` drives ``hth_sched_queue`` with free pushes, enables,
pops and keeps. It pops and keeps only a valid head, and pops only a kept
head, as ``hth_sched`` does. Pushes of the probe channel carry an 8-bit number
in the top bits of ``seq``. The three RAM slices that do not hold ``seq`` are
cut, and the conservation proof cuts all four.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_queue_order``
     - Heads of the probe channel leave in push order
   * - ``a_queue_no_skip``
     - With the channel kept enabled, each head that leaves is the next push
   * - ``a_queue_conserve``
     - Pushes equal pops plus reported drops plus the frames still held (RAM
       count, refill, head, drops owed and drops being reported)

Scheduler service bound
-----------------------

``hth_formal_sched`` runs the whole ``hth_sched`` at a reduced size. The
queues hold 2 frames, a window lasts 32 cycles (``WINDOW_W`` = 5) and the cost
model is scaled down (``ROW_SHIFT`` = 6, ``GAP`` = 1, ``SETUP`` = 2), so that
a 64-point frame has stages of one cycle, a shortest compute time of 3
cycles, a charged cost of 8 cycles and an unload of one cycle. Every frame is
a 64-point trace frame. Two abstract engines take a frame when idle, issue
stage 1 after a free wait of at most two cycles, hold stage 2 until their
previous result has unloaded, finish 4 cycles later and unload in one cycle,
so a frame takes at most 8 cycles without the hold. The queue RAM is not cut.

Pushes are free but go only to the active channels, and a reserved channel
pushes no faster than its ``PERIOD``. The proof with one reserved channel
has channel 0 reserved (``PERIOD`` 16, ``RESERVE`` 4, two frames of margin)
and channel 1 unreserved. The proof with two has channel 1 reserved too
(``PERIOD`` 32, ``RESERVE`` 3) and channel 2 unreserved. The harness computes
B_i from the Admission formula with the window of 32 cycles in place of
65,536, which gives 14 cycles for channel 0 in the first proof, and 34 and
54 cycles for channels 0 and 1 in the second. Every frame has the same N, so
the cost with unload wait g of every channel equals its charged cost c.
``hth_formal_sched_bound`` counts the frames taken into each queue from the
``frame_queued`` events, which trail the push by one cycle, and the
dispatches, and keeps the age of each head.

The mix of the first proof passes the rate rule of admission,
``(R_i - 1) * P_i >= 32 + B_i`` at this window (48 against 46). The mix of the
second proof does not (48 against 66 for channel 0 and 64 against 86 for
channel 1), and its B_i exceed one ``PERIOD``, while the queue rule of
admission scaled to queues of 2 frames needs ``B_i <= P_i``. Admission would
refuse that mix, so it is checked only as far as the depth reaches, and no
invariants were written for it.

The bounded runs first reduce the model by signal correspondence (ABC's
``scorr``), which merges registers that are constant or equal in every
reachable state. Without it the first proof took over 380 s to reach depth
45 once quanta were added in 2^k jumps.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_sched_bound``
     - The head of a checked channel has waited at most B_i cycles since it
       became the head

Result DMA
----------

``hth_formal_dma`` drives ``hth_dma`` with records that keep the record
contract (first and last flags, channel and length held, a beat held while
stalled), responses only for outstanding bursts, and channel set-ups that the
registers accept, held from reset. To keep the depth reachable the set-ups
have at most 4 slots of at most 4 KB and records have at most 40 beats. The
payload RAM's read data is cut. Capture beats are free inputs, and the
capture buffer's burst addresses are cut, so the window property holds for
any capture burst the buffer could request. The outstanding proof cuts every
output of both record sources, so it holds for any burst requests.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_dma_len``
     - A burst has at most 16 beats
   * - ``a_dma_page``
     - A burst does not cross a 4 KB boundary
   * - ``a_dma_ring``
     - A record burst lies inside the ring window of its channel
   * - ``a_dma_window``
     - A capture burst lies inside the capture window of its channel
   * - ``a_dma_outstanding``
     - Address handshakes less responses never exceed 8

Results
-------

All proofs but ``sched_bound_induct`` are bounded (BMC). Every proof of the
table passed. Their times and limits are given in the next section.

.. list-table::
   :header-rows: 1

   * - Proof
     - Module
     - Size
     - Engine
     - Depth
     - Result
   * - ``agen_n16``
     - Generators
     - N = 16, 4-bit addresses
     - abc bmc3
     - 6, whole stage
     - pass
   * - ``agen_n32``
     - Generators
     - N = 32, 6-bit addresses
     - abc bmc3
     - 10, whole stage
     - pass
   * - ``agen_n16w12``, ``agen_n32w12``
     - Generators
     - N = 16 and 32, 12-bit addresses
     - abc bmc3
     - 6 and 10, whole stage
     - pass
   * - ``agen_n64``
     - Generators
     - N = 64
     - abc bmc3
     - 14, whole stage
     - pass
   * - ``agen_n128``
     - Generators
     - N = 128
     - abc bmc3
     - 22, whole stage
     - pass
   * - ``agen_n256``
     - Generators
     - N = 256
     - abc bmc3
     - 38, whole stage
     - pass
   * - ``seq_n64``
     - ``hth_fft_seq``
     - N = 64
     - abc bmc3
     - 70
     - pass
   * - ``queue_order``
     - ``hth_sched_queue``
     - 8 channels of 64
     - abc bmc3
     - 12
     - pass
   * - ``queue_kept``
     - ``hth_sched_queue``
     - 8 channels of 64
     - abc bmc3
     - 14
     - pass
   * - ``queue_conserve``
     - ``hth_sched_queue``
     - 8 channels of 64
     - abc bmc3
     - 16
     - pass
   * - ``sched_bound_one``
     - ``hth_sched``
     - 1 reserved and 1 unreserved channel, queues of 2, window of 32
     - abc scorr, bmc3
     - 48
     - pass
   * - ``sched_bound_two``
     - ``hth_sched``
     - 2 reserved and 1 unreserved channel, queues of 2, window of 32
     - abc scorr, bmc3
     - 48
     - pass
   * - ``sched_bound_induct``
     - ``hth_sched`` with invariants
     - 1 reserved and 1 unreserved channel, queues of 2, window of 32
     - smtbmc bitwuzla, k-induction
     - 20, every depth
     - pass
   * - ``dma_burst``
     - ``hth_dma``
     - 2 sources, reduced set-ups
     - smtbmc bitwuzla
     - 14
     - pass
   * - ``dma_outstanding``
     - ``hth_dma``, sources cut
     - 2 sources
     - abc bmc3
     - 18
     - pass
   * - ``persist_update``
     - Histogram update lanes
     - Four update lanes on the bank wheel
     - abc bmc3
     - 32
     - pass

Each harness also has a cover run, which must reach its cover statement for
the suite to pass. It shows how far into the behaviour a depth reaches:

.. list-table::
   :header-rows: 1

   * - Cover
     - Reached at step
   * - End of a stage (``agen_*_cover``)
     - N/8 + 2
   * - End of the first unload, N = 64 (``seq_n64_cover``)
     - 61
   * - A second pop of the probe channel (``queue_cover``)
     - 8
   * - A reserved head that waits 8 cycles, 6 short of its bound of 14
       (``sched_bound_cover``)
     - 11
   * - First burst, first capture burst, eight bursts outstanding
       (``dma_cover``)
     - 7, 7, 15
   * - Eight bursts outstanding with the sources cut
       (``dma_outstanding_cover``)
     - 11

Engines
-------

The bounded tasks of the address generators and the ready queue run on ABC's
``bmc3`` and the cover tasks on smtbmc with yices. The proofs below were run
with ``sby`` on commit aaee926 with the engines of the table, on 8 cores
loaded to a load average of 25 to 50 by other jobs. Every run reached the
proof's depth and passed. The processor times were:

.. list-table::
   :header-rows: 1

   * - Proof
     - Engine tried
     - Processor time (s)
     - Taken
   * - ``agen_n256``
     - smtbmc yices, abc bmc3
     - 110, 29
     - abc bmc3
   * - ``queue_order``
     - smtbmc yices, abc bmc3
     - 57, 30
     - abc bmc3
   * - ``queue_kept``
     - abc bmc3
     - 27
     - abc bmc3
   * - ``dma_burst``
     - smtbmc bitwuzla, abc bmc3
     - 113, 154
     - smtbmc bitwuzla, as before
   * - ``sched_bound_induct``
     - smtbmc yices, smtbmc bitwuzla
     - not known, 300
     - smtbmc bitwuzla

The smaller generator tasks took 24 to 33 s each with ``bmc3``, most of it
in reading and preparing the design. ``sched_bound_induct`` closed at depth
20 with bitwuzla in 866 s of wall clock at a load average of about 38. With
yices it was stopped at its limit of 3,600 s (``make
formal-sched_bound_induct`` at a load average of 40 to 58), and its
processor time was lost with the stopped solver, so bitwuzla was taken. The
other engines of
``sched_bound_one``, ``sched_bound_two``, ``seq_n64`` and ``persist_update``
were not tried.

Limits and times
----------------

Every proof has a wall-clock limit in the list of ``dv/formal/run_formal.sh``,
at least three times the time that it took in the run below, and a proof
stopped at its limit fails. The times are of one run of ``make formal``
(``JOBS`` = 4) on commit 2ef8e59, on 8 cores that other jobs loaded to a load
average of 25 to 40 throughout the run, so they are several times what a
proof takes alone (``seq_n64`` took 155 s and ``agen_n256`` 141 s in an
earlier run with fewer other jobs). The suite took 25 minutes. In that run
``sched_bound_two`` was stopped by its earlier limit of 600 s at depth 41, so
it was run again with ``sby`` under the same load, and the table gives that
run. It took 1,688 s of wall clock for 280 s of processor time.

The times of the generator and queue tasks in the table are those of the
earlier engine (yices). Their limits were set again from their times with
``bmc3`` under a load average of 25 to 50: at most 103 s for the smaller
generator tasks, 363 s for ``agen_n256`` (``make formal-agen_n256``), and
91 s and 159 s for ``queue_order`` and ``queue_kept``, whose limits stayed.

In runs of ``make formal-NAME`` on commit c0d3009 at a load average of 40 to
58, ``sched_bound_two`` passed in 3,070 s (273 s of processor time),
``seq_n64`` in 1,158 s and ``queue_order`` in 197 s, and ``sched_bound_one``
was stopped at its limit of 3,300 s at depth 43 of 48, when ABC had counted
2,504 s. Its limit was left at three times its earlier time, because a
larger one would not fit the time that CI allows.

.. list-table::
   :header-rows: 1

   * - Proof
     - Time (s)
     - Limit (s)
   * - ``sched_bound_induct``
     - 1,173
     - 3,600
   * - ``sched_bound_two``
     - 1,688
     - 5,100
   * - ``sched_bound_one``
     - 1,029
     - 3,300
   * - ``agen_n256``
     - 608
     - 1,200
   * - ``seq_n64``
     - 553
     - 1,800
   * - ``persist_update``
     - 441
     - 1,500
   * - ``dma_burst``
     - 271
     - 900
   * - ``queue_order``
     - 228
     - 900
   * - ``queue_kept``
     - 180
     - 600
   * - ``sched_bound_cover``
     - 136
     - 600
   * - ``agen_n128``
     - 104
     - 600
   * - ``queue_conserve``
     - 94
     - 300
   * - ``dma_cover``
     - 75
     - 300
   * - ``dma_outstanding``
     - 69
     - 300
   * - ``seq_n64_cover``
     - 42
     - 300
   * - ``agen_n16w14``
     - 37
     - 400
   * - ``agen_n16w12``
     - 32
     - 400
   * - ``agen_n16``
     - 29
     - 400
   * - ``agen_n32_cover``
     - 28
     - 300
   * - ``agen_n64w14``
     - 28
     - 400
   * - ``agen_n64w14_cover``
     - 28
     - 300
   * - ``agen_n64_cover``
     - 26
     - 300
   * - ``agen_n64``
     - 24
     - 400
   * - ``agen_n32w12_cover``
     - 23
     - 300
   * - ``agen_n16w12_cover``
     - 22
     - 300
   * - ``agen_n32w14``
     - 21
     - 400
   * - ``agen_n16_cover``
     - 20
     - 300
   * - ``agen_n32w12``
     - 19
     - 400
   * - ``agen_n32``
     - 13
     - 400
   * - ``dma_outstanding_cover``
     - 10
     - 300
   * - ``persist_update_cover``
     - 9
     - 300
   * - ``agen_n128_cover``
     - 7
     - 300
   * - ``agen_n256_cover``
     - 7
     - 300
   * - ``queue_cover``
     - 6
     - 300

Limits of the proofs
--------------------

Read the bounded results with these limits in mind:

- The sequencer proof covers 70 cycles from reset, which hold the first
  frame of 64 points and its unload. Larger N need depths of 120 to 200
  cycles, which were out of reach, so N = 128 and 256 are proved on the
  generators only.
- The queue proofs reach at most 11 to 15 pushes, so a full queue (64
  frames) and its drops are never reached.
- The burst proof reaches the first few bursts of a record. It does not reach
  a ring that wraps, and it covers set-ups of at most 4 slots of at most
  4 KB only.
- With the sources cut, eight bursts can be outstanding from step 11, so
  the depth of 18 leaves several cycles in which a master without the limit
  would issue a ninth.
- The unbounded engine (abc pdr) was tried on the sequencer and the
  outstanding count for 5 minutes each and on the queue conservation for
  about 4 minutes, and none of them closed.

The scheduler's service bound is proved at the reduced size only. The first
mix is proved for every depth (see below). The second is proved to depth 48
only. That depth holds one window refill and at most three arrivals of
channel 0, so a queue that stays full for several windows is not reached,
and a wait of 54 cycles cannot be reached, so only channel 0's bound of 34
is checked. In the first mix the longest wait of channel 0 seen is 8
cycles, both within 40 cycles of reset (a bounded run outside the suite found no
wait of 9 cycles to depth 40) and in the 200,000 cycles of
``make test-frm_sched_harness``, against a bound of 14. The proofs show that
the bound holds, not how tight it is. The full-size bound is checked in
simulation only. The order and conservation proofs are made on the
queue. That the scheduler offers only heads and pops only an offered head was
read from the RTL, not proved. The intake has no formal proof.

Unbounded proof of the scheduler bound
--------------------------------------

The first scheduler proof (one reserved channel) is also proved for every
depth, by k-induction. With ``INVARIANTS`` set, ``hth_formal_sched`` adds
the invariants that the induction needs, each an assertion proved together
with the bound. They read the scheduler's registers and the queue RAM by
hierarchical names, so a renamed register breaks the build of this proof.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Invariant
   * - ``a_inv_queue``, ``a_inv_ram``, ``a_inv_fill``, ``a_inv_head``,
       ``a_inv_idle``
     - Queue pointers and counts agree and no drop is owed, every live RAM
       entry, refill and head holds the descriptor that the harness pushes
       for its channel, and the channels that get no pushes hold nothing
   * - ``a_inv_credit``, ``a_inv_window``
     - Grants, credit and the frames taken in the window agree with the
       reservations, and the frames that channel 0 took in the window plus
       those it holds are at most one more than its pushes in the window,
       of which there are at most two, at least ``PERIOD`` apart
   * - ``a_inv_engine``, ``a_inv_owner``, ``a_inv_pick``
     - The abstract engines agree with the scheduler's busy flags, tags and
       unload estimates, a busy engine holds the last or second-to-last
       frame of an active channel, and a reserved pick or offer is of a
       reserved channel
   * - ``a_inv_pred``, ``a_inv_estimate``
     - The record of each channel's last frame agrees with its engine, and
       its remaining-time estimate is at least what the engine's phase
       leaves
   * - ``a_inv_count``, ``a_inv_wait``, ``a_inv_dispatch``
     - The checker's count agrees with the queue, channel 0 holds at most
       one frame, its wait equals the time since its push, and its previous
       frame was dispatched at least two cycles before that push

The invariants were found from the induction step's counterexamples at
depth 12, each of which started in an unreachable state that the next
invariant excludes. The last of them started with a stale reserved pick of
an unreserved channel (``a_inv_pick``). The proof then closed at depth 20,
which exceeds the bound of 14, so that a whole wait lies inside the
induction trace. Depth 12 with the full set was not run. smtbmc with
bitwuzla runs the base case and the induction step side by side.

Two other routes were tried first and did not close. The unbounded engine
(abc pdr) on the model after signal correspondence (843 to 378 registers)
stopped undecided at frame 15 after 880 s, on the scheduler before the
quanta additions in 2^k jumps. With an early set of ten of the invariants
added it reached frame 30 in 1,200 s and stopped undecided. Earlier, 15 minutes of
the same engine on the unreduced model had not closed either.

The unbounded proof covers the first mix only. The second mix fails the
rate rule of admission (see above), so its channel 0 can run out of credit,
and no invariants were written for it.

Simulation checkers
-------------------

Each checker file ends with its ``bind`` statement, so adding the file to a
testbench's file list binds the checker into every instance of the unit.

.. list-table::
   :header-rows: 1

   * - Checker
     - Bound into
     - Make target
   * - ``hth_fft_seq_sva``
     - ``hth_fft_seq``
     - ``test-frm_eng_sva``
   * - ``hth_sched_sva``, ``hth_sched_queue_sva``
     - ``hth_sched``, ``hth_sched_queue``
     - ``test-frm_sched_sva``
   * - ``hth_dma_sva``
     - ``hth_dma``
     - ``test-frm_dma_sva``
   * - ``hth_formal_sched_bound``
     - Instantiated by ``tb_sched`` with B_i of the phase's mix
     - ``test-sched_rand``, ``test-sched_rand_s2``, ``test-frm_sched_sva``
   * - ``hth_formal_sched`` with ``INVARIANTS``, bound and invariants
     - Run as a whole by ``tb_formal_sched`` with random pushes that keep its
       assumptions, for 200,000 cycles
     - ``test-frm_sched_harness``

The checkers hold the same properties for every address and every channel at
once, rather than for a probe. ``hth_fft_seq_sva`` checks the generators in
place, against the group definitions and through the bank pins.
``hth_sched_sva`` checks order, one offer at a time, held offers, accounting
and no skipped frame at the dispatch ports, using ``seq`` as the number, which
the testbench increments per channel. ``hth_sched_queue_sva`` checks the
conservation sum on every channel. The room in the engine's unload FIFO
(``a_seq_fifo_room``) is checked in simulation by ``a_ul_fifo_room`` in
``hth_engine``.

Zoom chain
----------

``hth_formal_zoom`` drives ``hth_zoom`` with one beat a clock at most, on
any channel in any order, with enables, zoom sets and restart requests that
are free in every clock. Restarts therefore come at any time, also more
often than the intake's rule allows. From the channel's last restart or drop
of its zoom state, the harness counts the chain samples that the input
register takes, the writes to each stage's line, the due outputs, the
results that leave either core and the chain outputs that leave the unit.
The samples and jobs still inside the unit are counted from its registers:
the mixer lane, both job pools, the issue registers, the job tracking beside
both cores, the merge queue's live entries, the merge register and the gain
stage. The properties below hold for every stage j of the checked channel's
chain of k stages. Together they say that every sample taken reaches its
stage-1 line, that each line raises exactly the outputs that the
specification gives for the samples it has taken, and that no due output is
lost or computed twice on its way to the next line or out of the unit.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_zoom_lane``
     - Chain samples taken equal the stage-1 line's writes plus the chain
       samples in the mixer lane
   * - ``a_zoom_due``
     - Due outputs of stage j equal (w - L) / 2 + 1, rounded down, for
       w >= L writes to its line of L taps, and 0 for fewer
   * - ``a_zoom_jobs``
     - Due outputs of stage j equal its results plus its jobs held in the
       pools, issue registers and job tracking
   * - ``a_zoom_link``
     - For j < k, the line of stage j + 1 has taken every result of stage j
       and nothing else
   * - ``a_zoom_idle``
     - No line of a stage past k is written
   * - ``a_zoom_final``
     - Results of stage k equal the chain outputs that left plus those in
       the merge queue, the merge register and the gain stage
   * - ``a_zoom_epool``, ``a_zoom_fpool``
     - A due output always finds a free entry in its pool (48 early, 8 final)
   * - ``a_zoom_mqueue``
     - The merge queue holds at most 96 samples
   * - ``a_zoom_eslack``, ``a_zoom_fslack``
     - A job reads its line at an offset within the slack (5 for H_S and
       H_M, 17 for H_L)

The proof is made at a reduced size:

.. list-table::
   :header-rows: 1

   * - Reduction
     - Reason and effect
   * - Traffic on channels 0 and 1 only, the other six never enabled
     - ``NUM_CH`` is a package constant, so the RTL keeps eight channels and
       six of them stay idle. Channel 1 is free in every way, so it contends
       with channel 0 for the input, both datapaths, the pools and the merge
       queue, and it can restart while channel 0's jobs are in flight.
   * - Counts checked on channel 0
     - The RTL treats channels alike, so channel 0 stands for any channel.
       Counting both doubled the harness without adding a path.
   * - k at most 1 (``zoom_k1``) or 2 (``zoom_k2``)
     - k = 1 has the H_L stage, the final datapath and the merge queue.
       k = 2 adds the H_M stage, the early datapath and the link between
       two stages. H_S stages (k of 3 or more) are not proved.
   * - Arithmetic cut
     - The outputs of the mixer, both filter cores and the gain stage are
       free values. No control decision reads a sample value, so the counts
       and bounds do not depend on them.
   * - One reset
     - The unit is reset once at the start. Reset under traffic is not
       proved.

Both proofs are bounded, and the depth is what limits them. The stage-1
line takes its first sample 10 clocks after the start, so the first H_L
output is due after 68 clocks and its result leaves the final core about 11
clocks later. ``zoom_k1`` at depth 77 therefore reaches the first few final
jobs in the pool and beside the core, and no sample in the merge queue, so
``a_zoom_final`` and ``a_zoom_mqueue`` hold there only in the state with no
final output yet. ``zoom_k2`` at depth 50 reaches the first H_M outputs
from clock 28 and their writes into the stage-2 line, and no H_L output.
The cover task ``zoom_cover`` (k up to 2, depth 16) shows that channel 0
can restart with samples of its old set in the lane or in its line (clock
6), that channel 1 writes its line after channel 0 has written its own
(clock 12) and that a chain of two stages takes samples (clock 13). Its run
cuts the merge queue's read data, which no cover reads. Due outputs and
held jobs start at clock 28, which the cover engine did not reach in the
time available, so their situations are not covered.

k-induction (smtbmc with yices, depth 8) was started on the ``zoom_k1``
configuration and stopped undecided after 4 minutes, with its base case at
step 4. No strengthening invariants were written. The counts alone are not
expected to be inductive, because an induction step can start from pool and
tracking contents that no run from reset reaches.

The pool, queue and slack bounds are therefore checked here only for the
traffic that two channels can bring in the first 77 clocks, far below the
pools' 48 and 8 entries and the queue's 96. The bounds for eight channels at
one sample a clock rest on the simulation checker below and on the unit
tests.

``hth_zoom_sva`` holds the same properties as concurrent assertions for all
eight channels and every stage at once, and is bound into ``hth_zoom`` in
the zoom unit tests (``make test-zoom_pass``, ``test-zoom_one``,
``test-zoom_mix`` and ``test-zoom_restart``), so it covers k up to 8,
reset under traffic and full queues as far as those tests drive them.

The proofs use ABC's ``bmc3`` and the cover uses ``btormc``. The times below
were taken with ``sby`` on the RTL of commit 1913e9f, with the three runs
side by side and the machine at a load average of 40 to 58, so they are
several times what a proof takes alone (``zoom_k2`` used 1,174 s of
processor time). ``zoom_k1`` was run to depth 80 and stopped after frame 76,
so its time is the time to that frame, and its depth is set to 77. The
limits of the two proofs are above the time that a CI run is given, so a CI
run on a machine as loaded as this one can stop them at the CI limit. On commit 83767ee under ``run_formal.sh
--only``, at a load average near 40, ``zoom_k1`` passed in 1,142 s,
``zoom_k2`` in 844 s and ``zoom_cover`` in 35 s.

.. list-table::
   :header-rows: 1

   * - Proof
     - Depth
     - Time (s)
     - Limit (s)
   * - ``zoom_k1``
     - 77
     - 2,724
     - 8,400
   * - ``zoom_k2``
     - 50
     - 2,762
     - 8,400
   * - ``zoom_cover``
     - 16
     - 74
     - 300
