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
ROOTS = ["msl_top_large", "msl_top_small"]
# Modules with fewer standard cells of their own only wire their lanes together
WIRES_ONLY = 10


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


def parameter_set(params):
    """Give parameter values as integers, so that 4'b0111 and 7 compare equal."""
    def value(text):
        match = re.fullmatch(r"\d*'[sS]?([bdh])([0-9a-fA-F_]+)", text)
        if match:
            return str(int(match.group(2).replace("_", ""), {"b": 2, "d": 10, "h": 16}[match.group(1)]))
        return text
    return frozenset(f"{name}={value(text)}" for name, text in params.items())


def parameter_defaults():
    """Read the literal default of each module parameter from the RTL."""
    defaults = {}
    for path in glob.glob(os.path.join(HERE, "..", "..", "rtl", "*", "*.v")):
        text = open(path).read()
        match = re.search(r"^module\s+(\w+)", text, re.M)
        if match:
            defaults[match.group(1)] = dict(re.findall(
                r"^\s*parameter\s+(?:integer\s+)?(\w+)\s*=\s*(\d+)\s*;", text, re.M))
    return defaults


def uncovered(path, blocks):
    """List the modules of both builds in make synth that no layout covers.

    A module is covered by a line of its type and parameters, which lays out its lanes with it, in
    its own build or in another build where make synth mapped it to the same cells and area. A
    module that holds lanes is also covered by a shell line of its type together with lines that
    cover each of its lanes.
    """
    try:
        modules = json.load(open(path))
    except (OSError, ValueError) as error:
        return [f"no module list of make synth ({error})"]
    def module_key(record):
        return record["type"], parameter_set(dict(item.split("=", 1) for item in record.get("params", [])))

    whole = {}
    shells = set()
    defaults = parameter_defaults()
    for words in blocks.values():
        module, build, settings = words[0], words[1], dict(w.split("=", 1) for w in words[2:] if "=" in w)
        if settings.get("MSL_SHELL") == "1":
            shells.add(module)
        else:
            params = dict(defaults.get(module, {}))
            params.update(item.split("=", 1) for item in filter(None, settings.get("MSL_PARAMS", "").split(",")))
            whole.setdefault((module, parameter_set(params)), set()).add(build)
    by_key = {}
    for record in modules.values():
        by_key.setdefault(module_key(record), []).append(record)

    def laid_out_whole(record):
        key = module_key(record)
        for build in whole.get(key, ()):
            twins = [other for other in by_key[key] if other.get("build") == build]
            if build == record.get("build") or not twins or any(
                    (other.get("cells"), other.get("area")) == (record.get("cells"), record.get("area"))
                    for other in twins):
                return True
        return False

    missing = {}
    seen = {}

    def covered(name):
        if name not in seen:
            record = modules[name]
            if laid_out_whole(record):
                seen[name] = True
            else:
                own = record["type"] in shells or record.get("cells", 0) < WIRES_ONLY
                lanes = [covered(lane) for lane in record.get("lanes", {}) if lane in modules]
                seen[name] = own and all(lanes)
                if not own:
                    missing[name] = f"{record['type']} ({', '.join(sorted(record.get('params', []))) or 'no parameters'}, {record.get('build')} build, {record.get('cells')} cells)"
        return seen[name]

    for root in ROOTS:
        if root not in modules:
            missing[root] = f"{root} is not in {path}"
        else:
            covered(root)
    return sorted(missing.values())


def cell(value, digits=1):
    if value is None:
        return "none"
    return f"{value:.{digits}f}" if isinstance(value, float) else str(value)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", default="build/pnr")
    parser.add_argument("--synth", default="build/synth/modules.json",
                        help="module list of make synth, to check that every module is laid out")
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

    # Check that the lines cover every module of both builds
    missing = uncovered(args.synth, blocks)
    with open(os.path.join(args.work, "summary.md"), "a") as handle:
        handle.write("\nModules without a layout:\n\n" + "".join(f"- {m}\n" for m in missing)
                     if missing else "\nEvery module of both builds is covered by a layout line.\n")
    for line in missing:
        print(f"no layout covers {line}")
    print(f"{len(missing)} modules of make synth without a layout")
    sys.exit(1 if failed or missing else 0)


if __name__ == "__main__":
    main()
