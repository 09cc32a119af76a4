Top-level verification
======================

The top-level tests drive ``hth_rtsa`` through its three ports and compare
every record that it publishes with the C reference model, byte for byte.
They are written against the interface specification alone and use no
internal signal. Expected values come from the reference model (called over
DPI-C) or, for the SQNR figure, from NumPy.

Testbench
---------

The testbench is class based and uses no UVM. It builds in the simulator and
in Verilator (``dv/tb/run_verilator.sh TEST``). The top module ``tb_top``
runs an 80 MHz clock and instantiates the block with its ports connected by
name. A test is chosen with ``+test=NAME``.

.. list-table::
   :header-rows: 1

   * - Component
     - File
     - What it does
   * - Port interfaces
     - ``dv/tb/tb_if.sv``
     - Clocking blocks, and concurrent assertions on the stream, APB and AXI
       rules that a single cycle shows
   * - APB host
     - ``dv/tb/tb_apb.svh``
     - Read, write, strobed write and expected ``PSLVERR``, with a 32-cycle
       limit on every transfer
   * - Digitizer
     - ``dv/tb/tb_digitizer.svh``
     - Up to eight channels on ``i_s_tdest`` with their own sample period,
       random gaps, pattern (random, tone, ramp, full scale or a vector file)
       and time stamp (the shared 64-bit cycle counter or a per-channel count)
   * - Memory
     - ``dv/tb/tb_axi_mem.svh``
     - AXI4 write slave with random ``AWREADY`` and ``WREADY`` stalls, or
       both held high in and out of reset, random response delays, SLVERR or
       DECERR on chosen bursts, and a sparse memory
   * - Scoreboard
     - ``dv/tb/tb_sb.svh``
     - Follows each channel's frame grid, runs each frame through the model,
       and reads the ring through ``PROD_IDX`` and ``CONS_IDX``
   * - Environment
     - ``dv/tb/tb_env.svh``
     - Reset, window loading, channel set-up, running commits and draining

The scoreboard cuts each channel's accepted samples into frames exactly as
the Frames and Commits sections of the interface specification describe,
including the end of the old grid when a commit changes N or HOP. Register
writes and commits made while a channel runs are queued with the stream
position at which they were written, and are handed to the model between the
frames that they separate. Published records are read from the memory at
their slot, matched to the expected record by sequence number, and the slot
is then filled with a marker pattern so that a byte the block fails to write
shows up in the next record of that slot.

When a raw record differs, the scoreboard also searches every window table
and base for one that reproduces the bins, and prints it, which tells a
wrong table apart from a wrong transform.

The memory checks every burst: length at most 16 beats, size 16 bytes,
INCR, ID 0, the fixed cache, protection and QoS values, no 4 KB crossing,
``WLAST`` on exactly the last beat, all strobes set, at most eight bursts
without a response, and every byte inside the ring or capture window of an
enabled or draining channel. Data may arrive ahead of its address. While
``i_rst_n`` is low, from the first clock edge of the reset on, no valid or
ready output may be high. They must stay low at E0 and E1, the first two
edges that sample ``i_rst_n`` high, because the units leave reset two cycles
after the port, and ``o_s_tready`` must be high from E2 on.

Every top-level test also runs the scheduler's service-bound checker
(``a_sched_bound``) on the block's dispatch port, with each reserved
channel's bound B taken from the model. A head is checked while its channel
is enabled and has credit, so a head that waits longer than its bound fails
the test.

Every top-level test also checks the turn order of the round robin
(``dv/tb/tb_turn.svh``, with its state kept in the reference model). The
deficits and the cycle of each addition of quanta are not visible at the
interfaces between units, so the checker follows the frames queued, the
offers and takes of the dispatch port and the engines' status, and keeps
every state of the round robin that the offers seen so far allow, each
deficit as a range. A round-robin offer that no such state allows under the
Scheduling rules fails the test. A head counts as eligible only when its
channel's earlier frames have unloaded, or when its shortest compute time
covers what is left of the last one's unload, for the ten cycles before the
offer, so the offers that can fail are those that pass over such a head. A
raw frame is charged the range of the unload tables of this release and the
first, because the histogram share is not seen, and the credit windows are
counted from the reset, as the scheduler notes give them. Each test prints
the offers judged when it closes, and ``top_resv_turns`` requires at least 200
offers that pass over a certainly eligible head.

The testbench files carry a time scale of 1 ns / 1 ps and the RTL carries
none, so a lint of the whole testbench needs that default time scale (for
slang, ``--timescale 1ns/1ps``).

Every test has a cycle watchdog, fixed seeds, and ends with a single
``TEST PASSED`` or ``TEST FAILED`` line. A test that made no check fails.

Tests
-----

