#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# report.sh
# Cell, macro and slack summary of synthesized units
# -----------------------------------------------------------------------------
# Usage: syn/report.sh WORK_HOME UNIT...
set -u
cd "$(dirname "$0")/.."
work=$1
shift

libs=$(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk" \
  WORK_HOME="$work" print-LIB_FILES | sed 's/^LIB_FILES: //')

# Slack of one stage, or a dash when the stage has not run
slack() {
  local unit=$1 stage=$2 base=$work/results/asap7/$1/base
  [ -f "$base/$stage.odb" ] || { echo "-"; return; }
  THB_LIBS="$libs" THB_ODB="$base/$stage.odb" THB_SDC="$base/1_synth.sdc" \
    THB_PATHS="$work/reports/asap7/$unit/base/thb_${stage}_paths.txt" \
    openroad -no_init -no_splash -exit syn/slack.tcl 2>/dev/null |
    awk '/^THB_SLACK/ {print $2}'
}

# Elapsed minutes of one flow log, or a dash when the step did not end
minutes() {
  local log=$work/logs/asap7/$1/base/$2.log
  [ -f "$log" ] || { echo "-"; return; }
  awk '/^Elapsed time:/ {split($3, t, ":"); m = (NF && length(t) == 3) ? t[1] * 60 + t[2] : t[1] + t[2] / 60}
       END {if (m == "") print "-"; else printf "%.1f", m}' "$log"
}

printf "%-14s %10s %8s %12s %12s %10s %10s\n" \
  unit cells macros synth_ps floorplan_ps synth_min fp_min
for unit in "$@"; do
  stat=$work/reports/asap7/$unit/base/synth_stat.txt
  # A hierarchical run ends with the totals of the whole design
  if [ -f "$stat" ]; then
    cells=$(awk '/^=== design hierarchy ===/ {n = 0} / cells$/ {n = $1} END {print n}' "$stat")
    macros=$(awk '/^=== design hierarchy ===/ {n = 0} $2 ~ /^fake/ || $3 ~ /^fake/ {n += $1} END {print n + 0}' "$stat")
  else
    cells=-
    macros=-
  fi
  printf "%-14s %10s %8s %12s %12s %10s %10s\n" "$unit" "$cells" "$macros" \
    "$(slack "$unit" 1_synth)" "$(slack "$unit" 2_1_floorplan)" \
    "$(minutes "$unit" 1_2_yosys)" "$(minutes "$unit" 2_1_floorplan)"
done
