#!/usr/bin/env bash
# =============================================================================
# mutant_child.sh
# Induction proof for a mutant inside a child module
# =============================================================================
# Usage: scripts/mutant_child.sh ID MODULE INSTANCE [CUT...]
# For a mutant in the file of the module that INSTANCE of MODULE instantiates,
# the child's file is copied with the mutant's line and its module renamed
# <child>_mutant. A copy of MODULE gets a shadow of INSTANCE built from that
# copy, which reads the original's inputs and drives shadow_<net> for each
# output net, and then the text of dv/mutants/shadow_<ID>.vh. That file holds
# the shadow of whatever the outputs feed, the check that the module's
# outputs equal their shadows, and the invariants the induction needs, each
# of them an assertion that is proved too. SymbiYosys proves every assertion
# by k-induction (engine smtbmc with bitwuzla, or CHILD_ENGINE, to depth
# CHILD_DEPTH, 1 unless given) from a reset in the first cycle. Each CUT is
# a module, read as a black box whose instances are cut, or a cell or wire
# of MODULE (a Yosys selection inside it). Its outputs or driver are
# replaced by free values, which only adds behaviours and so keeps the
# proof sound. The lines that read the instance outputs are printed, and
# each must be covered by the shadow file for the mutant to be equivalent.
# Exits non-zero unless the proof passes.
set -euo pipefail
cd "$(dirname "$0")/.."
id=$1
module=$2
instance=$3
shift 3

row=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' dv/mutants/mutants.tsv)
[ -n "$row" ] || { echo "mutant_child: no row $id" >&2; exit 2; }
IFS=$'\t' read -r _ _ file line _ old new _ <<<"$row"
line=$(scripts/mutant_apply.py locate "$file" "$line" "$old") ||
  { echo "mutant_child: the row's line is gone" >&2; exit 2; }

