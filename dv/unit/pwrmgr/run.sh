#!/bin/bash
# Builds the bank power manager unit testbench for one build and runs every case
set -u

if [ $# -ne 2 ]; then
  echo "usage: $0 BUILD OUTDIR" >&2
  exit 2
fi
BUILD=$1
OUT=$2
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
CFG=$ROOT/rtl/$BUILD/alp_cfg.vh
CASES=${PWRMGR_CASES:-"random gate wake retain abandon policy errors reset idle floors shortfall takeback retcap retclose retchain"}
SEEDS=${PWRMGR_SEEDS:-"1 2 3"}

if [ ! -f "$CFG" ]; then
  echo "FAIL build-$BUILD (no $CFG)"
  exit 1
fi
mkdir -p "$OUT"
OUT=$(cd "$OUT" && pwd)

# Plain numeric constants of the build, for the C++ model
awk '/^localparam [A-Z_0-9]+ *= *[0-9]+;/ { gsub(";", ""); print "#define CFG_" $2 " " $4 }' \
  "$CFG" > "$OUT/pwrmgr_cfg.h"

RTL="$ROOT/rtl/core/alp_sync.v $ROOT/rtl/core/alp_pwrmgr_bank.v $ROOT/rtl/core/alp_pwrmgr_file.v
     $ROOT/rtl/core/alp_pwrmgr.v $ROOT/rtl/sva/alp_pwrmgr_sva.sv $ROOT/rtl/sva/alp_pwrmgr_bind.sv"

status=0
MDIR=$OUT/obj
if ! verilator --cc --exe --build --assert ${UNIT_VFLAGS:-} -Wno-fatal --x-assign unique --x-initial unique \
    --top-module alp_pwrmgr "+incdir+$ROOT/rtl/$BUILD" "+incdir+$ROOT/rtl/include" \
    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
    -CFLAGS "-I$OUT -I$ROOT/dv/unit/common" --Mdir "$MDIR" -o tb_pwrmgr \
    $RTL "$ROOT/dv/unit/pwrmgr/tb_pwrmgr.cpp" > "$OUT/build.log" 2>&1; then
  echo "FAIL pwrmgr_${BUILD}_build (see $OUT/build.log)"
  exit 1
fi
for CASE in $CASES; do
  for SEED in $SEEDS; do
    NAME=pwrmgr_${BUILD}_${CASE}_s$SEED
    # Counts under the case's own name, so a known failure can be left out of them
    if ALP_COV_PREFIX=${ALP_COV_PREFIX:-unit}.$NAME timeout 600 "$MDIR/tb_pwrmgr" --case "$CASE" --seed "$SEED" \
        > "$OUT/$NAME.log" 2>&1; then
      echo "PASS $NAME"
    else
      echo "FAIL $NAME"
      tail -n 15 "$OUT/$NAME.log" | sed 's/^/    /'
      status=1
    fi
  done
done
exit $status
