#!/usr/bin/env python3
"""Table of the routed layouts of make pnr."""

import argparse
import glob
import json
import os
import re
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
CORNERS = ["WC", "BC"]


def read_blocks():
    blocks = {}
    for line in open(os.path.join(HERE, "blocks.list")):
        words = line.split()
        if words and not words[0].startswith("#"):
            blocks[words[0]] = words[1:]
    return blocks


def read_json(path):
    try:
        return json.load(open(path))
    except (OSError, ValueError):
        return {}


def elapsed_seconds(log_dir):
    total = 0.0
    for path in glob.glob(os.path.join(log_dir, "*.log")):
        for match in re.finditer(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)", open(path).read()):
            hours, minutes, seconds = match.groups()
            total += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
    return total


def read_layout(work, name, module):
    """Collect the figures of one layout, and the reasons it fails."""
    logs = os.path.join(work, "logs", "asap7", module, name)
    reports = os.path.join(work, "reports", "asap7", module, name)
    results = os.path.join(work, "results", "asap7", module, name)
    floorplan = read_json(os.path.join(logs, "2_1_floorplan.json"))
    route = read_json(os.path.join(logs, "5_2_route.json"))
    final = read_json(os.path.join(logs, "6_report.json"))
    signoff = {}
    path = os.path.join(reports, "msl_signoff.txt")
    if os.path.exists(path):
        for line in open(path):
            words = line.split()
            signoff[" ".join(words[:-1])] = float(words[-1])

    row = {
        "cells": floorplan.get("floorplan__design__instance__count__stdcell"),
        "area": final.get("finish__design__instance__area__stdcell"),
        "drc": route.get("detailedroute__route__drc_errors"),
        "routed": signoff.get("routed"),
        "unrouted": signoff.get("unrouted"),
        "minutes": elapsed_seconds(logs) / 60,
    }
    for corner in CORNERS:
        row[f"setup {corner}"] = signoff.get(f"setup {corner}")
        row[f"hold {corner}"] = signoff.get(f"hold {corner}")

    problems = [f"no {key}" for key, value in row.items() if value is None]
    if not os.path.exists(os.path.join(results, "6_final.spef")):
        problems.insert(0, "no SPEF")
    if not problems:
        problems += [f"{key} slack {row[key]} ps" for key in row
                     if key.split()[0] in ("setup", "hold") and row[key] < 0]
        if row["drc"]:
            problems.append(f"{row['drc']} DRC violations")
        if row["unrouted"]:
            problems.append(f"{row['unrouted']:.0f} unrouted nets")
    return row, problems


def cell(value, digits=1):
    if value is None:
        return "none"
    return f"{value:.{digits}f}" if isinstance(value, float) else str(value)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", default="build/pnr")
    parser.add_argument("names", nargs="+")
    args = parser.parse_args()

    blocks = read_blocks()
    lines = [
        "| Layout | Module | Build | Cells | Area (um2) | Setup WC (ps) | Hold WC (ps) "
        "| Setup BC (ps) | Hold BC (ps) | Routed nets | Unrouted | DRC | Minutes | Result |",
        "|---|---|---|---|---|---|---|---|---|---|---|---|---|---|",
    ]
    failed = 0
    for name in args.names:
        module, build = blocks[name][:2]
        print(f"reading the layout of {name}", flush=True)
        row, problems = read_layout(args.work, name, module)
        failed += bool(problems)
        figures = [cell(row["cells"]), cell(row["area"])]
        figures += [cell(row[f"{kind} {corner}"]) for corner in CORNERS for kind in ("setup", "hold")]
        figures += [cell(row["routed"], 0), cell(row["unrouted"], 0), cell(row["drc"]),
                    cell(row["minutes"], 0), ", ".join(problems) or "pass"]
        lines.append(f"| {name} | {module} | {build} | " + " | ".join(figures) + " |")

    table = "\n".join(lines) + "\n"
    with open(os.path.join(args.work, "summary.md"), "w") as handle:
        handle.write(table)
    print(table)
    print(f"{len(args.names) - failed} of {len(args.names)} layouts pass")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
