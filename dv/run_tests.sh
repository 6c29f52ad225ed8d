#!/usr/bin/env bash
# Runs every unit and top-level test of both builds and prints the totals.
set -u
out=${1:-build/test}
jobs=${JOBS:-$(nproc)}
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
mkdir -p "$out"
rm -f "$out"/*.log "$out"/jobs.txt

# JOB LIST
# The longest jobs start first.
if [ -x dv/mutants/run.sh ]; then
    echo "mutants dv/mutants/run.sh --ci $out/mutants" >> "$out/jobs.txt"
fi
if [ -x dv/run_top.sh ]; then
    for build in large small; do
        echo "top-verilator-$build dv/run_top.sh $build verilator $out/top-verilator-$build" >> "$out/jobs.txt"
    done
    echo "top-poppy-small dv/run_top.sh small poppy $out/top-poppy-small dv/tests/top/poppy.list" >> "$out/jobs.txt"
fi
if [ -x dv/formal/run.sh ]; then
    echo "formal dv/formal/run.sh $out/formal" >> "$out/jobs.txt"
fi
for run in dv/unit/*/run.sh; do
    unit=$(basename "$(dirname "$run")")
    for build in large small; do
        echo "unit-$unit-$build $run $build $out/unit-$unit-$build" >> "$out/jobs.txt"
    done
done

# RUN
run_job() {
    name=$1
    shift
    if "$@" > "$OUT_DIR/$name.log" 2>&1; then
        echo "JOB-OK $name" >> "$OUT_DIR/$name.log"
    else
        echo "JOB-FAILED $name" >> "$OUT_DIR/$name.log"
    fi
}
export -f run_job
export OUT_DIR="$out"
xargs -P "$jobs" -L 1 bash -c 'run_job "$@"' _ < "$out/jobs.txt"

# KNOWN FAILURES
known() {
    grep -v '^#' dv/known_failures.txt 2>/dev/null | awk '{print $1}' | grep -qx "$1"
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
        tail -20 "$log"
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
    if grep -q "^JOB-FAILED" "$log" && ! echo "$cases" | grep -q '^FAIL'; then
        echo "FAIL $name (runner exited non-zero without a failing case; see $log)"
        tail -20 "$log"
        failed=$((failed + 1))
    fi
done < "$out/jobs.txt"

echo "known failures (listed in the known-issues list): $known_failed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
