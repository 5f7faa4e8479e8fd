#!/bin/sh
# Usage: timed.sh FILE COMMAND...
# Runs COMMAND and adds a line to FILE with its start and end in seconds since
# the epoch and the processor seconds that it and its children used.
file=$1
shift
start=$(date +%s)
"$@"
code=$?
mkdir -p "$(dirname "$file")"

# The builtin must run in this shell, not in a pipe's subshell, to see the children
times > "$file.times"
cpu=$(awk 'NR == 2 {
  total = 0
  for (i = 1; i <= 2; i++) { split($i, part, "m"); total += part[1] * 60 + part[2] }
  printf "%.1f", total }' "$file.times")
rm -f "$file.times"
echo "$start $(date +%s) ${cpu:-0}" >> "$file"
exit $code
