# Thornbury-L2

Thornbury-L2 is a scoped-coherence GPU cache hierarchy in Verilog-2005: eight
32 KB L1 data caches with scope and fence units, an 8 by 4 crossbar, a 4 MB
16-way L2 in four slices with 128 trackers each, a metadata cache and
lossless depth compression at the memory side, behind four 512-bit AXI ports
and an APB4 RAS port, on one 480 MHz clock (ASAP7).

The block is under construction. The units below that are marked built have
their own tests in `make ci`. The top level runs under its own test
`top`, whose runs are listed below with their state, and
`doc/known_issues.rst` lists every failing run, missed target and feature not
yet built.

```
   cluster 0..7                                          memory port 0..3
  s_core   s_zb                                               m_axi
    |       |                                                   ^
 +--v-------v--+     +-----------+     +----------------------+ |
 | thb_l1      |     | thb_xbar  |     | thb_l2_slice x4      | |
 |  scope unit |<===>|  8 x 4    |<===>|  tag pipe, trackers  |-+
 |  WCB, MSHRs | req |  credited | req |  data array, scrub   |
 +-------------+ wd  |  VOQs     | wd  |  zcomp, zdecomp      |
      x8         rsp |  alloc    | rsp |  memory interface    |
                 ack +-----------+ ack +----------^-----------+
                                                  |
                          s_apb --> thb_ras ------+--> irq
```

## Status

| Unit | State | Checked by |
|------|-------|------------|
| Shared definitions, interface datasheet, register header | written | review |
| Common blocks (FIFOs, arbiter, credit counter, SECDED, parity, RAM wrappers) | built | unit tests, lint, elab, mutants |
| Scope protocol model, L2 tag pipeline model | checked, no error; planted faults caught | `make model` |
| Crossbar `thb_xbar` | built | unit test, lint, elab, mutants |
| L2 data array `thb_l2_data`, scrubber `thb_l2_scrub` | built | unit tests, slice test, lint, elab, mutants |
| L1 data cache `thb_l1` with scope and fence unit `thb_scope` | built | unit test with the scope-model cases, lint, elab, mutants |
| L2 slice: tag pipeline `thb_l2_tag`, trackers `thb_l2_trk`, managed way pairs, compressed fills and evictions, slice `thb_l2_slice` with atomics `thb_l2_slice_amo`, maintenance and scrubber `thb_l2_slice_maint`, quarantine `thb_l2_quar` and `thb_l2_qgate`, error event queue `thb_l2_evq`, double-bit tag actions, poison from raw fills, quarantine checks of writes and atomics, refetch of clean sectors with a double-bit word, decompress in place | built | slice test with the tag-model cases, unit tests of the queue and the table, lint, elab, mutants |
| Surface table and metadata cache `thb_meta` | built | unit test, slice test, lint, elab, mutants |
| Memory interface and write-back buffer `thb_mif_core` (retry, timeout and AXI5 atomics included) | built | unit test, lint, elab, mutants |
| L2 atomic unit `thb_l2_atomic` | built | unit test, lint, elab, mutants |
| Maintenance engine `thb_l2_maint` | built | unit test, slice test, lint, elab, mutants |
| Depth compressor `thb_zcomp`, decompressor `thb_zdecomp` | built | reference-codec tests, round trip, slice test, lint, elab, mutants |
| RAS unit `thb_ras` | built | unit test, lint, elab, mutants |
| Top level `thb_top` | built | top-level test `top` (runs below), lint, elab |
| Reference model, cluster, back-end, AXI memory and APB models | written | model self-test `ref_model`, top-level test |

The top-level test is built once and run once for each line of
`dv/top/top/runs`. Its state on seed 1 is listed below.

