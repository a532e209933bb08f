#!/usr/bin/env bash
# Apply every mutant in the table to its own copy of rtl/ and dv/ and run its test in Verilator.
# usage: mutants_run.sh [ID ...]
set -u
cd "$(dirname "$0")/../.."
table=${MUTANT_TABLE:-dv/mutants.tsv}
buildroot=build/mutants
jobs=${JOBS:-$(nproc)}
export MUTANT_TIMEOUT=${MUTANT_TIMEOUT:-600}
mkdir -p "$buildroot"
results=$buildroot/results.txt
: > "$results"

# SELECTION
rows=$buildroot/rows.tsv
if [ $# -gt 0 ]; then
  awk -F '\t' 'NR == FNR { want[$1] = 1; next } !/^#/ && ($1 in want)' <(printf '%s\n' "$@") "$table" > "$rows"
else
  awk -F '\t' '!/^#/ && NF >= 8' "$table" > "$rows"
fi
if [ ! -s "$rows" ]; then
  echo "FAIL  mutants: no rows selected from $table"
  exit 1
fi

# UNMUTATED RUNS
# Every named test first runs on an unmutated copy. A mutant is only judged against a test that
# passes without it, otherwise a failure would count as a kill.
baseline() {
  test=$1
  name=$(basename "$test")
  copy=$buildroot/base/$name
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv "$copy"
  if (cd "$copy" && TEST_TIMEOUT=$MUTANT_TIMEOUT dv/scripts/run_test.sh "$test" verilator build); then
    echo "$name pass" >> "$buildroot/base.txt"
  else
    echo "$name fail" >> "$buildroot/base.txt"
  fi
}
export -f baseline
export buildroot results
: > "$buildroot/base.txt"
cut -f 8 "$rows" | sort -u | xargs -r -P "$jobs" -n 1 bash -c 'baseline "$0"'

# MUTANTS
mutate() {
  IFS=$'\t' read -r id file line _ _ old new test _ <<< "$1"
  name=$(basename "$test")
  copy=$buildroot/$id
  report() {
    printf '%-8s %s %s:%s %s  %s\n' "$1" "$id" "$file" "$line" "$name" "$2" >> "$results"
  }
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv "$copy"

  export OLD=$old NEW=$new
  if ! awk -v n="$line" 'NR == n { found = index($0, ENVIRON["OLD"]) > 0 } END { exit !found }' "$copy/$file"; then
    report "not-run" "line gone"
    return
  fi
  awk -v n="$line" '
    NR == n {
      at = index($0, ENVIRON["OLD"])
      $0 = substr($0, 1, at - 1) ENVIRON["NEW"] substr($0, at + length(ENVIRON["OLD"]))
    }
    { print }' "$copy/$file" > "$copy/$file.mutant"
  mv "$copy/$file.mutant" "$copy/$file"
  if cmp -s "$file" "$copy/$file"; then
    report "not-run" "mutant equals the original"
    return
  fi
  if ! grep -qx "$name pass" "$buildroot/base.txt"; then
    report "not-run" "test fails unmutated, $buildroot/base/$name/build/verilator/$name/run.log"
    return
  fi

  start=$SECONDS
  (cd "$copy" && TEST_TIMEOUT=$MUTANT_TIMEOUT dv/scripts/run_test.sh "$test" verilator build) > /dev/null 2>&1
  status=$?
  seconds=$((SECONDS - start))
  log=$copy/build/verilator/$name/run.log

  # A build error or a wall-clock time-out tells nothing about the test, so neither is a kill.
  # The testbench's own cycle watchdog prints FAIL and counts as one.
  if [ $status -eq 0 ]; then
    report "survived" "${seconds} s"
  elif grep -q "^FAIL: $name build" "$log"; then
    report "not-run" "build error, $log"
  elif grep -q "^FAIL: $name prep" "$log"; then
    report "not-run" "prep error, $log"
  elif grep -q "^FAIL: $name exit=124" "$log"; then
    report "not-run" "time-out after $MUTANT_TIMEOUT s, $log"
  else
    evidence=$(grep -m 1 -E '^FAIL|%Error|Assertion failed|%Fatal' "$log" | cut -c 1-100)
    report "killed" "${seconds} s, $evidence"
  fi
}
export -f mutate
tr '\n' '\0' < "$rows" | xargs -0 -r -P "$jobs" -n 1 bash -c 'mutate "$0"'

# TALLY
killed=0
survived=0
waived=0
missing=0
while IFS= read -r result; do
  echo "$result"
  read -r status id _ <<< "$result"
  case $status in
    killed) killed=$((killed + 1)) ;;
    survived)
      survived=$((survived + 1))
      if awk -F '\t' -v id="$id" '$1 == id && $9 ~ /^waived:/ { found = 1 } END { exit !found }' "$table"; then
        waived=$((waived + 1))
      fi
      ;;
    *) missing=$((missing + 1)) ;;
  esac
done < <(sort -k 2 "$results")
selected=$(wc -l < "$rows")
if [ $((killed + survived + missing)) -ne "$selected" ]; then
  echo "FAIL  mutants: $selected selected, $((killed + survived + missing)) reported"
  missing=$((missing + selected - killed - survived - missing))
fi
echo "$killed killed, $survived survived, $missing not run"
if [ $waived -gt 2 ]; then
  echo "FAIL  mutants: $waived survivors waived, at most two may be"
  exit 1
fi
[ $((survived - waived)) -eq 0 ] && [ $missing -eq 0 ]
