#!/usr/bin/env python3
"""Implementation penalty of the chained receiver model against AWGN theory."""
import argparse
import concurrent.futures
import math
import os
import re
import subprocess
import sys
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model_rx"))
from ber_theory import ber, crossing  # noqa: E402

FORMATS = ["QPSK", "16QAM", "32QAM", "64QAM"]
BUILDS = {"large": 128, "small": 64}
STAGES = ["ingest", "timing", "cdc", "equalizer", "freq", "cpr"]
PHASE_STAGES = ["cpr", "cprdd", "cprdd2", "freq", "freq+cprdd", "freq+cprdd2"]
BUDGET_DB = {"QPSK": 1.0, "16QAM": 1.0, "32QAM": 1.5, "64QAM": 1.5}
FLOOR_BER = 1e-5
Z95 = 1.959963984540054
POINT = re.compile(r"point P=(\d+) format=(\S+) channel=(\S+) ideal=(\S+) esn0=(\S+) bits=(\d+) "
                   r"errors=(\d+) ideal_demap_errors=(\d+) superframes=(\d+) losses=(\d+) "
                   r"mer_eq=(\S+) mer_frame=(\S+)( .*)?$")
EXTRA = re.compile(r"phase_rms=(\S+)")


def wilson(errors, bits):
    n = float(bits)
    phat = errors / n
    centre = (phat + Z95**2 / (2 * n)) / (1 + Z95**2 / n)
    half = Z95 * math.sqrt(phat * (1 - phat) / n + Z95**2 / (4 * n * n)) / (1 + Z95**2 / n)
    return max(centre - half, 0.0), centre + half


def cross(points, target):
    """Es/N0 where log BER falls through the target, linear between the bracketing points."""
    points = sorted(points)
    for (s0, b0), (s1, b1) in zip(points, points[1:]):
        if b0 >= target > b1 > 0:
            t = (math.log10(b0) - math.log10(target)) / (math.log10(b0) - math.log10(b1))
            return s0 + t * (s1 - s0)
    return math.nan


def grid(name, mode):
    """Es/N0 points in descending order, so the cold start runs at the cleanest point."""
    if mode == "accuracy":
        low, high, step = crossing(name, 1e-2) - 0.5, crossing(name, 1e-2) + 3.0, 0.5
    else:
        low = crossing(name, 1e-2) - 0.5
        high = crossing(name, FLOOR_BER) + BUDGET_DB[name] + 0.5
        step = 1.0
    low = math.floor(low * 2) / 2
    count = int(math.ceil((high - low) / step)) + 1
    return [low + step * k for k in reversed(range(count))]


def jobs_of(args):
    jobs = []
    for build in args.builds:
        for name in FORMATS:
            if build == "small" and name == "64QAM":
                continue
            if args.formats and name not in args.formats:
                continue
            for channel in args.channels:
                if args.mode == "accuracy":
                    variants = ["none", "all"]
                elif channel == "phase":
                    variants = ["none"] + args.phase_stages
                else:
                    variants = ["none"] + args.stages
                for ideal in variants:
                    jobs.append((build, name, channel, ideal))
    return jobs


def run_job(args, job):
    build, name, channel, ideal = job
    points = grid(name, args.mode)
    log = os.path.join(args.out, f"{args.mode}_{build}_{name}_{channel}_{ideal}.log")
    if args.keep and os.path.exists(log):
        with open(log) as old:
            text = old.read()
            if "TEST PASSED" in text or "TEST FAILED" in text:
                return job, log, int("TEST FAILED" in text), 0.0
    command = [args.binary, str(BUILDS[build]), f"format={FORMATS.index(name)}", f"channel={channel}",
               f"ideal={ideal}", "esn0=" + ",".join(f"{x:.2f}" for x in points)]
    if args.mode == "accuracy":
        command += ["max=8", "errors=400"]
    elif channel == "phase":
        command += ["max=48"]
    if args.acquire is not None:
        command += [f"acquire={args.acquire:.2f}"]
    if args.seed is not None:
        command += [f"seed={args.seed}"]
    start = time.time()
    with open(log, "w") as out:
        out.write(" ".join(command) + "\n")
        out.flush()
        code = subprocess.call(command, stdout=out, stderr=subprocess.STDOUT)
    return job, log, code, time.time() - start


