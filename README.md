# Thornbury-L2

Thornbury-L2 is a scoped-coherence GPU cache hierarchy in Verilog-2005: eight
32 KB L1 data caches with scope and fence units, an 8 by 4 crossbar, a 4 MB
16-way L2 in four slices with 128 trackers each, a metadata cache and
lossless depth compression at the memory side, behind four 512-bit AXI ports
and an APB4 RAS port, on one 480 MHz clock (ASAP7).

The block is under construction. The units below that are marked built have
their own tests in `make ci`. The top level runs under its own test
`top`, whose runs are listed below with their state, and the Known Issues
document lists every failing run, missed target and feature not yet built.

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
| Crossbar `thb_xbar`, with SECDED on every queue word and an error record port | built | unit test with directed error cases, lint, elab, mutants |
| L2 data array `thb_l2_data`, scrubber `thb_l2_scrub` | built | unit tests, slice test, lint, elab, mutants |
| L1 data cache `thb_l1` with scope and fence unit `thb_scope`, with SECDED on the MSHR merged requests, the WCB data and the scope acquire data, and byte parity on the fill buffers; a system release whose barrier reports a failed write-back completes with an error; a load or store joins a WCB entry or miss only of its own memory type | built | unit test with the scope-model cases, lint, elab, mutants |
| L2 slice: tag pipeline `thb_l2_tag`, trackers `thb_l2_trk`, managed way pairs, compressed fills and evictions, slice `thb_l2_slice` with atomics `thb_l2_slice_amo`, maintenance and scrubber `thb_l2_slice_maint`, quarantine `thb_l2_quar` and `thb_l2_qgate`, error event queue `thb_l2_evq`, double-bit tag actions, poison from raw fills, quarantine checks of writes and atomics, refetch of clean sectors with a double-bit word and of the unwritten line of a managed pair from a fresh decode, decompress in place, response room held only to decide, round-robin tracker picks, 128 wait entries, SECDED or parity on the WBB line table, the eviction beat queues, the fill payload staging, the response hold RAM, the response queue and the wait-data RAM | built | slice test with the tag-model cases, unit tests of the queue and the table, lint, elab, mutants |
| Surface table and metadata cache `thb_meta` | built | unit test, slice test, lint, elab, mutants |
| Memory interface and write-back buffer `thb_mif_core` (retry, timeout and AXI5 atomics included) | built | unit test, formal proofs of the write-back buffer order and beats, lint, elab, mutants |
| L2 atomic unit `thb_l2_atomic` | built | unit test, lint, elab, mutants |
| Maintenance engine `thb_l2_maint` | built | unit test, slice test, lint, elab, mutants |
| Depth compressor `thb_zcomp`, decompressor `thb_zdecomp` | built | reference-codec tests, round trip, slice test, lint, elab, mutants |
| RAS unit `thb_ras`, with the crossbar as its thirteenth event source and source group 7 | built | unit test, lint, elab, mutants |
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
| `depth` | `+group=depth +depth_pressure=8192` | known failure: the 16 codec rate checks (`codec_rate.slice*`) miss their figure and are excused; every other check (round trip, codes, corner edges, metadata-miss cases, metadata timeout, surface entry rewrite, compressed fill samples, block reads, wrong memory type) passes |
| `regs` | `+group=regs` | passes |
| `errors` | `+group=errors +injections=40 +per_round=16` | passes: 42 injections from four lanes, across two resets, with no silent corruption, no false error, no unlogged injection and no hang; the two clean managed-block cases read the line with the bad word from a fresh decode of the block |
| `scrub` | `+group=scrub` | passes: 16 of 16 injected words corrected, each with its record |
| `resets` | `+group=resets +traffic=150` | passes |
| `maint_cmds` | `+group=maint_cmds` | passes: flush and invalidate by range and whole, fast clear and decompress in place during random traffic from every cluster and back end, with the memory image compared after each command |
| `litmus_delays` | `+group=litmus +litmus_rounds=2 +litmus_delays` | passes: every pattern at every scope and memory type, random delays on every port |
| `release_race` | `+group=release_race` | passes (seeds 1 and 2): a system-scope release and an agent-scope atomic on one line, 0 to 5 cycles apart, on agent-coherent and system-coherent pages |
| `hazards` | `+group=hazards` | passes: the seven directed hazard cases of the design review (atomic during a fill, system barrier progress, timed-out atomic quarantine, agent atomic on a system page, atomic counters on one slice, whole-sector store over a poisoned fill, fence after an L1 tag parity error) |
| `misses` | `+group=misses` | known failure: eight clusters streaming line reads that all miss hold 110 to 114 reads in flight per slice (target 96, met) but move 32 bytes a cycle per slice (target 57.6); only the eight bandwidth checks are excused |
| `stall` | `+group=stall` | passes: one cluster and its back end withhold responses for 2,900 cycles while the others keep their throughput on their own lines and complete reads and writes on lines it has reads outstanding on |
| `fill_order` | `+group=fill_order +fill_rounds=4` | passes: a load then a store of one wavefront with its response port held, and read, read, write from three clusters on one missing line |
| `park_drain` | `+group=park_drain` | passes: eight variants of a directed burst in which a plain atomic to a system-coherent line waits for the fill and two wavefronts store to one chunk while the park list drains; every atomic's old value and memory's final bytes follow the order the cluster accepted the stores |
| `park_bursts` | `+group=park_bursts +park_bursts=12` | passes: 12 bursts of 26 loads, stores and atomics from one cluster to a system-coherent line whose plain atomic waits for the fill; every request is answered within 4,000 cycles and in order |
| `meta_fail` | `+group=meta_fail` | passes: after one failed metadata read (`SLVERR` or timeout) only the waiting read gets an error; a later back-end read and cluster load of another block of the line return their data, and after a code write to a third block and a flush memory holds the old codes and the new one; the waiting block itself is read again with its data, and after one of its sectors is rewritten and flushed memory holds a code that decodes it, with nothing logged but the one record |
| `sector_ecc` | `+group=sector_ecc` | passes: one whole sector written by a back end into a line of each slice, the line evicted by 20 loads of its set, and a scrubber walk over lines with one written sector give no record, count or interrupt bit |
| `sector_traffic` | `+group=sector_traffic +sector_ops=150` | passes: sector writes and loads over two sets of each slice with nothing injected give no record; every value and the memory image match the model |
| `meta_flush_fail` | `+group=meta_flush_fail` | passes: flush all whose metadata write-back fails every retry ends with `MAINT_STATUS` 0x6, one uncorrected source 8 record and the quarantine entry |
| `reset_pulse` | `+group=reset_pulse +traffic=20` | passes: `rst_n` low at exactly one rising edge, four times in random traffic, with every bound assertion on and the traffic after each reset checked |
| `meta_lost` | `+group=meta_lost` | passes: with every read of one slice's metadata line answered with `DECERR` or `SLVERR` at `MEM_RETRY` 0, 1 and 2, the flush all after two whole-block writes ends in 1,704 cycles with `MAINT_STATUS` 0x6 after 2 x (1 + `MEM_RETRY`) reads of the line, the line is quarantined, later reads of the written blocks fail without reading it, and blocks whose codes other slices hold return their data |
| `evict_ce` | `+group=evict_ce` | passes (seeds 1 to 3): in each slice a line filled whole, with a one-bit or two-bit flip in clean sector 1 and a whole write of sector 0, is evicted by 20 loads of its set and leaves one corrected source 3 record of the line; a flip in a sector never written leaves none, and a chunk 0 read in place of the eviction logs the flip |
| `mtype_merge` | `+group=mtype_merge` | known failure: the five directed cases pass (a system-coherent and an agent-coherent store to one chunk of a managed block back to back in both orders, loads of both types to one line in both orders while the first misses, a system-coherent store after an agent-coherent one followed by a system release), each access acting by its own memory type; the random phase fails and its checks (`mtype_merge.random.*`) are excused, because an L1 hit does not compare memory types (Known Issues) |
| `merge_ce` | `+group=merge_ce` | passes: in each slice a line filled whole, with a one-bit or two-bit flip in word 0 of sector 1, takes an agent-coherent store to half of that word, and the merge leaves one source 3 record of the line (corrected, or uncorrected with the next read failing); the same holds where the flip lands between the fill and the merge of a waiting store, and with no store the read logs the flip |

