#!/usr/bin/env bash
# usage: run_test.sh TESTDIR verilator|icarus BUILDROOT
set -u
testdir=${1%/}
sim=$2
buildroot=$3
name=$(basename "$testdir")
out=$buildroot/$sim/$name
rm -rf "$out/cases"
mkdir -p "$out/cases"
log=$out/run.log
: > "$log"

fail() {
  echo "FAIL: $name $1" >> "$log"
  exit 1
}

# PREPARATION
if [ -f "$testdir/prep.py" ]; then
  python3 "$testdir/prep.py" "$out/cases" >> "$log" 2>&1 || fail prep
fi
args=()
[ -f "$testdir/args" ] && read -r -a args < <(sed 's/#.*//' "$testdir/args" | tr '\n' ' ')

# SOURCES
# A unit test has its own file list and top module. A top-level test has neither and runs in the
# shared harness build for the sizes that its args file names.
if [ -f "$testdir/test.f" ]; then
  top=tb_$name
  files=(-f "$testdir/test.f")
  sva=()
  [ -f "$testdir/sva.f" ] && sva=(-f "$testdir/sva.f")
  params=()
  groups=()
  image=$out/obj
  optimize=-O0
else
  lanes=$(printf '%s\n' "${args[@]}" | sed -n 's/^+lanes=//p')
  pages=$(printf '%s\n' "${args[@]}" | sed -n 's/^+pages=//p')
  top=lmf_top_harness
  files=(-f dv/top/common/top.f)
  sva=(-f dv/top/common/sva.f)
  params=(LANES=${lanes:=16} PAGES=${pages:=256})
  # A 256-lane model is split into 16 compiler units to hold down the compiler's memory.
  groups=(--output-groups $((lanes / 16)))
  image=$buildroot/$sim/lmf_top_${lanes}x$pages
  args+=(+test="$name")
  optimize=-O1
fi

# BUILD
# Unit tests compile their C++ at -O0, because most of them simulate for seconds and at -Os or -O1
# the compiler takes longer than the simulations save. A shared top-level build serves a dozen runs
# of tens of thousands of cycles each, which run about five times faster at -O1. CXX_OPT overrides
# both.
build() {
  case $sim in
    verilator)
      verilator --binary --timing --assert -O2 -CFLAGS "${CXX_OPT:-$optimize}" -j "${BUILD_JOBS:-1}" \
        -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN -DLMF_SVA --top-module $top \
        "${params[@]/#/-G}" -Mdir "$image" "${groups[@]}" "${files[@]}" "${sva[@]}"
      ;;
    icarus)
      iverilog -g2012 -o "$image/sim.vvp" -s $top "${params[@]/#/-P$top.}" "${files[@]}"
      ;;
  esac
}

# A shared build is made once per run of the suite, by the first test that needs it, while the
# others wait on its lock. A standalone run always builds afresh.
stamp=${SUITE_RUN:-$$}
mkdir -p "$image"
(
  flock 9
  if [ "$(cat "$image/stamp" 2> /dev/null)" != "$stamp" ]; then
    rm -f "$image/built"
    build > "$image/build.log" 2>&1 && touch "$image/built"
    echo "$stamp" > "$image/stamp"
  fi
) 9> "$image.lock"
if [ ! -f "$image/built" ]; then
  cat "$image/build.log" >> "$log"
  fail build
fi
echo "build $image" >> "$log"

case $sim in
  verilator) run=("$image/V$top") ;;
  icarus) run=(vvp -n "$image/sim.vvp") ;;
esac

# RUN
# A hung simulation is killed so that the suite always ends.
timeout "${TEST_TIMEOUT:-1200}" "${run[@]}" +casedir="$out/cases" "${args[@]}" >> "$log" 2>&1
rc=$?
if [ $rc -eq 0 ] && grep -q "^PASS" "$log" && ! grep -q "^FAIL\|%Error\|Assertion failed\|%Fatal" "$log"; then
  exit 0
fi
fail "exit=$rc"
