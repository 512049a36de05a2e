==============================
Thornbury-L2 Verification Plan
==============================

.. sectnum::

Reference Model
===============

The package ``thb_ref_pkg`` (``dv/model/thb_ref_pkg.sv``) is the
transaction-level reference model of the block. It was written from the
interface datasheet alone, without the RTL, and sees the block only at its
ports. The bus-functional models call it when a request is accepted and when
its response is taken. It keeps, for every byte that a test touches, the list
of writes that can take part in the byte's coherence order, and it checks
every load, atomic and back-end read against the values that Section 5 of the
interface datasheet allows.

Writes
------

The model cannot see where a write is performed, so each write carries a
window. It is performed no earlier than its acceptance and no later than the
first event after which the datasheet requires it to be visible. The events
that close the window are listed below. A write whose window has not closed
stays open.

.. table:: Events that bound a write

   ========================================  ===================================
   Event                                     Writes bounded at the point of
                                             coherence (and in memory)
   ========================================  ===================================
   Agent release of cluster C responds       every store and atomic of C
                                             accepted before the release
   System release of cluster C responds      the same, and in memory as well
   Store-release responds                    its own store, after the release
   Atomic responds                           its own write (in memory for an
                                             AXI atomic)
   Back-end write acknowledged               the write
   Host write                                performed at once, in memory
   Flush all done                            every write bounded at the point
                                             of coherence before the command
   ========================================  ===================================

Write A is known to precede write B in the coherence order when A's window
closed before B was accepted, when both are core stores of one cluster and A
was accepted first, when B is an atomic of the wavefront that stored A
earlier, or through the chain of atomics: an atomic follows the write it
read. That no other write comes between an atomic and the write it read is
checked on the atomic itself, which may not read a write that another atomic
has already read.

Loads
-----

For each byte the model collects the lower bounds listed below. A returned
value is allowed when it belongs to a write accepted before the response
that is not known to precede any lower bound. The value of an atomic's write
is computed from the old value it returned, so a read is checked only once
every atomic accepted before its response has responded.

.. table:: Lower bounds used by the model

   =========================  ======================================================
   Cover point                Lower bound
   =========================  ======================================================
   ``rule.own_store``         stores of the wavefront accepted before the load
   ``rule.cluster_store``     stores of any wavefront of the cluster accepted
                              before the load
   ``rule.own_atomic``        atomics of the wavefront accepted before the load
   ``rule.own_read``          the value an earlier load of the wavefront returned,
                              if it responded before this load was accepted
   ``rule.message_passing``   stores and atomics of cluster C1 accepted before
                              an agent or system release R, once the wavefront read
                              a write of R (or of C1 after R responded) and then
                              acquired at agent or system scope
   ``rule.acquire``           writes bounded at the point of coherence before the
                              wavefront's last agent or system acquire was accepted
   ``rule.system_acquire``    writes bounded in memory before the last system
                              acquire, for a system-coherent byte
   ``rule.memory_read``       writes bounded in memory before acceptance, for an
                              uncached load, a system-scope load of a
                              system-coherent byte and an AXI atomic
   ``rule.atomic_newest``     every write bounded before the atomic was accepted
   ``rule.back_end_read``     every write bounded before the back-end read was
                              accepted
   =========================  ======================================================

An uncached load, and a system-scope load of a system-coherent byte, may not
return a write of its own cluster accepted after it, nor any write known to
follow one (``rule.uncached_upper``). Message passing is recorded only when the
value read belongs to one write of the byte, so a repeated byte value never
creates a bound that the block did not promise.

Readings
--------

The datasheet leaves the questions below open. The model takes the reading
given, and each one is repeated at the top of the package.

.. table:: Readings of the interface datasheet

   ===  =======================================================================
   No.  Reading
   ===  =======================================================================
   1    Core stores of one cluster to one byte enter the coherence order in
        the order the cluster accepted them.
   2    The lower-bound table is completed by what the release and acquire
        actions imply: after an agent or system acquire, and for every
        back-end read, writes acknowledged earlier are bounds. Host writes
        count only through the memory rules.
   3    An acquire orders the reads of its wavefront that had responded
        before it was accepted, and the read of a load-acquire or an atomic
        with acquire.
   4    "Own read" binds a later load only when the earlier load had responded
        before the later one was accepted.
   5    The upper bound of an uncached load covers younger writes of its own
        cluster only.
   6    A system-scope atomic on an agent-coherent page is checked like an L2
        atomic.
   ===  =======================================================================

Store buffering with agent or system fences on both sides is checked by the
function ``sb_allowed``. Each store is performed before its fence responds and
each load reads after its fence responds, so both loads cannot return the old
value. The window model alone cannot see this, because it needs the order of
two unknown instants.

Errors and Final Image
----------------------

A reserved atomic opcode, and a system-coherent or uncached access to a
managed block, must complete with an error and change nothing. Any other error
response fails the check unless the test marked the line with
``taint_line`` for an injection. After the final flush-all command, every
byte that a test touched must hold in memory the value of a write that no
other write is known to follow.

Pruning
-------

A load check costs time in proportion to the history of each of its bytes,
so the model prunes what no later check can use. Every 1,024 checks it
removes the following:

* Message-passing bounds of a wavefront whose start is older than every read
  of that wavefront still to be checked. Only the newest release of each
  writing cluster among them is kept, because it covers the others.
* The oldest entries of a byte's history once each of them was visible before
  the acceptance of an anchor of every class of reader. The classes are the
  loads of each of the eight clusters and, as one class, back-end reads and
  atomics. An anchor is a write that is a lower bound of every read of its
  class accepted from the oldest request still open: a store of that cluster,
  a write bounded in memory for an uncached byte, a write visible before the
  oldest latest acquire of all 64 wavefronts of the cluster, or for the last
  class any write visible at the point of coherence.

A pruned entry is below the lower bound of every later read, so it can no
longer be returned, and the bound it would add is covered by the anchor. The
entries stay in memory and are only skipped, so the chains of atomics and the
own reads that point at them still resolve, and an entry is pruned only with
the writes its atomic chain reads. The values of pruned entries are kept, so
a value is still taken as unique only when no pruned entry held it. Pruning
needs the memory type of each chunk, and a pruned chunk that is later
accessed with another memory type fails the run. The release that a write
observes is recorded with the write when it is accepted, and a release walks
only the writes it can still bound, so neither walks the cluster's whole
past. The plusarg ``+no_prune`` turns pruning off for comparison.

Bus-Functional Models
=====================

Each model is a SystemVerilog module with tasks, driven by the testbench
through its functions. Random idle cycles and response back-pressure are set
per instance. The models are listed below.

.. table:: Bus-functional models

   =====================  =====================================================
   Module                 Behaviour
   =====================  =====================================================
   ``thb_core_bfm``       One cluster. Queues loads, stores, atomics and fences
                          per wavefront, keeps program order per wavefront,
                          holds a wavefront behind a fence, load-acquire,
                          store-release or atomic with acquire or release
                          until it responds, allocates 512 tags, drives
                          ``s_core_rsp_ready`` independently of its requests
                          and reports latency per request.
   ``thb_zb_bfm``         One depth back end. Sector, chunk, line and block
                          reads and writes, write beats in request order
                          independently of the request channel, unique tags,
                          and checks of beat indices, the last flag, the empty
                          half of a sector read and the response kind.
   ``thb_apb_bfm``        APB4 host with strobes and a random ``PPROT``. Fails
                          when ``PREADY`` is low in an access phase.
   ``thb_axi_mem``        Memory model of the memory interface, one per port,
                          with back-pressure, latency, stalls and holds. It
                          performs every AXI5 atomic form (store, load, swap
                          and compare, little-endian, 32 and 64 bits) when its
                          write beat arrives, returns the old value on R for
                          the load, swap and compare forms, and stores poison
                          per 64-bit granule. It fails on another transaction
                          with the ID of an open atomic.
   =====================  =====================================================

Requests queued while reset is asserted are driven before it ends, so the
first cycle after reset always carries an access.

The checkers ``thb_core_port_chk`` and ``thb_zb_port_chk`` are bound to the
cluster and back-end models. They check that a request or write beat is held
unchanged until it is accepted, that no tag is reused before its response,
that a back-end address is aligned to its size, and that response ready is
never low for more than 64 cycles while a response waits. The test also
counts the cycles in which response ready was high while a request was held
off (``port.rsp_ready_stalled``).

Tests
=====

Reference Model Test
--------------------

``tb_ref_model`` (``dv/unit/ref_model/``) feeds the model scripted histories
with known outcomes and checks that it accepts and rejects exactly those. It
covers the initial value, own and cluster stores, an unsynchronized reader,
own read, message passing at each scope with the flag old and new and with
the acquire before and after the release responded, a release fence then a
plain flag, the release that waits for an atomic, the release that sends other
wavefronts' stores, atomic counters with a repeated reply, a load of an
atomic's value that arrives before the atomic responds, store then atomic of
one wavefront, uncached load then store, host message passing at system and
agent scope, reserved opcodes and managed blocks, back-end reads before and
after a write acknowledgement, the final image, every atomic opcode at both
sizes, the store-buffering rule and the slice hash.

Top-Level Test
--------------

``tb_top`` (``dv/top/top/``) drives ``thb_top`` with eight cluster
models, eight back-end models, the APB host and four memory models. Each
memory model holds the lines its port carries, so the testbench reads,
writes and faults an address in the model of its port: a metadata line in
the model of the slice that owns it, and every other line in the model of
its slice (interface datasheet, Section 2). Every
response goes through the reference model, and a mismatch prints the case and
the byte's history and ends the run. Checks that leave the model sound, such
as register values and the ready rule at reset, print ``CHECK FAILED`` with
the check's name and fail the run at its verdict, so the later phases still
run (Verdicts and Known Failures).

The test is built once and run in groups of phases chosen with
``+group=NAME`` (several may be given, separated by commas). Every group
starts with the reset phase. The file ``runs`` beside the test names one run
per group, and the test runner reports each as ``top.LABEL``. The
plusarg ``+trace=ADDR`` (hexadecimal) prints every cluster request accepted
to the chunk of that byte, the memory value read at its first touch, and
every AXI write and read beat that covers it.

CI runs seed 1 of each run with the lengths given in ``runs``, which are
shorter than the defaults. The phases and checks are the same at either
length, and a run started by hand without the length plusarg takes the
default. ``+traffic=N`` sets every random phase of a run to N requests per
cluster. The lengths are listed in the following table.

.. table:: Run lengths of the top-level test

   ==================  ========================  ==========  ===============
   Run                 Plusarg                   CI          Default
   ==================  ========================  ==========  ===============
   ``raw``             ``+traffic``              150         4,000 and 3,000
   ``litmus``          ``+litmus_rounds``        2           4
   ``atomic``          ``+traffic``              50          1,500
   ``maint``           ``+traffic``              150         1,500
   ``depth``           ``+depth_pressure``       8,192       36,864
   ``errors``          ``+injections``           40          200
   ``resets``          ``+traffic``              150         600
   ``sector_traffic``  ``+sector_ops``           150         300
   ``reset_pulse``     ``+traffic``              20          150
   ==================  ========================  ==========  ===============

The runs ``targets``, ``regs``, ``scrub``, ``hazards``, ``sector_ecc``,
``meta_flush_fail``, ``meta_lost``, ``evict_ce`` and ``merge_ce`` have no
length plusarg.
The groups are listed below.

.. table:: Phase groups of the top-level test

   ===================  ================================================  ==============
   Run                  Phases                                            Needs
   ===================  ================================================  ==============
   ``raw``              Registers, directed operations, depth traffic,    Raw path
                        review cases, random traffic with back-pressure,
                        reset in traffic, random traffic, read-back
                        image
   ``targets``          Targets                                           Raw path
   ``litmus``           Litmus                                            Atomic unit
   ``atomic``           Memory model atomics, directed atomics, release   Atomic unit,
                        after an atomic, memory atomics, random traffic   AXI5 atomics
                        with atomics, read-back image                     in the memory
                                                                          interface
   ``maint``            Random traffic, final image                       Maintenance
                                                                          engine
   ``maint_cmds``       Maintenance commands in random traffic, fast      Maintenance
                        clear with a read and a store, decompress in      engine,
                        place, final image                                compression
   ``litmus_delays``    Litmus with random delays on every client and     Atomic unit,
                        memory port, counters at every scope and memory   AXI5 atomics
                        type                                              in the memory
                                                                          interface
   ``release_race``     A system-scope store-release from one cluster     Atomic unit,
                        and an agent-scope atomic add from another on     AXI5 atomics
                        one line, issued 0 to 5 cycles apart, on          in the memory
                        agent-coherent and system-coherent pages. The     interface
                        old value the atomic returns and the final value
                        read after a system acquire must show one order
   ``hazards``          The seven directed hazard cases of the section    Atomic unit,
                        on the hazard run below                           AXI5 atomics,
                                                                          RAS unit
   ``mtype_merge``      Loads and stores of two memory types to one       Depth
                        chunk of a managed block or of an agent-coherent  compression
                        page, in five directed cases and a random phase
                        (memory type merge run below)
   ===================  ================================================  ==============

The phases are listed below.

.. table:: Phases of the top-level test

   ======================  ====================================================
   Phase                   Stimulus and checks
   ======================  ====================================================
   Reset                   Reset with random initial state, a cluster load and
                           a back-end read offered in the first cycle after
                           reset, an APB read of ``ID`` in that cycle.
                           ``STATUS.INIT_DONE`` within 1,024 cycles. No client
                           port is ready during reset, nor before the last
                           read of ``STATUS`` that returned ``INIT_DONE`` clear
                           (less one cycle, because ``PRDATA`` may be taken in
                           the setup phase).
   Registers               Every register's reset value, ``PSLVERR`` on
                           unmapped addresses, read-only registers, reserved
                           bits and byte strobes.
   Directed operations     At every memory type: fences at each scope and
                           semantics, loads, masked and empty-mask stores,
                           store-release and load-acquire at each scope.
   Depth traffic           Back-end sector, chunk, line and block reads and
                           writes with random strobes on blocks outside every
                           surface, cluster loads after an acquire, cluster
                           stores and a store-release followed by back-end
                           reads of every size, and back-end writes racing
                           cluster loads of the same block.
   Review cases            The top-level form of review findings 1 and 2 and
                           of every counterexample file, listed in the next
                           table.
   Litmus                  Message passing and fenced store buffering at each
                           scope and memory type with random idle cycles, then
                           atomic counters at each scope on agent-coherent
                           and system-coherent pages (system scope on
                           system-coherent pages left out). With
                           ``+litmus_delays`` (run ``litmus_delays``) every
                           cluster, back-end and memory channel gets random
                           idle and ready cycles and memory a random latency,
                           drawn again before every round, and the counters
                           run at all three scopes on all three memory types.
   Random                  Eight clusters and eight back ends over a small pool
                           of lines of every memory type, host writes to
                           system-coherent and uncached bytes, back-pressure on
                           every client and memory channel, random memory
                           latency. Atomics only in the ``atomic`` group.
   Reset in traffic        Three resets at random points of random traffic,
                           each followed by an access in the first cycle and
                           the register reset values.
   Read-back image         Two system releases and acquires on every cluster,
                           then a load of every touched chunk, each byte of
                           which must hold a write that no other write is
                           known to follow. System-coherent and uncached bytes
                           are also compared in memory.
   Targets                 The three figures of Section 5.
   Memory model atomics    Every AXI5 atomic form at both sizes on a spare
                           memory model driven by the testbench, against the
                           reference model's atomic arithmetic, with the old
                           value, ``RPOISON`` and the stored poison, then
                           poisoned plain writes read back.
   Directed atomics        Every atomic opcode at both sizes, agent and
                           workgroup scope, on agent-coherent and
                           system-coherent pages. Reserved opcodes must fail.
   Memory atomics          Every opcode as an AXI5 atomic on system-coherent
                           and uncached pages, and an exact counter.
   Final image             System release on every cluster, flush all, the
                           done interrupt status, and the memory image against
                           the model.
   ======================  ====================================================

The memory monitor also checks that every burst is INCR within 256 bytes,
carries the fixed attributes, goes to the port of its slice, and that
``BREADY`` is high outside reset. The one WRAP burst allowed, the upper-half
AtomicCompare, is recognised by the memory model's own ``upper_compare``
function, and its 256-byte bound is measured from the pair's base. A watchdog
ends the run at 3,000,000 cycles (``+watchdog=N`` sets another count, 0 turns
it off), and a hang check ends it when no response arrives for 50,000 cycles.

