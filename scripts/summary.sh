#!/usr/bin/env bash
# =============================================================================
# summary.sh
# Count the results of every check
# =============================================================================
set -u
cd "$(dirname "$0")/.."
results=build/results
for check in lint test elab mutants mutant_proofs; do
  if [ ! -s "$results/$check.txt" ]; then
    echo "FAIL $check (no results: the check did not run)" >> "$results/missing.txt"
  fi
done
cat "$results"/*.txt > "$results/all.log" 2>/dev/null
known=$(grep -c '^KNOWN-FAIL' "$results/all.log")
pass=$(grep -c '^PASS' "$results/all.log")
fail=$(grep -c '^FAIL' "$results/all.log")
echo
grep '^FAIL' "$results/all.log"
[ "$known" -gt 0 ] && echo "known failing tests, listed in doc/known_issues.rst: $known"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
