#!/usr/bin/env bash
# Builds the writeback unit testbench for one build and runs every case on both classes.
set -u

if [ $# -ne 2 ]; then
    echo "usage: $0 large|small OUTDIR" >&2
    exit 2
fi
build=$1
outdir=$2
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)

# Sizes per build and class, from the build tables
case $build in
    large) banks=8; bank_w=3; rl=8; int_regs=36; int_wb=6; int_ops=12; fp_wb=3; fp_ops=6 ;;
    small) banks=4; bank_w=2; rl=4; int_regs=40; int_wb=3; int_ops=6; fp_wb=2; fp_ops=3 ;;
    *) echo "unknown build $build" >&2; exit 2 ;;
esac

cases="random_mix one_bank_flood closed_bank_then_open waking_bank free_queued reset_mid_traffic first_cycle_after_reset write_unpowered"
seeds="11 29"
failures=0
mkdir -p "$outdir"

for class in int fp; do
    if [ $class = int ]; then
        is_fp=0; regs=$int_regs; wb=$int_wb; ops=$int_ops
    else
        is_fp=1; regs=32; wb=$fp_wb; ops=$fp_ops
    fi
    obj="$outdir/${build}_${class}"
    defines="-DCFG_NUM_BANKS=$banks -DCFG_BANK_W=$bank_w -DCFG_BANK_REGS=$regs"
    defines="$defines -DCFG_WB_PORTS=$wb -DCFG_OPNDS=$ops -DCFG_RL_SLOTS=$rl"
    if ! verilator --cc --exe --build --assert ${UNIT_VFLAGS:-} -j 2 \
        --x-assign unique --x-initial unique \
        -Wno-fatal -Wno-lint -Wno-style \
        -GIS_FP=$is_fp +incdir+"$root/rtl/$build" \
        --top-module wbuf_harness -Mdir "$obj" -o tb_wbuf \
        -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
        -CFLAGS "-I$root/dv/unit/common $defines" \
        "$root/rtl/core/alp_wbuf.v" "$root/rtl/core/alp_wbuf_queue.v" \
        "$root/rtl/core/alp_regfile.v" "$root/rtl/core/alp_ram_2r2w.v" \
        "$root/rtl/core/alp_clkgate.v" \
        "$root/rtl/sva/alp_wbuf_sva.sv" "$root/rtl/sva/alp_wbuf_bind.sv" \
        "$root/rtl/sva/alp_regfile_sva.sv" "$root/rtl/sva/alp_regfile_bind.sv" \
        "$here/wbuf_harness.v" "$here/tb_wbuf.cpp" > "$obj.build.log" 2>&1; then
        echo "FAIL ${build}_${class}_build (see $obj.build.log)"
        failures=$((failures + 1))
        continue
    fi
    for name in $cases; do
        for seed in $seeds; do
            test="${build}_${class}_${name}_${seed}"
            if "$obj/tb_wbuf" "$name" "$seed" > "$outdir/$test.log" 2>&1; then
                echo "PASS $test"
            else
                echo "FAIL $test"
                failures=$((failures + 1))
            fi
        done
    done
done

[ $failures -eq 0 ]
