#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

CHECKS = ["WC setup", "WC hold", "BC setup", "BC hold"]


def read_json(path):
    return json.loads(path.read_text()) if path.exists() else {}


def elapsed_seconds(logs):
    total = 0.0
    for log in logs.glob("*.log"):
        for match in re.finditer(r"^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec",
                                 log.read_text(errors="replace"), re.M):
            hours, minutes, seconds = match.groups()
            total += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
    return total


def report_run(run):
    reports = next(run.glob("reports/asap7/*/base"), None)
    logs = next(run.glob("logs/asap7/*/base"), None)
    if reports is None or logs is None:
        return None
    row = {"run": run.name}

    stat = (reports / "synth_stat.txt")
    cells = re.findall(r"^\s*(\d+)\s+[-\d.E+]+\s+cells$",
                       stat.read_text() if stat.exists() else "", re.M)
    row["cells"] = cells[-1] if cells else "missing"

    corners = {}
    unrouted = "missing"
    corner_file = reports / "6_corners.rpt"
    for line in corner_file.read_text().splitlines() if corner_file.exists() else []:
        words = line.split()
        if words[:2] == ["unrouted", "nets"]:
            unrouted = words[2]
        else:
            corners[f"{words[0]} {words[1]}"] = float(words[2])
    for check in CHECKS:
        row[check] = f"{corners[check]:.1f}" if check in corners else "missing"
    row["unrouted"] = unrouted

    route = read_json(logs / "5_2_route.json")
    drc = route.get("detailedroute__route__drc_errors")
    row["drc"] = str(drc) if drc is not None else "missing"
    final = read_json(logs / "6_report.json")
    if final:
        row["state"] = "done"
    else:
        stages = sorted(path.stem for path in logs.glob("*.log"))
        row["state"] = f"at {stages[-1]}" if stages else "not started"
    row["time"] = f"{elapsed_seconds(logs) / 60:.0f} min"

    passed = row["state"] == "done" and row["drc"] == "0" and unrouted == "0" and all(
        check in corners and corners[check] >= 0 for check in CHECKS)
    row["result"] = "pass" if passed else "fail"
    return row


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("pnr_dir", type=Path)
    parser.add_argument("runs", nargs="*")
    args = parser.parse_args()

    if not args.pnr_dir.is_dir():
        print(f"pnr: {args.pnr_dir} does not exist, no layout has been run")
        return 1
    runs = [args.pnr_dir / name for name in args.runs] or sorted(
        path for path in args.pnr_dir.iterdir() if path.is_dir())
    rows = [row for row in map(report_run, runs) if row is not None]
    columns = ["run", "cells"] + CHECKS + ["drc", "unrouted", "state", "time", "result"]
    print("| " + " | ".join(columns) + " |")
    print("|" + "---|" * len(columns))
    for row in rows:
        print("| " + " | ".join(row[column] for column in columns) + " |")
    missing = [run.name for run in runs if run.name not in {row["run"] for row in rows}]
    for name in missing:
        print(f"pnr: no flow reports in {args.pnr_dir / name}")
    return 0 if rows and not missing and all(row["result"] == "pass" for row in rows) else 1


if __name__ == "__main__":
    sys.exit(main())
