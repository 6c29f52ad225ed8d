#!/usr/bin/env bash
# Usage: dv/run_top.sh BUILD SIM OUTDIR [TESTLIST]
#        dv/run_top.sh --stamp BUILD SIM [TESTLIST]
#   BUILD    large or small
#   SIM      verilator, or the team simulator through its make include in tools/
#   OUTDIR   build and log folder
#   TESTLIST defaults to dv/tests/top/tests.list
# BUILD_JOBS sets the build threads and TOP_JOBS the tests run at once (both 2
# by default). COVERAGE=1 builds the Verilator model with line and branch
# coverage and writes the counts of each test. REUSE=1 runs the tests on the
# binary already in OUTDIR. STREAMS_DIR names a folder of instruction-set
# simulator streams shared with other runs; it is filled once, by the first
# run that needs it. --stamp prints the digest of the sources and options,
# which a finished run leaves in OUTDIR/stamp.
set -u

stamp_only=0
if [ "${1:-}" = --stamp ]; then
  stamp_only=1
  shift
  set -- "${1:-}" "${2:-}" /nonexistent "${3:-}"
fi
if [ $# -lt 3 ]; then
  echo "usage: $0 BUILD SIM OUTDIR [TESTLIST]" >&2
  exit 2
fi
BUILD=$1
SIM=$2
OUT=$3
ROOT=$(cd "$(dirname "$0")/.." && pwd)
LIST=${4:-$ROOT/dv/tests/top/tests.list}
LIST=$(cd "$(dirname "$LIST")" && pwd)/$(basename "$LIST")
TEST_TIMEOUT=${TEST_TIMEOUT:-900}
BUILD_JOBS=${BUILD_JOBS:-2}
TOP_JOBS=${TOP_JOBS:-$BUILD_JOBS}
COVERAGE=${COVERAGE:-0}
[ "$SIM" = verilator ] || COVERAGE=0
# file lists name paths from the repository root
cd "$ROOT" || exit 1

# SOURCES
RTL=(-f "rtl/alp_$BUILD.f")
SVA=(-f rtl/alp_sva.f)
HARNESS=("$ROOT"/dv/tb/*.cpp)

ARGS=(--cc --exe --build --assert --top-module alp_top
  -Wno-fatal -Wno-lint -Wno-style
  --x-assign unique --x-initial unique)
# The coverage model is split into many small C++ groups so that the build
# jobs share the work evenly. Code that runs once (initial and settle) is
# compiled without optimization to save build time. Line coverage also
# records both arms of every branch.
if [ "$COVERAGE" = 1 ]; then
  ARGS+=(--coverage-line --output-groups "${COVERAGE_GROUPS:-64}"
    -CFLAGS "-std=c++17 -I$ROOT/dv/tb"
    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
    "$ROOT/dv/coverage/alp_cov.vlt")
else
  ARGS+=(-CFLAGS "-O1 -std=c++17 -I$ROOT/dv/tb")
fi
ARGS+=("${RTL[@]}" "${SVA[@]}" "${HARNESS[@]}")

# STAMP
# Digest of every source the run reads and of its options, so that a later
# run can tell whether these counts and results still hold.
stamp() {
  {
    echo "$BUILD $SIM $COVERAGE ${ARGS[*]}"
    for list in "rtl/alp_$BUILD.f" rtl/alp_sva.f; do
      sed -n 's/^+incdir+//p' "$list" | while read -r dir; do cat "$dir"/*; done
      grep -v '^+' "$list" | xargs cat
      cat "$list"
    done
    cat "${HARNESS[@]}" dv/tb/*.h dv/coverage/alp_cov.vlt "$LIST" dv/scripts/* dv/tests/cases/programs/* 2> /dev/null
  } | sha1sum | awk '{print $1}'
}
if [ $stamp_only = 1 ]; then
  stamp
  exit 0
fi
mkdir -p "$OUT"
OUT=$(cd "$OUT" && pwd)
rm -f "$OUT/stamp"

# BUILD
echo "building $BUILD with $SIM"
start=$(date +%s)
if [ "${REUSE:-0}" = 1 ] && [ -x "$OUT/obj/alp_tb" ]; then
  status=0
elif [ "$SIM" = verilator ]; then
  verilator "${ARGS[@]}" -j "$BUILD_JOBS" --Mdir "$OUT/obj" -o alp_tb > "$OUT/build.log" 2>&1
  status=$?
elif [ -f "$ROOT/tools/$SIM.mk" ]; then
  make --no-print-directory -s -f "$ROOT/tools/$SIM.mk" harness \
    HARNESS_DIR="$OUT/obj" HARNESS_ARGS="$(printf '%q ' "${ARGS[@]}" -j "$BUILD_JOBS" --Mdir "$OUT/obj" -o alp_tb)" \
    > "$OUT/build.log" 2>&1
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
echo "build time $(($(date +%s) - start)) s"

# TESTS
if [ ! -f "$LIST" ]; then
  echo "FAIL test list $LIST missing"
  exit 1
fi
# Streams from the instruction-set simulator, for tests that name @STREAMS.
# The lock lets one run make them while the others wait.
STREAMS=${STREAMS_DIR:-$OUT/streams}
if grep -v '^#' "$LIST" | grep -q "@STREAMS"; then
  mkdir -p "$(dirname "$STREAMS")"
  flock "$STREAMS.lock" bash -c '
    [ -f "$1/complete" ] && exit 0
    rm -rf "$1"
    dv/scripts/gen_streams.sh "$1" > "$1.log" 2>&1 && touch "$1/complete"' _ "$STREAMS"
  if [ ! -f "$STREAMS/complete" ]; then
    tail -5 "$STREAMS.log"
    echo "stream generation failed, the tests that use streams will fail"
  fi
fi

# Tests run TOP_JOBS at a time on the one binary, and their results are
# printed in list order.
run_one() {
  local name=$1 seed=$2 options=$3 extra=() status
  if [ "$COVERAGE" = 1 ]; then
    extra=(--coverage "$OUT/$name.cov.dat")
  fi
  rm -f "$OUT/$name.cov.dat"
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
export OUT BIN BUILD ROOT TEST_TIMEOUT COVERAGE

: > "$OUT/selected.txt"
while read -r name build seed options; do
  case "$name" in '' | '#'*) continue ;; esac
  [ "$build" = "$BUILD" ] || continue
  rm -f "$OUT/$name.verdict"
  options=${options//@STREAMS/$STREAMS}
  printf '%s\t%s\t%s\n' "$name" "$seed" "$options" >> "$OUT/selected.txt"
done < "$LIST"
runs=$(wc -l < "$OUT/selected.txt")
# The longest tests start first
awk -F'\t' '{ c = 0; n = split($3, o, " "); for (i = 1; i < n; i++) if (o[i] == "--cycles") c = o[i + 1]; print c "\t" $0 }' \
  "$OUT/selected.txt" | sort -s -t "$(printf '\t')" -k1,1nr | cut -f2- |
  tr '\t\n' '\0\0' | xargs -0 -n 3 -P "$TOP_JOBS" bash -c 'run_one "$1" "$2" "$3"' _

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
echo "run time $(($(date +%s) - start)) s"

if [ "$runs" -eq 0 ]; then
  echo "FAIL no test of build $BUILD in $LIST"
  exit 1
fi
stamp > "$OUT/stamp"
[ $fails -eq 0 ]
