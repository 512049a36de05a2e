#!/usr/bin/env bash
# =============================================================================
# mutant_run.sh
# Apply table mutants to copies and run their tests
# =============================================================================
#
# Usage: scripts/mutant_run.sh [-j N] [ID...]
# MUTANTS_TABLE, MUTANTS_BUILD and MUTANTS_TIMEOUT (seconds) override the
# table, the build folder and the wall-clock limit of one run.

set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
table=${MUTANTS_TABLE:-dv/mutants/mutants.tsv}
out=${MUTANTS_BUILD:-build/mutants}
limit=${MUTANTS_TIMEOUT:-900}
jobs=1

# ---------------------------------------------------------------------------
# One row
# ---------------------------------------------------------------------------

run_one() {
  local id=$1
  local row unit file line kind old new test_name waiver dir result applied
  row=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' "$table")
  IFS=$'\t' read -r _ unit file line kind old new test_name waiver <<<"$row"
  dir="$out/$id"
  local note=
  local reason

  # Copy of the sources
  # A folder that cannot be made or filled, on a full disk for example, is a
  # row that did not run. It is reported with the error and fails the step.
  rm -rf "$dir"
  if ! reason=$(mkdir -p "$dir" 2>&1 && cp -r rtl dv "$dir/" 2>&1); then
    report_one "$id" no-folder "$test_name" "$file" "$line" " (${reason//$'\n'/ })"
    return
  fi

  # One compile job, since the runner already builds several mutants at once
  # and the cache leaves one or two files to compile. A slice mutant builds
  # at -O0, because its run mostly ends at the first failed check and -O1
  # would double its compile time.
  local opt=
  [ "$test_name" = l2_slice ] && opt=-O0
  local applied_ok=no
  local apply_status=0
  local build_status=0
  applied=$(python3 scripts/mutant_apply.py replace "$dir/$file" "$line" "$old" "$new" 2>"$dir/apply.log")
  apply_status=$?
  if [ "$apply_status" -eq 0 ]; then
    applied_ok=yes
    (cd "$dir" && BUILD_OPT=${opt:-${BUILD_OPT:-}} BUILD_JOBS=1 timeout "$limit" "$root/scripts/build_test.sh" "$test_name" obj) \
      >"$dir/build.log" 2>&1
    build_status=$?
  fi

  # A build stopped by the time limit or killed by a signal is not a killed
  # mutant, and it fails the step like any other build that did not finish
  if [ "$apply_status" -eq 3 ]; then
    result=line-gone
  elif [ $applied_ok = no ]; then
    result=not-applied
    note=" ($(tr '\n' ' ' <"$dir/apply.log" 2>/dev/null | sed 's/ *$//' | cut -c1-200))"
  elif [ "$build_status" -eq 124 ]; then
    result=timeout
    note=" (build stopped after $limit s)"
    echo "mutant_run: build stopped by the time limit of $limit s" >>"$dir/build.log"
  elif [ "$build_status" -eq 3 ] || [ "$build_status" -gt 128 ]; then
    result=no-build
    note=" (compiler killed by a signal)"
    echo "mutant_run: build killed by a signal" >>"$dir/build.log"
  elif [ "$build_status" -ne 0 ]; then
    result=no-build
  else
    (cd "$dir" && timeout "$limit" "obj/Vtb_$test_name" +verilator+rand+reset+2 \
      +verilator+seed+1) >"$dir/run.log" 2>&1
    local status=$?
    if [ "$status" -eq 124 ]; then
      result=timeout
    elif [ "$status" -eq 0 ] && grep -q '^TEST PASSED' "$dir/run.log"; then
      result=survived
      case $waiver in
        "") ;;
        equivalent:*) result=equivalent ;;
        *) result=waived ;;
      esac
    else
      result=killed
    fi
  fi

  # Build products go once the result is written, and the logs stay
  if ! echo "$result$note" >"$dir/result"; then
    note="$note (result not written)"
  elif [ -z "${MUTANTS_KEEP:-}" ]; then
    rm -rf "$dir/obj" "$dir/rtl" "$dir/dv"
  fi
  report_one "$id" "$result" "$test_name" "$file" "${applied:-$line}" "$note"
}

