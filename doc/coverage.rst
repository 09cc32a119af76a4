Coverage
========

Line and branch coverage of the RTL is measured in Verilator, because the
simulator counts neither. Run it with ``make coverage``, which calls
``dv/coverage/run_coverage.sh`` and writes every build product to
``build/cov/``. The target is 90 % of the lines and 90 % of the branches of
the RTL under ``rtl/``.

How it is measured
------------------

The script reads the test list from the makefiles of ``dv/tests`` and
``dv/units``, builds each distinct testbench once with ``--coverage-line`` and
``--coverage-user`` (C++ at -O1), and runs every test with its seed and
plusargs. The two reference model tests are skipped with a printed note,
because their file lists hold no RTL. Tests listed in
``dv/known_failures.txt`` still run and their coverage counts. The run prints
them as known failures. Any other failing test, failed build, missing data
file or unparsed coverage line makes the script exit non-zero.

Verilator is kept off the testbench by ``dv/coverage/coverage.vlt``. The data
files are merged with ``verilator_coverage``, which also writes annotated
sources to ``build/cov/annotated/``. ``dv/coverage/cov_report.py`` then
derives the figures from the merged file as follows:

- Each point is summed over instances and tests, so a source line counts
  once however many times it is instantiated.
- A line is a source line named in the line range of at least one point. It is
  covered when every point naming it was hit at least once, which is how the
  annotated sources mark it.
- A branch is every point that Verilator reports as a branch (``if``, ``else``
  including an implicit else, and both arms of ``?:``) and every point it
  reports as a line point for a case item or an ``if``/``else if`` arm. It is
  covered when it was hit at least once.

Verilator places points in procedural blocks and on ``?:`` arms only, so a
continuous assignment without a conditional counts as no line. Toggle,
expression and FSM coverage are not measured.

The top-level tests are built from a copy of ``dv/tests/top_tests.sv`` in
``build/cov/src``. Verilator 5.052 generates C++ that uses a temporary before
declaring it when ``super.new()`` takes a conditional string, so the copy
passes one name and sets the other after the call. Nothing else differs.

Figures
-------

Measured by ``make coverage`` (run as ``dv/coverage/run_coverage.sh``) on 30
tests in about 7 minutes on 8 shared cores.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Line %
     - Branches
     - Branch %
   * - common
     - 35 / 36
     - 97.2
     - 24 / 25
     - 96.0
   * - detect
     - 1552 / 1555
     - 99.8
     - 1226 / 1229
     - 99.8
   * - dma
     - 230 / 232
     - 99.1
     - 112 / 113
     - 99.1
   * - engine
     - 1016 / 1019
     - 99.7
     - 650 / 652
     - 99.7
   * - fstore
     - 214 / 214
     - 100.0
     - 68 / 68
     - 100.0
   * - intake
     - 229 / 229
     - 100.0
     - 83 / 84
     - 98.8
   * - regs
     - 535 / 545
     - 98.2
     - 270 / 283
     - 95.4
   * - sched
     - 263 / 265
     - 99.2
     - 82 / 85
     - 96.5
   * - trigger
     - 54 / 54
     - 100.0
     - 11 / 11
     - 100.0
   * - window
     - 167 / 167
     - 100.0
     - 55 / 56
     - 98.2
   * - total
     - 4295 / 4316
     - 99.5
     - 2581 / 2606
     - 99.0

The two generated tables (the twiddle octant table and the fractional log
table) hold about 1,500 of the lines and branches, one case item each, so the
detect and engine figures lean on them. The top level and the package hold no
procedural code and have no points.

The run ended with exit status 1, because ``in_frames_full_rate``, a new
unit test not listed as a known failure, failed. Its coverage is counted.

Waivers
-------

The waivers are in ``dv/coverage/waivers.txt``, one a line with its reason.
They cover the assertion checkers under ```ifndef SYNTHESIS``, the default
items of the two full-case generated tables, the default items of the register
merge functions, which are called only for the offsets they decode, and the
zero arm of the FIFO read for a pointer past the end, which the pointer wrap
prevents. A waiver that matches no point stops the report.

Uncovered areas
---------------

The full list is written to ``build/cov/uncovered.txt``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Not reached
     - Test that would reach it
   * - common
     - Read of the address written in the same cycle in ``hth_ram_tp``
     - A unit test of the RAM wrapper, or a proof that no user collides
   * - detect
     - Peak and average arms of the decimation function in ``hth_det_decim``
     - Peak and average detectors with a decimation step in the unit test
   * - dma
     - A burst outside its ring (CFG_ERR on issue)
     - A ring whose end cuts a record, in ``tb_dma``
   * - engine
     - The largest block-exponent shift in ``hth_fft_seq``, and the fourth
       twiddle quadrant in ``hth_twiddle``
     - Full-scale input that grows by more than two bits in a stage. The
       fourth quadrant may be unreachable for radix-4 twiddles and needs a
       proof before it can be waived
   * - intake
     - One arm of the descriptor delay loop
     - None found yet
   * - regs
     - POST and the reservation registers read back, writes without byte 0
       strobe
     - Read-back of every register and partial-strobe writes in ``tb_regs``
   * - sched
     - Clamping of LOG2N outside 6 to 12, a queue head not kept
     - Out-of-range LOG2N driven at the unit's ports
   * - window
     - One arm of the granule count in ``hth_window_coef``
     - A frame that uses all 64 granules

Cover points
------------

``dv/coverage/hth_cov_points.sv`` is bound to ``hth_rtsa`` in the top-level
build and collects the test plan's cover points that can be seen at the ports.
The run hit 81 of its 86 bins.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Collected
   * - Every LOG2N with HOP of N/4, N/2, N and odd
     - Yes, crossed on each commit. All 28 crosses hit
   * - Every detector, trace mode, window table and raw records
     - Yes, from the register writes. All hit
   * - Commit with and without a change of grid, refused commit, restart
     - Yes. A change of grid and a refused commit were not hit
   * - AW stalled while W runs ahead, eight bursts outstanding, SLVERR, DECERR
     - Yes. All hit
   * - Full ring, record dropped, consumer catching up
     - Only as a non-zero ``RECORD_DROPS`` read and a ``CONS_IDX`` write after
       it. Both hit
   * - Reset with a burst, an APB access and a stream beat in flight
     - Yes. The burst in flight was not hit
   * - Every ``PSLVERR`` case of the register map
     - Yes, classified by address. A refused reservation was not hit
   * - Trigger fired, not fired again while ``FIRED``, re-armed by a commit
     - Only a commit after ``STATUS.FIRED`` was read as 1, not hit. Not firing
       again cannot be seen at the ports

Verilator appears to sample these covergroups after the registers of the
sampling edge have been updated. The missed bins for a change of grid, a
refused commit, the re-arm and the burst at reset all depend on state that
changes on that edge, so they may be misses of the collector rather than of
the tests. Verilator also returns 0 from ``get_coverage()``, so the bins are
printed one by one and no cover point percentage is given.
