Heath-RTSA interface specification
==================================

Heath-RTSA takes up to eight complex sample streams on one AXI4-Stream port,
cuts each channel's stream into overlapping frames, windows and transforms
them, and writes one record per frame into a ring of slots in external memory
through a 128-bit AXI4 write master. You configure it through an APB4 slave.
Everything runs in one clock domain, with one synchronous active-low reset.
This document specifies what you see at the ports and registers. Every number
that a testbench needs is given here once.

Ports
-----

All ports are sampled on the rising edge of ``i_clk``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Clock, 80 MHz
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``i_s_tvalid``
     - in
     - 1
     - Sample stream valid
   * - ``o_s_tready``
     - out
     - 1
     - Sample stream ready
   * - ``i_s_tdata``
     - in
     - 32
     - Sample, I in bits 31:16 and Q in bits 15:0, two's complement
   * - ``i_s_tdest``
     - in
     - 3
     - Channel number
   * - ``i_s_tuser``
     - in
     - 64
     - Sample time stamp
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``i_paddr``
     - in
     - 16
     - APB4 byte address, bits 1:0 ignored
   * - ``i_pwdata``
     - in
     - 32
     - APB4 write data
   * - ``i_pstrb``
     - in
     - 4
     - APB4 write strobes
   * - ``i_pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``o_pready``
     - out
     - 1
     - APB4 ready
   * - ``o_prdata``
     - out
     - 32
     - APB4 read data
   * - ``o_pslverr``
     - out
     - 1
     - APB4 error
   * - ``o_m_awvalid``, ``i_m_awready``
     - out, in
     - 1 each
     - AXI4 write address handshake
   * - ``o_m_awid``
     - out
     - 4
     - Always 0
   * - ``o_m_awaddr``
     - out
     - 32
     - Burst byte address, a multiple of 16
   * - ``o_m_awlen``
     - out
     - 8
     - Beats minus one, at most 15
   * - ``o_m_awsize``
     - out
     - 3
     - Always 4 (16 bytes a beat)
   * - ``o_m_awburst``
     - out
     - 2
     - Always 1 (INCR)
   * - ``o_m_awlock``
     - out
     - 1
     - Always 0
   * - ``o_m_awcache``
     - out
     - 4
     - Always 4'b0011
   * - ``o_m_awprot``
     - out
     - 3
     - Always 0
   * - ``o_m_awqos``
     - out
     - 4
     - Always 0
   * - ``o_m_wvalid``, ``i_m_wready``
     - out, in
     - 1 each
     - AXI4 write data handshake
   * - ``o_m_wdata``
     - out
     - 128
     - Write data, byte k in bits 8k+7:8k
   * - ``o_m_wstrb``
     - out
     - 16
     - Always all ones
   * - ``o_m_wlast``
     - out
     - 1
     - Last beat of a burst
   * - ``i_m_bvalid``, ``o_m_bready``
     - in, out
     - 1 each
     - AXI4 write response handshake
   * - ``i_m_bid``
     - in
     - 4
     - Response ID, expected 0
   * - ``i_m_bresp``
     - in
     - 2
     - Response, OKAY (0), EXOKAY (1), SLVERR (2) or DECERR (3)
   * - ``o_irq``
     - out
     - 1
     - Interrupt, level, active high

Reset
-----

While ``i_rst_n`` is low, ``o_s_tready``, ``o_pready``, ``o_pslverr``,
``o_m_awvalid``, ``o_m_wvalid``, ``o_m_bready`` and ``o_irq`` are low, so no
port accepts or offers a transfer and no interrupt is raised. Every register
takes its reset value, every channel is disabled, every queue is empty, every
counter is zero and both engines are idle. The coefficient tables and masks
are RAMs and are not cleared, so you must load them again after a reset before
you enable a channel that uses them. Nothing in the block depends on RAM
contents from before the reset.

Each unit takes its reset from registers of its own, so the logic enters
reset one cycle after ``i_rst_n`` falls and leaves it two cycles after
``i_rst_n`` rises. Call E0 the first rising edge of ``i_clk`` that samples
``i_rst_n`` high. ``o_s_tready`` and ``o_pready`` stay low in the cycles
ending at E0 and E1 and rise after E1, so the first stream beat is taken at
E2 and an APB access that starts before E2 is held in its access phase until
then and completes normally. ``o_m_awvalid``, ``o_m_wvalid`` and
``o_m_bready`` are low until E2.

A reset in the middle of a transfer abandons it. An APB access in progress
completes nothing, a stream beat offered in reset is not taken, and AXI bursts
whose address, data or response have not completed are abandoned. Because the
block has a single reset, the memory system behind the AXI port must be reset
with it, or it must tolerate abandoned bursts.

Sample stream
-------------

``o_s_tready`` is high in every cycle out of reset, so a sample is taken in
every cycle in which ``i_s_tvalid`` is high. Samples reach the intake through
the zoom unit (see Zoom), which passes the samples of a channel with zoom off
unchanged. A sample whose channel
(``i_s_tdest``) is disabled is discarded and counted in that channel's
``DISCARDS`` counter. A sample of an enabled channel is stored in the
channel's frame store partition.

Frames
~~~~~~

A channel's samples form a stream, and frames of N samples start on a grid
every HOP samples of that stream. The first accepted sample after the channel
is enabled starts the first frame. A frame completes when its last sample has
been accepted, and it is then queued for the engines. Every frame that starts
gets the next sequence number of the channel, which starts at 0 on enable.
Dropped frames use up their numbers, so a gap in the sequence numbers of the
records shows you how many frames were lost. A frame's time stamp is the
``i_s_tuser`` value of its first sample.

N is a power of two from 64 to 8192, and HOP is any value from N/4 to N. At
most four frames of one channel are open at a time.

Frame store partitions
~~~~~~~~~~~~~~~~~~~~~~

Each channel keeps its samples in a partition of the 32,768-sample frame
store, made of ``COUNT`` granules of 512 samples starting at granule ``BASE``
(register ``FS_PART``). The partition is used as a circular buffer. A sample
stays in the partition until every frame containing it has been read by its
engine, and, for an armed channel, until the trigger no longer needs it (see
Trigger and capture). A sample that arrives when the partition holds no free
place is dropped. Every open frame of the channel is then dropped too, and the
channel's grid restarts at the next sample, whose frame carries the
discontinuity flag in its record. The sample is counted in ``SAMPLE_DROPS``
and the frames in ``FRAME_DROPS``. This happens only when the partition is
smaller than admission requires or when the channel is unreserved and the
engines are busy with reserved work.

Zoom
----

A channel in zoom mode is shifted in frequency by its own oscillator,
low-pass filtered and decimated by D = 2^k (``LOG2D`` = k, 0 to 8) before the
intake stores it. Its frames then cover 1/D of the channel's sample rate
around the tuned frequency, with bins D times narrower. The zoom fields are
shadowed (``ZOOM_CFG`` and ``ZOOM_FREQ``, see Channel registers) and take
effect through a restart of the channel (see Zoom restarts). A channel with
``ZOOM_EN`` 0, and every disabled channel, passes its samples to the intake
unchanged, bit for bit, ``ZOOM_PASS_LAT`` cycles after the port takes them,
so its records are the same as with no zoom unit.

The zoom unit takes every beat of the port and gives the intake at most one
sample a clock, so it never stalls the port and never drops a sample, for
any mix of zoomed and pass-through channels and any interleaving of
channels at one sample a clock. A zoomed channel gives the intake one sample
for every D of its input samples. The intake stores, frames and counts
these zoomed samples as it does the samples of a pass-through channel, so N,
HOP, PRE, POST, the frame store partition and the admission rules count
zoomed samples, and the reservation and PERIOD of a zoomed channel are set
for its zoomed rate.

With FREQ the signed value of ``ZOOM_FREQ``, the oscillator advances by
FREQ / 2^32 of a turn for each input sample of the channel, and the band at
+FREQ / 2^32 of the channel's sample rate moves to 0 Hz. The central 80 % of
the zoomed span (output frequencies within 0.4 of the zoomed sample rate of
0 Hz) is the usable band. Outside it the filters' transition bands apply.
``GAIN`` shifts the chain's output left by 0 to 7 bits before it is rounded
and saturated to 16 bits. Every output sample whose I or Q saturates is
counted once in ``ZOOM_SATS`` and sets the ``ZOOM_SAT`` event.

Zoom restarts
~~~~~~~~~~~~~

A commit on an enabled channel that changes ``ZOOM_EN``, ``LOG2D``, ``GAIN``
or ``FREQ`` ends the channel's grid as a change of N or HOP does (see
Commits). When the old grid's open frames have completed on samples of the old
zoom set, the intake requests a restart of the channel, and the zoom unit
restarts the channel at its next input sample with the committed zoom set: the
phase is 0, the filters hold no sample, and the channel's epoch bit flips.
Everything of the old set still in the zoom unit is discarded at the restart.
A sample drop while the old frames complete drops them and ends the set at
once, and a commit taken at a grid start with no open frame ends the set at
its own sample, which is the last sample of the old set. The intake discards
every sample of the channel from the request up to the first sample of the new
epoch, which starts the new grid. The first frame of the new set gets the next
sequence number, restarts the trace as a write of ``CTRL.RESTART`` does, and
carries the restart flag in its record. Samples discarded at a restart are not
counted. No sample of the old set follows a sample of the new set, and no
zoomed sample is computed from samples of two sets.

Enabling a channel restarts it in the same way, with the request at the
enable, so the first frame after an enable starts at the first sample of the
new epoch. An enable that finds an earlier request of the channel still
waiting for its first sample takes that request over as its own restart when
the zoom unit cannot have taken it yet: the enable was low for at least
``ZOOM_PASS_LAT`` + 4 cycles before it rose, and the waiting set has
``ZOOM_EN`` 0 or a sample of the channel's old epoch reached the intake after
those cycles. Otherwise the enable requests one more restart when the first
sample of the waiting restart arrives, because the zoom unit may already have
taken the older set, and the channel's frames start at the first sample of the
second restart. Every enable counts as a restart. A commit that changes no
zoom field keeps the zoom set and its phase. While a restart is requested and
its first new sample has not arrived, a further commit stays pending.

A zoomed sample carries the time stamp of the input sample that completed
it, and the records of a zoomed channel carry the time stamps of their
frames' first zoomed samples. The first zoomed sample of a set leaves the
chain only when every tap of every stage holds a sample of that set, which
takes the fill length of the chain (see Zoom arithmetic).

The header of every trace, raw and capture record identifies the zoom set of
its frame in bytes 30 and 31 (see Records): ``ZOOM_EN``, ``LOG2D`` and
``GAIN``, and the channel's restart count, which counts the zoom restarts of
the channel since the reset, enables included, modulo 256. Software
that keeps the FREQ of every commit it made can tell from the count which
FREQ a record used. ``ZOOM_STATUS`` shows the count of the set that the
intake is storing, and it steps when the intake requests the restart.

A capture holds samples of one zoom set only. Its range (see Trigger and
capture) is cut at the first sample of the firing frame's set, when that set
started less than PRE samples before the firing frame, and at the last
sample of the set, when a restart ends the set before the range ends. A cut
capture has the cut flag in its record, and its header gives the offset of
its first sample from the count ``s - PRE`` (see Records). A capture that
would start before the enable (``s < PRE``) is skipped as never stored and is
not cut. The capture reader knows the first counts of a channel's last four
zoom sets only, so a capture whose set ended four or more restarts before the
capture starts is skipped.

Zoom arithmetic
~~~~~~~~~~~~~~~

A zoomed sample passes the oscillator and mixer, k halfband decimators and
the output stage. Between these steps I and Q are line samples of 20 bits
each with two fraction bits, so a line value of 4 stands for one LSB of the
input. Two roundings are used. ``E(v, m)`` divides by 2^m and rounds to
nearest with ties to even: with ``q = (v + 2^(m-1)) >> m``, E is q, except
that the least significant bit of q is cleared when the low m bits of
``v + 2^(m-1)`` are all zero. ``H(v, m) = (v + 2^(m-1)) >> m`` rounds halves
upwards and is used only by the oscillator.

The oscillator gives the n-th input sample of a channel after its restart
(n = 0 for the first) the phase ``p = n * FREQ mod 2^32``, taken as an
unsigned 32-bit value. Its fields are the quadrant ``q = p[31:30]``, the
table index ``i = p[29:20]`` and the fine phase ``u = p[19:6]``. Bits 5:0 are
not used. Entry i of the quarter-wave table holds

``C[i] = floor(524284 * cos((2i+1) * pi / 4096) + 1/2)`` and
``S[i] = floor(524284 * sin((2i+1) * pi / 4096) + 1/2)``,

