#!/usr/bin/env bash
# =============================================================================
# pnr_check.sh
# Layout checks and summary of routed units
# =============================================================================
# Usage: syn/pnr_check.sh WORK_HOME UNIT...
# Checks each unit's 5_route.odb in WORK_HOME with syn/pnr_check.tcl and the
# detailed router's reports, prints one row per unit and exits non-zero when
# a unit misses a requirement or lacks a figure. The check's own reports go
# to the unit's reports folder, or below PNR_CHECK_REPORTS when given.
set -u
cd "$(dirname "$0")/.."
work=$1
shift
status=0

flow_vars=$(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk" \
  WORK_HOME="$work" print-WC_LIB_FILES print-BC_LIB_FILES print-RCX_RULES)
wc_libs=$(echo "$flow_vars" | sed -n 's/^WC_LIB_FILES: //p')
bc_libs=$(echo "$flow_vars" | sed -n 's/^BC_LIB_FILES: //p')
rcx_rules=$(echo "$flow_vars" | sed -n 's/^RCX_RULES: //p')

# =============================================================================
# Figures of one unit
# =============================================================================

# Violations in the router's last report and in its log's last count
drc_count() {
  local report=$work/reports/asap7/$1/base/5_route_drc.rpt
  local log=$work/logs/asap7/$1/base/5_2_route.log
  local from_report="" from_log=""
  [ -f "$report" ] && from_report=$(grep -c 'violation type' "$report")
  [ -f "$log" ] && from_log=$(awk '/Number of violations =/ {n = $NF; sub(/\.$/, "", n)}
    END {print n}' "$log")
  if [ -z "$from_report$from_log" ]; then
    echo missing
  else
    printf '%s\n%s\n' "${from_report:-0}" "${from_log:-0}" | sort -n | tail -1
  fi
}

# Minutes over every step log, and the peak memory in GB (the run's own
# record where syn/run_unit.sh ran it, else the largest step)
run_cost() {
  local logs=$work/logs/asap7/$1/base record=$work/$1.rss
  local minutes peak
  minutes=$(cat "$logs"/*.log 2>/dev/null | awk '/^Elapsed time:/ {
      sub(/\[.*/, "", $3); n = split($3, t, ":")
      m += (n == 3) ? t[1] * 60 + t[2] + t[3] / 60 : t[1] + t[2] / 60; found = 1}
    END {if (found) printf "%.0f", m; else print "missing"}')
  if [ -f "$record" ]; then
    peak=$(awk '{printf "%.1f", $3 / 1048576}' "$record")
  else
    peak=$(cat "$logs"/*.log 2>/dev/null | awk '/Peak memory:/ {
        v = $NF; sub(/KB\.?$/, "", v); if (v + 0 > p) p = v + 0}
      END {if (p) printf "%.1f", p / 1048576; else print "missing"}')
  fi
  echo "$minutes $peak"
}

# =============================================================================
# Summary
# =============================================================================

format="%-20s %7s %6s %8s %8s %8s %8s %8s %5s %8s %7s %7s  %s\n"
printf "$format" unit cells macros area_um2 wc_setup wc_hold bc_setup bc_hold drc unrouted minutes peak_gb verdict
for unit in "$@"; do
  base=$work/results/asap7/$unit/base
  reports=${PNR_CHECK_REPORTS:-$work/reports/asap7}/$unit/base
  figures=""
  mkdir -p "$reports"
  if [ -f "$base/5_route.odb" ]; then
    figures=$(THB_WC_LIBS="$wc_libs" THB_BC_LIBS="$bc_libs" THB_RCX_RULES="$rcx_rules" \
      THB_ODB="$base/5_route.odb" THB_SDC="$PWD/syn/thb.sdc" THB_REPORTS="$reports" \
      timeout "${PNR_CHECK_LIMIT:-60}m" openroad -no_init -no_splash -exit syn/pnr_check.tcl \
      2>&1 | tee "$reports/thb_pnr_check.log" | grep '^THB_')
  fi
  value() {
    local found
    found=$(echo "$figures" | awk -v key="THB_$1" '$1 == key {print $2}' | tail -1)
    echo "${found:-missing}"
  }
  cells=$(value CELLS)
  macros=$(value MACROS)
  area=$(value AREA)
  wc_setup=$(value WC_SETUP)
  wc_hold=$(value WC_HOLD)
  bc_setup=$(value BC_SETUP)
  bc_hold=$(value BC_HOLD)
  unrouted=$(value UNROUTED)
  routed=$(value ROUTED)
  port_misses=$(value PORT_MISSES)
  warnings=$(value SETUP_WARNINGS)
  drc=$(drc_count "$unit")
  read -r minutes peak <<<"$(run_cost "$unit")"

  misses=""
  [ -f "$base/5_route.odb" ] || misses="$misses,no_route"
  for figure in cells macros area wc_setup wc_hold bc_setup bc_hold unrouted routed \
    port_misses warnings drc minutes peak; do
    [ "${!figure}" = missing ] && misses="$misses,${figure}_missing"
  done
  for figure in wc_setup wc_hold bc_setup bc_hold; do
    [ "${!figure}" != missing ] && [ "${!figure}" -lt 0 ] && misses="$misses,$figure"
  done
  [ "$routed" = 0 ] && misses="$misses,not_routed"
  for figure in drc unrouted port_misses warnings; do
    [ "${!figure}" != missing ] && [ "${!figure}" -gt 0 ] && misses="$misses,$figure"
  done
  verdict=pass
  if [ -n "$misses" ]; then
    verdict="FAIL ${misses#,}"
    status=1
  fi
  printf "$format" "$unit" "$cells" "$macros" "$area" "$wc_setup" "$wc_hold" "$bc_setup" \
    "$bc_hold" "$drc" "$unrouted" "$minutes" "$peak" "$verdict"
done
exit $status
