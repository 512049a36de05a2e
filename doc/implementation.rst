==============================
Implementation and CI Figures
==============================

.. sectnum::

Synthesis
=========

Flow
----

``make synth`` runs the stock OpenROAD flow on ASAP7 for each unit in
``SYNTH_UNITS``, through synthesis and the first floorplan step, with the
settings in ``syn/config.mk`` and the constraints in ``syn/thb.sdc``. The
default, ``thb_top``, is the whole block bottom-up as described below, in
which every unit is run once. Independent runs go ahead in parallel,
``SYNTH_JOBS`` at a time over every level (``syn/slot.sh``). The default is
one job for each two cores and each 6 GB of memory, four on an 8-core host
with 24 GB, at two cores each (``NUM_CORES``). A run starts only once
``SYNTH_START_KB`` kB of memory (5,000,000 unless given) is available, and
the next one waits up to a minute after it, so that two runs never start on
the same free memory. ``SYNTH_WRAP`` names a command put in front of every
run, for a host that shares its layout slots. Each unit
runs under ``syn/run_unit.sh``, which stops it after ``SYNTH_LIMIT`` minutes (120
unless given) or when the resident memory of its processes passes
``SYNTH_MAX_RSS`` kB (9,000,000 unless given), and writes the peak to
``UNIT.rss`` in the work folder. It then prints the summary of
``syn/report.sh``, which gives the cell count, the macro count, the area of
the standard cells and of the macros (after synthesis, from the LEF sizes)
and the worst setup slack of each unit after synthesis and after floorplan. A
figure that the flow did not produce is printed as ``missing``. The report,
and with it ``make synth``, exits with an error on a missing figure or on a
negative slack of any unit or level after synthesis or after floorplan. Slack is the worst setup slack at the slow corner
(RVT SS, 0.63 V, 100 C) against the 2083 ps clock. It is taken before
placement, so the clock is ideal and wires have no parasitics. Paths from
``rst_n`` are left out, because the reset net is buffered only at placement.

A unit that is not a shipped build is run with its file list named, for
example ``make synth SYNTH_UNITS=thb_l2_trk_pool THB_LISTS=rtl/l2_slice.f``.
Every unit is flattened except the crossbar, the L1 and the full
``thb_top``, which are synthesized with their hierarchy kept
(``SYNTH_HIERARCHICAL = 1``). ABC then maps each of the crossbar's 73
queues, RAMs, ends and channels as a module of its own. Flat, an earlier
crossbar with a RAM per queue ran for 67 minutes in ABC with the stock speed
script and was stopped, and the stock area script (``ABC_AREA=1``) was killed
by the out-of-memory killer at 9.4 GB. No logic is optimized across a kept
module boundary, and no net that crosses one is buffered before placement.

The L2 slice is synthesized bottom-up by ``make synth
SYNTH_UNITS=thb_l2_slice``, through ``syn/top.sh`` as below, with the units
in ``SYNTH_SLICE_UNITS``: the admission unit, the tag pipeline, the
trackers, the data queue, the atomics, the data array, the output stage,
the metadata cache, the memory interface core, the error path, the
maintenance unit, the compressor and the decompressor. The compressor and
the decompressor sit two levels down, in the codec path, and are black
boxes there too. The rest of the codec path (its FIFOs, staging RAMs and
control) is synthesized with the slice's own logic. A unit that is not a
shipped build is read from the slice's file list. The compressor and the
decompressor are synthesized with the parameters the slice gives them
(``TAG_WIDTH`` 1, and ``TAG_WIDTH`` 7 with ``WHOLE_VERDICT`` 1), set in
``syn/config.mk``. The tag pipeline and the compressor are mapped with the
area script of ABC (``ABC_AREA = 1``), because a tag pipeline run with the
speed script was stopped after 40 minutes in ABC. The slice level is timed
with its input delays, because its inputs also feed its own logic. When
every unit has a model, OpenSTA writes a timing model of the whole slice
from that timing, and ``make synth SYNTH_UNITS=thb_top`` uses it and the
slice's totals in place of a flat slice run.

The full block is synthesized bottom-up by ``make synth SYNTH_UNITS=thb_top``
(also ``make synth-top``), through ``syn/top.sh``. Each unit that ``thb_top``
instantiates (``SYNTH_TOP_UNITS``: the L1, the crossbar, the L2 slice and the
RAS unit) is run once as above, into the same work folder, unless the folder
already holds its floorplan or the record of a stopped run (``UNIT.rss``), or
``SYNTH_TOP_RUN=0`` is given. OpenROAD writes a timing model in Liberty form of
each unit result after synthesis and after floorplan (``syn/model.tcl``). The
top level is then synthesized with the four units as black boxes
(``SYNTH_BLACKBOXES``), which leaves 63 cells of glue, and OpenSTA times it with
the unit models (``syn/top_slack.tcl``). A unit without a result is linked as a
cell with its ports and no timing arcs (``syn/shell_lib.py``), so no path into
or out of it is timed. The summary counts the cells and macros of each unit
once per instance (eight L1s and four slices) and gives the worst slack over
the units and the top level. The slice is synthesized with ``SLICE_ID`` 0 and
stands for all four. The top level is timed without input delays, because
OpenSTA had not finished a search from the input delays of the top level's
ports after four minutes, where it takes seven seconds without them. Every
input of ``thb_top`` feeds a unit port, which is timed against the input delay
in that unit's own run, so the top level adds the paths between units and
from units to the outputs.

L2 Slice
--------

The slice's latest bottom-up run, with each unit run by
``syn/run_unit.sh`` two at a time and then ``syn/top.sh`` as ``make synth
SYNTH_UNITS=thb_l2_slice`` runs them, was made on commit ``a3bb893``, and its
figures are in the README (Synthesis). The units took 1.5 hours with two
running at once on the loaded host, the largest being the memory interface
core (27.4 minutes of synthesis), the trackers (33.8) and the compressor
(20.1). The slice came to 1,922,179 cells and failed 2.083 ns by 4,258 ps,
every failing group starting in the error path. The trackers and the data
queue were run again on the changes after it. The first run is kept below.

The slice's first bottom-up run (``make synth SYNTH_UNITS=thb_l2_slice
SYNTH_MAX_RSS=10000000 NUM_CORES=4``) was made on a copy of commit
``d72e24e``, one unit at a time, on the shared 8-core host with a load
average between about 7 and 25 from other work. The compressor run took the RTL of the
final-stage change described under Cell Accounts. The results printed by
``syn/report.sh`` and ``syn/top.sh`` are given in the following table, with
areas in square micrometres after synthesis. Every unit has one instance in
the slice. The synthesis time is that of the flow's synthesis step
(``1_2_yosys``).

.. list-table::
   :header-rows: 1

   * - Unit
     - Function
     - Cells
     - Macros
     - Cell area
     - Macro area
     - Slack after synthesis
     - Slack after floorplan
     - Synthesis time
   * - ``thb_l2_adm``
     - admission
     - 3,759
     - 0
     - 455
     - 0
     - +679 ps
     - +679 ps
     - 0.1 min
   * - ``thb_l2_tag``
     - tag pipeline
     - 71,047
     - 68
     - 9,498
     - 24,237
     - -286 ps
     - -97 ps
     - 4.6 min
   * - ``thb_l2_trk``
     - trackers
     - 273,758
     - 0
     - 32,848
     - 0
     - +270 ps
     - +270 ps
     - 9.1 min
   * - ``thb_l2_dq``
     - data queue
     - 15,579
     - 10
     - 2,184
     - 2,809
     - +828 ps
     - +828 ps
     - 0.2 min
   * - ``thb_l2_slice_amo``
     - atomics
     - 117,801
     - 0
     - 15,026
     - 0
     - +203 ps
     - +203 ps
     - 2.4 min
   * - ``thb_l2_data``
     - data array
     - 121,914
     - 128
     - 17,032
     - 433,533
     - +963 ps
     - +963 ps
     - 2.2 min
   * - ``thb_l2_out``
     - output stage
     - 24,080
     - 11
     - 3,279
     - 2,996
     - +390 ps
     - +390 ps
     - 0.5 min
   * - ``thb_meta``
     - metadata cache
     - 137,293
     - 32
     - 18,412
     - 8,989
     - +274 ps
     - +274 ps
     - 3.9 min
   * - ``thb_mif_core``
     - memory interface core
     - 306,774
     - 22
     - 43,599
     - 6,180
     - +316 ps
     - +316 ps
     - 12.9 min
   * - ``thb_l2_slice_err``
     - error path
     - 30,950
     - 1
     - 4,245
     - 281
     - +824 ps
     - +824 ps
     - 0.7 min
   * - ``thb_l2_slice_maint``
     - maintenance
     - 40,992
     - 0
     - 5,271
     - 0
     - +666 ps
     - +666 ps
     - 1.2 min
   * - ``thb_zcomp``
     - compressor
     - 281,223
     - 0
     - 36,688
     - 0
     - +777 ps
     - +777 ps
     - 9.4 min
   * - ``thb_zdecomp``
     - decompressor
     - 136,506
     - 0
     - 17,005
     - 0
     - +855 ps
     - +855 ps
     - 4.0 min
   * - slice level
     - own logic and codec path, units as black boxes
     - 63,851
     - 72
     - 8,269
     - 5,934
     - -2,410 ps
     - -2,410 ps
     - 0.9 min