the cosine and sine at the centre of step i, scaled by 4 * 131071 (19-bit
unsigned values, and evaluating the formulas in double precision gives them
exactly). The first-order correction takes the offset from the centre of the
step, ``d = 2u + 1 - 16384`` (odd, -16383 to 16383), turns it into an angle
step ``t = (d * 25736) >> 12`` and forms

``s1 = H(S[i] * 2^27 + t * C[i], 29)`` and ``c1 = H(C[i] * 2^27 - t * S[i], 29)``,

which lie within 0 to 131071. The quadrant gives the 18-bit cosine and sine:

.. list-table::
   :header-rows: 1

   * - q
     - cos
     - sin
   * - 0
     - c1
     - s1
   * - 1
     - -s1
     - c1
   * - 2
     - -c1
     - -s1
   * - 3
     - s1
     - -c1

The mixer multiplies the 16-bit input (I, Q) by cos - j sin, which moves the
band at +FREQ to 0 Hz, and rounds once:

``re = E(I * cos + Q * sin, 15)`` and ``im = E(Q * cos - I * sin, 15)``.

The result is a line sample within plus or minus 262142, four times the input
times 131071/131072.

Each halfband stage filters I and Q separately with the same real
coefficients and keeps every second output. Stage j of a k-stage chain
(j = 1 for the stage next to the mixer) uses H_L when j = k, H_M when
j = k - 1 and H_S when j < k - 1, so k = 1 uses H_L alone, k = 2 uses H_M and
then H_L, and k = 0 has no stage. Call x[0], x[1], ... the samples a stage
receives after the restart (the mixer's outputs for stage 1, the outputs of
stage j - 1 for stage j). With L taps, output m of the stage is

``y[m] = E(h[0] * x[2m] + h[1] * x[2m+1] + ... + h[L-1] * x[2m+L-1], 18)``

for I and Q alike. The sum is exact and y[m] is a line sample. Output m is
due when x[2m+L-1] arrives, so a stage gives its first output on its L-th
sample and one more on every second sample after that. The coefficients have
18 fraction bits. They are symmetric (``h[n] = h[L-1-n]``), the centre tap
``h[(L-1)/2]`` is 131072 (one half), the other odd taps are 0, and the even
taps ``h[2p]`` (p from 0 up to (L-3)/4) are:

.. list-table:: Halfband coefficients h[2p]
   :header-rows: 1

   * - p
     - H_S (L = 11)
     - H_M (L = 19)
     - H_L (L = 59)
   * - 0
     - 1738
     - 173
     - 9
   * - 1
     - -13378
     - -1383
     - -32
   * - 2
     - 77176
     - 5934
     - 83
   * - 3
     -
     - -19413
     - -183
   * - 4
     -
     - 80225
     - 360
   * - 5
     -
     -
     - -650
   * - 6
     -
     -
     - 1103
   * - 7
     -
     -
     - -1780
   * - 8
     -
     -
     - 2765
   * - 9
     -
     -
     - -4184
   * - 10
     -
     -
     - 6252
   * - 11
     -
     -
     - -9411
   * - 12
     -
     -
     - 14803
   * - 13
     -
     -
     - -26644
   * - 14
     -
     -
     - 83046

The output stage shifts each line component v by GAIN and saturates it,
``out = min(max(E(v * 2^GAIN, 2), -32768), 32767)``, so GAIN = 0 gives the
input's scale. For k = 0, v is the mixer's output. An output sample whose I or
Q is clipped counts once in ``ZOOM_SATS``.

The zoomed sample m of a set (m = 0 for the first) is completed by input
sample ``F_k - 1 + m * 2^k`` of the set and carries that sample's time stamp.
F_k, the fill length, is the number of input samples up to and including the
one that completes the first zoomed sample, when every tap of every stage
holds a sample of the set. The filters are linear phase, so the zoomed sample
describes the signal ``(F_k - 1) / 2`` input samples before the sample whose
stamp it carries.

.. list-table:: Chain figures per k
   :header-rows: 1

   * - k
     - Stages
     - Fill F_k (input samples)
     - Group delay (input samples)
     - L1 gain, mixer to output
     - Largest line value
     - Ripple (dB p-p)
     - Alias rejection (dB)
   * - 0
     - none
     - 1
     - 0
     - 1
     - 262142
     - 0
     - none
   * - 1
     - H_L
     - 59
     - 29
     - 1.654366
     - 433679
     - 0.00032
     - 94.00
   * - 2
     - H_M, H_L
     - 135
     - 67
     - 1.799639
     - 471762
     - 0.00034
     - 95.37
   * - 3
     - 1 x H_S, H_M, H_L
     - 279
     - 139
     - 1.834970
     - 481024
     - 0.00036
     - 95.42
   * - 4
     - 2 x H_S, H_M, H_L
     - 567
     - 283
     - 1.843740
     - 483324
     - 0.00032
     - 95.42
   * - 5
     - 3 x H_S, H_M, H_L
     - 1143
     - 571
     - 1.845926
     - 483898
     - 0.00033
     - 95.42
   * - 6
     - 4 x H_S, H_M, H_L
     - 2295
     - 1147
     - 1.846472
     - 484042
     - 0.00034
     - 95.42
   * - 7
     - 5 x H_S, H_M, H_L
     - 4599
     - 2299
     - 1.846608
     - 484079
     - 0.00034
     - 95.42
   * - 8
     - 6 x H_S, H_M, H_L
     - 9207
     - 4603
     - 1.846642
     - 484089
     - 0.00034
     - 95.42

The fill is ``F_k = 1 + (L_1 - 1) + 2 (L_2 - 1) + ... + 2^(k-1) (L_k - 1)``
with L_j the length of stage j's filter. The ripple is taken over the usable
band and the rejection over every band that aliases into it, for the
quantized coefficients. H_L alone has a ripple of 0.0003 dB up to 0.2 of its
input rate and rejects 0.3 to 0.5 by 94.0 dB. H_M rejects 0.4 to 0.5 by
105.9 dB and H_S rejects 0.45 to 0.5 by 101.4 dB, the bands that fold into
the usable band after the stages that follow them.

No step can overflow. A stage output is bounded by the L1 gain of the stages
from the mixer up to it times 262142, plus half a step for every rounding
before it, times the L1 gain of the stages after that rounding. The largest
bound of any stage at any k is 484089, within the line's plus or minus
524287. The L1 gains of single filters are 1.2041 (H_S), 1.3173 (H_M) and
1.6544 (H_L), and every exact sum fits 39 bits for any 20-bit input.

The rounding budget of the chain, with errors in input LSBs:

.. list-table::
   :header-rows: 1

   * - Step
     - Largest error
     - Noise power per component
   * - Oscillator (amplitude 131071)
     - 0.90 LSB of cos + j sin in magnitude (-103.3 dBc)
     - Spurs below -100 dBc for every FREQ
   * - Mixer
     - 1/8
     - 1/192, of which about a 2^-k share reaches the output
   * - Each stage
     - 1/8
     - 1/192, filtered by the later stages
   * - Output (GAIN = 0)
     - 1/2
     - 1/12

The output's own rounding dominates, and the stages add less than 1 dB to it.
Against a complex128 copy of the same chain (same coefficients, exact
oscillator of amplitude 131071/131072), 40-tone multitones in the usable
band with a peak magnitude of 0.999 of full scale reach 86.6 to 88.9 dB at
the chain's output over k = 0 to 8, as the table generator measured them
(see the architecture notes on the zoom unit).

Zoom latency and bounds
~~~~~~~~~~~~~~~~~~~~~~~

A sample of a pass-through channel, and the zoomed sample of a channel with
k = 0, is offered to the intake in the cycle that begins ``ZOOM_PASS_LAT``
= 9 clock edges after the edge at which the port took it, whatever the
traffic. The samples of a chain with k of 1 or more take a latency that
depends on the other channels.

Each stage of each zoomed channel has its own delay line, which takes every
sample of the stage's input on arrival. An output of the stage is due when
its line has taken two new samples (the first on the line's L-th sample of
the set). Two datapaths compute the due outputs: the early one gives one H_S
or H_M output a clock, the final one one H_L output every second clock. In
every clock each datapath serves the due output whose deadline is earliest.
The deadline is the earlier of the clock at which its line, fed one sample a
clock from then on, would overwrite the oldest tap the output still needs,
and a latency deadline that the table below gives per stage. Ties go to the
lower stage. A served output reads its taps in the next clock at the offset
of the samples its line has taken since it became due.

.. list-table:: Delay lines
   :header-rows: 1

   * - Filter
     - Taps
     - Line length (samples)
     - Slack (samples a line may take while an output waits)
   * - H_S
     - 11
     - 16
     - 5
   * - H_M
     - 19
     - 24
     - 5
   * - H_L
     - 59
     - 76
     - 17

.. list-table:: Latency deadlines (clocks after the output became due)
   :header-rows: 1

   * - Stage j
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - Early stage (H_S or H_M)
     - 31
     - 63
     - 127
     - 255
     - 511
     - 1023
     - 2047
     -
   * - Final stage (H_L, j = k)
     - 31
     - 31
     - 31
     - 63
     - 127
     - 255
     - 511
     - 1023

A chain output enters the merge queue 3 + ``ZOOM_FINAL_LAT`` clocks after
it is served, and every earlier stage's output writes the next line 3 +
``ZOOM_EARLY_LAT`` clocks after it is served. The merge queue hands its
samples to the intake in the clocks that no fixed-latency sample takes.
Each input of a chain leaves such a clock free ``ZOOM_PASS_LAT`` clocks
later, so over any window the zoomed samples entering the queue are at most
the chain inputs of the same window divided by 2^k, plus one per channel,
plus the samples still in the chain when the window starts. With every
output served by its latency deadline, a sample of a chain with k stages
enters the queue at most Q_k clocks after the input that completed it, and
the samples still in the chain are at most the inputs of each channel in
the Q_k clocks before the window divided by 2^k. At one input a clock this
sum is at most 88, so the merge queue holds at most 96 samples, and a
sample waits for at most 95 free clocks.

Z_k, the chain's worst latency, runs from the edge that took the input
sample completing a zoomed sample (see Zoom arithmetic) to the cycle in
which that sample is offered to the intake, and it does not count the
cycles in which fixed-latency samples of other channels hold the output.
Admission counts ``ZOOM_PASS_LAT`` for every channel and
``ZOOM_CHAIN_LAT[k]`` = Z_k - ``ZOOM_PASS_LAT`` for a zoomed channel. The
table gives the bounds, and the worst figures of the unit tests
``make test-zoom_one`` (one channel at one sample a clock, each k in turn)
and ``make test-zoom_mix`` (eight channels at one sample a clock in 30
rounds of mixes and interleavings). Figures for a k that a test's drawn
mixes did not reach are left out.

.. list-table:: Chain latency per k (clocks)
   :header-rows: 1

   * - k
     - Q_k, input to merge queue
     - Z_k bound
     - ``ZOOM_CHAIN_LAT``
     - ``zoom_one`` worst
     - ``zoom_mix`` worst
   * - 0
     -
     - 9
     - 0
     - 9
     - 9
   * - 1
     - 46
     - 145
     - 136
     - 20
     - 39
   * - 2
     - 85
     - 184
     - 175
     - 29
     - 47
   * - 3
     - 156
     - 255
     - 246
     - 38
     - 58
   * - 4
     - 323
     - 422
     - 413
     - 48
     - 97
   * - 5
     - 650
     - 749
     - 740
     - 60
     - 126
   * - 6
     - 1297
     - 1396
     - 1387
     - 84
     - 306
   * - 7
     - 2584
     - 2683
     - 2674
     - 100
     - 111
   * - 8
     - 5151
     - 5250
     - 5241
     - 132
     - 376

.. list-table:: Queues, waits and line offsets
   :header-rows: 1

   * - Item
     - Size or bound
     - ``zoom_one`` worst
     - ``zoom_mix`` worst
   * - Early job pool (entries)
     - 48
     - 4
     - 15
   * - Final job pool (entries)
     - 8
     - 1
     - 4
   * - Merge queue (samples)
     - 96
     - 1
     - 2
   * - Samples taken by an H_S, H_M, H_L line while an output waits
     - 5, 5, 17
     - 1, 1, 1
     - 3, 2, 7
   * - Wait of an early output, stages 1 to 7 (clocks from due to served)
     - the latency deadlines
     - 0, 0, 1, 3, 15, 7, 23
     - 5, 19, 124, 251, 507, 765, 800
   * - Wait of a final output, k = 1 to 8
     - the latency deadlines
     - 0 at every k
     - 19, 18, 20, 50, 70, 240, 2, 59

The pool sizes, the line slack and the latency deadlines were chosen from
these tests and from the same tests at further seeds. That every output is
served by its latency deadline and before its line overwrites a tap is
asserted in every test, but it is not proved for every arrival pattern, so
the bounds of Z_k and of the merge queue rest on it.