Run a test with ``make test-NAME``. The log is in the build folder under
``test/NAME.log``.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Specification sections
   * - ``top_one_channel``
     - One channel at a time, every N from 64 to 4096, HOP of N/4, N/2, N and
       an odd value, four window shapes in all four tables at several bases,
       the three detectors and the five trace modes, and one raw-bin
       configuration per N. Channels and time stamp modes rotate, and
       per-channel stamps wrap past 2^64. Every record is compared, and
       ``FRAMES``, ``FRAME_DROPS``, ``RECORD_DROPS`` and ``RECORDS`` are
       checked
     - Frames, Numeric processing, Records, Rings
   * - ``top_sqnr_4096``
     - The multitone of the verification model at 4096 points through a raw
       record. The bins are compared with the model and written to a file,
       and the SQNR script scores them, printing ``RESULT sqnr_4096``
     - Numeric processing
   * - ``top_rate_80msps``
     - One channel with a sample every cycle, 4096 points and HOP 2048 for
       200 frames, with the reservation of the budget. Prints
       ``RESULT dropped_frames_80msps`` from the records that did not arrive
       and checks it against ``FRAME_DROPS`` and ``RECORD_DROPS``
     - Sample stream, Frames, Records
   * - ``top_axi_stress``
     - Four channels at once, with digitizer settings drawn by
       ``randomize()``, behind heavy ``AWREADY`` and ``WREADY`` stalls,
       delayed responses, a long address stall, and SLVERR or DECERR on five
       bursts. Checks ``AXI_ERRORS`` and ``AXI_ERR`` per channel against the
       injected responses, and that every record still completes and matches
     - AXI4 writes, Error cases
   * - ``top_ring_full``
     - A ring of four slots left unconsumed for twelve frames. Checks
       ``PROD_IDX``, ``RECORD_DROPS``, ``REC_DROP``, ``o_irq`` and
       ``IRQ_STATUS``, then consumes the ring and checks that later
       exponential-average records include the dropped frames
     - Rings, Events, Error cases
   * - ``top_reset``
     - Three resets during stream, APB and AXI traffic, with a zoomed
       channel keeping the zoom chain busy. Checks that the outputs stay
       quiet in reset, that an APB read and a stream beat offered as the
       reset ends complete, that no abandoned burst reappears, the reset
       values afterwards (the zoom registers included), and a normal run
       after each reset
     - Reset
   * - ``top_reset_first``
     - Steps edge by edge from E0, the first edge that samples ``i_rst_n``
       high. A stream beat held from the reset and one first offered at E2
       must both be taken at E2 and counted in ``DISCARDS``, with
       ``o_s_tready`` first high at E2. APB accesses with their setup phase
       at E0, E1 and E2 must complete no earlier than E2 and within 32
       cycles, and a write set up at E0 must read back. With ``AWREADY`` and
       ``WREADY`` held high through a reset that cuts bursts in flight, no
       burst or beat may appear until a channel runs, and its records must
       match with no stalled cycle
     - Reset
   * - ``top_reset_x``
     - The block in four states from unknown flip-flops and RAM words, with
       its own testbench (``dv/tb/tb_reset_x.sv``). ``i_rst_n`` is high for
       four idle cycles and then low for eight, the reset length of the other
       tests, as the Reset section gives no minimum. In every cycle from the
       first edge in reset to the end of the run, the seven control outputs
       must be known and low in reset, the five handshakes also low in the
       cycles ending at E0 and E1, ``o_s_tready`` high from E2 on, and
       ``o_m_awvalid``, ``o_m_wvalid`` and ``o_irq`` low after the reset. A
       read of ``ID`` with its setup phase at E2, and another after 300 idle
       cycles, must give 0x48525441 without ``PSLVERR``. A message names the
       output and the cycle of each failure. The block's assertions are held
       off until the fourth edge in reset, because before it they see only
       the unknown start state
     - Reset
   * - ``top_registers``
     - Reset values of every register of all eight channels, read-only and
       read-write fields, byte strobes, W1C events, an event set while it is
       cleared, the interrupt, unmapped addresses, table and mask reads,
       refused enables and commits, static writes while enabled, shadow
       writes while a commit is pending, table writes to entries in use, and
       static writes and enables while a channel drains with its records
       held back by the memory. Running commits to N = 1024 in a partition
       of 512 samples, on a plain and on an armed channel, must get
       ``PSLVERR`` and ``CFG_ERR`` and leave the old set giving records with
       no drop, and a commit to N = 512 in that partition must be taken
     - Registers, Enabling a channel, Commits, Coefficient tables and masks
   * - ``top_commit``
     - Six commits on a running channel (detector and trace mode, window
       table, HOP, N with HOP, raw records, block averaging) and a trace
       restart. Checks ``COMMIT_PENDING`` until the frame start, that every
       frame has the configuration of its own frame start, and that the
       sequence numbers run on across every change of grid
     - Commits, Trace modes

   * - ``top_eight_channels``
     - All eight channels at once, each with its own N, HOP, window table,
       detector, trace mode, partition, rate and pattern, and one with raw
       records. Every record is compared and the frame and record counters
       are checked
     - Sample stream, Frame store partitions, Where requests meet
   * - ``top_tables``
     - All four coefficient tables loaded in full with random values, then
       each used by a raw 4096-point frame and by 64-point frames at the top
       base, so that a table write landing in another table shows up
     - Window, Coefficient tables and masks
   * - ``top_trigger``
     - An armed channel with a 100 dB mask, quiet frames and then a tone.
       Checks the mask-hit and fired flags in the records, ``TRIGGER``,
       ``TRIGGERS``, ``STATUS.ARMED`` and ``STATUS.FIRED``, and re-arming by
       a commit
     - Trigger and capture, Commits
   * - ``top_capture``
     - A capture at 80 MS/s and 4096 points with PRE and POST. The capture
       record in the capture window is compared byte for byte with the
       samples the digitizer sent, no sample may drop, and ``CAP_DONE`` and
       ``CAPTURES`` are checked. An enable whose capture window is one byte
       short is refused
     - Trigger and capture, Capture reading, Records
   * - ``top_capture_commit``, ``top_capture_rearm``
     - A commit pending on a loud frame. When the stream pauses until the
       frame's decision, the frame fires and its record and capture use the
       old set. When the next frame start takes the commit a few cycles after
       the loud frame ends, that frame is decided after the re-arm point and
       must not fire. The re-arming test sets ``FIRED``, commits inside a
       frame and sends loud samples from half a hop before the re-arm point,
       and only the frame that starts at the re-arm point may fire
     - Trigger and capture, Commits, Where requests meet
   * - ``top_capture_rearm_busy``
     - A channel at 80 MS/s with N = 1024 and HOP 512 whose re-arming commit
       takes effect while the two loud frames before it are on the engines
       and a third spans the re-arm point, once with the trigger armed and
       once with ``FIRED`` set. None of the three may fire and the frame that
       starts at the re-arm point must. The mask-hit and fired flags of every
       record, ``FIRED``, ``TRIGGER``, ``CAP_DONE``, ``TRIGGERS`` and the
       capture are compared with the model. Last, the channel is re-armed and
       disabled with a commit pending while two loud frames are on the
       engines. Both must publish their records with the mask hit and
       without firing, nothing may be written into the capture window, and
       the open frame must be dropped
     - Trigger and capture, Commits, Disabling a channel
   * - ``top_capture_jobs``
     - Four channels streamed side by side so that their frames end within
       four cycles, two firing on both detector pipelines at once and two
       right behind them, each re-armed in the frame after every firing so
       that it fires every other frame, the fastest the re-arm rule allows.
       Four rounds, with every capture compared with the model and the
       digitizer's samples, and ``TRIGGER``, ``CAP_DONE``, ``CAP_SKIPPED``
       and the counters checked in each round
     - Trigger and capture, Capture reading
   * - ``top_capture_two``, ``top_capture_many``
     - Two channels capturing at once, one at 1 MS/s waiting for 2,048
       post-trigger samples and one reserved at 20 MS/s with N = 1024 and
       PRE 512, whose capture must complete within its bound with no frame
       lost, and captures on many channels at once
     - Capture reading, Reservations and admission
   * - ``top_capture_disable``, ``top_capture_truncate``
     - A disable during a capture that waits for post-trigger samples: the
       capture ends truncated, draining ends within its bound, and another
       channel's capture goes on
     - Disabling a channel, Trigger and capture
   * - ``top_drain``
     - Channel A disabled with a frame on an engine and a record queued, then
       channel B enabled on A's partitions, trace points and ring: refused
       with ``PSLVERR`` and ``CFG_ERR`` while A drains, accepted after
       ``STATUS.DRAINING`` clears, with B's records correct and no byte
       outside B's ring
     - Disabling a channel, Enabling a channel
   * - ``top_drain_hist``
     - A raw 8192-point channel disabled six times, each with two or more
       frames started, while two channels with 16,384-cell histograms keep
       the port busy and 10% of ``AWREADY`` and ``WREADY`` cycles stall. Each
       drain must end within 32,768 cycles plus the stalled cycles, at least
       one histogram burst must be issued during each drain, and every raw
       and histogram record must match. Prints ``RESULT drain_hist_max`` and
       the histogram bursts counted
     - Disabling a channel, Histogram share in admission
   * - ``top_capture_skip``, ``top_capture_overflow``
     - Captures whose range is no longer stored, after a partition overflow
       and after a sample drop inside PRE: skipped with ``CAP_SKIPPED`` and
       ``CAP_SKIPS`` and nothing written to the window
     - Trigger and capture
   * - ``top_capture_reset``, ``top_capture_axi_error``
     - A reset during a capture, and SLVERR or DECERR on a capture burst
       (``AXI_ERRORS``, ``AXI_ERR``, the capture still completes)
     - Reset, AXI4 writes, Trigger and capture
   * - ``top_capture_edges``, ``top_capture_stalls``, ``top_capture_long``
     - Short captures with no PRE or no POST and a header-only capture,
       captures behind AXI stalls, and a long post-trigger capture
     - Trigger and capture, Records
   * - ``top_resv_mix0`` to ``top_resv_mix4``
     - Five eight-channel mixes drawn on fixed seeds over N 64 to 4096, hops
       N/4 to N, trace and raw output, admitted as the model computes and
       run with no dropped frame on any reserved channel
     - Reservations and admission
   * - ``top_resv_isolation``
     - One channel's ring held full and another committing a new N, window
       and P every frame, with every other reserved channel losing no frame
       and its worst frame-to-record latency against two frame periods plus
       4,000 cycles
     - Reservations and admission, Rings, Commits
   * - ``top_adm_edges``
     - Admission at the engine limit and one frame past it, the beats limit,
       the latency and raw refusals, a second raw 4096-point channel refused
       for the unload wait in its neighbour's blocking term, a commit pending
       at the disable whose set the next enable refuses, a reserved 64-point channel beside four
       4096-point channels run without loss, and the smallest partition
       admitted at 80 MS/s run without loss. ``PSLVERR``, ``ADM_REFUSED``,
       ``ADM_USED`` and ``ADM_BEATS`` are compared with the model after every
       checked request
     - Reservations and admission
   * - ``top_resv_64pt``
     - Eight channels at 64 points and 75% overlap: admission refuses what
       exceeds the capacity, the admitted channels lose nothing, and the
       admitted aggregate rate is printed
     - Reservations and admission
   * - ``top_resv_drr_shares``
     - A reserved 64-point channel at HOP 16 and a frame every 96 cycles,
       which takes about half of the engines, beside three unreserved
       channels of 256, 128 and 64 points with quanta 64, 128 and 256 (the
       smallest below the smallest charged cost, 104), each kept backlogged.
       The engine cycles served over four windows after a one-window warm-up
       must be within 5% of the ratio of the quanta, with at least 100 frames
       of the slowest channel. Prints ``RESULT resv_drr_cycles_chN`` and
       ``RESULT resv_drr_share_chN``. Each unreserved channel's worst wait
       must be within its V, and both are printed (``RESULT
       resv_drr_shares_wait_chN`` and ``RESULT
       resv_drr_shares_wait_bound_chN``). The reserved channel must lose no
       frame and stay within L. The reserved load keeps every share below what its
       channel can take alone. In one run with the other two unreserved
       channels left idle, the 64-point channel took all 2,731 frames that
       its stream offered in the four windows, against 1,892 in the test
     - Scheduling
   * - ``top_resv_leftover``
     - Four reserved 4096-point channels at the largest A that admission takes
       for them (over hops and sample periods, each ``RESERVE`` raised from
       the smallest while the model admits it, 111,120 cycles)
       beside two backlogged unreserved 64-point channels with quanta of g
       and 2g (608 and 1,216). The reserved channels must lose no frame and
       stay within L, and each unreserved channel's worst wait must be within
       its V. The worst wait and V_u are printed side by side as ``RESULT
       resv_leftover_wait_chN`` and ``RESULT resv_leftover_wait_bound_chN``.
       The split of the leftover is printed against the quanta and
       only its direction is checked. In one run with the first small
       channel left idle, the second took 8,437 frames in the measured
       interval, and the two together take 15,314, so neither can reach a
       2/3 share
     - Scheduling, Admission
   * - ``top_resv_enable_credit``
     - A reserved mix and two backlogged unreserved channels run while a
       reserved 4096-point channel at 50% overlap and ``QUANTUM`` 0 is
       enabled five times, 3,000 to 61,000 cycles into a window counted from
       the reset, at the highest sample rate admission takes beside the mix
       (an enable at the next faster rate is refused first). Its stream
       starts at the enable, and from its first frame it must lose nothing
       and stay within L
     - Scheduling, Admission
   * - ``top_resv_mix1_unaligned``, ``top_resv_mix3_unaligned``
     - Mixes 1 and 3 of ``top_resv_mix0`` to ``top_resv_mix4`` with the
       streams started 21,011 and 47,123 cycles after the last admitted
       request instead of after a window start
     - Scheduling, Reservations and admission
   * - ``top_resv_isolation_limit``
     - ``top_resv_isolation`` without the unreserved channel, at the shortest
       common frame period (a multiple of 1,024 cycles, so that every sample
       period is whole) that the model admits. Its A must be at least 85%
       of the largest A that the model admits for the mix over all common
       periods, and both are printed. The channels other than the full ring
       must lose no frame and stay within L and within two frame periods plus
       4,000 cycles
     - Reservations and admission, Rings, Commits
   * - ``top_resv_drr_held``
     - A reserved 256-point channel at a frame every 2,048 cycles beside three
       backlogged unreserved channels: one of 64 points at HOP 16 with
       ``QUANTUM`` 4096, whose head waits for its own previous frame, and two
       of 1024 points at HOP 256 with quanta 256 and 768, paused at 24
       unread frames. After a one-window warm-up the test runs one window at
       a time until the channel with quantum 256 has 640 frames, four times
       the 160 frames after which the earlier debt rule reached its limit,
       and fails if that takes more than 100 windows.
       The 64-point channel must take less than its quantum's share, and the
       engine cycles of the 1024-point channels must be within 5% of 1:3 over
       the measured run and over its last quarter. Prints ``RESULT
       resv_drr_held_ratio_whole`` and ``RESULT
       resv_drr_held_ratio_last_quarter``. Every record is compared with the
       model, no channel may lose a frame, the reserved channel must stay
       within L and each unreserved channel's worst wait within its V. On
       the round robin with bounded deficits the ratio is 2.9969 over the
       run and 3.0000 over its last quarter, with 2,606 frames of 1024
       points in 1.8 million cycles. On the earlier debt rule the test
       failed with ratios of 0.75
     - Scheduling
   * - ``top_resv_drr_held_4096``
     - ``top_resv_drr_held`` with the quantum-768 channel at 4096 points and
       HOP 1024, so that the two shares are charged at different costs (872
       and 3,704). It is paused at 16 unread frames in 40 granules, the
       1024-point channel at 20 in 12 granules, and the warm-up is two
       windows, because the 4096-point backlog takes that long to build. The
       ratio is 3.0034 over the run and 3.0045 over its last quarter. On the
       earlier debt rule the test failed with ratios of 0.66
     - Scheduling
   * - ``top_corners``
     - Back-to-back frames of odd and even stage counts on one channel, with a
       commit after every frame between 4096 and 64 points (raw) and between
       512 and 256 points, while a second channel keeps the other engine busy.
       A commit written inside the frame that fires the trigger, checking that
       the firing record has the old configuration and that the next frame
       start takes the commit and clears ``STATUS.FIRED``. Full-scale square
       waves through a rectangular window at five sizes, with the model
       confirming growth in every stage and the block exponent and every bin
       compared. All eight channels at 64 points and HOP 16 with a sample
       every 26 cycles each, which is the whole budget of two engines at 104
       cycles a frame, with no frame dropped. Prints
       ``RESULT corners_rate_64pt_hop16``
     - FFT, Block floating point, Commits, Where requests meet, Frames
   * - ``top_isolation``
     - One channel whose ring of two slots is never consumed, one that commits
       a new size after every frame, and three steady channels (1024, 256 and
       64 points) with a frame period of 2,048 cycles. The steady channels
       must lose no frame and match the model, and each record is timed from
       the acceptance of the frame's last sample to the ``PROD_IDX`` read that
       shows it. Every channel runs unreserved (``top_resv_isolation`` is the
       reserved run). Prints ``RESULT isolation_latency_max`` against two
       frame periods plus 4,000 cycles, and ``RESULT isolation_dropped_frames``
     - Rings, Commits, Where requests meet
   * - ``top_drops``
     - A 1024-point channel at a sample a cycle in 1,536 samples of frame
       store while two raw 4096-point channels hold both engines, then a
       64-point channel at HOP 16 and a sample a cycle whose ready queue
       fills. Each record is placed by its time stamp. A record off the
       previous record's grid must carry the discontinuity flag and start
       after the end of that record's frame, and every record is compared
       with the model. ``FRAME_DROPS`` must equal the sequence gaps plus the
       complete frames lost after the last record, ``FRAMES`` and ``RECORDS``
       the records, and the queue case must drop no sample. The test fails at
       present because ``FRAMES`` also counts the frames dropped on the full
       queue (247 against 113 records)
     - Frame store partitions, Frames, Error cases
   * - ``top_commit_refused``
     - Running commits refused because the record no longer fits the slot
       (P of 256, and raw bins, in a 256-byte slot), with ``PSLVERR``,
       ``CFG_ERR``, no pending commit and the committed set kept, then a
       commit that fits. An armed channel whose mask points are rewritten
       between two levels while 12 frames are compared. Its mask-hit flag
       must be set when the largest point is above both levels, clear when
       it is above neither, and the rest of the record must match the model
     - Commits, Coefficient tables and masks, Where requests meet
   * - ``top_restart_commit_drops``
     - A 64-point max-hold channel at HOP 16 and a sample every cycle in one
       granule, so that it drops samples and frames all the time. Three
       commits of a new DETECTOR, each with the tone 40 dB quieter from the
       commit on. Each record is placed by its time stamp and compared with
       the model, which runs only the frames that have a record. The first
       trace record after each commit must have the restart flag and the
       model's points, which are those of its own frame
     - Trace modes, Commits, Frame store partitions
   * - ``top_restart_ctrl``, ``top_restart_ctrl_drops``
     - A max-hold and a min-hold 64-point channel at HOP 16 with five writes
       of ``CTRL.RESTART`` 5,500 cycles apart, the tone's level flipped by
       40 dB at each write, once with no drop (one sample in 12 cycles, four
       granules) and once with a sample in every second cycle in one
       granule. The first trace record after each write must restart with
       the model's points, and every record is compared
     - Trace modes, Registers, Frame store partitions
   * - ``top_restart_queue_full``
     - A 64-point max-hold channel at HOP 16 and a sample every cycle in 24
       granules, so that its ready queue stays full and drops frames with no
       sample dropped. Five writes of ``CTRL.RESTART``, each followed by a
       quiet tone. The test checks the restart of the first trace record
       after each write and that at least one write's first frame was lost
       at the queue
     - Trace modes, Error cases
   * - ``top_restart_raw``
     - A 256-point max-hold channel enabled with a loud tone, then enabled
       again with raw records and a quiet tone and taken back to trace
       records by a commit of RAW 0 alone. Then, on the running trace, a
       commit of RAW 1 with a new P followed by a commit of RAW 0. The first
       trace record after the raw frames must restart with its own frame's
       points
     - Trace modes, Records, Commits
   * - ``top_restart_avg_lower``, ``top_restart_avg_raise``
     - Three 256-point block averages with AVG_SHIFT 2 that receive exactly
       9, 10 and 11 frames, then a commit of AVG_SHIFT 0 or 3 with the
       stream paused. The first record of the new set must restart, with the
       frame's own values at AVG_SHIFT 0 and the first block of eight counted
       from the commit at AVG_SHIFT 3. A fourth channel in exponential
       averaging changes AVG_SHIFT from 2 to 0 or 3, and its next record must
       not restart. Every frame is run through the model and every record is
       compared
     - Trace modes, Commits
   * - ``top_rate_8192_50``, ``top_rate_8192_75``
     - One 8192-point trace channel (P of 4096) at HOP 4096 and at HOP 2048.
       The test takes from the model the smallest frame period that
       admission accepts with the smallest RESERVE and partition, checks that
       the block refuses one cycle less with that RESERVE and one more, and
       at HOP 4096 a frame every 4,096 cycles (80 MS/s) with RESERVE 17, 18
       and 30. It then streams 200 frames paced to exactly HOP samples per
       frame period, compares every record with the model and checks that no
       frame is lost and that the worst latency is within L plus one polling
       sweep and within two periods plus 4,000 cycles. Prints ``RESULT
       rate_8192_50_admitted_msps`` and ``rate_8192_75_admitted_msps`` with
       the dropped frames and the worst latency
     - Reservations and admission (Unload, 8192-point channels), Frames
   * - ``top_one_channel_8192``
     - One 8192-point channel at a time in eight configurations: HOP of 2048,
       4096, 8192 and the odd values 3001, 5001 and 6143, P from 8 to 4096
       (decimation by 1024 down to 2) with each detector, the five trace
       modes including an exponential average with AVG_SHIFT 8, raw bins,
       both table pairs (a Hann and a random half-window), trace partitions
       at either end of the trace store and full-scale, ramp, tone and
       random signals with stamps that wrap past 2^64. Every record is
       compared and ``FRAMES``, ``FRAME_DROPS``, ``RECORD_DROPS`` and
       ``RECORDS`` are checked
     - Frames, Numeric processing, Records
   * - ``top_sqnr_8192``
     - The 8192-point multitone of ``gen_multitone.py --points 8192`` through
       a raw record on window tables 0 and 1. The record is compared with
       the model and the bins are scored by ``sqnr.py --points 8192``, which
       prints ``RESULT sqnr_8192`` with no target
     - Window, FFT, Block floating point
   * - ``top_tables_8192``
     - Commits on a disabled channel refused at 8192 points for tables 1 and
       3, a base of 1 or 63 and P of 8192, and taken for table 2 at base 0
       and for 4096 points on table 1. An enable of raw 8192 points with a
       64 KB slot is refused with ``CFG_ERR``. With the channel enabled on tables 0
       and 1, coefficient writes into both tables are refused with
       ``PSLVERR`` and ``CFG_ERR`` and writes into tables 2 and 3 are taken.
       Running commits to table 1 and to table 2 at base 2 are refused, one
       to table 2 at base 0 is pending, and writes into tables 1, 2 and 3 are
       then refused. Once the new set's records are out, tables 0 and 1 take
       writes again. While the channel drains with a frame on an engine,
       writes into tables 2 and 3 are refused, and they are taken once it
       has drained. Every record is compared with the model
     - Window, Commits, Coefficient tables and masks
   * - ``top_b2b_8192``
     - Raw records of 8192, 64, 128, 4096 and 256 points on one channel,
       first alone on idle engines and then committed after every frame so
       that frames of odd and even stage counts follow each other, with
       8192 points after and before 64 points. Each record is timed at the
       AXI port from the later of its last sample and the end of the
       channel's previous record: its first burst within the charged
       transform ``S (N/8 + 16) + 32`` plus 64 cycles, and its last beat
       within ``c + U + 64 + 3 (b_max + b)``. Prints the first-beat time
       and the write span of each size alone and the time of each
       back-to-back record. The block's internal engine cycles are not
       visible at the ports, so the transform is bounded through the first
       beat of its record
     - FFT, Reservations and admission (Scheduling, Unload), Commits
   * - ``top_mix_8192``
     - Eight channels at one frame period: reserved 8192-, 1024-, 2048-,
       512-, 256-, 128- and 64-point channels and an unreserved channel that
       commits between 8192 and 64 points after every frame. The test takes
       the period, over 16,384 to 65,536 cycles, whose reservations, raised
       largest cost first for as long as the model admits the mix and it
       fits the frame store, give the largest A, and prints it as ``RESULT
       mix_8192_used``. The 1024-point channel's ring of two slots is never
       consumed. Every other reserved channel must lose no frame and stay
       within L and within two frame periods plus 4,000 cycles, and the
       committing channel's records must match the model with every commit
       taken
     - Reservations and admission, Rings, Commits
   * - ``top_raw_8192``
     - Two reserved raw 8192-point channels at HOP 2048, started together so
       that their unloads share the port, an armed 512-point channel whose
       capture of 14,000 samples fires as their transforms end, and a
       reserved 256-point channel raised as far as admission allows at the
       common period with the largest A. Each raw record's write span at the
       port must be within its unload U of 7,808 cycles plus the drain of a
       full 2,048-beat output queue at a third of the port (6,144 cycles)
       and 64, and at least one raw record must be written while both the
       capture and the other raw channel write. The 256-point channel must
       lose no frame and stay within L and two periods plus 4,000 cycles,
       and the capture must match its samples. Prints ``RESULT
       raw_8192_record_span_max`` and ``raw_8192_records_sharing_three_ways``
     - Reservations and admission (Unload), Records, Trigger and capture
   * - ``top_raw_8192_stalls``
     - Two unreserved raw 8192-point channels, on table pairs 0 and 1 and 2
       and 3, and an armed 512-point channel whose capture of 14,000 samples
       runs beside them, behind 40% ``AWREADY`` and ``WREADY`` stalls and
       responses delayed by up to 30 cycles. Every record and the capture
       must match, with the memory's burst checks on every write
     - Records, AXI4 writes, Trigger and capture
   * - ``top_adm_commit_8192``
     - A reserved 8192-point channel (RESERVE 12, a frame every 8,192 cycles)
       and a reserved 1024-point channel whose period and RESERVE the model
       chooses so that the commit below is admitted and a raise of its
       RESERVE is refused only because the two sets in flight exceed the
       engine limit. The 8192-point channel commits to 64 points with its
       last frame open and the other channel's RESERVE is raised at once,
       which must be refused with ``ADM_REFUSED`` while ``ADM_USED`` still
       shows the committed sets. After the frame start that takes the
       commit ``ADM_USED`` must count both sets, and once a 64-point record
       is out the same raise must be admitted. Neither channel may lose a
       frame, and both stay within two periods plus 4,000 cycles
     - Reservations and admission (Sets in flight), Commits
   * - ``top_adm_chain_8192``
     - A reserved 8192-point channel beside a reserved raw 1024-point
       channel. After one 8192-point frame it commits to 64 points, and
       after the first 64-point frame, which waits behind the 8192-point
       unload, it commits to raw 128 points. ``ADM_USED`` and ``ADM_BEATS``
       must show the committed sets while each commit is pending, both sets
       once the 64-point frame has taken the first commit, the envelope of
       the 8192- and 64-point sets beside the raw 128-point set once the
       second is taken, all within 7,000 cycles of the 8192-point frame,
       and the last set alone once a 128-point record is out. Prints
       ``RESULT adm_chain_8192_envelope_used``
     - Reservations and admission (Sets in flight)
   * - ``top_adm_widths_8192``
     - Admission at its widest figures with a reserved raw 8192-point channel
       (c = 14,096) at a PERIOD of 1,000,000 cycles: refused in 16 granules
       by the partition rule and admitted in 17, ``ADM_USED`` 112,768 and
       ``ADM_BEATS`` 32,800 at RESERVE 8, and RESERVE 9, 1024, 1025 and 2047
       refused (the last two sums wrap a 17-bit field below the limits). A
       64-point channel is refused beside RESERVE 8 and admitted beside
       RESERVE 7, its PERIOD of 1,048,575 is taken with B and L past 2^20,
       and RESERVE 2047 and a PERIOD of 100,000 are refused. Every decision,
       ``ADM_USED`` and ``ADM_BEATS`` is compared with the model
     - Reservations and admission
   * - ``top_capture_rate_8192``
     - An armed 8192-point channel at HOP 4096 with PRE 4096 and POST 8192 at
       the shortest frame period that admission takes for it, in the
       smallest partition that the partition rule allows with the armed
       terms. 40 frames paced to that period, quiet but for a loud span in
       frame 10, must all be published and match the model within L, and
       the one capture must match its samples and the model's capture
       record. Prints ``RESULT capture_rate_8192_admitted_msps``
     - Trigger and capture, Reservations and admission
   * - ``top_square_8192``
     - Raw 8192-point frames through a rectangular window (every coefficient
       0xFFFF) of full-scale square waves: DC, a half-frame step, Nyquist,
       period 4 with I and Q opposite, period 24 and random signs. Each
       record, block exponent included, is compared with the model, which
       prints each case's stage shifts
     - FFT, Block floating point
   * - ``top_capture_8192``
     - An armed 8192-point enable in the whole frame store, taken with PRE
       24576 and refused with ``CFG_ERR`` at 24577. An armed 8192-point
       channel at 40 MS/s with P of 4096, PRE 3000 and POST 12000 fires once, and the capture record is compared with the
       samples and with the model's capture record. The channel is enabled
       again with POST 30000 and disabled in the middle of a frame during
       its capture, while samples keep arriving. The cut capture must end
       between the samples taken before and after the disabling write and
       carry the truncated flag, the drain must end within its bound, and
       the frames started must equal the records published plus
       ``FRAME_DROPS``
     - Trigger and capture, Disabling a channel
   * - ``top_hist_periods``, ``top_hist_pages``, ``top_hist_floor_step``
     - Histogram records against the model's histogram over each record's
       frames: consecutive frame ranges, at least PERIOD frames a record
       unless flagged, a PERIOD-only commit at the next swap, the largest
       page (4,100 beats) at PERIOD 1 and the smallest, and levels below
       FLOOR and above the last row
     - Persistence histograms
   * - ``top_hist_rate_1024_50``, ``top_hist_rate_1024_75``,
       ``top_hist_rate_1024_75_engine``, ``top_hist_eight_64``
     - One 1024-point channel with P = 1024 at 80 MS/s and 50% overlap, at
       40 MS/s and 75%, and as fast as both engines take frames, and all
       eight channels at 64 points and 75% overlap: no frame skipped after
       the clearing
     - Persistence histograms, Histogram throughput
   * - ``top_hist_isolation``, ``top_hist_isolation_share``,
       ``top_hist_mix``, ``top_hist_mix_share``, ``top_hist_port_busy``
     - The isolation test and drawn mixes with a histogram on every channel,
       and a port kept busy by raw records under 20% write stalls: no
       reserved frame lost, latencies within L and two periods plus 4,000
       cycles, pages swapped and nothing skipped. ``top_hist_mix`` reruns a
       mix drawn with the histogram share off, so it expects each enable as
       the mix with the share on gives it. Each refused enable must get
       ``PSLVERR`` and ``ADM_REFUSED``, and the admitted channels run to
       their checks. With the unload tables of this release, channels 3, 4,
       5 and 7 are refused (``make test-top_hist_mix``)
     - Persistence histograms, Admission
   * - ``top_hist_geometry``, ``top_hist_commit_hold``,
       ``top_hist_commit_readout``, ``top_hist_disable_readout``,
       ``top_hist_reset``
     - Geometry commits on and off a period's end, a second commit held
       behind a waiting geometry change, commits and a disable during a
       readout with ``HIST_BUSY`` and the refused enable, reset in a readout
       and reuse of released granules, each first record from zero
     - Mode changes
   * - ``top_hist_ring_full``, ``top_hist_axi_error``,
       ``top_hist_admission``, ``top_hist_registers``
     - Full histogram ring, error responses on histogram bursts, the
       histogram share in admission (the raw 8192-point limit with
       histograms off and the histogram-on commit refused), and every new
       register, field and event
     - Histogram records, Histogram share in admission, Registers
   * - ``top_resv_turns``
     - Five backlogged unreserved 256-point channels beside a reserved one,
       whose heads wait for the engines together, so that the turn-order
       checker judges many offers that pass over an eligible head
     - Scheduling
   * - ``top_port_chain``, ``top_port_hold``
     - Raw 8192-point and 4096-point unloads on both engines beside a
       capture and a reserved channel, and the port-hold sequence, each
       unload timed at the engines' unload ports against its charge
     - Unload, Admission
   * - ``top_split_queue``
     - The case that the ring base rule removes. A chain of 64-point trace
       records with 64 points fills one pipeline's queue beside a raw
       8192-point unload in the other and a capture, and a raw 4096-point
       frame unloads behind the chain. The small ring's slots are 256 bytes
       at a multiple of 256, so every small record must take exactly two
       bursts, and each raw unload, timed at the engines' unload ports, must
       end within its charged U. Every record and the capture must match
     - Unload, Rings
   * - ``top_ring_align``
     - Enables with ``RING_BASE`` 64 bytes and half the alignment past a
       multiple of the slot size up to 4 KB, at the alignment, and for slots
       above 4 KB at a multiple of 4 KB that is not one of the slot, for
       every SLOT_LOG2 from 7 to 20. The first two must be refused with
       ``PSLVERR`` and ``CFG_ERR``, the others enabled, each as the model
       decides it, and each enabled channel must write a matching record
     - Rings, Enabling a channel
   * - ``top_zoom_isolation``
     - The isolation mix with channel 1 zoomed (LOG2D 2, unreserved) and
       retuned by a commit in the middle of every second frame, while channel
       0's ring stays full. Every steady reserved channel must lose no frame and keep its
       latency within L and two periods plus 4,000 cycles, and every record
       of channel 1's sets must match, with each restart placed
     - Zoom restarts, Admission
   * - ``top_zoom_fire_commit``
     - A zoom commit written while the frame that fires is open. The
       stream waits until the frame has fired, so the new set's first frame
       start comes after the firing. The frame and its capture keep the old
       set, the capture is cut at the set's last sample, and the commit
       clears ``STATUS.FIRED``
     - Zoom restarts, Trigger and capture, Where requests meet
   * - ``top_zoom_hist``
     - Histograms of two zoomed channels (LOG2D 3 and 6) beside a
       pass-through one, then a retune of the first with its histogram
       fields unchanged. Every trace and histogram record must match
     - Zoom, Persistence histograms
   * - ``top_zoom_8192``
     - 8192-point frames of a zoomed trace channel (LOG2D 3) and a zoomed
       raw channel (LOG2D 2) side by side, then a retune of the trace
       channel. Every record must match with no drop
     - Zoom, 8192-point channels
   * - ``top_zoom_adm_limit``
     - A raw 8192-point channel alone with ``RESERVE`` 5 at the smallest
       ``PERIOD`` that the model admits with zoom off (26,433 cycles), one
       cycle less refused, and a commit of GAIN and FREQ alone, which
       admission does not check. A commit of ``ZOOM_EN`` 1 with LOG2D 8 must
       then be refused with ``PSLVERR`` and ``ADM_REFUSED`` and the committed
       zoom set kept. At the smallest ``PERIOD`` that the model admits with
       LOG2D 8 (29,053 cycles, with ``ZOOM_CHAIN_LAT[8]`` of the Zoom
       section) the commit must be admitted, one cycle less refused while it
       is pending, and the set committed at the next grid point
     - Admission, Zoom
   * - ``top_zoom_k_sweep_0_2``, ``top_zoom_k_sweep_3_5``,
       ``top_zoom_k_sweep_6_8``
     - One channel with a sample every clock, zoomed at each k of the range
       with a drawn FREQ and a tone near it, six frames of 256 points (four
       of 128 points from k = 6), trace and raw records in turn. Every
       record is compared, and ``SAMPLE_DROPS``, ``FRAME_DROPS``,
       ``RECORD_DROPS``, ``DISCARDS``, ``ZOOM_STATUS``, ``ZOOM_SATS`` and
       ``ZOOM_SAT`` are checked
     - Zoom, Zoom arithmetic
   * - ``top_zoom_mix``
     - Eight channels at one sample a clock in all, zoomed at k = 1, 2, 3, 5
       and 8 and three with zoom off, first round robin, then 40 bursts of
       one channel at a time, then with random gaps that change the order
       from clock to clock. Every record of every channel is compared and
       nothing may be dropped
     - Zoom, Sample stream
   * - ``top_zoom_restart_0_2``, ``top_zoom_restart_3_5``,
       ``top_zoom_restart_6_8``
     - At each k of the range, seven zoom commits on a channel (two retunes,
       GAIN, LOG2D to another k and back, zoom off and zoom on) while a
       channel with zoom off and a zoomed channel stream beside it. Each
       restart is placed by the first record of its set, and every record,
       the first after each restart included, is compared
     - Zoom restarts
   * - ``top_zoom_two_commits``
     - At k = 2, 0, 5 and 8, a commit that turns zoom off, taken at a frame
       start, and at once a commit that turns zoom on at another k and FREQ.
       The records must keep their order, stamps and contents, and the
       restart count must step by two
     - Zoom restarts, Commits
   * - ``top_zoom_sat``
     - A full-scale tone at k = 2 with GAIN 0, 7 and 0 again. ``ZOOM_SATS``
       must count the model's saturated outputs, ``ZOOM_SAT`` must be set
       at GAIN 7 and stay clear once cleared at GAIN 0
     - Zoom arithmetic, Events
   * - ``top_zoom_disable``
     - A zoomed channel disabled in the middle of its stream and enabled
       again four times at k = 3, 3, 0 and 6. Then an enable, a disable
       before any sample and a second enable, once zoomed, where the block
       must restart once more at the first sample, and once with zoom off,
       where the second enable takes the waiting restart over. The restart
       count after each enable and every record are checked
     - Zoom restarts, Disabling a channel
   * - ``top_zoom_capture``
     - An armed zoomed channel fires on its first frame, whose capture
       would start before the enable and must be skipped, not cut. It then
       fires on the second frame of a set, less than PRE after the set's
       first sample, and later on the fourth frame
       of a set that a retune ends before POST samples. Both capture records
       are compared with the stored samples of the firing frame's set, the
       cut flag and the offset
     - Zoom restarts, Records
   * - ``top_zoom_ties``
     - Three runs at k = 0 of inputs drawn so that about a fifth of the
       mixer's sums fall exactly halfway, through raw records of 256 points
       and a rectangular window, so that rounding those ties upwards instead
       of to even changes about 3% of the zoomed samples. A fourth run at
       k = 1 with GAIN 2 puts H_L's sums halfway with impulses on the centre
       tap. Ties of H_S and H_M are not drawn on purpose
     - Zoom arithmetic
   * - ``top_zoom_sqnr``, ``top_zoom_response``, ``top_zoom_spurs``
     - The figures of Zoom figures, each run through the block with every
       record compared
     - Zoom arithmetic