fragment=dv/mutants/shadow_$id.vh
[ -f "$fragment" ] || { echo "mutant_child: no $fragment" >&2; exit 2; }
parent=$(grep -l -E "^\s*module\s+$module\b" rtl/*/*.v | head -1)
[ -n "$parent" ] || { echo "mutant_child: no module $module" >&2; exit 2; }

dir=build/mutants/$id/child
rm -rf "$dir"
mkdir -p "$dir"

# =============================================================================
# Mutant child and shadow copy
# =============================================================================

python3 - "$file" "$parent" "$dir" "$instance" "$line" "$old" "$new" "$fragment" <<'PYTHON'
import os
import re
import sys

child_file, parent_file, out_dir, instance, line_no, old, new, fragment = sys.argv[1:]


def fail(text):
    sys.exit("mutant_child: " + text)


# Mutant line, as located by mutant_apply.py
lines = open(child_file).read().split("\n")
index = int(line_no) - 1
lines[index] = new
modules = [i for i, text in enumerate(lines) if re.match(r"^\s*module\s+\w+", text)]
if len(modules) != 1:
    fail("the mutated file must hold one module")
child = re.match(r"^\s*module\s+(\w+)", lines[modules[0]]).group(1)
lines[modules[0]] = lines[modules[0]].replace(child, child + "_mutant", 1)
open(os.path.join(out_dir, child + "_mutant.v"), "w").write("\n".join(lines))
outputs = set(re.findall(r"^\s*output\s+(?:wire|reg)?\s*(?:\[[^]]*\])?\s*(\w+)",
                         open(child_file).read(), re.M))

# Instance block in the parent
lines = open(parent_file).read().split("\n")
head = None
for number, text in enumerate(lines):
    if re.match(r"^\s*(\w+\s+)?" + re.escape(instance) + r"\s*\($", text):
        head = number
if head is None:
    fail("no instance " + instance)
start = head
while not re.match(r"^\s*" + re.escape(child) + r"\b", lines[start]):
    start -= 1
    if start < 0:
        fail(instance + " is not an instance of " + child)
end = head
while not re.match(r"^\s*\);\s*$", lines[end]):
    end += 1

connection = re.compile(r"^(\s*\.(\w+)\s*\()\s*(\w+)\s*(\).*)$")
block = []
driven = []
for text in lines[start:end + 1]:
    match = connection.match(text)
    if match and match.group(2) in outputs:
        driven.append(match.group(3))
        text = match.group(1) + "shadow_" + match.group(3) + match.group(4)
    elif re.match(r"^\s*\.(\w+)\s*\(", text) and \
            re.match(r"^\s*\.(\w+)", text).group(1) in outputs:
        fail("an output must connect to a plain net: " + text.strip())
    block.append(text)
block[0] = block[0].replace(child, child + "_mutant", 1)
block = [re.sub(r"\b" + re.escape(instance) + r"\b", "shadow_" + instance, text) for text in block]
if not driven:
    fail(instance + " drives no signal")

shadow = ["", "  // Shadow of " + instance]
for name in driven:
    pattern = re.compile(r"^(\s*)wire(\s.*\s|\s+)" + re.escape(name) + r";\s*$")
    found = [text for text in lines if pattern.match(text)]
    if len(found) != 1:
        fail("no one-line declaration of " + name)
    shadow.append(re.sub(r"\b" + re.escape(name) + r";", "shadow_" + name + ";", found[0]))
shadow.extend(block)
shadow.extend(open(fragment).read().split("\n"))

last = max(i for i, text in enumerate(lines) if text.startswith("endmodule"))
lines[last:last] = shadow
open(os.path.join(out_dir, os.path.basename(parent_file)), "w").write("\n".join(lines))

print("mutant_child: shadow of %s (%s_mutant), outputs %s" % (instance, child, " ".join(driven)))
print("mutant_child: lines outside %s that read its outputs" % instance)
for number, text in enumerate(lines[:last]):
    if start <= number <= end:
        continue
    if any(re.search(r"\b" + re.escape(name) + r"\b", text) for name in driven):
        if re.match(r"^\s*wire\b", text):
            continue
        print("%d:%s" % (number + 1, text))
PYTHON

# =============================================================================
# Proof
# =============================================================================

here=$(pwd)
others=$(ls "$(dirname "$parent")"/*.v "$(dirname "$file")"/*.v rtl/common/*.v | sort -u |
  grep -v -x "$parent")
boxes=""
cuts=""
for cut in "$@"; do
  box=$(echo "$others" | grep -E "/$cut\.v$" || true)
  if [ -n "$box" ]; then
    boxes="$boxes $here/$box"
    others=$(echo "$others" | grep -v -x "$box")
  else
    cuts="$cuts
cutpoint $module/$cut"
  fi
done
others=$(echo "$others" | sed "s#^#$here/#" | tr '\n' ' ')
[ -n "$boxes" ] && cuts="$cuts
cutpoint -blackbox"
# A shadow file that tests CHILD_CONTRACT splits the proof in two tasks.
# The task contract proves the assertions it makes under that define, which
# relate the outputs of the instance and of its shadow, for every input. The
# task parent turns them into assumptions and replaces both instances by
# free outputs, so the solver never sees the child's logic twice.
tasks=parent
if grep -q 'CHILD_CONTRACT' "$fragment"; then
  tasks="contract parent"
fi
{
  echo "[tasks]"
  for task in $tasks; do echo "$task"; done
  echo
  echo "[options]"
  echo "mode prove"
  echo "contract: depth 1"
  echo "parent: depth ${CHILD_DEPTH:-1}"
  echo
  echo "[engines]"
  echo "contract: abc pdr"
  echo "parent: ${CHILD_ENGINE:-smtbmc bitwuzla}"
  echo
  echo "[script]"
  echo "contract: read_verilog -D CHILD_CONTRACT -defer -formal -mem2reg -I$here/rtl $here/$dir/*.v"
  echo "parent: read_verilog -defer -formal -mem2reg -I$here/rtl $here/$dir/*.v"
  echo "read_verilog -defer -I$here/rtl $others"
  [ -n "$boxes" ] && echo "read_verilog -lib -I$here/rtl $boxes"
  echo "hierarchy -top $module"
  echo "prep -top $module$cuts"
  [ "$tasks" != parent ] && echo "parent: cutpoint $module/$instance $module/shadow_$instance"
  echo "opt_clean"
} >"$dir/child.sby"

status=0
(cd "$dir" && TMPDIR=/tmp timeout "${CHILD_TIMEOUT:-1800}" sby -f child.sby >child.log 2>&1) || status=1
for task in $tasks; do
  grep -q '^PASS' "$dir/child_$task/status" 2>/dev/null || status=1
done
if [ $status -eq 0 ]; then
  echo "mutant $id: every assertion of $fragment proved ($tasks)"
else
  echo "mutant $id: not proved (see $dir/child.log)"
  exit 1
fi
