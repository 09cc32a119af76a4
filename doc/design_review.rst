Design review
=============

The plan was reviewed before design work by reviewers who had no part in it,
working concrete cases through it. A second review of the plan added cases
R2-1 to R2-6, the review of the plan for 8192-point frames added DR-10
to DR-14, the review of the plan for persistence histograms added DR-15
to DR-19, and the review of the plan for zoom added DR-20 to DR-24. Each row gives the failing case, its severity, what was done
about it and the test or run that covers it. A row that names no test says
so.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 30 18

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - DR-1
     - An engine finishes a 4096-point frame and starts a 64-point frame,
       whose stages 2 and 3 would use the set that the 512-cycle unload still
       reads, and the frame after it would overwrite that set
     - Data corruption
     - Stage 2 starts only after the unload of the engine's previous result.
       Admission charges reserved frames larger than the smallest reserved N
       for that wait, and unreserved frames go only to an engine whose unload
       they outlast. A third set was not adopted because the charged wait
       covers the case
     - ``eng_fft`` (4096 followed by 64, and 8192 beside 64, 128, 256 and
       4096, odd and even stage counts, bank assertions, measured cost)
   * - DR-2
     - A channel alternating 4096 and 64 points finishes its 64-point frame
       on one engine long before its 4096-point frame leaves the other
       pipeline, so the engine stalls about 3,000 cycles uncharged
     - Another channel disturbed
     - A channel's next frame is dispatched only when it cannot finish before
       its predecessor's unload ends. The free engine serves other channels
     - ``sched_rand`` and ``sched_stall`` (a frame finishes early by at most
       its predecessor's stalled unload cycles, checked), and
       ``top_resv_isolation``
   * - DR-3
     - A commit from 4096 points and hop 1024 to 256 points and hop 64 opens
       seven frames at once, and new frames complete before old ones
     - Lost or reordered frames
     - A commit that changes N or HOP opens no frame until the old open frames
       close, and the new grid starts after the last old frame
     - ``in_frames`` (grid change), ``in_frames_8192`` (commits to and from
       8192 points), ``top_commit``
   * - DR-4
     - At 80 MS/s, 4096 points and 50% overlap with a 4,608-sample partition,
       the writer reaches a frame's first sample before stage 1 has released
       it, so every frame drops
     - Real-time target missed
     - Stage 1 releases first-quarter samples as it reads them. Admission
       requires the partition to cover N plus the samples arriving within
       the service bound, N/8 and a margin
     - ``top_rate_80msps`` (200 frames at 80 MS/s), ``in_frames_full_rate``,
       ``top_adm_edges`` (the smallest partition admitted at 80 MS/s runs
       without loss), ``regs_adm``
   * - DR-5
     - An armed channel at 80 MS/s gets its mask decision about 7,800 samples
       after the frame's first sample, long after the pre-trigger samples are
       overwritten
     - Capture unobtainable
     - An armed channel pins each frame's samples back to PRE until its
       decision, arming requires a partition that covers PRE and the decision
       latency, and an unavailable range skips the capture with a flag
     - ``top_capture`` (capture at 80 MS/s with PRE and POST), ``fs_capture``,
       ``top_capture_skip`` and ``top_capture_overflow`` (skipped captures)
   * - DR-6
     - Channel A is disabled with a frame on an engine and channel B is
       enabled at once on A's resources, so A's late frame lands in B's trace
       and ring
     - Another channel corrupted
     - Disabling drains the channel, which keeps its resources until its
       frames and responses retire. Enabling a channel that overlaps a
       draining one is refused
     - ``top_drain`` (B refused while A drains, accepted after, no byte
       outside B's ring), ``regs_rules``
   * - DR-7
     - Rounding the inputs after the shift and three guard bits give 66 to
       74 dB at 4096 points
     - Accuracy target missed
     - The shift is applied inside the one rounding after the twiddle
       multiply and is decided from a magnitude bound with growth 4 and 2.
       The reference model then gave 77.34 dB on the specified multitone,
       still short, because rounding halves upwards adds a bias that later
       stages gather into a few bins. The rounding was changed to ties to
       even, which gives 80.29 dB
     - ``model_sqnr`` (the C model's SQNR on the multitone), ``top_sqnr_4096``
   * - DR-8
     - A reserved 64-point channel waits behind four 4096-point channels
       served round robin, and 25 frames arrive against a 4-deep queue
     - Lost frames in an admitted mix
     - Reserved frames are served earliest deadline first, and ready queues
       hold 64 descriptors per channel
     - ``sched_rand`` (earliest-deadline order, service bound) and
       ``top_adm_edges`` (a reserved 64-point channel beside four 4096-point
       channels, admitted and lossless)
   * - DR-9
     - At 64 points and 75% overlap, 40 MS/s needs 137% of the engines
     - Capacity of small frames
     - Not adopted. The rate targets are at 4096 points and for admitted
       mixes. Admission is to refuse what exceeds the capacity
     - ``top_resv_64pt`` (admission refuses what exceeds the capacity, the
       admitted channels lose nothing)
   * - DR-10
     - Channel 0 at 8192 points beside a reserved 64-point channel costs
       8,328 cycles, which a 13-bit cost field of admission holds as 136, so
       RESERVE 16 is admitted against 133,248 cycles, more than both engines'
       131,072. A raw 8192-point cost also overflows the COST fields, and
       its 4,100-beat record wraps a 12-bit beat count to 4
     - Lost frames in an admitted mix
     - Every cost, unload, beat, sum and bound field of admission is
       widened for the largest 8192-point raw-bin figures with room to
       spare, and assertions check that each value fits (register notes,
       Admission fields). The COST fields are 15 bits wide
     - ``regs_adm`` (8192-point trace and raw channels beside a 64-point
       one with their sums, RESERVE 15 and 16 refused, the beats limit at 14
       and 15 raw 8192-point frames, 600 random states with 8192-point
       sets; a copy of the engine with a 13-bit cost or a 12-bit beat field
       fails it), ``top_adm_widths_8192`` and ``top_mix_8192``
   * - DR-11
     - Both engines unload raw 8192-point records while a capture is
       written. Each 2,048-beat output queue fills after about 3,072 cycles
       at two thirds of a beat a cycle, the unload stretches to about 6,200
       cycles, and each engine's next stage 2 waits about 2,100 cycles that
       nothing charges
     - Service bound and isolation missed
     - The queues stay at 2,048 beats. The specification charges a raw
       8192-point frame an unload of 7,808 cycles, which covers its own
       unload with the port shared three ways and the stall that its
       record's tail can cause the next unload on its engine. The other
       unloads are unchanged. A beat-by-beat model of the arbitration gave
       6,197 and 7,797 cycles for the two
     - ``regs_adm`` (the charge in the COST register and in every sum; a
       copy with 4,096 fails it), ``top_raw_8192`` and
       ``top_raw_8192_stalls``
   * - DR-12
     - Channel 0 at 8192 points on table 0 also reads table 1. A 1024-point
       window for channel 1 written into table 1 is accepted and changes
       channel 0's coefficients 2,048 to 2,559 in mid-frame
     - Silent data corruption
     - At 8192 points a set needs an even table and base 0, checked at
       commit and enable with ``PSLVERR`` and ``CFG_ERR``, and the
       coefficient check counts both tables as in use
     - ``regs_adm`` (odd tables and base 1 refused at commit, enable with
       commit and running commit, both tables refused for writes, the
       others accepted; copies without either rule fail it),
       ``top_tables_8192``, ``win_products`` (8192-point frames read both
       tables of their pair beside writes to the entries no frame uses)
   * - DR-13
     - Channel 0 at 8192 points near the limit commits 64 points, and a
       raised RESERVE of channel 2 is then checked against the new set
       alone, while channel 0's open 8192-point frames still take their
       full cost, about 146,800 reserved cycles against 131,072
     - Lost frames in an admitted mix (at 4096 points the same slip fits
       the margin)
     - From the frame start that takes a commit that admission checks
       until a frame of the new set is dispatched, the channel counts with
       the larger of each term of its two sets, and a pending or checked
       commit counts the same way. The registers take the sequence number
       of the first new frame from the intake and watch the dispatches
     - ``regs_adm`` (the sequence: raise refused while the old set counts,
       also during a check in which the first new frame is dispatched, and
       admitted after; the old set compared with the model after every
       commit, dispatch and disable in the random mix; copies without the
       old set, without the pending rule or without holding it through a
       check fail it), ``top_adm_commit_8192`` and ``top_adm_chain_8192``
   * - DR-14
     - The plan's budget figures: 17 frames a window at 80 MS/s and 50%
       overlap instead of 18, 16 frames a window beside smaller N, and a
       raw record of 65,536 bytes
     - Wrong budgets
     - The specification gives the figures from its rules: at most 16
       trace frames a window alone and 14 beside 64 points, the highest
       admitted rate 73.69 MS/s at 50% and 36.84 MS/s at 75% overlap
       (PERIOD 4,447), 80 MS/s at 50% refused (A = 131,616), and raw
       records of 65,600 bytes in a 128 KB slot
     - ``regs_adm`` (the 8192-point costs), ``top_rate_8192_50`` and
       ``top_rate_8192_75``
   * - DR-15
     - One channel at 1024 points and P = 1024 brings a frame every 512
       cycles at 80 MS/s and 50% overlap, and its 1,024 points take 512
       update cycles plus the read-to-write-back latency when each frame
       waits for the previous frame's last write-back, so the backlog grows
       and frames are skipped. At 75% overlap an admitted channel brings
       2.4 points a clock against 2
     - Histogram frames lost in an admitted mix, wrong budget
     - Consecutive frames of one channel update at the same time on both
       pipelines, a later frame's update of a column waits only for the
       earlier frame's write-back of that column, pages are given in
       sequence order, and the point buffer depth is argued per pipeline
       and per channel (specification, Histogram throughput)
     - ``top_hist_rate_1024_50``, ``top_hist_rate_1024_75``,
       ``top_hist_eight_64``, the histogram unit's own testbench and its
       proof that no increment is lost or duplicated
   * - DR-16
     - A channel with 32,768-cell pages is disabled in the cycle its first
       page starts a 16,384-cycle readout. The final record of the second
       page follows it, so draining would end after about 32,777 cycles,
       past the specification's draining bound
     - Specified bound missed, resources held
     - Draining ends as before. The histogram partition and ring stay held
       under ``STATUS.HIST_BUSY`` until the final record's last response or
       its drop, and an enable that would overlap them is refused meanwhile
     - ``top_hist_disable_readout``
   * - DR-17
     - A reserved 64-point histogram channel beside an unreserved raw channel
       that keeps a pipeline queue always holding a beat under 20% write
       stalls: a histogram source that takes only leftover cycles is never
       served, no page swaps, the page reaches 65,535 frames and later frames
       are skipped, and a disabled histogram channel never ends its hold
     - Deadlock of the hold, isolation missed
     - The histogram source holds at most one ready burst and is granted at
       least once in 17 grants. The share is counted in the port-sharing
       rules while a counted channel has a histogram on
     - ``top_hist_port_busy`` and the DMA testbench's share test
   * - DR-18
     - The histogram term in the latency bound either changes today's
       admitted figures (a raw 8192-point channel at exactly 2P + 4,000
       would be refused), or, counted only while histograms are on, a commit
       that turns one on runs no admission check and breaks an admitted
       channel's latency bound by 16 cycles
     - Latency target missed in an accepted state, wrong budget
     - The term counts only while a counted channel has a histogram on in
       its committed or pending set (or a final histogram record is held),
       and an enable or a commit that turns a histogram on runs the
       admission check
     - ``regs_adm`` and the register block's histogram test,
       ``top_hist_admission``
   * - DR-19
     - After a reset in mid-readout, enabling the histogram again would read
       the active page out as an early record with stale cells and no frames.
       The first enable after power-up would emit uninitialized SRAM, and an
       enable on granules just released would emit the old owner's cells
     - Data corruption in records
     - An enable and a commit that turns a histogram on only clear both
       pages and read nothing out. The early readout applies only to a
       geometry change of a histogram that is already counting
     - ``top_hist_reset`` (reset in mid-readout then enable, and enable on
       granules released by another channel, first record from zero)
   * - DR-20
     - One channel at 80 MS/s with k = 3 gives stage 1 a sample every
       clock. If a deeper stage is served first, the mixer's output of that
       clock has no place to wait and a mixed sample is lost
     - Lost samples, wrong records
     - The zoom unit takes every beat and gives the intake at most one
       sample a clock for any mix of channels and k (specification, Zoom),
       so every stage must keep up with its own input rate
     - ``top_zoom_k_sweep_0_2``, ``top_zoom_k_sweep_3_5`` and
       ``top_zoom_k_sweep_6_8`` (every k at one sample a clock, every
       record compared), ``top_zoom_mix``
   * - DR-21
     - A stage-1 job issued one clock before a restart computes with the
       old FREQ and writes its output into the line that the restart has
       just emptied, so the first output of the new set mixes two sets
     - Data corruption in the first records after a restart
     - No zoomed sample is computed from samples of two sets, and everything
       of the old set still in the zoom unit is discarded at the restart
       (specification, Zoom restarts)
     - ``top_zoom_restart_0_2``, ``top_zoom_restart_3_5`` and
       ``top_zoom_restart_6_8`` (seven restarts under traffic at every k,
       the first records of each set compared)
   * - DR-22
     - Zoom is turned off, and a second zoom change is committed as soon as
       the first is taken. Outputs of the old zoomed set still in the chain
       overtake the pass-through samples or the new set's first outputs
     - Records out of order or mixing sets
     - A further commit stays pending while a restart is requested and its
       first new sample has not arrived (specification, Zoom restarts)
     - ``top_zoom_two_commits`` (order, stamps, contents and restart count
       at k = 2, 0, 5 and 8)
   * - DR-23
     - The chain's roundings (mixer, every halfband stage and the 16-bit
       output) add to the FFT's own error, so a zoomed frame could miss the
       78 dB that the FFT reaches alone. The plan put the cost at 0.3 to
       0.5 dB
     - Accuracy target at risk
     - The rounding budget keeps the output's own rounding dominant
       (specification, Zoom arithmetic). The cost is measured, not fixed
     - ``top_zoom_sqnr`` (chain SQNR at every k, and the frame SQNR of a
       4096-point zoomed frame against the FFT of the chain's 16-bit output
       and of the complex128 chain, whose difference is the chain's cost)
   * - DR-24
     - A zoom commit at the latency limit: a reserved zoomed channel whose
       frames spend the chain's time in the zoom unit before they reach the
       intake breaks its latency bound if admission does not count that
       time
     - Latency target missed in an accepted state
     - Admission counts the zoom unit's time in the latency bound of a
       zoomed channel, and a commit that changes ``ZOOM_EN`` or ``LOG2D`` is
       checked by admission (specification, Commits)
     - ``regs_zoom`` and ``top_zoom_isolation``
   * - R2-1
     - A channel disabled during its capture stops writing, so its capture
       never reaches POST, the channel drains for ever and the single capture
       reader is held
     - Hang
     - Disabling ends an active capture at the last stored sample with the
       truncated flag and drops open as well as queued frames (specification,
       Disabling a channel)
     - ``in_frames`` (open frames dropped on disable),
       ``top_capture_disable`` (capture ends truncated, draining ends within
       its bound)
   * - R2-2
     - A channel's long post-trigger capture holds the one capture reader, so
       a reserved channel that triggers meanwhile fills its partition and
       drops frames
     - Lost frames in an admitted mix
     - The capture reader serves all active captures word by word in turn,
       with a bounded service time per channel, and admission adds the
       samples arriving during that time to an armed channel's partition
     - ``top_capture_two`` (the reserved channel's capture completes within
       its bound while another waits for post-trigger samples),
       ``fs_capture`` (service interval)
   * - R2-3
     - One raw-bin channel at 80 MS/s and 4096 points is charged 3,184 cycles
       a frame but occupies an engine about 4,700, and its records exceed the
       AXI port
     - Lost frames in an admitted mix
     - Every raw frame is charged its longer unload (the raw column of the
       COST registers, 3N/8 more), and admission is to keep a second sum of
       output beats per window
     - COST read-back in ``top_registers``, the raw refusal in
       ``top_adm_edges`` and ``regs_adm``
   * - R2-4
     - A 64-point channel with a 200-cycle period waits for an engine behind
       two raw 4096-point frames and then for a 2,048-cycle unload, 5,280
       cycles against a 4,400-cycle limit
     - Latency target missed
     - Admission is to compute each reserved channel's latency bound,
       including engine blocking, the unload wait and the output queue, and
       to refuse a mix that exceeds two frame periods plus 4,000 cycles
     - The latency refusal in ``top_adm_edges`` and ``regs_adm``
   * - R2-5
     - Queued frames carry only a tag of their configuration, and later
       commits overwrite the single committed set before the frames run
     - Wrong configuration applied
     - The frame descriptor carries the frame's whole shadowed configuration,
       so every queued frame keeps its own
     - ``top_commit``
   * - R2-6
     - Four tables tied to one N each cannot serve five channels with Hann
       windows of five sizes
     - Wrong spectrum
     - Each channel has a shadowed WIN_BASE in units of 32 entries, so a
       table holds several half-windows, and the in-use check covers only the
       entries in use
     - ``win_products``, ``top_one_channel`` and ``top_tables`` (several
       bases), ``top_registers`` (table write in use)

Faults found while building
---------------------------

The following faults of the specification and of the design were found by
the unit and top-level tests and by working cases through the rules while
the reservation, admission, trigger and capture logic was built, not by a
separate review. Each was fixed in the specification, the design or both.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B-1
     - A 64-point channel with credit for exactly the frames of its period
       gets a frame pushed out of its window's credit when a dispatch slips
       across the window start, and that frame waits in the round robin
       behind 4096-point frames (6,486 cycles against a 5,024-cycle bound)
     - Latency target missed
     - A reserved channel must have ``(R - 1) * PERIOD >= 65536 + B``
     - ``top_adm_edges``, ``regs_adm``
   * - B-2
     - The blocking term of the service bound counted the channel's own
       cost, so a single channel at 80 MS/s, 4096 points and 50% overlap was
       refused
     - Real-time target missed
     - The blocking term is the largest cost of the other channels
     - ``top_rate_80msps``, ``top_adm_edges``, ``regs_adm``
   * - B-3
     - A commit that changes only PRE on an armed channel, or a reservation
       write or commit to a draining channel, put in force a state that
       admission would refuse
     - Lost frames in an admitted mix
     - Such commits are checked by admission, and draining channels refuse
       reservation writes and commits
     - ``regs_adm``, ``regs_rules``
   * - B-4
     - A capture whose PRE range reached back across a sample drop joined
       samples thousands of sample periods apart with no flag
     - Wrong capture
     - The samples before a drop count as no longer stored, so the capture
       is skipped
     - ``top_capture_overflow``, ``fs_capture``
   * - B-5
     - An armed channel with PRE larger than its partition's room pinned
       samples that were never stored or could not fit, and dropped every
       sample
     - Lost samples
     - Pins start no earlier than the first stored sample, and an armed set
       needs ``N + PRE <= 512 * COUNT``
     - ``regs_rules``, ``in_frames``
   * - B-6
     - A channel fires and its capture ends, and software re-arms it with a
       commit. A frame that started before the commit took effect is decided
       after it, fires again, sets ``STATUS.FIRED`` and captures samples from
       before the re-arm
     - Wrong capture
     - A frame fires only if no re-arm point lies between its start and its
       decision. The intake gives the trigger the sequence number of the
       frame at each re-arm point, and the trigger does not fire a frame
       numbered before it (wrapped), nor one decided with a rearm pulse
     - ``top_capture_rearm``, ``top_capture_rearm_busy`` (also a commit
       applied at the disable with two loud frames on the engines),
       ``trig_mask`` (re-arm points with older frames still to come, across
       the wrap, with the re-arm frame dropped)
   * - B-7
     - With the capture reader not ready, a firing of another channel on
       the same detector pipeline wrote over the job that still waited
       there, and that capture would have been lost. An assertion reported
       it at seeds 4 and 6 of the trigger testbench, whose frames can be one
       beat apart
     - Lost capture
     - One job place per channel, and a firing builds a job only when its
       channel has no waiting job and no active capture, so a job can never
       be written over. The places are offered round robin
     - ``trig_mask`` at seeds 1 to 8 (``trig_mask_s2`` to ``trig_mask_s8``),
       with all eight channels firing while the reader takes nothing
   * - B-8
     - With ``QUANTUM`` 512 below the largest charged cost (624), the round
       robin took a head in channel order whenever no deficit was positive,
       so four backlogged 512-point channels were served by frames, not by
       engine cycles (16% off the mean at seeds 2, 4, 5 and 7 of the
       scheduler testbench, 30% with 256)
     - Unfair shares
     - When every eligible head is short, every round-robin channel gets
       ``2^k`` quanta at once, k the smallest value found by parallel
       compares that brings one of them to 0 or above. Channels at 0 or more
       are raised to that addition at most, and a debt is kept when a queue
       empties
     - ``sched_drr_small_quantum`` (seed 4, 997 to 1006 permille of the mean),
       ``sched_rand`` and the other scheduler tests, ``top_resv_drr_shares``
       (quanta 1:2:4 below the charged costs, shares 0.148, 0.297 and 0.555)
   * - B-9
     - A round-robin frame went to an engine only when its stage 1 outlasted
       that engine's unload. While 4096-point frames kept both engines in
       unloads, 64-point unreserved heads waited 92,000 to 120,000 cycles in
       the scheduler testbench, and the specification gave them no bound
     - Starved channel
     - A round-robin head takes a free engine during an unload when no
       reserved head is eligible, and its stage 2 waits for the unload. The
       specification gives the wait bound V_u, and the blocking term of the
       service bound takes that stage-2 wait in through g
     - ``sched_rand`` and the other scheduler tests (V_u asserted in phases 5
       to 7, longest wait 3,952 cycles against 108,325 at seed 1), and the
       wait and latency checks of ``top_resv_leftover``, which reports its
       share without checking it (see the known issues)
   * - B-10
     - Credit was set only at window starts, so a reserved channel enabled
       inside a window was served as unreserved for up to 65,536 cycles
     - Guarantee late
     - Credit is granted at the enable and at a raised ``RESERVE``, less the
       frames already taken in the window. Where a channel with frames taken
       was disabled or lowered earlier in the window, the grant waits for the
       next window start, so the window's reserved frames stay within what
       admission summed
     - ``sched_rand`` (phase 5 enables four reserved channels inside a
       window and checks that their first frames are reserved; the same
       testbench with the earlier credit logic fails this check), and the
       latency and loss checks of ``top_resv_enable_credit`` at five enable
       points in the window
   * - B-11
     - A running commit of an unreserved channel to an N larger than its
       frame store partition passed the commit checks, because the
       partition size was checked only at the enable, and every frame of
       the new set then dropped
     - Lost frames
     - Every commit on an enabled channel checks ``N <= 512 * COUNT`` as the
       enable does, and an assertion requires the committed and pending sets
       of every enabled channel to fit the partition
     - ``regs_rules`` (one-granule channel, unreserved and armed, refused at
       1024 and 2048 points and accepted at 512, which the earlier check
       fails), ``regs_adm`` (random commits beyond the partition)
   * - B-12
     - The beats limit and the ready-queue bound of admission never refuse a
       request on their own at the engine limit, so no test could tell
       whether the engine checks them
     - Unchecked rule
     - The engine limit became a parameter of the admission engine, default
       117,964. The admission testbench runs a second engine with it raised
       to 262,143, where each term refuses alone at its edge, and the
       register notes give the argument that neither refuses alone at the
       specification's limit
     - ``regs_adm``, ``regs_adm_s2`` and ``regs_adm_s3`` (with either
       compare removed, or the queue compare made strict, the engine fails
       ``regs_adm``)
   * - B-13
     - After the blocking term became the largest cost with unload wait g of
       the other channels, the block still took it from c, and admitted a
       second raw 4096-point channel with RESERVE 8 and PERIOD 20480 whose
       latency is 760 cycles over its bound
     - Latency target missed
     - The engine finds ``U_max`` beside ``N_min`` and keeps the two largest g
       in its sums pass, with no added cycle
     - ``top_adm_edges`` (seed 43), ``regs_adm`` (the same pair, and the
       blocking term of a 4096-point channel beside a 1024-point one), and
       ``model_adm_check``
   * - B-14
     - With quanta 1:2 on four backlogged 512-point channels, the channel of
       the larger quantum got 0.84 of its share, because quanta were added
       while its head waited for its own previous frame and the others were
       then served before it could use its deficit
     - Share target missed
     - Quanta are added only when every backlogged round-robin channel is
       short, eligible or not. While a channel with a deficit is held, the
       other eligible heads are served in turn and charged into debt, so no
       engine idles, and the held channel goes first once it is eligible.
       The wait bound V_u was restated for the debt
     - ``sched_drr_weighted`` (0.84 of the share before, 988 to 1015
       permille of the mean per quantum after), ``sched_rand``,
       ``sched_drr_small_quantum`` and ``top_resv_drr_shares``
   * - B-15
     - The isolation test ran its steady reserved channels at about a third
       of the engine cycles, where isolation is easy, and the mix tests
       started every stream at a window start, which hid a late guarantee
     - Test gap
     - A second isolation test holds a reserved sum of 92% of the largest
       that admission accepts for its mix, with one ring full and another
       channel committing a new N, window and P every frame, and two of the
       drawn mixes also run with stream starts away from a window start
     - ``top_resv_isolation_limit``, ``top_resv_mix1_unaligned`` and
       ``top_resv_mix3_unaligned``
   * - B-16
     - The proof of the service bound was bounded at depth 48, so a wait
       longer than the depth could go unseen
     - Proof gap
     - Invariants of the scheduler state were written and proved with the
       bound by k-induction at depth 20, which closes the proof for every
       depth with one reserved channel. The two-channel proof stays bounded
     - ``make formal`` (``sched_bound_induct``) and
       ``frm_sched_harness``
   * - B-17
     - An armed channel fires on a frame whose start count lies less than
       PRE after the wrap of its 32-bit sample count. The trigger marked the
       capture as never stored and skipped it, although its samples are
       stored and the scheduler pins them. Found by reading the trigger
       while the scheduler's pin was mended for the same wrap
     - Lost capture, about once per 54 s of a channel at 80 MS/s
     - The trigger notes a wrap per channel from the start counts of the
       armed frames it sees and clears it at a re-arm point 0, as at an
       enable. A wrap that no armed frame shows is still missed (see Known
       issues)
     - ``trig_mask`` (rising start counts, half the channels across the
       wrap, and the directed capture on each side of it; a copy with the
       old rule fails it)
   * - B-18
     - A held 64-point channel beside two round-robin channels of 1024 and
       4096 points with quanta 1:3 keeps a deficit that it cannot use. The
       others are served in debt without limit, their deficits saturate at
       -2^17 after some 160 frames of 1024 points, and from then on they
       are served one frame each in turn, so the 1:3 share is lost. The wait
       bound V_u allowed for that debt and was about 770,000 cycles
     - Share target missed, wait bound check unable to fail
     - A held channel no longer stops the additions of quanta. The others
       are served in debt only down to one quantum, then quanta are added
       to every backlogged channel up to ``QUANTUM`` plus its last charge,
       so every deficit stays within ``QUANTUM + c`` of zero and the
       saturation is never reached. V_u was restated from these bounds
     - ``top_resv_drr_held`` (ratio 2.9969 over the run and 3.0000 in its
       last quarter), ``sched_drr_held`` and ``sched_drr_held_big`` (1000 to
       1006 permille of 1:3, the latter failed by the earlier rule),
       ``sched_drr_long_hold``, the deficit bounds in every cycle of every
       scheduler test and the formal deficit bound (``sched_bound_induct``)
