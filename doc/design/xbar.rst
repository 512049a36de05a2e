=========================
Crossbar (``thb_xbar``)
=========================

1. Structure
============

The crossbar joins the eight cluster ports to the four L2 slices. It carries
three channels (requests, write data and response data) and an
acknowledgement sub-channel beside the response data. Every channel has its own
queues, arbiters and credits, so a packet never waits behind a packet of
another channel. The whole unit runs on ``clk`` and resets synchronously on
``rst_n``.

The RTL is split into six modules, listed below.

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - Module
     - Instances
     - Contents
   * - ``thb_xbar``
     - 1
     - Cluster edge registers, write-data queues of every cluster, request
       and write-data credit registers, one request end per slice, the two
       response channels
   * - ``thb_xbar_req_slice``
     - 4
     - Request queues of one slice, request arbiter, unclaimed beat counters,
       grant order queue, write-data output
   * - ``thb_xbar_rsp``
     - 2
     - Virtual output queues, allocator, output stage per cluster and credit
       registers of one response channel (data beats or acknowledgements)
   * - ``thb_xbar_alloc``
     - 2
     - Separable slice-to-cluster allocator with packet hold
   * - ``thb_xbar_shared_queue``
     - 12
     - Queues of one port sharing one RAM, with a head register per queue
       and, for write data, the read port held for a whole write (eight
       write-data sets of four queues, four response sets of eight), and
       the codes of the RAM words
   * - ``thb_xbar_err``
     - 1
     - Pending error record of every queue check, the merge to one record a
       cycle, and the fatal state

The data flow is drawn below. Request queues and response queues are placed
at the slice end of the crossbar. Write-data queues and the response output
stages are placed at the cluster end.

.. code-block:: text

   cluster c                                                       slice s
   ---------                                                       -------
   s_req  --> edge reg --> req queue (c,s) x8 ------> RR arbiter --> m_req
   s_wd   --> edge reg --> wd RAM of c, queue s --> grant order --> m_wd
   m_rsp  <-- 2-entry stage <-- allocator <-- rsp RAM of s, queue c <-- s_rsp
   m_ack  <-- 2-entry stage <-- allocator <-- ack VOQ (s,c) x8      <-- s_ack

2. Ports
========

Vectors of identical ports are flattened with the instance index outermost.
Cluster c occupies bits ``[c*W +: W]`` and slice s occupies ``[s*W +: W]``.
Per-pair pulses are indexed ``c*4+s`` on the cluster side and ``s*8+c`` on the
slice side. The packet layouts are the ``THB_XREQ_*``, ``THB_XWD_*``,
``THB_XRSP_*`` and ``THB_XACK_*`` fields of ``rtl/thb_defs.vh``.

The cluster-side ports are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 8 22 48

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``s_req_valid``
     - in
     - 8
     - Request packet from cluster c, sent only with a credit for the target
       queue
   * - ``s_req_slice``
     - in
     - 8 x 2
     - Target slice, computed by the sender from the address hash
   * - ``s_req_data``
     - in
     - 8 x ``THB_XREQ_W``
     - Request packet
   * - ``m_req_credit``
     - out
     - 8 x 4
     - One request credit of (c, s) returned, index ``c*4+s``
   * - ``s_wd_valid``, ``s_wd_slice``, ``s_wd_data``
     - in
     - 8, 8 x 2, 8 x ``THB_XWD_W``
     - Write-data beat, sent only with a credit
   * - ``m_wd_credit``
     - out
     - 8 x 4
     - One write-data credit of (c, s) returned, index ``c*4+s``
   * - ``m_rsp_valid``, ``m_rsp_ready``, ``m_rsp_data``
     - out, in, out
     - 8, 8, 8 x ``THB_XRSP_W``
     - Response data beats, valid/ready
   * - ``m_ack_valid``, ``m_ack_ready``, ``m_ack_data``
     - out, in, out
     - 8, 8, 8 x ``THB_XACK_W``
     - Acknowledgements, valid/ready

