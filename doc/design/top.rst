=========================
Top Level Datasheet
=========================

.. sectnum::

Structure
=========

``thb_top`` contains the units of Thornbury-L2 and the wiring between them.
Its only logic is the initialization gate of Section 3. Its ports are those
of the interface datasheet, flattened with the instance index outermost.

The instances are listed below.

.. list-table:: Instances
   :header-rows: 1

   * - Instance
     - Module
     - Count
   * - ``g_cluster[c].u_l1``
     - ``thb_l1``
     - 8
   * - ``u_xbar``
     - ``thb_xbar``
     - 1
   * - ``g_slice[s].u_slice``
     - ``thb_l2_slice`` with ``SLICE_ID = s``
     - 4
   * - ``u_ras``
     - ``thb_ras``
     - 1

Wiring
======

Cluster ``c`` drives crossbar port ``c``, and its four credit inputs are bits
``c*4 +: 4`` of the crossbar credit outputs. Slice ``s`` takes crossbar
slice port ``s``, and its admit and credit outputs fill bits ``s*8 +: 8`` of
the crossbar's slice-major vectors. Memory port ``p`` is the AXI master of
slice ``p``.

The RAS unit drives the configuration of every L1 and slice, broadcasts
surface entries and maintenance commands to the four slices and takes one
handshake pair per slice. The error events enter the RAS unit with the
slices at indices 0 to 3 and the clusters at indices 4 to 11. ``STATUS``
``INIT_DONE`` reads the registered AND of the twelve ``init_done`` outputs.
Each slice drives its quarantine table into the RAS unit and takes the unit's
quarantine clear.

Initialization Gate
===================

Each L1 opens its own client ports when its valid walk ends, which is several
hundred cycles before the slices finish clearing their tag arrays. The top level
therefore registers the AND of the twelve ``init_done`` outputs and holds
every client port closed until that register is set. The register is
cleared by reset, and the gate is also ANDed with ``rst_n``, so no port is
ready during reset even when the units held state from before it.

The gated signals are listed below.

.. list-table:: Gated client signals
   :header-rows: 1

   * - Signal
     - Gate
   * - ``s_core_ready``, ``s_zb_ready``, ``s_zb_wready``
     - Low until the gate opens
   * - ``s_core_valid``, ``s_zb_valid``, ``s_zb_wvalid``
     - Seen by the L1 only while the gate is open

Ports and ``STATUS.INIT_DONE`` open in the same cycle, because both read the
same register.

File List
=========

``rtl/top.f`` lists every source file once, in the order common blocks, L1,
crossbar, L2 slice, RAS unit and top. The unit lists are not included
because each of them includes ``rtl/common.f``, and Verilator reports the
repeated modules as ``MODDUP``.

The top-level testbench binds every unit checker through
``dv/checkers/top.f``, which lists the checkers of the L1, the scope unit,
the crossbar, the slice tag pipeline and trackers, the data array, the
memory interface and the RAS unit. The common checkers come with
``rtl/top.f``.

Measured Figures
================

The L1 hit latency, the unloaded L2 hit latency and the aggregate L2 hit
bandwidth at the cluster ports are measured by the ``targets`` run of the
top-level test (``top.targets``). Their targets and measured values are
given in the README, section Measured results. The L1 hit is timed from
acceptance to the response, and the L2 hit from acceptance at a cluster that
never held the line to its response. The bandwidth run streams 1 MB of
64-byte loads from all eight clusters over lines already in the L2 and
spread across the four slices, after a warm pass.

Each cluster's L1 pipeline spends four issue slots on a streamed line (two
loads and two install operations), so the L1s and the slices both top out
at 256 bytes a cycle in this run.
