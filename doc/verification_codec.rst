==============================
Depth codec verification
==============================

1. Reference model
==================

The package ``thb_zcodec_ref_pkg`` (``dv/model/thb_zcodec_ref_pkg.sv``) is
the reference for both codec units. It was written from the depth codec
specification alone, without the RTL, and follows the text step by step with
plain loops: corner frames, steps, anchors, the greedy partition, the
reference fields with implied ones, the correction order and every layout.
Blocks and payloads are 2048-bit vectors in which bit n is bit n mod 8 of byte
n div 8, so beat b is bits 512b to 512b+511.

The model provides the functions listed below.

.. table:: Model functions

   =================  =========================================================
   Function           Result
   =================  =========================================================
   ``encode``         code, sector count k, payload and per-sector poison of a
                      block, format, clear value and sector poison
   ``decode``         block, check failure and the failed check items (1 to 6)
                      of a code, format, clear value, payload and poison
   ``code_sectors``   k of a code and format, 0 for an invalid code
   ``code_valid``     whether a code is valid for a format
   ``layout_mask``    payload bits that a code's layout covers
   =================  =========================================================

The model takes the reading listed for each question below, and the codec
specification states each reading. A unit that disagrees with a reading is
reported as failing.

.. table:: Readings of the specification

   ===  =====================================================================
   No.  Reading
   ===  =====================================================================
   1    A D24 CLEAR block decodes to the whole 32-bit clear value as given on
        ``s_clear``. The rule that decoded D24 words have a zero upper byte
        applies to the plane and offset modes.
   2    Check item 3 covers every payload bit inside the first k sectors that
        no layout field covers, including the tail of a D24 P1_8X8 or P2_8X8
        sector and the tail after an offset layout.
   3    A block that arrives with poison is RAW with its data exactly as
        received, poisoned sectors included.
   4    The decompressor's ``m_last`` marks the fourth beat sent, which is
        block beat 1 when ``s_line`` is 1.
   5    A tile field with e(0) = 1 and a subtile sequence with a(0) = 1 are
        valid, although the greedy encoder never produces them.
   6    The four-beat decompressor input is D16 OFS12 (seven sectors). OFS16
        is invalid for D16.
   ===  =====================================================================

2. Test inputs
==============

The testbenches build their inputs at run time from the packages
``thb_zraster_pkg`` (``dv/common``) and ``thb_zcodec_stim_pkg``
(``dv/model``). Every directed block names the codes it was built to reach,
and a testbench stops before driving anything if the model's choice misses
that purpose, so a wrong stimulus or a model fault cannot pass silently.

.. table:: Block kinds

   =============  ============================================================
   Kind           Contents
   =============  ============================================================
   raster         random triangles drawn over a 4 by 4 block surface with the
                  depth interpolated in 16 fraction bits and then rounded or
                  truncated, at large, medium and small triangle sizes, with
                  and without a depth test, for D16, D24 and D32F
   clear          the clear value everywhere (D24 also with a non-zero upper
                  byte, D16 with non-zero upper clear bits), and one pixel off
   constant       one value everywhere, and a D24 block with a stencil byte
   plane          one plane per tile grown from each corner, and subtile
                  planes with their own references
   two-plane      two planes per tile or subtile on a random monotone
                  partition, d = 0 and d = 1
   corner-edge    an edge through two corners, which fits d = 1 only (main
                  diagonal) or d = 0 only (other diagonal), 8 by 8 and 4 by 4
   d16-jump       D16 tiles with full-range jumps in either half (a row of
                  65535, 0, 1, 2 and similar), which wrap to small steps in
                  16 bits
   d32f-pattern   negative floats, NaN and infinity patterns, values around
                  the sign boundary, and random patterns
   noise          random words
   limit-in/out   largest differentials of every plane field (20, 14 and
                  15 bits) one step inside and outside, D24 reference fields
                  at 0xE00000 and 0xDFFFFF (21 bits), 0xC00000 and 0xBFFFFF
                  (22 bits), and offsets of 2047 and 2048 (OFS12) and of
                  32767 and 32768 (OFS16) from zmin and from zmax
   poison         blocks with one or more poisoned sectors
   format3        the reserved format
   =============  ============================================================

