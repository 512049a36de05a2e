========================
Thornbury-L2 Plan Review
========================

.. sectnum::

Findings
========

The plan of record was reviewed before design work by reviewers who had only
the requirements and the plan. Each finding below came with a failing case,
and the plan was fixed before any RTL was written. A second reading of the
fixed plan found cases 15 to 20, a reading of the slice and memory
interface RTL found cases 21 to 26, a reading of the L1 RTL found case
27, and the top-level ``hazards`` run found cases 28 to 30. The review of
the changed plan (misses in flight and transit RAM protection) found cases
31 to 36. Case 37 was found later, with legal traffic at the slice's
ports, and fixed in the RTL. The last column
names the test, model run or check that covers each case today. Where that
column says "planned", no test exists yet and the case stands in the
known-issues list.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 3 25 6 25 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A miss hides dirty victim V; before V reaches memory another cluster
       misses on V, finds nothing pending and reads the old V from memory. The
       same holds for an acknowledged write-through still in a tracker, and a
       flush can finish with V in transit.
     - critical
     - The decide stage that hides a victim or acknowledges a non-allocating
       write allocates its write-back buffer entry with the line address. A
       miss that matches an entry waits for the write response. Flushes and
       barriers count the entries.
     - ``make model``: the tag-pipeline model catches a planted missing WBB
       match (case ``l2tag_victim_wbb_match``); ``l2_slice`` test (a dirty
       eviction under a full write-back buffer with an immediate re-read);
       ``top`` run ``raw`` (the same case through the clusters)
   * - 2
     - L1 line X misses; the wavefront stores X (the MSHR becomes no-install)
       and loads X again; the load merges into the old MSHR and returns the old
       value. An atomic after a store also overtook the store.
     - critical
     - A no-install MSHR takes no merges, so the load gets a new MSHR sent
       after the WCB entry. An atomic sends its line's WCB entry first.
     - ``make model``: the scope model catches a no-install MSHR that still
       merges (case ``scope_noinstall_merge``); ``l1`` test (the same case, and
       store then atomic on one line)
   * - 3
     - A system-coherent fill is in flight over two system acquires. The
       one-bit generation wraps back, a later load hits the line the fill
       installs and reads a value older than the host's release.
     - major
     - A fill from an older-generation tracker serves its waiters but never
       sets valid, and a flip waits until no older-generation tracker lives.
     - ``make model``: the scope model catches an older-generation fill that
       sets valid (case ``scope_old_generation_fill``); ``l1`` test for the
       same rule at the L1 (case ``l1_old_generation_install``); ``l2_slice``
       test (two system acquires with a system-coherent fill held in memory)
   * - 4
     - An atomic add then a store-release to another slice; the release
       counted only WCB entries, so the flag was visible before the add. The
       system barrier ignored memory atomics, and loads were not waited for.
     - major
     - The write counter includes atomics until acknowledged, a load counter
       is added, the release drains both, and the barrier waits for memory
       atomics.
     - ``make model``: the scope model catches a release that waits only for
       WCB entries (case ``scope_release_atomic``); ``l1`` test (the same case);
       ``top`` run ``litmus`` (atomic counters at each scope)
   * - 5
     - An atomic on X is in the ALU; a younger load of X hits and reads the
       row before the ALU writes it, and the L1 installs the stale value.
     - major
     - Every younger access to a line with an atomic in the ALU is held or
       given the ALU result.
     - ``l2_slice`` test, ``case_atomics`` (younger stores and loads held
       behind an atomic on a hit and on a pending miss); ``top`` run
       ``atomic``
   * - 6
     - A dirty metadata line's write gets one SLVERR; it is not retried, memory
       keeps the old codes and later fills decode the wrong mode silently.
     - critical
     - The write-back buffer keeps every write until an OKAY response and
       retries it. A write that still fails quarantines its line.
     - ``mif`` test (write errors on data and metadata entries below and
       above the retry count); ``l2_slice`` test, ``case_quarantine_write``
       (a failed write-back quarantines its line)
   * - 7
     - An eviction waits on its super-tile's metadata line, the metadata read
       times out and the new code is lost. A partial store waiting on a sector
       fill that times out was lost too.
     - critical
     - A failed metadata fill fails the parked reads and keeps the parked
       code writes under a mask of known codes. The line is read again and
       memory's other codes are merged under the mask before the line can be
       written back. A failed data fill installs the sectors holding
       acknowledged bytes as dirty and poisoned.
     - ``l2_slice`` test, ``case_code_read_fails`` (a metadata read failing
       under waiting fills), ``case_code_read_fails_later`` (an eviction's
       code waiting on a failed metadata read lands beside memory's codes)
       and ``case_failed_block_fill`` (a failed managed fill with a waiting
       write)
   * - 8
     - Sixteen misses to one set leave every way pending; the seventeenth has
       no victim. Holding it in decide blocks the fills that would free a way,
       and bouncing it lets a younger request to its line overtake.
     - critical
     - A miss with no replaceable way parks on the tracker of the set's
       pseudo-LRU victim, and later misses to the set park behind it.
     - ``make model``: the tag-pipeline model catches a miss held in decide
       (deadlock) and a miss that does not park behind a parked one (cases
       ``l2tag_no_way_parks``, ``l2tag_park_behind``); ``l2_slice`` test
       (seventeen misses to one set, nine managed fills to one set)
   * - 9
     - A double-bit error in the clean line of a dirty managed pair;
       invalidating it breaks the pair rule and refilling the pair overwrites
       the dirty half.
     - major
     - The pair stays resident, the clean line is marked pending and only that
       line is refetched from a fresh decode.
     - ``l2_slice`` runs ``managed_double`` (a bad word in the line no client
       wrote is read back from a fresh decode, one in the written line fails)
       and ``refetch_pair`` (the fill writes the refetched line only, and
       requests to the other line join the refetch); top-level ``errors``
       run, clean managed-block cases
   * - 10
     - Age counters started at issue, so a request stuck behind a full ID pool
       or a stalled address channel never timed out.
     - major
     - Age counters start when the transaction is queued for memory.
     - ``mif`` test (read and write address channels held past the timeout)
   * - 11
     - A vertical walk of a surface with a pitch that is a multiple of 16
       blocks puts every block and its victim in one data bank and one tag
       bank, halving the codec rate.
     - major
     - Line halves sit in banks by way parity and half, tag banks use a hash
       of the set, and a fill merges its waiting writes.
     - ``l2_data`` test (bank mapping, full bandwidth on line streams);
       ``make model`` catches a fill that does not merge its waiting writes;
       codec throughput test at the slice planned; top-level depth run
       (codec rate with row and column walks of pitch-16 surfaces, written
       and not yet passing, because the slice has no compression path yet)
   * - 12
     - A response slot carried a data beat or an acknowledgement, so a block
       read and a block write every four cycles needed five slots in four.
     - major
     - Acknowledgements have their own queues and allocator.
     - ``xbar`` test (response beats and acknowledgements busy together,
       over 99% beat use per slice); top-level depth run (block reads and
       writes from every back end in the codec rate window, not yet passing)
   * - 13
     - A 16-bit right-half lane wraps the difference of 65535 and 0, accepts
       one plane where the model rejects it, and decodes out of range.
     - major
     - Both lanes compute exact signed differences, wide enough for every
       field.
     - ``zcomp`` and ``zcodec_rt`` tests (D16 tiles with full-range jumps in
       each half, code and payload equal to the reference model); top-level
       depth run (the same blocks through a D16 surface, codes in memory,
       not yet passing)
   * - 14
     - A D16 OFS12 payload is four beats, and checking the whole block before
       the first output beat made a compressed fill 13 cycles slower than raw.
     - minor
     - The first decoded beat leaves at most 12 cycles after the first
       payload beat.
     - ``zdecomp`` test (latency for every code and format; the four-beat
       D16 OFS12 case leaves one cycle inside the limit); top-level depth run
       (compressed against raw fill at the cluster port for every code and
       format, not yet passing)
   * - 15
     - A system acquire flips the L1 before the slices. Another wavefront of
       the cluster misses, hits the old system-coherent line in the L2 and
       installs it under the new generation, so the acquiring wavefront later
       reads the stale value.
     - major
     - The system acquire is sent to the slices first, and the L1 generation
       flips only after every acknowledgement.
     - ``make model``: the scope model catches an L1 flip before the slices
       acknowledge (case ``scope_acquire_flip_order``); ``l1`` test (the same
       case)
   * - 16
     - Wavefront A's store sits in a WCB entry marked only for A. A does a
       workgroup release, B a workgroup acquire and an agent release, then
       sets a flag. B's release sends only B's entries, so another cluster
       acquires and reads the old value.
     - major
     - An agent or system release sends every WCB entry of the cluster and
       waits for every write and load the cluster sent before it.
     - ``make model``: the scope model catches a release that sends only its
       own wavefront's entries (case ``scope_release_other_wave``); ``l1`` test
       (the same case)
   * - 17
     - Fast clear invalidates block B before writing its code. A read in the
       window fills B with old depth as a clean block; the code then becomes
       CLEAR and later reads hit the old depth until B is evicted. A store in
       the window is written back over the clear.
     - major
     - Requests to the surface are held from the start of invalidation until
       its codes are CLEAR, and pending fills and evictions finish first.
     - ``l2_slice`` test, ``case_fast_clear`` (a read and a small store
       during the clear) and ``case_clear_race`` (an eviction under a
       metadata miss while the clear starts); the ``top`` run
       ``maint_cmds`` (the same read and store through the clusters, during
       random traffic), which fails on stored codes after the clear and is
       listed in the known issues
   * - 18
     - A compressed block's fill times out while it holds an acknowledged
       store. Only the stored sector is installed; on eviction the block is
       written raw, and its other rows are garbage that later reads return
       without an error.
     - major
     - A managed block whose fill fails while it holds acknowledged bytes is
       installed with all eight sectors dirty and poisoned.
     - ``l2_slice`` test, ``case_failed_block_fill``
   * - 19
     - A dirty managed block is written back as two lines and only line 0's
       write fails. The quarantine holds line 0 only, a miss on line 1 refills
       the whole block and installs line 0's stale memory copy as valid.
     - major
     - A managed block's failed write quarantines the whole 256-byte block.
     - ``l2_quar`` unit test (block entries); the ``top`` run ``errors``
       (the case of a write that fails on one half of a block passes, and
       the run stops later in its random injections, listed in the known
       issues)
   * - 20
     - An uncached load and a younger store to the same address both pass the
       tag pipeline. The load leaves no pending state, so the store goes to
       memory at once, memory performs it first, and the load returns its own
       later store's value.
     - major
     - The address of every non-allocating read stays visible until its final
       response, and later writes and atomics to the line wait for it.
     - ``make model``: the tag-pipeline model catches a non-allocating read
       whose address is not kept (case ``l2tag_uncached_read_visible``);
       slice test planned
   * - 21
     - A system-coherent fill of line X is pending when an atomic replayed
       from a system read's list goes to memory and responds. A load accepted
       after that response joins the pending fill and returns the value from
       before the atomic. An atomic replayed onto an agent-coherent pending
       fill goes to memory ahead of the writes merged into that fill.
     - major
     - The overtaken tracker becomes one of the older generation, so later
       accesses park until its fill is done. An atomic onto an
       agent-coherent pending fill goes back to the head of its list, which
       waits until that fill's line is closed.
     - ``l2_slice`` run ``hazards``, cases ``stale_load`` (with the
       older-generation mark removed, a load after the atomic returns the
       value from before it) and ``agent_replay``
   * - 22
     - A system barrier waits until no atomic holding a tracker is on its way
       to the memory interface, so atomics decided after the barrier hold it
       back for as long as they keep coming.
     - major
     - Atomics holding trackers are counted per barrier epoch, as deferred
       ones are, and the barrier waits only for the earlier epoch.
     - ``l2_slice`` run ``hazards``, case ``barrier_stream``
   * - 23
     - An AXI5 atomic times out and is performed later in memory. Its line
       stays usable, so a later load installs a value that memory no longer
       holds and a later store is overwritten out of order.
     - critical
     - The result of a timed-out atomic carries a lost flag, and the slice
       puts the line into the quarantine table as for a failed write.
     - ``l2_slice`` run ``hazards``, case ``atomic_timeout``
   * - 24
     - The interface datasheet performs an agent-scope atomic on a
       system-coherent page in the L2 and writes it through, while the slice
       sends it to memory. The read part in the L2 misses host writes that
       memory already holds.
     - minor
     - Every atomic on a system-coherent page is performed in memory, in the
       datasheet, the slice and the reference model.
     - ``top`` runs ``atomic`` and ``litmus`` (the reference model checks
       such atomics as performed in memory)
   * - 25
     - An atomic timed out and still holds its line at the memory
       interface. The next atomic of that line waits at the interface's
       input, and every later atomic and read of the slice waits behind it.
     - major
     - A later atomic of the line takes its own entry and waits there, so the
       input stays free for other lines.
     - ``l2_slice`` run ``hazards``, case ``line_wait``
   * - 26
     - A fill returns a sector with ``RPOISON`` while a write that covers the
       sector whole waits on it. The sector stays poisoned, and reads of the
       written bytes fail.
     - minor
     - A write served from the fill clears the poison of the sectors it
       covers whole, in the tracker and in the final entry.
     - ``l2_slice`` run ``hazards``, case ``poison_write``
   * - 27
     - A fence's address field is ignored, but the fence read the L1 arrays
       at the set it names. A line of that set with bad tag parity was
       invalidated by the fence and its error event carried the fence's
       address, so the error was logged under a line that never had it.
     - minor
     - A fence reads no array, and only loads, stores and atomics act on a
       tag or data parity error. The line's own next access finds the error
       and reports it under its own address.
     - ``l1`` test, case ``fence over a tag parity error`` (fences whose
       address fields name the set of a line with a flipped tag bit give no
       event, and the line's next load gives one event with its own address
       and way); the ``thb_l1_chk`` fence assertions
   * - 28
     - A timed-out AXI5 atomic has quarantined its line. A store-release to
       the line fails in the slice and changes nothing, but the L1 answers
       the store-release from its acknowledgement without the error, so the
       cluster takes the store as done and a later acquire reads memory's
       old value.
     - major
     - The L1 answers a store-release with the error of its
       acknowledgement.
     - ``top`` run ``hazards``, case ``atomic_timeout_quarantine``
   * - 29
     - A load or atomic that fails on a quarantined line, or a read or
       atomic after a failed fill, is answered through an array read of a
       row that holds none of its line. Its check result was logged as an
       uncorrected L2 data error under the line, where no data word had
       failed.
     - minor
     - A read that fails whole is marked error-only on its way to the data
       array, and the check result of an error-only beat is not logged.
     - ``l2_slice`` run ``hazards``, case ``atomic_timeout`` (no data
       record for a load, store and atomic of the quarantined line);
       ``top`` run ``hazards``, case ``atomic_timeout_quarantine``
   * - 30
     - A line holds one sector poisoned by ``RPOISON``. Its read macro had
       one error bit for the whole read, so both beats of a line read
       failed, and the L1 fill buffer kept one error for both chunks, so a
       load of the clean chunk got an error.
     - major
     - The read macro names the poisoned sectors it asks for and the data
       engine sets the error of each half's beat. The L1 fill buffer keeps
       an error per chunk, answers each load with its own chunk's error and
       installs no line with a failed chunk.
     - ``l2_slice`` run ``hazards``, case ``poison_chunk`` (a line read
       fails only on the poisoned chunk, on the fill and on a hit);
       ``top`` run ``hazards``, case ``poison_sector_store`` (loads of both
       chunks of such a line merged into one L1 fill)
   * - 31
     - A flipped bit in the source field of a queued request sends its error
       response to another request, and a double-bit error in a posted
       store's address can be neither placed nor poisoned. In the L1, a
       flipped tag or wavefront bit of a merged request answered the wrong
       request or none, and a flipped bit of WCB data or of parked acquire
       data left the L1 as good data.
     - major
     - Fields that identify or order a request carry SECDED in code words of
       their own, and a double-bit error there is a fatal error of the unit
       (uncorrected record of source 15, every request still identifiable
       completed with an error, block reset). In the L1 each merged request
       is one SECDED word, the WCB data and the scope unit's acquire data
       carry SECDED and a poison bit per 64 bits, and the fill buffers carry
       byte parity into the data array.
     - ``l1`` unit test, the transit RAM cases of the WCB, the fill
       buffers, the scope unit and the MSHRs (single-bit and double-bit flips, fatal with a reset);
       the top-level ``errors`` run does not inject into these RAMs (known
       issues)
   * - 32
     - A write-back times out. Its WBB entry, freed only by a successful
       response, would leave every later system barrier and flush that
       counts it waiting forever and a later miss on its line hanging, and
       the entry would leak.
     - critical
     - The entry retires on its final outcome (success, last failed retry
       or timeout) in the cycle its line enters the quarantine table, and
       only the AXI ID waits for the late response. A barrier or flush that
       counts the entry ends at that retirement, the flush with an error and
       the memory interface's barrier with ``m_bar_err``, which the barrier's
       acknowledgement carries to the system release. A miss that finds the
       entry waits for the retirement and then fails on the quarantine, and
       a later miss finds the quarantine and no entry.
     - ``mif`` test, timeout phase (a write held on AW past the timeout with
       a barrier behind it, which ends with ``m_bar_err`` before the late
       response, and the buffer idle after it); ``l2_slice`` run
       ``wb_timeout`` (flush, system barrier and two misses on the line of a
       write-back held 4,000 cycles with ``cfg_timeout`` 4, every WBB entry
       free at the end)
   * - 33
     - Cluster A withholds its response credits. The fill of line X lands,
       A's read of X has no room and its replay waits. B's read and write of
       X wait behind it in the wait list of X's tracker, and a system acquire
       that waits for the tracker waits too.
     - major
     - The stall is limited to requests that wait behind the slow cluster's
       read on the same line, for as long as that cluster withholds its
       credits. Every client must take responses in a bounded time that does
       not depend on its own requests. Room freed for a cluster goes to its
       waiting replays before its new admissions, and a replay without room
       is passed over so it never blocks other trackers.
     - ``l2_slice`` run ``stalled`` (cluster 0 withholds its credits for
       thousands of cycles while clusters 1 to 7 stream hits and misses on
       other lines at their rate alone, and read and write cluster 0's
       missing line, which complete once the credits return, with cluster
       0's reads of one line answered in order)
   * - 34
     - A reads line 0 of missing block X and allocates a pair. Two grants
       later C reads line 1 of X in the same set. C read the tag before A
       wrote it, and A has left the write stage when C decides, so C
       allocates a second pair: the block is cached twice, or C joins a
       retired tracker and hangs. A decide split over two stages widens the
       gap.
     - critical
     - Every tag or set-word write made after an operation's tag read and
       before its own decide is bypassed into it, whatever the number of
       stages.
     - ``make model``: the tag-pipeline model with a bypass one or two
       writes short allocates the pair twice (two reads of one line two and
       three grants apart, cases ``l2tag_bypass_two_apart`` and
       ``l2tag_bypass_three_apart``); ``l2_slice`` run ``grant_spacing``
       (line reads of one block 1, 2 and 3 grants apart, both lines first,
       then writes and reads of the block). On a copy of the slice with
       the D-stage bypass removed the run failed on seeds 1 and 2 with a
       stale read. The model with four stage
       registers, as for a split decide, passes with the same bypass rule.
       The split decide is not built in the slice
   * - 35
     - A wavefront loads X (miss), then stores X. The fill lands while the
       load has no response room, merges the store and writes the array, so
       the load's replay returns its own younger store. The same happens
       with two reads ahead of a write when the fill serves only the first.
     - critical
     - A fill merges only the writes ahead of the first waiting read it does
       not complete. That read and everything after it replay in arrival
       order.
     - ``make model``: the tag-pipeline model with the room choice at each
       fill, and a fault variant that merges past an unserved read (case
       ``l2tag_fill_room_merge``); ``l2_slice`` run ``fill_room`` (load then
       store from one cluster with its response credits held, and read,
       read, write from three clusters, plain line and managed block). The
       slice's ``FILL`` merges no write today, and until the response room
       change lands every read admitted has its room, so the run checks the
       order but cannot yet reach the replay of an unserved read
   * - 36
     - A managed ``FILL`` that writes both entries, used for the refetch of
       one clean line of a dirty pair after a double-bit word, overwrites
       the dirty line with the old data from memory.
     - minor
     - A ``FILL`` writes only the lines its tracker fetched.
     - ``make model``: the tag-pipeline model with the refetch of one line,
       and a fault variant whose fill writes the other line too (case
       ``l2tag_fill_fetched_only``); ``l2_slice`` run ``refetch_pair``, case
       ``refetch_fetched_only`` (a write to the dirty line waiting on the
       refetch of the clean one)
   * - 37
     - A plain atomic to system-coherent line X parks on X's pending fill,
       and later requests of X park behind it. When the fill ends, the
       atomic's ``PARK`` replay enters X in the non-allocating read table. A
       store of X accepted then joins that tracker's list at once, ahead of
       an older store of X still in the park list, so memory ends with the
       older bytes. The list's replays that find the set parked go back to
       the park list while ``PARK`` replays move them into the list again,
       so the requests of X alternate between the lists and are never
       answered.
     - critical
     - A new request to a parked set parks, also when its line is in the
       non-allocating read table. A replay from a tracker's list never
       parks: a non-allocating list replays whether or not its set is
       parked, and a replay that would park goes back to the head of its
       list, which waits until a tracker closes its line.
     - ``l2_slice`` run ``park_lists``, cases ``store_order`` (a store
       accepted while the park list drains into the table's list, with a
       load of its chunk and memory's final bytes) and ``progress`` (eight
       bursts of 25 loads, stores and atomics behind a parked atomic, each
       answered within 4,000 cycles); ``make model``, where uncached
       requests park, though the fault variant is out of the model's reach
