================================
Thornbury-L2 Interface Datasheet
================================

.. sectnum::

.. contents::
   :local:
   :depth: 1

Overview
========

Thornbury-L2 is the cache hierarchy between eight shader clusters and four
LPDDR5X memory ports. Each cluster has a 32 KB L1 data cache with its scope
and fence unit and a depth back-end port. An 8 by 4 crossbar joins the
clusters to a 4 MB, 16-way L2 in four slices. Depth surfaces are stored
compressed in memory and every client sees them uncompressed. An APB4 port
gives software the surface table, maintenance commands and error reporting.

The block has one clock ``clk`` (480 MHz) and one synchronous active-low
reset ``rst_n``, shared by every port including APB. There is no other clock
domain, so a reset of one domain is a reset of the whole block (Section 9).

Every valid/ready interface follows the AXI rules: a transfer happens on a
rising edge where both are high, and once valid is asserted the payload is
held stable and valid stays high until the transfer.

Vectors of identical ports are flattened into packed buses. Instance ``i`` of
a port of width ``W`` occupies bits ``[i*W +: W]``. Clusters are numbered 0
to 7 and memory ports 0 to 3.

Addresses and Slices
====================

Physical addresses are 40 bits. The block works in these units:

.. list-table:: Address units
   :header-rows: 1

   * - Unit
     - Size
     - Alignment
   * - Sector
     - 32 bytes
     - ``A[4:0] = 0``
   * - Chunk (one data beat)
     - 64 bytes
     - ``A[5:0] = 0``
   * - Line
     - 128 bytes (four sectors)
     - ``A[6:0] = 0``
   * - Depth block
     - 256 bytes (two lines)
     - ``A[7:0] = 0``

Each line belongs to one slice and is served by one memory port, chosen as
``slice = A[9:8] ^ A[11:10] ^ A[13:12] ^ ... ^ A[39:38]``. Both lines of a
depth block therefore go to one slice and one port, and the four blocks of an
aligned kilobyte go to four slices. Memory port ``p`` carries the data lines
of slice ``p`` and the metadata lines that slice ``p`` owns (Section 6). A
metadata line is placed by the metadata layout, not by this hash, so it may
lie at an address whose data lines belong to another slice. No address is
ever carried by two ports, so a memory model may keep one image for all four
ports; a system that interleaves memory channels by this hash must route the
metadata region by address behind the four ports.

Ports
=====

Cluster Request Port
--------------------

Each cluster issues loads, stores, atomics and fences on ``s_core_*``. All
signals below are per cluster and flattened eight times.

.. list-table:: ``s_core`` signals, per cluster
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``s_core_valid``
     - in
     - 1
     - Request valid
   * - ``s_core_ready``
     - out
     - 1
     - Request accepted
   * - ``s_core_op``
     - in
     - 2
     - Operation (see the operation table)
   * - ``s_core_scope``
     - in
     - 2
     - Scope: 0 workgroup, 1 agent, 2 system
   * - ``s_core_sem``
     - in
     - 2
     - Semantics: 0 none, 1 acquire, 2 release, 3 acquire-release
   * - ``s_core_mtype``
     - in
     - 2
     - Memory type of the page: 0 agent-coherent, 1 system-coherent, 2 uncached
   * - ``s_core_wave``
     - in
     - 6
     - Wavefront, 0 to 63
   * - ``s_core_tag``
     - in
     - 9
     - Request tag, returned with the response
   * - ``s_core_addr``
     - in
     - 40
     - Byte address (aligned as the operation table gives)
   * - ``s_core_mask``
     - in
     - 64
     - Byte mask of the chunk
   * - ``s_core_wdata``
     - in
     - 512
     - Store data, or the atomic operand at its byte lanes
   * - ``s_core_amo_op``
     - in
     - 4
     - Atomic opcode (see the atomic opcode table)
   * - ``s_core_amo_size``
     - in
     - 1
     - Atomic size: 0 for 32 bits, 1 for 64 bits
   * - ``s_core_amo_cmp``
     - in
     - 64
     - Compare value of a compare-and-swap (low 32 bits for a 32-bit one)

The operations are encoded as follows.

.. list-table:: Operations on ``s_core_op``
   :header-rows: 1

   * - Code
     - Operation
     - Address
     - Response
   * - 0
     - Load of one chunk
     - chunk aligned
     - 64 bytes of data
   * - 1
     - Store of the masked bytes of one chunk
     - chunk aligned
     - none for a plain store, one for a store-release (sem 2 or 3)
   * - 2
     - Atomic
     - aligned to its size
     - old value at the operand's byte lanes
   * - 3
     - Fence (sem 1, 2 or 3 with its scope)
     - ignored
     - one, with no data

A load with sem 1 or 3 is a load-acquire. A store with sem 2 or 3 is a
store-release. An atomic may carry any semantics. A fence with sem 0 is
treated as sem 3.

Loads and stores with an empty mask are legal. A load returns all 64 bytes
of the chunk, and the bytes outside its mask obey the same rules as the
bytes inside.

.. list-table:: Atomic opcodes on ``s_core_amo_op``
   :header-rows: 1

   * - Code
     - Operation
     - New value
   * - 0
     - ADD
     - old + operand, modulo the size
   * - 1
     - AND
     - old & operand
   * - 2
     - OR
     - old | operand
   * - 3
     - XOR
     - old ^ operand
   * - 4
     - SMIN
     - signed minimum
   * - 5
     - SMAX
     - signed maximum
   * - 6
     - UMIN
     - unsigned minimum
   * - 7
     - UMAX
     - unsigned maximum
   * - 8
     - SWAP
     - operand
   * - 9
     - CAS
     - operand if old equals ``s_core_amo_cmp``, else old

