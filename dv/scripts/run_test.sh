#!/usr/bin/env bash
# Build and run one test directory in one simulator, from the repository root.
# usage: run_test.sh TESTDIR verilator|icarus BUILDROOT
set -u
testdir=${1%/}
sim=$2
buildroot=$3
name=$(basename "$testdir")
top=tb_$name
out=$buildroot/$sim/$name
mkdir -p "$out/cases"
log=$out/run.log
: > "$log"

if [ -f "$testdir/prep.py" ]; then
  if ! python3 "$testdir/prep.py" "$out/cases" >> "$log" 2>&1; then
    echo "FAIL: $name prep" >> "$log"
    exit 1
  fi
fi

args=""
[ -f "$testdir/args" ] && args=$(cat "$testdir/args")
sva=""
[ -f "$testdir/sva.f" ] && sva="-f $testdir/sva.f"

case $sim in
  verilator)
    if ! verilator --binary --timing --assert -O2 -j "${BUILD_JOBS:-4}" -Wno-fatal -Wno-lint -Wno-style \
        -Wno-MULTIDRIVEN -DLMF_SVA --top-module "$top" -Mdir "$out/obj" \
        -f "$testdir/test.f" $sva >> "$log" 2>&1; then
      echo "FAIL: $name build" >> "$log"
      exit 1
    fi
    run=("$out/obj/V$top")
    ;;
  icarus)
    if ! iverilog -g2012 -o "$out/sim.vvp" -s "$top" -f "$testdir/test.f" >> "$log" 2>&1; then
      echo "FAIL: $name build" >> "$log"
      exit 1
    fi
    run=(vvp -n "$out/sim.vvp")
    ;;
  *)
    echo "unknown simulator $sim" >&2
    exit 2
    ;;
esac

# A hung simulation is killed so that the suite always ends.
timeout "${TEST_TIMEOUT:-1200}" "${run[@]}" +casedir="$out/cases" $args >> "$log" 2>&1
rc=$?
if [ $rc -eq 0 ] && grep -q "^PASS" "$log" && ! grep -q "^FAIL\|%Error\|Assertion failed\|%Fatal" "$log"; then
  exit 0
fi
echo "FAIL: $name exit=$rc" >> "$log"
exit 1
