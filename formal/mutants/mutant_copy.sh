#!/usr/bin/env bash
# Copies the file of one mutant row into the current folder with its line changed
# Usage: mutant_copy.sh ROOT ID
set -euo pipefail
root=$1
id=$2
table=$root/dv/mutants/mutants.tsv

row=$(awk -F '\t' -v id="$id" '$1 == id' "$table")
if [ -z "$row" ]; then
  echo "mutant_copy: no row $id in $table" >&2
  exit 1
fi
IFS=$'\t' read -r _ _ _ file line old new _ <<< "$row"
copy=$(basename "$file")

# The trimmed line must equal the old text and the new text keeps the line's
# indent, as in scripts/mutants.py. The texts go through the environment
# because awk -v would expand backslashes.
LINE=$line OLD=$old NEW=$new awk '
  NR == ENVIRON["LINE"] {
    text = $0
    sub(/^[ \t]+/, "", text)
    sub(/[ \t\r]+$/, "", text)
    if (text != ENVIRON["OLD"]) {
      print "mutant_copy: line " NR " is not the old text" > "/dev/stderr"
      failed = 1
      exit 1
    }
    match($0, /^[ \t]*/)
    $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"]
    changed = 1
  }
  { print }
  END {
    if (failed) exit 1
    if (!changed) {
      print "mutant_copy: the file ends before line " ENVIRON["LINE"] > "/dev/stderr"
      exit 1
    }
  }' "$root/$file" > "$copy"

if cmp -s "$root/$file" "$copy"; then
  echo "mutant_copy: $id leaves $file unchanged" >&2
  exit 1
fi
diff "$root/$file" "$copy" || true
