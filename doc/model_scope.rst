======================================
Scope protocol model (message level)
======================================

1. Design
=========

The model in ``model/scope.m`` checks the scope protocol of the cluster side
and of the L2 for system-coherent lines at the level of crossbar messages. It
contains two clusters with two wavefronts each, the L2 point of coherence,
memory, and the host as a third agent that writes memory directly. Every
wavefront runs a short litmus program. The program set, the scope of the
synchronizing operations and the memory type of both addresses are chosen in
the start state, and each finished run restarts from its start state.

Each cluster holds L1 lines with valid and generation bits, MSHRs with
generation, no-install flag and merged loads, a write-combining buffer whose
entries record the wavefronts that wrote them, slots for uncached stores and
atomics, and per-wavefront write and load counters. Each slice holds one line
with memory type, dirty bit and system generation, one tracker, a write-back
buffer (WBB) and a sweep flag. Requests from one cluster to one slice are in
order, and data responses and acknowledgements return on separate in-order
channels per slice and cluster. Memory performs reads, WBB writes and AXI5
atomics in any order, except that writes to one line keep their order. Any
message that the receiving state does not expect is an error.

2. Sizes
========

The sizes used in every run are listed below.

=====================================  =======
Item                                   Value
=====================================  =======
Clusters                               2
Wavefronts per cluster                 2
Addresses (X, F), one per slice        2
Values                                 0, 1
Generation bits (L1, slice)            1
MSHRs per cluster                      2
WCB entries per cluster                2
Uncached store and atomic slots        2
Request queue depth per slice          3
Response and ack queue depth           3
WBB entries per slice                  2
Trackers per slice                     1
Operations per wavefront               up to 3
=====================================  =======

The start states are listed below. Each runs at agent and system scope and on
every memory type unless the table says otherwise.

==============  ==================================================================
Program set     Wavefronts
==============  ==================================================================
MessagePass     C0W0 stores X, releases, stores F. C1W0 loads F, acquires, loads X.
                C1W1 loads X.
TwoWave         C0W0 stores X and releases at workgroup scope. C0W1 waits for it,
                acquires at workgroup scope, store-releases F. C1 as MessagePass.
AtomicRelease   C0W0 issues an atomic to X without return, then store-releases F.
                C1W0 load-acquires F and loads X. C1W1 loads X.
HostFlag        System scope, system-coherent only. The host writes X, then F.
                C0W0 acquires at system scope, then loads X. C1 as MessagePass.
StoreLoad       Agent scope. C0W0 stores X, loads X, then an atomic on X returning
                the old value. C0W1 and C1W0 load X.
==============  ==================================================================

3. Properties
=============

A load or returning atomic asserts that its value is not below the
wavefront's required value for that address (``stale read``). A store raises
the writer's own requirement to 1. An acquire at agent or system scope that
follows a load of F returning 1 raises the requirement for X to 1. The
invariants below are checked in every state.

======================================================  ==========================================
Invariant                                               Meaning
======================================================  ==========================================
write counter counts WCB entries, uncached stores ...   Write counter equals live items of the wavefront
load counter counts merged loads                        Load counter equals MSHR waiter bits
a waiting wavefront waits on exactly one ...            No wavefront waits on nothing
a wavefront that is not waiting has no load ...         Loads are answered before the next operation
a busy MSHR has a waiter                                No orphan MSHR
at most one MSHR per line takes merges                  No-install MSHRs are closed to merges
at most one open WCB entry per line                     Combining goes to one entry
every sent WCB entry is in flight exactly once          Request or acknowledgement, never lost or doubled
every busy MSHR is in flight exactly once               Request, tracker or response
every uncached store and atomic is in flight ...        Request, tracker, response or acknowledgement
an old-generation system-coherent line survives ...     Slice lines of the old generation exist only before the sweep
an old-generation L1 line survives only until ...       Same for L1 lines
======================================================  ==========================================

rumur's deadlock check runs in its default stuttering mode. A run restarts
only when every wavefront has finished and every queue, tracker and WBB is
empty, so any state stuck part-way is reported.

4. Decisions taken in the model
===============================

The following rules had to be fixed to write the model. The specification
must state each of them.

