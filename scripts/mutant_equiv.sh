#!/usr/bin/env bash
# =============================================================================
# mutant_equiv.sh
# Induction proof that a surviving mutant is equivalent
# =============================================================================
# Usage: scripts/mutant_equiv.sh ID MODULE [--mem2reg | --miter] [PARAM=VALUE...] [REGISTER...]
# Runs eqy on the original module and a mutant copy of its file. Signals of
# the same name are matched, and each partition between matched signals is
# proved by k-induction (strategy sby, engine smtbmc, up to EQUIV_DEPTH
# steps), so the two agree in every state in which their matched registers
# agree. A REGISTER argument (a name pattern) is left unmatched, for a mutant
# that changes a value no output reads. Its partition then holds both copies
# of it, which must agree again within EQUIV_DEPTH cycles. With --mem2reg,
# register arrays are read as named registers, so their entries are matched.
# With --miter, for a module without state, SymbiYosys proves one miter of
# the two flattened copies instead, whose outputs must agree for every input.
# Read-only tables are mapped to logic, and the script stops if either copy
# still holds a flip-flop, latch or memory.
# Exits non-zero unless every partition, or the miter, is proved.
set -euo pipefail
cd "$(dirname "$0")/.."
id=$1
module=$2
shift 2

row=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' dv/mutants/mutants.tsv)
[ -n "$row" ] || { echo "mutant_equiv: no row $id" >&2; exit 2; }
IFS=$'\t' read -r _ _ file line _ old new _ <<<"$row"

params=""
unmatched=""
read_options=""
miter=no
for word in "$@"; do
  case $word in
    --mem2reg) read_options="-mem2reg" ;;
    --miter) miter=yes ;;
    *=*) params="$params -set ${word%%=*} ${word#*=}" ;;
    *) unmatched="$unmatched $word" ;;
  esac
done

# Mutant copy of the one file
dir=build/mutants/$id/equiv
rm -rf "$dir"
mkdir -p "$dir/$(dirname "$file")"
mutant=$dir/$file
cp "$file" "$mutant"
python3 scripts/mutant_apply.py replace "$mutant" "$line" "$old" "$new" >/dev/null

# The mutated file, the other files of its folder and the common blocks
others=$(ls "$(dirname "$file")"/*.v rtl/common/*.v | sort -u | grep -v -x "$file" | tr '\n' ' ')

design() {
  echo "read_verilog $read_options -Irtl -I$(dirname "$file") $others $1"
  echo "chparam $params $module"
  echo "prep -flatten -top $module"
  echo "memory"
}

# =============================================================================
# Miter of a module without state
# =============================================================================

if [ $miter = yes ]; then
  here=$(pwd)
  copy() {
    echo "read_verilog -I$here/rtl -I$here/$(dirname "$file") $(echo $others | sed "s#\(^\| \)rtl/#\1$here/rtl/#g") $here/$1"
    echo "chparam $params $module"
    echo "prep -flatten -top $module"
    echo "memory_map"
    echo "select -assert-none t:\$*ff* t:\$*latch* t:\$mem*"
    echo "rename $module $2"
    echo "design -stash $2"
  }
  {
    echo "[options]"
    echo "mode prove"
    echo "depth 1"
    echo
    echo "[engines]"
    echo "smtbmc"
    echo
    echo "[script]"
    copy "$file" gold
    copy "$mutant" gate
    echo "design -copy-from gold -as gold gold"
    echo "design -copy-from gate -as gate gate"
    echo "miter -equiv -flatten -make_assert gold gate miter"
    echo "hierarchy -top miter"
  } >"$dir/miter.sby"
  if (cd "$dir" && TMPDIR=/tmp timeout "${EQUIV_TIMEOUT:-3600}" sby -f miter.sby >miter.log 2>&1) &&
    grep -q 'DONE (PASS' "$dir/miter.log"; then
    echo "mutant $id: miter proved equal for every input ($module$params)"
  else
    echo "mutant $id: not proved (see $dir/miter.log)"
    exit 1
  fi
  exit 0
fi

# =============================================================================
# Proof
# =============================================================================

{
  echo "[gold]"
  design "$file"
  echo
  echo "[gate]"
  design "$mutant"
  echo
  echo "[match $module]"
  for name in $unmatched; do
    echo "gold-nomatch $name"
    echo "gate-nomatch $name"
  done
  echo
  echo "[strategy induct]"
  echo "use sby"
  echo "engine smtbmc"
  echo "depth ${EQUIV_DEPTH:-10}"
} >"$dir/equiv.eqy"

if TMPDIR=/tmp timeout "${EQUIV_TIMEOUT:-3600}" eqy -f "$dir/equiv.eqy" -d "$dir/work" -j "${EQUIV_JOBS:-3}" \
  >"$dir/equiv.log" 2>&1 && grep -q 'Successfully proved designs equivalent' "$dir/equiv.log"; then
  echo "mutant $id: proved equivalent by induction ($module$params${unmatched:+, unmatched$unmatched})"
else
  echo "mutant $id: not proved (see $dir/equiv.log)"
  exit 1
fi