Every atomic on a system-coherent page, at any scope, is performed in
memory (interface datasheet, Section 4). The reference model therefore
bounds its read part by every write in memory before it was accepted and
places its write in memory at its response. The litmus counters on
system-coherent pages must end exact in memory without a flush, and each
such atomic must reach the memory port as one AXI5 atomic.

The review cases are reached as shown below. Where a case needs an internal
hold that the ports cannot give, the test sweeps the timing instead.

.. table:: Review cases at the top level

   ======================================  ======================================
   Case                                    Task
   ======================================  ======================================
   Finding 1, ``l2tag_victim_wbb_match``   ``case_victim_rereads``: two dirty
                                           lines of one set, sixteen misses
                                           evict them with write responses held,
                                           another cluster reads the victim
   Finding 2, ``scope_noinstall_merge``    ``case_noinstall_merge``: delayed
                                           fill, own store, own load, four
                                           timings
   ``scope_release_atomic``                ``case_release_atomic``: swap with a
                                           delayed fill, then a store-release
   ``scope_release_other_wave``            ``case_release_other_wave``: idle
                                           timer at its largest value
   ``scope_acquire_flip_order``            ``case_acquire_flip``: host writes,
                                           system acquire with a load of another
                                           wavefront zero to three cycles later
   ``scope_old_generation_fill``           ``case_old_generation``: held fill
                                           across two system acquires
   ``l2tag_fill_merge``                    ``case_fill_merge``
   ``l2tag_no_way_parks``                  ``case_no_way`` with every way pending
   ``l2tag_park_behind``                   ``case_no_way`` with the store behind
                                           the parked load
   ``l2tag_uncached_read_visible``         ``case_uncached_read_visible``
   ``l2tag_uncached_write_wbb_match``      ``case_uncached_write_match``
   ======================================  ======================================

Two top-level cases have no model counterexample behind them and are written
out as ``top_reset_first_cycle`` and ``top_victim_reread`` beside the other
case files.

The memory model reads its data when a read beat leaves, so the held fill of
``scope_old_generation_fill`` returns the host's new value and that case does
not reproduce the stale fill itself. The ``l2tag_park_behind`` case also
checks that the parked load does not return its own cluster's later store,
which the case file expects and Section 5 does not state.

Cover Points
------------

Each group counts the cover points below that belong to it and fails if any
of them is not hit. The ``raw`` group covers loads, stores and fences with
the rules that need no atomic, ``litmus`` covers message passing, the acquire
rules and the atomic chain, and ``atomic`` covers every atomic bin with the
atomic rules and the two error points.

.. table:: Cover points

   ==============================  ===========================================
   Name                            Meaning
   ==============================  ===========================================
   ``opO.scopeS.mtypeM``           every operation at every scope and memory
                                   type (fences at one type)
   ``opO.semE``                    every operation with every semantics
   ``amoN.sizeZ``                  every atomic opcode, reserved ones included,
                                   at 32 and 64 bits
   ``rule.*``                      every lower and upper bound of the model
                                   applied at least once
   ``error.expected``              a request the model expects to fail
   ``error.required``              an error response the model required
   ==============================  ===========================================

The same-address cases of Section 5.3 of the interface datasheet map to the
rules as follows: two clusters on one line to the random phase, store then
load to ``rule.own_store``, store then atomic to ``rule.own_atomic`` and the
store-then-atomic ordering, atomic then load to ``rule.own_atomic``, two
atomics to ``rule.atomic_chain`` and the counters, acquire with fills in
flight to ``rule.acquire`` and ``case_acquire_flip``, system acquire with a
fill in flight to ``case_old_generation``, uncached load then store to
``rule.uncached_upper``, and back-end write with a cluster load to
``rule.back_end_read`` and the random phase. Maintenance during traffic and
fast clear are covered by the ``maint_cmds`` run below.

Maintenance Run of the Top-Level Test
-------------------------------------

The ``maint_cmds`` run gives every maintenance command while all eight
clusters and back ends send random traffic, with back-pressure on every port.
Before each command the traffic is stopped and every cluster releases at
system scope, so every earlier store is at the L2. Traffic then starts again
and the command is written 50 to 350 cycles later. Once it is done and the
traffic has drained, every unmanaged byte in the command's range that was
not written after the release is compared in memory against the model. The
steps are listed below.

.. table:: Steps of the maintenance run

   ========================  ==================================================
   Step                      Stimulus and check
   ========================  ==================================================
   Flush range               Half of the agent-coherent pool, at a random
                             line. Memory of the quiet bytes in the range.
   Flush all                 Memory of every quiet byte.
   Invalidate range and      With loads and back-end reads only, after a
   all                       flush all at rest, because the model cannot tell
                             which dirty bytes an invalidate drops. Memory is
                             unchanged and every read is checked by the model.
   Fast clear                A D24 surface of 4 by 4 blocks is written, then
                             cleared while a back-end read of one block and
                             a 4-byte store-release into it are sent right
                             after the command (review finding 17). The read
                             must return the clear value or the store in
                             every byte. Then every block is read back, and
                             after a flush all every code is CLEAR except
                             the stored block's, which is the reference
                             codec's choice.
   Decompress in place       The surface is written again and flushed, its
                             codes checked, then command 6 over the surface
                             in traffic. After a flush all every block must
                             hold code RAW and its data in memory, and reads
                             back.
   Final image               Flush all, memory of every unmanaged byte.
   ========================  ==================================================

The rounds of flush and invalidate steps default to two (``+maint_rounds=N``).
The model sees a fast clear as a host write of the clear value to every byte
of the surface at the command, so its own read checks accept the old value
as well. The fast-clear and decompress checks compare against the clear
value and the written blocks directly. An invalidate that drops dirty data
in traffic is not checked.

Hazard Run of the Top-Level Test
--------------------------------

The ``hazards`` run drives seven directed cases for ordering, atomic,
barrier and poison hazards found in review. Every expected value comes from
the reference model or from a rule of the interface datasheet, named with
each case below. Memory answers reads after 40 cycles and writes after 20
in this run, so that the serialized memory atomics fit the CI budget, and
the fill and response holds come from the memory models' stall rules and
channel holds. The model's mismatches are collected per case instead of
ending the run, and the run prints ``HAZARD NAME PASSED`` or ``HAZARD NAME
FAILED`` for each case and a summary at the end. A failed case fails the
run. ``+hazard_only=NAME`` runs one case alone. CI runs seed 1 of the
whole group, which took about 54,000 cycles and 136 s and 162 s of
processor time in two runs on a loaded host.