The slice-side ports are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 8 22 48

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``m_req_valid``, ``m_req_ready``, ``m_req_data``
     - out, in, out
     - 4, 4, 4 x ``THB_XREQ_W``
     - One request stream per slice, valid/ready
   * - ``m_req_cluster``
     - out
     - 4 x 3
     - Source cluster of the presented request
   * - ``s_req_admit``
     - in
     - 4 x 8
     - Slice s can take a request of cluster c in this cycle, index ``s*8+c``
   * - ``m_wd_valid``, ``m_wd_ready``, ``m_wd_data``
     - out, in, out
     - 4, 4, 4 x ``THB_XWD_W``
     - Write-data beats in the order of the accepted requests
   * - ``s_rsp_valid``, ``s_rsp_cluster``, ``s_rsp_data``
     - in
     - 4, 4 x 3, 4 x ``THB_XRSP_W``
     - Response beat into queue (s, c), sent only with a credit
   * - ``m_rsp_credit``
     - out
     - 4 x 8
     - One response credit of (s, c) returned, index ``s*8+c``
   * - ``s_ack_valid``, ``s_ack_cluster``, ``s_ack_data``
     - in
     - 4, 4 x 3, 4 x ``THB_XACK_W``
     - Acknowledgement into queue (s, c), sent only with a credit
   * - ``m_ack_credit``
     - out
     - 4 x 8
     - One acknowledgement credit of (s, c) returned, index ``s*8+c``

The error record port is listed below. Its records have the ``THB_EVT_*``
layout of the slices and L1s, and the RAS unit gives them unit 4.

.. list-table::
   :header-rows: 1
   :widths: 22 8 22 48

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``m_evt_valid``, ``m_evt_data``
     - out
     - 1, ``THB_EVT_W``
     - At most one error record a cycle, from a register (Section 6)

3. Queues and credits
=====================

Every queue has one credit counter in its sender, reset to the queue depth. A
credit is consumed by each packet or beat sent and comes back on the matching
``*_credit`` pulse exactly one cycle after the entry leaves its queue. The
crossbar holds no copy of these counters. Its queues can never overflow as long
as every sender respects its credits.

The queues are listed below.

.. list-table::
   :header-rows: 1
   :widths: 25 12 12 15 36

   * - Queue
     - Count
     - Depth
     - Width (bits)
     - Storage
   * - Request, per (c, s)
     - 32
     - 4 packets
     - 125 + 9 check
     - Head register, and a 3-entry ``thb_fifo`` (flops)
   * - Write data, per (c, s)
     - 32
     - 8 beats
     - 585 + 72 check
     - Head register, and a partition of the write-data RAM of cluster c
   * - Response data, per (s, c)
     - 32
     - 8 beats
     - 524 + 70 check
     - Head register, and a partition of the response RAM of slice s
   * - Acknowledgement, per (s, c)
     - 32
     - 4
     - 9 + 5 check
     - ``thb_fifo`` (flops)
   * - Grant order, per slice
     - 4
     - 4
     - 5
     - Head register, and a 3-entry ``thb_fifo`` (flops)
   * - Output stage, per cluster and channel
     - 16
     - 2
     - 524 or 9
     - ``thb_fifo`` (flops)

Request and write-data packets are registered at the cluster edge and written
into their queue in the next cycle. The long route across the crossbar
therefore has a whole cycle for requests. Write beats cross it from the
cluster-end queue heads to ``m_wd_data`` in the cycle in which they leave.

3.1 Shared RAMs
---------------

The deep queues of one port share one ``thb_ram_1r1w``, divided into one
partition of eight words per queue. The RAMs are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 10 16 14 32

   * - RAM
     - Count
     - Queues
     - Words x bits
     - Macros under ``THB_SYNTH_MACROS``
   * - Write data, per cluster
     - 8
     - 4, by slice
     - 32 x 657
     - 15 ``fakeregfile_32x46`` each
   * - Response data, per slice
     - 4
     - 8, by cluster
     - 64 x 594
     - 10 ``fakeregfile_64x64`` each

A cluster sends at most one write beat a cycle, and a slice at most one
response beat, so each RAM needs one write port. Each queue also has a head
register in flops that holds its oldest word. A word that arrives while its
queue has nothing in the RAM and a free head (empty, or leaving in this
cycle) is written straight into the head. Any other word is written into the
queue's partition of the RAM. A queue holds at most eight words (its
credits), so its partition of eight words never overflows, and a read never
meets a write to the same word. A response queue keeps at most seven words in
the RAM. A write-data queue can store all eight while it waits for the read
port.

