#!/usr/bin/env python3
"""RTL coverage report"""

import argparse
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

TARGET = 90.0
BRANCH_KINDS = {"if", "elsif", "else", "case", "branch"}


def passed(run_dir):
    """Return True when the run in run_dir ended with a pass."""
    try:
        with open(os.path.join(run_dir, "sim.log"), errors="replace") as log:
            text = log.read()
    except OSError:
        return False
    return re.search(r"^TEST PASSED", text, re.M) is not None and "TEST FAILED" not in text


class DataError(Exception):
    pass


POINT = re.compile(r"C '(.*)' (\d+)$", re.S)


def read_points(path):
    """Yield (fields, count) for every point of a coverage data file."""
    with open(path, errors="replace") as data:
        for number, line in enumerate(data, 1):
            line = line.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = POINT.match(line)
            if not match:
                raise DataError(f"{path}:{number}: cannot parse the line {line[:80]!r}")
            items = match.group(1).split("\x01")
            if not all("\x02" in item for item in items if item):
                raise DataError(f"{path}:{number}: a field of the point has no value")
            fields = dict(item.split("\x02", 1) for item in items if item)
            if "page" not in fields:
                raise DataError(f"{path}:{number}: the point names no page")
            yield fields, int(match.group(2))


def line_numbers(fields):
    """Expand the line list of a point, such as 117,119,126-131."""
    spec = fields.get("S") or fields.get("l", "")
    lines = set()
    for part in spec.split(","):
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_exclusions(path):
    """Read file, lines, kind and reason rows of the exclusion list."""
    rows = []
    with open(path) as table:
        for text in table:
            if not text.strip() or text.startswith("#"):
                continue
            name, span, kind, reason = [part.strip() for part in text.split("\t", 3)]
            if not reason:
                sys.exit(f"exclusion without a reason: {text.strip()}")
            if kind == "file":
                rows.append((name, 0, 0, kind))
                continue
            low, _, high = span.partition("-")
            rows.append((name, int(low), int(high or low), kind))
    return rows


