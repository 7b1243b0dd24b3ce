#!/usr/bin/env python3
"""Gate-level runs of the unit netlists at P = 32."""

import argparse
import glob
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import time

REPO = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(REPO, "syn"))
import synth  # noqa: E402

CELLS = os.path.join(synth.PLATFORM, "verilog", "stdcell")
COMBINATIONAL = [
    "asap7sc7p5t_AO_RVT_TT_201020.v",
    "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
    "asap7sc7p5t_OA_RVT_TT_201020.v",
    "asap7sc7p5t_SIMPLE_RVT_TT_201020.v",
]
SEQUENTIAL = "asap7sc7p5t_SEQ_RVT_TT_220101.v"
UNITS = ["ctrl", "frame", "cpr", "ingest", "freq", "timing", "demap", "equalizer", "cdc"]
TEST = "top_e2e_p32"
SYNTH_SECONDS = 1800
GIGABYTES = 10
SPLIT_CELLS = 500000

# Sample, symbol and error buses, which the specification leaves undefined until data arrives
DATA_OUTPUT = re.compile(r"_(x|y)$|_tdata$|^frq_ph$|^cdc_ted$")

# Checkers bound to a unit that see only its ports, and so stay in with its netlist
PORT_CHECKERS = ["msl_commit_travel_chk"]


def log(message):
    print(f"[{time.strftime('%H:%M:%S')}] {message}", flush=True)


def resident(session):
    """Return the resident memory in GB of every process of a session."""
    listing = subprocess.run(["ps", "-o", "rss=", "--sid", str(session)], capture_output=True, text=True)
    return sum(int(field) for field in listing.stdout.split()) / (1 << 20)


def run(command, log_path, cwd=REPO, env=None, timeout=None, limit=None, watch=None, mode="w"):
    """Run a tool with its output in log_path and return its exit code.

    With watch, the resident memory of the tool and its children is held under that many GB.
    """
    started = time.time()
    with open(log_path, mode) as handle:
        process = subprocess.Popen(command, cwd=cwd, env=env, stdout=handle, stderr=subprocess.STDOUT,
                                   preexec_fn=limit, start_new_session=True)
        try:
            while True:
                try:
                    return process.wait(timeout=timeout if watch is None else 2)
                except subprocess.TimeoutExpired:
                    if watch is None or (timeout and time.time() - started > timeout):
                        handle.write(f"\ntimeout after {timeout} s\n")
                        return "timeout"
                    used = resident(process.pid)
                    if used > watch:
                        handle.write(f"\nstopped at {used:.1f} GB resident, above {watch} GB\n")
                        return "memory"
        finally:
            # Stop what the tool left running (abc outlives a yosys that was killed)
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
            process.wait()


def limits(gigabytes, seconds=None):
    """Return the memory and processor-time limits of one tool process."""
    # Stay under a hard limit set by the caller, because raising it would fail in the child
    _, hard = resource.getrlimit(resource.RLIMIT_AS)
    memory = gigabytes << 30
    if hard != resource.RLIM_INFINITY:
        memory = min(memory, hard)

    def apply():
        resource.setrlimit(resource.RLIMIT_AS, (memory, memory))
        if seconds:
            # Leave a margin above the soft limit, so that the tool gets SIGXCPU rather than SIGKILL
            resource.setrlimit(resource.RLIMIT_CPU, (seconds, seconds + 10))
    return apply


