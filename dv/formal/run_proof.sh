#!/bin/sh
# Usage: run_proof.sh NAME DIR TIMEOUT
# Runs dv/formal/NAME.sby into DIR/NAME and writes DIR/results/NAME: pass or fail.
# Only a solver verdict of PASS with exit code 0 passes. A counterexample, an
# undecided induction, an error or the time limit fails the proof.
name=$1
dir=$2
limit=$3
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$dir/results"
rm -rf "$dir/$name"
(cd "$here" && timeout --kill-after=10 "$limit" sby -f -d "$dir/$name" "$name.sby") > "$dir/$name.log" 2>&1
code=$?
verdict=$(cut -d' ' -f1 "$dir/$name/status" 2>/dev/null)
[ -n "$verdict" ] || verdict=NONE
if [ "$code" -eq 124 ] || [ "$code" -eq 137 ]; then
  verdict=TIMEOUT
fi
method=$(grep -oE 'successful proof by [a-zA-Z-]+' "$dir/$name.log" | tail -n 1)
if grep -q '^mode bmc' "$here/$name.sby"; then
  method="no failure to depth $(sed -n 's/^depth //p' "$here/$name.sby")"
elif [ -z "$method" ]; then
  method="$(grep -c 'summary: *reached cover statement' "$dir/$name.log") cover statements reached"
fi
if [ "$code" -eq 0 ] && [ "$verdict" = PASS ]; then
  echo pass > "$dir/results/$name"
  echo "formal $name: pass, $method"
  exit 0
fi
echo fail > "$dir/results/$name"
echo "formal $name: fail, $verdict (exit $code), see $dir/$name.log"
grep -E 'failed assertion|Assert failed|ERROR' "$dir/$name.log" | head -n 5 | sed 's/^/  /'
exit 1
