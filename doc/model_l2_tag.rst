================================
L2 Tag Pipeline Protocol Model
================================

1. Design
=========

``model/l2_tag.m`` is a cycle-by-cycle Murphi model of one set of one L2
slice's tag pipeline, checked with rumur before the tag and tracker RTL is
written. It holds the tag entries (present, line, filled, dirty, pending and
tracker index), the tree pseudo-LRU bit, the data trackers, the per-tracker
wait lists drawn from a shared pool of wait entries, the write-back buffer
(WBB) with line addresses, and a memory that answers reads and writes in any
order after any delay. Two sources issue requests. ``make model`` generates
the verifier, compiles it with ``-O2 -mcx16`` and runs it.

The pipeline has a tag read, compare and decide stage register. Arbitration
fills the read stage every cycle from the sources in this priority: fill
completions, tracker replays (line waiters, then parked requests), new
requests. The tag write is done in the decide stage, because the
decide-to-write bypass makes that write visible to the next decide. The
model has no system barrier, acquire, maintenance or scrub source.

Every operation that can take a resource in decide holds it from
arbitration. A new request is granted only while a tracker, a wait entry and a
WBB entry are free beyond those held by operations already in the pipeline,
so a decide never runs out and never bounces a request.

The operations are listed below. A line is one sector, and every write is a
full-line write.

.. list-table::
   :header-rows: 1

   * - Operation
     - Line type
     - Hit
     - Miss
   * - Read
     - Agent-coherent
     - Data from the line
     - Allocates a way and a tracker, reads memory
   * - Write
     - Agent-coherent
     - Updates the line, dirty
     - Allocates a way without a fill, dirty
   * - Read
     - Uncached
     - Not cached
     - Allocates a tracker, reads memory, keeps the line visible
   * - Write
     - Uncached
     - Not cached
     - Takes a WBB entry and is acknowledged

2. Sizes
========

The sizes below are the smallest at which a miss finds every way pending
and still has a tracker, wait entry and WBB entry to enter with.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Model
     - Slice
   * - Sets
     - 1
     - 512
   * - Ways
     - 2
     - 16
   * - Lines mapping to the set
     - 3 agent-coherent, 1 uncached
     - any
   * - Data trackers
     - 3
     - 128
   * - Wait entries
     - 3
     - shared pool
   * - WBB entries
     - 2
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
   * - A line sits in at most one way
     - Invariant
   * - A pending way names a live tracker of its line, and a cached tracker owns exactly its pending way
     - Invariant
   * - An unfilled way is pending
     - Invariant
   * - Trackers are conserved (free count equals idle trackers)
     - Invariant
   * - Wait entries are conserved (free, listed and in the pipeline sum to the pool)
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
* sectors, partial writes and the sector fill, managed blocks and way pairs
* atomics and the atomic unit hold
* metadata, error responses, retries, poison, timeouts and quarantine
* response queue back-pressure (responses are always accepted)
* tag bank conflicts of the single-ported array
* more than one set, and more than two requests per source

A memory read takes its value when its response arrives. In a correct
pipeline no write to the line can reach memory while the read is
outstanding, so this loses no behaviour there.

5. States and run time
======================

The runs below were made with rumur v2025.02.02 on 8 threads.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Rules fired
     - Time
     - Result
   * - ``model/l2_tag.m``
     - 2,310,495
     - 4,117,754
     - 51 s to 91 s
     - No error
   * - Same model with a liveness property (every run can complete)
     - 2,310,495
     - 4,117,754
     - 192 s
     - No error

The search time varied with the load on the machine. Generating, compiling
and running the model as ``make model`` does took 109 s and 139 s in two
runs, most of the rest being the C compile. The liveness property is not
kept in the model because it nearly quadruples the run time. The state is
446 bits.

6. What it found
================

The fault variants of Section 8 were each caught. Beyond them, building the
model showed that the plan leaves the rules of Section 7 open. The model
passes with every one of them in place. Rules 4, 7 and 8 close holes that
were worked by hand and were not run as fault variants, because rule 4 needs
five requests and rule 8 needs a second tag snapshot per stage.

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

4. While the set has a parked request, every later cacheable request to the
   set parks behind it, hits and pending lines included. If only misses
   parked, a parked miss to line C can replay and leave C pending while a
   second parked request to C waits behind it, and a new load of C would
   join C's tracker ahead of that older request.

5. Each tracker keeps two lists from the shared pool: requests waiting on
   its line, and requests parked on it. The line list replays first. The
   parked list replays one entry at a time, after the line is no longer
   pending. A parked entry that again finds no replaceable way stays at the
   head, and its list waits until some way of the set stops being pending. A
   parked read that misses needs a free tracker. The holder retires when its
   parked list is empty.

6. A fill serves the tracker's own read from the fill data, then merges the
   waiting writes up to the first waiting read, and writes the line. The
   remaining waiters replay in order while the line stays pending on the
   tracker.

7. Pending is cleared, and the tracker retired or moved to its parked list,
   only when its line list is empty and no replay of it is in the pipeline,
   counting a replay granted in the same cycle. Otherwise a request that
   joins behind the last replay is left on a retired tracker.

8. The decide stage must see every tag write to its set made after its own
   tag read. The tag is read two stages ahead of decide, so a single
   decide-to-write bypass misses the write made one cycle earlier, and two
   misses to one line two cycles apart would both allocate. Either compare
   and decide both bypass from the write stage, or decide compares against
   the last two writes. The model assumes this.

9. Each operation holds its resources from arbitration to decide: a new
   request one tracker, one wait entry and one WBB entry, a parked replay a
   WBB entry and, for a read, a tracker, and an uncached write replay a WBB
   entry. A source is granted only while the free count exceeds what the
   pipeline holds.

10. A miss counts the WBB entries that match its line at decide, and its
    memory read issues after that many write responses for the line. Writes
    to one line leave the WBB in age order.

11. An uncached read keeps its line visible from its decide until its
    response, and every later request to that line joins its tracker, reads
    included. When the response arrives the list replays in order. A waiting
    write takes a WBB entry at replay. A waiting read reuses the tracker, and
    replay stops until its own response.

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
victim, kept as ``l2tag_victim_wbb_match.txt``.