The intake must not request a further restart of a channel before the first
sample of the previous restart's epoch has reached it, because the one epoch
bit does not tell two restarts apart while the older set's samples are still
in the zoom unit.

Numeric processing
------------------

This section defines every result bit for bit. Integer division written as
``>>`` is an arithmetic shift, which rounds towards minus infinity.

Window
~~~~~~

A window table holds 2048 unsigned 16-bit coefficients. A coefficient value c
stands for c/65536. A channel uses table ``WIN_TABLE`` from entry
``32 * WIN_BASE`` on. Sample n of an N-point frame (n from 0 to N-1) is
multiplied by

``w[n] = TABLE[WIN_TABLE][32 * WIN_BASE + min(n, N-1-n)]``

so a table holds the first half of an even-symmetric window, and you load
N/2 entries for it. Several half-windows can share a table at different
bases.

An 8192-point channel needs a half-window of 4096 entries, which spans two
tables. It must select an even table with ``WIN_BASE = 0``, and its half-window
runs from entry 0 of that table on into the next one:

``w[n] = TABLE[WIN_TABLE + m / 2048][m mod 2048]`` with ``m = min(n, N-1-n)``

so you load 2048 entries into each of the two tables. The product ``p[n] = (I[n] * w[n]) + j (Q[n] * w[n])`` is formed with
32-bit signed components and then rounded to the 18-bit stage-1 input

``x[n] = R(p[n], -2)``

that is, each component is divided by 2^14 and rounded to nearest with ties to
even (R is defined under FFT). Every component of x lies within plus or minus
131070.

FFT
~~~

The transform of x is a decimation-in-frequency FFT with ``S = ceil(log2(N) / 2)``
stages. All stages are radix-4, except that the last stage is radix-2 when
log2(N) is odd. Stage s (s = 1 .. S) works on blocks of ``Ns = N / 4^(s-1)``
consecutive positions. A radix-4 stage takes, for every block starting at
position b and every n from 0 to Ns/4-1, the inputs
``a_q = x[b + n + q*Ns/4]`` (q = 0 .. 3), forms

- ``y0 = a0 + a1 + a2 + a3``
- ``y1 = a0 - j*a1 - a2 + j*a3``
- ``y2 = a0 - a1 + a2 - a3``
- ``y3 = a0 + j*a1 - a2 - j*a3``

and writes ``x'[b + n + k*Ns/4] = R(y_k * T(n*k*(N/Ns)), sh_s)``. A radix-2
stage takes ``a0 = x[b]`` and ``a1 = x[b+1]`` for every block of two, forms
``y0 = a0 + a1`` and ``y1 = a0 - a1``, and writes ``x'[b+k] = R(y_k * T(0), sh_s)``.

The twiddle ``T(r)`` is an integer pair (Tr, Ti) of the 8192-point circle,
taken at index ``r * 8192 / N``. For index i,
``Tr = round(65536 * cos(2*pi*i/8192))`` and ``Ti = round(-65536 * sin(2*pi*i/8192))``,
rounded to nearest. Where ``Tr^2 + Ti^2 > 2^32`` after rounding, both
components are moved one step towards zero, and this repeats until the
magnitude is at most 2^32. ``T(0)`` is (65536, 0). Every component fits in 18
bits. For N up to 4096 the index is even and gives the same angle as index
i/2 of a 4096-point circle, so every twiddle of those sizes is the same pair
as in the first release of this block, and so is every result.

The product ``y * T`` is exact: ``(yr*Tr - yi*Ti) + j (yr*Ti + yi*Tr)``. The one
rounding of a stage, ``R(v, sh)``, divides each component by ``2^(16+sh)`` and
rounds to nearest with ties to even. With ``q = (v + 2^(15+sh)) >> (16 + sh)``,
R is q, except that when the low ``16 + sh`` bits of ``v + 2^(15+sh)`` are all
zero (a tie) the least significant bit of q is cleared. Ties to even keep the
rounding free of bias. Rounding halves upwards would add a constant error that
the later stages gather into a few bins, which costs about 3 dB of SQNR on the
multitone of the verification plan.

Block floating point
~~~~~~~~~~~~~~~~~~~~

The stage shift sh_s is decided as follows.

- Stage 1 uses ``sh_1 = 3``.
- After each stage s < S, the block takes ``B_s``, the maximum over all the
  stage's outputs of ``m(I, Q) = max(|I|, |Q|) + ((7 * min(|I|, |Q|) + 15) >> 4)``.
- Stage s+1 uses the smallest ``sh >= 0`` with ``G * B_s <= 131071 * 2^sh``,
  where G is 4 when stage s+1 is radix-4 and 2 when it is radix-2.

m(I, Q) is never below the magnitude of (I, Q), every twiddle has magnitude
at most 1, and a stage multiplies the largest input magnitude by at most G.
So every exact stage output component lies within plus or minus 131071, and
the rounded one too. Every stage output therefore fits in 18 bits and the
arithmetic never saturates. For stage 1 the rule gives 3 for the largest
possible input x, which is why sh_1 is fixed.

The block exponent of a frame is ``E = sh_1 + ... + sh_S - 2``. It is always
at least 1. The output is in natural bin order: bin k is ``X[k]`` with
``X[k] * 2^E`` approximating the sum over n of ``p[n] / 65536 * exp(-2*pi*j*n*k/N)``.
The block takes the mixed-radix digit reversal into account when it stores
the last stage, so bin k is the value that the last stage computes for
frequency k.

Power and log
~~~~~~~~~~~~~

For bin k with 18-bit components (I, Q), ``p = I^2 + Q^2``. If p is 0, the log
value is L = 0. Otherwise, with ``e = floor(log2(p))`` and the ten bits below
the leading one, ``f = floor(p * 2^10 / 2^e) - 1024``,

``L = (((e + 2*E) * 49321 + 128) >> 8) + LOGT[f]``

where ``LOGT[f] = round(640 * log10(1 + f/1024))``. L is the power of the
frame's true spectrum in units of 1/64 dB, relative to a power of 1. It is an
unsigned 16-bit value.

Decimation
~~~~~~~~~~

A trace has P = 2^LOG2P points, with 8 <= P <= N and P <= 4096, so an
8192-point trace decimates by at least 2. Point j takes the bins
``j*D`` to ``j*D + D - 1`` with ``D = N/P``. The detector gives:

- peak (0): the largest L of the D bins,
- sample (1): the L of bin ``j*D``,
- average (2): ``(sum of the D values of L) >> log2(D)``.

The result v is the point's live value, which the mask trigger compares.

Trace modes
~~~~~~~~~~~

Each trace point keeps a 24-bit state s, and the record carries ``s >> 8``.
A trace restarts on the first frame after the channel is enabled, after a
commit that changes N, P, the detector or the trace mode, after a commit that
changes AVG_SHIFT in block averaging, and after a write of ``CTRL.RESTART``.
The restart is taken by the first trace frame after the event that reaches the
detectors. Raw frames leave a restart pending for the next trace frame, and so
do frames that are dropped. On the first frame of a restart every mode other
than block averaging sets ``s = v << 8``. After that:

.. list-table::
   :header-rows: 1

   * - Mode
     - TRACE_MODE
     - Update and output
   * - Clear-write
     - 0
     - ``s = v << 8``
   * - Exponential average
     - 1
     - ``s = s + (((v << 8) - s) >> AVG_SHIFT)`` with a signed difference
   * - Block average
     - 2
     - Frames are counted in blocks of 2^AVG_SHIFT from the restart. Only
       frames that reach the detectors are counted. The first
       frame of a block sets ``s = v``, the others add v. Only the last frame of
       a block produces a record, whose points are ``s >> AVG_SHIFT``.
       AVG_SHIFT is at most 8
   * - Max hold
     - 3
     - ``s = max(s, v << 8)``
   * - Min hold
     - 4
     - ``s = min(s, v << 8)``

Trigger and capture
-------------------

A channel whose committed ``TRIG_CFG.ARM`` is 1 compares the live value v of
every point of every frame with its mask ``MASK[TR_BASE + j]``. A point is
above the mask when ``v > MASK``. A frame with at least one point above its
mask has the mask-hit flag in its record. The first such frame after the
trigger was armed fires the trigger. The channel's ``TRIGGER`` event is set,
``STATUS.FIRED`` is set, ``TRIGGERS`` counts, the record gets the fired flag,
and a capture starts. While ``STATUS.FIRED`` is set the trigger does not fire
again. It is cleared, and the trigger armed again, by any commit (at the
frame start where the commit takes effect) and by enabling the channel. That
frame start, or the enable, is the channel's re-arm point. A commit on a
disabled channel, and a pending commit applied at the disable, take effect
at once, and their re-arm point comes after every frame the channel has
started. A frame can fire only if the
trigger was armed and not fired at the frame's own start and still is at its
decision, with no re-arm point between the two. So a frame that started
before a re-arm point never fires after it, whatever the order of its
decision and the commit, and only frames that start at or after the re-arm
point can trigger. Arming needs trace output, so a commit or an enable
with both ``ARM`` and ``RAW`` set is refused with ``CFG_ERR``.

A capture takes the channel's stored samples by their count since the
enable. With s the count of the firing frame's first sample, it takes the
``PRE + POST`` samples from count ``s - PRE`` on, so it ends POST samples
after the firing frame's first sample. The firing frame's own configuration
gives N, HOP, PRE and POST, also when a commit lands on that frame. The
capture is written as one capture record at ``CAP_BASE`` (see Records), and
its ``CAP_DONE`` event and the ``CAPTURES`` counter follow the record's last
write response. ``STATUS.CAPTURE_ACTIVE`` is set from the firing until then.
The capture window holds one capture, and software reads it after
``CAP_DONE``. A capture with PRE and POST both 0 writes the header alone. The window must hold ``64 + 16 * ceil((PRE + POST) / 4)`` bytes,
which the enable and every commit of an armed channel check (``CFG_ERR``).

A capture is skipped, with ``CAP_SKIPPED`` and the ``CAP_SKIPS`` counter and
no record, when its first sample was never stored (``s < PRE``) or is no
longer stored when the capture starts, when its zoom set ended four or more
restarts before the capture starts (see Zoom restarts), and when the trigger
fires while the channel's previous capture is still active. The samples stored
before a sample drop of the channel count as no longer stored for every
capture that starts after the drop, so a capture never joins samples from both
sides of a drop. A capture that has started ends early, at the last sample
stored before the event, with the truncated flag in its record, when its
channel drops a sample for lack of space and when the channel is disabled. The
payload then holds only the samples taken.

Capture reading
~~~~~~~~~~~~~~~

Several channels can capture at once. The capture reader serves the active
captures in turn, one frame store word (four samples) each, and it passes
over a capture whose next word is not yet complete. So a capture that waits
for post-trigger samples never holds another channel's capture. A capture
whose next word is complete is served within ``CAP_INTERVAL`` = 32 cycles.
The reader can take a word in every cycle, four times the largest aggregate
sample rate, so the interval bounds the wait of one word and the captures
keep pace with their streams.

Every sample that a capture may still need is pinned in the partition, so
the intake overwrites it only by dropping a sample. An armed channel pins
each frame's samples from PRE before the frame's first sample (but not
before the first sample stored after the enable) until the frame's mask
decision. At a firing the pin passes to the capture, whose
samples stay pinned until the reader has taken them. The mask decision of a
frame follows its last unloaded row by at most ``TRIG_LAT`` = 64 cycles.

Persistence histograms
----------------------

A channel can count, frame after frame, how often each of its trace points
falls in each band of level. The counts form a two-dimensional histogram of
``W x R`` cells of 16 bits, W columns (the channel's P trace points, so W =
P) and R rows (level bands). Software turns successive histograms into a
persistence display; the block only counts, and it never decays or colors
them. With ``HIST_CFG.HIST_EN`` 0 on every channel nothing in this section
happens and every other part of this specification is unchanged.

Geometry
~~~~~~~~

The histogram fields are shadowed (``HIST_CFG`` and ``HIST_PERIOD``) and
are committed with the rest of the shadow set. A histogram has ``R =
2^LOG2R`` rows with LOG2R 4 to 8, a row height of ``2^STEP`` units of 1/64 dB
with STEP 0 to 15, the level FLOOR of row 0's lower edge (an unsigned 16-bit
level like L, see Power and log) and a period of PERIOD frames, 1 to
65,535. A set with ``HIST_EN`` 1 needs RAW 0 and LOG2P at most 10 (W at most
1,024).

Each channel with a histogram has a static partition ``HIST_PART`` of the
65,536-cell histogram store: ``COUNT`` granules of 2,048 cells from granule
``BASE``. The partition holds two pages, its first and its second half, of
``1024 * COUNT`` cells each, and a histogram needs ``W * R <= 1024 * COUNT``.
Records go to the channel's histogram ring (``HIST_RING_BASE``,
``HIST_RING_CFG``, ``HIST_PROD_IDX``, ``HIST_CONS_IDX``), which follows the rules
of Rings with its own indices, counters and events.

