#!/bin/sh
# Table of synthesis summaries: tools/synth_table.sh TABLE SUMMARY...
# A run passes when its setup slack by the layout estimate is not negative.
# The slack with ideal clocks is printed beside it, and every run where it is
# negative is listed again below the table with its path. A missing summary
# or field fails the table.
table=$1
shift
status=0
{
    printf '%-22s %8s %10s %9s %9s %-6s %s\n' run cells area_um2 est_ps ideal_ps result \
        "worst path (layout estimate) | worst path (ideal clocks)"
    ideal_misses=""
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
                result = (est >= 0) ? "PASS" : "FAIL"
                printf "%-22s %8d %10.1f %9.1f %9.1f %-6s %s -> %s | %s -> %s\n", run,
                    field["cells"], field["area_um2"], est, wns, result,
                    field["estimate_start"], field["estimate_end"],
                    field["setup_worst_start"], field["setup_worst_end"]
                exit (result == "PASS") ? 0 : 2
            }' "$summary" || status=1
        miss=$(awk '$1 == "setup_worst_slack_ps" && $2 + 0 < 0 { print $2 }' "$summary")
        if [ -n "$miss" ]; then
            ideal_misses="$ideal_misses$(printf '%s %s ps: %s -> %s' "$run" "$miss" \
                "$(awk '$1 == "setup_worst_start" { print $2 }' "$summary")" \
                "$(awk '$1 == "setup_worst_end" { print $2 }' "$summary")")
"
        fi
    done
    if [ -n "$ideal_misses" ]; then
        printf '\nNegative slack with ideal clocks (not a failure):\n%s' "$ideal_misses"
    else
        printf '\nNo negative slack with ideal clocks.\n'
    fi
} > "$table"
cat "$table"
exit $status
