#!/usr/bin/env bash
# =============================================================================
# lint.sh
# Verilator -Wall and slang on each shipped build
# =============================================================================
# Usage: scripts/lint.sh   (JOBS builds at once, default nproc)
set -u
cd "$(dirname "$0")/.."
jobs=${JOBS:-$(nproc)}
results=build/results
mkdir -p "$results" build/lint
: > "$results/lint.txt"

# One build, both tools
lint_one() {
  local filelists=$1
  local top=$2
  local filelist log
  # Several file lists are joined by commas
  filelist=$(echo "$filelists" | sed 's/,/ -f /g')
  log=build/lint/${top}.verilator.log
  if verilator --lint-only -Wall rtl/lint/waivers.vlt +incdir+rtl -f $filelist \
      --top-module "$top" >"$log" 2>&1; then
    echo "PASS lint-verilator $top"
  else
    echo "FAIL lint-verilator $top (see $log)"
    head -20 "$log" >&2
  fi

  log=build/lint/${top}.slang.log
  if slang -f $filelist --top "$top" -Wextra --error-limit=50 >"$log" 2>&1 \
      && grep -q 'Build succeeded: 0 errors, 0 warnings' "$log"; then
    echo "PASS lint-slang $top"
  else
    echo "FAIL lint-slang $top (see $log)"
    head -20 "$log" >&2
  fi
}
export -f lint_one

# Source bytes of one build's file lists
source_bytes() {
  local lists=${1//,/ }
  awk '/^-f /{while ((getline line < $2) > 0) if (line !~ /^[-+]/) print line; next}
    !/^[-+]/' $lists | sort -u | xargs cat | wc -c
}

# The builds start largest first. Verilator's pass over thb_top takes most
# of lint's time, and started late in the list it ran on alone at the end.
# Results are gathered per build and listed in the order of builds.txt.
builds=$(grep -v -e '^#' -e '^$' rtl/builds.txt)
order=$(echo "$builds" | while read -r lists top; do
  echo "$(source_bytes "$lists") $lists $top"
done | sort -s -k1,1nr | cut -d' ' -f2-)
rm -f build/lint/*.result
echo "$order" | xargs -P "$jobs" -L 1 bash -c 'lint_one "$0" "$1" >"build/lint/$1.result"'
for top in $(echo "$builds" | awk '{ print $2 }'); do
  if [ -s "build/lint/$top.result" ]; then
    cat "build/lint/$top.result"
  else
    echo "FAIL lint $top (no result)"
  fi
done | tee "$results/lint.txt"
! grep -q '^FAIL' "$results/lint.txt"
