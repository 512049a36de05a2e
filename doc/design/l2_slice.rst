==================
L2 Slice Datasheet
==================

.. sectnum::

Structure
=========

The slice ``thb_l2_slice`` serves one quarter of the physical address space
(Section 2 of the interface datasheet). It is built from the units below.

.. list-table:: Units of the slice
   :header-rows: 1

   * - Module
     - Function
   * - ``thb_l2_adm``
     - Admission, response credits, input queue, write-data landing
   * - ``thb_l2_tag``
     - Tag pipeline: connects the units below, kill, respin and pair split
   * - ``thb_l2_tag_stage``
     - R, C and D stage registers, C-stage lookups of the WBB and the
       surface table, and the W stage of ``thb_l2_tag_write``
   * - ``thb_l2_tag_arb``
     - A stage: initialization walk, kill replay buffer, source priority and
       grant
   * - ``thb_l2_tag_gen``
     - Generation sweep, system acquire queue and deferred write counts
   * - ``thb_l2_tag_ram``
     - Four tag banks of one-way RAMs and the set-word RAM
   * - ``thb_l2_tag_check``
     - C stage: SECDED check of the row and the bypass from the last three
       writes
   * - ``thb_l2_tag_na``
     - Table of the 32 non-allocating reads in flight
   * - ``thb_l2_tag_decide``
     - Decide stage: connects the lookup, decision and action modules below
   * - ``thb_l2_tag_choose``
     - Decide stage: request fields, the decision and the fresh tag entries
   * - ``thb_l2_tag_lookup``
     - Decide stage: hit, invalid sector span, victim, way pair and eviction
       choice, maintenance line and block lookup
   * - ``thb_l2_tag_final``
     - Decide stage: final tag entries of a tracker's line
   * - ``thb_l2_tag_act``
     - Decide stage: tag, data and tracker actions of fills, line replays
       and maintenance, the eviction step and the issue of the results
   * - ``thb_l2_tag_req``
     - Decide stage: actions of a request that looks up its set (``NEW``,
       ``PARK`` and the replays of a non-allocating tracker)
   * - ``thb_l2_tag_maint_act``
     - Decide stage: actions of a maintenance operation and of the sweep
   * - ``thb_l2_tag_pair``
     - Odd-line eviction of a split pair, issued in the cycle after its
       decide
   * - ``thb_l2_tag_write``
     - W stage: tag write, write history, RAM write port and tag error
       events, with the C-stage check and the D-stage bypass that read the
       history
   * - ``thb_l2_trk``
     - 128 trackers: state, wait and park list heads, decide commands
   * - ``thb_l2_trk_work``
     - Line work steps of each tracker state
   * - ``thb_l2_trk_pick``
     - Round-robin picks of the tag pipeline sources, priority picks of the
       pair steps, the free-tracker count, the replays waiting for response
       room and the memory read offer
   * - ``thb_l2_trk_line``
     - Line fields of the trackers (way, sectors, poison, code, staging
       slot), their decide-stage view and the memory read address
   * - ``thb_l2_trk_fill``
     - Routing of fill and decoded beats to the array, the staging slots,
       the non-allocating read beats and the forwarded decoded beats
   * - ``thb_l2_trk_pool``
     - 128 wait entries, their list links and the response room of the
       tracker candidates
   * - ``thb_l2_dq``
     - Data command engine and wait-data RAM
   * - ``thb_l2_out``
     - Response beats (array, forwarded decoded, atomic and non-allocating
       fill beats), acknowledgements, system barrier queue
   * - ``thb_l2_out_hold``
     - Response hold RAM and response queue with their SECDED codes and
       records
   * - ``thb_l2_data``
     - Data array, four banks with SECDED
   * - ``thb_l2_atomic``
     - Atomics on cached lines and the line hazard table
   * - ``thb_l2_slice_amo``
     - Atomic fields of the wait entries, array command gate, AXI5 atomics
       of the trackers
   * - ``thb_l2_slice_amo_result``
     - Atomic result queue, its credits and the merge with non-allocating
       fill beats
   * - ``thb_mif_core``
     - AXI master, read queues, write-back buffer (WBB) and AXI5 atomics
   * - ``thb_meta``
     - Surface table, surface lookup and metadata cache
   * - ``thb_l2_code``
     - Code reads and writes of managed blocks, in decide order
   * - ``thb_l2_zfill``
     - Payload staging slots and the decompressor ``thb_zdecomp``
   * - ``thb_l2_zevict``
     - Eviction beat queue and the compressor ``thb_zcomp``
   * - ``thb_l2_slice_zpath``
     - Holds ``thb_l2_code``, ``thb_l2_zfill`` and ``thb_l2_zevict`` with
       their connections to the slice
   * - ``thb_l2_slice_maint``
     - Maintenance engine ``thb_l2_maint`` (with ``thb_l2_maint_sel`` and
       ``thb_l2_maint_meta``), scrubber ``thb_l2_scrub`` and their
       connections to the slice
   * - ``thb_l2_slice_maint_report``
     - Check of a scrubber result against a new probe, its report
       operations and its error event
   * - ``thb_l2_quar``
     - Quarantine table of 16 entries
   * - ``thb_l2_qgate``
     - Quarantine check of memory reads and their failed-fill beats
   * - ``thb_l2_evq``
     - Error event queue towards the RAS unit
   * - ``thb_l2_slice_err``
     - Holds ``thb_l2_quar``, ``thb_l2_qgate`` and ``thb_l2_evq`` with the
       data error record and the quarantine request of the tag events

A request is admitted by ``thb_l2_adm``, which allocates its wait entries and
lands its write beats in the wait-data RAM. It then passes the tag pipeline.
The decide stage finishes it (a hit, a write to memory, a barrier), appends it
to the wait list of the tracker that owns its line, parks it, or allocates a
tracker. Every data movement the decide stage orders is queued in
``thb_l2_dq`` in decide order, and the data array keeps the order of commands
to one bank, so the data path observes the tag order.

Tag Pipeline
============

Stages
------

The pipeline takes one operation a cycle and never stalls after arbitration.
The stages are listed below.

.. list-table:: Tag pipeline stages
   :header-rows: 1

   * - Stage
     - Work
   * - A (arbitrate)
     - Pick one source by priority, read the tag bank and the set-word RAM
   * - R (tag read)
     - Select the bank output, register the coded row
   * - C (check)
     - SECDED syndrome of the 16 entries and the set word, correction, entry
       bypass from the three newest writes, wait-entry lookup, WBB line match
       request (``s_match_*``)
   * - D (decide)
     - Entry bypass from the W stage, tag compare, victim choice, tracker and
       list commands, data macro, WBB allocation, acknowledgement
   * - W (tag write)
     - Encode the changed entries and write them and the set word

The sources are taken in the order below.

.. list-table:: Arbitration priority, highest first
   :header-rows: 1

   * - Source
     - Operation
   * - Kill replay buffer
     - Operations squashed by a tag error, in their original order
   * - Fill completion (``FILL``)
     - A tracker whose fill data is in the data array
   * - Line replay (``LINE``)
     - The head of a tracker's wait list
   * - Park replay (``PARK``)
     - The head of a tracker's park list, one in flight per list, granted only
       while a tracker, a WBB entry and a table entry can be reserved
   * - Maintenance and scrub (``MAINT``)
     - A probe, line or block operation of the maintenance engine, or a
       probe for the scrubber (Maintenance Engine Datasheet, Section 4)
   * - System sweep (``SWEEP``)
     - One set of the generation sweep
   * - New request (``NEW``)
     - The head of the input queue, one line part a grant; a write waits
       until its beats have landed, and a request to a surface under a fast
       clear waits for the end of the clear

System barriers and acquires travel in the request stream, so they are
ordered after the earlier requests of their cluster.

Tag banks
---------

The tag array has four single-port banks of 128 rows, and a row holds the 16
coded entries of one set. The bank of set ``s`` is
``s[1:0] ^ s[3:2] ^ s[5:4] ^ s[7:6] ^ {1'b0, s[8]}`` and its row is
``s[8:2]``. Each bank is built from 16 one-way RAMs of 52 bits, so a write
touches only the entries it changes. The set word (pseudo-LRU and park state)
sits in a one-read one-write RAM of 512 words, so a read hit writes no tag
bank.

``FILL`` and cached ``LINE`` operations do not read the tag array. Their
tracker keeps a copy of the pending entry's valid, dirty and poison bits, and
no other operation changes a pending entry. Only the operation that closes
the line writes it, once.

Stall and bypass rules
----------------------

The rules below are the only stalls and bypasses of the pipeline.

#. Arbitration grants nothing when the candidate reads a tag bank that the W
   stage writes in the same cycle.
#. Arbitration grants nothing in the cycle of a decide-stage kill (a tag
   error, a respin or a pair split), and only from the kill replay buffer
   while it holds an operation.
#. Arbitration grants an operation only while the data macro queue (16
   entries) has a slot for it, for every operation between A and D or in
   the kill replay buffer, and for a held odd-line eviction. At most six
   operations can be ahead, so a grant is refused only while the queue
   holds ten or more macros that the data array has not taken.
#. The C stage replaces each entry read from the RAM by the newest write of
   that entry made in the W stage in the same cycle or in the two cycles
   before, when the set matches. The set word is bypassed the same way. A
   value taken from a write is error free.
#. The D stage replaces each entry and the set word by the W stage write when
   the set matches, and compares tags only after that.

A row read in cycle ``t`` misses the writes of cycles ``t`` to ``t + 3``. The
tag banks never write the row read in cycle ``t`` (rule 1), but the set-word
RAM can, so the C stage covers ``t`` to ``t + 2`` and the D stage ``t + 3``.

No bypass select or bank check is formed in the stage that uses it. The W
stage compares each write with the set of the operation one stage ahead of
the one that will use it and keeps the result in a register per way and set
word: three sets of selects for the C stage (the write entering W, and the
writes in W and one cycle older, against the set in R) and one for the D
stage (the write entering W against the set in C). The D-stage select of each
way is kept in three copies, one for the tag, one for the valid and state
bits that the tag compare reads, and one for the rest of the entry. The W
stage also keeps a flag per tag bank that its next write takes, which rule 1
reads.

SECDED check and replay
-----------------------

Every entry carries a 7-bit Hsiao code and the set word a 6-bit one. A
nonzero syndrome in any entry or in the set word of a row read from the RAM
marks the operation in C. In D the operation is killed: the W stage writes
the corrected row and set word, one error event is raised (corrected for a
single-bit error, uncorrected for a double-bit error), and the operations in
D, C and R move to the kill replay buffer in order. They re-enter before every
other source.

An entry or set word with a double-bit error is written back as zero, not as
the decoder's output, so the way becomes free and the set word loses its LRU
and park state. The dirty data of a dropped way is lost. The uncorrected event
also enters a set entry in the quarantine table, so every later miss to the
set fails until software clears it, while lines still cached in the set hit
as before. The kill raises the event once, and the replayed operations find
the row rewritten with clean codes.

A miss to a quarantined set (a read, write or atomic that matches no present
entry) is decided like a refused managed access: it completes with an error
and takes no way, no tracker and no memory access. A way dropped while
pending still belongs to its tracker, whose closing operation writes the
entry again from the tracker's own copy, so no other line may take the way
before then. A request joined to that tracker completes as before. The
quarantine test of the tag pipeline (``look_req_set_hit``) matches set entries
and a slice quarantined whole.

Tables and Field Layouts
========================

Tag entry
---------

The tag entry is 46 bits with a 7-bit code (``THB_TE_*``).

.. list-table:: Tag entry
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 21:0
     - tag
     - ``{A[39:19], A[7]}``
   * - 25:22
     - valid
     - per-sector valid
   * - 29:26
     - dirty
     - per-sector dirty
   * - 33:30
     - poison
     - per-sector poison
   * - 34
     - syscoh
     - the line belongs to a system-coherent page
   * - 35
     - sysgen
     - system generation at install (of the tracker while pending)
   * - 36
     - managed
     - half of a managed pair (always 0 in the raw path)
   * - 37
     - pending
     - a tracker owns the line
   * - 44:38
     - tracker
     - owning tracker when pending
   * - 45
     - written
     - a client wrote this line of a managed pair since the block was fetched

An entry is present when it is pending or has a valid sector. A
system-coherent entry that is not pending and whose generation differs from
the slice generation is stale: it never hits and counts as a free way.

