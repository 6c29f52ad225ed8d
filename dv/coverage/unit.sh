#!/usr/bin/env bash
# Usage: dv/coverage/unit.sh UNIT BUILD OUTDIR
#        dv/coverage/unit.sh --stamp UNIT BUILD
#   Runs the unit script dv/unit/UNIT/run.sh for BUILD with line and branch
#   coverage. Its output is passed on unchanged, the counts are written to
#   OUTDIR/dat, and the exit status and the digest of the sources and options
#   are left in OUTDIR/exit and OUTDIR/stamp. --stamp prints that digest.
#   UNIT_VFLAGS carries the plain build options of the unit script.
set -u

stamp_only=0
if [ "${1:-}" = --stamp ]; then
  stamp_only=1
  shift
  set -- "${1:-}" "${2:-}" /nonexistent
fi
if [ $# -ne 3 ]; then
  echo "usage: $0 UNIT BUILD OUTDIR" >&2
  exit 2
fi
unit=$1
build=$2
out=$3
root=$(cd "$(dirname "$0")/../.." && pwd)
here=$root/dv/coverage
run=dv/unit/$unit/run.sh
cd "$root" || exit 1
if [ ! -f "$run" ]; then
  echo "FAIL coverage-unit-$unit-$build (no $run)"
  exit 1
fi

# OPTIONS
# The writer of alp_cov_dump.sv is bound into the unit testbench top, so the
# unit scripts need no change. A harness that never calls final() gets its
# counts written every 50 clocks instead of every 1000.
top=$(grep -o -- '--top-module [A-Za-z_0-9]*' "$run" | head -n 1 | awk '{print $2}')
if [ -z "$top" ]; then
  echo "FAIL coverage-unit-$unit-$build (no --top-module in $run)"
  exit 1
fi
period=1000
grep -q 'final()' "dv/unit/$unit"/*.cpp || period=50
flags="${UNIT_VFLAGS:-} --coverage-line +define+ALP_COV_TOP=$top $here/alp_cov.vlt $here/alp_cov_dump.sv $here/alp_cov_dump.cpp"

# STAMP
# Digest of the unit's own files, of the whole RTL and build tables, of the
# coverage writer and of the options and seed settings, so that a later run
# can tell whether these counts still hold.
stamp() {
  {
    echo "$unit $build $period ${UNIT_JOBS:-} ${flags//$root/.}"
    env | grep -E '^[A-Z]+_(SEEDS|CASES)=' | sort
    verilator --version
    find "dv/unit/$unit" dv/unit/common rtl dv/coverage/alp_cov* -type f | LC_ALL=C sort | xargs sha1sum
  } | sha1sum | awk '{print $1}'
}
if [ $stamp_only = 1 ]; then
  stamp
  exit 0
fi

# RUN
mkdir -p "$out"
out=$(cd "$out" && pwd)
rm -rf "$out/dat" "$out/stamp" "$out/exit"
mkdir -p "$out/dat"
digest=$(stamp)
ALP_COV_DIR=$out/dat ALP_COV_PREFIX=$unit-$build ALP_COV_PERIOD=$period UNIT_VFLAGS=$flags \
  "$run" "$build" "$out"
status=$?
echo "$status" > "$out/exit"
echo "$digest" > "$out/stamp"
echo "coverage count files: $(find "$out/dat" -name '*.dat' | wc -l) in $out/dat"
exit $status
