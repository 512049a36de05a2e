#!/usr/bin/env bash
# =============================================================================
# mutant_proofs.sh
# Run the induction proof of every equivalent mutant
# =============================================================================
#
# Usage: scripts/mutant_proofs.sh [ID...]
# Runs the commands of dv/mutants/proofs.tsv, JOBS rows at a time (one unless
# given) and the commands of one row one after the other, and prints one PASS
# or FAIL line per command with its wall time, in the order of the rows. A row
# of the table marked equivalent without a command, a command whose row is
# not marked equivalent, and a command that cannot run all fail. Exits
# non-zero if any line failed.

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

jobs=${JOBS:-1}
work=build/mutant_proofs
rm -rf "$work"
mkdir -p "$work"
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

# =============================================================================
# Commands of one row
# =============================================================================

# Each row writes its lines to a file of its own, and the lines are printed
# in the order of the rows once every row has ended. Rows run side by side,
# and the commands of one row share its folder, so they run in turn.
prove_row() {
  local id=$1 out=$work/$1.lines command start seconds verdict log
  local commands=()
  mapfile -t commands < <(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id { print $2 }' "$proofs")
  for command in "${commands[@]}"; do
    start=$(date +%s)
    log=$(mktemp)
    if bash -c "$command" >"$log" 2>&1; then
      verdict=PASS
    else
      verdict=FAIL
    fi
    seconds=$(($(date +%s) - start))
    echo "$verdict mutant $id $(printf '%5d' "$seconds") s  $command" >>"$out"
    [ $verdict = FAIL ] && sed 's/^/    /' "$log" | tail -5 >>"$out"
    rm -f "$log"
  done
}
export -f prove_row
export proofs work

# =============================================================================
# All selected rows
# =============================================================================

runnable=()
for id in "${selected[@]}"; do
  if ! printf '%s\n' "${equivalent[@]}" | grep -q -x "$id"; then
    echo "FAIL mutant $id is not marked equivalent in $table" >"$work/$id.lines"
  elif ! printf '%s\n' "${proved[@]}" | grep -q -x "$id"; then
    echo "FAIL mutant $id has no proof command in $proofs" >"$work/$id.lines"
  else
    runnable+=("$id")
  fi
done
[ ${#runnable[@]} -gt 0 ] &&
  printf '%s\n' "${runnable[@]}" | xargs -P "$jobs" -I{} bash -c 'prove_row {}'

for id in "${selected[@]}"; do
  if [ -s "$work/$id.lines" ]; then
    cat "$work/$id.lines"
  else
    echo "FAIL mutant $id (no result)"
  fi
done | while IFS= read -r line; do
  case $line in
    "    "*) echo "$line" ;;
    *) report "$line" ;;
  esac
done

# Commands whose row is no longer marked equivalent
for id in "${proved[@]}"; do
  if ! printf '%s\n' "${equivalent[@]}" | grep -q -x "$id"; then
    report "FAIL mutant $id has a proof command but is not marked equivalent"
  fi
done

passed=$(grep -c '^PASS' "$results/mutant_proofs.txt")
failed=$(grep -c '^FAIL' "$results/mutant_proofs.txt")
echo "mutant proofs: $passed passed, $failed failed, $(($(date +%s) - total_start)) s"
[ "$failed" -eq 0 ]
