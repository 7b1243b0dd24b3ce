#!/usr/bin/env python3
"""Hierarchical synthesis and timing of the shipped builds on ASAP7."""

import argparse
import concurrent.futures
import glob
import gzip
import json
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import time

REPO = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
PERIOD_PS = 2083
INPUT_DELAY_PS = 80
OUTPUT_DELAY_PS = 60
SETUP_PS = 60
CLOCK_TO_Q_PS = 80
BATCH_SIZE = 32
MEMORY_LIMIT = 5 << 30
EXECUTED = []

# Wall-clock limit for a tool that hangs without using processor time
HANG_SECONDS = 24 * 3600

# Modules synthesized on their own, every other module is flattened into its parent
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
    "msl_ing_gs_sample",
    "msl_tim_lane",
    "msl_tim_nco",
    "msl_farrow_tap",
    "msl_fft_core",
    "msl_fft_bfly",
    "msl_cdc_cmul",
    "msl_cdc_coef",
    "msl_cdc_round",
    "msl_cdc_ted",
    "msl_eq_lane",
    "msl_eq_grad",
    "msl_eq_radius_error",
    "msl_eq_tap_bank",
    "msl_freq_lane",
    "msl_freq_pair",
    "msl_freq_quartic",
    "msl_cordic",
    "msl_rotate",
    "msl_cpr_est",
    "msl_cpr_cov",
    "msl_cpr_window",
    "msl_cpr_unwrap",
    "msl_cpr_slicer",
    "msl_cpr_ctrl",
    "msl_frame_match",
    "msl_frame_rotate",
    "msl_demap_llr",
    "msl_monitor",
    "msl_regs",
    "msl_regs_apb",
    "msl_seq",
]

# Modules that only wire their lanes together have nothing to buffer, so they
# are timed in OpenSTA alone. The FFT stages are flattened into their core and
# timed with it in one run, because the time of a run grows with the square of
# the number of ports with an input delay (20 s for a small stage, 82 s for a
# large one).
WIRING_ONLY = ["msl_fft_core", "msl_top"]

# Inputs tied to a constant in the parent that the child gets as a constant
TIED_PORTS = {
    "msl_fft_bfly": ["tw_re", "tw_im"],
}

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


def verilog_value(value):
    if re.fullmatch(r"-?\d+", value):
        return value
    match = re.fullmatch(r"(\d+)'([01xz]+)", value)
    if match:
        return f"{match.group(1)}'b{match.group(2)}"
    return value


def parse_children(path, params_of):
    """Read the dumped lane cells into counts of (type, parameters, tied inputs)."""
    counts = {}
    cell_type = None
    values = {}
    tied = {}

    def close():
        if cell_type is None:
            return
        if cell_type.startswith("fake"):
            key = (cell_type, (), ())
        else:
            wanted = params_of[cell_type]
            params = tuple((name, values[name]) for name in wanted if name in values)
            ports = TIED_PORTS.get(cell_type, [])
            if all(port in tied for port in ports):
                key = (cell_type, params, tuple((port, tied[port]) for port in ports))
            else:
                key = (cell_type, params, ())
        counts[key] = counts.get(key, 0) + 1

    for line in open(path):
        words = line.split()
        if not words:
            continue
        if words[0] == "cell":
            close()
            cell_type = words[1].lstrip("\\")
            values = {}
            tied = {}
        elif words[0] == "parameter" and cell_type is not None:
            values[words[-2].lstrip("\\")] = verilog_value(words[-1])
        elif words[0] == "connect" and cell_type is not None and len(words) == 3:
            if re.fullmatch(r"\d+'[01]+", words[2]):
                tied[words[1].lstrip("\\")] = verilog_value(words[2])
        elif words[0] == "end":
            close()
            cell_type = None
    return counts


def module_name(key, names):
    if key not in names:
        base = key[0]
        taken = sum(1 for other in names if other[0] == base)
        names[key] = base if taken == 0 else f"{base}_{taken}"
    return names[key]


def limit_child(seconds):
    def limit():
        os.setsid()
        os.nice(10)
        resource.setrlimit(resource.RLIMIT_AS, (MEMORY_LIMIT, MEMORY_LIMIT))
        resource.setrlimit(resource.RLIMIT_CPU, (seconds, seconds + 10))
    return limit


def run(command, env_extra, log_path, limit):
    """Run a tool niced and limited in memory and processor seconds."""
    env = dict(os.environ, TMPDIR="/tmp", **env_extra)
    command = ["/usr/bin/time", "-f", "%e %M %U %S", "-o", log_path + ".time"] + command
    with open(log_path, "w") as handle:
        process = subprocess.Popen(command, cwd=REPO, env=env, stdout=handle,
                                   stderr=subprocess.STDOUT, preexec_fn=limit_child(limit))
        try:
            rc = process.wait(timeout=HANG_SECONDS)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "hang"
        finally:
            EXECUTED.append(log_path)

    # Stop on processor time, not wall time, because a loaded machine stretches the wall time
    # of a run many times over. Yosys fails with an error of its own when abc hits the limit.
    usage = read_time(log_path)
    if rc != 0 and usage is not None and usage[2] >= 0.95 * limit:
        return "timeout"
    return rc


