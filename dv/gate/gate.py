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

# Sample, symbol and error buses, which the specification leaves undefined until data arrives
DATA_OUTPUT = re.compile(r"_(x|y)$|_tdata$|^frq_ph$|^cdc_ted$")

# Checkers bound to a unit that see only its ports, and so stay in with its netlist
PORT_CHECKERS = ["msl_commit_travel_chk"]


def log(message):
    print(f"[{time.strftime('%H:%M:%S')}] {message}", flush=True)


def run(command, log_path, cwd=REPO, env=None, timeout=None, limit=None):
    """Run a tool with its output in log_path and return its exit code."""
    with open(log_path, "w") as handle:
        process = subprocess.Popen(command, cwd=cwd, env=env, stdout=handle, stderr=subprocess.STDOUT,
                                   preexec_fn=limit, start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            handle.write(f"\ntimeout after {timeout} s\n")
            return "timeout"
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


def ports(netlist):
    """Read the port directions and widths from the module header of a netlist."""
    found = []
    for line in open(netlist):
        match = re.match(r"\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+);", line)
        if match:
            width = abs(int(match.group(2)) - int(match.group(3))) + 1 if match.group(2) else 1
            found.append((match.group(1), match.group(4), width))
        elif re.match(r"\s*(assign\b|\w+_ASAP7_)", line):
            break
    return found


def write_unit_header(unit, netlist, path):
    """Write the instance with idle inputs and the check of every control output."""
    connections = []
    declarations = []
    checks = []
    for direction, name, width in ports(netlist):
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
            if not DATA_OUTPUT.search(name):
                checks.append(f"      if (^{name} === 1'bx) report(\"{name}\");")
        connections.append(f"      .{name}({value})")
    lines = [f"`define GATE_UNIT \"msl_{unit}\""] + declarations
    lines += ["", f"  msl_{unit} u_dut (", ",\n".join(connections), "  );", "",
              "  task check_outputs;", "    begin"] + checks + ["    end", "  endtask"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return len(checks)


def macro_models(netlist):
    text = open(netlist).read()
    return [path for path in sorted(glob.glob(os.path.join(REPO, "dv/units/ram/fake*.sv")))
            if re.search(rf"\b{os.path.basename(path)[:-3]}\b", text)]


def reset_test(unit, netlist, out, gigabytes):
    """Run the netlist in Icarus from X through reset and return the verdict."""
    work = os.path.join(out, f"reset_{unit}")
    os.makedirs(work, exist_ok=True)
    checked = write_unit_header(unit, netlist, os.path.join(work, "gate_unit.vh"))
    if checked == 0:
        return "FAIL (no control output found in the netlist header)"
    cells = [os.path.join(CELLS, name) for name in COMBINATIONAL + [SEQUENTIAL, "empty.v"]]
    rc = run(["iverilog", "-g2012", "-o", os.path.join(work, "tb.vvp"), "-I", work,
              "dv/gate/tb_gate_reset.v", netlist] + macro_models(netlist) + cells,
             os.path.join(work, "compile.log"), limit=limits(gigabytes))
    if rc != 0:
        return f"FAIL (Icarus compile exit {rc}, see {work}/compile.log)"
    rc = run(["vvp", "-n", os.path.join(work, "tb.vvp")], os.path.join(work, "sim.log"),
             cwd=work, timeout=1800, limit=limits(gigabytes))
    text = open(os.path.join(work, "sim.log")).read()
    for line in text.splitlines():
        if line.startswith(("X or Z", "reset released", "GATE RESET")):
            print(f"  {line}")
    if rc == 0 and "GATE RESET PASSED" in text:
        return f"PASS ({checked} control outputs)"
    return f"FAIL (vvp exit {rc}, see {work}/sim.log)"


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


def verilator(command, log_path, jobs, mdir, prefix):
    """Verilate, then build the C++ in a second make, as the regression runner does."""
    if run(command, log_path) != 0:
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
    with open(log_path, "a") as handle:
        return subprocess.run(make, cwd=REPO, env=env, stdout=handle,
                              stderr=subprocess.STDOUT).returncode == 0


def top_test(netlists, out, jobs, reuse):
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
        if not verilator(command, f"{mdir}.log", jobs, mdir, f"Vmsl_fft_lib_{kind}"):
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
        kept.append(path)
    cells = [os.path.join(CELLS, name) for name in COMBINATIONAL + ["dff.v"]]
    macros = sorted({model for netlist in netlists.values() for model in macro_models(netlist)})
    fft = ["dv/verilator/msl_fft_core_stub.sv"]
    for kind in ("forward", "inverse"):
        fft += [f"{lib}/{kind}/msl_fft_lib_{kind}.sv", f"{lib}/{kind}/libmsl_fft_lib_{kind}.a"]
    c_files = sorted(glob.glob(os.path.join(REPO, "dv/model/*.c")) +
                     glob.glob(os.path.join(REPO, "dv/channel/*.c")) +
                     glob.glob(os.path.join(REPO, "dv/top/*.c")))
    command = ["verilator", "--main", "--exe"] + common + [
        "-Wno-SPECIFYIGN", "--hierarchical", "dv/verilator/hier.vlt",
        "--top-module", "tb_top", "-Mdir", obj, "-o", "Vtb_top",
        "+incdir+dv/model", "+incdir+dv/channel", "+incdir+dv/top",
        "-f", os.path.join(obj, "rtl.f")] + fft + list(netlists.values()) + cells + [
        "dv/gate/asap7_flops.v"] + macros + kept + sorted(glob.glob(os.path.join(REPO, "dv/top/*.sv"))) + c_files + [
        "-CFLAGS", f"-I{REPO}/dv/model -I{REPO}/dv/channel -I{REPO}/sw/include", "-LDFLAGS", "-lm"]
    log(f"building tb_top with the netlists of {', '.join(sorted(netlists))}")
    if not verilator(command, f"{obj}.log", jobs, obj, "Vtb_top"):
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
    parser.add_argument("--reuse", action="store_true",
                        help="keep the netlists and FFT libraries already in --out")
    args = parser.parse_args()

    out = os.path.abspath(args.out)
    lib_dir = os.path.join(out, "lib")
    synth.prepare_libs(lib_dir)
    verdicts = []
    netlists = {}
    for unit in dict.fromkeys(args.units + args.top):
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
        netlists[unit] = netlist
        log(f"msl_{unit}: reset from X in Icarus")
        verdicts.append((unit, "reset from X", reset_test(unit, netlist, out, args.gigabytes)))

    if args.top:
        missing = [unit for unit in args.top if unit not in netlists]
        if missing:
            verdict = f"FAIL (no netlist of {', '.join(missing)})"
        else:
            verdict, _ = top_test({unit: netlists[unit] for unit in args.top}, out, args.jobs,
                                  args.reuse)
        verdicts.append(("+".join(args.top), TEST, verdict))

    print("== gate-level verdicts")
    for unit, check, verdict in verdicts:
        print(f"{verdict.split()[0]} {unit} {check}: {verdict}")
    sys.exit(0 if all(verdict.startswith("PASS") for _, _, verdict in verdicts) else 1)


if __name__ == "__main__":
    main()
