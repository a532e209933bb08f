#!/usr/bin/env bash
set -u
buildroot=$1
IFS=: read -r top sources params <<< "$2"
overrides=()
for param in ${params//,/ }; do
  overrides+=("-G$param")
done
log=$buildroot/$(basename "${sources%.*}")${params:+_${params//[=,]/_}}.log
mkdir -p "$buildroot"

fail() {
  echo "FAIL  elab $top ($sources${params:+ $params}, $SECONDS s): $1"
  exit 1
}

[ -n "$top" ] || fail "no top line"
[ -f "$sources" ] || fail "file not found"
command -v yosys > /dev/null || fail "yosys not found"
[ -d "${FLOW_HOME:-}/platforms/asap7" ] || fail "ASAP7 platform not found under FLOW_HOME"

case $sources in
  *.f) SOURCES="${overrides[*]} -f $sources" ;;
  *) SOURCES="${overrides[*]} -y $(dirname "$sources") -y rtl/common $sources" ;;
esac
export TOP=$top SOURCES

# Loops are found by check, which follows each bit. A word-level scc would also report vector
# ripple chains, and splitting the cells for it triples the run time.
if ! yosys -q -l "$log" -p "tcl syn/read_design.tcl; proc; flatten; opt_clean;
    check -assert -nolatches -noinit" > /dev/null 2>&1; then
  fail "$(grep -m 1 -E 'ERROR|Warning' "$log" | cut -c 1-120), $log"
fi
echo "pass  elab $top ($sources${params:+ $params}, $SECONDS s)"
