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
   * - Codec rate per slice at the cluster ports with all depth traffic
       missing (target one block every four cycles, 0.25 blocks a cycle)
     - Printed by ``top.depth`` and missed. With response room held only to
       decide, 128 wait entries and the 16-entry data macro queue, seed 1
       gave 0.082 blocks a cycle per slice through each codec at the
       cluster ports, with every back end's request held by the block in
       92% of the window and at most 36 of its 64 tags open. Before those
       changes the same window gave the figures below. The window now opens only when
       every set of every slice holds eight blocks of the walk, and memory
       answers reads after 192 cycles. Seed 1 gave 0.056 blocks a cycle per
       slice through both codecs at the cluster ports (0.060 to 0.062
       write-backs a cycle at the memory ports), with every back end's
       request held by the block in 94% of the window and at most 30 of its
       64 tags open. The earlier window opened when the walk had issued as
       many blocks as the L2 holds, but its three surfaces covered the sets
       unevenly. Counted from the walk's addresses in issue order, 692 of
       the 2,048 sets of the four slices held fewer than eight blocks at the
       opening and about two accesses in five of the window found a free way
       pair. Memory answered after 40 cycles. In that window
       seed 1 of the merged block gave 0.094 to 0.095 blocks a cycle per
       slice through the decompressor and 0.093 to 0.094 through the
       compressor at the cluster ports (0.080 to 0.082 and 0.047 to 0.048
       before the read that starts a pair fill was answered from the decoded
       beats). The testbench does not set the pace: every back end found its
       request held by the block in about 92% of the window and had at most
       29 of its 64 tags open. The tag
       pipeline of each slice is the bound. A run of the window alone on a
       copy with 32-beat crossbar response queues and added counters (seed
       1, ``-O0``, a change not in the shipped build) gave the same rates.
       The input queue of every slice was full in 84% of its cycles, so
       admission stayed closed, and the arbiter granted an operation in 61%
       of cycles (new requests 32%, kill-buffer replays 12%, ``FILL`` and
       ``LINE`` 8% each). It refused one mostly because the data macro queue
       had no room for the operations already in flight (26% of cycles),
       then for a busy bank (10%) and a kill (5%). Trackers (8 of 128 busy),
       wait entries (29 of 64), WBB entries and memory (3.4 reads
       outstanding a slice) did not limit. A block read miss takes four tag
       operations and a whole-block write three, plus a respin and its
       replay over a dirty pair, so one of each every four cycles needs more
       than 1.75 operations a cycle from a pipeline that grants one. These
       figures were taken while a read held its response room across its
       memory access, which limited a cluster to two block reads in flight
       at a slice. A read miss now gives its room back at decide, and the
       rates have not been measured again since. At the slice the decoder
       takes 4.38 cycles a block in the ``depth`` run (4.00 in the default
       run) and the compressor 13.37 on a flush all, where each dirty managed
       block takes two decide passes of the walk (the even line by a respin,
       the odd one 5 cycles later) and about 11 cycles pass between one
       set's last eviction and the next set's first. The data macro queue
       now has 16 entries, so the room rule refuses a grant only while ten
       or more macros wait for the data array (rule 3 of the slice
       datasheet). With it, seed 1 of ``top.depth`` gave 0.096 to 0.097
       blocks a cycle per slice through each codec at the cluster ports,
       and the slice's ``depth`` run printed the same 4.38 and 13.37 cycles
       a block as before, so the macro room was not the main bound. A miss
       now gives up a pair with two dirty lines in one decide pass (pair
       split, slice datasheet, Pair eviction), and seed 1 of ``top.depth``
       then gave 0.095 to 0.096 blocks a cycle per slice through the
       decompressor and 0.092 to 0.095 through the compressor at the
       cluster ports, so the split did not raise the rate. One grant per
       256-byte request, one ``FILL`` per pair fill that serves the waiting
       reads it has room for, and the eviction of a pair in one pass in the
       maintenance walk are checked in the tag-pipeline model (rules 6 and
       12 to 15 of its datasheet) but not built, and neither are deeper
       response queues.
   * - Block tag operations (``l2_slice.block_grants``): at most two for a
       managed block read miss and one for a whole-block write, victim pair
       eviction included
     - Partly built. A miss gives up a pair with two dirty lines in one
       decide pass, but the split replays the operations behind it in R and
       C, the second line part of the request among them. A 256-byte
       request still takes one grant per line part and a pair fill a
       ``FILL`` and a ``LINE`` operation. On seeds 1 to 3 the run counts
       five operations for a block read miss and three for a whole-block
       write, each over a dirty victim pair (six and four with a respin),
       and fails. The run is listed in ``dv/known_failures.txt``. It prints
       the kind and cycle of each grant. The read miss is ``NEW`` (line part
       0, which splits the pair), ``NEW`` one cycle later (part 1, killed by
       the split), ``NEW`` again after four cycles (part 1 from the kill
       replay buffer, which joins the pair's tracker), ``FILL`` and ``LINE``
       (part 1). The write is the first three of these. The split kills the
       operations in R and C because the odd line's macro takes the next
       cycle's only macro slot.
   * - The error of a failed write on every system release whose barrier
       waited for it
     - Partly built. The memory interface of a slice takes one barrier at a
       time and records the writes in flight when it takes it, so only that
       barrier ends with ``m_bar_err`` when one of them fails after its
       retries or times out, and the L1 fails the system releases of its
       batch. A release whose barrier waits in the slice's barrier queue
       behind that one, or reaches the memory interface after the write has
       failed, completes without an error, and the write is reported only
       through its record and the quarantine. The ``errors`` run saw it on
       seed 1 when three releases of three clusters were sent while one
       write-back was held, and only the atomic with release failed. Its
       failed write-back case now sends one release at a time with the
       cluster traffic paused. Keeping the error in the slice for every
       barrier queued before the write's retirement is not built.
   * - Line read bandwidth of a slice with every read missing (target one
       128-byte line every two cycles, 64 bytes a cycle)
     - Printed by ``l2_slice.in_flight`` and missed: 32.0 bytes a cycle on
       seeds 1 to 3, with 127.0 reads open on average and 116.0 of them at
       the AXI port, so neither the wait entries nor the trackers limit it.
       By reading, the data engine gives a waiting macro the cycle after
       each fill write, so fill beats enter the array at one every two
       cycles while the response reads of earlier fills wait, and a line
       read miss takes four engine cycles. This was not traced. The data
       queue (``thb_l2_dq``) sends fill writes and response reads to the
       array as one command stream of one command a cycle, and a missed
       line needs four of them (two fill writes and two read halves), which
       bounds a slice at 32 bytes a cycle although the array could take
       64. The reads in flight of ``top.misses`` are counted at the memory
       port from the accepted read address to the last read data beat, so
       on average they equal the lines a cycle times the cycles each read
       spends there. At 32 bytes a cycle (0.25 lines a cycle) the 110 reads
       in flight mean 440 cycles at the port against 192 of latency,
       because the slice takes fill beats more slowly than memory returns
       them and holds the read data channel back. A slice that is not the
       bottleneck holds only latency times rate, so the target of 96 at 192
       cycles is met only at about 64 bytes a cycle, and the 57.6 bytes a
       cycle of the bandwidth check give about 86. This is why the trial
       with a separate fill-write port, not in the block, lowered the reads
       in flight to 63.1 to 72.0 when it raised ``top.misses`` seed 1 to
       39.7 to 40.4 bytes a cycle per slice. Forwarding the raw beats of a
       whole-line fill to the response port for the read that allocated
       the tracker, as pair fills do, was also tried and is not in the
       block. It raised ``l2_slice.in_flight`` to 39.2 and 39.1 bytes a
       cycle (seeds 1 and 2, 123.4 and 123.7 reads open) and ``top.misses``
       seed 1 to 38.3 to 39.2 bytes a cycle per slice, with 59.8 to 62.1
       reads in flight at three slices and 110.6 at the slowest. It was
       left out because it fails those three passing checks, and 12
       passing ``fill_latency`` checks of ``top.depth`` seed 1, in which a
       compressed fill ended 13 to 15 cycles behind the forwarded raw line
       (limit 12). Counts added to the slice run for that build only
       showed about 40% of the forwarded lines declined for response room
       and read from the array. By
       reading, a ``FILL`` operation whose read was forwarded still takes
       response room at its grant and gives it back in D, which the tag
       pipeline would have to skip for a forwarded line to free that room.
   * - Depth run of the top-level test (``top.depth``) fails
     - Seed 1 in the CI rehearsal of the merged block (372 s at ``-O1``)
       runs every phase to its end and fails only the 16 codec rate checks
       (both rates of every slice, at the cluster ports and at the memory
       ports, row above). The round trip, the codes after the flush, the
       read back, both corner edges, the three metadata-miss cases (one with
       a fast clear in flight), the metadata timeout, the surface entry
       rewrite, the 32 compressed fill samples and the final codes pass. In
       the metadata-miss cases on seeds 1 and 2 of an earlier build the
       block's write-back reached memory while the held metadata read was
       out, and the fast clear started with the read still held. The
       eviction pressure of 8,192 lines wrote back no surface block on
       seed 1. Seed 1 with the 16-entry data macro queue (435 s) again
       failed only the 16 codec rate checks.
   * - Coverage target
     - Not built. ``make synth`` and ``make pnr`` exist and run outside CI,
       and both fail on this revision (Weaknesses and Unmeasured Figures)
   * - Formal proofs of the write-back buffer's same-line write order and of
       the L1 MSHR merge
     - The write-back buffer's line properties (``wbb_order``) are proved
       unbounded at two entries only, one for data and one for metadata, so
       no chain of one line holds two data entries. At three and four entries
       abc pdr did not close within 900 s. Its beat properties
       (``wbb_beats``) are proved to 12 steps only at four entries (verification
       plan, Formal Proofs). The step 13 counterexample of the earlier
       harness was read and was a harness fault, not a buffer fault. The
       MSHR proof (``mshr_merge``) is in ``make formal`` at two MSHRs of two
       requests with error-free SECDED models. It assumes the decide stage's
       merge rule instead of proving the choice made in ``thb_l1_pipe``, and
       it proves that a merged request's MSHR is held until its answer but not
       that the answer comes.

Failing Tests
-------------

The checks below fail today. Each line of ``dv/known_failures.txt`` names a
run and the checks it excuses, and the runner fails the run on any other
failed check, a stop, a time-out or a crash (verification plan, Verdicts and
Known Failures). Every other check of these runs is guarded by CI.

.. list-table:: Failing checks
   :header-rows: 1

   * - Run
     - Excused checks
     - Reason
   * - ``top.depth``
     - ``codec_rate.slice*``: both codec rates of every slice at the
       cluster ports and at the memory port (16 checks)
     - The codec rate per slice is missed (Features Not Yet Built, codec
       rate). On seed 1 at the CI length the slices moved 0.082 to 0.083
       blocks a cycle through each codec at the cluster ports, 0.082 to
       0.083 through the decompressor and 0.090 to 0.091 through the
       compressor at the memory ports, against 0.25. Every other check of
       the run passed, the wrong memory type case included.
   * - ``top.misses``
     - ``misses.memory_bytes_per_cycle.*`` and
       ``misses.cluster_bytes_per_cycle.*``: the line read bandwidth of
       every slice at its memory port and at the cluster ports (8 checks)
     - The line read bandwidth is missed (Features Not Yet Built, line read
       bandwidth). On seed 1 the eight line streams held 110.4 to 113.5
       reads in flight per slice (target at least 96, met and guarded) and
       moved 32.0 to 32.1 bytes a cycle per slice at both the memory and
       the cluster ports (target at least 57.6). Every value matched the
       model and every line was fetched once.
   * - ``mutant 51``
     - Row 51 of the mutant table (the non-allocating table insert without
       its ``!refetch_stale`` term, ``thb_l2_tag_req.v``)
     - Survives the slice test since the cacheable list-read rule of the
       decide stage and the refetch of a managed line were added; it was
       killed before. Which slice case killed it, and which change hid it,
       has not been traced. A test that catches it is owed.
   * - ``top.mtype_merge``
     - ``mtype_merge.random.*``: the error, data, memory, back-end and
       model checks of the random phase
     - An L1 hit does not compare memory types, because the L1 tags hold
       none (L1 Datasheet, Limitations). On seed 1 two system-coherent
       loads of a managed block hit a line that an agent-coherent load had
       installed and returned data without an error, and three
       agent-coherent loads hit a line that a rejected system-coherent
       store had updated and returned its bytes. The five directed cases,
       in which each access misses or merges, pass and are guarded.
   * - ``l2_slice.block_grants``
     - ``block_grants.read_miss`` and ``block_grants.block_write``
     - The tag operations of a managed block read miss and of a whole-block
       write over dirty victim pairs exceed their budgets of two and one
       (Features Not Yet Built, block tag operations). On seeds 1 to 3 the
       run counts five operations for the read miss and three for the write,
       and its final read-back passes.

Weaknesses and Unmeasured Figures
---------------------------------

.. list-table:: Weaknesses
   :header-rows: 1

   * - Item
     - Reason
   * - A mutant run that the out-of-memory killer stops counts as killed,
       and a mutant build's wait for memory slots counts against its 900 s
       limit
     - The mutant runner tells a failed build from a killed compiler, but a
       simulation ended by a signal is not told apart from one stopped by a
       failed check. On a host with few slots a long wait could also turn a
       build into a time-out
   * - ``thb_l2_tag.v`` holds 661 lines and ``thb_l2_tag_decide.v`` 667
     - The tag pipeline's top level lost its stage registers, lookups and
       tag write to ``thb_l2_tag_stage`` and the action logic its request
       actions to ``thb_l2_tag_req``. The top level is still past 600 lines,
       160 of them its port list, and the decide stage's connecting module
       has not been split
   * - A seed of slice run ``all`` does not name one stimulus across
       testbench revisions that leave its cases unchanged
     - Keeping the slice testbench's case tasks out of line changed the
       stimulus of ``all`` from its compressed-fill case on, with the same
       verdict on seeds 1 to 3 (seed 1 decoder rate 4.05 cycles a block,
       4.08 before). The other 21 labelled runs printed the same logs. The
       cause was not found.
   * - A join on the wait entry of a part already answered by decoded beats
       is reached only with the entries that admission hands out first
     - Run ``l2_slice.reach`` holds a pair tracker's list open behind a
       read without response room, and two reads of the block that take the
       freed entries of both parts join it (seeds 1 to 3). Both are answered
       from the array with the model's data. The entry a request gets is
       not chosen by the testbench, which waits for the pool's next free
       entry to be the one it wants. No fault variant that keeps the served
       flag across such a join was run.
   * - A two-bit flip in one 64-bit word of the fill payload staging is not
       detected
     - The staged payload carries parity per 64 bits, which the transit RAM
       rules allow because the payload can be read again from memory. An
       even number of flips in one word passes, and the decompressor's
       consistency check is then the only guard for a compressed block.
   * - A failing row of the WBB line table is logged by every eviction beat
       that reads it
     - A corrected row is not written back, so each beat of the entry
       (usually two) logs it until the entry is allocated again.
   * - The record of a lost control field of an eviction beat names the
       beat's position in its queue, not the RAM row
     - The queue's first entries bypass the RAM into the FIFO's output
       stage, so a position counter stands in for the row.
   * - The top-level ``errors`` run does not inject into the crossbar queues
     - The backdoor tasks of ``thb_xbar_backdoor.svh`` are used by the
       crossbar unit test only
   * - The formal proofs of the crossbar queues hold the 64-bit payload word
       at zero
     - With a free payload word the proof did not close (abc pdr) or reached
       only a few steps from reset (smtbmc). The order, loss and duplication
       properties are proved with words that differ in the control bits, and
       the payload codes of arbitrary words are checked only by simulation.
   * - The formal proof of a crossbar queue with the read port held per
       packet covers packets of at most two words
     - Longer packets were not tried, and the bound the proof gives on a
       head's wait for its refill (four cycles) holds for that length only.
   * - The crossbar queue checker has no concurrent form of two formal
       properties, no code error without injection and the bound on a head's
       refill wait
     - The unit test injects code errors, and the wait bound is proved for
       two queues and packets of two words only, so neither can be asserted
       as stated in the unit test.
   * - A second crossbar queue error at the same check while the first
       record still waits for the merge is not logged
     - Each of the 24 checks keeps one pending record, and one record leaves
       a cycle, so a check waits at most 23 cycles
   * - The crossbar checker stops its data, order and occupancy checks at
       the first uncorrectable queue record until the next reset
     - A poisoned, marked or dropped packet no longer matches its models. The
       unit test checks the damaged packets and the traffic after them
       itself.
   * - The crossbar's queue head registers, output stages, grant order
       queues and the last-flag register of the write-data RAMs are flops
       without codes
     - Only the RAM words and the request and acknowledgement queue entries
       are coded
   * - The response room check of a tracker replay is one long path in the
       A stage, with no timing result
     - The round-robin pick, the wait-entry descriptor of the picked head,
       the room compare of its cluster and the grant follow each other in
       one cycle, and a forwarded beat's claim of the same cycle enters the
       compare. The slice has no synthesis result (a row of this list).
       Registering a room flag per wait entry is the change if it fails
   * - Atomics sent to memory and non-allocating reads keep their response
       room across their memory access
     - Their beats come straight from the memory interface, which cannot
       wait for room. A cluster with five beats of
       them outstanding at a slice admits nothing more there until one
       answers
   * - Room freed for a cluster goes to its waiting replays before its new
       requests, but among those replays in round-robin tracker order, not
       strictly to the oldest
     - The picks keep no age. A replay passed over is offered again within
       one round of its source's candidates
   * - A replay waiting for response room holds back every new request of
       its cluster at that slice, writes included
     - The mark is kept per cluster, because the admit level is given
       before the request is seen. The mark is registered, so one admission
       can still take room in the cycle a replay is first passed over
   * - The round-robin bound of the tracker picks is checked by reading and
       by the pick assertions, not by a proof or a directed starvation case
     - The slice checker checks that each pick and grant names a tracker
       that offers the operation, not the bound
   * - The rule that a fill stops at a read without response room is met
       only because ``FILL`` merges no write
     - Run ``l2_slice.reach`` holds one cluster's credits across the fill
       of a plain line and of a managed block while its read waits behind
       the allocating read, with a write and a read of other clusters
       behind it (seeds 1 to 3). No ``LINE`` grant is made while the read
       lacks room, the array holds the filled chunk and not the write, and
       the list replays in arrival order once room returns. A ``FILL``
       that merges waiting writes is not built, so the run cannot show
       that such a fill stops at the read.
   * - The tag-pipeline model serves every waiting read with room in one
       ``FILL`` pass
     - The model walks the whole wait list in one decide pass. A slice with
       singly linked lists reaches one list entry a cycle, so the one-pass
       fill of the plan must serve the reads it reaches through the
       forwarded beats or further passes, and the model does not show which.
       The rule it checks (merge no write behind an unserved read) holds for
       either.
   * - The five older fault variants of the tag-pipeline model were not run
       again on the model with block operations
     - They were run before the block operations were added (model
       datasheet, Counterexamples). The model's refetch of one line is a
       choice only for the clean line of a dirty pair, while the slice also
       refetches a line of a clean pair.
   * - The bypass window with a split decide stage is checked only in the
       model
     - The tag-pipeline model with four stage registers passes with every
       write of the window bypassed (490 s, outside ``make model``).
       ``l2_slice.grant_spacing`` runs the built pipeline only, because the
       decide split that the plan allows for timing is not built.
   * - The system barrier bound of the ``hazards`` run is derived, not a
       datasheet figure
     - The interface datasheet bounds a barrier by one deferral epoch and
       gives no cycle count. The run allows 200 cycles for an atomic to join
       the epoch and 400 for the acknowledgement after the epoch's last
       atomic, both chosen by the testbench.
   * - ``top.atomic`` spends about 108,000 cycles (about 400 s on two
       cores) in its directed phases before the random traffic, so it takes
       about three quarters of the run limit of 600 s at any length
     - At 300 requests a cluster it was stopped at the limit on two cores.
       At 150 it passed in 539 s of CPU time on a loaded host, and at the
       CI length of 50 in 457 s (129,500 cycles).
   * - The unloaded L2 hit at the block's ports rose from 27 to 30 cycles
       with the response hold RAM, where the slice datasheet gives two
       cycles for it, to 31 with the data-array command stage, and to 32
       with the L1's check stage of its merged requests (``top.targets``,
       limit 36)
     - An L1 miss reads a 128-byte line. Its two halves are separate
       data-array commands (not a pair), one a cycle, so on an unloaded slice
       the second half reaches the response port a cycle after the first,
       and the response is queued only when it is held. The first beat
       therefore leaves three cycles later than without the hold: one for
       the second half, then the two of the datasheet (the response queue
       and the hold RAM read). A single-beat response pays only the two.
       Skipping the queue for a line completed while the queue is empty
       would remove one cycle. It is not built.
   * - A double-bit word in the unwritten line of a dirty managed pair is
       written back poisoned when no read finds it first, and the scrubber
       poisons its sector
     - Every sector of a written pair is dirty, so the eviction sends the
       word with ``WPOISON`` and the block is stored raw, although memory
       held its value, and a scrubber report poisons the dirty sectors that
       hold a bad word. Only a read refetches the line (Refetch of a managed
       line, slice datasheet). Found by reading, not tested.
   * - A refetched read of a managed line that a younger write marked
       written while its beat was in flight gets an error response, or the
       younger bytes when the write replaced the bad word
     - Memory holds the line as the first decide saw it, but a
       non-allocating read cannot decode a block, so the replay is decided
       as a hit. Found by reading, not tested.
   * - A failed refetch of one line of a dirty pair leaves that line
       poisoned in all four sectors
     - Every later read of the line fails, and the write-back of the pair
       stores the block raw with the line poisoned, although memory held
       its value. The same holds for a refetch whose block fails its
       consistency checks. Not tested.
   * - A refetched read of a system-coherent line can return the bytes of a
       younger write-through store decided while its beat was in flight
     - A written-through sector stays clean, so the replay refills it from
       memory, which may already hold the store. A refetch that finds an
       asked sector dirty reads memory instead (slice test
       ``refetch_order``), and an agent-coherent line changes memory only
       when it is written back. The interface datasheet (Same-Address Cases)
       allows the younger value only when the store came from another
       cluster, so a store of the load's own cluster breaks the rule. Found
       by reading, not tested, and the replay path is not changed.
   * - A double-bit word of a dirty sector is logged by every read that
       finds it and once more by the write-back of its line
     - A read that finds the word answers with an error but does not set the
       sector's poison bit in the tag entry, so the eviction cannot tell the
       word from a new error. A word in a sector whose poison bit is set
       (from ``RPOISON`` or the scrubber) is not logged again. Each record
       carries the line address.
   * - A line replaced after the scrubber's read but before its report probe
       is not logged
     - The report probe cannot tell it from a line replaced before the read.
       A dirty line leaves with the word poisoned, so no data is silent.
   * - A client write between the report probe and the drop of a clean line
       with a double-bit word makes the drop write the line back with the
       word poisoned, while its record says corrected
     - The drop is a flush operation, so the client's bytes are kept
   * - Paths not yet timed that reading marks as likely to fail 2.083 ns:
       the response hold's two dependent 64:1 selects
     - Not synthesized with today's changes. Carrying the part size and
       primary entry with the data-array destination is the planned fix.
   * - An allocation of a tracker now takes priority over a fill beat, a
       poison clear or a fill of the same tracker in the same cycle
     - Found by reading the one-step poison update. Such a meeting is most
       likely unreachable, because a tracker is allocated only when free, but
       no assertion in the tracker checker rules it out yet.
   * - The slice response port queues finished responses in a 128-deep flop
       FIFO with no assertion that it never fills
     - One item per wait entry bounds it. A RAM FIFO would be smaller.
   * - ``make synth`` fails on this revision: the slice level misses
       2.083 ns by 4,258 ps after synthesis (4,240 ps after floorplan) and
       the tag pipeline by 169 ps (77 ps after floorplan)
     - From the slice's bottom-up run (every unit, then the slice level
       timed with the unit models, as ``make synth SYNTH_UNITS=thb_l2_slice``
       runs them) on the block before its layout sizes, the trackers' kept
       primary entries and reset marks and the data queue's issue stage.
       Every failing group of the slice level starts in the error path
       (``u_err``) and chains the combinational arcs of several units in one
       cycle. The worst ends in admission (-4,240 ps after floorplan),
       then the maintenance unit, the trackers, the output stage, the tag
       pipeline, the codec fill path's payload RAMs (-2,785 ps) and the
       decompressor's inputs (-1,389 ps). The tag pipeline's failing paths
       start at the write unit's D-stage bypass select (``d_bypass_reg``)
       and end at the non-allocating read count and the park and fill
       grants. The full block (``thb_top``) has not been run bottom-up on
       this revision, so the L1, crossbar and RAS figures of the README are
       older. The fix is to register the lookups that the error path, the
       atomics, the trackers and the output stage answer for each other in
       the same cycle
   * - Three timing reworks were tried and are not in the block
     - The atomics, output stage and error path with registered stages
       between them brought the slice level to -2,204 ps after synthesis
       (-2,256 ps after floorplan, about 2,818 failing endpoints), but the
       slice test's ``hazards`` run then hung on seeds 1 to 3 with a system
       barrier under a stream of memory atomics, and the version that
       removed the suspected stage was not simulated. A tag pipeline with
       one-hot way selects, the WBB address chosen by the operation, the
       non-allocating read count formed for each outcome and an early kill
       cover was neither synthesized nor run through ``top.hazards`` in its
       final form, and with its macro output register it stopped
       ``system_barrier_progress`` as the earlier rework did. A registered
       read slot of the codec fill path's payload RAMs met that path
       (+1,540 ps to the macro pins, slice level with port-only units) but
       slowed the decompressor at the slice from 4.00 to 4.03 cycles a block
       (target 4), so it was left out
   * - The output stage and the error path are now past 40,000 cells
       (50,356 and 49,391 after synthesis) and have no layout size
     - The response hold RAM codes and the merge report grew them. Both
       meet 2.083 ns alone (+275 ps and +678 ps). ``make pnr`` lays them
       out at full size
   * - ``make pnr`` fails on this revision. Of its 18 units, the admission
       unit and the top level's glue pass every layout check, and no other
       unit has been laid out to a finished detailed route
     - Each unit's best figure is given in the Implementation and CI
       Figures document (Layout, Results), with the revision and settings it
       was taken on. The rows below give the causes. ``make pnr`` as a whole
       has not been run on this revision
   * - Ten of the units that ``make pnr`` lays out are past 40,000 cells:
       five at their layout size, and four units and the slice's glue,
       which have none, at full size
     - After synthesis at the sizes of ``syn/pnr_sizes.mk``: the L1 230,627
       cells, the compressor 148,093, the memory interface core 75,601, the
       data array 74,644 and the metadata cache 68,245. Most of what is left
       is beat-wide queue, staging and pipeline flops, which a size that
       keeps the data widths cannot cut, so fewer ways or sets (L1) or a
       narrower block (compressor) would be next. The atomics (190,420), the
       tag pipeline (77,319), the output stage (50,356), the error path
       (49,391) and the slice's glue (80,301) have no layout size on this
       revision, and ``make pnr`` lays them out at full size. Trial sizes of
       the atomics (37,451 cells) and the tag pipeline (four ways, 30,544
       cells) were made on reworks that are not in the block. None of the
       layout sizes has been simulated. They were linted at both sizes
   * - The detailed router needs 7 to 10.5 GB for a unit of about 30,000
       cells, and none of the three such units finished on the shared host
     - The decompressor at its layout size (31,584 cells) met 2.083 ns
       after global route, timed with the propagated clock and the global
       router's parasitics, by +449 ps setup and +66 ps hold at WC and
       +1,247 ps and +32 ps at BC. Its router ended its first pass with 1,222
       violations and was stopped by the host's out-of-memory killer at
       10.5 GB in the second, after 106 minutes. The reduced trackers
       (27,620 cells, +158 ps setup and +1 ps hold at WC after global route)
       were stopped the same way at 8.4 GB, and the reduced maintenance unit
       (30,996 cells, +228 ps and 0 ps) was stopped by hand at 7.1 GB. These
       three runs were made with the port delays counted from the clock
       root, before ``syn/thb.sdc`` counted them from a unit flop, and the
       decompressor's from a configuration without the floorplan port rule.
       ``make pnr`` now gives each unit 10 GB and runs two at a time on a
       24 GB host
   * - The data array, the memory interface core and the compressor stopped
       before detailed route, and the metadata cache in macro placement
     - At their layout sizes, after clock tree synthesis and its timing
       repair: the data array had no setup violation after 8,387 hold
       buffers, the memory interface core none after 1,107, and the
       compressor none after 9. Their global routes did not finish in the
       time left (the data array spent over an hour in pin access), and at
       about 75,000 cells their routers would need more memory than the
       host has. The metadata cache's macro placement ended without a result
       or an error in the log. The cause was not found
   * - The RAS unit's layout fails global routing
     - At its layout size (8 of the 32 error record queue entries, 33,724
       cells) the overflow was 8 tracks at 40% utilization and 1,919 tracks
       at 30%, along the die edge that holds the event inputs
       (``s_evt_data``), among their pins, their hold buffers and the first
       event register. Both runs used minimum port delays of 5% of the cycle
       counted from the clock root, so the hold buffers there came mostly
       from the clock tree's insertion delay, which ``syn/thb.sdc`` no
       longer charges to port paths. It has not been run again
   * - The crossbar has not been laid out, and its layout size has not been
       synthesized
     - Its layout size keeps 2 of the 8 clusters and 2 of the 4 slices, with
       every queue at its full width and depth. An eighth of its 586,987
       cells would be about 73,000
   * - The data queue, the output stage and the error path have no layout
       with today's constraints
     - Full-size layouts of the output stage and the error path by the
       stock flow, with the port delays counted from the clock root, needed
       thousands of hold buffers on their inputs (the error path met hold
       after 8,142 and reached global route) and were stopped when the
       constraints changed. The data queue's stopped in clock tree synthesis
       at the repair's buffer limit, with setup -275 ps at ``m_cmd_dest``,
       which its issue stage (E3) now registers (+220 ps after synthesis)
   * - The crossbar keeps a full head register of about 600 bits for each
       of its 32 response cluster queues (19,252 flop bits), and the L1's
       eight MSHR slot RAMs and eight tag RAMs are flops (9,360 and 7,656
       bits)
     - A response head needs only its header bits in flops, because each
       slice queue pops one cluster queue a cycle, and the payload can be
       read from the queue RAM after the grant. The L1 arrays are below the
       4,096-bit macro threshold of the RAM wrappers. The counts are from
       ``make synth-stat``, and the implementation document gives the
       account (Cell Accounts)
   * - The L1 meets 2.083 ns by 357 ps after synthesis and by 364 ps after
       floorplan, before placement (``make synth SYNTH_UNITS=thb_l1``,
       hierarchy kept)
     - The worst paths run from the decide stage's request register
       ``d_req`` through the compare with the previous cycle's allocations
       in ``thb_l1_hazard`` and the replay decision to the send queue. No
       net that crosses a kept module boundary is buffered before placement,
       so every array control that drives many RAM pins comes from a flop.
       Placement wires will take part of the margin.
   * - Every slack from ``make synth`` is taken before placement, with an
       ideal clock and no wire parasitics
     - ``make synth`` stops after the first floorplan step. Placement,
       clock tree and routing are timed only by ``make pnr``
       (Implementation and CI Figures, Layout)
   * - A path that chains the combinational arcs of several units in one
       cycle is timed in no layout
     - Each unit and each glue level is laid out on its own with the port
       delays of ``syn/thb.sdc``, so such a path is timed only by the
       bottom-up timing of ``make synth``, before placement
   * - The time of ``make synth`` with units in parallel has not been
       measured
     - The whole block has not been run bottom-up since the units were run
       in parallel. One unit at a time it took about 3.2 hours
   * - Every macro-mapped RAM holds a copy of its last read data in flops
     - The fake macros define no output between reads, and the RAM wrappers
       promise held read data
   * - Register arrays, such as the eight 512-bit bypass slots of the L1,
       are synthesized as flops
     - The flow reads the design with memory inference turned off, so only
       the RAM wrappers produce macros
   * - L2 data array read bandwidth on a random mix of halves, pairs and
       single beats is 62.3 to 62.5 bytes a cycle
     - A pair waits one cycle when the read two cycles earlier used its
       partner bank. Line streams and bank-rotating streams reach 64.
   * - A write-back buffer entry blocked behind an older entry of its line
       does not age until it is unblocked
     - Found by reading the memory interface; no test yet
   * - The memory interface keeps one system barrier pending at a time
     - A second barrier waits for the first
   * - An AtomicCompare whose address is the upper half of its pair uses a
       single-beat WRAP burst
     - The AXI5 layout of compare and swap values requires it, while the
       interface datasheet says every burst is INCR
   * - The slice keeps the atomic fields of its 128 wait entries (opcode,
       size, compare value, ``A[7:0]`` and the operand word) in about 18,000
       flops, twice the figure for 64 entries (not synthesized again)
     - The operand is taken when the beat lands, because the memory path
       has no read of the wait-data RAM. A second small RAM would be smaller.
   * - An L1 hit acts on a line installed by an access of another memory
       type
     - A line installed by an agent-coherent load answers a system-coherent
       load of a managed block with data, and a system-coherent store that
       hits it updates the L1 copy although the slice rejects the store.
       A design that keeps a system-coherent bit in each tag entry (under
       the tag parity), treats a load hit of the other type as a miss that
       invalidates the copy, and lets a store hit of the other type
       invalidate the copy instead of writing it, passed the L1 unit test on
       five seeds and ``top.mtype_merge`` on seed 1. It is not in the block,
       because its new checker property that at most one way hits
       (``a_hit_one_way``) failed in ``top.maint_cmds`` on seed 1, in
       cluster 4 during the second invalidate-all phase, and the cause was
       not traced.
   * - Memory type 3 has no defined meaning
     - The Interface Datasheet defines memory types 0 to 2 only. The L1
       and the slice give type 3 no treatment of their own: in the tag
       decide stage a write of type 3 counts both as non-allocating and as
       allocating. No test sends it. The datasheet should either make it
       reserved with a defined outcome (an error, like the reserved
       operation codes) or map it onto one of the three types.
   * - An atomic sent to memory whose line is pending on a cached tracker
       parks on that tracker, and every later new request to the set parks
       behind it
     - Simple and correct. The drop of the copy can only happen once the
       line is no longer pending.
   * - An atomic replayed from a non-allocating tracker's list onto a dirty
       line waits for a spare WBB entry by respinning, and every respin
       holds back the other operations of the tag pipeline until an entry
       frees
     - The line is dirty only when one page is used with two memory types,
       as in the slice test. WBB entries free on memory write responses, so
       the wait ends.
   * - A cacheable read replayed from a non-allocating tracker's list is read
       from memory and installs nothing
     - Keeps every access of the list in order behind an atomic
   * - An atomic waiting at the memory interface behind a timed-out atomic of
       its line has no timeout of its own until it is sent, and a barrier
       waits for it
     - It cannot be sent before the late responses of the line arrive. Only
       a line whose quarantine entry software cleared early reaches this.
   * - A line with a poisoned chunk is not installed in the L1, so every
       load of its clean chunk fetches the line from the L2 again
     - The L1 line has no poison state. The clean chunk is served without
       an error each time.
   * - With two clusters sending 256-byte writes to two slices, each slice
       moved a write beat in 72.70% to 72.76% of cycles on seed 11 of the
       ``xbar`` test, against 99.86% to 100.00% on seeds 1, 2, 3 and 4242
     - The two slices lock in step on the same cluster, and while one holds
       that cluster's read port for a whole write the other waits three
       cycles after its head beat, so each moves eight beats in 11 cycles
       (trace of the seed 11 window). Letting only a queue whose head leaves
       in the same cycle take the port gave 100.00% on seeds 1, 3 and 11
       but 80.00% on seeds 2 and 4242, so it was not kept. No target is set
       for write beats.
   * - A cluster with five beats of responses held at a slice, such as five
       non-allocating reads waiting for memory, or responses it has not
       taken, has every later request to that slice held at admission
     - The slice admits a cluster's request only with room for the largest
       response (four beats) among the cluster's eight response slots,
       because the admit signal is given before the request is seen. A
       write or a one-beat read of that cluster waits too. Cached reads and
       atomics that miss give their room back at decide. The crossbar
       knows each head request's response size, so an admit level per size
       on the slice port would remove the hold. No run measures how often
       it happens.
   * - The line of a timed-out AXI5 atomic is quarantined even when its
       write never left the block
     - The memory interface cannot tell whether memory took the write, so it
       treats every timeout as possibly performed
   * - The top-level ``atomic`` run of ``top`` had not finished on seed
       1 with the data-array command stage and the replay rules for atomics
       when they were committed (``litmus`` passed)
     - The ``-O0`` build took 39 minutes on a shared host. The slice test
       passed on seeds 1 and 2.
   * - The command stage in front of the data array adds one cycle to every
       data-array command, and so to every L2 hit
     - It registers the engine's ready and splits the wait-entry field read
       from the hazard compares. The top-level hit latency has not been
       measured again.
   * - The atomic hazard check compares ``{set, way}``, so an access waits
       for an atomic on any word of the line, and for one on the line
       that last held the way
     - Conservative. The array has no line address on its command port.
   * - A raw fill keeps ``RPOISON`` per 32-byte sector in the tag, not per
       64-bit granule, so one poisoned granule fails reads of its whole
       sector, and a dirty eviction of that sector sends all four granules
       with ``WPOISON``
     - The tag entry has one poison bit per sector. The interface datasheet
       names the sector, so no read returns poisoned data.
   * - The L2 atomic unit and the atomic side of the memory interface have
       not been synthesized or timed at 2.083 ns
     - No synthesis run yet. The expected longest paths are given in the
       L2 Atomic Unit Datasheet.
   * - The slice response port holds every beat until its response is
       complete, which adds two cycles to every response beat and a
       128-row RAM of 526 bits to each slice
     - Needed to keep responses contiguous, because the halves of a line read
       return out of order across banks and fill beats interleave across
       memory IDs. Not synthesized yet.
   * - The first beat of a 256-byte read of a managed block waits for the
       second part's ``LINE`` operation when that part parks, joins the pair
       fill's wait list behind another request or after the decoder has sent
       a beat of its line, or finds no response room for the forwarded beats
     - The response is sent only when both parts are held, and such a part
       is served from the array behind the block write. The second part
       enters the tag pipeline right after the first, so it normally joins
       long before the payload returns from memory.
   * - The L1 still files response beats by MSHR into two fill buffers
     - Redundant now that slices send each response contiguously, which the
       L1 checker asserts. It stays until the interface datasheet promises
       contiguous responses, so the fill path is unchanged.
   * - The scope model took 260 s on a heavily loaded host, close to the
       five-minute limit, plus about two minutes of C compilation
     - Not yet timed on an idle machine. The model's own section lists
       what it leaves out.
   * - The scope model departs from the specification in a few places
       (one tracker per slice, every request waits at the head of its
       queue)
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
   * - The depth run's compressor rate at the memory ports assumes that
       replacement in a full L2 picks dirty and clean blocks in the order
       the walk brought them in, so about one eviction in two writes back a
       block
     - Tree pseudo-LRU only approximates that order. A design that prefers
       clean victims shows a lower compressor rate there and a longer flush
       after the window. The rate at the cluster ports does not depend on
       it. On seed 2 each slice wrote back 356 to 381 blocks against 580 to
       589 writes acknowledged in the window.
   * - The layers of the surface entry rewrite case are rasterized at
       random, so a layer can hold only CLEAR blocks
     - On seed 1 the layer written after compression was set again was all
       CLEAR, so that step showed CLEAR codes against RAW, not plane
       codes. The first step stored P1_8X8, P2_8X8 and OFS16 blocks.
   * - The depth run cannot see when the slice evicts a block, so the
       evictions during a metadata miss are known only from the block's
       write-back at the memory port
     - The ports give no earlier sign of the eviction. The run prints the
       cycle of the first write-back against the return of the held
       metadata read.
   * - The depth run's eviction pressure does not evict every surface
       block, and the flush all writes back the rest. The suite run uses
       8,192 lines (a quarter of the L2) against a default of 36,864
     - The default takes about 20 minutes on a loaded host, past the run
       time limit. The count of blocks written back by eviction is printed.
   * - The random phase with atomics and the final image have not yet run
       against the RTL
     - The ``atomic`` and ``maint`` runs stop on units not yet built. Every
       phase of ``raw`` has run on seed 1 at its CI length.
   * - The effect of history pruning on run time is not shown. On the
       ``raw`` run of seed 1, up to its first mismatch at cycle 36,000, the
       model took about 1% of the samples with the earlier model, with
       pruning and with ``+no_prune`` alike (168 s and 166 s of user time).
     - The runs that build long histories (litmus counters, the later random
       phases) stop earlier on RTL faults or missing units, so they could not
       be timed
   * - The top-level model spends about 98% of its time in clocked
       processes (design, checkers and bus models), and under 2% in the
       testbench's initial blocks and the reference model
     - Sampled on the directed phase of the ``raw`` run at ``-O1``, with
       the trackers still at ``-O0``. The largest shares are the
       read table of the memory interface (``thb_mif_rd``, 16%), the
       trackers (``thb_l2_trk`` 11%, its pool 7%), the write-back buffer
       (``thb_mif_wbb``, 9%), the scope unit (7%), the decompressor (6%) and
       the compressor lanes (8%). Each slot of the read and write-back tables
       is a generate block with clocked processes of its own, and all of them
       are evaluated every cycle. The RAM wrappers take 2 to 3%. At ``-O0``
       the L1 checker's pairwise MSHR compare (``thb_l1_chk``) also took 8%.
   * - A set entry of the quarantine cleared while the tracker of a way
       dropped by its double-bit tag error is still pending lets a later miss
       take that way, so two trackers close one way
     - Found by reading. The dropped entry cannot name its tracker, and the
       trackers are not searched for the set. Software clears the entry only
       after reading the record, long after a fill normally lands.
   * - A double-bit error in the set word clears the park state of the set,
       so a new request that hits a cached line of the set is decided at once
       instead of parking behind the requests parked before the error
     - Found by reading. The parked requests still replay when their
       holders finish. The slice test flips the set word of a set with no
       parked request.
   * - No quarantine event is logged for a request refused in the tag
       pipeline: a write or atomic matching a line or block entry, or a miss
       in a quarantined set
     - The decide stage has no event port. Only memory reads failed by the
       quarantine gate raise one.
   * - An event that finds the eight-record FIFO of its source full is
       counted on an overflow lane and repeats that lane's record, losing its
       own address and syndrome
     - Only a source that reports faster than one record a cycle for more
       than eight cycles reaches the lanes. The counts stay exact up to 255
       events in one lane, and past that the bound checker fails.
   * - A data array error found on an eviction, atomic or scrub read beat
       is logged with address zero
     - Only a response beat has a wait entry whose address the slice can
       read in the same cycle. The scrubber logs its own event with the set
       and way.
   * - A poisoned last beat of a failed read attempt, which is held one
       cycle so that both of its records are logged, is not reached by the
       memory interface test
     - Found by reading. The test poisons only beats of reads that succeed.
   * - Requests that share one memory read of a quarantined line raise one
       quarantine event between them
     - The check is made on the memory read, after the trackers merge
       requests
   * - Block entries of the quarantine (a failed write of a managed block)
       and an overflow of the table are tested in the table's unit test
       only, not in the slice test
     - The slice test has no failing managed write-back and fills at most
       three entries
   * - ``thb_l2_slice.v`` is still 1,624 lines long after the code, compression,
       quarantine and error event units moved to ``thb_l2_slice_zpath`` and
       ``thb_l2_slice_err``
     - About 1,220 of its lines are net declarations and port connections.
       The tag pipeline, trackers, data array, metadata cache and memory
       interface stay in the slice because the testbenches reach into them
       by hierarchical path.
   * - The slice's 32-entry table of non-allocating reads is an admission
       resource, so it limits uncached reads in flight
     - Correct; a bandwidth limit for uncached traffic only
   * - The L2 slice unit test takes about ten minutes to build on a loaded
       host (9 min 54 s measured with both codec units in it)
     - Unrolled loops over 128 trackers and 128 wait entries, and the
       compressor and decompressor
   * - The compressor meets 2.083 ns by 777 ps after synthesis and after
       floorplan (area script, ``TAG_WIDTH`` 1), but has not been placed
     - Placement and clock tree synthesis have not been run. Its output
       credits add two output buffers of 2,048 bits each.
   * - The fast clear hold still compares the head request's block with the
       tested block (32-bit equality) in front of the new-request grant
     - The range compares were registered, the equality was not. A flag
       from the input queue that its head changed would remove it.
   * - The group counters are not checked at the top level
     - The scrub run expects source 13 for the scrubber's records, but no
       top-level run reads the group counters yet
   * - A ``RPOISON`` record of a narrow (32-byte) read beat uses the poison
       bits of both halves of the beat
     - A memory that returns poison on inactive byte lanes would log an
       uncorrected record for a read that returned clean data
   * - Once a source's event FIFO is full, its overflow lane can deliver a
       record ahead of older records of that source
     - The counts stay exact, but the first-error registers can name a later
       error of that source
   * - While a fast clear holds a surface, a stream of new requests to other
       blocks is accepted every other cycle
     - A new head request waits one cycle for its registered range test.
       Testing the range as entries are written into the input queue would
       keep the full rate.
   * - The top-level scrub run logged 17 records for 16 injected single-bit
       words, and the slice test's double-bit scrub case does not count
       records per line
     - The extra record has not been identified. A repeated report of one
       finding would pass the slice test.
   * - The ``release_race`` run does not report which order each of its
       twelve cases took
     - It checks that the atomic's old value and the final value agree with
       one order, but does not show that both orders occur
   * - Mutant rows 31 and 44 name the same line and change
     - Row 44 was drawn on the line that row 31 had moved to, so the mutant
       counts hold this fault twice. Both rows are kept, because present
       rows are never removed.
   * - The installed ``yosys-abc`` crashed before in ``&nf``, ``stime``,
       ``buffer``, ``upsize`` and ``amap`` with the ASAP7 libraries
     - The flow's stock speed script, which uses all of them but ``amap``,
       has since run to the end on the RAS unit, the tracker pool and the
       crossbar. Only the compressor was synthesized with the stock area
       script (``ABC_AREA=1``).
   * - The crossbar is synthesized with its hierarchy kept
     - Flat, an earlier crossbar with one RAM per queue ran past an hour in
       ABC with the speed script and out of memory with the area script.
       Kept, no logic is optimized across its 73 modules. The worst path
       (+232 ps) runs through the read address of a slice's response RAM,
       driven by a gate that ABC sized without seeing the macro pins it
       drives.
   * - A store-release or atomic with release holds the whole cluster's
       request stream until its release drain ends
     - Correct but slow under release-heavy traffic; fence releases do not
       block other wavefronts
   * - A block read miss of a managed block costs four tag accesses (limit
       three, review finding 11)
     - The second line part looks up the set again before it joins the
       pair tracker. A whole-block write costs three.
   * - The respin and the pair split kill operations from a decide-stage
       decision, so the decide logic now drives arbitration in the same
       cycle
     - Not synthesized. The raw path's kill came from a register.
   * - A pair split takes one WBB entry beyond the admission reservation and
       replays the operations in R and C. The maintenance walk, and a miss
       while the WBB or the data macro queue is short, still take two
       decide passes by a respin
     - Bounded by the ``wbb_spare`` condition and the macro queue room; the
       operation spins through the kill replay buffer while either is short.
       The respin of a miss is not reached by the slice runs: the ``all``
       and ``block_split`` runs on seeds 1 to 3 printed no respin
   * - The first part of a whole-block write that parks is not known as
       whole when it replays, so it fills the block first
     - Correct but slower; the flag comes from the input queue only
   * - Error beats of a refused managed read carry array data of way 0 of
       the set
     - The error flag is set on every beat; the data should be zeroed
   * - The slice's metadata write-back path (reserved WBB entries, one half
       per line) is exercised only by the metadata flush of the managed
       eviction case
     - No test evicts a dirty metadata line yet
   * - The decoder rate with every depth read missing is 4.49 cycles a
       block (target 4) in ``case_codec_rate`` of the ``l2_slice`` test's
       ``depth`` run, seed 1, and 4.00 in the same case of the default run
     - A decoded block takes two data array commands, one block write and
       the read that answers it, so the array no longer bounds the rate.
       The decoder takes one block every four cycles whenever a block is
       waiting. In the ``depth`` run about the first half of the case's
       blocks reach it further apart than that, as their payload reads
       return with the memory model's random latency, and the figure is
       taken from the first block to the last.
   * - A waiting data macro takes the cycle after each fill write, so raw
       fill beats can be slowed to one every other cycle while macros wait
     - Without it a stream of decoded blocks held back every answering read
       until the decoder stopped, when each decoded half was its own write.
       A decoded block now takes one block write, so the rule matters for
       raw fills only. No figure of raw fill bandwidth has been taken since.
   * - ``thb_l2_zevict`` pairs the head of its line 0 queue with the head
       of its line 1 queue. After a respin, line 0 comes from the respin
       and line 1 from its replay. The replay can pick another victim, and a
       line 0 would then be left without its line 1, so the beats of two
       blocks would be compressed together from then on. A pair split sends
       both lines back to back and is not exposed
     - Found by reading, not seen by the slice test's beat monitor. Holding
       the block address with each queued line and checking it at the pair
       would catch it.
   * - A WBB entry that receives no payload is closed with an empty write,
       which still issues an AXI write without strobes
     - The WBB has no way to drop an allocated entry
   * - Thirty-two staging slots bound the compressed fills whose payload is
       in flight in one slice
     - A pair tracker waits for a slot before its memory read and holds it
       until its payload enters the decoder, 67 cycles in the fill latency
       case. At one block every four cycles that keeps 17 slots busy.
   * - A metadata READ answers from the E stage straight into the slice's
       128 trackers
     - It saves a cycle of compressed fill latency. The path has not been
       timed with the slice, which has no synthesis result.
   * - The decompressor and the metadata cache's split tag pipeline have not
       been synthesized since the verdict was registered and the tracker
       compares were moved ahead of the source select
     - Their timing is known from reading only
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
   * - Decompress in place fetches every managed block of its range, those
       stored RAW included, and writes each back raw
     - The code of a block is known only after its fetch. Memory ends the
       same for a RAW block, at the cost of a read and a write.
   * - A decompress whose fetch of a block fails leaves the block as it is
       stored and reports no error
     - ``MAINT_STATUS`` bit 2 reports failed writes only. The failed fill
       installs nothing, so no data is lost.
   * - A client eviction of a block between the block walk and the set walk
       of a decompress writes the block raw, but the engine does not wait for
       that write's response
     - The command can report done before that write has its response
   * - A fast clear sets the whole last metadata line of its surface to
       CLEAR, including codes past the surface's last block
     - CLEAR_LINE has no partial form. Those nibbles belong to no block of
       the surface.
   * - A fast clear holds every new request of its slice until the requests
       parked before the command have replayed, which can take a memory
       latency or more under traffic
     - A parked write was acknowledged at its first decide, so it must be
       performed before the walk and dropped by it. Holding only the
       requests of the surface would let other requests park and delay the
       walk without a bound.
   * - The slice reports a fast clear's surface idle only when no pair
       tracker is live in the whole slice, and ends a command's walk only when
       the code queue is empty
     - Both are allowed by the Maintenance Engine Datasheet, but managed
       traffic to other surfaces can delay a command with no bound
   * - The slice keeps a second copy of the surface fields a command needs
       (80 bits for each of 16 surfaces)
     - The metadata cache's surface table has no read port
   * - The slice test runs its maintenance commands without client traffic
       in the walk (except the fast clear case), with no reset during a
       command and no error response to a write-back
     - The engine's unit test covers those cases against a model of the
       pipeline only
   * - The slice test's metadata flush task raises valid at once, so when
       it is called on a falling edge with the engine idle it hands over two
       flush commands
     - Its callers start it on a rising edge; the task itself is unchanged
   * - A line that stays pending forever stops a maintenance command
     - The engine retries the set every 32 cycles and has no timeout
   * - The maintenance unit test models the tag pipeline with a fixed latency,
       without kills, replays or a real decide stage
     - The slice test covers the real pipeline with directed cases only
   * - The elaboration of ``thb_top`` reads its L1s, crossbar, slices and
       RAS unit as black boxes, so a combinational loop that runs through
       two units is found by no elaboration
     - Each unit is elaborated as a build of its own, which finds loops
       within it. The flattened top level took 12.6 minutes of CPU time and
       8.6 GB, most of the elaboration step on two cores.
   * - The slices of ``thb_top`` with ``SLICE_ID`` 1 to 3 are not elaborated
       by Yosys
     - The slice build elaborates ``SLICE_ID`` 0. The parameter sets only
       constants in the tag decide stage, the surface table and the
       maintenance engine, and Verilator and slang lint the whole top level.
   * - The two-core time of ``.ci/run`` was measured on the block before
       the present one only
     - On a fresh clone of ``fa6486c`` with an empty home folder, under
       ``taskset -c 0,1`` on the eight-core host while other work ran on its
       other six cores, ``.ci/run`` took 73.3 minutes (``make ci`` 4,393 s:
       ``test`` 2,384 s with ``lint`` 2,416 s beside it, ``elab`` 79 s,
       ``mutants`` 1,565 s, ``mutant-proofs`` 191 s beside ``formal``
       333 s) and 8,541 s of CPU time, and ended ``307 passed, 0 failed``.
       The present block was timed on eight cores only. On a fresh clone of
       ``120bedb`` on the idle host it took 34.7 minutes and 13,016 s of CPU
       time, against 9,591 s for ``3f2beaf``, so on two fully used cores it
       would take about 108 minutes, past the 90-minute aim and inside the
       120-minute limit (an estimate, not a two-core run). ``elab`` took
       655 s beside the tests (398 s before) and ``mutants`` 881 s (610 s).
       The growth was not traced to its units. Six of the eleven slice mutant rows
       recompile the whole slice, because a changed line renumbers
       temporaries in the class header that every generated file includes
       (Implementation and CI Figures, Mutant Builds)
   * - ``make ci`` prints its free space and its peak use of ``build/``,
       but does not compare them before it starts
     - The peak depends on ``JOBS`` and on the rows of the mutant table. It
       is sampled every 15 s, so a shorter peak can be missed. A write that
       fails still fails the check that made it
   * - The top-level build at ``-O1`` takes about 19 minutes more CPU time
       than at ``-O0``, against top-level runs that simulate about 220 to
       280 cycles a second at ``-O1``. The speed of the same runs at
       ``-O0`` has not been measured on one commit.
     - On 12 of the per-cycle files (19.6 MB of the 193 MB compiled at
       ``-O1``) the compiles took 159 s of CPU time at ``-O1`` and 46 s at
       ``-O0``. The run time is spread over the design's evaluation
       functions (41 files hold half of it in a profile of ``regs``), so no
       small set of files carries the gain.
   * - ``top.maint`` has not been run on seeds 2 and 3
     - It passed on seed 1 in 152 s on two cores at its CI length
   * - CI runs seed 1 of each top-level run, with the random phases of
       ``raw`` and ``resets`` cut to 150 requests a cluster, ``maint`` to 150
       and ``atomic`` to 50
     - Seeds 2 and 3 and the default lengths (4,000, 3,000, 1,500 and 600
       requests) are not run in CI, for time. At the earlier CI lengths
       (``raw`` 200, ``atomic`` 300) ``raw``, ``regs``, ``litmus``,
       ``targets`` and ``resets`` passed on seeds 2 and 3 and ``atomic`` on
       seed 2 (``l2_hit_cycles`` 30 on both seeds, ``l2_hit_bytes_per_cycle``
       245.8 and 252.7). ``atomic`` on seed 3 and ``maint``, ``depth``,
       ``errors`` and ``scrub`` on seeds 2 and 3 were not run.
   * - ``top.raw`` at ``+traffic=100`` hung on seed 1 in its read-back
       image phase on an earlier revision (no response from cycle 87,140,
       19 requests open)
     - It does not reproduce on the revision "Flip the double-bit data word
       through the data array backdoor instead of repeating its RAM paths",
       where the run passes (read-back image from cycle 79,259, 370 chunks).
       Its cause was never found. A hang now lists every open request with
       its cluster, address and slice.
   * - ``top.raw`` at its CI length took 428 s of CPU time on seed 1
       (123,000 cycles), 71% of the 600 s run limit
     - At 200 requests a cluster it took 515 s on two cores. A slower host
       or a busier core can stop it at the limit.
   * - The whole mutant table run on a loaded host timed out in the builds
       of slice rows 29, 47, 48 and 49
     - A change in one of their modules recompiles most of the slice
       test's files, with one compile job per mutant, and passed the build
       limit of 900 s at a load average near 20. The data-flow optimizer
       numbers its temporaries over the whole flattened slice, and the line
       renumbers them in the class header that the precompiled header
       includes, so every generated file misses the compiler cache. Rows
       29, 47, 48, 49, 50 and 51 do so, and row 50 timed out again at
       ``-O0`` on the shared host at a load average near 13. Verilated with
       ``-fno-dfg``, row 29 changed two of 175 generated files and left the
       class header as it was. Run again with
       ``MUTANTS_TIMEOUT=2400``, one at a time, all four were killed. A run
       on a quiet host, or a longer ``MUTANTS_TIMEOUT``, is needed for a
       passing table run. The CI rehearsal of the merged block on the quiet
       eight-core host ran all 52 rows in 9.9 minutes with no timeout.
   * - Mutant rows 6, 18, 35, 39, 42, 53 and 57 change a line that occurs
       more than once in its file
     - They are found by their recorded line number alone. Once lines above
       them move, they report ``line-gone`` and fail the table run until
       they are pointed at their line again.
   * - ``thb_meta`` is timed only before placement: +232 ps at 2.083 ns
       after synthesis and after floorplan (``make synth
       SYNTH_UNITS=thb_meta``), worst path from the D stage into the wait
       list heads of the trackers
     - Placement and clock tree synthesis have not been run. The earlier
       -94 ps came from a unit-alone script with the RAMs replaced by
       registers and is not comparable. The figure and the unit's cell area
       do not yet include the trackers' known masks (2,048 flops) and the
       fill merge in E, which have not been synthesized.
   * - A block whose fill fails on its metadata read while a write waits on
       it is installed dirty and poisoned in all eight sectors, so its
       eviction stores it raw with poison over the bytes that memory held
       intact
     - The slice handles the fill as a failed payload read with a waiting
       write (L2 Slice Datasheet, Pair fill). The acknowledged write's bytes
       are kept and the rest of the block is poisoned. With no waiting write
       nothing is installed, and the next read returns the block's data.
   * - The metadata cache takes one operation per set every three cycles
     - The set interlock replaces bypasses. A depth stream that needs more
       than one code operation per block on one metadata line is slowed.
   * - A metadata miss that finds all four ways owned by trackers stops new
       code operations until a way is released
     - Rare (four lines of one set pending at once); the held miss retries
   * - FLUSH and INVALIDATE of the metadata cache close the code port while
       the operations accepted before them finish
     - Client code operations wait for the slowest metadata miss in flight
       (one memory read) before the walk starts
   * - A double-bit metadata tag error on a way owned by a draining tracker
       drops the line when the tracker finishes, with its dirty codes
     - Logged uncorrected; the metadata cache does not enter the quarantine
       table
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
       no record, never as a pass. A write-back buffer row is found by its
       line's data among the rows written during a flush held at the AW
       channel. Every word of that data holds its address and the injection
       serial, so no other line matches.
   * - The L2 wait-data RAM is coded, but the ``errors`` run does not
       inject into it
     - Its flips are covered by the slice run ``wait_ecc`` only, which
       flips rows of agent-coherent writes into the array. The poison of a
       write to memory (the WBB path) is not tested.
   * - The slice response hold RAM and response queue are coded, but the
       ``errors`` run does not inject into them
     - Their flips are covered by the slice run ``rsp_ecc`` only. An item
       written straight into the response queue's head register, which
       happens whenever the queue is empty, is not checked.
   * - The L1 transit RAMs (MSHR merged requests, WCB data, fill buffers,
       scope acquire data) are coded, but the ``errors`` run does not inject
       into them
     - Their flips are covered by the ``l1`` unit test only. The backdoor
       tasks for a top-level run are in ``thb_l1_transit_backdoor.svh``.
   * - The control fields of the L1 MSHRs and WCB entries, the WCB byte and
       wavefront masks and the scope unit's counters and tags carry no
       parity or ECC
     - They are flops, read by the line compares and the decide stage every
       cycle, and a check there was not built. A flip there is not detected,
       so identifier ``THB_TRAM_L1_WCB_CTRL`` is never reported.
   * - The L1 WCB merge path (RAM read, SECDED check and correction, byte
       merge and encoding in one cycle) and the scope unit's acquire data
       check have not been synthesized
     - The L1 synthesis figures predate the transit RAM codes, so the slack
       of these paths at 2.083 ns is unknown. A check stage of their own
       would add a cycle to every store merge.
   * - A load whose L1 merged request takes a double-bit error never
       completes
     - Its tag and wavefront are lost. The L1 enters its fatal state, every
       other request completes with an error, and software must reset the
       block, as the interface datasheet states.
   * - The atomic kinds of the ``errors`` run use only system-scope atomics
       on system-coherent lines, one fault per atomic
     - An uncached atomic takes the same memory path. Memory may perform an
       atomic that timed out or returned poison, so the test reads the bytes
       back from memory and tells the model of them as another agent's write.
   * - The set-word case of the ``errors`` run corrupts a set that holds a
       pending line with a waiting read, not a set with a parked list
     - A parked list needs every way of the set pending at once
   * - The ``errors`` run injects no double-bit L1 parity errors
     - Parity cannot see two flips
   * - Tag error records are matched on the set bits only (L1 ``A[11:7]``,
       L2 ``A[18:10]``, metadata ``A[13:8]`` for double-bit errors)
     - The recorded tag may be the corrupted field. A metadata entry whose
       tag is lost is logged with the line of the access that finds it,
       which for the metadata walk of a flush holds only the set.
   * - The metadata tag double-bit kind of the ``errors`` run always flips
       a clean line, so the loss of dirty codes is not tested
     - The kind flushes its block to give it a new code, and the flush's
       metadata walk writes the line back before the flip. Every command
       but invalidate range and fast clear runs that walk, so a dirty line
       at the flip needs the block's code written by an eviction, which the
       run does not force.
   * - In the failed-half case the whole-block write-back may be one
       256-byte burst, so the fault can hit both halves
     - The memory model fails whole bursts; the outcome required (the whole
       block quarantined) is the same
   * - The ``errors`` run keeps the top four clusters and their back ends
       for injections and probes; random traffic runs on clusters 0 to 3
       only, with two requests open a cluster
     - An L1 line under injection must not be dropped by another wave's
       acquire before its probe. Lighter traffic shortens each injection,
       which is what bounds the length of the full run.
   * - A word with an error that a merge in the data array finds in a
       sector the write does not touch is corrected or kept as it is, but
       not logged
     - The data engine knows only the sectors a write touches, which are
       valid. An untouched sector of the half may never have been written,
       so its check results are dropped. A later read, eviction or scrub of
       a valid sector logs a double-bit word there. A single-bit word is
       corrected by the merge and leaves no record.
   * - A single-bit word found by a read and by a merge of the same row that
       issues within two cycles of it is logged twice
     - The merge cancels the read's write back and corrects the word itself,
       so both report it. Not tested.
   * - A scrubber record is rated uncorrected when its line has any dirty
       sector, even if the double-bit word is in a clean sector
     - Found by reading the scrubber report path; not tested.
   * - Decompress in place leaves a block compressed, without reporting it,
       when the block's code or payload read fails
     - The block's pair fill fails as any failed read does, and the command
       goes on to the next block.
   * - The full error run has not been repeated on all eight seeds since
       its end-of-round quarantine check and the wider taint were added,
       nor since the refetch of a managed line was built
     - ``make errors-full`` on commit ``d8d30a9`` (seeds 1 to 8, 1,250
       injections each, two lanes on each injecting cluster, four seeds at a
       time) checked 10,016 injections with 0 silent corruptions, 0 hangs
       and 0 injections not found. It failed on every seed, with 17 false
       errors and 16 injections without a record. Of these, 16 of each are
       the clean managed-block cases of review finding 9, which was not
       built then. The remaining false error, on seed 5, was a traffic
       load accepted 112 cycles before its slice was tainted, which then
       waited on a write of its line that timed out behind the hold. The
       testbench now taints the requests already open in the slice as
       well. Each seed took 1,414 to 2,014 s, and the eight took 3,546 s on
       the shared eight-core host. The testbench with the end-of-round
       quarantine check and the wider taint has been run on seed 1 of the
       ``errors`` run, on seed 2 at 499 injections and on seed 5 at 989
       injections only. A seed that leaves a quarantine entry now reads
       registers at the end of that round, so its later stimulus differs
       from the run above
   * - After a write-back buffer injection has held its slice's write
       address channel for ``(MEM_TIMEOUT - 1) * 32`` cycles (480 at 16
       units), error responses in that slice are not checked until the
       round's reset
     - Traffic write-backs that wait behind the hold can time out and be
       quarantined, and which of them do depends on their age in the memory
       interface, which the testbench does not follow. The bound is half
       the shortest timeout, which leaves the other half for the time a
       write waited before the hold. The channel was held past it on 47 of
       64 write-back buffer injections on seed 1, 37 of 58 on seed 2 and
       26 of 44 on seed 5 (891 injections). Data checks stay on. Such a
       write leaves a quarantine entry of its line and an uncorrected
       record of source 9, which the end-of-round check names and clears.
       On commit ``d8d30a9`` seeds 1, 2, 3 and 5 of ``make errors-full``
       left seven such entries, each a line of the system-coherent or
       uncached traffic pools with its record. A request already open when
       the slice is tainted can fail in the same way and is allowed to
   * - Each lane of the ``errors`` run injects about once every 1,870
       cycles, not every few hundred
     - Measured on seed 2 with one lane on each of four clusters, under
       memory back-pressure and random latency. An L1 parity injection (a
       load, the flip and a reload) took 1,150 cycles on average and an L2
       tag single-bit (a back-end read and a probe) 1,580. A timeout kind
       lasts one to three timeouts, and the flush kinds take turns on the
       one maintenance engine. Two lanes a cluster bring the run to one
       injection every 302 cycles, and four lanes do not go faster.
   * - The write-back timeout case fails with ``MEM_TIMEOUT`` at 8 units
     - On seed 1 with ``+timeout_units=8`` the flush and the system release
       were not done within two timeouts (1,024 cycles) of a write-back
       whose response was held for three and then answered ``SLVERR``. The
       flush ended near the late response, and a second flush of the line
       was not done within 1,024 cycles, so the case reset the block. At
       16 units (CI and ``make errors-full``) the case passes on seeds 1 to
       5.
   * - The free WBB entries are read at the memory interface of each slice
     - No register holds them. The test reads ``m_wbb_room_data`` and
       ``m_wbb_room_meta`` (memory interface datasheet, Section 2) through
       the hierarchy and requires 124 and 4 once the block is idle.
   * - The transit RAM kinds of the ``errors`` run have not run
     - The testbench does not hold the transit RAM backdoors yet, so
       ``+transit`` fails at the start of a run. The catching of a request
       in a transit RAM is left to those backdoors.
   * - At 8 units of ``MEM_TIMEOUT`` a read answered with ``SLVERR`` on
       every attempt ends on a timeout
     - Its four attempts outlast 512 cycles, so the record is a timeout and
       the injection counts as not logged. The error run keeps 16 units.
   * - The ``errors`` run logs uncorrected L2 data records for lines of the
       random-traffic pool where nothing was injected
     - Seen twice on seed 1 at the CI length (``0x00_1000_1140`` and
       ``0x00_1000_2880``). No client got an error response and the model
       found no silent data. The test reports them as unmatched records only.
   * - The ``maint_cmds`` run does not check an invalidate that drops dirty
       data in traffic
     - The model cannot tell which writes the command drops, so both
       invalidates run with loads only after a flush at rest
   * - The ``maint_cmds`` run tells the model of a fast clear as a host write
       of the clear value to every byte of the surface
     - The model's own checks of later reads then also accept the old data.
       The clear value and the store are checked against the written blocks
       directly.
   * - The corner edge case covers the diagonal where only d = 1 gives
       monotone break points, not its mirror where only d = 0 does
     - The mirrored block has not been derived by hand
   * - ``thb_meta_chk``, ``thb_zcomp_chk`` and the common checkers
       (``dv/checkers/common.f``) are not bound in the top-level test
     - Not in the top-level checker list. Binding them may show assertion
       failures that the unit tests do not reach.
   * - The ``scrub`` run allows 600,000 cycles for the scrubber and the
       ``errors`` run takes tens of minutes a round
     - The top-level test runs at about 100 cycles a second of processor
       time, so neither fits the run time limit on a loaded host
   * - The dirty-block case of the ``errors`` run checks the stored code and
       poison after its flush, not the flush's failed-write bit
     - A flush that writes nothing fails the poison check instead
   * - The ``stall`` and ``fill_order`` runs pass without reaching the
       replay they are written for
     - A slice keeps a read's response room until its data is sent, so a
       fill always finds room for its first read and a held cluster's read
       never replays. The runs check the outcomes the interface datasheet
       gives, and reach the replay only once room is given back at decide.
       From the ports they check only that the held cluster's shared reads
       were fetched before the other clusters' requests and that the store
       of the load then store case was accepted during the hold.
   * - The read, read, write case of the ``fill_order`` run does not hold a
       read to the writes that reached the slice before it
     - The interface datasheet (Section 5.2) lets a read return any write
       performed before its response leaves the block, so another cluster's
       read may return the write even when the write reached the slice after
       the read. The run checks each read against the model and prints which
       value it returned. A read that returns a younger write at the slice is
       caught only where the slice's own order is visible.
   * - The held cluster of the ``stall`` and ``fill_order`` runs keeps
       response ready low past the port checkers' limit
     - The 64-cycle limit is the testbench's own driver rule, not a
       datasheet figure. The runs clear the checkers' count for the held
       cluster only, and only while the hold lasts.
   * - The release wait of the ``system_barrier_progress`` case of the
       ``hazards`` run keeps the hang check from firing
     - While a system store-release waits for the stream atomics of its
       epoch, the loop marks progress every cycle, so a stream atomic that
       never completes keeps the case waiting until the runner's 600 s
       limit instead of stopping it at the 50,000-cycle hang check. The run
       still fails, as a time-out.