.. table:: Cases of the hazard run

   ==============================  ===================================================
   Case                            Stimulus and checks
   ==============================  ===================================================
   ``atomic_mid_fill``             Cluster 0 misses on a line whose fill is held for
                                   400 cycles, with an agent-scope or system-scope
                                   load. Clusters 1 and 4 add to one word of the line
                                   4, 40 or 160 cycles later, at agent scope. Once
                                   both atomics have responded, cluster 2 loads the
                                   line, then loads it again after an agent acquire,
                                   and cluster 3 loads it after a system acquire
                                   (system scope on system-coherent pages). Both
                                   acquired loads must return the initial value plus
                                   both operands (Section 5.2, acknowledged write).
                                   Twelve runs on agent-coherent and system-coherent
                                   pages.
   ``system_barrier_progress``     Clusters 0 to 6 keep their ports full of atomics
                                   (four open each) to eight lines of slice 1 on
                                   system-coherent pages, at agent and system scope.
                                   Cluster 7 sends three system-scope store-releases
                                   to lines of slices 3, 1 and 0. Section 4 bounds a
                                   system barrier by one deferral epoch and gives no
                                   cycle figure, so the bound is derived per release:
                                   it must respond at most 400 cycles after the last
                                   response among the stream atomics driven before
                                   the release plus 200 cycles, which are all the
                                   atomics that can have been decided in the epoch
                                   before the barrier's. The worst release latency is
                                   printed as ``hazard_release_cycles_worst``.
   ``atomic_timeout_quarantine``   ``MEM_TIMEOUT`` of 4 units. A system-scope atomic
                                   on a system-coherent line with the read data and
                                   write response channels of its port held for three
                                   timeouts must respond with an error (Section 8,
                                   memory timeout). The line is then quarantined as a
                                   failed write: an agent load, a system load, a
                                   store-release and an atomic to it must fail, the
                                   record queue must hold a timeout record of the
                                   slice with the line's address and nothing but
                                   quarantine hits besides, and the slice's
                                   quarantine table an entry for the line (Section
                                   10.4). After ``QUAR_CLEAR`` of that entry the same
                                   four accesses must succeed with the model's values
                                   and log nothing. Memory's bytes after the late
                                   responses are given to the model as a write by
                                   another agent, because memory may have performed
                                   the atomic.
   ``agent_atomic_system_page``    Six agent-scope atomics on system-coherent pages,
                                   four opcodes at both sizes, with and without the
                                   line cached and with each semantics. Each must be
                                   one AXI5 atomic at the memory port with no read or
                                   write of its line, memory must hold its result
                                   when it responds, and a system load-acquire after
                                   a system acquire and an agent load from other
                                   clusters must return it (Section 4).
   ``atomic_counters_one_slice``   Every cluster adds one to a counter on each of
                                   four lines of slice 2, four rounds on
                                   agent-coherent pages with the fill of line 0 held
                                   for 3,000 cycles, and two rounds on
                                   system-coherent pages with the write response of
                                   the first atomic to line 0 held as long. Every
                                   reply must be unique and every counter must end
                                   exact (Section 5.3), and every atomic to lines 1
                                   to 3 must respond before the hold ends, because
                                   an atomic waiting for its line holds back no
                                   other line (Section 4). Each cluster has at
                                   most four atomics waiting on line 0, inside
                                   that rule. No cycle bound is checked, because
                                   the datasheet gives none.
   ``poison_sector_store``         A line whose memory holds ``RPOISON`` in one
                                   granule of one sector has its fill held for 400
                                   cycles. A store of the whole sector (or of its
                                   whole chunk), as a store-release or as a plain
                                   store with a release fence, waits on that fill,
                                   which cluster 0's load of the other chunk, of the
                                   same chunk or the store itself starts. After an
                                   acquire, cluster 2's load of the chunk must return
                                   the stored bytes without an error, and after a
                                   flush of the line memory must hold them without
                                   poison (Section 8, a full-sector write clears the
                                   sector's poison). Seven runs.
   ``fence_after_l1_tag_parity``   A line in cluster 5's L1 gets its tag parity bit
                                   or one tag bit flipped. A fence follows, at
                                   workgroup, agent and system scope with release,
                                   acquire and acquire-release semantics, whose
                                   ignored address names another line of the same L1
                                   set (or is zero, with the line in set 0). Every
                                   record after the fence and after a later load of
                                   the line must be a corrected L1 tag record of
                                   cluster 5 with the line's set bits, never the
                                   fence's address, and with the line's whole
                                   address when only the parity bit was flipped.
                                   Where the fence leaves the line valid, the load
                                   must leave at least one such record.
   ==============================  ===================================================

Miss Runs of the Top-Level Test
-------------------------------

The runs ``misses``, ``stall`` and ``fill_order`` check misses in flight at
the block's ports. Memory answers reads after 192 cycles without jitter, the
latency of the memory the requirements name, and writes after 96. Every
response goes through the reference model as in every other run. The
``stall`` and ``fill_order`` runs also hold every open request to the
50,000-cycle bound of the error run's age watch.

The ``misses`` run streams line reads from all eight clusters and nothing
else. Each cluster loads both chunks of fresh agent-coherent lines and keeps
eight loads queued, so every line is one L1 miss and one L2 miss. The streams
of the clusters start 64 sets apart, so they never keep every way of one set
pending together. After a ramp of 1,500 cycles the run takes one window of
6,000 cycles (``+miss_window=N``) and prints three figures for each slice,
given in the table below, followed by ``MISSED`` where a figure falls short.
Every figure is printed before any check fails. The run also fails unless
every line was read from memory exactly once.

.. table:: Figures of the misses run

   ========================  ==============================================  =============
   Figure                    Measurement                                     Target
   ========================  ==============================================  =============
   Reads in flight           reads in flight at the slice's memory port, AR  at least 96
                             accepted to last R beat, averaged over the
                             window (``misses.reads_in_flight``)
   Memory port bandwidth     R beats of the slice's memory port times 64,    at least 57.6
                             per cycle of the window                         (90% of 64)
                             (``misses.memory_bytes_per_cycle``)
   Cluster port bandwidth    load response bytes at the cluster ports for    at least 57.6
                             lines of the slice, per cycle of the window
                             (``misses.cluster_bytes_per_cycle``)
   ========================  ==============================================  =============

The ``stall`` run holds the response ready of cluster 0, at ``s_core_rsp``
and at ``s_zb_rsp``, for about 2,900 cycles. The other clusters each keep four
loads queued, alternating a fresh line (an L2 miss) with one of 512 lines
that another cluster read before (an L2 hit, and an L1 miss because the
lines are twice the L1's size). Cluster 0 streams fresh lines of its own.
The run measures the other clusters' loads of their own lines in a window
of 2,500 cycles (``+stall_window=N``) before the hold and in one of the same
length during it. As the hold starts, cluster 0 loads eight shared lines and
its back end reads eight blocks. Once at least one shared line has been
fetched for cluster 0 (the run fails otherwise), every other cluster loads
one shared line and store-releases a word of another. The checks are listed
below.

.. table:: Checks of the stall run

   ================================  ============================================
   Check                             Rule
   ================================  ============================================
   ``stall.throughput_share``        loads of their own lines completed by the
                                     other clusters in the held window, at least
                                     0.9 of those in the free window
   Shared requests                   complete within 20,000 cycles of the
                                     release
   Held cluster                      its loads and block reads complete, with
                                     the model's data and no error, and take no
                                     response during the hold
   ================================  ============================================

The port checkers allow response ready low for at most 64 cycles while a
response waits. The held cluster breaks that rule on purpose, so the run
clears the checkers' count for that cluster while the hold lasts. The
interface datasheet lets responses return in any order, so the run checks
the values of the held cluster's reads and not their order.

The ``fill_order`` run takes two cases in each round, on a slice that
changes every round (``+fill_rounds=N``, four in CI, eight by default).

.. table:: Cases of the fill order run

   ========================  ====================================================
   Case                      Stimulus and checks
   ========================  ====================================================
   Load then store           A cluster with its response port held loads a
                             missing line and then stores to it from the same
                             wavefront, and loads 24 lines of the same slice
                             that another cluster brought into the L2, to use
                             up its response room. After 1,500 cycles the hold
                             ends. The load must return the line as memory held
                             it before the store (Section 5.2, a load never
                             returns a later store of its own cluster), and the
                             store must have been accepted during the hold.
   Read, read, write         Two clusters load one missing line, the second
                             with its response port held and its room used up
                             as above, and a third store-releases a word of the
                             line 20 cycles later. Each read must return a value
                             the model allows. The run prints which value each
                             read returned and whether the write was
                             acknowledged during the hold.
   ========================  ====================================================

Park Order Runs of the Top-Level Test
-------------------------------------

The runs ``park_drain`` and ``park_bursts`` check the order of the requests
to a system-coherent line while a plain atomic to it, decided as an AXI5
atomic, waits for the line's fill. Cluster 2 issues every request to a
fresh line of a system-coherent page, and memory answers every read and
write after 40 cycles without jitter. Atomics, store-releases and loads other
than the system-scope ones are of agent scope, and plain stores of workgroup
scope. The testbench logs each
request to the line as the cluster port accepts it. With one cluster and no
other writer that log is the line's coherence order (interface datasheet,
Section 5.1), so the run replays the stores and atomics of the log over the
line as memory held it before the burst. Every load and atomic also goes
through the reference model, whose mismatches are collected per burst
instead of ending the run. The run prints one line for each burst and fails
at its end if any check failed.

The ``park_drain`` run takes eight variants of one directed burst of 17
requests (``+park_variants=N``). A load of chunk 0 allocates the fill, and
three agent load-acquires and a plain store follow it. Six cycles later
comes a plain atomic add at offset 0x78, then eleven more requests from
waves 0 to 7. Among them are a store of wave 0 to chunk 0 (byte mask
0x1b7c8b0c8a57ec68), which the load-acquire behind it sends to the slice at
once, and three requests later a store of wave 6 to chunk 0 (byte mask
0x666e80d3aa2a5be1). Only plain stores follow, so no load, atomic or release
sends the second store's entry of the L1's write-combining buffer, and the
entry waits for its idle time. ``WCB_IDLE`` is 24 in variant 0 and grows by
10 in each variant, so the second store reaches the slice at points across
the replay of the slice's park list. On seed 1 the cluster port takes the
last two stores about 500 cycles after the others.

The ``park_bursts`` run takes 12 random bursts (``+park_bursts=N``). Each
burst comes from a seed of its own in a generator of the testbench, so the
bursts are the same on every run seed. A burst is 26 requests, handed to the
cluster model one a cycle, from waves 0 to 7: about 45% loads (a fifth of
them agent load-acquires and a fifth system-scope loads), 30% stores (a
quarter of them store-releases) and 25% atomics (a fifth of them with
acquire). The first request is a load, which allocates the fill, and the
fourth is a plain atomic. The cluster port accepts them as the L1 takes
them, over 370 to 1,240 cycles on seed 1. The checks of both runs are listed
below. A check prints ``CHECK FAILED`` followed by its name, with the prefix
``park_drain`` or ``park_burst``.

.. table:: Checks of the park order runs

   ===============  =========================================================
   Check            Rule
   ===============  =========================================================
   ``unanswered``   Every request of the burst is accepted and answered
                    within 4,000 cycles of the burst's first request. A burst
                    left open fails this check, is not checked further, and
                    is cleared by a reset before the next burst
   ``atomic``       Each atomic returns the bytes the replay holds just
                    before it (Section 5.2, atomic)
   ``memory``       After a system release from the cluster, memory holds
                    the bytes of the line that the replay ends with, so no
                    store is lost or performed out of its order
   ``model``        The reference model allows every load and atomic value
   ``error``        No request is answered with an error
   ===============  =========================================================

Seed 1 of ``park_drain`` takes about 6,200 cycles and 19 s of processor time
at ``-O1``, and seed 1 of ``park_bursts`` about 22,000 cycles and 71 s, both
on a loaded host.

Metadata Failure Run of the Top-Level Test
------------------------------------------

The ``meta_fail`` run checks that a metadata read that fails in transit
fails only the requests waiting on it (Section 8). Each of its six cases
programs a D24 surface of 16 by 4 blocks with compress enable, in an entry
of its own, and writes every block whole from the back ends. Most blocks are
planes, and one block in eight is CLEAR and one RAW. The case then flushes
all and invalidates all, so memory holds every code and the metadata cache
holds none. The codes in memory must match the reference codec's choice
(``setup``). Memory answers reads after 60 cycles and writes after 30.

``MEM_RETRY`` is then set to 0 and ``MEM_TIMEOUT`` to 3, and a back end
reads block B0, the first block of the surface. The read of B0's metadata
line gets ``SLVERR`` once, or is held at memory for 1,500 cycles, past the
timeout. B1 and B2 are the next two blocks of the same metadata line. The
cases and their checks are listed below. A check prints ``CHECK FAILED``
followed by its name, with the prefix ``meta_fail``.

.. table:: Cases of the metadata failure run

   ==========================  ================================================
   Case                        Stimulus
   ==========================  ================================================
   ``SLVERR``, B1 read         2,000 cycles after the failed read, with the
                               registers back at their reset values, a back
                               end reads B1 whole and a cluster loads its
                               third chunk
   Timeout, B1 read            As above, with the read held
   ``SLVERR``, B2 rewritten    2,000 cycles after the failed read a back end
                               writes B2 whole with a block whose code differs
                               from B2's old one. Flush all and invalidate all
                               follow, and every block of the line is read
                               whole by the back ends
   Timeout, B2 rewritten       As above, with the read held
   ``SLVERR``, B0 again        2,000 cycles after the failed read a back end
                               reads B0 whole and a cluster loads its third
                               chunk. A back end then writes one whole sector
                               of B0 (32 bytes at B0 + 32), flush all and
                               invalidate all follow, and two back ends read
                               B0 whole, one after the other
   Timeout, B0 again           As above, with the read held
   ==========================  ================================================

.. table:: Checks of the metadata failure run

   ====================  ========================================================
   Check                 Rule
   ====================  ========================================================
   ``setup``             Every code of the line in memory is the reference
                         codec's choice for its block
   ``first_read``        B0's read is answered with an error
   ``record``            The failed read leaves exactly one uncorrected record,
                         of source 7 after ``SLVERR`` or source 9 after the
                         timeout, and nothing more is logged once memory answers
   ``later_read``        The back-end read and the cluster load of B1 return the
                         data last written, without an error
   ``codes``             After the second flush the metadata line in memory holds
                         the codes it held before the failed read, with B2's
                         nibble replaced by the reference codec's code for B2's
                         new data
   ``line_read``         Every block of the line returns the data last written,
                         without an error
   ``model``             The reference model allows every value returned
   ``b0_read``           The back-end read and the cluster load of B0 after the
                         failed read return the data last written, without an
                         error
   ``b0_sector_write``   The sector write is answered without an error
   ``b0_memory``         After the flush, no granule of B0 in memory carries
                         poison, and the reference codec decodes memory's payload
                         of B0 with B0's code in memory to the block with its new
                         sector
   ``b0_sector_read``    Both reads of B0 after the flush return the block with
                         its new sector, without an error
   ``b0_record``         Nothing is logged after the record of the failed read
   ``b0_model``          The reference model allows every value returned in the
                         B0 cases
   ====================  ========================================================

Seed 1 takes about 57,000 cycles.

Lost Metadata Line Run of the Top-Level Test
--------------------------------------------

The ``meta_lost`` run checks that a metadata line whose every read fails ends
as a failed write after the programmed retries (Section 8). Each of its six
cases programs a D24 surface of 16 by 4 blocks with compress enable, in an
entry of its own, writes every block whole from the back ends as in the
``meta_fail`` run, and then flushes all and invalidates all. Memory answers
reads after 60 cycles and writes after 30.

The case then sets ``MEM_TIMEOUT`` to 4 and ``MEM_RETRY`` to the case's
value, and memory answers every read of the first metadata line of one slice
with the case's response, while writes are answered normally. Two plane
blocks of that line are written whole by the back ends, one with a CLEAR
block and one with a RAW block, so that both codes change. Flush all
follows. The testbench counts every read burst that covers the line at the
slice's memory port, retries included. After the flush an invalidate all
drops the blocks, so the later reads need their codes. The cases are listed
below.

.. table:: Cases of the lost metadata line run

   ========  ==============  ========================
   Surface   Response        ``MEM_RETRY``
   ========  ==============  ========================
   2         ``DECERR``      0
   3         ``SLVERR``      0
   4         ``DECERR``      1
   5         ``SLVERR``      1
   6         ``DECERR``      2
   7         ``SLVERR``      2
   ========  ==============  ========================

The slice of a case is its surface number modulo 4. The bound of 20,000
cycles on the flush is about five times the time the same flush took before
a failed metadata fill kept its written codes. The bound of four quarantine
hits allows the code write of each written block, when it arrives after the
line is given up, to meet the quarantine gate on its fill and again on its
re-read. A check prints ``CHECK FAILED`` followed by its name, with the
prefix ``meta_lost``. The checks are listed below.

.. table:: Checks of the lost metadata line run

   ======================  ======================================================
   Check                   Rule
   ======================  ======================================================
   ``flush_done``          Flush all is done within 20,000 cycles. When it is
                           not, memory answers the line again so that the run can
                           go on, and a flush still not done 100,000 cycles later
                           stops the run
   ``flush_status``        Flush all ends with ``MAINT_STATUS`` 0x6 (done, failed
                           write)
   ``line_reads``          At most 2 x (1 + ``MEM_RETRY``) reads of the line
                           reach memory from the first write to the end of the
                           case
   ``quiet``               No read of the line reaches memory in the 2,000 cycles
                           after the flush is done
   ``record``              Every record names the line (address bits 39:7): one
                           or two uncorrected source 7 records, at most 2 x
                           ``MEM_RETRY`` corrected ones of the retried attempts,
                           and at most four uncorrected quarantine hits (source
                           11). No record is dropped
   ``count``               ``CE_COUNT`` and ``UE_COUNT`` equal those records, so
                           ``UE_COUNT`` is at most 6 and ``CE_COUNT`` at most 2 x
                           ``MEM_RETRY``
   ``quarantine``          An entry of the slice's quarantine table names the
                           line
   ``invalidate``          The invalidate all that follows ends with
                           ``MAINT_STATUS`` 0x2 within 20,000 cycles
   ``other_read``          Every block whose code is held by another slice
                           returns the data last written, without an error
   ``later_read``          A read of either written block is answered with an
                           error. The message tells whether it returned the new
                           data or other data
   ``gate``                Those reads send no read of the line to memory
   ``late_record``         During those reads, only quarantine hits of the line
                           are logged
   ``setup_record``,       Nothing is logged while the surface is set up, during
   ``invalidate_record``,  the invalidate, or while the case restores the
   ``end_record``          registers
   ``model``               The reference model allows every value returned
   ======================  ======================================================

Seed 1 takes about 58,500 cycles. In each of its cases the flush all is done
1,704 cycles after it is written.

Memory Type Merge Run of the Top-Level Test
-------------------------------------------

The ``mtype_merge`` run checks that every access acts by its own memory type
while an access of another type from the same cluster to the same line is
still open in the L1 (interface datasheet, Memory Types and Scopes and Depth
Surfaces). A D24 surface of 4 by 2 blocks with compress enable is programmed
in entry 1, every block is written whole by a back end, and a flush all
leaves each block compressed in memory, so every block is managed. Cluster
2 then drives the five directed cases below, each on a chunk of its own.
The wavefronts of a case take an agent acquire first, so the back-end
writes bound every load. The requests of a case are queued together, so the
cluster port takes them in consecutive cycles when the L1 is ready, and the
run prints the cycle of each. The partial mask is 0x0b0d1e600b27d1f0 and
store data is random. In these cases a system-coherent store is of system
scope and an agent-coherent one of agent scope.

.. table:: Cases of the memory type merge run

   ======================  =================================================
   Case                    Stimulus
   ======================  =================================================
   ``system_store_first``  Chunk 1 of block 0: a system-coherent plain store
                           of all 64 bytes from wave 1, then an
                           agent-coherent plain store with the partial mask
                           from wave 2. Then an agent release of every
                           cluster, a flush all and a back-end read of the
                           block
   ``agent_store_first``   Chunk 2 of block 1, from wave 3: the
                           agent-coherent store with the partial mask, then
                           the system-coherent store of all 64 bytes. Then
                           an agent release of wave 3, a back-end read of
                           the block and a flush all
   ``system_load_first``   Chunk 3 of block 2, from wave 4: a
                           system-coherent load of agent scope, then an
                           agent-coherent load. The block is not cached
                           after the flush, so the second load arrives while
                           the first one's miss is open
   ``agent_load_first``    Chunk 3 of block 3: the same two loads in the
                           other order
   ``system_release``      Chunk 1 of a line of an agent-coherent page, from
                           wave 5: the agent-coherent store with the partial
                           mask, the system-coherent store of all 64 bytes,
                           then a system release of wave 5
   ======================  =================================================

In both store cases the block must end with the agent-coherent store's
bytes over its written data and nothing of the system-coherent store. In
both load cases the system-coherent load completes with an error and the
agent-coherent load returns the block's data without one. In
``system_release`` memory must hold the system-coherent store's 64 bytes
when the release responds. Memory is read in the cycle the wait for the
response returns, at most one cycle after the response is taken.

The random phase that follows sends 300 requests (``+mtype_ops=N``) from
waves 0 to 5 of cluster 5 to the eight chunks of blocks 4 and 5 and to the
four chunks of two lines of an agent-coherent page. Half of them are
stores, a quarter of those with all 64 bytes and the rest with a random
mask, and half are loads. Half of the requests are agent-coherent, and the
others are system-coherent or uncached on the managed blocks and
system-coherent on the plain page. Agent-coherent stores are of workgroup
or agent scope and the others of system scope. Loads of the plain page are
of agent scope, because a system-scope load of a system-coherent byte is
performed in memory, where an agent-coherent store of the same byte need not
be yet.
After every 24 requests the phase waits for their answers, an agent release
of a random wavefront sends every WCB entry of the cluster to the L2, and a
back end reads both blocks. An agent release of every cluster and a flush
all end the phase. One cluster is the only writer and its model sends each
batch in order, so the expected image of a managed block is its written data
with the agent-coherent stores over it in the order they were queued.

A check prints ``CHECK FAILED`` followed by its name, with the prefix
``mtype_merge`` and the case name (``random`` for the random phase). The
checks are listed below.

.. table:: Checks of the memory type merge run

   ======================  ======================================================
   Check                   Rule
   ======================  ======================================================
   ``setup.flush``,        Flush all is done within 400,000 cycles with
   ``C.flush``             ``MAINT_STATUS`` bit 2 clear
   ``C.memory``            After the flush, the block's code and payload in
                           memory decode through the reference codec to the
                           expected image, and the model allows every byte.
                           In ``system_release``, memory holds the
                           system-coherent store when the release responds
   ``C.backend``           A back-end read of the block returns the expected
                           image without an error
   ``C.error``             A system-coherent or uncached load of a managed
                           block completes with an error, and every other load
                           without one
   ``C.data``              An agent-coherent load of a managed block returns
                           the expected image's chunk
   ``C.release``           Every release completes without an error
   ``setup.model``,        The reference model allows every response and memory
   ``C.model``             byte. The mismatches of a case are reported as one
                           check with their number and the first of them
   ======================  ======================================================

Seed 1 takes about 11,200 cycles and 21 s of processor time at ``-O1``.

Depth Run of the Top-Level Test
-------------------------------

The same testbench runs the depth phases when it is started with ``+depth``
(run label ``depth``). They check the depth surfaces of the interface
datasheet at the ports, with expected values taken only from the reference
model and the reference codec ``thb_zcodec_ref_pkg``. After the reset phase
the run goes through the phases below and does not run the raw-path phases.

.. table:: Depth phases

   ======================  ====================================================
   Phase                   Stimulus and checks
   ======================  ====================================================
   Set-up                  Sixteen surface entries written over APB and read
                           back. Nine compressed round-trip surfaces of 4 by 4
                           blocks (D16, D24 and D32F, each with small, medium
                           and large triangles), one D24 surface with
                           compression disabled, three latency surfaces of
                           16 by 2 blocks and three codec-rate surfaces of
                           pitch 16, placed apart from the others: D24 and
                           D32F read surfaces of 5,632 blocks and a D16 write
                           surface of 11,264. The metadata of every surface
                           is zeroed in memory before first use, so every
                           block starts as RAW.
   Round trip              Two layers of triangles rasterized by
                           ``thb_zraster_pkg`` and written by random back ends
                           as blocks, lines, chunks or changed sectors, the
                           second layer after the first is acknowledged,
                           while every cluster loads other lines. Then loads
                           of other lines push the surfaces out (36,864 lines,
                           1.125 times the L2, or the count given by
                           ``+depth_pressure``), and a flush all writes back
                           the rest and the metadata.
   Codes                   For every block, the code in the metadata line at
                           the datasheet address against the reference
                           codec's choice for the block's final contents
                           (RAW where compression is disabled), the first k
                           sectors against the reference payload bit for bit,
                           and the reference decode of memory against the
                           block.
   Read back               An agent acquire on every cluster, then every block
                           read by a back end at a random size and every chunk
                           loaded through a random cluster's L1, each value
                           checked by the model and against the block.
   Corner edge             A D24 tile split along its diagonal from UL to LR,
                           built by hand so that only d = 1 gives monotone
                           break points, and its mirror image, split from UR
                           to LL, where only d = 0 does. The reference codec
                           must choose P2_8X8 with that d and break points
                           a(j) = 7 - j, and its fit with the other d must
                           fail. Each is written, flushed by range and read
                           back, and after a flush all its code and payload
                           in memory are checked.
   Metadata miss           A flush all and an invalidate all, so that the
                           metadata cache holds no line. Then the metadata
                           read of a super-tile held 2,500 cycles in the
                           memory model, a whole-block write to one of its
                           blocks and a read of another, and a flush of the
                           written block's range started while the read is
                           held. The block's write-back must reach memory.
   Replacement during      As above on another surface, but 32 cluster loads
   metadata miss           to lines of the block's L2 set and slice push the
                           dirty block out while the metadata read is held.
                           The block's write-back must reach memory. The
                           block's code and payload after a flush all, and a
                           read back.
   Eviction during         As the replacement case on a D32F latency
   metadata miss and       surface. Once the set loads are done and the
   fast clear              block's write is acknowledged, with the metadata
                           read still held, a fast clear of the surface.
                           Then a back-end read of the evicted block
                           and a one-sector write to a third block. The
                           evicted block's write-back must reach memory, the
                           read taken before the command must return the old
                           data or the clear value in every byte, the read
                           taken after it the clear value. After a flush all
                           every block of the surface must be CLEAR but the
                           written one, which must hold the reference code of
                           the cleared block with its sector, and the three
                           blocks are read back.
   Metadata timeout        A flush all and an invalidate all. Then
                           ``MEM_TIMEOUT`` of 4 units and no retry, the
                           metadata read of a super-tile held 3,000 cycles,
                           back-end reads and cluster loads of four of its
                           blocks. Every request must end with an error, and
                           the error queue must hold a memory timeout record.
   Surface entry rewrite   A new layer of a D24 surface written as blocks,
                           lines or chunks and acknowledged, so every block
                           is dirty in the L2 with no traffic in flight,
                           then each register of
                           its entry written again with its own value, a
                           flush of the surface range, the code check and a
                           read back. The same with compress enable cleared,
                           where every block must be stored RAW with code
                           RAW, and again with it set, where every block must
                           take the reference codec's code.
   Figures                 Compressed fill latency, block read latency and
                           codec rate, as given in the targets table.
   Final codes             Flush all, then the code check of every surface
                           written after the round trip.
   Wrong memory type       A system-coherent load, an uncached store-release, a
                           system-coherent atomic and an uncached load to a
                           managed block. Each must end with an error, and the
                           block must read back unchanged.
   ======================  ====================================================

A compressed fill sample counts only when the load read the block's surface
at a memory port and did not read its metadata line, so a fill that hits in
the L2 or misses in the metadata cache is a failure, not a figure. The same
rule holds for a block read sample.
The suite runs the depth phases with 8,192 lines of pressure to stay within
its run time limit.

The run prints, for every surface, the blocks of each code, the bytes stored
(k sectors a block) against raw and the bytes written and read at the memory
ports. It runs every phase, the wrong memory type case included, whatever
checks failed, and fails at its verdict when any depth check failed or any
of the cover points below was not hit. A model mismatch stops it at once.

.. table:: Depth cover points

   ====================================  ==========================================
   Name                                  Meaning
   ====================================  ==========================================
   ``depth.grainG``                      blocks written as blocks, lines, chunks
                                         and changed sectors (G = 0 to 3)
   ``depth.read_back``                   a block read back both ways
   ``depth.corner_edge``                 the corner edge block written and read
   ``depth.corner_edge_d0``              the mirror corner edge block written and
                                         read
   ``depth.evict_during_meta_miss``      a flush started while the held metadata
                                         read was outstanding
   ``depth.replace_meta_miss``           the set loads taken while the held
                                         metadata read was outstanding
   ``depth.evict_meta_miss_fast_clear``  the fast clear started after the set
                                         loads, while the held metadata read was
                                         outstanding
   ``depth.meta_timeout_done``           every request of the timeout case done
   ``depth.rewrite_same``                the surface flushed and checked after
                                         its entry was written with its own
                                         values
   ``depth.rewrite_raw``                 the surface flushed and checked after
                                         compress enable was cleared
   ``depth.rewrite_compress``            the surface flushed and checked after
                                         compress enable was set again
   ``depth.d16_jump``                    D16 blocks with full-range jumps in each
                                         half written and checked
   ``depth.fill_latency``                a compressed fill measured
   ``depth.block_read``                  a block read measured
   ``depth.codec_rate``                  the codec rate measured
   ``depth.code.F.C``                    the reference chose code C for a block
                                         of format F (reported, not required)
   ====================================  ==========================================

Every format must also have at least one round-trip block whose reference
code is not RAW, so a run on blocks that do not compress cannot pass.

The set-up and one phase can be run alone with ``+depth_only``:
``rate`` for the codec rate walk, ``fill`` for the compressed fill and block
read samples and ``rewrite`` for the surface entry rewrite. Such a run checks the codes of
the surfaces it wrote and the cover points of its phase, and prints which
phase it ran before its result. The suite always runs every phase.

.. code-block:: sh

   build/top/obj/Vtb_top +verilator+rand+reset+2 +verilator+seed+1 +seed=1 \
       +group=depth +depth_only=rate

Error, Register, Scrubber and Reset Runs
----------------------------------------

Four more groups of the top-level test check the RAS side of the block at
its ports: ``regs``, ``errors``, ``scrub`` and ``resets``. Expected register
values come from the register header ``include/thb_regs.h`` and Section 10
of the interface datasheet, and every data value from the reference model.

Errors are injected through the RAM wrappers. The test finds the entry of a
line from the field layouts of the unit datasheets (L1 tag and data, L2 tag
bank and row of a set, L2 data bank ``{way[0], A[6]}`` and row ``{set,
way[3:1]}``, metadata tag and data row ``{set, way}``) and flips one or two
bits of one codeword. A metadata data flip goes into any word of a line, and
the probe reads another block whose code is in the same line, because an
access checks all eight words (metadata cache datasheet, Section Errors). A
write-back buffer row is found by its line's data among the rows written since
a snapshot, during a flush of both lines of a block that is held at the AW
channel. Every 64-bit word of such a line holds its own address and the
serial of the injection, so no row of another line can match. The flip goes into a line whose write is not the one waiting in the
AW register, because the W path has already read the rows of that write
(memory interface datasheet, Section 4.3). Traffic write-backs of the slice
wait behind the hold and can time out, so once the hold has lasted half the
shortest timeout the slice is marked in the model until the round's reset
(known issues). Memory faults come from the memory
models: ``SLVERR`` and ``DECERR`` on every attempt (``MEM_RETRY`` plus one),
``RPOISON`` from stored poison, a stall of three timeouts, and a reserved code
written into a block's metadata in memory. A fill can also be held at
memory until the test releases it. The same faults hit the reads of a
metadata line, the write-back of a dirty line, and a system-scope atomic on
a system-coherent line, which memory performs as an AXI5 atomic. An atomic
fault hits its one attempt, and an atomic timeout is a write response held
for two timeouts. A reserved code or a metadata read fault goes into a
second surface of 4,096 blocks (eight metadata groups), into a metadata line
that no access has fetched since the last reset, because a line already in
the metadata cache would never read it. A line that may legitimately fail is
marked in the model, which then accepts an error response for it but still
checks every value returned without one. A tag double-bit error marks its L2
set and an overflow its slice, and a metadata double-bit error marks every
block of its slice.

A memory write armed to fail is marked in the model from the time it is
armed until the flush that wrote it back is done. The model accepts an error
response for any system release whose time from acceptance to response
overlaps such a mark, because the barrier of that release may have waited
for the write. It then counts the release as an agent release, treats a
failed store-release or atomic as not performed, and fails any value it
wrote.

Memory may have performed an atomic that timed out or returned poison, so
the test then tells the model the atomic's bytes in memory as a write by
another agent.

The arrays without parity or ECC are not injected: the L1 MSHR
merged-request RAMs, the L1 write-combining buffer data RAM, the scope
acquire RAM and the depth fill payload RAM. No
datasheet claims protection for them, and a flip there would be silent data.
The slice response hold RAM and response queue are coded, and their flips
are made by the slice run ``rsp_ecc`` (L2 Slice Datasheet, Verification).
The L2 wait-data RAM is coded as well, and its flips are made by the slice
run ``wait_ecc`` only. The L2 trackers and the L1 MSHR entries themselves are
flops.

A metadata tag double-bit error drops the way (metadata cache datasheet,
Section Errors). The case first writes one block with a single depth value
and flushes it, so that the block is stored compressed under a new code,
and then reads that block after the flip. The flush's metadata walk writes
the metadata line back before the flip, so the line is clean when its tag
is lost (known issues). The model accepts an error for the block but fails
any value other than the written one. The record is matched on the unit and
the set bits ``A[13:8]``, because a metadata walk of another lane's flush
can find the entry first and logs only its set.

During the error run the model holds its mismatches instead of ending the
run. Each one is reported as a silent corruption (a value the model does not
allow, or data where an error response was required) or as a false error (an
error response on a line the test did not mark), and the run goes on. The
hang check of the test sees any response as progress, which the random
traffic always supplies, so the error run also fails any request that stays
open for more than 50,000 cycles.

The groups are listed below.

.. table:: RAS groups of the top-level test

   ==========  ===============================================================
   Run         Stimulus and checks
   ==========  ===============================================================
   ``regs``    Reset values of every register of the header. Ones, zeros and
               each byte strobe alone on every RW register, read back under
               its field mask. Writes to RO, W1C and write-to-clear registers
               with nothing to clear. ``PSLVERR`` on 20 unmapped addresses
               for reads, writes and empty writes, which change no register.
               The surface table written with distinct values and read back.
               ``irq`` and ``IRQ_STATUS`` bit 3 from an invalidate-all
               command, with the enable and W1C clear. One corrected L1
               parity error seen in the counters, the first-error record and
               the record queue, then 40 more for the queue overflow, the
               dropped count and its clear by a pop of the empty queue. One
               read failing every retry for the uncorrected views. Sixteen L2
               tag double-bit errors in slice 2 for set entries, a
               seventeenth for the whole-slice state, ``STATUS`` bits 7:4 and
               ``IRQ_STATUS`` bit 4, then ``QUAR_CLEAR`` of one entry and of
               the slice.
   ``errors``  Rounds of random traffic on the low clusters, while each of
               the top four clusters (``+lanes=N``) and its back end injects
               into fresh agent-coherent lines in L2 sets 64 to 511, away
               from the random pool. Lanes take fresh serials, so the lines in
               flight are in different sets. Each injection is followed by a
               read of the line. Corrected kinds must not reach the client,
               and the uncorrected kinds of Section 8 must. A kind that
               quarantines must leave an entry, which the lane then clears
               alone. The first round also runs the directed cases below.
               The record queue is drained over APB every 64 cycles. At the
               end of a round every injection must have a record of its
               source, unit and address (the set for tag errors), and
               ``CE_COUNT`` plus ``UE_COUNT`` must equal the records read
               plus those dropped. Each quarantine entry that no injection
               took is then read, must have an uncorrected record of its
               set, line or block in its slice, and is cleared. Before that
               match, each round makes two
               injections that its closing reset crosses, both counted and
               logged: a double-bit error in a dirty line, read once with an
               error and left in the line, and a read held at memory past
               its timeout, which fails and whose response is still held
               when the reset comes. Once the block is idle, every
               write-back buffer entry of every slice must be free (124 data
               and 4 metadata entries) within four timeouts. The round is
               then reset in traffic. After the reset the counters, queue
               and quarantine read zero, both lines read memory's value
               without an error, and nothing is counted.
               ``+injections=N`` sets the checked injections of the run
               (default 200, directed cases and injections across reset
               included), ``+per_round=N`` the random injections of a round
               (default 96), ``+lane_depth=N`` the lanes of each injecting
               cluster, each on waves of its own (default 1),
               ``+traffic_depth=N`` the requests each traffic cluster keeps
               open (default 2), ``+timeout_units=N`` the
               ``MEM_TIMEOUT`` of the run (default 16) and ``+transit`` the
               transit RAM kinds (off by default).
   ``scrub``   Sixteen lines in four slices, half dirty, each with a
               single-bit error in one data word and no client access. The
               scrubber runs with an interval of 4 while other lines carry
               traffic, until ``CE_COUNT`` reaches 16 or 600,000 cycles pass.
               Then no uncorrected count, one record per line with its
               address, a read of every line with the model's value, and no
               further count after those reads.
   ``resets``  Four resets in random traffic, each while a flush command and
               the scrubber (interval 1) run, with a load at every cluster
               port, a read at every back-end port and an APB read in the
               first cycle after reset. The maintenance, scrub, interrupt and
               status registers and the full reset values are checked after
               each, then random traffic and the final image.
   ==========  ===============================================================

The injection kinds and their expected views are listed below.

.. table:: Injection kinds of the ``errors`` run

   ===============================  ============  ===============  =========
   Kind                             Source        Client sees      Share
   ===============================  ============  ===============  =========
   L1 tag or data parity            0, 1          nothing          12 %
   L2 tag single-bit                2             nothing          6 %
   L2 tag double-bit                2             error (set)      4 %
   L2 data single-bit, clean or     3             nothing          12 %
   dirty line
   L2 data double-bit, clean line   3             nothing          5 %
   L2 data double-bit, dirty line   3             error            5 %
   Metadata tag or data single-bit  4, 5          nothing          7 %
   Metadata tag double-bit          4             allowed          2 %
   Metadata data double-bit         5             allowed          3 %
   Write-back buffer single-bit     6             nothing          3 %
   Write-back buffer double-bit     6             allowed          2 %
   Read ``SLVERR``, ``DECERR``      7             error            6 %
   Write ``SLVERR``, ``DECERR``     8             error, entry     6 %
   Write-back timeout               9             error, entry     3 %
   ``RPOISON``                      12            error            4 %
   Read timeout                     9             error            3 %
   Reserved metadata code           10            error            3 %
   Atomic ``SLVERR``, ``DECERR``    7 or 8        error            5 %
   Atomic ``RPOISON``               12            error            3 %
   Atomic timeout                   9             error, entry     2 %
   Metadata read ``SLVERR``,        7             error            2 %
   ``DECERR``
   Metadata read timeout            9             error            2 %
   Dirty double-bit across reset    3             error            each round
   Read timeout across reset        9             error            each round
   Transit RAM single-bit, data or  14            nothing          4 % with
   control field                                                   ``+transit``
   Transit RAM double-bit, data     14            error            4 % with
   field                                                           ``+transit``
   Transit RAM double-bit, control  15            fatal, then      each round
   field                                          reset            with
                                                                   ``+transit``
   ===============================  ============  ===============  =========

The transit RAM kinds follow the Errors section of the interface datasheet.
A load or a store of a lane is caught in a transit RAM of its path and one or
two bits of one code word flip. A single-bit error must not reach the
client, a data double-bit must fail the load or a later read of the stored
bytes, and each must leave a record of source 14 whose syndrome field is the
RAM identifier. A control double-bit comes after the record match of a
round, sets ``IRQ_STATUS`` bit 5 and leaves a record of source 15, and the
reset that closes the round is the block reset it needs. These kinds need
the backdoors of the transit RAMs, which the testbench does not hold yet, so
``+transit`` is off in every run and a run that sets it fails at its start.

The directed cases of the first round are listed below.

.. table:: Directed error cases

   ===============================  ==========================================
   Case                             Stimulus and check
   ===============================  ==========================================
   Double-bit in a dirty managed    A whole-block back-end write, a double-bit
   block, in each line              error in one word of line 0, then a read
                                    of that chunk (error) and of the other
                                    line (its data). A flush of the block
                                    must store it with code RAW and poison on
                                    the word, and the chunk still reads as an
                                    error. The same again in line 1 of
                                    another block.
   Double-bit in a clean managed    A whole-block back-end read, a double-bit
   block, in each line              error in one word of line 0, then reads
                                    of that chunk and of the other line, both
                                    with the model's data and no error, and a
                                    corrected record. The same again in line
                                    1 of another block.
   Failed half of a managed block   Compression disabled, a whole-block write
                                    and a flush whose writes of line 0 fail
                                    every retry. The flush reports the failed
                                    write, both lines read as errors, and the
                                    quarantine entry has the block bit.
   Timed-out write, younger write   A flush whose write-back stalls past three
                                    timeouts, and a store-release of another
                                    cluster to the line 200 cycles after the
                                    flush starts. Every value read later must
                                    be one the model allows or an error.
   Timed-out write-back, then a     A flush whose write-back response is held
   system release, a flush and a    for three timeouts and then answered with
   miss                             ``SLVERR``, and a system release of
                                    another cluster 200 cycles after the
                                    flush starts. The flush must be done with
                                    its failed-write bit and the release must
                                    respond within two timeouts, before the
                                    late response. A second flush of the line
                                    must be done within two timeouts, and a
                                    miss on the line must then fail on its
                                    quarantine entry. A request left open for
                                    20,000 cycles fails the case, and a reset
                                    then drops it. The free entries are
                                    counted at the end of the round (the WBB
                                    check above).
   Failed write-back, then system   With the cluster traffic paused and idle,
   releases                         three flushes whose write-backs are
                                    answered with ``SLVERR`` on every
                                    attempt, the first response held for
                                    half a timeout. 200 cycles after each
                                    flush starts, another cluster sends one
                                    system release: a release fence, a
                                    store-release, then an atomic with
                                    release. Each must complete with an
                                    error, and a load of the stored chunk or
                                    the atomic's word must return a value
                                    the model allows without the store or
                                    the atomic. Each line must be
                                    quarantined with its record, and a
                                    system release after the last flush must
                                    complete without an error.
   Tag double-bit on a pending way  A read whose fill is held at memory, with
   and in a set word                ``MEM_TIMEOUT`` off, and a second read
                                    waiting on it. The line is polled until
                                    its entry is pending (at most 20,000
                                    cycles). Two bits of the pending way's
                                    tag entry flip, then a read of the other
                                    line of its block reads the set and must
                                    complete before the fill is released. The
                                    same again in another set with two bits
                                    of the set word. Each must leave an
                                    uncorrected record with the set and a set
                                    entry in the quarantine, and after the
                                    quarantine is cleared all three chunks
                                    must read back without an error.
   ===============================  ==========================================

The error run is made in two places with the same test and seeds, listed
below.

.. table:: Where the error run is made

   ====================  ===============================  ========================
   Run                   Where                            Length
   ====================  ===============================  ========================
   ``top.errors``        CI (``make test``), seed 1       40 checked injections,
                                                          16 a round: the eight
                                                          directed checks and
                                                          32 random injections
                                                          in two rounds
   ``top.errors_full``   ``make errors-full``, outside    1,250 checked
                         CI, seeds 1 to 8 side by side    injections a seed, 96
                                                          a round, two lanes
                                                          on each injecting
                                                          cluster, watchdog
                                                          off: 10,000 in all
   ====================  ===============================  ========================

``make errors-full`` builds the test at ``-O1`` (``ERRORS_FULL_OPT``) in
``build/errors_full`` and runs the seeds through ``scripts/errors_full.sh``,
``ERRORS_FULL_JOBS`` (8) at a time and without the runner's time limit. The
run keeps ``MEM_TIMEOUT`` at 16 units (``ERRORS_FULL_TIMEOUT``). At 8 units
the four attempts of a read answered with ``SLVERR`` outlast the timeout, so
the read ends on a timeout record instead of its error response record. A
round of 96 injections carries the same checks as a CI round: the model
checks every response, both hang checks stay, and the round ends with the
record match, the count check and a reset in traffic. Each round prints a ``ROUND`` line with the injections checked so
far and the silent corruptions, false errors and unlogged injections among
them, so a run stopped early still gives its counts. Each seed ends with
``FIGURE errors.*`` lines (injections checked, silent corruptions, false
errors, unlogged, hangs, and injections whose array entry was not found),
and the target prints one line per seed with its wall time, then the sums
as ``FIGURE errors_full.*`` lines. ``ERRORS_FULL_SEEDS``,
``ERRORS_FULL_INJECTIONS``, ``ERRORS_FULL_ROUND``, ``ERRORS_FULL_LANES``,
``ERRORS_FULL_DEPTH`` and ``ERRORS_FULL_TIMEOUT`` override the defaults, ``ERRORS_FULL_OBJ`` names a
finished build of the same sources to run instead of building, and
``+errors_verbose`` prints every injection and record. The results are given in Section State.

Verdicts and Known Failures
---------------------------

A run passes when it prints ``TEST PASSED`` and exits with code 0. A check
that leaves the model sound prints a line that begins ``CHECK FAILED
NAME:``, and the run goes on to its verdict. There it lists each failed
check name once, prints ``TEST FAILED`` and the count of failed names, and
stops. The top-level test reports such checks this way, and so does the
slice test for its block tag operations. A model mismatch, a protocol
fault, a hang and a check written as a ``$fatal``, as most checks of the
unit tests are, stop the run at once. Such a run has one more failed check,
named ``stop:`` and the message with each run of spaces replaced by an
underscore.

A check of the top-level test without a name of its own takes the name of
its phase, in lower case with every character other than a letter, a digit,
a dot or a hyphen replaced by an underscore (``depth_round_trip``). The
named checks are listed in the table below (S is a slice, F a format, C a
code and L a line of the block).

.. table:: Named checks

   ==========================================  ==========================================
   Name                                        Check
   ==========================================  ==========================================
   ``codec_rate.sliceS.decompressor_cluster``  decompressor rate of the slice at the
                                               cluster ports
   ``codec_rate.sliceS.decompressor_memory``   decompressor rate of the slice at its
                                               memory port
   ``codec_rate.sliceS.compressor_cluster``    compressor rate of the slice at the
                                               cluster ports
   ``codec_rate.sliceS.compressor_memory``     compressor rate of the slice at its
                                               memory port
   ``fill_latency.F.C.lineL``                  compressed fill against raw fill
   ``block_read.F.C``                          block read against raw block read
   ``block_read.sample``                       a block read that read no memory or its
                                               metadata line
   ``block_read.data``                         the data of a block read
   ``errors.clean_block.read``                 a read of a clean managed block with a
                                               double-bit word that failed
   ``errors.clean_block.false_error``          an error response in a clean managed
                                               block case that the model does not allow
   ``errors.clean_block.unlogged``             the injection of a clean managed block
                                               case without its record
   ``errors.silent_corruption``                a value the model does not allow, in the
                                               error run
   ``errors.false_error``                      any other error response the model does
                                               not allow
   ``errors.unlogged``                         any other injection without its record
   ``errors.quarantine_unexplained``           a quarantine entry left at the end of an
                                               error round without an uncorrected record
                                               of its set, line or block
   ``misses.reads_in_flight.sliceS``           reads in flight of the slice
   ``misses.memory_bytes_per_cycle.sliceS``    line read bandwidth of the slice at its
                                               memory port
   ``misses.cluster_bytes_per_cycle.sliceS``   line read bandwidth of the slice at the
                                               cluster ports
   ``misses.fetched_once``                     every line read of the stream fetched
                                               once
   ``block_grants.read_miss``                  tag operations of a managed block read
                                               miss (slice test)
   ``block_grants.block_write``                tag operations of a whole-block write
                                               (slice test)
   ``block_split.plain_victim``                a plain miss that gives up a dirty pair
                                               in one decide pass (slice test)
   ``block_split.block_miss``                  a block miss that gives up a dirty pair
                                               in one decide pass (slice test)
   ==========================================  ==========================================

``scripts/run_tests.sh`` gives every run one result line. A line of
``dv/known_failures.txt`` names a run and the shell patterns of the check
names it excuses, and the known issues give each with its reason. A run is
reported as ``KNOWN-FAIL`` only when it reached its verdict line or its stop
and every failed check matches a pattern of its line. It is reported as
``FAIL`` when a failed check matches none, when the run is not listed, when
it timed out, crashed or ended without a verdict line or a stop, and when it
exits with code 0 without ``TEST PASSED``. An excused pattern that matches no
failed check of a run that reached its verdict is printed on a ``NOTE``
line, so that the list can shrink. Checks after a stop did not run, so a
stopped run prints no such line. ``scripts/run_tests.sh --classify RUN SEED
RC LOG`` prints the result line of one finished run from its exit code and
log.
Fault Runs of the Top-Level Test
--------------------------------

Five runs check, at the block's ports, four rules that the other runs do
not reach: a sector that was never written logs no error, an error in a valid
clean sector of an evicted half is logged, a flush all whose metadata
write-back fails reports the failed write, and a reset that is low at one
rising edge of ``clk`` leaves every bound assertion holding. Every
check prints ``CHECK FAILED`` with the name given in the tables below, and
the model's mismatches are reported under the run's ``model`` name, so the
later checks of the run still run. The sector runs rely on the data array
starting with random contents (``+verilator+rand+reset+2``), so the words of
an unwritten sector carry check bits that do not match. The ``sector_ecc``
run fails when every data word of its sets reads zero.

The L2 set of a line is ``A[18:10]`` in the slice that the hash of Section 2
of the interface datasheet gives, with ``A[39:19]`` and ``A[7]`` in the tag.
The runs build the lines of one set by changing ``A[39:19]`` and correcting
``A[9:8]`` so that the hash names the wanted slice.

.. table:: Fault runs

   ===================  ========================================================
   Run                  Stimulus
   ===================  ========================================================
   ``sector_ecc``       In each slice, a back end writes one whole sector (size
                        0) of a line that is not in the L2, and the cluster of
                        the same index loads 20 other lines of its set (12 more
                        if the line is still held). Then two lines of sets 2
                        and 3 of each slice get one written sector each, and a
                        clean line of set 6 a single-bit flip in one data word.
                        The scrubber runs with an interval of 2 until the
                        records of the four flipped lines arrive, which shows
                        that it has walked the written lines before them
                        (lines are walked in ``{set, way}`` order from 0). A
                        flush all ends the run.
   ``sector_traffic``   Eight clusters load and store, and eight back ends write
                        whole and partial sectors and read sectors and lines,
                        over two sets of each slice with 24 lines each, with
                        back-pressure on every port, then a flush all. Nothing
                        is injected.
   ``meta_flush_fail``  A D32F surface of 64 blocks with compression, each
                        block written whole by a back end with one value, so
                        every block compresses and its code changes. Every
                        write to the metadata line of one random slice is
                        answered with ``SLVERR``, then flush all. Afterwards
                        the blocks of the other slices are read back.
   ``reset_pulse``      Four rounds of random traffic from every cluster and
                        back end without back-pressure, each ended after 100
                        to 1,500 cycles, in the next cycle with a response at
                        a client port (at most 200 cycles later), by
                        ``rst_n`` low at exactly one rising edge. Then the
                        register values and random traffic with back-pressure.
                        A flush all and the memory image end the run.
   ``evict_ce``         In each slice in turn, a line that is not in the L2 is
                        filled whole by a back-end read of its chunk 1 (size
                        1), one bit of a word of its sector 1 is flipped in the
                        data array, a back end writes its sector 0 whole, and
                        the cluster of the same index loads 20 other lines of
                        its set (12 more if the line is still held). This is
                        the variant ``single``. The variant ``double`` flips
                        two bits of the word, ``unwritten`` writes only sector
                        0 of a line that is not in the L2 and then flips the
                        bit, and ``read`` reads chunk 0 of the line in place of
                        the loads. A flush all ends the run.
   ``merge_ce``         In each slice in turn, a line that is not in the L2 is
                        filled whole by a back-end read of its chunk 1 (size
                        1), one data bit of word 0 of its sector 1 (bytes 32
                        to 39) is flipped in the data array, the cluster of
                        the same index stores to bytes 32 to 35 of the line
                        at agent-coherent memory type and sends an agent
                        release, and a back end reads chunk 0 of the line.
                        This is the variant ``partial``. The variant
                        ``control`` leaves out the store, and ``double``
                        flips two data bits of the word. In ``fill`` the
                        store and release go to a line that is not in the
                        L2 while the memory model holds its read, and the
                        bit is flipped in the cycle after the fill data of
                        the word is seen in the array, before the waiting
                        store is merged into it. The line is then read as in
                        ``partial``.
   ===================  ========================================================

The named checks are listed below (V is a variant of ``evict_ce`` or
``merge_ce``).

.. table:: Checks of the fault runs

   ===================================  =========================================
   Check                                Rule
   ===================================  =========================================
   ``sector_ecc.random_ram``            some data word of the test sets is not
                                        zero before the first write
   ``sector_ecc.install``,              each written line is in the L2 after its
   ``sector_ecc.evicted``               write and gone after the loads of its set
   ``sector_ecc.evict_record``,         after the evictions, no record,
   ``sector_ecc.evict_count``,          ``CE_COUNT`` and ``UE_COUNT`` zero,
   ``sector_ecc.evict_irq``             ``IRQ_STATUS`` zero
   ``sector_ecc.evict_memory``          the written sector in memory holds the
                                        model's value and the other bytes of the
                                        line their first value
   ``sector_ecc.canary``                a source 13 record of each flipped line
                                        within 100,000 cycles
   ``sector_ecc.scrub_record``,         no record beside those of the flipped
   ``sector_ecc.scrub_count``,          lines, ``CE_COUNT`` equal to their
   ``sector_ecc.scrub_irq``             number, ``UE_COUNT`` zero,
                                        ``IRQ_STATUS`` bits 1 and 2 clear
   ``sector_ecc.flush_*``,              after flush all, no record or count,
   ``sector_traffic.*``                 ``MAINT_STATUS`` bit 2 clear, and the
                                        memory image against the model
   ``meta_flush_fail.status``           ``MAINT_STATUS`` reads 0x6 when the
                                        command is done
   ``meta_flush_fail.record``,          exactly one uncorrected record of source
   ``meta_flush_fail.count``            8 with the slice as unit and the
                                        metadata line's address (bits 39:7),
                                        at most ``MEM_RETRY`` corrected ones
                                        of the retried attempts, no other
                                        record, ``CE_COUNT`` equal to the
                                        corrected ones, ``UE_COUNT`` 1
   ``meta_flush_fail.irq``              ``IRQ_STATUS`` bits 1 and 3 set, bit 2
                                        clear
   ``meta_flush_fail.quarantine``       an entry of the slice's quarantine
                                        names the metadata line
   ``reset_pulse.length``               the testbench held ``rst_n`` low at
                                        one rising edge
   ``reset_pulse.init_done``,           ``INIT_DONE`` within 1,024 cycles, no
   ``reset_pulse.ready``                client port ready before it
   ``reset_pulse.registers``            every register at its reset value and
                                        no quarantine entry
   ``reset_pulse.model``,               every response and the final memory
   ``reset_pulse.memory``               image against the model, reset at the
                                        low edge
   ``evict_ce.setup``,                  the line is not in the L2 before its
   ``evict_ce.evicted``                 first access, holds valid sectors 1111
                                        and dirty sectors 0000 after its fill
                                        and 1111 and 0001 after the sector
                                        write (0001 and 0001 in ``unwritten``),
                                        and is gone after the loads of its set
   ``evict_ce.V.record``                exactly one corrected record of source 3
                                        with the slice as unit and the line's
                                        address (bits 39:7) and no other record,
                                        or no record in ``unwritten``
   ``evict_ce.V.count``,                ``CE_COUNT`` 1, ``UE_COUNT`` 0 and
   ``evict_ce.V.irq``                   ``IRQ_STATUS`` 0x1, or all zero in
                                        ``unwritten``
   ``evict_ce.V.response``,             no error response, and every response
   ``evict_ce.V.model``                 against the model
   ``evict_ce.V.memory``                after the eviction, memory holds the
                                        line as the model has it, without poison
   ``evict_ce.late_record``             no record arrives between two variants
   ``evict_ce.flush*``,                 after flush all, ``MAINT_STATUS`` bit 2
   ``evict_ce.memory``                  clear, the memory image against the
                                        model, ``UE_COUNT`` 0 and no record but
                                        at most one corrected source 3 record of
                                        each line of ``read``
   ``merge_ce.V.setup``                 the line is not in the L2 before its
                                        fill, holds valid sectors 1111 and dirty
                                        sectors 0000 after the chunk 1 read,
                                        and sector 1 valid and the only dirty
                                        one after the store. In ``fill`` the
                                        fill data of the word reaches the array
                                        within 2,000 cycles of the read's
                                        release, with no other value before it
   ``merge_ce.V.merge_record``,         400 cycles after the release, exactly
   ``merge_ce.V.merge_count``,          one record of source 3 with the slice as
   ``merge_ce.V.merge_irq``             unit and the line's address (bits 39:7)
                                        and no other record, corrected with
                                        ``CE_COUNT`` 1 and ``IRQ_STATUS`` 0x1,
                                        or uncorrected with ``UE_COUNT`` 1 and
                                        ``IRQ_STATUS`` 0x2 in ``double``
   ``merge_ce.V.read_record``,          after the chunk 0 read and a fresh
   ``merge_ce.V.read_count``,           clear, no record and zero counts, or
   ``merge_ce.V.read_irq``              one such corrected record in
                                        ``control`` and one such uncorrected
                                        record in ``double``
   ``merge_ce.V.response``,             the release completes without an
   ``merge_ce.V.model``                 error, the chunk 0 read fails in
                                        ``double`` and only there, and every
                                        response against the model, which
                                        expects the error of a back-end read
                                        of the sector
   ``merge_ce.late_record``             no record arrives between two rounds
   ===================================  =========================================

A bound assertion that fails stops the simulator with the assertion's name,
so ``reset_pulse`` then fails without a ``CHECK FAILED`` line.

Targets

The ``targets`` run measures the figures below on an otherwise idle block.
Each is printed on one line beginning with ``FIGURE``, with its target, and
the run fails when any is missed. Latencies count the cycles from the first
cycle a request is offered at the cluster port to the cycle its response
(one beat) is taken, with response ready held high.

.. table:: Measured targets

   ==========================  ==================================  ===========
   Figure                      Measurement                         Target
   ==========================  ==================================  ===========
   ``l1_hit_cycles``           second load of a line by one        at most 8
                               cluster                             cycles
   ``l2_hit_cycles``           load of a line by a cluster that    at most 36
                               never held it, after another        cycles
                               cluster read it; worst of one line
                               in each slice
   ``l2_hit_bytes_per_cycle``  load bytes returned per cycle with  at least
                               all eight clusters streaming 128    230.4
                               KB each (1 MB over every slice)
                               that another cluster warmed into
                               the L2, so every load misses its
                               L1; from the first request to the
                               last response, at least 2,000
                               cycles
   ==========================  ==================================  ===========

The figures measured on seed 1 are given below.

.. table:: Measured figures, seed 1

   ==========================  =========  ===========
   Figure                      Measured   Target
   ==========================  =========  ===========
   ``l1_hit_cycles``           6          at most 8
   ``l2_hit_cycles``           30         at most 36
   ``l2_hit_bytes_per_cycle``  243.6      at least
                                          230.4
   ==========================  =========  ===========

The bandwidth pass moved 1,048,576 bytes in 4,304 cycles. Earlier
revisions gave 4,147, 4,279 and 4,321 cycles for the same pass. ``l2_hit_cycles``
rose from 27 to 30 when the slice response hold, which adds two cycles to
every beat, was merged with the atomic, maintenance and error paths.

The ``depth`` run measures the codec figures below, printed in the same way.
Compressed fills are taken one load at a time with a fixed memory latency of
120 cycles, after a flush all, so the block misses in the L2 while its code
stays in the metadata cache.

Block reads are taken after the fills, on the same blocks (one of every code
that each format can take), after another flush all and with a fixed memory
latency of 100 cycles. For each block one back end reads an unmanaged block
of the same slice and offset with a read of size 3, then the block with the
same read. The latency of each runs from the cycle the request is accepted
to the cycle its first response beat is taken. Each block is its own check,
named ``block_read.F.C`` for format F and code C.

The codec rate is taken with whole-block back-end traffic that all misses.
Every back end alternates whole-block reads of a compressed surface with
whole-block writes of another, so the read data and write data channels of
each slice can each carry one block every four cycles. Even back ends walk by
rows and odd ones by columns, on surfaces of pitch 16 (review finding 11).
The read surfaces are stored through the memory backdoor with the reference
codec's code and payload, and hold no RAW or CLEAR block, so every read is
decoded. The walk starts after a flush all, so every read fetches its block
and every write allocates. Each back end reads 1,280 blocks of one band of
512 KB of a read surface and writes 1,280 blocks of one band of the write
surface. A band holds one block of every set of every slice, and the sixteen
walks start at eight evenly spaced points of their bands for each direction,
so every set fills at the same pace. The testbench counts the completed
blocks of the walk in each set of each slice (set ``A[18:10]``), and the
window opens once every set holds eight, as many as it has way pairs. It
closes when the first back end has issued its last request. In the window
the L2 is full, so every read and every write evicts a block, and the dirty
blocks of the write surface leave through the compressor. The run fails if
the L2 never fills. Both rates are counted over this one window in two places. At the
cluster ports, the block read responses and write acknowledgements of the
walk are counted by the slice of their block. At each memory port, the
payload reads of the read surfaces count the blocks that enter the
decompressor and the write-backs of the write surface the blocks that leave
the compressor. Every count must reach the target. A count one block short
of the target rate still passes, because the window's two edges cut the
blocks of a channel that runs at its full rate. The run also fails when a
read of the walk does not fetch its block.

The testbench offers more than the target. A back end offers one request a
cycle and one write beat a cycle, keeps up to four requests queued and up to
64 outstanding (its tags), and takes every response beat at once. Its
response port carries read beats and write acknowledgements alike, so it
can complete one block read and one block write every five cycles, and the
eight back ends can bring 0.4 blocks a cycle each way to every slice. The memory
models answer reads after 192 cycles, the latency of the memory the
requirements name, and writes after 96, with no jitter and no
back-pressure, and hold up to 256 reads and 256 writes. For each back end
the run prints the requests taken in the window, the cycles its request or
write beat waited for the block, the cycles it offered no request, its
response beats and its most outstanding requests, and for each memory port
its read and write beats a cycle (lines beginning with ``RATE``).

.. table:: Measured codec targets

   ==========================  ==================================  ===========
   Figure                      Measurement                         Target
   ==========================  ==================================  ===========
   Compressed fill             first data beat of a load that      at most 12
                               misses on a compressed block,       cycles over
                               against one of an unmanaged line    raw
                               of the same slice and offset, for
                               every code of every format and
                               both lines
   Block read                  first response beat of a back       at most 12
                               end's 256-byte read of a            cycles over
                               compressed block that misses,       raw
                               against the same read of an
                               unmanaged block of the same slice,
                               for every code of every format
   Decompressor rate           block reads of the read surfaces    at least
                               answered per cycle for each slice   0.25
                               at the cluster ports, and payload
                               reads per cycle at its memory
                               port, in the window
   Compressor rate             block writes of the write surface   at least
                               acknowledged per cycle for each     0.25
                               slice at the cluster ports, and
                               write-backs per cycle at its
                               memory port, in the window
   ==========================  ==================================  ===========

The codec rates below were printed by ``top.depth`` on seed 1 at the CI
length, on an ``-O1`` build of the main branch's RTL (295 s on a loaded
host). The walk took 43,116 cycles and the window ran from cycle 129,337,
when every set of every slice held eight blocks of the walk, to 137,635
(8,298 cycles). Every back end found its request held by the block in 7,826
to 7,834 of those cycles and its write beat in 7,357 to 7,374, always had a
request to offer, and had at most 30 of its 64 tags open, so the block set
the pace. Each memory port wrote back 495 to 517 blocks of the write surface
in the window, about one for every block write, as a full L2 gives.

