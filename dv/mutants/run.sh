#!/bin/bash
# Usage: run.sh [--ci] OUTDIR [ID...]
set -u
ci=0
if [ "${1:-}" = --ci ]; then
    ci=1
    shift
fi
if [ $# -lt 1 ]; then
    echo "usage: $0 [--ci] OUTDIR [ID...]" >&2
    exit 2
fi
out=$1
shift
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/table.tsv
settled=$root/dv/mutants/settled.tsv
build=${MUTANT_BUILD:-large}
limit=${MUTANT_TIMEOUT:-1800}
case_limit=${MUTANT_CASE_TIMEOUT:-300}
jobs=${JOBS:-$(nproc)}
started=$(date +%s)

for tool in git python3 verilator timeout setsid; do
    command -v "$tool" >/dev/null 2>&1 || { echo "FAIL mutants-tools ($tool not found)"; echo "0 passed, 1 failed"; exit 1; }
done
for file in "$table" "$settled"; do
    [ -f "$file" ] || { echo "FAIL mutants-table ($file missing)"; echo "0 passed, 1 failed"; exit 1; }
done
real_timeout=$(command -v timeout)
mkdir -p "$out"
out=$(cd "$out" && pwd)

# BASE TREE
# Mutants are applied to copies of the committed tree.
rm -rf "$out/base" "$out/baseline" "$out"/M[0-9]*
mkdir -p "$out/base" "$out/baseline"
commit=$(git -C "$root" rev-parse --short HEAD)
git -C "$root" archive "$commit" | tar -x -C "$out/base" || { echo "FAIL mutants-tree (cannot copy the tree)"; echo "0 passed, 1 failed"; exit 1; }

grep -v -e '^#' -e '^id' "$table" > "$out/rows.tsv"
if [ $# -gt 0 ]; then
    printf '%s\n' "$@" > "$out/wanted.txt"
    awk -F'\t' 'NR == FNR { want[$1] = 1; next } $1 in want' "$out/wanted.txt" "$out/rows.tsv" > "$out/rows.sel"
    mv "$out/rows.sel" "$out/rows.tsv"
fi

# ROW LINES
# Every row must name the drawn line, which must still hold its text. The
# check lists the nearest lines that hold the text of a stale row, and the
# line its drawn line was followed to, and a stale row is refused by
# mutate.py apply. The check is first shown to fail on moved lines.
table_failed=0
row_ids=$(cut -f1 "$out/rows.tsv")
"$root/dv/mutants/check_test.sh" "$out/check_test" > "$out/check_test.log" 2>&1 || {
    echo "FAIL mutants-check-test (the row check on moved lines of a copy, see $out/check_test.log)"
    table_failed=1
}
python3 "$root/dv/mutants/mutate.py" check "$out/base" "$table" $row_ids > "$out/check.txt"
check_code=$?
grep -v '^OK ' "$out/check.txt"
if [ $check_code -ne 0 ]; then
    echo "FAIL mutants-lines (rows whose line does not hold their text, see $out/check.txt)"
    table_failed=1
fi

# SETTLED ROWS
# A row proved equivalent or waived is listed in settled.tsv with its
# evidence. At most two rows may be waived. In CI a settled row is not run
# again, but its line must still hold the old text.
grep -v -e '^#' -e '^id' "$settled" > "$out/settled.tsv"
waived=$(awk -F'\t' '$2 == "waived"' "$out/settled.tsv" | wc -l)
bad=$(awk -F'\t' '$2 != "proved" && $2 != "waived"' "$out/settled.tsv" | wc -l)
: > "$out/run.tsv"
while IFS=$'\t' read -r id file line old new _ _ test _; do
    if [ $ci -eq 1 ] && grep -q "^$id"$'\t' "$out/settled.tsv"; then
        continue
    fi
    printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$old" "$new" "$test" >> "$out/run.tsv"
done < "$out/rows.tsv"

# TIME-OUT SHIM
# The unit testbenches run each case under timeout. The shim shortens that
# limit, keeps every case in the run's process group, and records each
# wall-clock time-out, so that a case ended by the clock is never taken for a
# kill. A failure from the testbench's own cycle watchdog is a kill.
mkdir -p "$out/shim"
cat > "$out/shim/timeout" <<EOF
#!/bin/bash
seconds=\$1
shift
[ "\${seconds%%[!0-9]*}" -gt $case_limit ] 2>/dev/null && seconds=$case_limit
$real_timeout --foreground "\$seconds" "\$@"
code=\$?
[ \$code -eq 124 ] && echo "time-out after \$seconds s: \$*" >> "\$MUTANT_TIMEOUT_LOG"
exit \$code
EOF
chmod +x "$out/shim/timeout"

# RUNS
# A row is judged only against a test that passes on the unmutated tree. The
# unmutated runs and the mutant runs share one pool of jobs. A mutant run is
# stopped at its first kill. Each run keeps only its logs, cut to a size that
# still holds every result line, so a fault that floods its log cannot fill
# the disk. Cases of a unit run one at a time, so each job is one process
# apart from the unit's own build.
run_test() {
    local tree=$1 test=$2 dir=$3 base=$4 pid code start
    mkdir -p "$dir"
    start=$(date +%s)
    : > "$dir/timeouts.txt"
    (
        ulimit -f "${MUTANT_FILE_KB:-307200}"
        cd "$tree" || exit 1
        export PATH="$out/shim:$PATH" MUTANT_TIMEOUT_LOG="$dir/timeouts.txt" UNIT_JOBS=1
        exec setsid "$real_timeout" "$limit" bash "$test" "$build" "$dir/work"
    ) > "$dir/test.log" 2>&1 &
    pid=$!
    while kill -0 "$pid" 2>/dev/null; do
        sleep 1
        [ -n "$base" ] && [ -f "$base/exit" ] || continue
        # first case that passed unmutated and now fails, before any time-out
        if [ ! -s "$dir/timeouts.txt" ] && grep -E '^FAIL ' "$dir/test.log" | awk '{ print $2 }' \
                | grep -q -F -x -f <(awk '$1 == "PASS" { print $2 }' "$base/cases.txt"); then
            echo "stopped at the first kill" > "$dir/stopped"
            kill -TERM -- "-$pid" 2>/dev/null
            break
        fi
    done
    wait "$pid"
    code=$?
    grep -E '^(PASS|FAIL) ' "$dir/test.log" | awk '{ print $1, $2 }' > "$dir/cases.txt"
    if [ "$(stat -c %s "$dir/test.log")" -gt 1048576 ]; then
        head -c 524288 "$dir/test.log" > "$dir/test.head"
        mv "$dir/test.head" "$dir/test.log"
        echo "(log cut at 512 KiB)" >> "$dir/test.log"
    fi
    rm -rf "$dir/work"
    echo $(($(date +%s) - start)) > "$dir/seconds"
    echo "$code" > "$dir/exit"
}

baseline() {
    local test=$1 dir
    dir=$out/baseline/$(echo "$test" | tr '/' '_')
    if [ ! -f "$out/base/$test" ]; then
        mkdir -p "$dir"
        echo missing > "$dir/missing"
        return
    fi
    run_test "$out/base" "$test" "$dir" ""
}

mutant() {
    local number=$1 id file line old new test dir tree module base
    IFS=$'\t' read -r id file line old new test < <(sed -n "${number}p" "$out/run.tsv")
    dir=$out/$id
    tree=$dir/tree
    mkdir -p "$dir"
    cp -a "$out/base" "$tree"
    python3 "$root/dv/mutants/mutate.py" apply "$tree" "$file" "$line" "$old" "$new" > "$dir/apply.log"
    case $? in
        0) ;;
        4)
            printf 'stale-line\t%s\n' "$(head -1 "$dir/apply.log")" > "$dir/verdict"
            rm -rf "$tree"
            return ;;
        *)
            printf 'line-gone\t%s:%s no longer holds the old text\n' "$file" "$line" > "$dir/verdict"
            rm -rf "$tree"
            return ;;
    esac

    # the mutated unit must still compile
    module=$(basename "$file" .v)
    if ! (cd "$tree" && verilator --lint-only -Wno-fatal +incdir+rtl/$build +incdir+rtl/include -y rtl/core \
        --top-module "$module" "$file") > "$dir/build.log" 2>&1; then
        printf 'build-error\tsee %s\n' "$dir/build.log" > "$dir/verdict"
        rm -rf "$tree"
        return
    fi

    # The unmutated run of the same test may still be going. A mutant of a
    # test that already failed unmutated is not run.
    base=$out/baseline/$(echo "$test" | tr '/' '_')
    if [ -f "$base/missing" ] || { [ -f "$base/exit" ] && [ "$(cat "$base/exit")" != 0 ]; }; then
        rm -rf "$tree"
        return
    fi
    run_test "$tree" "$test" "$dir/test" "$base"
    rm -rf "$tree"
}
export -f run_test baseline mutant
export out root build limit real_timeout

