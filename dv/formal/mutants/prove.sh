#!/usr/bin/env bash
# usage: prove.sh [ID ...]
set -u
cd "$(dirname "$0")/../../.."
here=dv/formal/mutants
if [ $# -gt 0 ]; then
  ids=("$@")
else
  ids=($(ls $here/*.sby $here/*.eqy 2> /dev/null | xargs -r -n 1 basename | sed 's/\..*//' | sort -u))
fi
if [ ${#ids[@]} -eq 0 ]; then
  echo "FAIL  mutant proofs: none found in $here"
  exit 1
fi

failed=0
for id in "${ids[@]}"; do
  work=build/mutants/prove/$id
  rm -rf "$work"
  mkdir -p "$work/gold" "$work/gate"
  cp -r rtl "$work/gold"
  cp -r rtl "$work/gate"
  cp $here/*.sv "$work"
  start=$SECONDS

  # The gate copy carries the mutant and the gold copy the RTL as it is.
  if ! dv/scripts/mutants_apply.sh "$id" "$work/gate" > /dev/null; then
    echo "FAIL  $id: the mutant cannot be applied"
    failed=$((failed + 1))
    continue
  fi
  if [ -f $here/$id.sby ]; then
    config=$id.sby
    command=(sby -f $config)
  elif [ -f $here/$id.eqy ]; then
    config=$id.eqy
    command=(eqy -j "${JOBS:-2}" -f $config)
  else
    echo "FAIL  $id: no proof in $here"
    failed=$((failed + 1))
    continue
  fi
  cp $here/$config "$work"
  (cd "$work" && "${command[@]}") > "$work/prove.log" 2>&1
  if grep -q 'DONE (PASS' "$work/prove.log"; then
    echo "pass  $id equivalent ($((SECONDS - start)) s)"
  else
    echo "FAIL  $id not proved equivalent ($((SECONDS - start)) s), $work/prove.log"
    failed=$((failed + 1))
  fi
done
[ $failed -eq 0 ]
