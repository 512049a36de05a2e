=============================
Thornbury-L2 Design Datasheet
=============================

.. sectnum::

Structure
=========

Thornbury-L2 is built from the units below. Units 4 to 10 form one L2 slice,
``thb_l2_slice``, and the top is ``thb_top``. Common blocks (FIFOs,
round-robin arbiters, credit counters, SECDED and parity coders, RAM
wrappers) are in ``rtl/common``.

.. code-block:: text

     cluster 0..7                                           memory port 0..3
   s_core  s_zb                                                 m_axi
     |      |                                                     ^
   +-v------v-+      +-----------+      +----------------------+  |
   | thb_l1   |      | thb_xbar  |      | thb_l2_slice         |  |
   |  scope   |<====>|  8 x 4    |<====>|  tag, trackers, data |--+
   |  WCB     | req  |  request  | req  |  atomic, metadata    |
   |  MSHRs   | wd   |  data     | wd   |  zcomp, zdecomp      |
   +----------+ rsp  |  response | rsp  |  mif, maintenance    |
                ack  |  ack      | ack  +----------^-----------+
                     +-----------+                 |
                                 s_apb --> thb_ras -+--> irq

The units, their top modules and instance counts are listed below.

.. list-table:: Units
   :header-rows: 1

   * - Unit
     - Top module
     - Instances
   * - L1 data cache with the depth back-end pass-through
     - ``thb_l1``
     - 8
   * - Scope and fence unit
     - ``thb_scope`` (inside ``thb_l1``)
     - 8
   * - Crossbar, 8 by 4, three credited channels
     - ``thb_xbar``
     - 1
   * - L2 tag pipeline and trackers
     - ``thb_l2_tag``, ``thb_l2_trk``
     - 4
   * - L2 data array and scrubber
     - ``thb_l2_data``, ``thb_l2_scrub``
     - 4
   * - Atomic unit
     - ``thb_l2_atomic``
     - 4
   * - Surface table and metadata cache
     - ``thb_meta``
     - 4
   * - Depth compressor
     - ``thb_zcomp``
     - 4
   * - Depth decompressor
     - ``thb_zdecomp``
     - 4
   * - Memory interface and write-back buffer
     - ``thb_mif_core``
     - 4
   * - RAS and maintenance
     - ``thb_ras``, ``thb_l2_maint``
     - 1, 4

The atomic unit, and how the slice connects it and the atomic port of the
memory interface, are described in the L2 Atomic Unit Datasheet.

The surface table and metadata cache are described in the Metadata Cache
Datasheet.

Clock and Reset
===============

The block has one clock of 480 MHz (2.083 ns) and one synchronous active-low
reset. There are no clock crossings and no synchronizers. Every control
register is reset. RAM contents are not reset: the L1 and the L2 clear their
valid state after reset by walking their tag arrays, and no port accepts a
transfer before that walk ends.

Unit Boundaries
===============

Shared widths, encodings and packet fields are defined once in
``rtl/thb_defs.vh`` and used by every unit.

Cluster to Crossbar
-------------------

Each L1 drives one crossbar port with four channels. Requests and write data
are credited per (cluster, slice) queue. The L1 computes the target slice
with the address hash of the interface datasheet and holds one credit
counter per slice and channel. Responses and acknowledgements use
valid/ready.

.. list-table:: Crossbar request packet
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - op
     - 2:0
     - 0 read, 1 write, 2 atomic, 3 system barrier, 4 system acquire
   * - mtype
     - 4:3
     - memory type of the page
   * - sysscope
     - 5
     - system scope (a system-scope load reads memory on a system-coherent
       page; a system-scope atomic goes to memory)
   * - size
     - 7:6
     - 0 for 32 bytes, 1 for 64, 2 for 128, 3 for 256
   * - addr
     - 47:8
     - byte address
   * - amo_op, amo_size, amo_cmp
     - 116:48
     - atomic opcode, size and compare value
   * - unit
     - 117
     - source: 0 L1, 1 depth back end
   * - index
     - 124:118
     - source index, returned with the response