Counting
~~~~~~~~

Every frame of a histogram channel that reaches the detectors is given a
page, in sequence order. A frame given to a page either counts or is
skipped. A frame that counts adds one to exactly one cell of every column j
of its page, in row

``row = min(R - 1, max(0, (v_j - FLOOR) >> STEP))``

where ``v_j`` is the live value of trace point j (see Decimation) and the
difference is signed, so a level below FLOOR counts in row 0 and a level at
or above ``FLOOR + R * 2^STEP`` in row R - 1. A frame is skipped, and counted
in ``HIST_SKIPS`` with the ``HIST_SKIP`` event and in the skipped field of
its page's record, when the unit has no room for its points when they
arrive, when its pages are being cleared, and when its page already holds
65,535 counted frames. The detectors never wait for the histogram. In
every admitted mix no frame is skipped for lack of room (see Histogram
throughput). Frames dropped before they reach an engine (``FRAME_DROPS``) are
given no page and are counted nowhere here, so the sequence numbers of a
channel's histogram records leave a gap exactly where frames were dropped.

Pages and periods
~~~~~~~~~~~~~~~~~

One page, the active page, takes the frames. Once it has been given PERIOD
frames, the next frame is given to the other page if that page has been
read out and cleared, and the active page is then closed. Otherwise the
frame joins the active page, and so on for every later frame until the other
page is free, so no frame is lost and a period can hold more than PERIOD
frames. PERIOD is read at each of these decisions, so a commit that changes
only PERIOD applies from the next one.

A closed page is read out after every frame given to it has finished its
update. The readout sweeps it in display order, row R - 1 first and columns
ascending in each row, eight cells to a 16-byte beat, and writes every cell
back as zero behind the read, so a page that has been read out is clear.
The sweep moves at least two cells a clock while the AXI port takes its
beats. A swept page and the active page are never the same page, so a sweep
and a point update never meet on one page.

Histogram records
~~~~~~~~~~~~~~~~~

A page's readout is one record in the channel's histogram ring, a 64-byte
header and ``2 * W * R`` bytes of cells. The cell of row r and column j is
the 16-bit value at byte ``64 + 2 * ((R - 1 - r) * W + j)``. The largest page,
32,768 cells, is a record of 4,100 beats. The slot must hold the record,
``2^SLOT_LOG2 >= 64 + 2 * W * R``, which the enable and every commit of a set
with ``HIST_EN`` 1 on an enabled channel check (``CFG_ERR``).

.. list-table:: Histogram record header
   :header-rows: 1

   * - Byte
     - Size
     - Field
   * - 0
     - 1
     - Kind: 4 histogram
   * - 1
     - 1
     - Channel
   * - 2
     - 1
     - log2(N) of the last frame given to the page
   * - 3
     - 1
     - log2(W)
   * - 4
     - 4
     - Sequence number of the first frame given to the page
   * - 8
     - 8
     - Time stamp of that frame
   * - 16
     - 1
     - STEP
   * - 17
     - 1
     - log2(R)
   * - 18
     - 2
     - Flags: bit 5 ended early, bit 6 final, other bits 0
   * - 20
     - 4
     - Payload length in bytes, ``2 * W * R``
   * - 24
     - 4
     - Sequence number of the last frame given to the page
   * - 28
     - 4
     - Frames counted
   * - 32
     - 8
     - Time stamp of the last frame given to the page
   * - 40
     - 4
     - Frames skipped (given to the page and not counted)
   * - 44
     - 2
     - FLOOR
   * - 46
     - 2
     - W
   * - 48
     - 2
     - R
   * - 50
     - 2
     - PERIOD in force when the page was closed
   * - 52
     - 1
     - Page, 0 for the first half of the partition and 1 for the second
   * - 53
     - 11
     - 0

The frames given to one page have consecutive sequence numbers apart from
frames dropped before an engine, and the first frame of a channel's next
record follows the last frame of its previous one in the same way. The
counted and skipped fields add up to the frames given. A record is flagged
ended early when a geometry change closed its page before it held PERIOD
frames, and final when a disable, or a commit that turns the histogram off,
closed it.

A record that starts when the histogram ring has no free slot is dropped
whole and counted in ``HIST_DROPS`` with the ``HIST_DROP`` event, and its page
is still read out and cleared. A record's last write response advances
``HIST_PROD_IDX``, counts in ``HIST_RECORDS`` and sets ``HIST_DONE``. A write
response of SLVERR or DECERR counts in ``AXI_ERRORS`` and raises ``AXI_ERR`` as
for other records, and the record still completes.

The histogram records share the AXI port with the other records and the
captures, burst by burst, under the burst, 4 KB and response rules of AXI4
writes. The port takes the bursts of the two record queues and of the
captures in turn. A histogram burst is granted when none of those has a
burst ready, and also once 16 bursts of the others have been granted while
it had one ready, so histogram records take at most one grant in 17 while
the others keep the port busy, and a readout ends within a bound even then.
The unit holds at most one histogram burst ready at a time.

Mode changes
~~~~~~~~~~~~

- Enabling a channel whose committed set has ``HIST_EN`` 1, and a commit
  that turns ``HIST_EN`` on for an enabled channel, clear both pages in
  full and read nothing out. The unit clears one partition at a time, four
  cells a clock, and takes waiting clearings in turn, so a clearing ends
  within ``512 * COUNT + 2`` cycles of its enable or commit when no other
  clearing runs or waits, and within 16,400 cycles in every case. Frames that
  arrive during the clearing are given to the first page and skipped. No record ever shows cells from
  before a reset or from an earlier owner of the granules.
- A commit that changes LOG2R, STEP, FLOOR or LOG2P of a histogram that is
  counting closes the active page at the commit's frame boundary: the
  frames of the old set stay on that page, and the first frame of the new
  set finds both pages being cleared. The closed page is read out as a
  record flagged ended early unless it already held PERIOD frames, and
  then both pages are clear before a frame of the new set counts. Frames of
  the new set that arrive before that are skipped.
- A geometry change that reaches the unit while its pages are being
  cleared, or before any frame has been given to the active page, closes no
  page.
- A commit that changes only PERIOD, or no histogram field, changes
  nothing in the histogram.
- While a geometry change of a channel waits for the first frame of its
  set to reach the unit, a second commit that changes ``HIST_EN``, LOG2R,
  STEP or FLOOR stays pending (``CTRL.COMMIT`` and ``STATUS.COMMIT_PENDING`` read 1) and is
  taken at a later frame start. A commit that turns ``HIST_EN`` on while the
  channel's own ``STATUS.HIST_BUSY`` is set stays pending in the same way
  until the bit clears.
- Disabling a channel, and a commit that turns ``HIST_EN`` off, close the
  active page once the channel's frames before it have all reached the
  detectors (for a disable, when draining ends, and for a commit with no
  frame of the new set, once the channel has had no frame in the block for
  three cycles), and it is read out as a
  record flagged final, also when it holds no frame. An open frame counts as
  a frame in the block. Draining ends as
  described in Disabling a channel and does not wait for this record.
  ``STATUS.HIST_BUSY`` is set from the disable or commit until that
  record's last write response or its drop, and then clears with the
  ``HIST_FREE`` event. While it is set, the channel's histogram partition
  and ring stay held: an enable of the channel, static writes to its
  histogram fields and any enable or commit whose histogram partition would
  overlap it are refused with ``PSLVERR`` and ``CFG_ERR``. A final record of a
  page that was given no frame has the sequence numbers, time stamps and
  log2(N) 0, and W 0 with no payload when the channel has given no frame
  since it was enabled. A histogram change that no frame has reached when
  the channel is disabled does not change the final record, except that a
  change turning ``HIST_EN`` on makes a final record of no frame.
- A reset clears no page and ends every readout. After a reset the first
  enable with a histogram clears the pages as above.

Histogram throughput
~~~~~~~~~~~~~~~~~~~~

A frame's points reach the unit at up to eight a clock. The unit updates at
least two points a clock for each detector pipeline for traces of 16 or more
points, and an 8-point trace within 32 clocks. Consecutive frames
of one channel, which alternate between the pipelines, update at the same
time, so one channel can take up to four points a clock. A frame of P
points that arrives when the unit's buffer for its pipeline has fewer than
P free places is skipped whole. Each pipeline's buffer holds 2,048 points
(two frames of 1,024). In an admitted mix a pipeline's frames come at most
once every c cycles with c at least ``S * (N/8 + 16) + 32``, and P is at most
N and at most 1,024, so a pipeline brings less than 1.4 points a clock and
its buffer drains faster than it fills.

Histogram share in admission
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

While some counted channel has ``HIST_EN`` 1 in its committed or pending set,
or in the set that a request would make, or some channel has
``STATUS.HIST_BUSY`` set, the histogram share is on, and
admission counts the histogram bursts in the port-sharing terms. The raw
unloads then take the figures for the share on (see Unload), and the latency
bound adds the term H (see Admission). While it is off, admission is exactly
as without histograms. An enable, and a commit that turns ``HIST_EN`` on on an enabled
channel, run the admission check and are refused with ``PSLVERR`` and
``ADM_REFUSED`` if the share would break another channel's bound.

Reservations and admission
--------------------------

A channel reserves ``RESERVE`` frames in every 65,536-cycle window and
declares its frame period ``PERIOD`` in cycles. Every channel with a
reservation of at least one frame is a reserved channel.

Scheduling
~~~~~~~~~~

A ready frame is a frame in its channel's ready queue. Only the oldest ready
frame of a channel, its head, can be dispatched, so frames of one channel go
to the engines in order. One free-running counter divides time into windows
of 65,536 cycles. At the start of every window each enabled channel's credit
is set to its ``RESERVE``, and unused credit is not carried over. A channel
also gets credit when its enable takes effect and when its ``RESERVE`` is
raised while it is enabled. The credit is then ``RESERVE`` less the frames
that the channel has already taken from credit in the current window (0 if
that is more), and it is in force two cycles after the enable or the write
reaches the scheduler. A lowered ``RESERVE`` lowers the credit in the same
way. The guarantee of a reserved channel therefore starts at its enable.

One case waits for the next window. When, earlier in the same window, a
channel that had taken frames from credit was disabled, or a ``RESERVE`` was
lowered below the frames that its channel had already taken, an enable or a
raised ``RESERVE`` gets its credit only at the next window start. Otherwise
every frame taken from credit in a window belongs to a channel that is still
counted by admission, and no channel has taken more than the ``RESERVE`` in
force, so the reserved frames of the window are within the ``R_j`` that
admission summed in ``A`` when it admitted the enable or the write. The
excepted case would add frames that admission no longer counts.