CI runs seed 1 of each line. Its random phases are shorter than the
defaults (4,000, 3,000, 1,500 and 600 requests per cluster), with the same
seeds and checks. The test plan gives the length of each run in CI and by
default.

## Measured results

Each figure below was printed by the named test, run by `make test`.

| Figure | Target | Measured | Test |
|--------|--------|----------|------|
| L1 hit, cluster request to response, at the block's ports | at most 8 cycles | 6 | `top.targets` |
| Unloaded L2 hit, cluster request to first data beat, worst slice | at most 36 cycles | 33 | `top.targets` |
| Aggregate L2 hit bandwidth, eight clusters streaming reads across the slices | at least 230.4 bytes a cycle (90% of 256) | 245.9 | `top.targets` |
| L1 hit, acceptance to response, at the cluster port of the L1 | at most 8 cycles | 6 | `l1` |
| Crossbar latency, request and response, idle | at most 2 cycles each way | 2 and 2 | `xbar` |
| Response beats per slice per cycle, every queue busy | at least 90% | 99.87% to 99.93% (seeds 1, 2, 3, 11, 4242) | `xbar` |
| L2 data array read bandwidth, hit stream | 64 bytes a cycle | 64.00 | `l2_data` |
| L2 data array read latency | 4 cycles (plan) | 4 | `l2_data` |
| L2 slice hit bandwidth, eight clusters streaming 64-byte reads | 64 bytes a cycle | 64.0 | `l2_slice` |
| Tag accesses for a line read miss | at most 3 | 3 | `l2_slice` |
| Tag operations (grants) for a managed block read miss over a dirty victim pair | at most 2 | 5 on seeds 1 to 3 (missed) | `l2_slice.block_grants` |
| Tag operations (grants) for a whole-block write over a dirty victim pair | at most 1 | 3 on seeds 1 to 3 (missed) | `l2_slice.block_grants` |
| Compressed (P1_8X8, D16) against raw fill at the slice, first response beat | at most 12 cycles slower | 2 faster, 89 against 91 cycles, seed 1 | `l2_slice` |
| Decompressor rate at the slice, every depth read missing | one block every 4 cycles | 4.00 cycles a block on seed 1 | `l2_slice` |
| Decompressor rate at the slice, every depth read missing, depth run | one block every 4 cycles | 4.38 cycles a block on seed 1 (missed) | `l2_slice.depth` |
| Compressor rate at the slice, write-backs of a flush all | one block every 4 cycles | 13.37 cycles a block on seed 1 (missed) | `l2_slice.depth` |
| Compressed against raw fill at the slice, every code of every format, first response beat, seed 1 | at most 12 cycles slower | RAW 6 faster, one-beat codes 2 faster, PX_4X4 and OFS12 1 or 2 faster, OFS16 even, D16 OFS12 1 slower | `l2_slice.depth` |
| Depth back end's 256-byte read of a compressed block against a plain block at the slice, every code of every format, first response beat from acceptance, memory at 100 cycles, seed 1 | at most 12 cycles slower | worst even, 127 to 134 cycles against 133 or 134 (CLEAR 24) | `l2_slice.block_read` |
| Compressed against raw fill at the cluster port, every code of every format, first response beat, seed 1 | at most 12 cycles slower | RAW 6 faster, one-beat codes 2 faster, PX_4X4 and OFS12 1 or 2 faster (D16 OFS12 1 slower), OFS16 even; raw fill 167 cycles | `top.depth` |
| Back end's 256-byte read of a compressed block against the same read of an unmanaged block of its slice, every code of every format, first response beat, memory latency 100 cycles, seed 1 | at most 12 cycles slower | 135 to 142 cycles against 141 or 142, at most 1 slower | `top.depth` |
| Decompressor and compressor rate per slice at the cluster ports, L2 full and every depth access missing, memory latency 192 cycles, seed 1 | 0.25 blocks a cycle | 0.095 to 0.096 through the decompressor, 0.092 to 0.095 through the compressor (missed) | `top.depth` |
| Line reads in flight per slice, every read missing at 192 cycles of memory latency | at least 96 | 127.0 on seeds 1 to 3 | `l2_slice.in_flight` |
| Line read bandwidth per slice, every read missing at 192 cycles of memory latency | 64 bytes a cycle (one 128-byte line every two cycles) | 32.0 on seeds 1 to 3 (missed) | `l2_slice.in_flight` |
| Reset to `init_done`, slice | within 1,024 cycles | 513 | `l2_slice` |
| L2 atomics to different lines, unloaded array | one a cycle | 1.000 | `l2_atomic` |
| Memory reads in flight per slice, line stream | at least 96 | 126 on average, 128 at most | `mif` |
| Memory read bandwidth per slice | 64 bytes a cycle | 64.00 | `mif` |
| Memory reads in flight per slice at the block's ports, eight clusters streaming line reads that all miss, seed 1 | at least 96 | 110.4 to 113.5 | `top.misses` |
| Line read bandwidth per slice at the memory and cluster ports, same stream, seed 1 | at least 57.6 bytes a cycle (90% of 64) | 32.0 to 32.1 (missed) | `top.misses` |
| Compressor throughput, every format, back to back | one block every 4 cycles | 0.2500 blocks a cycle | `zcomp` |
| Decompressor throughput, every code and format | one block every 4 cycles | 0.2500 blocks a cycle | `zdecomp` |
| Decompressor first beat after a whole block is taken, every code and format, seed 1 | at most 9 cycles | 5 | `zdecomp` |
| Compressed size of 18 rasterized surfaces against raw, seed 1 | none | 52.4% | `zcodec_rt` |