| Run | Plus-arguments | State on seed 1 |
|-----|----------------|-----------------|
| `raw` | `+group=raw +traffic=150` | passes |
| `targets` | `+group=targets` | passes, figures below |
| `litmus` | `+group=litmus +litmus_rounds=2` | passes; four rounds (the default) also passed once |
| `atomic` | `+group=atomic +traffic=50` | passes |
| `maint` | `+group=maint +traffic=150` | passes |
| `depth` | `+group=depth +depth_pressure=8192` | known failure: the round trip passes, with every block stored with the reference codec's code and read back exactly; the fill-latency and codec-rate figures miss, and the three metadata-miss and timeout cases fail (32 checks) |
| `regs` | `+group=regs` | passes |
| `errors` | `+group=errors +injections=24` | known failure: the directed cases pass; the first round of random injections runs to its checks, where three of 24 injections (two in metadata, one of kind 11) have no error record |
| `scrub` | `+group=scrub` | passes: 16 of 16 injected words corrected, each with its record |
| `resets` | `+group=resets +traffic=150` | passes |
| `maint_cmds` | `+group=maint_cmds` | passes: flush and invalidate by range and whole, fast clear and decompress in place during random traffic from every cluster and back end, with the memory image compared after each command |
| `litmus_delays` | `+group=litmus +litmus_rounds=2 +litmus_delays` | passes: every pattern at every scope and memory type, random delays on every port |
| `release_race` | `+group=release_race` | passes (seeds 1 and 2): a system-scope release and an agent-scope atomic on one line, 0 to 5 cycles apart, on agent-coherent and system-coherent pages |
| `hazards` | `+group=hazards` | known failure: five of the seven directed hazard cases pass; the atomic timeout (a store-release to the quarantined line is acknowledged) and the poisoned sector (a clean chunk of the line gets an error) cases failed on seed 1, and their fixes pass the slice test but have not been run at the top level |

CI runs seed 1 of each line. Its random phases are shorter than the
defaults (4,000, 3,000, 1,500 and 600 requests per cluster), with the same
seeds and checks. The test plan gives the length of each run in CI and by
default.

## Measured results

Each figure below was printed by the named test, run by `make test`.

| Figure | Target | Measured | Test |
|--------|--------|----------|------|
| L1 hit, cluster request to response, at the block's ports | at most 8 cycles | 6 | `top.targets` |
| Unloaded L2 hit, cluster request to first data beat, worst slice | at most 36 cycles | 31 | `top.targets` |
| Aggregate L2 hit bandwidth, eight clusters streaming reads across the slices | at least 230.4 bytes a cycle (90% of 256) | 244.9 | `top.targets` |
| L1 hit, acceptance to response, at the cluster port of the L1 | at most 8 cycles | 6 | `l1` |
| Crossbar latency, request and response, idle | at most 2 cycles each way | 2 and 2 | `xbar` |
| Response beats per slice per cycle, every queue busy | at least 90% | 99.86% to 99.92% | `xbar` |
| L2 data array read bandwidth, hit stream | 64 bytes a cycle | 64.00 | `l2_data` |
| L2 data array read latency | 4 cycles (plan) | 4 | `l2_data` |
| L2 slice hit bandwidth, eight clusters streaming 64-byte reads | 64 bytes a cycle | 64.0 | `l2_slice` |
| Tag accesses for a line read miss | at most 3 | 3 | `l2_slice` |
| Tag accesses for a managed block read miss | at most 3 | 4 (missed) | `l2_slice` |
| Compressed (P1_8X8, D16) against raw fill at the slice, first response beat | at most 12 cycles slower | 11 slower, 102 against 91 cycles, seed 1 | `l2_slice` |
| Decompressor rate at the slice, every depth read missing | one block every 4 cycles | 4.00 cycles a block on seed 1 | `l2_slice` |
| Decompressor rate at the slice, every depth read missing, depth run | one block every 4 cycles | 4.49 cycles a block on seed 1 (missed) | `l2_slice.depth` |
| Compressor rate at the slice, write-backs of a flush all | one block every 4 cycles | 13.37 cycles a block on seed 1 (missed) | `l2_slice.depth` |
| Compressed against raw fill at the slice, every code of every format, first response beat, seed 1 | at most 12 cycles slower | RAW 10, one- and two-beat codes 11 and 12, OFS16 13, D16 OFS12 14 (missed) | `l2_slice.depth` |
| Compressed against raw fill at the cluster port, worst code, seed 1, before the decoder took whole blocks | at most 12 cycles slower | 21 slower, D16 OFS12 (missed) | `top.depth` |
| Decompressor and compressor rate at the memory port, every depth access missing, seed 1 | 0.25 blocks a cycle per slice | 0.081 to 0.087, and 0.050 (missed) | `top.depth` |
| Reset to `init_done`, slice | within 1,024 cycles | 513 | `l2_slice` |
| L2 atomics to different lines, unloaded array | one a cycle | 1.000 | `l2_atomic` |
| Memory reads in flight per slice, line stream | at least 96 | 126 on average, 128 at most | `mif` |
| Memory read bandwidth per slice | 64 bytes a cycle | 64.00 | `mif` |
| Compressor throughput, every format, back to back | one block every 4 cycles | 0.2500 blocks a cycle | `zcomp` |
| Decompressor throughput, every code and format | one block every 4 cycles | 0.2500 blocks a cycle | `zdecomp` |
| Decompressor first beat after a whole block is taken, every code and format, seed 1 | at most 9 cycles | 5 | `zdecomp` |
| Compressed size of 18 rasterized surfaces against raw, seed 1 | none | 52.4% | `zcodec_rt` |

