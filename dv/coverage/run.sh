#!/usr/bin/env bash
# Usage: run.sh NAME OUT_DIR BINARY [PLUSARGS...]
# Runs one coverage test and writes NAME.log, NAME.dat and NAME.status (rc and
# seconds). It exits 0 even when the test fails, so that the report sees every run.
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