def synthesize(unit, out, lib_dir, seconds, gigabytes):
    netlist = os.path.join(out, f"msl_{unit}.v")
    env = dict(os.environ, TMPDIR="/tmp", MSL_FLIST="rtl/msl_p32.f", MSL_TOP=f"msl_{unit}",
               MSL_PARAMS="", MSL_BOXES="", MSL_OUT=netlist[:-2],
               MSL_LIB_DIR=lib_dir, MSL_PERIOD_PS=str(synth.PERIOD_PS))
    started = time.time()
    before = resource.getrusage(resource.RUSAGE_CHILDREN)
    if os.path.exists(netlist):
        os.remove(netlist)

    # Cut the run at the processor limit, and at twice that in wall time on a loaded machine
    rc = run(["yosys", "-q", "-l", netlist[:-2] + ".log", "-c", "syn/synth.tcl"],
             netlist[:-2] + ".out", env=env, timeout=2 * seconds,
             limit=limits(gigabytes, seconds))
    after = resource.getrusage(resource.RUSAGE_CHILDREN)
    used = after.ru_utime + after.ru_stime - before.ru_utime - before.ru_stime
    note = f"{time.time() - started:.0f} s wall, {used:.0f} s processor"
    log_path = netlist[:-2] + ".log"
    peak = re.findall(r"MEM: ([\d.]+) MB peak", open(log_path).read()) if os.path.exists(log_path) else []
    if peak:
        note += f", {float(peak[-1]) / 1024:.1f} GB peak"
    if rc != 0 or not os.path.exists(netlist):
        if rc == -signal.SIGXCPU or used >= seconds:
            rc = f"{rc}, processor limit of {seconds} s reached"
        return None, f"yosys exit {rc}, {note}"
    return netlist, note


def ports(netlist, module=None):
    """Read the port directions and widths from a module header of a netlist."""
    found = []
    inside = module is None
    for line in open(netlist):
        if not inside:
            inside = re.match(rf"module\s+{module}\b", line) is not None
            continue
        match = re.match(r"\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+);", line)
        if match:
            width = abs(int(match.group(2)) - int(match.group(3))) + 1 if match.group(2) else 1
            found.append((match.group(1), match.group(4), width))
        elif re.match(r"\s*(assign\b|\w+_ASAP7_)", line):
            break
    return found