The thirteen units and the slice level add up to 1,625,527 cells and 344
macros after synthesis (213,811 um² of cells and 484,959 um² of macros),
the slice's total as ``syn/top.sh`` prints it. With every unit's model linked,
the slice's worst slack over every path is -2,410 ps after synthesis and
after floorplan, on the slice level. After synthesis the tag pipeline
misses 2.083 ns by 286 ps on 501 endpoints, every one of them on a path
from the D stage's bypass selects (``u_write.d_bypass_reg``,
``d_state_bypass_reg`` and ``d_tag_bypass_reg``), to ``m_wbb_alloc_addr``
(-286 ps), ``m_mac_data`` (-216 ps), ``cmd_alloc_info`` (-167 ps), the
non-allocating read count (-139 ps), ``cmd_trk2`` (-96 ps), the W stage's
row register (-68 ps, 331 paths) and a few single outputs. The floorplan
step's timing repair leaves -97 ps on 89 endpoints with the same starts.
The tag pipeline is being redesigned, so it is only reported here.

The memory interface core was first run with ABC's speed script, which was
stopped after 36 minutes in ABC. With the area script it took 12.9
minutes. Every unit but the tag pipeline meets 2.083 ns on its
own, the atomics by the least (+203 ps).

The metadata cache was run again alone (``make synth SYNTH_UNITS=thb_meta``)
on the RTL with the unknown-code answer, the known masks and the lost-line
port: 155,445 cells and 32 macros after synthesis (20,591 um² of cells), with
+192 ps of slack after synthesis and after floorplan.

The data queue, the error path, the trackers and the tag pipeline were run
again alone on commit ``9fbd931``, one after the other, by ``make synth
SYNTH_UNITS="thb_l2_dq thb_l2_slice_err thb_l2_trk thb_l2_tag"
THB_LISTS=rtl/l2_slice.f NUM_CORES=2 SYNTH_LIMIT=30`` on the shared host
under a load average of about 10 to 15 from other work. The results are
given in the following table, with areas in square micrometres after
synthesis.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Cell area
     - Macro area
     - Slack after synthesis
     - Slack after floorplan
     - Synthesis time
     - Peak memory
   * - ``thb_l2_dq``
     - 21,235
     - 20
     - 2,844
     - 5,618
     - +282 ps
     - +282 ps
     - 0.4 min
     - 0.3 GB
   * - ``thb_l2_slice_err``
     - 39,449
     - 2
     - 5,469
     - 562
     - +747 ps
     - +747 ps
     - 1.9 min
     - 0.4 GB
   * - ``thb_l2_trk``
     - 384,055
     - 0
     - 45,616
     - 0
     - -89 ps
     - stopped
     - 27.2 min
     - 1.8 GB
   * - ``thb_l2_tag``
     - 72,326
     - 68
     - 9,618
     - 24,237
     - -271 ps
     - -198 ps
     - 9.4 min
     - 4.5 GB

The data queue's 20 macros, twice the count in the table above, all belong
to its wait-data RAM (``u_wait_data``). Its worst paths run from that queue's read pointer
(``u_mac_queue.rd_ptr_reg``) to the ``wdone_entry`` outputs, where a 1x
NOR2 drives 22 loads in 654 ps. The error path's worst paths run from the
``wdone_mem_valid`` input to the quarantine's entry registers.

The trackers' synthesis step took 27.2 minutes with the stock speed script,
against 9.1 minutes in the slice's first run, and the 30-minute limit then
stopped the floorplan step, so they have no figure after floorplan. After
synthesis they miss 2.083 ns by 89 ps on 6 endpoints, from a tracker's state
register (``state_flat``) to the room outputs of the pick candidates
(``fill_cand_room`` -89 ps, ``line_cand_room`` and ``park_cand_room``
-73 ps).

The tag pipeline, mapped with the area script as before, misses 2.083 ns by
271 ps after synthesis on 435 endpoints, against -286 ps in the slice's
first run. Every failing path starts at one of the D stage's bypass selects
in the write unit (``u_write.d_state_bypass_reg`` or ``u_write.d_bypass_reg``).
The worst (-271 ps, 13 paths) ends at ``m_wbb_alloc_addr``, and the others
end at ``m_code_addr`` (-252 ps), ``m_mac_data`` (-219 ps), the
non-allocating read count ``u_na.na_count_reg`` (-218 ps), ``cmd_alloc_info``
(-184 ps, 85 paths) and the W stage's row register ``u_write.w_row_reg``
(-79 ps, 215 paths). The worst path is 48 cells deep and lies within the D
stage. Read against the RTL, since the flattened netlist keeps no names
inside it, the state bypass select chooses each way's state from the W
stage's row or the row read, and the decide logic (``thb_l2_tag_decide``)
and the action logic (``thb_l2_tag_act``) then form the eviction address
that leaves as ``m_wbb_alloc_addr`` against the output delay of a fifth of
the cycle. The floorplan step's timing repair leaves -198 ps on 99
endpoints, all from ``u_write.d_bypass_reg``, the worst at the
non-allocating read count and at ``m_wbb_alloc_addr`` (-191 ps). The
floorplan step took 16.8 minutes.

The output stage was run alone twice by ``make synth SYNTH_UNITS=thb_l2_out
THB_LISTS=rtl/l2_slice.f NUM_CORES=1 SYNTH_LIMIT=30``, before and after the
codes of its hold RAM and response queue were added. The results are given
in the following table, with areas in square micrometres after synthesis.

.. list-table::
   :header-rows: 1

   * - ``thb_l2_out``
     - Cells
     - Macros
     - Cell area
     - Macro area
     - Slack after synthesis
     - Slack after floorplan
     - Synthesis time
   * - without codes
     - 38,582
     - 20
     - 5,135
     - 5,618
     - -28 ps
     - +4 ps
     - 1.2 min
   * - with codes
     - 50,550
     - 22
     - 6,682
     - 6,180
     - +341 ps
     - +341 ps
     - 2.1 min

Without the codes the worst path ran from the response queue's read pointer
through its 128-entry select to the ``beat_done_fwd`` output. With the codes
the queue head is a register, and the worst path runs from the
``s_fwd_valid`` input to the ``rsp_entry`` output, logic the change left
alone. The two added macros are the tenth column of the hold RAM in each of
its two rows.

The slice level fails 2.083 ns by 2,410 ps after synthesis and after
floorplan. With the models of twelve units linked (all but the tag
pipeline), its 3,471 failing endpoints fall in the groups below, each named by its start and end and
given with its worst slack. Each endpoint is counted once, under the start
of its worst path. A start or end that is a unit is a port of that unit's
timing model.

.. list-table::
   :header-rows: 1

   * - Start
     - End
     - Paths
     - Worst slack
   * - ``u_err``
     - the codec fill path's payload RAMs (``u_zpath.u_zfill...u_payload``)
     - 528
     - -2,410 ps
   * - ``u_err``
     - ``u_out``
     - 72
     - -1,595 ps
   * - ``u_err``
     - fill path forward registers (``fwd_data_reg``, ``fwd_row_reg``)
     - 516
     - -1,568 ps
   * - ``u_err``
     - payload RAM read register
     - 1
     - -1,528 ps
   * - ``u_err``
     - ``u_err``
     - 34
     - -1,482 ps
   * - ``u_err``
     - ``u_trk``
     - 1
     - -1,325 ps
   * - ``u_err``
     - the decompressor's inputs (``u_zpath.u_zfill.u_zdecomp``)
     - 2,062
     - -1,126 ps
   * - ``u_err``
     - fill path presentation and shadow registers (``pres_*``,
       ``shadow_*``, ``fwd_half_reg``)
     - 57
     - -924 ps
   * - ``u_amo``
     - ``u_mif``
     - 174
     - -886 ps
   * - ``u_amo``
     - ``u_trk``
     - 1
     - -374 ps
   * - ``u_trk``
     - ``u_maint``
     - 17
     - -315 ps
   * - ``u_amo``
     - ``u_amo``
     - 3
     - -84 ps
   * - the decompressor (``u_zpath.u_zfill.u_zdecomp``)
     - ``u_out``
     - 4
     - -48 ps
   * - ``u_amo``
     - ``u_err``
     - 1
     - -27 ps

With the tag pipeline's model linked as well, 5,104 endpoints fail, with the
same worst path. The added groups start at the trackers and end at the
output stage (-1,086 ps), the trackers (-892 ps), the maintenance unit
(-875 ps), admission (-828 ps), the memory interface core (-822 ps), the
tag pipeline (-677 ps), the slice's metadata write-back and hold registers
(-598 ps), the data queue (-506 ps), the error path (-382 ps) and the codec
path's code queue (-179 ps, 776 paths). Others run from the tag pipeline to
itself (-908 ps) and to the trackers (-440 ps), and from the maintenance
unit to the tag pipeline (-227 ps).

Every one of these paths runs through several units' combinational arcs in
one cycle. The worst starts at the error path's ``amo_lost_ready``, goes
through the atomics to ``m_fill_tag``, through the trackers to
``m_na_entry``, back through the atomics and the output stage to
``rsp_entry``, through the trackers to ``rsp_desc``, and ends at the read
address of the fill path's payload RAMs. Each unit's own run gives such an
arc 60% of the cycle, because its ports carry a fifth of the cycle as input
and output delay, and a chain of four or five of them cannot fit. Part of
each arc is an unbuffered load before placement (the trackers' ``m_zwr_slot``
drives 51 loads in 1,727 ps), but most is logic. The path from
``u_amo`` to ``u_mif`` runs from ``rd_block`` through the trackers'
``m_rd_tag`` to the atomics' ``m_amo_addr``, and the one from ``u_trk`` to
``u_maint`` from ``trk_free_count`` through the admission unit to
``s_new_addr``. The decompressor's output ``m_valid`` leaves it 277 ps
after the clock, and its paths then pass through the trackers
(``m_fwd_entry``) and the output stage, so the codec adds little to them.
With only six unit models, in an earlier slice-level run,
the worst path was the fill path's own read address (-233 ps): the block
queue's read pointer through the issue logic to one gate that drives the
48 address pins of the payload macros (1,551 ps). None of these paths lies
in the codec or in ``rtl/common``, so none was changed here. They are
listed in the known issues.

