#!/usr/bin/env bash
# Proves a waived mutant harmless: its proof (dv/mutants/equiv_<id>.sby and .sv, lower case)
# runs with SymbiYosys on a copy of the tree with the row applied.
# Usage: equiv.sh ID OUT_DIR
set -uo pipefail
cd "$(dirname "$0")/../.."
id=$1
out=$2
table=dv/mutants/table.tsv
name=equiv_$(echo "$id" | tr 'A-Z' 'a-z')
[ -f "dv/mutants/$name.sby" ] || { echo "$id: no dv/mutants/$name.sby"; exit 1; }
command -v sby > /dev/null || { echo "$id: sby not found"; exit 1; }

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || { echo "$id: not in $table"; exit 1; }
IFS=$'\t' read -r _ _ file line old new _ <<< "$row"

# The row is applied to a copy, found by its text
rm -rf "$out"
mkdir -p "$out"
cp -r rtl "$out/"
matches=$(OLD="$old" perl -ne 'my $t = $_; chomp $t; $t =~ s/^\s+//; print "$.\n" if $t eq $ENV{OLD}' "$file")
[ "$(printf '%s' "$matches" | grep -c .)" -eq 1 ] || { echo "$id: line gone"; exit 1; }
OLD="$old" NEW="$new" LINE="$matches" perl -i -pe \
  'if ($. == $ENV{LINE}) { my $i = index($_, $ENV{OLD}); substr($_, $i, length($ENV{OLD})) = $ENV{NEW}; }' \
  "$out/$file"
cmp -s "$file" "$out/$file" && { echo "$id: row not applied"; exit 1; }

cp "dv/mutants/$name.sby" "dv/mutants/$name.sv" "$out/"
start=$(date +%s)
(cd "$out" && sby -f -d work "$name.sby") > "$out/sby.log" 2>&1
status=$(awk 'NR == 1 { print $1 }' "$out/work/status" 2> /dev/null)
seconds=$(($(date +%s) - start))
if [ "$status" = PASS ]; then
  echo "$id proved harmless, $seconds s"
else
  echo "$id not proved (${status:-no status}), see $out/sby.log"
  exit 1
fi
