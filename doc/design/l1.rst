=====================================
L1 and scope unit (``thb_l1``)
=====================================

1. Structure
============

Each cluster has one ``thb_l1``. It holds a 32 KB, 8-way, write-through L1
with 32 sets of 128-byte lines, 64 MSHRs, a 16-entry write-combining buffer
(WCB), eight bypass slots for uncached stores, store-releases and atomics,
the scope and fence unit ``thb_scope``, and the cluster's crossbar port,
which it shares with the depth back-end port. The L1 never holds dirty data.
Everything runs on ``clk`` and resets synchronously on ``rst_n``.

The RTL is split into the modules below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``thb_l1``
     - Unit top, joining the arrays, the request pipeline, the MSHRs and the
       back end
   * - ``thb_l1_pipe``
     - Decide stage and every state update made there
   * - ``thb_l1_issue``
     - Fill and request issue, S1 and S2 stage registers, D stage inputs
   * - ``thb_l1_queue``
     - Six-entry request queue with replay
   * - ``thb_l1_hazard``
     - Hazard history of the two previous decide cycles, store-hit
       forwarding, previous-cycle allocations
   * - ``thb_l1_events``
     - Parity error events, with the second event of an access held one cycle
   * - ``thb_l1_evq``
     - Merge of parity and transit RAM error records onto one output, fatal
       state
   * - ``thb_l1_beat_enc``, ``thb_l1_beat_dec``
     - SECDED code of a 64-byte transit beat, per 64-bit granule with a
       poison bit
   * - ``thb_l1_park``
     - Release park entry, its issue and its line compare in S2
   * - ``thb_l1_array``
     - Tag and data RAMs per way, valid and generation bits, valid walk after
       reset, generation sweep, victim choice
   * - ``thb_l1_mshr``
     - MSHR flops and line compare, merged-request RAMs, two fill buffers,
       install requests, answer engine
   * - ``thb_l1_back``
     - WCB, crossbar port and scope unit, hit response FIFO, answer arbiter,
       cluster response arbiter and output stage
   * - ``thb_l1_wcb``
     - WCB entries, line compare, age matrix, idle timers, release and idle
       sends, data RAM with its merge stage
   * - ``thb_l1_port``
     - Bypass slots, request channel with credits, back-end pass-through,
       response and acknowledgement routing
   * - ``thb_l1_sendq``
     - Send queue, up to three pushes a cycle
   * - ``thb_l1_wdata``
     - Write-data order FIFO, write-data credits, back-end write beats, beat
       output
   * - ``thb_scope``
     - Epoch and per-wavefront counters, wavefront states, release batches,
       system acquire rounds, generation flips, acquire data RAM, responses

Internal field layouts are in ``rtl/l1/thb_l1_fields.vh``.

2. Ports
========

The cluster ports ``s_core_*``, ``s_core_rsp_*``, ``s_zb_*`` and
``s_zb_rsp_*`` are those of one cluster in the interface datasheet, not
flattened. The other ports are listed below. The crossbar side follows the
crossbar section of the design datasheet.

.. list-table::
   :header-rows: 1
   :widths: 24 8 22 46

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``m_req_valid``, ``m_req_slice``, ``m_req_data``
     - out
     - 1, 2, ``THB_XREQ_W``
     - Request packet, sent only with a credit of its slice
   * - ``s_req_credit``
     - in
     - 4
     - One request credit returned per slice
   * - ``m_wd_valid``, ``m_wd_slice``, ``m_wd_data``
     - out
     - 1, 2, ``THB_XWD_W``
     - Write-data beat, sent only with a credit of its slice
   * - ``s_wd_credit``
     - in
     - 4
     - One write-data credit returned per slice
   * - ``s_rsp_valid``, ``s_rsp_ready``, ``s_rsp_data``
     - in, out, in
     - 1, 1, ``THB_XRSP_W``
     - Response data beats
   * - ``s_ack_valid``, ``s_ack_ready``, ``s_ack_data``
     - in, out, in
     - 1, 1, ``THB_XACK_W``
     - Acknowledgements
   * - ``cfg_wcb_idle``
     - in
     - 16
     - Cycles a WCB entry may stay unchanged before it is sent (``WCB_IDLE``)
   * - ``m_evt_valid``, ``m_evt_data``
     - out
     - 1, ``THB_EVT_W``
     - Error record: parity (sources 0 and 1, corrected) and transit RAM
       (sources 14 and 15), one a cycle (Section 11)
   * - ``init_done``
     - out
     - 1
     - The valid walk after reset has finished

``m_req_valid``, ``m_wd_valid`` and every ready are low while ``rst_n`` is
low. ``s_core_ready``, ``s_zb_ready`` and ``s_zb_wready`` stay low until
``init_done``. ``s_rsp_ready`` and ``s_ack_ready`` depend only on the L1's
own response stages, never on request acceptance.

3. Request Pipeline
===================

3.1 Stages
----------

Accepted requests enter a six-entry request queue and stay there until they
pass the decide stage. The stages are listed below.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - Accept
     - ``s_core`` handshake, request written to the queue
   * - Issue
     - Install operation of a complete fill first, else the oldest unissued
       request
   * - S1
     - Tag and data RAM read of all eight ways (chunk of the request)
   * - S2
     - Tag parity and compare with valid and generation, hit way data select,
       compare against the 64 MSHR and 16 WCB line addresses
   * - D
     - Data parity of the hit chunk, decide, every state update, hit data to
       the response FIFO
   * - Respond
     - Response FIFO, arbiter and two-entry output stage