.. table:: Codec rates, seed 1

   ==========================  ====================  ====================  ===========
   Figure                      Cluster ports         Memory port           Target
   ==========================  ====================  ====================  ===========
   Decompressor rate           0.056                 0.056                 at least
                                                                           0.25
   Compressor rate             0.056                 0.060 to 0.062        at least
                                                                           0.25
   ==========================  ====================  ====================  ===========

State
=====

The table below gives the state of each test of this plan. The codec tests
``tb_zcomp``, ``tb_zdecomp``, ``tb_zcomp_smoke`` and ``tb_zdecomp_smoke`` are
described in the depth codec verification plan.

``tb_zdecomp_whole`` (``dv/unit/zdecomp_whole/``) runs the ``tb_zdecomp``
testbench with ``WHOLE_VERDICT`` set on ``thb_zdecomp`` and on its bound
checker, the mode in which the L2 slice uses the decompressor. The items,
phases and checks are those of ``tb_zdecomp``, except that every beat carries
the verdict. Every beat of a block that the reference codec fails must be
poisoned with zero data, and every beat of a block that it passes must be
clean and equal to the reference. Beat order, the t1 + 9 latency limit and
the rate of one block every four cycles are checked as in the default mode.

.. table:: Test state

   ====================  =========================================================
   Test                  State
   ====================  =========================================================
   ``tb_ref_model``      Runs today and passes on seed 1 (101 cases).
   ``tb_zdecomp_whole``  Passes on seeds 1 to 5 (5,848 to 5,949 blocks a
                         seed, 3,206 to 3,344 of them poisoned). The first
                         beat left at t1 + 8 for every code and format, and
                         every code and format ran at 0.2500 blocks a cycle.
                         Two planted faults in copies of the RTL fail on
                         seed 1 at the first poisoned block. With only the
                         fourth beat poisoned, the testbench's poison check
                         fails. With only the fourth beat zeroed,
                         ``a_poison_zero_data`` fails, and with assertions
                         off the testbench's data check does.
   ``tb_top``            Runs against ``thb_top`` in the fourteen runs of
                         ``dv/top/top/runs``. In the CI rehearsal of the
                         merged block every run passes on seed 1 except
                         ``depth`` and ``errors``, which are listed in the
                         known failures with their results in the known
                         issues.
   ``tb_top``,           Run on seed 1 at the CI length (``-O1``, 126 s
   run ``errors``        on a host with a load of about 11, 64,556 cycles)
                         and passes. Both clean managed block cases read the
                         line with the bad word from a fresh decode of the
                         block and log one corrected record. Both tag
                         double-bit cases find their pending entry, and the
                         write-back timeout case, the free WBB count at the
                         end of both rounds and the four injections across
                         reset pass. The run prints 42 injections checked,
                         0 silent corruptions, 0 false errors, 0 unlogged,
                         0 hangs and 0 not injected. Seed 2 passes the
                         same way (63,525 cycles). Seeds 3 and later have
                         not been run since the refetch of a managed line
                         was built.
   ``tb_top``,           Seed 1 at the CI length (``-O1``, 303,593 cycles)
   run ``depth``         runs every phase and the wrong memory type case, and
                         fails the 16 codec rate checks only (0.083 to 0.085
                         blocks a cycle per slice at the cluster ports,
                         target 0.25), which are excused in the known
                         failures. Every compressed fill sample is within 1
                         cycle of a raw fill. The block reads took 135 to
                         142 cycles against 141 or 142 for the raw block,
                         worst 1 cycle over (RAW 6 or 7 under, the one-beat
                         codes 2 or 3 under, OFS12 and OFS16 1 under to 1
                         over). Every other check passes.
   ``tb_top``,           Both pass on seed 1 in the CI rehearsal of the
   ``maint_cmds``,       merged block (``maint_cmds`` 437 s at ``-O1``).
   ``litmus_delays``
   ``tb_top``,           Passes on seeds 1 and 2. The run does not print
   ``release_race``      which of the two orders each case took.
   ``tb_top``,           Run on seed 1 against main, and against main with the
   ``hazards``           slice fixes of the hazard review merged. The state of
                         each case is listed in the known issues.
   ``tb_top``,           An earlier ``make errors-full`` (seeds 1 to 4, 2,500
   full ``errors``       injections each, four at a time) from the same
                         build, started beside the CI-length run on the
                         loaded host, stopped after 33 minutes, once every
                         seed had ended its first round (104 injections
                         each, 96 of them random, 380 to 530 cycles a random
                         injection). The four rounds give 416 injections
                         checked, 0 silent corruptions, 8 false errors (the
                         clean block cases), 14 unlogged (those, the tag
                         double-bit cases that found no pending entry on
                         seeds 1, 2 and 3, and one metadata tag single-bit
                         on seed 1) and 0 hangs. On seed 4 both tag
                         double-bit cases find their pending entry and pass.
                         Seed 4 also fails three metadata single-bit checks,
                         where an earlier double-bit of the same slice in the
                         round had left POISON codes in the line (known
                         issues). ``make errors-full`` on ``d8d30a9``
                         checked 10,016 injections on seeds 1 to 8 with 0
                         silent corruptions and 0 hangs, failing only the
                         clean block cases and one false error on seed 5
                         that the testbench now allows. The testbench with
                         the end-of-round quarantine check has not been
                         run on all eight seeds (known issues).
   ``tb_top``,           Seed 1 fails its eight bandwidth checks only, which
   run ``misses``        are excused (known failure). Each slice held 110.4
                         to 113.5 reads in flight on average and moved 32.0
                         to 32.1 bytes a cycle at its memory port and at the
                         cluster ports, against 96 and 57.6. Every value
                         matched the model and every line was read from
                         memory once.
   ``tb_top``,           Seed 1 passes (47 s on a loaded host). All
   run ``stall``         eight shared lines were fetched for cluster 0 before
                         the other clusters' requests, which all completed
                         during the 2,900-cycle hold. The other clusters
                         completed 1,564 loads of their own lines in the free
                         window and 1,618 in the held one (share 1.03), and
                         cluster 0's requests completed 289 cycles after the
                         release.
   ``tb_top``,           Seed 1 passes with four rounds (60 to 138 s on a
   run ``fill_order``    loaded host) and with eight (118 s). In every round
                         the load returned the line before its own store, and
                         both reads of the read, read, write case returned the
                         old value, with the write acknowledged during the
                         hold.
   ``tb_top``,           Seed 1 passes its five directed cases and fails
   run ``mtype_merge``   its random phase, whose checks are excused: an L1
                         hit does not compare memory types, so a
                         system-coherent load of a managed block that hits
                         a line installed by an agent-coherent load returns
                         data without an error, and a rejected
                         system-coherent store that hit such a line is seen
                         by later agent-coherent hits (Known Issues). Before
                         the L1 compared memory types in its merges, seed 1
                         failed all five directed cases and the random
                         phase (17 checks, 11,177 cycles). The
                         agent-coherent store that joins the system-coherent
                         WCB entry is dropped, the system-coherent store that
                         joins the agent-coherent entry is performed, the
                         agent-coherent load that joins the system-coherent
                         miss gets an error, the system-coherent load that
                         joins the agent-coherent miss returns data without
                         one, and memory still holds the chunk's first bytes
                         when the system release responds. The agent-coherent
                         page of the random phase has no mismatch.
   ``tb_top``,           Before the full run, three rate runs on seed 1
   full ``errors``       with the settings of ``make errors-full`` (300
                         injections, 96 a round, four lane clusters,
                         ``-O1``) were made on a host shared with other
                         runs. Each printed 302 injections checked, 0
                         silent corruptions, 2 false errors (the clean
                         block cases), 0 hangs and 0 not injected, and its
                         other unlogged injections are metadata tag records
                         with address zero. With one lane a cluster the run
                         took 179,951 cycles and 476 s (3 unlogged), and
                         each random round 491 cycles an injection. With
                         two it took 137,307 cycles and 224 s (5 unlogged),
                         302 cycles an injection, and with four 146,722
                         cycles and 235 s (4 unlogged), 387 cycles an
                         injection. The first round, with the directed
                         cases and 107 injections, took 78,488 cycles with
                         two lanes a cluster. A seed of 1,250 injections
                         is then about 425,000 cycles, which is 12 minutes
                         at the 613 cycles a second of that run and 19
                         minutes at the 378 of the first, so the eight
                         seeds of ``make errors-full`` take 12 to 19
                         minutes on eight free cores. With one lane a
                         cluster each lane took 1,870 cycles an injection
                         on average (seed 2, first round), from 120 for
                         ``RPOISON`` to 5,200 for an atomic timeout. Seed 4
                         with one lane a cluster (202 injections) printed 0
                         silent corruptions, 2 false errors, 2 unlogged and
                         0 hangs. An ``-O2`` build was started and stopped
                         after 8 minutes with 22 of its about 240 files
                         compiled, so its speed is not known.
   ====================  =========================================================

