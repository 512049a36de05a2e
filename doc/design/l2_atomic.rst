==========================
L2 Atomic Unit Datasheet
==========================

.. sectnum::

Structure
=========

``thb_l2_atomic`` performs the integer atomics of one L2 slice on the cached
line. It sits in the data path between the data array read port and the
array write port, so an atomic is a read of one 64-bit word, a computation
and a write of the same word. The unit also holds the line hazard table that
keeps every other access of the slice away from a line while an atomic on it
is between its read and its write.

The unit contains the parts below.

.. list-table:: Parts of the atomic unit
   :header-rows: 1

   * - Part
     - Function
   * - Hazard table
     - 16 entries, one per atomic between its array read and its array write,
       with the line address and the request fields
   * - Input stage
     - Registers the old word from the array and aligns a 32-bit operation in
       the upper half of its word to bit 0
   * - ``thb_l2_atomic_alu``
     - Two stages: the low 32 bits (add with carry out, borrow, compare
       equality), then the high 32 bits and the result select
   * - Result port
     - Old value at the byte lanes of the request, other bytes zero
   * - Write queue
     - Entries waiting for the array write port, in ALU order

A 64-bit add or compare is split at bit 32 with a register between the
halves, because one 32-bit add takes about half of the 2.083 ns cycle at the
ASAP7 slow corner. The ALU accepts one atomic a cycle.

Ports
=====

The ports are listed below. ``TAG_W`` (default 16) is the width of the
response routing tag and ``PLACE_W`` (default 14) the width of the array
location, both returned unchanged. ``ENTRIES`` (16) and ``ENTRY_W`` (4) size
the table.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``s_access_valid``, ``s_access_ready``
     - in, out
     - 1, 1
     - Every data-array access of the slice, checked against the table
   * - ``s_access_line``
     - in
     - 33
     - Line address ``A[39:7]``
   * - ``s_access_atomic``
     - in
     - 1
     - The access is the array read of an atomic, which takes an entry
   * - ``s_access_op``, ``s_access_size``
     - in
     - 4, 1
     - Atomic opcode and size (0 for 32 bits, 1 for 64 bits)
   * - ``s_access_offset``
     - in
     - 6
     - ``A[5:0]``, aligned to the size
   * - ``s_access_operand``
     - in
     - 64
     - The 64-bit word of the request data at ``A[5:3]``, operand at its lanes
   * - ``s_access_compare``
     - in
     - 64
     - Compare value of a CAS, low 32 bits for a 32-bit one
   * - ``s_access_error``
     - in
     - 1
     - Complete with an error and write nothing (poisoned sector, quarantine)
   * - ``s_access_through``
     - in
     - 1
     - The result is also written through to memory
   * - ``s_access_tag``, ``s_access_place``
     - in
     - ``TAG_W``, ``PLACE_W``
     - Returned with the result and with the write
   * - ``m_access_entry``
     - out
     - 4
     - Entry taken by an atomic accepted in this cycle
   * - ``s_old_valid``, ``s_old_entry``
     - in
     - 1, 4
     - Old word of an entry from the array (no ready)
   * - ``s_old_word``, ``s_old_double``
     - in
     - 64, 1
     - Corrected word, and that the word is uncorrectable
   * - ``m_result_valid``, ``m_result_tag``
     - out
     - 1, ``TAG_W``
     - Result beat (no ready)
   * - ``m_result_data``, ``m_result_err``
     - out
     - 512, 1
     - Old value at the request lanes, and the error flag
   * - ``m_write_valid``, ``m_write_ready``
     - out, in
     - 1, 1
     - Array write of the new word
   * - ``m_write_place``, ``m_write_line``
     - out
     - ``PLACE_W``, 33
     - Location and line of the write
   * - ``m_write_data``, ``m_write_mask``
     - out
     - 512, 64
     - New word copied to all eight words, byte mask of the request lanes
   * - ``m_write_through``
     - out
     - 1
     - From ``s_access_through``
   * - ``busy``
     - out
     - 1
     - An entry is in use

``s_access_ready`` is low while the line of the offered access has an entry,
and for an atomic also while the table is full. It depends on the offered
line, as the memory interface's read ready depends on its class. The free
entry on ``m_access_entry`` is chosen one cycle ahead and kept until an
atomic takes it, so it does not change while an atomic waits at the port.

Operation
=========

An atomic takes a table entry in the cycle its array read is accepted. The
read returns the corrected word with the entry index, and the old word moves
through the input stage and the two ALU stages. The result beat leaves three
cycles after the old word, and the new word is offered to the array one cycle
later. The entry is freed when the array accepts the write, or with the result
when nothing is written.

The cycle counts are given below for an unloaded array, whose read returns
four cycles after acceptance.