def excluded(rows, name, lines, kind):
    """Return True when an exclusion row covers every line of a point."""
    for row_name, low, high, row_kind in rows:
        if row_name == name and row_kind in (kind, "all") and lines and all(low <= n <= high for n in lines):
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-dir", required=True, nargs="+")
    parser.add_argument("--repo", default=os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
    args = parser.parse_args()
    out = os.path.join(args.build_dir[0], "coverage")
    os.makedirs(out, exist_ok=True)

    # Take the data of every passing run, and fail on a passing run without data
    errors = []
    run_dirs = sorted(path for build_dir in args.build_dir
                      for path in glob.glob(os.path.join(build_dir, "*", "run", "*")) if os.path.isdir(path))
    used = []
    for run_dir in run_dirs:
        path = os.path.join(run_dir, "coverage.dat")
        if not passed(run_dir):
            print(f"left out, the run did not pass: {run_dir}")
        elif not os.path.isfile(path) or os.path.getsize(path) == 0:
            errors.append(f"no coverage data from a passing run: {run_dir}")
        else:
            used.append(path)
    if not used:
        print("no coverage data from a passing run")
        return 1

    # Check that every line of every file parses before merging
    try:
        for path in used:
            for _ in read_points(path):
                pass
    except DataError as error:
        print(error)
        return 1

    # Merge
    merged = os.path.join(out, "merged.dat")
    print(f"merging {len(used)} coverage files")
    subprocess.run(["verilator_coverage", "--write", merged] + used, check=True)
    with open(os.path.join(out, "tests.txt"), "w") as names:
        names.write("\n".join(path.split(os.sep)[-2] for path in used) + "\n")

    # Sum each point over its instances
    code = defaultdict(int)
    code_lines = {}
    covers = defaultdict(int)
    try:
        points = list(read_points(merged))
    except DataError as error:
        print(error)
        return 1
    for fields, count in points:
        name = os.path.relpath(os.path.join(args.repo, fields.get("f", "")), args.repo)
        page = fields.get("page", "")
        if page.startswith("v_covergroup/"):
            covers[("covergroup", page.split("/", 1)[1] + "." + fields.get("h", "").split(".", 1)[-1])] += count
        elif page.startswith("v_user/") and name.startswith("dv/coverage/"):
            covers[("property", fields.get("h", "").rsplit(".", 1)[-1])] += count
        elif name.startswith("rtl/") and page.split("/")[0] in ("v_line", "v_branch"):
            kind = "branch" if fields.get("t") == "branch" or fields.get("o") in BRANCH_KINDS else "line"
            key = (name, fields.get("l"), fields.get("n"), fields.get("o"), kind)
            code[key] += count
            code_lines[key] = line_numbers(fields)

    # Apply the exclusions
    rows = read_exclusions(os.path.join(args.repo, "dv", "coverage", "exclusions.tsv"))
    dropped = defaultdict(int)
    excluded_files = defaultdict(int)
    for key in list(code):
        if excluded(rows, key[0], code_lines[key], key[4]):
            dropped[key[4]] += 1
            excluded_files[key[0]] += 1
            del code[key]

    # Lines count as covered when every point placed on them was hit
    line_hit = {}
    branch = defaultdict(lambda: [0, 0])
    for key, count in code.items():
        name = key[0]
        for number in code_lines[key]:
            line_hit[(name, number)] = line_hit.get((name, number), True) and count > 0
        if key[4] == "branch":
            branch[name][0] += count > 0
            branch[name][1] += 1

    # Tabulate per unit and in total
    units = defaultdict(lambda: [0, 0, 0, 0])
    for (name, _), hit in line_hit.items():
        units[name.split("/")[1]][0] += hit
        units[name.split("/")[1]][1] += 1
    for name, (hit, total) in branch.items():
        units[name.split("/")[1]][2] += hit
        units[name.split("/")[1]][3] += total
    print(f"\n{'Unit':<12}{'Lines':>16}{'Line %':>9}{'Branches':>16}{'Branch %':>10}")
    totals = [0, 0, 0, 0]
    for unit in sorted(units):
        row = units[unit]
        totals = [a + b for a, b in zip(totals, row)]
        print(f"{unit:<12}{row[0]:>8}/{row[1]:<7}{percent(row[0], row[1]):>8.1f}"
              f"{row[2]:>8}/{row[3]:<7}{percent(row[2], row[3]) if row[3] else float('nan'):>9.1f}")
    print(f"{'total':<12}{totals[0]:>8}/{totals[1]:<7}{percent(totals[0], totals[1]):>8.1f}"
          f"{totals[2]:>8}/{totals[3]:<7}{percent(totals[2], totals[3]):>9.1f}")
    print(f"excluded points: {dropped['line']} line, {dropped['branch']} branch ({len(rows)} exclusion rows)")

    # Fail on an RTL file that no test compiled, and list the missed lines
    listed = {os.path.relpath(path, args.repo) for path in glob.glob(os.path.join(args.repo, "rtl", "**", "*.v"),
                                                                   recursive=True)}
    # A file of kind file carries no coverage point, so a build of a passing run must have read it
    read = set()
    for used_path in used:
        build_root = os.path.dirname(os.path.dirname(os.path.dirname(used_path)))
        for sources in glob.glob(os.path.join(build_root, "tb_*", "V*__verFiles.dat")):
            with open(sources, errors="replace") as table:
                read.update(re.findall(r'"(rtl/[^"]+)"\s*$', table.read(), re.M))
    structural = {row[0] for row in rows if row[3] == "file"}
    seen = {key[0] for key in code} | {name for name, row in excluded_files.items() if row}
    for name in sorted(listed - seen):
        if name in structural and name in read:
            continue
        errors.append(f"no coverage data: {name}")
    missed_by_file = defaultdict(list)
    for (name, number), hit in sorted(line_hit.items()):
        if not hit:
            missed_by_file[name].append(number)
    with open(os.path.join(out, "missed.txt"), "w") as missed:
        for name, numbers in sorted(missed_by_file.items()):
            missed.write(f"{name}: {' '.join(map(str, numbers))}\n")
    print("\nmissed lines per file (all in coverage/missed.txt)")
    for name, numbers in sorted(missed_by_file.items(), key=lambda item: -len(item[1])):
        print(f"  {name:<40} {len(numbers):>4}")

    # Count every declared cover point, also those of units that no test elaborated
    point_bins = defaultdict(list)
    for source in glob.glob(os.path.join(args.repo, "dv", "coverage", "*.sv")):
        group = point = None
        with open(source) as text:
            for line in text:
                line = line.split("//")[0]
                if match := re.match(r"\s*covergroup\s+(\w+)", line):
                    group = match.group(1)
                if match := re.match(r"\s*(\w+)\s*:\s*coverpoint\b", line):
                    point = match.group(1)
                for name in re.findall(r"\bbins\s+(\w+)", line):
                    covers.setdefault(("covergroup", f"{group}.{point}.{name}"), 0)
                    point_bins[(group, point)].append(name)
                if match := re.match(r"\s*(\w+)\s*:\s*cross\s+(\w+)\s*,\s*(\w+)\s*;", line):
                    for first in point_bins[(group, match.group(2))]:
                        for second in point_bins[(group, match.group(3))]:
                            covers.setdefault(("covergroup", f"{group}.{match.group(1)}.{first}_x_{second}"), 0)
                if match := re.match(r"\s*(\w+)\s*:\s*$", line):
                    point = match.group(1)
                if "cover property" in line and point:
                    covers.setdefault(("property", point), 0)

    # Report the cover points
    hit_points = sum(count > 0 for count in covers.values())
    print(f"\ncover points hit: {hit_points} of {len(covers)}")
    for (kind, name), count in sorted(covers.items()):
        print(f"  {'hit ' if count else 'MISS'} {kind:<10} {name} ({count})")

    for error in errors:
        print(error)
    ok = percent(totals[0], totals[1]) >= TARGET and percent(totals[2], totals[3]) >= TARGET and hit_points == len(covers)
    print(f"\ncoverage target of {TARGET:.0f}% lines and branches and every cover point: {'met' if ok else 'NOT MET'}")
    return 0 if ok and not errors else 1


if __name__ == "__main__":
    sys.exit(main())