Codes 10 to 15 are reserved and complete with an error and no memory
update. Every atomic returns the value before the operation, little-endian
at the byte lanes ``A[5:0]`` to ``A[5:0] + size - 1`` of the response data.
The other response bytes are zero.

Cluster Response Port
---------------------

Responses return on ``s_core_rsp_*`` in any order, matched by tag.

.. list-table:: ``s_core_rsp`` signals, per cluster
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``s_core_rsp_valid``
     - out
     - 1
     - Response valid
   * - ``s_core_rsp_ready``
     - in
     - 1
     - Response accepted
   * - ``s_core_rsp_tag``
     - out
     - 9
     - Tag of the request
   * - ``s_core_rsp_data``
     - out
     - 512
     - Load data or old atomic value, zero otherwise
   * - ``s_core_rsp_err``
     - out
     - 1
     - The request failed (Section 8); data is not valid

A cluster must not make ``s_core_rsp_ready`` depend on ``s_core_ready`` or
on any of its own requests being accepted. A tag must not be reused until its
response has been taken. Plain stores have no response, and their tags are
free at once.

Depth Back-End Port
-------------------

Each cluster's depth back end reads and writes depth surfaces on ``s_zb_*``.
Every back-end access is agent-coherent and has no scope. It has three
channels: requests, write data and responses.

.. list-table:: ``s_zb`` signals, per cluster
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``s_zb_valid``
     - in
     - 1
     - Request valid
   * - ``s_zb_ready``
     - out
     - 1
     - Request accepted
   * - ``s_zb_write``
     - in
     - 1
     - 1 for a write, 0 for a read
   * - ``s_zb_size``
     - in
     - 2
     - 0 sector (32 bytes), 2 line (128 bytes), 3 block (256 bytes); 1 chunk (64 bytes)
   * - ``s_zb_addr``
     - in
     - 40
     - Address, aligned to the size
   * - ``s_zb_tag``
     - in
     - 6
     - Request tag
   * - ``s_zb_wvalid``
     - in
     - 1
     - Write beat valid
   * - ``s_zb_wready``
     - out
     - 1
     - Write beat accepted
   * - ``s_zb_wdata``
     - in
     - 512
     - Write data of one 64-byte chunk, at its address lanes
   * - ``s_zb_wstrb``
     - in
     - 64
     - Byte enables
   * - ``s_zb_wlast``
     - in
     - 1
     - Last beat of the write
   * - ``s_zb_rsp_valid``
     - out
     - 1
     - Response valid
   * - ``s_zb_rsp_ready``
     - in
     - 1
     - Response accepted
   * - ``s_zb_rsp_tag``
     - out
     - 6
     - Tag of the request
   * - ``s_zb_rsp_write``
     - out
     - 1
     - 1 for a write acknowledgement (one beat, no data), 0 for read data
   * - ``s_zb_rsp_data``
     - out
     - 512
     - Read data of one chunk
   * - ``s_zb_rsp_beat``
     - out
     - 2
     - Which chunk of the request's aligned region (``A[7:6]`` of the chunk)
   * - ``s_zb_rsp_last``
     - out
     - 1
     - Last beat of the response
   * - ``s_zb_rsp_err``
     - out
     - 1
     - The access failed (Section 8). A read that fails only on poisoned
       sectors marks only the beats that hold them.

A write of ``n`` chunks (1 for sector and chunk, 2 for line, 4 for block)
sends ``n`` beats in address order, the last with ``s_zb_wlast``. A sector
write carries its bytes in the half of the beat given by ``A[5]`` and must
not enable the other half. The write beats of requests are sent in request
order. They may be sent before, with or after their request. A back end
must not wait for ``s_zb_wready`` before it raises ``s_zb_valid`` for the
write, because the block may hold a write's beats until its request is taken.

A read returns ``n`` beats, each with its chunk index, in any order; the
last one sent carries ``s_zb_rsp_last``. A sector read returns one beat
whose other half is zero. A write is acknowledged once the L2 has ordered it
(Section 5); the acknowledgement is one beat with ``s_zb_rsp_write`` and
``s_zb_rsp_last`` set. Tags of
outstanding requests must be unique.

AXI Memory Ports
----------------

Each memory port is an AXI4 master with 512-bit data, 8-bit IDs and 40-bit
addresses, with the AXI5 atomic (``AWATOP``) and poison (``WPOISON``,
``RPOISON``) extensions. All signals below are per port and flattened four
times.

.. list-table:: ``m_axi`` signals, per port
   :header-rows: 1

   * - Channel
     - Signals
   * - Write address
     - ``m_axi_awid[7:0]``, ``awaddr[39:0]``, ``awlen[7:0]``, ``awsize[2:0]``,
       ``awburst[1:0]``, ``awlock``, ``awcache[3:0]``, ``awprot[2:0]``,
       ``awqos[3:0]``, ``awatop[5:0]``, ``awvalid``, ``awready``
   * - Write data
     - ``m_axi_wdata[511:0]``, ``wstrb[63:0]``, ``wlast``, ``wpoison[7:0]``,
       ``wvalid``, ``wready``
   * - Write response
     - ``m_axi_bid[7:0]``, ``bresp[1:0]``, ``bvalid``, ``bready``
   * - Read address
     - ``m_axi_arid[7:0]``, ``araddr[39:0]``, ``arlen[7:0]``, ``arsize[2:0]``,
       ``arburst[1:0]``, ``arlock``, ``arcache[3:0]``, ``arprot[2:0]``,
       ``arqos[3:0]``, ``arvalid``, ``arready``
   * - Read data
     - ``m_axi_rid[7:0]``, ``rdata[511:0]``, ``rresp[1:0]``, ``rlast``,
       ``rpoison[7:0]``, ``rvalid``, ``rready``

