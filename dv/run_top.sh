#!/usr/bin/env bash
# Usage: dv/run_top.sh BUILD SIM OUTDIR [TESTLIST]
#   BUILD    large or small
#   SIM      verilator, or the team simulator through its make include in tools/
#   OUTDIR   build and log folder
#   TESTLIST defaults to dv/tests/top/tests.list
# Set COVERAGE=1 for a Verilator build with line and branch coverage, and
# REUSE=1 to run the tests on the binary already in OUTDIR.
set -u

if [ $# -lt 3 ]; then
  echo "usage: $0 BUILD SIM OUTDIR [TESTLIST]" >&2
  exit 2
fi
BUILD=$1
SIM=$2
OUT=$3
ROOT=$(cd "$(dirname "$0")/.." && pwd)
LIST=${4:-$ROOT/dv/tests/top/tests.list}
TEST_TIMEOUT=${TEST_TIMEOUT:-900}
mkdir -p "$OUT"
OUT=$(cd "$OUT" && pwd)
# file lists name paths from the repository root
cd "$ROOT" || exit 1

# SOURCES
if [ -f "$ROOT/rtl/alp_$BUILD.f" ]; then
  RTL=(-f "rtl/alp_$BUILD.f")
else
  RTL=(+incdir+"$ROOT/rtl/$BUILD" "$ROOT"/rtl/core/*.v)
fi
if [ -f "$ROOT/rtl/alp_sva.f" ]; then
  SVA=(-f rtl/alp_sva.f)
else
  SVA=("$ROOT"/rtl/sva/*.sv)
fi
HARNESS=("$ROOT"/dv/tb/*.cpp)

ARGS=(--cc --exe --build -j 2 --assert --top-module alp_top
  -Wno-fatal -Wno-lint -Wno-style
  --x-assign unique --x-initial unique
  -CFLAGS "-O1 -std=c++17 -I$ROOT/dv/tb"
  --Mdir "$OUT/obj" -o alp_tb
  "${RTL[@]}" "${SVA[@]}" "${HARNESS[@]}")
# Line coverage also records both arms of every branch point. The checkers
# are left out of it, and the coverage build is split into many smaller C++
# groups, because two groups of that size take the compiler most of an hour.
if [ "${COVERAGE:-0}" = 1 ]; then
  ARGS+=(--coverage-line --coverage-user "$ROOT/dv/coverage/alp_cov.vlt"
    --build-jobs "${COVERAGE_JOBS:-4}" --output-groups "${COVERAGE_GROUPS:-32}")
fi

# BUILD
echo "building $BUILD with $SIM"
if [ "${REUSE:-0}" = 1 ] && [ -x "$OUT/obj/alp_tb" ]; then
  status=0
elif [ "$SIM" = verilator ]; then
  verilator "${ARGS[@]}" > "$OUT/build.log" 2>&1
  status=$?
elif [ -f "$ROOT/tools/$SIM.mk" ]; then
  make --no-print-directory -s -f "$ROOT/tools/$SIM.mk" harness \
    HARNESS_DIR="$OUT/obj" HARNESS_ARGS="$(printf '%q ' "${ARGS[@]}")" > "$OUT/build.log" 2>&1
  status=$?
else
  echo "FAIL build: no simulator named $SIM"
  exit 1
fi
BIN=$OUT/obj/alp_tb
if [ $status -ne 0 ] || [ ! -x "$BIN" ]; then
  tail -30 "$OUT/build.log"
  echo "FAIL build-$BUILD-$SIM"
  exit 1
fi

# TESTS
if [ ! -f "$LIST" ]; then
  echo "FAIL test list $LIST missing"
  exit 1
fi
# Streams from the instruction-set simulator, for tests that name @STREAMS
STREAMS=$OUT/streams
if grep -v '^#' "$LIST" | grep -q "@STREAMS"; then
  if ! dv/scripts/gen_streams.sh "$STREAMS" > "$OUT/streams.log" 2>&1; then
    tail -5 "$OUT/streams.log"
    echo "stream generation failed, the tests that use streams will fail"
  fi
fi

# Tests run TOP_JOBS at a time on the one binary, and their results are
# printed in list order.
run_one() {
  local name=$1 seed=$2 options=$3 extra=() status
  if [ "${COVERAGE:-0}" = 1 ]; then
    extra=(--coverage "$OUT/$name.cov.dat")
  fi
  # shellcheck disable=SC2086
  timeout "$TEST_TIMEOUT" "$BIN" --name "$name" --cfg "$ROOT/rtl/$BUILD/alp_cfg.vh" --seed "$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 $options "${extra[@]}" \
    > "$OUT/$name.log" 2>&1
  status=$?
  if [ $status -eq 0 ] && grep -q "^PASS $name" "$OUT/$name.log"; then
    echo "PASS $name" > "$OUT/$name.verdict"
  else
    [ $status -eq 124 ] && echo "time-out after $TEST_TIMEOUT s" >> "$OUT/$name.log"
    echo "FAIL $name" > "$OUT/$name.verdict"
  fi
  grep -h '^MEASURE\|^TARGET' "$OUT/$name.log" >> "$OUT/$name.verdict" || true
}
export -f run_one
export OUT BIN BUILD ROOT TEST_TIMEOUT

: > "$OUT/selected.txt"
while read -r name build seed options; do
  case "$name" in ''|'#'*) continue ;; esac
  [ "$build" = "$BUILD" ] || continue
  rm -f "$OUT/$name.verdict"
  options=${options//@STREAMS/$STREAMS}
  printf '%s\t%s\t%s\n' "$name" "$seed" "$options" >> "$OUT/selected.txt"
done < "$LIST"
runs=$(wc -l < "$OUT/selected.txt")
tr '\t\n' '\0\0' < "$OUT/selected.txt" | xargs -0 -n 3 -P "${TOP_JOBS:-4}" bash -c 'run_one "$1" "$2" "$3"' _

fails=0
while IFS=$'\t' read -r name _; do
  if [ -f "$OUT/$name.verdict" ]; then
    cat "$OUT/$name.verdict"
    grep -q "^PASS $name" "$OUT/$name.verdict" || fails=$((fails + 1))
  else
    echo "FAIL $name"
    fails=$((fails + 1))
  fi
done < "$OUT/selected.txt"

if [ $runs -eq 0 ]; then
  echo "FAIL no test of build $BUILD in $LIST"
  exit 1
fi
[ $fails -eq 0 ]