Tags and data are read in parallel, so a data parity error is known in D
and turns the access into a miss there.

3.2 Replay
----------

The decide stage never stalls. When a request cannot proceed it replays. The
request and every younger request in S1 and S2 are cancelled and issue starts
again from the replayed request, which is still at the head of the queue.
Install operations are not cancelled. A request replays in these cases:

- its set had a tag or valid change in D in either of the two previous
  cycles (install, invalidation),
- its line has a WCB entry of the previous epoch that is not yet queued,
- a load hit finds the hit FIFO full,
- a load miss finds an installable MSHR of the line and of its memory type
  already filled, or such an open MSHR with eight merged requests, or no
  free MSHR,
- a store needs a new WCB entry and none is free,
- a bypass access finds no free slot,
- a store-release or atomic with release waits for its release and the
  park entry is in use, or a younger request meets the parked one
  (Section 7.3),
- a request that queues a command finds fewer than three free places in
  the send queue,
- an access finds a parity error while the second event of an earlier
  access is waiting (Section 4).

Store-hit data written in D is forwarded to a younger request of the same
set, chunk and way in the next two cycles, so streams of stores to one line
do not replay. Allocations of MSHRs and WCB entries in the previous cycle are
added to the registered compare results.

3.3 Decisions
-------------

The action taken in D for each request is listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Request
     - Action
   * - Load, hit
     - Chunk to the hit FIFO
   * - Load, miss
     - Merge into the open MSHR of the line when it has the load's memory
       type, else allocate one. An allocation sends the open WCB entry of the
       line first and marks an installable MSHR of the line no-install
   * - Load-acquire (agent, system), uncached load, system-scope load on a
       system-coherent page
     - Forced miss into a new no-install MSHR, never merged. System scope sets
       the crossbar ``sysscope`` bit
   * - Store (agent-coherent, system-coherent)
     - Update the L1 on a hit, merge into the open WCB entry of the line when
       it has the store's memory type, else queue that entry and allocate
       one, mark every MSHR of the line no-install. A full entry is queued at
       once
   * - Uncached store, store-release
     - Bypass slot, sent after the open WCB entry of the line. An L1 copy is
       invalidated and MSHRs of the line are marked no-install
   * - Atomic
     - As an uncached store, answered with data
   * - Fence
     - Handed to the scope unit. Its address field is ignored, so it reads
       no array and acts on no parity error
   * - Store with an empty mask
     - Retired with no effect

4. Arrays
=========

Each way has a tag RAM (``thb_ram_1r1w``, 29 bits by 32, tag and even
parity) and a data RAM (``thb_ram_1r1w``, 576 bits by 64, one 64-byte chunk
and one parity bit per byte). The tag is address bits 39 to 12, the set bits
11 to 7 and the chunk bit 6. Valid and generation bits are kept in flops so
that the sweep and the compare read them without a RAM port.

The read enable, set and chunk of S1 and the write set and chunk of D come
straight from flops, because each of them drives the eight tag RAMs or the
72 data macros, and the write set also drives the 32 valid-bit compares. The
read address flops are loaded only for a read. The write set and chunk are
chosen in S2, from the request or from the fill buffer's copy of its line,
which does not change while the buffer's installs are in flight.

The valid bits are not reset. After ``rst_n`` rises a walk clears one set a
cycle for 32 cycles and then raises ``init_done``. A generation flip starts a
sweep that clears, one set a cycle, every valid line whose generation bit
differs from the new current one. ``sweep_done`` is high when no walk runs.

A line hits when it is valid, of the current generation, its tag parity is
good and its tag matches. A valid current line with bad tag parity, or the
hit way when its chunk has a data parity error, is invalidated in D, one
corrected event is sent, and the request continues as a miss. A load then
refetches the line from the L2, and a store goes to the WCB without writing
the array. Only the chunk that the request reads is checked, and only loads,
stores and atomics check parity. A fence reads no array, so a line with bad
parity in the set that its unused address field names is left for the line's
own next access, which reports it under its own address. The victim of
an install is the lowest invalid or old-generation way, else a pointer that
advances on every install.

The fields of the parity error event are listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Value
   * - Severity
     - Corrected
   * - Source
     - L1 tag parity (0) when any way had bad tag parity, else L1 data parity
       (1)
   * - Address
     - Line address of the request, bits 6 to 0 zero
   * - Syndrome
     - The ways with bad tag parity, or the hit way, one bit per way

An access that finds both a tag parity error in some way and a data parity
error in its hit way sends the tag event and, in the next cycle, the data
event. While that second event waits, an access with a parity error replays.

5. MSHRs
========

Each of the 64 MSHRs holds the fields below in flops. The merged requests are
kept in eight ``thb_ram_1r1w`` RAMs of 24 bits by 64, one per slot, each word
an 18-bit entry and its six SECDED check bits (Section 11).

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - Field
     - Bits
     - Meaning
   * - valid
     - 1
     - Allocated
   * - line
     - 33
     - Address bits 39 to 7
   * - generation
     - 1
     - L1 generation at allocation
   * - no-install
     - 1
     - Set at allocation for forced misses, or later by a store, atomic or
       bypass store to the line
   * - filled
     - 1
     - The first response beat has arrived; no further merges
   * - mtype, sysscope
     - 3
     - Request attributes for the crossbar, from the allocating load
   * - count
     - 4
     - Merged requests, 1 to 8
   * - merged request
     - 8 x 24
     - Tag, wavefront, chunk, epoch, acquire flag, check bits

