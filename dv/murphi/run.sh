#!/usr/bin/env bash
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
out=${1:-$root/build/murphi}
mkdir -p "$out"

if ! command -v rumur > /dev/null; then
  echo "FAIL: rumur not found (apt package rumur)"
  exit 1
fi

# In the message model a state with no enabled rule is a deadlock. The
# pipeline model is clocked, so there a cycle that changes nothing, whatever
# its inputs, is one.
status=0
for entry in sb_mmu_messages:stuck sb_mmu_pipeline:stuttering; do
  name=${entry%%:*}
  mode=${entry##*:}
  log=$out/$name.log
  : > "$log"

  if ! rumur --threads 2 --colour off --deadlock-detection "$mode" \
      --output "$out/$name.c" "$root/dv/murphi/$name.m" >> "$log" 2>&1; then
    echo "FAIL: $name rumur"
    status=1
    continue
  fi
  if ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread >> "$log" 2>&1; then
    echo "FAIL: $name cc"
    status=1
    continue
  fi

  "$out/$name" >> "$log" 2>&1
  rc=$?
  summary=$(grep -E '^[[:space:]]*[0-9]+ states' "$log" | tail -n 1 | sed 's/^[[:space:]]*//')
  if [ $rc -eq 0 ] && grep -q "No error found" "$log"; then
    echo "PASS: $name: $summary"
  else
    echo "FAIL: $name exit=$rc, see $log"
    status=1
  fi
done
exit $status
