#!/usr/bin/env bash
# =============================================================================
# stat.sh
# Flops, muxes and arithmetic per submodule of a unit
# =============================================================================
# Usage: syn/stat.sh WORK_HOME UNIT...
# Elaborates each UNIT with Yosys as the flow reads it (slang, no inferred
# memories, RAM macros as black boxes, the unit's parameters from
# syn/config.mk), keeps its hierarchy, and counts word-level cells after
# proc, opt and wreduce. The counts come before technology mapping, so they
# give where the bits go and not the cells of the mapped netlist.
set -u
cd "$(dirname "$0")/.."
work=$1
shift
mkdir -p "$work/stat"
status=0

for unit in "$@"; do
  vars=$(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk" WORK_HOME="$work" \
    THB_UNIT="$unit" print-VERILOG_FILES print-ADDITIONAL_LIBS print-VERILOG_TOP_PARAMS)
  files=$(echo "$vars" | sed -n 's/^VERILOG_FILES: //p')
  macro_libs=$(echo "$vars" | sed -n 's/^ADDITIONAL_LIBS: //p')
  params=$(echo "$vars" | sed -n 's/^VERILOG_TOP_PARAMS: //p' |
    awk '{for (i = 1; i < NF; i += 2) printf " -G %s=%s", $i, $(i + 1)}')
  script=""
  boxes=""
  for lib in $macro_libs; do
    script="$script read_liberty -lib $lib;"
    boxes="$boxes --blackboxed-module $(basename "$lib" .lib)"
  done
  script="$script read_slang $files -I rtl -D THB_SYNTH_MACROS --top $unit$params"
  script="$script --no-implicit-memories --keep-hierarchy$boxes;"
  script="$script hierarchy -top $unit; proc; opt -fast; wreduce; opt_clean;"
  script="$script tee -q -o $work/stat/$unit.json stat -json -width"
  if yosys -q -l "$work/stat/$unit.log" -p "$script" >/dev/null 2>&1; then
    syn/stat.py "$work/stat/$unit.json" "$unit" "${SYNTH_STAT_DEPTH:-2}"
  else
    echo "FAIL stat $unit (see $work/stat/$unit.log)"
    status=1
  fi
done
exit $status
