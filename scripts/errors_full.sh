#!/usr/bin/env bash
# =============================================================================
# errors_full.sh
# Full-length error run over fixed seeds
# =============================================================================
# Usage: scripts/errors_full.sh OBJ_DIR LOG_DIR
# SEEDS, INJECTIONS (checked injections a seed), ROUND, LANES, LANE_DEPTH
# (lanes a cluster), TIMEOUT_UNITS (MEM_TIMEOUT of the run) and JOBS come from
# the environment. Prints one line per seed, then the totals as FIGURE lines,
# and fails when any seed fails.
set -u
obj=$1
dir=$2
export OBJ=$obj DIR=$dir
export INJECTIONS=${INJECTIONS:-1250}
export ROUND=${ROUND:-96}
export LANES=${LANES:-4}
export LANE_DEPTH=${LANE_DEPTH:-2}
export TIMEOUT_UNITS=${TIMEOUT_UNITS:-16}
seeds=${SEEDS:-1 2 3 4 5 6 7 8}
jobs=${JOBS:-8}
mkdir -p "$dir"

# One seed
run_seed() {
  local seed=$1
  local log=$DIR/seed_$seed.log
  local start
  local status
  start=$(date +%s)
  stdbuf -oL "$OBJ/Vtb_top" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" \
    +group=errors +injections="$INJECTIONS" +per_round="$ROUND" +lanes="$LANES" \
    +lane_depth="$LANE_DEPTH" +timeout_units="$TIMEOUT_UNITS" +watchdog=0 >"$log" 2>&1
  status=$?
  echo "$(($(date +%s) - start))" >"$DIR/seed_$seed.wall"
  if [ $status -eq 0 ] && grep -q "^TEST PASSED" "$log"; then
    echo "PASS top.errors_full seed $seed in $(cat "$DIR/seed_$seed.wall") s"
  else
    echo "FAIL top.errors_full seed $seed in $(cat "$DIR/seed_$seed.wall") s (see $log): $(grep "^ROUND" "$log" | tail -1)"
  fi
}
export -f run_seed

start=$(date +%s)
printf '%s\n' $seeds | xargs -P "$jobs" -I{} bash -c 'run_seed {}'
wall=$(($(date +%s) - start))

# Totals
# A seed that stopped before its end gives the counts of its last round, and
# a hang found by the block-wide check counts as one.
total_checked=0
total_silent=0
total_false=0
total_unlogged=0
total_hangs=0
failed=0
for seed in $seeds; do
  log=$dir/seed_$seed.log
  figure() {
    grep "^FIGURE errors.$1 " "$log" | tail -1 | awk '{ print $3 }'
  }
  checked=$(figure injections_checked)
  if [ -n "$checked" ]; then
    silent=$(figure silent_corruptions)
    false_errors=$(figure false_errors)
    unlogged=$(figure unlogged)
    hangs=$(figure hangs)
  else
    round=$(grep "^ROUND" "$log" | tail -1)
    checked=$(echo "$round" | sed -n 's/.*: \([0-9]*\) injections checked.*/\1/p')
    silent=$(echo "$round" | sed -n 's/.* \([0-9]*\) silent corruptions.*/\1/p')
    false_errors=$(echo "$round" | sed -n 's/.* \([0-9]*\) false errors.*/\1/p')
    unlogged=$(echo "$round" | sed -n 's/.* \([0-9]*\) not logged.*/\1/p')
    hangs=0
    grep -q "hang:" "$log" && hangs=1
  fi
  grep -q "^TEST PASSED" "$log" || failed=1
  total_checked=$((total_checked + ${checked:-0}))
  total_silent=$((total_silent + ${silent:-0}))
  total_false=$((total_false + ${false_errors:-0}))
  total_unlogged=$((total_unlogged + ${unlogged:-0}))
  total_hangs=$((total_hangs + ${hangs:-0}))
done
echo "FIGURE errors_full.injections_checked $total_checked"
echo "FIGURE errors_full.silent_corruptions $total_silent"
echo "FIGURE errors_full.false_errors $total_false"
echo "FIGURE errors_full.unlogged $total_unlogged"
echo "FIGURE errors_full.hangs $total_hangs"
echo "FIGURE errors_full.wall_seconds $wall"
exit $failed
