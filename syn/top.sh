#!/usr/bin/env bash
# =============================================================================
# top.sh
# Bottom-up synthesis and timing of a parent unit
# =============================================================================
# Usage: syn/top.sh WORK_HOME PARENT UNIT...
# Each UNIT (a module somewhere below PARENT) is run once through synthesis
# and floorplan, SYNTH_JOBS runs at a time over every level (syn/slot.sh,
# each run put behind SYNTH_WRAP when given), unless WORK_HOME already holds its floorplan or the record
# of a stopped run (UNIT.rss, removed to run it again), or SYNTH_TOP_RUN is 0.
# A unit that is itself built bottom-up (the L2 slice, from
# SYNTH_SLICE_UNITS) is run by this script first, and its summary and model
# are taken instead. A timing model is written from each unit result. The
# parent is then synthesized with the units as black boxes and timed with
# the models, a unit without a result being linked as a port-only cell. The
# summary counts every unit once per instance and gives a total row,
# which the level above reads. Exits non-zero when a figure is missing or
# the worst slack after synthesis or after floorplan is negative.
set -u
cd "$(dirname "$0")/.."
work=$1
parent=$2
shift 2
units="$*"
status=0

libs=$(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk" \
  WORK_HOME="$work" print-LIB_FILES | sed 's/^LIB_FILES: //')
models=$work/models
mkdir -p "$models"

# Units below the parent that are not shipped builds take its file lists
lists=$(awk -v top="$parent" '$2 == top {print $1}' rtl/builds.txt)

# Units built bottom-up, with the units below them
parts() {
  case $1 in
    thb_l2_slice) echo "${SYNTH_SLICE_UNITS:-}" ;;
  esac
}

# =============================================================================
# Units, one run each, and their timing models
# =============================================================================

# Each unit runs in the background, bounded by the slots of syn/slot.sh
slot() {
  syn/slot.sh "$work/slots" "${SYNTH_JOBS:-4}" ${SYNTH_WRAP:-} "$@"
}

# Models after synthesis and after floorplan. A unit built bottom-up has
# written its own, and a model newer than its unit result is kept.
models_of() {
  local unit=$1 stage model base=$work/results/asap7/$1/base
  for stage in 1_synth 2_1_floorplan; do
    model=$models/${unit}_$stage.lib
    [ -f "$base/$stage.odb" ] && [ "$model" -nt "$base/$stage.odb" ] && continue
    rm -f "$model"
    [ -f "$base/$stage.odb" ] || continue
    THB_LIBS="$libs" THB_ODB="$base/$stage.odb" THB_SDC="$base/1_synth.sdc" \
      THB_MODEL_NAME="${unit}_$stage" THB_MODEL="$model" \
      slot openroad -no_init -no_splash -exit syn/model.tcl > "$models/${unit}_$stage.log" 2>&1 ||
      rm -f "$model"
  done
}

# The parent with the units as black boxes needs no unit result, so it
# runs beside them
{ slot syn/run_unit.sh "$work" "$parent" 1_2_yosys.v THB_BLACKBOXES="$units" ||
  echo "FAIL synth $parent"; } &

for unit in $units; do
  base=$work/results/asap7/$unit/base
  if [ -n "$(parts "$unit")" ]; then
    { syn/top.sh "$work" "$unit" $(parts "$unit") > "$work/$unit.summary" ||
      echo "FAIL synth $unit (bottom-up)"; } &
    continue
  fi
  {
    if [ "${SYNTH_TOP_RUN:-1}" = 1 ] && [ ! -f "$base/2_1_floorplan.odb" ] &&
      [ ! -f "$work/$unit.rss" ]; then
      unit_lists=$lists
      grep -q -E " $unit\$" rtl/builds.txt && unit_lists=""
      slot syn/run_unit.sh "$work" "$unit" 2_1_floorplan.odb ${unit_lists:+THB_LISTS=$unit_lists} ||
        echo "FAIL synth $unit"
    fi
    models_of "$unit"
  } &
done
wait

# =============================================================================
# Parent timed with the unit models
# =============================================================================

netlist=$work/results/asap7/$parent/base/1_2_yosys.v

# Port-only cells for the units without a model
stubs=$models/${parent}_stubs.v
rm -f "$stubs"
if [ -f "$netlist" ]; then
  selection=$(for unit in $units; do printf ' =%s' "$unit"; done)
  yosys -q -p "read_rtlil $work/results/asap7/$parent/base/1_1_yosys_canonicalize.rtlil;
    select$selection; write_verilog -blackboxes -selected $stubs" \
    > "$models/${parent}_stubs.log" 2>&1
fi

# Figures of the parent level at one stage, and the models it used
parent_stage() {
  local stage=$1 unit stage_libs="$libs" used="" shells=""
  [ -f "$stubs" ] || return
  for unit in $units; do
    if [ -f "$models/${unit}_$stage.lib" ]; then
      stage_libs="$stage_libs $models/${unit}_$stage.lib"
      used="$used $unit"
    else
      shells="$shells $unit"
    fi
  done
  if [ -n "$shells" ]; then
    syn/shell_lib.py "$stubs" "${parent}_shells" "$models/${parent}_shells_$stage.lib" $shells
    stage_libs="$stage_libs $models/${parent}_shells_$stage.lib"
  fi

  # A model of the parent is written only when every unit has one
  local model=$models/${parent}_$stage.lib
  rm -f "$model"
  local model_env=()
  [ -z "$shells" ] && model_env=(THB_MODEL="$model" THB_MODEL_NAME="${parent}_$stage")

  # OpenSTA reads no parameter values, and the models need none
  perl -0pe 's/\s#\((?:[^()]|\([^()]*\))*\)/ /g' "$netlist" > "$models/$parent.v"
  env "${model_env[@]}" THB_TOP="$parent" THB_LIBS="$stage_libs" \
    THB_NETLIST="$models/$parent.v" THB_SDC="$PWD/syn/thb.sdc" \
    THB_PATHS="$work/reports/asap7/$parent/base/${parent}_${stage}_paths.txt" \
    timeout "${SYNTH_STA_LIMIT:-30}m" sta -no_init -no_splash -exit syn/top_slack.tcl \
    2>"$models/${parent}_$stage.log" | sed "s/^THB_SLACK/THB_SLACK_$stage/"
  echo "THB_MODELS_$stage${used:- none}"
  echo "THB_SHELLS_$stage${shells:- none}"
}

