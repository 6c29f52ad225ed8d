#!/bin/bash
# Builds the control register testbench for one build and runs every case
set -u

if [ $# -ne 2 ]; then
  echo "usage: $0 BUILD OUTDIR" >&2
  exit 2
fi
BUILD=$1
OUT=$2
ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
CFG=$ROOT/rtl/$BUILD/alp_cfg.vh
CASES="reset_values read_write strobes read_only unmapped status errors fill_slot floors floor_strobes
       counters freeze clear reset_traffic back_to_back random wrap"
SEEDS=${CSR_SEEDS:-"1 2 3"}

if [ ! -f "$CFG" ]; then
  echo "FAIL csr_${BUILD}_build (no $CFG)"
  exit 1
fi
mkdir -p "$OUT"
OUT=$(cd "$OUT" && pwd)

# Plain numeric constants of the build, for the C++ model
awk '/^localparam [A-Z_0-9]+ *= *[0-9]+;/ { gsub(";", ""); print "#define CFG_" $2 " " $4 }' \
  "$CFG" > "$OUT/csr_cfg.h"
echo "#define CSR_BUILD_$(echo "$BUILD" | tr a-z A-Z) 1" >> "$OUT/csr_cfg.h"

RTL="$ROOT/rtl/core/alp_csr.v $ROOT/rtl/sva/alp_csr_sva.sv $ROOT/rtl/sva/alp_csr_bind.sv"
MDIR=$OUT/obj
if ! verilator --cc --exe --build --assert ${UNIT_VFLAGS:-} --timing -Wno-fatal --x-assign unique --x-initial unique \
    --public-flat-rw \
    --top-module alp_csr "+incdir+$ROOT/rtl/$BUILD" \
    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
    -CFLAGS "-I$OUT -I$ROOT/dv/unit/csr -I$ROOT/include -I$ROOT/dv/unit/common" --Mdir "$MDIR" -o tb_csr \
    $RTL "$ROOT/dv/unit/csr/tb_csr.cpp" > "$OUT/build.log" 2>&1; then
  echo "FAIL csr_${BUILD}_build (see $OUT/build.log)"
  exit 1
fi

status=0
for CASE in $CASES; do
  for SEED in $SEEDS; do
    NAME=csr_${BUILD}_${CASE}_s$SEED
    if timeout 900 "$MDIR/tb_csr" --case "$CASE" --seed "$SEED" > "$OUT/$NAME.log" 2>&1 &&
        grep -q "^case $CASE seed $SEED: [1-9][0-9]* checks" "$OUT/$NAME.log"; then
      echo "PASS $NAME"
    else
      echo "FAIL $NAME"
      tail -n 15 "$OUT/$NAME.log" | sed 's/^/    /'
      status=1
    fi
  done
done
exit $status