When a response head leaves, or is empty, and its queue has words in the
RAM, the queue asks for a read. The word comes out of the RAM in the next
cycle and is offered as the head in that cycle. If it does not leave, it is
copied into the head register. A queue that is drained every cycle therefore
offers a new head every cycle. The allocator takes at most one beat from a
slice in a cycle, so at most one response queue of a RAM asks for a read,
and it is served without arbitration.

The write-data RAMs take their read address and read enable from registers,
so the pops of the slice ends reach no macro pin. Each read is chosen in
the cycle before it is made, for a queue with a word in the RAM (or one
being written) whose head will be empty in the next cycle or is expected to
leave then. The expectation (the hint) comes from the slice end. A slice
with ``m_wd_ready`` asserted is expected to take a beat from the cluster of
its oldest grant in the next cycle, or from the cluster of its next grant
when the last beat of the oldest one leaves now. The word read is taken
only if the head is free in the cycle of the read, and it is then offered
as the head in the next cycle. Otherwise it is dropped and read again
later. A queue that is drained every cycle, as the hint expects, offers a
new head every cycle. A beat that follows a stall of ``m_wd_ready``, or the
second beat of a write whose grant entered an empty grant order queue in the
cycle before, waits one cycle more than it would with a read chosen in its
own cycle.

The four slices can take the write-data heads of one cluster in the same
cycle. Their refills then take turns at the read port of the cluster's RAM
by write. The port is given under a four-way round-robin arbiter, and a
queue that reads a word without the last flag (``THB_XWD_LAST``) keeps
priority at the port until it reads the last word of that write. A 32-bit
register beside the RAM holds the last flag of every word, so the hold is
decided without the RAM's read data. A holder with no word to read, or whose
word was dropped, leaves the port to the other queues, so a write whose
beats are still on their way or a stalled slice never blocks another slice.
Without a holder, reads for empty heads go before hinted reads. A head that
waits is offered one or more cycles later.

The acknowledgement queues (4 x 14 bits) and the request queues (4 x 134
bits) stay in flops, and so do the grant order queues and the output stages.
The oldest request of each queue is checked and corrected as it moves into
its head register, from the FIFO or, when the FIFO is empty and the head
free, straight from the cluster edge register. The head register holds the
corrected request, its beat count and its check result, so the arbiter and
``m_req_data`` start at registers. The oldest grant of each slice sits in a
head register with a one-hot select of its cluster, and the FIFO behind it
holds the next three.

3.2 Queue protection
--------------------

Every queue word is stored with SECDED codes (Hsiao, ``thb_secded_enc`` and
``thb_secded_dec``). Fields that identify or order a packet form one control
code word, and data that cannot be fetched again is coded per 64 bits. The
code words of each queue are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Queue
     - Code words
     - Coded and checked
   * - Request
     - The whole packet, 125 bits and 9 check bits
     - Coded at the cluster port, before the edge register. Checked as it
       moves into the head register of each of the 32 queues.
   * - Write data
     - Data bits 511:0 as eight 64-bit words (8 check bits each), and bits
       584:512 (byte mask, poison, last) with 8 check bits
     - Coded on the RAM write, checked on the RAM read
   * - Response data
     - Data bits 511:0 as eight 64-bit words, and bits 523:512 (error, last,
       beat, unit, index) with 6 check bits
     - Coded on the RAM write, checked on the RAM read
   * - Acknowledgement
     - The whole packet, 9 bits and 5 check bits
     - Coded at the slice port, checked at the head of each of the 32 queues

A single-bit error is corrected in the word that is offered, and a corrected
record is sent. The actions on an uncorrectable error are given in the
interface datasheet (Section Errors). In short, a damaged data word sets the
poison bit of its 64-bit word (write data) or the error bit of the beat
(response data), a write beat with its control word lost goes on with all
poison bits set, and a request, response beat or acknowledgement with its
control word lost is dropped, with its credit returned. A dropped response
beat is taken as the last beat of its packet, so the allocator never holds a
cluster for it. A dropped request claims no write beats.

