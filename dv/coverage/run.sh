#!/usr/bin/env bash
# Usage: dv/coverage/run.sh OUTDIR
#   Builds the unit and top-level tests of both builds with line and branch
#   coverage, runs them, merges the counts and checks rtl/core against the
#   coverage target. COVERAGE_LIST names another top-level list, JOBS the
#   number of parallel jobs, COVERAGE_SHARDS the runners per top-level build.
set -u

if [ $# -ne 1 ]; then
  echo "usage: $0 OUTDIR" >&2
  exit 2
fi
ROOT=$(cd "$(dirname "$0")/../.." && pwd)
HERE=$ROOT/dv/coverage
mkdir -p "$1"
OUT=$(cd "$1" && pwd)
LIST=${COVERAGE_LIST:-$ROOT/dv/tests/top/tests.list}
JOBS=${JOBS:-$(nproc)}
SHARDS=${COVERAGE_SHARDS:-4}
TARGET=90
BUILDS="large small"
start=$(date +%s)
cd "$ROOT" || exit 1

for tool in verilator verilator_coverage python3; do
  if ! command -v "$tool" > /dev/null 2>&1; then
    echo "FAIL coverage ($tool not found)"
    exit 1
  fi
done
rm -rf "$OUT/merge"
mkdir -p "$OUT/merge"

# COVERAGE_MERGE_ONLY=1 takes the counts of an earlier run in OUTDIR again,
# for example after a change of the exclusions.
if [ "${COVERAGE_MERGE_ONLY:-0}" != 1 ]; then
  rm -rf "$OUT/unit" "$OUT/top"
  mkdir -p "$OUT/unit" "$OUT/top"

  # TOP-LEVEL TESTS
  # One runner builds the model and runs the first test of its build, then the
  # other tests are dealt out longest first to runners that share the model.
  # Streams are made once and named by path, so no runner makes them again.
  STREAMS=$OUT/top/streams
  if grep -v '^#' "$LIST" | grep -q "@STREAMS"; then
    dv/scripts/gen_streams.sh "$STREAMS" > "$OUT/top/streams.log" 2>&1 ||
      echo "stream generation failed (see $OUT/top/streams.log), the tests that use streams will fail"
  fi

  top_build() {
    build=$1
    dir=$OUT/top/$build
    mkdir -p "$dir"
    grep -v '^ *#' "$LIST" | awk -v b="$build" 'NF >= 3 && $2 == b' |
      sed "s|@STREAMS|$STREAMS|g" > "$dir/all.list"
    head -n 1 "$dir/all.list" > "$dir/shard0.list"
    tail -n +2 "$dir/all.list" |
      awk '{ c = 0; for (i = 4; i < NF; i++) if ($i == "--cycles") c = $(i + 1); print c "\t" $0 }' |
      sort -t "$(printf '\t')" -k1,1nr | cut -f2- |
      awk -v n="$SHARDS" -v d="$dir" '{ print > (d "/shard" (NR - 1) % n + 1 ".list") }'
    COVERAGE=1 COVERAGE_JOBS=$((JOBS / 2 > 0 ? JOBS / 2 : 1)) \
      dv/run_top.sh "$build" verilator "$dir/shard0" "$dir/shard0.list" > "$dir/shard0.log" 2>&1
    if [ ! -x "$dir/shard0/obj/alp_tb" ]; then
      return
    fi
    for list in "$dir"/shard[1-9]*.list; do
      [ -f "$list" ] || continue
      shard=$dir/$(basename "$list" .list)
      mkdir -p "$shard"
      ln -sfn "$dir/shard0/obj" "$shard/obj"
      COVERAGE=1 REUSE=1 dv/run_top.sh "$build" verilator "$shard" "$list" > "$shard.log" 2>&1 &
    done
    wait
  }

  for build in $BUILDS; do
    top_build "$build" &
  done

  # UNIT TESTS
  # The writer of alp_cov_dump.sv is bound into each unit testbench top, so
  # the unit scripts need no change. A harness that never calls final() gets
  # its counts written every 50 clocks instead of every 1000.
  : > "$OUT/unit/jobs.txt"
  for run in dv/unit/*/run.sh; do
    unit=$(basename "$(dirname "$run")")
    top=$(grep -o -- '--top-module [A-Za-z_0-9]*' "$run" | head -n 1 | awk '{print $2}')
    if [ -z "$top" ]; then
      echo "FAIL coverage/unit-$unit (no --top-module in $run)"
      continue
    fi
    period=1000
    grep -q 'final()' "dv/unit/$unit"/*.cpp || period=50
    for build in $BUILDS; do
      echo "$unit $build $top $period" >> "$OUT/unit/jobs.txt"
    done
  done
  unit_job() {
    unit=$1
    build=$2
    top=$3
    period=$4
    dir=$OUT/unit/$unit-$build
    mkdir -p "$dir/dat"
    ALP_COV_DIR=$dir/dat ALP_COV_PREFIX=$unit-$build ALP_COV_PERIOD=$period \
      UNIT_VFLAGS="--coverage-line --coverage-user +define+ALP_COV_TOP=$top $HERE/alp_cov.vlt \
        $HERE/alp_cov_dump.sv $HERE/alp_cov_dump.cpp" \
      "dv/unit/$unit/run.sh" "$build" "$dir" > "$dir.log" 2>&1
    echo "exit $?" >> "$dir.log"
    rm -rf "$dir"/obj*
  }
  export -f unit_job
  export OUT HERE
  xargs -P "$(((JOBS + 1) / 2))" -L 1 bash -c 'unit_job "$@"' _ < "$OUT/unit/jobs.txt"
  wait
  for build in $BUILDS; do
    rm -rf "$OUT/top/$build/shard0/obj"
  done
fi

# RESULTS OF THE TESTS
# Counts are taken only from passing tests and from unit scripts whose
# every case passed.
failed=0
for build in $BUILDS; do
  : > "$OUT/merge/dat-$build.txt"
done
while read -r unit build _; do
  log=$OUT/unit/$unit-$build.log
  dats=$(find "$OUT/unit/$unit-$build/dat" -name '*.dat' 2> /dev/null | wc -l)
  if grep -qs '^exit 0$' "$log" && [ "$dats" -gt 0 ]; then
    echo "PASS coverage/unit-$unit-$build ($dats count files)"
    find "$OUT/unit/$unit-$build/dat" -name '*.dat' >> "$OUT/merge/dat-$build.txt"
  else
    echo "FAIL coverage/unit-$unit-$build (not counted, $dats count files; see $log)"
    failed=$((failed + 1))
  fi
done < "$OUT/unit/jobs.txt"
for build in $BUILDS; do
  passed=0
  while read -r name _; do
    log=$(find "$OUT/top/$build" -name "$name.log" | head -n 1)
    dat=${log%.log}.cov.dat
    if [ -n "$log" ] && grep -q "^PASS $name" "$log" && [ -f "$dat" ]; then
      passed=$((passed + 1))
      echo "$dat" >> "$OUT/merge/dat-$build.txt"
    else
      echo "FAIL coverage/top-$name (not counted; see ${log:-$OUT/top/$build})"
      failed=$((failed + 1))
    fi
  done < "$OUT/top/$build/all.list"
  echo "top-level tests of $build counted: $passed of $(grep -c . "$OUT/top/$build/all.list")"
done

# MERGE
# Points of rtl/core only, without the checkers and the testbench, and
# without the excluded lines. Every build and instance of a module shares
# one set of points.
figures() {
  verilator_coverage "$1" 2> /dev/null |
    sed -n 's#^ *\(line\|branch\) *: *\([0-9.]*\)% *( *\([0-9]*\)/ *\([0-9]*\)).*#\1 \2 \3 \4#p'
}
merge_set() {
  name=$1
  shift
  list=$OUT/merge/dat-$name.txt
  [ $# -gt 0 ] && cat "$@" > "$list"
  if [ ! -s "$list" ]; then
    echo "FAIL coverage/$name (no count files)"
    return 1
  fi
  xargs verilator_coverage --write "$OUT/merge/raw-$name.dat" < "$list" > /dev/null 2>&1 &&
    python3 "$HERE/select.py" --root "$ROOT" --exclusions "$HERE/exclusions.txt" \
      --excluded "$OUT/merge/excluded-$name.txt" "$OUT/merge/raw-$name.dat" "$OUT/merge/norm-$name.dat" &&
    verilator_coverage --write "$OUT/merge/core-$name.dat" "$OUT/merge/norm-$name.dat" > /dev/null 2>&1
}
for build in $BUILDS; do
  merge_set "$build" || failed=$((failed + 1))
done
merge_set all "$OUT/merge/dat-large.txt" "$OUT/merge/dat-small.txt" || failed=$((failed + 1))

# FIGURES
if [ -f "$OUT/merge/core-all.dat" ]; then
  for name in $BUILDS all; do
    [ -f "$OUT/merge/core-$name.dat" ] || continue
    echo "$name: $(figures "$OUT/merge/core-$name.dat" | awk '{printf "%s %s%% (%s/%s)  ", $1, $2, $3, $4}')"
  done
  read -r _ line_pct line_hit line_all _ branch_pct branch_hit branch_all < <(figures "$OUT/merge/core-all.dat" | tr '\n' ' ')
  echo "per file, all builds:"
  for file in $(grep -o "$(printf '\001')f$(printf '\002')[^$(printf '\001')]*" "$OUT/merge/core-all.dat" |
    cut -c4- | sort -u); do
    grep -F -e "# SystemC" -e "$(printf '\001')f$(printf '\002')$file$(printf '\001')" \
      "$OUT/merge/core-all.dat" > "$OUT/merge/file.dat"
    printf '  %-28s %s\n' "$(basename "$file")" \
      "$(figures "$OUT/merge/file.dat" | awk '{printf "%-7s %6s%% (%s/%s)  ", $1, $2, $3, $4}')"
  done
  rm -f "$OUT/merge/file.dat"
  for file in rtl/core/*.v; do
    grep -q -F "$(printf '\001')f$(printf '\002')$file$(printf '\001')" "$OUT/merge/core-all.dat" ||
      echo "  $(basename "$file") has no counted point"
  done
  echo "excluded points: $(grep -c . "$OUT/merge/excluded-all.txt") (listed in $OUT/merge/excluded-all.txt)"
  rm -rf "$OUT/annotate"
  verilator_coverage --annotate "$OUT/annotate" --annotate-min 1 "$OUT/merge/core-all.dat" > /dev/null 2>&1
  echo "annotated sources: $OUT/annotate"
  for kind in line branch; do
    if [ "$kind" = line ]; then
      pct=$line_pct hit=$line_hit all=$line_all
    else
      pct=$branch_pct hit=$branch_hit all=$branch_all
    fi
    if [ -z "${pct:-}" ] || [ "${all:-0}" -eq 0 ]; then
      echo "FAIL coverage/$kind (no figure)"
      failed=$((failed + 1))
    elif awk -v p="$pct" -v t="$TARGET" 'BEGIN { exit !(p >= t) }'; then
      echo "PASS coverage/$kind ($pct% >= $TARGET%, $hit of $all points)"
    else
      echo "FAIL coverage/$kind ($pct% < $TARGET%, $hit of $all points)"
      failed=$((failed + 1))
    fi
  done
else
  echo "FAIL coverage/line (no merged counts)"
  echo "FAIL coverage/branch (no merged counts)"
  failed=$((failed + 2))
fi

# COVER POINTS OF THE TEST PLAN
# The harness prints its event counts on STATS and COVER lines; they are
# summed over the passing top-level tests of each build.
cover_total() {
  key=$1
  build=$2
  grep -v '^ *$' "$OUT/merge/dat-$build.txt" | grep '/top/' | sed 's/\.cov\.dat$/.log/' |
    xargs -r grep -h -E '^(STATS|COVER) ' 2> /dev/null |
    awk -v k="$key" '{ for (i = 2; i < NF; i++) if ($i == k) s += $(i + 1) } END { print s + 0 }'
}
while read -r key what; do
  large=$(cover_total "$key" large)
  small=$(cover_total "$key" small)
  if [ $((large + small)) -gt 0 ]; then
    echo "PASS cover/$key ($what: large $large, small $small)"
  else
    echo "FAIL cover/$key ($what: not hit)"
    failed=$((failed + 1))
  fi
done << 'EOF'
replays replay
saturated move count saturation
mispredicts mispredict
mispredict_with_saturation mispredict next to a saturated move
stale_tag_reads read of a freed and reallocated tag
walk_other_full_groups full group of one thread during the other's walk
exceptions exception or flush
EOF
# A test that names a cover point with a --need- option fails unless it is
# hit, so a passing test with that option hits it.
for build in $BUILDS; do
  while read -r name _; do
    log=$(find "$OUT/top/$build" -name "$name.log" | head -n 1)
    verdict=FAIL
    [ -n "$log" ] && grep -q "^PASS $name" "$log" && verdict=PASS
    grep "^$name " "$OUT/top/$build/all.list" | grep -o -- '--need-[a-z0-9-]* [1-9]' |
      awk -v v="$verdict" -v t="$name" '{ print substr($1, 8), v, t }'
  done < "$OUT/top/$build/all.list"
done > "$OUT/merge/needs.txt"
for need in $(awk '{print $1}' "$OUT/merge/needs.txt" | sort -u); do
  hits=$(awk -v n="$need" '$1 == n && $2 == "PASS"' "$OUT/merge/needs.txt" | wc -l)
  tests=$(awk -v n="$need" '$1 == n' "$OUT/merge/needs.txt" | wc -l)
  if [ "$hits" -gt 0 ]; then
    echo "PASS cover/need-$need (hit in $hits of the $tests tests that require it)"
  else
    echo "FAIL cover/need-$need (none of the $tests tests that require it passed)"
    failed=$((failed + 1))
  fi
done
echo "run time $(($(date +%s) - start)) s"
[ "$failed" -eq 0 ]
