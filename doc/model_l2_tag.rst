================================
L2 Tag Pipeline Protocol Model
================================

1. Design
=========

``model/l2_tag.m`` is a cycle-by-cycle Murphi model of one set of one L2
slice's tag pipeline. It was first checked with rumur before the tag and
tracker RTL was written, and again with the block operations and the bypass
rule before their RTL. It holds the tag entries (present, line, filled,
dirty, pending and tracker index), the pseudo-LRU bit, the data trackers, the
per-tracker wait lists drawn from a shared pool of wait entries, the
write-back buffer (WBB) with line addresses, and a memory that answers reads
and writes in any order after any delay. Two sources issue requests. ``make
model`` generates the verifier, compiles it with ``-O2 -mcx16`` and runs it.

The two ways of the set form one way pair. Lines 0 and 1 form one managed
block, held with line 0 in way 0 and line 1 in way 1, both or neither. Line 2
is a plain agent-coherent line and line 3 is uncached. A request names one
line or the whole block, so a 256-byte request is one operation.

The pipeline has ``STAGE_COUNT`` stage registers (3: tag read, compare and
decide). Arbitration fills the read stage every cycle from the sources in
this priority: fill completions, tracker replays (line waiters, then parked
requests), new requests. A lookup (a new request or a parked replay) takes a
copy of the tag entries, the pseudo-LRU bit and the park state of its set when
it is granted, and its decide works on that copy. The decide stage then writes
the entries it changes. Each write is forwarded into the copy of every later
lookup that read the set before it, up to ``BYPASS_WRITES`` writes back from
that lookup's decide, so the model checks the bypass rather than assuming it.
The model has no system barrier, acquire, maintenance or scrub source.

Every operation that can take a resource in decide holds it from
arbitration. A new request is granted only while a tracker, a wait entry and
WBB room for the eviction of a pair with two dirty lines are free beyond
those held by operations already in the pipeline, so a decide never runs out
and never bounces a request.

Two choices of the environment are taken at decide. A fill finds response
room for a number of waiting reads (any number, none included), which stands
for the response room rule of the slice. A read that hits the clean line of a
pair whose other line is dirty may find a double-bit word, once a run, and
then refetches that line alone.

The operations are listed below. A line is one sector, and every write is a
full-line write.

.. list-table::
   :header-rows: 1

   * - Operation
     - Target
     - Hit
     - Miss
   * - Read
     - Plain line
     - Data from the line
     - Allocates a way and a tracker, reads memory
   * - Write
     - Plain line
     - Updates the line, dirty
     - Allocates a way without a fill, dirty
   * - Read, or write of one line
     - Line of the managed block
     - Data from the line, or updates it
     - Gives up both ways in one pass, installs both lines pending on one
       tracker, which reads both lines
   * - Read
     - Whole managed block
     - Data of both lines
     - As above
   * - Write
     - Whole managed block
     - Updates both lines
     - Gives up both ways in one pass, installs both lines dirty, no fill
   * - Read
     - Uncached line
     - Not cached
     - Allocates a tracker, reads memory, keeps the line visible
   * - Write
     - Uncached line
     - Not cached
     - Takes a WBB entry and is acknowledged

An uncached request is subject to the park rule of the set like any other
(rule 4). Its ``PARK`` replay joins the uncached read's list when the line is
visible, and otherwise reads memory or takes a WBB entry. The uncached list
is the model's non-allocating list.

2. Sizes
========

The sizes below are the smallest at which a miss finds every way pending
and still has a tracker, wait entry and WBB room to enter with, and at which
two lookups of one block are in the pipeline together. A pair fill makes both
ways pending with one tracker, so two trackers are enough for a miss to find
no replaceable way and still enter. Four WBB entries let two lookups hold the
room of a pair eviction each.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Model
     - Slice
   * - Sets
     - 1
     - 512
   * - Ways
     - 2 (one pair)
     - 16 (eight pairs)
   * - Lines mapping to the set
     - one managed block of 2 lines, 1 plain, 1 uncached
     - any
   * - Data trackers
     - 2
     - 128
   * - Wait entries
     - 3
     - shared pool
   * - WBB entries
     - 4
     - 128
   * - Sources
     - 2
     - 8 clusters
   * - Requests per source
     - 2
     - unbounded
   * - Pipeline stage registers
     - 3 (read, compare, decide)
     - 4