def write_unit_header(module, netlist, path, lane=False):
    """Write the instance with idle inputs and the checks of its outputs."""
    connections = []
    declarations = []
    checks = []
    data = []
    for direction, name, width in ports(netlist, module):
        if direction == "input":
            if name == "clk":
                value = "clk"
            elif name.endswith("rst_n"):
                value = "rst_n"
            elif name.endswith("iso"):
                value = "iso"
            elif name.endswith("ready"):
                value = f"{{{width}{{1'b1}}}}"
            else:
                value = f"{{{width}{{1'b0}}}}"
        else:
            value = name
            declarations.append(f"  wire [{width - 1}:0] {name};")
            check = f"      if (^{name} === 1'bx) report(\"{name}\");"
            (data if DATA_OUTPUT.search(name) else checks).append(check)
        connections.append(f"      .{name}({value})")

    # Check every output of a lane once idle input has flushed its pipeline, because a lane
    # carries mostly datapath values that no reset clears
    if lane:
        data += checks
        checks = []
    flushed = [] if checks else data
    lines = [f"`define GATE_UNIT \"{module}\""] + declarations
    lines += ["", f"  {module} u_dut (", ",\n".join(connections), "  );", "",
              "  task check_outputs;", "    begin"] + checks + ["    end", "  endtask", "",
              "  task check_flushed;", "    begin"] + flushed + ["    end", "  endtask"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return len(checks), len(flushed)


def macro_models(netlist):
    text = open(netlist).read()
    return [path for path in sorted(glob.glob(os.path.join(REPO, "dv/units/ram/fake*.sv")))
            if re.search(rf"\b{os.path.basename(path)[:-3]}\b", text)]


def measured(log_path):
    """Return the wall time and peak memory that /usr/bin/time wrote at the end of a log."""
    found = re.findall(r"^measured ([\d.]+) s, (\d+) KB", open(log_path).read(), re.M)
    return f"{float(found[-1][0]):.0f} s, {int(found[-1][1]) / (1 << 20):.1f} GB" if found else "not measured"


def reset_test(module, sources, out, gigabytes, rtl=False, lane=False):
    """Run a netlist in Icarus from X through reset and return the verdict."""
    work = os.path.join(out, f"reset_{module}")
    os.makedirs(work, exist_ok=True)
    checked, flushed = write_unit_header(module, sources[0], os.path.join(work, "gate_unit.vh"), lane)
    if checked + flushed == 0:
        return "FAIL (no output found in the netlist header)"
    cells = [os.path.join(CELLS, name) for name in COMBINATIONAL + [SEQUENTIAL, "empty.v"]]
    models = sorted({model for source in sources for model in macro_models(source)})

    # Find the RTL of lanes that stand in for their netlists in the library folders
    library = []
    if rtl:
        library = ["-Y", ".v"]
        for entry in flatten("rtl/msl_p32.f"):
            if entry.startswith("+incdir+"):
                library += ["-I", entry[len("+incdir+"):]]
        for folder in sorted(glob.glob(os.path.join(REPO, "rtl", "*", ""))):
            library += ["-y", folder]
    timer = ["/usr/bin/time", "-f", "measured %e s, %M KB"]
    rc = run(timer + ["iverilog", "-g2012", "-s", "tb_gate_reset", "-o", os.path.join(work, "tb.vvp"),
                "-I", work] + library + ["dv/gate/tb_gate_reset.v"] + sources + models + cells,
                os.path.join(work, "compile.log"), limit=limits(gigabytes))
    compiled = measured(os.path.join(work, "compile.log"))
    if rc != 0:
        return f"FAIL (Icarus compile exit {rc}, {compiled}, see {work}/compile.log)"
    rc = run(timer + ["vvp", "-n", os.path.join(work, "tb.vvp")], os.path.join(work, "sim.log"),
                cwd=work, timeout=1800, limit=limits(gigabytes))
    simulated = measured(os.path.join(work, "sim.log"))
    text = open(os.path.join(work, "sim.log")).read()
    for line in text.splitlines():
        if line.startswith(("X or Z", "reset released", "GATE RESET")):
            print(f"  {line}")
    note = f"compile {compiled}, run {simulated}"
    if rc == 0 and "GATE RESET PASSED" in text:
        if checked:
            return f"PASS ({checked} control outputs, {note})"
        return f"PASS ({flushed} outputs known after the flush, {note})"
    return f"FAIL (vvp exit {rc}, {note}, see {work}/sim.log)"


def by_lane(unit, out, jobs, seconds, reuse):
    """Synthesize a unit with syn/synth.py, each lane a module of its own, and time it."""
    flow = synth.Flow(os.path.join(out, "lanes", unit), jobs, seconds, seconds, reuse)
    root = f"msl_{unit}_p32"
    started = time.time()
    flow.execute([("p32", root, f"msl_{unit}")], [])
    names = flow.instances(root)
    missing = [name for name in names if not os.path.exists(flow.modules[name].get("netlist", ""))]
    cells = sum(number * flow.modules[name].get("cells", 0) for name, number in names.items())
    note = (f"{len(names)} modules, {cells} cells, {time.time() - started:.0f} s wall, "
            f"{flow.processor:.0f} s processor, {flow.peak / (1 << 20):.1f} GB largest run")
    return flow, root, missing, note


def subtree(flow, name):
    """Return the cell count and the netlist files of a module with every lane below it."""
    names = flow.instances(name)
    cells = sum(number * flow.modules[lane].get("cells", 0) for lane, number in names.items())
    files = [flow.modules[name]["netlist"]]
    files += sorted({flow.modules[lane]["netlist"] for lane in names} - set(files))
    return cells, files


def write_wrappers(flow, lanes, path):
    """Write a module of each lane's netlist name around its RTL."""
    with open(path, "w") as handle:
        for lane in sorted(lanes):
            record = flow.modules[lane]
            found = ports(record["netlist"], lane)
            ties = [tie.split("=", 1) for tie in record["ties"]]
            handle.write(f"module {lane} (\n    " + ",\n    ".join(
                [name for _, name, _ in found] + [port for port, _ in ties]) + "\n);\n")
            for direction, name, width in found:
                handle.write(f"  {direction} [{width - 1}:0] {name};\n")

            # Accept the tied inputs that the parent still connects, and tie them again here
            for port, _ in ties:
                handle.write(f"  input {port};\n")
            params = [f".{name}({value})" for name, value in
                      (param.split("=", 1) for param in record["params"])]
            connections = [f".{name}({name})" for _, name, _ in found]
            connections += [f".{port}({value})" for port, value in ties]
            handle.write(f"  {record['type']} " + (f"#({', '.join(params)}) " if params else "") +
                         "u_lane (\n    " + ",\n    ".join(connections) + "\n  );\nendmodule\n\n")


def lane_tests(flow, name, out, cells_limit, gigabytes, seen=None):
    """Take a module through reset whole, or split into its own logic and its lanes."""
    inner = seen is not None
    seen = set() if seen is None else seen
    seen.add(name)
    cells, files = subtree(flow, name)
    record = flow.modules[name]
    lanes = [lane for lane in record.get("lanes", {}) if lane in flow.modules]
    if cells <= cells_limit or not lanes:
        log(f"{name}: reset from X in Icarus, {cells} cells in {len(files)} netlists")
        return [(name, f"reset from X, whole, {cells} cells",
                 reset_test(name, files, out, gigabytes, lane=inner))]

    # Stand the RTL in for each lane, then take every lane through reset on its own
    work = os.path.join(out, f"reset_{name}")
    os.makedirs(work, exist_ok=True)
    wrappers = os.path.join(work, "lanes_rtl.v")
    write_wrappers(flow, lanes, wrappers)
    log(f"{name}: reset from X in Icarus, {record['cells']} cells, {len(lanes)} lane types in RTL")
    verdicts = [(name, f"reset from X, own {record['cells']} cells, lanes in RTL",
                 reset_test(name, [record["netlist"], wrappers], out, gigabytes, True, inner))]
    for lane in sorted(lanes):
        if lane not in seen:
            verdicts += lane_tests(flow, lane, out, cells_limit, gigabytes, seen)
    return verdicts


def top_netlists(flow, root, unit, out):
    """Return the netlists of a unit for tb_top, the top renamed to the unit, and its lanes."""
    _, files = subtree(flow, root)
    renamed = os.path.join(out, f"msl_{unit}.lanes.v")
    text = open(files[0]).read()
    with open(renamed, "w") as handle:
        handle.write(re.sub(rf"^module {root}\b", f"module msl_{unit}", text, flags=re.M))
    return [renamed] + files[1:], [name for name in flow.instances(root) if name != root]


def flatten(path):
    """List the entries of a Verilator file list, nested lists expanded."""
    entries = []
    for line in open(os.path.join(REPO, path)):
        line = line.strip()
        if line.startswith("-f "):
            entries += flatten(line[3:])
        elif line:
            entries.append(line)
    return entries


def defined_modules(paths):
    names = set()
    for path in paths:
        names.update(re.findall(r"^module\s+(\w+)", open(os.path.join(REPO, path)).read(), re.M))
    return names


def verilator(command, log_path, jobs, mdir, prefix, gigabytes):
    """Verilate, then build the C++ in a second make, as the regression runner does."""
    # Watch resident memory instead of limiting address space, which Verilator reserves far ahead
    if run(command, log_path, watch=gigabytes) != 0:
        return False
    target = [f"{prefix}.mk"]
    if os.path.exists(os.path.join(mdir, f"{prefix}_hier.mk")):
        target = [f"{prefix}_hier.mk", "hier_build"]
    env = dict(os.environ)
    if shutil.which("ccache"):
        env.update(OBJCACHE="ccache", CCACHE_BASEDIR=env.get("CCACHE_BASEDIR", REPO),
                   CCACHE_SLOPPINESS="pch_defines,time_macros,include_file_mtime,include_file_ctime")
    make = ["make", "-C", mdir, "-j", str(jobs), "-f"] + target + [
        "OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]
    return run(make, log_path, env=env, watch=gigabytes, mode="a") == 0


def top_test(netlists, out, jobs, reuse, gigabytes, blocks=()):
    """Build tb_top with the netlists in place of their RTL and run the end-to-end test."""
    common = ["--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
              "--x-assign", "unique", "--x-initial", "unique"]
    checkers = sorted(glob.glob(os.path.join(REPO, "dv/sva/*.sv")))
    obj = os.path.join(out, "tb_top")
    lib = os.path.join(out, "fft_lib")

    # Build the FFT libraries
    started = time.time()
    for kind, inverse in (("forward", 0), ("inverse", 1)):
        if reuse and os.path.exists(os.path.join(lib, kind, f"libmsl_fft_lib_{kind}.a")):
            log(f"{kind} FFT library of an earlier run kept")
            continue
        log(f"building the {kind} FFT library")
        mdir = os.path.join(lib, kind)
        os.makedirs(mdir, exist_ok=True)
        command = ["verilator", "--cc", "--lib-create", f"msl_fft_lib_{kind}",
                   "--prefix", f"Vmsl_fft_lib_{kind}", "--top-module", "msl_fft_lib",
                   f"-GINVERSE={inverse}"] + common + [
                   "-Mdir", mdir, "-f", "rtl/msl_p32.f"] + checkers + ["dv/verilator/msl_fft_lib.sv"]
        if not verilator(command, f"{mdir}.log", jobs, mdir, f"Vmsl_fft_lib_{kind}", gigabytes):
            return f"FAIL (FFT library build, see {mdir}.log)", None

    # Put the netlists in place of their unit tops
    replaced = {f"rtl/{unit}/msl_{unit}.v" for unit in netlists}
    sources = [entry for entry in flatten("rtl/msl_p32.f")
               if entry not in replaced and not entry.endswith("/msl_fft_core.v")]
    os.makedirs(obj, exist_ok=True)
    with open(os.path.join(obj, "rtl.f"), "w") as handle:
        handle.write("\n".join(sources) + "\n")
    inside = defined_modules(replaced)
    kept = []
    for path in checkers:
        target = re.search(r"^bind\s+(\w+)", open(path).read(), re.M)
        name = os.path.basename(path)[:-3]
        if target and target.group(1) in inside and name not in PORT_CHECKERS:
            log(f"checker {name} left out, it looks inside {target.group(1)}")
            continue
        reached = [unit for unit in netlists
                   if re.search(rf"(?<![\w.])u_{unit}\.", open(path).read())]
        if reached:
            log(f"checker {name} left out, it looks inside u_{', u_'.join(reached)}")
            continue
        kept.append(path)
    cells = [os.path.join(CELLS, name) for name in COMBINATIONAL + ["dff.v"]]
    files = [path for paths in netlists.values() for path in paths]
    macros = sorted({model for path in files for model in macro_models(path)})

    # Compile each lane netlist once, as its own hierarchical block
    config = os.path.join(out, "lanes.vlt")
    with open(config, "w") as handle:
        handle.write("`verilator_config\n" + "".join(
            f'hier_block -module "{name}"\n' for name in sorted(set(blocks))))
    fft = ["dv/verilator/msl_fft_core_stub.sv"]
    for kind in ("forward", "inverse"):
        fft += [f"{lib}/{kind}/msl_fft_lib_{kind}.sv", f"{lib}/{kind}/libmsl_fft_lib_{kind}.a"]
    c_files = sorted(glob.glob(os.path.join(REPO, "dv/model/*.c")) +
                     glob.glob(os.path.join(REPO, "dv/channel/*.c")) +
                     glob.glob(os.path.join(REPO, "dv/top/*.c")))
    command = ["verilator", "--main", "--exe"] + common + [
        "-Wno-SPECIFYIGN", "--hierarchical", "dv/verilator/hier.vlt", config,
        "--top-module", "tb_top", "-Mdir", obj, "-o", "Vtb_top",
        "+incdir+dv/model", "+incdir+dv/channel", "+incdir+dv/top",
        "-f", os.path.join(obj, "rtl.f")] + fft + files + cells + [
        "dv/gate/asap7_flops.v"] + macros + kept + sorted(glob.glob(os.path.join(REPO, "dv/top/*.sv"))) + c_files + [
        "-CFLAGS", f"-I{REPO}/dv/model -I{REPO}/dv/channel -I{REPO}/sw/include", "-LDFLAGS", "-lm"]
    log(f"building tb_top with the netlists of {', '.join(sorted(netlists))}")
    if not verilator(command, f"{obj}.log", jobs, obj, "Vtb_top", gigabytes):
        return f"FAIL (tb_top build, see {obj}.log)", None
    built = time.time() - started

    # Run the test with the arguments of its list entry
    arguments = None
    for line in open(os.path.join(REPO, "dv/long_tests.list")):
        fields = [field.strip() for field in line.split("|")]
        if fields[0] == TEST:
            arguments = fields[3].split()
    work = os.path.join(out, TEST)
    os.makedirs(work, exist_ok=True)
    log(f"running {TEST} ({built:.0f} s of build)")
    started = time.time()
    rc = run([os.path.join(obj, "Vtb_top"), "+verilator+rand+reset+2"] + arguments,
             os.path.join(work, "sim.log"), cwd=work, env=dict(os.environ, REPO=REPO), timeout=3600)
    text = open(os.path.join(work, "sim.log")).read()
    seconds = time.time() - started
    if rc == 0 and re.search(r"^TEST PASSED", text, re.M) and "TEST FAILED" not in text:
        return f"PASS (build {built:.0f} s, run {seconds:.0f} s)", seconds
    return f"FAIL (exit {rc}, see {work}/sim.log)", seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="*", default=["ctrl", "frame"],
                        help=f"units to synthesize and reset, from {' '.join(UNITS)}")
    parser.add_argument("--top", nargs="*", default=["ctrl"],
                        help=f"units whose netlists replace their RTL in {TEST}")
    parser.add_argument("--out", default="build/gate")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--synth-seconds", type=int, default=SYNTH_SECONDS,
                        help="processor seconds allowed to each flat synthesis")
    parser.add_argument("--gigabytes", type=int, default=GIGABYTES,
                        help="address space allowed to each synthesis and Icarus process")
    parser.add_argument("--lanes", action="store_true",
                        help="synthesize with syn/synth.py, each lane a module of its own")
    parser.add_argument("--split-cells", type=int, default=SPLIT_CELLS,
                        help="largest netlist taken through reset whole with --lanes")
    parser.add_argument("--reuse", action="store_true",
                        help="keep the netlists and FFT libraries already in --out")
    args = parser.parse_args()

    out = os.path.abspath(args.out)
    lib_dir = os.path.join(out, "lib")
    synth.prepare_libs(lib_dir)
    verdicts = []
    netlists = {}
    blocks = []
    for unit in dict.fromkeys(args.units + args.top):
        if args.lanes:
            log(f"synthesizing msl_{unit} lane by lane")
            flow, root, missing, note = by_lane(unit, out, args.jobs, args.synth_seconds, args.reuse)
            log(f"msl_{unit}: {note}")
            if missing:
                verdicts.append((unit, "synthesis", f"FAIL (no netlist of {' '.join(missing)}, {note})"))
                continue
            netlists[unit], lanes = top_netlists(flow, root, unit, out)
            blocks += lanes
            if unit in args.units:
                verdicts += lane_tests(flow, root, out, args.split_cells, args.gigabytes)
            continue
        netlist = os.path.join(out, f"msl_{unit}.v")
        if args.reuse and os.path.exists(netlist):
            log(f"msl_{unit}: netlist of an earlier run kept")
        else:
            log(f"synthesizing msl_{unit}")
            netlist, note = synthesize(unit, out, lib_dir, args.synth_seconds, args.gigabytes)
            log(f"msl_{unit}: {note}")
            if netlist is None:
                verdicts.append((unit, "synthesis", f"FAIL ({note})"))
                continue
        netlists[unit] = [netlist]
        log(f"msl_{unit}: reset from X in Icarus")
        verdicts.append((unit, "reset from X", reset_test(f"msl_{unit}", [netlist], out, args.gigabytes)))

    if args.top:
        missing = [unit for unit in args.top if unit not in netlists]
        if missing:
            verdict = f"FAIL (no netlist of {', '.join(missing)})"
        else:
            verdict, _ = top_test({unit: netlists[unit] for unit in args.top}, out, args.jobs,
                                  args.reuse, args.gigabytes, blocks)
        verdicts.append(("+".join(args.top), TEST, verdict))

    print("== gate-level verdicts")
    for unit, check, verdict in verdicts:
        print(f"{verdict.split()[0]} {unit} {check}: {verdict}")
    sys.exit(0 if all(verdict.startswith("PASS") for _, _, verdict in verdicts) else 1)


if __name__ == "__main__":
    main()