.. list-table:: Latency
   :header-rows: 1

   * - Event
     - Cycle
   * - Array read and table entry
     - 0
   * - Old word at ``s_old_*``
     - 4
   * - Result beat
     - 7
   * - Array write offered
     - 8
   * - Next access to the line accepted
     - 9

A CAS whose compare fails, a reserved opcode and a failed atomic write
nothing. A 32-bit result is written as two copies of the 32-bit value with a
four-byte mask.

Ordering
========

Every access to the data array passes ``s_access_*`` in the order the slice
performs it: loads, stores, atomics, fill writes and line replays. An access
to a line that holds an entry waits, so accesses to one line take effect in
arrival order and a second atomic to a word reads the first one's result from
the array. The entry is kept until the array has accepted the write, because
the array keeps the order of commands to one bank, and a later read of the
line is then queued behind the write. Two atomics to different lines follow
each other at one a cycle.

Errors
======

An atomic completes with ``m_result_err`` and writes nothing when its word
is uncorrectable (``s_old_double``), when the slice marks it with
``s_access_error``, or when its opcode is 10 to 15. The result data of a
failed atomic is zero.

Connection to the Slice
=======================

Atomic paths
------------

The slice sends an atomic down one of two paths, chosen by the decide stage
from the page type and the scope.

.. list-table:: Atomic paths in the slice
   :header-rows: 1

   * - Request
     - Path
   * - Agent-coherent page, any scope
     - Performed on the cached line by ``thb_l2_atomic``
   * - System-coherent page, any scope, and uncached page
     - Sent to memory as an AXI5 atomic on ``s_amo_*`` of ``thb_mif_core``
   * - System-coherent or uncached atomic on a managed block
     - Error response, nothing changes

An atomic at workgroup or agent scope on a system-coherent page takes the
memory path as well, as the interface datasheet requires, because memory
holds the host's writes to the page.

The slice side of both paths is ``thb_l2_slice_amo``. It holds the atomic
fields of every wait entry (opcode, size, compare value and ``A[7:0]``, 141
bits in flops), written at admission, and the operand word ``A[5:3]`` of the
landed beat, written when the beat lands. The byte mask of the beat is not
used.

Atomics in the L2
-----------------

The decide stage treats the atomic as a one-word write of the sector at
``A[6:5]``. A hit on a valid sector queues a macro with the atomic's array
read (``THB_MAC_AMO``) and sets the sector dirty, unless the sector is
poisoned. A miss or an invalid sector allocates a tracker and fetches the
line as for a partial write, and the atomic follows as ``FILL`` or ``LINE``
after the fill. An atomic that joins a pending line is appended to its wait
list like a write. The data engine marks the read's destination with
``THB_DEST_ATOMIC``.

Every data-array command of the engine passes ``s_access_*`` on its way to
the array. The command first enters a two-entry stage (``thb_fifo``), which
also takes the atomic fields of its wait entry. The engine's ready is the
stage's registered ready, and the hazard check runs on the head of the stage
in the next cycle, so the 64-to-1 field read and the 16 line compares fall
in different cycles. The stage adds one cycle to every data-array command.
The connections are listed below.

.. list-table:: Slice connections of ``thb_l2_atomic``
   :header-rows: 1

   * - Unit port
     - Slice side
   * - ``s_access_valid``, ``s_access_ready``
     - Head of the command stage, offered while the array is ready. The head
       waits while ready is low, so later commands stay behind it.
   * - ``s_access_line``
     - ``{set, way}`` of the command, zero extended
   * - ``s_access_atomic``
     - Array read with ``THB_DEST_ATOMIC``
   * - ``s_access_op``, ``size``, ``offset``, ``operand``, ``compare``
     - Atomic fields of the wait entry in the destination, read when the
       command enters the stage
   * - ``s_access_error``
     - Error flag of the macro: poison bit of the word's sector from the tag
       entry or the tracker, or a failed fill
   * - ``s_access_through``
     - Zero
   * - ``s_access_tag``
     - ``{A[7:3], wait entry}`` (``TAG_W`` 12)
   * - ``s_access_place``
     - ``{set, way, half}``
   * - ``m_access_entry``, ``s_old_*``
     - Array read destination ``{THB_DEST_ATOMIC, A[5:3], entry}``, and the
       returned word ``A[5:3]`` of the half with its uncorrectable bit
   * - ``m_result_*``
     - Result queue of 16 entries, then the response port ahead of the fill
       beats of non-allocating reads
   * - ``m_write_*``
     - Data array command port, ahead of the stage except between the two
       halves of an eviction pair and while a command of the stage that was
       offered in the previous cycle is still waiting for the array

