=============================
Maintenance Engine Datasheet
=============================

.. sectnum::

Structure
=========

``thb_l2_maint`` applies the maintenance commands of the interface datasheet
(Section 7) inside one slice. The RAS unit hands the same command to the four
engines, and each engine reports done, with an error flag, when its slice has
finished it. The engine never reads the tag array itself. It walks the 512
sets through the slice's tag pipeline as operations of the maintenance
source, decides from the entries it gets back which lines the command takes,
and sends one operation per line that the decide stage applies. Its other
partners are the write responses of the memory interface, the admission hold
of a fast clear and the metadata cache.

Every control register is reset. After a reset in the middle of a command
the engine is idle and ready, and nothing of the old command is reported.

The engine holds two submodules. ``thb_l2_maint_sel`` picks the lines of a
probed set, and ``thb_l2_maint_meta`` runs the metadata cache flush or
invalidation and the code clears that end a command.

Ports
=====

Widths and fields are those of ``rtl/thb_defs.vh``. The ports are listed
below, grouped by partner.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``s_maint_valid``, ``s_maint_ready``
     - in, out
     - 1, 1
     - Command handshake with the RAS unit, ready only while idle
   * - ``s_maint_op``, ``s_maint_start``, ``s_maint_end``, ``s_maint_surface``
     - in
     - 3, 40, 40, 4
     - Command code, line-aligned range (end exclusive) and surface
   * - ``m_maint_done``, ``m_maint_err``
     - out
     - 1, 1
     - One-cycle completion, and a failed write of the command with it
   * - ``m_surf_index``, ``s_surf_entry``
     - out, in
     - 4, 116
     - Read of the slice's surface table, sampled one cycle after the command
   * - ``m_walk_valid``, ``m_walk_ready``
     - out, in
     - 1, 1
     - Request for one slot of the tag pipeline
   * - ``m_walk_kind``, ``m_walk_set``, ``m_walk_way``, ``m_walk_tag``,
       ``m_walk_action``, ``m_walk_addr``
     - out
     - 2, 9, 4, 22, 3, 40
     - Operation (Section 4.1)
   * - ``s_walk_rsp_valid``, ``s_walk_rsp_kind``, ``s_walk_rsp_set``,
       ``s_walk_rsp_addr``
     - in
     - 1, 2, 9, 40
     - Result of one operation at the decide stage, with its kind, set and
       address
   * - ``s_walk_rsp_status``, ``s_walk_rsp_entries``
     - in
     - 2, 16 x 45
     - Status (0 done, 1 skipped, 2 busy) and the 16 corrected entries of a
       probed set
   * - ``s_walk_rsp_write``, ``s_walk_rsp_wbb``
     - in
     - 1, 7
     - The operation wrote a line back, and its WBB entry
   * - ``s_wdone_valid``, ``s_wdone_id``, ``s_wdone_err``
     - in
     - 1, 7, 1
     - Every write response of the memory interface (``m_wdone_*``)
   * - ``s_evict_idle``, ``s_evict_err``
     - in
     - 1, 1
     - No code update and no write-back outside the results is outstanding,
       and a failed write-back of that kind
   * - ``m_hold_valid``, ``m_hold_surface``
     - out
     - 1, 4
     - Hold of client requests to one surface during a fast clear
   * - ``m_hold_all``, ``s_park_idle``
     - out, in
     - 1, 1
     - Hold of every new request while the requests parked before a fast
       clear replay, and no request is parked in the slice
   * - ``s_surface_idle``
     - in
     - 1
     - No fill or eviction of the held surface is in flight
   * - ``m_meta_valid``, ``m_meta_ready``, ``m_meta_op``, ``s_meta_done``,
       ``s_meta_err``
     - out, in, out, in, in
     - 1, 1, 2, 1, 1
     - Metadata cache maintenance (1 flush, 2 invalidate), its done pulse and
       a failed write-back of its flush
   * - ``m_code_valid``, ``m_code_ready``, ``m_code_op``, ``m_code_addr``
     - out, in, out, out
     - 1, 1, 2, 40
     - Code operation to the metadata cache, always CLEAR_LINE (2) with a
       metadata line address
   * - ``busy``
     - out
     - 1
     - A command is in progress

Operation
=========

Command Sequence
----------------

A command is taken only while the engine is idle. It then passes the steps
below, in order. A step that does not apply to the command takes no cycle
beyond the setup.

#. Setup (four cycles). The surface entry is sampled, the surface size
   ``pitch * height`` is multiplied in one registered stage, and for a fast
   clear the range becomes the surface, from its base to base plus 256 bytes
   per block.
