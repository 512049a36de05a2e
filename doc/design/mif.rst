.. ============================================================================
.. mif.rst
.. Memory interface design section
.. ============================================================================

=====================
Memory Interface
=====================

1. Design
=========

``thb_mif_core`` is the AXI4 master of one L2 slice. It takes read requests
and write-back entries from the tag pipeline, issues them on a 512-bit AXI4
port with the AXI5 poison signals, and returns fill data beats and write
completions. It also sends AXI5 atomic transactions for the slice. It
contains four units.

- ``thb_mif_rd`` holds 144 read slots, the R stage, the timeout scan and
  the fill records. Its input, issue and fill queues and the slot pools are
  ``thb_mif_rd_queues``, and its read ID pools, ID table and AR register are
  ``thb_mif_rd_ar``.
- ``thb_mif_wbb`` is the 16 KB write-back buffer (WBB). It holds the entry
  table, the SECDED-protected data RAM, the per-line ordering chains and the
  barrier. The write stage and its SECDED encoders are ``thb_mif_wbb_write``,
  the entry pools and the line match are ``thb_mif_wbb_alloc``, and the ready
  queues and issue order are ``thb_mif_wbb_issue``. The W beat path (command
  queue, row reads, correction and beat queue) is ``thb_mif_wbeat``, placed
  in ``thb_mif_wbb_issue``.
- ``thb_mif_wport`` holds ``thb_mif_wr`` (the write ID pools, the AW register
  and the B stage) and the merge of the write-back and atomic AW and W
  channels.
- ``thb_mif_amo`` holds 16 atomic entries, one per atomic ID, with their
  AW and W queues and the result register.

``thb_mif_free_list`` provides every pool (read slots, WBB entries, read and
write IDs). Indices never used since reset come from a counter and returned
indices from a FIFO, so every pool can allocate in the first cycle after reset
and no pool is searched.

A shared prescaler divides the clock by ``THB_TIMEOUT_PRESCALE`` (64) and
advances a 16-bit tick count. Every read and every write records the tick
count when it is queued for memory, and its age is the difference to the
current count.

The AXI outputs and the fill beats leave from registers or FIFOs, through
the source multiplexers of the AW and W channels. ``bready`` and ``rready``
are the exception, because they decode the incoming ID (Section 9.2).
``m_wbb_alloc_id`` is decoded from the free list head in the same cycle, and
the ``m_wdone`` outputs from the registered response and the entry table. The
longest paths are expected to be the 33-bit line compare across 128 entries
with its one-hot reduction, and the 256-to-1 ID table read followed by the
144-to-1 slot read in the R stage. No pool is searched by a priority encoder,
except the 16 atomic entries, whose free and complete flags are flops.
Synthesis and timing have not been run on this unit.

2. Ports
========

The AXI channels carry the signals below. Every burst is INCR. ``wpoison``
and ``rpoison`` carry one bit per 64-bit granule.

.. list-table::
   :header-rows: 1

   * - Channel
     - Signals
     - Values driven by the interface
   * - AW
     - ``m_axi_awid[7:0] awaddr[39:0] awlen[7:0] awsize[2:0] awburst awlock awcache awprot awqos awatop[5:0] awvalid awready``
     - ``awsize`` 6, ``awlen`` 0 or 1, ``awcache`` 0011, ``awprot`` 000, ``awqos`` 0, ``awatop`` 0 except for atomics (Section 9)
   * - W
     - ``m_axi_wdata[511:0] wstrb[63:0] wlast wpoison[7:0] wvalid wready``
     - strobes from the collected masks
   * - B
     - ``m_axi_bid[7:0] bresp[1:0] bvalid bready``
     -
   * - AR
     - ``m_axi_arid[7:0] araddr[39:0] arlen[7:0] arsize[2:0] arburst arlock arcache arprot arqos arvalid arready``
     - ``arsize`` 5 or 6 (Section 3.2), ``arqos`` 0
   * - R
     - ``m_axi_rid[7:0] rdata[511:0] rresp[1:0] rlast rpoison[7:0] rvalid rready``
     - beats of different IDs may interleave