Mutant Equivalence
==================

Every row of ``dv/mutants/mutants.tsv`` is run by ``make mutants``, which
``make ci`` calls after the tests, and the run ends with one line that gives
the number of rows of each result. A row whose folder cannot be made, whose
file cannot be read or written, or that leaves no result is reported as not
run with its error, and fails the step like a build that did not finish. A mutant that survives its test is
killed by a new test, waived with a written reason (two rows at most), or
marked equivalent. A row is marked equivalent only when a SymbiYosys proof
covers every reachable state, by k-induction (engine ``smtbmc``) or by
property directed reachability (engine ``abc pdr``). A bounded check from
reset is not accepted. A row leaves the table only when its logic has left
the design. A row whose line moves is pointed at the line that now does its
job, with its fault unchanged, and the table's README lists the rows that
were pointed at moved lines.

Restored Rows
-------------

Seven faults had left the table while their logic stayed in the design.
Four were dropped or retired when their lines moved (rows 9, 10, 16 and 27),
one was replaced by a new draw (the metadata row 31), one was retired when
its line was no longer unique (row 32), and one left in the L1 split after
it had been marked equivalent on a bounded check only (row 24). Each came
back with its first fault, on the line that now does its job, and was run
on seed 1 with ``scripts/mutant_run.sh -j 3 52 53 54 55 56 57 58``. The
results are listed in the table below.

