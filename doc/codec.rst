=====================
Depth codec
=====================

1. Design
=========

The depth codec stores a 256-byte block of a depth surface in as few 32-byte
sectors as a lossless encoding allows. The compressor ``thb_zcomp`` takes a
block as it is evicted, tries every mode of the block's format in parallel and
keeps the first mode in the preference order that reproduces the block
exactly. It returns a 4-bit block code, the sector count k and the payload,
which occupies the first k sectors of the block in memory. The decompressor
``thb_zdecomp`` takes the code and the k payload sectors, rebuilds the block,
checks that the payload is consistent, and returns the block with the
requested line first. Each unit accepts one block every four cycles.

The plane modes follow the one-plane and two-plane algorithms of "Efficient
Depth Buffer Compression" (Hasselgren and Akenine-Möller), Section 4: a
reference pixel, the traversal of its Figure 6, integer differentials with
one correction bit per pixel, and monotone break points between two planes.
Fast clear and the depth-offset mode follow Sections 3.1 and 3.5 of the same
document. The stored layouts below are the codec's own.

Every rule below is exact. A reference model written from this document must
choose the same code and produce the same payload, bit for bit, as the
compressor, and must flag exactly the payloads the decompressor flags.

2. Blocks, pixels and payloads
==============================

2.1 Formats
-----------

The surface format travels with every block as a 2-bit field.

.. table:: Formats

   ==========  =====  ===========  =========================================
   Name        Value  Value width  Pixel
   ==========  =====  ===========  =========================================
   D16         2'd0   16           16-bit word, 16 by 8 pixels
   D24         2'd1   24           low 24 bits of a 32-bit word, 8 by 8
   D32F        2'd2   32           32-bit word taken as an unsigned integer
   (reserved)  2'd3   none         block is always stored raw
   ==========  =====  ===========  =========================================

The value width W is 16, 24 or 32. A D24 word whose upper byte is not zero
can only be stored as CLEAR or RAW.

2.2 Pixel addresses
-------------------

Row r (0 to 7) of a block is bytes 32r to 32r+31, which is sector r. Words are
little-endian. A D24 or D32F pixel (x, y) with x, y in 0 to 7 is the 32-bit
word at byte 32y + 4x. A D16 pixel (x, y) with x in 0 to 15 and y in 0 to 7 is
the 16-bit word at byte 32y + 2x. The raster index of a pixel is its byte
address divided by the pixel size, so p = 8y + x for D24 and D32F and
p = 16y + x for D16.

A tile is an 8 by 8 group of pixels. D24 and D32F blocks are one tile
(half 0). A D16 block is two tiles: half 0 holds x = 0 to 7 and half 1 holds
x = 8 to 15. Inside a tile, the tile-local column is i = x - 8h for half h and
the row is j = y. Both tiles of a D16 block always use the block's mode.

A tile splits into four 4 by 4 subtiles. Subtile q (0 to 3) of a tile covers
i = 4(q mod 2) to 4(q mod 2)+3 and j = 4(q div 2) to 4(q div 2)+3. Across a
block, subtile t = 4h + q, so a D24 block has subtiles 0 to 3 and a D16 block
has subtiles 0 to 7.

2.3 Beats and payload bits
--------------------------

A block moves as four 64-byte beats in address order, so beat b holds rows 2b
and 2b+1 and sectors 2b and 2b+1. Data bit n of beat b (n = 0 to 511) is bit
n mod 8 of block byte 64b + n div 8.

The payload is a bit string numbered from 0. Payload bit n is bit n mod 8 of
byte n div 8 of the block's storage, so sector s holds payload bits 256s to
256s+255 and beat b holds payload bits 512b to 512b+511. A field of width w at
position P holds its value with the least significant bit at payload bit P.
Signed fields are two's complement. Every payload bit inside the first k
sectors that no layout field covers is padding and must be zero. Sectors from
k onward are not part of the payload.

