#!/usr/bin/env bash
# =============================================================================
# build_test.sh : Verilator build of one testbench
# =============================================================================
# Usage: scripts/build_test.sh NAME OBJ_DIR
# Runs in the current folder, which holds rtl/ and dv/ (the repository or a
# mutant's copy of it). BUILD_OPT overrides the C++ optimisation of the
# per-cycle code and BUILD_JOBS sets the compile jobs of one build (default 2).
# Construction and initial code is always compiled at -O0.
set -u
name=$1
obj=$2
root=$(cd "$(dirname "$0")/.." && pwd)
jobs=${BUILD_JOBS:-2}
dir=dv/unit/$name
[ -d "$dir" ] || dir=dv/top/$name

# Optimisation per test
# The crossbar runs ten times faster at -O1, which repays its longer compile
# several times over. Elsewhere -O1 costs as much compile time as it saves.
case $name in
  xbar) opt=-O1 ;;
  *) opt=-O0 ;;
esac
opt=${BUILD_OPT:-$opt}

# Compiler cache
# The cache sits in the build folder of the clone that holds this script, so
# a mutant's copy shares it with the plain test builds. Objects are reused
# when the preprocessed source matches, whatever folder they were built in.
objcache=
if command -v ccache >/dev/null; then
  export CCACHE_DIR=$root/build/ccache
  export CCACHE_BASEDIR=$PWD
  export CCACHE_NOHASHDIR=1
  export CCACHE_MAXSIZE=${CCACHE_MAXSIZE:-20G}
  objcache=ccache
fi

# The fast and slow precompiled headers are built by the same command when
# both use one optimisation level, and ccache then hands one out for the other,
# so every file that includes it misses. The unused define keeps them apart.
fast_flags="$opt -DTHB_FAST_PATH"

# Output grouping is off, because a group that holds one changed file is
# compiled again as a whole.
exec verilator --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
  +incdir+rtl -f "$dir/test.f" --top-module "tb_$name" -Mdir "$obj" \
  --output-groups 0 ${BUILD_SPLIT:-} \
  -j "$jobs" -MAKEFLAGS "OPT_FAST='$fast_flags' OPT_SLOW=-O0 OPT_GLOBAL=$opt OBJCACHE=$objcache"