#. Drain, fast clear only (Section 3.3).
#. Block walk, decompress only (Section 3.4).
#. Set walk (Section 3.2).
#. Metadata maintenance, every command but invalidate range and fast clear.
   One operation is sent (invalidate for invalidate all, flush otherwise),
   and the engine waits for ``s_meta_done``. A flush of a range writes back
   every dirty metadata line, so memory holds the codes of the blocks it
   wrote. ``s_meta_err`` with the done pulse sets the command's error flag.
#. Codes, fast clear only (Section 3.3).
#. Done. ``m_maint_done`` is asserted for one cycle, with ``m_maint_err``
   when a write of the command had an error response. Codes 0 and 7 go from
   setup straight to done with the error flag and touch nothing.

The set walk selects lines and gives each selected line the action of the
command, as the table below shows. A managed line is tested with its whole
256-byte block, so both lines of a block in the range are taken together.

.. list-table:: Selection and line action
   :header-rows: 1

   * - Command
     - Lines selected
     - Action
   * - Flush range
     - Present, line (or managed block) overlapping ``[start, end)``
     - Write back dirty sectors, invalidate
   * - Invalidate range
     - As flush range
     - Invalidate
   * - Flush all
     - Every present line
     - Write back dirty sectors, invalidate
   * - Invalidate all
     - Every present line
     - Invalidate
   * - Fast clear
     - Present, inside the surface
     - Invalidate
   * - Decompress in place
     - Managed, dirty or pending, block overlapping the range
     - Write back raw, keep the line

A line is present when it is pending or has a valid sector. The write-back
action is sent for every flushed line, not only for lines that were dirty
when probed, because a client can write the line between the probe and the
line operation.

Set Walk
--------

The engine probes the sets from 0 to 511. The rules of Section 3.1 are
applied to a probe result by the combinational module ``thb_l2_maint_sel``.
A probe result that selects lines enters a four-entry work queue with its
set, the mask of selected ways and their tags, and a probe is sent only while
a work entry is reserved for it.
Line operations are taken from the head entry, lowest way first, ahead of
new probes. A selected line that is pending (a fill or a refetch owns it) is
not acted on. Its set goes to a 16-entry retry queue and is probed again
later, and so is the set of a line operation that comes back busy. A retry
is sent at most once every 32 cycles, so a line held pending by a slow fill
does not take every maintenance slot. Every operation in flight keeps one
retry entry in reserve.

The engine presents an operation in a slot register and loads the next one
only in the cycle after a grant. The maintenance source therefore asks for
at most every other slot, and client requests keep at least half the
pipeline while a command runs.

The walk ends when every set has been probed, the work and retry queues are
empty, every operation has its result, every write the command caused
has its response, and ``s_evict_idle`` is high. The engine keeps one bit per WBB entry, set by a line
result with ``s_walk_rsp_write`` and cleared by the matching
``s_wdone_valid``, so write responses of client traffic are ignored. An
error response on an owned entry sets the command's error flag, and so does
``s_evict_err``.

Fast Clear
----------

``m_hold_valid`` is asserted with the surface from the cycle after the
command is taken until the cycle of done. The slice holds every new request
until the surface range is known (four cycles after the command) and then
every request whose block lies in the surface. A request outside the
surface can be held for one extra cycle when it reaches the head of the
input queue, because the range test is registered.

A request taken before the command can wait in a park list, behind a line
that owns its way or its set, and replay at any later time. Its write was
acknowledged at its first decide, so it is ordered ahead of the clear. If it
replayed after the walk had passed its set, it would fill the block from
its old code and leave it cached, or dirty, after the clear. The engine
therefore drains the park lists before the walk. From setup until the drain
ends, ``m_hold_all`` is asserted and the slice holds every new request, so
no new request can park. The drain ends when ``s_park_idle`` is high and at
least 15 cycles have passed since setup, so a request granted before the
hold has been decided, one respin or tag-error replay included. Parked
requests replay during the drain as usual.

The walk then invalidates every line of
the surface, without write-back, and waits for the surface's pending lines.
The engine then waits for ``s_surface_idle``, so evictions of the surface
that began before the hold have written their codes, and sends one
CLEAR_LINE per metadata line of the slice. Line ``k`` is at
``meta_base + k * 256 + slice * 64`` and there are ``ceil(pitch * height /
512)`` of them. The hold falls after the last CLEAR_LINE has been accepted,
so the metadata cache must apply a code operation before any later lookup.

Decompress in Place
-------------------

