Persistence histograms
======================

The histogram unit (``hth_persist``) counts the live points of every trace
frame of a histogram channel into a page of 16-bit cells, reads closed pages
out as histogram records and clears them behind the readout. It sits between
the two detector pipelines and the DMA, and it implements the rules of the
interface specification under Persistence histograms. The cells live in 16
single-port banks of 4,096 cells, one ``hth_ram_sp`` each, and a fixed wheel
of 16 ports decides which client reaches which bank in every clock, so no
access ever waits for another. The unit takes its reset from two registers
of its own (``hth_rst_dist``), so its logic enters reset one cycle after
``i_rst_n`` falls and leaves it two cycles after ``i_rst_n`` rises.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``hth_persist``
     - Wheel ports, readout and clearing arbiters, instances
   * - ``hth_persist_pkg``
     - Wheel offsets, buffer sizes, the record header and decision types
   * - ``hth_persist_in``
     - One per pipeline: first-beat detection, the room check, row and cell
       of each point, and the split of each beat between two lanes
   * - ``hth_persist_lane``
     - One per pipeline and column parity: point buffer, prefetch rows and
       the read, add and write-back pipeline
   * - ``hth_persist_chan``
     - One per channel: committed and pending sets, the active page's
       record, closed pages and their tickets, clearing and HIST_BUSY
   * - ``hth_persist_banks``
     - The wheel counter, the 16 banks, the port-to-bank crossbar and the
       cell slices of the bank words
   * - ``hth_persist_clear``
     - Clearing of one partition, four cells a clock
   * - ``hth_persist_rdout``
     - Sweep of one page, zero writes, beat assembly, header, the
       eight-beat output queue and the two-entry output register
       (``hth_skid``) that drives ``o_hist_valid`` and ``o_hist`` from flops

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``i_enable``, ``i_ch_busy``
     - in
     - Channel enables, and the block's per-channel activity that tells
       when a disabled channel's frames have passed the detectors
   * - ``i_hist_cfg``, ``i_hist_static``
     - in
     - Committed histogram fields and the static partition (the ring fields
       are the DMA's)
   * - ``i_hist_take``, ``i_arm_seq``
     - in
     - A commit taken on an enabled channel, and the sequence number of the
       new set's first frame
   * - ``i_hist_pt``
     - in
     - Each pipeline's beats of eight live points with the frame descriptor
   * - ``o_hist_valid``, ``i_hist_ready``, ``o_hist``
     - out, in, out
     - Histogram record beats to the DMA, payload first, then four header
       beats
   * - ``i_hist_done``
     - in
     - A histogram record's last response or drop, in record order
   * - ``o_geom_busy``
     - out
     - A taken change of HIST_EN, LOG2R, STEP or FLOOR waits for its first
       frame
   * - ``o_hist_busy``, ``o_evt``
     - out
     - ``STATUS.HIST_BUSY``, and the ``frame_skip`` and ``freed`` events

Cell mapping
------------

Cell c of the store (0 to 65,535) lies in bank ``c mod 16`` at bank row
``c / 16``. A bank is 1,024 words of four cells (a 1024 x 64 macro), so bank
row k is 16-bit slice ``k mod 4`` of word ``k / 4``, and a write masks in the
one cell it changes. A channel's partition starts at cell ``2048 * BASE``, its first
page there and its second page ``1024 * COUNT`` cells later. The cell of row
r and column j of a page is at page offset ``(R - 1 - r) * W + j``, which is
also the cell's place in the record, so the readout is a linear sweep. Every
page starts on a multiple of 16, so for W of 16 or more the bank is
``j mod 16`` and depends on the column alone. For W = 8 the bank is
``j + 8 * ((R - 1 - r) mod 2)``. In both cases the bank's parity is the
column's parity.

Access wheel
------------

A three-bit wheel counter w turns every clock. Port o reaches bank
``(2w + o) mod 16``, so the 16 ports reach 16 different banks in every clock
and a port visits each bank of its parity once in every eight clocks.

.. list-table::
   :header-rows: 1

   * - Port
     - Client
   * - 0, 1
     - Pipeline 0, even and odd lane: read
   * - 10, 11
     - Pipeline 0, even and odd lane: write-back
   * - 8, 9
     - Pipeline 1, even and odd lane: read
   * - 2, 3
     - Pipeline 1, even and odd lane: write-back
   * - 6, 7
     - Readout: two cells read
   * - 4, 5
     - Readout: the same two cells written as zero one clock later
   * - 12 to 15
     - Clearing: four cells written

A lane reads at port o and writes the cell back three clocks later, when the
wheel has brought port ``o - 6`` to the same bank. A lane takes its cells in
order and issues the head cell when the wheel brings its read port to the
cell's bank. Consecutive columns of a lane differ by two, which is also how
far its port moves each clock, so once a lane is aligned a trace of 16 or
more points streams at one cell a clock per lane, two a clock per pipeline,
from frame to frame and from channel to channel. A W = 8 cell waits up to
seven clocks for its bank, because the bank also depends on the row.

The readout starts a turn of the wheel when its read ports reach banks 0 and
1, reads one bank row of 16 cells in eight clocks and writes zero behind
each pair one clock later. The pair selected from the banks is registered
before it is assembled into a beat, because a bank macro gives its read data
late in the clock (about 6.5 ns at the slow corner) and leaves room for the
bank select alone. A beat therefore enters the output queue two clocks after
the read of its last pair, and the readout reports the page done two clocks
after it writes the last zero. The clearing writes two bank rows of 16 cells in
every eight clocks, ports 12 and 13 the first row and ports 14 and 15 the
second, from whatever wheel position it starts at.

Hazard rule
-----------

Consecutive frames of one channel update at the same time on both pipelines
and never wait for each other. The wheel keeps them apart: pipeline 1's read
port of a parity trails pipeline 0's by eight ports, four clocks, so two
updates of one bank by different pipelines start a multiple of eight clocks
plus four apart. An update occupies its cell for three clocks, from the read
to the write-back, so a later update of the same cell always reads the value
that the earlier one wrote. A lane reaches a bank once in eight clocks, so a
lane never overlaps itself either. The readout and the clearing never touch
an active page. The rule therefore holds by construction, with no compare
and no forwarding. ``a_no_overlap`` and ``a_increment`` in ``hth_persist``
check it in every simulation, and the proof below checks it at reduced size.

Frames and pages
----------------

The intake registers each beat and marks the first beat of a frame. In the
next clock the frame's channel control decides, and the decision goes back
with the frame's page base and geometry:

- a frame of a channel whose histogram is on is given the active page,
- it counts when the pages are not being cleared, both lanes of its pipeline
  have room for its P/2 points, LOG2P is 3 to 10 and the page holds fewer
  than 65,535 counted frames,
- otherwise it is skipped and ``frame_skip`` pulses two clocks after the
  first beat.

A counted frame reserves P/2 entries in each lane of its pipeline. Three
pipeline stages then compute each point's band above FLOOR, its line from
the top row and its cell, and the fifth clock after the beat writes four
cells into each lane buffer. Row and cell need a subtract, a shift, a clamp,
a shift by log2(W) and two adds, with no multiply.

Once the active page has been given PERIOD frames (PERIOD is registered
once in the unit and read at each decision), the next frame swaps to the
other page if that page is not closed, and the old page closes. A closed page keeps a snapshot of its header and a ticket, the
reserved-entry count of both pipelines at the close. It is read out when
every lane's write-back count has passed the ticket, which means every frame
given to the page has finished its update. A channel offers its older closed
page first, and the readout takes the channels round robin.

Buffer depth
------------

Each lane buffer holds 1,024 cells (256 rows of four in one ``hth_ram_tp``)
plus eight in its prefetch rows, so a pipeline holds 2,048 points, two
frames of 1,024. A frame is taken whole or skipped. In an admitted mix a
pipeline brings less than 1.4 points a clock (interface specification,
Histogram throughput) and drains two a clock for W of 16 or more, so after
the last frame the buffer empties within its contents over two clocks plus
an alignment of at most seven. W = 8 frames carry 8 points and come at most
once in 104 clocks per pipeline, and a lane takes at most 32 clocks for the
four points of one.

Mode changes
------------

.. list-table::
   :header-rows: 1

   * - Event
     - What the unit does
   * - Enable with HIST_EN 1
     - Clear both pages in full, active record on the first page. Frames
       during the clearing are given to the first page and skipped
   * - Take that turns HIST_EN on
     - Start clearing at the take. Frames from ``i_arm_seq`` on count once
       the clearing is done
   * - Take that changes LOG2R, STEP or FLOOR, and a frame with another LOG2P
     - At the new set's first frame, close the active page (flagged early
       when it holds fewer than PERIOD frames). Frames are skipped until
       both pages have been read out, whose zero writes clear them
   * - The same while the pages are being cleared, after an enable, a take
       that turns HIST_EN on or an earlier geometry change
     - Close no page and take the new geometry at once. The frames stay
       skipped until the clearing ends, and the page then counts with the
       new geometry
   * - Take that turns HIST_EN off, and a disable
     - Close the active page as the final record at the new set's first frame,
       or once ``i_ch_busy`` has been low in three clocks in a row. The unit
       reads ``i_ch_busy`` only through registers, because it arrives late
       in the clock. HIST_BUSY is set
       from the take or disable until ``i_hist_done`` of that record, then
       ``freed`` pulses
   * - Take that changes only PERIOD
     - Nothing, the next swap decision reads the new PERIOD
   * - Reset
     - Ends every readout and clearing. The pages keep their cells until the
       next enable clears them

