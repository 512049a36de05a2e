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
   * - Atomic unit, metadata cache, maintenance engine, quarantine table,
       managed way pairs and the double-bit actions in the L2 slice
     - Not built yet. The slice answers an atomic with one error beat and
       completes a maintenance command at once with an error.
   * - AXI5 atomics in the memory interface (``AWATOP`` is driven zero)
     - Come with the atomic unit
   * - Figures at the cluster ports: compressed against raw fill, codec rate
       with all depth traffic missing
     - Need surfaces, which need the metadata cache
   * - Depth run of the top-level test (``top_raw.depth``) fails
     - Depth compression not yet in the slice. The run stays in the known
       failures until the compression path reaches the top level.
   * - Coverage, formal and ``make pnr`` and ``make synth`` targets
     - Join CI once every unit runs at the top level

Failing Tests
-------------

The runs below are listed in ``dv/known_failures.txt``.

.. list-table:: Failing runs
   :header-rows: 1

   * - Run
     - Reason
   * - ``top_raw.raw`` and ``top_raw.targets``
     - Every client port is ready 32 cycles after reset, about 480 cycles
       before ``STATUS.INIT_DONE`` reads 1, which the reset rules of the
       interface datasheet forbid. The check fails every run at its end.
       The ``raw`` runs of seeds 1 and 2 also stop in their first random
       phase, where a load performed in memory (system scope on a
       system-coherent page, and uncached) returns a byte that memory never
       held. Seed 3 stops there on an agent-coherent load that returns a
       value no write of its byte ever held.
   * - ``top_raw.litmus``
     - Its atomic counters need the atomic unit. On seed 1 every message
       passing and store buffering round passes before the counters.
   * - ``top_raw.atomic``
     - Needs the atomic unit and AXI5 atomics in the memory interface. On
       seed 1 the memory model's own check of 36 atomics and four poisoned
       writes passes, and the first L2 atomic gets an error response.
   * - ``top_raw.maint``
     - Its final image needs the flush-all command of the maintenance engine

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
   * - The interface datasheet numbers block codes as nibbles of the
       metadata line without saying which half of a byte holds an even
       nibble
     - The depth run takes the low half, as the codec datasheet numbers
       payload bits
   * - The depth run measures the compressor rate on the write-backs of a
       flush all after the write walk, not on evictions during the walk
     - Its surfaces are smaller than the L2, so the walk alone evicts
       nothing. The figure can be held down by the flush's cache walk.
   * - The depth run cannot see when the slice evicts a block, so the
       eviction during a metadata miss is only known to start with a flush
       of its range while the metadata read is held
     - The ports give no earlier sign of the eviction
   * - The depth run's eviction pressure does not evict every surface
       block, and the flush all writes back the rest. The suite run uses
       8,192 lines (a quarter of the L2) against a default of 36,864
     - The default takes about 20 minutes on a loaded host, past the run
       time limit. The count of blocks written back by eviction is printed.
   * - The depth run has not yet produced a compressed-fill or codec-rate
       figure
     - Without a compression path and a maintenance engine in the slice,
       every sample hits in the L2 or reads nothing at the memory ports, and
       the run reports that as a failure
   * - The reset-in-traffic, second random and read-back image phases of the
       ``raw`` run, and the random phase with atomics and the final image,
       have not yet run against the RTL
     - Every ``raw`` seed stops in its first random phase, and the other runs
       stop on units not yet built
   * - The effect of history pruning on run time is not shown. On the
       ``raw`` run of seed 1, up to its first mismatch at cycle 36,000, the
       model took about 1% of the samples with the earlier model, with
       pruning and with ``+no_prune`` alike (168 s and 166 s of user time).
     - The runs that build long histories (litmus counters, the later random
       phases) stop earlier on RTL faults or missing units, so they could not
       be timed
   * - A top-level run at ``-O0`` simulates about 220 cycles a second of
       user time. The ``raw`` run reached cycle 36,000 (its first random
       phase) after 166 s of user time and 572 s of wall time on a loaded
       host, so its whole length may pass the ten-minute limit of one run
     - The block's own simulation dominates; the model is about 1% of it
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
   * - ``thb_l2_tag.v`` (975 lines) and ``thb_l2_tag_decide.v`` (779 lines)
       are past the 600-line split guideline
     - To be split
   * - The slice's 32-entry table of non-allocating reads is an admission
       resource, so it limits uncached reads in flight
     - Correct; a bandwidth limit for uncached traffic only
   * - The L2 slice unit test takes over eight minutes to build on a loaded
       host
     - Unrolled loops over 128 trackers and 64 wait entries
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
   * - The L1 unit test's L2 model keeps no system-coherent generation, so
       system barriers and acquires are checked there only as four
       acknowledgements
     - The slice side is tested with the slice
   * - The RAM checkers' unknown-value assertions never fire under Verilator
     - Verilator simulates two states. The address range checks do run.
   * - ``make ci`` took about 20 minutes on a loaded 8-core host, over the
       ten-minute aim
     - Test builds dominate; the crossbar testbench alone produces about
       25 MB of C++. The models are compiled without optimisation, and every
       mutant rebuilds its unit's testbench.