mkdir -p "$work/reports/asap7/$parent/base"
parent_syn=$(parent_stage 1_synth)
parent_fp=$(parent_stage 2_1_floorplan)

# =============================================================================
# Summary
# =============================================================================

# Units run alone, then the total rows of the units built bottom-up
flat_units=""
for unit in $units; do
  [ -n "$(parts "$unit")" ] || flat_units="$flat_units $unit"
done
units_table=""
if [ -n "$flat_units" ]; then
  units_table=$(syn/report.sh "$work" $flat_units) || status=1
  echo "$units_table"
  echo
fi

format="%-20s %9s %10s %7s %10s %10s %8s %8s\n"
printf "$format" unit instances cells macros cell_um2 macro_um2 syn_ps fp_ps
{
  # unit, cells, macros, cell area, macro area, slack after synthesis and
  # after floorplan
  echo "$units_table" | tail -n +2 | awk 'NF && $1 != "FAIL_PATH" {print $1, $2, $3, $4, $5, $6, $9}'
  for unit in $units; do
    [ -n "$(parts "$unit")" ] || continue
    awk -v unit="$unit" '$1 == "total" {print unit, $3, $4, $5, $6, $7, $8; found = 1}
      END {if (!found) print unit, "missing missing missing missing missing missing"}' \
      "$work/$unit.summary" 2>/dev/null ||
      echo "$unit missing missing missing missing missing missing"
  done
  echo "$parent_syn" | awk '/^THB_INSTANCES/ {print "INST", $2, $3}
    /^THB_(GLUE|GLUE_MACROS|GLUE_AREA|GLUE_MACRO_AREA)/ {print $1, $2}
    /^THB_SLACK_1_synth/ {print "PARENT_SYN", $2}'
  echo "$parent_fp" | awk '/^THB_SLACK_2_1_floorplan/ {print "PARENT_FP", $2}'
} | awk -v format="$format" -v parent="$parent" '
  $1 == "INST"                {inst[$2] = $3; next}
  $1 == "THB_GLUE"            {glue = $2; next}
  $1 == "THB_GLUE_MACROS"     {glue_macros = $2; next}
  $1 == "THB_GLUE_AREA"       {glue_area = $2; next}
  $1 == "THB_GLUE_MACRO_AREA" {glue_macro_area = $2; next}
  $1 == "PARENT_SYN"          {parent_syn = $2; next}
  $1 == "PARENT_FP"           {parent_fp = $2; next}
  {order[++n] = $1; cells[$1] = $2; macros[$1] = $3; area[$1] = $4; macro_area[$1] = $5
   syn[$1] = $6; fp[$1] = $7}
  function worst(a, b) {
    if (a == "missing" || b == "missing" || a == "") return "missing"
    return (b == "" || a + 0 < b + 0) ? a : b
  }
  function shown(value) {
    return value == "" ? "missing" : value
  }
  END {
    missing = (glue == "" || parent_syn == "" || parent_fp == "")
    total_cells = glue; total_macros = glue_macros
    total_area = glue_area; total_macro_area = glue_macro_area
    wsyn = parent_syn; wfp = parent_fp
    for (i = 1; i <= n; i++) {
      u = order[i]; k = (u in inst) ? inst[u] : 0
      printf format, u, k, cells[u], macros[u], area[u], macro_area[u], syn[u], fp[u]
      if (k == 0 || cells[u] == "missing" || fp[u] == "missing") missing = 1
      total_cells += k * cells[u]; total_macros += k * macros[u]
      total_area += k * area[u]; total_macro_area += k * macro_area[u]
      wsyn = worst(wsyn, syn[u]); wfp = worst(wfp, fp[u])
    }
    printf format, "parent level", 1, shown(glue), shown(glue_macros), shown(glue_area),
      shown(glue_macro_area), shown(parent_syn), shown(parent_fp)
    if (missing) {
      total_cells = "missing"; total_macros = "missing"
      total_area = "missing"; total_macro_area = "missing"
    }
    printf format, "total", "-", total_cells, total_macros, total_area, total_macro_area,
      shown(wsyn), shown(wfp)
    exit (missing || wsyn == "" || wfp == "" || wsyn + 0 < 0 || wfp + 0 < 0)
  }' || status=1

echo "$parent_syn" | grep '^THB_\(MODELS\|SHELLS\)'
echo "$parent_fp" | grep '^THB_\(MODELS\|SHELLS\)'

# Failing paths of the parent level after floorplan, grouped by start and end
fails=$work/reports/asap7/$parent/base/${parent}_2_1_floorplan_paths.txt.fail
[ -f "$fails" ] && awk -v label="FAIL_PATH $parent" -f syn/fails.awk "$fails" | sort -t' ' -k3n
exit $status