Words that bypass a RAM into a head register are not coded, because they
never sit in a RAM. A word read from a RAM is checked in the cycle in which
it is offered as the head, and a word that stays in the head is kept there
corrected, with its lost flag. The check of a RAM read reports once, in the
cycle after a read whose word is taken. A dropped write-data read is not
reported, because the word is read and checked again. A request head
register holds the corrected request with its check result, and is not
coded either. The slot in the row of a dropped request is the FIFO entry
(0 to 2) that it was read from, or the FIFO's next entry when it went
straight into the head. The check of a request or acknowledgement head reports when
the entry leaves its queue (taken by the slice or the allocator, or
dropped), so a word that waits at a head is reported once.

Each check has a pending record in ``thb_xbar_err``. A round-robin arbiter
over the 24 pending records (eight write-data RAMs, two checks at each
request end, four response RAMs and four acknowledgement checks) sends one
a cycle from a register. A second error of a check while its record still
waits is not logged. The first lost control field sets the fatal state,
which lasts until reset. From then on every write beat leaves with all
eight poison bits set, and every response beat and acknowledgement with its
error bit set, on its way into the output stage.

4. Request and write-data channels
==================================

4.1 Arbitration
---------------

Each slice has a round-robin arbiter (``thb_rr_arb``) over its eight request
queues. A cluster takes part when all of the following hold in the current
cycle:

- its request queue for this slice is not empty,
- ``s_req_admit[s*8+c]`` is asserted,
- every write beat of the head request is already in its write-data queue and
  not claimed by an earlier request,
- if the head request carries data, the grant order queue is not full.

The winner is presented on ``m_req`` in the same cycle, with its cluster on
``m_req_cluster``. The arbiter pointer moves only when the slice asserts
``m_req_ready``. Because eligibility is evaluated every cycle, ``m_req_valid``
can fall, or ``m_req_cluster`` can change, without a transfer when
``s_req_admit`` changes. The slice must take ``s_req_admit`` from its own
registers and must never make it depend on ``m_req_valid``, ``m_req_data`` or
``m_req_cluster`` in the same cycle.

The number of write beats carried by a request is given below. Requests of
one cluster to one slice leave in the order they arrived.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Opcode and size
     - Write beats
   * - ``THB_XOP_WRITE``, 32 or 64 bytes
     - 1
   * - ``THB_XOP_WRITE``, 128 bytes
     - 2
   * - ``THB_XOP_WRITE``, 256 bytes
     - 4
   * - ``THB_XOP_ATOMIC``
     - 1
   * - ``THB_XOP_READ``, ``THB_XOP_SYS_BARRIER``, ``THB_XOP_SYS_ACQUIRE``
     - 0

4.2 Write data
--------------

A cluster sends its write beats to one slice in the order of its requests to
that slice. Beats can arrive before or after their request. A 4-bit counter per
(c, s) holds the beats that have arrived and are not yet claimed. It is
incremented by each arriving beat and decreased by the beat count of each
accepted request. A request is eligible only when the counter covers its beats,
so the slice never waits for data after it has accepted a request.

Each accepted request that carries data pushes its cluster and last beat index
into the slice's grant order queue. The head of that queue selects the write
queue that drives ``m_wd``, and it is popped with the last beat. The beats of
one request therefore leave in grant order, and the first of them can leave
in the cycle after the request was accepted. The following beats leave back
to back unless another slice drains the same cluster's RAM, in which case
``m_wd_valid`` can fall for a cycle between them (Section 3.1). ``THB_XWD_LAST`` is passed through unchanged and is not used
for framing.

5. Response and acknowledgement channels
========================================

5.1 Virtual output queues
-------------------------

Each slice writes a response beat into the queue of its target cluster, so
each slice has eight response queues and eight acknowledgement queues.
Acknowledgements use a second, identical channel with its own queues and
allocator, so an acknowledgement never takes the slot of a data beat. A slice
must not interleave the beats of two packets to the same cluster. It may
interleave packets to different clusters.

5.2 Allocator
-------------

The allocator is separable and runs one iteration per cycle. Each cluster with
room in its output stage grants one of the slices whose queue for it is not
empty, with a four-way round-robin arbiter. Each slice then accepts one of the
clusters that granted it, with an eight-way round-robin arbiter. A cluster's
grant pointer moves only when its grant is accepted, which spreads the pointers
apart under load.

