#!/usr/bin/env bash
# =============================================================================
# build_test.sh
# Verilator build of one testbench
# =============================================================================
# Usage: scripts/build_test.sh NAME OBJ_DIR
# Runs in the current folder, which holds rtl/ and dv/ (the repository or a
# mutant's copy of it). BUILD_OPT overrides the C++ optimisation of the
# per-cycle code and BUILD_JOBS sets the compile jobs of one build (default
# from the cores and the free memory). Construction and initial code is always
# compiled at -O0. Exits with 3 when the verilator or a compiler was killed
# by a signal.
set -u
name=$1
obj=$2
root=$(cd "$(dirname "$0")/.." && pwd)
dir=dv/unit/$name
[ -d "$dir" ] || dir=dv/top/$name

# Optimisation per test
# The crossbar runs ten times faster at -O1, which repays its longer compile
# several times over. The top level runs about 1.5 times faster, which keeps
# its raw run inside the run limit. The slice runs took 328 s of CPU time at
# -O1 against 1,502 s at -O0, for 280 s more compile time. Elsewhere -O1
# costs as much compile time as it saves.
case $name in
  xbar | top | l2_slice) opt=-O1 ;;
  *) opt=-O0 ;;
esac
opt=${BUILD_OPT:-$opt}

# Compile jobs
# The count is bounded by the free memory as well as by the cores, at 1 GB a
# job (BUILD_JOB_GB). The largest compile job measured took 0.8 GB. A
# testbench whose tasks were inlined into its initial block gave one file of
# 40 MB that took 5.4 GB to compile, so the testbenches keep their tasks out
# of line.
job_gb=${BUILD_JOB_GB:-1}
available_kb=$(awk '/^MemAvailable:/ { print $2 }' /proc/meminfo)
jobs=$((available_kb / (job_gb * 1024 * 1024)))
[ "$jobs" -gt "$(nproc)" ] && jobs=$(nproc)
[ "$jobs" -lt 1 ] && jobs=1
jobs=${BUILD_JOBS:-$jobs}

# ===========================================================================
# Memory slots
# ===========================================================================

# The builds of one clone share a pool of 1 GB slots, counted from MemTotal
# less BUILD_RESERVE_GB for the runs, lint and elaborations beside them. A
# build holds one slot a compile job, or as many as its verilation peak where
# that is more, and waits at the gate until it has them all. The slots are
# lock files held until the build's last process ends, so a killed build
# frees them too. The top-level verilation peaks at 3.9 GB and every other
# at under 1 GB.
case $name in
  top) verilate_gb=4 ;;
  *) verilate_gb=1 ;;
esac
reserve_gb=${BUILD_RESERVE_GB:-8}
total_kb=$(awk '/^MemTotal:/ { print $2 }' /proc/meminfo)
pool=$((total_kb / (1024 * 1024) - reserve_gb))
[ "$pool" -lt "$verilate_gb" ] && pool=$verilate_gb
[ $((jobs * job_gb)) -gt "$pool" ] && jobs=$((pool / job_gb))
[ "$jobs" -lt 1 ] && jobs=1
need=$((jobs * job_gb))
[ "$need" -lt "$verilate_gb" ] && need=$verilate_gb
[ "$need" -gt "$pool" ] && need=$pool

