#!/usr/bin/env bash
# Runs SymbiYosys proofs in parallel and prints one line per proof.
# Usage: run_proofs.sh OUT_DIR JOBS SECONDS PROOF.sby...
# A proof named in FORMAL_KNOWN_FAIL is a listed known issue: a FAIL with a
# counterexample is reported and does not fail the run. Any other status does.
set -uo pipefail
out=$1
jobs=$2
limit=$3
shift 3
[ $# -gt 0 ] || { echo "formal: no proof found"; exit 1; }
command -v sby > /dev/null || { echo "formal: sby not found"; exit 1; }
mkdir -p "$out"
root=$PWD

run_one() {
  local sby=$1 out=$2 limit=$3 root=$4
  local name task dir start rc status mode depth seconds
  name=$(basename "$sby" .sby)
  case $name in "$(basename "$(dirname "$sby")")"*) ;; *) name=$(basename "$(dirname "$sby")")_$name ;; esac
  dir=$out/$name
  rm -rf "$dir"
  start=$(date +%s)
  (cd "$(dirname "$sby")" && timeout "$limit" sby -f -d "$dir" "$(basename "$sby")") \
    > "$out/$name.log" 2>&1
  rc=$?
  seconds=$(($(date +%s) - start))

  mode=$(sed -n 's/^mode[[:space:]]\+\([a-z]*\).*/\1/p' "$sby" | head -1)
  depth=$(sed -n 's/^depth[[:space:]]\+\([0-9]*\).*/\1/p' "$sby" | head -1)
  [ "$mode" = bmc ] && mode="bmc depth ${depth:-20}"
  [ "$mode" = cover ] && mode="cover depth ${depth:-20}"
  [ "$mode" = prove ] && [ -n "$depth" ] && mode="prove (induction depth $depth)"

  status=$(awk 'NR == 1 { print $1 }' "$dir/status" 2> /dev/null)
  if [ $rc -eq 124 ]; then
    status=TIMEOUT
  elif [ -z "$status" ]; then
    status=NOSTATUS
  fi
  printf '%-26s %-9s %-26s %5d s\n' "$name" "$status" "$mode" "$seconds"
}
export -f run_one

start=$(date +%s)
# Relative sby paths are kept, so the proof runs from its own folder
case $out in /*) ;; *) out=$root/$out ;; esac
printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {} "$out" "$limit" "$root" \
  | tee "$out/results.txt"

total=$(($(date +%s) - start))
count=$(wc -l < "$out/results.txt")
known=""
bad=0
while read -r name status _; do
  if [ "$status" = PASS ]; then
    continue
  elif [ "$status" = FAIL ] && [[ " ${FORMAL_KNOWN_FAIL:-} " == *" $name "* ]]; then
    known="$known $name"
  else
    bad=$((bad + 1))
  fi
done < "$out/results.txt"
pass=$(awk '$2 == "PASS"' "$out/results.txt" | wc -l)
[ -z "$known" ] || echo "formal: listed known issues that failed:$known"
echo "formal: $pass of $count proofs pass, $total s"
[ "$count" -eq $# ] && [ "$bad" -eq 0 ]