report_one() {
  printf '%-4s %-9s %-14s %s:%s%s\n' "$1" "$2" "$3" "$4" "$5" "$6"
}

if [ "${1:-}" = "--one" ]; then
  run_one "$2"
  exit 0
fi

# ---------------------------------------------------------------------------
# All selected rows
# ---------------------------------------------------------------------------

if [ "${1:-}" = "-j" ]; then
  jobs=$2
  shift 2
fi

if [ ! -s "$table" ]; then
  echo "mutants: no table $table" >&2
  exit 1
fi

if [ $# -gt 0 ]; then
  ids=("$@")
else
  mapfile -t ids < <(awk -F'\t' 'NR > 1 && $1 != "" { print $1 }' "$table")
fi
if [ ${#ids[@]} -eq 0 ]; then
  echo "mutants: no rows in $table" >&2
  exit 1
fi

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

# Mutants of the largest tests start first, so that their long builds
# overlap the short ones. Results are still listed in the order of the ids.
declare -A test_bytes=()
order=$(for id in "${ids[@]}"; do
  test_name=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id { print $8 }' "$table")
  if [ -z "${test_bytes[$test_name]:-}" ]; then
    test_bytes[$test_name]=0
    for list in "dv/unit/$test_name/test.f" "dv/top/$test_name/test.f"; do
      [ -f "$list" ] && test_bytes[$test_name]=$(list_bytes "$list")
    done
  fi
  echo "${test_bytes[$test_name]} $id"
done | sort -k1,1nr -k2,2n | awk '{ print $2 }')

export MUTANTS_TABLE=$table MUTANTS_BUILD=$out MUTANTS_TIMEOUT=$limit
echo "$order" | xargs -P "$jobs" -I{} "$0" --one {}

killed=0
survived=0
waived=0
equivalent=0
known_survivors=0
no_build=0
timed_out=0
gone=0
not_run=0
results=build/results
mkdir -p "$results"
for id in "${ids[@]}"; do
  verdict=$(cat "$out/$id/result" 2>/dev/null)
  note=
  case $verdict in *" ("*) note=" (${verdict#* (}" verdict=${verdict%% (*} ;; esac
  # A survivor listed in the known failures stays in the table and is
  # reported, without failing the run, until a test catches it
  known=no
  grep -q -x "mutant $id" dv/known_failures.txt 2>/dev/null && known=yes
  case $verdict in
    killed | waived | equivalent) echo "PASS mutant $id $verdict" ;;
    survived) if [ $known = yes ]; then echo "KNOWN-FAIL mutant $id survived"; else echo "FAIL mutant $id survived"; fi ;;
    "") echo "FAIL mutant $id no result (its folder was not made or its result not written)" ;;
    *) echo "FAIL mutant $id $verdict$note" ;;
  esac >>"$results/mutants.txt"
  [ "$verdict" = survived ] && [ $known = yes ] && verdict=known
  case $verdict in
    killed) killed=$((killed + 1)) ;;
    survived) survived=$((survived + 1)) ;;
    waived) waived=$((waived + 1)) ;;
    known) known_survivors=$((known_survivors + 1)) ;;
    equivalent) equivalent=$((equivalent + 1)) ;;
    no-build) no_build=$((no_build + 1)) ;;
    timeout) timed_out=$((timed_out + 1)) ;;
    line-gone) gone=$((gone + 1)) ;;
    *) not_run=$((not_run + 1)) ;;
  esac
done
table_waivers=$(awk -F'\t' 'NR > 1 && $9 != "" && $9 !~ /^equivalent:/' "$table" | wc -l)

echo "mutants: $killed killed, $survived survived, $waived waived, $equivalent equivalent, $no_build no-build" \
  "($timed_out timeout, $gone line-gone, $not_run not run, $known_survivors known survivors)"
# A row that cannot be applied or built is a check that did not run
if [ "$survived" -gt 0 ] || [ "$timed_out" -gt 0 ] || [ "$no_build" -gt 0 ] || [ "$gone" -gt 0 ] ||
  [ "$not_run" -gt 0 ] || [ "$table_waivers" -gt 2 ]; then
  exit 1
fi
exit 0
