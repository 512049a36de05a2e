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
line, as the memory interface's read ready depends on its class.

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

The slice answers every atomic with an error today. The connections below
are for atomics performed at the L2. Atomics that go to memory are covered at
the end of this section.

.. list-table:: Slice connections of ``thb_l2_atomic``
   :header-rows: 1

   * - Unit port
     - Slice side
   * - ``s_access_*``
     - ``thb_l2_dq`` before every command it sends to the data array, with the
       line of the command. The engine stalls while ready is low, so later
       commands stay behind it.
   * - ``s_access_op``, ``size``, ``offset``, ``operand``, ``compare``
     - Crossbar request fields and the request's landed write data (word
       ``A[5:3]`` of the half), read from the wait-data RAM one cycle ahead
       as for a write
   * - ``s_access_error``
     - Poison bit of the word's sector from the tag entry, or a quarantined
       line
   * - ``s_access_through``
     - The line is system-coherent (agent-scope atomic on a system-coherent
       page)
   * - ``s_access_tag``
     - The wait entry of the request, for the response beat
   * - ``s_access_place``
     - ``{set, way, half}`` of the word
   * - ``m_access_entry``
     - Carried in the array read's destination tag with a new atomic
       destination code
   * - ``s_old_*``
     - ``thb_l2_data`` read beats with the atomic destination, word
       ``A[5:3]`` of ``m_rd_data`` and bit ``A[5:3]`` of ``m_rd_word_double``
   * - ``m_result_*``
     - ``thb_l2_out`` response beats. The port has no back-pressure, so the
       out unit needs a one-beat holding register for a result that meets an
       array read beat. The beat credit was reserved at admission.
   * - ``m_write_*``
     - The data array command port, ahead of the engine's commands. A
       write-through result also writes the WBB entry of the line, which the
       decide stage allocates as for a system-coherent write hit.

The decide stage treats an atomic as a read-modify-write of one word. A hit
with the word's sector valid queues a macro with the atomic's array read. A
miss or an invalid sector allocates a tracker and fetches the line as for a
partial write, and the atomic follows as a ``LINE`` operation after the fill.
An atomic that joins a pending line is appended to its wait list like a
write.

An atomic on an uncached page, or at system scope on a system-coherent page,
goes to the memory interface instead. The slice first writes back or drops
its copy of the line, waits for the write response of the youngest WBB entry
of the line (the line match of the decide stage), and then offers the atomic
on ``s_amo_*`` of the memory interface. The result returns on ``m_amo_*``
with the request's wait entry as tag and the old value at its lanes, and goes to the
response port like ``m_result_*``. ``s_amo_store`` is zero, because every
atomic of the interface returns the old value. The slice instantiates
``thb_mif``, which ties the atomic port off, and changes the instance to
``thb_mif_core`` (same ports plus ``s_amo_*`` and ``m_amo_*``) when it
connects atomics.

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
latency, the write queue's room and a stable held write.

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