The head of a channel with credit is in the reserved class. Its deadline is
``d = max(r, d') + PERIOD``, where r is the cycle in which the frame entered
the ready queue and d' is the deadline of the channel's previous reserved
frame (r when there is none since the enable). For frames that arrive no
faster than ``PERIOD`` this is the ready time plus ``PERIOD``. Deadlines are
compared in wrapped 24-bit time. When an engine takes a frame, the reserved
class is served first, earliest deadline first, with ties going to the lower
channel number, and the frame takes one credit.

Every other head (unreserved channels and reserved channels out of credit)
is served by deficit round robin. Each channel has a signed deficit in engine
cycles, and a channel is backlogged in the round robin while its queue holds
frames and it has no credit. A backlogged channel is held while its head is
not eligible (see the engine rules below), because the head waits for the
channel's previous frame, for room in its armed list or is under offer.

Among the eligible heads outside the reserved class, the round robin takes
the next one after the last channel served whose deficit is at least 0. When
there is none but a held channel has a deficit of 0 or more, the round robin
takes the next eligible head after the last channel served whose deficit is
at least ``-QUANTUM``, so no engine waits for the held channel while the
others are within one quantum of debt. The held channel keeps its deficit
and is served in its turn once its head is eligible.

Quanta are added when a head is eligible and neither rule can serve any
eligible head. Every backlogged channel, eligible or held, then gets
``2^k * QUANTUM`` added, where k is the smallest value from 0 to 17 that
brings at least one eligible head's deficit to 0 or above. An addition raises
no deficit above ``QUANTUM + c``, where c is the charged cost of the
channel's last frame served by the round robin (0 before the first), and
lowers none. Adding 2^k quanta at once stands for rounds in which no eligible
head could have been served. A ``QUANTUM`` of 0 counts as 1.

The channel served is charged the frame's charged cost c (see Admission)
when the engine takes the frame. The last term of c is the stage-2 wait that
the frame's unload can cause the next frame on its engine, so the wait of a
frame that takes an engine during an unload is paid by the frame before it
and is not charged to it again. Charging it to both would make a channel's
share depend on which channels happen to follow large unloads. The wait
counts in the bounds below through g. When a channel has no head outside the
reserved class, a positive deficit is set to 0 and a negative one is kept,
so a channel whose queue empties between frames does not lose its debt. A
disabled channel's deficit is 0.

With ``Q_j`` the ``QUANTUM`` of channel j and ``c_j`` the largest charged cost
of its frames, the deficit of channel j stays within ``-(Q_j + c_j)`` and
``Q_j + c_j`` for any run length, because a frame is charged only to a
deficit of at least ``-Q_j`` and an addition stops at ``Q_j + c_j``. The
largest charged cost of any frame is 20,233 cycles (raw bins of 8192 points
beside 64-point frames with the histogram share on), so no deficit leaves
plus or minus 85,768. When ``QUANTUM`` is lowered, a larger deficit is cut at
once to the new ``QUANTUM`` plus 20,233 and comes within the bound as the
channel is served.
The deficit saturates at plus and minus 2^17 as a safeguard, which these
bounds never reach.

An eligible head's debt is at most ``Q_j + c_j``, so an addition never
stops at the limit for a channel that is eligible when it is made. Take an
interval in which a set of channels stays backlogged and every addition
reaches each of them in full, as it does for every channel that is eligible
at the addition. Each channel j of the set then receives ``n * Q_j``, where n
is the sum of 2^k over the additions of the interval, and the engine cycles
charged to it differ from ``n * Q_j`` by at most ``2 * (Q_j + c_j)``. Their
shares follow the ratio of the quanta, for any quanta of at least 1. A channel
that is held too often to use its share stops at ``Q_j + c_j``, is served
whenever its head is eligible and takes what it can use, while the others
still receive every addition and divide the rest in the ratio of their quanta.
Small frames, whose wait for their own previous frame (``W`` under Admission,
88 cycles at 64 points) is longer than their time on an engine, and an armed
list that stays full hold a channel in this way.

Two engine rules limit dispatch:

- A channel's frame is dispatched only at a time at which it cannot finish
  its last stage before the unload of the channel's previous frame ends, so
  results of one channel never wait for each other in the detectors. When
  the detector stalls that unload, the frame can finish early by at most the
  number of cycles for which the unload was stalled.
- A reserved head takes a free engine at once, also while that engine still
  unloads its previous frame, in which case its stage 2 waits for the end of
  the unload. A head outside the reserved class takes such an engine when no
  reserved head is eligible, and its stage 2 waits in the same way. When
  both engines are free for such a head, it takes the one with less of its
  unload left.

Apart from these rules, no engine is left idle while a head is waiting. A
head is eligible when its channel is enabled, it passes the first engine
rule and, for an armed frame, the channel has fewer than four dispatched
frames without a mask decision.

A backlogged unreserved channel u (``RESERVE`` 0, not armed) waits from its
frame becoming the head of its queue to its dispatch at most

``V_u = W_u + max(0, U_max - N_u/8) + ceil((2 * G + 2 * A + sum over j != u of S_j) / (2 - A / 65536))``

cycles, with ``S_j = (n_u + 2) * Q_j + c_j + g_j`` and ``n_u = floor(2 * c_u /
Q_u) + 2``, the terms of the Admission formulas for the counted channels and
``G`` the largest g_j. n_u bounds the quanta added before u's deficit comes
back to 0 from a debt of at most ``Q_u + c_u``, and S_j the engine cycles for
which channel j is served meanwhile: its deficit of at most ``Q_j + c_j`` at
the start, its debt of at most ``Q_j`` before its last frame, the n_u
additions and that frame. The sums run over the channels that can have heads
outside the reserved class: every unreserved channel, and a reserved channel
only if its frames arrive faster than its ``PERIOD`` or it was enabled in a
window in which its credit waits for the next window start. A reserved
channel whose frames arrive no faster than ``PERIOD`` always has credit for
its head (see the rate rule under Admission), so it takes part only through
A. The sums leave u out. The bound holds while the mix and every ``QUANTUM``
stay unchanged, from u's first frame served by the round robin in that mix
or its enable on, because a debt from frames of another size can be larger.
It grows without limit as A approaches two engines' worth of cycles, because
the round robin gets only what the reserved class leaves. The round robin's
order does not change the service bound B_i, because no head outside the
reserved class is picked while a reserved head is eligible.

Admission
~~~~~~~~~

Admission counts the enabled and the draining channels. For such a channel
j, with ``N_j``, ``S_j`` stages, ``U_j`` unload cycles (see Unload), ``R_j =
RESERVE``, ``P_j = PERIOD`` and ``N_min`` the smallest N of all counted
channels, the charged cost of a frame is

``c_j = S_j * (N_j/8 + 16) + 32 + max(0, U_j - N_min/8)``

in engine cycles. The last term is the stage-2 wait that the frame's unload
can cause the next frame on its engine. The ``COST`` registers show c for
``N_min = N``. A record has ``b_j`` beats of 16 bytes, ``4 + P/8`` for a trace
and ``4 + N/2`` for raw bins. ``ADM_USED`` and ``ADM_BEATS`` show the sums for
the committed sets in force, so a running commit counts from the frame start
that takes it. With the sums over the reserved channels

- ``A = sum R_j * c_j``, the reserved engine cycles, shown in ``ADM_USED``,
- ``Q = sum R_j * b_j``, the reserved output beats, shown in ``ADM_BEATS``,
- ``C = sum c_j``,

the largest unload ``U_max`` of the counted channels, the cost with unload
wait ``g_j = c_j + max(0, U_max - N_j/8)`` of every counted channel, the
largest ``k_i`` of the g_j of the counted channels other than i (0 when there
is none) and the largest record ``b_max`` of all counted channels, the
service bound of a reserved channel i, the longest time from its frame
becoming the head of its queue to its dispatch, is

``B_i = W_i + k_i + (C - c_i) + ceil(P_i * (A - R_i * c_i) / 65536)``

where ``W_i = c_i + U_i - S_i * N_i / 8`` is the wait for the channel's own
previous frame. The blocking term k_i is the longest that one engine can stay
busy with a frame that took it before i's head became eligible, including
the stage-2 wait of a frame that took the engine during an unload. Its
frame-to-record latency bound is

``L_i = B_i + c_i + U_i + 64 + 3 * (b_max + b_i) + H_i + Z_i``

for a memory that takes every beat and response at once. The stall cycles of
the memory add to it. ``H_i = 16 * ceil(3 * (b_max + b_i) / 256)`` while the
histogram share is on and 0 while it is off. The term before it counts the
drain of the records ahead of i's record and of its own, ``3 * (b_max +
b_i)`` cycles with the other sources sending bursts of 16 beats. In that
time the sources take at most ``3 * (b_max + b_i) / 16`` grants, and a
histogram burst of 16 cycles comes at most once in every 16 of them. For two
small records (``b_max + b_i`` up to 85 beats) H is 16 cycles.

``Z_i`` is the time that the channel's samples spend in the zoom unit (see
Zoom). It is ``ZOOM_PASS_LAT`` for a channel with ``ZOOM_EN`` 0 and
``ZOOM_PASS_LAT + ZOOM_CHAIN_LAT[k_i]`` for a channel with ``ZOOM_EN`` 1 and
``LOG2D`` k_i. A channel whose commit is pending, or that is counted with an
old set (see Sets in flight), takes the larger Z of its sets. Because every
counted channel has ``ZOOM_PASS_LAT`` (9 cycles) in its bound, the figures
that the latency rule sets are higher than without the zoom unit: the smallest PERIOD of a raw
8192-point channel alone grows from 26,428 to 26,433 cycles (see
8192-point channels), and the bound L of every channel with zoom off grows
by 9 cycles. Figures that the engine limit, the rate rule or the partition rule
set, such as the tables One raw channel alone and One 8192-point trace
channel alone, do not move.

Admission refuses a state unless:

- ``A <= 117964`` (``ADM_LIMIT``, 90% of two engines) and ``Q <= 58982`` (90% of
  the AXI port). With the charged costs of this block the beats limit is
  never reached before the engine limit (raw 8192-point frames have the
  most beats per engine cycle, 4,100 for 12,984), so it refuses nothing on its
  own,
- every reserved channel has ``PERIOD >= 1`` and ``(R_i - 1) * P_i >= 65536 + B_i``.
  Credit is taken at dispatch, so the frames dispatched in one window can
  have arrived over ``65536 + B_i`` cycles, and the reservation must cover
  them all,
- every reserved channel has ``L_i <= 2 * P_i + 4000`` and ``B_i <= 63 * P_i``
  (its frames within ``B_i`` fit its ready queue),
- every reserved channel's partition holds ``512 * COUNT * P_i >=
  (N_i + a_i * PRE_i) * P_i + HOP_i * T_i``, where a_i is 1 when the channel is
  armed and 0 otherwise and ``T_i = B_i + N_i/8 + 32 + a_i * (c_i + U_i + TRIG_LAT +
  CAP_INTERVAL)``. ``HOP_i / P_i`` is the channel's sample rate.

The check compares cross-multiplied terms, so it needs no division. It runs
when you write ``RESERVE``, ``PERIOD`` or ``QUANTUM`` of an enabled channel,
when you enable a channel, and when you commit a change of N, HOP, RAW, P,
arming, PRE, ``ZOOM_EN`` or ``LOG2D`` on an enabled channel, in each case on the state that the
request would make, with every other channel's pending set where it has one.
A refused request gets ``PSLVERR`` and ``ADM_REFUSED`` on that channel, and the
old state stays in force. Reservation writes to a disabled channel are
stored unchecked, because the enable checks them. Reservation writes and
commits to a draining channel are refused with ``PSLVERR`` and ``CFG_ERR``,
because its reservation still counts. A ``CTRL`` write that clears ``ENABLE``
and sets ``COMMIT`` disables the channel and refuses the commit in this way.
The access that runs the check completes within 160 cycles.

Unload
^^^^^^

The unload U of a frame is the time from the engine offering its first row
to its last row being taken, for a memory that takes every beat at once. A
trace frame has ``U = N/8`` for every N, with the histogram share off and
on. A raw frame has the U of the tables below, where ``N_min`` is the
smallest N of the counted channels, as in the charged cost. ``N_min`` is
never larger than the frame's own N.

.. list-table:: Raw unload U in engine cycles, histogram share off
   :header-rows: 1

   * - N_min
     - N = 64
     - N = 128
     - N = 256
     - N = 512
     - N = 1,024
     - N = 2,048
     - N = 4,096
     - N = 8,192
   * - 64
     - 343
     - 457
     - 717
     - 1,165
     - 2,142
     - 3,831
     - 7,482
     - 10,302
   * - 128
     - 
     - 327
     - 528
     - 859
     - 1,601
     - 2,820
     - 5,531
     - 8,350
   * - 256
     - 
     - 
     - 479
     - 772
     - 1,438
     - 2,505
     - 4,912
     - 7,732
   * - 512
     - 
     - 
     - 
     - 646
     - 1,254
     - 2,206
     - 4,381
     - 7,201
   * - 1,024
     - 
     - 
     - 
     - 
     - 1,154
     - 2,011
     - 3,998
     - 6,818
   * - 2,048
     - 
     - 
     - 
     - 
     - 
     - 1,968
     - 3,911
     - 6,731
   * - 4,096
     - 
     - 
     - 
     - 
     - 
     - 
     - 3,888
     - 6,708
   * - 8,192
     - 
     - 
     - 
     - 
     - 
     - 
     - 
     - 6,696

.. list-table:: Raw unload U in engine cycles, histogram share on
   :header-rows: 1

   * - N_min
     - N = 64
     - N = 128
     - N = 256
     - N = 512
     - N = 1,024
     - N = 2,048
     - N = 4,096
     - N = 8,192
   * - 64
     - 688
     - 832
     - 1,152
     - 1,719
     - 2,933
     - 5,098
     - 9,700
     - 12,929
   * - 128
     - 
     - 415
     - 645
     - 1,032
     - 1,887
     - 3,333
     - 6,496
     - 9,725
   * - 256
     - 
     - 
     - 578
     - 914
     - 1,665
     - 2,904
     - 5,653
     - 8,882
   * - 512
     - 
     - 
     - 
     - 774
     - 1,448
     - 2,532
     - 4,972
     - 8,201
   * - 1,024
     - 
     - 
     - 
     - 
     - 1,290
     - 2,262
     - 4,477
     - 7,706
   * - 2,048
     - 
     - 
     - 
     - 
     - 
     - 2,196
     - 4,346
     - 7,575
   * - 4,096
     - 
     - 
     - 
     - 
     - 
     - 
     - 4,320
     - 7,549
   * - 8,192
     - 
     - 
     - 
     - 
     - 
     - 
     - 
     - 7,536