Each write carries a value unique to the request, and memory starts at 0.
When every request has been answered and the WBB is empty, the final image
is checked and the model returns to reset, so a finished run is not a
deadlock. Idle stage registers, free trackers, free wait entries and free WBB
entries are undefined.

3. Invariants
=============

Each request is ordered at the slice in its first decide pass, whether it
hits, joins a tracker, parks, allocates or goes to memory. A write is
acknowledged there and becomes the line's latest value. A read records the
line's latest value there and must return exactly that value. This is
arrival order at the slice, which keeps each source's issue order. The checks
are listed below.

.. list-table::
   :header-rows: 1

   * - Check
     - Kind
   * - A read returns the latest write ordered before it
     - Assertion at every response
   * - No request is answered twice
     - Assertion at every response
   * - Final cache-over-memory image equals the latest value of every line, a clean line equals memory
     - Assertion at completion
   * - Every request is answered
     - Assertion at completion, and invariant on an idle slice
   * - A block read returns the latest write of each of its lines
     - Assertion at every response
   * - A line sits in at most one way
     - Invariant
   * - A managed line sits in its own way of the pair, and the block holds both ways or neither
     - Invariant
   * - A pending way names a live tracker that fetches it, and a cached tracker owns exactly its pending ways
     - Invariant
   * - An unfilled way is pending
     - Invariant
   * - Trackers are conserved (free count equals idle trackers)
     - Invariant
   * - Wait entries are conserved (free, listed, in the pipeline and held by a tracker's allocating request sum to the pool)
     - Invariant
   * - Parked requests sit on the park holder only
     - Invariant
   * - The uncached owner is a live uncached tracker
     - Invariant
   * - No state without a successor, and none whose only successors repeat it
     - rumur deadlock check (stuttering)

A WBB entry is freed only by the memory write rule, and a pop or overflow of
any table is an assertion.

4. What the model leaves out
============================

The model leaves out the following, which the slice tests must cover:

* system-coherent pages, the system generation and its flip, the sweep, and
  the system barrier and acquire source
* maintenance, scrub, and the SECDED kill and replay of the compare stage
* sectors, partial writes and the sector fill, more than one way pair, and
  the code, payload and decoder of a managed block (a pair fill reads both
  lines as they are in memory)
* atomics and the atomic unit hold
* a list replay that the decide rules would park, which goes back to the
  head of its list (it needs the system generation, an atomic bound for
  memory, or one line accessed with two page types)
* metadata, error responses, retries, poison, timeouts and quarantine
* response back-pressure outside a fill (a replayed or hitting read always
  has room)
* tag bank conflicts of the single-ported array
* more than one set, and more than two requests per source

A memory read takes its value when its response arrives. In a correct
pipeline no write to the line can reach memory while the read is
outstanding, so this loses no behaviour there.

5. States and run time
======================

The runs below were made with rumur v2025.02.02 on 8 threads, on a machine
shared with other jobs (load average about 20 on 8 cores).

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Rules fired
     - Time
     - Result
   * - ``model/l2_tag.m`` (``make model``)
     - 2,825,490
     - 6,021,491
     - 385 s
     - No error
   * - Same model with four wait entries
     - 3,719,394
     - 7,995,697
     - 573 s
     - No error
   * - Model before uncached requests parked, with three trackers
     - 4,940,284
     - 11,043,949
     - 522 s
     - No error
   * - Model before uncached requests parked, with four stage registers
       (``STAGE_COUNT`` 4, a decide split over two stages) and the bypass of
       rule 8
     - 4,415,852
     - 8,841,405
     - 490 s
     - No error

The three-tracker run is past the five-minute limit, so the model keeps two
trackers (Section 2). The four-stage run is also past it and is not part of
``make model``, which checks the stage count of the built pipeline. The
four-wait-entry run is past it too, and three wait entries stay the default.
The run times are those of a loaded machine (load average 18 to 20 during
the current runs), and a run on an idle one will be shorter. The ``make
model`` run took 291 s before uncached requests parked (2,864,040 states). The earlier model without block
operations (2,310,495 states) also passed with a liveness property (every run
can complete), which was not run again because it nearly quadruples the run
time. The state is 527 bits.

6. What it found
================

The fault variants of Section 8 were each caught. Beyond them, building the
model showed that the plan leaves the rules of Section 7 open. The model
passes with every one of them in place. Rules 4, 7 and 8 close holes that
were first worked by hand. Rule 4 needs five requests and was not run as a
fault variant. The fault of rule 16 is out of the model's reach (Section 8).
Rule 8 is now checked, because each lookup decides on its own
copy of the set.

The block operations forced four more decisions. The first run with them
failed on rule 13: with one line of a pair refetched, a whole-block write
joined the refetch tracker and a later read of the other line hit and
returned an older value, so a pending line now makes the whole block join.
A pair given up in one pass can write back two dirty lines, so rule 9 holds
two WBB entries for every lookup. The response room of a fill became a
choice at decide (rule 6), and a fill of one refetched line writes that line
only (rule 14).

7. Rules the specification must state
=====================================

1. A request is ordered at its first decide pass. A write is acknowledged
   there, also when it joins or parks, and a read returns the latest write
   ordered before it.

2. A read miss allocates a tracker whose own request is that read. A write
   miss to an agent-coherent line allocates the victim way without a tracker
   and does not wait on a WBB match.

3. The victim is an invalid way, else the pseudo-LRU way if it is not
   pending, else any way that is not pending. With none, the miss parks on
   the tracker of the pseudo-LRU way, which becomes the set's park holder.

4. While the set has a parked request, every later request to the set
   parks behind it, hits, pending lines and a line visible to an uncached
   read included. If only misses parked, a parked miss to line C can replay
   and leave C pending while a second parked request to C waits behind it,
   and a new load of C would join C's tracker ahead of that older request.
   The same holds for an uncached line whose parked read has replayed and
   made the line visible.

5. Each tracker keeps two lists from the shared pool: requests waiting on
   its line, and requests parked on it. The line list replays first. The
   parked list replays one entry at a time, after the line is no longer
   pending. A parked entry that again finds no replaceable way stays at the
   head, and its list waits until some way of the set stops being pending. A
   parked read that misses needs a free tracker. The holder retires when its
   parked list is empty.

6. A fill serves the tracker's own request and then the waiting reads it
   has response room for, in arrival order, from the fill data with the
   writes ahead of each read merged into it. It merges the waiting writes
   only up to the first read it does not serve. That read and every request
   after it, writes included, replay in arrival order while the line stays
   pending on the tracker. An allocating read without room goes back to the
   head of the list. The allocating request keeps its wait entry until the
   fill.

7. Pending is cleared, and the tracker retired or moved to its parked list,
   only when its line list is empty and no replay of it is in the pipeline,
   counting a replay granted in the same cycle. Otherwise a request that
   joins behind the last replay is left on a retired tracker.

8. The decide stage must see every tag and set-word write made after its
   own tag read, whatever the number of stages. The tag is read
   ``STAGE_COUNT`` cycles ahead of decide, so that many writes must be
   forwarded. With only the newest write forwarded, two reads of one line
   of a missing block two grants apart both allocate the pair, and with the
   two newest, the same reads three grants apart do (Section 8).

9. Each operation holds its resources from arbitration to decide: a new
   request one tracker, one wait entry and the WBB room of a pair eviction
   (two entries, one for an uncached request), a parked replay the same
   WBB room and, when it may allocate, a tracker, and an uncached write
   replay a WBB entry. A source is granted only while the free count
   covers what the pipeline holds and its own need.

10. A miss counts the WBB entries that match its line at decide, and its
    memory read issues after that many write responses for the line. Writes
    to one line leave the WBB in age order.

11. An uncached read keeps its line visible from its decide until its
    response, and every later request to that line joins its tracker, reads
    included, unless the set is parked (rule 4). When the response arrives
    the list replays in order, whether or not the set is parked. A waiting
    write takes a WBB entry at replay. A waiting read reuses the tracker, and
    replay stops until its own response.

16. Requests move from the park list to a tracker's list and never back.
    Every request of a line in a tracker's list is then older than every
    request of that line in the park list, so the line keeps arrival order,
    and each replay that does not park again shortens the park list. If a
    list replay parked while the set is parked, it would go behind younger
    requests of its line, and the park replays would move it back, so the
    same requests could alternate between the two lists.

12. A managed block is one operation wherever the operation covers the
    whole block. A request for the whole block is one grant. A miss that
    takes the pair, or a plain miss whose victim is a managed line, gives
    up both ways and writes back both dirty lines in one decide pass. The
    fill of a pair is one ``FILL`` that writes both entries.

13. While either line of a managed pair is pending, every request to
    either line of the block joins that line's tracker. Otherwise, with one
    line refetched, a whole-block write joins the refetch tracker and a
    later read of the other line hits and misses that write.

14. A ``FILL`` writes the fill data only into the lines its tracker
    fetched. The other line of the pair takes only the merged writes that
    cover it.

15. A read that finds a double-bit word in the clean line of a dirty pair
    keeps the pair resident, marks that line pending on a new tracker whose
    own request is the read, and refetches that line alone.

8. Counterexamples
==================

Each fault below was applied to a copy of the model and run with a
single-threaded verifier (``rumur --threads 1``), which gives the shortest
counterexample. Trace length is the number of rules fired after reset, where
one cycle is one rule. Each counterexample is kept as a directed case in
``dv/tests/cases``.

.. list-table::
   :header-rows: 1

   * - Fault
     - Result
     - States
     - Trace
     - Case
   * - No WBB address match on a miss
     - Read out of order
     - 474,497
     - 10
     - ``l2tag_uncached_write_wbb_match.txt``
   * - Miss with no replaceable way holds in decide
     - Deadlock
     - 363,156
     - 9
     - ``l2tag_no_way_parks.txt``
   * - Later request to a parked set does not park behind
     - Read out of order
     - 1,974,063
     - 16
     - ``l2tag_park_behind.txt``
   * - Uncached read line not kept visible
     - Read out of order
     - 682,114
     - 11
     - ``l2tag_uncached_read_visible.txt``
   * - Fill does not merge its waiting writes
     - Read out of order
     - 371,780
     - 10
     - ``l2tag_fill_merge.txt``

The shortest trace for the missing WBB match uses an uncached write. A
multithreaded run of the same fault gave a 15-rule trace through a dirty
victim, kept as ``l2tag_victim_wbb_match.txt``. These five faults were run
on the model before the block operations were added, and not again since.

The faults below were run on the model with the block operations. Each is
one constant of the model set against the specification (``BYPASS_WRITES``,
``FILL_FETCHED_ONLY``, ``MERGE_PAST_UNSERVED``, ``PAIR_PENDING_JOINS``).

.. list-table::
   :header-rows: 1

   * - Fault
     - Result
     - States
     - Trace
     - Case
   * - Only the newest tag write is bypassed into decide
     - Pair allocated twice (tracker invariant)
     - 8,785
     - 6
     - ``l2tag_bypass_two_apart.txt``
   * - Only the two newest tag writes are bypassed
     - Pair allocated twice (tracker invariant)
     - 27,455
     - 7
     - ``l2tag_bypass_three_apart.txt``
   * - Fill merges writes behind a read it does not serve
     - Read out of order
     - 668,043
     - 13
     - ``l2tag_fill_room_merge.txt``
   * - Refetch fill of one line writes both lines of the pair
     - Final memory differs from the order
     - 1,373,594
     - 16
     - ``l2tag_fill_fetched_only.txt``
   * - A request to the line that is not pending hits while the other line
       of the pair is refetched
     - Read out of order
     - 1,658,423
     - 17
     - ``l2tag_pair_pending_join.txt``

The first three are run in the slice as ``l2_slice`` runs ``grant_spacing``
and ``fill_room``, and the last two as the two cases of run
``refetch_pair``.

The old decide order of a line between the park list and the uncached list
was run as a fault variant of the current model (``NEW_PARKS_FIRST`` false,
so a new request joins a visible uncached line's list while the set is
parked, and ``LIST_PARKS`` true, so an uncached list replay parks while the
set is parked). It found no error, and it explored exactly the states of
the correct model, so neither rule is reached at the model's size.

.. list-table::
   :header-rows: 1

   * - Fault
     - Wait entries
     - States
     - Time
     - Result
   * - New request joins the uncached list of a parked set, and a list
       replay parks on the set's holder
     - 3
     - 2,825,490
     - 339 s
     - No error
   * - Same
     - 4
     - 3,719,394
     - 553 s
     - No error

A new request holds a tracker from arbitration, so with two trackers the
miss that parks the set is not granted while the pair fill and the uncached
read hold both. The failures need at least three trackers and five requests:
a read that fills the pair, a miss that parks the set, and three uncached
requests. The slice covers them with the ``l2_slice`` run ``park_lists``.