Bursts are INCR and never cross a 256-byte boundary, with one exception
that AXI5 requires: an AtomicCompare whose compare value lies in the upper
half of its naturally aligned pair of 2n bytes is one beat of a WRAP burst
with ``awsize`` of 2n. ``awlock``, ``arlock``,
``awprot``, ``arprot``, ``awqos`` and ``arqos`` are zero, and ``awcache`` and
``arcache`` are 4'b0011. Read data may be interleaved across IDs and is in
order within one ID. The block always accepts write responses, so
``bready`` is high outside reset.

Poison is one bit per 64-bit granule: bit ``g`` of ``wpoison`` and
``rpoison`` covers ``wdata[64*g +: 64]``. A memory must return on
``rpoison`` the poison last written with the data.

An AXI5 atomic uses ``AWATOP`` with one ID on the write and, for the
atomics that return data, the read data channel. No other transaction uses
that ID until the atomic completes. AtomicLoad and AtomicSwap and
AtomicCompare return the old value on R with ``rlast``.

``SLVERR`` and ``DECERR`` responses to reads and writes are retried
(Section 8). An AXI5 atomic is never retried, because memory may already
have performed it. A response to an ID that has timed out is taken and
discarded.

APB Port and Interrupt
----------------------

The register port is APB4 with zero wait states.

.. list-table:: ``s_apb`` signals
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``s_apb_psel``
     - in
     - 1
     - Select
   * - ``s_apb_penable``
     - in
     - 1
     - Access phase
   * - ``s_apb_pwrite``
     - in
     - 1
     - Write
   * - ``s_apb_paddr``
     - in
     - 16
     - Byte address; bits 1:0 are ignored
   * - ``s_apb_pwdata``
     - in
     - 32
     - Write data
   * - ``s_apb_pstrb``
     - in
     - 4
     - Byte strobes; a register is written only where its strobe is set
   * - ``s_apb_pprot``
     - in
     - 3
     - Ignored
   * - ``s_apb_pready``
     - out
     - 1
     - Always high outside reset
   * - ``s_apb_prdata``
     - out
     - 32
     - Read data
   * - ``s_apb_pslverr``
     - out
     - 1
     - Access to an unmapped address
   * - ``irq``
     - out
     - 1
     - Level interrupt: OR of the enabled bits of ``IRQ_STATUS``

Memory Types and Scopes
=======================

Every access carries the memory type of its page. Agent-coherent pages are
cached in the L1 and in the L2, and the L2 is their point of coherence.
System-coherent pages are also cached in both, but the L2 writes every store
through to memory, and a system acquire invalidates their lines in the L2.
Uncached accesses bypass both caches and go to memory in order per line.
Depth back-end accesses are agent-coherent.

The actions taken for each scope are listed below. A cluster's L1 and its
write-combining buffer (WCB) form the workgroup's point of coherence.

.. list-table:: Release and acquire actions
   :header-rows: 1

   * - Operation
     - Action before the response
   * - Workgroup release or acquire
     - None
   * - Agent release
     - Every WCB entry present in the cluster is sent to the L2, whichever
       wavefronts wrote it, and the release waits until every write and load
       that the cluster sent to the L2 before the release is acknowledged or
       answered
   * - System release
     - As an agent release, then a system barrier to all four slices, each
       acknowledged once every memory write that slice accepted before it has
       its AXI response. The release completes with an error when a write
       that its barrier waited for failed (Section 8)
   * - Agent acquire
     - The L1 is invalidated
   * - System acquire
     - A system acquire is sent to all four slices; each invalidates its
       system-coherent lines and acknowledges; then the L1 is invalidated
   * - Load-acquire, atomic with acquire
     - The access is performed at the L2 (or in memory), then the acquire action
   * - Store-release, atomic with release
     - The release action, then the access. A store-release responds once its
       store is acknowledged by the L2. When the release fails, the access is
       not performed and the request completes with an error

A wavefront must issue nothing younger until each of its fences,
load-acquires, store-releases and atomics with acquire or release has
responded. The block relies on this rule.

Atomics are performed as follows. An atomic of any scope on an
agent-coherent page is performed in the L2, because the L2 is that page's
point of coherence. An atomic on a system-coherent page, at any scope, and an
atomic on an uncached page are sent to memory as AXI5 atomics after the
slice writes back or drops its own copy of the line. The slice holds the
line until the atomic's response returns, so the atomic still takes its
place in the line's order at the slice, and memory, which also holds the
host's writes, performs it. Atomics on the L2 are ordered with stores to
the same line. An atomic that waits for its line, for a fill in the L2 or
for an earlier atomic of the line at the memory interface, holds back no
access to another line while the slice has at least two of its 128 wait
entries free and the requesting cluster has at most four beats of responses
or atomics outstanding at that slice.

A slice admits a request of a cluster only with room for the largest
response (four beats) among the eight response slots it keeps for the
cluster, and holds that room for a read only until the read's tag pass. A
read that misses waits for its line without room, and takes room again when
its data can be read. A cluster that is slow to take its response beats
therefore delays its own reads, and the requests of any cluster that wait
behind one of its reads on the same line, by as long as it withholds them.
Requests to other lines are not delayed. The order of such requests on one
line is unchanged. A cluster must take every response beat within a time
that does not depend on any of its own requests being accepted.

A system barrier waits for at most one deferral epoch. The epoch of a slice
changes when a barrier reaches the head of the slice's barrier queue. The
barrier is handed to the memory interface once every memory write and every
atomic bound for memory that the slice decided in the earlier epoch has
reached the memory interface, whether it waited in a wait list or already
held a tracker, and it is acknowledged once those have their AXI responses.
Writes and atomics decided after the epoch changed never delay it.

