#!/usr/bin/env bash
# =============================================================================
# report.sh
# Cell, macro and slack summary of synthesized units
# =============================================================================
# Usage: syn/report.sh WORK_HOME UNIT...
# Exits non-zero when any unit lacks a figure, which is printed as "missing",
# or has a negative slack after synthesis or after floorplan.
set -u
cd "$(dirname "$0")/.."
work=$1
shift

libs=$(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk" \
  WORK_HOME="$work" print-LIB_FILES | sed 's/^LIB_FILES: //')
status=0

# =============================================================================
# Figures of one stage: cells, macros and slack
# =============================================================================

stage() {
  local unit=$1 stage=$2 base=$work/results/asap7/$1/base
  local out=""
  if [ -f "$base/$stage.odb" ]; then
    out=$(THB_LIBS="$libs" THB_ODB="$base/$stage.odb" THB_SDC="$base/1_synth.sdc" \
      THB_PATHS="$work/reports/asap7/$unit/base/thb_${stage}_paths.txt" \
      openroad -no_init -no_splash -exit syn/slack.tcl 2>/dev/null |
      awk '/^THB_(CELLS|MACROS|CELL_AREA|MACRO_AREA|SLACK)/ {v[$1] = $2}
           END {printf "%s %s %s %s %s", v["THB_CELLS"], v["THB_MACROS"],
                v["THB_CELL_AREA"], v["THB_MACRO_AREA"], v["THB_SLACK"]}')
  fi
  set -- $out
  [ $# -eq 5 ] || set -- missing missing missing missing missing
  echo "$1 $2 $3 $4 $5"
}

# Elapsed minutes of one flow log
minutes() {
  local log=$work/logs/asap7/$1/base/$2.log
  [ -f "$log" ] || { echo "missing"; return; }
  # The time is [h:]min:sec, followed by the unit text "[h:]min:sec."
  awk '/^Elapsed time:/ {sub(/\[.*/, "", $3); n = split($3, t, ":")
                         m = (n == 3) ? t[1] * 60 + t[2] + t[3] / 60 : t[1] + t[2] / 60}
       END {if (m == "") print "missing"; else printf "%.1f", m}' "$log"
}

# =============================================================================
# Summary
# =============================================================================

# Areas are those after synthesis, in square micrometres
format="%-20s %10s %7s %9s %9s %9s %10s %7s %9s %9s %7s\n"
printf "$format" unit syn_cells syn_mac cell_um2 macro_um2 syn_ps fp_cells fp_mac fp_ps \
  syn_min fp_min
for unit in "$@"; do
  read -r syn_cells syn_macros cell_area macro_area syn_slack <<<"$(stage "$unit" 1_synth)"
  read -r fp_cells fp_macros _ _ fp_slack <<<"$(stage "$unit" 2_1_floorplan)"
  syn_min=$(minutes "$unit" 1_2_yosys)
  fp_min=$(minutes "$unit" 2_1_floorplan)
  line="$syn_cells $syn_macros $cell_area $macro_area $syn_slack $fp_cells $fp_macros $fp_slack"
  line="$line $syn_min $fp_min"
  case " $line " in
    *" missing "*) status=1 ;;
  esac
  for slack in $syn_slack $fp_slack; do
    case $slack in -*) status=1 ;; esac
  done
  printf "$format" "$unit" $line
done

# Failing paths of each unit after floorplan, grouped by start and end
for unit in "$@"; do
  fails=$work/reports/asap7/$unit/base/thb_2_1_floorplan_paths.txt.fail
  [ -f "$fails" ] && awk -v label="FAIL_PATH $unit" -f syn/fails.awk "$fails" | sort -t' ' -k3n
done
exit $status