Zoom figures
------------

Each zoom figure comes from a stimulus that ``dv/scripts/zoom_figures.py``
writes and the test streams through a zoomed channel at one sample a clock.
Every record of the run (raw records of 256 or 4096 points, or trace
records) is compared with the model, and the script then scores the model's
zoomed samples of the run, which are the samples that the matched records
were computed from. The reference is a complex128 copy of the same chain in
``dv/scripts/zoom_chain.py`` (the same coefficients, an exact oscillator of
amplitude 131071/131072 and no rounding). Run ``python3
dv/scripts/zoom_chain.py`` to compare the C model with an independent NumPy
copy of the integer chain, for every k with and without saturation, and the
oscillator at 20,005 phases. Both copies follow the same reading of Zoom
arithmetic, so a misreading common to both would not show.

.. list-table::
   :header-rows: 1

   * - Figure
     - Make target
     - Target
     - Measured
   * - Chain SQNR at the 16-bit output, 40 tones in the usable band with a
       peak magnitude of 0.999 of full scale, 1,024 zoomed samples (4,096 at
       k = 2) at each k from 0 to 8
     - ``make test-top_zoom_sqnr``
     - at least 85 dB
     - 87.09 dB (k = 3) to 89.08 dB (k = 1)
   * - SQNR of a 4096-point raw record of that multitone at k = 2, against
       the complex128 FFT of the chain's 16-bit output
     - ``make test-top_zoom_sqnr``
     - at least 78 dB
     - 80.63 dB
   * - The same record against the FFT of the complex128 chain, and the
       chain's cost as the difference of the two
     - ``make test-top_zoom_sqnr``
     - none
     - 80.37 dB, a cost of 0.26 dB
   * - Passband ripple, nine tones from -0.4 to 0.4 of the output rate, 512
       zoomed samples at each k from 1 to 8
     - ``make test-top_zoom_response``
     - at most 0.01 dB peak to peak
     - 0.00027 dB (k = 1) to 0.00041 dB (k = 7)
   * - Alias rejection, eight tones spread over each band that folds into
       the usable band, every band at k = 1 to 3 and the two nearest bands
       at k = 8
     - ``make test-top_zoom_response``
     - at least 90 dB
     - 95.16 dB (k = 2) at worst, 95.36 dB at k = 1, 95.87 dB at k = 3,
       95.28 dB at k = 8
   * - Oscillator spurs, 64 drawn FREQ values, the six values run through
       the block at k = 0 with a full-scale constant input, and 75 values of
       short period, each over 65,536 samples with a Kaiser window (beta 20)
     - ``make test-top_zoom_spurs``
     - at most -100 dBc
     - -114.3 dBc (FREQ 0x78000000)

