#!/usr/bin/env bash
# Writes the original file of a mutant row and its mutated copy (module renamed
# with a _mut suffix) into a folder
set -euo pipefail
id=$1
dest=$2
row=$(grep -P "^$id\t" dv/mutants/mutants.tsv)
IFS=$'\t' read -r _ _ file line old new _ <<<"$row"
if [ "$(sed -n "${line}p" "$file")" != "$old" ]; then
  echo "$id: $file:$line no longer holds the drawn text" >&2
  exit 1
fi
mkdir -p "$dest"
base=$(basename "$file" .v)
cp "$file" "$dest/$base.v"
NEW="$new" awk -v n="$line" 'FNR == n { print ENVIRON["NEW"]; next } { print }' "$file" |
  sed -E "s/^module $base\b/module ${base}_mut/" >"$dest/${base}_mut.v"
