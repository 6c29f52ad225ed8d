#!/usr/bin/env bash
# Usage: dv/run_tests.sh OUTDIR [test|coverage|formal|mutants]
#   test     unit testbenches and top-level tests of both builds (default)
#   coverage line, branch and cover-point coverage, on the unit and
#            top-level counts of the make test run in TEST_DIR where they
#            are of these sources
#   formal   the formal proofs, and the bound assertions on their test bugs
#   mutants  the mutants, each against its test
# Prints one line per case and the totals. JOBS caps the threads in use at
# once (nproc by default), JOB_TIMEOUT limits each job (seconds),
# TEST_COVERAGE=0 builds the unit and top-level models without coverage,
# NO_CCACHE=1 builds without the compiler cache, and KEEP_MODELS=1 keeps the
# models of the test jobs.
set -u
out=${1:?usage: dv/run_tests.sh OUTDIR [test|coverage|formal|mutants]}
set_name=${2:-test}
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 1
mkdir -p "$out"
out=$(cd "$out" && pwd)
rm -f "$out"/*.log "$out"/jobs.txt
[ -s "$out/times.txt" ] && mv "$out/times.txt" "$out/times.prev"
rm -f "$out/times.txt"

# THREAD BUDGET
# Every job states how many threads it may use at once, and a job starts
# only while the sum over the running jobs stays within the budget. A job
# that asks for more than the budget runs alone with the budget.
budget=$(nproc)
if [ -n "${JOBS:-}" ] && [ "$JOBS" -ge 1 ] 2> /dev/null && [ "$JOBS" -lt "$budget" ]; then
  budget=$JOBS
fi
fit() {
  if [ "$1" -lt "$budget" ]; then echo "$1"; else echo "$budget"; fi
}
top_threads=$(fit 4)
# Unit builds are single-threaded and a unit runs one case of a class at a
# time. The allocator and register cache scripts build and run their two
# classes side by side, so they take two threads and the others one. A
# single build job would otherwise make Verilator join the whole model into
# one C++ file, so the output groups are turned off.
unit_threads=$(fit 2)
unit_weight() {
  case $1 in
    alloc | rcache) echo "$unit_threads" ;;
    *) echo 1 ;;
  esac
}
export UNIT_JOBS=1
export UNIT_VFLAGS="--build-jobs 1 --verilate-jobs 1 --output-groups 0"

# COMPILER CACHE
# Every model build compiles the same Verilator runtime and, for a mutant,
# mostly the same model files. With ccache installed the builds of one
# OUT folder share a cache, keyed on the preprocessed source and the
# compiler options, so a hit gives the object the compiler would give.
if command -v ccache > /dev/null 2>&1 && [ "${NO_CCACHE:-0}" != 1 ]; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$(dirname "$out")/ccache}
  export CCACHE_BASEDIR=$root
  export CCACHE_MAXSIZE=${CCACHE_MAXSIZE:-8G}
fi
# A job that runs past its limit is stopped and fails. The default limit is
# 90 minutes on eight threads and grows as the budget shrinks.
job_timeout=${JOB_TIMEOUT:-$((43200 / budget))}

# JOB LIST
# One line per job: name, threads, command. The longest jobs come first.
add() {
  echo "$*" >> "$out/jobs.txt"
}
: > "$out/jobs.txt"
case $set_name in
  test)
    streams=$out/streams
    rm -rf "$streams"
    for build in large small; do
      add "top-verilator-$build $top_threads env BUILD_JOBS=$top_threads TOP_JOBS=$top_threads" \
        "STREAMS_DIR=$streams COVERAGE=${TEST_COVERAGE:-1} dv/run_top.sh $build verilator $out/top-verilator-$build"
    done
    # The team simulator is the one whose make include in tools/ builds the
    # harness. Without it the job runs and fails on the missing simulator.
    team_sim=$(grep -l '^harness:' tools/*.mk 2> /dev/null | head -1 | xargs -r basename -s .mk)
    add "top-teamsim-small $(fit 2) env BUILD_JOBS=$(fit 2) TOP_JOBS=$(fit 2) STREAMS_DIR=$streams" \
      "dv/run_top.sh small ${team_sim:-none} $out/top-teamsim-small dv/tests/top/team_sim.list"
    # Unit scripts run with coverage through dv/coverage/unit.sh, which
    # leaves the counts and a digest for make coverage to take. They are
    # listed by the size of their models, largest first.
    units=$({
      for unit in alloc rcache wbuf rename rdarb ckpt pwrmgr csr; do
        [ -f "dv/unit/$unit/run.sh" ] && echo "$unit"
      done
      for run in dv/unit/*/run.sh; do
        basename "$(dirname "$run")"
      done
    } | awk '!seen[$0]++')
    for unit in $units; do
      run=dv/unit/$unit/run.sh
      for build in large small; do
        if [ "${TEST_COVERAGE:-1}" = 1 ]; then
          add "unit-$unit-$build $(unit_weight "$unit") dv/coverage/unit.sh $unit $build $out/unit-$unit-$build"
        else
          add "unit-$unit-$build $(unit_weight "$unit") $run $build $out/unit-$unit-$build"
        fi
      done
    done
    ;;
  coverage)
    # The unit and top-level counts of a make test run in TEST_DIR are taken
    # where they are of the present sources.
    add "coverage $budget env JOBS=$budget dv/coverage/run.sh $out/coverage ${TEST_DIR:-}"
    ;;
  formal)
    # A proof by induction runs its base case and its step side by side.
    add "formal $budget env FORMAL_JOBS=$((budget / 2 > 0 ? budget / 2 : 1)) dv/formal/run.sh $out/formal"
    # Bound assertions shown to fire on the deliberate test bugs they are
    # there for, each applied to a copy of the tree
    add "sva-selftest $unit_threads dv/sva/selftest.sh $out/sva-selftest"
    ;;
  mutants)
    # Each mutant runs one unit script, which may use unit_threads threads.
    add "mutants $budget env JOBS=$((budget / unit_threads > 0 ? budget / unit_threads : 1))" \
      "dv/mutants/run.sh --ci $out/mutants"
    ;;
  *)
    echo "FAIL run_tests (unknown set $set_name)"
    exit 1
    ;;