The decompressor testbench also corrupts the model payloads of every second
directed or raster block, as listed below. A corruption for items 1 to 6 is
kept only when the model reports that item and no other, and a corruption
of item 0 must leave the model's result unchanged.

.. table:: Corruptions

   ====  ====================================================================
   Item  Corruption
   ====  ====================================================================
   0     data and poison in the unused upper sector of the last beat (must not
         poison)
   1     reserved code, code marked with a dash, non-RAW code under format 3,
         POISON
   2     poison on a payload sector
   3     a padding bit, bit 25 of a tile break-point field, a D16 reference
         bit above bit 15
   4     tile field with s = 0 and e(0) = 0, a rising e(k), s = 1 with e(7) = 7,
         subtile index 0, 69 or 70 to 126
   5     a differential set to its largest or smallest value, so a pixel
         leaves the value range
   6     zmin above zmax, or a distance past the other bound
   7     one to three random bit flips in the payload, and now and then a
         random code (judged by the model alone)
   8     a tile field with s = 0 and e(0) = 1 or with s = 1, or a subtile
         index 1 to 4 (judged by the model alone)
   ====  ====================================================================

3. Testbenches
==============

3.1 Compressor
--------------

``tb_zcomp`` drives ``thb_zcomp`` and compares every output block with the
model: code, sector count, every beat's data and poison, beat index, last
flag and tag. It runs the phases listed below, on the seeds in
``dv/unit/zcomp/seeds``.

.. table:: Compressor phases

   ==============  ===========================================================
   Phase           Traffic
   ==============  ===========================================================
   directed        every directed block back to back, output always ready
   random          every block in random order with random input gaps and
                   random output back-pressure
   rate            96 back-to-back raster blocks of each format with the
                   output always ready, measuring blocks per cycle
   reset           reset while blocks are in flight, then a beat in the first
                   cycle after reset
   ==============  ===========================================================

The testbench also checks that outputs hold while ``m_ready`` is low, that
``s_ready`` and ``m_valid`` are low during reset, that ``s_ready`` stays high
with back-to-back input and a ready output, and that the latency from the
last input beat to the first output beat is one fixed value. The first-beat
fields carry random values on beats 1 to 3.

3.2 Decompressor
----------------

``tb_zdecomp`` drives ``thb_zdecomp`` with the model's payload of every
block, the corrupted payloads and every invalid code and POISON under every
format, each with a random ``s_line``. Every block must come back as the
model decodes it, in the beat order that ``s_line`` selects, with ``m_last``
on the fourth beat sent, and poisoned with zero data exactly when the
model's check fails. A model payload and a payload changed only outside its
first k sectors must also come back equal to the original block. Sectors
past k and the first-beat fields on later beats carry random values. The
testbench stops before any traffic if a valid code of a format has no model
payload or if a corruption target from 0 to 6 has no payload.

.. table:: Decompressor phases

   ==============  ===========================================================
   Phase           Traffic
   ==============  ===========================================================
   all items       every item back to back, output always ready
   latency         six blocks of each code and format alone, every second one
                   offered after a gap, checking the first output beat
                   against t1 + 9 and four beats on consecutive cycles
   rate            24 back-to-back blocks of each code and format
   random          every item with random gaps and back-pressure
   reset           reset while blocks are in flight, then a block offered in
                   the first cycle after reset
   ==============  ===========================================================

3.3 Round trip
--------------

``tb_zcodec_rt`` connects ``thb_zcomp`` to ``thb_zdecomp`` directly. The code,
payload, poison and tag pass from one unit to the other, and the format,
clear value and ``s_line`` of each block are looked up by its tag. The
stimulus is six rasterized surfaces of 4 by 4 blocks per format, two at each
triangle size (large, medium and small). Every compressed block must carry
the model's code and payload, and every decoded block must equal the
original. The surfaces run twice, once back to back with the output always
ready and once with random input gaps and output back-pressure. The first
pass measures the rate at the decompressor output and prints the payload
size of every surface against raw. The 4-bit codes are held in metadata and
are not counted in that size.

