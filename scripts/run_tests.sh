#!/usr/bin/env bash
# =============================================================================
# run_tests.sh
# Build and run the Verilator testbenches
# =============================================================================
# Usage: scripts/run_tests.sh [TEST...]   (default: every dv/unit/* and dv/top/*)
#        scripts/run_tests.sh --classify RUN SEED RC LOG
#
# A test folder may hold a runs file of lines "LABEL PLUSARGS...". The test is
# then built once and run once per line and seed, reported as NAME.LABEL.
# --classify prints the verdict of one finished run from its exit code and log.
set -u
cd "$(dirname "$0")/.."

# =============================================================================
# Verdict of one run
# =============================================================================

# A run passes with exit code 0 and a line "TEST PASSED". A failed check that
# lets the run go on prints "CHECK FAILED NAME: ...", and such a run ends on
# the line "TEST FAILED". A run stopped by a $fatal has one more failed check,
# named "stop:" and the message with its spaces replaced by underscores. A
# line of dv/known_failures.txt names a run and the shell patterns of the
# checks it excuses. The run is a known failure only if it reached its
# verdict or its stop and every failed check is excused. A time-out, a crash,
# a log without a verdict or a failed check that is not excused fails.
classify() {
  local run=$1
  local seed=$2
  local rc=$3
  local log=$4
  local patterns=()
  local failed=()
  local unexcused=()
  local verdict name pattern hit
  read -r -a patterns <<<"$(awk -v run="$run" '$1 == run { $1 = ""; printf "%s ", $0 }' dv/known_failures.txt 2>/dev/null)"

  if [ ! -f "$log" ]; then
    echo "FAIL $run seed $seed (rc $rc, no log)"
    return
  fi
  if [ "$rc" -eq 0 ] && grep -q '^TEST PASSED' "$log"; then
    echo "PASS $run seed $seed"
    for pattern in "${patterns[@]}"; do
      echo "NOTE $run seed $seed: excused check $pattern passed; remove it from dv/known_failures.txt"
    done
    return
  fi
  if [ "$rc" -eq 0 ] || [ "$rc" -ge 124 ]; then
    case $rc in
      0) echo "FAIL $run seed $seed (rc 0 without TEST PASSED, see $log)" ;;
      124) echo "FAIL $run seed $seed (timed out, see $log)" ;;
      *) echo "FAIL $run seed $seed (rc $rc, crashed, see $log)" ;;
    esac
    return
  fi

  # Failed checks, and whether the run reached its verdict or a stop
  verdict=none
  grep -q '^TEST FAILED' "$log" && verdict=failed
  mapfile -t failed < <(awk -v verdict="$verdict" '
    /^CHECK FAILED / { name = $3; sub(/:$/, "", name); if (!(name in seen)) print name; seen[name] = 1 }
    verdict == "none" && stop == "" && /%Fatal: / {
      stop = $0
      sub(/.*%Fatal: [^ ]*: Assertion failed in [^:]*: /, "", stop)
      gsub(/[ \t]+/, "_", stop)
      print "stop:" stop
    }
    END { if (verdict == "none" && stop == "") print "-" }' "$log")
  if [ ${#failed[@]} -eq 0 ] || [ "${failed[-1]}" = - ]; then
    echo "FAIL $run seed $seed (rc $rc, no verdict line and no stop, see $log)"
    return
  fi
  if [ ${#patterns[@]} -eq 0 ]; then
    echo "FAIL $run seed $seed (rc $rc, see $log)"
    return
  fi

  for name in "${failed[@]}"; do
    hit=no
    for pattern in "${patterns[@]}"; do
      # shellcheck disable=SC2053
      [[ $name == $pattern ]] && hit=yes
    done
    [ $hit = no ] && unexcused+=("$name")
  done
  if [ ${#unexcused[@]} -ne 0 ]; then
    echo "FAIL $run seed $seed (rc $rc, ${#unexcused[@]} checks not excused: ${unexcused[*]:0:5}, see $log)"
    return
  fi
  echo "KNOWN-FAIL $run seed $seed (${#failed[@]} excused checks failed, see $log)"

  # Checks after a stop did not run, so only a run with a verdict shows
  # which excused checks passed
  [ $verdict = failed ] || return
  for pattern in "${patterns[@]}"; do
    hit=no
    for name in "${failed[@]}"; do
      # shellcheck disable=SC2053
      [[ $name == $pattern ]] && hit=yes
    done
    [ $hit = no ] && echo "NOTE $run seed $seed: excused check $pattern passed; remove it from dv/known_failures.txt"
  done
}

if [ "${1:-}" = --classify ]; then
  [ $# -eq 5 ] || { echo "usage: $0 --classify RUN SEED RC LOG" >&2; exit 2; }
  classify "$2" "$3" "$4" "$5"
  exit 0
fi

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
# because their time limit is in wall-clock time. Each build waits in
# build_test.sh for its memory slots, so the builds that run at once fit in
# memory beside the runs and lint.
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
  BUILD_JOBS=$jobs nice -n "$priority" scripts/build_test.sh "$name" "$out/obj" >"$out/build.log" 2>&1
  case $? in
    0)
      echo "built $name"
      # Only the executable is run, and later builds take their objects
      # from the compiler cache, so the rest of a finished build goes
      # unless BUILD_KEEP is set
      [ -n "${BUILD_KEEP:-}" ] ||
        find "$out/obj" -mindepth 1 -maxdepth 1 ! -name "Vtb_$name" ! -name make.log -exec rm -rf {} +
      ;;
    3) echo "BUILD FAILED $name (compiler killed by a signal, see $out/build.log)" ;;
    *) echo "BUILD FAILED $name (see $out/build.log)" ;;
  esac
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
  classify "$run" "$seed" "$rc" "$log"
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
# Waiting runs start in the order of their tests' builds, so the top-level
# runs, which are the longest, go ahead of unit runs that were ready sooner
# and the short unit runs fill the cores at the end.
builds=()
declare -A position=()
while read -r _ name; do
  position[$name]=${#builds[@]}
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
      task="run ${ready[0]#* }"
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
    mapfile -t ready < <({
      printf '%s\n' "${ready[@]}"
      test_runs "${task#build }" | sed "s/^/${position[${task#build }]} /"
    } | grep . | sort -s -n -k1,1)
  fi
done

sort "$results/test.raw" > "$results/test.txt"

cat "$results/test.txt"
pass=$(grep -c '^PASS' "$results/test.txt")
fail=$(grep -c '^FAIL' "$results/test.txt")
known=$(grep -c '^KNOWN-FAIL' "$results/test.txt")
echo "test: $pass passed, $fail failed, $known known failing"
[ "$fail" -eq 0 ]