The three figures at the block's ports were printed on seed 1. The
bandwidth figure moves 1,048,576 bytes and varies by a few bytes a cycle
between revisions. The compressed-fill and codec-rate targets at the cluster
port were printed by `top.depth`, which does not pass yet, before the
decoder took whole blocks and RAW blocks passed it, and have not been taken
since. They miss their targets and are listed in the known issues.

## Synthesis

`make synth` runs the stock OpenROAD flow on ASAP7 for each unit in
`SYNTH_UNITS`, through synthesis and the first floorplan step, with the
settings in `syn/config.mk` and the constraints in `syn/thb.sdc`. Each unit
runs under `syn/run_unit.sh`, which stops it after `SYNTH_LIMIT` minutes (120
unless given) or when the resident memory of its processes passes
`SYNTH_MAX_RSS` kB (9,000,000 unless given), and writes the peak to
`UNIT.rss` in the work folder. It then prints the summary of
`syn/report.sh`, which gives the cell count, the macro count and
the worst setup slack of each unit after synthesis and after floorplan. A
figure that the flow did not produce is printed as `missing`, and the report
then exits with an error. Slack is the worst setup slack at the slow corner
(RVT SS, 0.63 V, 100 C) against the 2083 ps clock. It is taken before
placement, so the clock is ideal and wires have no parasitics. Paths from
`rst_n` are left out, because the reset net is buffered only at placement.

A unit that is not a shipped build is run with its file list named, for
example `make synth SYNTH_UNITS=thb_l2_trk_pool THB_LISTS=rtl/l2_slice.f`.
Every unit is flattened except the crossbar, the L1 and the full
`thb_top`, which are synthesized with their hierarchy kept
(`SYNTH_HIERARCHICAL = 1`). ABC then maps each of the crossbar's 73
queues, RAMs, ends and channels as a module of its own. Flat, an earlier
crossbar with a RAM per queue ran for 67 minutes in ABC with the stock speed
script and was stopped, and the stock area script (`ABC_AREA=1`) was killed
by the out-of-memory killer at 9.4 GB. No logic is optimized across a kept
module boundary, and no net that crosses one is buffered before placement.

The full block is synthesized bottom-up by `make synth SYNTH_UNITS=thb_top`
(also `make synth-top`), through `syn/top.sh`. Each unit that `thb_top`
instantiates (`SYNTH_TOP_UNITS`: the L1, the crossbar, the L2 slice and the
RAS unit) is run once as above, into the same work folder, unless the folder
already holds its floorplan or the record of a stopped run (`UNIT.rss`), or
`SYNTH_TOP_RUN=0` is given. OpenROAD writes a timing model in Liberty form of
each unit result after synthesis and after floorplan (`syn/model.tcl`). The
top level is then synthesized with the four units as black boxes
(`SYNTH_BLACKBOXES`), which leaves 63 cells of glue, and OpenSTA times it with
the unit models (`syn/top_slack.tcl`). A unit without a result is linked as a
cell with its ports and no timing arcs (`syn/shell_lib.py`), so no path into
or out of it is timed. The summary counts the cells and macros of each unit
once per instance (eight L1s and four slices) and gives the worst slack over
the units and the top level. The slice is synthesized with `SLICE_ID` 0 and
stands for all four. The top level is timed without input delays, because
OpenSTA had not finished a search from the input delays of the top level's
ports after four minutes, where it takes seven seconds without them. Every
input of `thb_top` feeds a unit port, which is timed against the input delay
in that unit's own run, so the top level adds the paths between units and
from units to the outputs.

The results are listed in the following table, with the command that
measured each. Every figure was printed by `syn/report.sh` after the flow
steps of `make synth` on a shared 8-core host, whose load sets the run
times. Units given a work folder (`SYNTH_WORK`) ran side by side, up to
three flow runs at once, and the others one at a time. The cell counts are
those after synthesis.

