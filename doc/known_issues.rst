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
   * - L2 tag pipeline, trackers and slice (``thb_l2_tag``, ``thb_l2_trk``,
       ``thb_l2_slice``)
     - Not landed yet
   * - Top level ``thb_top``
     - Needs the L1 and the slice
   * - Atomic unit, metadata cache, maintenance engine, quarantine table
     - Not built yet
   * - AXI5 atomics in the memory interface (``AWATOP`` is driven zero)
     - Come with the atomic unit
   * - AXI5 atomics in the AXI memory model of the testbench
     - The top-level test's memory-atomic phase will fail until the model
       serves them
   * - Top-level test ``tb_top_raw`` (its file list is kept as
       ``test.f.pending``)
     - Needs the top level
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
   * - The crossbar, the L2 data array, the memory interface and the RAS unit
       have not been synthesized or timed at 2.083 ns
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
   * - A store-release or atomic with release holds the whole cluster's
       request stream until its release drain ends
     - Correct but slow under release-heavy traffic; fence releases do not
       block other wavefronts
   * - Removing the generation check from the L1 fill install was not caught
       by the L1 unit test on seeds 1 and 2
     - Found by a planted fault; no test covers that rule yet
   * - The L1 unit test's L2 model keeps no system-coherent generation, so
       system barriers and acquires are checked there only as four
       acknowledgements
     - The slice side is tested with the slice
   * - The RAM checkers' unknown-value assertions never fire under Verilator
     - Verilator simulates two states. The address range checks do run.
   * - ``make ci`` took 18 minutes on a loaded 8-core host, over the
       ten-minute aim
     - Test builds dominate; the crossbar testbench alone produces about
       25 MB of C++. The models are compiled without optimisation, and every
       mutant rebuilds its unit's testbench.
