#!/usr/bin/env bash
# =============================================================================
# mutant_proofs.sh
# Run the induction proof of every equivalent mutant
# =============================================================================
#
# Usage: scripts/mutant_proofs.sh [ID...]
# Runs each command of dv/mutants/proofs.tsv one after the other and prints
# one PASS or FAIL line per command with its wall time. A row of the table
# marked equivalent without a command, a command whose row is not marked
# equivalent, and a command that cannot run all fail. Exits non-zero if any
# line failed.

set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
table=dv/mutants/mutants.tsv
proofs=dv/mutants/proofs.tsv
results=build/results
mkdir -p "$results"
: >"$results/mutant_proofs.txt"

# One proof job per command, so each time is that of one core
export EQUIV_JOBS=1

failed=0
passed=0
total_start=$(date +%s)

report() {
  echo "$1" | tee -a "$results/mutant_proofs.txt"
}

mapfile -t equivalent < <(awk -F'\t' 'NR > 1 && $9 ~ /^equivalent:/ { print $1 }' "$table")
mapfile -t proved < <(awk -F'\t' 'NR > 1 && $1 != "" { print $1 }' "$proofs" | sort -un)
if [ $# -gt 0 ]; then
  selected=("$@")
else
  selected=("${equivalent[@]}")
fi

for id in "${selected[@]}"; do
  if ! printf '%s\n' "${equivalent[@]}" | grep -q -x "$id"; then
    report "FAIL mutant $id is not marked equivalent in $table"
    failed=$((failed + 1))
    continue
  fi
  if ! printf '%s\n' "${proved[@]}" | grep -q -x "$id"; then
    report "FAIL mutant $id has no proof command in $proofs"
    failed=$((failed + 1))
    continue
  fi
  mapfile -t commands < <(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id { print $2 }' "$proofs")
  for command in "${commands[@]}"; do
    start=$(date +%s)
    log=$(mktemp)
    if bash -c "$command" >"$log" 2>&1; then
      verdict=PASS
      passed=$((passed + 1))
    else
      verdict=FAIL
      failed=$((failed + 1))
    fi
    seconds=$(($(date +%s) - start))
    report "$verdict mutant $id $(printf '%5d' "$seconds") s  $command"
    [ $verdict = FAIL ] && sed 's/^/    /' "$log" | tail -5
    rm -f "$log"
  done
done

# Commands whose row is no longer marked equivalent
for id in "${proved[@]}"; do
  if ! printf '%s\n' "${equivalent[@]}" | grep -q -x "$id"; then
    report "FAIL mutant $id has a proof command but is not marked equivalent"
    failed=$((failed + 1))
  fi
done

echo "mutant proofs: $passed passed, $failed failed, $(($(date +%s) - total_start)) s"
[ "$failed" -eq 0 ]