command -v flock >/dev/null || { echo "build_test: flock is not installed"; exit 1; }
slots=${BUILD_SLOTS:-$root/build/slots}
mkdir -p "$slots"
exec {gate}>"$slots/gate"
flock "$gate"
declare -A held=()
while [ ${#held[@]} -lt "$need" ]; do
  for ((slot = 0; slot < pool && ${#held[@]} < need; slot++)); do
    [ -n "${held[$slot]:-}" ] && continue
    exec {lock}>"$slots/$slot"
    if flock -n "$lock"; then
      held[$slot]=$lock
    else
      exec {lock}>&-
    fi
  done
  if [ ${#held[@]} -lt "$need" ]; then
    [ -z "${waiting:-}" ] && echo "waiting for memory slots ($need needed)"
    waiting=yes
    sleep 2
  fi
done
exec {gate}>&-
echo "compile jobs: $jobs"
echo "memory slots: $need of $pool"

# Generated files of more than this many bytes compile at -O0, whatever
# class they hold. Such a file holds one huge function of testbench code
# inlined into an initial block, on which the optimiser spends many minutes
# for no gain at run time. The top-level and slice testbenches keep their
# tasks out of line, so none of their files is that large.
large_file=${BUILD_LARGE_FILE:-8000000}

# Compiler cache
# The cache sits in the build folder of the clone that holds this script, so
# a mutant's copy shares it with the plain test builds. Objects are reused
# when the preprocessed source matches, whatever folder they were built in.
# The size bound holds several times what one make ci stores.
objcache=
if command -v ccache >/dev/null; then
  export CCACHE_DIR=$root/build/ccache
  export CCACHE_BASEDIR=$PWD
  export CCACHE_NOHASHDIR=1
  export CCACHE_MAXSIZE=${CCACHE_MAXSIZE:-2G}
  objcache=ccache
fi

# The fast and slow precompiled headers are built by the same command when
# both use one optimisation level, and ccache then hands one out for the other,
# so every file that includes it misses. The unused define keeps them apart.
fast_flags="$opt -DTHB_FAST_PATH"

# ===========================================================================
# Verilate
# ===========================================================================

# Large functions are split into pieces of at most 2,000 statements
# (BUILD_SPLIT overrides it). Unsplit, one evaluation function of the
# crossbar's queue checks took 5 GB to compile at -O1, and two such compiles
# beside the other builds of make test ran the host out of memory.
#
# Output grouping is off, because a group that holds one changed file is
# compiled again as a whole. The top-level and slice testbenches keep their
# tasks out of line (no_inline_task), and Verilator reports each of them as
# IMPURE because it reads and writes module variables. The timing scheduler
# follows these calls from the initial process and its forks, so the warning
# is waived. The slice case case_staging_evict_queue stays inline, because
# its backdoor writes registers of the design with blocking assignments,
# which Verilator refuses in a task out of line (BLKANDNBLK).
# A function that an always block calls must stay inline, because the
# ordering of clocked logic does not see into such calls.
verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-IMPURE --x-assign unique --x-initial unique \
  +incdir+rtl -f "$dir/test.f" --top-module "tb_$name" -Mdir "$obj" \
  --output-groups 0 --verilate-jobs "$jobs" ${BUILD_SPLIT:---output-split-cfuncs 2000}
status=$?
if [ "$status" -gt 128 ]; then
  echo "build_test: verilator killed by signal $((status - 128))"
  exit 3
fi
[ "$status" -eq 0 ] || exit 1

# ===========================================================================
# Compile
# ===========================================================================

# Large files move from the fast list to the slow one, which is built at -O0
# with its own precompiled header
prefix=Vtb_$name
large=$(cd "$obj" && find . -maxdepth 1 -name "${prefix}_*.cpp" ! -name '*__Slow.cpp' \
  -size +"${large_file}"c -printf '%f\n' | sed 's/\.cpp$//' | sort | tr '\n' ' ')
if [ -n "$large" ] && [ "$opt" != -O0 ]; then
  echo "compiled at -O0: $large"
  {
    echo "VM_CLASSES_FAST := \$(filter-out $large,\$(VM_CLASSES_FAST))"
    echo "VM_CLASSES_SLOW += $large"
  } >>"$obj/${prefix}_classes.mk"
fi

# Largest files first, so that the longest compiles overlap the others. A
# small model is compiled as one file and keeps its order.
classes=
grep -q '^VM_PARALLEL_BUILDS = 1' "$obj/${prefix}_classes.mk" &&
  classes=$(awk '/^VM_CLASSES_(FAST|SLOW) \+=/ { keep = 1; next } keep && /^  / { print $1; next } { keep = 0 }' \
  "$obj/${prefix}_classes.mk")
order=$(cd "$obj" && for class in $classes; do echo "$(stat -c %s "$class.cpp") $class.o"; done |
  sort -k1,1nr | awk '{ print $2 }' | tr '\n' ' ')
[ -n "$classes" ] && echo "VK_OBJS := $order" >>"$obj/${prefix}_classes.mk"

# A compiler killed by a signal, by the out-of-memory killer for example, is
# named by the compiler driver or by make. Either line marks the build as
# killed, which a caller must not take for an ordinary compile error.
make -C "$obj" -f "$prefix.mk" -j "$jobs" \
  OPT_FAST="$fast_flags" OPT_SLOW=-O0 OPT_GLOBAL="$opt" OBJCACHE="$objcache" 2>&1 | tee "$obj/make.log"
status=${PIPESTATUS[0]}
[ "$status" -eq 0 ] && exit 0
if [ "$status" -gt 128 ] || grep -q -E 'signal terminated program|\*\*\* \[[^]]*\] [A-DF-Z]' "$obj/make.log"; then
  echo "build_test: a compiler was killed by a signal"
  exit 3
fi
exit "$status"