An alias below half an LSB would be rounded away at the 16-bit output, so
the rejection runs add in-band tones away from the folded bins, which keep
the output's rounding busy. Each run prints the rejection above which the
floor of the bins beside the aliases hides an alias, between 109.9 and 115.7 dB
in these runs. The rejection was measured at eight places of each band, not
over the whole band. At k = 4 to 7, and in the bands of k = 8 beyond the two
nearest, it was not measured in simulation, because covering every band at
this resolution takes about 441 D^2 input samples (29 million at k = 8). The
spur figure is computed from the model's oscillator. The block's oscillator
is checked only through the records of the six runs at k = 0.

Cover points
------------

The tests are directed, so each cover point below is reached by the test
named with it. The coverage run also counts them with covergroups bound to
the ports (see :doc:`coverage`).

.. list-table::
   :header-rows: 1

   * - Cover point
     - Test
   * - Every LOG2N from 6 to 12, with HOP of N/4, N/2, N and odd
     - ``top_one_channel``
   * - Every detector, trace mode, window table and raw records
     - ``top_one_channel``, ``top_commit``
   * - Commit with and without a change of grid, refused commit, restart
     - ``top_commit``, ``top_registers``
   * - AW stalled while W runs ahead, eight bursts outstanding, SLVERR,
       DECERR
     - ``top_axi_stress``
   * - Full ring, record dropped, consumer catching up
     - ``top_ring_full``
   * - Reset with a burst, an APB access and a stream beat in flight
     - ``top_reset``
   * - Every ``PSLVERR`` case of the register map
     - ``top_registers``
   * - Trigger fired, not fired again while ``FIRED``, re-armed by a commit
     - ``top_trigger``
   * - Loud frames decided after a re-arm point, with the trigger armed and
       with ``FIRED`` set
     - ``top_capture_commit``, ``top_capture_rearm``,
       ``top_capture_rearm_busy``
   * - Capture jobs of both detector pipelines at once
     - ``top_capture_jobs``

