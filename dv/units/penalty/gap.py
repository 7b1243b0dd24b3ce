#!/usr/bin/env python3
"""Loss of the top-level format tests, taken apart stage by stage in the chained model."""
import argparse
import concurrent.futures
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model_rx"))
from ber_theory import ber, crossing  # noqa: E402

# Arguments of top_fmt_qam32_p32, top_fmt_qam32_small and top_fmt_qam64_p32
TESTS = {
    "top_fmt_qam32_p32": "32 format=2 esn0=20 seed=4113 start_symbol=7000 kc=10 min=3 max=3",
    "top_fmt_qam32_small": "64 format=2 esn0=19 seed=4213 start_symbol=6210 kc=10 min=8 max=8",
    "top_fmt_qam64_p32": "32 format=3 esn0=23 seed=4114 start_symbol=96 kc=8 min=3 max=3",
}
TOP = "channel=phase exact_seed=1 track_kc=6 settle_blocks=4096 step=0"
VARIANTS = {
    "top": "scale=16",
    "scale63": "scale=63",
    "ingest": "scale=63 ideal=ingest",
    "timing": "scale=63 ideal=timing",
    "cdc": "scale=63 ideal=cdc",
    "equalizer": "scale=63 ideal=equalizer",
    "freq": "scale=63 ideal=freq",
    "cpr": "scale=63 ideal=cpr",
    "all": "scale=63 ideal=all",
    "settle32k": "scale=63 settle_blocks=32768",
    "warm": "scale=63 acquire=26 step=4096b",
    "frozen": "scale=63 acquire=26 settle_blocks=16384 freeze=1 step=4096b",
    "rate": "scale=63 linewidth=rate",
    "mu7": "scale=63 track_mu_dd=7",
    "mu9": "scale=63 track_mu_dd=9",
    "mu10": "scale=63 track_mu_dd=10",
    "higher": "scale=63 esn0=+1",
}
NAMES = ["QPSK", "16QAM", "32QAM", "64QAM"]
POINT = re.compile(r"^point .* esn0=(\S+) bits=(\d+) errors=(\d+) ideal_demap_errors=(\d+) .*"
                   r"mer_eq=(\S+) mer_frame=(\S+) .*phase_rms=(\S+) .*genie_eq_errors=(\d+) "
                   r"genie_frame_errors=(\d+) genie_bits=(\d+) gain_errors=(\d+)")


def loss_db(name, esn0, errors, bits):
    """Es/N0 minus the theoretical Es/N0 of the same BER, as the top-level test computes it."""
    if bits == 0 or errors == 0:
        return float("nan")
    return esn0 - crossing(name, errors / bits)


def run(binary, out, test, variant, seed_shift, scored):
    args = TESTS[test].split() + TOP.split() + VARIANTS[variant].split()

    # Give a warm start the test's own 4,096 blocks at the operating point before scoring
    blocks_per_sf = 8192 // int(args[0])
    args = [f"step={4096 // blocks_per_sf}" if a == "step=4096b" else a for a in args]

    # Run 1 dB above the test's Es/N0, cold start included
    esn0 = next(float(a[5:]) for a in args if a.startswith("esn0="))
    args = [f"esn0={esn0 + 1:g}" if a == "esn0=+1" else a for a in args]

    # Scale the linewidth to the phase-noise variance per symbol of the large build
    args = [f"linewidth={200e3 * int(args[0]) / 128:.0f}" if a == "linewidth=rate" else a for a in args]

    # Drop the default step when a variant gives one
    if any(a.startswith("step=") and a != "step=0" for a in args):
        args.remove("step=0")
    if seed_shift:
        args = [f"seed={int(a[5:]) + seed_shift}" if a.startswith("seed=") else a for a in args]
    if scored:
        args = [a for a in args if not a.startswith(("min=", "max="))] + [f"min={scored}", f"max={scored}"]
    log = os.path.join(out, f"{test}_{variant}_{seed_shift}_{scored}.log")
    with open(log, "w") as text:
        code = subprocess.call([binary] + args, stdout=text, stderr=subprocess.STDOUT)
    with open(log) as text:
        found = [POINT.match(line) for line in text]
    found = [f for f in found if f]
    if code or not found:
        return test, variant, seed_shift, None, log
    g = found[-1].groups()
    return test, variant, seed_shift, [float(g[0])] + [int(x) for x in g[1:4]] + \
        [float(x) for x in g[4:7]] + [int(x) for x in g[7:]], log


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--binary", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--tests", nargs="*", default=list(TESTS))
    parser.add_argument("--variants", nargs="*", default=list(VARIANTS))
    parser.add_argument("--seeds", type=int, default=1, help="channel seeds, the test's own first")
    parser.add_argument("--superframes", type=int, default=0, help="superframes scored, the test's own when 0")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    jobs = [(t, v, 1000 * s) for t in args.tests for v in args.variants for s in range(args.seeds)]
    print(f"{len(jobs)} runs, {args.jobs} at a time", flush=True)
    rows, failures = {}, 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        pending = [pool.submit(run, args.binary, args.out, t, v, s, args.superframes) for t, v, s in jobs]
        for done, future in enumerate(concurrent.futures.as_completed(pending), 1):
            test, variant, shift, row, log = future.result()
            print(f"[{done}/{len(jobs)}] {test} {variant} seed +{shift}: "
                  f"{'done' if row else 'FAILED, see ' + log}", flush=True)
            if row is None:
                failures += 1
                continue
            rows.setdefault((test, variant), []).append(row)

    # Sum the counts over seeds, then turn each BER into a loss against theory
    print("\n| Test | Variant | Bits | BER of LLR signs | Loss (dB) | Nearest point (dB) | "
          "Data-aided gain at the frame output (dB) | At the equalizer output (dB) | "
          "Mean gain removed (dB) | MER (dB) |")
    print("|---|---|---|---|---|---|---|---|---|---|")
    for test in args.tests:
        name = NAMES[int(re.search(r"format=(\d)", TESTS[test]).group(1))]
        for variant in args.variants:
            got = rows.get((test, variant))
            if not got:
                print(f"| {test} | {variant} | - | - | - | - | - | - | - | - |")
                continue
            esn0 = got[0][0]
            bits = sum(r[1] for r in got)
            errors, nearest = sum(r[2] for r in got), sum(r[3] for r in got)
            genie_eq, genie_frame, genie_bits, gain = (sum(r[k] for r in got) for k in (7, 8, 9, 10))
            mer = sum(r[4] for r in got) / len(got)
            print(f"| {test} | {variant} | {bits} | {errors / bits:.3e} | {loss_db(name, esn0, errors, bits):.2f} | "
                  f"{loss_db(name, esn0, nearest, bits):.2f} | {loss_db(name, esn0, genie_frame, genie_bits):.2f} | "
                  f"{loss_db(name, esn0, genie_eq, genie_bits):.2f} | {loss_db(name, esn0, gain, genie_bits):.2f} | "
                  f"{mer:.2f} |")
        print(f"| {test} | theory | | {ber(name, esn0):.3e} | 0.00 | | | | | |")
    print("TEST PASSED" if failures == 0 else f"TEST FAILED: {failures} runs failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