A load merges only into an MSHR of its line that is valid, installable, of
the current generation, of the load's memory type, not filled and not full.
A no-install or older-generation MSHR takes no merges, so a later miss
allocates a new MSHR, which is queued after the WCB entry of the line. A
load that finds an installable MSHR of another memory type allocates its
own and marks the other one no-install in the same cycle, whether or not it
is filled. The other MSHR still answers its own loads with its own response,
but installs nothing. At most one valid, installable, current MSHR therefore
exists per line, and every load is sent with the memory type of its own
page.

Response beats fill one of two fill buffers. A beat joins the buffer that is
filling for its MSHR, and any other beat opens a free buffer. Slices send the
beats of every response back to back, so a second buffer is used only while
the first waits for its install operations. A buffer copies the line of its
MSHR when its first beat arrives, and the install operations take their set
and tag from that copy instead of from the 64-entry MSHR select. A complete
buffer requests two install operations, issued back to back ahead of core
requests. The first
checks in D that the MSHR is valid, installable, of the current generation
and free of errors in both chunks, invalidates the victim and writes chunk 0.
The second checks again, writes chunk 1 and the tag, and sets valid with the
current generation. Beside the installs the answer engine reads the merged
requests, checks and corrects all eight in the next cycle into a register,
and then sends one answer a cycle in merge order. After the last answer of
one buffer it reads the merged requests of the other buffer at once if that
buffer is full, so a line with two merged loads takes four cycles. An answer with the acquire flag goes to the
scope unit instead of the cluster. The MSHR and its buffer are freed when both
are done. A buffer keeps the error of each chunk, and an answer carries the
error of its own chunk, so a load of a clean chunk is served when the other
chunk of the line failed. Such a line is not installed.

6. Write-Combining Buffer
=========================

Each entry holds a line address, memory type, epoch, 128-byte data, a
128-bit byte mask, a 64-bit wavefront mask, an idle counter and a queued
flag. The data is kept in a RAM and every other field in flops. An entry is
open while it is not queued, and only an open entry of the current epoch
and of the store's memory type takes stores. Once queued it is closed, and
a later store to the line opens a new entry. A store that finds the open
entry of its line with another memory type queues that entry in D and
allocates a new one, so the two are sent in the order of their stores and
each with its own type. An entry is freed by its acknowledgement.

The conditions that queue an entry are listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Condition
     - Queued by
   * - Every byte written
     - The store that fills it, in D
   * - A store needs an entry, none is free and none is in flight
     - The oldest open entry (age matrix), in D, while the store replays
   * - A store of another memory type to its line
     - The store, in D, also when the store replays for want of a free
       entry
   * - Unchanged for ``cfg_wcb_idle`` cycles (0 queues at once)
     - The WCB itself, one entry a cycle
   * - A release flipped the epoch
     - The WCB itself, ahead of idle entries, one a cycle
   * - A load miss, uncached access, store-release or atomic on its line
     - The decide stage, ahead of the request's own command

The data of the 16 entries is kept in one ``thb_ram_1r1w`` of 584 bits by 32
rows, one 64-byte chunk a row at row ``{entry, chunk}``, coded as in
Section 11. The RAM has no write
mask, so a store is merged by a read-modify-write. A store in D that merges
into an open entry and does not write its whole chunk reads the row. In the
next cycle the merge stage writes the row back with the store's bytes over
the bytes read, after the row has been checked and corrected, and encodes the
result again. A store that allocates an entry or writes all 64 bytes of its
chunk skips the read, because no byte outside its mask is valid yet or kept.
The byte masks, the wavefront masks and the other fields are still updated
in D, so the full-entry test, the queue decisions and the order of sends are
those of a store written in D.

A merge read of the row that the merge stage writes in the same cycle would
return the old chunk. The merged chunk is therefore kept in a bypass register,
which replaces the RAM output in the next cycle, and stores merge into one
chunk one a cycle. Write-data beats of a queued entry are read from the same
RAM port, and a merge read goes first (Section 8). An entry's last store
writes the RAM at most one cycle after its D stage, and its first beat is
read at least two cycles after it is queued, because the send command passes
the send queue and the write-data order FIFO. No beat therefore reads a row
that is being merged.

The storage of the 16 entries is listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Field
     - Bits per entry
     - Storage
   * - Data
     - 1,024 and 144 check and poison bits
     - RAM, two rows
   * - Byte mask
     - 128
     - Flops
   * - Wavefront mask
     - 64
     - Flops
   * - Line, memory type, epoch, valid, queued
     - 38
     - Flops
   * - Idle counter, age matrix row
     - 32
     - Flops

The merge stage adds 591 flops (valid, read flag, row, byte mask, data and
granule flags of the store) and the bypass 520, with its poison bits.

The buffer was synthesized alone twice, before its RAM was coded, with its data in flops as it was
built before and with the RAM, each by ``make synth SYNTH_UNITS=thb_l1_wcb
THB_LISTS=rtl/l1.f`` (ASAP7, macros on, flat). The full L1 is timed in
Section 12. The results are listed below, as
printed by the flow's report. Area is the Yosys area after synthesis, macros
included, and slack is the worst setup slack after floorplan at the slow
corner.

