#!/bin/bash
# Usage: run.sh OUTDIR ID...   (an ID is a table row or a row of variants.tsv)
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
variants=$here/variants.tsv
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

    # A variant applies its own fault under the script of the row it checks,
    # and passes only when that script finds the two designs unequal.
    variant=$(awk -F'\t' -v id="$id" '$1 == id' "$variants" 2>/dev/null)
    if [ -n "$variant" ]; then
        IFS=$'\t' read -r _ script_id file old new _ <<< "$variant"
        # a variant names no line, so its text must be on exactly one
        line=-
        expect=fail
    else
        script_id=$id
        row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
        if [ -z "$row" ]; then
            echo "FAIL eqy-$id (no table row or variant)"
            status=1
            continue
        fi
        IFS=$'\t' read -r _ file line old new _ <<< "$row"
        expect=pass
    fi
    # One script per row, and one more per build or class (ID_NAME.eqy). A
    # row may instead have a miter proof of its own, a yosys script (ID.ys)
    # or a SymbiYosys file (ID.sby). A row also runs the SymbiYosys checks of
    # its proof's start or of its other class (ID_NAME.sby), and a variant of
    # such a check names it as its script.
    scripts=$(ls "$here/$script_id".eqy "$here/${script_id}"_*.eqy "$here/$script_id".ys "$here/$script_id".sby 2>/dev/null)
    if [ $expect = pass ]; then
        scripts=$(ls $scripts "$here/${script_id}"_*.sby 2>/dev/null)
    fi
    if [ -z "$scripts" ]; then
        echo "FAIL eqy-$id (no script $script_id.eqy, $script_id.ys or $script_id.sby)"
        status=1
        continue
    fi

    # GOLD AND GATE TREES
    # gold is the committed tree, gate the same tree with the fault applied
    git -C "$root" archive HEAD rtl | tar -x -C "$dir" && mv "$dir/rtl" "$dir/gold"
    git -C "$root" rev-parse --short HEAD > "$dir/commit"

    # Both copies declare their functions automatic before the fault goes
    # in. The reader keeps the variables of a static function as signals of
    # the module, so a function called from two blocks (count_ones of RN1)
    # gets two drivers. Every function of the RTL is combinational and
    # writes its variables before reading them, so the lifetime changes no
    # result of the simulator.
    functions=$(cat "$dir"/gold/core/*.v | grep -c '^ *function ')
    sed -i -E 's/^( *)function (\[|[a-z_])/\1function automatic \2/' "$dir"/gold/core/*.v
    sed -i -E 's/^( *)function automatic automatic /\1function automatic /' "$dir"/gold/core/*.v
    if [ "$(cat "$dir"/gold/core/*.v | grep -c '^ *function automatic ')" -ne "$functions" ]; then
        echo "FAIL eqy-$id (not every function could be made automatic)"
        status=1
        continue
    fi
    cp -a "$dir/gold" "$dir/gate"
    if ! python3 "$root/dv/mutants/mutate.py" apply "$dir" "gate/${file#rtl/}" "$line" "$old" "$new" > "$dir/apply.log"; then
        echo "FAIL eqy-$id ($(head -1 "$dir/apply.log"))"
        status=1
        continue
    fi
    if cmp -s "$dir/gold/${file#rtl/}" "$dir/gate/${file#rtl/}"; then
        echo "FAIL eqy-$id (gate equals gold)"
        status=1
        continue
    fi

    # PROOF
    # Only a proved run passes a row; a failed, unknown or timed-out
    # partition fails it. A variant passes only on a failed partition, which
    # shows that the script can find a difference.
    # The miter proofs at reduced sizes use the small build with 2-bit tags.
    for tree in gold gate; do
        mkdir -p "$dir/$tree/reduced"
        sed -e 's/^localparam TAG_W *= *[0-9]*;/localparam TAG_W           = 2;/' \
            -e 's/^localparam TAG_SPACE *= *[0-9]*;.*/localparam TAG_SPACE       = 4;/' \
            "$dir/$tree/small/alp_cfg.vh" > "$dir/$tree/reduced/alp_cfg.vh"
    done
    if ! grep -q '^localparam TAG_W           = 2;' "$dir/gold/reduced/alp_cfg.vh" ||
        ! grep -q '^localparam TAG_SPACE       = 4;' "$dir/gold/reduced/alp_cfg.vh"; then
        echo "FAIL eqy-$id (reduced build not derived from the small build)"
        status=1
        continue
    fi

    for script in $scripts; do
        kind=${script##*.}
        name=$(basename "$script" ."$kind")
        label=$id
        [ "$name" != "$script_id" ] && label="$id${name#"$script_id"}"
        proved=0
        unequal=0
        case $kind in
            eqy)
                (cd "$dir" && timeout "${EQY_TIMEOUT:-3600}" eqy -j "${JOBS:-$(nproc)}" -f "$script" -d "work_$name") > "$dir/$name.log" 2>&1
                code=$?
                if [ $code -eq 0 ] && [ -f "$dir/work_$name/PASS" ] && grep -q "Successfully proved designs equivalent" "$dir/$name.log"; then
                    proved=1
                fi
                if grep -q "partitions not equivalent" "$dir/$name.log"; then
                    unequal=1
                fi
                ;;
            ys)
                (cd "$dir" && timeout "${EQY_TIMEOUT:-3600}" yosys -q -l "$name.log" -s "$script") > "$dir/$name.out" 2>&1
                code=$?
                if [ $code -eq 0 ] && grep -q "SAT proof finished - no model found: SUCCESS" "$dir/$name.log"; then
                    proved=1
                fi
                if grep -q "SAT proof finished - model found: FAIL" "$dir/$name.log"; then
                    unequal=1
                fi
                ;;
            sby)
                cp "$script" "$dir/$name.sby"
                # every Verilog file of the row, since its scripts may share one
                cp "$here/${script_id%%_*}"*.sv "$dir/" 2>/dev/null
                (cd "$dir" && timeout "${EQY_TIMEOUT:-3600}" sby -f "$name.sby" -d "work_$name") > "$dir/$name.log" 2>&1
                code=$?
                if [ $code -eq 0 ] && grep -q "DONE (PASS, rc=0)" "$dir/$name.log"; then
                    proved=1
                fi
                if grep -q "DONE (FAIL" "$dir/$name.log"; then
                    unequal=1
                fi
                ;;
        esac
        if [ $expect = pass ] && [ $proved -eq 1 ]; then
            echo "PASS eqy-$label proved (commit $(cat "$dir/commit"))"
        elif [ $expect = fail ] && [ $unequal -eq 1 ]; then
            echo "PASS eqy-$label found unequal as expected (commit $(cat "$dir/commit"))"
            grep -E "partitions not equivalent|model found: FAIL|Assert failed|DONE \(FAIL" "$dir/$name.log" | head -3 | sed 's/^/    /'
        else
            echo "FAIL eqy-$label (exit $code, see $dir/$name.log)"
            tail -5 "$dir/$name.log" | sed 's/^/    /'
            status=1
        fi
    done
done
exit $status
