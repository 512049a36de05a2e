#!/usr/bin/env bash
# =============================================================================
# summary.sh
# Count the results of every check
# =============================================================================
set -u
cd "$(dirname "$0")/.."
results=build/results
for check in lint test elab mutants mutant_proofs formal; do
  if [ ! -s "$results/$check.txt" ]; then
    echo "FAIL $check (no results: the check did not run)" >> "$results/missing.txt"
  fi
done
# A failing proof listed as "formal NAME" in dv/known_failures.txt is known
cat "$results"/*.txt 2>/dev/null | awk '
  FILENAME == "dv/known_failures.txt" { known[$0] = 1; next }
  $1 == "FAIL" && $2 == "formal" && (("formal " $3) in known) { $1 = "KNOWN-FAIL" }
  { print }' dv/known_failures.txt - > "$results/all.log"
known=$(grep -c '^KNOWN-FAIL' "$results/all.log")
pass=$(grep -c '^PASS' "$results/all.log")
fail=$(grep -c '^FAIL' "$results/all.log")
echo
grep '^FAIL' "$results/all.log"
# An excused check that passed is reported, so its line can be removed
grep '^NOTE' "$results/all.log"
[ "$known" -gt 0 ] && echo "known failing tests, listed in doc/known_issues.rst: $known"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