.. list-table::
   :header-rows: 1
   :widths: 34 14 16 18 18

   * - Data storage
     - Cells
     - Macros
     - Area
     - Slack
   * - Flops, 16 lines of 1,024 bits
     - 122,734
     - 0
     - 16,240 um\ :sup:`2`
     - +586 ps
   * - RAM, ``thb_ram_1r1w`` of 512 bits by 32
     - 37,440
     - 12 (``fakeregfile_32x46``)
     - 5,912 um\ :sup:`2`, of which 989 in macros
     - +544 ps

With the RAM the buffer takes 36% of the area and 31% of the cells of the
flop version. In both the worst path runs from the ``write_index`` input to
the ``write_full`` output, through the byte mask select, and not through the
data storage.

7. Scope Unit
=============

7.1 Counters
------------

Each wavefront has a write counter (WCB entries holding its bytes,
unacknowledged bypass stores and unanswered atomics) and a load counter
(misses not yet answered). The cluster also counts writes and loads per
epoch. A WCB entry, slot or merged request is counted in the epoch current
when it is created and uncounted when it is acknowledged or answered. Hits
are answered in D and are not counted.

7.2 Operations
--------------

Each wavefront has at most one fence, acquire or release in progress. The
actions are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Operation
     - Action before the response
   * - Workgroup release, acquire or fence
     - None
   * - Agent or system release
     - Join the next release batch. A batch flips the epoch, which closes
       every open WCB entry of the old epoch and queues it, whichever
       wavefronts wrote it, and waits until both counters of the old epoch
       are zero
   * - System release
     - After the drain the batch sends ``THB_XOP_SYS_BARRIER`` to the four
       slices and waits for four acknowledgements. When any of them carries
       ``THB_XACK_ERR``, every system release of the batch is marked failed
       for its wavefront, and its response carries the error
   * - Agent acquire
     - Flip the L1 generation
   * - System acquire
     - Join a round that sends ``THB_XOP_SYS_ACQUIRE`` to the four slices and
       waits for four acknowledgements, then flip the L1 generation
   * - Acquire-release fence (sem 0 or 3)
     - Release, then acquire
   * - Load-acquire, atomic with acquire
     - Performed at the L2 as a no-install access. The answer data waits in
       a 64-entry RAM indexed by wavefront while the acquire action runs,
       coded as in Section 11
   * - Store-release, atomic with release
     - The request starts the release and parks (Section 7.3). Once the
       wavefront's release has finished it is sent through a slot. A
       store-release responds on its acknowledgement, with the
       acknowledgement's error. If the release failed, the request retires in
       D without a slot, a send or an L1 invalidation, and the scope unit
       answers it with an error

Only one batch drains at a time. Releases that arrive during a batch join
the next one, which flips the epoch again as soon as the current batch ends.
A release therefore waits at most for the work of two epochs, and traffic of
other wavefronts issued after its flip never delays it.

A generation flip happens when a wavefront waits for one, the sweep of the
previous flip is done, and no MSHR of the old generation is live. One flip
serves every wavefront waiting at that moment.

7.3 Release Park
----------------

A store-release or atomic with release that reaches D before its
wavefront's release has finished starts the release and moves from the
request queue into the park entry, so younger requests of other wavefronts
keep flowing. It takes no other action in that pass. When the scope unit
reports the release done for the entry's wavefront, the entry is issued
again ahead of the request queue (fills still go first) and passes through D
as a new request. A replay cancels a parked request still in S1 or S2, and
the entry is issued again later. The L1 invalidation, the no-install marking
of MSHRs and the WCB entry sent ahead all happen in that second pass.

The wavefront rule of the interface datasheet keeps the parked wavefront
from issuing anything younger. Two rules keep the cluster's ordering for the
other wavefronts while the entry is valid:

- A younger load, store or atomic to the parked line replays, so the
  cluster's writes to a byte enter the coherence order in acceptance order.
  The line is compared in S2, including an entry parked in the same cycle.
- A younger agent or system release (a fence, store-release or atomic with
  release) replays and does not start its release. Its drain must cover the
  parked store, which is counted in an epoch only when it is sent.

A replay caused by either rule holds the queue behind it, as any replay does.

8. Crossbar Port
================

The decide stage, the WCB and the scope unit push commands (send MSHR, send
WCB entry, send slot, barrier or acquire to a slice) into a 16-entry send
queue, up to three a cycle, so an entry queued ahead of a request stays ahead
of it. The head of the send queue and the back-end request FIFO are
arbitrated round-robin by packet. A packet leaves only with a request credit
of its slice and, if it carries data, room in the write-data order FIFO. The
request is registered onto ``m_req_*``.

Every request that carries data pushes its source, slice, index and beat
count into the eight-entry write-data order FIFO. Beats leave in that order,
one a cycle with a write-data credit of the slice, from the WCB entry, the
slot, or the back-end write FIFO. Write beats of one slice thus follow the
order of its requests. A WCB beat is read from the WCB's data RAM in the
cycle it is sent, is checked and corrected in the next cycle, and leaves on
``m_wd_data`` from a register one cycle later, with its poison bits. Slot and
back-end beats pass the same two registers, so beats stay in order. A WCB
beat waits while a store in D reads the RAM for a merge, and while the WCB's
error record queue is short of room.

Response beats and acknowledgements enter two-entry FIFOs. Beats are routed by
the unit bit and the index to a fill buffer, a slot answer or the back-end
response FIFO. Acknowledgements free WCB entries and slots, count barrier and
acquire acknowledgements, or become back-end write acknowledgements.

