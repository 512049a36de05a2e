#!/usr/bin/env bash
# =============================================================================
# top.sh
# Bottom-up synthesis and timing of thb_top
# =============================================================================
# Usage: syn/top.sh WORK_HOME UNIT...
# Each UNIT (a module that thb_top instantiates) is run once through
# synthesis and floorplan, unless WORK_HOME already holds its floorplan or
# the record of a stopped run (UNIT.rss, removed to run it again), or
# SYNTH_TOP_RUN is 0. A timing model is written from each unit result. The
# top level is then synthesized with the units as black boxes and timed with
# the models, a unit without a result being linked as a port-only cell. The
# summary counts every unit once per instance. Exits non-zero when a figure
# is missing.
set -u
cd "$(dirname "$0")/.."
work=$1
shift
units="$*"
status=0

libs=$(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk" \
  WORK_HOME="$work" print-LIB_FILES | sed 's/^LIB_FILES: //')
models=$work/models
mkdir -p "$models"

# =============================================================================
# Units, one run each
# =============================================================================

for unit in $units; do
  base=$work/results/asap7/$unit/base
  if [ "${SYNTH_TOP_RUN:-1}" = 1 ] && [ ! -f "$base/2_1_floorplan.odb" ] &&
    [ ! -f "$work/$unit.rss" ]; then
    syn/run_unit.sh "$work" "$unit" 2_1_floorplan.odb || echo "FAIL synth $unit"
  fi
done

# =============================================================================
# Timing models of the units after synthesis and after floorplan
# =============================================================================

for unit in $units; do
  base=$work/results/asap7/$unit/base
  for stage in 1_synth 2_1_floorplan; do
    model=$models/${unit}_$stage.lib
    rm -f "$model"
    [ -f "$base/$stage.odb" ] || continue
    THB_LIBS="$libs" THB_ODB="$base/$stage.odb" THB_SDC="$base/1_synth.sdc" \
      THB_MODEL_NAME="${unit}_$stage" THB_MODEL="$model" \
      openroad -no_init -no_splash -exit syn/model.tcl > "$models/${unit}_$stage.log" 2>&1 ||
      rm -f "$model"
  done
done

# =============================================================================
# Top level with the units as black boxes
# =============================================================================

syn/run_unit.sh "$work" thb_top 1_2_yosys.v THB_BLACKBOXES="$units" ||
  echo "FAIL synth thb_top"
netlist=$work/results/asap7/thb_top/base/1_2_yosys.v

# Port-only cells for the units without a model
rm -f "$models/stubs.v"
if [ -f "$netlist" ]; then
  selection=$(for unit in $units; do printf ' =%s' "$unit"; done)
  yosys -q -p "read_rtlil $work/results/asap7/thb_top/base/1_1_yosys_canonicalize.rtlil;
    select$selection; write_verilog -blackboxes -selected $models/stubs.v" \
    > "$models/stubs.log" 2>&1
fi

# Worst slack of the top level at one stage, and the models it used
top_stage() {
  local stage=$1 unit stage_libs="$libs" used="" shells=""
  [ -f "$models/stubs.v" ] || return
  for unit in $units; do
    if [ -f "$models/${unit}_$stage.lib" ]; then
      stage_libs="$stage_libs $models/${unit}_$stage.lib"
      used="$used $unit"
    else
      shells="$shells $unit"
    fi
  done
  if [ -n "$shells" ]; then
    syn/shell_lib.py "$models/stubs.v" thb_shells "$models/shells_$stage.lib" $shells
    stage_libs="$stage_libs $models/shells_$stage.lib"
  fi
  # OpenSTA reads no parameter values, and the models need none
  perl -0pe 's/\s#\((?:[^()]|\([^()]*\))*\)/ /g' "$netlist" > "$models/thb_top.v"
  THB_LIBS="$stage_libs" THB_NETLIST="$models/thb_top.v" THB_SDC="$PWD/syn/thb.sdc" \
    THB_PATHS="$work/reports/asap7/thb_top/base/thb_top_${stage}_paths.txt" \
    timeout "${SYNTH_STA_LIMIT:-30}m" sta -no_init -no_splash -exit syn/top_slack.tcl \
    2>"$models/thb_top_$stage.log" | sed "s/^THB_SLACK/THB_SLACK_$stage/"
  echo "THB_MODELS_$stage${used:- none}"
  echo "THB_SHELLS_$stage${shells:- none}"
}

mkdir -p "$work/reports/asap7/thb_top/base"
top_syn=$(top_stage 1_synth)
top_fp=$(top_stage 2_1_floorplan)

# =============================================================================
# Summary
# =============================================================================

units_table=$(syn/report.sh "$work" $units) || status=1
echo "$units_table"
echo

format="%-16s %9s %10s %8s %9s %9s\n"
printf "$format" unit instances cells macros syn_ps fp_ps
{
  echo "$units_table" | tail -n +2
  echo "$top_syn" | awk '/^THB_INSTANCES/ {print "INST", $2, $3} /^THB_GLUE/ {print "GLUE", $2}
                         /^THB_SLACK_1_synth/ {print "TOPSYN", $2}'
  echo "$top_fp" | awk '/^THB_SLACK_2_1_floorplan/ {print "TOPFP", $2}'
} | awk -v format="$format" '
  $1 == "INST"   {inst[$2] = $3; next}
  $1 == "GLUE"   {glue = $2; next}
  $1 == "TOPSYN" {topsyn = $2; next}
  $1 == "TOPFP"  {topfp = $2; next}
  {order[++n] = $1; cells[$1] = $2; macros[$1] = $3; syn[$1] = $4; fp[$1] = $7}
  function worst(a, b) {
    if (a == "missing" || b == "missing" || a == "") return "missing"
    return (b == "" || a + 0 < b + 0) ? a : b
  }
  END {
    missing = (glue == "" || topsyn == "")
    total_cells = glue; total_macros = 0; wsyn = topsyn; wfp = topfp
    for (i = 1; i <= n; i++) {
      u = order[i]; k = (u in inst) ? inst[u] : 0
      printf format, u, k, cells[u], macros[u], syn[u], fp[u]
      if (k == 0 || cells[u] == "missing") missing = 1
      total_cells += k * cells[u]; total_macros += k * macros[u]
      wsyn = worst(wsyn, syn[u]); wfp = worst(wfp, fp[u])
    }
    printf format, "top level", 1, glue == "" ? "missing" : glue, 0,
      topsyn == "" ? "missing" : topsyn, topfp == "" ? "missing" : topfp
    if (missing) {total_cells = "missing"; total_macros = "missing"}
    printf format, "total", "", total_cells, total_macros, wsyn, wfp == "" ? "missing" : wfp
    exit missing
  }' || status=1

echo "$top_syn" | grep '^THB_\(MODELS\|SHELLS\)'
echo "$top_fp" | grep '^THB_\(MODELS\|SHELLS\)'
exit $status
