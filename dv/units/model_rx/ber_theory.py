#!/usr/bin/env python3
"""AWGN bit error ratio of the demapper constellations, from SciPy's erfc."""
import argparse
import functools
import math
import re
import sys

from scipy.integrate import quad
from scipy.special import erfc

FORMATS = {"QPSK": (0, 2, 2), "16QAM": (1, 4, 4), "32QAM": (2, 5, 6), "64QAM": (3, 6, 8)}


def gray(value):
    return value ^ (value >> 1)


def constellation(name):
    """Points in demapper order as (u, v, label), labels as the channel generator writes them."""
    fmt, bits, side = FORMATS[name]
    points = []
    for v in range(-(side - 1), side, 2):
        for u in range(-(side - 1), side, 2):
            if fmt == 2 and abs(u) == 5 and abs(v) == 5:
                continue
            points.append((u, v))
    labels = []
    for n, (u, v) in enumerate(points):
        if fmt == 2:
            labels.append(n)
        else:
            half = bits // 2
            labels.append(gray((u + side - 1) // 2) | (gray((v + side - 1) // 2) << half))
    return [(u, v, label) for (u, v), label in zip(points, labels)], bits, side


def interval_probability(low, high, mean, sigma):
    """P(low <= X < high) for X ~ N(mean, sigma^2), bounds in grid units."""
    scale = math.sqrt(2.0) * sigma
    upper = 0.5 * erfc((low - mean) / scale) if low > -math.inf else 1.0
    lower = 0.5 * erfc((high - mean) / scale) if high < math.inf else 0.0
    return upper - lower


def cell(coordinate, largest):
    low = -math.inf if coordinate == -largest else coordinate - 1
    high = math.inf if coordinate == largest else coordinate + 1
    return low, high


def ber(name, esn0_db):
    """Exact BER of nearest-point decisions, which is the sign of the max-log LLR."""
    points, bits, side = constellation(name)
    largest = side - 1
    energy = sum(u * u + v * v for u, v, _ in points) / len(points)
    sigma = math.sqrt(energy / 10 ** (esn0_db / 10) / 2)
    index = {(u, v): label for u, v, label in points}
    total = 0.0
    for u, v, label in points:
        for a in range(-largest, largest + 1, 2):
            x_low, x_high = cell(a, largest)
            px = interval_probability(x_low, x_high, u, sigma)
            for b in range(-largest, largest + 1, 2):
                y_low, y_high = cell(b, largest)
                if (a, b) in index:
                    prob = px * interval_probability(y_low, y_high, v, sigma)
                    total += prob * bin(index[(a, b)] ^ label).count("1")
                    continue

                # Split a missing 32QAM corner along its diagonal
                sign_a, sign_b = (1 if a > 0 else -1), (1 if b > 0 else -1)
                mean_x, mean_y = sign_a * u, sign_b * v
                density = lambda x: math.exp(-((x - mean_x) ** 2) / (2 * sigma**2)) / (
                    math.sqrt(2 * math.pi) * sigma)
                near_x = quad(lambda x: density(x) * interval_probability(4, x, mean_y, sigma),
                              4, math.inf)[0]
                corner = interval_probability(4, math.inf, mean_x, sigma) * \
                    interval_probability(4, math.inf, mean_y, sigma)
                flat = index[(a, 3 * sign_b)]
                tall = index[(3 * sign_a, b)]
                total += near_x * bin(flat ^ label).count("1")
                total += (corner - near_x) * bin(tall ^ label).count("1")
    return total / (len(points) * bits)


POINT = re.compile(r"^point P=(\d+) format=(\w+) esn0=([-\d.]+) bits=(\d+) "
                   r"fixed=(\d+) float=(\d+)$")
RESULT = re.compile(r"^result P=(\d+) format=(\w+) fixed=(\S+) float=(\S+) penalty=(\S+) "
                    r"low=(\S+) high=(\S+) bits=(\d+) (pass|FAIL|UNMEASURED)$")


def merge_log(path):
    """Print theory next to each measured point of a test log, fail on a float BER below theory."""
    rows, results = [], []
    with open(path) as log:
        for line in log:
            line = line.strip()
            for prefix, pattern, store in (("point ", POINT, rows), ("result ", RESULT, results)):
                if not line.startswith(prefix):
                    continue
                found = pattern.match(line)
                if not found:
                    print(f"unparsed line: {line}")
                    return 1
                store.append(found.groups())
    if not rows or not results:
        print(f"no measured points or results in {path}")
        return 1
    failures = 0
    print(f"{'P':>4} {'format':>6} {'Es/N0':>6} {'bits':>10} {'theory':>10} {'float':>10} "
          f"{'fixed':>10}")
    for p, name, esn0, bits, fixed, floating in rows:
        bits, fixed, floating = int(bits), int(fixed), int(floating)
        theory = ber(name, float(esn0))
        ber_float = floating / bits
        print(f"{p:>4} {name:>6} {float(esn0):6.2f} {bits:10d} {theory:10.3e} {ber_float:10.3e} "
              f"{fixed / bits:10.3e}")

        # The twin has phase noise on top of AWGN, so it must not beat theory beyond chance
        margin = 3.0 * math.sqrt(theory * (1 - theory) / bits)
        if theory > 1e-4 and ber_float < theory - margin:
            print(f"  float BER below theory by more than 3 sigma at P={p} {name} {esn0} dB")
            failures += 1
    print(f"theory check: {len(rows)} points, {failures} below theory")

    # Penalty at BER 1e-2 with its interval from the 95% bounds of both curves
    print(f"{'P':>4} {'format':>6} {'theory':>7} {'float':>7} {'fixed':>7} {'penalty':>8} "
          f"{'95% interval':>16} {'bits':>9}  verdict")
    for p, name, fixed, floating, penalty, low, high, bits, verdict in results:
        theory = crossing(name)
        print(f"{p:>4} {name:>6} {theory:7.2f} {float(floating):7.2f} {float(fixed):7.2f} "
              f"{float(penalty):8.2f} {float(low):7.2f} to {float(high):5.2f} {int(bits):9d}  {verdict}")
    return 1 if failures else 0


@functools.lru_cache(maxsize=None)
def crossing(name, target=1e-2):
    """Es/N0 in dB where the theory curve falls through the target BER."""
    low, high = 0.0, 40.0
    for _ in range(40):
        middle = (low + high) / 2
        if ber(name, middle) > target:
            low = middle
        else:
            high = middle
    return (low + high) / 2


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--log", help="test log whose 'point' lines get a theory column")
    parser.add_argument("--format", choices=sorted(FORMATS), action="append")
    parser.add_argument("--esn0", type=float, nargs="*", default=[])
    args = parser.parse_args()
    if args.log:
        return merge_log(args.log)
    for name in args.format or sorted(FORMATS, key=lambda n: FORMATS[n][0]):
        for esn0 in args.esn0:
            print(f"{name} Es/N0 {esn0:.2f} dB: BER {ber(name, esn0):.4e}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