One clearing runs at a time, at four cells a clock, and the channels that
wait are taken round robin after the channel cleared last. A clearing
therefore starts at once when no other one runs, and otherwise waits at
most for the other channels' partitions, which hold at most 32 granules in
all together with its own, so every clearing ends within 16,400 clocks of
its request.

The clearing after a geometry change is done by the readouts: every cell
outside the old geometry's cells is already zero, because a page is cleared
in full at each enable and every readout writes zero behind it, so both
pages are clear once both have been read out. Where the specification
leaves a case open, the unit follows these rules:

- A geometry change while the pages are still being cleared (after an
  enable, a take that turns HIST_EN on, or an earlier geometry change)
  closes no page. It applies to the active record, whose frames are all
  skipped.
- A geometry change when no frame has been given since the histogram was
  cleared closes no page.
- A record of no frame (a final record only) has sequence numbers, time
  stamps and log2(N) of 0, and W of the last frame the channel gave, or 0
  with no payload when it gave none since its enable.
- A disable while a geometry change waits drops the change, so the final
  record keeps the geometry of its frames. A disable while a take that turns
  HIST_EN on waits applies it, and the final record is of an empty page.
- ``o_geom_busy`` rises in the clock after every take that changes
  HIST_EN, LOG2R, STEP or FLOOR, also while HIST_EN stays 0, and it falls
  when a frame of the new set arrives, at the end of a disable's drain, or,
  for a histogram that is or turns off, once ``i_ch_busy`` has been low for
  three clocks. It is high for at least one clock after such a take
  (``a_geom_busy_take``).