Full Block
----------

The bottom-up run of the full block (``make synth SYNTH_UNITS=thb_top
SYNTH_TOP_UNITS="thb_ras thb_xbar thb_l1 thb_l2_slice" SYNTH_LIMIT=50
SYNTH_MAX_RSS=8000000``) was made on a shared 8-core host with the test
builds of the block beside it. The crossbar, the RAS unit, the slice and the
top-level glue were taken from one revision of the RTL. The L1 result is that
of the L1 run in the unit table below (write set, chunk and flags from flops),
whose RTL is the shipped L1. The summary printed by ``syn/report.sh`` is
given in the following table, with each unit counted once per instance.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Cells after synthesis
     - Macros
     - Slack after synthesis
     - Slack after floorplan
   * - ``thb_ras``
     - 1
     - 50,864
     - 0
     - +799 ps
     - +799 ps
   * - ``thb_xbar``
     - 1
     - 479,368
     - 140
     - +280 ps
     - stopped at the 50-minute limit
   * - ``thb_l1``
     - 8
     - 316,733
     - 93
     - +357 ps
     - +364 ps
   * - ``thb_l2_slice``
     - 4
     - stopped at 8 GB
     - stopped at 8 GB
     - missing
     - missing
   * - top level with the units as black boxes
     - 1
     - 63
     - 0
     - +1,102 ps
     - +1,102 ps

The slice run was stopped by the 8 GB memory limit after 23 minutes in
Yosys, so the slice has no figure, and the top level times it as a cell
with ports and no arcs. The crossbar's synthesis took 32.7 minutes and its
floorplan step was stopped by the limit. The block therefore has no total
cell count and no worst slack over every path. The units that did finish
meet 2.083 ns before placement.

The slice is now synthesized bottom-up (see L2 Slice above), and a run of
``thb_top`` takes the slice's totals and timing model in place of a flat
slice run. The full block has not been run again since. The crossbar was
run again on its own with its queue codes (Units below), and its floorplan
step was stopped again, so the block still has no total.

Units
-----

The results are listed in the following table, with the command that
measured each. Every figure was printed by ``syn/report.sh`` after the flow
steps of ``make synth`` on a shared 8-core host, whose load sets the run
times. Units given a work folder (``SYNTH_WORK``) ran side by side, up to
three flow runs at once, and the others one at a time. The cell counts are
those after synthesis.

.. list-table::
   :header-rows: 1

   * - Unit
     - Command
     - Cells
     - Macros
     - Slack after synthesis
     - Slack after floorplan
     - Synthesis time
     - Floorplan time
   * - ``thb_ras``
     - ``make synth SYNTH_UNITS=thb_ras``
     - 45,131
     - 0
     - +787 ps
     - +787 ps
     - 24.7 min
     - 6.8 min
   * - ``thb_l2_trk_pool``
     - ``make synth SYNTH_UNITS=thb_l2_trk_pool THB_LISTS=rtl/l2_slice.f``
     - 53,222
     - 0
     - +456 ps
     - +456 ps
     - 5.0 min
     - 0.5 min
   * - ``thb_zcomp``
     - ``make synth SYNTH_UNITS=thb_zcomp ABC_AREA=1``
     - 294,244
     - 0
     - +743 ps
     - not run
     - 32.2 min
     - not run
   * - ``thb_xbar``, hierarchical, before the queue codes
     - ``make synth SYNTH_UNITS=thb_xbar``
     - 478,322
     - 140
     - +335 ps
     - +335 ps
     - 16.9 min
     - 18.6 min
   * - ``thb_xbar``, hierarchical, with the queue codes
     - ``make synth SYNTH_UNITS=thb_xbar THB_LISTS=rtl/xbar.f NUM_CORES=2``
     - 586,987
     - 160
     - +232 ps
     - +232 ps
     - 13.2 min
     - 2.7 min
   * - ``thb_l2_tag``
     - ``make synth SYNTH_UNITS=thb_l2_tag THB_LISTS=rtl/l2_slice.f SYNTH_WORK=$PWD/build/synth_thb_l2_tag``
     - 61,077
     - 68
     - +51 ps
     - +51 ps
     - 77.7 min
     - 2.5 min
   * - ``thb_l2_out``
     - ``make synth SYNTH_UNITS=thb_l2_out THB_LISTS=rtl/l2_slice.f SYNTH_WORK=$PWD/build/synth_thb_l2_out``
     - 20,325
     - 9
     - +620 ps
     - +620 ps
     - 1.7 min
     - 0.7 min
   * - ``thb_l2_data``
     - ``make synth SYNTH_UNITS=thb_l2_data SYNTH_WORK=$PWD/build/synth_thb_l2_data``
     - 96,889
     - 128
     - +928 ps
     - +928 ps
     - 5.7 min
     - 3.6 min
   * - ``thb_zdecomp``
     - ``make synth SYNTH_UNITS=thb_zdecomp SYNTH_WORK=$PWD/build/synth_thb_zdecomp``
     - 137,292
     - 0
     - +906 ps
     - +906 ps
     - 35.9 min
     - 2.4 min
   * - ``thb_l1``, hierarchical, before the buffer RAM and the file split
     - ``make synth SYNTH_UNITS=thb_l1 SYNTH_WORK=$PWD/build/synth_thb_l1``
     - 396,254
     - 81
     - -1,947 ps
     - stopped
     - 80.1 min
     - stopped
   * - ``thb_l1``, hierarchical, install line copied per fill buffer
     - ``make synth SYNTH_UNITS=thb_l1 SYNTH_LIMIT=100``
     - 312,162
     - 93
     - -2,711 ps
     - stopped
     - 34.1 min
     - stopped
   * - ``thb_l1``, hierarchical, read enable and write set from flops
     - ``make synth SYNTH_UNITS=thb_l1 SYNTH_LIMIT=70 SYNTH_MAX_RSS=7000000``
     - 312,468
     - 93
     - -542 ps
     - stopped
     - 28.2 min
     - stopped at 27 min
   * - ``thb_l1``, hierarchical, write chunk and read address from flops, merge-full flag by AND-OR
     - ``make synth SYNTH_UNITS=thb_l1 SYNTH_LIMIT=70 SYNTH_MAX_RSS=7000000``
     - 312,735
     - 93
     - -227 ps
     - -30 ps
     - 30.6 min
     - 29.3 min
   * - ``thb_l1``, hierarchical, WCB flags by AND-OR
     - ``make synth SYNTH_UNITS=thb_l1 SYNTH_LIMIT=70 SYNTH_MAX_RSS=7000000``
     - 316,733
     - 93
     - +357 ps
     - +364 ps
     - 17.3 min
     - 9.3 min
   * - ``thb_l1_wcb``, data in flops (earlier design)
     - ``make synth SYNTH_UNITS=thb_l1_wcb THB_LISTS=rtl/l1.f``
     - 122,734
     - 0
     - +586 ps
     - +586 ps
     - 8.0 min
     - 1.0 min
   * - ``thb_l1_wcb``, data in a RAM
     - ``make synth SYNTH_UNITS=thb_l1_wcb THB_LISTS=rtl/l1.f``
     - 37,440
     - 12
     - +544 ps
     - +544 ps
     - 3.0 min
     - 0.5 min
   * - ``thb_top``, hierarchical
     - ``make synth SYNTH_UNITS=thb_top SYNTH_LIMIT=56m``
     - stopped
     - stopped
     - stopped
     - not run
     - stopped at 56 min
     - not run


The tracker pool counts its idle wait entries from the five entries that can
free in a cycle, instead of summing the free flags of all 64. Its idle count
register has +1,146 ps of slack after floorplan (+743 ps with the full sum).
The crossbar's queues of one port share a one-read one-write RAM, which
takes it from 800 macros to 140. Before the queue codes its worst path ran
from the read flag of a response queue through the allocator to the read
address of another slice's response RAM.

The crossbar with its queue codes was synthesized alone on the shared host
under a load average of about 14 from other work, first on commit
``fa6486c`` and then with the changes below. Commit ``fa6486c`` has 594,180
cells and misses 2.083 ns by 560 ps after synthesis on 516 endpoints. Its
worst paths run from a request end's grant queue through a write-data
queue's read address to the RAM's macros and error row register. Two 1x
gates there drive 24 and 16 loads in 1,681 ps of the 2,634 ps path, because
ABC sizes gates without the load of a macro pin and no net is buffered
before placement. Its other 500 failing paths run from a request queue's
read pointer through the head check to ``m_req_data`` (-115 ps).

Each write-data RAM now takes its read address and read enable from
registers, with each read chosen a cycle ahead from a hint of the slice
ends, and each request queue checks its oldest request on the way into a
head register (crossbar datasheet, Section 3.1). After synthesis the
crossbar has 79,324 um² of cells and 21,620 um² of macros and meets
2.083 ns by 232 ps, and the run's processes peaked at 1.9 GB. The endpoints
of the former failing groups have the slack listed below.

