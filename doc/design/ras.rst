=========================
RAS Unit Datasheet
=========================

.. sectnum::

Structure
=========

``thb_ras`` is the APB4 register unit of Thornbury-L2. It holds every
register of the register map in the interface datasheet, drives the run-time
configuration of the other units, broadcasts the surface table to the four
slices, runs the maintenance handshake with them and merges the error events
of the four slices and eight clusters. It runs on ``clk`` and resets
synchronously on ``rst_n``. Every register is reset, and the record queue is
the only storage without a reset.

The unit is split into the modules listed below.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - ``thb_ras``
     - APB timing, address decode, read data, configuration, quarantine
       window and interrupt registers
   * - ``thb_ras_maint``
     - Maintenance command and range registers, status and the handshake
       with the slices
   * - ``thb_ras_surf``
     - The 16 surface entries and the broadcast register
   * - ``thb_ras_err``
     - Event capture, corrected and uncorrected counters, first-error record
       and the 32-entry record queue
   * - ``thb_ras_count``
     - The 16 counters of the source groups (``GROUP_CE_COUNT``,
       ``GROUP_UE_COUNT``)

Ports
=====

The APB and ``irq`` ports are those of the interface datasheet. The ports
towards the other units are listed below. Widths and fields are the
``THB_CFG_*``, ``THB_SURF_*``, ``THB_MAINT_*`` and ``THB_EVT_*`` definitions
of ``rtl/thb_defs.vh``.

.. list-table:: Unit ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``cfg_wcb_idle``, ``cfg_retry``, ``cfg_timeout``
     - out
     - 16, 4, 16
     - ``WCB_IDLE``, ``MEM_RETRY`` and ``MEM_TIMEOUT`` fields
   * - ``cfg_scrub_enable``, ``cfg_scrub_interval``
     - out
     - 1, 24
     - ``SCRUB_CTRL`` fields
   * - ``m_surf_wr_valid``, ``m_surf_wr_index``, ``m_surf_wr_data``
     - out
     - 1, 4, ``THB_SURF_W``
     - One-cycle broadcast of a whole surface entry to every slice
   * - ``m_maint_valid``, ``s_maint_ready``
     - out, in
     - 4, 4
     - Maintenance command handshake, one pair per slice
   * - ``m_maint_op``, ``m_maint_start``, ``m_maint_end``, ``m_maint_surface``
     - out
     - 3, 40, 40, 4
     - Command shared by the four handshakes, held while any is pending
   * - ``s_maint_done``, ``s_maint_err``
     - in
     - 4, 4
     - One-cycle completion of a slice, and a failed write of the command
   * - ``s_evt_valid``, ``s_evt_data``
     - in
     - 13, 13 x ``THB_EVT_W``
     - Error events, slices 0 to 3 at indices 0 to 3, clusters 0 to 7 at
       indices 4 to 11 and the crossbar at index 12
   * - ``s_quar_valid``, ``s_quar_whole``, ``s_quar_entry``
     - in
     - 4 x 16, 4, 4 x 16 x 35
     - Quarantine tables of the slices, read through the quarantine window
   * - ``m_quar_clear_valid``, ``m_quar_clear_entries``, ``m_quar_clear_whole``
     - out
     - 4, 16, 1
     - One-cycle clear of a slice's quarantine entries or of its whole state
   * - ``init_done``
     - in
     - 1
     - AND of the initialization flags of every unit

APB Timing
==========

Read data and ``PSLVERR`` are computed in the setup phase and registered, so
they leave the unit from flops during the access phase and hold until the
next setup phase. A write takes effect at the rising edge that ends its
access phase. ``PREADY`` is a register that is low in reset and high from
the first rising edge after it. A setup phase in the first cycle after reset
is therefore followed by a zero-wait access phase. A transfer whose setup
phase was seen during reset gets one wait state.

A register is written only in the bytes whose strobe is set. For the
registers without fields the rules below apply.

.. list-table:: Writes to registers without fields
   :header-rows: 1

   * - Register
     - Effect of a write
   * - ``CE_COUNT``, ``UE_COUNT``
     - Cleared by a write with at least one strobe set, whatever the data
   * - ``ERRQ_POP``
     - The head record is removed by a write with at least one strobe set.
       The same write to an empty queue clears the dropped count
   * - ``FIRST_ERR_INFO``
     - The record is cleared by bit 31 with strobe 3
   * - ``QUAR_CLEAR``
     - The strobed bits are sent to the slice, even when all are zero

Surface Table
=============

An entry is kept as the 116-bit ``THB_SURF_*`` record, so a register read
assembles its fields and a write replaces the strobed fields. Every write to
a mapped register of an entry, with or without strobes, is followed in the
next cycle by a one-cycle broadcast of the whole updated entry. An entry
with format 3 keeps its enable bit as written and is broadcast with enable
clear.

