#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : build and run the Verilator testbenches
# =============================================================================
# Usage: scripts/run_tests.sh [TEST...]   (default: every dv/unit/* and dv/top/*)
set -u
cd "$(dirname "$0")/.."

jobs=${JOBS:-$(nproc)}
results=build/results
mkdir -p "$results"
: > "$results/test.txt"

if [ $# -gt 0 ]; then
  tests="$*"
else
  tests=$(for f in dv/unit/*/test.f dv/top/*/test.f; do [ -f "$f" ] && basename "$(dirname "$f")"; done)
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
  out=build/unit/$name
  bin=$out/obj/Vtb_$name
  log=$out/seed_$seed.log
  if [ ! -x "$bin" ]; then
    echo "FAIL $name seed $seed (no build)"
    return
  fi
  timeout "${TEST_TIMEOUT:-600}" "$bin" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" >"$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$log"; then
    echo "PASS $name seed $seed"
  else
    echo "FAIL $name seed $seed (rc $rc, see $log)"
  fi
}
export -f run_one
for name in $tests; do
  dir=$(test_dir "$name")
  seeds=1
  [ -f "$dir/seeds" ] && seeds=$(grep -v '^#' "$dir/seeds" | tr '\n' ' ')
  for seed in $seeds; do echo "$name $seed"; done
done | xargs -P "$jobs" -n 2 bash -c 'run_one "$0" "$1"' > "$results/test.raw"

# Known failures stay in the suite and are reported, not counted against CI
while read -r verdict name rest; do
  if [ "$verdict" = FAIL ] && known_failing "$name"; then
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
