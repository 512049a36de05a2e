#!/usr/bin/env bash
# =============================================================================
# elab.sh : Yosys elaboration checks on each shipped build
# =============================================================================
set -u
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
results=build/results
mkdir -p "$results" build/elab
: > "$results/elab.txt"

grep -v -e '^#' -e '^$' rtl/builds.txt | while read -r filelists top; do
  # Several file lists are joined by commas
  filelist=$(echo "$filelists" | sed 's/,/ -f /g')
  log=build/elab/${top}.log
  # No latch, no combinational loop, no undriven or multiply driven net
  if yosys -q -l "$log" -p "read_slang -f $filelist --top $top; hierarchy -check -top $top; \
      proc; opt_clean; check -assert; \
      select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr" >/dev/null 2>&1; then
    echo "PASS elab $top" | tee -a "$results/elab.txt"
  else
    echo "FAIL elab $top (see $log)" | tee -a "$results/elab.txt"
    grep -i -e warning -e error "$log" | head -20
  fi
done
! grep -q '^FAIL' "$results/elab.txt"