| Unit | Command | Cells | Macros | Slack after synthesis | Slack after floorplan | Synthesis time | Floorplan time |
|------|---------|------:|-------:|----------------------:|----------------------:|---------------:|---------------:|
| `thb_ras` | `make synth SYNTH_UNITS=thb_ras` | 45,131 | 0 | +787 ps | +787 ps | 24.7 min | 6.8 min |
| `thb_l2_trk_pool` | `make synth SYNTH_UNITS=thb_l2_trk_pool THB_LISTS=rtl/l2_slice.f` | 53,222 | 0 | +456 ps | +456 ps | 5.0 min | 0.5 min |
| `thb_zcomp` | `make synth SYNTH_UNITS=thb_zcomp ABC_AREA=1` | 294,244 | 0 | +743 ps | not run | 32.2 min | not run |
| `thb_xbar`, hierarchical | `make synth SYNTH_UNITS=thb_xbar` | 478,322 | 140 | +335 ps | +335 ps | 16.9 min | 18.6 min |
| `thb_l2_tag` | `make synth SYNTH_UNITS=thb_l2_tag THB_LISTS=rtl/l2_slice.f SYNTH_WORK=$PWD/build/synth_thb_l2_tag` | 61,077 | 68 | +51 ps | +51 ps | 77.7 min | 2.5 min |
| `thb_l2_out` | `make synth SYNTH_UNITS=thb_l2_out THB_LISTS=rtl/l2_slice.f SYNTH_WORK=$PWD/build/synth_thb_l2_out` | 20,325 | 9 | +620 ps | +620 ps | 1.7 min | 0.7 min |
| `thb_l2_data` | `make synth SYNTH_UNITS=thb_l2_data SYNTH_WORK=$PWD/build/synth_thb_l2_data` | 96,889 | 128 | +928 ps | +928 ps | 5.7 min | 3.6 min |
| `thb_zdecomp` | `make synth SYNTH_UNITS=thb_zdecomp SYNTH_WORK=$PWD/build/synth_thb_zdecomp` | 137,292 | 0 | +906 ps | +906 ps | 35.9 min | 2.4 min |
| `thb_l1`, hierarchical, before the buffer RAM and the file split | `make synth SYNTH_UNITS=thb_l1 SYNTH_WORK=$PWD/build/synth_thb_l1` | 396,254 | 81 | -1,947 ps | stopped | 80.1 min | stopped |
| `thb_l1`, hierarchical, install line copied per fill buffer | `make synth SYNTH_UNITS=thb_l1 SYNTH_LIMIT=100` | 312,162 | 93 | -2,711 ps | stopped | 34.1 min | stopped |
| `thb_l1`, hierarchical, read enable and write set from flops | `make synth SYNTH_UNITS=thb_l1 SYNTH_LIMIT=70 SYNTH_MAX_RSS=7000000` | 312,468 | 93 | -542 ps | stopped | 28.2 min | stopped at 27 min |
| `thb_l1`, hierarchical, write chunk and read address from flops, merge-full flag by AND-OR | `make synth SYNTH_UNITS=thb_l1 SYNTH_LIMIT=70 SYNTH_MAX_RSS=7000000` | 312,735 | 93 | -227 ps | -30 ps | 30.6 min | 29.3 min |
| `thb_l1`, hierarchical, WCB flags by AND-OR | `make synth SYNTH_UNITS=thb_l1 SYNTH_LIMIT=70 SYNTH_MAX_RSS=7000000` | 316,733 | 93 | +357 ps | +364 ps | 17.3 min | 9.3 min |
| `thb_l1_wcb`, data in flops (earlier design) | `make synth SYNTH_UNITS=thb_l1_wcb THB_LISTS=rtl/l1.f` | 122,734 | 0 | +586 ps | +586 ps | 8.0 min | 1.0 min |
| `thb_l1_wcb`, data in a RAM | `make synth SYNTH_UNITS=thb_l1_wcb THB_LISTS=rtl/l1.f` | 37,440 | 12 | +544 ps | +544 ps | 3.0 min | 0.5 min |
| `thb_top`, hierarchical | `make synth SYNTH_UNITS=thb_top SYNTH_LIMIT=56m` | stopped | stopped | stopped | not run | stopped at 56 min | not run |

The tracker pool counts its idle wait entries from the five entries that can
free in a cycle, instead of summing the free flags of all 64. Its idle count
register has +1,146 ps of slack after floorplan (+743 ps with the full sum).
The crossbar's queues of one port share a one-read one-write RAM, which
takes it from 800 macros to 140. Its worst path runs from the read flag of
a response queue through the allocator to the read address of another
slice's response RAM.

