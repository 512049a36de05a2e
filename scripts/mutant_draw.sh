#!/usr/bin/env bash
# =============================================================================
# mutant_draw.sh
# Draw mutant lines and append them to the table
# =============================================================================
#
# Usage: scripts/mutant_draw.sh UNIT TEST COUNT FILE...
# Half the rows (rounded up) come from control lines, half from other logic.
# MUTANTS_TABLE selects another table (default dv/mutants/mutants.tsv).

set -euo pipefail

if [ $# -lt 4 ]; then
  echo "usage: $0 UNIT TEST COUNT FILE..." >&2
  exit 2
fi

unit=$1
test_name=$2
count=$3
shift 3

root=$(cd "$(dirname "$0")/.." && pwd)
table=${MUTANTS_TABLE:-$root/dv/mutants/mutants.tsv}
apply="$root/scripts/mutant_apply.py"
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

cd "$root"

# Same unit name, same draw
seeded_random() {
  openssl enc -aes-256-ctr -pass pass:"thb-mutant-$1" -nosalt -pbkdf2 </dev/zero 2>/dev/null
}

# ---------------------------------------------------------------------------
# Candidate lines: file, line number, text
# ---------------------------------------------------------------------------

skip_re='^[[:space:]]*($|//|/\*|\*|`|module|endmodule|input|output|inout|wire|reg|integer|genvar|parameter|localparam|function|endfunction|task|endtask|generate|endgenerate|always|initial|begin|end|else[[:space:]]*begin|endcase|default:[[:space:]]*begin|\.|\)|\(|#\(|for[[:space:]]*\(|thb_[a-z0-9_]+[[:space:]]*#?\(?$)'
control_re='if \(|case|valid|ready|state|_next ='

for file in "$@"; do
  if [ ! -f "$file" ]; then
    echo "mutant_draw: no file $file" >&2
    exit 2
  fi
  awk -v file="$file" '{ printf "%s\t%d\t%s\n", file, NR, $0 }' "$file"
done | SKIP_RE=$skip_re awk -F'\t' '$3 !~ ENVIRON["SKIP_RE"]' >"$work/all"

# Lines already in the table are not drawn again
touch "$work/taken"
if [ -f "$table" ]; then
  awk -F'\t' 'NR > 1 { print $3 "\t" $4 }' "$table" >"$work/taken"
fi
awk -F'\t' 'FILENAME == ARGV[1] { taken[$1 "\t" $2] = 1; next } !(($1 "\t" $2) in taken)' \
  "$work/taken" "$work/all" >"$work/free"

export CONTROL_RE=$control_re
awk -F'\t' '$3 ~ ENVIRON["CONTROL_RE"]' "$work/free" >"$work/control"
awk -F'\t' '$3 !~ ENVIRON["CONTROL_RE"]' "$work/free" >"$work/data"

# ---------------------------------------------------------------------------
# Draw, skipping lines where no operator applies
# ---------------------------------------------------------------------------

control_count=$(((count + 1) / 2))
data_count=$((count / 2))

draw() {
  local kind=$1
  local wanted=$2
  local source="$work/$kind"
  shuf --random-source=<(seeded_random "$unit-$kind") "$source" >"$work/$kind.shuf" || true
  cut -f3- "$work/$kind.shuf" | python3 "$apply" mutate >"$work/$kind.new"
  paste "$work/$kind.shuf" "$work/$kind.new" |
    awk -F'\t' -v kind="$kind" -v wanted="$wanted" \
      'got < wanted && $4 != "" { print $1 "\t" $2 "\t" kind "\t" $3 "\t" $4; got++ }'
}

{
  draw control "$control_count"
  draw data "$data_count"
} >"$work/drawn"

drawn=$(wc -l <"$work/drawn")
if [ "$drawn" -lt "$count" ]; then
  echo "mutant_draw: only $drawn of $count lines have an applicable operator" >&2
  exit 1
fi

# ---------------------------------------------------------------------------
# Append with ids that continue from the last row
# ---------------------------------------------------------------------------

if [ ! -s "$table" ]; then
  printf 'id\tunit\tfile\tline\tkind\told\tnew\ttest\twaiver\n' >"$table"
fi
last_id=$(awk -F'\t' 'NR > 1 && $1 ~ /^[0-9]+$/ { last = $1 } END { print last + 0 }' "$table")

awk -F'\t' -v unit="$unit" -v test_name="$test_name" -v id="$last_id" \
  '{ id++; printf "%d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t\n", id, unit, $1, $2, $3, $4, $5, test_name }' \
  "$work/drawn" | tee -a "$table"
