#!/usr/bin/env bash
set -u
build=${1:?build (large or small)}
out=${2:?output folder}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
mkdir -p "$out"
out=$(cd "$out" && pwd)

case "$build" in
    large) define="" ;;
    small) define="-DALP_SMALL" ;;
    *) echo "FAIL build-$build"; exit 1 ;;
esac

# BUILD
if ! verilator --cc --exe --build --assert ${UNIT_VFLAGS:-} -j 2 \
    +incdir+"$root/rtl/$build" --top-module tb_rename \
    -Mdir "$out/obj" -o "$out/tb_rename" \
    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
    -CFLAGS "-std=c++17 -I$root/dv/unit/common $define" \
    "$here/tb_rename.v" \
    "$root"/rtl/core/alp_rename*.v "$root/rtl/core/alp_redir_act.v" "$root/rtl/core/alp_share.v" "$root/rtl/core/alp_ckpt.v" \
    "$root"/rtl/sva/alp_rename_sva.sv "$root"/rtl/sva/alp_rename_bind.sv \
    "$here/tb_rename.cpp" > "$out/build.log" 2>&1; then
    tail -30 "$out/build.log"
    echo "FAIL build-$build"
    exit 1
fi

# RUN
cases="dr1_back_to_back dr2_ckpt_credit dr5_move_saturate dr5_move_saturate_mispredict
dr15_move_chain dr15_move_chain_mispredict dr15_move_chain_release
walk_other_thread long_miss_ckpt_hold credit_backpressure reset_mid_traffic
throughput_one_thread throughput_two_threads"
failed=0
run_one() {
    name=$1
    seed=$2
    label=$3
    if timeout 600 "$out/tb_rename" --case "$name" --seed "$seed" > "$out/$label.log" 2>&1; then
        echo "PASS $label"
    else
        echo "FAIL $label"
        failed=1
    fi
}
for c in $cases; do
    run_one "$c" 1 "$c"
done
run_one moves_both_classes 1 moves_both_classes
run_one dr47_chain_on_failed_move 1 dr47_chain_on_failed_move
run_one stray_redirect_rn2 1 stray_redirect_rn2
if [ "$build" = large ]; then
    run_one pick_alternate 1 pick_alternate
    run_one pick_alternate 2 pick_alternate_seed2
    run_one ckpt_wait_other_thread 1 ckpt_wait_other_thread
    run_one ckpt_wait_other_thread 2 ckpt_wait_other_thread_seed2
    run_one ckpt_turn_credit 1 ckpt_turn_credit
    run_one ckpt_cover_freed 1 ckpt_cover_freed
fi
run_one dr1_back_to_back 6 dr1_back_to_back_seed6
for s in 1 2 3 4; do
    run_one random "$s" "random_seed$s"
done
exit $failed