Ordering and Allowed Outcomes
=============================

This section gives every value a load may return. A reference model holds,
for each byte, the order of the writes that reached its point of coherence,
and checks each load against the window of values below.

Coherence Order
---------------

For each byte of an agent-coherent or system-coherent page there is one
total order of writes, the order in which they are performed at the byte's
L2 slice. Stores, back-end writes and atomics all take part. For an uncached
byte the order is the order of performance in memory, and the slice
performs uncached accesses to one line in the order it received them. Memory
writes by the host take part in the order of system-coherent and uncached
bytes at the moment memory performs them. The stores and atomics of one
cluster to one byte enter its coherence order in the order the cluster
accepted them, and so do the writes of one back-end port.

Rules for a Load
----------------

A load, or the read part of an atomic, returns for each byte a value from
that byte's coherence order. The oldest value it may return is the newest of
the values required by the rules below. It may return any later value that
had been performed when the response left the block.

.. list-table:: Lower bounds on the value a load returns
   :header-rows: 1

   * - Rule
     - The load returns this value or a later one
   * - Initial
     - The value of memory when the byte was first touched after reset
   * - Own store
     - The last value stored to the byte by a store of the same wavefront
       accepted before the load
   * - Cluster store
     - The value of any store to the byte by any wavefront of the same
       cluster that was accepted before the load
   * - Own read
     - The value returned to an earlier load of the same wavefront to that
       byte, when that load had responded before this load was accepted
   * - Acknowledged write
     - The value of any write acknowledged to any client (a store-release or
       a back-end write) before an agent or system acquire of the loading
       wavefront was accepted, when the load was accepted after that acquire
       responded; for a back-end read, any write acknowledged before the read
       was accepted
   * - Message passing
     - The value of any store by cluster C1 accepted before an agent or system
       release R of C1, when the loading wavefront first read a value written
       by R's store-release (or by any store of C1 accepted after R
       responded), then performed an acquire of agent or system scope, and the
       load was accepted after that acquire responded
   * - Atomic
     - The read part of an atomic always returns the newest value, and its
       write directly follows it in the coherence order

Message passing needs an acquire of system scope, and a release of system
scope, when the byte is on a system-coherent page and one side is the host.
For an agent-coherent byte an agent acquire and release are enough. After a
system acquire, a load of a system-coherent byte returns a value no older
than memory held when every slice acknowledged the acquire. After a system
release has responded without an error, every write the cluster sent before
it is in memory.

A load never returns the value of a store of its own cluster that was
accepted after it. With an agent or system fence of acquire-release
semantics between each cluster's store and its load (store buffering), at
least one of the two loads returns the other cluster's stored value.

A load of an uncached byte, and a system-scope load of a system-coherent
byte, are performed in memory and return its value then. A write or atomic
to the same line that the same cluster accepted after the load is performed
in memory after it.

Same-Address Cases
------------------

Requests can meet on one address or resource in the cases below.

.. list-table:: Outcomes where requests meet
   :header-rows: 1

   * - Case
     - Outcome
   * - Same line from two clusters
     - Order is free; both are placed in the coherence order at the slice
   * - Store then load of one wavefront
     - The load returns the store's value or a later one, even when an L1
       fill of the line was in flight when the store arrived
   * - Store then atomic of one wavefront, same line
     - The atomic is performed after the store
   * - Atomic then load of one wavefront, same line
     - The load returns the atomic's result or a later value
   * - Two atomics to one byte
     - Performed one after the other; counters end exact
   * - Acquire with L1 fills in flight
     - A fill requested before the acquire serves its loads but leaves no line
       in the L1, so every load after the acquire reads the L2
   * - System acquire with a system-coherent fill in flight
     - The fill serves the loads waiting on it but installs nothing in the L2
   * - Uncached load then store to one address
     - The load returns the value before the store
   * - Load of a system-coherent line that is refetched after a double-bit
       error, and a younger write-through store to it
     - The load returns the value before the store when the store comes
       from the load's own cluster. A store of another cluster may be
       returned, because it was performed before the response left
   * - Back-end write and cluster load of one block
     - Order is free; the coherence order at the slice decides
   * - Maintenance command and client traffic on its range
     - Section 7.2
   * - Fast clear and eviction of a block of the surface
     - The eviction and its code update complete before the clear writes the
       code, so the block ends as CLEAR

Depth Surfaces
==============

A surface table of 16 entries (Section 10.5) names the depth surfaces. A
block inside an enabled surface is managed: the L2 keeps both of its lines
together and stores the block in memory compressed, with a 4-bit code per
block in the surface's metadata. A client sees uncompressed data in every
case. Depth compression is lossless, so the values a client reads from a
managed block obey Section 5 exactly as for any other agent-coherent data.

A surface base must be aligned to 64 KB and its metadata base to 256
bytes. For block index ``g = (A - base) >> 8`` the slice-local index is
``j = g >> 2``, and the block's code is nibble ``j mod 128`` of the 64-byte
metadata line at ``meta_base + (j >> 7) * 256 + slice * 64``. An
even-numbered nibble is the low half of its byte. The codes, the
stored layouts of every mode and the compressor's choice of mode are given
in the depth codec specification. A memory image that holds a surface
written through the block therefore holds, for every block, its code in the
metadata and its payload in the first sectors of the block. Sectors beyond
the payload are not written.

A surface can be read or written only with agent-coherent accesses. A
system-coherent or uncached access to a managed block completes with an
error and changes nothing. Software must not change an entry while its
surface has traffic in flight. It must flush the surface and disable the
entry first.

Maintenance
===========

Commands
--------

