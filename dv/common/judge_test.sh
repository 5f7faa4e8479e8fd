#!/bin/sh
# Usage: judge_test.sh NAME DIR CODE
# Judges a test from its exit code and DIR/sim.log, writes DIR/status (pass,
# fail or timeout) and exits nonzero unless it passed. A test passes only if it
# exited 0 and printed "PASS: N checks" with N above zero. A test that did not
# pass has its "CHECK FAILED:" and "FAIL:" lines repeated after its status
# line, each behind its name, for dv/common/summary.sh to match against the
# known-issues list. The tail of the log follows, indented.
name=$1
dir=$2
code=$3
if [ "$code" = 124 ] || [ "$code" = 137 ]; then
  status=timeout
elif [ "$code" != 0 ]; then
  status=fail
elif ! grep -Eq '^PASS: [1-9][0-9]* checks' "$dir/sim.log" 2> /dev/null; then
  echo "$name: no PASS line with a nonzero check count"
  status=fail
else
  status=pass
fi
echo "$status" > "$dir/status"
echo "$name: $status"
if [ "$status" != pass ]; then
  grep -E '^(CHECK FAILED|FAIL): ' "$dir/sim.log" 2> /dev/null | sed "s/^/$name: /"
  tail -n 20 "$dir/sim.log" 2> /dev/null | sed 's/^/  /'
  exit 1
fi