The client ports are listed in the next table. All handshakes are
valid/ready unless noted.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``s_rd_valid``, ``s_rd_ready``
     - in, out
     - 1
     - read request handshake
   * - ``s_rd_addr``
     - in
     - 40
     - start address, 32-byte aligned
   * - ``s_rd_sectors``
     - in
     - 4
     - 1 to 8 sectors inside one 256-byte block
   * - ``s_rd_tag``
     - in
     - ``RD_TAG_W``
     - returned with every fill beat of the request
   * - ``s_rd_meta``
     - in
     - 1
     - metadata read, own queue, slots and IDs
   * - ``m_fill_valid``, ``m_fill_ready``
     - out, in
     - 1
     - fill beat handshake, ready may drop at any time
   * - ``m_fill_data``
     - out
     - 512
     - beat on its address lanes
   * - ``m_fill_chunk``
     - out
     - 2
     - 64-byte chunk of the block
   * - ``m_fill_sector_valid``
     - out
     - 2
     - halves of the beat that hold requested data
   * - ``m_fill_poison``
     - out
     - 8
     - ``rpoison`` of the beat
   * - ``m_fill_tag``, ``m_fill_meta``
     - out
     - ``RD_TAG_W``, 1
     - from the request
   * - ``m_fill_last``
     - out
     - 1
     - the request is complete
   * - ``m_fill_err``
     - out
     - 1
     - the request failed, only with ``m_fill_last``
   * - ``s_wbb_alloc_valid``, ``s_wbb_alloc_meta``, ``s_wbb_alloc_addr``
     - in
     - 1, 1, 40
     - allocate an entry for a 128-byte line (no ready)
   * - ``m_wbb_alloc_id``
     - out
     - 7
     - entry allocated in this cycle, combinational
   * - ``m_wbb_room_data``, ``m_wbb_room_meta``
     - out
     - 8, 3
     - free entries of each class, registered
   * - ``s_wbb_wr_valid``, ``s_wbb_wr_id``, ``s_wbb_wr_half``
     - in
     - 1, 7, 1
     - one 64-byte half of an entry (no ready)
   * - ``s_wbb_wr_data``, ``s_wbb_wr_mask``, ``s_wbb_wr_poison``
     - in
     - 512, 64, 8
     - data, byte mask and granule poison of the half
   * - ``s_wbb_wr_last``
     - in
     - 1
     - the entry is complete
   * - ``m_wdone_valid``, ``m_wdone_id``, ``m_wdone_addr``, ``m_wdone_err``
     - out
     - 1, 7, 40, 1
     - the entry is answered and leaves the buffer in this cycle
   * - ``s_match_valid``, ``s_match_line``
     - in
     - 1, 33
     - line address query
   * - ``m_match_hit``, ``m_match_id``
     - out
     - 1, 7
     - answer in the next cycle, youngest matching entry
   * - ``s_amo_valid``, ``s_amo_ready``
     - in, out
     - 1
     - atomic request handshake (Section 9)
   * - ``s_amo_addr``, ``s_amo_op``, ``s_amo_size``
     - in
     - 40, 4, 1
     - address aligned to the size, opcode 0 to 9, size (0 for 32 bits, 1 for 64 bits)
   * - ``s_amo_operand``, ``s_amo_compare``
     - in
     - 64, 64
     - operand and CAS compare value, both at bit 0
   * - ``s_amo_store``
     - in
     - 1
     - send opcodes 0 to 7 as AtomicStore, with no old value returned
   * - ``s_amo_tag``
     - in
     - ``RD_TAG_W``
     - returned with the result
   * - ``m_amo_valid``, ``m_amo_ready``
     - out, in
     - 1
     - atomic result handshake
   * - ``m_amo_tag``, ``m_amo_data``, ``m_amo_err``
     - out
     - ``RD_TAG_W``, 512, 1
     - tag, old value at the lanes of the address with other bytes zero, error
   * - ``m_amo_lost``, ``m_amo_addr``
     - out
     - 1, 40
     - the atomic timed out and may still be performed, and its address
   * - ``s_bar_valid``, ``s_bar_ready``, ``m_bar_done``, ``m_bar_err``
     - in, out, out, out
     - 1
     - system barrier, one at a time, and with ``m_bar_done`` whether a
       write it counted retired with an error
   * - ``cfg_retry``, ``cfg_timeout``
     - in
     - 4, 16
     - retries after the first attempt, timeout in ticks (0 disables)
   * - ``m_evt_valid``, ``m_evt_data``
     - out
     - 1, ``THB_EVT_W``
     - error record, one a cycle
   * - ``busy``
     - out
     - 1
     - any request, entry or ID in use