Maintenance commands are written to ``MAINT_CMD`` (Section 10.2). One
command runs at a time, across all four slices. The command is done when
every slice has finished it and every memory write it caused has its
response. ``MAINT_STATUS`` then reports done, and ``IRQ_STATUS`` bit 3 is
set.

.. list-table:: Maintenance commands
   :header-rows: 1

   * - Code
     - Command
     - Effect
   * - 1
     - Flush range
     - Dirty lines with any byte in ``[start, end)`` and every dirty
       metadata line are written back, and every line in the range is
       invalidated. Metadata lines stay in the metadata cache.
   * - 2
     - Invalidate range
     - Lines in the range are dropped without write-back
   * - 3
     - Flush all
     - Every dirty line and every dirty metadata line is written back and
       every line of the L2 is invalidated. Metadata lines stay in the
       metadata cache.
   * - 4
     - Invalidate all
     - The whole cache is dropped, including dirty data and metadata
   * - 5
     - Fast clear
     - Every block of the surface named in ``MAINT_CMD`` becomes CLEAR, so it
       reads as the surface's clear value
   * - 6
     - Decompress in place
     - Every block of the range whose code is not RAW, CLEAR included, is
       rewritten in memory raw, with its code set to RAW

A flush leaves clean metadata lines in the metadata cache. Software that
changes metadata in memory itself must run an invalidate all after the flush
and before the change, because the cached codes would otherwise be used.

A range is given by ``MAINT_START`` and ``MAINT_END`` at line granularity.
Commands are applied by walking the cache, not the address range, so their
time does not depend on the size of the range.

Client Traffic During a Command
-------------------------------

Traffic continues while a command runs. The outcome for one block or line is
given below.

.. list-table:: Outcomes of client traffic during a command
   :header-rows: 1

   * - Command
     - A client write to the range during the command
     - A client read of the range during the command
   * - Flush and invalidate of a range or all
     - Is kept: it is either written back by the command or left in the cache
       and written back later
     - Returns a value allowed by Section 5
   * - Fast clear
     - Is held until the block's code is CLEAR, then performed on the cleared
       block
     - Is held until the block's code is CLEAR, and returns the clear value
       or the value of a write performed after it
   * - Decompress in place
     - Is kept; the block ends raw, or compressed again by a later eviction
     - Returns a value allowed by Section 5

An invalidate drops dirty data in its range, which is the purpose of the
command. A client write performed before the walk reaches its line may be
dropped by it, and one performed after is kept.

A write whose acknowledgement the client has received before the command is
written to ``MAINT_CMD`` is ordered ahead of a fast clear, so its bytes are
cleared with the rest of the surface. This holds for a write that the slice
acknowledged and then held back behind another line, which the slice replays
before the clear walks its cache. A read issued before the command may
return the old value or the clear value.

Errors
======

No error becomes silent data. Every error either is corrected and logged,
or reaches the requester as an error response and is logged.

.. list-table:: Error actions seen at the ports
   :header-rows: 1

   * - Error
     - What a client sees
     - Logged as
   * - L1 tag or data parity
     - Nothing; the access is refetched from the L2
     - corrected
   * - L2 tag, data, metadata or write-back buffer single-bit
     - Nothing; the data is corrected
     - corrected
   * - L2 data double-bit in a clean line
     - Nothing; the line is refetched from memory
     - corrected
   * - L2 data double-bit in a dirty line
     - Every later read of the sector gets an error response; the
       write-back carries ``WPOISON``
     - uncorrected
   * - L2 tag double-bit
     - Reads, writes and atomics of the set's lines that are not in the
       cache complete with an error and change nothing until software clears
       the quarantine
     - uncorrected
   * - Metadata double-bit
     - Reads of the blocks whose codes were lost get an error response
     - uncorrected
   * - Metadata line read that fails after the programmed retries, or times
       out
     - Every request waiting on the code of a block of the line gets an
       error response. Unless the L2 holds written bytes of the block,
       nothing of that block is installed or written back, and a later read
       of the block reads its code and data again. A block that holds them
       is installed as after a failed fill (below).
     - uncorrected, by the memory interface
   * - Metadata line read that fails again when the line is read to merge a
       written code
     - The written codes are dropped and the line is quarantined as after a
       write that failed, so reads of its blocks get an error response until
       the entry is cleared. The flush or invalidate command that ends next
       sets ``MAINT_STATUS`` bit 2. The line is read from memory at most
       2 x (1 + ``MEM_RETRY``) times before it is quarantined.
     - uncorrected, each failed read by the memory interface
   * - Dirty managed block with a poisoned sector
     - The block is stored raw with poison; reads of poisoned sectors get an
       error response
     - already logged
   * - ``SLVERR`` or ``DECERR`` after the programmed retries, on a read
     - Every request waiting on the read gets an error response
     - uncorrected
   * - ``SLVERR`` or ``DECERR`` after the programmed retries, on a write
     - Every later read of the line gets an error response (quarantine); for
       a managed block, of the whole 256-byte block. For a metadata line, a
       read of one of its blocks may return the block's data or complete with
       an error.
     - uncorrected
   * - ``SLVERR``, ``DECERR`` or ``RPOISON`` on an AXI5 atomic
     - The atomic gets an error response at once, without a retry
     - uncorrected
   * - Memory timeout of an AXI5 atomic
     - The atomic gets an error response. Memory may still perform it, so
       its line is quarantined as after a write that failed.
     - uncorrected
   * - Memory timeout
     - Every request waiting on the transaction gets an error response. A
       write that times out is quarantined as a write that failed after its
       retries.
     - uncorrected
   * - A memory write that a system barrier waits for fails after the
       programmed retries, or times out
     - Every system release whose barrier waited for the write completes with
       an error, whichever client or command wrote the line. The agent part
       of the release and the acquire part of an acquire-release fence are
       still performed. The store of a store-release and the atomic of an
       atomic with release are not performed. Agent releases are not affected.
     - already logged, as the failed write
   * - Decompressor consistency failure
     - Every read of the block gets an error response until it is rewritten
     - uncorrected
   * - ``RPOISON`` on read data
     - Reads of the poisoned sectors get an error response
     - uncorrected
   * - Transit RAM single-bit, data or control field
     - Nothing; the word is corrected as it is read
     - corrected, source 14
   * - Transit RAM double-bit or parity error in a data field
     - The data it carries is poisoned (a load or fill beat answers with an
       error, a write is stored with its bytes poisoned), and the request
       completes
     - uncorrected, source 14
   * - Transit RAM double-bit error in a control field
     - Fatal error of the unit: ``IRQ_STATUS`` bit 5 is set, every request
       the unit can still identify completes with an error, and the block
       must be reset. The request whose fields were lost may never complete.
     - uncorrected, source 15