# Baselines start first, then the mutants of the slowest tests.
order=$root/dv/mutants/order.txt
cut -f6 "$out/run.tsv" | sort -u > "$out/tests.txt"
{
    while read -r test; do
        echo "baseline $test"
    done < "$out/tests.txt"
    awk -F'\t' '{ print "mutant " NR " " $6 }' "$out/run.tsv" > "$out/mutants.txt"
    if [ -f "$order" ]; then
        awk 'NR == FNR { rank[$1] = NR; next } { r = ($3 in rank) ? rank[$3] : 999; print r "\t" $0 }' \
            "$order" "$out/mutants.txt" | sort -s -n -k1,1 | cut -f2-
    else
        cat "$out/mutants.txt"
    fi
} > "$out/pool.txt"
awk '{ print $1, $2 }' "$out/pool.txt" | xargs -r -P "$jobs" -L 1 bash -c '"$1" "$2"' _

# VERDICTS
judge() {
    local id=$1 test=$2 dir base code failed moved stopped
    dir=$out/$id
    [ -f "$dir/verdict" ] && return
    base=$out/baseline/$(echo "$test" | tr '/' '_')
    if [ -f "$base/missing" ]; then
        printf 'not-run\t%s missing\n' "$test" > "$dir/verdict"
        return
    fi
    code=$(cat "$base/exit" 2>/dev/null || echo none)
    if [ "$code" != 0 ] || ! grep -q '^PASS' "$base/cases.txt" || grep -q '^FAIL' "$base/cases.txt" || [ -s "$base/timeouts.txt" ]; then
        printf 'not-run\t%s fails unmutated (exit %s, see %s)\n' "$test" "$code" "$base/test.log" > "$dir/verdict"
        return
    fi
    moved=$(grep -o 'moved to line [0-9]*' "$dir/apply.log")
    code=$(cat "$dir/test/exit" 2>/dev/null || echo none)
    failed=$(awk '$1 == "FAIL" { print $2 }' "$dir/test/cases.txt" \
        | grep -F -x -f <(awk '$1 == "PASS" { print $2 }' "$base/cases.txt") | head -3 | tr '\n' ' ')
    if [ -s "$dir/test/timeouts.txt" ]; then
        printf 'timeout\t%s wall-clock time-outs, not a kill (see %s)\n' "$(wc -l < "$dir/test/timeouts.txt")" "$dir/test/timeouts.txt" > "$dir/verdict"
    elif [ -n "$failed" ]; then
        printf 'killed\t%s%s\n' "$failed" "${moved:+($moved)}" > "$dir/verdict"
    elif [ "$code" = 124 ]; then
        printf 'timeout\tno result within %ss\n' "$limit" > "$dir/verdict"
    elif [ "$code" = 0 ] && grep -q '^PASS' "$dir/test/cases.txt"; then
        printf 'survived\tevery case passed %s\n' "${moved:+($moved)}" > "$dir/verdict"
    else
        printf 'error\texit %s without a failing case (see %s)\n' "$code" "$dir/test/test.log" > "$dir/verdict"
    fi
}
while IFS=$'\t' read -r id _ _ _ _ test; do
    judge "$id" "$test"