Cover bins not hit
~~~~~~~~~~~~~~~~~~

A bin of the port covergroups that no test hits fails the coverage stage
unless it is listed here with its reason. No bin is listed.

Reading of the specification
----------------------------

Where the interface specification leaves a choice, the tests take the
reading below.

- Outputs that must be low in reset are checked from the first clock edge
  at which the block has seen ``i_rst_n`` low, because a synchronous reset
  cannot act earlier.
- A write to a read-only register is expected to leave it unchanged. Its
  ``PSLVERR`` is not checked.
- ``RING_BASE`` and ``CAP_BASE`` keep all 32 bits, so that the enable can
  refuse a base that is not a multiple of 64.
- The restart tests pause the stream from at least 16 cycles before each
  ``CTRL`` write until after it, so that no frame starts in the edges
  before the write where the specification leaves the order free. A frame
  that starts after the pause takes the event, and an earlier frame keeps
  the old set and trace.
- The trace and raw costs in ``COST`` are checked against the formulas of
  the register map.
- ``FRAMES`` counts the frames that entered the ready queue, so a frame
  dropped on a full queue is not counted in it.
- After a dropped sample, the discontinuity flag is carried by the first
  frame of the restarted grid only, and a frame whose samples are all
  stored is never dropped by a later sample drop.
- The testbench cannot see a frame's mask decision, so a test that commits
  on an armed channel tells the model which frames are decided after the
  re-arm point (``hth_m_frame_late``). A frame counts as decided after it
  when it has not ended when the commit is written, when it ends within a
  few cycles of the re-arm point, or when it ends fewer cycles before the
  re-arm point than its charged cost. The tests wait for the record of any
  other loud frame before they commit, so that its decision comes first.
  The scoreboard itself marks no frame.
- In the isolation test the frame period of a steady channel is its HOP
  times its nominal sample period, and a record counts as visible at the
  first ``PROD_IDX`` read that covers it.
- The engine cycles that the round robin serves a channel are counted at the
  ports as the records read in the measured interval times the channel's
  charged cost c (from the model), which is what the round robin charges a
  frame. Each record is one frame that went through an engine. Records still
  in flight at the two ends of the interval shift a count by a few frames.
- The wait of an unreserved frame is taken from the later of its last sample
  and the ``PROD_IDX`` read that showed the channel's previous record, to the
  read that shows its own record. It therefore holds the frame's own
  processing and one polling sweep, which the check adds to V as
  ``c + U + 64 + 3 * (b_max + b)`` and the longest sweep.
- The tests of 8192-point frames pace a stream to exactly HOP samples in
  every frame period, so that frames complete exactly PERIOD cycles apart
  and never faster.
- The testbench cannot see when a frame is dispatched. A channel with sets
  in flight is therefore counted with both sets in the model until a record
  of its new set has been read, and ``ADM_USED`` is compared exactly only
  while the commit is pending, while the new set's first frame is still
  arriving, and after such a record.
- A backlogged channel is kept backlogged by pausing its stream while 40 of
  its frames are unread and resuming it below that, which keeps its ready
  queue under 64 frames and its partition from filling. Of the unread
  frames at most two are on the engines, one is in a detector and a few
  were published during the last polling sweep, so a test fails when such a
  channel falls below 12 unread frames after its warm-up, because its queue
  may then have run dry.
- The testbench cannot see at which input a zoom restart takes effect. The
  scoreboard stops the old set where its grid ends and places the new set's
  first input from the time stamp of the set's first record, which the fill
  length F_k ties to one input. The stamp must be that of an input after the
  old set's last stored sample, and the inputs before the new set's first
  must have been taken within Z_k of the old set's last stored sample (9
  cycles with zoom off) plus 4 cycles. The specification gives no time for
  the request to reach the zoom unit, and the 4 cycles are those of the
  enable's takeover rule.
- A commit that changes a zoom field and is written while a restart waits
  for its first new sample is taken at the frame start of that sample. The
  pending set then ends at its own first sample and gives no frame, and the
  restart count steps twice.
- ``ZOOM_SATS`` counts outputs that leave the chain. An old set's outputs
  completed after its grid's end but before the restart may be discarded
  inside the chain, so ``ZOOM_SATS`` may fall short of the model's count by
  at most the saturated ones among them.
- A raw record carries no restart flag, because it carries no trace, and an
  enable counts as a restart, so the first set after the reset has count 1.
  A pending commit that a disable takes at once counts no restart.

Unit tests and other checks
---------------------------

The hardest units have testbenches of their own, which the designers wrote
with expected values from the specification or the reference model.

.. list-table::
   :header-rows: 1

   * - Test
     - Unit
     - What it checks
   * - ``eng_agen``
     - Engine
     - Every address generator against its defining equation for every N,
       stage and group, exhaustively
   * - ``eng_fft``
     - Engine
     - Every N bit-exact against the model, square waves that grow in every
       stage, back-to-back frames of odd and even stage counts, measured
       cycles
   * - ``fs_wheel``
     - Frame store
     - Bank conflicts and write-buffer bound over start alignments and wheel
       phases with eight channels writing
   * - ``in_frames``, ``in_frames_s2``, ``in_frames_full_rate``
     - Intake
     - Grid, hops, time stamps, sequence numbers, commits, drops and their
       counts, disable, full-rate channels on partitions as large as a frame
   * - ``win_products``
     - Window
     - Every product against the window formula, with table writes running
   * - ``sched_rand``, ``sched_rand_s2``, ``sched_stall``, ``sched_wrap``,
       ``sched_resv_raw``, ``sched_dip``, ``sched_drr_small_quantum``,
       ``sched_drr_weighted``
     - Scheduler
     - In-order dispatch, no loss or duplication, dispatch rules, holds, queue
       drops, the service bound and the unreserved wait bound, credit from a
       mid-window enable, and round-robin shares against the quanta
   * - ``regs_rules``
     - Registers
     - Commit, enable and error rules, table and mask write paths
   * - ``det_records``, ``trig_mask`` and ``trig_mask_s2`` to ``trig_mask_s8``
     - Detectors, trigger
     - Log values, decimation, trace modes, peaks, record layout and row rate
       against the specification, mask comparison at eight points a clock,
       re-arm points and capture job order
   * - ``dma_rings``
     - DMA
     - Every written byte, ring bounds, bursts, outstanding count and drops
       against an AXI4 memory with stalls and errors
   * - ``dma_hist``, ``dma_port_chain``, ``dma_port_chain_share``,
       ``dma_port_hold``, ``dma_port_share``
     - DMA
     - Histogram rings, drops, error responses and the share of one grant
       in 17, the worst raw unloads behind a full queue against the unload
       tables with the histogram share off and on, and publication through
       the reorder window
   * - ``persist_directed``, ``persist_random``, ``persist_rate``,
       ``persist_cap``
     - Histograms
     - Counting, pages, swaps, geometry changes, clearing, final records and
       resets against the testbench's own histogram, random traffic on both
       pipelines, the update, readout and clearing rates, and the cap of
       65,535 frames a page
   * - ``regs_hist``
     - Registers
     - Histogram registers, checks, refusals, the commit hold, the take
       pulse, counters, events and the interrupt
   * - ``regs_unload_tables``
     - Registers
     - Raw unload tables of the package against the queue model of every
       record kind, recomputed in the testbench, and the two Python unload
       models run on the package
   * - ``model_selftest``, ``model_sqnr``
     - Reference model
     - Properties of the model itself, and its SQNR on the multitone
   * - ``frm_eng_sva``, ``frm_sched_sva``, ``frm_dma_sva``,
       ``frm_sched_harness``
     - Engine, scheduler, DMA
     - The formal properties as concurrent assertions in simulation, and the
       invariants of the scheduler's induction proof in its harness

The formal proofs are described in :doc:`formal` (``make formal``) and the
coverage measurement in :doc:`coverage` (``make coverage``).

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds deliberate test bugs.
Each row is a one-line fault that ``make mutants`` applies to a copy of the
design, never to the design itself, and runs against the unit or top-level
test that should catch it. Most rows are drawn by
``dv/mutants/draw_mutants.py`` from a fixed list of operators with a fixed
random source (``dv/mutants/draw_seed.txt``), so a draw can be repeated.
The script reads the RTL as committed at a revision (``--rev``, ``HEAD`` by
default), so edits in the work tree take no part in a draw, and it appends
each draw with its revision, options and rows to ``dv/mutants/draws.txt``.
Hand-written rows have no drawn operator, and their note says why they were
written.

The operators are tried in order on a drawn line, and the first one that
changes it is used. The last operator, ``invert_flag``, was added for the
draw of M95 to M115. It inverts a right-hand side that is a bare flag (such
as ``hist_valid_r``), because the detectors' histogram lines offer no other
operator. Because it comes last, no earlier row changes its fault, but a draw
repeated with it can find more lines than it did before. When one kind of
line runs short, the draw fills its half with lines of the other kind.
An operator can also change the nonblocking assignment that follows an
``if`` condition on the same line, as it did for M119, and such a row does
not build.

A row is killed only when its test fails after the simulation has printed a
check's error or its closing line. A build error or a run stopped by the
wall clock is never a kill, but the testbench's cycle watchdog is. Each test
log is capped at 256 MiB. For every kill the runner prints the first error
of each kind, so you can see which check caught the row.