The three figures at the block's ports were printed on seed 1. The
bandwidth figure moves 1,048,576 bytes and varies by a few bytes a cycle
between revisions. The depth figures at the cluster ports were printed by
`top.depth` in the last CI rehearsal, and the codec rates on seed 1 after
the window was changed. The codec rates are taken in one window of a full
L2 in which every block read and write misses.

## Synthesis

`make synth` runs the stock OpenROAD flow on ASAP7 (`syn/config.mk`,
`syn/thb.sdc`) through synthesis and the first floorplan step, and by
default covers the whole block bottom-up (`SYNTH_UNITS=thb_top`): each
unit of `thb_top` and of the slice is run once, then the slice's own logic
and the top level's with the units as black boxes, timed with their
models. Units run `SYNTH_JOBS` at a time (by default one for each two
cores and each 6 GB of memory), each under a time and memory limit. The
summary gives the cell count, macro count, cell and macro area and worst
setup slack at the slow corner of each unit before placement, with every
failing path grouped by start and end, and the target fails on a missing
figure or a negative slack. `make synth SYNTH_UNITS=thb_l2_slice` runs the
slice alone. `make synth-stat` counts flop and multiplexer bits per
submodule. The flow, every unit run and the history of the full-block runs
are given in the Implementation and CI Figures document.

