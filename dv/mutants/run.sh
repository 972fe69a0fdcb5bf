#!/usr/bin/env bash
# Applies each listed mutant to a copy of the tree and runs its test.
# Usage: run.sh ID...   Prints one line per mutant: killed, equivalent, survived,
# timeout, no-test, no-build, no-baseline or line-gone.
set -uo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/table.tsv
out=${MUTANT_DIR:-build/mutants}
limit=${MUTANT_SECONDS:-600}
mkdir -p "$out"
out=$(cd "$out" && pwd)
sources=(Makefile rtl dv include tools doc syn)

# BASELINE
# A failing test kills nothing, so each test first runs once on an unmutated
# copy. The result is kept per tree content and test, and parallel runs of one
# test wait for the first. A pass of make test on the same tree content, in
# MUTANT_TEST_LOGS, stands for that run.
tree=$(find "${sources[@]}" -type f -print0 | sort -z | xargs -0 md5sum | md5sum | cut -c1-12)
baseline() {
  local test=$1 dir="$out/baseline-$tree-$1" logs=${MUTANT_TEST_LOGS:-}
  exec {lock}> "$dir.lock"
  flock "$lock"
  if [ ! -e "$dir.result" ] && [ -n "$logs" ] && [ "$(cat "$logs/tree" 2>/dev/null)" = "$tree" ] &&
    [ "$(cut -d' ' -f1 "$logs/$test.result" 2>/dev/null)" = 0 ]; then
    echo "make test passed $test on tree $tree" > "$dir.log"
    echo pass > "$dir.result"
  fi
  if [ ! -e "$dir.result" ]; then
    rm -rf "$dir"
    mkdir -p "$dir"
    cp -r "${sources[@]}" "$dir"/
    if (cd "$dir" && timeout "$limit" make --no-print-directory "$test") > "$dir.log" 2>&1; then
      echo pass > "$dir.result"
    else
      echo fail > "$dir.result"
    fi
    rm -rf "$dir"
  fi
  flock -u "$lock"
  exec {lock}>&-
  [ "$(cat "$dir.result")" = pass ]
}

for id in "$@"; do
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  [ -n "$row" ] || { echo "$id unknown"; exit 1; }
  IFS=$'\t' read -r _ unit file line old new test <<< "$row"
  test=${MUTANT_TEST:-$test}
  copy="$out/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r "${sources[@]}" "$copy"/

  # The drawn line may have moved since the draw: it is found again by its
  # text when that text occurs exactly once in the file
  current=$(sed -n "${line}p" "$copy/$file" 2>/dev/null | sed 's/^[[:space:]]*//')
  if [ "$current" != "$old" ]; then
    matches=$(OLD="$old" perl -ne 'my $t = $_; chomp $t; $t =~ s/^\s+//; print "$.\n" if $t eq $ENV{OLD}' \
      "$copy/$file" 2>/dev/null)
    if [ "$(printf '%s' "$matches" | grep -c .)" -ne 1 ]; then
      echo "$id $unit line-gone"
      continue
    fi
    line=$matches
  fi
  OLD="$old" NEW="$new" LINE="$line" perl -i -pe \
    'if ($. == $ENV{LINE}) { my $i = index($_, $ENV{OLD}); substr($_, $i, length($ENV{OLD})) = $ENV{NEW}; }' \
    "$copy/$file"

  if ! (cd "$copy" && make --no-print-directory -s rtl-parse > "$out/$id.build.log" 2>&1); then
    echo "$id $unit no-build"
    continue
  fi
  if ! baseline "$test"; then
    if grep -q "No rule to make target" "$out/baseline-$tree-$test.log"; then
      echo "$id $unit no-test $test"
    else
      echo "$id $unit no-baseline $test"
    fi
    continue
  fi
  start=$SECONDS
  (cd "$copy" && timeout "$limit" make --no-print-directory "$test" SIM_FIRST_ERROR=1) > "$out/$id.log" 2>&1
  rc=$?
  echo "$id $((SECONDS - start)) s" > "$out/$id.time"
  if grep -q "No rule to make target" "$out/$id.log"; then
    echo "$id $unit no-test $test"
  elif [ $rc -eq 124 ]; then
    echo "$id $unit timeout"
  elif [ $rc -ne 0 ]; then
    echo "$id $unit killed by $test"
  elif [ -x "dv/mutants/equiv_$id.sh" ]; then
    if "dv/mutants/equiv_$id.sh" > "$out/$id.equiv.log" 2>&1; then
      echo "$id $unit equivalent by equiv_$id.sh"
    else
      echo "$id $unit survived $test, equiv_$id.sh failed"
    fi
  else
    echo "$id $unit survived $test"
  fi
done