def read_time(path):
    """Return the wall seconds, peak kilobytes and processor seconds of one tool run."""
    try:
        words = open(path + ".time").read().split()[-4:]
        return float(words[0]), int(words[1]), float(words[2]) + float(words[3])
    except (OSError, ValueError, IndexError):
        return None


def tool_problem(rc, log_path, timeout, tool):
    if rc == "timeout":
        return f"{tool} did not finish within {timeout} processor seconds"
    if rc == "hang":
        return f"{tool} was stopped after {HANG_SECONDS} s of wall time"
    text = open(log_path).read() if os.path.exists(log_path) else ""
    if rc != 0:
        # An allocation that fails under the address-space limit ends Yosys with
        # an uncaught exception and no message of its own
        usage = read_time(log_path.replace(".log", ".out")) or read_time(log_path)
        near_limit = usage is not None and usage[1] * 1024 > MEMORY_LIMIT * 0.7
        if "bad_alloc" in text or "out of memory" in text.lower() or (
                near_limit and "uncaught exception" in text):
            return f"{tool} ran out of its {MEMORY_LIMIT >> 30} GB"
        return f"{tool} exit {rc}"
    if "Resizing cell port" in text:
        return "a lane module has two port widths in one parent"
    if "ERROR" in text:
        return f"{tool} error"
    return None


def yosys_env(build, top, params, out, lib_dir, mode, boxes, extra=()):
    return {
        "MSL_FLIST": f"rtl/msl_{build}.f",
        "MSL_TOP": top,
        "MSL_PARAMS": " ".join(f"{name}={value}" for name, value in params),
        "MSL_BOXES": " ".join(boxes),
        "MSL_EXTRA": " ".join(extra),
        "MSL_OUT": out,
        "MSL_LIB_DIR": lib_dir,
        "MSL_PERIOD_PS": str(PERIOD_PS),
        "MSL_MODE": mode,
    }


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


def read_port_model(report):
    """Turn the port report of a module into setup and clock-to-output times per bus."""
    model = {"setup": {}, "clock_to_out": {}, "through": None}
    for line in open(report + ".ports"):
        kind, bus, slack = line.split()
        if slack == "none":
            continue
        slack = float(slack)
        if kind == "input":
            model["setup"][bus] = round(PERIOD_PS - INPUT_DELAY_PS - slack, 1)
        elif kind == "output":
            model["clock_to_out"][bus] = round(PERIOD_PS - OUTPUT_DELAY_PS - slack, 1)
        else:
            model["through"] = round(PERIOD_PS - INPUT_DELAY_PS - OUTPUT_DELAY_PS - slack, 1)
    return model


def merge_models(models):
    """Take the worst setup and clock-to-output of every parameter set of one lane type."""
    merged = {"setup": {}, "clock_to_out": {}}
    for model in models:
        for kind in merged:
            for bus, value in model[kind].items():
                merged[kind][bus] = max(value, merged[kind].get(bus, value))
    return merged


