#!/bin/bash
# Runs every row of mutants.tsv against its catching test, each on its own copy
# of the RTL under $BUILD/mutants. A mutant passes its check when the test
# fails on it (its watchdog included). A survivor passes only if waivers.tsv
# lists it and prove.sh proves it equivalent. A build error, a wall-clock
# time-out, a failing baseline, a failed proof or a line that is gone fail the
# check, because nothing was decided. MUTANT_IDS="m29 m30" runs those rows only.

set -u
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
build=${BUILD:-build}
work=$build/mutants
checks=$build/checks
test_build=${TEST_BUILD:-$build/test}
jobs=${MUTANT_JOBS:-$(( $(nproc) / 2 > 0 ? $(nproc) / 2 : 1 ))}
mkdir -p "$work" "$checks"
rm -f "$checks"/mutants

fail_all() {
  echo "mutants: $1"
  echo fail > "$checks/mutants"
  exit 1
}

[ -f "$table" ] || fail_all "no table $table"
header=$(head -n 1 "$table")
[ "$header" = "$(printf 'id\tfile\tline\told\tnew\tclass\ttest')" ] || fail_all "unexpected header in $table"

# Rows to run, every row unless MUTANT_IDS names some
if [ -n "${MUTANT_IDS:-}" ]; then
  selected=$work/selected-$(echo $MUTANT_IDS | tr ' ' '-').tsv
  head -n 1 "$table" > "$selected"
  for id in $MUTANT_IDS; do
    awk -F '\t' -v id="$id" '$1 == id' "$table" | grep . >> "$selected" || fail_all "no row $id in $table"
  done
  table=$selected
  for id in $MUTANT_IDS; do rm -f "$checks/mutant-$id"; done
else
  rm -f "$checks"/mutant-*
fi

rows=$(tail -n +2 "$table" | grep -c .)
if [ "$rows" -eq 0 ]; then
  echo "mutants: 0 mutants; no unit is listed as ready in dv/mutants/units.txt, so none has been drawn"
  exit 0
fi

waived=$(tail -n +2 "$waivers" 2>/dev/null | grep -c .)
[ "$waived" -le 2 ] || fail_all "$waived waivers in $waivers, at most 2 are allowed"

# BASELINES
# Every catching test must pass on the unchanged RTL first. Tests that the
# test step has not passed in this build folder are run here, together. Each
# run keeps its verdicts in a folder of its own, because make ci runs one row
# a run, several at once.
baselines=$(mktemp -d "$work/baselines.XXXXXX")
tests=$(tail -n +2 "$table" | cut -f 7 | sort -u)
pending=()
for test in $tests; do
  [ "$(cat "$test_build/$test/status" 2>/dev/null)" = pass ] || pending+=("test-$test")
done
if [ ${#pending[@]} -gt 0 ]; then
  sh dv/common/timed.sh "$checks/mutant-baselines.time" \
    make --no-print-directory -k -j "$jobs" "${pending[@]}" > "$baselines/run.log" 2>&1
fi
for test in $tests; do
  if [ "$(cat "$test_build/$test/status" 2>/dev/null)" = pass ]; then
    echo pass > "$baselines/$test"
  else
    echo "mutants: baseline of test $test does not pass, see $baselines/run.log"
    echo fail > "$baselines/$test"
  fi
done

# ONE MUTANT
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 kind=$6 test=$7
  local dir=$work/$id verdict
  rm -rf "$dir"
  mkdir -p "$dir"
  if [ "$(cat "$baselines/$test")" != pass ]; then
    verdict="not run, baseline fails"
  else
    cp -r rtl "$dir/rtl"
    if ! python3 dv/mutants/apply.py "$dir" "$file" "$line" "$old" "$new" > "$dir/apply.log" 2>&1; then
      verdict="line gone, remove the row"
    elif ! make --no-print-directory "build-$test" RTL_DIR="$dir/rtl" TEST_BUILD="$dir/test" CHECKS="$dir/checks" \
        > "$dir/build.log" 2>&1; then
      verdict="does not build, remove the row"
    else
      make --no-print-directory "test-$test" RTL_DIR="$dir/rtl" TEST_BUILD="$dir/test" CHECKS="$dir/checks" \
        > "$dir/test.log" 2>&1
      case $(cat "$dir/test/$test/status" 2>/dev/null) in
        pass) verdict=survived ;;
        fail) verdict=killed ;;
        timeout) verdict="timed out" ;;
        *) verdict="no test status" ;;
      esac
    fi
  fi
  local status=fail
  if [ "$verdict" = killed ]; then
    status=pass
  elif [ "$verdict" = survived ] && tail -n +2 "$waivers" 2>/dev/null | cut -f 1 | grep -qx "$id"; then
    if bash dv/mutants/prove.sh "$id" "$work" > "$dir/proof.log" 2>&1; then
      verdict="survived, waived, proved equivalent"
      status=pass
    else
      verdict="survived, waived, but not proved equivalent, see $dir/proof.log"
    fi
  fi
  echo "$status" > "$checks/mutant-$id"
  echo "$verdict" > "$dir/verdict"
  echo "$id $file:$line $kind $test: $verdict"
}
export -f run_one
export work checks waivers baselines

tail -n +2 "$table" | grep . | tr '\t' '\037' \
  | xargs -d '\n' -P "$jobs" -I {} bash -c 'IFS=$'"'"'\037'"'"' read -r -a f <<< "$1"; run_one "${f[@]}"' _ {}

# SUMMARY
killed=0
failed=0
for id in $(tail -n +2 "$table" | cut -f 1); do
  if [ "$(cat "$checks/mutant-$id" 2>/dev/null)" = pass ]; then
    killed=$((killed + 1))
  else
    failed=$((failed + 1))
    [ -f "$checks/mutant-$id" ] || echo fail > "$checks/mutant-$id"
  fi
done
echo "mutants: $rows rows, $killed killed or waived, $failed not"
[ "$failed" -eq 0 ]