3. Reads
========

3.1 Queues, slots and IDs
-------------------------

A read request enters one of two input queues of two entries, chosen by
``s_rd_meta``, so ``s_rd_ready`` depends on ``s_rd_meta``. From its input
queue the request takes a read slot, which holds its address, sector count,
tag, retry count, tick stamp and per-beat delivery mask. The slot index is
pushed into the issue queue of its class. The slot pools and issue queues
are listed below.

.. list-table::
   :header-rows: 1

   * - Class
     - Slots
     - Issue queue depth
     - Read IDs
   * - Data
     - 0 to 127
     - 128
     - 0 to 207
   * - Metadata
     - 128 to 143
     - 16
     - 208 to 239
   * - Reserved for AXI5 atomics
     -
     -
     - 240 to 255

The AR stage takes the metadata head first and the data head otherwise. A
head is issued when the AR register is free and a read ID of its class is
free. The ID is recorded against the slot and the slot against the ID. A
metadata read therefore never waits for a data slot, a data ID or a place in
the data issue queue. Both classes share the AR register itself.

3.2 Burst shapes
----------------

A request whose first sector is even and whose sector count is even is read
as ``n/2`` full 64-byte beats (``arsize`` 6). Any other request is read as
``n`` narrow 32-byte beats (``arsize`` 5), one sector per beat on its own
address lanes. Nothing past the last requested sector is read, which holds
for compressed payloads of an odd sector count. The cost is one beat per
sector instead of one per two sectors for those requests. The shapes are
given in the next table.

.. list-table::
   :header-rows: 1

   * - Request
     - ``araddr``
     - ``arsize``
     - ``arlen``
   * - Line (4 sectors, line aligned)
     - line address
     - 6
     - 1
   * - Block (8 sectors)
     - block address
     - 6
     - 3
   * - One sector
     - sector address
     - 5
     - 0
   * - Odd start or odd count, ``n`` sectors
     - first sector address
     - 5
     - ``n - 1``

3.3 Fill return
---------------

R beats are registered, then routed by ID to their slot. Beats of different
IDs may interleave in any order. Beats of one ID arrive in order, which sets
the chunk and valid halves of each beat. A beat is passed to the four-entry
fill queue if it is OKAY and its beat index has not been delivered by an
earlier attempt. ``m_fill_last`` is set on the beat that completes the
request. Back-pressure on the fill queue holds ``m_axi_rready`` low and does
not reach the write side.

A request completes exactly once, with one beat that has ``m_fill_last``
set. A failed request ends with a beat that has ``m_fill_err`` and
``m_fill_last`` set and both halves invalid. Beats delivered by the request
before it failed carry correct data, but the client must treat the whole
request as failed. After a retry, beats may arrive in a different chunk
order from the first attempt.

4. Write-back buffer
====================

4.1 Entries
-----------