A beat without ``THB_XRSP_LAST`` leaves its cluster held by that slice, and
the cluster grants no other slice until the last beat of the packet has passed.
The beats of a packet therefore reach the cluster contiguously. The slice side
of the match is held only while the packet can move. While a held packet can
move, the slice requests no other cluster, so no cluster wastes its grant on a
busy slice. When the held packet cannot move (its cluster's stage is full or
the next beat has not arrived), the slice is free to serve other clusters.
A slow cluster therefore stops only its own queues. Acknowledgements are single
beats and never hold a cluster.

5.3 Output stage
----------------

Each cluster has a two-entry stage per channel at the cluster end. The
allocator sees only the registered not-full flag of the stage, so
``m_rsp_ready`` and ``m_ack_ready`` reach nothing but the stage itself. With a
cluster that is always ready, the stage holds at most one beat and never
blocks allocation. After a stall it costs one cycle to resume.

6. Latency and throughput
=========================

The latencies of an idle crossbar are given below. A request is counted from
the cycle of ``s_req_valid`` to the first cycle it is presented on
``m_req_valid``, and a response from ``s_rsp_valid`` or ``s_ack_valid`` to
``m_rsp_valid`` or ``m_ack_valid``.

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Path
     - Cycles
     - Stages
   * - Request
     - 2
     - Edge register, queue
   * - Write beat, after its request is accepted
     - 1
     - Grant order queue
   * - Response beat or acknowledgement
     - 2
     - Queue head register, output stage
   * - Credit return, after the entry leaves
     - 1
     - Credit register

On an idle crossbar every word is written into its queue's head register,
and the RAMs are not on these paths. The codes add no cycle to any path. An
error record leaves on ``m_evt_valid`` two cycles after the check that found
it when no other record waits (pending register, output register). Each slice can deliver one response beat
and one acknowledgement per cycle. Each slice end can pass one request and
one write beat per cycle, less the refill turns of Section 3.1 when slices
drain the same cluster.

7. Reset
========

All control state (queue pointers and counts, head, lost and read flags,
read addresses, grant selects, arbiter pointers, unclaimed beat counters,
packet holds, edge and credit registers, pending records and the fatal
state) is reset synchronously by
``rst_n``. Every ``*_valid`` and ``*_credit`` output is
forced low while ``rst_n`` is low, including the first reset cycle from random
state, and no input is captured while ``rst_n`` is low. The senders reset their credit
counters to the queue depths at the same time. Packets in flight at reset are
dropped on both sides. A packet sent in the first cycle after ``rst_n`` rises
is accepted.

8. Timing
=========

The paths that cross a port in one cycle are listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - From
     - To
   * - ``s_req_admit``
     - Request arbiter, then ``m_req_valid``, ``m_req_cluster`` and the
       125-bit ``m_req_data`` multiplexer
   * - ``m_req_ready``
     - Request queue pop, arbiter pointer, unclaimed beat counters, grant
       order push
   * - ``m_wd_ready``
     - Write queue pop, write enable of the cluster's RAM, hint and choice
       of the next read (ending at the read address register), beat counter,
       grant order pop
   * - Write-data RAM read data and head registers
     - SECDED check and correction of the RAM word, 8:1 selection of the
       585-bit ``m_wd_data``, poison of the fatal state
   * - ``s_rsp_data``, ``s_ack_data``
     - Code bits of the response RAM write and of the acknowledgement queue
       write

The allocator path (queue head valid, four-way grant, eight-way accept, output
stage write and queue pop) starts at registers inside the unit and ends at
registers and at the read address of the slice's response RAM. The check of
a request (the oldest FIFO entry or the edge register, the syndrome of 134
bits and the correction) ends at the head register, and the eligibility and
the ``m_req_data`` multiplexer start there. The check of an acknowledgement
head and its lost flag feed the output stage write.

The unit is synthesized with its hierarchy kept (``make synth
SYNTH_UNITS=thb_xbar``). After synthesis it has 586,987 cells and 160 macros
(40 ``fakeregfile_64x64`` and 120 ``fakeregfile_32x46``), and the worst setup
slack at the ASAP7 slow corner is +232 ps, before placement. After floorplan
it has 594,076 cells and the same worst slack. The
worst path runs from the count of a response output stage through the
allocator to the read address and error row register of a slice's response
RAM, where one 1x gate drives the read address to 11 loads in 342 ps. The
write-data read address and read enable come from registers, so
``m_wd_ready`` and the request ends reach a write-data RAM only at its write
enable (+819 ps).