The record queue of each pipeline holds 2,048 beats, and the AXI port takes
a burst of up to 16 beats from the two queues and the capture path in turn.
Between two grants to one queue the other two sources take at most 32 beats.
While the histogram share is on, a histogram burst of 16 beats is granted at
most once in every 16 grants of the other three sources, which adds 3 cycles
to every grant of the queue on average. With q = 32 cycles a grant (35 with
the share on), a raw record of N points, ``b(N) = N/2 + 4`` beats in
``g(N) = N/32 + ceil(N/512) + 1`` grants (bursts of 16 beats, one more burst
at each 4 KB boundary in its payload, and the header), holds the port for
``k(N) = (b(N) + q * g(N)) / b(N)`` cycles per beat of the queue while the
other sources keep bursts ready. k is 41/9 at 64 points with the share off.
A trace record of P points has ``P/8 + 4`` beats, and its grants are counted
in the same way. The ring base rule (see Rings) keeps every record of a slot
of up to 4 KB inside one 4 KB page, so a record in such a slot has no page
term, and an 8-point trace takes 2 grants for 5 beats, 69 cycles of the port
(75 with the share on). A chain of 64-point trace records split at a page
would hold the port for 9 cycles a beat, and the rule removes that case.

Small trace records cost the port more per beat than any raw record, but a
queue stays full only of records that the port takes longer to send than the
engine takes to bring them. In an admitted mix a pipeline's frames of N
points come at most once every ``S * (N/8 + 16) + 32`` cycles (see Histogram
throughput), and a raw frame also needs its beats and its stages 2 to S
between two records. A record kind fills a queue when its port time is at
least that spacing, and a kind that drains can stay in a full queue only
mixed with one that fills, at most in the proportion at which the two
balance. The cost per beat of a full queue, ``k_q(N_min)``, is the largest
over every kind that fills and every such balanced pair, taken over raw
records and traces of every P of every N from ``N_min`` up, and never below
``k(N_min)``. A mix of three kinds is never costlier than the best of its
pairs. ``k_q`` is 313/65 (4.82) at ``N_min`` = 64 with the share off and 5.74
with it on, both for raw 256-point records mixed with 8-point traces of
64-point frames, and it equals ``k(N_min)`` from ``N_min`` = 2,048 on.
The tables rest on that spacing. An engine can take frames outside the
reservations faster, because stages 2 and 3 of a 64-point frame take 32
cycles after the previous unload's 8 rows. 8-point traces brought at that
pace fill a queue on their own at 69 cycles of the port a record, and the
tables do not cover a queue filled in this way.

A raw unload takes a beat a cycle, and it checks no room before it starts.
So a chain of raw frames on one engine, beside raw frames on the other
engine and captures that take their full share, can leave the queue full at
the end of every unload. Stages 2 to S of the next frame take ``G(N) = (S - 1)
* (N/8 + 8)`` cycles, and the frame's last row can be taken once the queue
has freed N/2 places since the previous unload ended. The first 2,048 of
them belong to older records and the rest, at 8192 points only, to the
frame's own record, so with e = 64 cycles for the position in the turn and
the alignment of short bursts (86 with the share on)

``T = k_q(N_min) * min(N/2, 2048) + max(0, N/2 - 2048) * k(N) + e``

``U_raw = max(N/2, ceil(T) - G(N))``

A trace frame starts its unload only when the queue has room for its record,
``P/8 + 4`` beats, so behind a queue that a raw frame left full it waits up
to

``W_t = max(0, ceil(min(N'/8 + 4, 516) * k_q(N_min) + e - G(N')))``

over every N' from ``N_min`` up. Because the raw frame left the queue full,
this wait is charged to the raw frame, and the tables hold ``U = U_raw +
W_t``. W_t is 0 from ``N_min`` = 1,024 on, with the share off and on. The
script ``dv/units/dma/raw_unload.py`` computes both tables, and ``make
test-regs_unload_tables`` recomputes the model and checks every entry of the
register package against it.

The DMA publishes the records of a channel in slot order whichever queue
completes them first, so a queue keeps draining while an older record of its
channel is still in the other queue. Only a record 256 or more slots ahead of
its channel's oldest unpublished record waits for that record, which a ring
of at most 257 slots never has, and the tables do not cover that wait. ``make test-dma_port_chain`` and ``make
test-dma_port_chain_share`` measure the unloads of every N behind a queue
full of raw 64-point records and behind one full of records of the same N,
with the histogram share off and on, and check each against the tables.
``make test-dma_trace_chain`` and ``make test-dma_trace_chain_share`` fill a
queue with 64-point trace records at a record every 76 cycles, faster than
the spacing above, and a raw 4096-point unload behind them took 2,045 cycles
against 7,482 and 7,965 cycles against 9,700 with the share on.

The tables first counted raw records of ``N_min`` points alone in a full
queue. Counting trace records raised every entry for ``N_min`` up to 1,024,
by up to 2,013 cycles (``N_min`` = 64 with the share on). The entries for
``N_min`` from 2,048 up did not change, and no entry fell. The admitted
figures that follow from them moved too: the largest charged cost from 18,220
to 20,233 cycles and with it the deficit bound of Scheduling, the c and
``RESERVE`` of one raw channel alone of 64 to 1,024 points in the table below,
and the rates of every mix of a raw channel with frames of up to 1,024
points.

These charges change the admitted rates of raw frames from those of the
first release, which charged U = N/2 (7,808 at 8192 points). For one raw
channel alone (N_min = N), c and the largest ``RESERVE`` that the engine
limit allows are:

.. list-table:: One raw channel alone
   :header-rows: 1

   * - N
     - c, first release
     - c, share off
     - c, share on
     - RESERVE, first release
     - RESERVE, share off
     - RESERVE, share on
   * - 64
     - 128
     - 439
     - 784
     - 921
     - 268
     - 150
   * - 128
     - 208
     - 471
     - 559
     - 567
     - 250
     - 211
   * - 256
     - 320
     - 671
     - 770
     - 368
     - 175
     - 153
   * - 512
     - 624
     - 1,014
     - 1,142
     - 189
     - 116
     - 103
   * - 1,024
     - 1,136
     - 1,778
     - 1,914
     - 103
     - 66
     - 61
   * - 2,048
     - 2,432
     - 3,376
     - 3,604
     - 48
     - 34
     - 32
   * - 4,096
     - 4,736
     - 6,576
     - 7,008
     - 24
     - 17
     - 16
   * - 8,192
     - 14,096
     - 12,984
     - 13,824
     - 8
     - 9
     - 8

Trace frames are charged as before.

Sets in flight
^^^^^^^^^^^^^^

A commit that admission checks (one that changes N, HOP, RAW, P, ARM, PRE,
``ZOOM_EN`` or ``LOG2D``) leaves frames of the old set in the queues while frames of the new set
start. From the frame start that takes such a commit until a frame of the
channel with the new set has been dispatched, the channel is counted in every check and in ``ADM_USED`` and
``ADM_BEATS`` with both sets. Frames of one channel are dispatched in order,
so by then the old set's last frame has been dispatched or dropped. A channel
counted with two sets takes:

- the larger of the two values of each of c, U, W, g, b and Z, and the largest
  of ``N + a * PRE``, HOP and ``N/8 + 32 + a * (c + U + TRIG_LAT +
  CAP_INTERVAL)`` in the partition rule,
- both of its N for ``N_min`` and both of its U for ``U_max``.

The count with both sets ends early when the channel is disabled, because
its frames that were not dispatched are then dropped. When another such
commit is taken before it ends, the old set becomes the envelope of the
earlier sets: the largest LOG2N, LOG2P, HOP, PRE and Z, RAW or ARM when any of
them has it, and their smallest N for ``N_min``. A check counts a channel
whose commit is pending, and the target of a commit check, in the same way
when the pending set changes one of those fields, with the committed set
(and any old set it is still counted with) as the old set.

Without this rule a channel that commits from 8192 to 64 points near the
limit would let a raised ``RESERVE`` of another channel be admitted against
its 64-point cost while its 8192-point frames still wait in the queues.

8192-point channels
^^^^^^^^^^^^^^^^^^^

A channel of 8192 points alone has ``c = 7 * (1024 + 16) + 32 = 7312`` for a
trace and 12,984 for raw bins (13,824 with the histogram share on). Admission gives it at most 16 reserved trace
frames a window, and 14 beside a 64-point channel (c = 8,328). With no
other channel counted, ``B = W = 1168`` and the rate rule at ``R = 16`` needs
``PERIOD >= 66704 / 15``. The sample rate is ``80 MHz * HOP / PERIOD``, and the
partition sizes below are for an unarmed channel.

.. list-table:: One 8192-point trace channel alone
   :header-rows: 1

   * - Overlap
     - HOP
     - Smallest PERIOD admitted
     - RESERVE
     - Highest sample rate
     - Smallest COUNT
   * - 50%
     - 4096
     - 4,447
     - 16
     - 73.69 MS/s
     - 21
   * - 75%
     - 2048
     - 4,447
     - 16
     - 36.84 MS/s
     - 19

At 80 MS/s and 50% overlap a frame arrives every 4,096 cycles, and the rate
rule needs ``R >= 18``, so ``A = 131616`` and the enable is refused. A raw
8192-point channel alone is limited by its latency bound to a PERIOD of at
least 26,433 cycles (12.4 MS/s at 50% overlap) with the histogram share off.

Records
-------

Every frame produces one record, except the frames of a block average that
are not the last of their block. A block-average record carries the sequence
number, time stamp and block exponent of the last frame of its block, and its
flags are the OR of the flags of every frame of the block, so a restart,
discontinuity or mask hit in an earlier frame of the block is not lost. A record is a 64-byte header followed by the
payload, written into one slot of the channel's ring. Multi-byte fields are
little-endian.

.. list-table:: Record header
   :header-rows: 1

   * - Byte
     - Size
     - Field
   * - 0
     - 1
     - Kind: 1 trace, 2 raw bins, 3 capture (4 histogram, see Persistence
       histograms)
   * - 1
     - 1
     - Channel
   * - 2
     - 1
     - log2(N)
   * - 3
     - 1
     - log2(P) for a trace, 0 otherwise
   * - 4
     - 4
     - Sequence number of the frame
   * - 8
     - 8
     - Time stamp of the frame's first sample
   * - 16
     - 2
     - Block exponent E, signed (0 for a capture)
   * - 18
     - 2
     - Flags: bit 0 discontinuity, bit 1 mask hit, bit 2 trace restarted,
       bit 3 trigger fired, bit 4 capture truncated, bit 7 capture cut at a
       zoom restart, other bits 0
   * - 20
     - 4
     - Payload length in bytes
   * - 24
     - 1
     - Detector
   * - 25
     - 1
     - Trace mode
   * - 26
     - 1
     - AVG_SHIFT
   * - 27
     - 1
     - Window table
   * - 28
     - 2
     - HOP
   * - 30
     - 1
     - Zoom set: bit 0 ZOOM_EN, bits 4:1 LOG2D, bits 7:5 GAIN
   * - 31
     - 1
     - Zoom restart count
   * - 32
     - 32
     - Peaks: eight entries of a 16-bit point index and a 16-bit value, largest
       first. Unused entries have index 0xFFFF and value 0

The trace payload is P 16-bit points, point j at byte ``64 + 2*j``. The peaks
are the eight largest local maxima of the output trace, a point being a local
maximum when it is larger than both neighbours (one neighbour at either end).
Equal values are ordered by lower index first.

The raw-bin payload (``FFT_CFG.RAW`` = 1) is N bins of eight bytes, bin k at
byte ``64 + 8*k`` with I as a signed 32-bit value and Q at ``68 + 8*k``. The
values are the 18-bit bins, sign-extended, and the block exponent E applies.
Raw records carry no trace and update no trace state.

.. list-table:: Record sizes
   :header-rows: 1

   * - Record
     - Beats of 16 bytes
     - Bytes
     - Smallest slot
   * - Trace of P points
     - ``4 + P/8``, at most 516
     - ``64 + 2P``, at most 8,256
     - ``2^SLOT_LOG2 >= 64 + 2P``
   * - Raw bins of N points
     - ``4 + N/2``, at most 4,100
     - ``64 + 8N``, at most 65,600
     - ``2^SLOT_LOG2 >= 64 + 8N``, 128 KB at N = 8192

