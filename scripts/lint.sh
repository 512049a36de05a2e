#!/usr/bin/env bash
# =============================================================================
# lint.sh : Verilator -Wall and slang on each shipped build
# =============================================================================
set -u
cd "$(dirname "$0")/.."
results=build/results
mkdir -p "$results" build/lint
: > "$results/lint.txt"

grep -v -e '^#' -e '^$' rtl/builds.txt | while read -r filelists top; do
  # Several file lists are joined by commas
  filelist=$(echo "$filelists" | sed 's/,/ -f /g')
  log=build/lint/${top}.verilator.log
  if verilator --lint-only -Wall rtl/lint/waivers.vlt +incdir+rtl -f $filelist \
      --top-module "$top" >"$log" 2>&1; then
    echo "PASS lint-verilator $top" | tee -a "$results/lint.txt"
  else
    echo "FAIL lint-verilator $top (see $log)" | tee -a "$results/lint.txt"
    head -20 "$log"
  fi

  log=build/lint/${top}.slang.log
  if slang -f $filelist --top "$top" -Wextra --error-limit=50 >"$log" 2>&1 \
      && grep -q 'Build succeeded: 0 errors, 0 warnings' "$log"; then
    echo "PASS lint-slang $top" | tee -a "$results/lint.txt"
  else
    echo "FAIL lint-slang $top (see $log)" | tee -a "$results/lint.txt"
    head -20 "$log"
  fi
done
! grep -q '^FAIL' "$results/lint.txt"
