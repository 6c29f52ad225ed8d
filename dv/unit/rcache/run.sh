#!/usr/bin/env bash
# Builds and runs the register cache unit testbench: run.sh BUILD OUTDIR
set -u
build=${1:?usage: run.sh large|small OUTDIR}
out=${2:?usage: run.sh large|small OUTDIR}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
case "$build" in
    large) large=1 ;;
    small) large=0 ;;
    *) echo "FAIL ${build}_build (unknown build)"; exit 1 ;;
esac
mkdir -p "$out"
out=$(cd "$out" && pwd)

rtl="$root/rtl/core/alp_rcache.v $root/rtl/core/alp_rcache_use.v $root/rtl/core/alp_rcache_victim.v"
sva="$root/rtl/sva/alp_rcache_sva.sv $root/rtl/sva/alp_rcache_bind.sv"
status=0

for class in int fp; do
    if [ "$class" = fp ]; then is_fp=1; else is_fp=0; fi
    obj="$out/obj_${build}_${class}"
    if ! verilator --cc --exe --build --assert ${UNIT_VFLAGS:-} -j 2 \
        +incdir+"$root/rtl/$build" -GIS_FP=$is_fp --top-module alp_rcache \
        -Mdir "$obj" -o tb_rcache \
        -CFLAGS "-O1 -std=c++17 -I$here -DTB_LARGE=$large -DTB_FP=$is_fp" \
        $rtl $sva "$here/tb_rcache.cpp" > "$out/build_${class}.log" 2>&1; then
        tail -20 "$out/build_${class}.log"
        echo "FAIL ${build}_${class}_build (see $out/build_${class}.log)"
        status=1
        continue
    fi
    timeout 600 "$obj/tb_rcache" > "$out/run_${class}.log" 2>&1
    rc=$?
    cat "$out/run_${class}.log"
    if [ $rc -eq 124 ]; then
        echo "FAIL ${build}_${class}_run (time-out)"
    fi
    if [ $rc -ne 0 ]; then
        status=1
    fi
    if ! grep -q '^PASS ' "$out/run_${class}.log" && ! grep -q '^FAIL ' "$out/run_${class}.log"; then
        echo "FAIL ${build}_${class}_run (no result, exit $rc)"
        status=1
    fi
done
exit $status
