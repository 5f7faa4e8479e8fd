#!/bin/sh
# Usage: timed.sh FILE COMMAND...
# Runs COMMAND and adds a line with its start and end, in seconds since the epoch, to FILE.
file=$1
shift
start=$(date +%s)
"$@"
code=$?
mkdir -p "$(dirname "$file")"
echo "$start $(date +%s)" >> "$file"
exit $code