The runner reads the test log while the test runs and stops the test at the
first error that a check prints (a failed assertion, or a testbench's error at
a cycle or a time), because every testbench fails a test that has printed
one. Such a row counts as killed. A row whose test ends on its own is judged
as above. Each row adds its start, end and processor time to the stage times
of ``make ci``.

A row whose line has moved is followed to its new place while its text is
unique, by the runner and by ``dv/mutants/prove_equivalent.sh``. A row whose
text is gone, or is no longer unique, fails the run until it is re-pointed
or replaced. ``draw_mutants.py --move-from REV`` re-points every row whose
line was right at commit REV. A line outside the ranges that ``git diff``
shows as changed moves with the lines added and removed above it. A line
inside such a range is found again by its text, first within the range and
then in the whole file, and only where that text is unique. The command
names every row whose line is gone.

Every survivor must be one of the following:

- proved equivalent with eqy (``dv/mutants/equivalent.txt``, with one
  configuration per row in ``dv/mutants/eqy/``),
- waived with its reason (``dv/mutants/waived.txt``, at most two rows),
- listed as a test gap (``dv/mutants/test_gaps.txt``) and described in
  :doc:`known_issues`.

Any other survivor fails ``make mutants``. A listed test gap does not fail
it, but the runner still reports the row as survived. The eqy
configurations keep only ports and register outputs as match points, so
that each partition is the next state of one register or the logic of one
output. With every named wire as a match point, the intake's space check
and admission gave several thousand partitions each, and their proofs did
not finish within the 900 s limit. A configuration can also read a small
reader module of its own from ``dv/mutants/eqy/``, which the script copies
beside both designs. M108 uses one to read the DMA source's fresh flag
behind its valid flag, as the DMA does. As a check of this style, the
configurations of M87, M108 and M111 were each run once on a copy with a
real fault in the same module (``done_r`` not set in the freeze branch,
the fresh flag inverted, the wait count stepping by two), and eqy refused
all three.

The proofs of M122, M123, M124 and M126 read the zoom unit's delay lines
through
``dv/mutants/eqy/lines_env.sv``, which passes on only the writes and reads
that the zoom unit can make (k at most LOG2D_MAX, stages in the ranges that
the delay lines' assertions check, and a channel's first write after a
squash of that channel). These limits are argued from the zoom unit and
checked by those assertions in simulation, not proved. A configuration
reads such a shared module by naming it, and the script copies it beside
both designs. Where a fault selects bits past the top of a vector (M118,
M122 and M127), the mutated copy is read with slang's ``-Wno-range-oob``, because
slang refuses such a select, which the language allows. The configuration of
M127 was also run once on a copy with a real fault in the same line (the
input written into the first two stages of the channel shift), and eqy
refused it.

``make mutants`` runs ``JOBS`` rows at once (the core count by default).
Under ``make ci`` the rows take their slots from make's job server instead,
and a proof takes the slots that are free, up to four. The runner
starts the top-level tests, the scheduler tests and the rows with a proof
first, because they take longest. You can run some rows alone, for example
``python3 dv/mutants/run_mutants.py --only M89,M90``.

The rows were drawn as follows.

.. list-table::
   :header-rows: 1

   * - Rows
     - Drawn from
   * - M02 to M30
     - The first draw of 30 lines over every unit
   * - M31 and M32
     - Two more lines, drawn when the line of M01 was removed
   * - M33 to M48
     - Sixteen lines of the logic added after the first draw
   * - M49 to M64
     - Sixteen lines changed since commit 6d16651
   * - M65 to M88
     - Lines changed since commit 738a5d2 (8192-point frames, the round
       robin with bounded deficits and the registered unit outputs), drawn
       unit by unit with ``--since 738a5d2 --unit UNIT --count K`` on commit
       3e386d6: six lines of the scheduler, three each of the intake, the
       DMA and the registers, two each of the frame store, the engine, the
       detectors and the trigger, and the one line of the window that the
       operators can change
   * - M89 to M94
     - Hand-written delays of the round robin, described below
   * - M95 to M104
     - Ten lines of the histogram unit, five of them control lines, drawn
       with ``--unit persist --count 10`` on commit 57bffbc
   * - M105 to M115
     - Lines changed since commit ab15be9 (the histogram unit and the
       changes around it), drawn unit by unit with ``--since ab15be9`` on
       commit 57bffbc: four lines each of the DMA and the registers, two of
       the three lines of the detectors that the operators can change, and
       the one line of the scheduler's raw charge, chosen with
       ``--match 'charged_unload|out_raw'``
   * - M116 to M127
     - Twelve lines of the zoom unit, six of them control lines, drawn with
       ``--unit zoom --count 12`` on commit e9b401d
   * - M128 to M137
     - Lines changed since commit 52927ff (the zoom unit's wiring, the
       registered reset distributions, the capture cuts, the zoom registers
       and admission terms, and the ring base rule), drawn with ``--since
       52927ff --count 10`` and every unit but the zoom unit on commit
       e9b401d: three lines of the frame store's capture reader, two each of
       the trigger and the detectors, and one each of the scheduler, the DMA
       and the engine. Four of them are reset conditions of the registered
       reset distributions.
   * - M138 and M139
     - Two lines of the zoom unit, one of them a control line, drawn with
       ``--unit zoom --count 2`` on commit e9b401d in place of M119

A row whose code was removed is replaced by a row of a later draw, and a row
whose text moved to another line or file is re-pointed to the same fault.
The note column of the table names both. M70, M71, M73 and M83 replace M54,
M37, M50 and M32, whose lines the round-robin rework, the shorter intake
paths and the registered DMA outputs removed, and M115 replaces M65, whose
raw charge of the largest N the scheduler's charged unload of Admission
replaced. M14, M29, M55, M68 and M85 were re-pointed. After the histogram
work, 28 rows were moved to their lines on commit 57bffbc with
``--move-from b73e268``. A row runs in a test other than its unit's default
where that test kills it and the default does not: M88 in ``regs_adm``,
whose fit check of a 4096-point trace kills it, M103 in
``persist_random``, whose check of the early flag kills it, and M109, M110
and M112 in ``regs_hist``, the histogram register test. M33 runs in
``sched_stall_s4``, the stall test at a second seed, because ``sched_stall``
is listed as failing, and it was killed there on commit f3d1be8. The runner
fails when a row's test is listed in ``dv/known_failures.txt``, because a
test that fails without the fault cannot kill it.

A row that leaves the table stays in it, commented out, with its reason in
the note, and the draw script keeps such rows when it rewrites the table.
M111 left with the commit hold's wait count, and M119 because its fault does
not build. After the zoom work the old text of every row was checked
against its line on commit e9b401d, and every row matched. The zoom unit's
rows run in ``zoom_mix``, which covered the most lines of the zoom unit's
tests in the Verilator bench (607 of the 634 lines that the line coverage
counts there, against 605 for ``zoom_restart``). ``zoom_arith`` runs on
a bench of its own and was not measured, and ``zoom_one`` and ``zoom_pass``
stop at an assertion 6 ns into the run in that bench. M118 runs in
``zoom_arith`` instead, as described below.

The last run of the whole table gave the results below. It ran
``python3 dv/mutants/run_mutants.py --jobs 3`` with ``EQY_JOBS=2`` and
``EQY_TIMEOUT=2400`` on a clean export of commit f0f8ee4, on a machine shared
with other jobs (load average about 50 on 8 cores). It took 911 s, with
473 s of test time over the 129 rows and 37 minutes of proof time. The two
admission proofs, M45 and M47, took 8 minutes each, and no proof came near
the default limit of 900 s. The stage has not been timed on CI's 8 cores.

.. list-table::
   :header-rows: 1

   * - Result
     - Rows
     - Count
   * - Killed
     - Every row not listed below
     - 111
   * - Proved equivalent
     - M16, M23, M29, M45, M47, M55, M86, M87, M108, M118, M122, M124,
       M126, M127
     - 14
   * - Waived
     - M24, M66
     - 2
   * - Survived, listed as test gaps
     - M123, M136
     - 2
   * - In all
     - M02 to M139, less the numbers of rows that left the table
     - 129

The runner itself counted 112 rows killed, 11 proved equivalent and one
survivor in that run, and two of its verdicts were corrected. It stopped
the tests of M13 and M108 at the first warning of ``a_same_ch_first`` in
``dma_rings``, because the simulator prints a warning's time and scope
line as it does an error's. Both tests were then run to their end. M13 was
killed at cycle 205,463, and M108 passed and its proof was run on its own.
The proof of M124 failed in the run because its configuration left the
parity array as a memory, which the solver does not take. Its
configuration now maps the array to flip-flops, and the proof was run again
on its own. M122 was listed as a test gap in that run, because its proof
was taken to be too large, and was then proved on its own on the same
export. With three eqy jobs each, the proof of M124 took 454 s and that of
M122 took 889 s, just under the default limit, so M122 can time out in
``make ci`` on a loaded machine.

Of the 21 rows drawn after the histogram work (M95 to M115), 19 were
killed and M108 and M111 were proved equivalent. In that run M100 survived
every test of the histogram unit and six top-level histogram tests. It
leaves a page's read flag set after its readout, which matters only where
that page closes by a geometry change in the same clock as the other page's
readout sweep ends. The case ``close_at_done`` of ``persist_directed`` was
then added for it, and the ten rows of the histogram unit were run again on
commit f3d1be8, after a change of the readout had moved M96 to line 267.
All ten were killed, M100 by that case.

Of the 23 rows drawn after the zoom work that stay in the table (M116 to
M139, less M119), 16 were killed, five were proved equivalent and two are
listed as test gaps. M118, M122 and M127 widen the part select of a shift
register three places past its top, and the assignment cuts the extra bits
off again, so they cannot change the design. Even so, ``zoom_mix`` failed
M118, because the simulator's two-state mode, which the zoom unit's tests
use, reads such a select wrongly (a 20-line example shows the same). In
four-state mode ``zoom_mix`` passes M118, which is why the row runs in
``zoom_arith``. M123, M124 and M126 change the range check, the reset value
and the out-of-range choice of a short line's fill parity, which the zoom
unit never reaches. M123 is still listed as a test gap, because its proof
through the same module failed on 37 of its 614 partitions (the due outputs
and the early snapshot). Those partitions read the arrays of the lines as
memories, whose entries may not be matched between the two designs, but
this was not shown. A second attempt with the arrays mapped to flip-flops
was killed while reading the design. M136 leaves
the cut flag of a capture clear where a zoom restart falls in the clock in
which the capture reader takes a job of the current set. ``fs_capture`` at
seeds 1 to 8 and ``top_zoom_capture`` never meet that clock, and a directed
case for it is still missing.

Delays of the round robin
~~~~~~~~~~~~~~~~~~~~~~~~~

Rows M89 to M94 delay one unreserved channel by a round or more, to show
whether a check of the wait bound V_u sees the delay. Two edits of the round
robin are used. With the first, the channel gives its turn to every other
channel with a deficit, so it is served last in each round and keeps its
share. With the second, the channel gets half its quantum at each addition
of quanta, as if it lost one addition in two. Each edit runs on channel 4 in
the scheduler's long-hold test and in a top-level test with unreserved
channels (``top_resv_turns`` for the first, ``top_resv_leftover`` for the
second), and on channel 2 in ``top_resv_drr_held``, because that test has no
unreserved channel 4.

