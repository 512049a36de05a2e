.. ============================================================================
.. meta.rst
.. Surface table and metadata cache design section
.. ============================================================================

==========================
Metadata Cache Datasheet
==========================

.. sectnum::

Structure
=========

``thb_meta`` sits in every L2 slice. It holds the slice's copy of the
16-entry surface table, answers surface lookups, and caches the 4-bit block
codes of the depth surfaces in a 16 KB metadata cache with its own miss
trackers. The cache has 256 lines of 64 bytes in 64 sets of four ways. Tags
and data carry SECDED codes. The units are listed below.

.. list-table:: Units of the metadata cache
   :header-rows: 1

   * - Module
     - Function
   * - ``thb_meta_surf``
     - Surface table and the one-stage lookup
   * - ``thb_meta_pipe``
     - Tag RAMs, stage registers, hold slots, pseudo-LRU
   * - ``thb_meta_arb``
     - New operation queue, arbitration, source select, tracker compares
   * - ``thb_meta_decide``
     - Tag check, victim choice and decide of the T stage
   * - ``thb_meta_walk``
     - Init walk and maintenance walk
   * - ``thb_meta_data``
     - Data RAMs, fill buffer, word access, code response queue
   * - ``thb_meta_trk``
     - 16 miss trackers, 32 wait entries, line reads
   * - ``thb_meta_wb``
     - Write-back queue (4 lines) and the table of lines in flight (8)

Every RAM is a ``thb_ram_1r1w``. The tag array is four RAMs of 64 words of
37 bits (one per way) and the data array is eight RAMs of 256 words of 72
bits (one per 64-bit word of a line, row ``{set, way}``). A line is
therefore read or written whole in one cycle, and one word can be updated
without touching the others. Control state is reset and the RAM contents are
not.

Ports
=====

The ports are listed below. Widths without a number come from
``thb_defs.vh``.

.. list-table:: ``thb_meta`` ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock, synchronous active-low reset
   * - ``s_surf_wr_valid``, ``s_surf_wr_index``, ``s_surf_wr_data``
     - in
     - 1, 4, ``THB_SURF_W``
     - surface entry broadcast from ``thb_ras``
   * - ``s_look_valid``, ``s_look_addr``
     - in
     - 1, 40
     - lookup request, any cycle, no back-pressure
   * - ``m_look_valid``, ``m_look_managed``, ``m_look_compress``
     - out
     - 1
     - result one cycle after the request, managed and compress flags
   * - ``m_look_surface``, ``m_look_format``, ``m_look_clear``
     - out
     - 4, 2, 32
     - winning surface, its format and clear value
   * - ``m_look_meta_line``, ``m_look_nibble``
     - out
     - 40, 7
     - metadata line of the block and the block's nibble in it
   * - ``s_code_valid``, ``s_code_ready``, ``s_code_op``
     - in, out, in
     - 1, 1, 2
     - code operation: 0 READ, 1 WRITE, 2 CLEAR_LINE
   * - ``s_code_line``, ``s_code_nibble``, ``s_code_value``, ``s_code_tag``
     - in
     - 40, 7, 4, 7
     - metadata line, nibble, code to write, requester tag
   * - ``m_code_valid``, ``m_code_ready``, ``m_code_tag``, ``m_code_value``,
       ``m_code_err``
     - out, in, out, out, out
     - 1, 1, 7, 4, 1
     - READ response, code unknown because the line's read failed (the
       value is then POISON and carries no meaning)
   * - ``m_rd_valid``, ``m_rd_ready``, ``m_rd_addr``, ``m_rd_tag``
     - out, in, out, out
     - 1, 1, 40, 4
     - line read, tag is the tracker index
   * - ``s_fill_valid``, ``s_fill_ready``, ``s_fill_data``, ``s_fill_tag``,
       ``s_fill_err``, ``s_fill_poison``
     - in, out, in, in, in, in
     - 1, 1, 512, 4, 1, 8
     - line data from memory, failed read, poison per 64 bits
   * - ``m_wb_valid``, ``m_wb_ready``, ``m_wb_addr``, ``m_wb_data``,
       ``m_wb_poison``
     - out, in, out, out, out
     - 1, 1, 40, 512, 8
     - write-back of a dirty line
   * - ``s_wb_done_valid``, ``s_wb_done_addr``, ``s_wb_done_err``
     - in
     - 1, 40, 1
     - memory response of a written line, error response
   * - ``s_maint_valid``, ``s_maint_ready``, ``s_maint_op``, ``m_maint_done``,
       ``m_maint_err``
     - in, out, in, out, out
     - 1, 1, 2, 1, 1
     - 1 FLUSH, 2 INVALIDATE, done pulse, a write-back of the walk failed
       or a line was lost (Section 6)
   * - ``m_lost_valid``, ``m_lost_ready``, ``m_lost_line``
     - out, in, out
     - 1, 1, 40
     - lost metadata line, held with its address until ready
   * - ``m_evt_valid``, ``m_evt_data``
     - out
     - 1, ``THB_EVT_W``
     - error event
   * - ``init_done``
     - out
     - 1
     - tag array cleared after reset

