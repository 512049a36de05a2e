#!/usr/bin/env bash
# =============================================================================
# run_unit.sh
# One unit through the flow under limits
# =============================================================================
# Usage: syn/run_unit.sh WORK_HOME UNIT STAGE [VARIABLE=VALUE...]
# Runs the flow for UNIT up to the result file STAGE (for example
# 2_1_floorplan.odb) and writes WORK_HOME/UNIT.log. SYNTH_LIMIT (minutes) and
# SYNTH_MAX_RSS (kB, summed over the run's processes) stop it. Exits 0 when
# the result was made, 124 at the time limit, 125 at the memory limit, else
# with the flow's status. The peak memory goes to WORK_HOME/UNIT.rss.
set -u
cd "$(dirname "$0")/.."
work=$1
unit=$2
stage=$3
shift 3

limit_min=${SYNTH_LIMIT:-120}
case $limit_min in
  *h) limit_min=$(( ${limit_min%h} * 60 )) ;;
  *m) limit_min=${limit_min%m} ;;
esac
max_rss=${SYNTH_MAX_RSS:-9000000}
log=$work/$unit.log
mkdir -p "$work"

# The flow runs in a session of its own, so every process it starts can be
# measured and stopped together.
setsid make --no-print-directory -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$PWD/syn/config.mk" WORK_HOME="$work" THB_UNIT="$unit" "$@" \
  "$work/results/asap7/$unit/base/$stage" > "$log" 2>&1 &
flow=$!

start=$(date +%s)
peak=0
reason=""
while kill -0 "$flow" 2>/dev/null; do
  rss=$(ps -o rss= -s "$flow" 2>/dev/null | awk '{s += $1} END {print s + 0}')
  [ "$rss" -gt "$peak" ] && peak=$rss
  elapsed=$(( $(date +%s) - start ))
  if [ "$rss" -gt "$max_rss" ]; then
    reason="memory"
  elif [ "$elapsed" -gt $(( limit_min * 60 )) ]; then
    reason="time"
  fi
  if [ -n "$reason" ]; then
    pids=$(ps -o pid= -s "$flow")
    [ -n "$pids" ] && kill $pids 2>/dev/null
    sleep 5
    pids=$(ps -o pid= -s "$flow")
    [ -n "$pids" ] && kill -9 $pids 2>/dev/null
    break
  fi
  sleep 10
done
wait "$flow"
status=$?
minutes=$(( ($(date +%s) - start) / 60 ))

echo "$unit peak_kb $peak minutes $minutes stop ${reason:-none} status $status" > "$work/$unit.rss"
case $reason in
  time)
    echo "STOPPED $unit at the ${limit_min}-minute limit, peak $peak kB" >> "$log"
    exit 124 ;;
  memory)
    echo "STOPPED $unit at $rss kB, over $max_rss kB" >> "$log"
    exit 125 ;;
esac
exit $status
