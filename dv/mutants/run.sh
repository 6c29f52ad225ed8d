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

# BASELINE
# A row is judged only against a test that passes on the unmutated tree.
cases() {
    grep -E '^(PASS|FAIL) ' "$1" | awk '{ print $1, $2 }'
}
run_test() {
    local tree=$1 test=$2 dir=$3
    mkdir -p "$dir"
    if [ "$test" = dv/run_top.sh ]; then
        (cd "$tree" && timeout "$limit" bash "$test" "$build" verilator "$dir") > "$dir/test.log" 2>&1
    else
        (cd "$tree" && timeout "$limit" bash "$test" "$build" "$dir") > "$dir/test.log" 2>&1
    fi
}
export -f run_test cases
export build limit

baseline() {
    local test=$1 name dir code
    name=$(echo "$test" | tr '/' '_')
    dir=$out/baseline/$name
    if [ ! -f "$out/base/$test" ]; then
        echo "missing" > "$out/baseline.$name"
        return
    fi
    run_test "$out/base" "$test" "$dir"
    code=$?
    if [ $code -eq 0 ] && cases "$dir/test.log" | grep -q '^PASS' && ! cases "$dir/test.log" | grep -q '^FAIL'; then
        cases "$dir/test.log" | awk '$1 == "PASS" { print $2 }' > "$out/baseline.$name.pass"
        echo "passes" > "$out/baseline.$name"
    else
        echo "fails (exit $code, see $dir/test.log)" > "$out/baseline.$name"
    fi
}
export -f baseline
export out
cut -f8 "$out/rows.tsv" | sort -u | xargs -P "$jobs" -n 1 bash -c 'baseline "$1"' _

# ONE MUTANT
judge() {
    local number=$1 id file line old new test name dir tree module code failed moved
    IFS=$'\t' read -r id file line old new _ _ test _ < <(sed -n "${number}p" "$out/rows.tsv")
    name=$(echo "$test" | tr '/' '_')
    dir=$out/$id
    tree=$dir/tree
    rm -rf "$dir"
    mkdir -p "$dir"
    if [ "$(cat "$out/baseline.$name")" != passes ]; then
        printf '%s\tnot-run\t%s %s\n' "$id" "$test" "$(cat "$out/baseline.$name")" > "$dir/verdict"
        return
    fi
    cp -a "$out/base" "$tree"
    if ! python3 "$root/dv/mutants/mutate.py" apply "$tree" "$file" "$line" "$old" "$new" > "$dir/apply.log"; then
        printf '%s\tline-gone\t%s:%s no longer holds the old text\n' "$id" "$file" "$line" > "$dir/verdict"
        return
    fi
    moved=$(grep -o 'moved to line [0-9]*' "$dir/apply.log")

    # the mutated unit must still compile
    module=$(basename "$file" .v)
    if ! (cd "$tree" && verilator --lint-only -Wno-fatal +incdir+rtl/$build -y rtl/core \
        --top-module "$module" "$file") > "$dir/build.log" 2>&1; then
        printf '%s\tbuild-error\tsee %s\n' "$id" "$dir/build.log" > "$dir/verdict"
        return
    fi

    run_test "$tree" "$test" "$dir/test"
    code=$?
    failed=$(cases "$dir/test/test.log" | awk '$1 == "FAIL" { print $2 }' \
        | grep -F -x -f "$out/baseline.$name.pass" | head -3 | tr '\n' ' ')
    if [ $code -eq 124 ]; then
        printf '%s\ttimeout\tno result within %ss\n' "$id" "$limit" > "$dir/verdict"
    elif [ -n "$failed" ]; then
        printf '%s\tkilled\t%s%s\n' "$id" "$failed" "${moved:+($moved)}" > "$dir/verdict"
    elif [ $code -eq 0 ] && cases "$dir/test/test.log" | grep -q '^PASS'; then
        printf '%s\tsurvived\tevery case passed %s\n' "$id" "${moved:+($moved)}" > "$dir/verdict"
    else
        printf '%s\terror\texit %s without a failing case (see %s)\n' "$id" "$code" "$dir/test/test.log" > "$dir/verdict"
    fi
    rm -rf "$tree"
}
export -f judge
export root

rows=$(wc -l < "$out/rows.tsv")
seq 1 "$rows" | xargs -P "$jobs" -n 1 bash -c 'judge "$1"' _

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