``s_code_ready`` is formed from registers only. It is high when the
two-entry new operation queue has room, a tracker and a wait entry are free
and no hold slot is taken (Section 4.3).

Surface Lookup
==============

An entry write takes three cycles. The broadcast is registered first. The
second stage forms the block count ``pitch * height`` and the metadata bias
``meta[39:8] - base[39:17] - base[16]`` in one adder, with ``base[16]``
taken through the carry-in. The third stage writes the entry with the end
block ``base[39:16] * 256 + count``, the bias, and the upper nine bits of
the bias plus one. A lookup before the third stage has written sees the old
entry. Format 3 is stored as disabled.

The lookup is one registered stage. Each entry compares ``A[39:16]`` against
its base and ``A[39:8]`` against its end block, and adds ``A[39:17]`` to the
lower 23 bits of its bias with ``A[16] & base[16]`` as the carry-in. The add
is split into carry-select parts of 12 and 11 bits, and its carry out selects
the stored upper bits or their incremented copy. The lowest matching entry
selects the outputs.
The line address is ``{sum, SLICE_ID, 6'b0}`` and the nibble is
``{A[16] ^ base[16], A[15:10]}``, which equal the formulas of the interface
datasheet (Section Depth Surfaces) because the base is aligned to 64 KB. The
lookup path holds 16 compares of 33 bits, 16 adds of 23 bits in parallel with
them, and a 16-way one-hot select.

Metadata Cache
==============

Tag Entry
---------

A metadata line is addressed by ``A[39:6]``. The set is ``A[13:8]`` and the
tag is ``{A[39:14], A[7:6]}``. The tag entry is 30 bits with a 7-bit code,
as listed below.

.. list-table:: Tag entry
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - valid
   * - 1
     - dirty
   * - 29:2
     - tag

The all-zero word is a codeword, so the init walk writes zero to every way
of the 64 sets and ``init_done`` rises 64 cycles after reset. The
pseudo-LRU bits (three per set) are flops.

A way is owned while a tracker holds it. Ownership is found by comparing the
set of every busy tracker, so it is not stored in the entry.

Pipeline
--------

Every operation passes four stages, listed below.

.. list-table:: Pipeline stages
   :header-rows: 1

   * - Stage
     - Work
   * - A
     - Pick one source, read the four tag RAMs of its set, compare its set
       and line with every active tracker
   * - T
     - SECDED check of the four entries, tag compare, owned ways and
       tracker match from the A compares, victim choice, decide, tracker and
       wait-list commands
   * - D
     - Write the changed and corrected entries, read the data line
   * - E
     - SECDED check of the data words, nibble read or update, data write,
       response, write-back and events

A READ response is driven on ``m_code_*`` from E when the response queue is
empty, and is queued only when ``m_code_ready`` is low. The corrected code
therefore reaches the slice's trackers in the cycle it is read. The unit is
timed with 20% of the period left for the slice side of this path, which has
not been timed with the slice.

The sources are taken in the order below.

.. list-table:: Arbitration priority, highest first
   :header-rows: 1

   * - Source
     - Operation
   * - Fill
     - Install the line in the fill buffer
   * - Replay
     - Head of the wait list of a tracker whose line is installed
   * - Hold
     - A miss that found every way owned, retried
   * - Walk
     - One way of a FLUSH or INVALIDATE
   * - New
     - Head of the new operation queue, or ``s_code_*`` when it is empty

Set Interlock and Room
----------------------

A source is granted only when no operation of its set is in T or D. A
second operation on a set can therefore start when the first is in E, and
it reads the data RAM two cycles after that write. One set takes an
operation every three cycles and different sets take one a cycle. Blocks
that follow each other in a surface share a metadata line, so a stream that
needs more than one code operation per block every three cycles is limited
by the interlock.

The compares with the trackers are made in A and carried to T. No tracker
of the granted set can be allocated meanwhile, because only an operation of
that set in T allocates one, but a tracker can retire. T therefore masks the
carried compares with the trackers still active, so the owned ways and the
tracker match equal a compare made in T.

Every candidate line (the fill and replay trackers, both hold slots, the walk
set, the queue head and ``s_code_line``) is compared with the 16 trackers in
parallel with arbitration, and the grant selects one of the seven results.
The code port and the queue head therefore reach the compares without
passing through the source select.

A new operation goes to arbitration straight from ``s_code_*`` when the new
operation queue is empty, and is written to the queue when it is not
granted. While the queue holds an operation, its head is the new source and
later operations are queued behind it. ``s_code_ready`` therefore comes from
the queue count, the tracker and wait-entry counts and the hold slots, and
the set interlock acts on the queue head.

A grant also needs room behind the pipeline for every operation in T, D and
E and for the new one. The room is counted in the response queue (4), the
write-back queue (4), the table of lines in flight (8) and the two event
queues (4 each). A new or held code operation needs a free tracker and a
free wait entry beyond those that the operation in T can take.

Decide
------

A code operation is decided by the first matching row of the table below.

.. list-table:: Decide rules for a code operation
   :header-rows: 1

   * - Case
     - Action
   * - A tracker holds the line
     - Append to its wait list
   * - Hit
     - READ reads the word and responds. WRITE updates the nibble. CLEAR_LINE
       writes the line. WRITE and CLEAR_LINE set dirty
   * - Miss, every way owned
     - Take a hold slot, stop new operations and ``s_code_ready``, retry
   * - Miss, CLEAR_LINE
     - Take the victim, write the line as CLEAR, valid and dirty, no read
   * - Miss, READ or WRITE
     - Take the victim, allocate a tracker, append the operation to its list

The victim is the lowest way that is invalid and not owned, else the
pseudo-LRU way if not owned, else the lowest way that is not owned. A dirty
victim is read in D and queued for write-back in E, so its data leaves
before the way is filled. Two hold slots are needed, because the operation
accepted in the cycle when the first miss decides can hold as well.

Trackers and Wait Lists
-----------------------

A tracker owns one line and one way from its allocation until its wait list
is empty. Its states are listed below.

.. list-table:: Tracker states
   :header-rows: 1

   * - State
     - Meaning
   * - FREE
     - Unused
   * - WAITWB
     - Waits while a write-back of its line is queued or has no response
   * - RDQ, READ
     - Read queued for ``m_rd``, then issued
   * - FILLQ
     - Fill data in the fill buffer
   * - DRAIN
     - Line installed, wait list replays in order
   * - FAILED
     - First fill failed, the operations that waited on it replay
   * - LOSTQ, LOST
     - Lost line queued for ``m_lost``, then held until ``m_lost_ready``
   * - DROP
     - Lost line reported, the rest of the list answered or dropped

The wait list is singly linked through the 32 wait entries. A fill is taken
into the one-entry fill buffer and installed by a fill operation, which
writes the entry valid and clean and the eight words in one pass. The list
then replays one head at a time through the pipeline on the tracker's way.
An operation that meets the tracker is appended behind the list, so every
operation on a line takes effect in acceptance order, and a CLEAR_LINE that
meets a pending fill is applied after the fill data.

The link from the old tail is written one cycle after an append. No replay
of the tracker is granted while the appending operation is in D, so the old
tail cannot be popped before its link is in place.

A tracker waits only for memory and for its write-backs. Nothing in
``thb_meta`` waits for a data tracker of the slice.

Failed Fill
-----------

A fill with ``s_fill_err`` fails only the operations on the tracker's wait
list when it is installed. The fill operation writes the tag entry invalid
and the eight words as POISON codes, and the tracker enters FAILED with the
length of its list at that moment. That many operations replay on the way
with the entry left invalid. A WRITE updates its nibble and a CLEAR_LINE
its line, and the tracker sets the nibble's bit (or all 128) in its known
mask, a register of 128 bits per tracker that the allocation clears. A READ
of a nibble in the known mask returns the code written to it, with
``m_code_err`` low. A READ of any other nibble takes the action UNKNOWN,
which reads no RAM and answers POISON with ``m_code_err`` high. The known
bit is looked up in T from the registered tracker and nibble. No other
replay of that tracker is granted while the READ is in T or D, so the mask
cannot change under it.

Nothing is appended to the list while the failed operations replay,
because a replay is taken ahead of a new operation and both need the same
set. After the last of them the tracker frees itself when no code was
written, and the next access reads memory. Otherwise it reads the line once
more and keeps the way. The fill of that read merges the two sources nibble
by nibble: a nibble set in the known mask keeps the code in the data RAM
and every other nibble takes memory's code. The merged line is
installed valid, and dirty when the mask is not empty. A write-back
therefore carries only codes that memory held or that an operation wrote,
which the byte strobes of a write could not ensure, because two codes share
a byte. A fill operation reads the data RAM in D for the merge, and checks
the words that hold known codes as an access does.

A tracker reads its line at most twice, so one line costs at most
2 x (1 + ``MEM_RETRY``) memory reads for one allocation. When the re-read
fails as well, the fill writes the entry invalid again and the written
codes cannot be stored. The line is lost and the tracker enters LOSTQ.

A lost line is reported on ``m_lost_valid`` with ``m_lost_line`` (bits 5:0
zero). One report is open at a time and the lowest waiting tracker goes
first. The report is held until ``m_lost_ready``, and the tracker replays
nothing meanwhile. Operations that reach the line are appended to its list.
After the acceptance the tracker enters DROP: every READ on its list is
answered UNKNOWN, every WRITE and CLEAR_LINE is dropped, and the tracker
frees when the list is empty, at once when it is already empty. The entry
stays invalid, and the next access misses and reads the line with a new
tracker. The slice enters a reported line in its quarantine table, where
that read fails before it reaches memory. No block is therefore decoded
with the code that memory still holds for it.

Errors
======

The error actions are listed below. Events carry the line address and the
syndrome of the first erroneous word or entry.

.. list-table:: Error actions
   :header-rows: 1

   * - Error
     - Action
     - Event
   * - Failed fill (``s_fill_err``)
     - Waiting READs of unknown codes answer ``m_code_err``, waiting writes
       are kept and merged with one re-read (Section 4.6)
     - none (logged by the memory interface)
   * - Failed re-read with a code on the list
     - Line reported on ``m_lost``, READs answer ``m_code_err``, writes
       dropped, ``m_maint_err`` on the next FLUSH or INVALIDATE done
     - none (each read logged by the memory interface)
   * - Poisoned fill word
     - The 16 codes of the word installed as POISON, READs answer POISON
       with ``m_code_err`` low
     - none
   * - Data single-bit, on an access
     - Every failing word of the line corrected and written back
     - ``THB_EVT_META_DATA``, corrected
   * - Data double-bit, on an access
     - The 16 codes of every such word become POISON and are written back
     - ``THB_EVT_META_DATA``, uncorrected
   * - Data single-bit, on a write-back read
     - Corrected in the written line
     - ``THB_EVT_META_DATA``, corrected
   * - Data double-bit, on a write-back read
     - Word written as POISON codes with its ``m_wb_poison`` bit set
     - ``THB_EVT_META_DATA``, uncorrected
   * - Tag single-bit
     - Entry corrected and written back
     - ``THB_EVT_META_TAG``, corrected
   * - Tag double-bit
     - Way invalidated, line refetched on its next access
     - ``THB_EVT_META_TAG``, uncorrected

An access reads all eight words of its line, so it checks and repairs the
whole line, not only the word it uses. One event is raised per access, with
the syndrome of the lowest failing word, uncorrected when any word has a
double-bit error. A word that is overwritten by a fill or a clear before
any access reads it is never checked.

A single-bit tag event carries the line held in the corrected entry, which
is the accessed line, another line of the set or a line met by the
maintenance walk. When the corrected entry is not valid, or any way of the
set has a double-bit error, the event carries the accessed line instead (the
walk's address holds only the set). A replay that finds a double-bit error on its own way
writes the entry valid and dirty, because the dirty bit is lost.

Maintenance
===========

FLUSH and INVALIDATE first finish every code operation accepted before
them. ``s_code_ready`` is held low until the new operation queue, the hold
slots, the trackers and the stages are empty, because a code write that
waits on a miss would otherwise land after the walk had passed its way. The
walk then visits the 256 ways, one way per walk operation. FLUSH writes back
every dirty way that no tracker owns and clears its dirty bit. INVALIDATE
clears every way that no tracker owns. A way owned during the walk carries
traffic accepted after the command and is left to its tracker. ``m_maint_done`` is pulsed when the
walk has left the pipeline and every write-back the walk caused has its
``s_wb_done``. ``m_maint_err`` is asserted with it when any of those
write-backs had ``s_wb_done_err``, or when a lost line was accepted on
``m_lost`` since the previous FLUSH or INVALIDATE done. A line accepted in
the cycle of a done is reported with the next one. A tracker that is
waiting for ``m_lost_ready`` holds the walk in its drain, so the walk ends
once the report is taken. Other codes finish at once.

Verification
============

The unit test ``meta`` drives ``thb_meta`` with its own reference model, a
flat code image per line, and a memory model with a read latency of 192 to
216 cycles, write responses after 160 to 200 cycles, at most four
write-backs open, random back-pressure on every handshake and injectable
fill errors, write-back errors and poison. The cases are listed below.

.. list-table:: Unit test cases
   :header-rows: 1

   * - Case
     - Check
   * - Lookup
     - 3,000 lookups on 16 random surfaces (edges, overlap, base bit 16
       set, format 3, disabled entries) against the interface formulas
   * - Hit, miss, merging
     - One memory read for three operations, CLEAR_LINE miss reads nothing
   * - 17 misses
     - At most 16 reads open, the 17th accepted after the first fill
   * - Eviction
     - Six dirty lines per set, memory equals the model after FLUSH
   * - CLEAR_LINE meets a fill
     - READs behind it return CLEAR and later writes
   * - Failed fill
     - Parked READs return POISON or the code a parked WRITE gave them.
       With no WRITE the line is read again by the next access. A parked
       WRITE is merged with memory's codes after a second read, and memory
       holds the old codes and the new one after FLUSH
   * - Unknown codes
     - After a failed fill, READs of unwritten nibbles answer
       ``m_code_err``, a written code and a written POISON code answer with
       it low (two flagged answers), two reads of the line
   * - Re-read merges
     - Operations parked on a re-read that succeeds see the merged line,
       and memory holds it after FLUSH
   * - Lost line
     - Every read fails with a WRITE parked: two reads, one report of the
       line held for 40 cycles with ``m_lost_ready`` low, the READs parked
       on the re-read answered flagged after the report, nothing written
       back, a FLUSH started during the report waits and ends with
       ``m_maint_err``, the next FLUSH without it
   * - Poisoned fill word
     - READs of the word return POISON
   * - SECDED
     - Single- and double-bit flips in data and tags by backdoor, events
       and write-back poison checked
   * - Tag event line
     - A single-bit flip in the tag of a resident line, found first by a
       read of another line of the set and then by the FLUSH walk, each
       logged under the flipped line, with no refetch
   * - Flush, invalidate
     - Memory equals the model after FLUSH, INVALIDATE drops dirty lines
   * - Failed write-back
     - One FLUSH write-back answered with an error sets ``m_maint_err`` and
       leaves memory as it was. The next FLUSH and INVALIDATE end without it
   * - Reset and first cycle
     - Random tag words during reset, an access accepted in the first cycle
       of ``init_done``, reset in mid-traffic
   * - Random
     - Two phases of 3,000 operations on 48 lines in six sets, single-bit
       flips, FLUSH during traffic, no uncorrected event allowed

``thb_meta_chk`` checks that held outputs stay stable (``m_lost_line``
among them), that every response answers an open READ and follows every
older READ of its line, that ``m_code_err`` comes only with
``m_code_valid`` and POISON, that no handshake happens before
``init_done`` and that the lookup answers in one cycle.
``thb_meta_trk_chk`` checks the tracker count, that the free wait entries
and the list lengths add up to 32, that a pop and an append never meet on
one list, that no tracker reads its line more than twice per allocation,
and that a failed line is read again only for written codes. ``thb_meta_pipe_chk`` checks that a new hold always
finds a slot and that the owned ways and tracker match carried from A equal
a compare made in T.

The measured figures are listed below.

.. list-table:: Measured figures
   :header-rows: 1

   * - Figure
     - Value
   * - READ hit, acceptance to ``m_code_valid``
     - 3 cycles
   * - ``init_done`` after reset
     - 64 cycles
   * - Unit test, three seeds, build and run with two jobs
     - about 65 s
   * - Worst setup slack at 2.083 ns after floorplan (``make synth``),
       without the known masks and the lost-line logic
     - +232 ps, D stage to the wait list heads of the trackers
   * - Cell area with the 32 register-file macros (8,810 um\ :sup:`2`),
       without the known masks and the lost-line logic
     - 26,353 um\ :sup:`2`

The timing figures come from ``make synth SYNTH_UNITS=thb_meta``, which runs
the shared OpenROAD flow through floorplan with an ideal clock, no wire
parasitics and 20% of the period as input and output delay. The path from
the data RAMs to ``m_code_value`` was not among the 20 worst endpoints. The
known bit lookup in T, the UNKNOWN select in front of ``m_code_value`` and
the lost-line port have not been synthesized.
