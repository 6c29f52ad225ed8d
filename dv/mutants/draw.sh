#!/bin/bash
# Usage: draw.sh                   (first or later draw)
#        draw.sh --replace UNIT...  (replacements for dropped rows, from UNITs)
set -eu
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
table=dv/mutants/table.tsv
dropped=dv/mutants/dropped.tsv
seed=dv/mutants/seed.bin
replace_units=
if [ "${1:-}" = --replace ]; then
    shift
    [ $# -gt 0 ] || { echo "FAIL: --replace needs at least one unit" >&2; exit 1; }
    replace_units=" $* "
fi
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# ELIGIBLE LINES
# Unit files as committed, without the top level and the wrappers.
files=$(git ls-files 'rtl/core/alp_*.v' | grep -v -E '/alp_(top|ram_2r2w|clkgate|sync)\.v$')
[ -n "$files" ] || { echo "FAIL: no unit RTL committed" >&2; exit 1; }
mkdir "$work/tree"
git archive HEAD rtl/core | tar -x -C "$work/tree"
(cd "$work/tree" && python3 "$root/dv/mutants/mutate.py" candidates $files) > "$work/all.tsv"
awk -F'\t' '$3 == "control"' "$work/all.tsv" > "$work/control.tsv"
# rows name the unit testbench where one is committed, else the top level
UNIT_TESTS=$(git ls-files 'dv/unit/*/run.sh' | cut -d/ -f3 | tr '\n' ' ')
export UNIT_TESTS
awk -F'\t' '$3 == "data"' "$work/all.tsv" > "$work/data.tsv"

# the next id follows the highest id ever used, dropped rows included
next_id() {
    cat "$table" "$dropped" 2>/dev/null | grep -o '^M[0-9]*' | tr -d M | sort -n | tail -1 \
        | awk '{ print $1 + 1 }'
}

# lines of the named units that no row holds yet
pool_of() {
    awk -F'\t' -v units="$replace_units" '
        NR == FNR { if ($1 ~ /^M[0-9]/) held[$2 "\t" $4] = 1; next }
        { name = $1; sub(/.*\/alp_/, "", name); sub(/[_.].*/, "", name)
          if (name == "share") name = "rename"
          if (index(units, " " name " ") && !(($1 "\t" $5) in held)) print }' "$table" "$1"
}

if [ -n "$replace_units" ]; then
    # REPLACEMENT DRAW
    # Each dropped row without a replacement gets one line of its own class,
    # drawn from the named units, so the table keeps its control share.
    [ -f "$table" ] && [ -f "$dropped" ] || { echo "FAIL: $table or $dropped missing" >&2; exit 1; }
    : > "$work/drawn.tsv"
    : > "$work/for.txt"
    for class in control data; do
        ids=$(awk -F'\t' -v class="$class" '$1 ~ /^M[0-9]/ && $4 == class && $7 == "" { print $1 }' "$dropped")
        count=$(echo "$ids" | grep -c . || true)
        [ "$count" -gt 0 ] || continue
        pool_of "$work/$class.tsv" > "$work/pool.tsv"
        shuf --random-source="$seed" -n "$count" "$work/pool.tsv" >> "$work/drawn.tsv"
        echo "$ids" >> "$work/for.txt"
    done
    drawn=$(wc -l < "$work/drawn.tsv")
    wanted=$(grep -c . "$work/for.txt" || true)
    [ "$drawn" -eq "$wanted" ] || { echo "FAIL: $drawn lines drawn for $wanted dropped rows" >&2; exit 1; }
    if [ "$drawn" -gt 0 ]; then
        first=$(next_id)
        python3 dv/mutants/mutate.py rows "$seed" "$first" < "$work/drawn.tsv" > "$work/rows.tsv"
        cat "$work/rows.tsv" >> "$table"
        paste "$work/for.txt" <(cut -f1 "$work/rows.tsv") > "$work/pairs.txt"
        awk -F'\t' -v OFS='\t' 'NR == FNR { by[$1] = $2; next }
            ($1 in by) { $7 = by[$1] } { print }' "$work/pairs.txt" "$dropped" > "$work/dropped.tsv"
        cat "$work/dropped.tsv" > "$dropped"
    fi
    grep -c -v -e '^#' -e '^id' "$table" | xargs echo "rows in $table:"
    exit 0
fi

if [ ! -f "$table" ]; then
    # FIRST DRAW
    # Fifteen control and fifteen datapath lines across every unit.
    shuf --random-source="$seed" -n 15 "$work/control.tsv" > "$work/drawn.tsv"
    shuf --random-source="$seed" -n 15 "$work/data.tsv" >> "$work/drawn.tsv"
    [ "$(wc -l < "$work/drawn.tsv")" -eq 30 ] || { echo "FAIL: fewer than 30 lines drawn" >&2; exit 1; }
    {
        printf '# Deliberate test bugs: one-line RTL faults that dv/mutants/run.sh applies to copies of the tree, never to the design. Drawn by dv/mutants/draw.sh; later draws only add rows.\n'
        printf 'id\tfile\tline\told\tnew\tunit\tclass\ttest\toperator\n'
        python3 dv/mutants/mutate.py rows "$seed" 1 < "$work/drawn.tsv"
    } > "$table"
else
    # LATER DRAW
    # Units without rows get one control and one datapath line each.
    grep -v -e '^#' -e '^id' "$table" | cut -f6 | sort -u > "$work/units.txt"
    next=$(next_id)
    : > "$work/drawn.tsv"
    for unit in $(python3 -c 'import sys; sys.path.insert(0, "dv/mutants"); import mutate
for path in sys.argv[1:]: print(mutate.unit_of(path))' $files | sort -u); do
        grep -qx "$unit" "$work/units.txt" && continue
        for class in control data; do
            awk -F'\t' -v unit="$unit" '
                { name = $1; sub(/.*\/alp_/, "", name); sub(/[_.].*/, "", name)
                  if (name == "share") name = "rename"
                  if (name == unit) print }' "$work/$class.tsv" \
                | shuf --random-source="$seed" -n 1 >> "$work/drawn.tsv"
        done
    done
    if [ -s "$work/drawn.tsv" ]; then
        python3 dv/mutants/mutate.py rows "$seed" "$next" < "$work/drawn.tsv" >> "$table"
    fi

    # rows of a unit whose testbench has landed since name it
    awk -F'\t' -v OFS='\t' -v units=" $UNIT_TESTS " '
        !/^#/ && $1 != "id" && $8 == "dv/run_top.sh" && index(units, " " $6 " ") {
            $8 = "dv/unit/" $6 "/run.sh" }
        { print }' "$table" > "$work/table.tsv"
    cat "$work/table.tsv" > "$table"
fi
grep -c -v -e '^#' -e '^id' "$table" | xargs echo "rows in $table:"
