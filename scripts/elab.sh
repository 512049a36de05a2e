#!/usr/bin/env bash
# =============================================================================
# elab.sh
# Yosys elaboration checks on each shipped build
# =============================================================================
# Usage: scripts/elab.sh   (JOBS builds at once, default nproc)
set -u
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
jobs=${JOBS:-$(nproc)}
results=build/results
mkdir -p "$results" build/elab
: > "$results/elab.txt"

# Black boxes
# The units of the top level are builds of their own, so the top-level build
# reads them as black boxes. It then checks its own logic, the hierarchy and
# the drivers of every unit port in seconds, where the flattened design took
# about ten minutes and over 6 GB. Note that a combinational loop through two
# units is then found by no build.
boxes_of() {
  case $1 in
    thb_top) echo "thb_l1 thb_xbar thb_l2_slice thb_ras" ;;
  esac
}
export -f boxes_of

# One build
elab_one() {
  local filelists=$1
  local top=$2
  local filelist log box boxes=""
  # Several file lists are joined by commas
  filelist=$(echo "$filelists" | sed 's/,/ -f /g')
  log=build/elab/${top}.log

  # A black box must be the top of a build of its own
  for box in $(boxes_of "$top"); do
    if ! grep -v -e '^#' -e '^$' rtl/builds.txt | awk '{ print $2 }' | grep -q -x "$box"; then
      echo "FAIL elab $top (black box $box is not a build of its own)"
      return
    fi
    boxes="$boxes --blackboxed-module $box"
  done

  # No latch, no combinational loop, no undriven or multiply driven net
  if yosys -q -l "$log" -p "read_slang -f $filelist --top $top$boxes; hierarchy -check -top $top; \
      proc; opt_clean; check -assert; \
      select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr" >/dev/null 2>&1; then
    echo "PASS elab $top"
  else
    echo "FAIL elab $top (see $log)"
    grep -i -e warning -e error "$log" | head -20 >&2
  fi
}
export -f elab_one

# Results are gathered per build and listed in the order of builds.txt
builds=$(grep -v -e '^#' -e '^$' rtl/builds.txt)
rm -f build/elab/*.result
echo "$builds" | xargs -P "$jobs" -L 1 bash -c 'elab_one "$0" "$1" >"build/elab/$1.result"'
for top in $(echo "$builds" | awk '{ print $2 }'); do
  if [ -s "build/elab/$top.result" ]; then
    cat "build/elab/$top.result"
  else
    echo "FAIL elab $top (no result)"
  fi
done | tee "$results/elab.txt"
! grep -q '^FAIL' "$results/elab.txt"
