Heath-RTSA architecture
=======================

Heath-RTSA accepts one aggregate complex sample per clock on an AXI4-Stream
port. A zoom unit can shift a channel in frequency and decimate it by a power
of two before the intake, which keeps each of eight channels in its own partition of a shared frame
store, and cuts each channel's stream into overlapping frames. A frame is
windowed on its way into one of two memory-based radix-4 FFT engines. Each
engine unloads its spectrum into its own detector pipeline, which writes one
record per frame into an output queue. The DMA writes the records into
per-channel rings in external memory over a 128-bit AXI4 master. A channel
can also count the live levels of its trace points, frame after frame, into
a density histogram whose pages the DMA writes to a second ring. The block
runs in one 80 MHz clock domain with one synchronous active-low reset.

::

   AXI4-Stream --> zoom --> intake --> frame store --> window --> engine 0 --> detector 0 --+
                            |  ^          ^                 \--> engine 1 --> detector 1 --+
                            v  |          |                                  |             v
                         scheduler -------+ (dispatch)           trigger <---+        DMA --> AXI4
                                                               histograms <--+--------^
   APB4 --> registers --> every unit (configuration, events, interrupt)

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Contents
   * - Zoom
     - ``hth_zoom``
     - Per-channel oscillator and mixer, halfband decimation by 2^k on two
       time-shared filter datapaths, gain and saturation, restart epochs,
       fixed-latency pass-through
   * - Channel intake
     - ``hth_intake``
     - Sample acceptance, packing into 4-sample words, frame grid, time
       stamps, sequence numbers, commits, overflow accounting
   * - Frame store
     - ``hth_fstore``
     - 32K samples in 16 single-port banks, partitions, slot wheel, stage-1
       quarter streams
   * - Window unit
     - ``hth_window``
     - Four 2048-entry coefficient tables, 16 real multiplies per engine per
       clock
   * - Frame scheduler
     - ``hth_sched``
     - Ready queues of 64 descriptors per channel, dispatch rules, holds
   * - FFT engine
     - ``hth_engine`` with ``hth_fft_seq``, ``hth_bfly``, ``hth_twiddle``
     - Address generators, butterflies, block floating point, two ping-pong
       sets, unload
   * - Detectors
     - ``hth_detect``
     - Two 8-lane pipelines, trace store, record formatting
   * - Trigger
     - ``hth_trigger``
     - Mask comparison and firing
   * - Histograms
     - ``hth_persist``
     - Point buffers, 64K-cell histogram store in 16 banks, page swaps,
       readout into histogram records
   * - Result DMA
     - ``hth_dma``
     - Output queues, rings, histogram rings, AXI4 write master
   * - Registers
     - ``hth_regs``
     - APB4 slave, shadow and committed sets, counters, events, interrupt

The interfaces between units are described in :doc:`arch/internal`, and
each unit's design in its own section:

.. toctree::
   :maxdepth: 1

   arch/internal
   arch/zoom
   arch/input
   arch/engine
   arch/sched
   arch/output
   arch/persist
   arch/regs

Memories
--------

Every RAM sits behind ``hth_ram_sp`` (one port with a bit mask) or
``hth_ram_tp`` (one read and one write port). In simulation they are
behavioral. In synthesis (``HTH_SRAM_MACROS`` defined) an array larger than
4,096 bits is tiled from the IHP SG13G2 SRAM macros and a smaller one is
kept in flip-flops.

.. list-table::
   :header-rows: 1

   * - Store
     - Organization
   * - Frame store
     - 16 banks of 512 words of 128 bits, four samples a word
   * - Engine sets
     - Per engine two sets of 8 banks of 1024 words of 36 bits
   * - Coefficient store
     - 8 banks of 256 words of 64 bits, four tables of 2048 coefficients
   * - Trace store
     - 8K points of 24-bit state and 16-bit mask, four bank groups
   * - Output queues
     - One two-port FIFO per detector pipeline of at least two maximum trace
       records
   * - Ready queues
     - 64 descriptors per channel, each with the frame's whole shadowed
       configuration
   * - Histogram store
     - 16 banks of 4,096 cells of 16 bits, 65,536 cells in 32 granules

Budgets
-------