The tag pipeline met the clock by 21 ps, on paths from the decide stage's
operation register `d_op_reg` to the allocation fields sent to the trackers
(`cmd_alloc_info`). A quarter of each was a chain of buffers on the D
stage's bypass select, the match of its set with the W stage's set, which
chooses between the 720 bits of the row read and the row written. The match
is now compared a cycle early, in C, and held in one kept register per way
and one for the set word. After floorplan the paths from `d_op_reg` then
have +640 ps of slack and those to `cmd_alloc_info` +156 ps. The worst paths
(+51 ps) start at the W stage's valid register `w_valid_reg`, which still
gates every bypass select, and end at the WBB allocation address.

Each of the decompressor's 32 lanes keeps its own copy of the beat select
and the block mode. The copies sit in one module instance a lane, and a
`keep` attribute on the block that loads them stops the flow from merging
the identical registers once the design is flattened. The netlist holds
410 lane control flops, 32 copies of each beat select and mode bit but the
last mode bit, and the worst path (+906 ps) now starts at the control
register of lane 5 and ends in lane 5. Before, with the copies
merged, it started at lane 19 and ended in lane 3.

The L1 gets through the first Yosys step in 12 s. Flat, it was stopped by a
60-minute limit after 55 minutes in ABC, on a netlist of 179,662 nodes, so
it is synthesized with its hierarchy kept. The first hierarchical run failed
the clock by 1,947 ps. On its worst paths one 1x AND-OR gate drove the
array's write set (`arr_data_wr_set`) to 74 loads in another module,
because ABC maps each kept module without the load outside it and nothing
buffers a net before placement. Every array control that drives many RAM
pins now comes straight from a flop: the read enable, set and chunk, and the
write set and chunk, which are chosen a stage early. The decide stage takes
the merge-full flag of the open MSHR and the full and new-wavefront flags of
the open WCB entry by an AND-OR of the one-hot open vector, instead of
through an index encoder and a select. The L1 now meets the clock by 357 ps
after synthesis and by 364 ps after floorplan. Its worst paths run from the
decide stage's request register (`d_req`) through the compare with the
previous cycle's allocations and the replay decision to the send queue. The
last three L1 runs in the table were made on the loaded host, the second and
third partly side by side, and the floorplan step of the first was stopped
by hand after 27 minutes to free memory.

The L1's write-combining buffer then held its 16 lines of 1,024 bits in
flops, a quarter of the L1's cells. Its data now sits in a RAM wrapper with a
read-modify-write merge. Synthesized alone, the buffer went from 122,734
cells and 16,240 um² to 37,440 cells and 12 register-file macros in
5,912 um² (989 um² of them macros), with its worst path, from `write_index`
to `write_full`, unchanged in kind. The two runs were made side by side, so
their times are not those of one run alone.

The full `thb_top` was run once with its hierarchy kept and a 56-minute
limit. The first Yosys step (slang frontend and cleanup) took 15.4 minutes
with a peak of 3.5 GB. The limit then stopped the synthesis step after 40
minutes in its coarse passes, before the hierarchy was chosen and before
ABC, at 2.1 GB.

A second run (`make synth SYNTH_UNITS=thb_top SYNTH_LIMIT=215m`) shows that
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
flattening keeps any module named in `SYNTH_KEEP_MODULES`, so a flat run
that names the modules to keep would avoid the second run. That has not
been tried. The slang frontend names each module after its instance path
(for example `thb_l1_pipe$thb_l1.u_pipe`), and the list would use those
names.

The L2 data array and the response port (`thb_l2_out`) meet the clock with
more than 600 ps to spare. The memory interface core (`make synth
SYNTH_UNITS=thb_mif_core SYNTH_LIMIT=17m`) was stopped by its limit six
minutes into ABC, and the trackers (`make synth SYNTH_UNITS=thb_l2_trk
THB_LISTS=rtl/l2_slice.f SYNTH_LIMIT=9m`) in their coarse passes, both
started late beside other runs. They and the slice as a whole have no
timing result.

## Test command

```
make ci
```

`make ci` runs `lint` (Verilator `-Wall` and slang on each shipped build),
`test` (every unit test and every run of the top-level test, fixed seeds,
assertions on, random initial state),
`elab` (Yosys checks for latches, loops, undriven and multiply driven nets)
and `mutants` (one-line faults from `dv/mutants/mutants.tsv`), and ends with
a line `N passed, N failed`. `.ci/run` installs what it needs and runs
`make ci`. Test and mutant builds share a compiler cache (Debian package
`ccache`) in `build/ccache`, so a mutant build compiles only the one or two
C++ files that its change alters. `make model` runs the Murphi protocol
models with rumur (Debian package `rumur`) outside CI.