.. list-table::
   :header-rows: 1

   * - Start
     - End
     - Worst slack
   * - ``s_req_admit``
     - ``m_req_data``
     - +589 ps
   * - ``m_wd_ready``
     - a write-data RAM's macro pins (write enable)
     - +819 ps
   * - ``m_wd_ready``
     - a write-data queue's read address register
     - +857 ps
   * - ``m_wd_ready``
     - a write-data queue's error row register (``ecc_row``)
     - +1,303 ps

The worst path now runs from the count of a response output stage through
the response allocator to the error row register of a response queue,
where a 1x NAND2 drives the read address to 11 loads in 342 ps.

Both runs were made by the steps of ``make synth`` (``syn/run_unit.sh``),
first up to the synthesis result and then, for the changed crossbar, on to
the floorplan. The floorplan step took 2.7 minutes, 21 s of them in timing
repair. It leaves 594,076 cells and the same worst slack (+232 ps), and its
processes peaked at 3.2 GB.

The tag pipeline met the clock by 21 ps, on paths from the decide stage's
operation register ``d_op_reg`` to the allocation fields sent to the trackers
(``cmd_alloc_info``). A quarter of each was a chain of buffers on the D
stage's bypass select, the match of its set with the W stage's set, which
chooses between the 720 bits of the row read and the row written. The match
is now compared a cycle early, in C, and held in one kept register per way
and one for the set word. After floorplan the paths from ``d_op_reg`` then
have +640 ps of slack and those to ``cmd_alloc_info`` +156 ps. The worst paths
(+51 ps) start at the W stage's valid register ``w_valid_reg``, which still
gates every bypass select, and end at the WBB allocation address.

Each of the decompressor's 32 lanes keeps its own copy of the beat select
and the block mode. The copies sit in one module instance a lane, and a
``keep`` attribute on the block that loads them stops the flow from merging
the identical registers once the design is flattened. The netlist holds
410 lane control flops, 32 copies of each beat select and mode bit but the
last mode bit, and the worst path (+906 ps) now starts at the control
register of lane 5 and ends in lane 5. Before, with the copies
merged, it started at lane 19 and ended in lane 3.

The L1 gets through the first Yosys step in 12 s. Flat, it was stopped by a
60-minute limit after 55 minutes in ABC, on a netlist of 179,662 nodes, so
it is synthesized with its hierarchy kept. The first hierarchical run failed
the clock by 1,947 ps. On its worst paths one 1x AND-OR gate drove the
array's write set (``arr_data_wr_set``) to 74 loads in another module,
because ABC maps each kept module without the load outside it and nothing
buffers a net before placement. Every array control that drives many RAM
pins now comes straight from a flop: the read enable, set and chunk, and the
write set and chunk, which are chosen a stage early. The decide stage takes
the merge-full flag of the open MSHR and the full and new-wavefront flags of
the open WCB entry by an AND-OR of the one-hot open vector, instead of
through an index encoder and a select. The L1 now meets the clock by 357 ps
after synthesis and by 364 ps after floorplan. Its worst paths run from the
decide stage's request register (``d_req``) through the compare with the
previous cycle's allocations and the replay decision to the send queue. The
last three L1 runs in the table were made on the loaded host, the second and
third partly side by side, and the floorplan step of the first was stopped
by hand after 27 minutes to free memory.

The L1's write-combining buffer then held its 16 lines of 1,024 bits in
flops, a quarter of the L1's cells. Its data now sits in a RAM wrapper with a
read-modify-write merge. Synthesized alone, the buffer went from 122,734
cells and 16,240 um² to 37,440 cells and 12 register-file macros in
5,912 um² (989 um² of them macros), with its worst path, from ``write_index``
to ``write_full``, unchanged in kind. The two runs were made side by side, so
their times are not those of one run alone.

The full ``thb_top`` was run once with its hierarchy kept and a 56-minute
limit. The first Yosys step (slang frontend and cleanup) took 15.4 minutes
with a peak of 3.5 GB. The limit then stopped the synthesis step after 40
minutes in its coarse passes, before the hierarchy was chosen and before
ABC, at 2.1 GB.

A second run (``make synth SYNTH_UNITS=thb_top SYNTH_LIMIT=215m``) shows that
no single pass is slow. The first Yosys step took 21.9 minutes. With the
hierarchy kept, the flow's synthesis script runs the whole coarse script of
Yosys twice, once before it chooses the modules to keep and again with
flattening, and on the full block each pass takes minutes: a removal of
unused cells 1.5 to 3.5 minutes, a check 3 to 4.5 minutes and the merge of
memory flip-flops 5.5 minutes. The first coarse run took 76 minutes and the
second 44 minutes. After 130 minutes the step was in the fine passes, before
ABC. After 159 minutes it was killed by the out-of-memory killer in the
technology mapping that precedes ABC, at 16.8 GB, while the CI tests ran
beside it on the same 23 GB host, so the block has no synthesis result. In
the flow's flat script the coarse script runs once, and its
flattening keeps any module named in ``SYNTH_KEEP_MODULES``, so a flat run
that names the modules to keep would avoid the second run. That has not
been tried. The slang frontend names each module after its instance path
(for example ``thb_l1_pipe$thb_l1.u_pipe``), and the list would use those
names.

The L2 data array and the response port (``thb_l2_out``) meet the clock with
more than 600 ps to spare. The memory interface core (`make synth
SYNTH_UNITS=thb_mif_core SYNTH_LIMIT=17m`) was stopped by its limit six
minutes into ABC, and the trackers (`make synth SYNTH_UNITS=thb_l2_trk
THB_LISTS=rtl/l2_slice.f SYNTH_LIMIT=9m`) in their coarse passes, both
started late beside other runs. They and the slice as a whole have no
timing result.



Cell Accounts
-------------

``make synth-stat SYNTH_UNITS="thb_zcomp thb_xbar thb_l1"`` runs
``syn/stat.sh``, which elaborates each unit as the flow reads it, keeps its
hierarchy and counts the word-level cells of every submodule after the
Yosys passes ``proc``, ``opt`` and ``wreduce``. The counts come before
technology mapping, so they show where the bits go rather than the mapped
cells. After mapping each flop bit is one cell, and a 2:1 multiplexer bit
is about one cell. The compressor, the crossbar and the L1 are the units
whose cell counts (294,244, 478,322 and 316,733 in the table above) look
largest for their work. Their largest parts are listed in the following
table, with every instance counted.

.. list-table::
   :header-rows: 1

   * - Unit
     - Part
     - Flop bits
     - Multiplexer bits
     - Adder bits
   * - ``thb_zcomp``
     - whole unit
     - 41,818
     - 128,422
     - 31,260
   * - ``thb_zcomp``
     - top level: input slots, beat pipeline, results, final stage, output buffers
     - 23,735
     - 41,647
     - 184
   * - ``thb_zcomp``
     - two plane lanes (24-bit and 16-bit), each one tile and four subtiles
     - 16,656
     - 53,978
     - 29,022
   * - ``thb_zcomp``
     - packer
     - 0
     - 25,242
     - 0
   * - ``thb_xbar``
     - whole unit
     - 75,864
     - 180,976
     - 2,040
   * - ``thb_xbar``
     - response path: four slice queues of eight cluster queues each
     - 19,252
     - 70,192
     - 488
   * - ``thb_xbar``
     - response path: eight output FIFOs
     - 8,416
     - 12,704
     - 48
   * - ``thb_xbar``
     - eight write-data queues of four slice queues each
     - 24,112
     - 81,320
     - 512
   * - ``thb_xbar``
     - four request ends
     - 16,500
     - 13,960
     - 624
   * - ``thb_l1``
     - whole unit
     - 57,161
     - 58,831
     - 557
   * - ``thb_l1``
     - back end: port slots, write-combining buffer, scope unit, FIFOs
     - 21,032
     - 33,789
     - 512
   * - ``thb_l1``
     - MSHRs: eight slot RAMs of 1,170 bits in flops, and the entries
     - 14,333
     - 12,793
     - 12
   * - ``thb_l1``
     - array: tag RAMs in flops and the read copies of the data RAMs
     - 12,795
     - 6,962
     - 8
   * - ``thb_l1``
     - pipeline: issue stages and hazard compare
     - 9,001
     - 5,287
     - 25

The compressor holds a block of 2,048 bits in flops at four points: the two
input slots, the result registers, the final-stage copy and the four output
buffers. With the 12-bit and 16-bit offset codes, which are held twice,
that is about 23,000 of its 41,818 flop bits, and their load and beat
selects are most of the top level's multiplexers. The final-stage copy is
the one spent without need. The next block's beats 1 to 3 overwrite the
result registers no earlier than the cycle in which the output buffer is
loaded, so only beat 0's quarter (512 data bits and 640 code bits) needs a
copy, and the packer now reads beats 1 to 3 from the result registers. The
compressor's counts in the unit table are from before this change, which
takes 3,456 flop bits and 3,456 multiplexer bits out (38,362 and 124,966
with ``make synth-stat``). In the slice's run (L2 Slice above, with the
slice's ``TAG_WIDTH`` of 1 in place of 8) the compressor has 281,223 cells
against 294,244 before, and +777 ps of slack after floorplan. The codec tests (``make test
TESTS="zcomp zdecomp zcodec_rt zcomp_smoke zdecomp_smoke zdecomp_whole"``,
20 runs) and the proof of mutant row 17, which cuts the final-stage
registers, pass after it.
The rest of the compressor is the plane fit: ten regions of differences,
classes and records over two lanes, and the packer's choice of payload
among the encodings. These follow from the format and are not spare.

