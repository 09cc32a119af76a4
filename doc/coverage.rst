Coverage
========

Line and branch coverage of the RTL is measured in Verilator, because the
simulator counts neither. Run it with ``make coverage``, which writes every
build product to ``build/cov/``. The target is 90 % of the lines and 90 % of
the branches of the RTL under ``rtl/``.

How it is measured
------------------

``dv/coverage/coverage.mk`` reads the test list from the makefiles of
``dv/tests`` and ``dv/units`` and makes a target for each bench, each build
and each run. Every test runs on the bench of its top, which is built once
from the union of the file lists and C sources of the tests of that top, so a
checker that one test binds (for example the scheduler's checkers of
``frm_sched_sva``) is bound in every test of the bench. Each test then runs on
its bench with its seed and plusargs, and a file that a test writes into the
build folder goes to ``build/cov/test/`` instead. The three reference model
tests run on a bench without RTL and give no coverage, which the report
prints. Tests listed in ``dv/known_failures.txt`` still run and their
coverage counts, and the report prints them as known failures. Any other
failing test, failed build, missing data file, waiver that matches no point,
unparsed coverage line or missed cover bin that the verification notes do not
list makes the report fail.

``dv/coverage/run_coverage.sh`` does the three steps: ``build``, ``run`` and
``report``. A build verilates the bench with ``--coverage-line``,
``--coverage-user``, ``--assert`` and ``--x-initial unique``, with the
generated files joined into at most 16 compiles, and compiles it with the job
slots of the calling make. The generated C++ is compiled at ``-O1``, and the
code that runs only once (construction and initial values) at ``-O0``. A run
passes ``+verilator+rand+reset+2`` and the test's seed, so every variable
without an initial value starts from a value drawn from the seed. The first
bench, the block's, also gets compile jobs of its own (``COV_OWN_JOBS``, half
the cores and at most four), because most runs wait for it. A bench's target
builds it and then runs its tests, the long runs of ``LONG_TESTS`` first,
with the slots of the calling make. ``make coverage`` runs every bench's
target with ``JOBS`` slots (the core count by default) and then the report. A
run is stopped after ``COV_RUN_LIMIT`` seconds (3,600 by default) and then
fails. ``make ci`` runs the same targets in its own pool, and takes the test
stage's verdicts from these runs (see :doc:`verification`).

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

Figures
-------

Measured by ``make coverage`` on commit 2350d72 with the script of that
commit, which ran 105 tests on 17 benches in 52 minutes on 8 cores shared with
other jobs. Every run passed.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Line %
     - Branches
     - Branch %
   * - common
     - 50 / 51
     - 98.0
     - 35 / 36
     - 97.2
   * - detect
     - 1585 / 1588
     - 99.8
     - 1238 / 1241
     - 99.8
   * - dma
     - 468 / 471
     - 99.4
     - 210 / 213
     - 98.6
   * - engine
     - 1540 / 1543
     - 99.8
     - 1173 / 1175
     - 99.8
   * - fstore
     - 575 / 578
     - 99.5
     - 196 / 199
     - 98.5
   * - intake
     - 325 / 326
     - 99.7
     - 114 / 116
     - 98.3
   * - regs
     - 783 / 787
     - 99.5
     - 301 / 304
     - 99.0
   * - sched
     - 635 / 653
     - 97.2
     - 218 / 229
     - 95.2
   * - top
     - 7 / 7
     - 100.0
     - 0 / 0
     - 100.0
   * - trigger
     - 173 / 173
     - 100.0
     - 49 / 49
     - 100.0
   * - window
     - 178 / 178
     - 100.0
     - 55 / 56
     - 98.2
   * - total
     - 6319 / 6355
     - 99.4
     - 3589 / 3618
     - 99.2

The two generated tables (the twiddle octant table and the fractional log
table) hold about 1,500 of the lines and branches, one case item each, so the
detect and engine figures lean on them. The top level and the package hold no
procedural code and have no points.

The register merge functions moved into the register package, whose
functions Verilator does not instrument, so they have no points.