3. Codes and sizes
==================

The block code is 4 bits. Each code has a fixed sector count k for each
format, listed below. A dash marks a code that is not valid for the format.

.. table:: Block codes and sector counts

   ========  =====  ==============================================  ===  ===  ====
   Code      Value  Mode                                            D16  D24  D32F
   ========  =====  ==============================================  ===  ===  ====
   RAW       4'h0   uncompressed                                    8    8    8
   CLEAR     4'h1   every pixel equals the clear value              0    0    0
   P1_8X8    4'h2   one plane per tile                              1    1    --
   P2_8X8    4'h3   two planes per tile                             2    1    --
   P1_4X4    4'h4   one plane per subtile                           2    1    --
   PX_4X4    4'h5   one or two planes per subtile, 128-bit slots    4    2    --
   OFS12     4'h6   depth offset, 12-bit offsets                    7    4    4
   OFS16     4'h7   depth offset, 16-bit offsets                    --   5    5
   POISON    4'hF   block data lost                                 0    0    0
   ========  =====  ==============================================  ===  ===  ====

Codes 4'h8 to 4'hE are reserved. A reserved code, a code marked with a dash,
and every code but RAW and POISON under format 2'd3 are invalid. RAW under
format 2'd3 has k = 8. An invalid code has k = 0 for transfer purposes
(Section 10.2). The compressor never emits POISON.

RAW is 4'h0, so zeroed metadata reads as raw data.

The payload sizes in bits are listed below, for checking the sector counts.

.. table:: Payload sizes in bits

   ========  ==========  ==========  ==========
   Code      D16         D24         D32F
   ========  ==========  ==========  ==========
   P1_8X8    2 x 127     127         --
   P2_8X8    2 x 192     192         --
   P1_4X4    8 x 64      4 x 64      --
   PX_4X4    8 x 128     4 x 128     --
   OFS12     1568        816         832
   OFS16     --          1072        1088
   RAW       2048        2048        2048
   ========  ==========  ==========  ==========

4. Mode selection
=================

The compressor picks the code as follows.

1. If any sector of the block arrived poisoned, or the format is 2'd3, the
   code is RAW. A poisoned block keeps the poison of each sector (Section 9).
2. Otherwise the code is the first of CLEAR, P1_8X8, P2_8X8, P1_4X4, PX_4X4,
   OFS12, OFS16 that is valid for the format and succeeds by the rules of
   Sections 5 and 6, and RAW if none succeeds.

CLEAR succeeds when every pixel equals the clear value. For D24 and D32F the
whole 32-bit word is compared with the 32-bit clear value. For D16 every
16-bit word is compared with bits 15 to 0 of the clear value.

A plane mode (P1_8X8, P2_8X8, P1_4X4, PX_4X4) succeeds when the format is D16
or D24, every D24 word has a zero upper byte, and every tile or subtile of the
block fits by Section 5.

OFS12 and OFS16 succeed when every D24 word has a zero upper byte and every
pixel fits by Section 6.

5. Plane fitting
================

5.1 Corner frames
-----------------

Plane fitting works on a square region of N by N pixels, which is a tile
(N = 8) or a subtile (N = 4), with local column i and row j from 0 to N-1 and
pixel value z(i, j) taken as an unsigned integer of the value width. A plane
grows from one of the four corners, UL (i = 0, j = 0), UR (i = N-1, j = 0),
LL (i = 0, j = N-1) or LR (i = N-1, j = N-1). The frame of corner K has
coordinates (x, y) with the corner at (0, 0).

.. table:: Corner frames

   ======  ===========  ===========
   Corner  i            j
   ======  ===========  ===========
   UL      x            y
   UR      N-1-x        y
   LL      x            N-1-y
   LR      N-1-x        N-1-y
   ======  ===========  ===========