The crossbar keeps the head of every queue in a flop register of the full
entry width, so that each head can be offered to the allocator at once.
The 32 cluster queues of the response path hold 32 heads of about 600 bits.
Each slice queue pops at most one cluster queue a cycle (``ONE_POP``), so
its heads need only the header bits in flops for the allocator, and the
payload can be read from the queue's RAM after the grant, at the cost of one
cycle of latency. That saves most of the 19,252 flops and 70,192 multiplexer
bits of those queues. The write-data queues pop several slice queues in one
cycle and need their full heads. The eight output FIFOs hold two full
entries each in flops. The response path's own 29,408 bits of AND-OR logic
are the switch itself.

The L1 spends flops on storage that sits below the 4,096-bit threshold at
which the RAM wrappers use a macro. The eight MSHR slot RAMs (1,170 bits
each) and the eight tag RAMs are flops, and each macro-mapped data RAM
keeps a 577-bit copy of its last read in flops. The back end's port holds
eight bypass slots of a full 512-bit beat with its mask and request. A
wrapper that places small arrays in a register-file macro would take most
of the 9,360 MSHR and 7,656 tag flops out. The scope unit has 1,403
comparators for 1,851 flops, a search of every entry in parallel, which its
function needs.

Layout
======

Flow
----

``make pnr`` takes every unit of the block through the stock OpenROAD flow
on ASAP7 from RTL to detailed route (``5_route.odb``), with the settings in
``syn/config.mk`` and the constraints in ``syn/thb.sdc``, and then checks
each layout. It runs ``syn/pnr.sh``, which gives the flow ``THB_PNR=1``, so
that a unit past 40,000 cells takes the reduced sizes of
``syn/pnr_sizes.mk`` (``THB_PNR_PARAMS_<unit>``, top parameter names and
values). Each reduced size keeps the unit's data widths, pipeline stages and
logic per entry, and cuts entries, ways, sets, lanes or copies. The
parameters default to the full size, so the RTL's behaviour at full size is
unchanged. The units laid out by default (``PNR_UNITS``) are listed in the
following table.

.. list-table::
   :header-rows: 1

   * - Unit
     - Contents
   * - the thirteen slice units (``SYNTH_SLICE_UNITS``)
     - each unit as in its synthesis run
   * - ``thb_l2_slice_glue``
     - the slice's own logic and codec path, without its thirteen units
   * - ``thb_l1``, ``thb_xbar``, ``thb_ras``
     - each unit as in its synthesis run
   * - ``thb_top_glue``
     - the top level's own logic, without its units

Units run ``PNR_JOBS`` at a time (one for each two cores and each 10 GB of
memory unless given, two on an 8-core host with 24 GB), at
``NUM_CORES`` 2 each, through the slots of ``syn/slot.sh`` as in synthesis,
each starting once ``PNR_START_KB`` kB of memory (4,000,000 unless given)
is available, and under ``syn/run_unit.sh`` with ``PNR_LIMIT`` minutes
(240 unless given) and ``PNR_MAX_RSS`` kB (10,000,000 unless given). The
detailed router of a unit of about 30,000 cells peaked at 7 to 9 GB. A unit
stopped at its limit has no route result and fails. ``PNR_WRAP`` names a
command put in front of every run. The results go to ``PNR_WORK``
(``build/pnr`` unless given), the flow's work folder. A unit whose route
result is already there is only checked again, and ``PNR_RERUN=1`` deletes
its flow folders first and lays it out again. The flow's make does not
compare its results with ``syn/config.mk``, so a unit must be laid out again
after a change there. ``make pnr-check`` checks the units in ``PNR_WORK``
without running the flow.

Floorplan
---------

Every unit starts from ``CORE_UTILIZATION`` 40 and ``PLACE_DENSITY`` 0.60,
with a halo of 2 um around each macro, pins on M4 and M5 and routing from M2
to M7. A unit with a wide interface and little logic needs a longer die
edge than that utilization gives. The admission unit, for example, has
1,757 ports and 3,759 cells, and the pin placer found room for 1,532 ports
on its 38 um die and stopped. Layout runs therefore source
``syn/floorplan.tcl`` before the floorplan is made. It lowers the
utilization until the die side holds every port on the pin layers at two
tracks apart, with a fifth added for the corners, and never leaves the core
less than 20 um a side. The top level's glue has 63 cells, and on its
first die of 5.8 um the flow's port buffers took the core past 100% in
global placement. The script prints a ``THB_FLOORPLAN`` line when it
lowers the utilization. Floorplan settings of a single unit
(utilization, density, macro halo, pin layers) go into the per-unit section
at the end of ``syn/config.mk``.

The port delays of ``syn/thb.sdc`` count from the clock at one of the unit's
own flops (``-reference_pin``), so that port paths see the clock tree's
insertion delay at each corner as the paths between the unit's own flops do.
Counted from the clock root, as before, every input that reached a register
through little logic needed hold buffers for the whole insertion delay. A
full-size layout of the data queue by the stock flow (``route`` target,
before ``make pnr`` existed) stopped that way in clock tree synthesis, at
the timing repair's limit of 20% of the unit's instances (RSZ-0060), with
4,597 endpoints still failing hold by up to 255 ps after 7,651 buffers. A
unit may set ``THB_MAX_BUFFER_PERCENT`` in its section, and
``syn/repair.tcl``, sourced before clock tree synthesis and before global
routing, then passes that allowance to the timing repair. The checks are not
changed by it.

Glue Units
----------

The stock flow cannot place a black box, so the logic of the slice and of
the top level outside their units is laid out as a unit of its own.
``syn/glue.sh`` synthesizes the parent with its units as black boxes
(``SYNTH_BLACKBOXES``), then Yosys turns the pins of every unit instance
into ports of the netlist (``expose -evert``) and splits every port into
bits. ``syn/glue.py`` then drops each output that a constant or an input
drives with no glue cell between them, which is a net from a port to a
unit, between two units or from a unit to a port, and then each input that
drives nothing. The clock is kept. The module is renamed ``PARENT_glue``,
and the flow takes the netlist in place of synthesis
(``SYNTH_NETLIST_FILES``). Of several outputs on one net only the first
is kept, because they carry one signal to one output delay, and internal
names of port nets are purged, so the netlist holds no assignment. Each
remaining port has the input or output delay of every unit port, so every
path of the glue is timed from a unit register or port to a unit register
or port, as in the units' own runs. A path that chains the combinational
arcs of several units is not timed in any layout, only in the bottom-up
timing of ``make synth``.

The slice's glue at full size (a ``thb_l2_slice`` synthesis with the
thirteen units as black boxes) has 8,110 ports after the pruning, 3,969
inputs and 4,141 outputs, of 38,890 port bits before it, and 80,301 cells.
The die is sized for them as above.

Checks
------

``syn/pnr_check.sh`` checks each unit's ``5_route.odb`` with its own
OpenROAD run (``syn/pnr_check.tcl``) and the detailed router's reports. It
reads ``syn/thb.sdc`` afresh, so nothing that the flow added to the
constraints counts, and no path is excluded, reset included. The clock is
propagated, and the parasitics are extracted from the routed wires by
OpenRCX with the platform's rules, as in the flow's final report. Both
corners are timed in one run: WC with the RVT SS libraries and BC with the
RVT FF libraries, the macros with their single library. A unit fails on any
of the conditions in the following table, and a figure that cannot be read
is printed as ``missing`` and fails too.

.. list-table::
   :header-rows: 1

   * - Check
     - Fails when
   * - routing
     - a signal net with two or more pins has no wire
   * - DRC
     - the last DRC report of the detailed router (``5_route_drc.rpt``) or
       the router's last violation count in its log is above 0
   * - setup and hold
     - the worst setup or hold slack at WC or BC is negative
   * - port delays
     - a port other than the clock lacks a minimum or a maximum input or
       output delay, as written back by the timer (``write_sdc``)
   * - timing setup
     - ``check_setup`` reports an unconstrained endpoint, a loop or a
       register without a clock

It prints one row for each unit: cells (without fill and tap cells),
macros, cell and macro area in um², the four slacks in ps (rounded down),
the DRC count, the unrouted nets, the minutes of every flow step, the peak
memory in GB and the verdict. The worst setup and hold paths go to
``thb_pnr_setup.txt`` and ``thb_pnr_hold.txt`` in the unit's reports. After
the checks ``make pnr`` runs the gate-level checks (``syn/gate.sh``): reset
from X on the netlists of every unit laid out, and one top-level run on a
full-size netlist from ``make synth`` (verification plan). It exits with an
error when a unit or a gate-level check fails or the gate-level script is
missing.

Results
-------

