============
Known Issues
============

.. sectnum::

Open Items
==========

Each line below is a failing test, a missed or unmeasured target, a feature
not yet built, or a weakness found by a model, a test or by reading, with
its reason. Work may land with these items open. A release has none of the
first three kinds.

Features Not Yet Built
----------------------

The units and features below are not in the shipped build yet.

.. list-table:: Features not yet built
   :header-rows: 1

   * - Item
     - Reason
   * - Atomic unit, maintenance engine, quarantine table and the double-bit
       actions in the L2 slice
     - Not built yet. The slice answers an atomic with one error beat and
       completes a maintenance command with an error (the whole-cache flush
       and invalidate reach the metadata cache only).
   * - The top level ``thb_top`` lints but has not been simulated
     - The top-level test has not been run against it yet
   * - AXI5 atomics in the memory interface (``AWATOP`` is driven zero)
     - Come with the atomic unit
   * - AXI5 atomics in the AXI memory model of the testbench
     - The top-level test's memory-atomic phase will fail until the model
       serves them
   * - Top-level test ``tb_top_raw`` (its file list is kept as
       ``test.f.pending``)
     - Not yet run against the top level; its build of the whole block has
       not been timed against the CI budget
   * - Figures at the cluster ports: L1 hit latency, unloaded L2 hit latency,
       aggregate L2 hit bandwidth, compressed against raw fill, codec rate
       with all depth traffic missing
     - Need the top level
   * - Coverage, formal and ``make pnr`` and ``make synth`` targets
     - Join CI once every unit runs at the top level

Weaknesses and Unmeasured Figures
---------------------------------