Latencies
---------

.. list-table::
   :header-rows: 1

   * - Step
     - Clocks
   * - First beat to the frame's decision and skip event
     - 1 and 2
   * - Beat to its cells in the lane buffers
     - 5
   * - Buffer row to the prefetch row
     - 2
   * - Read to write-back of a cell
     - 3
   * - Read of a pair to its beat in the output queue
     - 2
   * - Closed page's first read after its ticket is met and the readout is
       free
     - 3 to 10 (job load and wheel alignment)
   * - Sweep of a page of n cells with the DMA taking every beat
     - n/2, then four header beats
   * - Clearing of a partition of COUNT granules
     - 512 * COUNT

Verification
------------

The testbench ``tb_persist`` drives both pipelines, the enables, takes and
``i_ch_busy``, and models the DMA with a random ready and done pulses in
record order. Its reference gives every frame a page from the committed and
pending sets that it keeps itself, ties each skip event to its frame, checks
each skip for a cause (clearing window, room in an overload case, the
65,535 cap) and each frame that must be skipped, and recomputes every cell
of every record from the frames' values. It checks the header, the flags,
the page, the period in force at the close, a swap only after PERIOD frames
and a page holding more than PERIOD frames only while the other page was
still out, HIST_BUSY and ``freed``, and ``o_geom_busy``.