Transit and staging RAMs hold requests and data on their way through a unit.
A field that identifies or orders a request (address, source, tag, byte
mask, list link, counter) is a control field and carries SECDED in code words
of its own, because it cannot be poisoned. Data that cannot be fetched again
(write data, merged or dirty bytes) carries SECDED per 64 bits, and other
data carries SECDED or parity. A record of source 14 or 15 carries the
transit RAM identifier below in its syndrome field, and the request's line
address where the control fields were readable, otherwise the RAM row in
address bits 15:0. Crossbar records carry unit 4.

.. list-table:: Transit RAM identifiers
   :header-rows: 1

   * - Identifier
     - RAM
   * - 0x01
     - L1 MSHR merged-request RAM
   * - 0x02
     - L1 write-combining buffer data
   * - 0x03
     - L1 write-combining buffer control fields
   * - 0x04
     - L1 fill buffer
   * - 0x05
     - Scope unit table
   * - 0x10
     - Crossbar request queues
   * - 0x11
     - Crossbar write-data queues
   * - 0x12
     - Crossbar response data queues
   * - 0x13
     - Crossbar acknowledgement queues
   * - 0x20
     - Slice wait-data RAM (write data per 64 bits; its mask and poison
       are a control field)
   * - 0x21
     - Slice wait-entry control fields
   * - 0x22
     - Slice response hold RAM
   * - 0x23
     - Slice response queue RAM
   * - 0x24
     - Slice fill payload staging
   * - 0x25
     - Slice eviction beat queue
   * - 0x26
     - Other slice staging RAMs

The crossbar queues are protected as listed below. A check runs when a word
leaves its RAM (write data and response data) or reaches the head of its
queue (requests and acknowledgements), so it adds no cycle to any path. The
row in address bits 15:0 of a crossbar record is the queue word, with the
fields given from the most significant end.

.. list-table:: Crossbar queue protection
   :header-rows: 1

   * - Queue (identifier)
     - Code words
     - Double-bit error in the payload
     - Double-bit error in the control field
     - Row
   * - Requests (0x10)
     - The whole 125-bit packet is one control word (9 check bits)
     - none
     - The request is dropped at the head of its queue and its credit is
       returned
     - slice, cluster, slot (2 + 3 + 2 bits)
   * - Write data (0x11)
     - Eight 64-bit data words (8 check bits each), and the byte mask,
       poison and last bits as one control word (8 check bits)
     - The beat goes on with the poison bit of each damaged 64-bit word set
     - The beat goes on with every poison bit set
     - cluster, slice, slot (3 + 2 + 3 bits)
   * - Response data (0x12)
     - Eight 64-bit data words (8 check bits each), and the error, last,
       beat, unit and index fields as one control word (6 check bits)
     - The beat goes on with its error bit set
     - The beat is dropped and its credit is returned. It ends any packet
       it was part of, so the cluster is not held.
     - slice, cluster, slot (2 + 3 + 3 bits)
   * - Acknowledgements (0x13)
     - The whole 9-bit packet is one control word (5 check bits)
     - none
     - The acknowledgement is dropped and its credit is returned
     - slice, cluster, slot (2 + 3 + 2 bits)

A corrected request is logged with its line address (bits 6:0 zero) in
place of the row. The first control field lost in the crossbar makes it
fatal until reset: every write beat it sends from then on carries all
eight poison bits, and every response beat and acknowledgement has its
error bit set. A dropped write can leave its data beats to the writes
behind it, and the poison keeps them from being stored as good data.
Requests still pass unchanged, so each of them completes with an error.
The crossbar sends at most one record a cycle. It keeps one pending record
for each queue check (eight write-data RAMs, two checks at each slice's
request end, and one per slice for response data and for
acknowledgements), and a second error at the same check while its record
still waits is not logged.

An error is found, and logged, when the block reads the damaged word or
entry: on a client access, a write-back, a memory write or its retry, or a
scrubber read. An error in a word that is overwritten, or dropped from a
clean line, before anything reads it is never found and is not logged,
and no data depends on it.

A write from a client always completes: a posted store is never reported
back to the client, and a store-release or back-end write is acknowledged
once the L2 has ordered it. A write that later fails in memory is reported
through the error log and the quarantine, and to every system release whose
barrier waited for it. A full-sector write clears the sector's poison.

A managed block whose fill fails while it holds acknowledged write bytes is
installed with all eight sectors dirty and poisoned, so no unwritten memory
is later returned without an error. An atomic or write to a quarantined line
completes with an error and changes nothing.

Reset and Initialization
========================

A single rising edge of ``clk`` with ``rst_n`` low is a full reset. A reset
discards everything in the block: dirty lines, dirty metadata,
queued writes and transactions in flight. The memory is expected to be reset
with the block, or at least to discard the block's outstanding transactions.
Surface data and metadata written by the block since the last completed flush
are undefined after a reset. Memory written by completed writes (an AXI
``OKAY`` response before the reset) keeps its value.

