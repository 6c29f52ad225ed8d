#!/usr/bin/env bash
# Usage: dv/coverage/run.sh OUTDIR [TESTDIR]
#   Runs the unit and top-level tests of both builds with line and branch
#   coverage, merges the counts and checks rtl/core against the coverage
#   target, per build and merged, then counts the cover points of the test
#   plan. TESTDIR is the folder of a make test run: the counts, logs and
#   streams of each of its unit and top-level runs are taken when that run's
#   stamp matches the present sources.
#   JOBS caps the threads in use at once (nproc by default), and
#   COVERAGE_BUILDS names fewer builds for a partial run.
set -u

if [ $# -lt 1 ] || [ $# -gt 2 ]; then
  echo "usage: $0 OUTDIR [TESTDIR]" >&2
  exit 2
fi
ROOT=$(cd "$(dirname "$0")/../.." && pwd)
HERE=$ROOT/dv/coverage
mkdir -p "$1"
OUT=$(cd "$1" && pwd)
TESTDIR=${2:-}
[ -n "$TESTDIR" ] && [ -d "$TESTDIR" ] && TESTDIR=$(cd "$TESTDIR" && pwd)
TARGET=90
BUILDS=${COVERAGE_BUILDS:-large small}
start=$(date +%s)
cd "$ROOT" || exit 1

budget=$(nproc)
if [ -n "${JOBS:-}" ] && [ "$JOBS" -ge 1 ] 2> /dev/null && [ "$JOBS" -lt "$budget" ]; then
  budget=$JOBS
fi

for tool in verilator verilator_coverage python3 flock; do
  if ! command -v "$tool" > /dev/null 2>&1; then
    echo "FAIL coverage ($tool not found)"
    exit 1
  fi
done

# COVERAGE_MERGE_ONLY=1 takes the counts of an earlier run in OUTDIR again,
# for example after a change of the exclusions.
if [ "${COVERAGE_MERGE_ONLY:-0}" != 1 ]; then
  rm -rf "$OUT/unit" "$OUT/top" "$OUT/merge"
  mkdir -p "$OUT/unit" "$OUT/top"

  # UNIT TESTS
  # make test runs every unit script with coverage through unit.sh, so its
  # counts are taken when the digest matches this tree. The others run here,
  # each script building its two classes side by side on two threads.
  : > "$OUT/unit/jobs.txt"
  : > "$OUT/unit/need.txt"
  for run in dv/unit/*/run.sh; do
    unit=$(basename "$(dirname "$run")")
    for build in $BUILDS; do
      echo "$unit $build" >> "$OUT/unit/jobs.txt"
      from=$TESTDIR/unit-$unit-$build
      want=$("$HERE/unit.sh" --stamp "$unit" "$build")
      if [ -n "$TESTDIR" ] && [ -f "$from/stamp" ] && [ "$(cat "$from/stamp")" = "$want" ]; then
        ln -sfn "$from" "$OUT/unit/$unit-$build"
        echo "unit counts of $unit-$build taken from $from"
      else
        [ -n "$TESTDIR" ] && echo "unit counts of $unit-$build not taken from $from (no run of these sources)"
        echo "$unit $build" >> "$OUT/unit/need.txt"
      fi
    done
  done
  unit_job() {
    dir=$OUT/unit/$1-$2
    timeout "${UNIT_TIMEOUT:-3600}" "$HERE/unit.sh" "$1" "$2" "$dir" > "$dir.log" 2>&1
    echo "exit $?" >> "$dir.log"
    rm -rf "$dir"/obj* "$dir"/*_int "$dir"/*_fp
  }
  export -f unit_job
  export OUT HERE
  xargs -r -P "$((budget / 2 > 0 ? budget / 2 : 1))" -L 1 bash -c 'unit_job "$@"' _ < "$OUT/unit/need.txt"

  # TOP-LEVEL TESTS
  # make test runs the top-level tests on the coverage model, so its counts
  # are taken when the sources and options are those of this tree. Otherwise
  # each build is built once and runs its tests here.
  streams=$OUT/top/streams
  if [ -n "$TESTDIR" ] && [ -f "$TESTDIR/streams/complete" ]; then
    streams=$TESTDIR/streams
  fi
  need=""
  for build in $BUILDS; do
    from=$TESTDIR/top-verilator-$build
    want=$(COVERAGE=1 dv/run_top.sh --stamp "$build" verilator)
    if [ -n "$TESTDIR" ] && [ -f "$from/stamp" ] && [ "$(cat "$from/stamp")" = "$want" ]; then
      ln -sfn "$from" "$OUT/top/$build"
      echo "top-level counts of $build taken from $from"
    else
      [ -n "$TESTDIR" ] && echo "top-level counts of $build not taken from $from (no run of these sources)"
      need="$need $build"
    fi
  done
  threads=$budget
  count=$(echo $need | wc -w)
  [ "$count" -gt 1 ] && threads=$((budget / count > 0 ? budget / count : 1))
  run_top_build() {
    COVERAGE=1 BUILD_JOBS=$threads TOP_JOBS=$threads STREAMS_DIR=$streams \
      dv/run_top.sh "$1" verilator "$OUT/top/$1" > "$OUT/top/$1.log" 2>&1
  }
  if [ "$threads" -lt "$budget" ] || [ "$count" -le 1 ]; then
    for build in $need; do
      run_top_build "$build" &
    done
    wait
  else
    for build in $need; do
      run_top_build "$build"
    done
  fi
fi
rm -rf "$OUT/merge"
mkdir -p "$OUT/merge"

# RESULTS OF THE TESTS
# Counts are taken only from passing tests and from unit scripts whose
# every case passed.
failed=0
for build in $BUILDS; do
  : > "$OUT/merge/dat-$build.txt"
done
# A unit script whose failing cases are all known failures is counted without
# them, where each such case wrote its counts under its own name.
known_cases() {
  local log=$3.log name names
  [ -f "$log" ] || log=$(readlink -f "$3").log
  [ -f "$log" ] || return 1
  names=$(sed -n 's/^FAIL \([A-Za-z0-9_]*\)$/\1/p' "$log")
  [ -n "$names" ] || return 1
  for name in $names; do
    grep -v '^#' dv/known_failures.txt | awk '{print $1}' | grep -qx "unit-$1-$2/$name" || return 1
    find -L "$3/dat" -name "*.${name}_*.dat" | grep -q . || return 1
  done
  echo "$names"
}
while read -r unit build; do
  dir=$OUT/unit/$unit-$build
  dats=$(find -L "$dir/dat" -name '*.dat' 2> /dev/null | wc -l)
  if [ "$(cat "$dir/exit" 2> /dev/null)" = 0 ] && [ "$dats" -gt 0 ]; then
    echo "PASS coverage/unit-$unit-$build ($dats count files)"
    find -L "$dir/dat" -name '*.dat' >> "$OUT/merge/dat-$build.txt"
  elif [ "$dats" -gt 0 ] && known=$(known_cases "$unit" "$build" "$dir"); then
    skip=$(for name in $known; do printf -- '-e .%s_ ' "$name"; done)
    # shellcheck disable=SC2086
    find -L "$dir/dat" -name '*.dat' | grep -v -F $skip >> "$OUT/merge/dat-$build.txt"
    echo "PASS coverage/unit-$unit-$build ($dats count files, without the known failures" $known")"
  else
    echo "FAIL coverage/unit-$unit-$build (not counted, $dats count files; see $dir.log or the make test log)"
    failed=$((failed + 1))
  fi
done < "$OUT/unit/jobs.txt"
for build in $BUILDS; do
  dir=$OUT/top/$build
  if [ ! -s "$dir/selected.txt" ]; then
    echo "FAIL coverage/top-$build (no top-level run; see $dir.log)"
    failed=$((failed + 1))
    continue
  fi
  passed=0
  while IFS=$'\t' read -r name _; do
    if grep -qs "^PASS $name" "$dir/$name.log" && [ -f "$dir/$name.cov.dat" ]; then
      passed=$((passed + 1))
      echo "$dir/$name.cov.dat" >> "$OUT/merge/dat-$build.txt"
    fi
  done < "$dir/selected.txt"
  echo "top-level tests of $build counted: $passed of $(grep -c . "$dir/selected.txt") (failing tests are not counted)"
done

# MERGE
# Points of rtl/core and rtl/include only, without the checkers, the
# testbench and the excluded lines. Every build and instance of a module
# shares one set of points.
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
merge_set all $(for build in $BUILDS; do echo "$OUT/merge/dat-$build.txt"; done) || failed=$((failed + 1))

# FIGURES
# Line and branch coverage must each reach the target on either build and
# on the merged counts.
for name in $BUILDS all; do
  dat=$OUT/merge/core-$name.dat
  for kind in line branch; do
    read -r pct hit all < <(figures "$dat" 2> /dev/null | awk -v k="$kind" '$1 == k { print $2, $3, $4 }')
    if [ ! -f "$dat" ] || [ -z "${pct:-}" ] || [ "${all:-0}" -eq 0 ]; then
      echo "FAIL coverage/$kind-$name (no figure)"
      failed=$((failed + 1))
    elif awk -v p="$pct" -v t="$TARGET" 'BEGIN { exit !(p >= t) }'; then
      echo "PASS coverage/$kind-$name ($pct% >= $TARGET%, $hit of $all points)"
    else
      echo "FAIL coverage/$kind-$name ($pct% < $TARGET%, $hit of $all points)"
      failed=$((failed + 1))
    fi
    pct=""
  done
done
if [ -f "$OUT/merge/core-all.dat" ]; then
  echo "per file, both builds:"
  sep=$(printf '\001')f$(printf '\002')
  for file in $(grep -o "$sep[^$(printf '\001')]*" "$OUT/merge/core-all.dat" | cut -c4- | sort -u); do
    grep -F -e "# SystemC" -e "$sep$file$(printf '\001')" "$OUT/merge/core-all.dat" > "$OUT/merge/file.dat"
    printf '  %-28s %s\n' "$(basename "$file")" \
      "$(figures "$OUT/merge/file.dat" | awk '{printf "%-7s %6s%% (%s/%s)  ", $1, $2, $3, $4}')"
  done
  rm -f "$OUT/merge/file.dat"
  for file in rtl/core/*.v; do
    grep -q -F "$sep$file$(printf '\001')" "$OUT/merge/core-all.dat" ||
      echo "  $(basename "$file") has no counted point"
  done
  echo "excluded points: $(grep -c . "$OUT/merge/excluded-all.txt") (listed in $OUT/merge/excluded-all.txt)"
  rm -rf "$OUT/annotate"
  verilator_coverage --annotate "$OUT/annotate" --annotate-min 1 "$OUT/merge/core-all.dat" > /dev/null 2>&1
  echo "annotated sources: $OUT/annotate"
fi

# COVER POINTS OF THE TEST PLAN
# The harness prints its event counts on STATS and COVER lines; they are
# summed over the passing top-level tests of each build.
cover_total() {
  key=$1
  build=$2
  grep '\.cov\.dat$' "$OUT/merge/dat-$build.txt" | sed 's/\.cov\.dat$/.log/' |
    xargs -r grep -h -E '^(STATS|COVER) ' 2> /dev/null |
    awk -v k="$key" '{ for (i = 2; i < NF; i++) if ($i == k) s += $(i + 1) } END { print s + 0 }'
}
while read -r key what; do
  total=0
  detail=""
  for build in $BUILDS; do
    count=$(cover_total "$key" "$build")
    total=$((total + count))
    detail="$detail, $build $count"
  done
  if [ "$total" -gt 0 ]; then
    echo "PASS cover/$key ($what$detail)"
  else
    echo "FAIL cover/$key ($what: not hit)"
    failed=$((failed + 1))
  fi
done < "$HERE/cover_points.txt"
# A test that names a cover point with a --need- option fails unless it is
# hit, so a passing test with that option hits it. Every such option must
# be hit by at least one passing test, known failures included.
for build in $BUILDS; do
  dir=$OUT/top/$build
  [ -s "$dir/selected.txt" ] || continue
  while IFS=$'\t' read -r name _ options; do
    verdict=FAIL
    grep -qs "^PASS $name" "$dir/$name.log" && verdict=PASS
    echo "$options" | grep -o -- '--need-[a-z0-9-]* [1-9]' |
      awk -v v="$verdict" -v t="$name" '{ print substr($1, 8), v, t }'
  done < "$dir/selected.txt"
done > "$OUT/merge/needs.txt"
for need in $(awk '{print $1}' "$OUT/merge/needs.txt" | sort -u); do
  hits=$(awk -v n="$need" '$1 == n && $2 == "PASS"' "$OUT/merge/needs.txt" | wc -l)
  tests=$(awk -v n="$need" '$1 == n' "$OUT/merge/needs.txt" | wc -l)
  if [ "$hits" -gt 0 ]; then
    echo "PASS cover/need-$need (hit in $hits of the $tests tests that require it)"
  else
    names=$(awk -v n="$need" '$1 == n { print $3 }' "$OUT/merge/needs.txt" | tr '\n' ' ')
    echo "FAIL cover/need-$need (none of the $tests tests that require it passed: $names)"
    failed=$((failed + 1))
  fi
done
echo "run time $(($(date +%s) - start)) s"
[ "$failed" -eq 0 ]
