#!/usr/bin/env bash
# Exits 0 even when the test fails, so that make runs every test and the report sees them all
set -u
name=$1
out=$2
binary=$3
shift 3
mkdir -p "$out"
rm -f "$out/$name.dat" "$out/$name.status"
start=$(date +%s)
if [ -x "$binary" ]; then
  "$binary" "+verilator+coverage+file+$out/$name.dat" "$@" > "$out/$name.log" 2>&1
  rc=$?
else
  echo "no binary $binary" > "$out/$name.log"
  rc=127
fi
echo "$rc $(( $(date +%s) - start ))" > "$out/$name.status"
echo "coverage run $name: rc $rc, $(( $(date +%s) - start )) s"
