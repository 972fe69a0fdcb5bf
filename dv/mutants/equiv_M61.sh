#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
id=M61
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT
limit=${EQUIV_SECONDS:-600}
# Group counts whose empty-stage proof runs here, and those left open. The 8-group proof
# passes in make formal but takes about 9 minutes, and 16 and 32 groups have no proof.
empty_groups="1 2 4"
open_groups="8 16 32"

# MUTANT COPY
IFS=$'\t' read -r _ _ file _ old new _ < <(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/table.tsv)
if [ "$file" != rtl/sorter/dgs_sorter_merge4.sv ]; then
  echo "$id: row names $file, the proof covers the merge stage only"
  exit 1
fi
cp -r rtl "$work/gold"
cp -r rtl "$work/gate"
count=$(OLD="$old" perl -ne 'my $t = $_; $t =~ s/^\s+//; chomp $t; print "$.\n" if $t eq $ENV{OLD}' "$file" | grep -c . || true)
if [ "$count" -ne 1 ]; then
  echo "$id: line found $count times in $file"
  exit 1
fi
OLD="$old" NEW="$new" perl -i -pe \
  'my $t = $_; $t =~ s/^\s+//; chomp $t; if ($t eq $ENV{OLD}) { my $i = index($_, $ENV{OLD}); substr($_, $i, length($ENV{OLD})) = $ENV{NEW}; }' \
  "$work/gate/${file#rtl/}"
if cmp -s "$file" "$work/gate/${file#rtl/}"; then
  echo "$id: row not applied"
  exit 1
fi
if ! diff -rq -x dgs_sorter_merge4.sv "$work/gold" "$work/gate" > /dev/null; then
  echo "$id: the copies differ outside the merge stage"
  exit 1
fi

run_sby() {
  local name=$1 start status
  start=$SECONDS
  sby -f -d "$work/$name" "$work/$name.sby" > "$work/$name.log" 2>&1 || true
  status=$(awk 'NR == 1 { print $1 }' "$work/$name/status" 2> /dev/null || true)
  if [ "$status" != PASS ]; then
    grep -E 'Assert failed|ERROR|[Ee]rror:|timeout' "$work/$name.log" | tail -5 || true
    echo "$id: $name not proven (${status:-no status})"
    exit 1
  fi
  echo "$id $name: passed in $((SECONDS - start)) s"
}

# EMPTY STAGE
# The stage's own harness proves, on each copy, that with no pair queued the run buffers
# and the core's heads hold no key and the core's counts are zero
for copy in gold gate; do
  for groups in $empty_groups; do
    sed -e "s|\.\./\.\./\.\./rtl/|$work/$copy/|" \
      -e "s|^sorter_merge4_empty.sv|$root/dv/formal/sorter_merge4/sorter_merge4_empty.sv|" \
      -e "/^\[options\]/a timeout $limit" \
      "dv/formal/sorter_merge4/sorter_merge4_empty_g$groups.sby" > "$work/empty_${copy}_$groups.sby"
    run_sby "empty_${copy}_$groups"
  done
done

# LOCKSTEP
# The gate's merge stage takes a suffix, and both copies share the core and the cut run
# buffer. With the empty stage assumed, one step of induction closes from any state where
# the registers match.
perl -i -pe 's/\bdgs_sorter_merge4\b/dgs_sorter_merge4_gate/g unless /^\s*`include/' \
  "$work/gate/sorter/dgs_sorter_merge4.sv"
list="$work/gold/pkg/dgs_pkg.sv $work/gold/common/dgs_ram_pkg.sv $work/gold/sorter/dgs_sorter_merge_core.sv"
list="$list $root/dv/mutants/equiv_M61_buffer.sv $work/gold/sorter/dgs_sorter_merge4.sv"
list="$list $work/gate/sorter/dgs_sorter_merge4.sv $root/dv/mutants/equiv_M61.sv"
for groups in 1 2 4 8 16 32; do
  cat > "$work/lockstep_$groups.sby" << EOS
[options]
mode prove
depth 1
timeout $limit

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I $work/gold/common $list --top equiv_m61 -G Groups=$groups
hierarchy -top equiv_m61
setundef -undriven -anyseq
prep -top equiv_m61
memory_map
opt -full
EOS
  run_sby "lockstep_$groups"
done

# RESULT
# The lockstep step holds at every size only under the empty stage, so a size without its
# empty-stage proof leaves the row unproved
if [ -n "$open_groups" ]; then
  echo "$id: equivalent at Groups $empty_groups, not proved at Groups $open_groups," \
    "where this script does not prove the empty stage"
  exit 1
fi
echo "$id: equivalent"
