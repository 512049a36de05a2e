#!/usr/bin/env bash
# =============================================================================
# build_test.sh : Verilator build of one testbench
# =============================================================================
# Usage: scripts/build_test.sh NAME OBJ_DIR
# Runs in the current folder, which holds rtl/ and dv/ (the repository or a
# mutant's copy of it). The generated C++ is compiled without optimisation:
# the models are large and the runs short, so the compiler, not the
# simulation, sets the suite's time.
set -u
name=$1
obj=$2
dir=dv/unit/$name
[ -d "$dir" ] || dir=dv/top/$name
exec verilator --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
  +incdir+rtl -f "$dir/test.f" --top-module "tb_$name" -Mdir "$obj" \
  -j 2 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
