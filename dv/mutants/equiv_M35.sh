#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."
id=M35
top=dgs_sh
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

# PROOF
# Submodules are black boxes, because the mutant changes the top module only
# and both sides instantiate the same ones. Asynchronous resets are turned
# into synchronous ones so that the SAT passes can model them.
read_side() {
  cat << EOF
read_slang -D SYNTHESIS -F $work/$1/dgs_default.f --top $top -G ShDegreeMax=$2 --keep-hierarchy
hierarchy -top $top
blackbox * $top %d
prep -top $top
memory_map
async2sync
opt_clean
rename $top $1
design -stash $1
EOF
}

for degree in 3 0; do
  {
    read_side gold "$degree"
    read_side gate "$degree"
    printf 'design -copy-from gold -as gold gold\n'
    printf 'design -copy-from gate -as gate gate\n'
    printf 'equiv_make gold gate equiv\nhierarchy -top equiv\n'
    printf 'equiv_simple -seq 2\nequiv_induct\nequiv_status -assert\n'
  } > "$work/equiv_$degree.ys"
  if ! yosys -m slang -q -l "$work/equiv_$degree.log" "$work/equiv_$degree.ys" > /dev/null 2>&1; then
    grep -E 'unproven|ERROR' "$work/equiv_$degree.log" | tail -5
    echo "$id: not proven at ShDegreeMax $degree"
    exit 1
  fi
  grep -E 'Of those cells' "$work/equiv_$degree.log" | sed "s/^ */$id ShDegreeMax $degree: /"
done
echo "$id: equivalent"