The buffer has 128 entries of 128 bytes. Entries 124 to 127 are reserved for
metadata lines and are allocated only when ``s_wbb_alloc_meta`` is set. An
entry passes through the states below.

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
   * - FREE
     - in its free list
   * - OPEN
     - allocated, data not complete or an older entry of its line unanswered
   * - READY
     - complete and first of its line, in a ready queue
   * - ISSUED
     - AW and W sent or queued, waiting for B
   * - ZOMBIE
     - answered by a timeout, storage kept until no queue or W read refers to it

An entry is allocated with its line address and is visible to the line match
and to barriers from that cycle. Each half takes one write of data, mask and
poison. A second write of the same half replaces the first. The write with
``s_wbb_wr_last`` completes the entry. Each half must be written at most once
per allocation for the collected mask to equal the bytes written.

4.2 Data storage
----------------

Data is held in one ``thb_ram_1r1w`` of 256 rows of 656 bits, one row per
half: the 512 data bits with eight check bits per 64-bit word, and the mask
and poison (72 bits) with eight check bits of their own. Writes are
registered once and encoded before the RAM, so a half can be written every
cycle. The W path reads one row a cycle and corrects it.

.. list-table::
   :header-rows: 1

   * - Error in the row
     - Beat sent
     - Event
   * - One bit in a data word, mask or poison
     - corrected
     - ``THB_EVT_WBB``, corrected
   * - Two bits in a data word
     - data as read, that granule poisoned
     - ``THB_EVT_WBB``, uncorrected
   * - Two bits in the mask or poison
     - every strobe set, every granule poisoned
     - ``THB_EVT_WBB``, uncorrected

A row with a corrected word is written back to the RAM when the buffer's
own write leaves the port free, so a retry reads it clean and a second flip
in the word stays correctable. Uncorrectable words are written back as they
were read. Row reads for W beats stop while a corrected row waits for the
port, which bounds the waiting rows to two. A correction whose row is written
by the slice in the meantime is dropped, because the row then holds newer
data.

4.3 Line order and issue
------------------------

The entries of one line form a chain from oldest to youngest. The youngest
carries a tail flag, and a new entry of the line links behind it and starts
blocked. An entry is issued only while it is first in its chain, and the next
entry is unblocked when the first is answered (OKAY, final failure or
timeout). At most one write per line is therefore in flight on AXI, and the
writes of one line reach memory in allocation order.

Entries that become ready enter one of four queues: metadata and data, each
fed either by the data write or by a response (retry or unblock). Metadata
queues are served first and the two data queues take turns. An entry is
issued when the AW register is free, a write ID of its class is free and the
W command queue has room. The burst is the shortest that covers the chunks
with masked bytes, and ``wstrb`` and ``wpoison`` come from the stored mask
and poison. The shapes are given in the next table.

.. list-table::
   :header-rows: 1

   * - Masked chunks
     - ``awaddr``
     - ``awlen``
   * - both
     - line address
     - 1
   * - first only
     - line address
     - 0
   * - second only
     - line address + 64
     - 0
   * - none
     - line address, no strobes set
     - 0

The W path reads the rows of issued entries in AW order. Rows are read only
while the four-entry W queue and the ECC event queue can take every beat in
flight.

4.4 Match and barrier
---------------------

``s_match_line`` is compared with the line of every listed entry that holds
the tail flag, and with an allocation in the same cycle. The answer in the
next cycle names the youngest entry of the line. An entry answered in the
query cycle does not match.

A barrier is accepted when no barrier is pending. It records every entry
allocated before or in its cycle that is not answered in its cycle, and every
atomic accepted before or in its cycle. ``m_bar_done`` pulses once every
recorded entry has been answered and every recorded atomic has handed its
result to the result register. ``m_bar_err`` is set with it when a recorded
entry retired with ``m_wdone_err`` (its last failed attempt or its timeout),
so a barrier never waits for a late response.