esac

# JOB ORDER
# The pool starts the first job in the list that fits its threads, so the
# list runs longest first. A job that ran before in this folder is placed by
# its wall time then, and a new one goes ahead of them in the order above.
if [ -s "$out/times.prev" ]; then
  awk 'NR == FNR { seconds[$1] = $2; next }
       { print (($1 in seconds) ? seconds[$1] : 1000000) "\t" FNR "\t" $0 }' \
    "$out/times.prev" "$out/jobs.txt" | sort -t "$(printf '\t')" -k1,1nr -k2,2n | cut -f3- > "$out/jobs.sorted"
  mv "$out/jobs.sorted" "$out/jobs.txt"
fi

# RUN
run_job() {
  local name=$1 start status
  shift
  start=$(date +%s)
  # Each job runs in a session of its own. Inner time-outs start process
  # groups of their own, so whatever is left in the session when the job
  # ends is stopped by its session id.
  setsid --wait bash -c 'echo $$ > "$1"; shift; exec timeout --kill-after=60 "$@"' _ \
    "$out/$name.sid" "$job_timeout" "$@" > "$out/$name.log" 2>&1
  status=$?
  sid=$(cat "$out/$name.sid" 2> /dev/null)
  if [ -n "$sid" ]; then
    ps -eo pid=,sid= | awk -v s="$sid" '$2 == s { print $1 }' | xargs -r kill -KILL 2> /dev/null
  fi
  rm -f "$out/$name.sid"
  # A test job's models are dropped once it ends, because its counts, logs
  # and streams are all that make coverage takes, and the disk of a CI
  # machine can be short. KEEP_MODELS=1 keeps them.
  if [ "$set_name" = test ] && [ "${KEEP_MODELS:-0}" != 1 ] && [ -d "$out/$name" ]; then
    find "$out/$name" -mindepth 1 -maxdepth 1 -type d -name 'obj*' -exec rm -rf {} +
  fi
  if [ $status -eq 124 ] || [ $status -eq 137 ]; then
    echo "JOB-TIMEOUT $name after $job_timeout s" >> "$out/$name.log"
  fi
  if [ $status -eq 0 ]; then
    echo "JOB-OK $name" >> "$out/$name.log"
  else
    echo "JOB-FAILED $name (exit $status)" >> "$out/$name.log"
  fi
  echo "$name $(($(date +%s) - start))" >> "$out/times.txt"
}

mapfile -t pending < "$out/jobs.txt"
declare -A weight
used=0
while [ ${#pending[@]} -gt 0 ]; do
  # First job in the list that fits
  started=0
  for i in "${!pending[@]}"; do
    read -r name threads command <<< "${pending[$i]}"
    [ "$threads" -gt "$budget" ] && threads=$budget
    if [ $((used + threads)) -le "$budget" ]; then
      # shellcheck disable=SC2086
      run_job "$name" $command &
      weight[$!]=$threads
      used=$((used + threads))
      unset "pending[$i]"
      pending=("${pending[@]}")
      started=1
      break
    fi
  done
  if [ $started -eq 0 ]; then
    wait -n -p done_pid
    used=$((used - ${weight[$done_pid]:-0}))
    unset "weight[$done_pid]"
  fi
done
wait

# KNOWN FAILURES
known() {
  grep -v '^#' dv/known_failures.txt 2> /dev/null | awk '{print $1}' | grep -qx "$1"
}

passed=0
failed=0
known_failed=0
while read -r name _; do
  log="$out/$name.log"
  grep -E '^SKIP ' "$log" | sed "s|^SKIP |SKIP $name/|" || true
  cases=$(grep -E '^(PASS|FAIL) ' "$log" || true)
  if [ -z "$cases" ]; then
    echo "FAIL $name (no test result; see $log)"
    tail -20 "$log" | sed "s/^/    /"
    failed=$((failed + 1))
    continue
  fi
  while read -r verdict case_name _; do
    full="$name/$case_name"
    if [ "$verdict" = PASS ]; then
      passed=$((passed + 1))
      echo "PASS $full"
    elif known "$full"; then
      known_failed=$((known_failed + 1))
      echo "KNOWN-FAIL $full"
    else
      failed=$((failed + 1))
      echo "FAIL $full"
    fi
  done <<< "$cases"
  if grep -q '^JOB-TIMEOUT' "$log"; then
    echo "FAIL $name (job timed out after $job_timeout s; see $log)"
    failed=$((failed + 1))
  elif grep -q "^JOB-FAILED" "$log" && ! echo "$cases" | grep -q '^FAIL'; then
    echo "FAIL $name (runner exited non-zero without a failing case; see $log)"
    tail -20 "$log" | sed "s/^/    /"
    failed=$((failed + 1))
  fi
done < "$out/jobs.txt"

echo "job wall times (s), $budget threads:"
sort -k2,2nr "$out/times.txt" | sed 's/^/  /'
echo "known failures (listed in the known-issues list): $known_failed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
