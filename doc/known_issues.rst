Known issues
============

This is the one list of features not built yet, tests that fail, targets
missed and weaknesses found. Each entry gives its reason. The tests named in
``dv/known_failures.txt`` fail and stay in the suite, and ``make test`` does
not fail on them.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - State
   * - Reservations, earliest-deadline-first service, deficit round robin and
       admission
     - The scheduler serves channels round robin with the dispatch rules of
       the design review. ``RESERVE``, ``PERIOD`` and ``QUANTUM`` are stored
       but unused, ``ADM_USED`` reads 0 and ``ADM_REFUSED`` is never set. The
       real-time target for admitted eight-channel mixes, the isolation target
       and the service bound are therefore not measured
   * - Draining
     - Clearing ``CTRL.ENABLE`` drops the channel's open and queued frames at
       once, but ``STATUS.DRAINING`` and ``CH_STATE[15:8]`` read 0 and the
       channel accepts static writes and a new enable at once, while its
       frames on an engine and its records may still be in flight. Test
       ``top_drain`` fails on this
   * - IQ capture
     - The trigger fires, flags the record and raises its event, but no
       samples are pinned or captured and ``CAP_DONE``, ``CAP_SKIPPED`` and
       ``STATUS.CAPTURE_ACTIVE`` are never set. Test ``top_capture`` fails on
       this
   * - Place and route
     - ``make pnr`` is not written. It is a release step

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - Test
     - Reason
   * - ``top_drain``
     - Draining is not built (see above)
   * - ``top_capture``
     - IQ capture is not built (see above)

Targets and figures
-------------------

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Best measured
   * - Clock at the slow corner
     - 80 MHz (12.5 ns) after place and route
     - Met only by the synthesis tool's estimate of the layout, +0.90 ns
       worst slack (``make synth``). With a fixed 12.5 ns goal instead of a
       floating period the same estimate missed by 1.35 to 2.6 ns, because
       the tool then builds every path just fast enough before wires are
       added. Place and route were not run
   * - Stage-1 start after the engine's request (``make test-fs_wheel``)
     - Wheel wait of at most 15 cycles
     - 17 cycles from the request, of which 2 are the request's own
       registration and at most 15 the wheel wait
   * - Service bound of a backlogged reserved channel
     - Proved formally at a reduced size
     - Not proved, because reservations are not built (see ``doc/formal.rst``)

Weaknesses
----------

- The scheduler's predecessor rule (design review DR-2) works from an
  estimate of the predecessor's remaining time. When the detectors stall an
  unload, a frame can finish before its predecessor's unload ends (22 frames
  in ``make test-sched_stall``).
- A channel whose frame has waited 4,096 cycles gets priority in the
  scheduler, so that small frames are not starved behind large ones. While
  such a channel waits, an engine can stay idle.
- The intake decides overflow from holder positions two cycles old, and the
  scheduler's hold can stay up to three cycles on a frame that has left the
  queue. Both err only towards dropping.
- The drops of a disable are reported over up to 11 cycles. A channel enabled
  again within that time counts them after its counters were cleared. A frame
  already offered to an engine when its channel is disabled is still
  processed.
- The frame store's write check cannot name the channel of a write, because
  a write carries no channel. The intake checks that each write falls in its
  own channel's partition.
- The wheel of the frame store is checked by exhaustive simulation of 64
  write-pointer alignments and 200 random ones, not every alignment of eight
  channels, and not formally.
- A detector pipeline takes a frame only after the previous record has left
  it, which costs 20 to 23 cycles per frame.
- A burst that fails the DMA's ring check (reachable only with a
  configuration that the registers refuse) is dropped with ``CFG_ERR``, and
  its record is still published.
- The butterfly takes the full-precision window products of stage 1, so its
  multiplier array is 48 multipliers of 18 x 18 bits and about 1.1 mm2.
- The log conversion constant 49321/256 exceeds 640 log10(2) by about 0.001,
  so L can be up to about 1.2 units (1/64 dB) above 640 log10 of the true
  power at the largest exponents. This is the specified arithmetic.
- ``o_s_tready`` and ``o_pready`` are gated by ``i_rst_n`` without a
  register, so that they are low in the first cycle of a reset. This leaves
  a path from the reset input to two outputs.
- The case in which both DMA sources start records of one channel in the
  same cycle is not reached by any simulation test.
- The formal proofs are bounded, not unbounded. The sequencer is proved at
  N = 64 only, the DMA burst proof only for small rings and short records,
  and the ready-queue proofs never reach a full queue (``doc/formal.rst``).
- Mutant M24 is waived, with its reason in ``dv/mutants/waived.txt``.
- The port covergroups may sample state a cycle late in Verilator, so a few
  of their bins may be missed by the collector rather than by the tests
  (``doc/coverage.rst``).
- The top-level scoreboard's frame grid and commit timing follow the test
  writer's reading of the specification. A misreading shared with the
  reference model's author would go unseen.