def box_liberty(boxes_path, lib_path, models):
    """Model each lane by the setup and clock-to-output times its own timing run found."""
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
    assumed = []
    for name, ports in sorted(modules.items()):
        if name.startswith("fake"):
            continue
        clocked = "clk" in ports
        if not clocked:
            unclocked.append(name)
        model = models.get(name)
        if model is None:
            assumed.append(name)
            model = {"setup": {}, "clock_to_out": {}}
        cell = [f"  cell ({name}) {{", "    area : 0;"]
        for port, info in ports.items():
            width = info["width"]
            offset = info["offset"]
            kind = "bus" if width > 1 else "pin"
            cell.append(f"    {kind} ({port}) {{")
            if width > 1:
                widths.add((width, offset, info["upto"]))
                cell.append(f"      bus_type : bus_{width}_{offset}_{int(info['upto'])};")
            output = info["direction"] == "output"
            cell.append(f"      direction : {'output' if output else 'input'};")
            if port == "clk":
                cell.append("      clock : true;")
            cell.append("      max_capacitance : 100;" if output else "      capacitance : 1;")
            timed = clocked and port != "clk" and "rst_n" not in port
            if timed and output:
                delay = model["clock_to_out"].get(port, CLOCK_TO_Q_PS if name in assumed else None)
                if delay is not None:
                    cell += [
                        '      timing () { related_pin : "clk"; timing_type : rising_edge;',
                        f'        cell_rise (scalar) {{ values ("{delay}"); }}',
                        f'        cell_fall (scalar) {{ values ("{delay}"); }}',
                        '        rise_transition (scalar) { values ("20"); }',
                        '        fall_transition (scalar) { values ("20"); } }',
                    ]
            elif timed:
                setup = model["setup"].get(port, SETUP_PS if name in assumed else None)
                if setup is not None:
                    cell += [
                        '      timing () { related_pin : "clk"; timing_type : setup_rising;',
                        f'        rise_constraint (scalar) {{ values ("{setup}"); }}',
                        f'        fall_constraint (scalar) {{ values ("{setup}"); }} }}',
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
    return unclocked, assumed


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


def register_names(netlist, cells):
    """Name flops after the register bit on their output, as the RTL calls it."""
    names = {}
    wanted = set(cells)
    pattern = re.compile(r"^\s*\w*DFF\w* (\S+) \((.*?)\);", re.M | re.S)
    for match in pattern.finditer(open(netlist).read()):
        if match.group(1) in wanted:
            output = re.search(r"\.QN?\(([^()]*)\)", match.group(2))
            data = re.search(r"\.D\(([^()]*)\)", match.group(2))
            for net in (output, data):
                name = net.group(1).strip().lstrip("\\") if net else ""
                if name and not name.startswith("_"):
                    names[match.group(1)] = name if net is output else f"{name} (D)"
                    break
    return names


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



def cell_areas(lib_dir):
    areas = {}
    for path in glob.glob(os.path.join(lib_dir, "*.lib")):
        text = open(path).read()
        for name, area in re.findall(r"cell\s*\(\s*(\w+)\s*\)\s*\{.*?area\s*:\s*([\d.]+)", text, re.S):
            areas[name] = float(area)
    return areas


class Flow:
    """Synthesis and timing of the unique modules of one or more builds."""

    def __init__(self, out_root, jobs, time_limit, reuse=False, sta_limit=900, top="msl_top"):
        self.top = top
        self.reuse = reuse
        self.sta_limit = sta_limit
        self.out_root = out_root
        self.lib_dir = os.path.join(out_root, "lib")
        self.jobs = jobs
        self.time_limit = time_limit
        self.params_of = declared_parameters()
        self.build_free = self.modules_without_includes()
        self.names = {}
        self.batch_names = {}
        self.records = {}
        self.models = {}
        self.edges = {}
        self.ports = {}
        prepare_libs(self.lib_dir)
        self.cell_area = cell_areas(self.lib_dir)

    def modules_without_includes(self):
        free = set()
        for path in glob.glob(os.path.join(REPO, "rtl", "*", "*.v")):
            text = open(path).read()
            match = re.search(r"^module\s+(\w+)", text, re.M)
            if match and "`include" not in text:
                free.add(match.group(1))
        return free

    def scoped(self, build, key):
        return ("any" if key[0] in self.build_free else build, key)

    def name(self, skey):
        scope_names = self.names.setdefault(skey[0], {})
        return module_name(skey[1], scope_names)

    def work(self, scope):
        path = os.path.join(self.out_root, scope)
        os.makedirs(path, exist_ok=True)
        return path

    def discover(self, build):
        """Walk the hierarchy from the top, one elaboration per module and parameter set."""
        work = self.work(build)
        edges = {}
        level = [(self.top, (), ())]
        done = set()
        with concurrent.futures.ThreadPoolExecutor(self.jobs) as pool:
            while level:
                futures = {}
                for key in level:
                    shape = (key[0], key[1])
                    if shape in done or shape in futures:
                        continue
                    out = os.path.join(work, "list_" + "_".join([key[0]] + [
                        f"{name}{value}" for name, value in key[1]]).replace("'", ""))
                    if self.reuse and self.newer_than_sources(out + ".children"):
                        futures[shape] = (out, pool.submit(lambda: 0))
                        continue
                    futures[shape] = (out, pool.submit(
                        run, ["yosys", "-q", "-l", out + ".list.log", "-c", "syn/synth.tcl"],
                        yosys_env(build, key[0], key[1], out, self.lib_dir, "list", BOXES),
                        out + ".list.out", self.time_limit))
                shapes = {}
                for shape, (out, future) in futures.items():
                    problem = tool_problem(future.result(), out + ".list.log", self.time_limit,
                                           "yosys")
                    if problem:
                        sys.exit(f"elaboration of {shape[0]} failed: {problem}, see {out}.list.log")
                    shapes[shape] = parse_children(out + ".children", self.params_of)
                    self.ports[(build, shape)] = out + ".ports"
                    done.add(shape)
                following = []
                for key in level:
                    shape = (key[0], key[1])
                    if shape in shapes:
                        edges[shape] = shapes[shape]
                for key in level:
                    edges[key] = edges[(key[0], key[1])]
                    for child in edges[key]:
                        if not child[0].startswith("fake") and child not in edges \
                                and child not in following:
                            following.append(child)
                level = following
        keyed = {key: children for key, children in edges.items() if len(key) == 3}
        self.edges[build] = keyed
        return keyed

    def instance_counts(self, build):
        edges = self.edges[build]
        counts = {(self.top, (), ()): 1}
        order = []

        def visit(key, seen):
            if key in seen:
                return
            seen.add(key)
            for child in edges.get(key, {}):
                visit(child, seen)
            order.append(key)

        visit((self.top, (), ()), set())
        for key in reversed(order):
            for child, number in edges.get(key, {}).items():
                counts[child] = counts.get(child, 0) + counts.get(key, 0) * number
        return counts

    # Synthesis of one module with its lanes as black boxes
    def synth_module(self, build, skey):
        key = skey[1]
        name = self.name(skey)
        out = os.path.join(self.work(skey[0]), name)
        started = time.time()
        if self.reusable(out, key[0]):
            rc = 0
        else:
            rc = run(["yosys", "-q", "-l", out + ".yosys.log", "-c", "syn/synth.tcl"],
                     yosys_env(build, key[0], key[1], out, self.lib_dir, "synth", BOXES),
                     out + ".yosys.out", self.time_limit)
        record = {"name": name, "type": key[0], "params": dict(key[1]), "tied": dict(key[2]),
                  "out": out, "error": tool_problem(rc, out + ".yosys.log", self.time_limit,
                                                    "yosys")}
        record["synth_seconds"] = round(time.time() - started)
        record["synth_usage"] = read_time(out + ".yosys.out")
        if record["error"]:
            return [(skey, record)]
        stat = json.load(open(out + ".stat"))["design"]
        rtl = json.load(open(out + ".rtl.stat"))["design"]
        self.fill_stat(record, stat, rtl)
        record["top"] = key[0]
        return [(skey, record)]

    def fill_stat(self, record, stat, rtl):
        by_type = stat["num_cells_by_type"]
        record["cells"] = sum(count for cell, count in by_type.items() if cell.endswith("_R"))
        record["macro_area"] = sum(count * self.cell_area[cell] for cell, count in by_type.items()
                                   if cell.startswith("fake"))
        record["area"] = sum(count * self.cell_area[cell] for cell, count in by_type.items()
                             if cell.endswith("_R"))
        record["lanes"] = [cell for cell in by_type
                           if not cell.endswith("_R") and not cell.startswith("fake")]
        record["multipliers"] = sum(rtl["num_cells_by_type"].get(cell, 0)
                                    for cell in ("$mul", "$macc", "$macc_v2"))

    # Synthesis of tied lanes, each through a wrapper that drives the tied inputs
    def synth_batch(self, build, skeys, batch_name):
        out = os.path.join(self.work(skeys[0][0]), batch_name)
        wrappers = []
        lines = [f"// Tied-input wrappers for synthesis, written by syn/run_synth.py", ""]
        top_ports = []
        top_body = []
        for index, skey in enumerate(skeys):
            key = skey[1]
            ports = self.port_list(build, key)
            tied = dict(key[2])
            wrapper = f"{batch_name}_w{index}"
            wrappers.append(wrapper)
            free = [port for port in ports if port[0] not in tied]
            lines += [f"module {wrapper} ("]
            lines += [f"    {port[0]}{',' if number < len(free) - 1 else ''}"
                      for number, port in enumerate(free)]
            lines += [");", ""]
            for port, direction, width in free:
                lines.append(f"  {direction} wire [{width - 1}:0] {port};")
            params = ", ".join(f".{param}({value})" for param, value in key[1])
            connections = [f".{port}({port})" for port, _, _ in free]
            connections += [f".{port}({value})" for port, value in key[2]]
            lines += ["", f"  {key[0]} #({params}) u_lane ({', '.join(connections)});", "",
                      "endmodule", ""]
            for port, direction, width in free:
                top_ports.append((f"u{index}_{port}", direction, width))
            top_body.append(f"  {wrapper} u_{index} (" + ", ".join(
                f".{port}({'clk' if port == 'clk' else f'u{index}_{port}'})"
                for port, _, _ in free) + ");")
        top_ports = [port for port in top_ports if not port[0].endswith("_clk")]
        lines += [f"module {batch_name} (", "    clk,"]
        lines += [f"    {port[0]}{',' if number < len(top_ports) - 1 else ''}"
                  for number, port in enumerate(top_ports)]
        lines += [");", "", "  input wire clk;"]
        lines += [f"  {direction} wire [{width - 1}:0] {port};" for port, direction, width in top_ports]
        lines += [""] + top_body + ["", "endmodule", ""]
        # Keep an earlier netlist only if it came from the same wrappers
        text = "\n".join(lines)
        same_wrappers = os.path.exists(out + ".wrapper.v") and open(out + ".wrapper.v").read() == text
        with open(out + ".wrapper.v", "w") as handle:
            handle.write(text)

        started = time.time()
        env = yosys_env(build, batch_name, (), out, self.lib_dir, "batch",
                        [box for box in BOXES if box != skeys[0][1][0]], [out + ".wrapper.v"])
        env["MSL_BATCH"] = " ".join(wrappers)
        if same_wrappers and self.reusable(out, skeys[0][1][0]):
            rc = 0
        else:
            rc = run(["yosys", "-q", "-l", out + ".yosys.log", "-c", "syn/synth.tcl"], env,
                     out + ".yosys.out", self.time_limit)
        problem = tool_problem(rc, out + ".yosys.log", self.time_limit, "yosys")
        results = []
        if not problem:
            stat = json.load(open(out + ".stat"))["modules"]
            const = json.load(open(out + ".const.stat"))["modules"]
        for index, skey in enumerate(skeys):
            key = skey[1]
            record = {"name": self.name(skey), "type": key[0], "params": dict(key[1]),
                      "tied": dict(key[2]), "out": out, "batch": batch_name,
                      "instance": f"u_{index}", "error": problem,
                      "synth_seconds": round(time.time() - started),
                      "synth_usage": read_time(out + ".yosys.out") if index == 0 else None}
            if not problem:
                module = self.find_module(stat, wrappers[index])
                if module is None:
                    record["error"] = f"no netlist for {wrappers[index]} in {batch_name}"
                else:
                    self.fill_stat(record, stat[module], const[self.find_module(const, wrappers[index])])
            results.append((skey, record))
        return results

    @staticmethod
    def newer_than_sources(path, module=None):
        """Compare with the module's own file, the include files, the flattened helpers and the script."""
        if not os.path.exists(path):
            return False
        sources = []
        for source in glob.glob(os.path.join(REPO, "rtl", "**", "*.v*"), recursive=True):
            name = os.path.splitext(os.path.basename(source))[0]
            if module is None or name == module or name not in BOXES:
                sources.append(source)
        sources.append(os.path.join(REPO, "syn", "synth.tcl"))
        return os.path.getmtime(path) > max(os.path.getmtime(source) for source in sources)

    @staticmethod
    def timing_reusable(out, timer="openroad"):
        """Keep a timing run of the same timer that is newer than the netlist and the script."""
        script = os.path.join(REPO, "syn", "sta.tcl")
        banner = "OpenROAD" if timer == "openroad" else "OpenSTA"
        return (os.path.exists(out + ".ports") and os.path.exists(out + ".sta.log")
                and os.path.getmtime(out + ".ports") > os.path.getmtime(out + ".stat")
                and os.path.getmtime(out + ".ports") > os.path.getmtime(script)
                and banner in open(out + ".sta.log").read())

    def reusable(self, out, module=None):
        """Keep a netlist of an earlier run when asked to and when its sources are older."""
        return self.reuse and self.newer_than_sources(out + ".stat", module) and "Time spent" in open(
            out + ".yosys.log").read()

    def load(self, path):
        """Read the records of an earlier run."""
        for row in json.load(open(path)):
            key = (row["key"][0], tuple(tuple(item) for item in row["key"][1]),
                   tuple(tuple(item) for item in row["key"][2]))
            self.records[(row["scope"], key)] = row
            self.names.setdefault(row["scope"], {})[key] = row["name"]

    @staticmethod
    def find_module(modules, wrapper):
        for name in modules:
            bare = name.lstrip("\\")
            if bare == wrapper or bare.startswith(wrapper + "$"):
                return name
        return None

    def port_list(self, build, key):
        ports = []
        for line in open(self.ports[(build, (key[0], key[1]))]):
            words = line.split()
            if words and words[0] == "wire":
                direction = "input" if "input" in words else "output"
                width = int(words[words.index("width") + 1]) if "width" in words else 1
                ports.append((words[-1].lstrip("\\"), direction, width))
        return ports

    # Timing of one module, its lanes modelled by their own timing runs
    def time_module(self, build, skey):
        record = self.records[skey]
        if record.get("batch"):
            return
        out = record["out"]
        started = time.time()
        models = {}
        for child in self.edges[build].get(skey[1], {}):
            if child[0].startswith("fake"):
                continue
            model = self.models.get(self.scoped(build, child))
            models.setdefault(child[0], []).append(model)
        merged = {name: merge_models(found) for name, found in models.items()
                  if all(model is not None for model in found)}
        earlier = open(out + ".lanes.lib").read() if os.path.exists(out + ".lanes.lib") else None
        unclocked, assumed = box_liberty(out + ".boxes.il", out + ".lanes.lib", merged)
        strip_lane_parameters(out + ".v", record["lanes"])
        box_lef(out + ".boxes.il", out + ".lanes.lef")
        libs = sorted(glob.glob(os.path.join(self.lib_dir, "*.lib"))) + [out + ".lanes.lib"]
        lefs = [os.path.join(PLATFORM, "lef", name) for name in LEFS] + [out + ".lanes.lef"]
        timer = "sta" if record["type"] in WIRING_ONLY else "openroad"

        # Keep the timing of an earlier run when the netlist and the lane models are the same
        same = (self.reuse and earlier == open(out + ".lanes.lib").read()
                and self.timing_reusable(out, timer))
        rc = 0 if same else run([timer, "-no_init", "-exit", "syn/sta.tcl"], {
            "MSL_LEFS": " ".join(lefs),
            "MSL_STA_LIBS": " ".join(libs),
            "MSL_NETLIST": out + ".v",
            "MSL_TOP": record["top"],
            "MSL_REPORT": out,
        }, out + ".sta.log", self.sta_limit)
        record["sta_seconds"] = round(time.time() - started)
        record["sta_usage"] = read_time(out + ".sta.log")
        problem = tool_problem(rc, out + ".sta.log", self.sta_limit, timer)
        sta_log = open(out + ".sta.log").read()
        if problem or "Error" in sta_log:
            record["error"] = problem or f"timing failed, see {out}.sta.log"
            return
        record.update(parse_timing(out))
        self.name_paths(record)
        inserted = re.findall(r"Inserted (\d+) \S*\s*(?:input )?buffers", sta_log)
        record["buffers"] = sum(int(number) for number in inserted)
        record["timer"] = timer
        record["assumed"] = assumed
        model = read_port_model(out)
        record["through"] = model["through"]
        self.models[skey] = model
        if unclocked:
            record["error"] = "lanes without a clock: " + " ".join(unclocked)

    @staticmethod
    def name_paths(record):
        paths = [path for path in record.get("paths", []) if path["slack"] < 0]
        flops = [path[side].split()[0] for path in paths for side in ("start", "end")]
        if not flops or record.get("batch") or not os.path.exists(record["out"] + ".v"):
            return
        names = register_names(record["out"] + ".v", flops)
        for path in paths:
            for side in ("start", "end"):
                cell = path[side].split()[0]
                path[side] = names.get(cell, path[side])

    def time_batch(self, build, skeys):
        first = self.records[skeys[0]]
        out = first["out"]
        started = time.time()
        libs = sorted(glob.glob(os.path.join(self.lib_dir, "*.lib")))
        lefs = [os.path.join(PLATFORM, "lef", name) for name in LEFS]
        instances = [self.records[skey]["instance"] for skey in skeys]
        same = self.reuse and self.timing_reusable(out) and os.path.exists(out + ".instances")
        rc = 0 if same else run(["openroad", "-no_init", "-exit", "syn/sta.tcl"], {
            "MSL_LEFS": " ".join(lefs),
            "MSL_STA_LIBS": " ".join(libs),
            "MSL_NETLIST": out + ".v",
            "MSL_TOP": first["batch"],
            "MSL_REPORT": out,
            "MSL_INSTANCES": " ".join(instances),
        }, out + ".sta.log", self.sta_limit)
        problem = tool_problem(rc, out + ".sta.log", self.sta_limit, "openroad")
        first["sta_usage"] = read_time(out + ".sta.log")
        if problem or "Error" in open(out + ".sta.log").read():
            for skey in skeys:
                self.records[skey]["error"] = problem or f"timing failed, see {out}.sta.log"
            return
        internal = {}
        for line in open(out + ".instances"):
            inst, slack, start, end = line.split()
            internal[inst] = {"start": start, "end": end, "slack": round(float(slack), 1)}
        rows = [line.split() for line in open(out + ".ports")]
        for skey in skeys:
            record = self.records[skey]
            prefix = "u" + record["instance"][2:] + "_"
            lines = [f"{kind} {bus[len(prefix):]} {slack}\n" for kind, bus, slack in rows
                     if bus.startswith(prefix)]
            with open(out + f".{record['instance']}.ports", "w") as handle:
                handle.writelines(lines)
            model = read_port_model(out + f".{record['instance']}")
            slacks = [internal[record["instance"]]["slack"]] + [
                float(slack) for _, _, slack in (line.split() for line in lines) if slack != "none"]
            record["slack"] = round(min(slacks), 1)
            record["paths"] = [internal[record["instance"]]]
            record["through"] = None
            record["timer"] = "openroad"
            record["sta_seconds"] = round(time.time() - started)
            self.models[skey] = model

    def plan(self, builds):
        """List the synthesis runs, each unique module once, tied lanes in batches."""
        single = {}
        tied = {}
        for build in builds:
            for key in self.instance_counts(build):
                if key[0].startswith("fake"):
                    continue
                skey = self.scoped(build, key)
                if key[2]:
                    tied.setdefault((skey[0], key[0]), {}).setdefault(skey, build)
                    reference = self.scoped(build, (key[0], key[1], ()))
                    single.setdefault(reference, build)
                else:
                    single.setdefault(skey, build)
        runs = [("module", build, [skey]) for skey, build in single.items()]
        for group in tied.values():
            members = sorted(group.items(), key=lambda item: (
                dict(item[0][1][1]).get("SHIFT") != "1", item[0]))
            for first in range(0, len(members), BATCH_SIZE):
                chunk = members[first:first + BATCH_SIZE]
                self.batch_names[chunk[0][0]] = f"{chunk[0][0][1][0]}_tied_{first // BATCH_SIZE}"
                runs.append(("batch", chunk[0][1], [skey for skey, _ in chunk]))
        return runs

    def children_of(self, skey, build):
        return [self.scoped(build, child) for child in self.edges[build].get(skey[1], {})
                if not child[0].startswith("fake")]

    def execute(self, runs, previous):
        """Run synthesis and timing with at most jobs tools at a time, children timed first."""
        def weight(entry):
            kind, build, skeys = entry
            name = self.name(skeys[0])
            return -previous.get(name, 10000 if kind == "module" else 20000)

        waiting = sorted(runs, key=weight)
        self.run_table = list(waiting)
        batch_of = {}
        build_of = {}
        for number, (kind, build, skeys) in enumerate(waiting):
            for skey in skeys:
                batch_of[skey] = number
                build_of[skey] = build
        synthesized = set()
        timed = set()
        timing_started = set()
        total = len(waiting)
        finished = 0
        with concurrent.futures.ThreadPoolExecutor(self.jobs) as pool:
            running = {}
            while True:
                # Start timing runs whose children are all timed, then new syntheses
                while len(running) < self.jobs:
                    ready = None
                    for skey in list(synthesized):
                        group = batch_of[skey]
                        if group in timing_started:
                            continue
                        kind, build, skeys = self.run_table[group]
                        if all(member in synthesized for member in skeys) and all(
                                child in timed for member in skeys
                                for child in self.children_of(member, build_of[member])):
                            ready = group
                            break
                    if ready is not None:
                        timing_started.add(ready)
                        kind, build, skeys = self.run_table[ready]
                        future = pool.submit(self.time_run, kind, build, skeys)
                        running[future] = ("time", ready)
                        continue
                    if not waiting:
                        break
                    kind, build, skeys = waiting.pop(0)
                    if kind == "module":
                        future = pool.submit(self.synth_module, build, skeys[0])
                    else:
                        future = pool.submit(self.synth_batch, build, skeys,
                                             self.batch_names[skeys[0]])
                    running[future] = ("synth", batch_of[skeys[0]])
                if not running:
                    break
                done, _ = concurrent.futures.wait(running, return_when="FIRST_COMPLETED")
                for future in done:
                    step, group = running.pop(future)
                    kind, build, skeys = self.run_table[group]
                    if future.exception() is not None:
                        log(f"{self.name(skeys[0])}: {step} step raised {future.exception()!r}")
                    if step == "synth":
                        if future.exception() is not None:
                            results = [(skey, {"name": self.name(skey), "type": skey[1][0],
                                               "params": dict(skey[1][1]), "tied": dict(skey[1][2]),
                                               "error": f"flow error {future.exception()!r}"})
                                       for skey in skeys]
                        else:
                            results = future.result()
                        for skey, record in results:
                            self.records[skey] = record
                            synthesized.add(skey)
                        failed = [skey for skey in skeys if self.records[skey]["error"]]
                        for skey in failed:
                            timed.add(skey)
                        if len(failed) == len(skeys):
                            timing_started.add(group)
                            finished += 1
                            log(f"{finished}/{total} {self.name(skeys[0])}: "
                                f"{self.records[skeys[0]]['error']}")
                    else:
                        if future.exception() is not None:
                            for skey in skeys:
                                self.records[skey]["error"] = f"flow error {future.exception()!r}"
                        timed.update(skeys)
                        finished += 1
                        record = self.records[skeys[0]]
                        more = f" and {len(skeys) - 1} more" if len(skeys) > 1 else ""
                        slacks = [self.records[skey].get("slack") for skey in skeys]
                        slacks = [slack for slack in slacks if slack is not None]
                        worst = min(slacks) if slacks else None
                        state = record["error"] or f"worst slack {worst} ps"
                        log(f"{finished}/{total} {record['name']}{more} ({skeys[0][0]}): "
                            f"{record.get('cells')} cells, {state}")
                    self.save()

    def time_run(self, kind, build, skeys):
        if kind == "module":
            self.time_module(build, skeys[0])
        else:
            self.time_batch(build, skeys)

    def save(self):
        rows = []
        for (scope, key), record in sorted(self.records.items(), key=lambda item: item[1]["name"]):
            rows.append(dict(record, scope=scope, key=[key[0], list(key[1]), list(key[2])]))
        with open(os.path.join(self.out_root, "modules.json"), "w") as handle:
            json.dump(rows, handle, indent=1)

    def summarize(self, build):
        """Write the module table, the build totals and the FFT comparison of one build."""
        counts = self.instance_counts(build)
        groups = {}
        missing = []
        failing = []
        through = []
        totals = {"cells": 0, "area": 0.0, "macro_area": 0.0, "macros": {}}
        for key, count in counts.items():
            if key[0].startswith("fake"):
                continue
            record = self.records.get(self.scoped(build, key))
            if record is None or record["error"] or record.get("slack") is None:
                reason = record["error"] if record else "not run"
                missing.append((self.name(self.scoped(build, key)), count, reason or "no timing"))
            if record is None or "cells" not in record:
                continue
            totals["cells"] += count * record["cells"]
            totals["area"] += count * record["area"]
            totals["macro_area"] += count * record["macro_area"]
            for child, number in self.edges[build].get(key, {}).items():
                if child[0].startswith("fake"):
                    totals["macros"][child[0]] = totals["macros"].get(child[0], 0) + count * number
            groups.setdefault(key[0], []).append((key, count, record))
            for path in record.get("paths", []):
                if path["slack"] < 0:
                    failing.append((record["name"], path))
            if record.get("through") is not None:
                through.append((record["name"], record["through"]))

        lines = [f"### {build.capitalize()} build", "",
                 "| Module | Parameter sets | Instances | Cells each | Area each (um2) | "
                 "Cells, all instances | Worst setup slack (ps) |",
                 "|---|---|---|---|---|---|---|"]
        for module, group in sorted(groups.items(), key=lambda item: item[0]):
            instances = sum(count for _, count, _ in group)
            cells = [record["cells"] for _, _, record in group]
            areas = [record["area"] for _, _, record in group]
            slacks = [record["slack"] for _, _, record in group if record.get("slack") is not None]
            worst = f"{min(slacks):.1f}" if slacks else "not timed"
            assumed = sorted({lane for _, _, record in group for lane in record.get("assumed", [])})
            if slacks and assumed:
                worst += f" ({', '.join(assumed)} assumed ideal)"
            span = (lambda values, form: form.format(values[0]) if min(values) == max(values)
                    else f"{form.format(min(values))} to {form.format(max(values))}")
            lines.append(f"| {module} | {len(group)} | {instances} | {span(cells, '{}')} | "
                         f"{span(areas, '{:.1f}')} | "
                         f"{sum(count * record['cells'] for _, count, record in group)} | {worst} |")
        macros = ", ".join(f"{number} {macro}" for macro, number in sorted(totals["macros"].items()))
        lines += ["", f"Instance-weighted total: {totals['cells']} standard cells, "
                  f"{totals['area'] / 1e6:.3f} mm2 of standard-cell area, "
                  f"{totals['macro_area'] / 1e6:.3f} mm2 of macros ({macros or 'none'}).", ""]
        lines += self.fft_table(build, counts)
        return lines, totals, failing, missing, through

    def fft_table(self, build, counts):
        edges = self.edges[build]
        lines = []
        cores = [key for key in counts if key[0] == "msl_fft_core"]
        for core in cores:
            bflies = {bfly: number for bfly, number in edges.get(core, {}).items()
                      if bfly[0] == "msl_fft_bfly"}
            before = {"count": 0, "mul": 0, "cells": 0, "area": 0.0}
            after = {"count": 0, "mul": 0, "cells": 0, "area": 0.0, "trivial": 0}
            complete = True
            for bfly, number in bflies.items():
                port = self.records.get(self.scoped(build, (bfly[0], bfly[1], ())))
                tied = self.records.get(self.scoped(build, bfly))
                if not port or not tied or "cells" not in port or "cells" not in tied:
                    complete = False
                    continue
                for side, record in ((before, port), (after, tied)):
                    side["count"] += number
                    side["mul"] += number * record["multipliers"]
                    side["cells"] += number * record["cells"]
                    side["area"] += number * record["area"]
                if tied["multipliers"] == 0:
                    after["trivial"] += number
            if not complete:
                lines += [f"The FFT comparison of {dict(core[1])} is missing butterflies.", ""]
                continue
            distinct = len(bflies)
            lines += [f"One FFT core ({', '.join(f'{k}={v}' for k, v in core[1])}), "
                      f"{counts[core]} in the build:", "",
                      "| Twiddles | Butterflies | 16x16 multipliers | Cells | Area (um2) |",
                      "|---|---|---|---|---|",
                      f"| Through ports | {before['count']} | {before['mul']} | "
                      f"{before['cells']} | {before['area']:.0f} |",
                      f"| Constant, {distinct} distinct | {after['count']} "
                      f"({after['trivial']} without a multiplier) | {after['mul']} | "
                      f"{after['cells']} | {after['area']:.0f} |", ""]
        return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("builds", nargs="+")
    parser.add_argument("--out", default="build/synth")
    parser.add_argument("--top", default="msl_top",
                        help="module to start from, to synthesize and time one unit alone")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--time-limit", type=int, default=1500,
                        help="processor seconds for each synthesis run")
    parser.add_argument("--sta-limit", type=int, default=900,
                        help="processor seconds for each timing run")
    parser.add_argument("--reuse", action="store_true",
                        help="keep the netlists of an earlier run that are newer than the sources")
    parser.add_argument("--report-only", action="store_true",
                        help="summarize the modules.json of an earlier run")
    args = parser.parse_args()

    started = time.time()
    out_root = os.path.abspath(args.out)
    os.makedirs(out_root, exist_ok=True)
    previous = {}
    old = os.path.join(out_root, "modules.json")
    if os.path.exists(old):
        for row in json.load(open(old)):
            previous[row["name"]] = row.get("synth_seconds", 0) + row.get("sta_seconds", 0)
    flow = Flow(out_root, args.jobs, args.time_limit, args.reuse or args.report_only,
                args.sta_limit, args.top)
    if args.report_only:
        flow.load(old)
        for record in flow.records.values():
            flow.name_paths(record)
            if (record["error"] or "").startswith("yosys exit") and record.get("out"):
                record["error"] = tool_problem(1, record["out"] + ".yosys.log", args.time_limit,
                                               "yosys")
    for build in args.builds:
        log(f"elaborating the {build} build")
        flow.discover(build)
        log(f"{len(flow.instance_counts(build))} unique modules in the {build} build")
    if not args.report_only:
        runs = flow.plan(args.builds)
        log(f"synthesizing {sum(len(run[2]) for run in runs)} modules in {len(runs)} runs "
            f"with {args.jobs} jobs")
        flow.execute(runs, previous)

    summary = []
    failed = False
    for build in args.builds:
        lines, totals, failing, missing, through = flow.summarize(build)
        summary += lines
        if failing:
            worst = {}
            for name, path in failing:
                if name not in worst or path["slack"] < worst[name]["slack"]:
                    worst[name] = path
            summary += ["| Module | Startpoint | Endpoint | Slack (ps) |", "|---|---|---|---|"]
            summary += [f"| {name} | {path['start']} | {path['end']} | {path['slack']} |"
                        for name, path in sorted(worst.items())] + [""]
        if missing:
            summary += ["Modules without a result:", ""]
            summary += [f"- {name} ({count} instances): {reason}" for name, count, reason in missing]
            summary.append("")
        if through:
            summary += ["Modules with a path from an input straight to an output:", ""]
            summary += [f"- {name}: {delay} ps" for name, delay in through] + [""]
        failed |= bool(failing or missing)
        log(f"{build} build: {totals['cells']} cells, {len(failing)} failing paths, "
            f"{len(missing)} modules without a result")
    if args.report_only:
        with open(os.path.join(out_root, "summary.md"), "w") as handle:
            handle.write("\n".join(summary) + "\n")
        return
    wall = round(time.time() - started)
    usages = [usage for path in EXECUTED for usage in [read_time(path)] if usage]
    processor = round(sum(usage[2] for usage in usages))
    peak = max((usage[1] for usage in usages), default=0)
    summary.append(f"Wall time of the run: {wall} s with {args.jobs} jobs, {processor} processor "
                   f"seconds in {len(EXECUTED)} tool runs, largest tool run {peak / 1e6:.2f} GB.")
    with open(os.path.join(out_root, "summary.md"), "w") as handle:
        handle.write("\n".join(summary) + "\n")
    log(f"finished in {wall} s, see {os.path.join(out_root, 'summary.md')}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
