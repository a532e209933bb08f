#!/usr/bin/env bash
# usage: mutants_apply.sh ID COPY
set -u
cd "$(dirname "$0")/../.."
table=${MUTANT_TABLE:-dv/mutants.tsv}
id=$1
copy=$2

row=$(awk -F '\t' -v id="$id" '!/^#/ && $1 == id' "$table")
if [ -z "$row" ]; then
  echo "mutants_apply: no row $id in $table" >&2
  exit 2
fi
IFS=$'\t' read -r _ file recorded _ _ old new _ <<< "$row"

# LINE LOOKUP
# Lines move while the RTL is edited, so a row is found by its old text. Of several matches the one
# nearest the recorded line is taken. Text in a comment does not count.
line=$(OLD=$old awk -v recorded="$recorded" '
  {
    code = $0
    sub(/\/\/.*/, "", code)
  }
  index(code, ENVIRON["OLD"]) {
    distance = NR > recorded ? NR - recorded : recorded - NR
    if (found == "" || distance < nearest) {
      found = NR
      nearest = distance
    }
  }
  END { print found }' "$file")
if [ -z "$line" ]; then
  echo "mutants_apply: the old text of $id is gone from $file" >&2
  exit 1
fi

# MUTATION
mkdir -p "$copy/$(dirname "$file")"
OLD=$old NEW=$new awk -v n="$line" '
  NR == n {
    at = index($0, ENVIRON["OLD"])
    $0 = substr($0, 1, at - 1) ENVIRON["NEW"] substr($0, at + length(ENVIRON["OLD"]))
  }
  { print }' "$file" > "$copy/$file"
echo "$line"