On this revision ``make pnr PNR_UNITS="thb_top_glue thb_l2_adm"`` laid out
two units, and both passed every layout check and the reset check from X
on their synthesized and routed netlists. The other units were laid out, where
at all, one by one on working revisions of their own with the stock flow's
``route`` target and the same configuration, on a host with a load of
about 20. The following table gives the best figure of each unit
and the stage it reached. Slacks are the worst at the stage named, with the
propagated clock, in ps. Rows marked *old constraints* were made with the
port delays counted from the clock root, before ``syn/thb.sdc`` counted
them from a unit flop, so their hold figures and buffer counts are not
those of today's constraints. No row except the first two was made by
``make pnr``, and none of them has been run again on this revision.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size laid out
     - Cells after synthesis
     - Stage reached and figures
   * - ``thb_top_glue``
     - full
     - 164 (port buffers included)
     - passes: WC +977 / +67, BC +1,130 / +30 (setup / hold), 0 DRC, 0
       unrouted, 2 minutes, 0.9 GB
   * - ``thb_l2_adm``
     - full
     - 4,246
     - passes: WC +304 / 0, BC +822 / 0, 0 DRC, 0 unrouted, 17 minutes,
       2.3 GB. The zero hold slack is on the port-to-port paths, whose
       minimum delays meet exactly
   * - ``thb_l2_dq``
     - full
     - 33,896
     - *old constraints*, RTL before the issue stage: clock tree repair
       stopped at its buffer limit, setup -275 ps at ``m_cmd_dest``
   * - ``thb_l2_trk``
     - 8 trackers, 8 wait entries
     - 27,620
     - *old constraints*: global route WC +158 / +1, router stopped by the
       out-of-memory killer at 8.4 GB
   * - ``thb_l2_slice_maint``
     - 4 surfaces, 4 retry addresses
     - 30,996
     - *old constraints*: global route WC +228 / 0, router stopped at 7.1 GB
   * - ``thb_zdecomp``
     - lanes of pixel columns 7 and 15
     - 31,584
     - global route WC +449 / +66, BC +1,247 / +32. The router's first pass
       left 1,222 violations, and the out-of-memory killer stopped it at
       10.5 GB in the second
   * - ``thb_zcomp``
     - 1 input slot, 2 output buffers, 1 plane lane, 1 subtile
     - 148,093
     - clock tree synthesis: no setup violation, hold met after 9 buffers.
       Stopped in global route
   * - ``thb_l2_data``
     - 2-entry bank queues, 1-block side queues, 16 sets
     - 74,644
     - clock tree synthesis: no setup violation, hold met after 8,387
       buffers. Global route not finished
   * - ``thb_mif_core``
     - 8 data and 2 metadata slots, 16 IDs, 16 WBB entries
     - 75,601
     - clock tree synthesis: setup met after repair, hold met after 1,107
       buffers. Global route not finished
   * - ``thb_meta``
     - 16 sets, 4 trackers, 8 wait entries, 4 surfaces
     - 68,245
     - macro placement ended without a result
   * - ``thb_ras``
     - 8 error record queue entries
     - 33,724
     - *old constraints* (minimum delays 5% from the clock root): global
       route overflow of 8 tracks at the event input edge
   * - ``thb_l2_slice_err``
     - full
     - 49,391
     - *old constraints*: hold met after 8,142 buffers, stopped in global
       route when the constraints changed
   * - ``thb_l2_out``
     - full
     - 50,356
     - *old constraints*: stopped in clock tree synthesis with 6,533 hold
       endpoints when the constraints changed
   * - ``thb_l2_tag``, ``thb_l2_slice_amo``, ``thb_l2_slice_glue``
     - full (no layout size)
     - 77,319, 190,420, 80,301
     - not laid out. The slice's glue misses by 494 ps before placement
   * - ``thb_l1``
     - 8 MSHRs, 4 WCB entries, 2 port slots
     - 230,627
     - synthesis only
   * - ``thb_xbar``
     - 2 clusters, 2 slices
     - not synthesized
     - not laid out

Counting the port delays from a unit flop changed the hold repair most: at
clock tree synthesis the error path needed 8,142 hold buffers with the old
constraints, while the compressor needed 9 and the memory interface core
1,107 with today's.

CI Time
=======

Test Runner
-----------

The tests start first. Lint and the elaborations run beside them at the
lowest priority (``nice -n 19``), so they take only the core time that the
tests leave idle, and their results are printed after those of the tests.
The mutants run last, because their builds take the test builds' objects
from the compiler cache. Each step prints its wall time on a line
``time STEP N s``.

The test runner starts the largest builds first, the top-level test ahead
of the unit tests, and starts the runs of each test as soon as its own build
is done. Waiting runs start in the order of their tests' builds, so the
top-level runs, the longest, go ahead of unit runs that were ready sooner.
The top-level build takes one compile job per core, or one per 1 GB of free
memory where that is fewer. Unit builds keep two jobs each and run at a
lower priority (``nice -n 10``) than the top-level build and every run,
because a run's limit is in wall-clock time. Within a build the largest
generated files are compiled first. The top-level, crossbar and slice tests
are compiled at ``-O1``, except any generated file of more than 8 MB, which
stays at ``-O0``. No generated file of the present block is that large.
Every other test is compiled at ``-O0``. A mutant is built at the level of
its own test (Mutant Builds). One run is stopped after 600 s and then
fails. A finished test build keeps only its executable and ``make.log``
(``BUILD_KEEP=1`` keeps the whole folder), and a mutant folder keeps its
logs and result once the result is written (``MUTANTS_KEEP=1`` keeps the
copy and its build).

Every build of a clone, test or mutant, takes memory slots of 1 GB from a
pool of the host's total memory less 8 GB (``BUILD_RESERVE_GB``), which is
left for the runs, lint and the elaborations beside the builds. A build
takes one slot a compile job, or four for the top-level verilation, and
waits until it has them all. The figures behind the slots are given in the
following table. The top-level figures come from a ``make ci`` of a fresh
clone with every process timed by ``/usr/bin/time``, the slice figures from
``scripts/build_test.sh l2_slice`` with ``BUILD_JOBS=2`` and the compiler
cache off, and the last row from the kernel log of the out-of-memory kill.

.. list-table::
   :header-rows: 1

   * - Process
     - Peak memory
   * - Top-level verilation
     - 3.9 GB
   * - Slice verilation
     - 0.93 GB
   * - Largest compile job, top level at ``-O1``
     - 0.82 GB
   * - Largest compile job, slice at ``-O0`` and ``-O1``
     - 0.67 GB and 0.61 GB
   * - Slice compile job of the inlined testbench file (40 MB)
     - 5.4 GB when it was killed

A build whose verilator or compiler is killed by a signal, by the
out-of-memory killer for example, says so in its log and fails as
``BUILD FAILED NAME (compiler killed by a signal ...)``. A mutant whose
build ends that way is a no-build and fails the step, and a mutant build
stopped at its 900 s limit is reported as a time-out. On a fresh clone
with an empty compiler cache, ``make mutants JOBS=4`` took 38.7 minutes and
6,804 s of CPU time on the shared host at a load average of 10 to 17, with
no process above 0.92 GB and no out-of-memory kill, and ended with ``46
killed, 0 survived, 0 waived, 6 equivalent, 0 no-build``.

The elaboration of ``thb_top`` reads its units (``thb_l1``, ``thb_xbar``,
``thb_l2_slice`` and ``thb_ras``) as black boxes, because each of them is a
build of its own. It checks the top level's own logic, its hierarchy and the
drivers of every unit port in 12 s of CPU time and 1 GB, where the flattened
design took 12.6 minutes and 8.6 GB.

Lint
----

``make lint`` runs one Verilator pass (``--lint-only -Wall``) and one slang
pass on each of the 27 shipped builds. Its time is almost all in one of
them. Verilator's pass over ``thb_top`` took 98 s of CPU time alone, out of
about 120 s for the whole of ``make lint``, because Verilator still orders
and optimizes the whole flattened block (four slices, eight L1s and the
crossbar) to find combinational loops. Its slang pass takes about 1 s, and
Verilator's pass over ``thb_l2_slice``, the next largest, 24 s. Lowering the
optimization does not help. With ``-O0`` or ``-fno-dfg`` the pass took 55 s
and 82 s but reported circular logic that the optimized pass resolves (in
``thb_l2_tag_decide`` and ``thb_zcomp_region``), so lint would fail. No
other build covers a combinational loop through two units, because the
elaboration reads the units of ``thb_top`` as black boxes, so the pass is
kept whole.

The builds were started in the order of ``rtl/builds.txt``, which put the
``thb_top`` pass 23rd of 27. It then ran alone at the end, and in CI, where
lint runs at the lowest priority beside the tests, it waited for idle
cores the longest. ``scripts/lint.sh`` now starts the builds with the largest
sources first, so that pass starts at once, and still prints the results in
the order of ``rtl/builds.txt``. Every check and waiver is unchanged, and the
54 results were the same before and after. The following table gives the
wall times of ``make lint JOBS=2`` (``/usr/bin/time``) on the shared 8-core
host, whose load average is given with each run, so the figures vary with
the load more than with the change.

.. list-table::
   :header-rows: 1

   * - Run
     - Build order
     - Wall time
     - User CPU time
     - Load average
   * - 1
     - ``rtl/builds.txt``
     - 116 s
     - 120 s
     - about 6
   * - 2
     - largest first
     - 143 s
     - 136 s
     - about 22
   * - 3
     - ``rtl/builds.txt``
     - 151 s
     - 132 s
     - about 25
   * - 4
     - largest first
     - 135 s
     - 134 s
     - about 20
   * - 5
     - largest first
     - 87 s
     - 122 s
     - about 7

With two jobs the wall time cannot fall below that of the ``thb_top`` pass,
and the other 26 builds fit beside it on the second job. Runs 1 and 5 had
the lightest loads, and their difference (116 s against 87 s) is about the
time the builds ahead of the ``thb_top`` pass took before. In CI the change
ends lint sooner only where its last pass waited for a core. The 16.6 and
18.5 minutes of the rehearsals above are wall times at the lowest priority
beside the tests, not lint's own work, which is about 2 minutes of CPU time
and about 2% of the two-core CPU budget. No CI run was made after the change.

Top-Level Build
---------------

