#!/usr/bin/env python3
"""Hierarchical synthesis and timing of the shipped builds on ASAP7."""

import argparse
import concurrent.futures
import glob
import gzip
import hashlib
import json
import os
import re
import shutil
import subprocess
import sys
import time

REPO = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
PERIOD_PS = 2083
SETUP_PS = 60
BUFFER_FROM_CELLS = 20000
CLOCK_TO_Q_PS = 80

# Modules synthesized on their own: the units and every repeated lane
BOXES = [
    "msl_ingest",
    "msl_timing",
    "msl_cdc",
    "msl_equalizer",
    "msl_freq",
    "msl_cpr",
    "msl_frame",
    "msl_demap",
    "msl_ctrl",
    "msl_ing_lane",
    "msl_ing_gs",
    "msl_tim_lane",
    "msl_fft_bfly",
    "msl_cdc_cmul",
    "msl_cdc_coef",
    "msl_cdc_ted",
    "msl_eq_lane",
    "msl_eq_grad",
    "msl_freq_lane",
    "msl_cpr_cov",
    "msl_cpr_slicer",
    "msl_demap_llr",
]

STD_LIBS = [
    "asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz",
    "asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib",
]
MACRO_LIBS = [
    "fakeram7_64x256.lib",
    "fakeram7_256x256.lib",
    "fakeram7_2048x39.lib",
    "fakeregfile_32x46.lib",
    "fakeregfile_64x64.lib",
    "fakeregfile_128x64.lib",
]

UNITS = ["msl_top"] + BOXES[:9]
PLATFORM = os.path.join(os.environ.get("FLOW_HOME", "/opt/orfs/flow"), "platforms", "asap7")
LEFS = [
    "asap7_tech_1x_201209.lef",
    "asap7sc7p5t_28_R_1x_220121a.lef",
] + [name.replace(".lib", ".lef") for name in MACRO_LIBS]

def log(message):
    print(f"[{time.strftime('%H:%M:%S')}] {message}", flush=True)


def prepare_libs(lib_dir):
    platform = os.path.join(PLATFORM, "lib", "NLDM")
    os.makedirs(lib_dir, exist_ok=True)
    for name in STD_LIBS + MACRO_LIBS:
        source = os.path.join(platform, name)
        target = os.path.join(lib_dir, name.removesuffix(".gz"))
        if os.path.exists(target):
            continue
        opener = gzip.open if name.endswith(".gz") else open
        with opener(source, "rb") as src, open(target + ".part", "wb") as dst:
            shutil.copyfileobj(src, dst)
        os.rename(target + ".part", target)


def declared_parameters():
    """Map each module to the parameters it declares, leaving out localparams."""
    params = {}
    for path in glob.glob(os.path.join(REPO, "rtl", "*", "*.v")):
        text = open(path).read()
        match = re.search(r"^module\s+(\w+)", text, re.M)
        if match:
            params[match.group(1)] = re.findall(
                r"^\s*parameter\s+(?:integer\s+|signed\s+)?(?:\[[^\]]*\]\s*)?(\w+)", text, re.M)
    return params


def parse_children(path, params_of):
    """Read the dumped lane cells into (type, parameter tuple) counts."""
    counts = {}
    cell_type = None
    values = {}

    def close():
        if cell_type is None:
            return
        if cell_type.startswith("fake"):
            key = (cell_type, ())
        else:
            wanted = params_of[cell_type]
            key = (cell_type, tuple((name, values[name]) for name in wanted if name in values))
        counts[key] = counts.get(key, 0) + 1

    for line in open(path):
        words = line.split()
        if not words:
            continue
        if words[0] == "cell":
            close()
            cell_type = words[1].lstrip("\\")
            values = {}
        elif words[0] == "parameter" and cell_type is not None:
            name = words[-2].lstrip("\\")
            values[name] = verilog_value(words[-1])
        elif words[0] == "end":
            close()
            cell_type = None
    return counts


