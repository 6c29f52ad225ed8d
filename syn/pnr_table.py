#!/usr/bin/env python3
"""Prints one row per layout run and one line per equivalence proof, and fails on a failing or unreadable run."""
import json
import pathlib
import re
import sys

COLUMNS = ["run", "cells", "area_um2", "util_%", "setup_WC", "hold_WC",
           "setup_BC", "hold_BC", "skewS_WC", "skewH_WC", "skewS_BC", "skewH_BC",
           "recov_WC", "remov_WC", "recov_BC", "remov_BC", "drc", "antenna", "unrouted",
           "slew", "cap", "fanout", "equiv", "result"]
SLACKS = ["setup_WC", "hold_WC", "setup_BC", "hold_BC", "recov_WC", "remov_WC", "recov_BC", "remov_BC"]


class ReportError(Exception):
    pass


def read_json(path, keys):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    try:
        data = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}")
    missing = [key for key in keys if key not in data]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return data


def read_corners(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    values = {}
    negative = set()
    for line in path.read_text().splitlines():
        match = re.fullmatch(r"(setup_ws|hold_ws|skew_setup|skew_hold|recovery_ws|removal_ws) (WC|BC) (-?[0-9.]+)", line)
        if match:
            values[f"{match[1]} {match[2]}"] = float(match[3])
            # A slack rounded to -0.0 is still negative
            if match[3].startswith("-"):
                negative.add(f"{match[1]} {match[2]}")
            continue
        match = re.fullmatch(r"unrouted_nets (\d+)", line)
        if match:
            values["unrouted"] = int(match[1])
            continue
        raise ReportError(f"{path}: unparsed line '{line}'")
    wanted = ["setup_ws WC", "hold_ws WC", "setup_ws BC", "hold_ws BC", "skew_setup WC",
              "skew_hold WC", "skew_setup BC", "skew_hold BC", "recovery_ws WC", "removal_ws WC",
              "recovery_ws BC", "removal_ws BC", "unrouted"]
    missing = [key for key in wanted if key not in values]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    values["negative"] = negative
    return values


def read_equivalence(path):
    """One result per proof folder below eq/: name, result, wall time, peak memory, port bits cut, start and claim."""
    if not path.is_dir():
        raise ReportError(f"{path}: missing")
    proofs = []
    for proof in sorted(item for item in path.iterdir() if item.is_dir()):
        result = proof / "result.txt"
        if not result.is_file():
            proofs.append((proof.name, "not run", "-", "-", "-", "-", "-"))
            continue
        match = re.fullmatch(r"exit (\d+)", result.read_text().strip())
        measure = re.fullmatch(r"wall_s (\d+)\npeak_rss_gb ([0-9.]+)",
                               (proof / "measure.txt").read_text().strip()
                               if (proof / "measure.txt").is_file() else "")
        if not match or not measure:
            raise ReportError(f"{proof}: unparsed result or measure")
        if not (proof / "cut.txt").is_file():
            raise ReportError(f"{proof}: no list of cut port bits")
        cut = len((proof / "cut.txt").read_text().splitlines())
        job = proof / "job.yaml"
        if not job.is_file():
            raise ReportError(f"{proof}: no job file")
        job_text = job.read_text()
        start = "reset" if re.search(r"^reset:", job_text, re.M) else "power-up"
        settings = [re.search(rf"^{key}: (\S+)$", job_text, re.M) for key in ("mode", "golden_x")]
        if not all(settings):
            raise ReportError(f"{job}: no mode or golden_x line")
        claim = f"mode {settings[0][1]} golden_x {settings[1][1]}"
        proofs.append((proof.name, "PASS" if match[1] == "0" else f"exit{match[1]}",
                       measure[1], measure[2], cut, start, claim))
    if not proofs:
        raise ReportError(f"{path}: no proof")
    return proofs


def read_run(run_dir):
    proofs = read_equivalence(run_dir / "eq")
    passed_proofs = sum(proof[1] == "PASS" for proof in proofs)
    equivalence = "PASS" if passed_proofs == len(proofs) else f"{passed_proofs}/{len(proofs)}"
    run_dir = run_dir / "flow"
    logs = list((run_dir / "logs" / "asap7").glob("*/base"))
    reports = list((run_dir / "reports" / "asap7").glob("*/base"))
    if len(logs) != 1 or len(reports) != 1:
        raise ReportError(f"{run_dir}: expected one layout, found {len(logs)} log and {len(reports)} report folders")
    finish = read_json(logs[0] / "6_report.json", [
        "finish__design__instance__count__stdcell",
        "finish__design__instance__area__stdcell",
        "finish__design__instance__utilization",
        "finish__timing__drv__max_slew",
        "finish__timing__drv__max_cap",
        "finish__timing__drv__max_fanout"])
    route = read_json(logs[0] / "5_2_route.json", [
        "detailedroute__route__drc_errors",
        "detailedroute__route__drc_errors_not_counted",
        "detailedroute__antenna__violating__nets",
        "detailedroute__antenna__violating__pins"])
    corners = read_corners(reports[0] / "pnr_corners.rpt")
    row = {
        "cells": int(finish["finish__design__instance__count__stdcell"]),
        "area_um2": float(finish["finish__design__instance__area__stdcell"]),
        "util_%": 100.0 * float(finish["finish__design__instance__utilization"]),
        "setup_WC": corners["setup_ws WC"],
        "hold_WC": corners["hold_ws WC"],
        "setup_BC": corners["setup_ws BC"],
        "hold_BC": corners["hold_ws BC"],
        "skewS_WC": corners["skew_setup WC"],
        "skewH_WC": corners["skew_hold WC"],
        "skewS_BC": corners["skew_setup BC"],
        "skewH_BC": corners["skew_hold BC"],
        "recov_WC": corners["recovery_ws WC"],
        "remov_WC": corners["removal_ws WC"],
        "recov_BC": corners["recovery_ws BC"],
        "remov_BC": corners["removal_ws BC"],
        "drc": int(route["detailedroute__route__drc_errors"])
               + int(route["detailedroute__route__drc_errors_not_counted"]),
        "antenna": int(route["detailedroute__antenna__violating__nets"])
                   + int(route["detailedroute__antenna__violating__pins"]),
        "unrouted": corners["unrouted"],
        "slew": int(finish["finish__timing__drv__max_slew"]),
        "cap": int(finish["finish__timing__drv__max_cap"]),
        "fanout": int(finish["finish__timing__drv__max_fanout"]),
        "equiv": equivalence,
        "proofs": proofs,
    }
    names = dict(zip(SLACKS, ["setup_ws WC", "hold_ws WC", "setup_ws BC", "hold_ws BC",
                              "recovery_ws WC", "removal_ws WC", "recovery_ws BC", "removal_ws BC"]))
    passed = (all(row[column] >= 0 and names[column] not in corners["negative"] for column in SLACKS)
              and all(row[column] == 0 for column in ["drc", "antenna", "unrouted", "slew", "cap", "fanout"])
              and equivalence == "PASS")
    row["result"] = "PASS" if passed else "FAIL"
    return row


def read_borders(path, builds):
    """Result of the border check per build, from its report."""
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    results = {}
    errors = 0
    for line in path.read_text().splitlines():
        match = re.match(r"(PASS|FAIL) borders (\w+)", line)
        if match:
            results[match[2]] = match[1]
        elif line.startswith("ERROR"):
            errors += 1
    # An error of the check outside a build's lines fails every build
    if errors:
        results = {build: "FAIL" for build in results}
    missing = [build for build in builds if build not in results]
    if missing:
        raise ReportError(f"{path}: no result for {', '.join(missing)}")
    return results


def main():
    if len(sys.argv) < 6 or "--" not in sys.argv:
        sys.exit("usage: pnr_table.py TABLE COMMIT BORDERS BUILD... -- RUN_DIR... (each with flow/ and eq/ below it)")
    split = sys.argv.index("--")
    table_path, commit, borders = sys.argv[1], sys.argv[2], pathlib.Path(sys.argv[3])
    builds, runs = sys.argv[4:split], sys.argv[split + 1:]
    if not builds or not runs:
        sys.exit("usage: pnr_table.py TABLE COMMIT BORDERS BUILD... -- RUN_DIR...")
    status = 0
    lines = [f"commit {commit}"]
    try:
        for build, result in sorted(read_borders(borders, builds).items()):
            lines.append(f"borders {build} {result}")
            if result != "PASS":
                status = 1
    except ReportError as error:
        print(f"ERROR {error}", file=sys.stderr)
        lines.append("borders NOREPORT")
        status = 1
    widths = [20] + [10] * (len(COLUMNS) - 1)
    proof_lines = []
    lines.append(" ".join(f"{column:>{width}}" for column, width in zip(COLUMNS, widths)))
    for run in runs:
        run_dir = pathlib.Path(run)
        try:
            row = read_run(run_dir)
        except ReportError as error:
            print(f"ERROR {error}", file=sys.stderr)
            row = {"result": "NOREPORT"}
        row["run"] = run_dir.name
        if row["result"] != "PASS":
            status = 1
        cells = []
        for column, width in zip(COLUMNS, widths):
            value = row.get(column, "-")
            cells.append(f"{value:>{width}.1f}" if isinstance(value, float) else f"{value:>{width}}")
        lines.append(" ".join(cells))
        proof_lines += [f"proof {run_dir.name} {name} {result} from {start} {wall} s {peak} GB {cut} bits cut {claim}"
                        for name, result, wall, peak, cut, start, claim in row.get("proofs", [])]
    lines += proof_lines
    table = "\n".join(lines) + "\n"
    pathlib.Path(table_path).write_text(table)
    print(table, end="")
    sys.exit(status)


if __name__ == "__main__":
    main()
