=============
Common blocks
=============

1. Overview
===========

The common blocks in ``rtl/common/`` are generic and are used by every unit. All sequential blocks use ``clk`` and the synchronous active-low ``rst_n``. Control state is reset, and storage arrays are not. Every handshake block follows valid/ready rules, so a transfer takes place in a cycle where both are high.

2. FIFOs
========

``thb_fifo`` keeps its entries in flops and ``thb_fifo_ram`` keeps them in a ``thb_ram_1r1w``. Both are first-word fall-through. A word pushed into an empty FIFO is presented on ``m_data`` in the next cycle, and ``m_valid`` is high in every cycle where ``count`` is nonzero. ``s_ready`` is low when the FIFO is full, even when a pop is taking place. One push and one pop can be made every cycle. Any ``DEPTH`` of 1 or more can be used.

The ports of both FIFOs are listed in the following table.

===========  =========  ===========  =========================================
Port         Direction  Width        Description
===========  =========  ===========  =========================================
s_valid      in         1            Write request
s_ready      out        1            Not full
s_data       in         WIDTH        Write data
m_valid      out        1            Not empty
m_ready      in         1            Pop
m_data       out        WIDTH        Oldest entry
count        out        COUNT_W      Entries held, 0 to DEPTH
===========  =========  ===========  =========================================

``COUNT_W`` defaults to ``$clog2(DEPTH+1)``. In ``thb_fifo_ram`` the head is held in two registers fed by the RAM read port. A push into a FIFO whose RAM is empty is written to these registers directly, so the latency through both FIFOs is the same.

3. Arbitration
==============

``thb_rr_arb`` is a round-robin arbiter over ``N`` requesters. The grant is combinational from ``req`` and a priority pointer. The pointer moves past the granted requester only in a cycle where ``advance`` is high, so a caller can keep a grant to the end of a packet by holding ``advance`` low. A requester that keeps ``req`` high is granted within ``N`` grants taken with ``advance``. After reset requester 0 has the highest priority.

The arbiter ports are listed in the following table.

=============  =========  =========  ========================================
Port           Direction  Width      Description
=============  =========  =========  ========================================
req            in         N          Requests
advance        in         1          Move the pointer past the grant
grant          out        N          One-hot grant, zero when no request
grant_index    out        INDEX_W    Index of the granted requester
grant_valid    out        1          Any request
=============  =========  =========  ========================================

``thb_prio_enc`` returns the lowest set bit of ``in`` on ``index``, with ``found`` high when any bit is set.

4. Credit counter
=================

``thb_credit_cnt`` counts the credits held by the sender of a credited channel. It resets to ``MAX``. A ``consume`` decrements it and a ``credit_return`` increments it, and both in one cycle leave it unchanged. ``available`` is high while the count is nonzero. A consume while ``available`` is low, and a return at ``MAX`` without a consume, are protocol errors that the bound checker reports.

5. Error codes
==============

``thb_secded_enc`` and ``thb_secded_dec`` implement a Hsiao single-error-correct, double-error-detect code. Check bit ``j`` has the column ``1 << j``. Data bit ``i`` has the ``i``-th odd-weight column of weight three or more, taken in order of weight and then of value. The minimum ``CHECK_W`` is the smallest ``r`` with ``2**(r-1) >= DATA_W + r``. Elaboration stops with a missing module ``thb_secded_error_check_w_too_small`` when ``CHECK_W`` is smaller.

The minimum check width for common data widths is listed in the following table.

==========  ========
DATA_W      CHECK_W
==========  ========
8           5
9 to 26     6
27 to 57    7
58 to 120   8
121 to 128  9
==========  ========

The decoder outputs are listed in the following table. Both blocks are combinational, and callers register around them.

============  =======  =====================================================
Output        Width    Description
============  =======  =====================================================
data_out      DATA_W   Data, with a single-bit error corrected
check_out     CHECK_W  Check bits, with a single-bit error corrected
syndrome      CHECK_W  Recomputed check bits XOR received check bits
err_single    1        Syndrome matches one column, bit corrected
err_double    1        Nonzero syndrome that matches no column
============  =======  =====================================================

Every double-bit error sets ``err_double``. An error of three or more bits can alias to a single-bit error and is then miscorrected.

``thb_parity`` returns the XOR of ``data``, which is the even-parity bit.

6. RAM wrappers
===============

