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
   * - Quarantine table and the double-bit actions in the L2 slice
     - Not built yet
   * - The maintenance engine ``thb_l2_maint`` is not connected in the L2
       slice
     - Its slice side (operation kinds, hold, surface idle) is specified in
       the Maintenance Engine Datasheet and not built. Until then the slice
       completes every maintenance command at once with an error.
   * - Atomics in the L2 slice: ``thb_l2_atomic`` and the atomic port of
       ``thb_mif`` are built and unit tested but not connected in the slice
     - The slice still answers an atomic with one error beat. It instantiates
       ``thb_mif``, which ties the atomic port off, until it connects
       ``thb_mif_core`` and ``thb_l2_atomic`` as the L2 Atomic Unit
       Datasheet describes.
   * - Figures at the cluster ports: compressed against raw fill, codec rate
       with all depth traffic missing
     - Measured at the slice only; the top-level depth run is not yet green
   * - Depth run of the top-level test (``top_raw.depth``) fails
     - Seed 1 stopped in its round trip at cycle 1,228 when slice 3 read its
       metadata line on memory port 3, which the test's port check refused.
       The interface datasheet (Section 2) now says that a port carries the
       metadata lines of its own slice, and the check follows it; the run
       has not been repeated since. The flush the run relies on also needs
       the maintenance engine in the slice.
   * - Coverage, formal and ``make pnr`` and ``make synth`` targets
     - Join CI once every unit runs at the top level

Failing Tests
-------------

The runs below are listed in ``dv/known_failures.txt``.

.. list-table:: Failing runs
   :header-rows: 1

   * - Run
     - Reason
   * - ``top_raw.raw``
     - At its CI length (300 random requests a cluster) seed 1 ran to its end
       once, in 1,727 s of simulation, which is past the run limit of 600 s.
       Every data check of every phase passed, including the read-back
       image. It failed three reset checks, each at the first cycle of a
       reset in traffic: the test cleared its ready watch in the same step
       in which it drove reset low, so the check saw the ports of the
       traffic before the reset. The test now clears it one cycle later;
       the run has not been repeated since. Seeds 2 and 3 and the default
       lengths have not been run to their end.
   * - ``top_raw.litmus``
     - Its atomic counters need the atomic unit. On seed 1 every message
       passing and store buffering round passes before the counters.
   * - ``top_raw.atomic``
     - Needs the atomic unit and AXI5 atomics in the memory interface. On
       seed 1 the memory model's own check of 36 atomics and four poisoned
       writes passes, and the first L2 atomic gets an error response.
   * - ``top_raw.maint``
     - Its final image needs the flush-all command of the maintenance engine
   * - ``top_raw.regs``
     - Needs the quarantine table and the double-bit actions. On seed 1 the
       reset values, access types, strobes, unmapped addresses, surface
       table, maintenance interrupt and the views of a failed read passed.
       No L2 tag double-bit error made a set entry or failed its read, and
       the twelfth stopped the run in the bound checker ``thb_l2_trk_chk``
       (``a_wait_list_order``); an earlier run stopped in
       ``thb_l2_tag_chk`` (``a_managed_pairs_whole``) after the third. The
       L1 parity part is not yet checked: after a workgroup-scope load the
       testbench finds no valid L1 way holding the line, so nothing is
       flipped. The likely cause is a load answered from the fill buffer
       before the install, so the test now waits 32 cycles before the
       lookup. That change has been elaborated but not yet built or run.
   * - ``top_raw.errors``
     - Needs the maintenance engine, the quarantine table and the
       double-bit actions. On seed 1 the dirty-block case read its poisoned
       sector as an error, but the flush completed at once without a write,
       so no poison reached memory. The failed-half case saw no error on
       either line and no quarantine entry. The run then hung in the
       timed-out write case, which waited for every cluster to go idle while
       the random traffic went on (a testbench slip). The case now waits for
       its own store only. That change has been elaborated but not yet built
       or run, so no random injection has run yet.
   * - ``top_raw.scrub``
     - The scrubber is not connected in the slice. The run waits up to
       600,000 cycles for the corrected count, far past the run time limit
       on a loaded host (about 100 cycles a second of processor time).
   * - ``top_raw.resets``
     - Its final image needs the flush-all command of the maintenance
       engine. On seed 1 the four resets in traffic, with an access at every
       client port in the first cycle after each, and every register check
       after them passed. The final image then found stale bytes in memory
       (at 0x10_0000_2FF8), because the flush all completed without writing
       back.