A line stays in one place of the array while it is cached, so the place
stands for the line in the hazard table. An access to a line with an atomic
in flight therefore waits for the atomic's write, and so does any access to
the same way after the line was replaced. The result port has no
back-pressure. An atomic enters the unit only while it holds one of 16
credits, returned when its result leaves the queue, so the queue cannot
overflow.

Atomics in memory
-----------------

An atomic on a system-coherent or uncached page is decided as a
non-allocating read. It allocates a tracker and a table entry, or joins the
list of the line's non-allocating tracker. The rows below are added for it.

.. list-table:: Decide rules for an atomic sent to memory
   :header-rows: 1

   * - Case
     - Action
   * - ``NEW`` or ``PARK``, line pending on a cached tracker
     - Park on that tracker
   * - Line present and not pending
     - Invalidate the entry. Dirty sectors are evicted to a new WBB entry,
       and the tracker waits for that entry's write response.
   * - Other
     - As a non-allocating read, waiting for the youngest WBB entry of the
       line

Every read and atomic replayed from the list of a non-allocating tracker
reuses that tracker, so no line is installed from the list ahead of an atomic
behind it. An atomic replayed from the list takes the rows below instead of
the first two rows above.

.. list-table:: Decide rules for an atomic replayed from a list
   :header-rows: 1

   * - Case
     - Action
   * - Set parked
     - Park on the set's holder, as a write of the list does
   * - Line pending on an agent-coherent cached tracker
     - Park on that tracker
   * - Line pending on a system-coherent cached tracker
     - Go to memory and mark that tracker, whose fill then serves its own
       wait list and installs nothing
   * - Line present and dirty, fewer spare WBB entries than ``wbb_spare``
       needs
     - Replay the operation unchanged, as for a respin
   * - Line present otherwise
     - Invalidate the entry and evict its dirty sectors, as above

A read of the list also parks on the holder while its set is parked, so once
an atomic parks, every later read, write and atomic of the list parks behind
it in order. The parked atomic replays after the fill has installed the line
with the writes merged into it, drops the line, writes its dirty sectors back
and takes a new non-allocating tracker, which the parked accesses behind it
then join. A system-coherent fill has no dirty sectors, so the atomic does
not wait for it. A replay holds no admission reservation, so a drop that
takes a WBB entry needs ``wbb_spare``.

A marked tracker is turned into one of the older generation: the decide
stage writes the line's entry with the other generation bit and the tracker
takes the same bit. Every later access to the line then parks on the tracker
until its fill is done, as after a system acquire, instead of joining the
fill, which holds the value from before the atomic. A generation flip waits
for the marked tracker as for any older one. The marks are also kept by
``thb_l2_slice_amo`` per tracker (128 flops), set by the decide stage with
``cmd_stale`` and cleared when the tracker is allocated again.

``thb_l2_slice_amo`` marks the tracker as an atomic at allocation. When the
tracker offers its memory read, the request goes to ``s_amo_*`` instead,
with the address ``{line, A[7:0]}``, the opcode, the size, the operand at bit
0, the compare value, the tracker as tag and ``s_amo_store`` zero. The result
on ``m_amo_*`` returns to the tracker as its only fill beat (sector valid 11,
chunk ``A[7:6]``), or as a failed fill when ``m_amo_err`` is set. An atomic
with a reserved opcode (10 to 15) is not sent. It fails in the same place,
in the order of the trackers' reads. The tracker
sends it to the response port and then replays its wait list, so a younger
access to the line is performed after the atomic.

An atomic that parks or joins a list at its first decide is counted as a
deferred write in the barrier epoch of that decide until it takes a tracker
or fails, as a write to memory is counted until it takes its WBB entry. An
atomic that holds a tracker is counted, until it reaches ``s_amo_ready``, in
the epoch of its deferral or, if it was not deferred, in the epoch of its
decide. The epoch changes when a barrier reaches the head of the slice's
barrier queue, and the barrier is handed to the memory interface once both
counts of the earlier epoch are zero. The memory interface then waits for
every atomic it holds at that moment. Atomics decided after the barrier
started are counted in the new epoch and never delay it. The trackers offer
their memory reads lowest index first, so while the earlier epoch still has
atomics at their trackers, the trackers of current-epoch atomics are masked
out of that choice (``rd_block``). Without the mask, a steady stream of new
atomics on low trackers kept four earlier ones waiting for 3,800 cycles in
the ``barrier_stream`` case.

An atomic whose result carries ``m_amo_lost`` (it timed out and may still
be performed) puts its line into the quarantine table as its result is
taken, as a write that failed after its retries does. The table takes the
line through a one-entry register, and the result waits while the register
is full. The timeout event is logged by the memory interface. An atomic
replayed from a list onto a quarantined line fails as a new one does.

Verification
============