In the frame of K, w(x, y) is the value of the pixel at the matching (i, j).
The reference pixel of K is w(0, 0). The reference column is x = 0. A plane
is traversed as in Figure 6 of the reference document: down the reference
column, then along each row away from it. All arithmetic in this section is
on exact signed integers.

The steps of the frame are defined below.

* A horizontal step at (x, y), x >= 1, is h(x, y) = w(x, y) - w(x-1, y).
* A vertical step at y >= 1 is v(y) = w(0, y) - w(0, y-1).
* The anchors are hA = h(1, 0) and vA = v(1).

5.2 Reconstruction
------------------

A plane of corner K covers a region R that contains (0, 0), and in which every
pixel (x, y) with x >= 1 has (x-1, y) in R and every pixel (0, y) with y >= 1
has (0, y-1) in R. The plane holds the reference value w(0, 0), two
differentials Dx and Dy, and one correction bit c(x, y) for every pixel of R
except the reference pixel. The pixels of R are rebuilt by the rules below.

* w(0, y) = w(0, y-1) + Dy + c(0, y) for y >= 1.
* w(x, y) = w(x-1, y) + Dx + c(x, y) for x >= 1.

The encoder sets Dx to the smallest horizontal step in R and Dy to the
smallest vertical step in R, and sets every correction bit to the step minus
the differential. This is lossless exactly when the horizontal steps in R
differ by at most 1 and the vertical steps in R differ by at most 1. A
differential with no step in R is 0. These are the sticky correction flags of
the reference document stated as a minimum: a differential that carries an
embedded correction is lowered by one and every correction bit is inverted.

5.3 One plane
-------------

A one-plane fit always uses corner UL and the whole region. It succeeds when
all of the following hold.

* The horizontal steps of the region differ by at most 1.
* The vertical steps v(1) to v(N-1) differ by at most 1.
* Dx and Dy fit their signed fields (Section 7).
* The reference value fits its field (Section 5.6).

5.4 Two planes
--------------

A two-plane fit uses one of two diagonal configurations, given by the bit d.
With d = 0, plane A grows from UL and plane B from LR. With d = 1, plane A
grows from UR and plane B from LL. Plane A always starts on row 0.