def parse(log):
    rows = []
    with open(log) as text:
        for line in text:
            found = POINT.match(line.strip())
            if found:
                g = found.groups()
                extra = EXTRA.search(g[12] or "")
                rows.append({"esn0": float(g[4]), "bits": int(g[5]), "errors": int(g[6]),
                             "ideal_errors": int(g[7]), "losses": int(g[9]),
                             "mer_eq": float(g[10]), "mer_frame": float(g[11]),
                             "phase_rms": float(extra.group(1)) if extra else math.nan})
    return rows


def curve(rows, key):
    """Measured curve and the curves of its 95% bounds."""
    mid, low, high = [], [], []
    for r in rows:
        if r["bits"] == 0:
            continue
        b = r[key] / r["bits"]
        lo, hi = wilson(r[key], r["bits"])
        mid.append((r["esn0"], b))
        low.append((r["esn0"], lo))
        high.append((r["esn0"], hi))
    return mid, low, high


def at_target(rows, key, target):
    mid, low, high = curve(rows, key)
    return cross(mid, target), cross(low, target), cross(high, target)


def theory_at(name, rows, target):
    """Theory sampled at the measured points and interpolated alike, so the grid's bias cancels."""
    return cross([(r["esn0"], ber(name, r["esn0"])) for r in rows], target)


def floor_check(rows):
    """The BER must keep falling until a point is below 1e-5 with 95% confidence."""
    ordered = sorted((r for r in rows if r["bits"]), key=lambda r: r["esn0"])
    last = None
    for r in ordered:
        b = r["errors"] / r["bits"]
        if wilson(r["errors"], r["bits"])[1] <= FLOOR_BER:
            return True, f"below {FLOOR_BER:g} at {r['esn0']:.2f} dB ({r['errors']} in {r['bits']} bits)"
        if last is not None and b >= last and b > 0:
            return False, f"BER stops falling at {r['esn0']:.2f} dB ({b:.2e})"
        last = b
    if not ordered:
        return False, "no points"
    r = ordered[-1]
    return False, f"{r['errors']} errors in {r['bits']} bits at {r['esn0']:.2f} dB, not shown below {FLOOR_BER:g}"


def fmt(x, missing="-"):
    return missing if math.isnan(x) else f"{x:.2f}"


