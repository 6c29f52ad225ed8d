#!/bin/sh
# Table of synthesis summaries: tools/synth_table.sh TABLE SUMMARY...
# A run passes when its setup slack is not negative with ideal clocks and by
# the layout estimate. A missing summary or field fails the table.
table=$1
shift
status=0
{
    printf '%-22s %8s %10s %9s %9s %-6s %s\n' run cells area_um2 wns_ps est_ps result \
        "worst path (ideal clocks) | worst path (layout estimate)"
    for summary in "$@"; do
        run=$(basename "$(dirname "$summary")")
        if [ ! -f "$summary" ]; then
            printf '%-22s missing summary\n' "$run"
            status=1
            continue
        fi
        awk -v run="$run" '
            { field[$1] = $2 }
            END {
                split("cells area_um2 setup_worst_slack_ps estimate_slack_ps setup_worst_start setup_worst_end estimate_start estimate_end", names, " ")
                for (i = 1; i <= 8; i++) {
                    if (!(names[i] in field) || field[names[i]] == "") {
                        printf "%-22s missing %s\n", run, names[i]
                        exit 1
                    }
                }
                wns = field["setup_worst_slack_ps"] + 0
                est = field["estimate_slack_ps"] + 0
                result = (wns >= 0 && est >= 0) ? "PASS" : "FAIL"
                printf "%-22s %8d %10.1f %9.1f %9.1f %-6s %s -> %s | %s -> %s\n", run,
                    field["cells"], field["area_um2"], wns, est, result,
                    field["setup_worst_start"], field["setup_worst_end"],
                    field["estimate_start"], field["estimate_end"]
                exit (result == "PASS") ? 0 : 2
            }' "$summary" || status=1
    done
} > "$table"
cat "$table"
exit $status
