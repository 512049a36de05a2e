#!/usr/bin/env bash
# =============================================================================
# mutant_equiv.sh : bounded equivalence check of a surviving mutant
# =============================================================================
# Usage: scripts/mutant_equiv.sh ID MODULE [PARAM=VALUE...]
# Builds a miter of the original module and the mutant copy made by
# mutant_run.sh and asks the Yosys SAT solver for a difference within four
# cycles of an all-zero start. For a sequential module that is not a proof.
set -euo pipefail
cd "$(dirname "$0")/.."
id=$1
module=$2
shift 2
file=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id { print $3 }' dv/mutants/mutants.tsv)
mutant=build/mutants/$id/$file
[ -f "$mutant" ] || { echo "mutant_equiv: run scripts/mutant_run.sh $id first" >&2; exit 2; }

params=""
for setting in "$@"; do
  params="$params -set ${setting%%=*} ${setting#*=}"
done

# The mutated file, the other files of its folder and the common blocks
others=$(ls "$(dirname "$file")"/*.v rtl/common/*.v | sort -u | grep -v -x "$file" | tr '\n' ' ')

load() {
  echo "read_verilog -Irtl -I$(dirname "$file") $others $1; chparam $params $module;"
  echo "prep -flatten -top $module; memory; opt_clean; rename $module $2; design -stash $2;"
}

script="$(load "$file" gold) $(load "$mutant" gate)
design -copy-from gold -as gold gold; design -copy-from gate -as gate gate;
miter -equiv -flatten -make_assert gold gate miter; hierarchy -top miter;
sat -verify -prove-asserts -set-init-zero -seq 4 miter"
if TMPDIR=/tmp yosys -q -p "$script" >"build/mutants/$id/equiv.log" 2>&1; then
  echo "mutant $id: no difference within four cycles ($module$params)"
else
  echo "mutant $id: a difference was found or the check failed (see build/mutants/$id/equiv.log)"
  exit 1
fi
