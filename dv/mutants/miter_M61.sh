#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."
# Miter of the merge stage and its mutant M61 from reset, run by hand. It covers
# 1, 2 and 4 groups per run only, so make mutants does not count it as a proof.
root=$PWD
id=M61
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT
limit=${EQUIV_SECONDS:-900}

# MUTANT COPY
IFS=$'\t' read -r _ _ file _ old new _ < <(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/table.tsv)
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

# GATE MODULES
# Both copies are read in one compilation, so that the miter can name the registers of
# each. The gate's modules take a suffix, and the packages are read once from the gold copy.
modules='dgs_fifo|dgs_ram_1r1w|dgs_ram_macro_1r1w|fakeregfile_128x64|fakeregfile_64x64|fakeregfile_32x46|dgs_sorter_merge_core|dgs_sorter_run_buffer|dgs_sorter_merge4'
sources=(common/dgs_fifo.sv common/dgs_ram_1r1w.sv common/dgs_ram_macro_1r1w.sv
  macros/fakeregfile_128x64.sv macros/fakeregfile_64x64.sv macros/fakeregfile_32x46.sv
  sorter/dgs_sorter_merge_core.sv sorter/dgs_sorter_run_buffer.sv sorter/dgs_sorter_merge4.sv)
list="$work/gold/pkg/dgs_pkg.sv $work/gold/common/dgs_ram_pkg.sv"
for source in "${sources[@]}"; do
  MODULES="$modules" perl -i -pe 's/\b($ENV{MODULES})\b/${1}_gate/g unless /^\s*`include/' \
    "$work/gate/$source"
  list="$list $work/gold/$source"
done
for source in "${sources[@]}"; do
  list="$list $work/gate/$source"
done
if ! grep -q '^module dgs_sorter_merge4_gate$' "$work/gate/sorter/dgs_sorter_merge4.sv"; then
  echo "$id: gate modules not renamed"
  exit 1
fi

# PROOF
# The miter resets both copies in the first clock and then drives them from the same free
# inputs, clear and reset included, with no constraint on the keys or the handshakes. Its
# assertions keep the copies in lockstep and count the keys of every open pair, so that
# one step of induction closes from any state that satisfies them. Keys keep their 64 bits.
# The arrays are mapped to flops, because the solver closed the step faster on them than
# with its array theory.
# Groups 8 is left out, because its step ran past 15 minutes. Groups 16 and 32 keep their
# run buffers in the RAM wrapper, where the lane counts of the miter do not apply.
for groups in 1 2 4; do
  cat > "$work/equiv_$groups.sby" << EOF
[options]
mode prove
depth 1
timeout $limit

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I $work/gold/common $list $root/dv/mutants/miter_M61.sv --top miter_m61 -G Groups=$groups
prep -top miter_m61
memory_map
opt -full
EOF
  start=$SECONDS
  sby -f -d "$work/equiv_$groups" "$work/equiv_$groups.sby" > "$work/equiv_$groups.log" 2>&1 || true
  status=$(awk 'NR == 1 { print $1 }' "$work/equiv_$groups/status" 2> /dev/null || true)
  if [ "$status" != PASS ]; then
    grep -E 'Assert failed|ERROR|[Ee]rror:|timeout' "$work/equiv_$groups.log" | tail -5 || true
    echo "$id: not proven at Groups $groups (${status:-no status})"
    exit 1
  fi
  echo "$id Groups $groups: induction passed in $((SECONDS - start)) s"
done
echo "$id: equivalent at Groups 1, 2 and 4, not proved at Groups 8, 16 and 32"