Maintenance
===========

A write to ``MAINT_CMD`` with bit 31 and strobe 3 set starts a command when
none is busy. The command fields of that write, and the range registers as
they stand, are copied into the command registers that drive the slices.
``m_maint_valid`` then rises for all four slices and each falls when its
slice accepts. The command is complete in the cycle where every slice has
given ``s_maint_done``, which may come in the cycle of its acceptance or
later. At that edge busy falls, ``MAINT_STATUS`` done is set, bit 2 is set
when any slice gave ``s_maint_err`` during the command, and ``IRQ_STATUS``
bit 3 is set. A start while busy is ignored together with the command
fields of the same write. Op codes 0 and 7 are sent like any other, and the
slice decides what they do.

Error Events
============

Events are registered on entry, because they come from units spread over the
die. An event presented in cycle ``t`` is applied at the rising edge that
ends cycle ``t+1``. At that edge register writes take effect first and the
events of the cycle follow, in source index order, so a clear and new events
at the same edge leave the new events counted and recorded.

All events of a cycle are merged at once. Both counters add the number of
events of their severity and saturate at 0xFFFF_FFFF. The first-error record
takes the lowest-index event when it is empty. The queue accepts as many
events as it has free entries at the start of the cycle. An entry freed by a
pop at the same edge is offered in the next cycle. The remaining events are
added to the saturating dropped count and set ``IRQ_STATUS`` bit 2. The unit
field of a record is the slice number for indices 0 to 3, 8 plus the
cluster number for indices 4 to 11, and 4 for the crossbar at index 12.
``ERRQ_ADDR_*`` and ``ERRQ_INFO`` read zero while the queue is empty. Any
registered event of source 15 (transit RAM control field, fatal) sets
``IRQ_STATUS`` bit 5 at the same edge as the counters, whichever input it
came from and whether or not the queue had room for it.

The counter adders take a 4-bit count of the registered events, so each
counter update is a 4-bit add and a 28-bit increment. The group counters
in ``thb_ras_count`` take the events from the capture registers of
``thb_ras_err``, so they are updated at the same edge as the totals. Each group counter takes the count of the events
whose source code decodes to its group and severity, and a write with any
strobe set to one counter clears that counter only. Sources 14 and 15 count
in group 7, whose counters are the last two words of the counter window
(0x0378 and 0x037C), so every word of the window is mapped. The queue write
is a prefix count of the valid events, a 5-bit add to the tail pointer and a
13-input select per entry.

Quarantine
==========

The quarantine tables live in the slices. The unit reads them from the
``s_quar_*`` inputs and sends ``QUAR_CLEAR`` writes on the ``m_quar_clear_*``
outputs. An entry on ``s_quar_entry`` holds address bits 39:7 in bits 34:2,
the whole-block flag in bit 1 and the set flag in bit 0. ``IRQ_STATUS`` bit
4 is set when any bit of ``s_quar_whole`` rises. The slices drive these
inputs from their own tables (L2 Slice Datasheet, Section Errors). A clear
is applied in the slice one cycle after the APB write that sends it.

Verification
============

The unit test ``dv/unit/ras`` drives an APB host with random addresses,
strobes, data and gaps, and checks every read against a reference model
built from a register table written from the interface datasheet. It covers
reset values in random order, access types (all ones then zeros to every
register), unmapped addresses in both directions, surface broadcasts,
quarantine reads and clears, maintenance with four slice models of random
readiness, latency and error, and event bursts on all thirteen event inputs
with the counters, group counters, first-error record, queue contents,
dropped count and ``irq`` checked. The source codes of the events are drawn
from all 16 values, so codes without a group are included. It runs six reset
epochs with a reset in the middle of traffic and an access in the first
cycle after every reset. A directed set of records then checks group 7 and
``IRQ_STATUS`` bit 5 against values written out from the datasheet: a
corrected and an uncorrected record of source 14 and a record of source 15
from the crossbar input (unit 4, with its ``GROUP_CE_COUNT``,
``GROUP_UE_COUNT``, ``ERRQ_INFO`` and ``irq`` with only bit 5 enabled), and a
record of source 15 from a slice. The dropped count is driven to saturation, and the
event counters and group counters are preset close to saturation through
the hierarchy. The bound checker ``thb_ras_chk`` asserts the APB rules and
the maintenance handshake.

Before any transfer the test compares the C header ``include/thb_regs.h``
with its register table (every offset, the identification values and the
field masks) and with the maintenance, error source, source group, format
and code encodings of ``rtl/thb_defs.vh``. The header's values reach the
test through ``dv/unit/ras/thb_regs.svh``, a copy of the header as Verilog macros kept by
hand line for line, so a change to the header must be made in both files.

The saturation of the event counters by real events (2\ :sup:`32` events) is
not simulated.
