#!/bin/bash
# Usage: gen_streams.sh OUTDIR
set -u

if [ $# -ne 1 ]; then
    echo "usage: $0 OUTDIR" >&2
    exit 2
fi
out=$1
here=$(cd "$(dirname "$0")" && pwd)
programs=$(cd "$here/../tests/cases/programs" && pwd)
convert="python3 $here/spike2uops.py"
mkdir -p "$out" || exit 1

# TOOLS
cross=riscv64-unknown-elf
for tool in $cross-gcc $cross-nm dtc python3; do
    if ! command -v "$tool" >/dev/null 2>&1; then
        echo "FAIL: $tool not found (Debian packages gcc-riscv64-unknown-elf, device-tree-compiler)" >&2
        exit 1
    fi
done
spike=${SPIKE:-}
if [ -z "$spike" ]; then
    spike=$(python3 -c 'import os, riscv; print(os.path.join(os.path.dirname(riscv.__file__), "data", "bin", "spike"))' 2>/dev/null)
fi
if [ -z "$spike" ] || [ ! -x "$spike" ]; then
    echo "FAIL: spike binary not found (Python package spike, riscv/data/bin/spike)" >&2
    exit 1
fi

# DECODER CHECK
if ! $convert --selftest; then
    echo "FAIL: decoder self-test" >&2
    exit 1
fi

# PROGRAMS
cflags="-march=rv64gc -mabi=lp64d -O2 -mcmodel=medany -ffreestanding -fno-math-errno -nostdlib -nostartfiles"
passed=0
failed=0
for source in "$programs"/*.c "$programs"/*.S; do
    name=$(basename "$source")
    name=${name%.*}
    [ "$name" = crt0 ] && continue
    elf=$out/$name.elf
    log=$out/$name.log
    status=ok

    if ! $cross-gcc $cflags -T "$programs/link.ld" -Wl,--no-warn-rwx-segments \
        "$programs/crt0.S" "$source" -lgcc -o "$elf" 2>"$out/$name.cc.log"; then
        status="compile error (see $out/$name.cc.log)"
    else
        tohost=$($cross-nm "$elf" | awk '$3 == "tohost" { print $1 }')
        timeout 120 "$spike" --isa=rv64gc --log-commits -l --instructions=2000000 \
            --log="$log" "$elf" >"$out/$name.spike.out" 2>&1
        code=$?
        if [ $code -ne 0 ]; then
            status="spike exit code $code (see $out/$name.spike.out)"
        elif [ -z "$tohost" ]; then
            status="no tohost symbol"
        elif ! $convert "$log" "$out/$name.uops" --tohost "$tohost" >"$out/$name.conv.log" 2>&1; then
            status="conversion: $(tail -1 "$out/$name.conv.log")"
        fi
    fi

    if [ "$status" = ok ]; then
        uops=$(grep -c -v '^#' "$out/$name.uops")
        echo "PASS $name: $uops micro-ops"
        passed=$((passed + 1))
    else
        echo "FAIL $name: $status"
        failed=$((failed + 1))
    fi
done

echo "streams: $passed passed, $failed failed"
[ $failed -eq 0 ] && [ $passed -gt 0 ]