A capture record has kind 3 and takes the channel number, log2(N), sequence
number and time stamp of the firing frame. Its block exponent is 0, its flags
have the trigger-fired bit, for a capture that ended early the truncated bit,
and for a capture cut to its zoom set the cut bit, and its payload length is
four times the number of samples taken. Bytes 24 to 25 hold PRE, bytes 26 to
27 POST, bytes 28 to 29 HOP (all of the firing frame's configuration), bytes
30 and 31 the firing frame's zoom set, bytes 32 to 35 the offset of the first
sample taken from the count ``s - PRE`` (0 unless the capture was cut at its
start), and bytes 36 to 63 are 0. The payload holds the samples taken, four
bytes each in the format of ``i_s_tdata``, sample k at byte ``64 + 4*k``, from
the sample PRE before the firing frame's first sample, or from the first
sample of its zoom set when the capture was cut at its start. The rest of the
last 16-byte beat is written as 0.

Rings
~~~~~

A channel's ring has ``SLOT_COUNT`` slots of ``2^SLOT_LOG2`` bytes starting at
``RING_BASE``. Slot i starts at ``RING_BASE + i * 2^SLOT_LOG2``. The block owns
the producer index ``PROD_IDX`` and you own the consumer index ``CONS_IDX``.
Records are in slots ``CONS_IDX`` up to ``PROD_IDX - 1`` (modulo SLOT_COUNT).
You read them and then write ``CONS_IDX``. The ring holds at most
``SLOT_COUNT - 1`` records that have not been consumed. The block reserves a
slot when a record starts. A record that starts when no slot is free is
dropped whole and counted in ``RECORD_DROPS``, and the trace state is still
updated. A record larger than its slot is dropped and raises ``CFG_ERR``. Every
burst address is checked against the ring before it is issued, so no byte is
written outside the ring. ``PROD_IDX`` advances by one in record order after
the last write response of each record. The record-done event and the
``RECORDS`` counter follow the same step. A response of SLVERR or DECERR is
counted in ``AXI_ERRORS`` and raises ``AXI_ERR``, and the record still
completes.

``RING_BASE`` must be a multiple of ``min(2^SLOT_LOG2, 4096)``, the slot size
up to 4 KB, and an enable with another base is refused. A
record in a slot of up to 4 KB then never crosses a 4 KB boundary, and a
record in a larger slot crosses one only at the multiples of 4 KB from its
slot's start, once in every 4 KB, as the raw unload tables count. Without
the rule, small trace records whose bursts are split at a page boundary can
fill a record queue beyond the charges of Unload. The histogram ring and the
capture window need no such rule, so their bases need only be multiples of
64. Neither feeds a record queue that an engine's unload waits for. A split
histogram or capture burst is shorter than 16 beats, so it takes fewer port
cycles between two grants of a record queue than the charges allow for, and
histogram bursts are limited by their number of grants, not by their beats
(see Histogram records). A capture is a single record of its channel at a
time, and its payload starts 64 bytes into the window, so its bursts meet a
4 KB boundary once in every 4 KB of payload wherever the window starts.

A capture goes to the capture window, ``CAP_SIZE`` bytes from ``CAP_BASE``, as
one record at its start, with the same burst rules as records. Its header is
written after its payload. Every capture burst is checked against the
window, so no byte is written outside it. A capture's bursts share the port
with the record bursts, burst by burst, and never wait for a record queue.

AXI4 writes
~~~~~~~~~~~

The block writes INCR bursts of 1 to 16 beats of 16 bytes that never cross a
4 KB boundary, all with ID 0, and it has at most eight bursts whose response
has not arrived. The order of bursts of different records, and of records of
different channels, is free. A record's payload may be written before its
header. The data of a burst may be offered before its address. Responses are
expected in issue order.

Registers
---------

The APB4 slave has a 16-bit byte address space. Every register is 32 bits
wide. Reserved bits read as 0 and ignore writes. Byte strobes are honoured on
register writes. A write to a read-only register changes nothing and
completes without ``PSLVERR``. An access to an address that is not in the
map gets ``PSLVERR`` and reads 0. A transfer completes within 32 cycles,
except a write that runs the admission check (see Admission).
Accesses are served in the order they arrive.

.. list-table:: Address map
   :header-rows: 1

   * - Address
     - Contents
   * - 0x0000 - 0x00FF
     - Global registers
   * - 0x1000 + 0x100 * ch
     - Channel ch registers (ch = 0 .. 7)
   * - 0x4000 - 0x7FFF
     - Coefficient tables, write only, table t at ``0x4000 + 0x1000 * t``,
       entries 2i and 2i+1 at offset 4i in bits 15:0 and 31:16
   * - 0x8000 - 0xBFFF
     - Masks, write only, points 2i and 2i+1 at ``0x8000 + 4*i`` in bits 15:0
       and 31:16

Table and mask words read as 0 without ``PSLVERR``. A table entry or mask
point is written only when both of its byte strobes are set.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x48525441
     - Block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - Major version in bits 31:16, minor in 15:0
   * - 0x008
     - CH_STATE
     - RO
     - 0
     - Bits 7:0 enabled channels, bits 15:8 draining channels
   * - 0x00C
     - IRQ_STATUS
     - RO
     - 0
     - Bit ch is set when channel ch has an event that is enabled in its
       ``IRQ_EN``
   * - 0x010
     - ADM_USED
     - RO
     - 0
     - Bits 16:0, engine cycles reserved per window by the counted channels
       (see Admission)
   * - 0x014
     - ADM_LIMIT
     - RO
     - 117964
     - Admission limit in engine cycles per window
   * - 0x018
     - ADM_BEATS
     - RO
     - 0
     - Bits 16:0, output beats reserved per window by the counted channels
   * - 0x020 + 4 * (log2N - 6)
     - COST
     - RO
     - see field
     - Bits 14:0 charged cost of a trace frame, ``S * (N/8 + 16) + 32``, and
       bits 30:16 of a raw frame, that plus ``U - N/8`` with U the raw unload
       of Admission, in engine cycles, both for a mix whose smallest N is
       this N and with the histogram share in force. There is one register for each log2(N) from 6 to 13

Channel registers
~~~~~~~~~~~~~~~~~

A channel's fields are of four kinds. Static fields can be written only while
the channel is disabled and not draining, and a write at another time gets
``PSLVERR`` and changes nothing. Shadowed fields are written to the shadow set,
read back from it, and copied to the committed set by a commit. Reservation
fields are checked by admission when written. The rest are control, status
and counters.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Kind
     - Access
     - Reset
     - Fields
   * - 0x00
     - CTRL
     - control
     - RW
     - 0
     - Bit 0 ENABLE. Bit 1 COMMIT, write 1 to request a commit, reads 1 while
       one is pending. Bit 2 RESTART, write 1 to restart the trace, reads 0
   * - 0x04
     - STATUS
     - status
     - RO
     - 0
     - Bit 0 ENABLED, bit 1 DRAINING, bit 2 COMMIT_PENDING, bit 3 ARMED, bit 4
       FIRED, bit 5 CAPTURE_ACTIVE, bit 6 HIST_BUSY (see Persistence
       histograms)
   * - 0x08
     - EVENTS
     - status
     - W1C
     - 0
     - See Events
   * - 0x0C
     - IRQ_EN
     - control
     - RW
     - 0
     - Bit per event, as EVENTS
   * - 0x10
     - FS_PART
     - static
     - RW
     - 0
     - Bits 5:0 BASE granule, bits 14:8 COUNT granules (1 to 64)
   * - 0x14
     - TR_PART
     - static
     - RW
     - 0
     - Bits 12:0 BASE point (a multiple of 8), bits 29:16 SIZE in points
   * - 0x18
     - RING_BASE
     - static
     - RW
     - 0
     - Byte address, a multiple of the slot size up to 4 KB (see Rings)
   * - 0x1C
     - RING_CFG
     - static
     - RW
     - 0
     - Bits 4:0 SLOT_LOG2 (6 to 20), bits 31:16 SLOT_COUNT (2 to 65535)
   * - 0x20
     - CAP_BASE
     - static
     - RW
     - 0
     - Byte address, a multiple of 64
   * - 0x24
     - CAP_SIZE
     - static
     - RW
     - 0
     - Bytes
   * - 0x28
     - RESERVE
     - reservation
     - RW
     - 0
     - Bits 10:0 frames reserved per 65,536-cycle window
   * - 0x2C
     - PERIOD
     - reservation
     - RW
     - 0
     - Bits 19:0 frame period in cycles
   * - 0x30
     - QUANTUM
     - reservation
     - RW
     - 0
     - Bits 15:0 deficit round robin quantum in engine cycles
   * - 0x34
     - HIST_PART
     - static
     - RW
     - 0
     - Bits 4:0 BASE granule of 2,048 histogram cells, bits 13:8 COUNT
       granules (1 to 32)
   * - 0x38
     - HIST_RING_BASE
     - static
     - RW
     - 0
     - Byte address, a multiple of 64
   * - 0x3C
     - HIST_RING_CFG
     - static
     - RW
     - 0
     - Bits 4:0 SLOT_LOG2 (6 to 20), bits 31:16 SLOT_COUNT (2 to 65535)
   * - 0x40
     - FFT_CFG
     - shadowed
     - RW
     - 0x6
     - Bits 3:0 LOG2N (6 to 13), bit 4 RAW, bits 9:8 WIN_TABLE, bits 21:16
       WIN_BASE
   * - 0x44
     - HOP
     - shadowed
     - RW
     - 64
     - Bits 13:0 HOP (N/4 to N)
   * - 0x48
     - DET_CFG
     - shadowed
     - RW
     - 0x3
     - Bits 3:0 LOG2P (3 to LOG2N, at most 12), bits 5:4 DETECTOR (0 to 2), bits 10:8
       TRACE_MODE (0 to 4), bits 15:12 AVG_SHIFT
   * - 0x4C
     - TRIG_CFG
     - shadowed
     - RW
     - 0
     - Bit 0 ARM
   * - 0x50
     - PRE
     - shadowed
     - RW
     - 0
     - Bits 14:0 pre-trigger samples
   * - 0x54
     - POST
     - shadowed
     - RW
     - 0
     - Bits 15:0 post-trigger samples
   * - 0x58
     - HIST_CFG
     - shadowed
     - RW
     - 0x40
     - Bit 0 HIST_EN, bits 7:4 LOG2R (4 to 8), bits 11:8 STEP, bits 31:16
       FLOOR (see Persistence histograms)
   * - 0x5C
     - HIST_PERIOD
     - shadowed
     - RW
     - 1
     - Bits 15:0 PERIOD in frames (1 to 65535)
   * - 0x60
     - ZOOM_CFG
     - shadowed
     - RW
     - 0
     - Bit 0 ZOOM_EN, bits 7:4 LOG2D (0 to 8), bits 10:8 GAIN (see Zoom)
   * - 0x64
     - ZOOM_FREQ
     - shadowed
     - RW
     - 0
     - Bits 31:0 FREQ, signed, in 2^-32 of a turn per input sample
   * - 0x80 - 0x9C
     - committed set
     - status
     - RO
     - as shadow
     - The committed values of 0x40 to 0x5C, same layout
   * - 0xA0
     - HIST_SKIPS
     - counter
     - RO
     - 0
     - Frames skipped by the histogram
   * - 0xA8 - 0xAC
     - committed zoom set
     - status
     - RO
     - as shadow
     - The committed values of 0x60 and 0x64, same layout
   * - 0xB0
     - ZOOM_SATS
     - counter
     - RO
     - 0
     - Zoomed samples saturated at the chain's output
   * - 0xB4
     - ZOOM_STATUS
     - status
     - RO
     - 0
     - Bits 7:0 restart count of the zoom set that the intake stores
   * - 0xC0
     - DISCARDS
     - counter
     - RO
     - 0
     - Samples discarded while disabled
   * - 0xC4
     - SAMPLE_DROPS
     - counter
     - RO
     - 0
     - Samples dropped for lack of space
   * - 0xC8
     - FRAME_DROPS
     - counter
     - RO
     - 0
     - Frames dropped
   * - 0xCC
     - RECORD_DROPS
     - counter
     - RO
     - 0
     - Records dropped on a full ring
   * - 0xD0
     - AXI_ERRORS
     - counter
     - RO
     - 0
     - Write responses with SLVERR or DECERR
   * - 0xD4
     - RECORDS
     - counter
     - RO
     - 0
     - Records published
   * - 0xD8
     - TRIGGERS
     - counter
     - RO
     - 0
     - Trigger firings
   * - 0xDC
     - FRAMES
     - counter
     - RO
     - 0
     - Frames queued for the engines
   * - 0xE0
     - PROD_IDX
     - status
     - RO
     - 0
     - Bits 15:0 producer index
   * - 0xE4
     - CONS_IDX
     - control
     - RW
     - 0
     - Bits 15:0 consumer index
   * - 0xE8
     - CAPTURES
     - counter
     - RO
     - 0
     - Capture records published
   * - 0xEC
     - CAP_SKIPS
     - counter
     - RO
     - 0
     - Captures skipped
   * - 0xF0
     - HIST_PROD_IDX
     - status
     - RO
     - 0
     - Bits 15:0 producer index of the histogram ring
   * - 0xF4
     - HIST_CONS_IDX
     - control
     - RW
     - 0
     - Bits 15:0 consumer index of the histogram ring
   * - 0xF8
     - HIST_RECORDS
     - counter
     - RO
     - 0
     - Histogram records published
   * - 0xFC
     - HIST_DROPS
     - counter
     - RO
     - 0
     - Histogram records dropped on a full histogram ring

Counters are 32 bits wide and wrap. They are cleared by reset and by enabling
the channel. Enabling a channel also sets ``PROD_IDX``, ``CONS_IDX``,
``HIST_PROD_IDX`` and ``HIST_CONS_IDX`` to 0.

Events
~~~~~~

An event bit is set by the block and cleared by writing 1 to it. When the block
sets a bit in the cycle you clear it, the bit stays set. ``o_irq`` is high while
any channel has a bit set in both ``EVENTS`` and ``IRQ_EN``.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - REC_DONE
     - A record was published
   * - 1
     - TRIGGER
     - The trigger fired
   * - 2
     - CAP_DONE
     - A capture record was published
   * - 3
     - FRAME_DROP
     - A frame was dropped
   * - 4
     - SAMPLE_DROP
     - A sample was dropped for lack of space
   * - 5
     - REC_DROP
     - A record was dropped on a full ring
   * - 6
     - CFG_ERR
     - An enable, commit, table write or record was refused for its
       configuration
   * - 7
     - AXI_ERR
     - A write response was SLVERR or DECERR
   * - 8
     - ADM_REFUSED
     - Admission refused a reservation, an enable or a commit
   * - 9
     - CAP_SKIPPED
     - A capture was skipped because its samples were gone
   * - 10
     - DISCARD
     - A sample for the disabled channel was discarded
   * - 11
     - HIST_DONE
     - A histogram record was published
   * - 12
     - HIST_DROP
     - A histogram record was dropped on a full histogram ring
   * - 13
     - HIST_SKIP
     - A frame was skipped by the histogram
   * - 14
     - HIST_FREE
     - ``STATUS.HIST_BUSY`` cleared
   * - 15
     - ZOOM_SAT
     - A zoomed sample saturated at the chain's output

Enabling a channel
~~~~~~~~~~~~~~~~~~

Write the static fields and the shadowed fields, write ``CTRL.COMMIT`` (which
takes effect at once on a disabled channel), then set ``CTRL.ENABLE``. The
enable is checked and refused with ``PSLVERR`` and ``CFG_ERR`` unless:

- ``FS_PART`` has ``1 <= COUNT``, ``BASE + COUNT <= 64`` and at least N samples,
- ``TR_PART`` has BASE a multiple of 8, ``BASE + SIZE <= 8192`` and ``SIZE >= P``,
- ``RING_BASE`` is a multiple of ``min(2^SLOT_LOG2, 4096)``, ``CAP_BASE`` a
  multiple of 64, SLOT_LOG2 is 6 to 20,
  SLOT_COUNT is at least 2 and the ring ends at or below 2^32,
- the committed set is valid (see Commits) and its record fits one slot,
- an armed committed set has RAW 0, its capture fits ``CAP_SIZE`` (see
  Trigger and capture) and ``N + PRE <= 512 * COUNT``,
- neither partition overlaps that of another enabled or draining channel,
- a committed set with ``HIST_EN`` 1 meets the histogram checks of Commits,
  ``HIST_RING_BASE`` is a multiple of 64, the histogram ring has SLOT_LOG2 6
  to 20, SLOT_COUNT at least 2 and ends at or below 2^32, and ``HIST_PART``
  has ``1 <= COUNT``, ``BASE + COUNT <= 32`` and does not overlap the
  histogram partition of another channel that has ``HIST_EN`` 1 in its
  committed or pending set and is enabled or draining, or whose
  ``STATUS.HIST_BUSY`` is set,
- the channel's own ``STATUS.HIST_BUSY`` is clear.

The write's PREADY edge is edge 0, and edges are counted in clocks from it.
On a pass-through channel the first frame after an enable starts with the
first sample of the channel that the port takes at edge 2 or later. On a
zoomed channel it starts with the first zoomed sample completed from input
samples taken at edge 2 or later.

A refused enable leaves the channel disabled. An enable that passes these
checks is then checked by admission (see Admission) and refused with
``PSLVERR`` and ``ADM_REFUSED`` if the mix would not be admitted. An enable of
a draining channel is refused with ``PSLVERR`` and ``CFG_ERR``.

Commits
~~~~~~~

A commit copies the shadow set into the committed set. It is checked when you
write ``CTRL.COMMIT``, and refused with ``PSLVERR`` and ``CFG_ERR`` unless LOG2N is
6 to 13, HOP is N/4 to N, LOG2P is 3 to LOG2N and at most 12, DETECTOR is at
most 2, TRACE_MODE is at most 4, AVG_SHIFT is at most 8 in block averaging,
``32 * WIN_BASE + N/2 <= 2048`` for N up to 4096 and, for N = 8192, WIN_TABLE
is even and WIN_BASE is 0, ARM and RAW are not both 1, LOG2D is at most 8
and, on an enabled
channel, the record fits one slot, ``P`` fits ``TR_PART.SIZE``, the partition holds at
least N samples (``N <= 512 * COUNT``) and an armed set's capture fits
``CAP_SIZE`` and has ``N + PRE <= 512 * COUNT``. A set with ``HIST_EN`` 1
also needs LOG2R 4 to 8, PERIOD at least 1, RAW 0 and LOG2P at most 10, and,
on an enabled channel, ``W * R <= 1024 * HIST_PART.COUNT``, a histogram slot
of at least ``64 + 2 * W * R`` bytes and the histogram partition and ring
checks of the enable. These are the enable's checks,
so a running commit never leaves the channel in a state that its enable
would refuse. A commit on an
enabled channel that changes
N, HOP, RAW, P, ARM or PRE, ``ZOOM_EN`` or ``LOG2D``, or that turns ``HIST_EN``
on, is then checked by admission. A refused commit leaves
the committed set and the pending state as they were, with ``CFG_ERR`` or
``ADM_REFUSED`` as the cause.

On a disabled channel the commit takes effect at once. On an enabled channel
it is pending (``CTRL.COMMIT`` and ``STATUS.COMMIT_PENDING`` read 1) until the
channel's next frame start, and that frame uses the new set. A commit that
changes neither N nor HOP keeps the grid. A commit that changes N or HOP ends
the old grid instead, and so does a commit that changes a zoom field (see
Zoom restarts). The frame that would have started is not opened, no new
frame opens until the old grid's open frames have completed, and the new grid
starts at the sample after the last sample of the last old frame. No sample
is lost and frames complete in order.

Counted from the PREADY edge of the ``CTRL`` write (edge 0), a frame of a
pass-through channel whose first sample the port took at edge -14 or earlier
keeps the old set or trace, and every frame whose first sample the port took
at edge -10 or later takes the commit or the ``CTRL.RESTART``. For a frame
started at edges -13 to -11 the order is free. On a zoomed channel the
figures hold for the cycle in which the intake is offered the frame's first
zoomed sample: offered at edge -5 or earlier, the frame keeps the old state,
and offered at edge -1 or later, it takes the new one. Counted at the port, a
frame whose first zoomed sample was completed by an input sample taken at
edge -1 or later takes the new state, one completed at or before edge -5
less Z_k and the clocks in which other channels' samples held the output (see
Zoom latency and bounds) keeps the old state, and the order is free in
between.

