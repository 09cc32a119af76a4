Registers
=========

The register block (``hth_regs``) is the APB4 slave. It holds every channel's
enable, static fields, shadow and committed sets, reservation fields, event
bits and counters, checks enables and commits, and forwards coefficient and
mask writes. The register map and its rules are those of the interface
specification. This page covers how the block implements them.

Access timing
-------------

The block serves one access at a time. It latches the transfer in the first
cycle of the access phase, gathers the addressed channel's fields in the
second, runs the checks in the third and executes in the fourth. ``PREADY``
rises in the fifth cycle of the access phase for a register access. A
coefficient or mask write waits in addition for ``i_coef_wr_ready`` or
``i_mask_wr_ready``, and an assertion requires that to come within 24 cycles,
so every access completes within 32 cycles. ``PREADY`` is low while
``i_rst_n`` is low.

Enable and commit
-----------------

A write to ``CTRL`` is checked as a whole, and a refused write changes nothing
and sets ``CFG_ERR``.

.. list-table::
   :header-rows: 1

   * - Write
     - Channel
     - Effect
   * - COMMIT
     - disabled
     - The shadow set is copied at once and ``o_rearm`` pulses
   * - COMMIT
     - enabled
     - ``o_commit_req`` rises and stays high until ``i_commit_ack``, which
       copies the shadow set on the same edge. ``o_rearm`` pulses one cycle
       later
   * - ENABLE 0 to 1
     - disabled
     - ``o_ch_reset`` and ``o_rearm`` pulse, the counters and ``CONS_IDX``
       are cleared
   * - ENABLE and COMMIT together
     - disabled
     - The commit is applied first and the enable is checked against the new
       set
   * - ENABLE 1 to 0
     - enabled
     - A pending commit is applied at once, as on a disabled channel
   * - RESTART
     - any
     - ``o_restart_req`` pulses

A commit is checked on the shadow set and an enable on the committed set. The
partition overlap check compares the frame store and trace store partitions
with those of every other enabled channel.

Table and mask writes
---------------------

A write to the table or mask region is forwarded as ``coef_wr_t`` or
``mask_wr_t`` with the pair index, the whole data word and a two-bit
``entry_en``. Bit 0 enables entry 2i and is set when strobes 1:0 are both
set, and bit 1 enables entry 2i+1 in the same way from strobes 3:2. The
window unit and the trace store write only the enabled entries through the
RAM bit masks. A write that enables no entry is not forwarded and completes
without an error. The in-use check of a coefficient write looks only at the
enabled entries.

Events and counters
-------------------

Each unit's ``ch_evt_t`` reaches the event bits and counters one cycle after
the pulse. The counters add the events of all four units in a cycle, so two
events in one cycle count twice, and they wrap at 32 bits. A set wins over a
write-1-to-clear in the same cycle. ``o_irq`` is registered.

.. list-table::
   :header-rows: 1

   * - Event bit
     - Source
   * - REC_DONE, TRIGGER, SAMPLE_DROP, REC_DROP, AXI_ERR, DISCARD
     - The field of the same meaning from any unit
   * - FRAME_DROP
     - A nonzero ``frame_drop`` from any unit
   * - CFG_ERR
     - ``cfg_err`` from any unit, a refused enable or commit, and a refused
       table write (on every channel that uses the entries)
   * - ADM_REFUSED, CAP_DONE, CAP_SKIPPED
     - Nothing, see Not built

``STATUS.ARMED`` reads 1 while the channel is enabled, its committed ARM is 1
and ``i_fired`` is low. A write to a read-only register in the map completes
without an error and changes nothing.

Not built
---------

The following need signals that the units do not provide yet:

- ``STATUS.DRAINING`` and ``CH_STATE`` bits 15:8 read 0, and a disabled
  channel accepts static writes and an enable at once. Draining needs a
  per-channel retired indication from the engines, detectors and DMA.
- Admission is not built. ``ADM_USED`` reads 0, reservation writes are always
  accepted and ``ADM_REFUSED`` is never set.
- ``CAP_DONE``, ``CAP_SKIPPED`` and ``STATUS.CAPTURE_ACTIVE`` have no source,
  because ``ch_evt_t`` carries no capture events and no unit reports an
  active capture.

Testbench
---------

``dv/units/sched/tb_regs.sv`` checks the reset values, ID, VERSION, the COST
table (computed from the cost formula), unmapped addresses, reserved bits and
strobes, refused enables and commits for every check that the specification
lists, pending commits and their acknowledge, shadow and static writes that
are refused, partition overlap, coefficient writes to entries in use by the
committed and the pending set, mask writes, single-entry coefficient and
mask writes for every strobe pattern that enables one entry or none, writes
to read-only registers, counters with events from several
units in one cycle, the interrupt, set-over-clear of event bits and the
clearing of counters on enable. Run it with ``make test-regs_rules``, which
reports ``regs_access_max``, the longest access in cycles (target 32 or less).
The top-level register tests are separate.
