#!/usr/bin/env bash
# =============================================================================
# mutant_shadow.sh
# Induction proof for a mutant of one register's updates
# =============================================================================
# Usage: scripts/mutant_shadow.sh ID MODULE REGISTER GUARD
# For a mutant that changes only an update of REGISTER (a reset value, for
# example), a copy of the original file gets a shadow register beside it.
# Every single-line update of REGISTER is repeated for the shadow in the same
# place, and the mutant's change is applied to the shadow's copy of its line,
# so the shadow holds the mutant's value while the rest of the design is
# shared. SymbiYosys then proves by k-induction (engine smtbmc, depth
# SHADOW_DEPTH) that the two registers are equal whenever the Verilog
# expression GUARD holds, from a reset in the first cycle. The lines that
# read REGISTER are printed, and each must sit under GUARD for the mutant to
# be equivalent. Exits non-zero unless the proof passes.
set -euo pipefail
cd "$(dirname "$0")/.."
id=$1
module=$2
register=$3
guard=$4

row=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' dv/mutants/mutants.tsv)
[ -n "$row" ] || { echo "mutant_shadow: no row $id" >&2; exit 2; }
IFS=$'\t' read -r _ _ file line _ old new _ <<<"$row"
line=$(scripts/mutant_apply.py locate "$file" "$line" "$old") ||
  { echo "mutant_shadow: the row's line is gone" >&2; exit 2; }

dir=build/mutants/$id/shadow
rm -rf "$dir"
mkdir -p "$dir"
copy=$dir/$(basename "$file")

# =============================================================================
# Shadow copy
# =============================================================================

python3 - "$file" "$copy" "$register" "$line" "$old" "$new" "$guard" <<'PYTHON'
import re
import sys

source, target, register, line_no, old, new, guard = sys.argv[1:]
lines = open(source).read().split("\n")
shadow = "shadow_" + register
update = re.compile(r"^(\s*)" + re.escape(register) + r"(\s*<=.*;)\s*$")
declare = re.compile(r"^(\s*)reg(\s.*\s|\s+)" + re.escape(register) + r";\s*$")

# Mutant line, as located by mutant_apply.py
index = int(line_no) - 1

out = []
copies = 0
for number, text in enumerate(lines):
    out.append(text)
    if declare.match(text):
        out.append(text.replace(register, shadow))
        continue
    match = update.match(text)
    if match:
        body = new if number == index else text
        out.append(update.sub(lambda m: m.group(1) + shadow + m.group(2), body))
        copies += 1
if copies == 0 or not update.match(lines[index]):
    sys.exit("mutant_shadow: the mutant does not change a single-line update of " + register)

check = """
  // Shadow check
  reg shadow_first_reg = 1'b1;

  always @(posedge clk) begin
    shadow_first_reg <= 1'b0;
  end

  always @(*) begin
    if (shadow_first_reg) begin
      assume (!rst_n);
    end else if (%s) begin
      assert (%s == %s);
    end
  end
""" % (guard, shadow, register)
end = max(i for i, text in enumerate(out) if text.startswith("endmodule"))
out[end:end] = check.split("\n")
open(target, "w").write("\n".join(out))
print("mutant_shadow: %d updates of %s copied" % (copies, register))
PYTHON

# =============================================================================
# Proof
# =============================================================================

here=$(pwd)
others=$(ls "$(dirname "$file")"/*.v rtl/common/*.v | sort -u | grep -v -x "$file" |
  sed "s#^#$here/#" | tr '\n' ' ')
cat >"$dir/shadow.sby" <<EOF
[options]
mode prove
depth ${SHADOW_DEPTH:-2}

[engines]
smtbmc

[script]
read_verilog -formal -I$here/rtl -I$here/$(dirname "$file") $others $here/$copy
prep -top $module
EOF

echo "mutant_shadow: lines that read $register"
grep -n "$register" "$file" | grep -v -E "^[0-9]+:\s*$register\s*<=|^[0-9]+:\s*reg\s" || true

if (cd "$dir" && TMPDIR=/tmp timeout "${SHADOW_TIMEOUT:-1800}" sby -f shadow.sby >shadow.log 2>&1) &&
  grep -q 'DONE (PASS' "$dir/shadow.log"; then
  echo "mutant $id: $register equals its mutant under ($guard), proved by induction"
else
  echo "mutant $id: not proved (see $dir/shadow.log)"
  exit 1
fi
