#!/bin/bash
# Usage: check_test.sh OUTDIR
# Moves lines in a copy of the committed tree and shows that the row check
# and mutate.py apply fail on the rows that no longer name their drawn line.
set -u
out=${1:?usage: $0 OUTDIR}
root=$(cd "$(dirname "$0")/../.." && pwd)
mutate=$root/dv/mutants/mutate.py
table=$root/dv/mutants/table.tsv
mkdir -p "$out"
out=$(cd "$out" && pwd)
rm -rf "$out/tree"
mkdir -p "$out/tree"
git -C "$root" archive HEAD rtl | tar -x -C "$out/tree"
failed=0
expect() {
    if grep -q -F -- "$2" "$out/$1.txt"; then
        echo "PASS check-$1: $2"
    else
        echo "FAIL check-$1: no line '$2' in $out/$1.txt"
        failed=$((failed + 1))
    fi
}
row() {
    awk -F'\t' -v id="$1" '$1 == id { print $'"$2"' }' "$table"
}

# UNCHANGED TREE
python3 "$mutate" check "$out/tree" "$table" > "$out/clean.txt"
code=$?
expect clean "hold their text on their line, 0 stale, 0 gone"
[ $code -eq 0 ] || { echo "FAIL check-clean (exit $code)"; failed=$((failed + 1)); }

# MOVED LINES
# Blank lines above the first copy of the M37 text, as many as that copy
# sits above the row's line, put the copy on the row's line, so the row
# holds its text but not the drawn line. Three blank lines at the top of the
# file of M05 move every row of that file by three.
for id in M05 M37; do
    [ -n "$(row $id 1)" ] || { echo "FAIL check-moved (no row $id)"; exit 1; }
done
m37_file=$(row M37 2)
m37_line=$(row M37 3)
m37_old=$(row M37 4)
first=$(grep -n -F -x -- "$(sed -n "${m37_line}p" "$out/tree/$m37_file")" "$out/tree/$m37_file" | head -1 | cut -d: -f1)
if [ "$first" -ge "$m37_line" ]; then
    echo "FAIL check-moved (M37 no longer has a copy of its text above its line)"
    exit 1
fi
shift_by=$((m37_line - first))
insert() {
    awk -v at="$2" -v count="$3" 'NR == at { for (i = 0; i < count; i++) print "" } 1' \
        "$out/tree/$1" > "$out/moved.v" && mv "$out/moved.v" "$out/tree/$1"
}
insert "$m37_file" "$first" "$shift_by"
m05_file=$(row M05 2)
m05_line=$(row M05 3)
insert "$m05_file" 1 3
# An edited drawn line leaves the text of M46 nowhere in its file.
m46_file=$(row M46 2)
m46_line=$(row M46 3)
sed -i "${m46_line}s/&/\\&\\&/" "$out/tree/$m46_file"
python3 "$mutate" check "$out/tree" "$table" > "$out/moved.txt"
code=$?
expect moved "STALE M37 $m37_file:$m37_line holds a copy of its text, not the drawn line"
expect moved "the drawn line is now line $((m37_line + shift_by))"
expect moved "STALE M05 $m05_file:$m05_line does not hold its text"
expect moved "nearest lines holding the text: $((m05_line + 3)) (+3)"
expect moved "GONE M46 $m46_file:$m46_line no line holds its text"
expect moved "similar, not the text: line $m46_line"
[ $code -ne 0 ] || { echo "FAIL check-moved (exit 0 on stale rows)"; failed=$((failed + 1)); }

# STALE ROWS REFUSED
cp -a "$out/tree" "$out/applied"
python3 "$mutate" apply "$out/applied" "$m05_file" "$m05_line" "$(row M05 4)" "$(row M05 5)" > "$out/apply.txt"
code=$?
expect apply "stale line: $m05_file:$m05_line does not hold the old text"
[ $code -eq 4 ] || { echo "FAIL check-apply (exit $code, expected 4)"; failed=$((failed + 1)); }
python3 "$mutate" apply "$out/applied" "$m37_file" - "$m37_old" "$(row M37 5)" > "$out/unique.txt"
code=$?
expect unique "text on 2 lines"
[ $code -eq 4 ] || { echo "FAIL check-unique (exit $code, expected 4)"; failed=$((failed + 1)); }
if ! diff -r -q "$out/tree" "$out/applied" > /dev/null; then
    echo "FAIL check-apply (a refused row changed the tree)"
    failed=$((failed + 1))
fi

# RENUMBERED TABLE
python3 "$mutate" renumber "$out/tree" "$table" "$out/table.tsv" > "$out/renumber.txt"
code=$?
expect renumber "M05 $m05_file: line $m05_line set to $((m05_line + 3))"
expect renumber "M37 $m37_file: line $m37_line set to $((m37_line + shift_by))"
if [ $code -ne 0 ] || cmp -s "$table" "$out/table.tsv"; then
    echo "FAIL check-renumber (exit $code, or the table was left as it was)"
    failed=$((failed + 1))
fi
rm -rf "$out/tree" "$out/applied"
echo "$failed failed"
[ $failed -eq 0 ]
