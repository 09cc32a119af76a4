Heath-RTSA architecture
=======================

Heath-RTSA accepts one aggregate complex sample per clock on an AXI4-Stream
port, keeps each of eight channels in its own partition of a shared frame
store, and cuts each channel's stream into overlapping frames. A frame is
windowed on its way into one of two memory-based radix-4 FFT engines. Each
engine unloads its spectrum into its own detector pipeline, which writes one
record per frame into an output queue. The DMA writes the records into
per-channel rings in external memory over a 128-bit AXI4 master. The block
runs in one 80 MHz clock domain with one synchronous active-low reset.

::

   AXI4-Stream --> intake --> frame store --> window --> engine 0 --> detector 0 --+
                    |  ^          ^                 \--> engine 1 --> detector 1 --+
                    v  |          |                                  |             v
                 scheduler -------+ (dispatch)           trigger <---+        DMA --> AXI4
   APB4 --> registers --> every unit (configuration, events, interrupt)

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Contents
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
   * - Result DMA
     - ``hth_dma``
     - Output queues, rings, AXI4 write master
   * - Registers
     - ``hth_regs``
     - APB4 slave, shadow and committed sets, counters, events, interrupt

The interfaces between units are described in :doc:`arch/internal`, and
each unit's design in its own section:

.. toctree::
   :maxdepth: 1

   arch/internal
   arch/input
   arch/engine
   arch/sched
   arch/output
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
     - Per engine two sets of 8 banks of 512 words of 36 bits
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

Budgets
-------

Admission charges each trace frame ``S * (N/8 + 16) + 32`` engine cycles and
each raw frame ``3N/8`` more for its longer unload. The 16 is the largest
stage gap the design allows (the engine's is 8), and the 32 covers the wheel
wait, the request and the stream latency to the first window product, which
is 43 cycles at most. Two engines give 131,072 cycles per 65,536-cycle
window, and admission is to keep the reserved load within 90% of that
(117,964 cycles). One channel at 80 MS/s, 4096 points and 50% overlap needs a
frame every 2,048 cycles, or 33 frames a window with one frame of margin,
which is 105,600 cycles or 80.6% of the engines.

.. list-table::
   :header-rows: 1

   * - N
     - Stages
     - Measured engine cycles (``make test-eng_fft``, plus 27 cycles of the
       real stream latency)
     - Charged cost (cycles)
     - Frames a window within 90%
   * - 64
     - 3
     - 96
     - 104
     - 1134
   * - 256
     - 4
     - 209
     - 224
     - 526
   * - 1024
     - 5
     - 730
     - 752
     - 156
   * - 4096
     - 6
     - 3171
     - 3200
     - 36
