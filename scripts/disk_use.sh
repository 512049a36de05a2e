#!/usr/bin/env bash
# =============================================================================
# disk_use.sh
# Free space and peak size of the build folder
# =============================================================================
# Usage: scripts/disk_use.sh free
#        scripts/disk_use.sh watch FILE
#        scripts/disk_use.sh peak FILE
#
# watch samples the size of build/ every DISK_SAMPLE seconds (15 unless
# given) and keeps the largest sample in FILE, until peak stops it or the
# folder of FILE is removed. peak prints the largest sample.
set -u
cd "$(dirname "$0")/.."
mkdir -p build
interval=${DISK_SAMPLE:-15}

size_kb() {
  du -sk build 2>/dev/null | awk '{ print $1 }'
}

case ${1:-} in
  free)
    free_kb=$(df -Pk build | awk 'NR == 2 { print $4 }')
    echo "disk: $((free_kb / 1024)) MB free for build/ at the start"
    ;;

  watch)
    echo $$ >"$2.pid"
    peak=0
    while [ -d "$(dirname "$2")" ]; do
      size=$(size_kb)
      if [ "${size:-0}" -gt "$peak" ]; then
        peak=$size
        echo "$peak" >"$2"
      fi
      sleep "$interval" &
      wait $!
    done
    ;;

  peak)
    [ -s "$2.pid" ] && kill "$(cat "$2.pid")" 2>/dev/null
    peak=$(cat "$2" 2>/dev/null || echo 0)
    size=$(size_kb)
    [ "${size:-0}" -gt "$peak" ] && peak=$size
    cache_kb=$(du -sk build/ccache 2>/dev/null | awk '{ print $1 }')
    echo "disk: build/ peaked at $((peak / 1024)) MB (sampled every $interval s)," \
      "$((${cache_kb:-0} / 1024)) MB of it in the compiler cache at the end"
    ;;

  *)
    echo "usage: $0 free | watch FILE | peak FILE" >&2
    exit 2
    ;;
esac