The slice's last bottom-up run gave the figures below (areas in um² after
synthesis, one instance of each unit in a slice). It ran every unit and then
the slice level as `make synth SYNTH_UNITS=thb_l2_slice` does, two units at
a time, on the block before the layout sizes, the trackers' kept primary
entries and reset marks and the data queue's issue stage. The trackers and
the data queue were run again with those changes, and their rows give that
run.

| Unit | Function | Cells | Macros | Cell area | Macro area | Slack after synthesis | Slack after floorplan |
|------|----------|------:|-------:|----------:|-----------:|----------------------:|----------------------:|
| `thb_l2_adm` | admission | 4,474 | 0 | 527 | 0 | +550 ps | +550 ps |
| `thb_l2_tag` | tag pipeline | 77,319 | 68 | 10,151 | 24,237 | -169 ps | -77 ps |
| `thb_l2_trk` | trackers (run again) | 420,861 | 0 | 50,250 | 0 | +83 ps | +83 ps |
| `thb_l2_dq` | data queue (run again) | 33,896 | 22 | 4,668 | 6,180 | +220 ps | +220 ps |
| `thb_l2_slice_amo` | atomics | 190,420 | 0 | 23,781 | 0 | +244 ps | +244 ps |
| `thb_l2_data` | data array | 122,599 | 128 | 17,185 | 433,533 | +940 ps | +940 ps |
| `thb_l2_out` | output stage | 50,356 | 22 | 6,718 | 6,180 | +275 ps | +275 ps |
| `thb_meta` | metadata cache | 155,445 | 32 | 20,591 | 8,989 | +192 ps | +192 ps |
| `thb_mif_core` | memory interface core | 306,199 | 22 | 43,539 | 6,180 | +317 ps | +317 ps |
| `thb_l2_slice_err` | error path | 49,391 | 2 | 6,813 | 562 | +678 ps | +678 ps |
| `thb_l2_slice_maint` | maintenance | 40,508 | 0 | 5,229 | 0 | +778 ps | +778 ps |
| `thb_zcomp` | compressor | 281,223 | 0 | 36,688 | 0 | +777 ps | +777 ps |
| `thb_zdecomp` | decompressor | 136,506 | 0 | 17,005 | 0 | +855 ps | +855 ps |
| slice level | own logic and codec path, units as black boxes | 80,301 | 74 | 10,455 | 6,099 | -4,258 ps | -4,240 ps |

