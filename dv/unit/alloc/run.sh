#!/bin/bash
# Builds the allocator unit testbench for one build and runs every case
set -u

if [ $# -ne 2 ]; then
  echo "usage: $0 BUILD OUTDIR" >&2
  exit 2
fi
BUILD=$1
OUT=$2
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
CFG=$ROOT/rtl/$BUILD/alp_cfg.vh
CASES="random fullrate collide saturate underflow wfree held banks reset fill reserve capacity kill short spare written"
SEEDS=${ALLOC_SEEDS:-"1 2 3"}

if [ ! -f "$CFG" ]; then
  echo "FAIL build-$BUILD (no $CFG)"
  exit 1
fi
mkdir -p "$OUT"
OUT=$(cd "$OUT" && pwd)

# Plain numeric constants of the build, for the C++ model
awk '/^localparam [A-Z_0-9]+ *= *[0-9]+;/ { gsub(";", ""); print "#define CFG_" $2 " " $4 }' \
  "$CFG" > "$OUT/alloc_cfg.h"

RTL="$ROOT/rtl/core/alp_alloc.v $ROOT/rtl/core/alp_redir_act.v $ROOT/rtl/core/alp_alloc_therm.v $ROOT/rtl/core/alp_alloc_count.v $ROOT/rtl/core/alp_alloc_pick.v
     $ROOT/rtl/core/alp_alloc_occ.v $ROOT/rtl/sva/alp_alloc_sva.sv $ROOT/rtl/sva/alp_alloc_bind.sv"

# Both classes build side by side, and the cases of a class run in parallel;
# results are printed in order.
run_case() {
  local mdir=$1 name=$2 case_name=$3 seed=$4
  if timeout 600 "$mdir/tb_alloc" --case "$case_name" --seed "$seed" > "$OUT/$name.log" 2>&1; then
    echo "PASS $name" > "$OUT/$name.verdict"
  else
    { echo "FAIL $name"; tail -n 15 "$OUT/$name.log" | sed 's/^/    /'; } > "$OUT/$name.verdict"
  fi
}
export -f run_case
export OUT

run_class() {
  local CLASS=$1 FP=0 MDIR
  [ "$CLASS" = fp ] && FP=1
  MDIR=$OUT/obj_$CLASS
  if ! verilator --cc --exe --build --assert ${UNIT_VFLAGS:-} -Wno-fatal --x-assign unique --x-initial unique \
      --top-module alp_alloc -GIS_FP=$FP "+incdir+$ROOT/rtl/$BUILD" "+incdir+$ROOT/rtl/include" \
      -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
      -CFLAGS "-I$OUT -I$ROOT/dv/unit/common -DIS_FP=$FP" --Mdir "$MDIR" -o tb_alloc \
      $RTL "$ROOT/dv/unit/alloc/tb_alloc.cpp" > "$OUT/build_$CLASS.log" 2>&1; then
    echo "FAIL alloc_${BUILD}_${CLASS}_build (see $OUT/build_$CLASS.log)" > "$OUT/$CLASS.build_failed"
    return
  fi
  for CASE in $CASES; do
    for SEED in $SEEDS; do
      echo "$MDIR alloc_${BUILD}_${CLASS}_${CASE}_s$SEED $CASE $SEED"
    done
  done | xargs -P "${UNIT_JOBS:-4}" -L 1 bash -c 'run_case "$@"' _
}

rm -f "$OUT"/*.verdict "$OUT"/*.build_failed
run_class int &
run_class fp &
wait

status=0
for CLASS in int fp; do
  if [ -f "$OUT/$CLASS.build_failed" ]; then
    cat "$OUT/$CLASS.build_failed"
    status=1
    continue
  fi
  for CASE in $CASES; do
    for SEED in $SEEDS; do
      NAME=alloc_${BUILD}_${CLASS}_${CASE}_s$SEED
      if [ -f "$OUT/$NAME.verdict" ]; then
        cat "$OUT/$NAME.verdict"
        grep -q '^PASS ' "$OUT/$NAME.verdict" || status=1
      else
        echo "FAIL $NAME (no result)"
        status=1
      fi
    done
  done
done
exit $status
