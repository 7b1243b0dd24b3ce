#!/usr/bin/env python3
"""Equalizer MER floor by tap count: Wiener bound, LMS misadjustment and LMS after a finite run."""
import argparse

import numpy as np

ROLLOFF = 0.1
SAMPLE_POWER = 8.2e3
SYMBOL_RMS = 214.662526
BLOCK_SYMBOLS = 16


def passband(p):
    """Edge of the dispersion bank passband in cycles per sample, as the harness programs it."""
    return (1.1 * p * 480e6 / 2 + 2.5e9) / (2 * p * 480e6)


def received(rng, symbols, esn0_db, edge):
    """32QAM at two samples per symbol through the channel's root-raised cosine, noise to the band edge."""
    levels = np.array([-5, -3, -1, 1, 3, 5.0])
    points = np.array([a + 1j * b for a in levels for b in levels if not (abs(a) == 5 and abs(b) == 5)])
    sent = rng.choice(points, symbols) / np.sqrt(np.mean(abs(points) ** 2))
    count = 2 * symbols
    spread = np.zeros(count, complex)
    spread[::2] = sent
    freq = abs(np.fft.fftfreq(count))
    low, high = (1 - ROLLOFF) / 4, (1 + ROLLOFF) / 4
    shape = np.where(freq <= low, 2.0, np.where(freq <= high, 1 + np.cos(2 * np.pi / ROLLOFF * (freq - low)), 0.0))
    signal = np.fft.ifft(np.fft.fft(spread) * np.sqrt(shape))
    noise = (rng.standard_normal(count) + 1j * rng.standard_normal(count)) * np.sqrt(0.5 / 10 ** (esn0_db / 10))
    noise = np.fft.ifft(np.fft.fft(noise) * (freq <= edge))
    samples = signal + noise
    return sent, samples * np.sqrt(SAMPLE_POWER / np.mean(abs(samples) ** 2))


def windows(samples, taps, index):
    return np.stack([samples[2 * index + 1 - t] for t in range(taps)], axis=1)


def mer_db(wanted, output):
    gain = np.vdot(wanted, output) / np.vdot(wanted, wanted)
    return 10 * np.log10(np.mean(abs(wanted) ** 2) / np.mean(abs(output / gain - wanted) ** 2))


def wiener(rng, taps, esn0_db, edge, symbols):
    """Least-squares taps over the whole record, best symbol delay."""
    sent, samples = received(rng, symbols, esn0_db, edge)
    index = np.arange(taps + 4, symbols - taps - 4)
    matrix = windows(samples, taps, index)
    best = -99.0
    for delay in range(-2, taps // 2 + 3):
        solution = np.linalg.lstsq(matrix, sent[index - delay], rcond=None)[0]
        best = max(best, mer_db(sent[index - delay], matrix @ solution))
    return best


def lms(rng, taps, esn0_db, edge, updates, step_code):
    """Block LMS from the centre spike on the first 16 symbols of each block, known decisions."""
    symbols = 4 * updates + 4 * taps
    sent, samples = received(rng, symbols, esn0_db, edge)
    wanted = sent * SYMBOL_RMS
    step = 2.0 ** -(18 + step_code)
    centre = (taps - 1) // 2
    lag = (centre - 1) // 2
    weights = np.zeros(taps, complex)
    weights[centre] = 1.0
    for update in range(updates):
        index = 4 * update + taps + np.arange(BLOCK_SYMBOLS)
        matrix = windows(samples, taps, index)
        error = matrix @ weights - wanted[index - lag]
        weights -= step * (matrix.conj().T @ error)
    index = np.arange(taps + 4, symbols - taps - 4)
    return mer_db(wanted[index - lag], windows(samples, taps, index) @ weights)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--esn0", type=float, default=35.0)
    parser.add_argument("--updates", type=int, nargs="+", default=[12000, 192000])
    parser.add_argument("--step", type=int, default=8, help="decision-directed step size code")
    parser.add_argument("--seed", type=int, default=3)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    step = 2.0 ** -(18 + args.step)

    # Misadjustment of one output row, 2T complex taps on both polarizations
    for taps in (11, 15):
        excess = step * 2 * taps * SAMPLE_POWER / 2
        print(f"misadjustment with {taps} taps at step code {args.step}: {excess:.2e}, "
              f"{10 * np.log10(1 + excess):.3f} dB", flush=True)

    # Wiener bound with each build's noise band, and with the other band
    for p in (128, 64):
        edge = passband(p)
        for taps in (11, 15):
            value = wiener(rng, taps, args.esn0, edge, 1 << 16)
            print(f"Wiener MER, P = {p} noise band {edge:.4f}, {taps} taps: {value:.2f} dB", flush=True)

    # Block LMS after a finite run, large-build noise band
    for updates in args.updates:
        for taps in (11, 15):
            value = lms(rng, taps, args.esn0, passband(128), updates, args.step)
            print(f"LMS MER after {updates} updates, {taps} taps: {value:.2f} dB", flush=True)


if __name__ == "__main__":
    main()
