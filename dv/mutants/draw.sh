#!/bin/bash
# Usage: draw.sh   (run from anywhere; writes dv/mutants/table.tsv)
set -eu
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
table=dv/mutants/table.tsv
seed=dv/mutants/seed.bin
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
    next=$(($(grep -c -v -e '^#' -e '^id' "$table") + 1))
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
