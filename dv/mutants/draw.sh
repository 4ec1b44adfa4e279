#!/usr/bin/env bash
# Draws RTL lines for mutants and appends their rows to dv/mutants/mutants.tsv.
# Usage: dv/mutants/draw.sh COUNT KEY [UNIT...]
# DRAW_LINES=FILE limits a later draw to the lines listed in FILE (file and
# line number, tab separated, # for comments).
# Half of the lines come from control logic and half from the datapath. The
# draw is made with shuf from a stream keyed by KEY, so it can be repeated.
set -euo pipefail
count=$1
key=$2
shift 2
units=("$@")
table=dv/mutants/mutants.tsv
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

keyed_stream() { yes "$key" | head -c 1048576; }

# Candidate lines: statements that one operator of ops.tsv changes
for unit in "${units[@]}"; do
  for file in $(grep '^rtl/' "rtl/$unit/$unit.f"); do
    awk -v file="$file" -v unit="$unit" '
      /^[ \t]*\/\// { next }
      /^[ \t]*(input|output|module|endmodule|localparam|parameter|`)/ { next }
      /(==|!=|&&|\|\||1'\''b[01]|\+ 1|if \(|~)/ { print unit "\t" file "\t" FNR }
    ' "$file"
  done
done > "$work/all"

if [ -n "${DRAW_LINES:-}" ]; then
  awk -F'\t' 'NR == FNR { if ($0 !~ /^#/) keep[$1 "\t" $2] = 1; next } ($2 "\t" $3) in keep' \
    "$DRAW_LINES" "$work/all" >"$work/kept"
  mv "$work/kept" "$work/all"
fi

# Control logic: conditions, handshakes, states and counters of credits.
# Either pool may be empty in a draw limited by DRAW_LINES.
: >"$work/control"
: >"$work/data"
while IFS=$'\t' read -r unit file line; do
  text=$(sed -n "${line}p" "$file")
  if grep -Eq 'if \(|valid|ready|state|grant|stall|credit|full|empty|busy|lock|done' <<<"$text"; then
    printf '%s\t%s\t%s\n' "$unit" "$file" "$line" >>"$work/control"
  else
    printf '%s\t%s\t%s\n' "$unit" "$file" "$line" >>"$work/data"
  fi
done <"$work/all"

half=$((count / 2))
{
  shuf -n "$half" --random-source=<(keyed_stream) "$work/control"
  shuf -n "$((count - half))" --random-source=<(keyed_stream) "$work/data"
} >"$work/drawn"

# Operators, tried in a fixed order from the row's own starting point
mapfile -t ops < <(grep -v '^#' dv/mutants/ops.tsv)
next_id=$(($(grep -vc '^#' "$table" 2>/dev/null || echo 0) + 1))
[ -f "$table" ] || printf '# id\tunit\tfile\tline\told\tnew\ttest\n' >"$table"
while IFS=$'\t' read -r unit file line; do
  old=$(sed -n "${line}p" "$file")
  new=""
  for step in $(seq 0 $((${#ops[@]} - 1))); do
    IFS=$'\t' read -r from to <<<"${ops[$(((next_id + step) % ${#ops[@]}))]}"
    candidate=$(printf '%s' "$old" | sed -E "0,/$from/s//$to/")
    if [ "$candidate" != "$old" ]; then
      new=$candidate
      break
    fi
  done
  [ -n "$new" ] || continue
  test=$(awk -v f="$file" '$1 == f { print $2 }' dv/mutants/unit_tests.tsv)
  [ -n "$test" ] || test=$(awk -v u="$unit" '$1 == u { print $2 }' dv/mutants/unit_tests.tsv)
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$file" "$line" "$old" "$new" "$test" >>"$table"
  next_id=$((next_id + 1))
done <"$work/drawn"
