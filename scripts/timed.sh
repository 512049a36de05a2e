#!/usr/bin/env bash
# =============================================================================
# timed.sh
# Run one CI step and print its wall time
# =============================================================================
# Usage: scripts/timed.sh LABEL COMMAND...
set -u
label=$1
shift
start=$(date +%s)
"$@"
status=$?
echo "time $label $(($(date +%s) - start)) s"
exit $status