``thb_ram_sp`` and ``thb_ram_1r1w`` are behavioural models of the RAMs. Each keeps its contents in a register array named ``mem_reg`` so that a testbench can preload the array and flip bits through hierarchy. The array is neither reset nor initialized. Read data appears one cycle after an enabled read and is held until the next one.

The RAM ports are listed in the following table.

=================  ===========  =========  ==================================
Port               Block        Width      Description
=================  ===========  =========  ==================================
en, we             sp           1          Access, write when ``we`` is high
addr               sp           ADDR_W     Address
wdata, rdata       sp           WIDTH      Write and read data
wr_en, wr_addr     1r1w         1, ADDR_W  Write port
wr_data            1r1w         WIDTH      Write data
rd_en, rd_addr     1r1w         1, ADDR_W  Read port
rd_data            1r1w         WIDTH      Read data
=================  ===========  =========  ==================================

A write to ``thb_ram_sp`` leaves ``rdata`` unchanged. A read and a write of the same address in one cycle of ``thb_ram_1r1w`` return the old data.

6.1 Macro mapping
-----------------

The behavioural model is the only simulation view. When ``THB_SYNTH_MACROS`` is defined, which only the synthesis flow does, an array of more than 4,096 bits is built from a grid of ASAP7 fake macros instead, and smaller arrays stay behavioural and become flops. ``thb_ram_sp`` uses the single-port ``fakeram7`` macros. ``thb_ram_1r1w`` uses the ``fakeregfile`` macros, which have one read and one write port, with the write mask tied high. Each grid row is one macro depth, selected by the upper address bits, and each column is one macro width, with unused data bits tied to zero.

The macro is chosen from the array depth as listed in the following table.

==============  ===================  ======================
Wrapper         Depth                Macro
==============  ===================  ======================
thb_ram_sp      up to 128            fakeram7_128x64
thb_ram_sp      129 to 256           fakeram7_256x32
thb_ram_sp      over 256             fakeram7_2048x39
thb_ram_1r1w    up to 32             fakeregfile_32x46
thb_ram_1r1w    33 to 64             fakeregfile_64x64
thb_ram_1r1w    over 64              fakeregfile_128x64
==============  ===================  ======================

The arrays of the block over 4,096 bits map as listed in the following table. The count is the number of wrapper instances in ``thb_top``.

===========================  =========  ==============  ====================  ========  =======
Array                        Wrapper    Words x bits    Macro                 Grid      Count
===========================  =========  ==============  ====================  ========  =======
L2 data bank word            sp         4096 x 72       fakeram7_2048x39      2 x 2     128
L2 tag way                   sp         128 x 52        fakeram7_128x64       1 x 1     256
L2 tag words                 1r1w       512 x 29        fakeregfile_128x64    4 x 1     4
L2 wait data                 1r1w       256 x 656       fakeregfile_128x64    2 x 11    4
Write-back buffer data       1r1w       256 x 656       fakeregfile_128x64    2 x 11    4
L1 data way                  1r1w       64 x 576        fakeregfile_64x64     1 x 9     64
Scope acquire data           1r1w       64 x 513        fakeregfile_64x64     1 x 9     8
Crossbar write-data queue    1r1w       8 x 585         fakeregfile_32x46     1 x 13    32
Crossbar response queue      1r1w       8 x 524         fakeregfile_32x46     1 x 12    32
===========================  =========  ==============  ====================  ========  =======

The L1 tag ways (32 x 29) and the MSHR slots (64 x 18) are below the limit and are built from flops.

The fake macros have no defined output between reads. Each grid therefore registers the row that was read and a copy of the last read data, and returns the copy in every cycle that does not follow a read, so the hold rules above are kept. The copy costs one flop per data bit of each mapped array. Reading and writing the same address of a ``fakeregfile`` in one cycle is assumed to return the old data, as the model does.

7. Checkers
===========

Each block with a handshake or invariant has a checker in ``dv/checkers/`` that is bound to every instance by module name. The FIFO checker keeps its own queue and checks count, ordering, fall-through and a stable head. The arbiter checker checks a one-hot grant to a requester, the held grant without ``advance``, and the fairness bound. The credit checker checks the count range and step and the protocol errors of Section 4. The RAM checkers check that enables and addresses are known and in range when enabled. They start on the second clock edge because the RAMs have no reset.