def report(args, results):
    failures = 0
    table = {}
    for (build, name, channel, ideal), log in sorted(results.items()):
        rows = parse(log)
        table[(build, name, channel, ideal)] = rows
        for r in sorted(rows, key=lambda r: -r["esn0"]):
            bits = r["bits"]
            lo, hi = wilson(r["errors"], bits) if bits else (math.nan, math.nan)
            print(f"point {build} {name} {channel} {ideal} {r['esn0']:.2f} dB: "
                  f"{r['errors']} errors in {bits} bits, BER {r['errors'] / max(bits, 1):.3e} "
                  f"(95% {lo:.2e} to {hi:.2e}), nearest point {r['ideal_errors'] / max(bits, 1):.3e}, "
                  f"theory {ber(name, r['esn0']):.3e}, MER {r['mer_eq']:.2f}/{r['mer_frame']:.2f} dB, "
                  f"phase {fmt(r['phase_rms'])} deg rms, "
                  f"{r['losses']} losses")

    if args.mode == "accuracy":
        print("\n| Build | Format | Fixed at 1e-2 (dB) | Float at 1e-2 (dB) | Penalty (dB) | 95% interval | Verdict |")
        print("|---|---|---|---|---|---|---|")
        for build in args.builds:
            for name in FORMATS:
                fixed_rows = table.get((build, name, "accept", "none"))
                float_rows = table.get((build, name, "accept", "all"))
                if fixed_rows is None or float_rows is None:
                    continue
                fixed, fixed_low, fixed_high = at_target(fixed_rows, "errors", 1e-2)
                floating, float_low, float_high = at_target(float_rows, "ideal_errors", 1e-2)
                penalty = fixed - floating
                ok = not math.isnan(penalty) and penalty <= 0.3
                failures += not ok
                verdict = "pass" if ok else ("FAIL" if not math.isnan(penalty) else "FAIL, unmeasured")
                print(f"| {build} | {name} | {fmt(fixed)} | {fmt(floating)} | {fmt(penalty)} | "
                      f"{fmt(fixed_low - float_high)} to {fmt(fixed_high - float_low)} | {verdict} |")
        return failures

    print("\n| Build | Format | Channel | Ideal stage | Penalty at 1e-2 (dB) | 95% interval | "
          "Penalty at 1e-3 (dB) | 95% interval | Budget |")
    print("|---|---|---|---|---|---|---|---|---|")
    for (build, name, channel, ideal), rows in sorted(table.items(), key=lambda kv: (
            kv[0][0], FORMATS.index(kv[0][1]), kv[0][2], (["none"] + STAGES + PHASE_STAGES).index(kv[0][3]))):
        missing = "no lock" if not rows else "not reached"
        keys = [("errors", ideal)]
        if ideal == "none":
            keys.append(("ideal_errors", "demap"))
        for key, label in keys:
            at2, low2, high2 = at_target(rows, key, 1e-2)
            at3, low3, high3 = at_target(rows, key, 1e-3)
            theory2, theory3 = theory_at(name, rows, 1e-2), theory_at(name, rows, 1e-3)
            budget = ""
            if channel == "phase" and label == "none":
                ok = not math.isnan(at3) and at3 - theory3 <= BUDGET_DB[name]
                floor_ok, why = floor_check(rows)
                failures += (not ok) + (not floor_ok)
                budget = (f"{'pass' if ok else 'FAIL'} ({BUDGET_DB[name]:.1f} dB), "
                          f"floor {'pass' if floor_ok else 'FAIL'}: {why}")
            elif channel == "phase" and label in PHASE_STAGES:
                # Show the floor of a stand-in without counting it, because a stand-in is not the product
                floor_ok, why = floor_check(rows)
                budget = f"not judged, floor {'met' if floor_ok else 'missed'}: {why}"
            print(f"| {build} | {name} | {channel} | {label} | {fmt(at2 - theory2, missing)} | "
                  f"{fmt(low2 - theory2)} to {fmt(high2 - theory2)} | {fmt(at3 - theory3, missing)} | "
                  f"{fmt(low3 - theory3)} to {fmt(high3 - theory3)} | {budget} |")
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--binary", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--mode", choices=["penalty", "accuracy"], default="penalty")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--builds", nargs="*", default=["large", "small"])
    parser.add_argument("--formats", nargs="*", default=[])
    parser.add_argument("--channels", nargs="*", default=["awgn", "phase", "accept"])
    parser.add_argument("--stages", nargs="*", default=STAGES)
    parser.add_argument("--phase-stages", nargs="*", default=[], choices=PHASE_STAGES,
                        help="stand-ins also measured on the phase channel")
    parser.add_argument("--acquire", type=float, default=None,
                        help="Es/N0 of the cold start in dB, the highest point of the curve when not given")
    parser.add_argument("--seed", type=int, default=None, help="base of the channel seed, 1000 when not given")
    parser.add_argument("--report-only", action="store_true")
    parser.add_argument("--keep", action="store_true", help="keep the finished curves of an earlier run")
    args = parser.parse_args()
    if args.mode == "accuracy":
        args.channels = ["accept"]
    os.makedirs(args.out, exist_ok=True)

    jobs = jobs_of(args)
    results = {}
    failures = 0
    start = time.time()
    if args.report_only:
        for job in jobs:
            log = os.path.join(args.out, f"{args.mode}_{'_'.join(job)}.log")
            if os.path.exists(log):
                results[job] = log
            else:
                failures += 1
                print(f"{' '.join(job)}: no curve in {log}")
    else:
        print(f"{len(jobs)} curves, {args.jobs} at a time")
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            pending = [pool.submit(run_job, args, job) for job in jobs]
            for done, future in enumerate(concurrent.futures.as_completed(pending), 1):
                job, log, code, seconds = future.result()
                results[job] = log
                if code:
                    failures += 1
                print(f"[{done}/{len(jobs)}] {' '.join(job)}: {'done' if code == 0 else 'FAILED'} "
                      f"in {seconds:.0f} s ({log})", flush=True)
    failures += report(args, results)
    print(f"wall time {time.time() - start:.0f} s")
    print("TEST PASSED" if failures == 0 else f"TEST FAILED: {failures} checks failed or unmeasured")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