.. list-table::
   :header-rows: 1

   * - Row
     - Edit
     - Test
     - Worst wait against V_u (cycles)
     - Caught by
   * - M89
     - Channel 4 served last in each round
     - ``sched_drr_long_hold``
     - 2,433 against 10,820
     - The turn-order check
   * - M90
     - Channel 4 gets half its quantum
     - ``sched_drr_long_hold``
     - 2,732 against 10,820
     - The 1:2 share check and ``a_jump_reaches``
   * - M91
     - Channel 4 served last in each round
     - ``top_resv_turns``
     - 2,312 against 27,515
     - The turn-order checker of the top-level testbench
   * - M92
     - Channel 4 gets half its quantum
     - ``top_resv_leftover``
     - 6,984 against 773,229
     - ``a_jump_reaches`` only
   * - M93
     - Channel 2 served last in each round
     - ``top_resv_drr_held``
     - 3,904 against 37,404
     - The turn-order checker of the top-level testbench
   * - M94
     - Channel 2 gets half its quantum
     - ``top_resv_drr_held``
     - 6,720 against 37,404
     - The turn-order checker, the 3:1 ratio check and ``a_jump_reaches``

The waits are the ``RESULT`` lines of the same run as the results above. No
V_u check caught any of these delays, in the scheduler testbench or at the
top level, because V_u is 4 to 100 times the worst waits that these
tests reach. The rows with the first edit are caught only by the turn-order
checks, of the scheduler testbench (M89) and of the top-level testbench (M91
and M93). M90 and M94 are caught by the share and ratio checks and by the
round robin's assertion ``a_jump_reaches``, and M92 by that assertion alone.
M91 ran in ``top_resv_leftover`` before ``top_resv_turns`` was added, and
survived there, because the two 64-point channels of that test seldom
compete for a turn.

Netlist sign-off
----------------

Two checks of the netlist run outside ``make ci``, because each takes ten to
twenty minutes with its synthesis (see the results below). Both work on the
commit named by ``SIGNOFF_REV`` (default ``HEAD``), which they export from git
and synthesize with the flow of ``make synth``, so edits that are not
committed take no part. The bindings are described in ``tools/README.rst``.

``make eqcheck`` proves the synthesized netlist of the whole block equal to
the RTL in one flat run, with the SRAM macros compared at their pins and the
synthesis stages as hints. The three x values of the RTL (a constant, a read
past the end of a memory and an index out of range) are taken as don't care.
Every answer other than a proof fails. When you set ``ROUTED_NETLIST``, the
routed netlist is then proved against the synthesized one, register by
register, with the fill, decap and antenna cells left out. The results are in
``tools/results/eqcheck_summary.txt``. With ``SIGNOFF_TOP`` set to a unit, the unit
is synthesized alone with the unit constraints of the layout and proved the
same way, for a unit that was laid out alone, and the results go to
``tools/results/eqcheck_summary_UNIT.txt``.

Adding the stages leaves the netlist unchanged. This was confirmed at
commits e5c329d and 1a66c74, by comparing the netlist byte for byte with that
of ``make synth``. As a deliberate test fault, a copy of the netlist of
commit 9850714 in which the AND-OR-invert gate before the interrupt register
was changed to an OR-AND-invert gate was refused, with the difference found
at ``o_irq`` (exit 1 after 31 minutes).

``make gls`` runs the same netlist in the simulator with the kit's cell
models and SRAM models, in four states and without timing. The ``reset_x``
runs start every flip-flop and every SRAM word unknown. The other runs start
every flip-flop from a random value drawn from the run's seed, because the
top-level tests would otherwise see unknown data from registers that have no
reset, which is not a fault. The SRAM contents start unknown unless a run
fills them. The results are in ``tools/results/gls_summary.txt``.

Every reset check tests the control outputs (``o_s_tready``, ``o_pready``,
``o_pslverr``, ``o_m_awvalid``, ``o_m_wvalid``, ``o_m_bready`` and ``o_irq``)
for an unknown value in every cycle from the first clock edge in reset to the
end of the run. It fails unless the number of these checks equals the number
of cycles in that span.

.. list-table::
   :header-rows: 1

   * - Run
     - Testbench
     - What it checks
   * - ``reset_x_seedN``
     - ``dv/gls/tb_gls_reset.sv`` with ``+from_x``
     - Flip-flops and SRAM contents unknown at the start, at least one output
       bit unknown before the first edge, and otherwise the checks of
       ``reset_ram_x_seedN``
   * - ``reset_seedN``
     - ``dv/gls/tb_gls_reset.sv`` with ``dv/gls/gls_sram_fill.sv``
     - The SRAM models filled with random words. Eight cycles of reset with
       random traffic on every input, the five handshake outputs,
       ``o_pslverr`` and ``o_irq`` low in reset, every output known in every cycle after it, ``o_s_tready`` high,
       no AXI request and no interrupt for 2,000 idle cycles, then a read of
       every global and channel register with identification, admission
       limit, state, status, events and counters at their reset values
   * - ``reset_ram_x_seedN``
     - ``dv/gls/tb_gls_reset.sv``
     - The same with the SRAM contents unknown. A payload (address, write
       data, read data) is checked only while it is offered
   * - ``top_one_channel_8192``, ``top_one_channel``, ``top_capture``,
       ``top_b2b_8192``
     - ``dv/gls/tb_gls.sv``
     - The top-level tests as they stand, with their seeds and scoreboards.
       The two single-channel tests cover every frame size from 64 to 8192
       points

``top_reset_x`` makes the same check of the control outputs on the RTL in
``make test`` and in CI. It does not replace the gate-level run, because the
RTL in four states can give a known value where the netlist gives an unknown
one.

The gate-level testbench is ``tb_top`` without the service-bound checker,
which reads nets inside the RTL hierarchy that a flat netlist does not keep.
Only the four tests above run on the netlist, because each top-level test
takes minutes at gate level where it takes seconds on the RTL. ``GLS_TESTS``
chooses others.

At commit 1a66c74, the frozen RTL of this release, the synthesized netlist of
the block (680,006 cells, 80,309 registers and 129 SRAM macros) was proved
equal to the RTL in 515 s with 3 threads and 10.2 GB, after 274 s of synthesis
with 3 threads (``make eqcheck``). On the same netlist, the six reset checks
(seeds 1 to 3) and the four tests passed (``make gls``). ``top_one_channel_8192``
ran 470,451 cycles in 801 s and matched 23 records with the model,
``top_one_channel`` ran 358,304 cycles in 632 s and matched 98 records,
``top_capture`` ran 49,630 cycles in 119 s and ``top_b2b_8192`` 107,433 cycles
in 230 s. The routed netlists of the units laid out alone were proved at the
earlier commits that their own summaries name (``make eqcheck
SIGNOFF_TOP=UNIT``).

Continuous integration
----------------------

CI runs ``.ci/run`` on a clean clone of ``main``. The script checks that every
tool is installed, installs NumPy and SciPy into ``build/venv`` and calls
``make ci``, the test command of the README. It needs nothing from the home
folder.

``make ci`` runs the six stages below as one set of jobs that share a pool of
job slots, one a core by default (``CI_JOBS``). Each Verilator bench is one
job, which builds the bench and then runs its tests, each run in a slot of
its own. Every proof is a job, lint and elaboration are one job each, and the
mutant runner takes one slot for every row that it runs, at most
``CI_MUTANT_JOBS`` (3) at a time. When every job has ended, ``make ci``
prints a table of the stages with each stage's span, its job time and its
processor time summed and their shares of the whole, then the wall time and
the summed job and processor time of the run. The verdicts of the stages, the
coverage figures and the measured figures of the tests follow, and the test
count closes the run. It fails when any stage fails.