9. Verification
===============

9.1 Bound checker
-----------------

``thb_xbar_chk`` is bound to every ``thb_xbar``. It keeps its own model of
every queue, built from the ports, and checks the properties below with
concurrent assertions. The checkers of ``thb_fifo``, ``thb_ram_1r1w`` and
``thb_rr_arb`` are bound to the instances inside the unit, and
``thb_xbar_shared_queue_chk`` to every shared-RAM queue set.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Group
     - Properties
   * - Reset
     - No valid and no credit while ``rst_n`` is low
   * - Credits
     - Every credit returns exactly one cycle after its entry leaves, and no
       sender ever holds more than the queue depth or a negative count
   * - Grants
     - Request grants one-hot per slice and equal to ``m_req_cluster``,
       response and acknowledgement matches one-hot per slice and per cluster
   * - Admission
     - A request is presented only for an admitted cluster, with all of its
       write beats already received
   * - Order
     - Requests per (c, s), write beats per slice in grant order, response
       beats and acknowledgements per cluster, all against the model
   * - Packets
     - A cluster holding an open packet takes beats from no other slice

The checks of data, order and occupancy stop at the first uncorrectable
queue record (taken from the record inputs of ``thb_xbar_err``) until the
next reset, because a poisoned, marked or dropped packet no longer matches
the models. The credit timing of the response channels is still checked.

The shared-RAM queue checker keeps a model of every queue of its set and
checks the properties below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Group
     - Properties
   * - Order
     - Every valid head equals the oldest word pushed into its queue, and a
       head leaves only when valid
   * - Heads
     - The head register and a read in flight never hold a word at once, a
       head is hidden only while its refill waits for the read port, and a
       push goes into the head only when the queue has no word in the RAM
   * - Partitions
     - No queue holds more than its eight credits, no partition more than
       seven words (eight in a write-data set), and the head, the read in
       flight and the partition together hold exactly the queue's words
   * - RAM ports
     - A write lands in its queue's partition on a word that holds no live
       entry, a read returns a written word of the queue it refills, reads
       are one-hot, a read word is taken only into a free head of its own
       queue, and a read and a write never meet on one word

The head contents are not compared after an uncorrectable RAM word until
the next reset.

9.2 Unit test
-------------

The testbench ``tb_xbar`` models eight clusters and four slices with their
credit counters and keeps a scoreboard of every queue. Expected values come
from the scoreboard, never from the design. The run covers:

- reset from random state with random valid inputs, which must all be ignored,
- an access on every channel in the first cycle after each reset,
- one single transfer per (c, s) pair on an idle crossbar, which must see the
  latencies of Section 6,
- random traffic of every opcode and size with random back-pressure on every
  ready and admit input, a reset in the middle of it, and more traffic,
- four resets of exactly one cycle at random points of random traffic, each
  followed by more traffic,
- a drain after each phase, after which every queue must be empty and every
  credit back with its sender,
- a throughput window of 20,000 cycles with every slice offering a response
  beat every cycle to a uniformly random cluster, once with whole packets of
  1, 2 or 4 beats sent back to back and once with packets interleaved across
  clusters,
- a window of 5,000 cycles with ``m_req_ready`` and ``m_wd_ready`` held low
  at every slice, in which responses and acknowledgements must still reach
  the target rate, and one with ``m_rsp_ready`` held low at every cluster,
  in which reads and acknowledgements must,
- a window of 5,000 cycles of 256-byte writes from every cluster, and one of
  256-byte writes from clusters 0 and 1 to slices 0 and 1 only, in which the
  two slices drain the same two write-data RAMs. The write beats per slice of
  both are printed for reference,
- twelve directed error cases, each after its own reset, with bits flipped
  through the backdoor tasks of ``dv/common/thb_xbar_backdoor.svh`` in a
  word held in its queue by a stalled consumer.

The error cases are listed below. In each, the damaged packet and the
record are predicted by the testbench from the packet it sent and the word
it flipped (the row layouts and actions of the interface datasheet), every
other packet must pass unchanged, and exactly one record must arrive. After
each case with a lost control field, one write, one response beat and one
acknowledgement are sent on the same pair and must leave marked (all poison
bits set, error bit set), with no further record. The request and
acknowledgement queues are ``thb_fifo`` instances whose own checker compares
each stored word with the word pushed, so every assertion is switched off
from the flip in those cases until their drain ends (Verilator's
``$assertoff`` has no scope), and the testbench's own checks run alone there.