The tests start first. Lint and the elaborations run beside them at the
lowest priority (`nice -n 19`), so they take only the core time that the
tests leave idle, and their results are printed after those of the tests.
The mutants run last, because their builds take the test builds' objects
from the compiler cache. Each step prints its wall time on a line
`time STEP N s`.

The test runner starts the largest builds first, the top-level test ahead
of the unit tests, and starts the runs of each test as soon as its own build
is done. The top-level build takes one compile job per core, or one per 2 GB
of free memory where that is fewer. Unit builds keep two jobs each and run
at a lower priority (`nice -n 10`) than the top-level build and every run,
because a run's limit is in wall-clock time. Within a build the largest
generated files are compiled first. The top-level test and the crossbar test
are compiled at `-O1`, except the two files that hold the top-level
testbench's initial blocks, which stay at `-O0`. Every other test is
compiled at `-O0`. One run is stopped after 600 s and then fails.

The elaboration of `thb_top` reads its units (`thb_l1`, `thb_xbar`,
`thb_l2_slice` and `thb_ras`) as black boxes, because each of them is a
build of its own. It checks the top level's own logic, its hierarchy and the
drivers of every unit port in 12 s of CPU time and 1 GB, where the flattened
design took 12.6 minutes and 8.6 GB.

### CI time

`.ci/run` must finish within 90 minutes on two cores. Both two-core figures
below were measured on fresh clones under `taskset -c 0,1` on the shared
eight-core host, run as root with an empty home folder, while other work ran
on its other six cores. Commit `ba9342c` is the block before the changes
above, and commit `7a2cc74` carries them. On `7a2cc74`, `.ci/run` took
64.1 minutes and ended with `187 passed, 0 failed` and six known failing
runs. On `ba9342c` it took 105.4 minutes and ended with 186 passed, one
failed and six known failing runs. The failure was `top.atomic`, stopped
at the 600 s limit at its earlier length of 300 requests a cluster. The
pieces took the times listed below.

| Piece | `ba9342c` | `7a2cc74` |
|-------|----------:|----------:|
| installation, with `lint` on `ba9342c` | 3.4 min | 0.2 min |
| `test` | 69.4 min | 48.3 min |
| the top-level build, within `test` | 45.3 min | 26.8 min |
| the ten top-level runs, added up (one core each) | 41.8 min | 19.3 min |
| `lint`, beside the tests | none | 49.0 min |
| `elab` | 15.8 min | 2.6 min |
| `mutants` (40 rows) | 16.9 min | 12.5 min |
| `.ci/run` in all | 105.4 min | 64.1 min |

On `7a2cc74` lint ended 38 s after the tests, and the elaborations, which
follow it, then ran on their own. The top-level runs took less time, most
likely because the unit builds, now at a lower priority, no longer took part
of their cores.

On eight cores, `.ci/run` took 22.7 minutes on a fresh clone of commit
`4703bb9`, with the host otherwise idle. On a fresh clone of the present
block, before its last documentation, mutant-line and lint-waiver commits,
it took 31 minutes while a synthesis run of the full block shared the host:
`test` 28.2 minutes (the top-level build 20.3 minutes, the longest
top-level run, `maint_cmds`, 392 s), `elab` 12.1 minutes beside the tests
and `mutants` 2.9 minutes. Its lint step stopped at once on a banner line of
the waiver file that Verilator read as a directive, and two mutant rows
named lines that the new banners had moved by one. Both are fixed, `make
lint` then passed on its own, and the two mutants were run again and
killed. The fourteen top-level runs now add up to 31.9 minutes on one core
each, against 19.3 minutes for the ten runs of `7a2cc74`. Adding half the
difference to the 64.1 minutes of `7a2cc74` gives about 71 minutes on two
cores. That is an estimate, because the present block has not been timed
on two cores.

## Layout

| Folder | Contents |
|--------|----------|
| `rtl/` | RTL, shared definitions, file lists (`*.f`), lint waivers |
| `dv/` | testbenches, bound checkers, reference models, mutant table, test cases |
| `doc/` | datasheets in reStructuredText: interface, design, codec, review, known issues |
| `include/` | C register header `thb_regs.h` |
| `model/` | Murphi protocol models |
| `scripts/` | test, lint, elaboration and mutant scripts |
| `syn/` | synthesis and timing scripts |
