=========================
Top Level Datasheet
=========================

.. sectnum::

Structure
=========

``thb_top`` contains the units of Thornbury-L2 and the wiring between them,
and no logic apart from the AND of the initialization flags. Its ports are
exactly those of the interface datasheet, flattened with the instance index
outermost.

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
``INIT_DONE`` is the AND of the twelve ``init_done`` outputs.

The slices do not yet export their quarantine tables. The quarantine inputs
of the RAS unit are tied to zero and its clear outputs are left unconnected,
so every quarantine register reads zero and ``STATUS`` bits 7:4 stay clear.

File List
=========

``rtl/top.f`` lists every source file once, in the order common blocks, L1,
crossbar, L2 slice, RAS unit and top. The unit lists are not included
because each of them includes ``rtl/common.f``, and Verilator reports the
repeated modules as ``MODDUP``.
