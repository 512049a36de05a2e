#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : build and run the Verilator testbenches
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

if [ $# -gt 0 ]; then
  tests="$*"
else
  # Top-level tests first, because their builds take longest
  tests=$(for f in dv/top/*/test.f dv/unit/*/test.f; do [ -f "$f" ] && basename "$(dirname "$f")"; done)
fi

known_failing() {
  grep -qx "$1" dv/known_failures.txt 2>/dev/null
}

test_dir() {
  if [ -d "dv/unit/$1" ]; then echo "dv/unit/$1"; else echo "dv/top/$1"; fi
}

# Build
build_one() {
  name=$1
  out=build/unit/$name
  mkdir -p "$out"
  if scripts/build_test.sh "$name" "$out/obj" >"$out/build.log" 2>&1; then
    echo "built $name"
  else
    echo "BUILD FAILED $name (see $out/build.log)"
  fi
}
export -f build_one
printf '%s\n' $tests | xargs -P "$jobs" -I{} bash -c 'build_one {}'

# Run
run_one() {
  name=$1
  seed=$2
  label=$3
  out=build/unit/$name
  bin=$out/obj/Vtb_$name
  plusargs=""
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
  # shellcheck disable=SC2086
  timeout "${TEST_TIMEOUT:-600}" "$bin" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" $plusargs >"$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$log"; then
    echo "PASS $run seed $seed"
  else
    echo "FAIL $run seed $seed (rc $rc, see $log)"
  fi
}
export -f run_one test_dir
for name in $tests; do
  dir=$(test_dir "$name")
  seeds=1
  labels=-
  [ -f "$dir/seeds" ] && seeds=$(grep -v '^#' "$dir/seeds" | tr '\n' ' ')
  [ -f "$dir/runs" ] && labels=$(awk '!/^#/ && NF { print $1 }' "$dir/runs")
  for label in $labels; do
    for seed in $seeds; do echo "$name $seed $label"; done
  done
done | xargs -P "$jobs" -n 3 bash -c 'run_one "$0" "$1" "$2"' > "$results/test.raw"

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
