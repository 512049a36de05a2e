# =============================================================================
# fails.awk
# Failing paths grouped by start and end
# =============================================================================
# Reads the summary form of report_checks (startpoint, endpoint, slack) and
# prints one line per group of bits: the worst slack, the number of paths,
# the start register and the end instance, with bit indices replaced by *.

NR > 2 && NF >= 3 && $NF ~ /^-?[0-9.]+$/ {
  start = $1
  finish = $(NF - 2)
  sub(/\/[^\/]*$/, "", start)
  sub(/\/[^\/]*$/, "", finish)
  gsub(/\[[0-9]+\]/, "[*]", start)
  gsub(/\[[0-9]+\]/, "[*]", finish)
  key = start " -> " finish
  if (!(key in worst) || $NF + 0 < worst[key] + 0) {
    worst[key] = $NF
  }
  count[key]++
}

END {
  for (key in worst) {
    printf "%s %.0f ps, %d paths: %s\n", label, worst[key], count[key], key
  }
}
