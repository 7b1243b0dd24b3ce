#!/usr/bin/env python3
"""Synthesis and timing of the shipped builds on ASAP7, lanes first."""

import argparse
import concurrent.futures
import glob
import gzip
import json
import os
import re
import resource
import shutil
import subprocess
import sys
import threading
import time

REPO = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
PLATFORM = os.path.join(os.environ.get("FLOW_HOME", "/opt/orfs/flow"), "platforms", "asap7")
PERIOD_PS = 2083
BATCH_SIZE = 32
GIGABYTES = 5

# Modules synthesized on their own, every other module is flattened into its parent
BOXES = """
msl_ingest msl_timing msl_cdc msl_equalizer msl_freq msl_cpr msl_frame msl_demap msl_ctrl
msl_ing_lane msl_ing_gs msl_ing_gs_sample msl_tim_lane msl_tim_nco msl_farrow_tap
msl_fft_core msl_fft_bfly msl_cdc_cmul msl_cdc_coef msl_cdc_round msl_cdc_ted msl_cdc_ted_term
msl_eq_lane msl_eq_cmul msl_eq_adder_tree msl_eq_grad msl_eq_radius_error msl_eq_tap_bank
msl_eq_tap_pair msl_freq_lane msl_freq_pair
msl_freq_quartic msl_cordic msl_rotate msl_cpr_est msl_cpr_cov msl_cpr_window
msl_cpr_unwrap msl_cpr_slicer msl_cpr_ctrl msl_cpr_refine msl_cpr_decide msl_cpr_product msl_frame_match msl_frame_rotate msl_demap_llr
msl_demap_set_min msl_monitor msl_regs msl_regs_apb msl_seq
""".split()

STD_LIBS = [
    "asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz",
    "asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib",
]
MACROS = ["fakeram7_64x256", "fakeram7_256x256", "fakeram7_2048x39",
          "fakeregfile_32x46", "fakeregfile_64x64", "fakeregfile_128x64"]
LEFS = [os.path.join(PLATFORM, "lef", name) for name in
        ["asap7_tech_1x_201209.lef", "asap7sc7p5t_28_R_1x_220121a.lef"] +
        [macro + ".lef" for macro in MACROS]]


def log(message):
    print(f"[{time.strftime('%H:%M:%S')}] {message}", flush=True)


def prepare_libs(lib_dir):
    os.makedirs(lib_dir, exist_ok=True)
    for name in STD_LIBS + [macro + ".lib" for macro in MACROS]:
        target = os.path.join(lib_dir, name.removesuffix(".gz"))
        if not os.path.exists(target):
            opener = gzip.open if name.endswith(".gz") else open
            with opener(os.path.join(PLATFORM, "lib", "NLDM", name), "rb") as src, \
                    open(f"{target}.{os.getpid()}.part", "wb") as dst:
                shutil.copyfileobj(src, dst)
            os.rename(f"{target}.{os.getpid()}.part", target)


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