Blocks that are stored compressed may not be in the cache, so the command
first walks the range. For every aligned kilobyte of the range the engine
computes the one block that belongs to its slice and, when the block
overlaps the range, sends a block operation for it. The slice brings every
managed block into the cache and marks it dirty and raw, and does nothing
for other blocks. The code of a block is not known at the decide stage, so a
block stored RAW is fetched and written back RAW as well, which leaves its
bytes in memory as they were. The set walk then writes back raw every
managed, dirty line of the range and keeps it. A block operation that finds
a pending line, no way pair, no spare tracker or, for a dirty victim, no
spare WBB entry comes back busy and is retried.

Block operations are pipelined. They are sent at the rate of the set walk
(at most every other slot, eight in flight), and each fetch runs on a pair
tracker of its own, so the fetches of a range overlap in memory as client
fills do. A block marked raw is stored raw by any write-back, including a
client eviction before the set walk reaches it, and keeps the mark until it
leaves the cache.

Slice Connection
================

Operations
----------

The slice connects the engine as the source "maintenance and scrub" of its
tag pipeline (L2 Slice Raw Path Datasheet, Section 2.1), through the glue
module ``thb_l2_slice_maint`` (Section 4.3). Every granted operation
must give exactly one result on ``s_walk_rsp_*``, in grant order, from the
decide stage, after the bypasses of the decide stage. A killed operation
gives its result when it passes again. The kinds are listed below.

.. list-table:: Operation kinds
   :header-rows: 1

   * - Kind
     - Fields used
     - Decide stage
   * - 0 probe
     - set
     - Returns the 16 corrected entries of the set, changes nothing
   * - 1 line
     - set, way, tag, action
     - Skipped when the way is not present or holds another tag, busy when
       it is pending or no WBB entry can be taken, otherwise the action is
       applied and the result is done
   * - 2 block
     - address
     - For a managed block: busy when a line of the block is pending or no
       fetch resources are free (Section 3.4), otherwise the block is fetched
       (when absent) and marked dirty and raw. Other blocks are done at once.

The action bits of a line operation are listed below. For a managed entry
they apply to both lines of the block.

.. list-table:: Action bits
   :header-rows: 1

   * - Bit
     - Meaning
   * - 0
     - Write back the dirty sectors through a new WBB entry, and clear dirty
   * - 1
     - Invalidate the entry
   * - 2
     - Store the block raw and set its code to RAW, whether or not it is
       compressible

A line operation that writes back sets ``s_walk_rsp_write`` and gives the
WBB entry. That entry's write response must reach ``s_wdone_*`` after the
code update of the same eviction, or ``s_evict_idle`` must stay low until
the code update is done.

The decide stage takes a WBB entry for a line operation only while
``wbb_spare`` is high, as for a respin, and otherwise answers busy. A dirty
managed block has both lines dirty, and one decide evicts one line, so its
line operation is respun: the even line is written back and left clean, the
operation is replayed through the kill replay buffer without a result, and
the replay evicts the odd line, pushes the code update and gives the result.
The even line's WBB entry is not in any result, so the glue keeps it until
its write response.

The respin costs a dirty managed block two decide passes, and the
architecture asks for one. Evicting the pair in one pass needs the decide
stage to take two WBB entries and order both evictions at once, and is not
built (known issues list). The tag-pipeline protocol model already checks
the one-pass eviction (rule 12 of its datasheet).

Other Signals
-------------

The slice must also connect the signals listed below.

.. list-table:: Other slice signals
   :header-rows: 1

   * - Signal
     - Slice side
   * - ``s_maint_*``, ``m_maint_done``, ``m_maint_err``
     - The slice's own maintenance ports, passed through
   * - ``m_surf_index``, ``s_surf_entry``
     - A read port of the slice's surface table, returning the entry in the
       next cycle or combinationally
   * - ``m_hold_valid``, ``m_hold_surface``
     - ``NEW`` arbitration grants no request whose surface match is the held
       surface, so held requests stay in the input queue
   * - ``m_hold_all``
     - ``NEW`` arbitration grants no request at all
   * - ``s_park_idle``
     - No tracker has a park list, and no parked request is being replayed
   * - ``s_surface_idle``
     - No tracker, and no WBB entry with a pending code update, belongs to the
       held surface (every managed one may be counted)
   * - ``s_wdone_*``
     - ``m_wdone_valid``, ``m_wdone_id`` and ``m_wdone_err`` of ``thb_mif_core``
   * - ``s_evict_idle``, ``s_evict_err``
     - The code queue is empty and no first-line WBB entry of a respun
       operation waits for its response, and an error response on such an
       entry
   * - ``m_meta_*``, ``s_meta_done``, ``s_meta_err``
     - The metadata cache's ``s_maint_*`` port, its ``m_maint_done`` pulse
       and ``m_maint_err``
   * - ``m_code_*``
     - The metadata cache's ``s_code_*`` port, shared with the decide stage