5. Retry
========

An attempt answered with SLVERR or DECERR on any beat (reads) or on B
(writes) logs one event and is retried while its retry count is below
``cfg_retry``. A read retry returns its slot to the issue queue of its class
with a new ID. A write retry returns the entry to a ready queue, and the
entry stays first in its line. After the last attempt a read completes with
``m_fill_err`` and a write with ``m_wdone_err``. The event of a retried
attempt is logged as corrected and the event of the final attempt as
uncorrected, with ``bresp`` or ``rresp`` in the syndrome field.

6. Timeout
==========

Each side scans its table, one slot or entry per cycle. A read slot that is
queued or issued, or a write entry that is ready or issued, times out when
its age reaches ``cfg_timeout`` ticks. An entry blocked behind an older one of
its line does not time out until it is unblocked. A timeout is therefore
reported between ``(cfg_timeout - 1) * 64`` and ``cfg_timeout * 64`` cycles
after queueing, plus up to one scan (144 cycles for reads and 128 for writes),
unless an older entry of the line is still unanswered.

A timed-out read completes with ``m_fill_err``. If it was issued, its ID is
held and every beat for it is dropped until its late ``rlast`` frees it. A
queued read leaves its issue queue without using the AR channel. A timed-out
write completes with ``m_wdone_err`` and leaves its line chain and the
barrier at once. If it was issued, its ID is held until its late B. Its
storage is returned once its W beats have been read. Because a late write
can still reach memory after a younger write of the same line, the slice must
treat the line as failed (quarantine), as for a write that failed after its
retries. A stalled AR or AW channel holds at most one request in its
register, and every other request times out behind it.

7. Events
=========

Each record has the severity, source and address fields of ``THB_EVT_*``.
Reads, writes and the WBB RAM each have a four-entry event queue, and a
round-robin arbiter sends one record a cycle. A source stalls when its queue
is full, so no record is dropped. A fresh read beat with any ``rpoison`` bit
set logs one poison record. When that beat is also the last beat of a failed
attempt, it is held one cycle so that both records are logged. The records
are listed below.

.. list-table::
   :header-rows: 1

   * - Source
     - Severity
     - Address
     - Syndrome
   * - ``THB_EVT_AXI_READ``
     - corrected if retried, else uncorrected
     - request address
     - ``rresp``
   * - ``THB_EVT_AXI_WRITE``
     - corrected if retried, else uncorrected
     - line address
     - ``bresp``
   * - ``THB_EVT_TIMEOUT``
     - uncorrected
     - request or line address
     - 0
   * - ``THB_EVT_WBB``
     - corrected for a single error, uncorrected otherwise
     - address of the beat
     - syndrome of the first failing word
   * - ``THB_EVT_POISON_READ``
     - uncorrected
     - address of the 64-byte beat
     - ``rpoison`` of the beat

8. Reset
========

A reset discards every request, entry and ID. While ``rst_n`` is low,
``s_rd_ready``, ``s_bar_ready``, ``m_axi_rready`` and ``m_axi_bready`` are low
and both room counts read zero. In the first cycle after reset every pool is
full and a read, an allocation and a barrier are accepted. The memory side
must be reset with the interface, because responses to IDs issued before the
reset would otherwise be taken for new requests.

9. AXI5 atomics
===============

9.1 Transactions
----------------

An atomic request on ``s_amo_*`` takes a free entry of ``thb_mif_amo``,
whose index gives its ID (240 plus the index). The request is accepted while
an entry is free. Only one atomic per 128-byte line is on AXI at a time,
because AXI orders nothing across IDs. An atomic whose line is held by
another entry (in practice one that timed out and waits for its late
responses) takes its entry and waits there for the youngest earlier entry of
the line, so atomics to other lines are accepted and sent meanwhile. A
waiting atomic starts to age when it is sent. The entry index of an atomic
that is sent is queued for the AW side and for the W side, and a waiting
atomic whose line has become free is queued ahead of a new request. The AW and W of one atomic are single beats, and
``awlock``, ``awcache``, ``awprot`` and ``wpoison`` take the values of every
other write. Each opcode is sent as shown below.

