Input path
==========

The input path takes the samples of the zoom unit, stores every enabled
channel's samples in its frame store partition, delivers windowed stage-1
data to the two engines and reads IQ captures for the DMA. It has three units: the channel intake (``hth_intake``), the frame
store (``hth_fstore``) and the window unit (``hth_window``). All three are
fully pipelined, and none of them stalls the stream or an engine.

The intake and the frame store, like the trigger, take the reset of their
logic from a two-stage reset register of their own (``hth_rst_dist``), so no
timing path of their logic starts at ``i_rst_n``. Their logic enters reset
one cycle after ``i_rst_n`` falls and leaves it two cycles after it rises.
Only the gates that hold a handshake low in reset use ``i_rst_n`` itself.

Channel intake
--------------

A sample of the zoom unit (``zsmp_t``) is registered at the intake's input
and handled one cycle later against its channel's state, which is held in
flip-flops for all eight channels. The intake takes every sample it is
offered. A sample counts for a channel whose enable was high in the cycle the
sample arrived.

Each channel packs its samples into a four-sample staging word. The word is
written when its last lane fills, or earlier when it holds the last sample of
a frame. A partial write carries only the lanes that have not been written
yet, so two writes to one word never overlap, and the rest of the word
follows when it fills.

Frames start on the channel's grid, every HOP stored samples, and the first
stored sample after an enable starts the first frame. A frame's descriptor is
written into a descriptor store (eight slots per channel) at its first sample
and read out when the frame is visible to stage 1. The read data is
registered once more before it goes to the scheduler, so that the
scheduler's hold logic starts at a flip-flop. The store is declared 256
words deep, the depth of the smallest SRAM macro, and only its lowest 64 words
are used. The intake checks a
pending commit only at a grid start. A commit that keeps N and HOP gives that
frame the shadow set. A commit that changes either one opens no frame there.
The old frames then close, and the new grid starts with the next sample
after the last of them. The acknowledgement ``o_commit_ack`` is driven
combinationally in the cycle the intake handles the sample, so the registers
copy the shadow set on the same edge. To keep that path short, it is formed
from the request, the partition-full flags and a grid-start flag that is
found for every channel from its registered state, not through the select
of the sample's channel, and an assertion checks that it equals the commit
the sample takes. The frame-close flag is found for every channel in the
same way.

The intake registers the acknowledgement and the sequence number of the frame
that took the commit (the next number when a grid change opens no frame
there), and gives it on ``o_arm_seq[ch]`` in the next cycle, which is the
cycle of the registers' rearm pulse. Outside that cycle ``o_arm_seq[ch]`` is
the channel's next sequence number, or 0 in the cycle an enable reaches the
intake's input while its registered enable is still low, because the numbering
restarts there. The number is kept in a register per channel, so only the
enable passes through to ``o_arm_seq`` combinationally. A rearm of a disabled
or draining channel therefore makes every frame already opened older than the
re-arm point.

Holds and overflow
~~~~~~~~~~~~~~~~~~

