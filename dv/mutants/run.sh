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
build=${MUTANT_BUILD:-large}
limit=${MUTANT_TIMEOUT:-2700}
jobs=${JOBS:-$(nproc)}

for tool in git python3 verilator timeout; do
    command -v "$tool" >/dev/null 2>&1 || { echo "FAIL mutants: $tool not found"; exit 1; }
done
[ -f "$table" ] || { echo "FAIL mutants: $table missing"; exit 1; }
mkdir -p "$out"
out=$(cd "$out" && pwd)

# BASE TREE
# Mutants are applied to copies of the committed tree.
rm -rf "$out/base"
mkdir -p "$out/base"
commit=$(git -C "$root" rev-parse --short HEAD)
git -C "$root" archive "$commit" | tar -x -C "$out/base" || { echo "FAIL mutants: cannot copy the tree"; exit 1; }

grep -v -e '^#' -e '^id' "$table" > "$out/rows.tsv"
if [ $# -gt 0 ]; then
    pattern=$(printf '%s\n' "$@")
    awk -F'\t' 'NR == FNR { want[$1] = 1; next } $1 in want' <(echo "$pattern") "$out/rows.tsv" > "$out/rows.sel"
    mv "$out/rows.sel" "$out/rows.tsv"
fi

# SETTLED ROWS
# In CI, rows settled by a committed equivalence proof or waiver are not run
# again; each is reported with its evidence.
settled=$root/dv/mutants/results.tsv
if [ $ci -eq 1 ] && [ -f "$settled" ]; then
    awk -F'\t' '$5 == "equivalent" || $5 == "waived" { print $1 "\t" $5 "\t" $6 }' "$settled" > "$out/settled.tsv"
    while IFS=$'\t' read -r id verdict detail; do
        echo "SKIP mutant-$id $verdict: $detail"
    done < "$out/settled.tsv"
    awk -F'\t' 'NR == FNR { done[$1] = 1; next } !($1 in done)' "$out/settled.tsv" "$out/rows.tsv" > "$out/rows.open"
    mv "$out/rows.open" "$out/rows.tsv"
fi

# RUNS
# A row is judged only against a test that passes on the unmutated tree. The
# unmutated runs and the mutant runs share one pool of jobs, and every row is
# judged once all have finished. Each run keeps only its logs, cut to a size
# that still holds every result line, so a fault that floods its log cannot
# fill the disk.
cases() {
    grep -E '^(PASS|FAIL) ' "$1" | awk '{ print $1, $2 }'
}
run_test() {
    local tree=$1 test=$2 dir=$3 code
    mkdir -p "$dir"
    (
        ulimit -f "${MUTANT_FILE_KB:-307200}"
        cd "$tree" && timeout "$limit" bash "$test" "$build" "$dir/work"
    ) > "$dir/test.log" 2>&1
    code=$?
    cases "$dir/test.log" > "$dir/cases.txt"
    if [ "$(stat -c %s "$dir/test.log")" -gt 1048576 ]; then
        head -c 524288 "$dir/test.log" > "$dir/test.head"
        mv "$dir/test.head" "$dir/test.log"
        echo "(log cut at 512 KiB)" >> "$dir/test.log"
    fi
    rm -rf "$dir/work"
    echo "$code" > "$dir/exit"
}
export -f run_test cases
export build limit

baseline() {
    local test=$1 name dir
    name=$(echo "$test" | tr '/' '_')
    dir=$out/baseline/$name
    if [ ! -f "$out/base/$test" ]; then
        echo "missing" > "$dir.missing"
        return
    fi
    run_test "$out/base" "$test" "$dir"
}
export -f baseline
export out

mutant() {
    local number=$1 id file line old new test dir tree module
    IFS=$'\t' read -r id file line old new _ _ test _ < <(sed -n "${number}p" "$out/rows.tsv")
    dir=$out/$id
    tree=$dir/tree
    rm -rf "$dir"
    mkdir -p "$dir"
    cp -a "$out/base" "$tree"
    if ! python3 "$root/dv/mutants/mutate.py" apply "$tree" "$file" "$line" "$old" "$new" > "$dir/apply.log"; then
        printf '%s\tline-gone\t%s:%s no longer holds the old text\n' "$id" "$file" "$line" > "$dir/verdict"
        rm -rf "$tree"
        return
    fi

    # the mutated unit must still compile
    module=$(basename "$file" .v)
    if ! (cd "$tree" && verilator --lint-only -Wno-fatal +incdir+rtl/$build -y rtl/core \
        --top-module "$module" "$file") > "$dir/build.log" 2>&1; then
        printf '%s\tbuild-error\tsee %s\n' "$id" "$dir/build.log" > "$dir/verdict"
        rm -rf "$tree"
        return
    fi

    run_test "$tree" "$test" "$dir/test"
    rm -rf "$tree"
}
export -f mutant
export root

# The longest tests start first
order=$root/dv/mutants/order.txt
cut -f8 "$out/rows.tsv" | sort -u > "$out/tests.txt"
{
    while read -r test; do
        echo "baseline $test"
    done < "$out/tests.txt"
    awk -F'\t' '{ print "mutant " NR " " $8 }' "$out/rows.tsv"
} > "$out/pool.txt"
if [ -f "$order" ]; then
    awk 'NR == FNR { rank[$1] = NR; next } { r = ($NF in rank) ? rank[$NF] : 999; print r "\t" $0 }' \
        "$order" "$out/pool.txt" | sort -s -n -k1,1 | cut -f2- > "$out/pool.sorted"
    mv "$out/pool.sorted" "$out/pool.txt"
fi
awk '{ print $1, $2 }' "$out/pool.txt" | xargs -P "$jobs" -L 1 bash -c '"$1" "$2"' _

# VERDICTS
judge() {
    local number=$1 id file line old new test name dir code failed moved
    IFS=$'\t' read -r id file line old new _ _ test _ < <(sed -n "${number}p" "$out/rows.tsv")
    name=$(echo "$test" | tr '/' '_')
    dir=$out/$id
    [ -f "$dir/verdict" ] && return
    base=$out/baseline/$name
    if [ -f "$base.missing" ]; then
        printf '%s\tnot-run\t%s missing\n' "$id" "$test" > "$dir/verdict"
        return
    fi
    code=$(cat "$base/exit" 2>/dev/null || echo none)
    if [ "$code" != 0 ] || ! grep -q '^PASS' "$base/cases.txt" || grep -q '^FAIL' "$base/cases.txt"; then
        printf '%s\tnot-run\t%s fails unmutated (exit %s, see %s)\n' "$id" "$test" "$code" "$base/test.log" > "$dir/verdict"
        return
    fi
    moved=$(grep -o 'moved to line [0-9]*' "$dir/apply.log")
    code=$(cat "$dir/test/exit" 2>/dev/null || echo none)
    failed=$(awk '$1 == "FAIL" { print $2 }' "$dir/test/cases.txt" \
        | grep -F -x -f <(awk '$1 == "PASS" { print $2 }' "$base/cases.txt") | head -3 | tr '\n' ' ')
    if [ "$code" = 124 ]; then
        printf '%s\ttimeout\tno result within %ss\n' "$id" "$limit" > "$dir/verdict"
    elif [ -n "$failed" ]; then
        printf '%s\tkilled\t%s%s\n' "$id" "$failed" "${moved:+($moved)}" > "$dir/verdict"
    elif [ "$code" = 0 ] && grep -q '^PASS' "$dir/test/cases.txt"; then
        printf '%s\tsurvived\tevery case passed %s\n' "$id" "${moved:+($moved)}" > "$dir/verdict"
    else
        printf '%s\terror\texit %s without a failing case (see %s)\n' "$id" "$code" "$dir/test/test.log" > "$dir/verdict"
    fi
}
rows=$(wc -l < "$out/rows.tsv")
for number in $(seq 1 "$rows"); do
    judge "$number"
done
rm -rf "$out/base"

# RESULTS
printf '# Written by dv/mutants/run.sh from dv/mutants/table.tsv on commit %s (%s build)\n' "$commit" "$build" > "$out/results.tsv"
printf 'id\tunit\tclass\ttest\tverdict\tdetail\n' >> "$out/results.tsv"
fail=0
while IFS=$'\t' read -r id file line old new unit class test operator; do
    if [ -f "$out/$id/verdict" ]; then
        IFS=$'\t' read -r _ verdict detail < "$out/$id/verdict"
    else
        verdict=error
        detail="no verdict written"
    fi
    printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$class" "$test" "$verdict" "$detail" >> "$out/results.tsv"
    case $verdict in
        killed) echo "PASS mutant-$id killed by $detail" ;;
        not-run) echo "SKIP mutant-$id not run: $detail" ;;
        *) echo "FAIL mutant-$id $verdict: $detail"; fail=1 ;;
    esac
done < "$out/rows.tsv"

killed=$(grep -c $'\tkilled\t' "$out/results.tsv")
survived=$(grep -c $'\tsurvived\t' "$out/results.tsv")
echo "mutants: $killed killed, $survived survived, results in $out/results.tsv"
[ $ci -eq 1 ] && [ $fail -ne 0 ] && exit 1
exit 0