9. Source-Index Map
===================

The crossbar source index of L1 requests is assigned as below. Back-end
requests carry the unit bit set and their 6-bit tag as index.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Index
     - Source
     - Answered on
   * - 0 to 63
     - MSHR, 128-byte read
     - Two response beats
   * - 64 to 79
     - WCB entry, 128-byte write
     - Acknowledgement
   * - 80 to 87
     - Bypass slot, 64-byte write or atomic
     - Acknowledgement (write), one response beat (atomic)
   * - 96
     - System barrier
     - One acknowledgement per slice
   * - 97
     - System acquire
     - One acknowledgement per slice

10. Decisions From the Protocol Model
=====================================

The scope protocol model fixes the rules below. Each is implemented as stated.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Rule
     - Implementation
   * - A system acquire flips the L1 only after all four slices acknowledge
     - Round first, then the flip, then the response (Section 7.2)
   * - A release sends every WCB entry of the cluster and drains loads and
       atomics as well as writes
     - Epoch flip closes all entries, epoch counters include loads, slots
       and atomics
   * - A no-install MSHR takes no merges
     - Merge only into installable, unfilled, current MSHRs of the load's
       memory type (Section 5)
   * - A fill of an older generation never sets valid
     - Both install operations check the MSHR generation in D
   * - A generation flips again only after the sweep and after every
       old-generation MSHR has retired
     - Flip condition of Section 7.2
   * - A load-acquire is sent as a no-install MSHR
     - Forced miss of Section 3.3
   * - System barrier and acquire go to every slice and wait for one
       acknowledgement per slice
     - Four packets, four acknowledgements

11. Transit RAM Errors
======================

11.1 Codes
----------

Every RAM of the L1 that carries requests or data on their way through the
unit is coded, with its check bits stored beside the data in a wider RAM
word, and so are the two fill buffers. The RAMs and their codes are listed
below. The identifier goes into
the syndrome field of each record, as the interface datasheet lists them.

.. list-table::
   :header-rows: 1
   :widths: 26 18 30 26

   * - RAM
     - Identifier
     - Word
     - Fields
   * - MSHR merged requests, eight of 24 bits by 64
     - ``THB_TRAM_L1_MSHR``
     - 18 bits and 6 SECDED check bits
     - Control only (tag, wavefront, chunk, epoch, acquire flag)
   * - WCB data, 584 bits by 32
     - ``THB_TRAM_L1_WCB_DATA``
     - Eight granules of 64 data bits, a poison bit and 8 SECDED check bits
     - Data only
   * - Scope acquire data, 584 bits by 64
     - ``THB_TRAM_SCOPE``
     - As the WCB data, the answer's error bit in every poison bit
     - Data only
   * - Fill buffers, two lines in flops
     - ``THB_TRAM_L1_FILL``
     - 1,024 data bits and one even parity bit per byte
     - Data only

Granule ``g`` of a coded beat holds data bits ``64g+63`` to ``64g`` in row
bits ``73g+63`` to ``73g``, its poison bit in row bit ``73g+64`` and its
check bits in row bits ``73g+72`` to ``73g+65``. The code of a granule
covers its data and poison bits. The fill buffers take byte parity as a
response beat arrives, because their data can be read from the L2 again.
The control fields of the MSHRs and WCB entries, the WCB byte and wavefront
masks and the scope unit's counters and tags are flops and carry no code.

11.2 Actions
------------

A word is checked when it is read. A single-bit error is corrected in the
word that is used, and one corrected record of source 14 is sent. The other
actions are listed below.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Error
     - Action
     - Record
   * - MSHR merged request, double-bit
     - The entry is lost, so it gets no answer. The L1 enters its fatal
       state, and every response that enters the cluster or back-end
       response queue after that carries an error until reset. Drains of
       releases end at once, because the lost load never reaches its
       counters. The other requests of the MSHR are answered in merge order
     - uncorrected, source 15
   * - WCB data granule, double-bit, found by a merge
     - The merged chunk is written back with the granule's poison bit set,
       unless the store writes all eight bytes of the granule
     - uncorrected, source 14
   * - WCB data granule, double-bit or poisoned, on a send
     - The beat goes to the L2 with the granule's poison bit set on
       ``m_wd_data``
     - uncorrected, source 14, for a double-bit error only
   * - Scope acquire data, double-bit
     - The load-acquire or atomic with acquire completes with an error
       response
     - uncorrected, source 14
   * - Fill buffer chunk, parity
     - Every answer of that chunk carries an error, and the line is not
       installed. A chunk installed before the registered check sees the
       error keeps the buffer's parity in the data array, so the array
       finds a data parity error on its next read, invalidates the way and
       refetches
     - uncorrected, source 14, once per chunk and only when a request of the
       chunk is answered

The records of the MSHR, fill buffer and WCB RAMs carry the line address of
the MSHR or entry, bits 6 to 0 zero. A record of the scope RAM carries the
wavefront, which is the RAM row, in address bits 5 to 0. An MSHR answer with an error is held until
its record is queued. A WCB row is checked only in the granules that hold
bytes of the entry, because the other granules are left from earlier
entries, and an answer of the scope RAM only when it carries data. The
parity of both chunks of both fill buffers is checked every cycle into a
register, which the answers and the install operations use.

11.3 Records
------------

