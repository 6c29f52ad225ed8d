#!/usr/bin/env bash
set -u
build=${1:?usage: run.sh large|small OUTDIR}
out=${2:?usage: run.sh large|small OUTDIR}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
case "$build" in
    large) large=1 ;;
    small) large=0 ;;
    *) echo "FAIL ckpt_${build}_build (unknown build)"; exit 1 ;;
esac
mkdir -p "$out"
out=$(cd "$out" && pwd)

# BUILD
if ! verilator --cc --exe --build --assert ${UNIT_VFLAGS:-} -j 2 \
    --x-assign unique --x-initial unique \
    +incdir+"$root/rtl/$build" --top-module alp_ckpt \
    -Mdir "$out/obj" -o tb_ckpt \
    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
    -CFLAGS "-std=c++17 -I$here -I$root/dv/unit/common -DTB_LARGE=$large" \
    "$root/rtl/core/alp_ckpt.v" "$root/rtl/core/alp_redir_act.v" "$root/rtl/sva/alp_ckpt_sva.sv" "$root/rtl/sva/alp_ckpt_bind.sv" \
    "$here/tb_ckpt.cpp" > "$out/build.log" 2>&1; then
    tail -20 "$out/build.log"
    echo "FAIL ckpt_${build}_build (see $out/build.log)"
    exit 1
fi

# CASES
# Both-thread redirects need two threads, so the one-thread build skips them.
cases="dr2_race reserve_rule mispredict_other_reserves resolve_mispredict_same two_resolutions
errors walk_commits flush_during_walk reset_mid reserved_kind mispredict_not_live"
if [ "$build" = large ]; then
    cases="$cases both_redirect"
fi

status=0
run_one() {
    name=$1
    seed=$2
    label=ckpt_${build}_${name}_s$seed
    timeout 600 "$out/obj/tb_ckpt" --case "$name" --seed "$seed" \
        +verilator+rand+reset+2 +verilator+seed+"$seed" > "$out/$label.log" 2>&1
    rc=$?
    if [ $rc -eq 0 ] && grep -q "mismatches 0$" "$out/$label.log"; then
        echo "PASS $label"
    else
        [ $rc -eq 124 ] && echo "    time-out"
        echo "FAIL $label"
        head -n 25 "$out/$label.log" | sed 's/^/    /'
        status=1
    fi
}
for c in $cases; do
    for s in 1 2; do
        run_one "$c" "$s"
    done
done
for s in 1 2 3 4; do
    run_one random "$s"
done
exit $status