Verilator inlines every task and function at each of its calls unless told
otherwise. The top-level testbench runs all its phases from one initial
block, and each cluster wrapper (``core_load``, ``core_wait``, ``zb_write``
and the like) selects one of eight bus models with a case statement, so
every call received eight copies of the bus model's code. The phase groups
thus became one coroutine of 1.28 million lines, 126 MB of C++ in
``Vtb_top___024root__2.cpp``, and the depth run another of 30 MB. A
coroutine is not split across files, so each was one compile job at
``-O0``. The larger one took 21 minutes on a core of its own in the two-core
CI timing of ``b5dc93e``.

Every task of the top-level testbench and every function of four lines or
more carries the metacomment ``/*verilator no_inline_task*/`` as the first
line of its declarations. Each of them is then emitted once as a function of
its own, and Verilator places those functions in ordinary files. A new task
must carry the metacomment as well. Functions that an always block calls
stay inline, because Verilator orders clocked logic without looking into
calls that are not inlined. These are ``mem_read``, ``mem_chunk``,
``check_burst``, ``port_upper_compare``, ``core_bad``, ``core_text``,
``zb_bad``, ``zb_text`` and ``surface_of``. Verilator reports every task
that is not inlined and touches a module variable as ``IMPURE``. Its timing
scheduler does follow such calls from the initial process and its forks, so
``scripts/build_test.sh`` waives the warning.

The two builds are compared in the following table. The figures after the
change were measured with ``scripts/build_test.sh top build/ct/obj_new_j2`` and
``BUILD_JOBS=2`` on the shared host under a load of about 25, with the
compiler cache off and each compile timed by ``/usr/bin/time``. Those of
``b5dc93e`` are from the two-core CI timing (``taskset -c 0,1``) and from
the eight-core rehearsal of ``31195a3``, whose RTL and testbench are those
of ``b5dc93e``, because no top-level build slot was free for a second
build. The CPU time of ``b5dc93e`` adds its verilation and the compile
times of its two testbench files in those builds to the design files of the
new build, which hold the same code, and is therefore an estimate.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``b5dc93e``
     - Tasks not inlined
   * - Generated C++
     - 454 MB in 225 files
     - 294 MB in 228 files
   * - Largest file
     - 126 MB (testbench)
     - 5.4 MB (design)
   * - Largest testbench function
     - 126 MB
     - 0.49 MB (``measure_fill_latency``)
   * - Testbench files, compile CPU time
     - about 1,670 s at ``-O0`` (two files, 157 MB)
     - 70 s at ``-O1`` (nine files, 5.6 MB)
   * - Verilation, CPU time
     - 280 s
     - 241 s
   * - Build, CPU time
     - about 3,900 s
     - 2,246 s
   * - Build, wall time with ``BUILD_JOBS=2``
     - 43.2 min (two cores, beside the unit builds)
     - 43.1 min (shared host, load 25)
   * - Build, wall time with ``BUILD_JOBS=1``
     - about 65 min (sum)
     - about 38 min (sum)
   * - Executable
     - 52.8 MB
     - 25.1 MB

On two free cores the new build needs about 5 minutes of verilation and
2,000 s of compile CPU time shared by two jobs, so about 22 minutes, and no
compile is longer than one minute. The wall times with ``BUILD_JOBS=1`` are
the sums of the verilation and of every compile's CPU time, not a run of
their own.

The new build ran ``regs``, ``litmus`` (``+litmus_rounds=2``) and ``raw``
(``+traffic=150``) on seed 1 with the plusargs of ``dv/top/top/runs``, side
by side with the same runs of the rehearsal's executable. All
six passed. The logs of each pair are identical line for line, apart from the
source line of the closing ``$finish``, and equal to the rehearsal's own
logs. The runs took the CPU times in the following table. Their wall times
on the loaded host were four to six times as long and are not compared.

.. list-table::
   :header-rows: 1

   * - Run
     - ``b5dc93e``
     - Tasks not inlined
   * - ``regs``
     - 120.7 s
     - 123.5 s
   * - ``litmus``
     - 227.0 s
     - 230.0 s
   * - ``raw``
     - 408.3 s
     - 416.7 s

The runs take about 2% more CPU time with the tasks out of line. The
longest top-level run of the rehearsal, ``depth`` at 400 s, stays well inside
the 600 s limit with 2% more.

Slice Build
-----------

The slice testbench's case tasks were inlined into its one initial block,
which Verilator emitted as one coroutine of about 596,000 lines in a 40 MB
file. A changed design line renumbers temporaries in the class header, so
every slice mutant compiled that file again. Every case task now carries
``/*verilator no_inline_task*/`` like the top-level tasks, except
``case_staging_evict_queue``, whose backdoor writes design registers with
blocking assignments, which Verilator refuses in a task that is not inlined
(``BLKANDNBLK``). The largest generated file is now 3.6 MB, and the slice
test is compiled at ``-O1``. The following table gives the builds made with
``scripts/build_test.sh l2_slice`` and ``BUILD_JOBS=2`` with the compiler
cache off, on the shared host under a load of about 10, and run ``all``
with seed 1.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``-O0``
     - ``-O1``
   * - Verilation, CPU time
     - 66 s
     - 69 s
   * - Compile, CPU time
     - 320 s
     - 597 s
   * - Build, wall time
     - 315 s
     - 485 s
   * - Largest compile job
     - 0.67 GB
     - 0.61 GB
   * - Run ``all`` seed 1, CPU time
     - 168 s
     - 33 s

Every run of ``dv/unit/l2_slice/runs`` on seeds 1 to 3 gives the same log
at both levels apart from Verilator's timing lines, and the same verdict.
The 60 of those 66 runs that end with Verilator's report took 1,502 s of
CPU time at ``-O0`` and 328 s at ``-O1`` (the six known failing runs stop
before it), so ``-O1`` saves far more than the 280 s it adds to the build.
The slice mutants stay at ``-O0`` (Mutant Builds).

Every run of ``dv/unit/l2_slice/runs`` on seeds 1 to 3 was run with the
tasks inlined and out of line, both at ``-O0``. All 69 verdicts are the
same, and the logs of the 21 labelled runs match line for line apart from
the source lines of ``$finish`` and ``$stop``. The three runs of ``all``
pass with both builds, but their logs differ from the compressed-fill case
on, in the codes the blocks reached, the decoder rate (4.05 against 4.08
cycles a block with seed 1, 4.11 against 4.00 with seed 2 and 4.03
against 4.02 with seed 3, against a target of 4), the fast-clear cycle
counts and the totals of the random traffic. The same difference appears
with ``+verilator+rand+reset+0``, so it does not come from random initial
values. Its cause has not been found.

Mutant Builds
-------------

A mutant's copy is verilated again and compiled with the compiler cache,
so its CPU time depends on how many generated files its line changes. For a
slice row, verilation takes about 45 to 55 s of CPU time. Every generated
file of the slice is compiled with the precompiled header, which includes
the symbol table header and with it the class header of the flattened
slice. The data-flow optimizer names its temporaries
(``__VdfgRegularize_...``) by a count over the whole slice, and they are
members of that class. A line that adds or removes one such temporary
renumbers the rest, changes the class header and the precompiled header,
and then every file misses. Other lines change one or a few files. The
following table gives the cache misses of each slice row (of 143 compiles,
from ``CCACHE_LOGFILE``), after ``scripts/build_test.sh l2_slice`` at
``-O1`` had filled an empty cache.

.. list-table::
   :header-rows: 1

   * - Rows
     - Class header
     - Misses at ``-O1``
     - Misses at ``-O0``
   * - 26, 28, 30, 43, 56
     - unchanged
     - 0 to 4
     - 101 and 102 for rows 26 and 28, which started together, then 1 to 3
   * - 29, 47, 48, 49, 50, 51
     - renumbered
     - 102 to 139
     - 97 to 140

At ``-O0`` only the files of the slow list, which both levels compile at
``-O0``, can hit the objects of the slice test. A row whose class header is
unchanged then hits the objects of an earlier ``-O0`` row only once that
build has finished, so the first rows that start together miss. The two
runs shared one cache, so the second build of a row with a renumbered
header took its slow files from the first. Weighting the misses at ``-O1``
by the compile times of the Slice Build table (597 s against 320 s), the
``-O1`` builds would take about 20% more compile time than the ``-O0``
builds, and the measured CPU time agrees, so the slice mutants stay at
``-O0``. The following table gives the CPU time of the eleven slice rows (user and system, ``/usr/bin/time``) on
the shared host.

.. list-table::
   :header-rows: 1

   * - Command
     - CPU time
     - Rows killed
   * - ``scripts/mutant_run.sh -j 2`` with the slice rows, ``-O0``
     - 2,378 s
     - 10, row 50 stopped at the 900 s build limit
   * - the same with ``-j 1``, the runner changed to build them at ``-O1``
     - 2,889 s
     - 11

A verilation of the slice with ``-fno-dfg`` gives 175 files, and row 29
then changes two of them and leaves the class header as it was. Slice
mutants built that way at ``-O0`` would miss about once a row after the
first builds. That is an estimate, because no mutant has been compiled or
run with ``-fno-dfg``.

Disk Footprint
--------------

The following table gives the size (``du``) of each piece of ``make ci``
that was measured, from an empty ``build/`` and its own compiler cache, with
``scripts/build_test.sh`` and ``scripts/mutant_run.sh``. The precompiled
headers (two in each build of more than one file) take most of a build
folder.