.. table:: Restored rows

   ====  ====  =============================================  ===========
   Row   Was   Line                                           Result
   ====  ====  =============================================  ===========
   52    9     ``thb_mif_wbeat.v``, W beat read                Killed
   53    10    ``thb_mif_wbb.v``, timeout scan pointer reset    Killed
   54    16    ``thb_zcomp.v``, output buffer head reset        Killed
   55    24    ``thb_l1_queue.v``, queue count update           Equivalent
   56    27    ``thb_l2_trk.v``, tracker allocation compare     Killed
   57    31    ``thb_meta_surf.v``, lookup stage reset          Killed
   58    32    ``thb_l2_maint_meta.v``, metadata step reset     Killed
   ====  ====  =============================================  ===========

Row 56 first stopped at the build limit of 900 s, because the compiler
cache of the slice test was empty, and was killed when run again with the
cache filled. No restored row needed a new test case.

Rows 31 and 44 change the same line of ``thb_l2_maint.v`` in the same way.
Row 44 was drawn on the line that row 31 had moved to, while row 31 still
recorded its old line number, and repeats it. Both rows are kept, because
present rows are never removed.

Proof Scripts
-------------

``scripts/mutant_equiv.sh`` runs eqy on the original module and a copy of
its file with the one line changed. Signals of the same name in both are
matched, and each partition between matched signals is proved by
k-induction (strategy ``sby``, up to ten steps). The two copies therefore
agree in every state in which their matched registers agree, reset included,
and not only within a bound from reset. A register whose value the mutant
changes where no output reads it can be named on the command line and left
unmatched. Its partition then holds both copies of it, which must agree
again within ten cycles. With ``--mem2reg`` the register arrays are read as
named registers, so that their entries are matched as well. With
``--miter``, for a module without state, the script proves one miter of the
two flattened copies instead, whose outputs must agree for every input. It
maps read-only tables to logic first and stops if either copy still holds a
flip-flop, latch or memory.