.. list-table::
   :header-rows: 1

   * - Test
     - What it runs
   * - ``make test-persist_directed``
     - One channel on one pipeline; one channel alternating pipelines with
       most points in three rows, so both pipelines update the same cells
       together; PERIOD swaps with a slow DMA and a commit of PERIOD alone;
       geometry commits, a LOG2P change, HIST_EN off and on and a change of a
       histogram that stays off; frames during an enable's clearing and
       re-enables; back-to-back 512-point frames beyond the buffers; long
       ready stalls on 4,100-beat records; all eight channels with random
       geometry; a reset in mid-readout followed by a clean histogram; a
       geometry change whose first frame arrives one clock later in each of
       16 rounds, from the start of the other page's last sweep revolution,
       so that one round closes the filling page in the clock in which that
       sweep ends (``close_at_done``, which fails if no round meets that clock),
       and the case of ``make test-persist_geom_clear``
   * - ``make test-persist_geom_clear``
     - A geometry commit whose first frame arrives during an enable's
       clearing, then a LOG2P change whose first frame arrives after a
       geometry change has closed a page and before that page's readout
       starts. Neither closes a page, and the frames after the clearing
       count with the newest geometry. It fails if either change does not
       reach the clearing
   * - ``make test-persist_random``
     - Twelve rounds of random channels, geometry, values, ready rates,
       admitted frame spacing, geometry commits and HIST_EN toggles, each
       ending with disables and final records
   * - ``make test-persist_cap``
     - 65,535 frames on the first page, then 65,538 on the second while the
       first page's readout is held by the DMA, so the last three are
       skipped at the cap
   * - ``make test-persist_rate``
     - The measured figures below

.. list-table:: Measured figures
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Measured by
   * - Points updated a clock on one pipeline, 1,024-point frames
     - at least 2
     - 2.00
     - ``make test-persist_rate`` (``persist_update_rate``)
   * - Cells swept a clock over a 32,768-cell page with ready high
     - at least 2
     - 2.00
     - ``make test-persist_rate`` (``persist_sweep_rate``)
   * - Cells cleared a clock, 32 granules
     - at least 4
     - 4.00
     - ``make test-persist_rate`` (``persist_clear_rate``)

Synthesis of the unit alone at the slow corner under the unit constraints of
the layout flow, the synthesis step that ``make pnr PNR_TOP=hth_persist``
runs, gave a worst slack of +1.46 ns at 12.5 ns, from ``i_hist_ready`` to
the output register. It maps the banks to 16 macros of
1024 x 64 and the lane buffers to 8 two-port macros of 256 x 32. The layout
was not run.

The proof ``dv/formal/persist.sby`` (task ``update``) takes the four update
lanes and the bank wheel with eight cells a bank (two words) and lane
buffers of four rows, free cells of each lane's parity written into the buffers, and one
cell chosen by the solver. It proves that every write-back of that cell adds
exactly one to the value last written to it, that at most one update of it
is between read and write-back, and that no write-back comes without its
read. It is bounded at 32 clocks, four turns of the wheel, and took 151 s
with ABC's BMC on one core. Two deliberate faults in copies of the RTL were
found by it: pipeline 1 reading two ports behind pipeline 0 instead of
eight (``a_one_in_flight`` at step 7), and a write-back that adds two
(``a_increment`` at step 12). Task
``update_cover`` reaches both pipelines updating the watched cell. An
unbounded attempt with ABC's PDR, on the harness before the banks held four
cells a word, was stopped undecided after 15 minutes and is not part of the
suite.