Weaknesses and Unmeasured Figures
---------------------------------

.. list-table:: Weaknesses
   :header-rows: 1

   * - Item
     - Reason
   * - The L1, the crossbar, the L2 slice, the L2 data array, the memory
       interface, the decompressor and the full ``thb_top``
       have no synthesis or timing result from ``make synth``
     - Not finished on a shared host. The slice was stopped by the
       out-of-memory killer after 46 minutes at 3 GB, the L1 after 53
       minutes in the first Yosys step. The crossbar is listed separately. Only the RAS unit (+787 ps), the
       slice's tracker pool (+415 ps) and the compressor (+743 ps) have
       results. No failing path is
       known, and none has been looked for in the other units.
   * - The decompressor's only timing figure (+616 ps before placement)
       comes from a unit-alone script that has been removed
     - Not yet run by ``make synth``. The flow flattens the design, so the
       duplicated lane control registers may be merged back into one.
   * - Every slack from ``make synth`` is taken before placement, with an
       ideal clock and no wire parasitics
     - Macro placement, placement and clock tree synthesis have not been
       run
   * - The depth-8 crossbar queues map to 32-word register-file macros, 800
       macros in the crossbar with three quarters of their words unused
     - The smallest one-read one-write macro has 32 words. Flops would be
       smaller and are the likely choice once the crossbar is placed.
   * - Every macro-mapped RAM holds a copy of its last read data in flops
     - The fake macros define no output between reads, and the RAM wrappers
       promise held read data
   * - Register arrays, such as the 16 lines of 1,024 bits in the L1
       write-combining buffer, are synthesized as flops
     - The flow reads the design with memory inference turned off, so only
       the RAM wrappers produce macros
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
   * - AXI5 atomics are not retried after SLVERR or DECERR, although the
       interface datasheet retries every error response
     - A retry could perform the atomic twice in memory
   * - A timed-out AXI5 atomic may still be performed in memory
     - The slice must treat its line as failed (quarantine), as for a write
       that timed out. The quarantine is not built yet.
   * - An AtomicCompare whose address is the upper half of its pair uses a
       single-beat WRAP burst
     - The AXI5 layout of compare and swap values requires it, while the
       interface datasheet says every burst is INCR
   * - The memory interface takes one atomic per line at a time, and an
       atomic waiting for its line holds every later atomic of the slice
     - AXI orders nothing across IDs. A per-line queue would remove the
       head-of-line wait
   * - The L2 atomic unit and the atomic side of the memory interface have
       not been synthesized or timed at 2.083 ns
     - No synthesis run yet. The expected longest paths are given in the
       L2 Atomic Unit Datasheet.
   * - Mutant 33 (``thb_l2_atomic.v``, ones instead of zeros above a 32-bit
       old word) is waived as equivalent on a bounded proof
     - ``scripts/mutant_equiv.sh`` checks four cycles from reset, which is
       enough for one atomic to reach the outputs. A run with eight cycles
       stopped at a 20-minute limit. No output of a 32-bit atomic reads those
       bits.
   * - The slice response port sends array-read beats ahead of the fill
       beats of a non-allocating read, so two responses to one cluster can
       interleave beat by beat
     - The L1 now files beats by MSHR into its two fill buffers. Three fills
       open at once in one cluster (two slices interleaving at the same
       time) would deadlock the L1 response FIFO. A slice that kept each
       response contiguous would remove the case.
   * - ``thb_l1_pipe.v`` holds about 620 lines of logic
     - The release park should move into its own module with the queue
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
       600-line split guideline, and ``thb_meta_pipe.v`` (761) and
       ``thb_l2_maint.v`` (772) are close to it or past it
     - To be split
   * - The slice's 32-entry table of non-allocating reads is an admission
       resource, so it limits uncached reads in flight
     - Correct; a bandwidth limit for uncached traffic only
   * - The L2 slice unit test takes about ten minutes to build on a loaded
       host (9 min 54 s measured with both codec units in it)
     - Unrolled loops over 128 trackers and 64 wait entries, and the
       compressor and decompressor
   * - The compressor is timed only after synthesis (+743 ps, stock area
       ABC script), not after floorplan or placement
     - The floorplan step did not fit in the time available. Its output
       credits add two output buffers of 2,048 bits each.
   * - The installed ``yosys-abc`` crashed before in ``&nf``, ``stime``,
       ``buffer``, ``upsize`` and ``amap`` with the ASAP7 libraries
     - The flow's stock speed script, which uses all of them but ``amap``,
       ran to the end on the RAS unit and the tracker pool. On the crossbar
       it was still running after 67 minutes, so the crossbar and the
       compressor were also started with the stock area script
       (``ABC_AREA=1``).
   * - ABC cannot map the crossbar on this host: the speed script ran for
       67 minutes without finishing, and the area script was killed by the
       out-of-memory killer at 9.4 GB
     - Not analysed yet. Synthesizing the request and response halves
       separately is the next step.
   * - A store-release or atomic with release holds the whole cluster's
       request stream until its release drain ends
     - Correct but slow under release-heavy traffic; fence releases do not
       block other wavefronts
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
   * - While a store-release or atomic with release is parked in the L1,
       younger requests to its line and every other agent or system release
       of the cluster replay at the head of the request queue
     - One request parks at a time. The line rule keeps the cluster's writes
       to a byte in acceptance order, and the release rule lets the next
       drain cover the parked store, which is counted only when it is sent.
   * - The L1 unit test's L2 model keeps no system-coherent generation, so
       system barriers and acquires are checked there only as four
       acknowledgements
     - The slice side is tested with the slice
   * - The RAM checkers' unknown-value assertions never fire under Verilator
     - Verilator simulates two states. The address range checks do run.
   * - Decompress in place takes time in proportion to its range (one block
       operation per kilobyte in each slice)
     - A compressed block that is not cached can be found only from its
       address, so the rule of the interface datasheet (Section 7.1) that
       command time does not depend on the range is not met for command 6
   * - A client eviction of a block between the block walk and the set walk
       of a decompress writes the block raw, but the engine does not wait for
       that write's response
     - The command can report done before that write has its response
   * - A fast clear sets the whole last metadata line of its surface to
       CLEAR, including codes past the surface's last block
     - CLEAR_LINE has no partial form. Those nibbles belong to no block of
       the surface.
   * - Metadata cache maintenance reports no error to the engine
     - A failed metadata write-back during a flush or a decompress is not in
       ``MAINT_STATUS`` bit 2
   * - A line that stays pending forever stops a maintenance command
     - The engine retries the set every 32 cycles and has no timeout
   * - The maintenance unit test models the tag pipeline with a fixed latency,
       without kills, replays or a real decide stage
     - The slice side is tested when the slice connects the engine
   * - ``make ci`` has not been timed whole on two cores. Its checks, timed
       one by one on two cores of a loaded host, add up to about 54 minutes
       without the top-level runs and the elaboration of ``thb_top``,
       against the 90-minute limit. The six top-level runs add up to about
       50 minutes of simulation on one core each (each is cut at 600 s), so
       the two-core total is likely over the limit
     - Lint took 98 s, the unit tests 23 minutes (crossbar at -O0), the
       top-level build 824 s, the other 19 elaborations 151 s and the
       mutants 774 s, before the metadata cache, the codec and eleven new
       mutant rows joined. The elaboration of ``thb_top`` was ended by the
       out-of-memory killer at 3.5 GB on a host whose memory was held by
       other jobs; on a quieter host it passed.
   * - The top-level runs simulate about 90 to 180 cycles a second at
       ``-O0`` (``targets`` took 370 s for 32,500 cycles)
     - At ``-O1`` single files of the top-level model took over five minutes
       each to compile, so the build stays at ``-O0``
   * - CI runs seed 1 of each top-level run, with the random phases of
       ``raw``, ``atomic`` and ``maint`` cut to 300 requests a cluster
     - Seeds 2 and 3 and the default lengths (4,000, 3,000 and 1,500
       requests) are not run in CI, for time, and no run of them has
       finished yet
   * - ``scripts/mutant_equiv.sh`` is a bounded check of four cycles from
       reset, not a full proof
     - Rows 24, 33 and 36 are marked equivalent on it and on their written
       reason. Row 3 is in a combinational module, where the check is
       complete. An induction proof is not set up.
   * - Mutant rows 16 and 27 left the table because their lines are gone
     - Row 16's register became a multi-bit pointer when the compressor moved
       to per-stage valid bits. Row 27's compare now stands in three places
       of the tracker file, none at its line. Two new rows are to be drawn.
   * - Mutant rows 6 and 18 change a line that occurs more than once in its
       file
     - Once lines above them move, these rows report ``line-gone`` and must
       be drawn again
   * - ``thb_meta`` misses 2.083 ns by 94 ps before routing (total
       -3.7 ns), on the decide stage's tag entry writes, the surface bias
       subtract and the tracker counts
     - Unit-alone run with the RAMs replaced by registers. Its script is not
       in the repository, and placement moved the result by about 100 ps
       between runs. Computing the owned ways and the tracker match in A,
       from the line being granted, would shorten the decide stage.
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
   * - The top-level error runs find RAM entries from layouts taken from the
       unit datasheets and unit tests: tag fields in bits 44:0 of an L2 tag
       codeword, L2 data word ``A[5:3]``, L1 data row ``A[11:6]``, metadata
       data row ``{set, way}``
     - A wrong layout shows as an injection whose line is not found or has
       no record, never as a pass. The write-back buffer entry is found by
       comparing its RAM before and after a held flush.
   * - The ``errors`` run does not inject into the L1 MSHR slot RAM, the L2
       wait-data RAM, the depth fill payload RAM or the scope acquire RAM
     - The interface datasheet names no protection for them, so a flip there
       would be silent data that the specification does not rule out
   * - The ``errors`` run injects no double-bit L1 parity errors and no
       double-bit metadata tag errors
     - Parity cannot see two flips. The metadata tag case needs the set
       quarantine, which is not built.
   * - Tag error records are matched on the set bits only (L1 ``A[11:7]``,
       L2 ``A[18:10]``)
     - The recorded tag may be the corrupted field
   * - In the failed-half case the whole-block write-back may be one
       256-byte burst, so the fault can hit both halves
     - The memory model fails whole bursts; the outcome required (the whole
       block quarantined) is the same
   * - The ``errors`` run keeps cluster 7 and its back end for injections
       and probes; random traffic runs on clusters 0 to 6 only
     - An L1 line under injection must not be dropped by another wave's
       acquire before its probe
   * - The full figure of 10,000 injections has not been run
     - A run of 200 takes longer than the CI limit on a loaded host
   * - The ``scrub`` run allows 600,000 cycles for the scrubber and the
       ``errors`` run takes tens of minutes a round
     - The top-level test runs at about 100 cycles a second of processor
       time, so neither fits the run time limit on a loaded host
   * - The dirty-block case of the ``errors`` run checks the stored code and
       poison after its flush, not the flush's failed-write bit
     - A flush that writes nothing fails the poison check instead
