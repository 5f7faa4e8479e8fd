#!/bin/sh
# Usage: summary.sh DIR [NAME...]
# Counts the pass and fail files in DIR. A NAME with no file did not run and fails.
# A failing check counts as known when its entry in the known-issues list excuses
# every check line that failed in its log, DIR/NAME.log. One that passes is
# reported so that its entry can go.
dir=$1
shift
known_list=doc/known_issues.rst
mkdir -p "$dir"
for name in "$@"; do
  if [ ! -f "$dir/$name" ]; then
    echo "$name: did not run"
    echo fail > "$dir/$name"
  fi
done

# KNOWN FAILURES
# The entry format and the rule are in doc/verification/ci.rst. The check lines
# are those that judge_test.sh repeats behind the test's name.
listed() {
  sed -n 's/^\* ``\([A-Za-z0-9_-]*\)``.*/\1/p' "$known_list" 2> /dev/null | grep -qx -e "$1" -e "test-$1"
}

excused() {
  [ -r "$2" ] || { echo "  no log $2"; return 1; }
  awk -v name="$1" -v prefix="${1#test-}: " '
    FNR == NR {
      if ($0 ~ /^\* /) { entry = ""; if ($0 ~ /^\* ``/) { split($0, part, "``"); entry = part[2] } }
      else if ($0 ~ /^[^ ]/) entry = ""
      else if ((entry == name || entry == "test-" name) && $0 ~ /^  - ``.*``$/) {
        text = substr($0, 7, length($0) - 8); allowed[text] = 1; named++
      }
      next
    }
    index($0, prefix) != 1 { next }
    { line = substr($0, length(prefix) + 1) }
    line == "fail" { status = 1; next }
    line ~ /^CHECK FAILED: / {
      text = substr(line, 15); failed++
      if (text in allowed) seen[text] = 1; else { other++; print "  not excused: " text }
      next
    }
    line ~ /^FAIL: [0-9]+ of [0-9]+ checks failed$/ { split(line, field, " "); count = field[2]; totals++; next }
    line ~ /^FAIL: / { other++; print "  not excused: " line }
    END {
      if (!named) print "  its entry names no check line"
      if (!status) print "  no line \"" prefix "fail\" in its log"
      if (totals != 1) print "  not one line \"" prefix "FAIL: N of M checks failed\" in its log"
      else if (count != failed) print "  " count " checks failed, " failed + 0 " of them in its log"
      for (text in allowed) if (!(text in seen)) print "  excused, not in its log: " text
      exit !(named && status && totals == 1 && count == failed && failed > 0 && !other)
    }' "$known_list" "$2"
}

passed=0
failed=0
known_failed=0
for file in "$dir"/*; do
  [ -f "$file" ] || continue
  name=$(basename "$file")
  case $name in *.*) continue ;; esac
  if [ "$(cat "$file")" = pass ]; then
    passed=$((passed + 1))
    listed "$name" && echo "$name: passes but is listed in $known_list"
  elif ! listed "$name"; then
    failed=$((failed + 1))
    echo "$name: fails"
  elif reasons=$(excused "$name" "$dir/$name.log"); then
    known_failed=$((known_failed + 1))
    echo "$name: fails, listed in $known_list"
    [ -z "$reasons" ] || echo "$reasons"
  else
    failed=$((failed + 1))
    echo "$name: fails, listed in $known_list but not excused"
    echo "$reasons"
  fi
done
echo "$known_failed failing checks are known issues"

# WALL TIMES
# A NAME.time file holds one line a run: start and end in seconds since the
# epoch and, where known, the processor seconds used. Only checks with their
# own verdict file count towards the mean number of checks running at once.
if ls "$dir"/*.time > /dev/null 2>&1; then
  for file in "$dir"/*.time; do
    name=$(basename "$file" .time)
    counted=no
    [ -f "$dir/$name" ] && counted=yes
    awk -v name="$name" -v counted=$counted '
      NF >= 2 { runs++; total += $2 - $1; cpu += $3; if (NF < 3) cpu_known = "no"
                if (!first || $1 < first) first = $1; if ($2 > last) last = $2 }
      END { if (runs) print name, runs, total, first, last, counted, cpu_known == "no" ? "-" : int(cpu + 0.5) }' "$file"
  done | sort -k3,3nr | awk '
    { rows[NR] = $0; if (!start || $4 < start) start = $4; if ($5 > end) end = $5
      if ($6 == "yes") { busy += $3; if ($7 != "-") cpu += $7 } }
    END {
      print "wall time of each step, longest first (wall and processor seconds, start after the first step):"
      for (i = 1; i <= NR; i++) {
        split(rows[i], f, " ")
        extra = f[2] > 1 ? sprintf(" over %d runs", f[2]) : ""
        printf "  %-32s %6d %6s  +%d%s\n", f[1], f[3], f[7], f[4] - start, extra
      }
      span = end - start
      mean = span > 0 ? busy / span : 0
      printf "%d s from the first step to the last, %d check-seconds, %.1f checks running on average\n", span, busy, mean
      printf "%d processor seconds in the checks\n", cpu
    }'
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
