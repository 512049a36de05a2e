=========================
L2 Data Array Datasheet
=========================

.. sectnum::

Structure
=========

``thb_l2_data`` holds the 1 MB data array of one L2 slice. It is built from
four banks of 4096 rows, and a row holds one 64-byte half of a line as eight
64-bit words. Every word carries its own 8-bit SECDED code
(``thb_secded_enc`` and ``thb_secded_dec``), so a bank is made of eight word
RAMs of 72 bits by 4096 (``thb_ram_sp``). The ASAP7 macros have no write
mask, and with one RAM per word a write of whole words needs no read.

Commands enter one of four bank queues. A scheduler issues each cycle at
most one operation per bank and at most one read into the shared read
pipeline, which checks and corrects the row and returns it on the read port
after a fixed number of cycles. Partial-word writes and single-bit
corrections are written back from the last pipeline stage.

The submodules are listed below.

.. list-table:: Submodules
   :header-rows: 1

   * - Module
     - Function
   * - ``thb_l2_data_sched``
     - Per-bank pick, pair handling, round-robin read slot
   * - ``thb_l2_data_bank``
     - Access register and the eight word RAMs of one bank
   * - ``thb_l2_data_dec``
     - Check and correction of one row
   * - ``thb_l2_data_enc``
     - Check bits of one row
   * - ``thb_l2_data_merge``
     - Byte merge, re-encoding and word enables of a write back

Bank mapping
------------

A line's halves sit in different banks, and the two lines of a managed way
pair (ways 2k and 2k+1) cover all four banks. The mapping is given below.

.. list-table:: Bank and row of a command
   :header-rows: 1

   * - Field
     - Value
   * - Bank
     - ``{way[0], half}``
   * - Row
     - ``{set[8:0], way[3:1]}``
   * - Word ``w`` of the beat
     - Word RAM ``w``, data bits ``64w+63`` to ``64w``, byte enables ``8w+7`` to ``8w``
   * - Coded word in a word RAM
     - Bits 63 to 0 data, bits 71 to 64 check

Ports
=====

The ports are listed below. ``DEST_W`` is a parameter (default 16).
``QUEUE_DEPTH`` (default 4) sets the depth of each bank queue and
``SIDE_DEPTH`` (default 2) the depth of each side queue.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Synchronous active-low reset
   * - ``s_cmd_valid``, ``s_cmd_ready``
     - in, out
     - 1, 1
     - Command handshake
   * - ``s_cmd_write``
     - in
     - 1
     - 1 for a write, 0 for a read
   * - ``s_cmd_set``
     - in
     - 9
     - Set
   * - ``s_cmd_way``
     - in
     - 4
     - Way
   * - ``s_cmd_half``
     - in
     - 1
     - 64-byte half of the line (address bit 6)
   * - ``s_cmd_mask``
     - in
     - 64
     - Byte enables of a write, ignored by a read
   * - ``s_cmd_data``
     - in
     - 512
     - Write data
   * - ``s_cmd_pair``
     - in
     - 1
     - On a read, the next command is the other half of the same line
   * - ``s_cmd_dest``
     - in
     - ``DEST_W``
     - Returned with the read data
   * - ``s_cmd_block``
     - in
     - 1
     - On a write, write the four halves of the way pair of ``s_cmd_way``
       from the side queues
   * - ``s_cmd_poison``
     - in
     - 8
     - On a write, words to write poisoned, bit ``w`` for word ``w``;
       ignored by a read and a block write
   * - ``s_side_write``
     - in
     - 1
     - Write of one half of a block into a side queue, only while
       ``side_room`` is high
   * - ``s_side_bank``
     - in
     - 2
     - Bank of the half, ``{way[0], half}``
   * - ``s_side_data``
     - in
     - 512
     - Data of the half
   * - ``side_room``
     - out
     - 1
     - The side queue of ``s_side_bank`` has room
   * - ``m_rd_valid``
     - out
     - 1
     - Read beat, no back-pressure
   * - ``m_rd_data``
     - out
     - 512
     - Corrected data
   * - ``m_rd_dest``
     - out
     - ``DEST_W``
     - From the command
   * - ``m_rd_half``
     - out
     - 1
     - From the command
   * - ``m_rd_word_single``
     - out
     - 8
     - Corrected words, bit ``w`` for word ``w``
   * - ``m_rd_word_double``
     - out
     - 8
     - Uncorrectable words, bit ``w`` for word ``w``
   * - ``m_mrg_valid``
     - out
     - 1
     - Merge report, no back-pressure (Section Merge report)
   * - ``m_mrg_mask``
     - out
     - 64
     - Byte enables of the reported merge
   * - ``busy``
     - out
     - 1
     - A command, read or write back is in flight

