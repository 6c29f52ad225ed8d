#!/bin/bash
# Usage: run.sh OUTDIR ID...
set -u
if [ $# -lt 2 ]; then
    echo "usage: $0 OUTDIR ID..." >&2
    exit 2
fi
out=$1
shift
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
table=$root/dv/mutants/table.tsv
for tool in git python3 eqy sby yosys; do
    command -v "$tool" >/dev/null 2>&1 || { echo "FAIL eqy: $tool not found"; exit 1; }
done
mkdir -p "$out"
out=$(cd "$out" && pwd)

status=0
for id in "$@"; do
    dir=$out/$id
    rm -rf "$dir"
    mkdir -p "$dir"
    # one script per row, and one more per variant (ID_variant.eqy)
    scripts=$(ls "$here/$id.eqy" "$here/${id}"_*.eqy 2>/dev/null)
    if [ ! -f "$here/$id.eqy" ]; then
        echo "FAIL eqy-$id (no script)"
        status=1
        continue
    fi
    row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
    if [ -z "$row" ]; then
        echo "FAIL eqy-$id (no table row)"
        status=1
        continue
    fi
    IFS=$'\t' read -r _ file line old new _ <<< "$row"

    # GOLD AND GATE TREES
    # gold is the committed tree, gate the same tree with the row applied
    git -C "$root" archive HEAD rtl | tar -x -C "$dir" && mv "$dir/rtl" "$dir/gold"
    git -C "$root" rev-parse --short HEAD > "$dir/commit"
    cp -a "$dir/gold" "$dir/gate"
    if ! python3 "$root/dv/mutants/mutate.py" apply "$dir" "gate/${file#rtl/}" "$line" "$old" "$new" > "$dir/apply.log"; then
        echo "FAIL eqy-$id (line not found)"
        status=1
        continue
    fi
    if cmp -s "$dir/gold/${file#rtl/}" "$dir/gate/${file#rtl/}"; then
        echo "FAIL eqy-$id (gate equals gold)"
        status=1
        continue
    fi

    # PROOF
    # Only a proved run passes; a failed, unknown or timed-out partition fails.
    for script in $scripts; do
        name=$(basename "$script" .eqy)
        (cd "$dir" && timeout "${EQY_TIMEOUT:-3600}" eqy -j "${JOBS:-4}" -f "$script" -d "work_$name") > "$dir/$name.log" 2>&1
        code=$?
        if [ $code -eq 0 ] && [ -f "$dir/work_$name/PASS" ] && grep -q "Successfully proved designs equivalent" "$dir/$name.log"; then
            echo "PASS eqy-$name (commit $(cat "$dir/commit"))"
        else
            echo "FAIL eqy-$name (exit $code, see $dir/$name.log)"
            tail -5 "$dir/$name.log" | sed 's/^/    /'
            status=1
        fi
    done
done
exit $status
