#!/usr/bin/env bash
# =============================================================================
# pnr.sh
# Layout of units to detailed route, then the checks
# =============================================================================
# Usage: syn/pnr.sh WORK_HOME UNIT...
# Lays out PNR_JOBS units at a time (syn/slot.sh, each starting with
# PNR_START_KB kB of memory available, and syn/run_unit.sh, THB_PNR=1, limits
# PNR_LIMIT minutes and PNR_MAX_RSS kB each), then checks every unit
# (syn/pnr_check.sh) and runs the gate-level checks (syn/gate.sh, its
# top-level run on the netlists of make synth in SYNTH_WORK). A unit
# named PARENT_glue is the glue of PARENT (syn/glue.sh). A unit that already
# has its route result is only checked, unless PNR_RERUN is 1, which deletes
# the unit's flow folders and runs it again. PNR_WRAP is put in front of each
# unit's run, which is this script again with THB_PNR_ONE=1, so that a glue
# unit's netlist and layout share one slot. Exits non-zero on any failure.
set -u
cd "$(dirname "$0")/.."
work=$1
shift
status=0

# The defaults are those of the Makefile: one job for each two cores and
# each 10 GB of memory
memory_jobs=$(awk '/^MemTotal:/ {print int($2 / 10000000)}' /proc/meminfo)
core_jobs=$(( $(nproc) / 2 ))
default_jobs=$(( memory_jobs < core_jobs ? memory_jobs : core_jobs ))
[ "$default_jobs" -lt 1 ] && default_jobs=1
jobs=${PNR_JOBS:-$default_jobs}
wrap=${PNR_WRAP:-}
export SYNTH_START_KB=${PNR_START_KB:-4000000}
export SYNTH_LIMIT=${PNR_LIMIT:-240}
export SYNTH_MAX_RSS=${PNR_MAX_RSS:-10000000}
mkdir -p "$work"

# Units that are not shipped builds are read from the slice's file lists
slice_lists=$(awk '$2 == "thb_l2_slice" {print $1}' rtl/builds.txt)

# Units of each glue level
glue_parts() {
  case $1 in
    thb_l2_slice_glue) echo "${SYNTH_SLICE_UNITS:-}" ;;
    thb_top_glue)      echo "${SYNTH_TOP_UNITS:-}" ;;
  esac
}

# =============================================================================
# Layout
# =============================================================================

# One unit, glue netlist included, in one slot (THB_PNR_ONE=1)
if [ "${THB_PNR_ONE:-0}" = 1 ]; then
  unit=$1
  args=(THB_PNR=1 NUM_CORES="${NUM_CORES:-2}")
  parts=$(glue_parts "$unit")
  if [ "${unit%_glue}" != "$unit" ]; then
    [ -n "$parts" ] || { echo "FAIL layout $unit: no units given for its level"; exit 1; }
    syn/glue.sh "$work" "${unit%_glue}" $parts -- "${args[@]}" ||
      { echo "FAIL glue $unit (see $work/glue)"; exit 1; }
    args+=(THB_GLUE_NETLIST="$work/glue/$unit.v")
  elif ! grep -q -E " $unit\$" rtl/builds.txt; then
    args+=(THB_LISTS="$slice_lists")
  fi
  syn/run_unit.sh "$work" "$unit" 5_route.odb "${args[@]}" ||
    { echo "FAIL layout $unit (see $work/$unit.log)"; exit 1; }
  echo "ROUTED $unit"
  exit 0
fi

for unit in "$@"; do
  if [ -f "$work/results/asap7/$unit/base/5_route.odb" ] && [ "${PNR_RERUN:-0}" != 1 ]; then
    echo "KEPT $unit (route result present)"
    continue
  fi
  if [ "${PNR_RERUN:-0}" = 1 ]; then
    for folder in results logs reports objects; do
      rm -rf "$work/$folder/asap7/$unit" "$work/$folder/asap7/${unit%_glue}"
    done
  fi
  THB_PNR_ONE=1 syn/slot.sh "$work/slots" "$jobs" $wrap syn/pnr.sh "$work" "$unit" &
done
wait

# =============================================================================
# Checks
# =============================================================================

syn/pnr_check.sh "$work" "$@" || status=1

# Reset from X on every unit's netlists, and one top-level run on a
# full-size netlist from make synth
if [ -x syn/gate.sh ]; then
  syn/gate.sh reset "$work" "$@" || { echo "FAIL gate-level reset checks"; status=1; }
  syn/gate.sh top "${SYNTH_WORK:-build/synth}" || { echo "FAIL gate-level top-level run"; status=1; }
else
  echo "FAIL gate-level checks: syn/gate.sh missing"
  status=1
fi
exit $status