Glue in the Slice
-----------------

``thb_l2_slice_maint`` holds the engine, the scrubber and the logic
between them and the slice. Its parts are listed below.

.. list-table:: Parts of the slice glue
   :header-rows: 1

   * - Part
     - Function
   * - Slot arbitration
     - One request line into the tag pipeline. The engine goes first and the
       scrubber takes a slot when the engine asks for none. The engine asks
       for at most every other slot, so the scrubber is never shut out, and
       the whole source sits below ``FILL``, ``LINE`` and ``PARK`` and above
       ``SWEEP`` and ``NEW``.
   * - Operation queue
     - Eight entries of owner, report flag, kind, way, tag, action and
       sectors, pushed
       at grant and popped at each result. The decide stage reads its operation from the
       head, because results leave in grant order. A second queue holds the
       block address of the engine's operations. The tag of a block
       operation (line 0 of the block) also goes with the grant, because the
       surface lookup and the WBB match of the block are made in the C stage.
   * - Scrubber answer
     - A probe result for the scrubber gives the valid sectors of the queried
       way, or none when the way is pending, and the way's tag is kept.
   * - Scrubber report
     - A scrubber result (a corrected or an uncorrectable word) is checked by
       a second probe of its set. It is reported only when the way still
       holds the kept tag with a valid sector and is not pending. A
       double-bit word in a line whose block has no dirty sector is then
       dropped by a line operation with the flush action (bits 0 and 1),
       retried while it comes back busy. In a line with a dirty sector, a
       poison operation (kind 3) carries the sectors that hold the word, and
       decide sets the poison bits of those that are dirty and valid, retried
       while it comes back busy. The scrubber's result is accepted
       when these steps end, so a query and a report are never outstanding
       together.
   * - Surface table copy
     - Base, pitch, height and metadata base of the 16 surfaces, written with
       the metadata cache's table, because that table has no read port. The
       engine reads it combinationally. It sits in ``thb_l2_maint_hold``
       with the fast clear hold.
   * - Fast clear hold
     - At the command the held surface's first block and size are taken from
       the copy. Two cycles later its end block is known. Until then every
       new request is held, and after it only those whose block lies in the
       surface. The hold goes to the ``NEW`` arbitration of the tag pipeline.
       The range test of the head request is registered, and the grant uses
       it only while the head's block equals the tested block. A new head
       is therefore held for one cycle before its test is known. While the
       engine drains the park lists, every new request is held.
   * - Surface idle
     - No pair tracker is live and the code queue is empty.
   * - Code port
     - The code queue of the slice goes first, the engine's CLEAR_LINE when
       the code queue has nothing.
   * - Data array port
     - The scrubber's reads take cycles in which the data engine has no
       command, and neither side splits the other's pair. Scrubber reads carry
       ``THB_DEST_SCRUB`` (bit 13 of the destination tag), and their beats
       are routed to the scrubber only. Bit 14 is ``THB_DEST_ATOMIC``.
   * - Scrubber events
     - One record per reported line, source 13 (L2 data ECC found by the
       scrubber), with the line address formed from the kept tag and the
       set. It is uncorrected for a double-bit word in a line with a dirty
       sector (or a managed block with one) and corrected otherwise. It joins the slice's
       event output after the data array's own records.

Budgets and Measured Figures
============================

Every stage is one level of logic on registered inputs. The longest paths
are the 12 by 12 multiply of the setup and the 16 range tests of a probe
result, each two 33-bit compares after the registered result. A generic
Yosys synthesis without a cell library, taken before the park-list drain and
the tags of block operations were added, gives 20,701 cells, 3,335 flops
(3,057 of them data flops without reset), no
latches, and a longest path of 45 two-input gate levels, through the
multiply. No ASAP7 synthesis or timing has been run.

The figures below were measured with the unit testbench on seeds 1 to 3.
The walk figures were taken with every slot granted, and the fast clear with
30 to 100% of slots granted at random.

.. list-table:: Measured figures
   :header-rows: 1

   * - Figure
     - Result
   * - Walk of a range with no line in it (512 probes)
     - 1,038 cycles
   * - Flush all of about 2,600 present lines (3,100 operations), clients
       active
     - 6,540 to 6,681 cycles
   * - Fast clear of a surface of 60,300 blocks (118 CLEAR_LINE operations),
       zero to three requests parked before it
     - 1,317 to 1,789 cycles
   * - Setup cycles before the first probe
     - 4