.. list-table::
   :header-rows: 1

   * - Opcode
     - ``awatop`` (load form, store form)
     - Outbound data
   * - ADD
     - 100000, 010000
     - operand
   * - AND
     - 100001, 010001 (CLR)
     - inverted operand
   * - OR
     - 100011, 010011 (SET)
     - operand
   * - XOR
     - 100010, 010010 (EOR)
     - operand
   * - SMAX, SMIN
     - 100100 and 100101, 010100 and 010101
     - operand
   * - UMAX, UMIN
     - 100110 and 100111, 010110 and 010111
     - operand
   * - SWAP
     - 110000 (AtomicSwap)
     - operand
   * - CAS
     - 110001 (AtomicCompare)
     - compare value and swap value

The load form is used unless ``s_amo_store`` is set. SWAP and CAS always
return data. The transaction shapes are given in the next table, where
``n`` is the operand size in bytes.

.. list-table::
   :header-rows: 1

   * - Transaction
     - ``awaddr``
     - ``awsize``
     - ``awburst``
     - Strobes
   * - AtomicStore, AtomicLoad, AtomicSwap
     - request address
     - ``n``
     - INCR
     - ``n`` bytes at the address
   * - AtomicCompare, address aligned to ``2n``
     - request address
     - ``2n``
     - INCR
     - ``2n`` bytes from the address
   * - AtomicCompare, address in the upper half of its ``2n`` pair
     - request address
     - ``2n``
     - WRAP
     - ``2n`` bytes from the pair start

The compare value sits on the lanes of ``awaddr`` and the swap value on the
other half of the pair. The W beat carries the value copied to every
16-byte group of the bus, and the strobes select the lanes.

9.2 Channel merge
-----------------

The AW register of ``thb_mif_wr`` and the atomic AW queue share the AW
channel in ``thb_mif_wport``. When both have an address, they take turns. An address stays on the
channel from its first cycle until it is taken, and its source is written in
that cycle to an eight-entry W order queue. The W channel serves the source
at the head of that queue until ``wlast``, so W beats keep the AW order
without waiting for ``awready``. An address is not offered while the W order
queue is full.

B and R beats with IDs 240 to 255 go to ``thb_mif_amo``, which is always
ready, and every other beat goes to ``thb_mif_wr`` or ``thb_mif_rd`` as
before. ``bready`` and ``rready`` therefore depend on the ID.

9.3 Completion
--------------

An entry is complete when its B response and, for the load forms, AtomicSwap
and AtomicCompare, its R beat have arrived. One complete entry a cycle moves
to the result register, and the entry and its ID are free from then on. The
result holds the old value at the lanes of the address and zero elsewhere. An
entry completes with ``m_amo_err`` when ``bresp`` or ``rresp`` is not OKAY,
or when ``rpoison`` is set for the granule of the address. A failed atomic
logs one uncorrected event: ``THB_EVT_AXI_WRITE`` for a failed B,
``THB_EVT_AXI_READ`` for a failed R, each with the response in the
syndrome, and ``THB_EVT_POISON_READ`` for an R beat answered OKAY with
poison, with the beat's ``rpoison`` in the syndrome. It waits for room in
its event queue before it completes.

Atomics are not retried, because a retry could perform the operation twice.
A scan examines one atomic entry a cycle, and an atomic whose age reaches
``cfg_timeout`` ticks completes at once with ``m_amo_err`` and a
``THB_EVT_TIMEOUT`` event. Its entry keeps the ID and the line until the late
B and R arrive, which are then taken and dropped. The barrier does not wait
for it. The memory may still have performed the operation, so its result
carries ``m_amo_lost`` and the slice quarantines the line.

