#!/usr/bin/env python3
"""Bias and spread of the loop engine's C/N0 estimate after one window."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "rtl" / "loop"))
import gen_loop_tables  # noqa: E402

CORRECTION = gen_loop_tables.envelope_corrections()

CORDIC_GAIN = float(np.prod(np.sqrt(1.0 + 2.0 ** (-2.0 * np.arange(16)))))
ENVELOPE_GAIN = 14408027
WINDOW_BIAS = [0, 2183, 730, 315, 148, 72, 35, 17]
LIMIT = 2 ** 22 - 1


def digamma(x):
    result = 0.0
    while x < 8.0:
        result -= 1.0 / x
        x += 1.0
    return (result + np.log(x) - 1.0 / (2.0 * x) - 1.0 / (12.0 * x ** 2) + 1.0 / (120.0 * x ** 4)
            - 1.0 / (252.0 * x ** 6))


def check_constants():
    """The envelope gain and the window bias table of the specification."""
    assert ENVELOPE_GAIN == round(2 ** 24 * np.sqrt(2.0) / CORDIC_GAIN)
    for window in range(1, 8):
        updates = 2 ** window
        bias = 10.0 / np.log(10.0) * (np.log(updates / 2.0) - digamma((updates - 1) / 2.0))
        assert WINDOW_BIAS[window] == round(256.0 * bias), window


def mac(a, b, s, c):
    """c + round(a * b / 2^s) with the MAC's rounding."""
    p = a * b
    if s == 0:
        return c + p
    return c + ((p + (1 << (s - 1))) >> s)


def level(v):
    """The logarithm unit, 1/256 dB, to within its 0.002 dB."""
    return np.floor(2560.0 * np.log10(np.maximum(v, 1)) + 0.5).astype(np.int64)


def integrations(rng, trials, updates, cn0, periods, sigma, phase_rms, amplitude_rms):
    """Prompt I and Q of continuous, bit-aligned integrations."""
    t = 1.0e-3 * periods
    noise = sigma * np.sqrt(periods)
    a = noise * np.sqrt(2.0 * 10.0 ** (cn0 / 10.0) * t)
    shape = (trials, updates)
    bits = rng.choice([-1.0, 1.0], size=shape)
    phase = rng.normal(0.0, phase_rms, size=shape)
    gain = 1.0 + rng.normal(0.0, amplitude_rms, size=shape)
    i = a * gain * bits * np.cos(phase) + noise * rng.normal(size=shape)
    q = a * gain * bits * np.sin(phase) + noise * rng.normal(size=shape)
    i = np.clip(np.round(i), -LIMIT, LIMIT).astype(np.int64)
    q = np.clip(np.round(q), -LIMIT, LIMIT).astype(np.int64)
    return i, q


def estimate_envelope(i, q, window, t_offset):
    """The specified estimator: prompt envelope from the CORDIC, 1/256 dB-Hz."""
    magnitude = np.floor(CORDIC_GAIN * np.hypot(i, q)).astype(np.int64)
    power = mac(q, q, 16, mac(i, i, 16, 0))
    assert i.shape[1] == 1 << window
    amplitude = magnitude.sum(axis=1) >> window
    twice_power = (power.sum(axis=1) << 1) >> window
    scaled = mac(amplitude, ENVELOPE_GAIN, 24, 0)
    signal = mac(scaled, scaled, 15, -twice_power)
    noise = mac(scaled, -scaled, 15, twice_power << 1)
    raw = level(signal) - level(noise)
    step = np.clip((raw - gen_loop_tables.CORRECTION_START) >> 5, 0, len(CORRECTION))
    correction = np.append(np.array(CORRECTION), 0)[step]
    estimate = np.clip(raw - correction + t_offset - WINDOW_BIAS[window], 0, 65535)
    return np.where(raw < gen_loop_tables.CORRECTION_START, 0, estimate)


def estimate_inphase(i, q, window, t_offset):
    """The earlier estimator from the in-phase amplitude, for comparison."""
    power = mac(q, q, 16, mac(i, i, 16, 0))
    amplitude = np.abs(i).sum(axis=1) >> window
    average = power.sum(axis=1) >> window
    signal = mac(amplitude, amplitude, 16, 0)
    noise = mac(amplitude, -amplitude, 16, average)
    return np.clip(level(signal) - level(noise) + t_offset, 0, 65535)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--trials", type=int, default=2000)
    parser.add_argument("--window", type=int, default=5, help="log2 of the window in updates")
    parser.add_argument("--sigma", type=float, default=3845.0,
                        help="noise per component of a 1 ms integration")
    parser.add_argument("--phase", type=float, default=0.0, help="residual phase, rms degrees")
    parser.add_argument("--amplitude", type=float, default=0.0, help="amplitude wander, rms fraction")
    parser.add_argument("--inphase", action="store_true", help="study the in-phase estimator")
    parser.add_argument("--floor", action="store_true",
                        help="add a column of noise alone, as the estimate's mean and spread in dB-Hz")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    check_constants()

    rng = np.random.default_rng(args.seed)
    updates = 1 << args.window
    estimator = estimate_inphase if args.inphase else estimate_envelope
    print(f"window {updates} updates, {args.trials} trials, noise {args.sigma:g} per 1 ms, "
          f"phase {args.phase:g} deg rms, amplitude {args.amplitude:g} rms, "
          f"{'in-phase' if args.inphase else 'envelope'} estimator")
    print("bias and spread (mean and standard deviation of the error) in dB")
    cn0s = [-100.0, 30.0, 35.0, 40.0, 45.0, 50.0] if args.floor else [30.0, 35.0, 40.0, 45.0, 50.0]
    print("N (ms) " + "".join(f"  {c:>4.0f} dB-Hz    " if c > 0 else "  noise alone    "
                              for c in cn0s))
    for periods in [1, 2, 4, 5, 10, 20]:
        t_offset = int(np.floor(-10.0 * np.log10(1.0e-3 * periods) * 256.0 + 0.5))
        row = f"{periods:>6} "
        for cn0 in cn0s:
            i, q = integrations(rng, args.trials, updates, cn0, periods, args.sigma,
                                np.radians(args.phase), args.amplitude)
            estimate = estimator(i, q, args.window, t_offset) / 256.0
            error = estimate - (0.0 if cn0 < 0 else cn0)
            row += f"  {error.mean():+6.2f} {error.std():5.2f}  "
        print(row)


if __name__ == "__main__":
    main()