``scripts/mutant_shadow.sh`` proves a mutant of one register's updates, and
``scripts/mutant_cone.sh`` a mutant of a wire that one instance reads. Both
work on one copy of the design, beside which they place the mutant's version
of the register or of the instance, so that k-induction needs no invariant
between two copies of the rest of the design.

``scripts/mutant_child.sh`` proves a mutant inside a child module. It places
a shadow of the instance, built from a mutant copy of the child, in a copy
of the parent, and adds the file ``dv/mutants/shadow_<row>.vh``. That file
holds the shadow of the registers the instance feeds, the check that the
parent's outputs equal their shadows, and the invariants the proof needs,
each of which is proved as well. Where the file states a contract between
the instance and its shadow, a first task proves the contract for every
input, and a second task assumes it with both instances replaced by free
outputs. Modules and registers named on the command line are replaced by
free values, which can only add behaviour.

Mutant 2, which its test kills, is reported as not proved by
``scripts/mutant_equiv.sh``, on the partition of the arbiter's priority
mask. The eqy strategy ``sat`` is not used, because it reported a test design
equivalent whose register took a different value on one input, which it is
not.

Proved Rows
-----------

Every proof command is listed in ``dv/mutants/proofs.tsv``, and
``make mutant-proofs`` (``scripts/mutant_proofs.sh``) runs ``JOBS`` rows at a
time (one unless given), the commands of one row in turn because they share
its folder, and prints one PASS or FAIL line with its wall time for each, in
the order of the rows. A row marked equivalent without a command, or a
command that cannot run, fails. ``make ci`` runs the target after the
mutant table, beside ``make formal``, with half the jobs each. The commands and their
times, each on one core of a loaded host (``taskset -c 5``, and ``taskset -c
7`` for row 17), are listed in the table below.

.. table:: Equivalent mutants

   ====  ==============================================  ==========
   Row   Command                                         Time
   ====  ==============================================  ==========
   3     ``scripts/mutant_equiv.sh 3 thb_secded_enc      21 s
         --miter DATA_W=64 CHECK_W=8``
   3     The same with ``DATA_W=46 CHECK_W=7``           2 s
   17    ``scripts/mutant_child.sh 17 thb_zcomp u_pack   568 s
         thb_zcomp_lane thb_zcomp_stats thb_zcomp_ofs
         f1_info_reg f1_raw_reg f1_ofs12_reg
         f1_ofs16_reg f1_fit12_reg f1_fit16_reg``
   21    ``scripts/mutant_equiv.sh 21                    170 s
         thb_zdecomp_tile --miter``
   21    The same for ``thb_zdecomp_subtile``            179 s
   33    ``scripts/mutant_shadow.sh 33 thb_l2_maint      299 s
         meta_sent_reg "(state_reg != 4'd0) &&
         (state_reg != S_SETUP)"``
   36    ``scripts/mutant_cone.sh 36 thb_l2_atomic       81 s
         u_alu alu_valid result_entry alu_size
         alu_fail alu_write alu_new 'alu_size ?
         alu_old : {alu_old[HALF_W-1:0],
         alu_old[HALF_W-1:0]}'``
   55    ``scripts/mutant_shadow.sh 55 thb_l1_queue      27 s
         count_reg "1'b1"``
   ====  ==============================================  ==========

The rows other than 17 took 798 s in one run of the target, and row 17
took 568 s in a second run (``scripts/mutant_proofs.sh 17``), so the whole
target took about 23 minutes there. On the merged block, with the host
otherwise idle, the commands of each row passed in 14 s (row 3), 87 s (17),
62 s (21), 44 s (33), 5 s (36) and 5 s (55), run one row to a clone side
by side.

Row 3 changes the guard that stops elaboration at illegal code sizes, and
is proved with ``--miter`` at the data word size (64 bits) and the tag
entry size (46 bits).

Row 17 sets the default of the PX_4X4 payload in ``thb_zcomp_pack`` to ones
instead of zeros. The default survives only in the slots of unused
subtiles, which lie beyond the two payload sectors of a D24 block and the
four of a D16 block. ``scripts/mutant_child.sh`` proves in its first task
(engine ``abc pdr``) that the shadow packer gives the same code and sector
count as the original for every input, and the same payload in every beat
up to the block's last. Its second task (``smtbmc`` with bitwuzla,
k-induction of depth 1) proves, with that contract assumed, that
``m_data`` equals the data of a shadow of the output buffers filled by the
shadow packer. The
invariants that carry it state that the free credits, the blocks between the
read stage and the buffers and the full buffers always add up to four, that
the full buffers run from the head to the tail, that a block is never
written into a full buffer, and that the output beat never passes the head
buffer's last beat. The payload is read only by the output buffers, and the
code and sector count are equal, so no other register of the two designs
can differ. The lanes, the statistics, the offset coder and the final
stage's data registers are replaced by free values. A variant of the
contract that also compared the beat after the last failed in its first
frame, as it must. The second task with yices instead of bitwuzla, and with
``abc pdr``, ran past ten minutes without a result and was stopped.

Row 21 sets the stored bit of the reference pixel to one in
``thb_zdecomp_count``. The bit enters only the sums of plane B and of the
diagonal plane A, and a one-plane tile has neither, because
``thb_zdecomp_tile`` and ``thb_zdecomp_subtile`` clear ``diagonal`` and
``plane_b`` with ``two_plane``. Those two modules are the only users of
``thb_zdecomp_count`` and hold no state, so a miter of each with its mutant
covers every use. eqy was not used, because it cut the tile into 3,892
partitions.

