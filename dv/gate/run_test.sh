#!/usr/bin/env bash
# Usage: dv/gate/run_test.sh NETLIST SIM OUTDIR TEST
#   NETLIST  synthesized or routed netlist of the small build's top level
#   SIM      verilator, or the team simulator through its make include in tools/
#   OUTDIR   build and log folder
#   TEST     a small-build test of dv/tests/top/tests.list
# The C++ testbench is built against the netlist and the platform's cell
# models, without the bound checkers, which name RTL signals.
set -u

if [ $# -ne 4 ]; then
  echo "usage: $0 NETLIST SIM OUTDIR TEST" >&2
  exit 2
fi
NETLIST=$(realpath "$1")
SIM=$2
mkdir -p "$3"
OUT=$(cd "$3" && pwd)
TEST=$4
ROOT=$(cd "$(dirname "$0")/../.." && pwd)
CELLS=${CELL_MODELS:?set CELL_MODELS to the folder of the platform cell models}
cd "$ROOT" || exit 1

# TEST LINE
read -r name build seed options < <(awk -v test="$TEST" '$1 == test' dv/tests/top/tests.list)
if [ "${name:-}" != "$TEST" ] || [ "$build" != small ]; then
  echo "FAIL gate-$TEST: no small-build test of that name"
  exit 1
fi

# BUILD
ARGS=(--cc --exe --build -j 2 --top-module alp_top
  -Wno-fatal -Wno-lint -Wno-style
  --x-assign unique --x-initial unique
  -CFLAGS "-O1 -std=c++17 -I$ROOT/dv/tb"
  --Mdir "$OUT/obj" -o alp_tb
  "$CELLS"/asap7sc7p5t_*_RVT_TT_*.v "$CELLS"/empty.v "$NETLIST"
  "$ROOT"/dv/tb/*.cpp)
if [ "$SIM" = verilator ]; then
  verilator "${ARGS[@]}" > "$OUT/build.log" 2>&1
else
  make --no-print-directory -s -f "$ROOT/tools/$SIM.mk" harness \
    HARNESS_DIR="$OUT/obj" HARNESS_ARGS="$(printf '%q ' "${ARGS[@]}")" > "$OUT/build.log" 2>&1
fi
if [ $? -ne 0 ] || [ ! -x "$OUT/obj/alp_tb" ]; then
  tail -30 "$OUT/build.log"
  echo "FAIL gate-$TEST: build"
  exit 1
fi

# RUN
# shellcheck disable=SC2086
timeout "${TEST_TIMEOUT:-3600}" "$OUT/obj/alp_tb" --name "$name" --cfg "$ROOT/rtl/small/alp_cfg.vh" \
  --seed "$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 $options > "$OUT/$name.log" 2>&1
status=$?
tail -5 "$OUT/$name.log"
if [ $status -eq 0 ] && grep -q "^PASS $name" "$OUT/$name.log"; then
  echo "PASS gate-$name"
else
  echo "FAIL gate-$name (exit $status)"
  exit 1
fi