.. list-table:: Weaknesses
   :header-rows: 1

   * - Item
     - Reason
   * - The L1, the crossbar, the L2 slice, the L2 data array, the memory
       interface and the RAS unit have not been synthesized or timed at
       2.083 ns
     - No synthesis run yet. The crossbar's longest expected paths are the
       slice admit through the arbiter to the request multiplexer and the
       response allocator.
   * - The decompressor meets 2.083 ns with +616 ps only before placement
       (ideal clock, no wires), and needs duplicated select registers kept
       apart by its synthesis script
     - Unit-alone synthesis with ``syn/codec/zdecomp.ys``; no placement run
   * - L2 data array read bandwidth on a random mix of halves, pairs and
       single beats is 62.3 to 62.5 bytes a cycle
     - A pair waits one cycle when the read two cycles earlier used its
       partner bank. Line streams and bank-rotating streams reach 64.
   * - A write that times out after it was issued can still reach memory
       after a younger write to the same line
     - The slice must quarantine such a line, as for a write that failed
       after its retries; the quarantine is not built yet
   * - A write-back buffer entry blocked behind an older entry of its line
       does not age until it is unblocked
     - Found by reading the memory interface; no test yet
   * - A corrected single-bit error in the write-back buffer RAM is not
       written back to the RAM
     - The corrected data is used; a second flip in the same word before
       the write leaves would be detected, not corrected
   * - The memory interface keeps one system barrier pending at a time
     - A second barrier waits for the first
   * - ``thb_mif_wbb.v`` holds about 600 lines of logic
     - The write-beat path should move into its own module
   * - ``thb_prio_enc`` is written as a loop that may synthesize as a chain
     - Fine for the small sizes used; a tree form is needed before wide use
   * - The scope model took 260 s on a heavily loaded host, close to the
       five-minute limit, plus about two minutes of C compilation
     - Not yet timed on an idle machine. The model's own section lists
       what it leaves out.
   * - The scope model departs from the specification in a few places
       (system-coherent atomics always go to memory, one tracker per slice,
       every request waits at the head of its queue)
     - Kept small enough to check. The interface datasheet decides.
   * - The tag-pipeline model found that while a set has a parked miss, a
       later hit to the set must also park, and that decide must see every
       tag write made after its own tag read
     - Worked by hand, not run in the model (it needs more requests than the
       model holds). The L2 slice design must follow both rules.
   * - The reference model is slow on bytes with long histories, such as
       litmus counters
     - It needs pruning before the full top-level run fits the CI budget
   * - Mutant 22 (``thb_l1_pipe.v``, the condition that sends the oldest WCB
       entry when the buffer is full) survives the L1 unit test
     - Listed in the known failures; it needs a test that sees the extra
       send, or a proof that it changes no outcome
   * - A double-bit tag error in the L2 slice is logged and the operation
       replays with the decoder's output, which can be wrong
     - The double-bit actions (invalidate the way, quarantine the set) are
       not built yet. This can return wrong data silently.
   * - A second error event in the same cycle of one slice is dropped without
       being counted
     - The slice reports one event a cycle; a small event queue is needed
   * - The slice's data array checks whole halves, so a never-written word
       beside a valid sector can log a spurious data error event
     - No client sees an error from it
   * - ``thb_l2_slice.v`` (1,253 lines), ``thb_l2_tag_decide.v`` (1,090),
       ``thb_l2_tag.v`` (1,036) and ``thb_l2_trk.v`` (896) are past the
       600-line split guideline
     - To be split
   * - The slice's 32-entry table of non-allocating reads is an admission
       resource, so it limits uncached reads in flight
     - Correct; a bandwidth limit for uncached traffic only
   * - The L2 slice unit test takes about ten minutes to build on a loaded
       host (9 min 54 s measured with both codec units in it)
     - Unrolled loops over 128 trackers and 64 wait entries, and the
       compressor and decompressor
   * - The compressor misses 2.083 ns: worst slack -526 ps after a rough
       placement and buffering (best measured -475 ps, on an earlier
       revision)
     - Two attempts were made (output buffers taking ``m_ready`` out of the
       stall logic, and an earlier format select in the statistics tree).
       The worst path is the shared stage-advance net. Splitting it into
       registered per-stage enables is the next step.
   * - The installed ``yosys-abc`` crashes in ``&nf``, ``stime``, ``buffer``,
       ``upsize`` and ``amap`` with the ASAP7 libraries
     - The codec scripts map with ``map -D 2083`` instead. The stock flow's
       ABC script uses ``&nf``, so ``make synth`` may hit the same crash.
   * - A store-release or atomic with release holds the whole cluster's
       request stream until its release drain ends
     - Correct but slow under release-heavy traffic; fence releases do not
       block other wavefronts
   * - Removing the generation check from the L1 fill install was not caught
       by the L1 unit test on seeds 1 and 2
     - Found by a planted fault; no test covers that rule yet
   * - A block read miss of a managed block costs four tag accesses (limit
       three, review finding 11)
     - The second line part looks up the set again before it joins the
       pair tracker. A whole-block write costs three.
   * - The respin of a pair eviction kills the operation from a decide-stage
       decision, so the decide logic now drives arbitration in the same
       cycle
     - Not synthesized. The raw path's kill came from a register.
   * - A pair eviction with two dirty lines takes two decide passes and one
       WBB entry beyond the admission reservation
     - Bounded by the ``wbb_spare`` condition; the operation spins through
       the kill replay buffer while the WBB is short
   * - The first part of a whole-block write that parks is not known as
       whole when it replays, so it fills the block first
     - Correct but slower; the flag comes from the input queue only
   * - Error beats of a refused managed read carry array data of way 0 of
       the set, as an atomic's error beat does
     - The error flag is set on every beat; the data should be zeroed
   * - The slice's metadata write-back path (reserved WBB entries, one half
       per line) is exercised only by the metadata flush of the managed
       eviction case
     - No test evicts a dirty metadata line yet
   * - A compressed fill's first response beat is 19 cycles behind a raw
       one (limit 12)
     - Measured end to end, so it includes the code read from the metadata
       cache, the match of the other line, the wait for every payload beat
       in the staging slot and the decoder's eight cycles
   * - The decoder rate with every depth read missing is 5.85 to 6.46 cycles
       a block (target 4)
     - Not analysed yet. Each block takes a pair allocation, a code read and
       a memory read, and the test's request issue may also limit it.
   * - The eviction compressor side handles one block at a time, from its
       first beat to its code
     - Simple and deadlock free; the eviction rate of compressed blocks is
       not measured
   * - A WBB entry that receives no payload is closed with an empty write,
       which still issues an AXI write without strobes
     - The WBB has no way to drop an allocated entry
   * - Sixteen staging slots bound the compressed fills whose payload is in
       flight in one slice
     - A pair tracker waits for a slot before its memory read
   * - A read of a managed block is served from the data array after the
       decoded block is written, as a raw line fill is, not forwarded from
       the fill data
     - The slice has no fill forwarding on the raw path either
   * - The eviction of a block with a poisoned sector (stored raw with
       poison, code RAW, by ``thb_zcomp``) is not exercised by the slice test
     - The failed-fill case installs such a block but never evicts it
   * - The old-generation rule for managed fills is not applied
     - Managed blocks are agent-coherent only, so a pair tracker never has
       an older generation
   * - The random traffic of the slice test does not touch managed blocks
     - Managed blocks are covered by the directed cases only
   * - The L1 unit test's L2 model keeps no system-coherent generation, so
       system barriers and acquires are checked there only as four
       acknowledgements
     - The slice side is tested with the slice
   * - The RAM checkers' unknown-value assertions never fire under Verilator
     - Verilator simulates two states. The address range checks do run.
   * - ``thb_meta`` misses 2.083 ns by 63 ps before routing (lookup
       metadata line), and by 47 ps on the wait-list append from decide
     - Unit-alone run with the RAMs replaced by a register. Its script is
       not in the repository. ABC maps the 23-bit lookup add as a ripple
       chain. A carry-select split of that add, and a one-hot tracker select
       from decide to the wait lists, are the next steps.
   * - The metadata cache takes one operation per set every three cycles
     - The set interlock replaces bypasses. A depth stream that needs more
       than one code operation per block on one metadata line is slowed.
   * - ``s_code_ready`` of ``thb_meta`` depends combinationally on
       ``s_code_line``
     - The set interlock compares the offered line with the two decide
       stages. The slice must not wait for ready before raising valid.
   * - A metadata miss that finds all four ways owned by trackers stops new
       code operations until a way is released
     - Rare (four lines of one set pending at once); the held miss retries
   * - FLUSH and INVALIDATE of the metadata cache skip ways owned by a
       tracker
     - Such lines carry traffic accepted before or during the command; a
       later flush writes them back
   * - A double-bit metadata tag error on a way owned by a draining tracker
       drops the line when the tracker finishes, with its dirty codes
     - Logged uncorrected; the set quarantine is later work
   * - A metadata tag event carries the address of the accessed line, not
       the line of the failing entry
     - The failing entry's tag may be the corrupted field
   * - The metadata random test phase injects only single-bit flips and
       FLUSH; fill errors, poison, double-bit flips and INVALIDATE are
       covered by directed cases only
     - The reference model cannot predict which lines are resident when
       those happen
   * - ``make ci`` took about 20 minutes on a loaded 8-core host, over the
       ten-minute aim
     - Test builds dominate; the crossbar testbench alone produces about
       25 MB of C++. The models are compiled without optimisation, and every
       mutant rebuilds its unit's testbench.