With the first trackers and data queue (395,914 cells at -67 ps and 31,524
cells at +135 ps) the slice came to 1,922,179 cells and 370 macros after
synthesis (250,185 um² of cells, 491,960 um² of macros), and its worst slack
over every path was -4,258 ps. The slice level was not timed again with the
new trackers and data queue. Every unit but the tag pipeline meets 2.083 ns
on its own. The tag pipeline misses by 169 ps with ABC's area script, from
the write unit's D-stage bypass select to the non-allocating read count and
the grants. Every failing group of the slice level starts in the error path
and chains the combinational arcs of several units in one cycle, so `make
synth` fails on this revision (Known Issues).

The last bottom-up run of the full block (`make synth SYNTH_UNITS=thb_top`,
before the slice was built bottom-up) gave the figures below.

| Unit | Instances | Cells after synthesis | Macros | Slack after synthesis | Slack after floorplan |
|------|----------:|----------------------:|-------:|----------------------:|----------------------:|
| `thb_ras` | 1 | 50,864 | 0 | +799 ps | +799 ps |
| `thb_xbar` | 1 | 479,368 | 140 | +280 ps | stopped at the limit |
| `thb_l1` | 8 | 316,733 | 93 | +357 ps | +364 ps |
| `thb_l2_slice` | 4 | stopped at 8 GB | stopped | missing | missing |
| top level, units as black boxes | 1 | 63 | 0 | +1,102 ps | +1,102 ps |

The crossbar, RAS and L1 rows were taken before the crossbar queues and
the L1 transit RAMs got their codes and the RAS unit its crossbar event
input, and have not been taken again in the full block. Run alone on a
later revision, the crossbar with its queue codes meets 2.083 ns by 232 ps
after synthesis and after floorplan (586,987 cells after synthesis,
160 macros). The full block has not been run bottom-up with the slice's
result, so it has no total cell count and no worst slack over every path.
The commands and details are in the Implementation and CI Figures document.

## Layout

`make pnr` lays out every unit with the stock OpenROAD flow from RTL to
detailed route, from the same `syn/config.mk` and `syn/thb.sdc`, and then
checks each layout. The units are the thirteen slice units, the slice's
own logic (`thb_l2_slice_glue`), `thb_l1`, `thb_xbar`, `thb_ras` and the
top level's own logic (`thb_top_glue`). A unit past 40,000 cells is laid
out at the reduced sizes of `syn/pnr_sizes.mk`, which keep its structure
and every kind of path with fewer entries, ways or copies. The glue units
are the parent synthesized with its units as black boxes, whose pins become
ports. A layout passes when every signal net is routed, the router reports
no DRC violation, every port has a minimum and a maximum delay, and no
setup or hold slack is negative at the slow (WC) or fast (BC) corner with
the propagated clock and parasitics extracted from the routed wires. The
gate-level checks follow. `make pnr PNR_UNITS=thb_l2_adm` lays out one
unit, and `syn/pnr_check.sh WORK_HOME UNIT...` checks a layout made by
hand. The Implementation and CI Figures document (Layout) gives the flow,
the checks and each unit's best figure.

`make pnr` fails on this revision. The admission unit and the top level's
glue pass every layout check and the reset check from X (`make pnr
PNR_UNITS="thb_top_glue thb_l2_adm"`). No other unit has a finished
detailed route: five are still past 40,000 cells at their layout size,
four more and the slice's glue have no layout size and are past it at
full size, the detailed router of the units near 30,000 cells needed 7 to 10.5 GB and was stopped,
the RAS unit's global route overflows, and the crossbar was not run. The
top-level run `regs` passes with the RAS unit's full-size synthesized
netlist in place of its RTL (`syn/gate.sh top`). These items are listed in
the Known Issues document.