Row 33 gives ``meta_sent_reg`` a reset value of one instead of zero. The
register is read only in the metadata state, and every path from reset to
that state passes the setup state, which clears it. K-induction on a miter
cannot show this, because the walk state before the metadata state lasts any
number of cycles while the register holds its value. ``scripts/mutant_shadow.sh``
proves it on one copy of the maintenance engine instead. It places a shadow
register beside ``meta_sent_reg`` in ``thb_l2_maint_meta``, repeats each of
the register's one-line updates for the shadow with the mutant's line in
place of the original, and proves by k-induction (depth 2) from a reset in
the first cycle that the two are equal outside the idle and setup states.
The guard names the idle state by its value (``4'd0``), because
``thb_l2_maint_meta`` receives the state register as a port and declares
only the states it uses. The script lists the lines that read the register
(the metadata request valid and the metadata done update), and both are read
only in the metadata state, so the mutant cannot change any other signal.
A variant with the shadow's clear in the setup state removed failed its base
case three cycles after reset.

Row 36 fills the upper half of the aligned old word of a 32-bit atomic in
the upper lanes with ones instead of zeros. ``in_old`` is read only by the
ALU (``u_alu``), whose two stages carry the upper half into the 64-bit
sums, compares and logic results and into ``m_old``. Every one of them is
selected away for a 32-bit operation. ``scripts/mutant_cone.sh`` copies the
module with a shadow of ``in_old`` driven by the mutant's line and a shadow
ALU that reads it, and proves by k-induction (depth 4) that each expression
through which the module reads the ALU equals its shadow, whenever
``rst_n`` is high after a reset held for the first three cycles. The reset
lets the ALU registers without a reset load the same values in both copies,
as they would in the design and its mutant, which start from one state. The
script lists the lines that read the ALU outputs, and each reads them only
through one of the checked expressions (``m_old`` only through the result
word). A run that checked all of ``alu_old`` instead of the result word
failed, as it must. eqy was stopped after the first partitions of 981, at
about three a minute.

Row 55 widens the zero fill of the push term in the queue count update of
``thb_l1_queue`` by two bits. The sum is cut back to the three bits of
``count_reg``, so its value cannot change. ``scripts/mutant_shadow.sh``
proves by induction that ``count_reg`` equals a shadow register updated by
the mutant's line in every state. An eqy run of the same row was stopped
after ten minutes on the partitions of the queue entries, which the mutant
does not touch. The row had once been marked equivalent on a bounded check
alone, and this is its first proof.

Table Run
---------

The whole table of 52 rows was run once on seed 1 with
``scripts/mutant_run.sh -j 3`` on cores 2 to 7 of a host loaded by other
builds (load average 14 to 21 on eight cores), with the compiler cache of
every unit test filled. It took 56 minutes and printed
``mutants: 42 killed, 0 survived, 0 waived, 6 equivalent, 0 no-build (4
timeout, 0 line-gone, 0 known survivors)``, and so failed. The rows marked
equivalent are 3, 17, 21, 33, 36 and 55. The four timeouts are slice rows
29, 47, 48 and 49, whose builds passed the limit of 900 s because the
change of one of their modules recompiles most of the slice test's files,
with one compile job each. They were run again with ``MUTANTS_TIMEOUT=2400``,
one at a time, and all four were killed.

Formal Proofs
=============

``make formal`` runs the SymbiYosys proofs under ``dv/formal``, which
``make ci`` runs beside the mutant proofs. Each proof is one harness module
that drives its unit at a small size from reset, constrains the inputs by
the unit's handshake rules and states each property as a one-expression
assertion. The bound checker of each unit states the same properties as
concurrent assertions, which run in every Verilator test of the unit. There
the order checks compare every word with a model queue instead of two
tagged words. The write-back buffer's checker (``thb_mif_wbb_chk``) runs in
the memory interface unit test. Two crossbar queue properties are stated in
the harness only.
These are that no code error is reported, because the unit test injects
errors, and the bound on a head's wait for its refill, which is proved for
two queues and packets of two words only.

``scripts/formal.sh`` runs the proofs ``JOBS`` at a time, each within
``FORMAL_LIMIT`` seconds (600 by default), and writes one line per proof to
``build/results/formal.txt``. The crossbar queue proof with the read port
held took 191 s on a loaded host beside a synthesis run, so the limit leaves
room for a slower host. A proof in prove mode passes only when it
holds in every reachable state. A time-out, an error, a counterexample or an
undecided proof fails. A proof listed as ``formal NAME`` in
``dv/known_failures.txt`` is reported as a known failure.

Order, loss and duplication are proved with two tagged words. The harness
picks two distinct arbitrary words, lets each enter at most once and the
first before the second, and counts the words ahead of each with one
``thb_formal_tag`` instance a word (``dv/common``), shared by the FIFO and
crossbar queue harnesses. It asserts that
a tagged word is the head exactly when the words ahead of it have left, and
that a word equal to a tagged one leaves only from that position, so a lost,
duplicated or reordered word fails.

The proofs are listed in the table below with their times from one run of
``make formal JOBS=2`` on a loaded host, which took 255 s, but for the
held-port crossbar queue proof, which was run again on its own.

.. table:: Formal proofs (``make formal``)

   ===================  ================================  ================  =======  =========  ====
   Proof                Property                          Size              Engine   Depth      Time
   ===================  ================================  ================  =======  =========  ====
   ``credit_cnt``       count in range, count plus        ``MAX`` 5         abc pdr  unbounded  1 s
                        credits held equals ``MAX``
   ``fifo``             two tagged words in order, once   ``DEPTH`` 3,      abc pdr  unbounded  12 s
                        each, count, no push when full,   4-bit words
                        no pop when empty
   ``fifo_ram``         as ``fifo``, with the RAM model   ``DEPTH`` 5,      abc pdr  unbounded  72 s
                                                          4-bit words
   ``rr_arb``           one-hot grant to a requester, a   ``N`` 4           abc pdr  unbounded  1 s
                        held request granted by its
                        ``N``\ th round
   ``xbar_queue``       per queue, two tagged words in    2 queues of 2,    abc pdr  unbounded  55 s
                        order, once each, no code error   one pop a cycle
                        reported
   ``xbar_queue_hold``  as ``xbar_queue``, and an empty   2 queues of 2,    abc pdr  unbounded  191 s
                        head of a queue holding words     read port held
                        waits at most four cycles         per packet of
                                                          at most 2 words
   ``mshr_merge``       compare finds the live MSHRs of   2 MSHRs of 2      abc pdr  unbounded  178 s
                        the line, two tagged requests     requests, 8-bit
                        answered once each from their     beats
                        own line's fill, in merge order
   ``wbb_order``        writes of one line issued and     2 entries, one    abc pdr  unbounded  4 s
                        answered oldest first, a match    for metadata
                        names the youngest entry
   ``wbb_beats``        W beats in AW order, each with    4 entries, one    abc      12 steps   72 s
                        the last flag, strobes, poison    for metadata,     bmc3
                        and data written to its half      64-bit beats
   ===================  ================================  ================  =======  =========  ====

A round of the arbiter is a cycle with ``advance`` and a grant, so with
``advance`` held high a waiting request is granted within ``N`` cycles. The
credit harness allows a return only while the sender holds a credit and a
take only while one is available, as the credit protocol requires.

The crossbar queue proofs run with one 64-bit payload word and four control
bits (``WIDTH`` 68, ``CONTROL_CHECK_W`` 4) and the RAM model, which injects
no error. A push into a queue with no credit left and the pop of an empty
head are excluded. The payload word is held at zero and the tagged words
differ in the four control bits. With a free payload word abc pdr had not
closed after two and a half minutes, and a bounded smtbmc check had not
passed step 5 with yices after 40 s, nor step 6 with bitwuzla after 80 s.
With two free payload bits the one-pop proof closed in 108 s, above the
time this target allows. The payload codes of
arbitrary words are therefore checked by simulation only.

With the read port held per packet a head may wait for its refill while
another queue holds the port. That proof lets every packet end within two
words and requires an empty head of a queue that holds words to be refilled
within four cycles, so a lost word is caught as a wait past the bound or as
the wrong word at the head. Its reads are chosen a cycle ahead, and the hint
of the slice ends is a free input, so the proof covers every hint. A bound
of three cycles does not hold. The one-pop proof requires the head to be valid
whenever the queue holds a word.

The MSHR proof drives ``thb_l1_mshr`` in the place of the decide stage.
A load merges only into an MSHR that the compare finds for its line and
that is valid, installable, of the current generation, not filled and not
full, and otherwise it allocates one. An installable allocation is made only
while the line has no current MSHR. Every miss receives two beats, one per
chunk, and an install ends only after it was taken. Two tagged requests enter
at most once each by an allocation or a merge, the first before the second.
The harness asserts the properties below.

- The compare finds exactly the valid MSHRs of the line.
- A tagged request is answered once, and only after it entered.
- Its MSHR stays allocated until it is answered.
- Its answer carries the data and error of its own chunk from the complete
  fill of an MSHR of its line.
- Of two requests merged into one MSHR, the first is answered first.
- No error event is reported.

That every tagged request is answered at all is a liveness property and is
not proved, only that its MSHR is not freed before its answer. The answer
order, the data of an answer and the held MSHR are stated in the harness
only. The L1 checker states the merge rules that the harness assumes.

The proof runs at the size set by a formal copy of the size definitions
(``THB_L1_MSHRS`` 2, ``THB_L1_MERGE`` 2, ``THB_BEAT_W`` 8). Lines differ in
their two low bits with the other 31 held at zero, beats carry one free data
bit, and merged requests differ in their chunk and two tag bits with every
other field zero. The SECDED encoder and decoder are replaced by error-free
models (``dv/formal/mshr_merge``), because no error is injected. The codes of
the merged-request RAMs are therefore checked by simulation only. The merge
choice of the decide stage (``thb_l1_pipe`` and ``thb_l1_hazard``), which uses
the compare of the previous stage with the previous allocation added, is not
part of the proof. That no request of another line is merged is proved for
the compare and assumed for the choice. The script maps memories and gates
before the engine runs. In one pair of runs on a loaded host this took the
proof from 333 s to 143 s, but a counterexample then has no trace written,
although the engine still returns FAIL and the runner reports it.

Both write-back buffer proofs use one harness (``dv/formal/wbb_order``),
with a parameter that selects the line properties or the beat properties.
The harness chooses an arbitrary line and lists the unanswered entries of
that line in allocation order. It asserts that an entry of the line is
issued only as the oldest of them, that entries of the line are answered
oldest first, and that a match query of the line is answered in the next
cycle with the youngest unanswered entry (an allocation in the query cycle
counts, an entry answered in that cycle does not). Proved, these show that
the writes of the line reach AXI in allocation order, one at a time unless
an entry timed out, and that a read which waits for the youngest entry
finds the younger data in memory.

The beat properties follow one write at a time. A free input picks any
issue while no other write is followed, and the harness records the halves
that write sends and the number of beats of older writes still to be taken
on W. The beats of the followed write must then carry the last flag,
strobes, poison and two-bit data tag written to their halves, and no beat
may leave while no issued write owes one. Beats are counted rather than
writes, because a timed-out entry is freed once its rows are read and can
be issued again while beats of its old attempt still wait for ``wready``.

The slice allocates only against the room counts and writes each half of
an entry once, from the allocation cycle to its last write. A response
comes only for the live attempt of an entry, after the last W beat of that
attempt, as AXI requires and as the write port delivers it (responses to a
timed-out attempt are dropped there). Retries, timeouts, barriers, AW and ID
availability and ``wready`` are free. Lines differ in their low bits (one
bit at two entries, two at four), and the SECDED models are the error-free
ones of the MSHR proof. The script maps the memories and gates before the
engine runs, because the non-power-of-two queues and pools leave undefined
bits that the AIGER writer refuses. A counterexample then has no trace
written by the runner, but the engine's witness can be replayed by the
``sim`` command of Yosys on the design after the same passes, which gives a
VCD file.

An earlier form of the harness kept a queue of issued writes, one slot an
entry, and ``abc bmc3`` found a counterexample at step 13. Replayed, it
showed metadata entry 3 timed out as issued with ``wready`` held low, its
row read into the W beat queue, the entry freed, allocated again and issued
while its old beat still waited, so a fifth write entered the four-slot
queue. The Memory Interface datasheet allows this (Section 6), so the
fault was in the harness, and the same harness let a response follow the
old attempt's last beat instead of the new attempt's. Both were corrected
as described above.

The line properties close at two entries only. At that size a chain of one
line holds one data entry and the metadata entry, so two data entries of
one line in one ready queue are covered by the unit test and its checker
only. The beat properties are bounded, and the table of proofs states their
depth. The line properties caught two planted faults at two entries, an
allocation that never blocks behind an older entry of its line and a line
match that ignores an allocation in the query cycle. The beat properties
caught a W path that reads the first row of a two-beat write twice. In a
copy of the harness with cover statements, an answer, an issue and a match
with a younger entry of the line waiting, and a timeout of an issued entry
of the line, were each reached within four steps. The runs that did not
close are given in the table below.

.. table:: Write-back buffer runs that did not close

   ==================================  ==================  ===================================
   Properties and size                 Run                 Result
   ==================================  ==================  ===================================
   Line and beat, 4 entries            ``abc pdr``, 900 s  undecided at the limit, earlier
                                                           harness
   Line and beat, 4 entries            ``abc pdr``         stopped undecided after 1,150 s
   Line, 4 entries                     ``abc pdr``         stopped undecided after 980 s
   Line, 4 entries, one-bit lines      ``abc pdr``         stopped undecided after 360 s
   Line, 3 entries, one-bit lines      ``abc pdr``, 900 s  undecided at the limit
   Line and beat, 2 entries            ``abc pdr``         line properties proved, beat
                                                           properties stopped undecided
                                                           after 150 s
   Beat, 2 entries                     ``abc bmc3``,       no counterexample to step 16 at
                                       1,200 s             the limit
   ==================================  ==================  ===================================

The times are wall-clock times of runs beside other jobs on a loaded host.

Each harness was checked once against a deliberately broken copy of its
unit, outside the repository, and every fault below was found with a
counterexample. The faults were a credit counter that counts up when a
credit is taken and returned in one cycle, a ``thb_fifo`` read pointer that
skips an entry at the wrap, a fixed-priority ``thb_rr_arb``, a RAM model that
flips a bit of one address (``fifo_ram``), and a crossbar bypass that passes
words stored in the RAM (``xbar_queue_hold`` alone, and ``xbar_queue``
together with the RAM fault). The MSHR harness was also run with
an answer engine that ends a buffer's answers one slot past the merge count,
and ``abc bmc3`` found a counterexample at step 8.

Gate-Level Checks
=================

The layout requirement asks that each synthesized netlist leave reset from
an unknown state with every control output known, and that a synthesized
netlist pass one top-level run. ``syn/gate.sh`` runs both checks on the
results of the OpenROAD flow. ``make pnr`` calls it after the layouts, and
``make gate`` runs it alone, on the units in ``GATE_WORK`` (``build/pnr``
unless given) and on the ``make synth`` results. Neither check is part of
``make ci``.

Reset from X
------------

``syn/gate.sh reset WORK_HOME UNIT...`` simulates the synthesized netlist of
each unit (``1_2_yosys.v``, or ``1_synth.v`` as earlier flows name it) and,
when the unit was routed, its final netlist (``6_final.v``) or, before the
final step, a netlist that OpenROAD writes from ``5_route.odb``. Icarus
Verilog 13 reads the netlist with the ASAP7 RVT cell models and ``empty.v``,
taken from the flow installation at run time, and with the macro models of
``dv/gate``. The timing blocks of the cell models are ignored, so the
simulation has no delays. Every flop and every macro word starts at X.

``syn/gate_tb.py`` writes the testbench from the ports of the netlist's top
module. It holds every input at 0, holds ``rst_n`` low for 16 cycles,
releases it between two rising edges and samples the control outputs at
each of the next 32 falling edges. A glue unit without an ``rst_n`` port is
clocked with its inputs idle and checked in the same way. The conditions
that fail a unit are listed in the following table. Each netlist gives one
line, and the script exits with 1 when any line fails.

.. list-table:: Failures of the reset check
   :header-rows: 1

   * - Condition
     - Line
   * - A bit of a control output is X or Z at a sample
     - ``FAIL unknown after reset:`` and the outputs
   * - No synthesized netlist
     - ``FAIL no synthesized netlist``
   * - A routed database from which no netlist is written
     - ``FAIL no netlist written``
   * - An Icarus error, unknown module or port warning
     - ``FAIL Icarus compile`` or ``FAIL Icarus port warning``
   * - A simulation error, a time-out or no result line
     - ``FAIL Icarus run`` or ``FAIL no result line``
   * - The macro models differ from the array
     - ``GATE models FAIL``

An output is a control output when the last word of its name, split at
underscores and without the bit index of a split bus, is one of the words
below, or when it ends in ``valid``, ``ready`` or ``slverr`` (the AXI and
APB signals such as ``m_axi_awvalid`` and ``s_apb_pslverr``).

.. list-table:: Control words
   :header-rows: 1

   * - Kind
     - Words
   * - Handshake and flow control
     - ``valid``, ``ready``, ``req``, ``request``, ``ack``, ``grant``, ``admit``, ``credit``
   * - Completion and state
     - ``done``, ``busy``, ``idle``, ``full``, ``empty``, ``ok``
   * - Errors and interrupts
     - ``err``, ``error``, ``irq``, ``interrupt``

The fields of a channel's payload (``m_ack_cluster``, ``fill_done_trk``)
are not control outputs. Nor are the payload flags ``P_err``, ``P_error``
and ``P_sector_valid`` of a unit that also has the output ``P_valid``
(``m_fill_err`` and ``m_fill_sector_valid`` beside ``m_fill_valid``),
because a receiver reads them only with the valid, and a registered output
stage holds them in unreset data flops. A configuration field whose name
ends in a control word (``cfg_wcb_idle``) is checked as well, which is
harmless because such registers are reset. Each payload flag left out is
named with its valid in the testbench log, and counted on the unit's line.
No other control output is exempted at present. An exemption is an entry of
``EXCEPTIONS`` in ``syn/gate_tb.py`` with its reason, and it is printed in
the testbench log of every run.

The check was run once with a testbench that never asserted ``rst_n``, and
it reported three unknown control outputs of ``thb_l2_adm``.

The check was run on the netlists listed below, each synthesized at full
size from this RTL by the stock flow. No routed netlist of this RTL was
available to it. Each line lists the control outputs checked and the
payload flags left out.

.. list-table:: Reset checks run (``syn/gate.sh reset``)
   :header-rows: 1

   * - Unit
     - Netlist
     - Control outputs
     - Payload flags
     - Result
   * - ``thb_ras``
     - synthesized, 52,464 cells
     - 7
     - 0
     - pass
   * - ``thb_l2_adm``
     - synthesized
     - 11
     - 0
     - pass
   * - ``thb_l2_dq``
     - synthesized, 10 macros
     - 7
     - 0
     - pass
   * - ``thb_l2_out``
     - synthesized, 11 macros
     - 9
     - 0
     - pass
   * - ``thb_l2_slice_err``
     - synthesized, 1 macro
     - 7
     - 2
     - pass
   * - ``thb_l2_trk``
     - synthesized, 420,861 cells
     - 21
     - 2
     - pass

The trackers' first netlist (395,914 cells) failed the check with
``in_pair_full``, ``c_full`` and ``s_fill_ready`` unknown, because they read
fields that were not reset: ``full_reg`` of the wait entry that an input
names (``thb_l2_trk_pool``), and ``na_reg`` and ``pair_reg`` of the tracker
that ``s_fill_tag`` names (``thb_l2_trk_line``, ``thb_l2_trk_fill``). The
RTL simulations start these flops at random values and could not show it.
The three marks are now reset, and the netlist of that RTL passes.

Macro Models
------------

The platform's RAM macros have no simulation models, so ``dv/gate`` holds a
behavioural model of each macro kind that the RAM wrappers use, with the
pin names of its LEF and Liberty views. Each fakeram model instantiates
``thb_gate_ram_sp`` and each fakeregfile model ``thb_gate_regfile`` at its
width and depth. Their behaviour is given in the following table.

.. list-table:: Macro models
   :header-rows: 1

   * - Macros
     - Pins
     - Behaviour
   * - ``fakeram7_2048x39``, ``fakeram7_256x32``, ``fakeram7_128x64``
     - ``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in``, ``rd_out``
     - A write stores ``wd_in`` and leaves ``rd_out`` unknown. A read loads
       ``rd_out``, which holds otherwise.
   * - ``fakeregfile_128x64``, ``fakeregfile_64x64``, ``fakeregfile_32x46``
     - ``wclk``, ``wen_in``, ``waddr_in``, ``wdata_in``, ``wmask_in``,
       ``rclk``, ``ren_in``, ``raddr_in``, ``rdata_out``
     - A write on ``wclk`` is masked by bit. A read on ``rclk`` loads
       ``rdata_out``, with the old data on a same-address write, and it
       holds otherwise.

An unknown enable, or an unknown write address with the enable set, makes
the read data unknown and, when a write may have happened, every word, so
an X on a macro's control pins cannot go unseen. Under Verilator these X
values become random values.

Before the units, ``syn/gate.sh reset`` runs ``dv/gate/tb_gate_macros.sv``
in Icarus. It drives ``thb_ram_sp`` and ``thb_ram_1r1w`` with
``THB_SYNTH_MACROS`` defined at six sizes, one for each macro kind and with
more than one row or column of macros, and compares every read with an
array. It writes every word, then makes 4,000 cycles of random reads and
writes, 13,981 reads in all. A copy of each of the six models with its read
data inverted failed it.

Top-Level Run on a Netlist
--------------------------

``syn/gate.sh top WORK_HOME [UNIT [RUN]]`` runs one run of the top-level
test with the full-size synthesized netlist of a unit in place of its RTL.
The unit is ``thb_ras`` and the run ``regs`` unless given. The RAS unit is
used because it has one instance, its bound checker (``thb_ras_chk``) reads
only its ports and so runs on the netlist too, and no backdoor of the
testbench reaches into it. The ``regs`` run reads and writes its registers,
the surface table and the error registers over APB. The slice units have
four instances each, take parameters from the slice and are reached by
backdoors and parameterized checkers, so their netlists cannot stand in for
the RTL without changes to the testbench.

Verilator does not take the user-defined primitives of the cell models, so
Yosys reads the ASAP7 Liberty files of the typical corner for the cell
functions (``read_liberty -ignore_miss_func``) and the macros as black
boxes, flattens the netlist into its own gates and writes it as Verilog.
The netlist then declares the unit's parameters with the values it was
synthesized with (the RTL defaults and any ``THB_PARAMS`` line of
``syn/config.mk``) and stops the run when the parent gives other values.
``scripts/build_test.sh`` builds the testbench in a folder of links to the
repository, whose file list replaces the unit's top file
(``rtl/ras/thb_ras.v``) with the netlist and adds the macro models. The other
files of the unit stay in the list, unused. The run takes seed 1 and the
plus-arguments of its line in ``dv/top/top/runs``, and its verdict follows
the runner's rules (Verdicts and Known Failures), except that a known
failure does not pass.

The ``regs`` run on seed 1 passed with the full-size synthesized netlist of
``thb_ras`` (52,464 cells) in place of its RTL. Flattening took 25 s and
713 MB, and the build about 30 minutes on the loaded host.

Planned Cases for Units Not Yet Built
=====================================

The review cases and required corner cases below need units that are not
built yet (atomic unit, metadata cache, maintenance engine and the data
double-bit actions). Each becomes a directed top-level case when its
unit lands. The rule each one checks is stated in the interface datasheet.

.. table:: Planned cases

   ==========================================  ================================
   Case                                        Stimulus and check
   ==========================================  ================================
   Review 5, atomic then load in the ALU       An atomic followed at once by a
                                               load of the same element from
                                               the same wavefront; the load
                                               returns the atomic's result
   Review 6, failed metadata write             Write error responses on data
                                               and metadata write-backs, below
                                               and above the retry count, then
                                               reads of every affected block;
                                               reads past the count get errors
   Review 7, metadata read timing out          An eviction and data trackers
                                               parked on a metadata read that
                                               times out; the eviction's code
                                               lands, waiting reads get errors
   Review 9, double-bit in a dirty pair        In the ``errors`` run. A
                                               double-bit error in each line
                                               of a managed block, clean
                                               and dirty; no line is lost and
                                               only a dirty poisoned sector
                                               reads as an error
   Review 17, read during fast clear           A read and a small store to a
                                               block of the surface in the
                                               window between invalidation and
                                               its code write; after the
                                               command every read returns the
                                               clear value or the store
   Review 18, timed-out compressed fill        A store into a P1_8X8 block
                                               whose fill times out, then an
                                               eviction and reads of every row;
                                               every row reads as an error
   Review 19, one failed half of a block       In the ``errors`` run. Line 0's
                                               write of a raw managed
                                               block fails after its retries,
                                               line 1's succeeds; reads of
                                               both lines get errors
   Eviction with a metadata miss and a fast    The block ends as CLEAR with
   clear in flight                             its eviction ordered first
   System release racing an agent atomic       The release's barrier waits for
   on one line                                 the atomic; the litmus outcome
                                               is one the model allows
   ==========================================  ================================