The unit testbench (``dv/unit/l2_atomic``) plays the slice around the unit.
It holds a word image of 64 lines as the data array, returns every read in
order 4 to 9 cycles after it was accepted with a random uncorrectable flag,
and takes writes with random back-pressure. A reference model written from the
atomic opcode table of the interface datasheet keeps a second image updated
in acceptance order and gives every expected result. Every load compares the
whole line of the array with the reference, so an access that passed an
atomic is seen. The cases are listed below, and each runs on seeds 1 to 3.

.. list-table:: Cases
   :header-rows: 1

   * - Case
     - Checks
   * - Opcode table
     - Every code 0 to 15, both sizes, both halves of a word for 32 bits, old
       and operand from twelve signed and unsigned edges, CAS hits and misses,
       garbage in unused operand and compare bits
   * - Counters
     - 64 ADDs to one word at a time, a 64-bit counter and a wrapping 32-bit
       counter checked against their final values
   * - Stream
     - 512 atomics to different lines with a fixed read latency and no write
       back-pressure
   * - Random
     - 4,000 loads, stores and atomics over four lines, errors on 8% of the
       atomics, a reset at a random point, then more traffic

The bound checker ``thb_l2_atomic_chk`` keeps its own copy of every entry's
line and phase. It checks that no access is accepted to a line with an atomic
in flight, that an entry is never taken twice, that old words, results and
writes come only for entries waiting for them, the three-cycle result
latency, the write queue's room and a stable held write. The slice's
checker ``thb_l2_slice_amo_chk`` checks that a command offered to the data
array stays unchanged until the array takes it. The slice test's case of
atomic writes under back-pressure holds the array's ready low for five
cycles in every 42 while atomics, partial writes and reads load one bank,
and fails unless an atomic write waits behind an offered command. Two
further cases replay an atomic from a non-allocating list: one while a
cached tracker's fill of the line is held past the atomic's decide, checking
that the fill installs nothing and a later hit returns the atomic's result,
and one onto a dirty line while admission has used up the spare WBB
entries, checking that the replay waits and the line reaches memory.

The ``hazards`` run of the slice test holds the cases below.

.. list-table:: Hazard cases of the slice test
   :header-rows: 1

   * - Case
     - Checks
   * - ``stale_load``
     - A system-coherent fill held 900 cycles while an atomic from a
       system read's list goes to memory and responds. The atomic marks the
       pending fill stale exactly once, and loads accepted after the
       response return the atomic's result.
   * - ``agent_replay``
     - An agent-coherent write, an uncached atomic on the written word and a
       cacheable read in an uncached read's list, with the fill the write
       starts held. The atomic returns the write's bytes and the read the
       atomic's result.
   * - ``barrier_stream``
     - 600 uncached atomics to different lines from six clusters, and a
       system barrier 300 cycles in. The barrier is acknowledged before the
       last atomic is issued, and every atomic accepted before it is in
       memory.
   * - ``atomic_timeout``
     - An uncached atomic whose responses are held 1,500 cycles with a
       timeout of four ticks. One timeout event, a quarantine entry for the
       line, and a later load, store and atomic of the line fail without
       reaching memory or logging an L2 data record.
   * - ``line_wait``
     - An atomic waits at the memory interface behind a timed-out atomic of
       its line. Eight atomics to other lines complete within 800 cycles.
   * - ``poison_write``
     - A whole-sector write waits on a fill whose sector returns with
       ``RPOISON``. A later read of the sector returns the write's bytes
       without an error.
   * - ``poison_chunk``
     - A line filled with one ``RPOISON`` sector. Line reads fail only the
       beat of that sector, on the fill and on a hit, and a read of the
       clean sector beside it is served.
   * - ``atomic_poison``
     - An uncached atomic answered OKAY with ``RPOISON`` on its word fails.
       One ``RPOISON`` record (source 12) is logged with the atomic's
       address and the beat's ``rpoison`` as syndrome, and no AXI read
       error record.

The figures below were measured with the unit testbench.

.. list-table:: Measured figures
   :header-rows: 1

   * - Figure
     - Result
     - Target
   * - Atomics to different lines, unloaded array
     - 1.000 a cycle (512 in 512 cycles)
     - one a cycle
   * - Atomics to one word, read latency of four cycles
     - 9.0 cycles each (577 cycles for 64 ADDs)
     - none given

Three mutant rows (34 to 36) were drawn for the unit. Rows 34 and 35 (reset
of the table and of the input stage) are killed. Row 36 sets the unused upper
half of a 32-bit old word to ones, which no output uses. It is marked
equivalent on that reason and on a bounded equivalence check of four cycles
from reset, which is not a full proof.

No synthesis has been run. The longest paths are expected to be the 16-to-1
entry read with the operand alignment and the low 32-bit add, and the high
32-bit add or compare with the ten-way result select.
