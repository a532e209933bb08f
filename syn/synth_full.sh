#!/usr/bin/env bash
set -u
OUT=$1
mkdir -p "$OUT"
start=$SECONDS
results=$OUT/results.txt
: > "$results"
failed=0

# STEP_PREFIX goes in front of each full-size step, for example a flock on a machine shared with
# other large jobs. Leaves are small and run without it.
step() {
  "$@" "$OUT" "$spec" | tee -a "$results"
  [ "${PIPESTATUS[0]}" = 0 ] || failed=1
}

# LEAVES
# Each leaf is synthesized flat once, and every leaf before it in the list is a black box.
built=""
for spec in $LEAVES; do
  LEAF=1 LEAVES="$built" LEAF_DIR=$OUT step syn/synth_unit.sh
  built+=" $spec"
done

# UNITS
export LEAVES LEAF_DIR=$OUT
for unit in $UNITS; do
  spec=lmf_${unit}_top:rtl/$unit/$unit.f
  step ${STEP_PREFIX:-} syn/synth_unit.sh
done

# TOP GLUE
spec=lmf_top:rtl/lmf.f
OPAQUE=$(printf 'lmf_%s_top ' $UNITS) step ${STEP_PREFIX:-} syn/synth_unit.sh

# TOTAL
# Leaves are already counted in the units that contain them.
units=$(printf 'lmf_%s_top|' $UNITS)
awk -v units="^(${units}lmf_top)$" '
  $2 ~ units { cells += $6; area += $8; macros += $10 }
  END { printf "total %d cells  %.1f um2  %d macros\n", cells, area, macros }
' "$results" | tee -a "$results"
echo "wall time $((SECONDS - start)) s" | tee -a "$results"
if [ $(grep -c '^pass ' "$results") -ne $(($(wc -w <<< "$LEAVES $UNITS") + 1)) ]; then
  failed=1
fi
[ $failed = 0 ] || { echo "FAIL  synth, $results"; exit 1; }
