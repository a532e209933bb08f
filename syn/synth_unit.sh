#!/usr/bin/env bash
set -u
IFS=: read -r top sources params <<< "$2"
OUT=$1/$top
mkdir -p "$OUT"
start=$SECONDS

fail() {
  printf 'FAIL  %-18s %s\n' "$top" "$1"
  exit 1
}

[ -f "$sources" ] || fail "$sources not found"
for tool in yosys sta; do
  command -v $tool > /dev/null || fail "$tool not found"
done
libs=${FLOW_HOME:-}/platforms/asap7/lib/NLDM
[ -d "$libs" ] || fail "ASAP7 platform not found under FLOW_HOME"

# SLOW CORNER LIBRARIES
CELL_LIBS=""
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
    OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib; do
  CELL_LIBS+="$libs/asap7sc7p5t_$group "
done
MACRO_LIBS=$(echo "$libs"/fakeram*.lib "$libs"/fakeregfile*.lib)

# A unit list keeps the hierarchy, and every unit and the top glue are timed on their own.
case $sources in
  *.f) SOURCES="-f $sources" ;;
  *) SOURCES="-y $(dirname "$sources") -y rtl/common $sources" ;;
esac
for param in ${params//,/ }; do
  SOURCES="-G$param $SOURCES"
done
TOPS=$top
if [ -n "${UNITS:-}" ]; then
  SOURCES="--keep-hierarchy --disable-instance-caching=false $SOURCES"
  TOPS="$(printf 'lmf_%s_top ' $UNITS)${top}_glue"
  export UNITS
fi
SDC=syn/unit.sdc
rm -f "$OUT"/*.v
export TOP=$top TOPS SOURCES OUT SDC CELL_LIBS MACRO_LIBS

yosys -q -l "$OUT/yosys.log" -c syn/synth_unit.tcl > /dev/null 2>&1 || fail "synthesis, $OUT/yosys.log"
sta -no_init -no_splash -exit syn/sta_unit.tcl > "$OUT/sta.log" 2>&1 || fail "timing, $OUT/sta.log"
summary=$(grep ' slack ' "$OUT/sta.log") || fail "timing, $OUT/sta.log"
[ $(wc -l <<< "$summary") -eq $(wc -w <<< "$TOPS") ] || fail "timing, $OUT/sta.log"

failed=0
while read -r name summary; do
  status=pass
  case $summary in
    "slack -"*) status=FAIL failed=1 ;;
  esac
  printf '%-5s %-18s %s  %d s\n' $status "$name" "$summary" $((SECONDS - start))
done <<< "$summary"
[ $failed = 0 ]