.. list-table::
   :header-rows: 1
   :widths: 26 36 38

   * - Queue
     - Flips
     - Expected
   * - Write data
     - One data bit; one mask bit; two bits of data word 5; two mask bits
     - Beat unchanged and a corrected record (twice); beat with the two
       flips and poison bit 5 and an uncorrected record of source 14; beat
       with the two flips and every poison bit and a record of source 15
   * - Response data
     - One data bit; one index bit; two bits of data word 2; the last and
       unit bits
     - Beat unchanged and a corrected record (twice); beat with the two
       flips and its error bit and an uncorrected record of source 14; beat
       dropped and a record of source 15
   * - Request
     - One address bit; an index bit and a check bit
     - Request unchanged and a corrected record with its line address;
       request dropped and a record of source 15
   * - Acknowledgement
     - The unit bit; the error and an index bit
     - Acknowledgement unchanged and a corrected record; acknowledgement
       dropped and a record of source 15

It is built and run from the repository root as follows.

.. code-block:: sh

   verilator --binary --timing --assert -Wno-fatal --x-assign unique \
     --x-initial unique +incdir+rtl -f dv/unit/xbar/test.f \
     --top-module tb_xbar -Mdir build/xbar/obj
   build/xbar/obj/Vtb_xbar +verilator+rand+reset+2 +verilator+seed+1

The seeds of the regression are listed in ``dv/unit/xbar/seeds``.

9.3 Measured figures
--------------------

The figures below were printed by the unit test (``make test TESTS=xbar``,
or the commands above for one seed), with the write-data reads chosen a
cycle ahead and the request heads checked into registers. Every seed also
passed the twelve error cases of Section 9.2.

.. list-table::
   :header-rows: 1
   :widths: 46 18 36

   * - Figure
     - Target
     - Measured, seeds 1, 2, 3, 11 and 4242
   * - Request latency, idle crossbar
     - at most 2 cycles
     - 2 cycles
   * - Response and acknowledgement latency, idle crossbar
     - at most 2 cycles
     - 2 cycles
   * - Response beats per slice and cycle, whole packets
     - at least 90%
     - 99.87% to 99.93%
   * - Response beats per slice and cycle, interleaved packets
     - at least 90%
     - 99.80% to 99.98%
   * - Response beats per slice and cycle, requests and write data stalled
     - at least 90%
     - 99.50% to 99.92%
   * - Acknowledgements per slice and cycle, requests and write data stalled
     - at least 90%
     - 99.84% to 99.96%
   * - Reads accepted per slice and cycle, responses stalled
     - at least 90%
     - 100.00%
   * - Acknowledgements per slice and cycle, responses stalled
     - at least 90%
     - 99.88% to 100.00%
   * - Write beats per slice and cycle, 256-byte writes from every cluster
     - none
     - 100.00%
   * - Write beats per slice and cycle, 256-byte writes from two clusters to
       two slices
     - none
     - 100.00% on seeds 1 and 3, 99.76% to 99.94% on seeds 2, 11 and 4242
   * - Mean request latency under random back-pressure
     - none
     - 69 to 77 cycles
   * - Mean response latency under random back-pressure
     - none
     - 60 to 79 cycles

The mean latencies include the time spent waiting for the random ready and
admit inputs, and are given for reference only.

The write-beat figures were also taken with the read port shared by beat
(the RTL before the port was held for a whole write) on seeds 1 and 11. With
256-byte writes from every cluster, every slice then moved a write beat in
66.66% to 66.68% of cycles on both seeds, against 100.00% with the held port
on all five seeds. Two slices that drained one cluster's RAM at once took
turns at its read port by beat, two beats in three cycles each. With two
clusters writing to two slices, the shared port gave 66.66% on seed 1 and
100.00% on seed 11. No target is set for write beats.

Each run takes about 30 seconds on an idle host. Formal proofs have not been
run on this unit. The error cases inject into one queue of each kind
(write data of cluster 2 to slice 1, response data of slice 2 to cluster 5,
requests of cluster 3 to slice 2, acknowledgements of slice 1 to cluster 6),
not into every instance.
