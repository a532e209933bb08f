#!/usr/bin/env bash
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
out=${1:-$root/build/murphi}
limit=${MODEL_TIMEOUT:-600}
mkdir -p "$out"

if ! command -v rumur > /dev/null; then
  echo "FAIL: rumur not found (apt package rumur)"
  exit 1
fi

# In the message model a state with no enabled rule is a deadlock. The
# clocked models report one as a cycle that changes nothing, whatever its
# inputs. A model that is still running after the time limit fails.
status=0
for entry in sb_mmu_messages:stuck sb_mmu_pipeline:stuttering mmu_ctl_pipeline:stuttering \
    key_twiddle_slots:stuttering; do
  name=${entry%%:*}
  mode=${entry##*:}
  log=$out/$name.log
  : > "$log"

  if ! rumur --threads 4 --colour off --deadlock-detection "$mode" \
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

  start=$SECONDS
  timeout "$limit" "$out/$name" >> "$log" 2>&1
  rc=$?
  seconds=$((SECONDS - start))
  summary=$(grep -E '^[[:space:]]*[0-9]+ states' "$log" | tail -n 1 | sed 's/^[[:space:]]*//')
  if [ $rc -eq 124 ]; then
    echo "FAIL: $name still running after $limit s, see $log"
    status=1
  elif [ $rc -eq 0 ] && [ -n "$summary" ] && grep -q "No error found" "$log"; then
    echo "PASS: $name: $summary (${seconds} s)"
  else
    echo "FAIL: $name exit=$rc, see $log"
    status=1
  fi
done
exit $status