The partition is a sequence a(0) to a(N-1), where a(j) is the number of
pixels of row j that belong to plane A, counted from plane A's side. Pixel
(x, j) in A's frame is in plane A when x < a(j), and in plane B otherwise. A
valid partition has a(0) >= 1 (A's reference pixel is in A),
a(N-1) <= N-1 (B's reference pixel is in B) and is non-increasing,
a(j+1) <= a(j). In tile columns, the boundary x-coordinate a(j) falls from the
top row down for d = 0 and N - a(j) rises for d = 1.

The partition is chosen greedily, as the largest region that plane A can
reach, by the rules below. For each corner K, a step is tolerated when it
differs from the anchor of its direction by at most 1, that is
\|h(x, y) - hA\| <= 1 or \|v(y) - vA\| <= 1.

1. The column reach m(K) is the largest m in 1 to N such that v(1) to v(m-1)
   are all tolerated.
2. The row reach r(K, y) is the largest r in 1 to N such that h(1, y) to
   h(r-1, y) are all tolerated.
3. The capacity is C(K, y) = r(K, y) for y < m(K), and 0 otherwise.
4. The upper bound is U(j) = C(A, j) for j < N-1 and
   U(N-1) = min(C(A, N-1), N-1).
5. The lower bound is L(j) = N - C(B, N-1-j). Row N-1-j of B's frame is
   tile row j.
6. The partition is a(j) = min(U(0), ..., U(j)).
7. The partition is feasible when a(j) >= L(j) for every j.

The fit then succeeds when the partition is feasible and the regions of A and
B, each in its own frame, meet the conditions of Section 5.2 (horizontal steps
within 1 of each other, vertical steps within 1 of each other), all four
differentials fit their fields and both reference values fit theirs. Plane A's
region is the pixels with x < a(y) in A's frame. Plane B's region is the rest
of the tile, which in B's frame is the pixels with x < N - a(N-1-y). The
greedy partition always puts A's first horizontal and vertical neighbours
into A, so a(0) >= 2 and a(1) >= 1.

A two-plane fit tries d = 0 first and uses d = 1 only if d = 0 fails.

5.5 Fit rules per mode
----------------------

The mode rules are listed below. A block succeeds in a mode when every tile
or subtile of the block succeeds.

.. table:: Fit rules

   ========  ==========================================================
   Mode      Every tile or subtile must
   ========  ==========================================================
   P1_8X8    fit one plane (N = 8)
   P2_8X8    fit two planes, d = 0 else d = 1 (N = 8)
   P1_4X4    fit one plane (N = 4)
   PX_4X4    fit one plane, else two planes with d = 0, else d = 1 (N = 4)
   ========  ==========================================================

5.6 Reference fields
--------------------

A reference value z is stored in a field of width F. When F >= W, the field
holds z zero-extended, and its bits F-1 to W must be zero. When F < W (only
D24), the field holds bits F-1 to 0 of z, bits W-1 to F are implied ones, and
the fit fails unless bits W-1 to F of z are all ones. The field widths are
24 (P1_8X8), 22 for plane A and 21 for plane B (P2_8X8), 21 (P1_4X4 and the
one-plane slot of PX_4X4) and 23 for both planes (two-plane slot of PX_4X4).

5.7 Correction bit order
------------------------

Correction bits are stored in the raster order of the tile or subtile, not in
traversal order. The local raster index is u = Nj + i. The bit of the pixel
with index u is at position u minus the number of reference pixels with a
local index below u, counted from the start of the correction field.
Reference pixels have no bit. In a one-plane fit the reference pixel is u = 0.
In a two-plane fit with d = 0 they are u = 0 and u = N*N-1, and with d = 1
they are u = N-1 and u = N*(N-1). A pixel takes its bit from the plane whose
region holds it.

6. Depth offset
===============

The depth-offset modes store the block minimum zmin and maximum zmax, taken
over every pixel of the block (both halves for D16), and an n-bit offset for
every pixel, with n = 12 for OFS12 and n = 16 for OFS16. The top bit of an
offset selects the reference and the low n-1 bits hold the distance. For D32F
the values are the 32-bit patterns taken as unsigned integers.

The encoder codes each pixel value z as below, and the mode fails if any pixel
fits neither rule.

* If z - zmin < 2^(n-1), the offset is {1'b0, z - zmin}.
* Otherwise, if zmax - z < 2^(n-1), the offset is {1'b1, zmax - z}.

The decoder rebuilds z = zmin + distance or z = zmax - distance.

7. Layouts
==========

7.1 Block layouts
-----------------

Each code places its tile or subtile records in the payload as listed below.
For D16, half 0 comes first. Padding between and after records is zero.

.. table:: Record placement

   ========  ==============================================================
   Code      Records
   ========  ==============================================================
   CLEAR     no payload
   POISON    no payload
   RAW       the block bytes unchanged
   P1_8X8    tile h at bit 128h, 127 bits, bit 128h+127 is padding
   P2_8X8    tile h at bit 256h, 192 bits, bits 256h+192 to 256h+255 are padding
   P1_4X4    subtile t at bit 64t, 64 bits
   PX_4X4    subtile t at bit 128t, a 128-bit slot
   OFS12     Section 7.6
   OFS16     Section 7.6
   ========  ==============================================================

7.2 One plane, 8 by 8
---------------------

The P1_8X8 tile record is 127 bits, as listed below.

.. table:: P1_8X8 tile record

   =====  ======  =====  ===================================================
   Field  Bits    Width  Contents
   =====  ======  =====  ===================================================
   ref    23:0    24     reference value of UL (Section 5.6)
   dx     43:24   20     Dx, signed
   dy     63:44   20     Dy, signed
   corr   126:64  63     correction bits, u = 1 to 63 at bits 64 to 126
   =====  ======  =====  ===================================================

7.3 Two planes, 8 by 8
----------------------

The P2_8X8 tile record is 192 bits, as listed below. Plane A and plane B
differentials are in their own frames.

.. table:: P2_8X8 tile record

   =====  ========  =====  =================================================
   Field  Bits      Width  Contents
   =====  ========  =====  =================================================
   d      0         1      diagonal configuration
   bp     26:1      26     break points (Section 8.2)
   ref_a  48:27     22     reference value of plane A
   ref_b  69:49     21     reference value of plane B
   dx_a   84:70     15     Dx of plane A, signed
   dy_a   99:85     15     Dy of plane A, signed
   dx_b   114:100   15     Dx of plane B, signed
   dy_b   129:115   15     Dy of plane B, signed
   corr   191:130   62     correction bits (Section 5.7)
   =====  ========  =====  =================================================

7.4 One plane, 4 by 4
---------------------

The one-plane subtile record is 64 bits, as listed below. P1_4X4 stores it
directly and the one-plane slot of PX_4X4 holds it at slot bit 7.

.. table:: One-plane subtile record

   =====  ======  =====  ===================================================
   Field  Bits    Width  Contents
   =====  ======  =====  ===================================================
   ref    20:0    21     reference value of UL (Section 5.6)
   dx     34:21   14     Dx, signed
   dy     48:35   14     Dy, signed
   corr   63:49   15     correction bits, u = 1 to 15 at bits 49 to 63
   =====  ======  =====  ===================================================

7.5 PX_4X4 slots
----------------

Every PX_4X4 slot is 128 bits and starts with the 7-bit break-point field,
which tells its kind. The value 7'd127 marks a one-plane slot. Values 1 to 68
mark a two-plane slot. A one-plane slot is listed first below, then a
two-plane slot.

.. table:: PX_4X4 one-plane slot

   =====  ========  =====  =================================================
   Field  Bits      Width  Contents
   =====  ========  =====  =================================================
   bp     6:0       7      7'd127
   rec    70:7      64     one-plane subtile record (Section 7.4)
   pad    127:71    57     zero
   =====  ========  =====  =================================================

.. table:: PX_4X4 two-plane slot

   =====  ========  =====  =================================================
   Field  Bits      Width  Contents
   =====  ========  =====  =================================================
   bp     6:0       7      break-point index, 1 to 68 (Section 8.1)
   d      7         1      diagonal configuration
   ref_a  30:8      23     reference value of plane A
   ref_b  53:31     23     reference value of plane B
   dx_a   68:54     15     Dx of plane A, signed
   dy_a   83:69     15     Dy of plane A, signed
   dx_b   98:84     15     Dx of plane B, signed
   dy_b   113:99    15     Dy of plane B, signed
   corr   127:114   14     correction bits (Section 5.7)
   =====  ========  =====  =================================================

7.6 Depth offset
----------------

The OFS12 and OFS16 payloads are laid out as below, with W the value width,
n the offset width and p the block raster index (0 to 63, or 0 to 127 for
D16).

.. table:: Depth-offset layout

   ========  =========================  =====  ==============================
   Field     Bits                       Width  Contents
   ========  =========================  =====  ==============================
   zmin      W-1:0                      W      block minimum
   zmax      2W-1:W                     W      block maximum
   ofs[p]    2W+n*p+n-1 : 2W+n*p        n      offset of pixel p (Section 6)
   ========  =========================  =====  ==============================

8. Break points
===============

8.1 Subtile index
-----------------

The 7-bit break-point field of a two-plane subtile is an index into the 70
non-increasing sequences (a(0), a(1), a(2), a(3)) with entries 0 to 4, sorted
in ascending lexicographic order with a(0) most significant. The table below
lists the sequences as four digits a(0)a(1)a(2)a(3), ten to a line, so index
10r + c is line r, column c. Indices 0 (0000) and 69 (4444) are never valid
because a reference pixel would sit in the other plane. Indices 70 to 126 are
invalid and 127 marks a one-plane slot.

.. table:: Subtile break-point table

   ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====
   Line  +0    +1    +2    +3    +4    +5    +6    +7    +8    +9
   ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====
   0     0000  1000  1100  1110  1111  2000  2100  2110  2111  2200
   10    2210  2211  2220  2221  2222  3000  3100  3110  3111  3200
   20    3210  3211  3220  3221  3222  3300  3310  3311  3320  3321
   30    3322  3330  3331  3332  3333  4000  4100  4110  4111  4200
   40    4210  4211  4220  4221  4222  4300  4310  4311  4320  4321
   50    4322  4330  4331  4332  4333  4400  4410  4411  4420  4421
   60    4422  4430  4431  4432  4433  4440  4441  4442  4443  4444
   ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====

The RTL holds this table in ``thb_zbp_decode`` (index to sequence) and
``thb_zbp_encode`` (sequence to index), both generated by
``rtl/codec/thb_zbp_table_gen.py``.

8.2 Tile field
--------------

The 26-bit break-point field of an 8 by 8 tile holds a form bit s at bit 0,
eight 3-bit values e(k) at bits 3k+3 to 3k+1 (k = 0 to 7), and a reserved
zero at bit 25. A row count of 8 does not fit in 3 bits, so a tile whose top
row lies wholly in plane A is stored by columns.

* s = 0 is used when a(0) <= 7. Then e(k) = a(k) for row k.
* s = 1 is used when a(0) = 8. Then e(k) = g(k) - 1, where g(k) is the number
  of plane-A pixels in column k of A's frame, counted from row 0. A pixel
  (x, y) of A's frame is in plane A when y < g(x), which is the same set as
  x < a(y).

Because a(0) = 8, every g(k) is at least 1. A valid field has bit 25 zero and
either s = 0, e(0) >= 1 and e(k+1) <= e(k), or s = 1, e(k+1) <= e(k) and
e(7) <= 6.

9. Consistency check
====================

The decompressor checks every block it decodes. The block is poisoned when
any item below fails. The last beat of a poisoned block carries the poison
flag and zero data (Section 10.2).

1. The code is valid for the format (Section 3). POISON always yields a
   poisoned block.
2. No poison bit is set on the first k payload sectors.
3. Padding and reserved bits are zero: record padding (Section 7.1), the
   PX_4X4 one-plane slot pad, bit 25 of a tile break-point field, the
   reference field bits F-1 to W when F > W (D16), and every other payload
   bit inside the first k sectors that no layout field covers (Section 2.3).
4. Break points are valid: a subtile index is 1 to 68 (or 127 in a PX_4X4
   slot), and a tile field meets Section 8.2. Monotone means non-increasing
   in a(j), so the boundary column falls for d = 0 and rises for d = 1.
5. Every rebuilt pixel value of a plane mode lies in 0 to 2^W - 1. The check
   applies to every pixel, which covers every carry and borrow of the
   traversal.
6. For OFS12 and OFS16, zmin <= zmax, and every rebuilt value lies in zmin to
   zmax, so zmin + distance <= zmax and zmax - distance >= zmin.

Decoded D24 words of the plane and depth-offset modes have a zero upper byte.
CLEAR returns the whole 32-bit clear value in every D24 or D32F word, and bits
15 to 0 of it in every D16 word. RAW returns the payload unchanged.

10. Units
=========

10.1 Compressor
---------------

``thb_zcomp`` has one parameter, ``TAG_WIDTH`` (default 8). Its ports are
listed below. Fields marked "first beat" are sampled with beat 0 of a block
and ignored on beats 1 to 3.

.. table:: thb_zcomp ports

   ============  =========  ====  ============================================
   Port          Width      Dir   Description
   ============  =========  ====  ============================================
   clk           1          in    clock
   rst_n         1          in    synchronous reset, active low
   s_valid       1          in    input beat valid
   s_ready       1          out   input beat accepted when both are high
   s_data        512        in    block beat, beats 0 to 3 in address order
   s_poison      2          in    poison of sectors 2b and 2b+1 (bit 0, bit 1)
   s_format      2          in    format, first beat
   s_clear       32         in    clear value, first beat
   s_tag         TAG_WIDTH  in    opaque tag, first beat
   m_valid       1          out   output beat valid
   m_ready       1          in    output beat accepted when both are high
   m_code        4          out   block code, same on every beat of a block
   m_sectors     4          out   sector count k, 0 to 8, same on every beat
   m_beat        2          out   beat index, 0 upward
   m_last        1          out   last beat of the block
   m_data        512        out   payload beat, sectors from k onward zero
   m_poison      2          out   poison of sectors 2b and 2b+1 of this beat
   m_tag         TAG_WIDTH  out   tag of the block
   ============  =========  ====  ============================================

Every input block is four beats. The unit counts them and has no last-beat
input. Every output block is max(1, ceil(k/2)) beats, so CLEAR sends one beat
of zero data. ``m_poison`` is zero unless the block arrived with poison, in
which case the code is RAW and each output beat carries the poison of its own
two sectors as received. Blocks leave in arrival order.

The latency from the last input beat to the first output beat is fixed. With
input beats on every cycle and ``m_ready`` held high, ``s_ready`` stays high
and one block leaves every four cycles. ``m_valid``, ``m_data`` and the other
output fields hold while ``m_valid`` is high and ``m_ready`` is low. During
reset ``s_ready`` and ``m_valid`` are low.

10.2 Decompressor
-----------------

``thb_zdecomp`` has one parameter, ``TAG_WIDTH`` (default 8). It takes a
whole block in one transfer. Its ports are listed below.

.. table:: thb_zdecomp ports

   ============  =========  ====  ============================================
   Port          Width      Dir   Description
   ============  =========  ====  ============================================
   clk           1          in    clock
   rst_n         1          in    synchronous reset, active low
   s_valid       1          in    input block valid
   s_ready       1          out   input block accepted when both are high
   s_code        4          in    block code
   s_format      2          in    format
   s_clear       32         in    clear value
   s_line        1          in    line wanted first
   s_tag         TAG_WIDTH  in    opaque tag
   s_data        2048       in    payload, payload bit i on bit i
   s_poison      8          in    poison of payload sector s on bit s
   m_valid       1          out   output beat valid
   m_ready       1          in    output beat accepted when both are high
   m_beat        2          out   block beat index of this beat
   m_last        1          out   fourth beat sent of the block
   m_data        512        out   block beat m_beat
   m_poison      1          out   whole block poisoned, on the last beat
   m_check_fail  1          out   block failed a check, its payload clean and
                                  its code not POISON, on the last beat
   m_tag         TAG_WIDTH  out   tag of the block
   ============  =========  ====  ============================================

Only the first k sectors of ``s_data`` and ``s_poison`` are used, with k from
Section 3 and k = 0 for an invalid code. The rest is ignored.

An output block is always four beats. Line 0 is beats 0 and 1, and line 1 is
beats 2 and 3. With ``s_line`` = 0 the order is 0, 1, 2, 3, and with
``s_line`` = 1 it is 2, 3, 0, 1. The first three beats leave before the
check of the block is finished, so their ``m_poison`` is zero and their data
is undefined when the block fails. The verdict comes with the last beat,
whose data is zero when ``m_poison`` is set. A user must therefore hold the
block until its last beat before it uses the data. Blocks leave in arrival
order.

Let a block be accepted in cycle t1. With ``m_ready`` held high and no
earlier block still leaving, the first output beat must be valid in a cycle
no later than t1 + 9, and the four beats leave on consecutive cycles. With a
block offered on every cycle and ``m_ready`` held high, one block leaves every
four cycles for every code and format. During reset ``s_ready`` and
``m_valid`` are low.

11. Compressor implementation
=============================

11.1 Pipeline
-------------

``thb_zcomp`` collects each block into one of two input slots and then scans
it a second time, two rows a cycle, once all four beats and the block minimum
and maximum are known. The second pass is what lets every corner, including
the bottom ones, compare its steps with its own anchors. Lane 0 handles the
tile of a D24 or D32F block or the left half of a D16 block, with 24-bit
values. Lane 1 handles the right half of a D16 block with 16-bit values. Both
lanes keep exact differences one bit wider than the value and comparisons two
bits wider. Each lane holds one 8 by 8 region and four 4 by 4 regions, and
every region checks all four corners in parallel.

The stages are listed below. Every stage past the input slots carries its own
valid bit and moves on every cycle, so no stage ever holds a block. Back-
pressure is taken once, where the read stage starts a block. A block starts
only when it holds one of four output credits, and the credit comes back when
its last beat leaves. Four output buffers, one per credit, cover the 13 cycles
from taking a credit to returning it, so blocks still leave every four cycles
while ``m_ready`` is high. ``m_ready`` reaches only the output beat counter
and the credit counter.

.. table:: Compressor stages

   ==========  ===============================================================
   Stage       Work
   ==========  ===============================================================
   Slot        beats written into a free slot, sector poison kept
   Statistics  minimum, maximum, clear match and D24 upper byte, three cycles
   Read        one beat of a full slot, and the row above it
   Step        horizontal steps and vertical steps of columns 0, 3, 4 and 7,
               anchors of every corner taken from the slot
   Class       every step compared with the anchors of its corners
   Result      row reach, greedy partition, depth-offset codes, raw rows
   Fit         one-plane and two-plane records of every region
   Output      mode choice and payload into one of four buffers, beats sent
   ==========  ===============================================================

The first output beat is valid 10 cycles after the cycle in which the last
input beat is accepted, when the output is ready. A slot is released when its
last beat is read, which is early enough for the next block but one, so back-
to-back input never waits while the output is ready.

11.2 Files
----------

The compressor RTL is listed below. The break-point tables are generated by
``rtl/codec/thb_zbp_table_gen.py`` and shared with the decompressor.

.. table:: Compressor files

   ==========================  ===============================================
   File                        Contents
   ==========================  ===============================================
   thb_zcomp.v                 slots, stage control, output
   thb_zcomp_stats.v           block minimum, maximum and clear match
   thb_zcomp_lane.v            steps of one lane, five regions
   thb_zcomp_region.v          anchors, classes, partition of one region
   thb_zcomp_fit.v             plane fits and records of one region
   thb_zcomp_ref_field.v       reference value to stored field
   thb_zcomp_ofs.v             depth-offset codes of one beat
   thb_zcomp_pack.v            mode choice and payload
   thb_zbp_encode.v            subtile row counts to index (generated)
   thb_zbp_decode.v            subtile index to row counts (generated)
   ==========================  ===============================================

11.3 Results
------------

The smoke test ``dv/unit/zcomp_smoke`` sends eleven directed blocks with
hand-derived codes and payloads (clear, constant, plane, plane with
corrections, two planes, four subtiles, D32F offsets, D16 plane, noise,
poison, nonzero D24 upper byte). It runs them back to back with the output
always ready and checks that ``s_ready`` never drops, then three more times
with input gaps and output back-pressure. It passes with the bound checker
``thb_zcomp_chk`` active.

The unit is synthesized and timed with the other units by ``make synth``,
which runs the OpenROAD flow through floorplan with the settings and
constraints shared by the whole block. After synthesis with the stock area
ABC script it has 294,244 cells and a worst setup slack of +743 ps at the slow
corner. It has not been taken through floorplan.
