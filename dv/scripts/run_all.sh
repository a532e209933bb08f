#!/usr/bin/env bash
# Run every test directory in each of its simulators and print the tally.
# A test named in dv/known_failing.txt is run and reported, but does not fail the run.
set -u
buildroot=${1:-build/test}
jobs=${JOBS:-$(nproc)}
mkdir -p "$buildroot"
list=$buildroot/list.txt
serial=$buildroot/serial.txt
: > "$list"
: > "$serial"
# A test directory holding a file named serial is built and run alone after the others, because
# its Verilator build of the full-size block needs most of the machine's memory.
for dir in dv/unit/*/ dv/top/*/; do
  [ -f "$dir/test.f" ] || continue
  sims="verilator icarus"
  [ -f "$dir/sims" ] && sims=$(sed 's/#.*//' "$dir/sims")
  for sim in $sims; do
    if [ -f "$dir/serial" ]; then
      echo "${dir%/} $sim" >> "$serial"
    else
      echo "${dir%/} $sim" >> "$list"
    fi
  done
done

if [ ! -s "$list" ]; then
  echo "FAIL  runner: no tests found"
  echo "0 passed, 1 failed, 0 skipped"
  exit 1
fi

results=$buildroot/results.txt
: > "$results"
export buildroot results
run_one='
  if dv/scripts/run_test.sh "$0" "$1" "$buildroot"; then s=pass; else s=fail; fi
  echo "$s $(basename $0) $1" >> "$results"
'
xargs -r -P "$jobs" -L 1 sh -c "$run_one" < "$list"
BUILD_JOBS=$jobs xargs -r -P 1 -L 1 sh -c "$run_one" < "$serial"
cat "$serial" >> "$list"

# The reference model checks itself (NTT round trip, NTT product against the schoolbook product).
mkdir -p "$buildroot/python/model_selftest"
if python3 dv/model/selftest.py > "$buildroot/python/model_selftest/run.log" 2>&1; then
  echo "pass model_selftest python" >> "$results"
else
  echo "fail model_selftest python" >> "$results"
fi
echo "dv/model python" >> "$list"

passed=0
failed=0
known=0
while read -r status name sim; do
  if [ "$status" = pass ]; then
    passed=$((passed + 1))
    echo "pass  $name ($sim)"
  elif awk -v name="$name" '$1 == name { found = 1 } END { exit !found }' dv/known_failing.txt 2>/dev/null; then
    known=$((known + 1))
    echo "KNOWN $name ($sim): $buildroot/$sim/$name/run.log"
  else
    failed=$((failed + 1))
    echo "FAIL  $name ($sim): $buildroot/$sim/$name/run.log"
  fi
done < <(sort -k2 "$results")
total=$(wc -l < "$list")
if [ "$((passed + failed + known))" -ne "$total" ]; then
  echo "FAIL  runner: $total runs listed, $((passed + failed + known)) reported"
  failed=$((failed + 1))
fi
echo "$passed passed, $failed failed, $known skipped"
[ "$failed" -eq 0 ]