A write to a shadowed field while a
commit is pending gets ``PSLVERR`` and changes nothing. A frame keeps the
configuration it started with until its record is published.

Disabling a channel
~~~~~~~~~~~~~~~~~~~

Clearing ``CTRL.ENABLE`` puts the channel into the draining state
(``STATUS.DRAINING``). Its later samples are discarded, its open and queued
frames are dropped and counted, an active capture ends at the last stored
sample with the truncated flag, and the frames already on an engine finish
and publish their records. The channel keeps its partitions, ring and capture
window until its last frame, capture and write response have retired, and
then ``STATUS.DRAINING`` and bit 8 + ch of ``CH_STATE`` clear. A frame already
offered to an engine when the enable falls is processed like a frame on an
engine. The drop reports of the disable are counted before draining ends, so
a later enable never counts them. Draining ends within 32,768 cycles after
the enable falls, plus every cycle in which the AXI port stalls a transfer
that the block offers (``AWREADY`` or ``WREADY`` low with the valid high). Static
writes and an enable get ``PSLVERR`` and ``CFG_ERR`` while the channel drains.
The channel's reservation counts in admission until draining ends. A commit
that is pending when the channel is disabled takes effect at once, as on a
disabled channel, and its set is the one the next enable checks.

Coefficient tables and masks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A coefficient write to an entry that the committed or pending configuration
of an enabled or draining channel uses is refused with ``PSLVERR`` and
``CFG_ERR`` on that channel. An 8192-point configuration uses every entry of
its table and of the next one. Writes to other entries take effect with no
effect on running frames, so you can load a new window next to one in use
and then commit to it. A mask write is always accepted. While a frame is being
compared, each point is compared with either the old or the new mask value,
so you should change the masks of an armed channel between frames if you need
the whole frame to use one set.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Table write to entries in use by a frame
     - Refused, see Coefficient tables and masks
   * - Mask write while a pipeline compares the point
     - Old or new value per point, order free
   * - Commit pending on the frame where the trigger fires
     - The firing frame and its capture use the firing frame's own
       configuration. The commit applies at the next frame start and clears
       ``STATUS.FIRED``
   * - ``CONS_IDX`` write while a record of that ring completes or starts
     - A record start sees ``CONS_IDX`` as written in an earlier cycle. A write
       in the same cycle is seen by the next record start
   * - Enable of a channel whose partitions a draining channel still holds
     - Refused with ``PSLVERR`` and ``CFG_ERR``
   * - Trigger firing while the channel's previous capture is active
     - The firing counts and flags its record, the new capture is skipped
       with ``CAP_SKIPPED``
   * - Disable during a capture
     - The capture ends at the last stored sample with the truncated flag
       and is published, see Disabling a channel
   * - Reservation write, enable or commit while another is checked
     - Accesses are served in order, each checked on the state the earlier
       one left
   * - Event set by the block while you clear it
     - The event stays set
   * - Counter read while it counts
     - The value before or after the count, order free
   * - Two events of one channel in one cycle
     - Both are counted
   * - Samples of two channels, and records of two channels
     - Channels are independent. Records of one channel are published in
       frame order; the order between channels is free
   * - Reset during a stream, APB or AXI transfer
     - The transfer is abandoned, see Reset
   * - Histogram sweep and point update
     - Never on one page, see Pages and periods
   * - Geometry commit on the frame that would swap pages
     - The page closes at the commit's boundary, flagged ended early only
       when it holds fewer than PERIOD frames, and both pages are cleared
       before the new geometry counts
   * - Commit during a histogram readout
     - The readout goes on. A geometry change closes the active page, which
       is read out after the current readout
   * - Disable during a histogram readout
     - The readout goes on, then the final record. Draining ends within its
       bound and ``STATUS.HIST_BUSY`` stays set until the final record is
       written or dropped
   * - Enable on histogram granules just released by another channel
     - Both pages are cleared first, so no record shows the earlier cells

Error cases
-----------

.. list-table::
   :header-rows: 1

   * - Condition
     - Action
     - Counter and event
   * - Sample for a disabled channel
     - Discarded
     - ``DISCARDS``, DISCARD
   * - Partition full
     - Sample and open frames dropped, grid restarted with discontinuity flag
     - ``SAMPLE_DROPS``, ``FRAME_DROPS``, SAMPLE_DROP, FRAME_DROP
   * - Ready queue full when a frame completes
     - Frame dropped
     - ``FRAME_DROPS``, FRAME_DROP
   * - Channel disabled with open or queued frames
     - Frames dropped, frames on an engine finish
     - ``FRAME_DROPS``, FRAME_DROP
   * - Ring full at record start
     - Record dropped, trace state still updated
     - ``RECORD_DROPS``, REC_DROP
   * - Record larger than its slot, burst outside its ring
     - Record dropped
     - CFG_ERR
   * - Write response SLVERR or DECERR
     - Record completes
     - ``AXI_ERRORS``, AXI_ERR
   * - Bad static field on enable, bad commit, table write in use
     - Old state kept, ``PSLVERR``
     - CFG_ERR
   * - Reservation, enable or commit beyond admission
     - Old state kept, ``PSLVERR``
     - ADM_REFUSED
   * - Capture samples no longer stored
     - Capture skipped
     - CAP_SKIPPED
   * - Histogram ring full at record start
     - Record dropped, page still cleared
     - ``HIST_DROPS``, HIST_DROP
   * - No room for a frame's points, pages being cleared, page full
     - Frame skipped by the histogram
     - ``HIST_SKIPS``, HIST_SKIP