``s_cmd_ready`` depends on the bank of the offered command, because it is
the ready of that bank's queue. For a block write it is the ready of all
four queues. It is low while ``rst_n`` is low, and so are ``side_room``,
``m_rd_valid`` and ``m_mrg_valid``. The issuer must reserve room for every read beat before it
sends the read.

Operation
=========

Order
-----

Commands to one bank are issued in the order in which they were accepted.
Commands to different banks are issued out of order, so a command that waits
for a busy bank never holds up a later command to another bank. Because a
row and half always map to one bank, a read after a write to the same row
and half returns the written data. Read beats of different banks can leave
in a different order from their commands, and ``m_rd_dest`` identifies them.

Each bank takes one operation a cycle. The sources of an operation are
listed below, highest priority first.

.. list-table:: Bank operation sources
   :header-rows: 1

   * - Source
     - Operation
   * - Data-out stage of the read pipeline
     - Write of a merge, or of corrected words
   * - Second half of a pair
     - Read, forced in the cycle after its first half
   * - Head of the bank queue
     - Read, whole-word write, or the read of a merge

Only one read enters the read pipeline each cycle, because the read port
carries one beat a cycle. Bank queue heads that want the read slot are
served round-robin. Whole-word writes do not use the read slot, so writes to
several banks and one read can all issue in one cycle.

Line pairs
----------

A read with ``s_cmd_pair`` high and the command after it form a pair. The
second command must be a read of the other half of the same line (the
partner bank, bank number with bit 0 inverted), and no other command may be
offered between the two. The first half issues only when the second half is
at the head of its queue or is being accepted in the same cycle. The second
half then issues in the next cycle, so its beat leaves exactly one cycle
after the first. ``s_cmd_pair`` is ignored on a write.

A pair waits for one cycle when the operation issued two cycles earlier used
the partner bank, because a write back from that operation would need the
partner bank in the same cycle as the second half. A stream in which every
line is read half 0 first never meets this case.

Read pipeline and latency
-------------------------

The read pipeline stages are listed below. Cycle 0 is the cycle in which the
command is accepted.

.. list-table:: Read pipeline, unloaded
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - 0
     - Accept
     - Command written into its bank queue, check bits of the write data computed
   * - 1
     - Pick
     - Scheduler picks the queue head, bank access register loaded
   * - 2
     - Access
     - Word RAMs read
   * - 3
     - Check
     - Bank selected, eight words checked and corrected
   * - 4
     - Data out
     - ``m_rd_valid`` high with the corrected beat and flags

A read leaves exactly three cycles after it is picked. Unloaded, that is four
cycles after acceptance, and a read that waits in its queue adds one cycle
per cycle of waiting. The second beat of a pair leaves four cycles after the
second command is accepted.

Writes
------

A write whose byte enables cover each word either fully or not at all is a
whole-word write. It is written in one bank cycle to the word RAMs it covers,
with check bits computed at acceptance.

A block write fills a whole managed block, the two lines of a way pair, with
one command. Its four halves are written beforehand into the side queues,
one per bank, one half a cycle, with their check bits computed as they are
written. The block write then enters all four bank queues in one cycle with
the row ``{set, way[3:1]}`` and every byte enabled, taking the head of each
side queue. The side queues are therefore read in the order in which block
writes arrive, and every block write must find all four of its halves
there. ``s_cmd_way[0]``, ``s_cmd_half``, ``s_cmd_mask`` and ``s_cmd_data``
are ignored, and ``s_cmd_block`` is ignored on a read. A block write is
never one half of a pair.

A write that covers part of any word is a merge. It reads the row through the
read pipeline, without a read beat, and stays at the head of its bank queue
until the data-out stage merges its bytes into the corrected row, re-encodes
it and writes every word that it covers. No other command enters that bank
from the merge's read until its write, so the bank is held for four cycles.
Other banks carry on meanwhile.

Errors
======

Single-bit errors
-----------------

A word with a single-bit error is corrected in the returned beat, and its
bit of ``m_rd_word_single`` is high. In the data-out cycle the corrected
words are written back to the row, which takes that bank's slot for one cycle. A
whole-word write to the same row that was issued after the read cancels the
write back of the words it covers, so a write back never overwrites newer
data. A merge into the same row cancels the whole write back, because its own
read finds the same errors and its write corrects them. A merge always writes
back the corrected words of its row.

