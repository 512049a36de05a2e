#!/usr/bin/env bash
# =============================================================================
# run_tests.sh
# Build and run the Verilator testbenches
# =============================================================================
# Usage: scripts/run_tests.sh [TEST...]   (default: every dv/unit/* and dv/top/*)
#
# A test folder may hold a runs file of lines "LABEL PLUSARGS...". The test is
# then built once and run once per line and seed, reported as NAME.LABEL.
set -u
cd "$(dirname "$0")/.."

jobs=${JOBS:-$(nproc)}
results=build/results
mkdir -p "$results"
: > "$results/test.txt"
: > "$results/test.raw"
: > "$results/test_times.txt"

if [ $# -gt 0 ]; then
  tests="$*"
else
  tests=$(for f in dv/top/*/test.f dv/unit/*/test.f; do [ -f "$f" ] && basename "$(dirname "$f")"; done)
fi

known_failing() {
  grep -qx "$1" dv/known_failures.txt 2>/dev/null
}

test_dir() {
  if [ -d "dv/unit/$1" ]; then echo "dv/unit/$1"; else echo "dv/top/$1"; fi
}

# Source bytes of a file list, nested lists included
list_bytes() {
  local list=$1
  local total=0
  local word next bytes
  while read -r word next _; do
    case $word in
      "" | "#"* | +*) ;;
      -f) bytes=$(list_bytes "$next"); total=$((total + bytes)) ;;
      *) [ -f "$word" ] && total=$((total + $(wc -c <"$word"))) ;;
    esac
  done <"$list"
  echo "$total"
}

# Build
# A unit build keeps two compile jobs, since several of them run at once, and
# the top-level build takes as many as the cores and memory allow. Unit
# builds run at a lower priority, so the top-level build, whose runs are the
# longest, is held up as little as possible. Runs keep the normal priority,
# because their time limit is in wall-clock time.
build_one() {
  local name=$1
  local out=build/unit/$name
  local start=$SECONDS
  local priority=0
  local jobs=${BUILD_JOBS:-}
  if [ -d "dv/unit/$name" ]; then
    priority=10
    jobs=${BUILD_JOBS:-2}
  fi
  mkdir -p "$out"
  if BUILD_JOBS=$jobs nice -n "$priority" scripts/build_test.sh "$name" "$out/obj" >"$out/build.log" 2>&1; then
    echo "built $name"
  else
    echo "BUILD FAILED $name (see $out/build.log)"
  fi
  echo "build $name $((SECONDS - start)) s" >>"$results/test_times.txt"
}

# Run
run_one() {
  local name=$1
  local seed=$2
  local label=$3
  local out=build/unit/$name
  local bin=$out/obj/Vtb_$name
  local start=$SECONDS
  local plusargs=""
  local run log rc
  if [ "$label" = - ]; then
    run=$name
    log=$out/seed_$seed.log
  else
    run=$name.$label
    log=$out/${label}_seed_$seed.log
    plusargs=$(awk -v l="$label" '$1 == l { $1 = ""; print }' "$(test_dir "$name")/runs")
  fi
  if [ ! -x "$bin" ]; then
    echo "FAIL $run seed $seed (no build)"
    return
  fi
  # Line-buffered output keeps the log of a run that the time limit stops
  # shellcheck disable=SC2086
  timeout "${TEST_TIMEOUT:-600}" stdbuf -oL "$bin" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" $plusargs >"$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$log"; then
    echo "PASS $run seed $seed"
  else
    echo "FAIL $run seed $seed (rc $rc, see $log)"
  fi
  echo "run $run seed $seed $((SECONDS - start)) s" >>"$results/test_times.txt"
}

# Runs of one test, one line "NAME SEED LABEL" each
test_runs() {
  local name=$1
  local dir seeds labels label seed
  dir=$(test_dir "$name")
  seeds=1
  labels=-
  [ -f "$dir/seeds" ] && seeds=$(grep -v '^#' "$dir/seeds" | tr '\n' ' ')
  [ -f "$dir/runs" ] && labels=$(awk '!/^#/ && NF { print $1 }' "$dir/runs")
  for label in $labels; do
    for seed in $seeds; do echo "$name $seed $label"; done
  done
}

# ===========================================================================
# Scheduler
# ===========================================================================

# Builds start largest first, top-level tests ahead of every unit test. The
# runs of a test start as soon as its own build is done, ahead of any build
# still waiting, so the long top-level runs never wait behind unit builds.
builds=()
while read -r _ name; do
  builds+=("$name")
done < <(for name in $tests; do
  dir=$(test_dir "$name")
  rank=$(list_bytes "$dir/test.f")
  case $dir in dv/top/*) rank=$((rank + 1000000000)) ;; esac
  echo "$rank $name"
done | sort -k1,1nr -k2,2)

ready=()
declare -A running=()
while [ ${#builds[@]} -gt 0 ] || [ ${#ready[@]} -gt 0 ] || [ ${#running[@]} -gt 0 ]; do
  while [ ${#running[@]} -lt "$jobs" ] && [ $((${#builds[@]} + ${#ready[@]})) -gt 0 ]; do
    if [ ${#ready[@]} -gt 0 ]; then
      task="run ${ready[0]}"
      ready=("${ready[@]:1}")
      # shellcheck disable=SC2086
      run_one ${task#run } >>"$results/test.raw" &
    else
      task="build ${builds[0]}"
      builds=("${builds[@]:1}")
      build_one "${task#build }" &
    fi
    running[$!]=$task
  done
  wait -n -p finished
  task=${running[$finished]}
  unset "running[$finished]"
  if [ "${task%% *}" = build ]; then
    mapfile -t -O ${#ready[@]} ready < <(test_runs "${task#build }")
  fi
done

# Known failures stay in the suite and are reported, not counted against CI.
# A line may name a test or one of its runs (NAME.LABEL).
while read -r verdict name rest; do
  if [ "$verdict" = FAIL ] && { known_failing "$name" || known_failing "${name%%.*}"; }; then
    echo "KNOWN-FAIL $name $rest"
  else
    echo "$verdict $name $rest"
  fi
done < "$results/test.raw" | sort > "$results/test.txt"

cat "$results/test.txt"
pass=$(grep -c '^PASS' "$results/test.txt")
fail=$(grep -c '^FAIL' "$results/test.txt")
known=$(grep -c '^KNOWN-FAIL' "$results/test.txt")
echo "test: $pass passed, $fail failed, $known known failing"
[ "$fail" -eq 0 ]