done < "$out/run.tsv"

# RESULTS
# A settled row passes when it is not killed; a kill also passes.
printf '# Written by dv/mutants/run.sh%s from dv/mutants/table.tsv on commit %s (%s build)\n' \
    "$([ $ci -eq 1 ] && echo ' --ci')" "$commit" "$build" > "$out/results.tsv"
printf 'id\tunit\tclass\ttest\tverdict\tdetail\n' >> "$out/results.tsv"
passed=0
failed=0
while IFS=$'\t' read -r id file line old new unit class test operator; do
    settle=$(awk -F'\t' -v id="$id" '$1 == id { print $2 "\t" $3 }' "$out/settled.tsv")
    if [ -f "$out/$id/verdict" ]; then
        IFS=$'\t' read -r verdict detail < "$out/$id/verdict"
    elif [ -n "$settle" ] && [ $ci -eq 1 ]; then
        if python3 "$root/dv/mutants/mutate.py" holds "$out/base" "$file" "$line" "$old" > /dev/null; then
            verdict=not-run
            detail="settled, not run again in CI"
        else
            verdict=stale-line
            detail="$file:$line does not hold the old text (see $out/check.txt)"
        fi
    else
        verdict=error
        detail="no verdict written"
    fi
    if [ -n "$settle" ] && [ "$verdict" != killed ] && [ "$verdict" != line-gone ] && [ "$verdict" != stale-line ] && [ "$verdict" != build-error ]; then
        verdict=${settle%%$'\t'*}
        detail=${settle#*$'\t'}
    fi
    printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$class" "$test" "$verdict" "$detail" >> "$out/results.tsv"
    case $verdict in
        killed | proved | waived)
            echo "PASS mutant-$id $verdict: $detail"
            passed=$((passed + 1)) ;;
        *)
            echo "FAIL mutant-$id $verdict: $detail"
            failed=$((failed + 1)) ;;
    esac
done < "$out/rows.tsv"
failed=$((failed + table_failed))
if [ "$waived" -gt 2 ] || [ "$bad" -gt 0 ]; then
    echo "FAIL mutant-waivers ($waived waived rows, at most 2; $bad rows of settled.tsv are neither proved nor waived)"
    failed=$((failed + 1))
fi
rm -rf "$out/base"

live=$(wc -l < "$out/rows.tsv")
for verdict in killed proved waived; do
    printf '%s %s, ' "$(grep -c $'\t'"$verdict"$'\t' "$out/results.tsv")" "$verdict"
done
busy=$(cat "$out"/baseline/*/seconds "$out"/M*/test/seconds 2>/dev/null | awk '{ s += $1 } END { print s + 0 }')
echo "of $live live rows in $(( $(date +%s) - started )) s with $jobs jobs ($busy s of test runs); results in $out/results.tsv"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