Set word
--------

The set word is 23 bits with a 6-bit code.

.. list-table:: Set word
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 14:0
     - lru
     - tree pseudo-LRU, node ``i`` has children ``2i+1`` and ``2i+2``
   * - 15
     - parked
     - a request of this set is parked
   * - 22:16
     - holder
     - tracker that holds the set's park list

A tree bit of 0 points the victim search to its lower child. An access to way
``w`` sets every bit on its path to point away from ``w``. Nodes 0 to 6 form
the top three levels and choose one of eight way pairs.

Wait entry
----------

A wait entry holds one line part of one request from admission until its
work is done. A request of 256 bytes takes two entries, every other request
one. The descriptor (67 bits, ``THB_WD_*``) is written at admission and kept
in flops with the fields below. The write data sits in the wait-data RAM,
two 656-bit rows per entry (data, byte mask and poison of each 64-byte half,
with their check bits).

.. list-table:: Wait entry fields
   :header-rows: 1

   * - Field
     - Meaning
   * - op, mtype, sysscope, size, address
     - request fields of the crossbar packet, address of this part
   * - cluster, unit, index
     - source, returned with the response
   * - part, primary
     - second line of a 256-byte request, and the entry of its first part
   * - next
     - next entry of the list this entry sits in
   * - ready
     - every write beat of the part has landed
   * - touched, full
     - per sector, the write has a byte in it, or covers it whole
   * - left
     - in the primary, beats (read) or parts (write) still owed
   * - WBB entry, deferred
     - the WBB entry of a write to memory, or that it has none yet

A read's ``last`` flag goes on the beat that brings the primary's count to
zero, whichever part sends it. An entry is freed when its own work is done
and, for a primary, when ``left`` is zero.

Tracker
-------

A tracker owns one line while its memory read and its wait list are open.
Its states are listed below.

.. list-table:: Tracker states
   :header-rows: 1

   * - State
     - Meaning
   * - FREE
     - Unused
   * - START
     - Allocated; waits until the data engine has issued its macro
   * - WAITW
     - Waits for the write response of the WBB entry matched at decide
   * - RDQ, READ
     - Read offered to the memory interface, then issued
   * - FILLQ, FILLED
     - Last fill beat queued, then written; ``FILL`` offered
   * - DRAIN
     - Wait list replays as ``LINE`` operations
   * - PARKING
     - Line work over, park list replays as ``PARK`` operations

Each tracker also holds its line address and way, the fetched sector span,
the generation and page type, a fill error flag, the copy of the pending
entry's valid, dirty and poison bits, the sectors written by its waiters, the
head and tail of its wait and park lists, the count of its ``FILL`` and
``LINE`` operations between A and D, for a pair fill whether its allocating
read was answered from the decoded beats, and for the refetch of one line of
a pair which line it fetches and the written and raw marks of the other.

Non-allocating read table
-------------------------

Thirty-two flop entries hold the line address and tracker of every
non-allocating read (uncached, or system scope on a system-coherent page)
from its decide stage until its tracker's wait list is empty. The D stage
compares the line of every new request against the table. Admission counts
the free table entries as a slice resource.

Decide Rules
============

A request is ordered at its first decide pass. A write is acknowledged there,
also when it joins or parks, and a read returns the latest write ordered
before it. A ``NEW``, ``PARK`` or non-allocating ``LINE`` operation is
decided by the first matching row of the table below. An atomic on an
agent-coherent page is decided as a partial write of the sector of its word,
and any other atomic as a non-allocating read, with the additions given in
the L2 Atomic Unit Datasheet (Section "Connection to the Slice").

.. list-table:: Decide rules for a request
   :header-rows: 1

   * - Case
     - Action
   * - Barrier, acquire
     - Barrier queue, acquire queue
   * - Atomic of a system-coherent or uncached page on a managed block
     - Error response
   * - Write with an empty byte mask
     - Acknowledge, nothing else
   * - ``NEW`` and the set is parked
     - Append to the holder's park list
   * - ``NEW`` or ``PARK``, line in the non-allocating read table
     - Append to that tracker's wait list
   * - Read or atomic replayed from a non-allocating tracker's list, unless
       the atomic finds its line pending on an agent-coherent tracker, or a
       cacheable read finds its line pending or an asked sector dirty
     - Reuse the tracker for a new memory read
   * - Non-allocating read
     - Allocate a tracker and a table entry, read the part's sectors
   * - Uncached write
     - Queue the data to its WBB entry
   * - Line pending, system-coherent tracker of an older generation
     - Park on that tracker
   * - Line pending
     - Append to the tracker's wait list
   * - Hit, every touched sector valid
     - Read: array reads to the response. Agent-coherent write: array write,
       set dirty. System-coherent write: write the valid sectors and the WBB
   * - Hit with an invalid touched sector (read, or partial write)
     - Allocate a tracker on the way, mark it pending, fetch the invalid span
   * - Miss, system-coherent write
     - Queue the data to its WBB entry
   * - Miss with no replaceable way
     - Park on the tracker of the pseudo-LRU way, which becomes the holder
   * - Miss, agent-coherent write covering every touched sector whole
     - Take the victim, install the sectors valid and dirty; no fill
   * - Miss, other cacheable request
     - Take the victim, allocate a tracker, mark pending, fetch the line

The victim is the lowest free way, else the pseudo-LRU way when it is not
pending, else the lowest way that is not pending. A victim with dirty sectors
allocates its WBB entry with its line address in the same decide stage, and
its array reads are queued ahead of anything later for that way. The two
halves of an eviction are issued as a data-array pair, so their beats reach
the WBB in order and the second one carries ``last``.

A fetch reads the span from the first to the last invalid sector of the line,
so every sector is valid after a current-generation fill. Sectors of the span
that were valid are masked out of the fill write.

A write that goes to memory (uncached, or system-coherent) takes its WBB
entry with its line address at the decide pass where its data moves or where
it joins a cached tracker. When it parks, or joins a non-allocating read's
list, it takes the entry only when it replays: it is then deferred, and the
system barrier counts it (Section 6). Taking it earlier would let a read that
replays ahead of it in the same list wait for its write response.

While a set has a parked request, every later new request to the set parks
behind it, hits, pending lines and lines in the non-allocating read table
included. A ``PARK`` operation that would park again keeps its place at the
head, and the whole remaining list moves to the tracker of the new
pseudo-LRU victim (or of the older-generation line), which becomes the
holder. The list then waits for that way to stop being pending.

A replay from a tracker's wait list never enters a park list. A
non-allocating tracker's replay that the table would park goes back to the
head of its list instead, and the list offers no replay until some tracker
closes its line, which is the only event that ends a pending line or frees a
way. A cached tracker's replays are served on its way without a decision, so
they never park.

Requests move between lists in one direction only: from the set's park list
to a tracker's wait list (``PARK`` operations), never back. A request joins a
tracker's list directly only while its set has no park list, so every
request of a line in a tracker's list is older than every request of that
line in the park list. Each list keeps arrival order, so the line is
performed in arrival order, and each ``PARK`` operation that does not park
again shortens the park list, so the list drains.

Every miss compares its line with the WBB. The C stage sends the line to
``s_match_*``, so an allocation by the operation then in D is seen, and the D
stage takes the youngest matching entry. The tracker issues its memory read
only after that entry's write response (``m_wdone``). Entries of one line
complete in age order, so the youngest covers the older ones.

Trackers and Lists
==================

Lists
-----

Wait lists and park lists are singly linked through the wait entries and
keep arrival order. The D stage appends at most one entry a cycle, arbitration
removes at most one wait-list head a cycle, and the D stage removes at most
one park-list head a cycle. A request finds its tracker through the pending
tag entry, the set word or the non-allocating read table, never by a search
of the trackers.

Picks
-----

Each tracker source of the tag pipeline (``FILL``, ``LINE`` and ``PARK``)
is picked round-robin. Trackers above the one last granted from the source
are searched first, then the rest from tracker 0, so a tracker that keeps
offering an operation, with the response room it needs, is granted before
any other tracker of that source is granted twice. A candidate that lacks response room (Section Response Room) is
passed over in the same way, and the source offers the next tracker in the
same cycle. The pair steps and the memory read offer keep a lowest-index
priority pick, because they do not take a tag pipeline grant.

The free-tracker count is a register. It is decreased by an allocation and
increased by a free one cycle after it, because a tracker frees only in the
cycle after a decide command or a last fill beat that names it. Those two
trackers are watched for one cycle instead of summing every free flag.

Fill
----

Fill beats of a cached tracker are queued as masked array writes behind the
eviction of the same way. When the data engine has issued the last one, the
tracker offers ``FILL``. The ``FILL`` operation takes the head of the wait
list (the allocating request) and serves it in the same pass: a read queues
its array reads behind the fill write, a write queues its array write. The
other entries of the list follow as ``LINE`` operations on the tracker's way
without a tag read, so a waiting write is merged into the line in the data
array before any later reader of the line, and costs no tag access. The
operation that leaves the list empty, with no other ``FILL`` or ``LINE`` of
the tracker between A and D, writes the final entry from the tracker's copy
and clears pending. A line read miss costs three tag accesses (read, pending
write, final write) and a whole-line write miss two. A pair fill whose
allocating read was answered from the decoded beats queues no array read
for it (Section Forwarding).

A fill from an older generation serves its waiters from the array and then
clears the entry, so it never sets valid. A fill with ``m_fill_err`` answers
its reads with an error response and leaves the fetched sectors not valid,
except sectors that a waiting write touched, which are installed dirty and
poisoned.

A raw fill beat whose ``m_fill_poison`` marks a granule of a fetched sector
sets that sector's poison bit in the tracker's copy, and the final entry is
written with it. Every read of the sector, including the waiting requests
served by ``FILL`` and ``LINE``, is then answered with an error response
until a whole-sector write clears the bit. Only the response beats of the
halves that hold a poisoned asked sector carry the error, so the other half
of a line read is served. The tag holds poison per 32-byte
sector, so one poisoned granule fails reads of its whole sector, and a dirty
eviction of the sector sends all four of its granules with ``WPOISON``. A
tracker copies the poison bits of the entry only for sectors that are valid,
so a refetched sector starts clean.

Non-allocating reads
--------------------

Fill beats of a non-allocating read go straight to the response port, and a
failed read answers each chunk not yet sent with an error beat. A beat with a
poisoned granule in its valid sectors is sent as an error beat. When the last
beat has left, the tracker replays its wait list one entry at a time through
the decide rules above, whether or not the set is parked. A waiting
non-allocating read or atomic reuses the tracker and issues its own memory
read, and the replay stops until that read has its response. A waiting
cacheable read (agent-coherent, or system-coherent at agent scope) does the
same unless its line is pending or holds a dirty sector that it asks for.
It then takes the rules for a cached line, because memory does not have
those bytes yet. The table entry
and the tracker are freed when the list is empty.

Park
----

A tracker whose line work ends with a non-empty park list enters PARKING and
offers its head as a ``PARK`` operation, one at a time. The operation that
empties the list clears the set's park state, and the tracker becomes free.

System Barrier, Acquire and Sweep
=================================

A system barrier decided in D enters the barrier queue. When it reaches the
head, the slice flips its deferral epoch and waits until every write deferred
in the old epoch has taken its WBB entry. It then hands the barrier to the
memory interface (``s_bar_*``), which counts every WBB entry, and sends the
acknowledgement on ``m_bar_done``. Barriers complete in order. A WBB entry
retires on its final outcome, so a barrier that counts a write that failed
or timed out ends at that retirement and the memory interface raises
``m_bar_err`` with its done. The acknowledgement carries that error in
``THB_XACK_ERR``, and the write is also reported through its record and the
quarantine.

A system acquire decided in D enters the acquire queue. The head acquire
flips the slice generation when no sweep is running and no system-coherent
tracker of the older generation holds a line, and it is acknowledged in the
cycle of the flip. The flip starts a sweep of one ``SWEEP`` operation per set,
which clears every stale entry that is not pending. A tracker records the
generation at allocation. A request never joins the wait list of an older
tracker: it parks on it and misses after it retires.

Data Path
=========

