=====================================
Depth decompressor (``thb_zdecomp``)
=====================================

1. Structure
============

The decompressor rebuilds a 256-byte depth block from its code and payload,
checks the payload, and returns four beats with the requested line first. Its
ports, latency limit and rate are those of the depth codec specification,
Section 10.2. The unit runs on ``clk`` and resets synchronously on ``rst_n``.
Only the handshake and pipeline valid state is reset.

A block passes through three stages. The input stage takes the whole
payload of a block in one cycle into one 2048-bit register. The decode stage reads the whole payload in
one cycle and stores the block in a form that every pixel can use directly:
the reference values and differentials of up to eight tiles or subtiles, a
plane-B bit and a correction sum for each of the 128 pixel positions, and the
offset bounds. Then 32 pixel lanes rebuild one output beat per cycle, in
output order, over four cycles. A block holds the decode register for exactly
these four cycles, which sets the rate of one block every four cycles.

Every check result is known when the fourth beat has been rebuilt. Beats are
written to an 8-entry beat FIFO, and the verdict is written to a 4-entry
verdict FIFO with the fourth beat. The first three beats of a block leave as
soon as they are in the beat FIFO, and the fourth leaves only when its verdict
is at the head of the verdict FIFO, so the output poison and the zeroing of
the last beat of a poisoned block are driven from registers. The L2 slice
installs a block only after its fourth beat, so it never uses the data of a
block that failed. The verdict also records whether any payload sector
arrived poisoned or the code is ``POISON``, and ``m_check_fail`` is raised
with the last beat of a failed block without either. The slice logs such a block as a
decompressor error, while a poisoned payload was already logged by the memory
interface. A beat is issued to the lanes only when the beat FIFO has room for
it and for every beat already in the lanes, so the lanes never stall.

With the parameter ``WHOLE_VERDICT`` set, every beat of a block waits until
the verdict of its block is at the head of the verdict FIFO, and every beat
carries the verdict on ``m_poison`` and is zero when the block failed. The L2
slice sets it, because it answers the read that caused a fill from the first
two beats before the fourth one leaves. The parameters are listed below.

.. list-table:: Parameters
   :header-rows: 1
   :widths: 24 12 64

   * - Parameter
     - Default
     - Meaning
   * - ``TAG_WIDTH``
     - 8
     - Width of the tag carried from ``s_tag`` to ``m_tag``
   * - ``WHOLE_VERDICT``
     - 0
     - 0: only the fourth beat waits for the verdict and carries it.
       1: every beat waits for the verdict and carries it

Every lane keeps its own copy of the beat select and the block mode, and the
beat FIFO is split into 16 slices of 32 bits with their own pointers. A single
register would otherwise drive several thousand mux selects. The synthesis
script keeps these copies as separate instances so that they are not merged.

The RTL is split into the modules listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 10 62

   * - Module
     - Instances
     - Contents
   * - ``thb_zdecomp``
     - 1
     - Input stage, decode register, lane controls, packing, verdict and
       output FIFOs
   * - ``thb_zdecomp_code``
     - 1
     - Code validity, sector count and beat count
   * - ``thb_zdecomp_decode``
     - 1
     - Record placement, pixel grid, offset bounds, poison and padding checks
   * - ``thb_zdecomp_tile``
     - 2
     - 8 by 8 record fields and tile break points
   * - ``thb_zdecomp_subtile``
     - 8
     - 4 by 4 records and PX_4X4 slots, with ``thb_zbp_decode``
   * - ``thb_zdecomp_ref``
     - 30
     - Reference field to value (implied ones, D16 zero bits)
   * - ``thb_zdecomp_count``
     - 10
     - Correction map and the correction sums of both planes
   * - ``thb_zdecomp_lane``
     - 32
     - Operands and sum of one pixel, range check
   * - ``thb_zdecomp_lane_ctl``
     - 32
     - The lane's own copies of the beat select and block mode

2. Reconstruction
=================

A plane pixel at (x, y) in the frame of its plane is rebuilt in closed form as
the reference value plus x times Dx, plus y times Dy, plus the number of
correction bits on the traversal path. The path runs down the reference
column and then along the row, so its correction sum is a prefix count of one
edge column and one row of the correction map. The decode stage forms both
planes' sums for every pixel and keeps the one of the plane that holds the
pixel. The lane adds the four terms in 34 bits, so every carry and borrow of
the traversal is seen by the range check.

A CLEAR block returns the clear value in every pixel, and for D24 this is the
whole 32-bit value, so a clear value with a non-zero upper byte comes back
unchanged. A RAW block returns its payload.

A depth-offset pixel is rebuilt as zmin plus the distance or zmax minus the
distance. Both checks of the offset modes reduce to one comparison per pixel,
the distance against zmax minus zmin, which is formed in the decode stage.

Each consistency check is made in the stage listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Check
     - Stage
   * - Code valid for the format
     - Input (code table), applied in decode
   * - Poison of the payload sectors
     - Decode
   * - Padding, slot pad, tile bit 25, D16 reference bits
     - Decode
   * - Break points
     - Decode
   * - Plane pixel in 0 to 2^W - 1
     - Lane sum, every pixel
   * - zmin not above zmax
     - Decode
   * - Offset distance within zmax minus zmin
     - Lane operands, every pixel

3. Pipeline and latency
=======================

The stages of a block accepted in cycle t1 are listed below, for a block
that finds the decode register free.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Stage
     - Cycles
     - Work
   * - Input
     - t1
     - Block written into the payload register
   * - Decode
     - t1 + 1
     - Fields, break points, correction sums, block checks
   * - Lane operands
     - t1 + 2 to t1 + 5
     - One beat per cycle: plane selection, x Dx and y Dy, offsets
   * - Lane sum
     - t1 + 3 to t1 + 6
     - Sum and range check
   * - Beat FIFO write
     - t1 + 4 to t1 + 7
     - Packing, verdict formed with the fourth beat
   * - Verdict FIFO write
     - t1 + 7
     - Verdict of the block registered
   * - Output
     - t1 + 5 to t1 + 8
     - Four beats on consecutive cycles, the last with the verdict

The first output beat is therefore valid in cycle t1 + 5 for every code and
format, and the last in cycle t1 + 8, against the limit of t1 + 9 set by the
depth codec specification. With ``WHOLE_VERDICT`` set, the four beats leave
in cycles t1 + 8 to t1 + 11, the first one with the verdict of the block, which
is still within the limit.

4. Timing
=========

The unit is synthesized and timed with the other units by ``make synth``,
which runs the OpenROAD flow through floorplan with the settings and
constraints shared by the whole block. No run of the unit has finished
yet, as the Known Issues datasheet records.

``m_poison`` and the zeroing of ``m_data`` come from the head of the verdict
FIFO, a 4-to-1 select of registers gated by the last flag of the beat FIFO
head, which drives the 512 data gates.

The lane control copies and the beat FIFO slices each hold their own copy of
a high-fanout register. The block that loads the lane control copies carries
a ``keep`` attribute, so the flow keeps all 32 copies when it flattens the
design (``make synth SYNTH_UNITS=thb_zdecomp``).