.. list-table::
   :header-rows: 1

   * - Piece
     - Whole
     - Kept once finished
   * - ``common_fifo`` test build, one generated file
     - 4.2 MB
     - 1.0 MB
   * - Other unit test builds, 23
     - 3.5 MB (one generated file) to 242 MB (``l1``)
     - 0.9 MB to 5.9 MB, 51 MB in all
   * - Slice test build (``-O1``)
     - 348 MB: 208 MB precompiled headers, 89 MB C++, 35 MB objects
     - 11.5 MB
   * - Top-level test build (``-O1``)
     - 861 MB: 396 MB precompiled headers, 330 MB C++, 88 MB objects
     - 29 MB
   * - Compiler cache after the slice test build
     - 44 MB
     - 44 MB
   * - Compiler cache growth for each unit test build of more than one file
     - 22 MB to 51 MB
     - the same
   * - Mutant copy of ``rtl`` and ``dv``
     - 4.2 MB
     - none
   * - One slice mutant folder
     - 426 MB at ``-O0``, 352 MB at ``-O1``
     - its logs and result, under 0.1 MB
   * - Every test build folder
     - 4.5 GB
     - 92 MB
   * - The eleven slice mutant folders
     - 4.7 GB
     - under 1 MB
   * - The 52 mutant folders, estimated from the test build folders
     - about 12 GB
     - under 1 MB

Before the change every mutant folder kept its copy and build, and every
test folder its build, so ``make ci`` left about 17 GB in ``build/``
besides the cache. Now a finished build
leaves only its executable, and a mutant folder is emptied once its result
is written, so the peak is set by the builds in progress (the top-level
build beside the unit builds, or ``JOBS`` mutant builds of up to 426 MB)
and by the compiler cache. The cache held 946 MB after every test build and both runs of the slice
mutants above, which stored them at both levels, and its bound is 2 GB (``CCACHE_MAXSIZE``). No ``make ci`` has been run with the change,
so its printed peak is not known.

Measured Times
--------------

``.ci/run`` must finish within 90 minutes on two cores. Both two-core figures
below were measured on fresh clones under ``taskset -c 0,1`` on the shared
eight-core host, run as root with an empty home folder, while other work ran
on its other six cores. Commit ``ba9342c`` is the block before the changes
above, and commit ``7a2cc74`` carries them. On ``7a2cc74``, ``.ci/run`` took
64.1 minutes and ended with ``187 passed, 0 failed`` and six known failing
runs. On ``ba9342c`` it took 105.4 minutes and ended with 186 passed, one
failed and six known failing runs. The failure was ``top.atomic``, stopped
at the 600 s limit at its earlier length of 300 requests a cluster. The
pieces took the times listed below.

.. list-table::
   :header-rows: 1

   * - Piece
     - ``ba9342c``
     - ``7a2cc74``
   * - installation, with ``lint`` on ``ba9342c``
     - 3.4 min
     - 0.2 min
   * - ``test``
     - 69.4 min
     - 48.3 min
   * - the top-level build, within ``test``
     - 45.3 min
     - 26.8 min
   * - the ten top-level runs, added up (one core each)
     - 41.8 min
     - 19.3 min
   * - ``lint``, beside the tests
     - none
     - 49.0 min
   * - ``elab``
     - 15.8 min
     - 2.6 min
   * - ``mutants`` (40 rows then)
     - 16.9 min
     - 12.5 min
   * - ``.ci/run`` in all
     - 105.4 min
     - 64.1 min


On ``7a2cc74`` lint ended 38 s after the tests, and the elaborations, which
follow it, then ran on their own. The top-level runs took less time, most
likely because the unit builds, now at a lower priority, no longer took part
of their cores.

On eight cores, ``.ci/run`` took 22.7 minutes on a fresh clone of commit
``4703bb9``, with the host otherwise idle. On a fresh clone of the block
landed as ``4ce748b``, before its last documentation, mutant-line and lint-waiver commits,
it took 31 minutes while a synthesis run of the full block shared the host:
``test`` 28.2 minutes (the top-level build 20.3 minutes, the longest
top-level run, ``maint_cmds``, 392 s), ``elab`` 12.1 minutes beside the tests
and ``mutants`` 2.9 minutes. Its lint step stopped at once on a banner line of
the waiver file that Verilator read as a directive, and two mutant rows
named lines that the new banners had moved by one. Both are fixed, ``make
lint`` then passed on its own, and the two mutants were run again and
killed. The fourteen top-level runs now add up to 31.9 minutes on one core
each, against 19.3 minutes for the ten runs of ``7a2cc74``. Adding half the
difference to the 64.1 minutes of ``7a2cc74`` gives about 71 minutes on two
cores. That is an estimate, because that block was not timed on two cores.

The last rehearsal of ``.ci/run``, on a fresh clone of ``7d080ff`` on the
idle eight-core host with an empty home folder and compiler cache, took
25.7 minutes and 10,679 s of CPU time (user and system, ``/usr/bin/time``),
and ended with ``307 passed, 0 failed`` and nine known failing runs.
``test`` took 820 s, ``lint`` 388 s and ``elab`` 442 s beside it,
``mutants`` 599 s, ``mutant-proofs`` 89 s and ``formal`` 112 s, and
``build/`` peaked at 3,640 MB, 997 MB of it the compiler cache. On two
fully used cores the CPU time gives about 89 minutes, an estimate. The
rehearsal of ``1ff0f40`` before it, whose RTL differs only in how two
units build their transit error records, took 23.5 minutes and 9,692 s.

An earlier rehearsal of ``.ci/run``, on a fresh clone of an earlier block on
the eight-core host with no other work and an empty home folder, took 28.5
minutes and ended with ``234 passed, 0 failed`` and five known failing runs
(``top.depth``, ``top.errors`` and seeds 1 to 3 of
``l2_slice.managed_double``). ``test`` took 17.9 minutes, of which the
top-level build took 8.8, against 23.7 in the rehearsal before the
testbench's tasks were kept out of line. The longest top-level runs at
``-O1`` were ``maint_cmds`` (437 s), ``depth`` (372 s) and ``atomic``
(276 s). ``lint`` took 16.6 minutes and ``elab`` 2.0 minutes beside the
tests, and ``mutants`` 9.9 minutes for 52 rows (``46 killed, 0 survived, 0
waived, 6 equivalent``). The run used 12,091 s of CPU time (user and
system, ``/usr/bin/time``), which on two fully used cores is about 101
minutes.

A second rehearsal, after the proofs of the equivalent mutant rows joined
``make ci``, took 34.1 minutes and ended with ``242 passed, 0 failed``:
``test`` 20.5 minutes, ``lint`` 18.5 and ``elab`` 1.6 minutes beside the
tests, ``mutants`` 9.9 minutes and ``mutant-proofs`` 3.6 minutes, with
13,100 s of CPU time, about 109 minutes on two fully used cores.

The rehearsal before these, of ``b5dc93e``, took 40.6 minutes with ``test``
30.9 minutes (the top-level build 23.7), ``lint`` 11.8 and ``elab`` 2.2
minutes beside the tests, and ``mutants`` 9.6 minutes.

Two timings of the present block under ``taskset -c 0,1`` were started on the
same host while six other cores ran builds of other work. The first lost its
top-level compile to the out-of-memory killer. The second was stopped after
40 minutes, because its top-level build had the memory for only one compile
job and a slice run reached the 600 s limit, so its time would not have
stood for a two-core machine. The present block therefore has no two-core
figure.

A two-core timing of ``b5dc93e`` under ``taskset -c 0,1``, made while the
other six cores were fully loaded, spent 86.8 minutes in ``test``, of which
the top-level build took 43.2 minutes. ``lint`` and ``elab`` took 78 and
10.2 minutes beside it at the lowest priority, and ``mutants`` (45 rows)
37.4 minutes. ``.ci/run`` passed in 125.7 minutes in all (``216 passed, 0
failed`` and the two known failing runs) with 13,187 s of CPU time
(``/usr/bin/time``, user and system). The load on the host stretched every
step, so this is an upper figure for that block, but it is above both the
90-minute aim and the 120-minute limit.

The two-core time of the present block is estimated from the CPU time of
each step, as the following table shows. The top-level build, ``lint`` and
``elab`` were measured with ``/usr/bin/time`` (``BUILD_JOBS=2`` and
``JOBS=2``). The other steps are the sums of the wall times of their builds,
runs and mutant rows in the rehearsal on the quiet eight-core host. Each run
and mutant row uses one thread, so its wall time there stands for its CPU
time. A unit build uses two compile jobs, so its CPU time can be up to twice
the figure given.

.. list-table::
   :header-rows: 1

   * - Step
     - CPU time
     - Share
   * - Top-level build
     - 2,246 s (about 3,900 s on ``b5dc93e``)
     - 18%
   * - Unit builds, 23
     - at least 1,752 s
     - 14%
   * - Top-level runs, 14
     - 2,457 s
     - 20%
   * - Unit runs, 78
     - 1,072 s
     - 9%
   * - ``lint``
     - 229 s
     - 2%
   * - ``elab``
     - 185 s
     - 1%
   * - ``mutants``, 45 rows
     - 4,435 s
     - 36%
   * - Sum
     - about 12,400 s
     - 100%

Shared by two cores, the sum gives about 103 minutes for the present block
and about 117 minutes for ``b5dc93e``, so the change takes about 14 minutes
off the two-core time but leaves it above the 90-minute limit. The
``mutants`` step is now the largest. Its ten ``l2_slice`` rows rebuild the
slice test at ``-O0`` with one compile job and run it, and six of them took
about 480 s each. The top-level runs and the top-level build follow. In the
two-core timing the fourteen top-level runs took 42% longer in all than in
the rehearsal, because of the load on the host.