``thb_l1_evq`` merges the parity records of the decide stage and the
records of the coded RAMs onto ``m_evt_*`` through a register, one record a
cycle. Parity records go first, because the decide stage cannot wait, and
each source has its own record queue, served round-robin in the other
cycles: two places for the answer engine (merged-request and fill buffer
records), eight for the WCB and two for the scope unit. No record is
dropped. The answer engine waits for room, the scope unit starts a
response read only with room, and the WCB record leaves two cycles after its
read, so stores in D replay and WCB beats wait while four or more places are
taken. A parity record leaves one cycle later than before the merge was
added.

11.4 Timing
-----------

The merged-request check has its own stage, which adds one cycle to the
first answer of every fill and none to a hit. The answer rate of a stream of
fills is kept because the engine moves to the next full buffer without an
idle cycle. The WCB beat check has its own stage, which adds one cycle to
every write beat. The fill buffer check is registered and adds nothing to
the answers or installs. The merge of a store is done in one cycle, as
before: the RAM read, the check and correction of the old chunk,
the byte select and the encoding of the new chunk. The check of the scope
unit's acquire data lies between its RAM and the response arbiter. Neither
of these two paths has been synthesized since the codes were added
(Section 14).

12. Timing
==========

The L1 is synthesized with its hierarchy kept. ABC maps each kept module
without the loads outside it, and no net that crosses a module boundary is
buffered before placement. Every array control that drives many RAM pins in
another module therefore comes straight from a flop (Section 4).

The decide stage takes three flags of the open MSHR or WCB entry of its line
by an AND-OR of the one-hot open vector: the MSHR's merge-full flag and the
WCB entry's full and new-wavefront flags. The index encoders are then
needed only for the entry addresses, which are not on the replay decision's
path. At most one MSHR and one WCB entry can be open for a line, and the
checker asserts it.

The runs are listed in the table below. Each was made by ``make synth
SYNTH_UNITS=thb_l1 SYNTH_LIMIT=70 SYNTH_MAX_RSS=7000000`` on ASAP7 with
macros. Slack is the worst setup slack at the slow corner before placement,
and cells are counted after synthesis.

.. list-table::
   :header-rows: 1
   :widths: 46 14 10 15 15

   * - Design
     - Cells
     - Macros
     - Slack after synthesis
     - Slack after floorplan
   * - Write set and read enable from flops
     - 312,468
     - 93
     - -542 ps
     - stopped
   * - Write chunk and read address from flops, merge-full flag by AND-OR
     - 312,735
     - 93
     - -227 ps
     - -30 ps
   * - WCB flags by AND-OR (this design)
     - 316,733
     - 93
     - +357 ps
     - +364 ps

In this design the worst paths start at the line bits of the D stage's
request register (``d_req``). They pass the compare with the previous
cycle's allocations in ``thb_l1_hazard``, the replay decision (settled
890 ps after the clock) and the WCB push, and end at the send queue's count
and entry registers. In the first run the write chunk was chosen in D, and
one 1x AND-OR gate drove it to the 72 data macros (-542 ps). In the second
the WCB's full flag was taken through the index encoder and the 128-bit
byte mask select (-227 ps).

13. Verification
================

13.1 Bound checkers
-------------------

``thb_l1_chk`` is bound to ``thb_l1``, ``thb_l1_pipe``, ``thb_l1_issue``,
``thb_l1_park``, ``thb_l1_events``, ``thb_l1_evq``, ``thb_l1_mshr`` and
``thb_l1_wcb``, and
``thb_scope_chk`` to ``thb_scope``. The unit test also binds the checkers of the
common blocks, so the RAM wrappers, the WCB's data RAM among them, are checked
for known enables and addresses in range. Their properties are listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Group
     - Properties
   * - Reset
     - No ready before ``init_done``, no request, beat or response during reset
   * - Handshakes
     - Cluster and back-end responses held until taken, control outputs known
   * - Credits
     - Request and write-data credits held per slice stay between 0 and the
       queue depth, requests go to the slice of their address
   * - Responses
     - Every response matches an open tag, no open tag is reused, the beats
       of one crossbar response packet arrive back to back
   * - Error events
     - No parity error is acted on while a second event waits, and a waiting
       event is sent. A parity record reaches the output in the next cycle,
       a WCB or scope record always finds room in its queue, an MSHR record
       is held until taken, the fatal state is set by a fatal record and
       held until reset, and no answer leaves for a lost merged request or
       before its record
   * - Release park
     - Busy only while valid, taken only when free and without a replay,
       issued only when ready, left only from a busy entry, and the queue
       retires on a take and not on a leave
   * - MSHRs
     - At most one installable current MSHR per line, merged count 1 to 8,
       allocation only of a free entry, merge only into an open entry of the
       load's memory type
   * - WCB
     - At most one open entry per line, a merge only into an entry of the
       store's memory type, acknowledgement only of a queued entry
   * - WCB data RAM
     - One read a cycle. A merge read is of the open entry written by the
       store, and a merge read of the row being written in the same cycle
       takes the bypass, which is used only after a merge read. A beat is
       read only from a queued entry, never from a row written in the same
       cycle or from an entry a store merges into. The RAM is written only
       for a valid entry
   * - Fences
     - A fence in S1 reads no array, and a fence in D acts on no parity
       error
   * - Scope unit
     - Epoch and wavefront counters within bounds, nothing counted into the
       epoch being drained, flips only when allowed, responses only from
       finished wavefronts, an acquire data record only in the cycle after
       its read, a read only with room for its record, and a failed access
       answered only after its own release failed