A sample is dropped when it would overwrite a held sample, that is when the
distance from the channel's write count to any holder reaches the partition
size. The holders are the channel's open frames, the frame that closed
last (held for 16 cycles after its last sample was handled, which covers the
descriptor delay of nine cycles, the register in front of the scheduler and
the scheduler's own hold with two cycles to spare), the scheduler's hold, the capture
reader's hold (``i_cap_hold_valid``, ``i_cap_hold_cnt``) and each engine's
``rd_prog_t``.

A frame of an armed channel holds its samples from its pin, PRE samples
before its first sample, so that a capture finds them. The pin is cut to
``COUNT * 512 - N`` when PRE is larger, because a pin that leaves no room for
the frame itself would drop every sample of the channel, and it stops at
count 0. The pin is taken from the frame's own configuration when the frame
opens, and each of the four frame slots keeps its frame's start count and
pin, so every open frame is a holder of its own. The closed frame keeps its
pin while the intake holds it. The distances are computed in two pipeline
stages from registered holder values. An open or closed frame of the intake
lies less than 2^16 samples behind the writer even with its pin, so its
distance is formed in 16 bits, with the pin added to the distance rather than
subtracted from the start, and an assertion checks the bound. The intake then
allows for the zero, one or two samples the channel stored in the meantime,
so the drop decision is exact with respect to the holds as they stood two
cycles before the sample is handled. A holder that moves only forward
therefore never causes a late overwrite.

A dropped sample drops every open frame of its channel. The next sample then
starts a new grid with the discontinuity flag. Disabling a channel drops its
open frames and any descriptor that is still in the delay line, counts them
in one ``frame_drop`` event, and discards later samples.

Disabling a channel also writes its staging word when it holds samples that
have not been written, so that a capture can read the channel's last
samples. This write waits for a cycle without a sample write, and an
assertion checks that it waits less than 16 cycles.

Zoom sets
~~~~~~~~~

The intake requests a zoom restart of a channel on ``o_zoom_restart[ch]``, a
registered one-cycle pulse, at the enable and when a zoom commit's set ends.
A commit that changes a zoom field is a grid change that opens no frame. The
channel drains its old frames as for a change of N or HOP, and the sample
that closes the last of them, or a drop while they close, ends the set. When
the commit finds no open frame, its own sample ends the set. The request
also sets the channel's restart flag, clears its set sample count and lets
the next stored sample start a grid.

Each channel keeps the epoch of its current set. From a request until the
first sample whose epoch differs, the channel's samples are skipped: they are
neither stored nor counted, and they take no commit, so a commit stays pending
until the new set has begun. A sample of the new epoch clears the wait, is
stored as the first sample of the new set and opens its first frame. A sample
of the new epoch also clears the wait on a disabled channel, because it shows
that the zoom unit has taken the restart. An enable that meets a waiting
request does not request again at once, because the zoom unit may already have
taken the request. When the channel has been disabled for ``ZOOM_PASS_LAT`` +
4 cycles and the waiting set has no zoom, a taken restart would have shown its
new epoch by then, and a sample of the old epoch that arrives after those
cycles entered the zoom unit while the channel was disabled. In both cases the
request still stands, and the enable takes it over, counting it and taking the
committed zoom fields. Otherwise the enable marks the channel, and the first
sample of the waiting epoch is skipped too and triggers one more request. An
assertion checks that no request is made while another waits, so every request
flips the epoch exactly once.

The channel's zoom set (``zset_t``) is taken at the request, from the shadow
zoom fields when the request comes in the cycle of the commit that ends the
set, and from the committed fields otherwise. Its restart count steps at every
request and every takeover and is given on ``o_zoom_restarts[ch]``. Every
frame descriptor carries the set and, in ``set_pre``, the samples of the set
stored before the frame's first sample, from a per-channel count that
saturates at 32,767.

Outputs to the capture path and the registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``o_wr_cnt[ch]``
     - The channel's count of stored samples, from a register. It changes
       in the cycle the sample's word write, if any, is offered on
       ``o_fs_wr``, and it restarts at 0 two cycles after ``i_enable`` rises
   * - ``o_busy[ch]``
     - High while the channel's enable, as the intake sees it, is high or
       was high in the previous cycle, while a descriptor of the channel is
       in the delay line, while its partial word waits to be written, and
       while a drop report of the channel is in the event register. The drop
       reports of a disable are therefore counted before it falls
   * - ``o_zoom_restarts[ch]``
     - The restart count of the channel's zoom set, from a register. It
       steps in the cycle ``o_zoom_restart[ch]`` is high

Events
~~~~~~

.. list-table::
   :header-rows: 1

   * - ``ch_evt_t`` field
     - Set when
   * - ``discard``
     - A sample arrives for a disabled channel
   * - ``sample_drop``
     - A sample finds its partition full
   * - ``frame_drop``
     - Open frames are dropped by a full partition, or open and undelivered
       frames by a disable (the number of frames)

The other fields of the intake's events are always 0.

Frame store
-----------

The store has 16 single-port banks of 512 words of 128 bits. Word address w
is in bank ``w[3:0]``, row ``w[12:4]``. A partition of COUNT granules from
granule BASE covers words ``128*BASE`` to ``128*(BASE+COUNT)-1`` and is used
circularly. Because a partition holds whole granules, a word stream keeps
moving one bank per word across the wrap.

Read data is selected in two steps with a register between them, because
the SRAM macro's clock-to-data time leaves too little of the period for a
16-way selection and the reader behind it. The engine slots own banks h,
h + 4, h + 8 and h + 12, which lie in the four groups of four adjacent banks
at the same place ``h mod 4``. In the cycle after the read, one select in
every group picks that place, another picks the capture read's place, and
both are registered. In the next cycle each reader takes the register of
its bank's group. A read therefore returns its word two cycles after the
cycle in which it is issued, for the stage-1 readers and the capture reader
alike, and only eight words a cycle cross from the banks to the readers.

Slot wheel
~~~~~~~~~~

A free-running five-bit counter c drives the wheel, with hand ``h = c[4:1]``.
In every cycle engine e owns banks ``h + 4e`` and ``h + 4e + 8`` (modulo 16),
its slots 0 and 1. A bank that no engine owns in the cycle is free for writes,
so each bank is free in six cycles out of eight. The ownership does not depend
on whether an engine is busy, which keeps the write bound independent of the
engines.

A stage-1 quarter stream reads one word every other cycle and moves one bank
per word, so it stays in one slot for its whole length. A frame starts in an
even cycle whose hand satisfies ``h = W0 - 4e (mod 8)``, where W0 is the bank
of the frame's first word. The search begins two cycles after the request is
accepted, and the slot is found within 15 cycles of that point, so the first
read comes at most 17 cycles after acceptance. The four
quarters then start at fixed skews so that they occupy the engine's four
(parity, slot) pairs:

.. list-table::
   :header-rows: 1

   * - N
     - Skew of quarters 0 to 3 (cycles)
     - Realignment delay of quarters 0 to 3
     - Start to first pair
   * - 64
     - 0, 9, 0, 9
     - 13, 4, 13, 4
     - 20
   * - 128 to 8192
     - 16, 17, 0, 1
     - 1, 0, 17, 16
     - 24

Each quarter reads N/16 + 1 words into a two-word window, from which two
adjacent samples are picked per cycle at any start alignment. The realigned
quarters reach the window unit as eight lanes, lane ``2q+b`` holding sample
``n + b + q*N/4``, for exactly N/8 cycles. Frames of 64 points are delayed
four cycles more than their skews need, so that ``go`` leads their data by the
same 20 cycles without a later start.

Write buffer
~~~~~~~~~~~~

Writes wait in an eight-entry buffer. In every cycle each bank that is free
in the next cycle takes the oldest entry that targets it, so several entries
can retire at once. A granted entry moves into a write register beside its
bank, and the bank is written from that register one cycle later. An entry
leaves the buffer within six cycles, which an assertion checks, so every
write reaches its bank within seven cycles of its offer. The intake relies on
this bound: it sends a descriptor nine cycles after it offered the word that
holds the frame's last sample.

The grant is formed one cycle early, from the buffer's next state and the
hand two cycles ahead, and held in a register. The write registers then take
the granted entry through one select, and a bank's write data and mask pins
are driven straight from its register. Its address pin sees only the choice
between the write register and the readers' rows. The registers keep the
buffer's select off the macro pins, which missed setup with the data and
mask selected in the cycle of the write.

Stage-1 progress
~~~~~~~~~~~~~~~~

From the cycle after it accepts a request until the first quarter has been
read, the frame store reports ``rd_prog_t`` for the engine. ``pos_cnt`` is the
count of the first first-quarter sample whose word has not been read yet, and
it trails the reads by two cycles.

Capture reader
~~~~~~~~~~~~~~

The capture reader (``hth_fstore_cap``) reads IQ captures from the
partitions and sends them to the DMA as ``cap_beat_t`` beats. It has one slot
per channel, so it holds up to eight captures.

A job from the trigger is taken in any cycle except the one after a job was
taken, so ``o_cap_job_ready`` comes from a register and does not look at the
job. The channel's slot is always free then, because the trigger offers no
job for a channel whose capture is active, and an assertion checks this.
In the next cycle the job starts its slot, or it is skipped with
``cap_skipped`` when it is marked ``never_stored``, when its first sample is
more than the partition size behind ``i_wr_cnt`` in the cycle it was taken, or
when its first sample was stored before the channel's last sample drop. A
skipped job produces no beat and no hold. The reader does not see the
intake's write offset, so it keeps its own copy for every channel. The copy
restarts at 0 one cycle after the enable rises and steps with ``i_wr_cnt``,
and the offset of the capture's first sample is found from it by one
subtraction and a wrap.

A slot reads one frame store word per step, from the word that holds the
first sample to the word that holds the last. A word is read once the
channel's count shows it full, because the intake writes a word only when
it fills or ends a frame. A disabled channel's last word is read partly
full, 25 cycles after the enable falls, by which time the intake has
written it. The samples are realigned with a carry of the last three
samples of the previous word, so sample k of the capture goes to lane k mod
4, and lanes past the end are zero. A capture that starts in lane 1 to 3
takes one step more than it has beats, and its last step reads no word when
the last sample is already in the carry.

A read uses a bank that no engine owns in the cycle (bank ``h`` modulo 4
with the wheel hand h) and that has no write waiting in the write buffer or
in its write register.
Writes are granted only from the buffer, and a free bank with a waiting
write always takes one, so a capture read never meets a write or an engine
read, and it delays neither. The same rule keeps a read behind the write of
its own word. The reader makes at most one read a cycle. From the slots that
have a full word, room for its beat and a usable bank, it picks the one that
has waited longest, and among equal waits the next in turn after the last
one served. A slot steps at most every other cycle, because its next step is
decided from registered state.

Each channel has a beat FIFO of two entries, and a slot steps only while its
FIFO and the beats in flight leave room. The beats go to the DMA through an
output queue of two registers, and ``o_cap`` is the queue's head, so
``o_cap_valid`` does not depend on ``i_cap_ready``. The queue is loaded in
turn over the channels that have a beat and whose ``i_cap_ready`` was high
in the previous cycle, at most one beat a cycle, and it holds its head
unchanged until the DMA takes it. The DMA's ready is gated by the reset, so
it is registered before it picks a channel, and it reaches only the queue's
read pointer and count. A channel with a beat in the queue, or with a beat
taken in the previous cycle, is passed over, because its ready can fall when
a beat is taken and a beat loaded for it then would hold up the other
channels. A lone capture therefore gets one beat every third cycle, four
samples in three cycles, which still outruns its stream. When a capture's
payload has been loaded, the slot loads the four header beats of the
capture record (``hdr`` set, ``last`` on the fourth), built from the job and
the samples taken, and the slot is free once the last one is loaded. The
queue and the job ready are cleared at the second clock edge in reset.

A sample drop of the channel (``i_intake_evt[ch].sample_drop``) or a low
enable cuts a capture that still waits for samples at the channel's count in
that cycle. The record then has the truncated flag, and its length counts
the samples taken.

For the skip at a drop, the reader keeps the value of ``i_wr_cnt`` in the
cycle of each channel's last ``sample_drop``. A job taken in a later cycle is
skipped when its first sample count is below that value. A drop in the cycle
the job is taken, or in the cycle after, truncates the capture instead, as it
does a running one. Either way a capture never holds samples from both sides
of a drop, and an assertion checks this for every active slot. The record is
cleared one cycle after the enable rises, and also once ``i_wr_cnt`` has moved
a partition size past it. From then on a job that reaches back before the drop
is skipped anyway for being more than a partition behind, and clearing the
record keeps the distance compare from wrapping with the 32-bit count.

A capture holds samples of one zoom set. The trigger cuts its start: when
the firing frame's ``set_pre`` is below PRE, the job starts at the set's first
sample, and ``cut_off`` gives the samples left out. The end is cut in the
reader, which follows each channel's restart count on ``i_zoom_restarts``.
When the count changes, the intake has stored the set's last sample, so
``i_wr_cnt`` in that cycle is the first count of the next set, and the reader
keeps it in a table of the last four sets per channel. A job whose set has
already ended is cut to the samples before the next set's first count. A
change in the cycle the job is taken, in the staging cycle or while the slot
waits for samples cuts the capture at the count, as a drop truncates it. A
job whose set ended four or more restarts earlier finds its entry
overwritten and is skipped. A cut at either end sets the record's cut flag,
and the header carries the job's zoom set in bytes 30 and 31 and ``cut_off``
in bytes 32 to 35.

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``o_cap_hold_valid[ch]``, ``o_cap_hold_cnt[ch]``
     - From a register, from the second cycle after the job is taken until
       the cycle after the last word has been read: the count of the
       capture's first sample, then the first count of the next word to
       read. The scheduler holds the firing frame's pin until two cycles
       after the job is taken, so the two holds overlap by one cycle
   * - ``o_evt[ch].cap_skipped``
     - The job of the channel was skipped

Window unit
-----------

The coefficient store has eight single-port banks of 256 words of 64 bits,
four coefficients a word. Table t, entry i is in word ``512*t + i/4``, bank
``(i/4) mod 8``, lane ``i mod 4``. A frame uses words from ``8*WIN_BASE``
onwards: quarters 0 and 1 read ascending from N/16 words apart, quarters 2 and
3 read descending from ``N/8 - 1`` and ``N/16 - 1``.

An 8192-point frame takes an even table t at base 0, and its half-window of
4096 entries runs on into table t + 1. The tables lie one after another in
the word space, so the frame reads words ``512*t`` to ``512*t + 1023`` in the
same way as any other frame, with 512 words a quarter. The registers refuse
an odd table or a non-zero base at 8192 points, and an assertion in the
window unit checks every 8192-point frame at its ``go``.

The coefficient wheel has its own four-bit counter. Ascending streams read in
even cycles and descending streams in odd ones. Engine e owns slots ``2e``
and ``2e + 4``, so an ascending stream reads bank ``h + s`` and a descending
one bank ``s - h``. In every cycle the banks whose parity differs from
``h[0]`` are free for table writes, so a write waits at most two cycles. A
write changes only the entries that its ``entry_en`` enables, through the
bank's bit mask.
The fetched words wait in small FIFOs (ten words for quarters 0 and 2, six for
1 and 3) until their samples arrive.

.. list-table::
   :header-rows: 1

   * - ``fs_stream_t`` field
     - Meaning
   * - ``go``
     - One-cycle pulse exactly 20 cycles before the first valid pair
   * - ``req``
     - The stage-1 request, stable from ``go`` to the last pair
   * - ``valid``, ``last``
     - Pair valid, and its last pair
   * - ``samples``
     - Lane ``2q+b`` holds sample ``n + b + q*N/4``

Each engine multiplies 16 sample components by their coefficients in every
cycle. The product is formed from the two coefficient bytes in one stage. In
the next stage the two parts are summed with 2^13, the sum is shifted right
by 14 bits, and the lowest result bit is cleared when the 14 dropped bits are
all zero. This is the rounding of the 32-bit product to the 18-bit stage-1
input with ties to even. ``o_s1`` carries the eight rounded lanes as
``cplx_t`` and follows the frame store stream by three cycles. An assertion
checks that every component lies within plus or minus 131070. In reset the
unit offers no stage-1 input and takes no table write.

Verification
------------

.. list-table::
   :header-rows: 1

   * - Make target
     - Checks
   * - ``make test-fs_wheel``
     - Every start bank, alignment and wheel phase for N = 64, 128 and 256 on
       both engines at once, 8192-point frames at every start alignment on
       both engines and beside smaller frames from a partition of the whole
       store, random sizes up to 4096, writes from eight
       channels at one sample per clock for all 64 common pointer
       alignments and 200 random ones, with every pair compared with a
       reference memory
   * - ``make test-win_products``
     - Every rounded stage-1 input of 80 frames of every size against the
       window formula and a rounding written in the testbench, after one
       entry of every pair has been rewritten by a single-entry write, with
       full and single-entry table writes to unused entries running
       alongside. Coefficients that are odd multiples of 2^13 meet odd
       samples to force ties, and the test fails unless ties are rounded
       both down and up. Three resets while both engines stream and a table
       write waits, with no stage-1 input offered and no write taken in
       reset, then a table write and a stream on each engine in the first
       cycle after reset. Six 8192-point frames on both even tables, read
       across into the next table, beside frames of every size on the other
       engine and writes to the entries that no frame uses
   * - ``make test-fs_capture``, ``make test-fs_capture_s2``
     - Captures on eight channels written at one sample per clock in the
       intake's manner, with random lengths from 0 up to twice the
       partition, random first lanes, jobs never stored or no longer stored,
       a DMA ready that is low 30% of the time, eight long captures at once,
       eight captures beside writers in turn whose words fill one bank eight
       times in a row,
       truncation by sample drops and by a disable, jobs taken after their
       channel was disabled, a reset during captures and a job in the first
       cycle after reset. Every beat that meets a low ready must stay
       unchanged until it is taken, and no beat or job ready may be offered
       after the second edge in reset. Around a sample drop that the testbench forces, jobs
       whose first sample is the first one after the drop or later (taken),
       one sample before it or further back (skipped), a drop while a
       capture waits (truncated to exactly the samples before the drop), and
       a drop followed by a new enable, after which jobs below the old drop's
       count are taken. Zoom restarts while captures run, with jobs of sets
       one to four restarts old and jobs cut at their start: cuts at the
       take, in the slot while it waits and skips of sets four restarts old.
       Checked are every payload and header
       beat against the samples kept in the testbench, every skip, and the
       hold every cycle, which must be valid in the second cycle after the
       job is taken. The testbench keeps the first sample pinned for two
       cycles after the job is taken, as the scheduler does, and drops a
       sample that would overwrite a held one, so a missing hold shows as
       wrong samples
   * - ``make test-in_frames``
     - Grid, odd hops, time stamps, sequence numbers, store contents and
       descriptor timing of every frame, commits with and without a grid
       change, restarts, drops with exact counts, disable and enable, all
       against a reference model of the frame rules. Armed channels with
       random PRE, commits of PRE and ARM, a PRE above the partition's room,
       and a capture hold: every drop of the pins and of the capture hold.
       The stored count every cycle, busy while enabled, no drop report
       after busy falls, and the last samples of a disabled channel in the
       store when busy falls. A reset in mid-traffic must clear the count,
       busy, events, descriptors and writes, and the samples of the first
       cycle after its lag must be taken. The sequence number offered for a
       rearm in every cycle, and after each commit. Zoom restarts through a
       stand-in for the zoom unit that flips a channel's epoch at its next
       input sample after a request: commits that change a zoom field (a
       quarter of all commits, with a second one as soon as the first is
       taken), drops while the old grid closes, and a disable and enable in
       quick succession that meets a waiting request. The model checks the
       skipped samples, the zoom set and set count of every descriptor, and
       the restart requests and counts in every cycle
   * - ``make test-in_frames_8192``
     - The same checks for 8192-point frames at hops of N/4, N, N - 1 and an
       odd hop, commits between 8192 points and smaller frames, drops from
       the scheduler's hold, engine progress and a capture hold, armed
       frames with PRE up to above the partition's room, a disable in
       mid-frame and frames as large as their 16-granule partition

The wheel check is an exhaustive simulation of the phases, not a formal
proof. The write pointer alignments are not all covered, because there are
64 to the power of eight of them. The test runs the alignments in which all
eight channels share one bank and lane, which give the longest same-bank
bursts, and random ones. ``make test-fs_wheel`` reports the worst time from
a write's offer to its bank and the buffer fill as ``fs_wr_wait_max`` and
``fs_wb_fill_max``, and the time from acceptance to the first read as
``fs_s1_start_max``. It fails above 7 cycles of write wait and above 17
cycles to the first read.

``make test-fs_capture`` reports the longest time from a capture's next word
becoming full in the count, or from its previous read if that is later, to
its read as ``fs_cap_interval_max``. It is measured while eight captures
run, the writers are at one sample per clock and the DMA is always ready,
once with the writers picked at random and once in turn with equal
offsets, which gives the longest same-bank write bursts.
The target is ``CAP_INTERVAL`` = 32 cycles, and an assertion also checks it
in every simulation that contains the reader, counting the cycles in which a
slot has a full word and room for its beat. The figure includes the write
buffer's wait, because the reader does not read a bank with a write
waiting. The capture tests do not run engine reads, because the engine
slots own their banks whether or not an engine reads, and an assertion in
the frame store checks that a capture read never meets another access.

The capture tests cannot tell the clear of a channel's drop record at the
enable from its clear a partition later. The restarted count lies below the
recorded one, so the distance already exceeds the partition size and the
second clear acts in the next cycle. No test runs a count past 2^32, so the
wrap that the second clear guards against is not simulated.