After ``rst_n`` rises, every slice clears its tag and metadata arrays and
every L1 clears its valid bits. ``STATUS.INIT_DONE`` is set when all are
done, within 1,024 cycles of the reset. Until then ``s_core_ready``,
``s_zb_ready`` and ``s_zb_wready`` are low. The APB port is usable in the
first cycle after reset, and its registers hold their reset values. No port
accepts a transfer while ``rst_n`` is low.

A client may rely on the following after a reset: every register reads its
reset value, no response of a request accepted before the reset is ever
delivered, and every load after ``INIT_DONE`` returns memory's value or a
value written after the reset.

Registers
=========

All registers are 32 bits. Reserved bits read zero and ignore writes. An
access to an address not listed completes with ``PSLVERR`` and has no
effect. RO registers ignore writes. WO registers (``ERRQ_POP``,
``QUAR_CLEAR``) read zero. W1C bits are cleared by writing one.

Identification and Control
--------------------------

.. list-table:: Identification and control registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x5448_4232
     - Block identifier
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x0000_0100
     - Register map version 1.0
   * - 0x0008
     - ``STATUS``
     - RO
     - 0
     - bit 0 ``INIT_DONE``, bit 1 ``MAINT_BUSY``, bits 7:4 slices quarantined
       whole
   * - 0x0100
     - ``WCB_IDLE``
     - RW
     - 64
     - bits 15:0: cycles an L1 write-combining buffer entry may sit unchanged
       before it is sent; 0 sends every entry at once
   * - 0x0104
     - ``MEM_RETRY``
     - RW
     - 3
     - bits 3:0: retries after a failed memory read or write
   * - 0x0108
     - ``MEM_TIMEOUT``
     - RW
     - 0x0040
     - bits 15:0: memory timeout in units of 64 cycles; 0 disables it
   * - 0x010C
     - ``SCRUB_CTRL``
     - RW
     - 0
     - bit 0 enable, bits 31:8 cycles between two scrub reads

Maintenance
-----------

.. list-table:: Maintenance registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0200
     - ``MAINT_CMD``
     - RW
     - 0
     - bits 2:0 command (Section 7.1), bits 11:8 surface for fast clear, bit 31
       start (writing 1 starts the command if none is busy, reads 0)
   * - 0x0204
     - ``MAINT_START_LO``
     - RW
     - 0
     - start address bits 31:7 (bits 6:0 read zero)
   * - 0x0208
     - ``MAINT_START_HI``
     - RW
     - 0
     - bits 7:0 start address bits 39:32
   * - 0x020C
     - ``MAINT_END_LO``
     - RW
     - 0
     - end address bits 31:7, exclusive
   * - 0x0210
     - ``MAINT_END_HI``
     - RW
     - 0
     - bits 7:0 end address bits 39:32
   * - 0x0214
     - ``MAINT_STATUS``
     - RO, W1C
     - 0
     - bit 0 busy (RO), bit 1 done (W1C), bit 2 a write of the command failed
       (W1C)

A write to ``MAINT_CMD`` with start set while a command is busy is ignored
and sets nothing. Command codes 0 and 7 are reserved and must not be
started.

Errors and Interrupts
---------------------

.. list-table:: Error and interrupt registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0300
     - ``IRQ_STATUS``
     - W1C
     - 0
     - bit 0 corrected error, bit 1 uncorrected error, bit 2 error record
       queue overflow, bit 3 maintenance done, bit 4 quarantine overflow,
       bit 5 fatal unit error (a record of source 15)
   * - 0x0304
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one enable per ``IRQ_STATUS`` bit
   * - 0x0308
     - ``FIRST_ERR_ADDR_LO``
     - RO
     - 0
     - address bits 31:0 of the first error since the last clear
   * - 0x030C
     - ``FIRST_ERR_ADDR_HI``
     - RO
     - 0
     - bits 7:0 address bits 39:32
   * - 0x0310
     - ``FIRST_ERR_INFO``
     - RO, W1C
     - 0
     - bit 31 valid (W1C, clears the first-error record), bit 30 uncorrected,
       bits 27:24 source (error source table), bits 19:16 unit (slice 0 to 3,
       crossbar 4, or cluster 8 to 15), bits 7:0 syndrome (the transit RAM
       identifier for sources 14 and 15)
   * - 0x0314
     - ``CE_COUNT``
     - RW
     - 0
     - corrected errors, saturating at 0xFFFF_FFFF; a write with any strobe
       set clears it, whatever the data
   * - 0x0318
     - ``UE_COUNT``
     - RW
     - 0
     - uncorrected errors, saturating; cleared as ``CE_COUNT``
   * - 0x0320
     - ``ERRQ_STATUS``
     - RO
     - 0
     - bits 5:0 records in the queue (0 to 32), bits 31:16 records dropped
       since the last pop of an empty queue, saturating
   * - 0x0324
     - ``ERRQ_ADDR_LO``
     - RO
     - 0
     - head record's address bits 31:0
   * - 0x0328
     - ``ERRQ_ADDR_HI``
     - RO
     - 0
     - bits 7:0 head record's address bits 39:32
   * - 0x032C
     - ``ERRQ_INFO``
     - RO
     - 0
     - head record in the ``FIRST_ERR_INFO`` layout, bit 31 set while the
       queue holds a record
   * - 0x0330
     - ``ERRQ_POP``
     - WO
     - 0
     - a write with any strobe set removes the head record; a pop of an
       empty queue clears the dropped count
   * - 0x0340 + 8 * g
     - ``GROUP_CE_COUNT``
     - RW
     - 0
     - corrected errors of source group ``g`` (0 to 7), saturating; cleared as
       ``CE_COUNT``
   * - 0x0344 + 8 * g
     - ``GROUP_UE_COUNT``
     - RW
     - 0
     - uncorrected errors of source group ``g``, saturating; cleared as
       ``CE_COUNT``