def verilog_value(value):
    if re.fullmatch(r"-?\d+", value):
        return value
    match = re.fullmatch(r"(\d+)'([01xz]+)", value)
    if match:
        return f"{match.group(1)}'b{match.group(2)}"
    return value


def module_name(key, names):
    if key not in names:
        base = key[0]
        taken = sum(1 for other in names if other[0] == base)
        names[key] = base if taken == 0 else f"{base}_{taken}"
    return names[key]


def run(command, env_extra, log_path, timeout):
    env = dict(os.environ, TMPDIR="/tmp", **env_extra)
    with open(log_path, "w") as handle:
        result = subprocess.run(command, cwd=REPO, env=env, stdout=handle,
                                stderr=subprocess.STDOUT, timeout=timeout)
    return result.returncode


def yosys_env(build, key, out, lib_dir, mode):
    params = " ".join(f"{name}={value}" for name, value in key[1])
    return {
        "MSL_FLIST": f"rtl/msl_{build}.f",
        "MSL_TOP": key[0],
        "MSL_PARAMS": params,
        "MSL_BOXES": " ".join(BOXES),
        "MSL_OUT": out,
        "MSL_LIB_DIR": lib_dir,
        "MSL_PERIOD_PS": str(PERIOD_PS),
        "MSL_MODE": mode,
    }


def check_yosys_log(path):
    text = open(path).read()
    if "Resizing cell port" in text:
        return "a lane module has two port widths in one parent"
    if "ERROR" in text:
        return "yosys error"
    return None


def read_box_ports(path):
    """Read the port lists of the black-box modules from an RTLIL dump."""
    modules = {}
    ports = None
    for line in open(path):
        words = line.split()
        if not words:
            continue
        if words[0] == "module":
            ports = modules.setdefault(words[1].lstrip("\\"), {})
        elif words[0] == "wire" and ports is not None:
            direction = "input" if "input" in words else ("output" if "output" in words else None)
            if direction is None:
                continue
            width = int(words[words.index("width") + 1]) if "width" in words else 1
            offset = int(words[words.index("offset") + 1]) if "offset" in words else 0
            ports[words[-1].lstrip("\\")] = {
                "direction": direction, "width": width, "offset": offset, "upto": "upto" in words}
        elif words[0] == "end":
            ports = None
    return modules