13.2 Unit test
--------------

``tb_l1`` drives one ``thb_l1`` with a cluster model that obeys the wavefront
rule and an L2 model with a memory image, random delays, in-order processing
per slice and hooks that hold a line's requests or delay its answers. The
testbench keeps the order of writes per byte at the L2 model and checks every
byte of every load response against the lower bounds of the interface
datasheet (initial value, own and cluster stores, own reads, values at L2 when
an acquire was accepted, and values at reset). Every release response is
checked to come after every earlier write of the cluster has been performed at
the L2 model, and every atomic answer against the model's old value. A second
agent's writes are applied to the L2 model directly. Every byte of a cluster
write packet must retire stores that were accepted with the packet's memory
type. Lines that a case marks managed follow the rule of the interface
datasheet for depth surfaces. A system-coherent or uncached read of such a
line gets error beats and a load of that type must complete with an error.
A write of that type changes nothing and is acknowledged with the error
bit.

The cases are listed below, in the order run.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Case
     - Content
   * - Hit and miss, hit latency
     - Miss then hit of one line, latency measured; ten lines in one set
   * - Merges up to eight
     - Eleven loads to one line with the read held
   * - MSHRs full
     - 72 misses with slow reads
   * - WCB merges into one chunk
     - Eight partial stores of four wavefronts into one chunk of a missing
       line and two into the other chunk, back to back, sent by releases and
       read back by two loads
   * - WCB full
     - Stores to 20 lines with the idle timer off
   * - WCB send conditions
     - Full entry, idle time, idle time 0, ahead of a load miss, release
   * - ``scope_noinstall_merge``
     - Load, store, load of one line within one wavefront, first fill delayed
   * - Store then atomic
     - Store, atomics of both sizes, loads of the line
   * - ``l1_mtype_wcb_agent_second``
     - On a managed line, a system-coherent store with every byte enabled,
       then in the next cycle an agent-coherent partial store of another
       wavefront to the same chunk, then agent releases. Only the agent
       store's bytes change at the L2 model
   * - ``l1_mtype_wcb_agent_first``
     - On a managed line, an agent-coherent partial store, then a
       system-coherent store of the same wavefront with every byte enabled,
       then an agent release. Only the agent store's bytes change
   * - ``l1_mtype_wcb_system_release``
     - On an agent-coherent line, an agent-coherent partial store, a
       system-coherent store to the same chunk and a system release of the
       wavefront. Both stores reach the L2 model with their own types before
       the release responds
   * - ``l1_mtype_mshr_agent_second``, ``l1_mtype_mshr_agent_first``
     - After an agent acquire, loads of a managed line of both memory types
       in both orders, the second accepted while the first one's read is held.
       The system-coherent load completes with an error, the agent-coherent
       load with the data
   * - Parity errors
     - A tag bit, a data bit and a byte parity bit under a store hit flipped
       through the array backdoor. Each gives one corrected event with its
       source, line and way, and exactly one read of the line at the L2
       model. The tag and data cases then hit again without an event, and a
       flip in the chunk that is not read gives no event. A tag error in one
       way and a data error in the hit way of the same access give a tag
       event, then a data event, and one refetch
   * - Fence over a tag parity error
     - A tag bit of a resident line flipped, then three fences whose ignored
       address fields name the line's set (one of them the line itself):
       workgroup with sem 3, agent release, and workgroup with sem 0. They
       give no event and leave the way valid. The line's next load then
       gives one tag event with its own address and way, and one refetch
   * - Acquire with fills in flight, two acquires back to back
     - Fill held across one and two generation flips
   * - ``scope_release_atomic``
     - Store-release held behind an atomic whose perform is held, loads in
       flight
   * - ``scope_release_other_wave``
     - Agent store-release sends another wavefront's entry first
   * - ``scope_acquire_flip_order``
     - System acquire with a stale system-coherent line and a concurrent miss
   * - ``scope_old_generation_fill``
     - An old-generation fill held across two system acquires (the L1 side of
       the slice case)
   * - Transit RAM errors, WCB
     - Through the transit backdoor: a single-bit flip in a written granule
       found on the send, and one found by the merge of a later store, each
       with one corrected record of its line and the bytes right at the L2
       model; a double-bit flip in granule 2 of a full chunk, with one
       uncorrected record, one write beat with poison, and exactly the eight
       bytes of granule 2 poisoned at the L2 model
   * - Fill buffer parity error
     - Two loads of chunk 1 merged with their read held, responses held
       while a data bit of the full buffer is flipped: one uncorrected
       record of the line, both loads answered with an error, and the next
       load of the chunk reads the L2 again, with no record other than a
       data parity record
   * - Transit RAM errors, scope unit
     - Single-bit and double-bit flips in the parked data of a system-scope
       load-acquire: one corrected record and the right data, then one
       uncorrected record and an error response, each record carrying the
       wavefront
   * - Transit RAM errors, MSHRs
     - Three loads merged into one MSHR with their read held. A single-bit
       flip in the tag of the second gives one corrected record with the
       line and three right answers. A double-bit flip in its tag and
       wavefront gives one fatal record with the line, the third load's
       answer with an error, and no answer for the second. A hit, a miss and
       a release of the second load's wavefront then complete with errors,
       and the L1 is reset
   * - Random traffic
     - 3,000 requests of eight wavefronts over 16 lines of every memory type,
       random scopes and semantics, a second agent's writes, back-end reads
       and writes beside them, random response back-pressure and idle time
   * - Random traffic with transit RAM flips
     - 1,500 more random requests while single-bit flips land every 20
       cycles or so in a written WCB granule, a used slot of a live MSHR or
       parked acquire data not yet read, never twice within 3,000 cycles in
       one word. Every record must be corrected, there must be no more
       records than flips and at least one record, every response and every
       byte at the L2 model must match the model, and no response may carry
       an error. A flip that the design overwrites before reading leaves no
       record
   * - Reset in mid-traffic
     - Reset during random traffic, an access presented during the walk and
       taken in the first cycle after ``init_done``, more random traffic
   * - ``scope_barrier_error``
     - The L2 model sets ``THB_XACK_ERR`` on the barrier acknowledgements of
       one slice. A system release fence, a store-release, an atomic with
       release on an agent-coherent and on a system-coherent page and an
       acquire-release fence, all of system scope, must complete with an
       error, and neither store nor atomic may reach the L2 model. An agent
       release of another wavefront beside the first fence, and an agent fence
       and store-release of the same wavefront after them, must complete
       without one. With the bit clear again, a store-release, an atomic and
       a fence of system scope complete without an error

