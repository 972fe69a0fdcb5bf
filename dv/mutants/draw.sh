#!/usr/bin/env bash
# Draws mutant lines from the unit RTL and appends them to table.tsv.
# Usage: draw.sh COUNT SEED  (half of COUNT from control lines, half from datapath lines)
# DRAW_UNITS limits the draw to some unit folders, and DRAW_FILES to some
# files of them, for lines added to one unit. DRAW_SINCE keeps only the lines
# added or changed since that commit.
set -euo pipefail
cd "$(dirname "$0")/../.."
count=${1:-30}
seed=${2:-dgs}
table=${MUTANT_TABLE:-dv/mutants/table.tsv}
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# CANDIDATE LINES
# A candidate holds an operator of the fault list and is not a comment,
# declaration, assertion or preprocessor line.
for dir in ${DRAW_UNITS:-ctrl mem fp front binner sorter splat raster writer}; do
  for file in ${DRAW_FILES:-rtl/$dir/*.sv}; do
    [[ "$file" == rtl/$dir/* ]] || continue
    [ -e "$file" ] || continue
    # Lines inside a multi-line assertion or cover macro are numbered out
    awk '/`DGS_(ASSERT|COVER)/ { depth = 0; inside = 1 }
         { if (inside) { print ""; n = gsub(/\(/, "("); m = gsub(/\)/, ")"); depth += n - m;
                         if (depth <= 0) inside = 0 } else print }' "$file" \
      | grep -n -E "( == | != | && | \|\| | < | > | \+ | - |1'b1|1'b0|!|~)" \
      | grep -v -E "^[0-9]+:[[:space:]]*(//|\`|localparam|parameter|logic|typedef|input|output|import|module|endmodule)" \
      | grep -v -E "DGS_ASSERT|DGS_COVER|assert|cover|clk_i, rst_ni\)|\\\$(past|error|fatal|display)" \
      | sed "s|^|$dir\t$file\t|" || true
  done
done > "$work/all"

# Lines added or changed since DRAW_SINCE, as unit, file and line number
if [ -n "${DRAW_SINCE:-}" ]; then
  git diff -U0 "$DRAW_SINCE" -- rtl | awk '
    /^\+\+\+ b\// { file = substr($0, 7) }
    /^@@/ { split($3, range, ","); start = substr(range[1], 2) + 0
            count = (range[2] == "") ? 1 : range[2] + 0
            for (n = start; n < start + count; n++) print file "\t" n }' > "$work/changed"
  awk -F'\t' 'NR == FNR { keep[$1 "\t" $2] = 1; next }
               { split($3, a, ":"); if (($2 "\t" a[1]) in keep) print }' \
    "$work/changed" "$work/all" > "$work/all.changed"
  mv "$work/all.changed" "$work/all"
fi

# Control lines steer flow: conditions, handshakes, states and counters
grep -P "\t[0-9]+:.*(\bif\b|\bcase\b|valid|ready|state|count|ptr|credit|_q\b.*<=.*_q|last|done|idle|flush|start|grant|req)" "$work/all" > "$work/control" || true
grep -v -F -x -f "$work/control" "$work/all" > "$work/data" || true

# Lines already in the table are not drawn again
touch "$table"
{ grep -v '^#' "$table" || true; } | awk -F'\t' '{print $3"\t"$4"\t"}' > "$work/used"
half=$((count / 2))
pick() {
  awk -F'\t' '{split($3, a, ":"); print $1"\t"$2"\t"a[1]"\t"}' "$1" \
    | { grep -v -F -f "$work/used" || true; } \
    | shuf --random-source=<(yes "$seed") -n "$2"
}
{ pick "$work/control" "$half"; pick "$work/data" $((count - half)); } > "$work/drawn"

# FAULT OPERATORS, the first one that applies to the line is used
apply() {
  local text=$1
  local -a from=(' == ' ' != ' ' && ' ' || ' ' < ' ' > ' ' + ' ' - ' "1'b1" "1'b0" '!' '~')
  local -a to=(' != ' ' == ' ' || ' ' && ' ' <= ' ' >= ' ' - ' ' + ' "1'b0" "1'b1" '' '')
  for i in "${!from[@]}"; do
    if [[ "$text" == *"${from[$i]}"* ]]; then
      printf '%s' "${text/"${from[$i]}"/"${to[$i]}"}"
      return
    fi
  done
  printf '%s' "$text"
}

last=$({ grep -v '^#' "$table" || true; } | awk -F'\t' '{ n = substr($1, 2) + 0; if (n > m) m = n } END { print m + 0 }')
next=$((last + 1))
if [ ! -s "$table" ]; then
  printf '# Deliberate test bugs. run.sh applies each row to a copy of the tree, never to the product.\n' > "$table"
  printf '# id\tunit\tfile\tline\told\tnew\ttest\n' >> "$table"
fi
while IFS=$'\t' read -r unit file line _; do
  old=$(sed -n "${line}p" "$file" | sed 's/^[[:space:]]*//')
  new=$(apply "$old")
  [ "$old" != "$new" ] || continue
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$unit" "$file" "$line" "$old" "$new" "test-$unit" >> "$table"
  next=$((next + 1))
done < "$work/drawn"