A write of 32 or 64 bytes carries one write-data beat, 128 bytes two and 256
bytes four. An atomic carries one beat with its operand. Reads, barriers and
acquires carry none. A write-data beat holds 512 data bits, a 64-bit byte
mask, eight poison bits (one per 64-bit granule) and a last bit.

A response data beat holds 512 data bits, an error bit, a last bit, the
chunk index within the request and the source unit and index. An
acknowledgement holds the error bit and the source unit and index.

Crossbar to Slice
-----------------

Each slice takes one request stream with valid/ready and the source cluster
beside it. The crossbar offers a request only when the slice admits its
cluster and, for a request with data, when all its write beats are queued,
so the slice never waits for data after accepting a request. The beats then
arrive on the slice's write-data stream in the order of accepted requests.

Responses leave the slice into per-cluster virtual output queues in the
crossbar. The slice holds a credit counter per cluster for data beats (8) and
for acknowledgements (4), and admits a request of a cluster only while it
holds credits for the largest response that request can need. A cached read
keeps its data-beat credits only until its tag pass, and a read that misses
takes them again when its data can be read, so it holds no credit across a
memory access.

Resource Order
--------------

Resources are taken in one order, so no wait can close a cycle. A client
request waits only for crossbar credits, then inside the slice for a
tracker, a wait entry and write-back buffer room, and response credits from
admission to its tag pass. A read that misses takes response credits again
only after every resource of its fill is held. The
write-back buffer is freed by memory responses alone. A data tracker waits
for a metadata tracker and for memory. A metadata tracker waits only for
memory and for its reserved write-back buffer entries. Responses wait only
for the client's acceptance, and a client never makes response acceptance
depend on its own requests.

RAS Unit to Slices
------------------

The RAS unit sends each maintenance command to the four slices at once and
reports it done when all four have finished (`RAS Unit Datasheet
<design/ras.rst>`_). Inside a slice the command runs in ``thb_l2_maint``,
which walks the tag array through the tag pipeline at the maintenance
priority. Its boundary to the slice, to the metadata cache and to the
admission hold of a fast clear is given in the `Maintenance Engine Datasheet
<design/l2_maint.rst>`_.

RAMs
====

Every RAM sits behind ``thb_ram_sp`` (single port) or ``thb_ram_1r1w`` (one
read, one write port). Their behavioural models keep the array in a register
array named ``mem_reg``, so a testbench can preload, read and corrupt it
through hierarchy. The ASAP7 fakeram macros are single-port and have no write
mask, so a word-masked array is built from several narrower RAMs or updated
by read-modify-write inside its owner. The flow refuses arrays over 4,096
bits, so synthesis maps every larger array to the macros.

Budgets
=======

The latency and throughput budgets are listed below. Each figure that has
been measured names the make target that measured it, in the README.

.. list-table:: Budgets
   :header-rows: 1

   * - Target
     - Requirement
     - Plan
   * - L1 hit latency
     - at most 8 cycles
     - 6 cycles
   * - Unloaded L2 hit to first data beat at the cluster port
     - at most 36 cycles
     - L1 miss 4, crossbar 2, slice queue 2, tag pipeline 4, data array 4,
       response hold 2, crossbar 2, L1 return 2, about 22
   * - Aggregate L2 hit bandwidth, all clusters streaming
     - at least 90% of 256 bytes a cycle
     - four slices at one beat a cycle through the response allocator
   * - Compressed fill against raw fill
     - at most 12 cycles more
     - whole block into the decoder as early as the cycle its last payload beat
       arrives, first decoded beat 5 cycles later, RAW blocks past the
       decoder
   * - Compressor and decompressor throughput with all depth traffic missing
     - one block every four cycles per slice
     - two lanes of two rows a cycle, four data banks each touched once per
       block, at most three tag accesses per block
   * - Reads in flight per slice
     - 96 for full memory bandwidth
     - 128 trackers

Every stage must fit 2.083 ns at the ASAP7 slow corner, where a 32-bit add
takes about 1.1 ns and a 16 by 16 multiply about 1.5 ns.