Every error is counted in ``CE_COUNT`` or ``UE_COUNT`` and enters the record
queue. When the queue is full the record is dropped and counted in
``ERRQ_STATUS``, and ``IRQ_STATUS`` bit 2 is set. No error is dropped
without being counted. While the queue is empty, ``ERRQ_ADDR_LO``,
``ERRQ_ADDR_HI`` and ``ERRQ_INFO`` read zero. ``IRQ_STATUS`` bit 4 is set
when a slice becomes quarantined whole. The error sources are listed below.

.. list-table:: Error sources
   :header-rows: 1

   * - Code
     - Source
   * - 0
     - L1 tag parity
   * - 1
     - L1 data parity
   * - 2
     - L2 tag ECC
   * - 3
     - L2 data ECC
   * - 4
     - Metadata tag ECC
   * - 5
     - Metadata data ECC
   * - 6
     - Write-back buffer ECC
   * - 7
     - AXI read error response
   * - 8
     - AXI write error response
   * - 9
     - Memory timeout
   * - 10
     - Decompressor consistency check
   * - 11
     - Quarantine hit or overflow
   * - 12
     - ``RPOISON`` on read data
   * - 13
     - L2 data ECC found by the scrubber
   * - 14
     - Transit RAM ECC or parity
   * - 15
     - Transit RAM control field, uncorrectable (fatal)

A record of source 10 carries the address of the failing block, with bits
7:0 zero, and is raised once for each fill of the block that fails its
checks. A block whose payload arrived with ``RPOISON`` or whose code is
``POISON`` fails the same checks but is not logged again under source 10. An
L2 data record of a write-back carries the line address, and a word of a
sector that was already poisoned is not logged again when it is written back.
A write that covers part of a word reads the word first, and an error it finds
there is logged as source 3 at the written half (bits 5:0 zero).

Every error is also counted in the counters of its source group, listed
below. Sources 10 and 11 belong to no group and are counted in the totals
only, so the groups add up to ``CE_COUNT`` and ``UE_COUNT`` only when no such
error occurred and no counter has saturated.

.. list-table:: Error source groups
   :header-rows: 1

   * - Group
     - Name
     - Sources
   * - 0
     - L1
     - 0, 1
   * - 1
     - L2 tag
     - 2
   * - 2
     - L2 data
     - 3
   * - 3
     - Metadata
     - 4, 5
   * - 4
     - Write-back buffer
     - 6
   * - 5
     - Memory responses
     - 7, 8, 9, 12
   * - 6
     - Scrubber
     - 13
   * - 7
     - Transit RAMs
     - 14, 15

Quarantine
----------

Each slice has a quarantine table of 16 entries. An entry holds a line
address (a write that failed after its retries or timed out, or an AXI5
atomic that timed out, or the whole block of a managed block) or a set (an
L2 tag double-bit error). A miss that matches an entry completes with an
error and reads no memory. When a slice's table
overflows, the whole slice is quarantined and every miss to it completes
with an error until software clears the table.

.. list-table:: Quarantine registers of slice ``s``, at ``0x0400 + s * 0x100``
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x00
     - ``QUAR_VALID``
     - RO
     - 0
     - bits 15:0 entry valid, bit 31 slice quarantined whole
   * - +0x04
     - ``QUAR_CLEAR``
     - WO
     - 0
     - bits 15:0 clear the entries written with 1, bit 31 clear the whole-slice
       state and every entry
   * - +0x80 + 8 * i
     - ``QUAR_ENTRY_LO``
     - RO
     - 0
     - entry ``i``: bits 31:7 address bits 31:7, bit 1 whole block, bit 0 set
       entry (the address then names the set). A whole-block entry holds the
       address of the line whose write failed.
   * - +0x84 + 8 * i
     - ``QUAR_ENTRY_HI``
     - RO
     - 0
     - bits 7:0 address bits 39:32

Surface Table
-------------

Entry ``n`` (0 to 15) is at ``0x1000 + n * 0x20``. A write to any register of
an entry is sent to every slice before the next APB access completes.

.. list-table:: Surface entry registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x00
     - ``SURF_CTRL``
     - RW
     - 0
     - bit 0 enable, bit 1 compress enable, bits 5:4 format (0 D16, 1 D24 in
       32-bit words, 2 D32F; 3 reserved, treated as disabled)
   * - +0x04
     - ``SURF_BASE_LO``
     - RW
     - 0
     - bits 31:16 base address bits 31:16
   * - +0x08
     - ``SURF_BASE_HI``
     - RW
     - 0
     - bits 7:0 base address bits 39:32
   * - +0x0C
     - ``SURF_SIZE``
     - RW
     - 0
     - bits 11:0 pitch in blocks per row, bits 27:16 height in rows of blocks
   * - +0x10
     - ``SURF_CLEAR``
     - RW
     - 0
     - clear value, in the format's bit pattern (D16 in bits 15:0, D24 in
       bits 23:0)
   * - +0x14
     - ``SURF_META_LO``
     - RW
     - 0
     - bits 31:8 metadata base bits 31:8
   * - +0x18
     - ``SURF_META_HI``
     - RW
     - 0
     - bits 7:0 metadata base bits 39:32

A surface covers ``pitch * height`` blocks from its base. An address matches
the enabled entries whose range holds it, and the lowest matching index is
used. With compress enable clear, the block is still managed and keeps its
code, but every eviction stores it raw.
