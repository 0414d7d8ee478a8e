#!/usr/bin/env python3
"""Bias and spread of the loop engine's C/N0 estimate after one window."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "rtl" / "loop"))
import gen_loop_tables  # noqa: E402

CORRECTION = gen_loop_tables.envelope_corrections()
LENGTH_OFFSET = gen_loop_tables.length_offsets()
WINDOW_BIAS = gen_loop_tables.window_biases()
ANGLES = gen_loop_tables.cordic_angles()
LIMIT = 2 ** 22 - 1
LENGTHS = [1, 2, 4, 5, 10, 20]


def mac(a, b, s, c):
    """c + round(a * b / 2^s) with the MAC's rounding."""
    result = c + a * b
    if s > 0:
        result = c + ((a * b + (1 << (s - 1))) >> s)
    return result


def level(v):
    """The logarithm unit, 1/256 dB, to within its 0.002 dB."""
    return np.floor(2560.0 * np.log10(np.maximum(v, 1)) + 0.5).astype(np.int64)


def cordic_magnitude(i, q):
    """The CORDIC's vectoring magnitude, bit for bit (gain included, truncating shifts)."""
    x = np.abs(i)
    y = np.where(i < 0, -q, q)
    for k in range(len(ANGLES)):
        xs = x >> k
        ys = y >> k
        up = y >= 0
        x, y = np.where(up, x + ys, x - ys), np.where(up, y - xs, y + xs)
    return x


def window_shift(window, length, extend=True):
    """log2 of the window in updates: the profile's, plus with cn0_extend the largest e of 3 or less
    with 2^e L <= 8."""
    extension = 3 if extend else 0
    while extension > 0 and length << extension > 8:
        extension -= 1
    return window + extension


def tap_shift(periods):
    """The operand shift that keeps an integration of the given length from clamping."""
    return (periods - 1).bit_length()


def integrations(rng, trials, updates, cn0, periods, length, sigma, shift, phase_rms, amplitude_rms):
    """Prompt I and Q of continuous, bit-aligned integrations of the given length."""
    t = 1.0e-3 * length
    noise = sigma * np.sqrt(length)
    a = noise * np.sqrt(2.0 * 10.0 ** (cn0 / 10.0) * t)
    shape = (trials, updates)
    bits = rng.choice([-1.0, 1.0], size=shape)
    phase = rng.normal(0.0, phase_rms, size=shape)
    gain = 1.0 + rng.normal(0.0, amplitude_rms, size=shape)
    i = a * gain * bits * np.cos(phase) + noise * rng.normal(size=shape)
    q = a * gain * bits * np.sin(phase) + noise * rng.normal(size=shape)
    i = np.clip(np.floor(i).astype(np.int64) >> shift, -LIMIT, LIMIT)
    q = np.clip(np.floor(q).astype(np.int64) >> shift, -LIMIT, LIMIT)
    return i, q


def estimate_envelope(i, q, shift, t_offset):
    """The specified estimator, 1/256 dB-Hz, for windows of 2^shift updates."""
    magnitude = cordic_magnitude(i, q)
    assert i.shape[1] == 1 << shift
    reference = magnitude[:, :1]
    deviation = magnitude - reference
    total = deviation.sum(axis=1)
    squares = mac(deviation, deviation, 8, 0).sum(axis=1)
    mean_deviation = total >> shift
    mean_square = squares >> shift
    mean = reference[:, 0] + mean_deviation
    variance = mac(mean_deviation, -mean_deviation, 8, mean_square)
    signal = mac(mean, mean, 8, -variance)
    noise = mac(mean_deviation, -mean_deviation, 7, mean_square << 1)
    raw = level(signal) - level(noise)
    step = np.clip((raw - gen_loop_tables.CORRECTION_START) >> 5, 0, len(CORRECTION))
    correction = np.append(np.array(CORRECTION), 0)[step]
    estimate = np.clip(raw - correction + t_offset - WINDOW_BIAS[shift], 0, 65535)
    return np.where(raw < gen_loop_tables.CORRECTION_START, 0, estimate)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--trials", type=int, default=2000)
    parser.add_argument("--window", type=int, default=5, help="the profile's cn0_window")
    parser.add_argument("--sigma", type=float, default=3845.0,
                        help="noise per component of a 1 ms integration before the tap shift")
    parser.add_argument("--phase", type=float, default=0.0, help="residual phase, rms degrees")
    parser.add_argument("--amplitude", type=float, default=0.0, help="amplitude wander, rms fraction")
    parser.add_argument("--no-extend", action="store_true", help="windows of 2^cn0_window updates")
    parser.add_argument("--search", action="store_true",
                        help="windows of one-period integrations at each length's tap shift")
    parser.add_argument("--floor", action="store_true",
                        help="add a column of noise alone, as the estimate's mean and spread in dB-Hz,"
                        " the share of its windows at 30 and 32 dB-Hz or more and its highest window")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    zeros = 0
    low = {True: 0.0, False: 0.0}
    high = {True: 0.0, False: 0.0}
    print(f"cn0_window {args.window}, {args.trials} trials, noise {args.sigma:g} per 1 ms, "
          f"phase {args.phase:g} deg rms, amplitude {args.amplitude:g} rms, "
          f"{'one-period integrations of the edge search' if args.search else 'full integrations'}")
    print("bias and spread (mean and standard deviation of the error) in dB")
    cn0s = [-100.0, 30.0, 35.0, 40.0, 45.0, 50.0] if args.floor else [30.0, 35.0, 40.0, 45.0, 50.0]
    print("N (ms) updates tap " + "".join(f"  {c:>4.0f} dB-Hz    " if c > 0 else "  noise alone (>=30, >=32, max)   "
                                          for c in cn0s))
    for periods in LENGTHS:
        length = 1 if args.search else periods
        shift = window_shift(args.window, length, not args.no_extend)
        taps = tap_shift(periods)
        t_offset = int(np.floor(-10.0 * np.log10(1.0e-3 * periods) * 256.0 + 0.5)) + LENGTH_OFFSET[periods - 1]
        if not args.search:
            t_offset -= LENGTH_OFFSET[periods - 1]
        row = f"{periods:>6} {1 << shift:>7} {taps:>3} "
        for cn0 in cn0s:
            i, q = integrations(rng, args.trials, 1 << shift, cn0, periods, length, args.sigma, taps,
                                np.radians(args.phase), args.amplitude)
            estimate = estimate_envelope(i, q, shift, t_offset) / 256.0
            error = estimate - (0.0 if cn0 < 0 else cn0)
            row += f"  {error.mean():+6.2f} {error.std():5.2f}  "
            if cn0 > 0:
                zeros += int(np.sum(estimate == 0))
                read = error[estimate > 0] - error.mean()
                weak = cn0 < 32.5
                low[weak] = min(low[weak], float(np.min(read) / error.std()))
                high[weak] = max(high[weak], float(np.max(read) / error.std()))
            if cn0 < 0:
                row += f"({np.mean(estimate >= 30.0):5.3f} {np.mean(estimate >= 32.0):5.3f} {estimate.max():4.1f})   "
        print(row, flush=True)
    print(f"with a signal: {zeros} windows at 0; the others lie from {low[True]:+.2f} to {high[True]:+.2f} spreads "
          f"about their bias at 30 dB-Hz, from {low[False]:+.2f} to {high[False]:+.2f} from 35 dB-Hz up")


if __name__ == "__main__":
    main()