Both unit testbenches also pass every generated block through the model's
encoder and decoder before any traffic and stop if a block does not come
back unchanged. This checks the model against itself.

3.4 Initial values
------------------

The tests run with random initial values, so every testbench variable is
assigned before its first use. A variable declared with an initializer inside
an ``initial`` or ``always`` block is static and is initialized once, at time
zero, so none is declared that way. The fault that stopped ``tb_zcomp`` on
seed 3 and ``tb_zdecomp`` at its first block was of this kind. The input
monitor of ``tb_zdecomp`` took the block being received from a variable
initialized once from an empty queue, so it counted the wrong number of
beats. In ``tb_zcomp`` the check that each generated case reaches the codes
it was built for ran once on a random value, so on seeds 1 and 2 it had never
checked anything. It now runs on every case and every case passes.

3.5 Failing cases
-----------------

On a mismatch a testbench prints the case and writes it to
``build/zcodec/cases/<test>_<n>.txt``: the block or payload as eight sector
lines (each sector as a 256-bit number, most significant byte first), the
code, format, clear value, ``s_line`` and poison, the model's result and what
the unit returned. The plus-argument ``+max_errors=N`` lets ``tb_zcomp`` and
``tb_zdecomp`` collect up to N cases before they stop.

4. Measured results
===================

Every test was built and run from the repository root with the commands of
the unit-test convention, shown below for ``tb_zdecomp`` on seed 1.

.. code-block:: sh

   verilator --binary --timing --assert -Wno-fatal --x-assign unique \
     --x-initial unique +incdir+rtl -f dv/unit/zdecomp/test.f \
     --top-module tb_zdecomp -Mdir build/zcodec2/zdecomp
   build/zcodec2/zdecomp/Vtb_zdecomp +verilator+rand+reset+2 +verilator+seed+1

The results per test are listed below. The run time is the wall time of one
seed.

.. table:: Test results

   =============  =========  ======  ========  ================================
   Test           Seeds      Result  Run time  Bound checkers
   =============  =========  ======  ========  ================================
   tb_zcomp       1 to 5     pass    3 s       thb_zcomp_chk
   tb_zdecomp     1 to 5     pass    5 s       thb_zdecomp_chk, thb_fifo_chk
   tb_zcodec_rt   1 to 3     pass    1 s       all three
   =============  =========  ======  ========  ================================

4.1 Compressor
--------------

Every block of every seed was equal to the model (code, k, payload, poison,
beat order and tag). The rate and latency were the same on every seed.

.. table:: Compressor rate and latency

   ======  ============  ======  ============================================
   Format  Blocks/cycle  Target  Latency, last input beat to first output
   ======  ============  ======  ============================================
   D16     0.2500        0.2500  10 cycles
   D24     0.2500        0.2500  10 cycles
   D32F    0.2500        0.2500  10 cycles
   ======  ============  ======  ============================================

The latency was the same for all 629 blocks measured with the output always
ready. ``s_ready`` stayed high through every back-to-back run. In the reset
rounds the beat offered in the first cycle after reset was not taken in
that cycle and was taken later, which the specification allows.

The codes chosen by the model over seed 1 are listed below.

.. table:: Codes over seed 1

   ======  =================================================================
   Format  Blocks per code
   ======  =================================================================
   D16     RAW 103, CLEAR 109, P1_8X8 73, P2_8X8 62, P1_4X4 40, PX_4X4 58,
           OFS12 64
   D24     RAW 183, CLEAR 88, P1_8X8 71, P2_8X8 47, P1_4X4 42, PX_4X4 53,
           OFS12 30, OFS16 12
   D32F    RAW 169, CLEAR 52, OFS12 83, OFS16 71
   ======  =================================================================

4.2 Decompressor
----------------

Every block of every seed came back as the model decodes it, and every model
payload came back equal to the original block. On seed 1 the testbench sent
629 model payloads and 1383 corrupted or invalid ones, 5909 blocks in all
phases, of which 3243 were poisoned. The corrupted payloads of seed 1 per
target were: 150 outside the payload, 306 for item 1, 243 for item 2, 114
for item 3, 53 for item 4, 66 for item 5, 50 for item 6, 306 random and 51
rare partitions.