Double-bit errors
-----------------

A word with an uncorrectable error sets its bit of ``m_rd_word_double``, and
its data is not usable. The word is not written back. A
merge into such a word writes the merged data with two check bits inverted
(syndrome ``0x03``), so the word keeps reading as uncorrectable. A whole-word
write replaces the word and clears the error. A word of a write that
``s_cmd_poison`` names, and that the write covers at least in part, is
written with the same two check bits inverted, by a whole-word write as by a
merge.

Merge report
------------

A merge has no read beat, so its check results leave on a report of their
own. In the data-out cycle of a merge ``m_mrg_valid`` is high for one cycle,
and ``m_rd_dest``, ``m_rd_half``, ``m_rd_word_single`` and
``m_rd_word_double`` carry the merge's dest and half and the check results of
its whole row, with the merge's byte enables on ``m_mrg_mask``. A report and a
read beat both leave the data-out stage, so they never fall in one cycle, and
the report has no back-pressure. Every word flagged in ``m_rd_word_single`` has
been corrected and written back by the merge. A word flagged in
``m_rd_word_double`` stays uncorrectable unless ``m_mrg_mask`` covers it whole.
The array does not know which words hold data, so the issuer decides which
flags to log.

Reset
=====

The queues, the side queues, the pipeline valids, the pair state and the
bank access registers are reset. The arrays are not reset and come up random. A command
offered during reset is taken in the first cycle after ``rst_n`` rises. A
reset discards queued commands and reads in flight. A write accepted shortly
before reset may or may not have reached the array.

Scrubber
========

``thb_l2_scrub`` walks every line of the slice, one line per step, while
``cfg_enable`` is high. Between the end of one line and the query of the
next it waits ``cfg_interval`` cycles. A step asks the tag pipeline which
sectors of the line are valid. A line with no valid sector is skipped.
Otherwise both halves are read as a pair through the data array command
port, so the data array corrects and writes back single-bit errors as it
does for any read. The scrubber then reports the line to the tag pipeline if
either beat had a corrected word or an uncorrectable word in a valid sector.
The slice probes the set again, logs the line with its address, and drops a
clean line that holds an uncorrectable word, so it is refetched (Maintenance
Engine Datasheet, Section 4.3). In a dirty line it sets the tag's poison
bits of the dirty sectors that hold such a word, so a read of the sector
fails and its eviction sends every granule of it with ``WPOISON``.

The array checks every word of a half, but a sector that the tag holds
invalid may never have been written and can fail its check with whatever
the RAM held. The scrubber therefore counts corrected and uncorrectable
words only in the sectors of the answer (``s_answer_sectors``), which it
holds for the whole line. The data array still writes back a corrected word
of such a sector, which changes no data that any reader uses.

Lines are walked in the order of ``{set, way}``, from 0 to 8191, and the walk
wraps. A reset starts it again at line 0 with the interval counter cleared.
Clearing ``cfg_enable`` stops the walk after the current line.

The scrubber ports are listed below.

.. list-table:: Scrubber ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``cfg_enable``
     - in
     - 1
     - Walk enable
   * - ``cfg_interval``
     - in
     - 24
     - Idle cycles between lines
   * - ``m_query_valid``, ``m_query_ready``
     - out, in
     - 1, 1
     - Line query to the tag pipeline
   * - ``m_query_set``, ``m_query_way``
     - out
     - 9, 4
     - Line queried
   * - ``s_answer_valid``
     - in
     - 1
     - Answer, exactly one per query, any number of cycles after it
   * - ``s_answer_sectors``
     - in
     - 4
     - Valid sectors of the line, zero when the line is not valid
   * - ``m_cmd_valid``, ``m_cmd_ready``
     - out, in
     - 1, 1
     - Read command towards the data array
   * - ``m_cmd_set``, ``m_cmd_way``, ``m_cmd_half``, ``m_cmd_pair``
     - out
     - 9, 4, 1, 1
     - Half 0 with ``m_cmd_pair`` high, then half 1
   * - ``s_rd_valid``
     - in
     - 1
     - Read beat of a scrubber read
   * - ``s_rd_half``, ``s_rd_word_single``, ``s_rd_word_double``
     - in
     - 1, 8, 8
     - From the data array read port
   * - ``m_result_valid``, ``m_result_ready``
     - out, in
     - 1, 1
     - Result towards the tag pipeline
   * - ``m_result_set``, ``m_result_way``
     - out
     - 9, 4
     - Line scrubbed
   * - ``m_result_single``
     - out
     - 1
     - A word of a valid sector was corrected and written back
   * - ``m_result_double``
     - out
     - 4
     - Valid sectors holding an uncorrectable word
   * - ``busy``
     - out
     - 1
     - A line is being scrubbed

