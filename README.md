# Thornbury-L2

Thornbury-L2 is a scoped-coherence GPU cache hierarchy in Verilog-2005: eight
32 KB L1 data caches with scope and fence units, an 8 by 4 crossbar, a 4 MB
16-way L2 in four slices, and lossless depth compression at the memory side,
behind four 512-bit AXI ports and an APB4 RAS port, on one 480 MHz clock.

The block is under construction. Only what is listed under Status has been
built and tested. `doc/known_issues.rst` lists every unit not yet built.

## Status

| Area | State | Checked by |
|------|-------|------------|
| Shared definitions (`rtl/thb_defs.vh`) and interface datasheet | written | review only |
| Common blocks (FIFOs, arbiter, credit counter, SECDED, parity, RAM wrappers) | built | `make test` unit tests, `make lint`, `make elab` |

## Test command

```
make ci
```

`make ci` runs `lint` (Verilator `-Wall` and slang on each shipped build),
`test` (every unit test, fixed seeds, assertions on), `elab` (Yosys checks for
latches, loops, undriven and multiply driven nets) and `mutants`, and ends
with a line `N passed, N failed`. `.ci/run` installs what it needs and runs
`make ci`.

## Layout

| Folder | Contents |
|--------|----------|
| `rtl/` | RTL, shared definitions and file lists |
| `dv/` | testbenches, bound checkers, models, mutant table |
| `doc/` | datasheets in reStructuredText |
| `include/` | C register header |
| `model/` | Murphi protocol models (`make model`) |
| `scripts/` | test, lint, elaboration and mutant scripts |