The decompressor takes a whole block in one cycle (t1). On seed 1 the first
output beat was valid 5 cycles after t1 for every code and format, valid or
not, which is 4 cycles inside the limit of t1 + 9, and every code and format
ran at 0.2500 blocks a cycle.

4.3 Round trip
--------------

Every compressed block of seeds 1 to 3 carried the model's code and payload,
and every decoded block equalled the original, in both passes. With
back-to-back input neither the compressor input nor the decompressor input
stalled, so the pair sustained one block every four cycles. The first
decoded beats of the 288 blocks of the first pass were 0.2493 blocks per
cycle apart on average. The first decoded beat follows the last compressed
beat, so a block that compresses to more beats than the one before it
leaves later, and the few cycles of that lag are not recovered within one
pass. The test judges the rate by the stalls and prints this figure.

The payload size of each surface of seed 1 is listed below. A surface is 16
blocks, or 4096 bytes raw, and a sector is 32 bytes.

.. table:: Surface sizes, seed 1

   =======  ======  =========  =====  =======  ==========================================
   Surface  Format  Triangles  Bytes  Of raw   Blocks per code
   =======  ======  =========  =====  =======  ==========================================
   0        D16     3 large    1376   33.6 %   RAW 3, CLEAR 2, P1_8X8 3, P2_8X8 8
   1        D16     4 large    832    20.3 %   RAW 2, CLEAR 10, P2_8X8 3, PX_4X4 1
   2        D16     12 medium  3072   75.0 %   RAW 8, CLEAR 1, P2_8X8 1, PX_4X4 4, OFS12 2
   3        D16     6 medium   1856   45.3 %   RAW 3, CLEAR 4, P2_8X8 4, PX_4X4 3, OFS12 2
   4        D16     35 small   2496   60.9 %   RAW 5, CLEAR 4, P2_8X8 1, PX_4X4 2, OFS12 4
   5        D16     36 small   1600   39.1 %   RAW 5, CLEAR 8, P2_8X8 1, PX_4X4 2
   6        D24     2 large    512    12.5 %   P1_8X8 15, P2_8X8 1
   7        D24     3 large    2400   58.6 %   RAW 9, CLEAR 4, P1_8X8 3
   8        D24     15 medium  3648   89.1 %   RAW 13, P2_8X8 1, OFS12 1, OFS16 1
   9        D24     11 medium  2816   68.8 %   RAW 11, CLEAR 5
   10       D24     25 small   1536   37.5 %   RAW 5, CLEAR 9, OFS12 2
   11       D24     24 small   1952   47.7 %   RAW 6, CLEAR 6, P2_8X8 1, OFS12 3
   12       D32F    2 large    1568   38.3 %   RAW 2, CLEAR 6, OFS12 7, OFS16 1
   13       D32F    2 large    128    3.1 %    CLEAR 15, OFS12 1
   14       D32F    6 medium   2880   70.3 %   RAW 10, CLEAR 4, OFS16 2
   15       D32F    11 medium  3104   75.8 %   RAW 11, CLEAR 3, OFS12 1, OFS16 1
   16       D32F    57 small   3616   88.3 %   RAW 13, CLEAR 1, OFS12 1, OFS16 1
   17       D32F    41 small   3232   78.9 %   RAW 9, OFS12 6, OFS16 1
   =======  ======  =========  =====  =======  ==========================================

The 18 surfaces took 38624 bytes against 73728 raw (52.4 %) on seed 1, 41984
bytes (56.9 %) on seed 2 and 39072 bytes (53.0 %) on seed 3.

4.4 Not run
-----------

The decompressor rate was measured with one code and format at a time. A
back-to-back mix of codes was measured only through the round trip, and
the round trip has no reset phase and no poisoned blocks. No
failing decompressor case was found, so no case file was written. The
compressor and decompressor were not run with the bound checkers removed,
and no coverage was collected. Seeds above 5 were not run.
