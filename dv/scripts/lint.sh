#!/usr/bin/env bash
set -u
buildroot=$1
IFS=: read -r top sources params tool <<< "$2"
overrides=()
for param in ${params//,/ }; do
  overrides+=("-G$param")
done
log=$buildroot/$(basename "${sources%.*}")${params:+_${params//[=,]/_}}${tool:+_$tool}.log
mkdir -p "$buildroot"
: > "$log"
only=${tool:+, $tool only}

fail() {
  echo "FAIL  lint $top ($sources${params:+ $params}$only, $SECONDS s): $1"
  exit 1
}

[ -n "$top" ] || fail "no top line"
[ -f "$sources" ] || fail "file not found"
case ${tool:=both} in
  verilator | slang) tools=$tool ;;
  both) tools="verilator slang" ;;
  *) fail "unknown tool $tool" ;;
esac
for name in $tools; do
  command -v $name > /dev/null || fail "$name not found"
done

# A single module finds the rest in its own directory and rtl/common. Macro models are linted
# here only, since synthesis and elab read the macros as black boxes.
case $sources in
  *.f) files=(-f "$sources") ;;
  *) files=(-y "$(dirname "$sources")" -y rtl/common "$sources") ;;
esac
files+=(-y rtl/common/macros)

if [ $tool != slang ] && ! verilator --lint-only -Wall --default-language 1364-2005 --top-module "$top" \
    "${overrides[@]}" +incdir+rtl/include "${files[@]}" >> "$log" 2>&1; then
  fail "verilator, $log"
fi
if [ $tool != verilator ] && ! slang --quiet --std 1364-2005 -Werror --top "$top" "${overrides[@]}" \
    +incdir+rtl/include "${files[@]}" >> "$log" 2>&1; then
  fail "slang, $log"
fi
echo "pass  lint $top ($sources${params:+ $params}$only, $SECONDS s)"