def box_liberty(boxes_path, lib_path):
    """Model each lane as a register bank: inputs need setup, outputs launch at clock-to-q."""
    modules = read_box_ports(boxes_path)
    lines = [
        "library (msl_lanes) {",
        "  delay_model : table_lookup;",
        '  time_unit : "1ps";',
        '  voltage_unit : "1V";',
        '  current_unit : "1mA";',
        '  pulling_resistance_unit : "1kohm";',
        '  leakage_power_unit : "1nW";',
        "  capacitive_load_unit (1, ff);",
        "  nom_process : 1;",
        "  nom_voltage : 0.63;",
        "  nom_temperature : 100;",
    ]
    widths = set()
    cells = []
    unclocked = []
    for name, module in sorted(modules.items()):
        if name.startswith("fake"):
            continue
        ports = module
        clocked = "clk" in ports
        if not clocked:
            unclocked.append(name)
        cell = [f"  cell ({name}) {{", "    area : 0;"]
        for port, info in ports.items():
            width = info["width"]
            offset = info["offset"]
            kind = "bus" if width > 1 else "pin"
            cell.append(f"    {kind} ({port}) {{")
            if width > 1:
                widths.add((width, offset, info["upto"]))
                cell.append(f"      bus_type : bus_{width}_{offset}_{int(info['upto'])};")
            cell.append(f"      direction : {'output' if info['direction'] == 'output' else 'input'};")
            if port == "clk":
                cell.append("      clock : true;")
            if info["direction"] == "output":
                cell.append("      max_capacitance : 100;")
            else:
                cell.append("      capacitance : 1;")
            if clocked and port != "clk" and "rst_n" not in port:
                if info["direction"] == "output":
                    cell += [
                        '      timing () { related_pin : "clk"; timing_type : rising_edge;',
                        f'        cell_rise (scalar) {{ values ("{CLOCK_TO_Q_PS}"); }}',
                        f'        cell_fall (scalar) {{ values ("{CLOCK_TO_Q_PS}"); }}',
                        '        rise_transition (scalar) { values ("20"); }',
                        '        fall_transition (scalar) { values ("20"); } }',
                    ]
                else:
                    cell += [
                        '      timing () { related_pin : "clk"; timing_type : setup_rising;',
                        f'        rise_constraint (scalar) {{ values ("{SETUP_PS}"); }}',
                        f'        fall_constraint (scalar) {{ values ("{SETUP_PS}"); }} }}',
                    ]
            cell.append("    }")
        cell.append("  }")
        cells += cell
    for width, offset, upto in sorted(widths):
        low, high = offset, offset + width - 1
        bit_from, bit_to = (low, high) if upto else (high, low)
        lines += [
            f"  type (bus_{width}_{offset}_{int(upto)}) {{",
            "    base_type : array;",
            "    data_type : bit;",
            f"    bit_width : {width};",
            f"    bit_from : {bit_from};",
            f"    bit_to : {bit_to};",
            f"    downto : {'false' if upto else 'true'};",
            "  }",
        ]
    lines += cells + ["}"]
    with open(lib_path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return unclocked


def box_lef(boxes_path, lef_path):
    """Give each lane an abstract, so that the buffering step can place it in the netlist."""
    lines = ["VERSION 5.8 ;", 'BUSBITCHARS "[]" ;', 'DIVIDERCHAR "/" ;']
    for name, ports in sorted(read_box_ports(boxes_path).items()):
        if name.startswith("fake"):
            continue
        lines += [f"MACRO {name}", "  CLASS BLOCK ;", "  ORIGIN 0 0 ;", "  SIZE 1 BY 1 ;"]
        for port, info in ports.items():
            bits = [port] if info["width"] == 1 else [
                f"{port}[{info['offset'] + index}]" for index in range(info["width"])]
            for bit in bits:
                lines += [f"  PIN {bit}", f"    DIRECTION {info['direction'].upper()} ;",
                          "    USE SIGNAL ;", "    PORT", "      LAYER M4 ;",
                          "        RECT 0 0 0.01 0.01 ;", "    END", f"  END {bit}"]
        lines.append(f"END {name}")
    lines.append("END LIBRARY")
    with open(lef_path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def strip_lane_parameters(netlist, lane_types):
    """Drop the parameter lists of lane instances, which the timer reads as plain cells."""
    text = open(netlist).read()
    if lane_types:
        pattern = re.compile(r"(\n\s*(?:%s)) #\((?:[^()]|\([^()]*\))*\)" % "|".join(
            re.escape(name) for name in lane_types))
        text = pattern.sub(r"\1", text)
    with open(netlist, "w") as handle:
        handle.write(text)


def parse_timing(report):
    result = {"slack": None, "paths": []}
    for line in open(report + ".slack"):
        if line.startswith("worst slack max"):
            value = line.split()[-1]
            result["slack"] = None if value in ("INF", "-INF", "inf") else float(value)
    start = end = None
    for line in open(report + ".paths"):
        if line.startswith("Startpoint:"):
            start = line.split(":", 1)[1].strip()
        elif line.startswith("Endpoint:"):
            end = line.split(":", 1)[1].strip()
        elif "slack (" in line:
            result["paths"].append({"start": start, "end": end, "slack": float(line.split()[0])})
    return result


def synthesize(build, key, name, work, lib_dir):
    out = os.path.join(work, name)
    started = time.time()
    yosys_log = out + ".yosys.log"
    rc = run(["yosys", "-q", "-l", yosys_log, "-c", "syn/synth.tcl"],
             yosys_env(build, key, out, lib_dir, "synth"), out + ".yosys.out", 3600)
    problem = check_yosys_log(yosys_log) if rc == 0 else f"yosys exit {rc}"
    record = {"name": name, "type": key[0], "params": dict(key[1]), "error": problem}
    if problem:
        return record
    stat = json.load(open(out + ".stat"))["design"]
    rtl = json.load(open(out + ".rtl.stat"))["design"]
    record["cells"] = stat["num_cells"] - sum(
        count for cell, count in stat["num_cells_by_type"].items() if not cell.endswith("_R"))
    record["area"] = stat["area"]
    record["multipliers"] = rtl["num_cells_by_type"].get("$mul", 0)

    # Time the module with its lanes as register banks
    lanes = [cell for cell in stat["num_cells_by_type"] if not cell.endswith("_R")]
    unclocked = box_liberty(out + ".boxes.il", out + ".lanes.lib")
    strip_lane_parameters(out + ".v", [cell for cell in lanes if not cell.startswith("fake")])
    box_lef(out + ".boxes.il", out + ".lanes.lef")
    libs = sorted(glob.glob(os.path.join(lib_dir, "*.lib"))) + [out + ".lanes.lib"]
    lefs = [os.path.join(PLATFORM, "lef", name) for name in LEFS] + [out + ".lanes.lef"]
    timer = "openroad" if record["cells"] > BUFFER_FROM_CELLS else "sta"
    rc = run([timer, "-no_init", "-exit", "syn/sta.tcl"], {
        "MSL_LEFS": " ".join(lefs),
        "MSL_STA_LIBS": " ".join(libs),
        "MSL_NETLIST": out + ".v",
        "MSL_TOP": key[0],
        "MSL_REPORT": out,
    }, out + ".sta.log", 3600)
    sta_log = open(out + ".sta.log").read()
    if rc != 0 or "Error" in sta_log or "ERROR" in sta_log:
        record["error"] = f"timing failed, see {out}.sta.log"
        return record
    record.update(parse_timing(out))
    inserted = re.findall(r"Inserted (\d+) \S*\s*(?:input )?buffers", sta_log)
    record["buffers"] = sum(int(number) for number in inserted)
    record["timer"] = timer
    if unclocked:
        record["error"] = "lanes without a clock: " + " ".join(unclocked)
    record["seconds"] = round(time.time() - started)
    return record


BATCH = []
BATCH_SIZE = 48


def batch_wrapper(path, name, keys):
    """Write a wrapper that instantiates each butterfly parameter set once."""
    width = 16 * len(keys)
    ports = ["a_re", "a_im", "b_re", "b_im", "top_re", "top_im", "bot_re", "bot_im"]
    lines = ["// Butterfly batch for synthesis", "", f"module {name} (", "    clk,"]
    lines += [f"    {port}{',' if index < len(ports) - 1 else ''}" for index, port in enumerate(ports)]
    lines += [");", "", "  input wire clk;"]
    lines += [f"  {'input' if port[0] in 'ab' else 'output'} wire [{width - 1}:0] {port};"
              for port in ports]
    for index, key in enumerate(keys):
        params = ", ".join(f".{param}({value})" for param, value in key[1])
        connections = ", ".join([".clk(clk)"] + [f".{port}({port}[{16 * index}+:16])" for port in ports])
        lines += ["", f"  {key[0]} #({params}) u_{index} ({connections});"]
    lines += ["", "endmodule"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def synthesize_batch(build, keys, names, work, lib_dir, batch_name):
    """Synthesize many small lanes in one run, each kept as its own module."""
    out = os.path.join(work, batch_name)
    batch_wrapper(out + ".wrapper.v", batch_name, keys)
    started = time.time()
    env = yosys_env(build, (batch_name, ()), out, lib_dir, "batch")
    env.update({"MSL_BOXES": "", "MSL_BATCH": " ".join(BATCH), "MSL_WRAPPER": out + ".wrapper.v"})
    rc = run(["yosys", "-q", "-l", out + ".yosys.log", "-c", "syn/synth.tcl"], env,
             out + ".yosys.out", 3600)
    problem = check_yosys_log(out + ".yosys.log") if rc == 0 else f"yosys exit {rc}"
    records = [{"name": names[key], "type": key[0], "params": dict(key[1]), "error": problem,
                "batch": batch_name} for key in keys]
    if problem:
        return records
    stat = json.load(open(out + ".stat"))["modules"]
    rtl = json.load(open(out + ".rtl.stat"))["modules"]
    libs = sorted(glob.glob(os.path.join(lib_dir, "*.lib")))
    instances = [f"u_{index}" for index in range(len(keys))]
    rc = run(["sta", "-no_init", "-exit", "syn/sta.tcl"], {
        "MSL_STA_LIBS": " ".join(libs),
        "MSL_NETLIST": out + ".v",
        "MSL_TOP": batch_name,
        "MSL_REPORT": out,
        "MSL_INSTANCES": " ".join(instances),
    }, out + ".sta.log", 3600)
    sta_log = open(out + ".sta.log").read()
    timing = {}
    if rc == 0 and "Error" not in sta_log:
        for line in open(out + ".instances"):
            inst, slack, start, end = line.split()
            timing[inst] = {"slack": round(float(slack), 1),
                            "paths": [{"start": start, "end": end, "slack": round(float(slack), 1)}]}
    for index, (key, record) in enumerate(zip(keys, records)):
        module = f"\\{key[0]}${batch_name}.u_{index}"
        if module not in stat or f"u_{index}" not in timing:
            record["error"] = f"no result for u_{index} in {batch_name}"
            continue
        record["cells"] = stat[module]["num_cells"]
        record["area"] = stat[module]["area"]
        scope = f"{batch_name}.u_{index}"
        record["multipliers"] = sum(
            info["num_cells_by_type"].get("$mul", 0) for name, info in rtl.items()
            if name.endswith(scope) or scope + "." in name)
        record.update(timing[f"u_{index}"])
        record["buffers"] = 0
        record["timer"] = "sta"
        record["seconds"] = round(time.time() - started)
    return records


def is_current(path, log_path):
    """Reuse an elaboration that is newer than every source file."""
    if not os.path.exists(path) or not os.path.exists(log_path):
        return False
    sources = glob.glob(os.path.join(REPO, "rtl", "**", "*.v*"), recursive=True)
    return (os.path.getmtime(path) > max(os.path.getmtime(source) for source in sources)
            and "End of script" in open(log_path).read())


def discover(build, work, lib_dir, params_of, jobs):
    """Walk the hierarchy from the top, one elaboration per unique module."""
    names = {}
    edges = {}
    level = [("msl_top", ())]
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        while level:
            futures = {}
            for key in level:
                name = module_name(key, names)
                out = os.path.join(work, name)
                if key[0] in BATCH:
                    open(out + ".children", "w").close()
                    futures[key] = pool.submit(lambda: 0)
                    continue
                if is_current(out + ".children", out + ".list.log"):
                    futures[key] = pool.submit(lambda: 0)
                    continue
                futures[key] = pool.submit(
                    run, ["yosys", "-q", "-l", out + ".list.log", "-c", "syn/synth.tcl"],
                    yosys_env(build, key, out, lib_dir, "list"), out + ".list.out", 3600)
            following = []
            for key, future in futures.items():
                out = os.path.join(work, names[key])
                problem = None
                if future.result() != 0:
                    problem = "exit"
                elif key[0] not in BATCH:
                    problem = check_yosys_log(out + ".list.log")
                if problem:
                    sys.exit(f"elaboration of {names[key]} failed: {problem}, see {out}.list.log")
                edges[key] = parse_children(out + ".children", params_of)
                for child in edges[key]:
                    if child[0].startswith("fake"):
                        continue
                    if child not in edges and child not in following:
                        following.append(child)
            level = following
    return names, edges


def instance_counts(edges):
    counts = {("msl_top", ()): 1}
    order = []

    def visit(key, seen):
        if key in seen:
            return
        seen.add(key)
        for child in edges.get(key, {}):
            visit(child, seen)
        order.append(key)

    visit(("msl_top", ()), set())
    for key in reversed(order):
        for child, number in edges.get(key, {}).items():
            counts[child] = counts.get(child, 0) + counts.get(key, 0) * number
    return counts


def short_params(params):
    return ", ".join(f"{name}={value}" for name, value in params.items())


def summarize(build, records):
    """Write the module table and the build totals of one build."""
    lines = [f"## {build} build", "",
             "| Module | Parameters | Instances | Cells | Area (um2) | Worst setup slack (ps) |",
             "|---|---|---|---|---|---|"]
    totals = {"cells": 0, "area": 0.0, "macros": {}}
    failing = []
    errors = []
    groups = {}
    for record in sorted(records, key=lambda item: item["name"]):
        if record["error"]:
            errors.append(f"{record['name']}: {record['error']}")
        if "cells" not in record:
            continue
        count = record["count"]
        totals["cells"] += count * record["cells"]
        totals["area"] += count * record["area"]
        for macro, number in record["macros"].items():
            totals["macros"][macro] = totals["macros"].get(macro, 0) + count * number
        slack = record.get("slack")
        for path in record.get("paths", []):
            if path["slack"] < 0:
                failing.append((record["name"], path))
        group = groups.setdefault(record["type"], [])
        group.append(record)
    for module, group in sorted(groups.items()):
        counted = [record for record in group if record["count"] > 0]
        slacks = [record["slack"] for record in counted if record.get("slack") is not None]
        worst = min(slacks) if slacks else None
        if len(group) == 1:
            record = group[0]
            lines.append(f"| {module} | {short_params(record['params'])} | {record['count']} | "
                         f"{record['cells']} | {record['area']:.1f} | {worst} |")
        else:
            cells = [record["cells"] for record in counted]
            areas = [record["area"] for record in counted]
            lines.append(f"| {module} | {len(counted)} parameter sets | "
                         f"{sum(record['count'] for record in counted)} | "
                         f"{min(cells)} to {max(cells)} | {min(areas):.1f} to {max(areas):.1f} | {worst} |")
    lines += ["", f"Instance-weighted total: {totals['cells']} cells, "
              f"{totals['area'] / 1e6:.3f} mm2 of standard cells. Macros: "
              + (", ".join(f"{number} {macro}" for macro, number in sorted(totals["macros"].items()))
                 or "none") + ".", ""]

    # Compare one forward FFT before and after the constant twiddles
    reference = [record for record in records if record["type"] == "msl_fft_bfly"]
    forward = [record for record in records if record["type"].startswith("msl_fft_bfly_")
               and record["params"].get("SHIFT") == "1" and record["count"] > 0]
    if reference and forward and "area" in reference[0]:
        butterflies = sum(record["count"] for record in forward) // 2
        general = sum(record["count"] for record in forward
                      if record["type"] == "msl_fft_bfly_const") // 2
        after_area = sum(record["count"] * record["area"] for record in forward) / 2
        after_cells = sum(record["count"] * record["cells"] for record in forward) // 2
        lines += ["| One forward FFT | Butterflies | 16x16 multipliers | Cells | Area (um2) |",
                  "|---|---|---|---|---|",
                  f"| Twiddles through ports | {butterflies} | {4 * butterflies} general | "
                  f"{butterflies * reference[0]['cells']} | {butterflies * reference[0]['area']:.0f} |",
                  f"| Constant twiddles | {butterflies} ({butterflies - general} trivial) | "
                  f"{4 * general} constant | {after_cells} | {after_area:.0f} |", ""]

    if failing:
        lines += ["| Module | Startpoint | Endpoint | Slack (ps) |", "|---|---|---|---|"]
        for name, path in failing:
            lines.append(f"| {name} | {path['start']} | {path['end']} | {path['slack']} |")
        lines.append("")
    if errors:
        lines += ["Modules that did not complete:", ""] + [f"- {error}" for error in errors] + [""]
    return lines, totals, failing, errors


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("builds", nargs="+")
    parser.add_argument("--out", default="build/synth")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--report-only", action="store_true",
                        help="summarize the modules.json files of an earlier run")
    args = parser.parse_args()
    if args.report_only:
        for build in args.builds:
            records = json.load(open(os.path.join(args.out, build, "modules.json")))
            print("\n".join(summarize(build, records)[0]))
        return

    started = time.time()
    out_root = os.path.abspath(args.out)
    lib_dir = os.path.join(out_root, "lib")
    prepare_libs(lib_dir)
    params_of = declared_parameters()
    failed = False
    summary = []
    plans = {}
    for build in args.builds:
        work = os.path.join(out_root, build)
        os.makedirs(work, exist_ok=True)
        log(f"elaborating the {build} build")
        names, edges = discover(build, work, lib_dir, params_of, args.jobs)
        reference = ("msl_fft_bfly", (("SHIFT", "1"),))
        module_name(reference, names)
        plans[build] = (work, names, edges, instance_counts(edges))
        log(f"{len(names)} unique modules in the {build} build")

    # Synthesize build by build, the units first, the butterflies in batches
    jobs = []
    for build in args.builds:
        names = plans[build][1]
        units = [[key] for key in names if key[0] in UNITS]
        lanes = [[key] for key in names if key[0] not in UNITS + BATCH + ["msl_fft_bfly"]]
        jobs += [(build, [key]) for key in names if key[0] == "msl_fft_bfly"]
        batched = sorted((key for key in names if key[0] in BATCH),
                         key=lambda key: (dict(key[1]).get("SHIFT") != "1", key))
        batches = [batched[first:first + BATCH_SIZE]
                   for first in range(0, len(batched), BATCH_SIZE)]

        # Alternate the big units with the butterflies of the forward FFT
        while units or batches:
            if batches:
                jobs.append((build, batches.pop(0)))
            if units:
                jobs.append((build, units.pop(0)))
        jobs += [(build, keys) for keys in lanes]
    records = {build: [] for build in args.builds}
    log(f"synthesizing {sum(len(job[1]) for job in jobs)} modules in {len(jobs)} runs "
        f"with {args.jobs} jobs")
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = {}
        for number, (build, keys) in enumerate(jobs):
            work, names = plans[build][0], plans[build][1]
            if len(keys) == 1 and keys[0][0] not in BATCH:
                future = pool.submit(lambda *job: [synthesize(*job)], build, keys[0],
                                     names[keys[0]], work, lib_dir)
            else:
                future = pool.submit(synthesize_batch, build, keys, names, work, lib_dir,
                                     f"msl_fft_bfly_batch_{number}")
            futures[future] = (build, keys)
        for done, future in enumerate(concurrent.futures.as_completed(futures), 1):
            build, keys = futures[future]
            work, names, edges, counts = plans[build]
            for key, record in zip(keys, future.result()):
                record["count"] = counts.get(key, 0)
                record["children"] = {names[child]: number for child, number
                                      in edges.get(key, {}).items() if child in names}
                record["macros"] = {child[0]: number for child, number
                                    in edges.get(key, {}).items() if child[0].startswith("fake")}
                records[build].append(record)
            with open(os.path.join(work, "modules.json"), "w") as handle:
                json.dump(records[build], handle, indent=1)
            first = future.result()[0]
            state = first["error"] or f"slack {first.get('slack')} ps"
            log(f"{done}/{len(jobs)} {build} {first['name']}"
                f"{f' and {len(keys) - 1} more' if len(keys) > 1 else ''}: "
                f"{first.get('cells')} cells, {state}")

    for build in args.builds:
        with open(os.path.join(plans[build][0], "modules.json"), "w") as handle:
            json.dump(records[build], handle, indent=1)
        lines, totals, failing, errors = summarize(build, records[build])
        summary += lines
        failed |= bool(failing or errors)
        log(f"{build} build: {totals['cells']} cells, {len(failing)} failing paths, "
            f"{len(errors)} modules incomplete")
    summary.append(f"Wall time of the run: {round(time.time() - started)} s with {args.jobs} jobs.")
    with open(os.path.join(out_root, "summary.md"), "w") as handle:
        handle.write("\n".join(summary) + "\n")
    log(f"finished in {round(time.time() - started)} s, see {os.path.join(out_root, 'summary.md')}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
