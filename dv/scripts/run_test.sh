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
  defines=()
  groups=()
  image=$out/obj
  cflags=(-CFLAGS -O0)
  makeflags=(VM_PARALLEL_BUILDS=0)
else
  lanes=$(printf '%s\n' "${args[@]}" | sed -n 's/^+lanes=//p')
  pages=$(printf '%s\n' "${args[@]}" | sed -n 's/^+pages=//p')
  top=lmf_top_harness
  files=(-f dv/top/common/top.f)
  sva=(-f dv/top/common/sva.f)
  extra=$(printf '%s\n' "${args[@]}" | sed -n 's/^+mau_extra_stages=//p')
  params=(LANES=${lanes:=16} PAGES=${pages:=256} MAU_EXTRA_STAGES=${extra:=0})
  # The upset injector is built only for the campaign tests (those with +upsets), into a harness
  # build of their own. Its forces on every scratchpad slice and lane select slow every other run
  # by about 40 %, and at 256 lanes Verilator 5.052 fails on its hierarchical references when
  # nothing instantiates it.
  campaign=$(printf '%s\n' "${args[@]}" | sed -n 's/^+upsets=//p')
  [ -n "$campaign" ] || defines=(-DLMF_TOP_NO_CAMPAIGN)
  # A 256-lane model is split into 16 compiler units to hold down the compiler's memory.
  groups=(--output-groups $((lanes / 16)))
  image=$buildroot/$sim/lmf_top_${lanes}x$pages
  [ "$extra" = 0 ] || image+=_mau$extra
  [ -z "$campaign" ] || image+=_campaign
  args+=(+test="$name")
  cflags=()
  makeflags=(OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1)
fi

# BUILD
# Unit tests compile their C++ at -O0, because most of them simulate for seconds and at -Os or -O1
# the compiler takes longer than the simulations save. Their generated files are compiled as one
# file without precompiled headers, which halves the CPU time of a small model's build. A shared
# top-level build serves dozens of runs of tens of thousands of cycles each, which run about five
# times faster at -O1. Its slow part (constructors and initial settling, run once) stays at -O0.
# CXX_OPT overrides all of these.
if [ -n "${CXX_OPT:-}" ]; then
  cflags=(-CFLAGS "$CXX_OPT")
  makeflags=()
fi

# COVERAGE
# Verilator builds count line, branch and cover property hits unless COVERAGE=0, and each run
# writes its own coverage.dat for make coverage. The testbench is left uninstrumented by
# dv/coverage/scope.vlt, apart from the cover properties of the bound checkers.
coverage=()
coverage_file=()
if [ $sim = verilator ] && [ "${COVERAGE:-1}" != 0 ]; then
  coverage=(--coverage-line --coverage-user dv/coverage/scope.vlt)
  coverage_file=(+verilator+coverage+file+"$out/coverage.dat")
fi
rm -f "$out/coverage.dat"

# The Verilator runtime library takes most of the compile time of a small unit test, so it is
# compiled once per set of flags under $buildroot/verilator/runtime/ and copied into later builds.
# The copies are touched, because the library depends on the model's makefile.
runtime=$buildroot/verilator/runtime/$(printf '%s ' "${cflags[@]}" "${makeflags[@]}" "${coverage[@]}" | md5sum | cut -c 1-12)
build() {
  case $sim in
    verilator)
      verilator --cc --exe --main --timing --assert -O2 "${cflags[@]}" \
        --verilate-jobs "${BUILD_JOBS:-1}" -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN -DLMF_SVA \
        --top-module $top "${params[@]/#/-G}" "${defines[@]}" -Mdir "$image" "${groups[@]}" \
        "${coverage[@]}" "${files[@]}" "${sva[@]}" \
        || return 1
      if [ -d "$runtime" ]; then
        cp "$runtime"/verilated* "$image"/ && touch "$image"/verilated*.o || return 1
      fi
      make -C "$image" -f "V$top.mk" -j "${BUILD_JOBS:-1}" "${makeflags[@]}" || return 1
      if [ ! -d "$runtime" ]; then
        mkdir -p "$runtime.$$"
        cp "$image"/verilated*.o "$image"/verilated*.d "$runtime.$$"/ && mv -T "$runtime.$$" "$runtime" 2> /dev/null
        rm -rf "$runtime.$$"
      fi
      ;;
    icarus)
      iverilog -g2012 -o "$image/sim.vvp" -s $top "${params[@]/#/-P$top.}" "${defines[@]}" "${files[@]}"
      ;;
  esac
}

# A shared build is made once per run of the suite, by the first test that needs it, while the
# others wait on its lock. A standalone run always builds afresh.
stamp=${SUITE_RUN:-$$}
mkdir -p "$image"
start=$SECONDS
(
  flock 9
  if [ "$(cat "$image/stamp" 2> /dev/null)" != "$stamp" ]; then
    rm -f "$image/built"
    build > "$image/build.log" 2>&1 && touch "$image/built"
    echo "$stamp" > "$image/stamp"
    echo "build $image in $((SECONDS - start)) s" >> "$log"
  fi
) 9> "$image.lock"
if [ ! -f "$image/built" ]; then
  cat "$image/build.log" >> "$log"
  fail build
fi
echo "build $image ready after $((SECONDS - start)) s" >> "$log"

case $sim in
  verilator) run=("$image/V$top") ;;
  icarus) run=(vvp -n "$image/sim.vvp") ;;
esac

# RUN
# A hung simulation is killed so that the suite always ends. Icarus runs the whole block at tens
# of cycles a second, and the longest Verilator runs of the block take about 20 minutes on a loaded
# host, so every top-level run gets an hour. The cycle watchdog of the harness still bounds it.
limit=1200
[ ! -f "$testdir/test.f" ] && limit=3600
start=$SECONDS
timeout "${TEST_TIMEOUT:-$limit}" "${run[@]}" +casedir="$out/cases" "${args[@]}" "${coverage_file[@]}" >> "$log" 2>&1
rc=$?
echo "run in $((SECONDS - start)) s" >> "$log"
if [ $rc -eq 0 ] && grep -q "^PASS" "$log" && ! grep -q "^FAIL\|%Error\|Assertion failed\|%Fatal" "$log"; then
  exit 0
fi
fail "exit=$rc"
