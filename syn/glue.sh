#!/usr/bin/env bash
# =============================================================================
# glue.sh
# Glue netlist of a parent level for layout
# =============================================================================
# Usage: syn/glue.sh WORK_HOME PARENT UNIT... [-- VARIABLE=VALUE...]
# Synthesizes PARENT with the units as black boxes (syn/run_unit.sh), turns
# the pins of every unit instance into ports of the netlist (Yosys expose
# -evert), drops the ports that touch no glue cell (syn/glue.py) and writes
# the module PARENT_glue to WORK_HOME/glue/PARENT_glue.v. Variables after --
# go to the flow.
set -u
cd "$(dirname "$0")/.."
work=$1
parent=$2
shift 2
units=""
while [ $# -gt 0 ] && [ "$1" != "--" ]; do
  units="$units $1"
  shift
done
[ $# -gt 0 ] && shift

glue=${parent}_glue
base=$work/results/asap7/$parent/base
out=$work/glue
mkdir -p "$out"

syn/run_unit.sh "$work" "$parent" 1_2_yosys.v THB_BLACKBOXES="${units# }" "$@" || exit 1

# =============================================================================
# Unit pins as ports
# =============================================================================

# The unit stubs give the pin directions. Parameter values are stripped
# because the stubs hold the ports as the parent elaborated them.
selection=$(for unit in $units; do printf ' =%s' "$unit"; done)
instances=$(for unit in $units; do printf ' %s/t:%s' "$parent" "$unit"; done)
yosys -q -l "$out/$glue.stubs.log" -p "read_rtlil $base/1_1_yosys_canonicalize.rtlil;
  select$selection; write_verilog -blackboxes -selected $out/$parent.stubs.v" >/dev/null 2>&1 || exit 1
perl -0pe 's/\s#\((?:[^()]|\([^()]*\))*\)/ /g' "$base/1_2_yosys.v" > "$out/$parent.v" || exit 1

yosys -q -l "$out/$glue.expose.log" -p "read_verilog -lib $out/$parent.stubs.v;
  read_verilog $out/$parent.v; expose -evert -sep __$instances;
  splitnets -ports -format __; opt_clean; rename $parent $glue;
  write_json $out/$glue.full.json" >/dev/null || exit 1

syn/glue.py "$out/$glue.full.json" "$out/$glue.json" "$glue" || exit 1

# Internal names of port nets are purged, so that the netlist holds no
# assignment, as the flow's own synthesis leaves it
yosys -q -l "$out/$glue.write.log" -p "read_json $out/$glue.json; opt_clean -purge;
  write_verilog -noattr $out/$glue.v" >/dev/null || exit 1
if grep -q '^ *assign ' "$out/$glue.v"; then
  echo "glue.sh: $out/$glue.v holds assignments"
  exit 1
fi
rm -f "$out/$glue.full.json" "$out/$glue.json" "$out/$parent.v"
