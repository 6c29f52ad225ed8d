#!/usr/bin/env bash
set -u
build=${1:?usage: run.sh BUILD OUTDIR}
out=${2:?usage: run.sh BUILD OUTDIR}
root=$(cd "$(dirname "$0")/../../.." && pwd)
case $build in
    large) large=1 ;;
    small) large=0 ;;
    *) echo "FAIL build-$build (unknown build)"; exit 1 ;;
esac
mkdir -p "$out"
out=$(cd "$out" && pwd)
cd "$root"

SOURCES="rtl/core/alp_rdarb.v rtl/core/alp_redir_act.v rtl/core/alp_rdarb_grant.v rtl/core/alp_rdarb_select.v
         rtl/sva/alp_rdarb_sva.sv rtl/sva/alp_rdarb_bind.sv"
COMMON="dv/unit/rdarb/run_cases.txt"
failed=0

# RDARB_CLASSES narrows the run to some classes, RDARB_CASES to some cases.
for class in ${RDARB_CLASSES:-int fp}; do
    fp=0
    [ "$class" = fp ] && fp=1
    obj="$out/obj_$class"
    if ! verilator --cc --exe --build --assert ${UNIT_VFLAGS:-} -Wno-fatal -j 2 \
        +incdir+rtl/$build --top-module alp_rdarb -GIS_FP=$fp \
        -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
        -CFLAGS "-std=c++17 -I$root/dv/unit/common -DTB_LARGE=$large -DTB_FP=$fp" \
        --Mdir "$obj" -o tb_rdarb \
        $SOURCES dv/unit/rdarb/tb_rdarb.cpp > "$out/build_$class.log" 2>&1; then
        tail -30 "$out/build_$class.log"
        echo "FAIL ${class}_build (see $out/build_$class.log)"
        failed=1
        continue
    fi
    while read -r classes case_name seed; do
        case $classes in \#*|"") continue ;; esac
        case ",$classes," in *",$class,"*) ;; *) continue ;; esac
        case " ${RDARB_CASES:-$case_name} " in *" $case_name "*) ;; *) continue ;; esac
        name="${class}_${case_name}_s${seed}"
        log="$out/$name.log"
        timeout 600 "$obj/tb_rdarb" "$case_name" "$seed" > "$log" 2>&1
        rc=$?
        verdict=$(grep -E '^(PASS|FAIL) ' "$log" | head -1 | awk '{print $1}')
        if [ "$rc" -eq 0 ] && [ "$verdict" = PASS ]; then
            echo "PASS $name"
        else
            echo "FAIL $name (exit $rc; see $log)"
            grep -m 5 -E 'Assertion|cycle|Error' "$log"
            failed=1
        fi
    done < "$COMMON"
done
exit $failed
