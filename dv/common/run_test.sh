#!/bin/sh
# Usage: run_test.sh NAME DIR TIMEOUT COMMAND...
# Runs one built test into DIR/sim.log and judges it with judge_test.sh.
name=$1
dir=$2
limit=$3
shift 3
timeout --kill-after=10 "$limit" "$@" > "$dir/sim.log" 2>&1
sh "$(dirname "$0")/judge_test.sh" "$name" "$dir" $?
