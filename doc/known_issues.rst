===================
Known Issues
===================

.. sectnum::

Open Items
==========

Each line below is a failing test, a missed target or a feature not yet
built, with its reason.

.. list-table:: Known issues
   :header-rows: 1

   * - Item
     - Reason
   * - L1, scope unit, crossbar, L2 slice, atomic unit, metadata cache, codec,
       memory interface, RAS unit and top level are not in the shipped build
     - Not built yet