class Flow:
    def __init__(self, out, jobs, synth_limit, sta_limit, reuse=False, gigabytes=GIGABYTES):
        self.out = out
        self.gigabytes = gigabytes
        self.reuse = reuse
        self.lib_dir = os.path.join(out, "lib")
        self.jobs = jobs
        self.limits = {"yosys": synth_limit, "openroad": sta_limit}
        self.declared = declared_parameters()
        self.modules = {}
        self.lock = threading.Lock()
        self.processor = 0.0
        self.peak = 0
        prepare_libs(self.lib_dir)

    def run(self, tool, command, env, log_path):
        """Run one tool niced, limited in memory and processor seconds, and account for it."""
        limit = self.limits[tool]
        memory = self.gigabytes << 30

        def restrict():
            os.nice(10)
            resource.setrlimit(resource.RLIMIT_AS, (memory, memory))
            resource.setrlimit(resource.RLIMIT_CPU, (limit, limit + 10))

        with open(log_path, "w") as handle:
            process = subprocess.Popen(command, cwd=REPO, stdout=handle, stderr=subprocess.STDOUT,
                                       env=dict(os.environ, TMPDIR="/tmp", **env),
                                       preexec_fn=restrict)
            _, status, usage = os.wait4(process.pid, 0)
        used = usage.ru_utime + usage.ru_stime
        with self.lock:
            self.processor += used
            self.peak = max(self.peak, usage.ru_maxrss)
        if os.waitstatus_to_exitcode(status) == 0:
            return None
        if used >= 0.95 * limit:
            return f"{tool} did not finish within {limit} processor seconds"
        return f"{tool} failed, see {log_path}"

    def fresh(self, out, suffixes, sources):
        """Tell whether the files of an earlier run are all newer than their sources."""
        if not self.reuse or not all(os.path.exists(out + suffix) for suffix in suffixes):
            return False
        oldest = min(os.path.getmtime(out + suffix) for suffix in suffixes)
        return all(os.path.getmtime(source) < oldest for source in sources)

    @staticmethod
    def clear(out, suffixes):
        for suffix in suffixes:
            if os.path.exists(out + suffix):
                os.remove(out + suffix)

    def synthesize(self, build, module, params, variants):
        """Synthesize the variants of one module and list the lanes of each."""
        out = os.path.join(self.out, variants[0][0])
        spec = ";".join(" ".join([name] + ties) for name, ties in variants)
        sources = glob.glob(os.path.join(REPO, "rtl", "**", "*.v*"), recursive=True)
        problem = None
        if not (self.fresh(out, [".v", ".lanes", ".stat", ".variants"],
                           sources + [os.path.join(REPO, "syn", "synth.tcl")])
                and open(out + ".variants").read() == spec):
            self.clear(out, [".v", ".lanes", ".stat", ".variants"])
            problem = self.run("yosys", ["yosys", "-q", "-l", out + ".yosys.log", "-c", "syn/synth.tcl"], {
                "MSL_FLIST": f"rtl/msl_{build}.f",
                "MSL_TOP": module,
                "MSL_PARAMS": " ".join(params),
                "MSL_BOXES": " ".join(BOXES),
                "MSL_VARIANTS": spec,
                "MSL_OUT": out,
                "MSL_LIB_DIR": self.lib_dir,
                "MSL_PERIOD_PS": str(PERIOD_PS),
            }, out + ".yosys.out")
            if not problem:
                with open(out + ".variants", "w") as handle:
                    handle.write(spec)
        lanes = {}
        for line in open(out + ".lanes") if not problem else []:
            name, lane_type, lane_params, ties = line.split()
            declared = self.declared[lane_type]
            lane_params = [item for item in lane_params.split(",") if item.split("=")[0] in declared]
            lanes.setdefault(name, [lane_type, lane_params, [] if ties == "-" else ties.split(","), 0])
            lanes[name][3] += 1
        stat = {} if problem else json.load(open(out + ".stat"))["modules"]
        for name, _ in variants:
            record = self.modules[name]
            record.update(netlist=out + ".v", error=problem)
            cells = stat.get("\\" + name, {})
            by_type = cells.get("num_cells_by_type", {})
            record["cells"] = sum(count for cell, count in by_type.items() if cell.endswith("_R"))
            record["area"] = cells.get("area", 0.0)
            record["macros"] = {cell: count for cell, count in by_type.items() if cell.startswith("fake")}
            record["lanes"] = {lane: info[3] for lane, info in lanes.items()}
        return lanes

    def time(self, name):
        """Time one module with the extracted models of its lanes and extract its own."""
        record = self.modules[name]
        out = os.path.join(self.out, name)
        lanes = [os.path.join(self.out, lane) for lane in record["lanes"]]
        libs = sorted(glob.glob(os.path.join(self.lib_dir, "*.lib"))) + [lane + ".lib" for lane in lanes]
        sources = [record["netlist"], os.path.join(REPO, "syn", "sta.tcl"),
                   os.path.join(REPO, "syn", "msl.sdc")] + [lane + ".lib" for lane in lanes]
        if self.fresh(out, [".lib", ".lef", ".slack"], sources):
            problem = None
        else:
            self.clear(out, [".lib", ".lef", ".slack"])
            problem = self.run("openroad", ["openroad", "-no_init", "-exit", "syn/sta.tcl"], {
                "MSL_CELL": name,
                "MSL_OUT": out,
                "MSL_NETLIST": record["netlist"],
                "MSL_LIBS": " ".join(libs),
                "MSL_LEFS": " ".join(LEFS + [lane + ".lef" for lane in lanes]),
            }, out + ".sta.log")
        text = open(out + ".sta.log").read()
        if problem or re.search(r"^\[?ERROR|^Error", text, re.M) or not os.path.exists(out + ".lib"):
            record["error"] = problem or f"timing failed, see {out}.sta.log"
            return
        lines = open(out + ".slack").read().splitlines()
        if lines[0] == "none":
            record["error"] = "no timed path"
        else:
            record.update(slack=float(lines[0]), start=lines[1], end=lines[2])

    def execute(self, roots, params):
        """Synthesize from the top down, then time each module once its lanes have models."""
        pending = set()
        with concurrent.futures.ThreadPoolExecutor(self.jobs) as pool:
            running = {}
            for build, name, module in roots:
                self.modules[name] = {"type": module, "params": params, "ties": [], "build": build}
                running[pool.submit(self.synthesize, build, module, params, [(name, [])])] = (
                    "synth", build, [name])
            while running:
                done, _ = concurrent.futures.wait(running, return_when="FIRST_COMPLETED")
                for future in done:
                    step, build, names = running.pop(future)
                    if future.exception():
                        for name in names:
                            self.modules[name]["error"] = f"flow error {future.exception()!r}"
                    if step == "synth":
                        pending.update(names)
                        groups = {}
                        found = {} if future.exception() else future.result()
                        for lane, (lane_type, params, ties, _) in found.items():
                            if lane in self.modules or lane_type.startswith("fake"):
                                continue
                            self.modules[lane] = {"type": lane_type, "params": params, "ties": ties,
                                                  "build": build}
                            groups.setdefault((lane_type, tuple(params)), []).append((lane, ties))
                        for (lane_type, params), variants in groups.items():
                            for first in range(0, len(variants), BATCH_SIZE):
                                batch = variants[first:first + BATCH_SIZE]
                                running[pool.submit(self.synthesize, build, lane_type, list(params),
                                                    batch)] = ("synth", build, [v[0] for v in batch])
                    else:
                        record = self.modules[names[0]]
                        log(f"{names[0]} ({record['type']}): {record.get('cells')} cells, "
                            f"{record.get('error') or 'worst slack %.1f ps' % record['slack']}")
                # Time every module whose lanes all have a result
                for name in sorted(pending):
                    record = self.modules[name]
                    lanes = [self.modules.get(lane) for lane in record.get("lanes", {})]
                    if not record.get("error") and not all(
                            lane and ("slack" in lane or lane.get("error")) for lane in lanes):
                        continue
                    pending.discard(name)
                    failed = sorted({lane["type"] for lane in lanes if lane.get("error")})
                    if failed and not record.get("error"):
                        record["error"] = "lanes without a model: " + " ".join(failed)
                    if record.get("error"):
                        log(f"{name} ({record['type']}): {record['error']}")
                    else:
                        running[pool.submit(self.time, name)] = ("time", None, [name])

    def instances(self, root):
        counts = {}

        def visit(name, number):
            counts[name] = counts.get(name, 0) + number
            for lane, each in self.modules[name].get("lanes", {}).items():
                if lane in self.modules:
                    visit(lane, number * each)

        visit(root, 1)
        return counts

    def summarize(self, build, root):
        counts = self.instances(root)
        groups = {}
        missing = []
        failing = []
        cells = 0
        area = 0.0
        macros = {}
        for name, number in counts.items():
            record = self.modules[name]
            groups.setdefault(record["type"], []).append((number, record))
            if record.get("error") or "slack" not in record:
                missing.append(f"- {name} ({record['type']}, {number} instances): "
                               f"{record.get('error') or 'not timed'}")
            elif record["slack"] < 0:
                failing.append(f"| {name} | {record['start']} | {record['end']} | {record['slack']} |")
            cells += number * record.get("cells", 0)
            area += number * record.get("area", 0.0)
            for macro, each in record.get("macros", {}).items():
                macros[macro] = macros.get(macro, 0) + number * each
        lines = [f"### {build.capitalize()} build ({root})", "",
                 "| Module | Parameter sets | Instances | Cells each | Area each (um2) | "
                 "Cells, all instances | Worst setup slack (ps) |", "|---|---|---|---|---|---|---|"]
        for module, group in sorted(groups.items()):
            each = sorted(record.get("cells", 0) for _, record in group)
            areas = sorted(record.get("area", 0.0) for _, record in group)
            slacks = [record["slack"] for _, record in group if "slack" in record]
            lines.append(f"| {module} | {len(group)} | {sum(number for number, _ in group)} | "
                         f"{each[0] if each[0] == each[-1] else f'{each[0]} to {each[-1]}'} | "
                         f"{areas[0]:.1f}{'' if areas[0] == areas[-1] else f' to {areas[-1]:.1f}'} | "
                         f"{sum(number * record.get('cells', 0) for number, record in group)} | "
                         f"{f'{min(slacks):.1f}' if slacks else 'not timed'} |")
        listed = ", ".join(f"{number} {macro}" for macro, number in sorted(macros.items()))
        lines += ["", f"Instance-weighted total: {cells} standard cells, {area / 1e6:.3f} mm2, "
                  f"macros: {listed or 'none'}.", ""]
        if failing:
            lines += ["| Module | Startpoint | Endpoint | Slack (ps) |", "|---|---|---|---|"]
            lines += failing + [""]
        if missing:
            lines += ["Modules without a result:", ""] + missing + [""]
        log(f"{build} build: {cells} cells, {len(failing)} modules with negative slack, "
            f"{len(missing)} modules without a result")
        return lines, bool(failing or missing)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("builds", nargs="+")
    parser.add_argument("--out", default="build/synth")
    parser.add_argument("--top", default="msl_top", help="module to start from")
    parser.add_argument("-G", dest="params", action="append", default=[], metavar="NAME=VALUE",
                        help="parameter of the module named by --top")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--synth-limit", type=int, default=1500,
                        help="processor seconds for each synthesis run")
    parser.add_argument("--sta-limit", type=int, default=900,
                        help="processor seconds for each timing run")
    parser.add_argument("--gigabytes", type=int, default=GIGABYTES,
                        help="memory of each tool run, in GB")
    parser.add_argument("--reuse", action="store_true",
                        help="keep the results of an earlier run that are newer than their sources")
    args = parser.parse_args()

    started = time.time()
    out = os.path.abspath(args.out)
    flow = Flow(out, args.jobs, args.synth_limit, args.sta_limit, args.reuse, args.gigabytes)
    roots = [(build, f"{args.top}_{build}", args.top) for build in args.builds]
    log(f"synthesizing {args.top} of the {' and '.join(args.builds)} builds with {args.jobs} jobs")
    flow.execute(roots, args.params)

    summary = []
    failed = False
    for build, root, _ in roots:
        lines, bad = flow.summarize(build, root)
        summary += lines
        failed |= bad
    wall = time.time() - started
    summary.append(f"Wall time {wall:.0f} s with {args.jobs} jobs, {flow.processor:.0f} processor "
                   f"seconds, largest tool run {flow.peak / 1e6:.2f} GB.")
    with open(os.path.join(out, "summary.md"), "w") as handle:
        handle.write("\n".join(summary) + "\n")
    with open(os.path.join(out, "modules.json"), "w") as handle:
        json.dump(flow.modules, handle, indent=1, sort_keys=True)
    log(f"finished in {wall:.0f} s, see {os.path.join(out, 'summary.md')}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