* X and F sit in different slices, and the slice model holds one address. With
  both in one slice, the in-order request queue hides fault (e).
* System acquire and system barrier go to every slice, and the cluster waits
  for one acknowledgement per slice.
* The release drain waits until every counter of the cluster is zero. This
  covers every access issued before the release and may also wait for later
  ones, which is allowed but not required.
* A slice acknowledges a system barrier once its WBB is empty and no AXI5
  atomic is live. This also waits for writes accepted after the barrier.
* A system acquire at the head of its queue waits there until the sweep is done
  and no older-generation tracker is live. Later requests from that cluster to
  that slice wait behind it.
* A request that meets a live tracker waits at the head of its queue instead of
  joining a wait list. With one address per slice the order is the same, but
  writes merged into a fill are acknowledged later than in the design.
* A miss, uncached read or AXI5 atomic waits while the line has a write in the
  WBB. Hits do not wait.
* An atomic on a system-coherent page goes to memory at every scope. An atomic
  on an agent-coherent page is performed in L2, filling the line first.
* A system-scope load on a system-coherent page and every uncached load read
  memory and install nothing in L1 or L2. A load-acquire is sent as a
  no-install MSHR.
* A flip of the L1 generation waits for the L1 sweep and for every
  older-generation MSHR to retire, as the slice does.

5. Results
==========

The command below is the one run by ``make model``. It was run on an
8-thread machine with the default thread count, while other jobs kept the load
average near 20. The checker used about 5 CPU-minutes, so on an idle
two-thread machine the run is expected to take under three minutes, which has
not been measured.

.. code-block:: sh

   rumur --output build/model/scope.c model/scope.m
   cc -O2 -mcx16 -o build/model/scope build/model/scope.c -lpthread
   build/model/scope

=========================  ==========================
Result                     Value
=========================  ==========================
Errors                     none
States                     1,713,499
Rules fired                8,663,563
Run time                   260 s (shared host)
C compile time             2 to 4 minutes (shared host)
=========================  ==========================

6. Faults injected
==================

Each fault was applied to a copy of the model and run with the same commands.
The table gives the change, the property that failed and the trace length in
rules fired after the start state.

=====  =====================================================  ================================================  =====
Fault  Change                                                 Failed property                                   Steps
=====  =====================================================  ================================================  =====
a      System acquire flips the L1 first, then sends to       stale read (HostFlag)                             34
       the slices and responds on the acknowledgements
b      Agent release sends only its own WCB entries and       stale read (TwoWave, agent, agent-coherent)       19
       drains only its own counters
c      A no-install MSHR still takes merges                   at most one MSHR per line takes merges            4
                                                              (StoreLoad)
d      A fill from an older-generation tracker sets valid     old-generation system-coherent line survives      8
                                                              (HostFlag)
e      The release drain waits only for WCB entries           stale read (AtomicRelease, agent,                 15
                                                              agent-coherent)
=====  =====================================================  ================================================  =====

Each counterexample is written as a directed test in ``dv/tests/cases``
(``scope_acquire_flip_order``, ``scope_release_other_wave``,
``scope_noinstall_merge``, ``scope_old_generation_fill`` and
``scope_release_atomic``).

7. What the model leaves out
============================

* One line per address in each L1 and slice, no sets, ways, sectors or
  pseudo-LRU. Evictions of L1 and L2 lines happen at any time.
* One tracker per slice and no wait lists. Trackers, wait entries and WBB room
  never run out beyond the sizes above.
* Only the value 1 is written. Byte masks, partial writes, sector fills and
  write data beats are not modelled.
* A wavefront waits for each load before its next operation, so the
  load-buffering pattern and several loads in flight per wavefront are not
  checked. Atomics with acquire or release semantics and fences with both are
  not in any program, although the model accepts them.
* The workgroup acquire of the two-wavefront pattern is ordered after the
  other wavefront's release by a ghost wait, not by a flag in the L1.
* Sweeps clear all old-generation lines in one step.
* Managed depth blocks, the metadata cache, errors, poison, timeouts, retries,
  maintenance commands and reset are not modelled.
* Credits are modelled as queue depth only.
