#!/usr/bin/env bash
# Runs make targets in parallel and summarizes them. Targets in KNOWN_FAIL are
# listed known issues: they run and are reported, and do not fail the run.
# Usage: run_tests.sh LOG_DIR JOBS TARGET...
set -uo pipefail
log_dir=$1
jobs=$2
shift 2
mkdir -p "$log_dir"
rm -f "$log_dir"/*.result "$log_dir/tree"

# The content hash of the tree, as dv/mutants/run.sh takes it, lets the mutant rows use these
# results as their baselines. It is written only when the tree did not change during the run.
tree_hash() {
  find Makefile rtl dv include tools doc syn -type f -print0 | sort -z | xargs -0 md5sum | md5sum | cut -c1-12
}
tree=$(tree_hash)

# Targets of TEST_FIRST start first, in its order, because the longest set the wall time
order=()
for target in ${TEST_FIRST:-}; do
  [[ " $* " == *" $target "* ]] && order+=("$target")
done
for target in "$@"; do
  [[ " ${TEST_FIRST:-} " == *" $target "* ]] || order+=("$target")
done

# A result holds the exit code, the wall time and the processor time of the target, in seconds
run_one() {
  local target=$1 start rc cpu
  start=$(date +%s)
  TIMEFORMAT='%0U %0S'
  { time make --no-print-directory "$target" > "$log_dir/$target.log" 2>&1; } 2> "$log_dir/$target.cpu"
  rc=$?
  cpu=$(awk '{ print $1 + $2 }' "$log_dir/$target.cpu")
  echo "$rc $(( $(date +%s) - start )) ${cpu:-0}" > "$log_dir/$target.result"
}
export -f run_one
export log_dir
printf '%s\n' "${order[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one {}'
[ "$(tree_hash)" != "$tree" ] || echo "$tree" > "$log_dir/tree"

pass=0
fail=0
failed=""
known=""
total_cpu=0
for target in "$@"; do
  read -r rc seconds cpu < "$log_dir/$target.result" || { rc=255; seconds=0; cpu=0; }
  total_cpu=$((total_cpu + cpu))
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
  echo "$target: $result ($seconds s, $cpu s of processor time)"
  grep -h '^METRIC' "$log_dir/$target.log" || true
done
for target in $failed; do
  echo "--- last lines of $target"
  tail -n 30 "$log_dir/$target.log"
done
[ -z "$known" ] || echo "listed known issues that failed:$known"
echo "tests: $pass passed, $fail failed, $total_cpu s of processor time"
[ "$fail" -eq 0 ] && [ "$pass" -gt 0 ]