The figures below were measured in the slice testbench on seeds 1 to 3,
with the real tag pipeline and no other traffic. They run from the command
handshake to done.

.. list-table:: Measured figures in the slice
   :header-rows: 1

   * - Figure
     - Result
   * - Flush range of 1 MB with 8 dirty lines in it
     - 1,699 cycles
   * - Invalidate range with 8 lines in it
     - 1,052 cycles
   * - Flush all after the earlier cases, metadata flush included
     - 2,438 to 2,447 cycles
   * - Invalidate all
     - 1,699 cycles
   * - Fast clear of a surface of 65,536 blocks (128 CLEAR_LINE operations),
       nothing parked
     - 1,182 to 1,206 cycles
   * - The same with a store parked behind reads held for 400 cycles
     - 1,573 to 1,586 cycles
   * - Decompress in place of a 16 KB window (16 blocks of the slice, 5
       stored encoded and not cached, 5 dirty), metadata flush included
     - 1,896 to 1,904 cycles
   * - Scrubber, from enable to the record of the corrected word of line 16,
       interval 2
     - 233 cycles
   * - Scrubber, from enable to the records of a clean and a dirty line with
       a double-bit word (sets 2 and 3), interval 2
     - 357 cycles

Verification
============

The unit test ``dv/unit/l2_maint`` connects the engine to behavioural models
of the tag pipeline (fixed four-cycle latency, random grants), the memory
interface write responses (random latency and errors, client writes mixed
in), the metadata cache and the client side. The cache model holds 512 sets
of 16 ways filled with lines of one slice, some dirty, some pending, and
managed block pairs inside four surfaces. Clients write lines and turn lines
pending while commands run. Each seed runs 39 commands: each code once,
including 0 and 7, then random commands with a reset in the middle of about
one command in six, a fast clear of a surface of 60,300 blocks, and two walks
with every slot granted.

The checks are listed below. Expected values come from the testbench's own
address hash, range and surface rules.

.. list-table:: Checks
   :header-rows: 1

   * - Check
     - Rule
   * - Walk
     - Every set is probed in every command
   * - Line actions
     - A line operation touches only a selected line, with the command's
       action bits
   * - Result
     - After done no selected line is left in the cache. For decompress, every
       block of the range is visited once or more, none outside it, and every
       compressed block of the range is RAW
   * - Completion
     - Done only when every write the engine caused has its response, and
       the error flag only when one of them failed
   * - Fast clear
     - The hold rises the cycle after the command, invalidations and codes
       happen under it, codes only when the surface is idle and no line of it
       is cached, the CLEAR_LINE addresses equal the reference list, and every
       held request is released after its code line is cleared. Requests
       parked before the command (zero to three, a model of the park lists)
       replay only under the hold of every new request, and no operation is
       sent while one of them waits.
   * - Metadata
     - One operation of the right kind for commands 1, 3, 4 and 6, none for
       2 and 5, and done only after its done pulse. A metadata flush that
       ends with ``s_meta_err`` (some random commands, then flush all, flush
       range and decompress once each) sets the error flag
   * - Reset
     - Ready and quiet in the first cycle after a reset

The bound checker ``thb_l2_maint_chk`` asserts stable payloads of the three
handshakes, a one-cycle done, the error flag only with done, nothing driven
while idle or after reset, a steady hold, codes only under the hold, and the
bounds of the work, retry and in-flight counts.

The slice testbench runs flush range, invalidate range, flush all,
invalidate all, three fast clears and a scrubber pass against the real tag
pipeline, data array and metadata cache, with expected values from its own
memory image and reference codec (L2 Slice Datasheet, Section 14). The fast
clears cover a read and a small store to a block during its clear, an
eviction whose metadata line is still being fetched when the clear starts,
and a small store that parks behind sixteen pending lines before the clear
and would replay long after the walk has passed its set. The run
``fast_clear`` runs these three cases alone. The run ``decompress`` checks
decompress in place against the reference codec on a 16 KB window of blocks
stored encoded and never cached, blocks flushed by the slice, and dirty
blocks, and checks that the blocks beside the window keep their codes. The
engine's checker is bound in the slice and
top-level builds, next to ``thb_l2_slice_maint_chk``, which asserts that a
grant always finds room in the operation queue, that every result has an
operation, that a held data array command keeps its owner, and that neither
the scrubber nor the data engine splits the other's pair, and
``thb_l2_maint_hold_chk``, which asserts that new requests are held only
during a fast clear and that every request of the held surface is held.
