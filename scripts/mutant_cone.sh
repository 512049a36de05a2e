#!/usr/bin/env bash
# =============================================================================
# mutant_cone.sh
# Induction proof for a mutant of a wire read by one instance
# =============================================================================
# Usage: scripts/mutant_cone.sh ID MODULE INSTANCE CHECK...
# For a mutant that changes the continuous assignment of a wire that only
# INSTANCE reads, a copy of the original file gets a shadow of the wire,
# driven by the mutant's line, and a shadow of INSTANCE that reads it. Every
# other input of the shadow instance is the original's, and its outputs drive
# shadow wires. Each CHECK is a Verilog expression over the signals of MODULE.
# SymbiYosys proves by k-induction (engine smtbmc, depth CONE_DEPTH) that
# every CHECK equals its copy with the instance outputs replaced by their
# shadows whenever rst_n is high, after a reset held for the first CONE_RESET
# cycles (three unless given). The reset lets registers without a reset in
# the instance load the same values in both copies, as they would in the
# design and its mutant, which start from one state. The lines that read
# the instance outputs are printed, and each must read them only through a
# CHECK for the mutant to be equivalent. Exits non-zero unless the proof
# passes.
set -euo pipefail
cd "$(dirname "$0")/.."
id=$1
module=$2
instance=$3
shift 3

row=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' dv/mutants/mutants.tsv)
[ -n "$row" ] || { echo "mutant_cone: no row $id" >&2; exit 2; }
IFS=$'\t' read -r _ _ file line _ old new _ <<<"$row"
line=$(scripts/mutant_apply.py locate "$file" "$line" "$old") ||
  { echo "mutant_cone: the row's line is gone" >&2; exit 2; }

dir=build/mutants/$id/cone
rm -rf "$dir"
mkdir -p "$dir"
copy=$dir/$(basename "$file")

# =============================================================================
# Shadow copy
# =============================================================================

python3 - "$file" "$copy" "$instance" "$line" "$old" "$new" "$@" <<'PYTHON'
import glob
import os
import re
import sys

source, target, instance, line_no, old, new = sys.argv[1:7]
checks = sys.argv[7:]
lines = open(source).read().split("\n")


def fail(text):
    sys.exit("mutant_cone: " + text)


# Mutant line, as located by mutant_apply.py
index = int(line_no) - 1

assign = re.compile(r"^(\s*)assign\s+(\w+)(\s*=.*;)\s*$")
old_match = assign.match(old)
new_match = assign.match(new)
if not old_match or not new_match or old_match.group(2) != new_match.group(2):
    fail("the mutant does not change a single-line assignment of a wire")
wire = old_match.group(2)


def declaration(name):
    pattern = re.compile(r"^(\s*)wire(\s.*\s|\s+)" + re.escape(name) + r";\s*$")
    for number, text in enumerate(lines):
        if pattern.match(text):
            return number
    fail("no one-line declaration of " + name)


# Instance block, from the line naming its module to the closing line
head = None
for number, text in enumerate(lines):
    if re.match(r"^\s*\)?\s*" + re.escape(instance) + r"\s*\($", text):
        head = number
if head is None:
    fail("no instance " + instance)
start = head
while not re.match(r"^\s*\w+\s*(#\s*\()?\s*$", lines[start]):
    start -= 1
child = lines[start].split()[0]
end = head
while not re.match(r"^\s*\);\s*$", lines[end]):
    end += 1

# Output ports of the instantiated module
child_files = [path for path in glob.glob("rtl/**/*.v", recursive=True)
               if re.search(r"^\s*module\s+" + re.escape(child) + r"\b",
                            open(path).read(), re.M)]
if len(child_files) != 1:
    fail("cannot find the module " + child)
outputs = set(re.findall(r"^\s*output\s+(?:wire|reg)?\s*(?:\[[^]]*\])?\s*(\w+)",
                         open(child_files[0]).read(), re.M))

# The wire may be read only by the instance
readers = [number for number, text in enumerate(lines)
           if re.search(r"\b" + re.escape(wire) + r"\b", text)
           and number != index and number != declaration(wire)]
if any(not (head <= number <= end) for number in readers):
    fail(wire + " is read outside " + instance)

connection = re.compile(r"^(\s*\.(\w+)\s*\()\s*(\w+)\s*(\).*)$")
block = []
driven = []
for text in lines[start:end + 1]:
    match = connection.match(text)
    if match and match.group(2) in outputs:
        driven.append(match.group(3))
        text = match.group(1) + "shadow_" + match.group(3) + match.group(4)
    elif match and match.group(3) == wire:
        text = match.group(1) + "shadow_" + wire + match.group(4)
    block.append(text)
block = [text.replace(" " + instance + " (", " shadow_" + instance + " (") for text in block]

if not driven:
    fail(instance + " drives no signal")

out = list(lines)
shadow = []
for name in [wire] + driven:
    text = lines[declaration(name)]
    shadow.append(re.sub(r"\b" + re.escape(name) + r";", "shadow_" + name + ";", text))
shadow.append(new_match.group(1) + "assign shadow_" + wire + new_match.group(3))
shadow.extend(block)


def shadowed(expression):
    for name in driven:
        expression = re.sub(r"\b" + re.escape(name) + r"\b", "shadow_" + name, expression)
    return expression


reset = int(os.environ.get("CONE_RESET", "3"))
check = ["", "  // Shadow check", "  reg [3:0] shadow_age_reg = 4'd0;", "",
         "  always @(posedge clk) begin",
         "    if (shadow_age_reg != 4'd%d) shadow_age_reg <= shadow_age_reg + 4'd1;" % reset,
         "  end", "",
         "  always @(*) begin", "    if (shadow_age_reg != 4'd%d) begin" % reset,
         "      assume (!rst_n);", "    end else if (rst_n) begin"]
for expression in checks:
    check.append("      assert ((%s) == (%s));" % (expression, shadowed(expression)))
check.extend(["    end", "  end"])

last = max(i for i, text in enumerate(out) if text.startswith("endmodule"))
out[last:last] = shadow + check
open(target, "w").write("\n".join(out))

print("mutant_cone: shadow of %s and of %s (%s), outputs %s" %
      (wire, instance, child, " ".join(driven)))
print("mutant_cone: lines outside %s that read its outputs" % instance)
for number, text in enumerate(lines):
    if start <= number <= end:
        continue
    if any(re.search(r"\b" + re.escape(name) + r"\b", text) for name in driven):
        if any(number == declaration(name) for name in driven):
            continue
        print("%d:%s" % (number + 1, text))
PYTHON

# =============================================================================
# Proof
# =============================================================================

here=$(pwd)
others=$(ls "$(dirname "$file")"/*.v rtl/common/*.v | sort -u | grep -v -x "$file" |
  sed "s#^#$here/#" | tr '\n' ' ')
cat >"$dir/cone.sby" <<EOF
[options]
mode prove
depth ${CONE_DEPTH:-4}

[engines]
smtbmc

[script]
read_verilog -defer -formal -I$here/rtl -I$here/$(dirname "$file") $others $here/$copy
prep -top $module
EOF

if (cd "$dir" && TMPDIR=/tmp timeout "${CONE_TIMEOUT:-1800}" sby -f cone.sby >cone.log 2>&1) &&
  grep -q 'DONE (PASS' "$dir/cone.log"; then
  echo "mutant $id: every check equals its shadow, proved by induction"
else
  echo "mutant $id: not proved (see $dir/cone.log)"
  exit 1
fi