## Test command

```
make ci
```

`make ci` runs `lint` (Verilator `-Wall` and slang on each shipped build),
`test` (every unit test and every run of the top-level test, fixed seeds,
assertions on, random initial state), `elab` (Yosys checks for latches,
loops, undriven and multiply driven nets), `mutants` (one-line faults from
`dv/mutants/mutants.tsv`), `mutant-proofs` (the induction proof of every
mutant row marked equivalent) and `formal` (SymbiYosys proofs of the credit
counter, FIFOs, round-robin arbiter, crossbar queues, L1 MSHR merge and
write-back buffer order and beats at small sizes, one line each in
`build/results/formal.txt`), and ends with a line `N passed, N
failed`. It prints the free space for `build/` at its start and the
peak size of `build/`, sampled every 15 s, before that line. A finished test
build keeps only its executable and a mutant only its logs and result, and
the compiler cache is bounded at 2 GB. The sizes are given in the
Implementation and CI Figures document (Disk Footprint).
`.ci/run` installs what it needs (Debian packages, `ccache` among them) and
runs `make ci`. A line of `dv/known_failures.txt` names a run and the checks
it excuses, by the names the run prints after `CHECK FAILED`. Such a run is
reported as a known failure, and does not fail CI, only when it reached its
verdict and every check that failed is excused. Any other failed check, a
stop, a time-out or a crash fails CI, and an excused check that passes is
printed on a `NOTE` line. The known issues (Failing Tests) list the excused
checks with their reasons, and the verification plan (Verdicts and Known
Failures) gives the rules. A proof listed as `formal NAME` is reported as a known failure. `make gate` runs the gate-level checks outside CI, which `make pnr` also runs: Icarus starts every unit netlist from X and checks its control outputs after reset, and one top-level run takes the RAS unit's synthesized netlist in place of its RTL (verification plan, Gate-Level Checks). `make model` runs the Murphi protocol models
with rumur outside CI, and `make errors-full` the long error-injection run
(on `d8d30a9`, 10,016 injections over seeds 1 to 8 with no silent
corruption and no hang, failing only the clean managed-block cases and one
false error that the testbench now allows; Known Issues).

`.ci/run` must finish within 90 minutes on two cores. The last rehearsal,
on a fresh clone of `120bedb` on the idle eight-core host with an empty
home folder and an empty compiler cache, took 34.7 minutes: `test` 14.1
minutes (171 runs passed and six known failing), `lint` 4.1 and `elab` 10.9
minutes beside the tests, `mutants` 14.7 minutes (45 killed, 6 equivalent,
0 no-build, and the known survivor row 51), then `mutant-proofs` (8 of 8,
135 s) beside `formal` (9 of 9, 295 s). It ended with `320 passed, 0
failed`. `build/` peaked at 3.8 GB, 1.0 GB of it the compiler cache. Every
build takes 1 GB memory slots from a pool of the host's memory less 8 GB,
so that parallel builds cannot exhaust it. The run used 13,016 s of CPU
time (user and system, by `time`), which on two fully used cores would be
about 108 minutes, past the 90-minute aim (Known Issues). The block before
`3f2beaf` (`fa6486c`) took 73.3 minutes under `taskset -c 0,1`. The history
and the pieces of each figure are in the Implementation and CI Figures
document. A rehearsal made while layouts loaded the host (load about 20)
timed out eight top-level runs at their 600 s limit, and each of them then
passed, or failed only its excused checks, when run again alone.

## Repository Layout

| Folder | Contents |
|--------|----------|
| `rtl/` | RTL, shared definitions, file lists (`*.f`), lint waivers |
| `dv/` | testbenches, bound checkers, reference models, mutant table, test cases |
| `doc/` | datasheets in reStructuredText: interface, design, codec, review, implementation figures, known issues |
| `include/` | C register header `thb_regs.h` |
| `model/` | Murphi protocol models |
| `scripts/` | test, lint, elaboration and mutant scripts |
| `syn/` | synthesis and timing scripts |