The D stage queues at most one macro per operation. A macro holds an
optional eviction (array reads of the dirty halves to the victim's WBB entry),
an optional access (array reads to the response port, array writes from the
wait-data RAM, WBB writes from the wait-data RAM) and an optional start of a
tracker's memory read. The engine expands a macro into half-line commands,
reads the wait-data RAM one cycle ahead, checks the row, registers the
checked half in an issue stage (E3), and sends it from there to the data
array and, for a write to memory, to the WBB. Fill beats enter a separate queue and
take priority between macros, but a waiting macro takes the cycle after each
fill write, and a macro with no command retires at once. Raw fills can write
every cycle, and the reads that answer them would otherwise wait. The four
beats of a whole block from ``thb_l2_zfill`` (decoded, or RAW past the
decompressor) go to the data array's side queues without a command, and the
fourth also sends one block write (``THB_DEST_BLOCK`` on a write), so a block
takes one command instead of four. Array read data returns with a destination
tag: a response beat (wait entry, error, error-only) or an eviction beat (WBB
entry, last, valid, dirty and poisoned sectors of the half).

A read macro either fails the whole read or names the poisoned sectors among
those it asks for, and the engine sets the error of each half's beat from
them. A whole read fails after a failed fill, on a write or atomic to a
quarantined line and on a managed block accessed at the wrong memory type.
Such an error-only read still takes an array read to carry its response
beats, but the row it reads holds none of its line, so its check result is
not logged.

The data array can return the reads of two macros out of order when they go
to different banks. The two lines of a managed block sit in different banks,
so the engine marks each managed eviction beat with its line
(``THB_DEST_LINE``, in place of the last flag) and ``thb_l2_zevict`` puts
them back in order. Managed evictions issue back to back.

A write from the wait-data RAM that covers part of some word is a merge in
the data array, whose check results come back on the array's merge report
without an address. The engine reads the line address from the write's
descriptor (``look_entry``) as the write enters its issue stage, and keeps it
in one of 16 merge slots until the report frees it. The write carries the
slot in its dest (``THB_DEST_MERGE`` and ``THB_DEST_SLOT``). A write from the
wait-data RAM waits in the issue stage while the next slot is held, which
needs 16 merges in flight. The descriptor is read before the write's wait
entry is freed, and the slot keeps the line after the entry is reused.


Every engine command enters a two-entry command stage in
``thb_l2_slice_amo``, then passes the hazard check of ``thb_l2_atomic``
before it reaches the array, and waits while an atomic is in flight on the
same way of the same set. The stage adds one cycle to every data-array
command. The atomic unit's own writes take the array port ahead of the
stage, except between the two halves of an eviction pair and while a
command of the stage offered in the previous cycle still waits for the
array.

The response port (``thb_l2_out``) takes one beat a cycle: an array read beat
first, then a forwarded beat of a pair fill, then an atomic result, then a
fill beat of a non-allocating read. It writes the beat
into a hold RAM of two rows per wait entry (``thb_ram_1r1w``, 256 rows of 630
bits with their codes, Section Staging RAM protection) and sends a response
only when all of its beats are held, so the beats
of one response leave back to back. This is needed because the two halves of
a line read are separate data array commands that can return out of order
across banks, fill beats of different memory IDs interleave, and the two parts
of a 256-byte read are served independently. A 256-byte response waits for
both of its parts, which a pair fill answers together from its decoded beats
when it can (Section Forwarding). Complete responses queue in a 128-entry FIFO in the order
in which they were completed and leave at one beat a cycle. The head of the
queue is a register that holds the corrected item, and an item that finds
the head free and the queue empty is written straight into it, so the queue
adds no cycle. A wait entry
counts a beat as done when the beat is read from the hold RAM, so the entry
and its row stay allocated until then. The port adds two cycles to every
response beat.

A sector read returns zero in the other half of its beat. A read
beat is answered with an error only for an uncorrectable word inside the
sectors it asked for (``m_rd_word_double``), because the other sector of the
half may never have been written. For the same reason an eviction beat
poisons only granules of its dirty sectors.
Acknowledgements come from three queues, in this priority: acquires at their
flip, barriers at ``m_bar_done``, writes at their first decide.

Resource Order and Admission
============================

The slice admits a request of cluster ``c`` when all of the conditions below
hold.

* Initialization is done, and the input and landing queues have room.
* At least two wait entries are free.
* Free trackers, free WBB data entries (``m_wbb_room_data``) and free table
  entries each exceed by at least two the number reserved by operations
  between admission and decide.
* The slice holds four beats of response room and one acknowledgement
  credit of cluster ``c``, and no replay of cluster ``c`` is waiting for
  response room.

At admission the request reserves its response exactly (one to four beats,
or one acknowledgement) and one tracker, one WBB entry and one table entry per
line part. A ``PARK`` operation reserves the same trackers, WBB entries and
table entries at arbitration. These reservations are released in the D
stage, so the decide stage never lacks a tracker, a wait entry or WBB room.
WBB entries are freed by memory responses alone.

Response Room
-------------

The slice counts, per cluster, the free slots of the cluster's response
queue at the crossbar (eight beats) that no request holds. A beat leaves the
count when a request takes room for it and returns with the crossbar's
credit once the cluster has taken the beat. Every beat that enters the hold
RAM has its room, so completed responses wait for nothing but the cluster.
Room is held only for a response that the slice is about to read, as the
table below gives.

.. list-table:: Response room of a read or atomic part
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Room
   * - Admission
     - Taken for every part of a read (one beat for 32 and 64 bytes, two
       for each 128-byte line) and one beat for an atomic
   * - D stage, response read or atomic queued, or a non-allocating fetch
       issued
     - Kept until the beats have left
   * - D stage, any other outcome (joins a wait list, parks, allocates a
       tracker, a ``FILL`` answered by forwarded beats)
     - Given back
   * - Grant of a ``FILL``, ``LINE`` or ``PARK`` operation whose list head
       is a read or atomic
     - Taken at the grant. A candidate without room is not granted and
       keeps its line pending, and the arbiter grants another source
   * - Forwarded beat of a pair fill
     - Taken when the first asked beat is taken, else the part declines
       the block (Section Forwarding)

The order of the takes in one cycle is fixed. Admission uses the registered
count, so the crossbar sees no late path. Forwarded beats use what admission
left. Tracker replays use what both left, counting a forwarded beat's claim
whether or not it was taken. A tracker passed over for room is marked with
its cluster until it is granted, and that cluster admits nothing new while a
mark stands, so freed room goes to the waiting replays first. The marks are
registered, so one admission may still take room in the cycle a replay is
first passed over.

A cluster that withholds its credits therefore stalls its own reads, and any
request that waits behind one of its reads in the wait list of the same line,
for as long as it withholds them. Requests of other clusters to other lines
go on (run ``stalled`` of the slice test). Atomics sent to memory and
non-allocating reads keep their room across the memory access, because
their beats come straight from the memory interface.

A line of a 256-byte read holds its room while it waits in the hold RAM for
the other line. Such a line is granted, or takes forwarded beats, only with
room for four beats unless the other line is already held, and an admission
needs four beats. Each line that waits this way therefore leaves room for at
least two beats behind it, so room for the other line, and for every one-
and two-beat part, always frees once the beats in flight leave. Without this
rule, four 256-byte reads of one cluster that all miss could each hold the
room of their first line and wait forever for room for their second.

Resource order
--------------

Resources are taken in the order below, and no wait in it depends on a
resource taken later, so no wait can close a cycle.

#. Crossbar request credit of the slice input queue.
#. Admission: wait entries, response room, and the reservation of a
   tracker, WBB entry and table entry per line part.
#. D stage: tracker, WBB entry, non-allocating table entry. A read or
   atomic that does not read the array now gives its response room back.
#. Memory read, fill beats into the array, ``FILL``.
#. Response room of a replay, taken at its grant once every resource of its
   fill is held.
#. Response beats, which wait only for the cluster to take them.

The wait entries (128), trackers (128) and the non-allocating table (32,
reserved only from admission to decide for cached reads) let a slice keep at
least 96 line reads in flight besides writes. The hold RAM has two rows per
wait entry and the response FIFO one row per wait entry, so neither bounds
the reads in flight.

Reset and Initialization
========================

After reset the slice writes a zero entry, whose code is zero, to every way of
the 512 sets and a zero set word, one set a cycle, and then raises
``init_done`` (512 cycles). Until then ``m_req_admit`` is zero and every ready
is low. Every control register is reset. The RAM contents are not.

Protocol Model Rules
====================

The tag-pipeline protocol model states fifteen rules. The table below gives
where each is met, the three points where the slice is stricter, and the rule
of managed blocks that the slice meets only in part.

.. list-table:: Model rules in the slice
   :header-rows: 1

   * - Rule
     - In the slice
   * - 1. Ordered and acknowledged at the first decide
     - Decide rules, acknowledgement at the first pass
   * - 2. Read miss owns its tracker, full write miss has none
     - Allocating request heads the wait list; no-fill write allocation
   * - 3. Victim choice, park on the pseudo-LRU way's tracker
     - Victim rule of Section 4
   * - 4. Every later request to a parked set parks
     - Set word ``parked``; non-allocating reads and uncached writes park too
   * - 5. Two lists, park list one at a time after the line
     - A blocked head moves its list to the victim's tracker instead of
       waiting for any way of the set
   * - 6. Fill serves its own read and merges waiting writes
     - ``FILL`` serves the head, ``LINE`` writes merge in the data array
       without a tag access
   * - 7. Pending cleared only with an empty list and no replay in flight
     - Replay count per tracker, same-cycle grant included
   * - 8. Decide sees every write made after its read
     - Stall and bypass rules 4 and 5
   * - 9. Resources held from arbitration to decide
     - Admission reservations, ``PARK`` reservation
   * - 10. A miss waits for the WBB entries matched at decide
     - Match at C, youngest entry at D, wait for its response
   * - 11. Non-allocating read keeps its line visible
     - Table, wait list replay, tracker reuse
   * - 12. A managed block is one operation where the operation covers it
     - Partly met. A miss gives up a pair with two dirty lines in one
       decide pass (pair split). A 256-byte request still takes one grant
       per line part and a pair fill a ``FILL`` and a ``LINE``. The
       maintenance walk, and a miss short of WBB or macro room, still give
       up a dirty pair by a respin
   * - 13. Either line pending makes the block join its tracker
     - Met. Both lines are pending on one tracker in a pair fill and in the
       refetch of one line, which is stricter than the model, whose refetch
       marks only the refetched line pending
   * - 14. A ``FILL`` writes only the lines its tracker fetched
     - The decoded beats of the other line of a refetch carry an empty mask,
       and the closing operation writes that line's entry from the state the
       tracker kept
   * - 15. Refetch of one clean line of a dirty pair
     - Met for every line of a pair with no written mark, in a dirty pair
       and in a clean one (Section Refetch of a managed line)

The model also fixes the three rules below, which every later change of the
block operations must keep.

* The window of rule 8 runs from the tag read to the tag write, so with four
  stage registers the bypass covers four writes (stall and bypass rules 4
  and 5). The model runs the rule with its own stage count, and a bypass one
  or two writes short lets two reads of one missing block, two or three
  grants apart, each allocate a pair. Slice run ``grant_spacing`` issues two
  line reads of one block 1, 2 and 3 grants apart.
* A fill that finds no response room for a waiting read stops there. The
  writes behind that read are not merged, and the read and everything after
  it replay in arrival order. The slice meets this today because its
  ``FILL`` merges no write (waiting writes replay as ``LINE`` operations).
  Slice run ``fill_room`` holds the response credits of one cluster across
  a fill.
* A request that may give up a pair holds the WBB room of two dirty lines
  from arbitration to decide, because the pair is given up in one pass. The
  slice reserves one WBB entry per line part at admission and makes the
  split only while three entries beyond the reservations are free
  (``wbb_spare``). Otherwise the operation is respun and decided again, so
  it never runs out of WBB entries in decide but can take a second pass.

Managed Blocks
==============

Surface lookup
--------------

Every operation that looks up its set (``NEW``, ``PARK`` and the replays of a
non-allocating tracker) sends its address to the surface lookup of
``thb_meta`` in the C stage, and the answer reaches the decide stage with the
operation. When the tag pipeline does not use the lookup port, the code queue
(``thb_l2_code``) uses it for the block at its head.

Way pairs
---------

A managed block is held in an aligned way pair, line 0 (``A[7]`` clear) in
way ``2k`` and line 1 in way ``2k+1``. Both entries carry the managed bit, and
both are pending on one tracker while the block is filled or one of its lines
is refetched. A written managed block has all eight sectors dirty, so it is
always written back whole. The line that the client wrote also takes the
written mark, which the other line lacks, so the other line still equals a
decode of the block in memory (Section Refetch of a managed line). A
write-back by maintenance clears the mark with the dirty bits. The bound tag
checker asserts these rules after every decide, and that only a managed entry
carries the mark.

A managed request is decided by the rows below, after the rows for atomics,
barriers and acquires, and in place of the plain miss rows.

.. list-table:: Decide rules for a managed request
   :header-rows: 1

   * - Case
     - Action
   * - System-coherent or uncached read or write
     - Read: error beats. Write: acknowledgement with error. Nothing else
       changes and no WBB entry is taken.
   * - Set parked, line pending
     - As for a plain line
   * - Hit, read replayed for a bad word in a line with no written mark
     - Both entries pending on a new tracker, which refetches that line
       alone (Section Refetch of a managed line)
   * - Hit, other request
     - As for a plain line
   * - Miss, no pair without a pending way
     - Park on the tracker of the pseudo-LRU way, or of its partner when the
       pseudo-LRU way is not pending
   * - Miss, the victim pair holds two dirty lines
     - Both lines are written back in this pass (pair eviction below), then
       the matching row below applies
   * - Miss, first part of a 256-byte write whose eight sectors are all full
     - Install both lines valid and dirty and write the first part; no fill
   * - Miss, other request
     - Install both lines pending on a new tracker, which reads the code and
       then the payload of the block (pair fill below)

The pair is the lowest pair with no present way, else the pair chosen by the
top three tree levels when neither of its ways is pending, else the lowest
pair with no pending way. A plain miss whose victim is a managed line takes
the partner way as well.

The new request queue holds the first part of a 256-byte write until the
beats of both parts have landed, so the decide stage can see a whole-block
write. The second part then hits line 1 as a write hit and writes no entry.

Pair eviction
-------------

The decide stage allocates one WBB entry and orders one eviction a cycle.
When the two ways an allocation gives up both hold dirty lines, the pair is
split. The decide pass writes both tag entries, issues every tracker and list
command of the operation, and sends an eviction-only macro for the even line
with its WBB entry. The odd line's eviction, joined to the operation's own
macro (the no-fill write or the tracker start), is held in
``thb_l2_tag_pair`` and sent in the next cycle with the WBB entry taken in
that cycle. The operations in R and C are moved to the kill replay buffer
without an error event, so the decide stage is empty in that cycle and the
held macro has the macro and WBB ports to itself. The two evictions therefore
leave back to back, line 0 first. The compressor side relies on this,
because it pairs the two lines of a block by their order. The block's code
write and the pair fill's code read are queued in the decide pass, because
the read is tagged with the tracker allocated there.

The admission reservation of the operation is released with the second WBB
entry, one cycle after the decide, so admission never counts that entry as
free. The split takes one WBB entry outside the reservation and a second
data macro, so it is made only while the free WBB entries exceed the
reservations by three (``wbb_spare``) and the data macro queue holds at most
13 macros. Otherwise the operation is respun: the even line is written back
and left valid and clean, and the operation and those behind it in R and C
are replayed through the kill replay buffer, which evicts the odd line alone.
Without ``wbb_spare`` the operation is replayed unchanged. The kill replay
buffer is granted ahead of every other source, so no operation is decided
between the respin and its replay, which sees the same row, pseudo-LRU state
and surface and therefore gives up the same pair.

The tag checker asserts that the next managed eviction after a split or a
respin is line 1 of the same block (``a_respin_completed``), that the even
line of a split leaves in its decide cycle (``a_split_even_now``), and that
the odd line leaves alone in the next cycle with its WBB entry
(``a_split_odd_next``).

The fetch of a block by the maintenance engine, and the maintenance line
operation on a dirty block, still give up a dirty pair by a respin. The
fetch takes the eviction and the respin of an allocation from the same
eviction step of the decide stage.

Both eviction passes of a managed block mark their macro
(``THB_MAC_EV_MANAGED``), and the data engine carries the mark and the line
of the block into the destination tag of the array reads
(``THB_DEST_ZCOMP``, ``THB_DEST_LINE``). Those beats go to
``thb_l2_zevict`` instead of the WBB, into one queue per line. Line 0 of
every block sits in banks 0 and 1 and line 1 in banks 2 and 3, so the beats
of each queue arrive in eviction order, and the compressor side takes two
beats of line 0 and then two of line 1. The final eviction of the block also
pushes the block address into the code queue, and arbitration grants an
operation only while the queue has a slot for it and for every operation
between A and D.

The code queue looks the block up and passes its format, clear value and
compress enable to ``thb_l2_zevict``. With compression enabled, the four
beats go through ``thb_zcomp``, which keeps the lowest-rate lossless code and
sends RAW for a block with a poisoned sector. Payload beat ``b`` is written to
half ``b[0]`` of the WBB entry of line ``b[1]``, with only the payload
sectors enabled, and an entry that receives no payload is closed with an
empty write. With compression disabled, or when the surface is gone, the
beats are written raw. The code then returns to the code queue, which writes
it to ``thb_meta``. The beats of the next block enter the compressor while
the payload of earlier blocks is still being written, so blocks pass at the
compressor's rate. An eight-entry FIFO carries the two WBB entries of each
block from the input side to the output side. A raw block waits until no
compressed block is in flight, so the WBB writes and the codes stay in
eviction order.

The WBB write port is shared in this priority: the data engine, the
compressor, a metadata line.

Code queue
----------

The code queue (``thb_l2_code``) takes at most one entry a decide.
An entry holds the code write of an evicted block and the code read of a pair
fill decided in the same pass, and the write is sent first. An entry passes
two stages. The look stage finds the surface of an evicted block through the
lookup port, which the tag pipeline owns whenever it needs it, passes the
surface to ``thb_l2_zevict`` and moves the entry to the issue queue. It takes
one entry every two cycles. The issue stage sends the code write once the
compressor returns the block's code, then the read. The surfaces of later
blocks are therefore looked up while earlier blocks are still being
compressed, and blocks pass at the compressor's rate. A read with no entry
ahead of it goes to the metadata cache straight from the decide queue.

Both queues hold 8 entries, and ``code_count`` is the sum of their
occupancies, which the decide stage keeps at 8 or less. Because reads and
writes leave in decide order, a fill that follows the eviction of its own
block reads the code the eviction wrote. The read carries the tracker index
as its tag, and the response is stored in the tracker. The slice always
accepts responses (``m_code_ready`` is tied high).

Pair fill
---------

A pair tracker takes its steps in the order below.

#. It matches the WBB against the other line of its block, through the match
   port when the C stage does not use it, and waits for the write responses
   of both lines.
#. It waits for its code. The payload size comes from the code and the
   surface format (``thb_zdecomp_code``). A code that arrives with
   ``m_code_err`` set is unknown, because the read of its metadata line
   failed. The tracker then takes no staging slot, reads no payload and
   queues nothing for the decoder, and the fill fails at once (see the
   failed pair fill below).
#. A code with a payload takes one of the 32 staging slots and reads only the
   payload sectors from the block base. A payload of five or seven sectors
   is read as six or eight, because memory returns an odd count in 32-byte
   beats. The extra sector is written to the slot and not decoded, and its
   poison is ignored. An error response on its beat fails the fill, as it
   does for the payload sector beside it. Fill beats are written into the slot
   by chunk, so beats of different reads may interleave. The last beat queues
   the block for the decoder. A code without a payload (CLEAR, POISON, an
   invalid code) queues the block at once with no memory read.
#. The payload RAM holds one RAM per row and sector, so the feeder reads
   all eight sectors of the oldest queued block in one cycle and frees the
   slot. A block queued while the queue is empty is read in the cycle it is
   queued. A sector written in the cycle it is read comes from the fill beat,
   because the RAM returns old data then.
#. While the RAM output holds no block, every fill write also reads its own
   slot, so the RAM output and the forwarded sector show the slot as it was
   before the current cycle. A coded block whose slot image is current
   enters the decompressor in the cycle it is queued, built from that image
   and the fill beat of the cycle, when the decompressor takes it at once.
   So does a one-row block whose row is written whole in that cycle.
#. Otherwise a coded block enters ``thb_zdecomp`` whole, one cycle after its
   read.
   The decoded beats go to the data array's side queues, with the line of
   the allocating request first, ahead of raw fill beats, and the fourth
   one sends the block write, which completes the fill. The decompressor
   runs with ``WHOLE_VERDICT`` set, so every beat leaves only once the
   verdict of its block is known and carries it.
#. The two beats of the allocating request's line also go to the response
   port (forwarding below), so that request does not wait for the block
   write, the ``FILL`` operation and the array read.
#. A RAW block has no code to check, so it passes the decompressor. Its
   four rows leave from the RAM output on consecutive cycles, the line of
   the allocating request first, each with the poison of its own sectors
   (``m_beat_sectors``), and its first two beats are forwarded in the same
   way. A RAW block waits while a decoded block is leaving,
   and once its first beat is offered it leaves whole, so the beats of two
   blocks never interleave. The tracker poisons those sectors of the line
   alone, so a block stored raw with a poisoned sector is read back with an
   error in that sector only, as the interface datasheet requires.

The ``FILL`` and ``LINE`` operations of the block use the way of the
request's own line, and the operation that closes the tracker writes both
entries. A block that fails a consistency check, or whose code is POISON,
comes out of the decoder poisoned. It is then installed valid and poisoned in
all eight sectors, except the sectors that waiting writes merged into the
block wrote whole, and every read of a poisoned sector is answered with an
error. The tracker of a pair keeps the poison of each line on its own, so a
full-sector write clears only its own line's sector. The decide stage sends
that clear on ``cmd_clean_poison`` for a single line and a pair alike, and
the tracker applies it to the line named by ``cmd_hi``.

The tracker forms the next poison of each line in one update, in which the
poison of a fill or decoded beat is applied first and the clear of a
whole-sector write after it, because the write reaches the data array after
the beats of its line. The two do not fall in one cycle. The fill of a pair is
done only once its fourth decoded beat is in the data array's queue, and the
``FILL`` and ``LINE`` operations that write to the line are granted after
that, so every decoded beat of a tracker is taken at least four cycles
before the first clear is decided. A raw fill beat is likewise taken before
its tracker offers ``FILL``. The tracker checker asserts both
(``a_clean_apart_from_decode`` and ``a_clean_apart_from_fill``).

A pair fill fails when its payload read ends with ``m_fill_err`` or when
its code arrives with ``m_code_err`` set, and the two are handled alike.
Every waiting read completes with an error response. With no waiting write
merged, the fill installs nothing and both tag entries end invalid, so the
next request to the block reads its code and its payload from memory again.
Otherwise it installs both lines valid, dirty and poisoned in all eight
sectors. A code of ``POISON`` with ``m_code_err`` clear is a stored code,
and its block is decoded and installed poisoned as described above.

Forwarding
----------

A pair tracker allocated by a client request keeps that request's wait entry.
When that request is the first part of a 256-byte read, the tracker also keeps
the wait entry of the second part, provided the second part is the next
request to join the wait list and joins before any beat of the other line has
left the decoder. A request that joined in between is ordered ahead of the
second part and may write the block. Each decoded or RAW beat of the request's
line, and of the other line when the second part is kept, is offered to the
response port with the entry it answers, together with its array write, and
leaves only when both can take it. The response port looks up the entry and
takes the beat when the request is a read and asks for the beat's half. A
second part takes beats only when the tracker kept it as the second part, so a
second part that allocated the tracker itself is served from the array. The
port then writes the beat into the hold RAM as it would an array read beat,
with an error when the block failed its checks or, for a RAW block, when an
asked sector of the half is poisoned. The beats of a failed block are zero.
Because the decompressor sends every beat with the verdict, the response of a
block that fails is never sent without its error. Beats that are not taken (a
write or atomic, the other half of a 64-byte read) are dropped, and the array
write still takes them.

A forwarded beat is taken only when the request's cluster has response room
for the whole part at that moment, after the room taken by admissions in the
same cycle. The first asked beat of the part takes the room, and the second
beat of a two-beat part follows it. A part whose first asked beat finds no
room declines every beat of the block, and its ``FILL`` or ``LINE`` operation
reads it from the array with room taken at the grant, so a fill never waits
for response room. A line of a 256-byte read whose other line is not held yet
takes its beats only with room for four.

A taken beat of the request's line sets the tracker's ``served`` flag, and a
taken beat of the other line a second flag. The decide stage sees
``THB_TI_SERVED`` in the tracker information when the operation's entry is the
one its flag names, the first request's for the ``FILL`` operation and the
second part's for that part's ``LINE`` operation. Such an operation queues no
array read and marks the entry's own work done, and the rest of the operation
(final entry, the other waiters) is unchanged. The read-out of a forwarded
beat counts the beat but does not finish the entry, because the operation may
still have to read the entry's list link. The entry is freed once both have
happened, and a second part also waits for the read-out of both of its beats.
Every other waiter of the block, and a second part that was not kept or found
no response room, is served from the array behind the block write.

The response of a forwarded 64-byte read leaves three cycles after the
decompressor's first beat: the hold RAM write, the read of the response queue
and hold RAM, and the output register. A 256-byte read whose two parts are
both forwarded leaves three cycles after the fourth beat. The cycles between
the last payload beat and the first response beat of a coded block are listed
below, for a block that enters the decompressor in the cycle of its last
payload beat with the response queue empty.

.. list-table:: Cycles from the last payload beat to the response
   :header-rows: 1
   :widths: 18 82

   * - Cycle
     - Step
   * - t
     - Last payload beat written to the staging slot, and the block enters
       the decompressor (``direct``)
   * - t + 1 to t + 7
     - Decode, lane operands, lane sums, beat FIFO, verdict FIFO
   * - t + 8
     - First beat and verdict leave the decompressor, hold RAM write, item
       queued
   * - t + 9
     - Response queue head, hold RAM read
   * - t + 10
     - Response register
   * - t + 11
     - Response beat on ``m_rsp_*``

Metadata cache connections
--------------------------

The connections of ``thb_meta`` to the rest of the slice are listed below.

.. list-table:: Metadata cache connections
   :header-rows: 1

   * - Port group
     - Connection
   * - Memory reads
     - Taken ahead of tracker reads at the memory interface, with
       ``s_rd_meta`` set and two sectors
   * - Fills
     - Routed by ``m_fill_meta``
   * - Write-backs
     - Allocated in a cycle without a decide-stage allocation, with
       ``s_wbb_alloc_meta`` set, and written as one half when neither the
       data engine nor the compressor writes the WBB. A write response on entries 124 to 127 is
       passed back with the line address kept at allocation.
   * - Maintenance
     - Driven by the maintenance engine, which sends FLUSH or INVALIDATE
       after its set walk
   * - Code operations
     - The code queue first, then the engine's CLEAR_LINE operations

Errors
======

Error actions
-------------

The slice takes the actions below for the errors it detects or receives.
Each error also enters the event queue as one record.

.. list-table:: Error actions of the slice
   :header-rows: 1

   * - Error
     - Action
     - Record
   * - Tag single-bit
     - Request killed, entry corrected, request replayed
     - corrected, set address
   * - Tag double-bit
     - Way or set word dropped, set entry in the quarantine table, every
       later miss to the set refused
     - uncorrected, set address
   * - Data single-bit on a read beat
     - Word corrected on the beat and written back
     - corrected, line of the response
   * - Data double-bit on a read beat, asked sectors clean
     - Read replayed, and its decide fills the clean asked sectors from
       memory into the same way (Section Refetch of a clean sector)
     - corrected, line of the response
   * - Data double-bit on a read beat, managed line with no written mark
     - Read replayed, and its decide refetches the line alone from a fresh
       decode of its block (Section Refetch of a managed line)
     - corrected, line of the response
   * - Data double-bit on a read beat, an asked sector dirty, or a managed
       line with the written mark
     - Beat answered with an error when the word is in an asked sector,
       eviction sends the word with ``WPOISON``
     - uncorrected, line of the response
   * - Data error on an error-only read beat
     - Beat answered with an error, as it would be without the data error
     - none
   * - Data single-bit on an eviction beat, in a valid sector
     - Word corrected, and written back when its sector is dirty
     - corrected, line of the WBB entry
   * - Data double-bit on an eviction beat, in a dirty sector without
       poison
     - Word sent with ``WPOISON``
     - uncorrected, line of the WBB entry
   * - Data double-bit on an eviction beat, in a clean sector without
       poison
     - Word not written back, so a later read of the line refetches it
     - corrected, line of the WBB entry
   * - Data double-bit on an eviction beat, in a sector already poisoned
     - Word sent with ``WPOISON`` when its sector is dirty, as before
     - none
   * - Data single-bit found by a merge, in a sector the write touches
     - Word corrected and written back by the merge
     - corrected, half of the write
   * - Data double-bit found by a merge, in a sector the write touches
     - Word kept uncorrectable (a merged word with syndrome ``0x03``), so a
       later read of the sector is answered with an error
     - uncorrected, half of the write
   * - Data error found by a merge in a word the write covers whole
     - Word replaced by the write
     - none
   * - Data error outside the sectors of a beat that are known to be
       written (below)
     - None, the word reaches no client and no write-back
     - none
   * - ``RPOISON`` on a raw fill
     - Poison bit of the sector set in the entry, non-allocating beat answered
       with an error
     - uncorrected, 64-byte beat (memory interface)
   * - Consistency check of a compressed block fails (reserved code, padding,
       record or span check) with an unpoisoned payload
     - Block installs nothing, every waiting read answered with an error
     - uncorrected, block address, source 10
   * - Failed or timed-out data write
     - Line or block entry in the quarantine table
     - from the memory interface
   * - Memory read matching the quarantine
     - Read fails without reaching memory
     - uncorrected, read address
   * - Write or atomic matching a line or block entry
     - Fails with an error and changes nothing
     - none
   * - Read, write or atomic missing in a set of a set entry, or in a slice
       quarantined whole
     - Fails with an error at decide and changes nothing
     - none

Refetch of a clean sector
-------------------------

A read marks its data-array reads clean (``THB_MAC_CLEAN``, then
``THB_DEST_CLEAN``) when none of its asked sectors is dirty and the line is
not managed, or when the line is managed and carries no written mark. This
holds for a hit and for a read replayed from the list of a line fill, whose
asked sectors may include valid ones that the fill did not fetch. When such a beat has an uncorrectable word in an asked sector,
``thb_l2_out`` drops it instead of answering. A two-beat part drops its
other half as well: a half already held is forgotten, and a half still in
the data array is skipped when it arrives. The wait entry and its
descriptor enter the refetch queue, and the entry is marked. The queue has
one RAM row for each wait entry. An entry is queued again only after its
replay, so the queue never fills, and a beat is never refused for want of
room. ``thb_l2_adm`` offers the queue head to the tag pipeline ahead of new
requests, between request pairs only, when a parked replay could be taken
(``park_ok``), and reserves a tracker and a WBB entry for it. The read then
re-enters as a new operation with its own wait entry.

At decide a marked read sees its clean asked sectors as invalid, so it is a
sector miss into the same way. The fill writes those sectors with fresh
check bits, and the read is answered from them. The mark is cleared when a
beat of the entry is accepted. Every beat of a dirty or managed asked
sector is answered with an error as before. The data event of a dropped
beat is logged as corrected.

The replayed read is decided after requests that arrived while its beat
was in flight. A later write can make an asked sector dirty in that time,
and the array then holds bytes newer than the read may return. Such a
replay (an asked sector dirty, although the first decide saw none) is
decided as a non-allocating read of memory, which still holds the values
of the clean sectors as they were at the first decide. Its tracker is not
entered in the table of non-allocating reads, so later requests to the
line are served from the cache and never wait for it. The bad word stays
in its clean sector until the line is replaced or the next refetch fills
it.

Refetch of a managed line
-------------------------

Memory holds a managed block compressed, so a line of a pair is refetched
from a fresh decode of the whole block and never by a sector read. At decide
a marked read of a managed line with no written mark sees its asked sectors
as invalid, and the sector miss row then allocates a pair tracker for the
line of the read instead of a sector fill. The pair stays resident. Both
entries are written pending on the new tracker, so every request to either
line joins it (protocol model rule 13), neither way can be a victim, and a
maintenance operation finds the block busy. The tracker keeps the state of
the other line as it was: its poison bits, its written mark, the dirty bits
of the pair and the raw mark of the block.

The tracker takes the steps of a pair fill (WBB match of both lines, code,
payload, decode). The decoded beats of the refetched line are written to
the data array with a full mask, one command each, because a block write
would take all four halves. Those of the other line carry an empty mask, and
the fourth beat still reports the fill. Only the beats of the refetched line
are forwarded to the response port, to the refetched read, and only they set
poison in the tracker. The closing operation writes both entries as shown
below.

.. list-table:: Final entries after the refetch of one line
   :header-rows: 1

   * - Fill
     - Refetched line
     - Other line
   * - Good
     - Valid, poison of the decode, dirty when the pair was dirty or a
       waiting write merged, written when a waiting write touched it
     - As before the refetch, with the waiting writes merged and their full
       sectors cleared of poison
   * - Failed, pair dirty or a write merged
     - Valid, dirty, poisoned in all four sectors
     - As before the refetch, with the waiting writes merged
   * - Failed, pair clean and no write merged
     - Invalid
     - Invalid

A read of the other line served by a ``LINE`` operation is also marked clean
when that line has no written mark, so a second bad word in a clean block is
refetched in turn once the first refetch closes. A read that finds the line
written by the time it is replayed (a write decided while the dropped beat
was in flight) is decided as a hit without the clean mark. Its beat is then
answered with an error when the bad word is still in the line, and with the
younger bytes when the write replaced the word, because a non-allocating
read cannot decode a block.

Event queue
-----------

``thb_l2_evq`` merges the error events of the slice into the single event
port towards the RAS unit. It has one input for each source listed below, and
every source may report in every cycle.

.. list-table:: Event sources of the slice
   :header-rows: 1

   * - Port
     - Source
   * - ``s_tag_evt_*``
     - Tag pipeline, single-bit and double-bit tag errors
   * - ``s_data_evt_*``
     - Data array read beats with a corrected or uncorrected word
   * - ``s_meta_evt_*``
     - Metadata cache tag and data errors
   * - ``s_mif_evt_*``
     - Memory interface: AXI read and write errors, timeouts, WBB errors
   * - ``s_scrub_evt_*``
     - Scrubber: one record per reported line, with the line address
   * - ``s_quar_evt_*``
     - Quarantine table overflow
   * - ``s_qhit_evt_*``
     - Memory reads failed by the quarantine
   * - ``s_decomp_evt_*``
     - Decompressor: one record per block that fails its consistency check
   * - ``s_transit_evt_*``
     - Staging RAMs, one input each: the WBB line table, the eviction beat
       queues, the fill payload staging, the copy of the line table, the
       response hold RAM and the response queue

Each source writes its records into a FIFO of eight entries
(``thb_fifo``). A round-robin arbiter sends the head of one FIFO a cycle
from a register, so a record leaves the slice two cycles after its event
when no other source is waiting, and every record keeps its own address and
syndrome. Fourteen sources reporting in one cycle leave over the next
fourteen cycles.

An event whose FIFO is full goes to an overflow lane of its source and
severity instead. A lane holds one record and a count of 8 bits, and it
takes part in the same arbitration. An event that reaches a busy lane raises
the count and repeats the lane's record, so the RAS counters still see every
event, and only the address and syndrome of the later event are lost. The
lane count saturates after 255 pending events, which the bound checker flags
as an overrun.

Record addresses
----------------

The data array reports no address with its check results, so
``thb_l2_slice_err`` registers every data event for one cycle and adds the
address there. A response beat takes the line and half of its wait entry.
An eviction beat carries its WBB entry, and a table of 128 line addresses
(``thb_ram_1r1w``), written when the decide stage or the metadata cache
allocates the entry, gives its line. A managed eviction beat takes the block
from the table and the line from ``THB_DEST_LINE``. Atomic beats carry no
line and are logged at address zero. A merge report takes the line that the
data engine kept in the merge's slot and the half of the report. The merge of
an atomic result carries no slot and is logged at address zero.

An eviction writes only its dirty sectors, with the poison bits of the tag
entry (``THB_DEST_POIS``) and the uncorrectable words of the beat. A double-bit
word in a poisoned sector was logged when its poison was set, so it adds no
record.

The data array checks every word of a half, and a sector that was never
written fails its check with whatever the RAM held. Only words of sectors
known to be written are logged: the valid sectors of an eviction beat
(``THB_DEST_VALID``), the asked sectors of a response beat, the sector of
an atomic's word, and the words of the sectors that a merge touches less the
words it covers whole. A write that covers an invalid sector in part fetches
it first, so a sector that a merge touches in part is valid. A word covered
whole may belong to a sector never written, and the write replaces it. The valid sectors of an eviction come from the victim's tag
entry through the eviction fields of the data macro (``THB_MAC_EV_VALID``),
and every dirty sector is among them. A word of a clean sector is never
written back, so its uncorrectable word is logged as corrected. An eviction
beat with such words gives one record, which is uncorrected when a dirty
unpoisoned sector holds an uncorrectable word. An eviction reads only the
halves that hold a dirty sector, so a half with clean sectors only is not
checked on its way out. The scrubber checks the valid sectors of every
resident line.

The decompressor keeps a second verdict bit per block, set when the payload
arrived poisoned or the code is ``POISON``. A block that fails its checks
without either leaves a record of source 10 (``THB_EVT_DECOMP``) with the
block address, taken from the line register of the block's tracker when the
last beat leaves the decompressor. A poisoned payload fails the same checks,
but it was logged as ``RPOISON`` by the memory interface and adds no record.
A ``POISON`` code was logged by the metadata cache or the memory interface
when it was set, so it adds none either. At most one block leaves the
decompressor every four cycles.

Staging RAM protection
----------------------

Five staging RAMs of the slice carry their check bits in the same rows as
their contents, encoded and checked with the common SECDED and parity
blocks. Each check is made where the row is read,
and its record goes through the event queue with the RAM identifier of the
interface datasheet in the syndrome field. The actions are listed below.

.. list-table:: Staging RAM checks
   :header-rows: 1

   * - RAM
     - Code
     - One bit
     - Uncorrectable
   * - WBB line table and its copy (128 lines, identifier 0x26)
     - SECDED, 7 bits per 33-bit line
     - corrected in the record that names the line, source 14 corrected
     - fatal, source 15 with the row in address bits 15:0; the data record
       that needed the line is logged at address zero
   * - Eviction beat queues (2 x 32 beats, identifier 0x25)
     - SECDED per 64 data bits, and 6 bits over the WBB entry and the
       eight poison bits
     - corrected, source 14 corrected at the line of the beat's entry
     - a data word is poisoned, so the block is written raw with that
       sector poisoned (source 14 uncorrected); a lost entry or poison field
       poisons the whole beat (source 15 with the queue and position)
   * - Fill payload staging (8 x 32 sectors, identifier 0x24)
     - parity per 64 bits, the sector's poison bit in the last word
     - the whole block is poisoned, one record of source 14 uncorrected at
       the block address
     - two flips in one word are not detected
   * - Response hold RAM (256 beats, identifier 0x22)
     - SECDED per 64 data bits, and 7 bits over the 47-bit control field
     - corrected, source 14 corrected at the beat's line
     - a data word poisons the beat, which is sent with its error bit set
       (source 14 uncorrected at the line); a lost control field drops the
       beat (source 15 with the row in address bits 7:0)
   * - Response queue (128 items, identifier 0x23)
     - SECDED, 6 bits over the 16-bit item
     - corrected, source 14 corrected with the queue row in address bits
       6:0
     - the item is dropped, and its wait entries are never read out or
       freed (source 15 with the queue row)
   * - Wait-data RAM (256 halves, identifier 0x20)
     - SECDED per 64 data bits, and 8 bits over the 72-bit mask and poison
     - corrected, source 14 corrected at the half of the write's line
     - a data word is written poisoned into the data array and the WBB
       (source 14 uncorrected at the half); a lost mask or poison writes
       the whole half poisoned (source 15 at the half)

The line table and the beat queues hold fields that name a write, so they
use SECDED. The eviction beats are dirty data and cannot be fetched again.
The staged payload can be read again from memory, so parity is enough, and
only the sectors of the block's payload are checked, because the other rows
of a slot hold older payloads. The parity result travels with the block
through the decompressor's tag, and the record is raised when the block's
last beat leaves, as for a consistency failure. The line table is read by
every eviction beat, so each read of a failing row logs it again. A
corrected row is not written back; the next allocation of its entry
rewrites it.

An eviction beat is checked as it leaves its queue, long after the line
table was read for it, so a second copy of the table, written with the
first, gives the line of its record.

A hold RAM row is checked when the beat is read out, between the RAM and the
response register, and gives at most one record per beat. The row holds the
fields below, from bit 0. The line is kept only for the record, because the
wait entry is not read again when the beat leaves.

.. list-table:: Response hold RAM row
   :header-rows: 1

   * - Bits
     - Field
   * - 511:0
     - Beat data, eight 64-bit words
   * - 575:512
     - Check bits of the data words, 8 per word, word 0 lowest
   * - 576
     - Error bit of the beat
   * - 578:577
     - Chunk (``THB_XRSP_BEAT``)
   * - 579
     - Unit
   * - 586:580
     - Index
   * - 589:587
     - Cluster
   * - 622:590
     - Line address, bits 39:7
   * - 629:623
     - Check bits of the control field (bits 622:576)

The row of a hold RAM record is the wait entry in bits 7:1 and the half in
bit 0. A beat whose control field was lost cannot be routed, so it is not sent,
and its response credit is not returned until the slice is reset. When it
was the last beat of a response, the cluster's packet stays open in the
crossbar. The wait entry is still counted, because the response queue item
names it. The response queue is checked when an item moves from a queue row
into the head register, and an item written straight into the head is not
checked. The row of a queue record is the count of items written to queue
rows since reset, modulo 128. A queue row holds the item kind in bits 15:14, the first wait
entry in bits 13:7, the second in bits 6:0 and the check bits in bits
21:16.

A wait-data RAM row holds the fields below. The data engine checks a row
as it reads it for a write, and the record names the write's line from the
descriptor it reads at the same time. The array command carries the words
to poison (``s_cmd_poison``, in ``THB_DEST_WPOIS`` of the write's dest), and
the data array writes them with two check bits inverted, so every later
read of the word finds it uncorrectable, and an eviction sends it with
``WPOISON``.

.. list-table:: Wait-data RAM row
   :header-rows: 1

   * - Bits
     - Field
   * - 511:0
     - Write data, eight 64-bit words
   * - 575:512
     - Byte mask
   * - 583:576
     - Poison of the eight words
   * - 647:584
     - Check bits of the data words, 8 per word, word 0 lowest
   * - 655:648
     - Check bits of the mask and poison

Quarantine table
----------------

``thb_l2_quar`` holds 16 entries in the layout read by the RAS unit (address
bits 39:7 in bits 34:2, whole block in bit 1, set in bit 0). Entries are
written from two ports in one cycle, the line port and the set port, with the
causes below.

.. list-table:: Quarantine entries
   :header-rows: 1

   * - Cause
     - Entry
     - Matches
   * - ``m_wdone_err`` of a data write (failed after its retries, or timed
       out)
     - Line, or whole block when the WBB entry was written by the compressor
       path
     - ``A[39:7]``, or ``A[39:8]`` for a whole block
   * - Lost line: the line of an AXI5 atomic that timed out
       (``m_amo_lost``), or a metadata line whose codes could not be stored
       (``m_lost_valid`` of ``thb_meta``)
     - Line
     - ``A[39:7]``
   * - Double-bit tag error (uncorrected tag event)
     - Set, with the address of the event
     - ``A[18:10]``

The line port takes the lowest free entry and the set port the highest. An
entry equal to one held, or a line inside a held block, is not written
again. A lost line is taken into a one-entry register and written through
the line port in the first cycle without a failed write. Both lookups
compare the register as well, so the line is quarantined from the cycle
after it is taken. The register takes a metadata line ahead of an atomic's
line. The metadata cache holds ``m_lost_valid`` and its line until
``m_lost_ready``, which is the register's ready, and an atomic's result
waits while its line is not taken. When a port finds no free entry the
whole slice is quarantined and one quarantine event is raised. ``QUAR_CLEAR`` clears the named entries, or
every entry and the whole state, at the edge where it arrives. A clear and a
new entry in the same cycle leave the new entry, and an entry cleared in
that cycle counts as free, so a full table with a clear does not overflow.

Every memory read of the slice passes ``thb_l2_qgate`` on its way to the
memory interface. The gate first registers the read in a two-entry queue,
because the tracker offer and the table compare do not fit in one cycle, so
a memory read leaves one cycle later than the offer. A read at the head
whose address matches an entry, or any read while the slice is quarantined
whole, is then taken without reaching the memory interface, and its tag
waits in a second two-entry queue. The gate then sends the
failed-request beat of the memory interface for it (``m_fill_err`` and
``m_fill_last``, both halves invalid) ahead of the next memory beat, and
raises one quarantine event with the read address. Trackers and the metadata
cache handle this beat as any failed read, so every waiting request completes
with an error. The ready towards the trackers comes from the count of the
first queue alone.

Writes and atomics are checked in the tag pipeline. The address of every
operation in the stage before D is compared with the line and block entries
of the table (``look_req_addr``), and the result is registered into D. A
write or atomic that matches, or any write or atomic while the slice is
quarantined whole, is decided like a refused managed access: a write is
acknowledged with an error, an atomic gets an error response, and neither
changes the array, the tag or memory. A set entry stops the misses of its
set only (Section SECDED check and replay), so writes that hit a line still
cached in the set are performed. An entry written in the cycle of the compare
is seen only by later operations.

Later Work
==========

The ports and hooks below are in place and carry no logic yet.

* Decompress in place walks its range and writes back the dirty blocks of
  it, but the block operation is answered done without a fetch and the raw
  action bit is ignored, so blocks stay compressed.

Budgets and Measured Figures
============================

Every stage is one level of RAM access or one decision on registered inputs.
The decide stage holds the longest path: a 2-to-1 entry mux, 16 tag compares,
a 16-way priority choice and the new-row mux. The pipeline adds four cycles
from arbitration to the data macro. No synthesis has been run.

The figures below were measured with the slice testbench
(``make test TESTS=l2_slice``), built with the command of the repository
conventions and run with ``+verilator+rand+reset+2 +verilator+seed+N``.

.. list-table:: Measured figures
   :header-rows: 1

   * - Figure
     - Result
     - Limit
   * - Hit bandwidth, 8 clusters streaming 64-byte reads to resident lines
     - 64.0 bytes a cycle (1,600 beats)
     - 64 bytes a cycle
   * - Hit bandwidth, 8 clusters streaming 128-byte reads to resident lines
     - 64.0 bytes a cycle (1,600 beats)
     - 64 bytes a cycle
   * - Tag accesses, line read miss
     - 3
     - 3
   * - Tag accesses, whole-line write miss
     - 2
     - 3
   * - Tag accesses, whole-block write to a missing managed block
     - 3
     - 3
   * - Tag accesses, block read miss of a managed block
     - 4
     - 3
   * - First response beat of a 64-byte read miss, compressed block (P1_8X8,
       D16) against a plain line, 60-cycle memory latency
     - 89 against 91 cycles, 2 ahead, seed 1
     - 12 behind
   * - First response beat of a 64-byte read miss, every code of every
       format against a plain line, 60-cycle memory latency (run ``depth``),
       seed 1
     - Against 91 cycles: RAW 6 ahead, one-beat codes 2 ahead, PX_4X4 1 or
       2 ahead, OFS12 1 ahead (D16 1 behind), OFS16 even. Worst 1 behind,
       seeds 1 to 3
     - 12 behind
   * - First response beat of a depth back end's 256-byte read miss, every
       code of every format against a plain block of the same set,
       100-cycle memory latency, counted from acceptance (run
       ``block_read``), seed 1
     - Against 133 or 134 cycles: RAW 6 or 7 ahead, CLEAR 109 or 110 ahead
       (no payload read), plane codes and PX_4X4 2 or 3 ahead, OFS12 and
       OFS16 0 or 1 ahead. Worst even
     - 12 behind
   * - Decoder rate with every depth read missing, seed 1
     - 4.00 cycles a block in the default run, 4.38 in run ``depth``
     - 4 cycles a block
   * - Compressor rate on the write-backs of a flush all of 64 dirty blocks
       (run ``depth``), seed 1
     - 13.37 cycles a block
     - 4 cycles a block
   * - Line reads open between acceptance and last response beat, every
       read missing at 192 cycles of read latency (run ``in_flight``)
     - 127.0 on average (116.0 at the AXI port), seeds 1 to 3
     - at least 96
   * - Read bandwidth of the same window
     - 32.0 bytes a cycle, seeds 1 to 3
     - 64 bytes a cycle
   * - Line read rate of clusters 1 to 7, three hits to one miss, while
       cluster 0 withholds its credits, against the same traffic alone (run
       ``stalled``)
     - 47.4 against 47.3, 47.4 against 47.4, 47.4 against 47.5 bytes a
       cycle, seeds 1 to 3
     - at least 90% of the rate alone
   * - Cycles from the end of reset to ``init_done``
     - 513
     - 1,024

Verification
============

The slice testbench (``dv/unit/l2_slice``) drives the request, write-data,
response and acknowledgement ports as the crossbar does, returns credits after
random delays, and uses the shared AXI memory model with random back-pressure
and latency. Its reference model keeps a byte image of memory updated in
acceptance order. Every read beat is compared with the image taken when the
read was accepted, except bytes the host wrote behind the slice afterwards,
which may also hold the newer value. The beats of a response to a cluster
must not be interleaved with any other response to that cluster, from the
first beat to the one with ``THB_XRSP_LAST``. An atomic takes its old value
from the image at acceptance and updates it with the opcode table of the
atomic reference package, and its response must carry that old value. Every
barrier acknowledgement checks that memory holds every write to memory
accepted before the barrier, or a later one, and atomics sent to memory count
as writes. The run ends with a read-back of every line it touched and a barrier
from every cluster.

The directed cases are listed below. Each runs in every seed, before 3,000
random requests over four sets, all memory types, all sizes, full, partial and
empty masks, barriers, acquires and atomics (2%, every opcode including
reserved ones, both sizes, compare values that match half of the time). Odd
seeds reset the slice in the middle of the random traffic and queue a request
at once, and every run starts from random RAM and register contents. The run
fails when no atomic was performed in the L2, none in memory, or none
failed.

.. list-table:: Directed cases
   :header-rows: 1

   * - Case
     - Covers
   * - Hits and misses
     - Line and chunk reads, sector read, write hit
   * - Tag accesses per line
     - Review finding 11: accesses of a line read miss and a write miss
   * - Sector fills and write-allocate
     - Full-sector write without fill, partial write to an invalid sector
   * - Merges on a pending line
     - Reads and writes of every size waiting on one fill
   * - Memory types
     - System-coherent hit and miss writes, system-scope and uncached reads,
       uncached writes, a 256-byte uncached pair, an atomic, a barrier
   * - Atomics in the L2
     - Every opcode 0 to 11 at both sizes on a hit, a miss that fills first,
       24 ADDs from eight clusters to one word, younger stores and loads of
       the line behind an atomic on a hit and on a pending miss, an atomic
       on a line installed poisoned by a failed fill (error, nothing changes)
   * - AXI5 atomics
     - System scope on a cached system-coherent line (copy dropped), agent
       scope on a system-coherent line, uncached atomics with younger stores,
       loads and atomics held behind a held write response, a dirty
       agent-coherent copy written back before an uncached atomic, with
       memory compared against the model after each
   * - System release racing an agent atomic
     - A barrier accepted behind an agent-scope atomic on a system-coherent
       line whose write-through is held in the WBB; the barrier check needs
       the atomic's value in memory. The same race on an agent-coherent line.
   * - Dirty evictions
     - 20 lines in one set, written and read back
   * - Seventeen misses to one set
     - Review finding 8, with every fill held
   * - Dirty eviction under a full WBB
     - Review finding 1: write addresses held, the victim read again at once
   * - Two system acquires
     - Review finding 3: a system-coherent fill held over two acquires, host
       write behind the slice
   * - ``l2tag_*`` cases
     - Each counterexample of the protocol model, on a 16-way set
   * - Single-bit tag error
     - Kill, correction, replay and one corrected event
   * - Failed write-back quarantines its line
     - A dirty line evicted with every write attempt failing: one uncorrected
       write event, one line entry, two reads of the line failing without a
       memory read, two quarantine events, a whole-line write, a partial
       write and an atomic to the line failing with nothing changed, the
       entry cleared through the clear port
   * - Timed-out write-back quarantines its line
     - A dirty line evicted while its write response is held past the
       timeout: one timeout event, one line entry, a read of the line
       failing without a memory read, and the late write read back after
       the clear
   * - Staging RAM errors (run ``staging``)
     - By backdoor (``thb_l2_staging_backdoor.svh``): one and two bits in the
       WBB line table row of a dirty line's write-back, which also carries a
       double-bit data word; one and two bits in the first data word of a
       compressed block's first eviction beat; one bit in sector 0 of a
       staged raw fill. The records, the stored code, payload and poison,
       and the reads that follow are checked, and every command completes
   * - Response hold RAM and queue errors (run ``rsp_ecc``)
     - By backdoor: one bit and two bits in a data word, and one bit and two
       bits in the control field, of the held beat of a 64-byte read; one
       bit and two bits in an item that waits in a queue row behind other
       items during reads of every size from every cluster. One bit must
       leave the response as the model gives it and one corrected record.
       Two data bits must answer the read with an error and leave one
       uncorrected record at the line. Two control bits must leave exactly
       one fatal record with the row and no other, only the damaged read
       unanswered 2,000 cycles later, and the slice is then reset.
   * - Wait-data RAM errors (run ``wait_ecc``)
     - By backdoor, in the landed row of a write of bytes 0 to 3 and 32 to
       35 that waits for its line's fill: one bit and two bits in data word
       0, and one bit and two bits in the byte mask. One bit must leave
       exactly one corrected record of source 14 at the half, and the read
       of the half after the fill must return the written bytes with no
       record. Two data bits must leave one uncorrected record of source 14,
       and the read must fail with one uncorrected data record. Two mask
       bits must leave one fatal record at the half, and the read must fail
       with one uncorrected data record.
   * - Write-back held past the timeout (run ``wb_timeout``)
     - A dirty line flushed while its write response is held 4,000 cycles
       with ``cfg_timeout`` 4. A system barrier and a read of the line are
       issued behind the write. The flush must end with an error, the
       barrier and the read (with an error response) must complete within
       2,000 cycles, and the memory interface must end the barrier with
       ``m_bar_err``. The entry must retire within ``4 * 64 + 128`` cycles
       of its allocation (with 100 cycles for the array read) and the
       barrier be acknowledged within 100 cycles of the retirement. Seeds 1
       to 3 retire it 253 to 256 cycles after allocation and acknowledge the
       barrier 4 cycles later. The flush ends about 1,700 cycles after its
       start, the time of its walk over the 512 sets. A second read must fail without a memory read, and
       after the late response the memory interface must be idle with every
       WBB entry free
   * - Double-bit tag error
     - Two bits flipped in a dirty way: one uncorrected tag event, one set
       entry, the dirty line and a line not in the cache failing without a
       memory read, another line of the set still hit, then cleared
   * - Double-bit tag error in a pending entry
     - Two bits flipped in the entry of a miss whose read data is held: one
       uncorrected tag event, one set entry, a whole-line write and a read
       of other lines of the set failing without taking a way, and the held
       fill closing its own way
   * - Double-bit error in the set word
     - One uncorrected tag event and one set entry, the cached lines of the
       set still read and written, a whole-line write and a read of a
       missing line failing, no further event
   * - Double-bit data error in a dirty line
     - Two bits flipped in one word: two reads of its chunk fail with two
       uncorrected events while the other half is served, the eviction
       writes the word with ``WPOISON``, a read of the refetched line fails
       on ``RPOISON``, and a whole-line write clears it
   * - Poisoned fills
     - One poisoned granule in a plain line and one in an uncached line: the
       miss and a hit of the poisoned chunk fail, the other chunk of each
       line is served, two poison events are logged, and a whole-line write
       clears the cached poison
   * - Hit bandwidth
     - Eight clusters streaming 64-byte reads, then 128-byte reads, of
       resident lines
   * - Whole-block writes to managed pairs
     - Pair allocation without a memory read, tag accesses of a whole-block
       write and of a block read miss, a partial write that fills first,
       system-coherent and uncached reads and writes refused
   * - Nine managed fills to one set
     - Review finding 8 with pairs: eight pairs pending with every read held,
       the ninth fill parks
   * - Managed pair evictions
     - 22 blocks of three surfaces (D32F, D16, D24) and plain lines in one
       set, respins, an eviction while the code line of its block is held in
       memory, every block read again, and the code of every whole-block
       write checked in memory after a metadata flush against the reference
       codec (clear, constant and random blocks), with the payload sectors
   * - Compressed fills
     - 72 blocks of the three formats stored in memory in the form and with
       the code the reference codec gives (CLEAR, planes, offsets, raw), read
       at every size with waiting writes, then read again
   * - Compressed against raw fill latency
     - First response beat of a 64-byte read miss to a compressed block and
       to a plain line, with a fixed memory latency and the code line cached
   * - Decoder rate
     - 62 compressed blocks read with every read missing, decoded blocks a
       cycle measured at the decoder output, in the default and ``depth``
       runs
   * - Compressor rate (run ``depth``)
     - 64 dirty blocks of a D24 surface written whole, then a flush all.
       Blocks a cycle are counted at the code output of the compressor side,
       and the code, payload and decode of every block in memory must match
       the reference codec
   * - Metadata read failing
     - The code line read fails while six fills wait on its codes; every
       read completes with an error
   * - Requests after a failed metadata read
     - A read of a block fails on its metadata line, and later reads of other
       blocks of the line return their data. In a second line an eviction
       made by flush all waits on a metadata read that fails. The read
       waiting with it fails, and memory then holds the stored codes and
       payloads with the evicted block's new code
   * - Block fill after a failed metadata read (run ``meta_fill_lost``,
       alone)
     - A D24 block is stored by the reference codec with the L2 and the
       metadata cache empty. The read of its metadata line fails once, by
       ``SLVERR`` on the read and both retries, and in a second pass by a
       response held past a timeout of three ticks. The block's read fails
       with exactly one uncorrected record. 2,000 cycles later a 256-byte
       and a 64-byte read of the block must return its data. A 32-byte
       write, flush all and invalidate all follow, two reads must return the
       block with the new sector, and memory must hold the code and payload
       that the reference codec makes of the model's bytes. No record may
       follow the failed read. In a third block a 64-byte partial write
       joins the fill while the metadata read is held, and the read of the
       block then fails, as after a failed payload read with a waiting write
   * - Metadata line whose reads keep failing (run ``meta_line_lost``,
       alone)
     - Every read of one metadata line gets ``SLVERR`` (odd seeds) or
       ``DECERR`` (even seeds), with a timeout of four ticks. Two blocks of
       the line are written whole, then flush all. The flush must end with
       ``m_maint_err`` within 20,000 cycles, the line must be read at most
       six times (two reads with two retries each), the line must have an
       entry in the quarantine table, later reads of both blocks must fail,
       and memory must still hold the line's old codes
   * - Failed managed fill with a waiting write
     - The block read fails while a partial write waits; the write is
       acknowledged, the read fails, and after memory recovers a read of the
       block still fails because the block was installed poisoned
   * - Flush range
     - Eight lines inside and eight outside a 1 MB range; memory holds every
       byte of the range, nothing outside it is written back, and the lines
       of the range miss afterwards while the others hit
   * - Invalidate range
     - Dirty lines inside and outside the range; nothing is written back,
       and lines of the range then read as memory holds them
   * - Flush all
     - Memory holds every byte the run has written to a plain line
   * - Invalidate all
     - Every cached line is dropped, and reads return memory
   * - Scrubber pass
     - One bit of a line that no client touches is
       flipped through the data array backdoor; the scrubber finds it, writes
       the word back corrected and reports one corrected event with the
       line's address
   * - Scrubber double-bit words
     - Two bits are flipped in the first word of a clean line and of a dirty
       line. The scrubber reports the clean line corrected and the dirty one
       uncorrected, both with their addresses. A read of the clean line then
       returns memory's data, and a read of the dirty line's first 64 bytes
       fails. Evicted, the dirty line sends all four granules of the
       reported sector with ``WPOISON`` and none of the next sector
   * - Double-bit data error in a clean line
     - Two bits flipped in the first word of a clean line, then a 128-byte
       read: no error and no uncorrected event, one corrected event, a memory
       read, and the word in its row as its fill wrote it. A second read
       hits with no event
   * - Fast clear
     - Review finding 17: dirty blocks of a surface, then a 256-byte read, a
       32-byte store and a 64-byte read of one block issued right after the
       command; the reads return the clear value (with the store), and the
       codes in memory are CLEAR after a flush
   * - Eviction under a metadata miss and a fast clear
     - A dirty block is evicted while its metadata line read is held in
       memory, and a fast clear of its surface starts meanwhile; the block
       reads as the clear value and its code in memory is CLEAR
   * - Store parked across a fast clear
     - A 32-byte store to a block stored compressed parks behind sixteen
       plain lines of its set whose reads are held for 400 cycles, and a fast
       clear of its surface starts meanwhile. The store was acknowledged
       before the command, so the block reads as the clear value and its code
       in memory is CLEAR. The run ``fast_clear`` runs the three fast clear
       cases alone
   * - Fill latency of every code (run ``depth``)
     - One block of every code each format can take, from the reference
       codec's directed cases, read with a 64-byte miss after its code line
       is cached by a read of the block beside it, and a plain line of the
       same set read alone. The first response beats are printed as
       ``FIGURE fill latency`` lines against the target of 12 cycles
   * - Block read latency of every code (run ``block_read``, alone)
     - One block of every code each format can take, from the reference
       codec's directed cases and each surface's clear block, is read whole
       by a depth back end after its code line is cached by a read of the
       block beside it, and a plain block of the same set is read the same
       way. Memory answers after 100 cycles. The first response beats,
       counted from acceptance, are printed as ``FIGURE block read
       latency`` lines, and the run fails when a block is more than 12
       cycles behind its plain block
   * - Reads answered from decoded beats (run ``depth``)
     - One miss of each size (32, 64, 128 and 256 bytes) to blocks with a
       reserved code and to coded blocks with a poisoned payload granule,
       each answered with an error, to RAW blocks with one poisoned sector,
       where only the chunk of that sector fails, and to good blocks with a
       partial write waiting behind the read and a 256-byte read after it.
       The run fails when fewer than 16 beats were taken from the decoded
       beats
   * - Managed evictions under set pressure (run ``depth``)
     - 80 blocks of a D32F and a D24 surface in four sets, written three
       times at block, line, chunk or sector grain from random clusters with
       plain lines of the same sets between them, read again, then flushed.
       The code, payload and decode of every block in memory must match the
       reference codec, and the four beats the compressor takes for a block
       must be line 0 and line 1 of that block
   * - Metadata read timeout under waiting fills (run ``depth``)
     - Six fills of one super-tile wait on a metadata read held past the
       read timeout. Each completes with an error and none hangs, and a
       later read of one of the blocks returns its data
   * - Decompress in place (run ``decompress``, alone)
     - A 16 KB range of a D32F surface holds blocks stored by the reference
       codec and never cached, blocks written whole through the slice and
       flushed, and dirty blocks, with stored blocks on both sides of it.
       After command 6 every block of the range is RAW in memory with the
       bytes the model holds, and the blocks beside it keep their codes
   * - Decompressor records (run ``decomp_errors``, alone)
     - Six blocks of a D24 surface, their metadata not cached, hold reserved
       codes 8 to 13 in memory and are read together at 64 and 256 bytes.
       Every read fails, and each block has exactly one uncorrected record of
       source 10 at its block address. A second read of a failed block fails
       from the poison it was installed with and adds no record. A coded
       block whose payload sector is poisoned in memory has one ``RPOISON``
       record and no decompressor record, and a block whose code is
       ``POISON`` fails its read with no decompressor record
   * - Write-back records (run ``wbb_lines``, alone)
     - A dirty line with a double-bit word that no read finds is evicted by
       twenty reads of its set. The word reaches memory poisoned, and the
       slice logs exactly one uncorrected data record at the line. A line
       whose sector was filled with ``RPOISON`` and then written in part is
       evicted with the sector poisoned and no data record
   * - Never-written sectors (run ``unwritten_sectors``, alone)
     - One 32-byte sector is written to a line not in the slice, and the
       other seven sectors of the line are given words with single-bit and
       double-bit check failures through the data array backdoor. A sector
       read, an atomic on the sector, a scrubber pass over the set and an
       eviction by twenty reads of the set must leave no record, and memory
       must then hold the written sector, its old bytes elsewhere and no
       poison
   * - Errors in evicted sectors (run ``evict_ce``, alone)
     - A line is filled whole and clean by a 64-byte read of its second half,
       a word of sector 1 is given a single-bit error through the data array
       backdoor, sector 0 is written whole, and twenty reads of the set evict
       the line. Exactly one corrected record of source 3 at the line must
       be heard, and memory must hold the line as the model does, without
       poison. The same sequence with a double-bit word on another line must
       give the same. A 32-byte write to a line not in the slice, with
       single-bit and double-bit words in the never-written sector beside it,
       must leave no record after its eviction
   * - Errors found by merges (run ``merge_ce``, alone)
     - A line is filled whole and clean, a word of sector 1 is given a
       single-bit error through the data array backdoor, and four bytes of
       that word are written. The merge must give exactly one corrected
       record of source 3 at the line, and a 64-byte read of the half then
       none. With a double-bit word on another line the merge must give one
       uncorrected record, and the read must fail and give a second one. On
       a third line, sector 0 is written whole, then a write of part of
       sectors 0 and 1 fetches the rest while memory holds its read data, an
       unwritten word of sector 0 is given a single-bit error, and the merge
       that serves the write after its fill must give exactly one corrected
       record
   * - Double-bit words in a dirty managed pair (run ``managed_double``,
       alone)
     - Review finding 9: a D24 block stored as a plane, line 0 written whole
       and line 1 read. A double-bit word in line 1 must be read back as
       memory holds it with one corrected record, then a double-bit word in
       line 0 must fail its read with one uncorrected record, and the flush
       must store the block raw with the word poisoned and line 1 intact
   * - Refetch of one line of a dirty pair (run ``refetch_pair``, alone)
     - The two fault variants of the tag-pipeline model that need the refetch
       of one line. Case ``refetch_fetched_only`` (variant
       ``l2tag_fill_fetched_only``): while line 1 of a dirty pair is refetched
       with memory reads held, a partial write of line 0 joins the refetch. A
       256-byte read must then return the whole-line write and the partial
       write in line 0 and memory's bytes in line 1, with one corrected
       record, and after a flush and an invalidate the block must read back
       the same from memory. Case ``refetch_pair_join`` (variant
       ``l2tag_pair_pending_join``): a write and two reads of line 0 issued
       during the refetch of line 1 must not be answered until the refetch
       has its memory data, the reads must return the write, and a
       double-bit word in line 0 afterwards must fail its read with one
       uncorrected record, because the line keeps its written mark. Each
       fault planted in a copy of the RTL (the fill writing the other line,
       the other line left not pending), with the assertions that would
       stop it first switched off, fails its case on seeds 1 to 3
   * - Block reads waiting for their second lines (run ``stalled``)
     - Cluster 1 misses on the second line of four blocks and then uses up
       its room with two 256-byte hits while it withholds its credits.
       Cluster 0 reads the four blocks whole, so each first line fills and
       waits in the hold RAM while its second line waits behind cluster 1.
       After 600 cycles cluster 1 takes its credits again, and every read
       must complete. Without the four-beat rule for such a line the first
       lines would take all of cluster 0's room and the run would hang
   * - A cluster that withholds its credits (run ``stalled``, alone)
     - Clusters 1 to 7 stream 300 line reads each, three hits on resident
       lines to one miss on a fresh line, once alone and once while
       cluster 0 takes no credits back. Cluster 0 first misses on line X and
       then uses up its room with two 256-byte hits, so the fill of X finds
       no room for its read. Clusters 1 to 3 read X, cluster 4 writes it and
       cluster 5 reads it, and all of them wait behind cluster 0's read.
       The run fails when the others' rate while cluster 0 holds falls
       below 90% of their rate alone. After 3,000 more cycles the credits
       return, every request must complete with the model's data, and
       cluster 0's reads of one line must be answered in their order
   * - Line reads in flight (run ``in_flight``, alone)
     - Every cluster sends 250 line reads of fresh lines in random sets at
       192 cycles of read latency, with no memory back-pressure. From 400
       cycles in to the last request sent, the run prints the reads open
       between acceptance and last response beat on average, and the read
       bandwidth against 64 bytes a cycle (one line every two cycles). It
       fails below 96 reads in flight
   * - Block tag operations (run ``block_grants``, alone, fails)
     - Eight whole-block writes make every pair of a set dirty. The grants of
       the set are then counted for a block read miss and for a whole-block
       write, each giving up a dirty pair, against the budget of two and
       one. The run prints five and three today (Known Issues)
   * - Dirty pairs given up in one pass (run ``block_split``, alone)
     - Eight whole-block writes make every pair of a set dirty. Four plain
       line writes and four plain line reads then miss in the set, the
       blocks are written again, and four block reads and four whole-block
       writes of new blocks miss. Each group must give up at least one dirty
       pair in one decide pass (``block_split.plain_victim``,
       ``block_split.block_miss``), and every written block is then read
       back through its pair fill
   * - Joins on answered parts and a fill without room (run ``reach``,
       alone)
     - A 256-byte read of a coded block is answered from the decoded beats
       while a read of a cluster without room keeps the pair tracker's list
       open. Reads that take the freed wait entries of both parts join the
       list and must be answered from the array. A fill of a plain line and
       of a managed block meets a waiting read without room, with a write
       and a read behind it. No ``LINE`` grant may come while the read
       waits, the array must hold the filled chunk and not the write, and
       the list must replay in arrival order
   * - Grant distance of two reads of one block (run ``grant_spacing``,
       alone)
     - Line 0 then line 1 of a missing block, and line 1 then line 0, from
       two clusters with 0 to 5 cycles between them. The run prints the
       distance between the two grants of the set and fails unless
       distances 1, 2 and 3 each occur. Both lines are then written and read
       again, so a block cached twice would answer a read stale
   * - Fill without response room (run ``fill_room``, alone)
     - A load and a store of one missing line from one cluster, and reads
       from two clusters and a write from a third on one missing line, each
       with a plain line and a managed block, while the response credits of
       one reading cluster are held for 600 cycles across the fill. Every
       read must return the value ordered before it

The managed cases run after the ``l2tag_*`` cases with three surfaces
enabled above ``A[39]``, outside the random traffic. The testbench keeps its
own copy of the surface table, refuses system-coherent and uncached accesses
to managed blocks in its model, and computes each block's metadata line and
nibble from the interface rule. It reports the number of pair fills,
whole-block allocations, respins, pair splits and code writes, and fails
when any but the respins is zero.

The bound checkers check tracker and wait-entry conservation, the order of
every wait and park list against a shadow copy, that a line is owned by at
most one cached tracker and sits in at most one way, the single port of each
tag bank, the kill replay buffer and macro queue bounds, and the read and
fill handshakes. The atomic unit's own checker stays bound, and
``thb_l2_slice_amo_chk`` checks the result queue room and credits, the count
of atomics on their way to memory, the held atomic request, that the unit's
write never splits an eviction pair, and that fill beats from the memory
interface are never held for an atomic result. The tracker checker also
asserts that a tracker whose code arrived with ``m_code_err`` issues no
memory read, queues no block for the decoder and ends its fill failed.

The event queue and the quarantine table have unit tests of their own.
``dv/unit/l2_evq`` drives eight sources with sparse events, which must leave
unchanged and in order, bursts from every source in one cycle, which must
all leave, and random loads above one event a cycle, checked by counts per
lane and by the record of each lane. ``dv/unit/l2_quar`` compares lookups,
entries, the whole state and overflow events with a model of the table
written from the interface datasheet, under random failed writes, set
entries, lost lines held until they are taken, managed WBB entries and
clears, with a reset in mid-traffic. The checker ``thb_l2_evq_chk`` asserts
that events taken equal records sent plus the lane counts, and
``thb_l2_quar_chk`` asserts the entry and whole-state rules, and that a lost
line is held by its source until taken, matches both lookups while it waits
and then enters the table.

Two fault variants of the decide stage were built and run on seed 1: a miss
that does not wait for its WBB match, caught by the dirty eviction under a full
WBB, and a new request that does not park behind a parked set, caught by
``l2tag_park_behind``.
