#!/usr/bin/env bash
# =============================================================================
# slot.sh
# One command run in one of a fixed number of slots
# =============================================================================
# Usage: syn/slot.sh FOLDER COUNT COMMAND [ARGUMENT...]
# Waits for a free slot of COUNT (a lock file in FOLDER) and for
# SYNTH_START_KB kB of available memory, then runs COMMAND holding the slot
# and exits with its status.
set -u
folder=$1
count=$2
shift 2
mkdir -p "$folder"

# A slot is held first, then the start lock, under which the memory is
# awaited and the command gets a minute to grow before the next one may start
while :; do
  for ((slot = 0; slot < count; slot++)); do
    exec {lock}>"$folder/$slot"
    if flock -n "$lock"; then
      exec {start}>"$folder/start"
      flock "$start"
      while [ "$(awk '/^MemAvailable:/ {print $2}' /proc/meminfo)" -lt "${SYNTH_START_KB:-4000000}" ]; do
        sleep 30
      done
      "$@" {start}>&- &
      command=$!
      for ((second = 0; second < 60; second += 5)); do
        kill -0 "$command" 2>/dev/null || break
        sleep 5
      done
      exec {start}>&-
      wait "$command"
      exit $?
    fi
    exec {lock}>&-
  done
  sleep 10
done
