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

rtl="$root/rtl/core/alp_rcache.v $root/rtl/core/alp_redir_act.v $root/rtl/core/alp_rcache_use.v $root/rtl/core/alp_rcache_victim.v"
rtl="$rtl $root/rtl/core/alp_rcache_lookup.v $root/rtl/core/alp_rcache_fill.v $root/rtl/core/alp_rcache_insert.v"
sva="$root/rtl/sva/alp_rcache_sva.sv $root/rtl/sva/alp_rcache_bind.sv"
# Both classes build and run side by side; their results are printed in order.
run_class() {
    local class=$1 is_fp=0 obj rc
    [ "$class" = fp ] && is_fp=1
    obj="$out/obj_${build}_${class}"
    # Loops are unrolled up to eight passes only. Fully unrolled, the per-tag
    # use counters of the large build gave 83 MB of C++ per class and 12 CPU
    # minutes of compile, against 18 MB and under 3 minutes, for 15 s more
    # run time.
    if ! verilator --cc --exe --build --assert ${UNIT_VFLAGS:-} -j 2 --unroll-count 8 \
        +incdir+"$root/rtl/$build" +incdir+"$root/rtl/include" -GIS_FP=$is_fp --top-module alp_rcache \
        -Mdir "$obj" -o tb_rcache \
        -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
        -CFLAGS "-std=c++17 -I$here -I$root/dv/unit/common -DTB_LARGE=$large -DTB_FP=$is_fp" \
        $rtl $sva "$here/tb_rcache.cpp" > "$out/build_${class}.log" 2>&1; then
        tail -20 "$out/build_${class}.log"
        echo "FAIL ${build}_${class}_build (see $out/build_${class}.log)"
        return 1
    fi
    timeout 600 "$obj/tb_rcache" > "$out/run_${class}.log" 2>&1
    rc=$?
    cat "$out/run_${class}.log"
    if [ $rc -eq 124 ]; then
        echo "FAIL ${build}_${class}_run (time-out)"
    fi
    if ! grep -q '^PASS ' "$out/run_${class}.log" && ! grep -q '^FAIL ' "$out/run_${class}.log"; then
        echo "FAIL ${build}_${class}_run (no result, exit $rc)"
        return 1
    fi
    return $rc
}

run_class int > "$out/int.out" 2>&1 &
int_pid=$!
run_class fp > "$out/fp.out" 2>&1 &
fp_pid=$!
status=0
wait $int_pid || status=1
wait $fp_pid || status=1
cat "$out/int.out" "$out/fp.out"
exit $status
