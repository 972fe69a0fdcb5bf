#!/usr/bin/env bash
# Runs make targets in parallel and summarizes them. Targets in KNOWN_FAIL are
# listed known issues: they run and are reported, and do not fail the run.
# Usage: run_tests.sh LOG_DIR JOBS TARGET...
set -uo pipefail
log_dir=$1
jobs=$2
shift 2
mkdir -p "$log_dir"
rm -f "$log_dir"/*.result

run_one() {
  local target=$1 start rc
  start=$(date +%s)
  make --no-print-directory "$target" > "$log_dir/$target.log" 2>&1
  rc=$?
  echo "$rc $(( $(date +%s) - start ))" > "$log_dir/$target.result"
}
export -f run_one
export log_dir
printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_one {}'

pass=0
fail=0
failed=""
known=""
for target in "$@"; do
  read -r rc seconds < "$log_dir/$target.result" || { rc=255; seconds=0; }
  if [ "$rc" -eq 0 ]; then
    result=pass
    pass=$((pass + 1))
  elif [[ " ${KNOWN_FAIL:-} " == *" $target "* ]]; then
    result="fail, listed known issue"
    known="$known $target"
  else
    result=FAIL
    fail=$((fail + 1))
    failed="$failed $target"
  fi
  echo "$target: $result ($seconds s)"
  grep -h '^METRIC' "$log_dir/$target.log" || true
done
for target in $failed; do
  echo "--- last lines of $target"
  tail -n 30 "$log_dir/$target.log"
done
[ -z "$known" ] || echo "listed known issues that failed:$known"
echo "tests: $pass passed, $fail failed"
[ "$fail" -eq 0 ] && [ "$pass" -gt 0 ]