Admission charges each trace frame ``S * (N/8 + 16) + 32`` engine cycles and
each raw frame more for its longer unload, ``3N/8`` for N up to 4096 and
6,784 at 8192 points, where the raw unload through the shared AXI port is
charged 7,808 cycles. The 16 is the largest
stage gap the design allows (the engine's is 8), and the 32 covers the wheel
wait, the request and the stream latency to the first window product, which
is 44 cycles at most. Two engines give 131,072 cycles per 65,536-cycle
window, and admission is to keep the reserved load within 90% of that
(117,964 cycles). One channel at 80 MS/s, 4096 points and 50% overlap needs a
frame every 2,048 cycles, or 33 frames a window with one frame of margin,
which is 105,600 cycles or 80.6% of the engines.

.. list-table::
   :header-rows: 1

   * - N
     - Stages
     - Measured engine cycles, descriptor to last write (``make
       test-eng_fft``), without the wheel wait and stream latency
     - Charged cost (cycles)
     - Frames a window within 90%
   * - 64
     - 3
     - 66
     - 104
     - 1134
   * - 256
     - 4
     - 178
     - 224
     - 526
   * - 1024
     - 5
     - 698
     - 752
     - 156
   * - 4096
     - 6
     - 3138
     - 3200
     - 36
   * - 8192
     - 7
     - 7242
     - 7312
     - 16

Timing
------

The block runs from one 80 MHz clock (12.5 ns) with 0.3 ns of uncertainty, so
a path between two registers has 12.2 ns. The block's own constraints
(``syn/hth_rtsa.sdc``) give its ports 4.0 ns outside the block at each end.
Because the block is laid out unit by unit, each unit also has port budgets of
its own (``syn/pnr/hth_unit.sdc``, one group of ports per unit). These budgets
split every connection between two units into the source's share, the
top-level wiring and the sink's share, and the parts of every connection add
up to 12.2 ns. A unit that meets its own budgets therefore leaves its
neighbours the time their budgets assume.

A share is counted from the clock edge. The source's share is the latest time
at which its output may change (the output delay is 12.2 ns less this share),
and the sink's share is what is left after the input's arrival (the input
delay). The parts used below are the following:

.. list-table::
   :header-rows: 1

   * - Part
     - Time (ns)
     - Reason
   * - Registered output
     - 3.0
     - Clock insertion in the source, clock to output and the output buffer
   * - Top-level wiring
     - 1.0
     - A repeated wire across about half the die
   * - Top-level gate
     - 0.5
     - The OR of the units' busy outputs, or of the two capture ends
   * - Pass through a unit
     - 1.5
     - A signal that a unit passes combinationally from an input to an output
   * - Reset arrival
     - 6.0
     - The block's budget for the reset synchronizer outside the block
   * - Reset gate
     - 1.0
     - One gate that holds a handshake output low while the reset is asserted

Every kind of connection in the block adds up as follows. The sink's share is
what the unit's budgets leave it, and the last column names the ports of that
kind.

.. list-table::
   :header-rows: 1

   * - Connection
     - Source (ns)
     - Between (ns)
     - Sink (ns)
     - Sum (ns)
     - Ports
   * - Register to register
     - 3.0
     - 1.0
     - 8.2
     - 12.2
     - Every port not named below
   * - Passed through one unit
     - 3.0
     - 1.0 + 1.5 + 1.0
     - 5.7
     - 12.2
     - ``o_commit_ack`` and ``o_arm_seq`` of the intake into the registers,
       the trigger and the histogram unit, and ``o_mask_wr_ready`` of the
       detectors, which looks at the written pair, into the registers
   * - Reset-gated handshake
     - 6.0 + 1.0
     - 1.0
     - 4.2
     - 12.2
     - ``o_s1`` and ``o_coef_wr_ready`` of the window, ``o_cap_job_valid``
       and ``o_decided`` of the trigger, ``o_rec_ready``, ``o_cap_ready``
       and ``o_hist_ready`` of the DMA
   * - Busy into the registers
     - 8.5
     - 0.5 + 1.0
     - 2.2
     - 12.2
     - ``o_busy`` of the intake, scheduler, engines and detectors, through
       the top-level OR into ``i_ch_busy`` of the registers and the
       histogram unit
   * - Capture end
     - 3.0
     - 1.0 + 0.5
     - 7.7
     - 12.2
     - ``o_evt`` of the DMA and the frame store, through the top-level OR
       into the trigger's ``i_cap_end``
   * - Block port
     - 4.0 outside
     - none
     - 8.2
     - 12.2
     - The stream, APB and AXI ports, with the budgets of the block's
       constraints
   * - Reset
     - 6.0 outside
     - none
     - 6.2
     - 12.2
     - ``i_rst_n``

Busy gets most of the period at its source, because several units derive it
from their state and inputs through logic (the engine's also through its
reset gate), and the registers only sample it. The trigger's ``o_decided``
also follows ``i_cap_job_ready`` through one gate, which a registered input
reaches by 4.0 + 1.5 ns, within its 7.0. The reset-gated handshake outputs of
the block's own ports (``o_s_tready``, ``o_pready``, ``o_m_awvalid``,
``o_m_wvalid`` and ``o_m_bready``) keep the exception of the block's
constraints.

For hold, every input is assumed to change no earlier than 0.5 ns after the
edge, and every unit output must stay stable for those 0.5 ns.

If you add a port to a unit, it takes the register-to-register budget. A port
whose output is not driven straight from a register needs a group of its own
in the unit constraints, and a row in the table above.

The shares are counted from the clock edge at the unit's clock port. In a unit
laid out alone, the clock arrival at its registers counts against its outputs
and for its inputs, and each layout report gives that arrival. The shares add
up in the block when every unit's registers see the same clock arrival there.
Where a sink's own clock tree arrives later than its source's in the unit
layouts, the unit figures overstate the slack of that connection by the
difference.