.. list-table::
   :header-rows: 1

   * - Stage
     - Jobs
     - Fails on
   * - Lint
     - Verilator and slang on ``rtl/hth_rtsa.f``
     - Any error or warning
   * - Build
     - One Verilator bench for each testbench top
     - A bench that does not build, which fails all of its tests
   * - Tests
     - Every test of ``dv/units/*/tests.mk`` and ``dv/tests/tests.mk``, run once
       on its bench, and the tests of ``FOUR_STATE_TESTS`` in the simulator
     - A test that fails or leaves no result, unless
       ``dv/known_failures.txt`` lists it
   * - Coverage
     - The data of every run whose file list holds RTL, merged
     - A run with no data, a waiver that matches no point, an unparsed line,
       a figure below 90 %, a cover bin missed that `Cover bins not hit`_
       does not list
   * - Elaboration
     - The whole block, as for synthesis
     - A latch, a loop, or an undriven or multiply driven net
   * - Mutants
     - Every row of ``dv/mutants/mutants.tsv`` on a copy of the design, in the
       simulator
     - A survivor that is not proved equivalent, waived or listed as a test
       gap, a row that does not build, a row whose line is gone
   * - Formal
     - Every proof of ``dv/formal/run_formal.sh``
     - A proof that fails, errors, times out or ends undecided, a listed task
       that no ``.sby`` file holds

A new test is picked up from its ``tests.mk`` entry, and a new testbench top
gets a bench of its own. Tests of one top share one bench, built from the
union of their file lists, so a checker that one test binds runs in every
test of that bench (the scheduler's, the DMA's and the sequencer's checkers
of the ``frm_*_sva`` tests). Every task of a ``.sby`` file in ``dv/formal``
is a proof of the formal stage, with the default limit until the list of
``dv/formal/run_formal.sh`` gives it one of its own.

The jobs start in this order: the block's bench ``tb_top``, the long proofs
of ``CI_LONG_PROOFS`` in the Makefile, the longest first, the mutant runner,
the other benches in the order of their first test in the run order
(``LONG_TESTS`` in the Makefile, then the test lists), and the other proofs,
lint and elaboration. Make starts the jobs of its list in order, but it
leaves a job whose prerequisites are still running until it has started
every job of the list, so no job of the list depends on another, and each
bench's runs are made by the bench's own job after its build. A bench job
holds its slot until the last run of its bench has ended. With every bench
listed ahead of the proofs, no proof and no mutant row had started 70
minutes into a run of ``.ci/run`` on f718f1d, which is why the long proofs
now follow the block's bench. ``tb_top`` compiles with compile jobs of its
own beside the shared slots (``COV_OWN_JOBS``, half the cores and at most
four), because most runs wait for it. A test whose run takes more than about
two minutes belongs in ``LONG_TESTS``, and a proof that takes more than a few
minutes belongs in ``CI_LONG_PROOFS``.

Verilator runs
~~~~~~~~~~~~~~

The test stage runs in Verilator, on the same build that gives the coverage,
so each test runs once in CI. The tests of ``FOUR_STATE_TESTS`` are the
exception (see below). Each bench is built with ``--assert`` and
``--x-initial unique``. Each run gets
``+verilator+rand+reset+2`` with the test's seed, so every four-state
variable of the design and the testbench that has no initial value starts
from a value drawn from the seed. Each unit's registered reset distribution
then also starts from a random value, so an assertion can see a unit's
random state at the first edges, before the port reset has reached it, and
every testbench holds the design's assertions off for the first four clocks
of the power-up reset. Verilator drives a clocking block's output only when
its value changes, so the testbenches' idle tasks set the clocking outputs
as well as the ports. Before they did, the first APB access of most
top-level tests timed out from random values, because PSEL's clocking copy
started at 1 and the first drive of 1 was lost. The generated C++ is compiled
at ``-O1`` and its construction code at ``-O0``. Built by hand with the
commands of ``dv/coverage/run_coverage.sh`` on commit c0d3009, ``tb_top`` took
332 s of processor time to compile at ``-O1`` and 580 s at ``-O2``, and the
``-O2`` build ran ``top_commit`` in 10.3 s against 8.0 s and 9.0 s. On
f718f1d, run side by side (``make cov-run-top_resv_drr_shares``), the
``-O2`` build took 93 s of processor time and the ``-O1`` build 85 s, so
``-O2`` was not taken. No trace is written.

Verilator inlines every task of a testbench into the initial block that
calls it, so the test sequence of a unit bench can grow to hundreds of
megabytes of C++ (191 MB of coroutines in ``tb_regs_adm``), which the compiler
takes about six times longer to compile at ``-O1`` than at ``-O0``.
``dv/coverage/group_classes.py`` therefore moves every generated file that
holds only the processes of initial blocks to the ``-O0`` list, and joins the
files into about 16 compiles, because one compile a file would load the
precompiled header of ``tb_top`` (over 100 MB) 400 times. ``tb_top`` keeps
its testbench in classes, so none of its files move. Verilator's runtime
library is compiled once, by the first bench to get there, and copied into
every other bench.

A profile of a whole run of ``top_commit`` and of 45 s of ``top_resv_mix3``
(``perf record`` on the Verilator build) put about 80 % of the processor time
in the evaluation of the block and Verilator's scheduling, about 15 % in the
testbench's processes with their coroutines and memory allocation, and 6 % in
the checks of assertion control that Verilator makes at every concurrent
assertion. The C model and the turn-order checker, which the testbench calls
every clock, took under 0.5 %, so no testbench change would shorten the runs
by much, and none was made.

Verilator is two-state. The testbenches' checks for unknown values (for
example the SQNR test's check that its stimulus file is complete) can
therefore not fail in the Verilator runs. They still run in the simulator,
which runs the testbench in four states, with ``make test`` and ``make
test-NAME``. A test whose purpose is such a check is listed in
``FOUR_STATE_TESTS`` in its ``tests.mk``, is left out of the Verilator
benches and gives no coverage, and ``make ci`` runs it in the simulator as a
job of the test stage. ``top_reset_x`` is the one such test, because its
checks of unknown outputs are only meaningful in four-state simulation. The
simulator's run of a test is the shorter: ``top_registers`` built and ran in
4 s in the simulator.

Stage times
~~~~~~~~~~~

``make ci`` prints its own figures at the end of every run: each stage's span
from its first job's start to its last job's end, its job time summed (the
wall time of each job) and its processor time summed, each with its share
of the whole, and then the wall time and both sums of the run.

The layout before this one ran every test twice, once in the simulator and
once in the coverage build. ``.ci/run`` on a clean clone of c0d3009, on 8
cores with unit layouts beside it for its first 40 minutes, took 59 minutes
(3,520 s) with about 25,000 s of jobs summed: coverage builds 4,352 s,
coverage runs 11,679 s, tests in the simulator 4,032 s, proofs 3,269 s and
mutants about 2,000 s. CI allows 120 minutes and may run on 2 cores, so the
aim is at most 30 minutes on 8 cores and at most about 9,000 s of jobs
summed.

This layout was timed in parts on commit c0d3009 with the flow of this
release, because the machine was shared: other jobs kept the load average at
40 to 58 on its 8 cores, so each job got a small share of a core and the
wall times are several times the processor times. The processor times are
therefore the figures to compare.

.. list-table::
   :header-rows: 1

   * - Stage
     - Command
     - Jobs timed
     - Job time summed (s)
     - Processor time summed (s)
   * - Build
     - ``make coverage`` (``JOBS`` = 8)
     - 13 of 18 benches
     - 11,490
     - 1,357, of which ``tb_top`` 364
   * - Tests
     - ``make coverage`` (``JOBS`` = 8)
     - 38 runs: every unit and model test and ``top_resv_mix4``
     - 8,691
     - 745, of which ``top_resv_mix4`` 163
   * - Mutants
     - ``run_mutants.py --jobs 2``
     - All 107 rows, passed in 968 s
     - 1,869
     - 1,679, of which 1,340 in the six longest equivalence proofs
   * - Formal
     - ``make formal-NAME`` for every proof (``-j4``)
     - 7 of 34 proofs, five passed
     - 12,498
     - 594 for the five that passed

Of the top-level runs only ``top_resv_mix4`` had ended 45 minutes after
``tb_top`` was built, and the other runs had had about a tenth of a core
each. ``sched_bound_one`` was stopped at its limit at depth 43 of 48 and
``sched_bound_induct`` (then still with yices) at its limit too, and the
processor time of a stopped solver is lost, so neither is in the sums. Every
finished test passed, ``sched_stall`` among them, which the known failures
list for the simulator.

A run of ``.ci/run`` on a clean clone of f718f1d, with 8 jobs and other
work keeping the load average at 20 to 34, was stopped after about 90
minutes, before any proof had ended and before its mutant stage had
started. By then 19 of the 20
builds had taken 1,980 s of processor time (``tb_top`` 472 s) and 75 runs
5,058 s, of which 13 top-level runs took 4,194 s. With the earlier run on
3c6698b, the 15 longest top-level runs are timed at 5,359 s and 63 unit and
model runs at 1,091 s, so the runs on ``tb_top`` are the largest part of the
whole. Verilator took 1.6 to 2.3 times the processor time of the simulator on the
same test (``top_resv_drr_shares`` 68 s against 43 s and ``top_resv_mix0``
143 s against 63 s, on b662617 at a load average of about 6).

The changes below were each timed on the jobs that they affect, with at most
four jobs of the timing at once on the shared machine.

.. list-table::
   :header-rows: 1

   * - Change
     - Jobs timed, command and commit
     - Processor time before (s)
     - Processor time after (s)
   * - Testbench processes compiled at ``-O0``
     - Build of ``tb_regs_adm`` (``run_coverage.sh build``, 4 jobs) on
       79ef9db, against the CI run of 3c6698b
     - 1,872
     - 692
   * - The same, with the runtime library compiled once
     - Builds of ``tb_regs`` and ``tb_regs_hist`` (``make cov-build-NAME``,
       ``-j3``) on b662617 at a load average of about 6, against the run on
       f718f1d at 20 to 34
     - 155 and 177
     - 85 and 73
   * - Runs on the new builds
     - ``make cov-run-NAME`` for the four runs of ``tb_regs_adm`` on 79ef9db,
       the nine of ``tb_dma`` on b662617, and ``regs_rules``, ``regs_hist``,
       ``fs_wheel``, ``top_registers``, ``top_resv_drr_shares``,
       ``top_resv_mix0``, the three of ``tb_model`` and ``zoom_arith``
     - ``regs_adm`` 143, ``dma_port_chain`` 19
     - ``regs_adm`` 143, ``dma_port_chain`` 21, every run passed
   * - Long proofs and the mutant runner started with ``tb_top``
     - The run on f718f1d, with the benches listed first
     - No proof and no mutant row started in 70 minutes
     - Started with the first jobs (273ea7b)

Other ways were tried and not taken. ``-O2`` did not shorten the runs (see
above). The simulator's option for a cache of compiled work left no cache on
a run of ``top_registers``, and the simulator's parse and elaboration take
about 1.5 s of the 15 s of processor time of that run, so a mutant row
already builds little beyond the test that it runs. For ``zoom_k2`` (depth 50),
``abc bmc3`` took 734 s of processor time on e18db7a at a load average of
about 22. The same proof with ``scorr`` and ``dc2`` ahead of ``bmc3`` had
used 725 s of ABC's processor time at depth 45, ``smtbmc bitwuzla`` had
reached step 17 after 8 minutes and ``btor btormc`` bound 14 after 9 minutes,
so those three were stopped and ``bmc3`` kept. ``sched_bound_one`` passed in
288 s on dce9dbd at a load average of about 8, where ``bmc3`` without the
``scorr`` and ``dc2`` steps had taken 412 s of ABC's time to depth 45, so its
engine was kept too (both with ``sby`` on the task, as ``make
formal-sched_bound_one`` runs it). Most of the processor time of
the mutant stage is in its equivalence proofs, where one partition of M45
took 17 s with yices, 20 s with bitwuzla or boolector and 24 s with ABC's
``pdr``, most of it in Yosys's preparation, so the engine was kept.

The mutant stage alone (``run_mutants.py --jobs 4`` with ``EQY_JOBS=1``, on
an export of dce9dbd at a load average of about 9) took 926 s, with 2,642 s
of job time and 2,844 s of processor time summed over its 129 rows. The 14
rows proved equivalent took 2,462 s of that processor time, M47 and M45
about 400 s each. 110 rows were killed, 2 were waived, 2 survived as listed
test gaps, and M120 survived ``zoom_mix``, so the stage failed. M120 was
killed on 773ef50 by the zoom unit's check at time 0 of its chain latency
against the package, and it survives on dac44a1, which holds every unit
testbench's assertions off for the first four clocks of the power-up reset,
and on every later commit tried (3c6698b, f718f1d, e18db7a, 46409a0 and
dce9dbd). Whether that hold hides the check was not examined.

M120 was hidden by that hold: the zoom unit's check of its latency table
runs at time zero, while the testbench holds assertions off. The zoom
testbench now makes the same check itself, and M120 is killed.

``.ci/run`` on a clean clone of ec35a9f with an empty home folder, on 8 cores
with three gate-level runs beside it for its first 16 minutes, took 2,679 s.
Its figures, as ``make ci`` printed them:

.. list-table::
   :header-rows: 1

   * - Stage
     - Span (s)
     - Job time summed (s)
     - Share
     - Processor time summed (s)
     - Jobs
   * - Lint
     - 21
     - 21
     - 0.1%
     - 21
     - 1
   * - Build
     - 1,911
     - 1,513
     - 7.9%
     - 1,736
     - 20
   * - Test
     - 2,435
     - 10,897
     - 57.1%
     - 10,243
     - 177
   * - Elaboration
     - 1
     - 1
     - 0.0%
     - 1
     - 1
   * - Mutants
     - 1,592
     - 2,794
     - 14.6%
     - 3,077
     - 129
   * - Formal
     - 2,060
     - 3,850
     - 20.2%
     - 3,312
     - 37

The jobs took 2,655 s of wall time, with 19,076 s of job time and 18,390 s of
processor time summed. Lint, elaboration, the 129 mutant rows (111 killed,
14 proved equivalent, 2 waived, 2 listed test gaps), the 37 proofs and the
coverage (99.70% of lines, 99.53% of branches, 86 of 86 cover bins) passed,
and 176 of 177 tests passed. ``top_hist_isolation`` failed, in the simulator
as well, and is listed as a known failure. Neither aim is met: the run took
45 minutes on 8 cores, and on 2 cores its summed job time alone would take
about 159 minutes.

A second run of ``.ci/run``, on a clean clone of 9b4ce31 with an empty home
folder and nothing else on the machine, took 2,163 s (36 minutes), with
2,144 s of wall time for the jobs and 15,664 s of job time summed (tests
54.6%, formal 21.1%, mutants 16.2%, builds 8.0%, lint 0.1%), about 131
minutes on 2 cores. Lint, elaboration, the mutants, the 37 proofs, the
coverage figures (99.70% of lines, 99.53% of branches) and the tests (176 of
177, ``top_hist_isolation`` listed) passed, but the coverage report failed
the run on the missing coverage data of ``top_hist_isolation``, which stops
on a null handle before it writes any. The report now takes a listed failure
without data as a note, and ``make cov-report`` and ``make test-report`` on
that run's results (626ad03) pass.

``.ci/run`` on a clean clone of 5833adc, with an empty home folder and
nothing else on the machine, passed in 1,846 s, with 1,827 s of wall time for
the jobs and 12,958 s of job time summed (tests 61.5%, formal 17.0%, mutants
13.9%, builds 7.5%), about 108 minutes on 2 cores. Lint, elaboration, the
mutants (111 killed, 14 proved equivalent, 2 waived, 2 listed gaps), the 37
proofs, the coverage figures (99.7% of lines, 99.5% of branches, 86 of 86
cover bins) and the tests (188 of 189, ``top_hist_isolation`` listed)
passed. Neither time aim is met: the run is a minute over 30 minutes, and its
summed job time is inside 120 minutes on 2 cores but not well inside.