The run fails if MSHRs, merged requests or WCB entries never reach their
limits, or if no store merge in the WCB takes the bypass. Random initial state comes from ``--x-initial unique`` and
``+verilator+rand+reset+2``. The test is built and run from the repository
root as follows.

.. code-block:: sh

   verilator --binary --timing --assert -Wno-fatal --x-assign unique \
     --x-initial unique +incdir+rtl -f dv/unit/l1/test.f \
     --top-module tb_l1 -Mdir build/l1/obj
   build/l1/obj/Vtb_l1 +verilator+rand+reset+2 +verilator+seed+1

13.3 Measured figures
---------------------

The figures below were printed by the unit test with the commands above, on
seeds 1, 2, 3, 7 and 4242.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - Requirement
     - Measured
   * - L1 hit latency, acceptance to response valid
     - at most 8 cycles
     - 6 cycles
   * - MSHRs in use at once
     - 64
     - 64
   * - Merged requests in one MSHR
     - 8
     - 8
   * - WCB entries in use at once
     - 16
     - 16
   * - Transit RAM records, fatal records, error responses, poisoned write
       beats of the directed cases
     - 7, 1, 7, 1 (testbench model)
     - 7, 1, 7, 1
   * - Single-bit flips in the random phase (WCB, MSHR, scope) and their
       corrected records
     - every record corrected, at most one a flip
     - 35 to 54, 8 to 17 and 58 to 74 flips; 58 to 79 records

14. Limitations
===============

- While a release is parked, a younger request to its line or a younger
  agent or system release replays at the head of the request queue, so the
  cluster's later requests wait behind it until the parked store is sent.
- The response of a 128-byte fill is answered after both beats arrive.
- A WCB write-data beat waits while a store in D reads the data RAM for a
  merge, so a stream of partial stores into open entries delays the WCB's
  sends. Stores keep their rate of one a cycle.
- With both fill buffers open, a beat of a third MSHR waits in the response
  FIFO. Because slices send every response contiguously and the crossbar
  keeps a packet together, at most one buffer is filling at a time. The
  filing by MSHR is kept, and ``thb_l1_chk`` checks that response packets
  arrive back to back.
- The flop fields of the MSHRs, WCB entries and scope unit carry no code,
  so a flip there is not detected.
- The fill buffer check is registered, so a flip in the cycle before a
  chunk is answered leaves with that answer unseen. A chunk installed in
  that cycle still carries the buffer's parity into the array. In the unit
  test the flip always came before the install, which was then withheld, so
  the carried parity is not exercised by any test.
- The WCB merge path (RAM read, check, correction, merge and encoding in one
  cycle) and the scope unit's check before the response arbiter have not
  been synthesized since the codes were added, so their slack at 2.083 ns is
  not known. The synthesis figures of Section 12 are from before the codes.
- A system release fails on the error bit of any slice's barrier
  acknowledgement, so it also fails when the write that failed belongs to
  another cluster, a back end or a flush.
- The release error adds a 64-to-1 select by the wavefront in D, beside the
  release-done select, to the bypass grant, and one by the response
  wavefront, beside the has-data select, to the scope unit's response error.
  Neither path has been synthesized.
- A load whose merged request is lost to a double-bit error never completes.
  The interface datasheet allows this for a fatal error, and software must
  reset the block.
- The fatal state is raised only by the merged-request RAM, the only L1 RAM
  with control fields.
- A load hit does not compare memory types, because the tags hold none. A
  line installed by a load of one type therefore answers a later load of
  another type on a hit, also a system-coherent load of a managed block.
- The memory type compares of the WCB and MSHR merges are made in D beside
  the line compare of the previous cycle's allocation. They have not been
  synthesized.
- The L2 model does not keep the slices' system-coherent generation, so the
  slice side of system acquires and barriers is checked only as four
  acknowledgements.
- Removing the generation check of the install operations was not detected
  by the unit test on seeds 1 and 2. That rule has no failing check yet.
- The testbench checks the message-passing rule through the value held at the
  L2 model when the acquire was accepted, which is stronger than the rule for
  the single-cluster cases run here.
