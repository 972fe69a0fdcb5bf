#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."
id=M53
top=dgs_raster_ctrl
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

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

# PROOF
# The mutated register is left unpaired, because its reset value differs by
# design. The outputs and every other register must still match, which holds
# only if the register is reloaded before the outputs read it. Asynchronous
# resets are turned into synchronous ones so that the SAT passes can model
# them, and a clock with reset asserted is then checked like any other.
echo capture_hold_q > "$work/unpaired.txt"

read_side() {
  cat << EOF
read_slang -D SYNTHESIS -F $work/$1/dgs_default.f --top $top -G Lanes=$2 --keep-hierarchy
hierarchy -top $top
prep -top $top
memory_map
async2sync
opt_clean
rename $top $1
design -stash $1
EOF
}

for lanes in 256 128 64; do
  {
    read_side gold "$lanes"
    read_side gate "$lanes"
    printf 'design -copy-from gold -as gold gold\n'
    printf 'design -copy-from gate -as gate gate\n'
    printf 'equiv_make -blacklist %s gold gate equiv\nhierarchy -top equiv\n' "$work/unpaired.txt"
    printf 'equiv_simple -seq 2\nequiv_induct\nequiv_status -assert\n'
  } > "$work/equiv_$lanes.ys"
  if ! yosys -m slang -q -l "$work/equiv_$lanes.log" "$work/equiv_$lanes.ys" > /dev/null 2>&1; then
    grep -E 'unproven|ERROR' "$work/equiv_$lanes.log" | tail -5
    echo "$id: not proven at Lanes $lanes"
    exit 1
  fi
  grep -E 'Of those cells' "$work/equiv_$lanes.log" | sed "s/^ */$id Lanes $lanes: /"
done
echo "$id: equivalent"