Waivers
-------

The waivers are in ``dv/coverage/waivers.txt``, one a line with its reason.
They cover the assertion checkers under ```ifndef SYNTHESIS``, the default
items of the two full-case generated tables, and the zero arm of the FIFO read for a pointer past the end, which the pointer wrap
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
     - Peak and average arms of the decimation function in ``hth_det_decim``,
       a record offer held by the DMA in ``hth_det_pipe``
     - Peak and average detectors with a decimation step in the unit test
   * - dma
     - The last slot of a ring of one, and two sources taking slots of one
       channel in the same cycle
     - A ring whose end cuts a record, two pipelines starting records of one
       channel in one cycle
   * - engine
     - The largest block-exponent shift in ``hth_fft_seq``, and the fourth
       twiddle quadrant in ``hth_twiddle``
     - Full-scale input that grows by more than two bits in a stage. The
       fourth quadrant may be unreachable for radix-4 twiddles and needs a
       proof before it can be waived
   * - fstore
     - Captures of zero length inside the realignment helpers
     - A capture with PRE and POST both 0 in the capture reader's testbench
   * - intake
     - A pin with no room in the partition, one arm of the descriptor delay
       loop
     - An armed channel whose PRE exceeds its room, which the registers
       refuse
   * - regs
     - Clamping of LOG2N and LOG2P above 12 in the admission engine
     - Out-of-range fields reaching admission, which the commit checks refuse
   * - sched
     - Clamping of LOG2N, deficit saturation, deadlines beyond the horizon,
       parts of the hold's compare helpers, a queue head not kept
     - Long runs of one channel far past its quantum, out-of-range LOG2N at
       the unit's ports
   * - window
     - One arm of the granule count in ``hth_window_coef``
     - A frame that uses all 64 granules

Cover points
------------

``dv/coverage/hth_cov_points.sv`` is bound to ``hth_rtsa`` in the top-level
bench and collects the test plan's cover points that can be seen at the ports.
It has 86 bins. A bin that no test hits fails the coverage stage, unless it
is listed with its reason under Cover bins not hit in :doc:`verification`.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Collected
   * - Every LOG2N with HOP of N/4, N/2, N and odd
     - Yes, crossed on each commit
   * - Every detector, trace mode, window table and raw records
     - Yes, from the register writes
   * - Commit with and without a change of grid, refused commit, restart
     - Yes
   * - AW stalled while W runs ahead, eight bursts outstanding, SLVERR, DECERR
     - Yes
   * - Full ring, record dropped, consumer catching up
     - Only as a non-zero ``RECORD_DROPS`` read and a ``CONS_IDX`` write after
       it
   * - Reset with a burst, an APB access and a stream beat in flight
     - Yes
   * - Every ``PSLVERR`` case of the register map
     - Yes, classified by address
   * - Trigger fired, not fired again while ``FIRED``, re-armed by a commit
     - Only a commit after ``STATUS.FIRED`` was read as 1. Not firing again
       cannot be seen at the ports

The covergroups have no clocking event of their own. One ``always_ff`` block
calls each group's ``sample()`` in the clock of its event, so every value is
read as it was before the edge. With a clocking event, Verilator judged the
event before the edge but read the values after the registers of that edge
had been loaded, as its generated code shows. A commit then saw its own new
grid and cleared fired flag, a refused commit saw ``PSLVERR`` already low, and
a reset saw its bursts already cleared, so four bins (a change of grid, the
re-arm after a firing, a refused commit and a burst in flight at reset) were
never hit, although the tests make all four. With the groups sampled from
the ``always_ff`` block, runs of ``top_registers``, ``top_reset``,
``top_commit`` and ``top_trigger`` on the coverage build of ``tb_top`` of
commit c0d3009, started from zero initial values, hit all four (a refused
commit 17 times, a change of grid 25 times, a burst in flight at 3 of 3
resets and the re-arm once). Verilator also returns 0 from
``get_coverage()``, so the bins are printed one by one and no cover point
percentage is given.