The slice passes the scrubber's reads to the data array at the lowest
priority, with no other command between the two halves of a pair, and routes
a beat back to the scrubber by its ``m_rd_dest``. The
line may be replaced between the answer and the read. The result then
describes the new contents of the same way, and the second probe finds
another tag or a pending way, so the result is neither logged nor acted on.

Testbench access
================

A testbench reaches word RAM ``w`` of bank ``b`` through the path below,
where ``dut`` is the instance of ``thb_l2_data``. Element ``row`` is the
72-bit coded word, laid out as in the bank mapping table.

``dut.gen_bank[b].u_bank.gen_word[w].u_ram.mem_reg[row]``

Verification
============

The unit test is in ``dv/unit/l2_data`` with the bound checker
``thb_l2_data_chk``. It keeps a reference memory of every word (data, known,
expected uncorrectable) updated in acceptance order, and compares every read
beat against it. The test runs, in order: random reads and writes with random
masks and line pairs over a small pool of rows, starting from random array
contents; bursts aimed at one bank; directed latency checks; read streams
for bandwidth; single-bit and double-bit flips through ``mem_reg``, including
flips raced by writes to the same row; and resets in mid-traffic followed by
more traffic.

The random traffic over all banks includes block writes (one command in
16), whose halves are written to the side queues from a random first bank
before the command. A block cut off by a reset is dropped.

The error rounds also check the merge report of a merge over a single-bit
word and of a merge into a double-bit word (one report, its half, mask and
flagged word). A poisoned whole-word write and a poisoned merge must read
back as uncorrectable until a clean whole-word write replaces the words.

The checker asserts one access per bank per cycle, one read issue per cycle,
no command in a bank during a merge, adjacent issue of pair halves, the
fixed read latency, per-bank order against a reference queue, a stable held
command, that every read beat is returned exactly once, that every merge is
reported exactly once and never beside a read beat, and that a block write
finds its four halves and a side write finds room.

The test is built and run from the repository root as follows.

.. code-block:: sh

   verilator --binary --timing --assert -Wno-fatal --x-assign unique \
     --x-initial unique +incdir+rtl -f dv/unit/l2_data/test.f \
     --top-module tb_l2_data -Mdir build/l2_data/obj
   build/l2_data/obj/Vtb_l2_data +verilator+rand+reset+2 +verilator+seed+1

The scrubber test is in ``dv/unit/l2_scrub`` with the bound checker
``thb_l2_scrub_chk``. It connects the scrubber to a ``thb_l2_data`` and to a
tag model that holds random sector valid bits for every line, with random
ready and answer delays. It preloads the valid lines, injects single-bit and
double-bit flips in valid and in invalid sectors, then checks a
whole walk: the query order, the interval, no read of an invalid line, one
read pair per valid line, and one correct result per line with an error. A
second walk checks that every single-bit error was written back, and a reset
in mid-walk checks that the walk starts again at line 0. It is built and run
like the data array test, with ``dv/unit/l2_scrub/test.f`` and top module
``tb_l2_scrub``. A walk of 8192 lines with an interval of 3 took about 93,000
cycles on seeds 1, 2 and 3.

Measured figures
----------------

The figures below were printed by the unit test on seeds 1, 2 and 3 (the
``seeds`` file). Bandwidth is counted from the first to the last beat of a
stream of 2000 read beats of known rows, offered back to back.

.. list-table:: Measured figures
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - Unloaded read latency, acceptance to beat
     - 4 cycles
     - 4 cycles on every seed
   * - Read bandwidth, line pairs over random ways
     - 64 bytes a cycle
     - 64.00 bytes a cycle on every seed
   * - Read bandwidth, single beats rotating over the banks
     - 64 bytes a cycle
     - 64.00 bytes a cycle on every seed
   * - Read bandwidth, random halves, pairs and singles
     - none
     - 61.72 to 62.29 bytes a cycle

The highest read latency seen over a whole run, with queueing, was 20
cycles. Each seed runs in about 1.5 seconds after a build of about two
minutes.

Not run
-------

The data array and the scrubber have not been synthesized or timed. The
longest paths expected are the check stage (RAM output, bank select, SECDED
correction) and the data-out stage (queue head select, byte merge, encoder,
bank access register). Formal proofs and coverage have not been run on
either module.
