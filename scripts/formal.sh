#!/usr/bin/env bash
# =============================================================================
# formal.sh
# Run every SymbiYosys proof under dv/formal
# =============================================================================
#
# Usage: scripts/formal.sh [NAME...]
# Runs dv/formal/NAME/NAME.sby for every proof folder, JOBS at a time, each
# within FORMAL_LIMIT seconds, and writes one PASS or FAIL line per proof to
# build/results/formal.txt. A proof in prove mode passes only when it is
# proved for every depth. A proof in bmc mode passes with its depth stated.
# A time-out, an error or an undecided proof fails. A proof listed as
# "formal NAME" in dv/known_failures.txt is reported as KNOWN-FAIL.

set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
export TMPDIR=/tmp
results=build/results
work=build/formal
limit=${FORMAL_LIMIT:-600}
mkdir -p "$results" "$work"
: >"$results/formal.txt"

if [ $# -gt 0 ]; then
  names=("$@")
else
  mapfile -t names < <(ls dv/formal)
fi

# =============================================================================
# One proof
# =============================================================================

prove() {
  local name=$1 sby=dv/formal/$1/$1.sby dir=$work/$1 start seconds engine mode depth rc status verdict
  if [ ! -f "$sby" ]; then
    echo "FAIL formal $name (no $sby)" >"$dir.line"
    return
  fi
  rm -rf "$dir"
  engine=$(awk '/^\[engines\]/ { getline; print; exit }' "$sby")
  mode=$(awk '$1 == "mode" { print $2; exit }' "$sby")
  depth=$(awk '$1 == "depth" { print $2; exit }' "$sby")
  start=$(date +%s)
  timeout "$limit" sby -f "$sby" -d "$dir" >"$dir.log" 2>&1
  rc=$?
  seconds=$(($(date +%s) - start))
  if grep -q 'DONE (PASS' "$dir.log"; then
    case $mode in
      prove) verdict="PASS formal $name ($engine, unbounded, $seconds s)" ;;
      bmc) verdict="PASS formal $name ($engine, depth ${depth:-20}, $seconds s)" ;;
      *) verdict="FAIL formal $name (unknown mode ${mode:-none})" ;;
    esac
  elif grep -q -e 'DONE (FAIL' -e 'returned FAIL' "$dir.log"; then
    verdict="FAIL formal $name (counterexample, see $dir/logfile.txt)"
  elif [ "$rc" -eq 124 ]; then
    verdict="FAIL formal $name (undecided after the $limit s limit)"
  else
    status=$(grep -m1 -o 'DONE ([A-Z]*' "$dir.log" | sed 's/DONE (//')
    verdict="FAIL formal $name (${status:-no verdict}, see $dir.log)"
  fi
  if [[ $verdict == FAIL* ]] && grep -qx "formal $name" dv/known_failures.txt 2>/dev/null; then
    verdict="KNOWN-FAIL ${verdict#FAIL }"
  fi
  echo "$verdict" >"$dir.line"
}
export -f prove
export work limit

# =============================================================================
# All proofs
# =============================================================================

total_start=$(date +%s)
printf '%s\n' "${names[@]}" | xargs -P "${JOBS:-2}" -I{} bash -c 'prove {}'
for name in "${names[@]}"; do
  if [ -s "$work/$name.line" ]; then
    cat "$work/$name.line"
  else
    echo "FAIL formal $name (no result)"
  fi
done | tee "$results/formal.txt"

pass=$(grep -c '^PASS' "$results/formal.txt")
fail=$(grep -c '^FAIL' "$results/formal.txt")
known=$(grep -c '^KNOWN-FAIL' "$results/formal.txt")
echo "formal: $pass passed, $fail failed, $known known failing, $(($(date +%s) - total_start)) s"
[ "$fail" -eq 0 ]