10. Verification
================

The unit testbench ``dv/unit/mif/tb_mif.sv`` drives the client ports of
``thb_mif_core`` against ``thb_axi_mem`` with the bound checker
``thb_mif_chk`` and compares every
fill beat, completion, match answer, barrier and event count with its own
reference. Atomics are taken off the AXI port in front of the memory model by
the testbench, which checks their shape and performs them on the model's
memory from the AXI5 operation table, with random delays on AW, W, B and R.
The expected result of every atomic comes from the atomic opcode table of the
interface datasheet, applied in acceptance order. Atomics also run during the
random traffic, so the AW and W merge is loaded from both sides. The cases
are listed below.

.. list-table::
   :header-rows: 1

   * - Case
     - What is checked
   * - First cycle after reset
     - a read and an allocation in the first cycle are accepted and complete
   * - Sector shapes
     - every start and count inside a block, data and metadata, with poison
   * - Poison read
     - six whole-block reads with poisoned granules, one uncorrected record
       per poisoned beat with its address and granule mask
   * - Bandwidth
     - 3000 line reads, no back-pressure, 192 to 200 cycles of latency
   * - Random traffic
     - reads, writes to 48 lines, matches and barriers, with back-pressure on
       every channel and on fills, reordering and interleaving
   * - Errors
     - 1, 2 and 3 error responses with ``cfg_retry`` 2, reads and writes, data
       and metadata, and one error with ``cfg_retry`` 0
   * - Timeouts
     - AR and AW held past ``cfg_timeout`` 4, then a read and a write answered
       1200 cycles late, then a write held on AW past the timeout with a
       barrier behind it, which must end with ``m_bar_err`` before the AW
       channel is released, and the buffer idle after the late response
   * - Barrier errors
     - in every phase, ``m_bar_err`` must equal whether an entry recorded by
       the barrier completed with ``m_wdone_err``
   * - Metadata queue
     - a metadata read is accepted while 130 data reads fill the data queue
   * - WBB ECC
     - one flipped bit corrected, two flipped bits written with poison, and
       a corrected row written back to the RAM before the retry of its
       failed write, which logs no second event
   * - Atomics
     - every opcode in load and store form, both sizes, both pair halves of a
       compare, from edge values, then 400 random atomics over six lines
   * - Atomic errors
     - SLVERR on four atomics and a poisoned target on three, with events
   * - Atomic timeout
     - two atomics answered 1200 cycles late with ``cfg_timeout`` 4, the IDs
       held until the late responses
   * - Atomic barrier
     - a barrier accepted behind six atomics answered 400 cycles later
   * - Reset under traffic
     - reset during mixed traffic with atomics, access in the first cycle,
       then more traffic
   * - End of test
     - every written line in memory equals the reference, bytes and poison

The figures below were measured with the command that follows the table,
for seeds 1 to 3. The bandwidth is the R beat rate at the memory over 4000
cycles of the line-read phase. Reads in flight are those held by the memory
model. They exceed the 96 needed because the R channel is saturated and
excess reads queue at the memory.

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
   * - Read bandwidth
     - 1.000 beats a cycle (64 bytes a cycle, 30.7 GB/s at 480 MHz)
   * - Reads in flight, mean and maximum
     - 126.0 and 128

.. code-block:: sh

   verilator --binary --timing --assert -Wno-fatal --x-assign unique \
       --x-initial unique +incdir+rtl -f dv/unit/mif/test.f \
       --top-module tb_mif -Mdir build/mif/obj
   build/mif/obj/Vtb_mif +verilator+rand+reset+2 +verilator+seed+1

The unit's mutant rows 11, 37 and 38 are killed by this test on seed 1. Rows
9 and 10 left the table when the W beat path moved out of ``thb_mif_wbb``.
Not yet run for this unit: synthesis and timing, formal proofs and coverage.
