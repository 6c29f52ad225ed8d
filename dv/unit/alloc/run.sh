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
CASES="random fullrate collide saturate underflow wfree held banks reset fill"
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

RTL="$ROOT/rtl/core/alp_alloc.v $ROOT/rtl/core/alp_alloc_count.v $ROOT/rtl/core/alp_alloc_pick.v
     $ROOT/rtl/core/alp_alloc_occ.v $ROOT/rtl/sva/alp_alloc_sva.sv $ROOT/rtl/sva/alp_alloc_bind.sv"

status=0
for CLASS in int fp; do
  FP=0
  [ "$CLASS" = fp ] && FP=1
  MDIR=$OUT/obj_$CLASS
  if ! verilator --cc --exe --build --assert ${UNIT_VFLAGS:-} -Wno-fatal --x-assign unique --x-initial unique \
      --top-module alp_alloc -GIS_FP=$FP "+incdir+$ROOT/rtl/$BUILD" \
      -CFLAGS "-O1 -I$OUT -DIS_FP=$FP" --Mdir "$MDIR" -o tb_alloc \
      $RTL "$ROOT/dv/unit/alloc/tb_alloc.cpp" > "$OUT/build_$CLASS.log" 2>&1; then
    echo "FAIL alloc_${BUILD}_${CLASS}_build (see $OUT/build_$CLASS.log)"
    status=1
    continue
  fi
  for CASE in $CASES; do
    for SEED in $SEEDS; do
      NAME=alloc_${BUILD}_${CLASS}_${CASE}_s$SEED
      if timeout 600 "$MDIR/tb_alloc" --case "$CASE" --seed "$SEED" > "$OUT/$NAME.log" 2>&1; then
        echo "PASS $NAME"
      else
        echo "FAIL $NAME"
        tail -n 15 "$OUT/$NAME.log" | sed 's/^/    /'
        status=1
      fi
    done
  done
done
exit $status
