#!/usr/bin/env python3
"""Constant tables of the loop engine's arithmetic units.

Writes mgb_loop_tables_pkg.sv next to this script and prints the error
figures that the loop engine specification quotes. Run with --check to
compare the committed package with a fresh one instead of writing it.
"""

import math
import pathlib
import sys

CORDIC_ITERATIONS = 16
SEGMENTS = 64
CORRECTION_START = 320
CORRECTION_STEP = 32
CORRECTION_STEPS = 128
WINDOW_SHIFTS = 11
LENGTHS = 20
LOG_SCALE_SHIFT = 26
PACKAGE = pathlib.Path(__file__).with_name("mgb_loop_tables_pkg.sv")


def cordic_angles():
    return [round(2**16 * math.atan(2.0**-i) / (2 * math.pi)) for i in range(CORDIC_ITERATIONS)]


def recip_seeds():
    return [round(2**15 / (1 + (k + 0.5) / SEGMENTS)) for k in range(SEGMENTS)]


def log_points():
    return [round(2**16 * math.log2(1 + k / SEGMENTS)) for k in range(SEGMENTS + 1)]


def log_scale():
    return round(2 ** (LOG_SCALE_SHIFT - 16) * 2560 * math.log10(2))


def log_fraction(points, fraction):
    k = fraction >> 10
    rest = fraction & 1023
    slope = points[k + 1] - points[k]
    return points[k] + ((slope * rest + 512) >> 10)


def round_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def figures(seeds, points, scale):
    seed_error = 0.0
    newton_low = newton_high = 0.0
    fraction_max = 0
    for fraction in range(1 << 16):
        mantissa = (1 << 16) + fraction
        seed = seeds[fraction >> 10]
        seed_error = max(seed_error, abs(1 - mantissa * seed / 2**31))
        estimate = (1 << 24) + round_shift(-mantissa * seed, 8)
        refined = round_shift(seed * estimate, 15)
        error = refined * mantissa / 2**39 - 1
        newton_low = min(newton_low, error)
        newton_high = max(newton_high, error)
        fraction_max = max(fraction_max, log_fraction(points, fraction))

    # Every mantissa at every position, against both ends of the interval
    # that truncates to it
    log_error = 0.0
    level_max = 0
    fractions = [log_fraction(points, fraction) for fraction in range(1 << 16)]
    for position in range(48):
        step = 1 << max(0, 16 - position)
        for fraction in range(0, 1 << 16, step):
            level = round_shift((position * 2**16 + fractions[fraction]) * scale, LOG_SCALE_SHIFT)
            level_max = max(level_max, level)
            low = (1 << 16) + fraction
            if position >= 16:
                ends = (low, low + 1)
            else:
                ends = (low,)
            for end in ends:
                exact = 2560 * (math.log10(end) + (position - 16) * math.log10(2))
                log_error = max(log_error, abs(level - exact))
    return seed_error, newton_low, newton_high, fraction_max, level_max, log_error


def bessel(order, x):
    return sum((x / 2) ** (2 * k + order) / (math.factorial(k) * math.factorial(k + order))
               for k in range(80))


def envelope_ratio_db(snr):
    """The C/N0 estimator's signal-to-noise ratio, in dB, for a prompt of the given SNR."""
    laguerre = math.exp(-snr / 2) * ((1 + snr) * bessel(0, snr / 2) + snr * bessel(1, snr / 2))
    ratio = math.pi / 4 * laguerre**2 / (1 + snr)
    return 10 * math.log10((2 * ratio - 1) / (2 * (1 - ratio)))


def envelope_corrections():
    """Correction at the middle of each 1/8 dB step of the estimator's ratio from 1.25 dB."""
    values = []
    for k in range(CORRECTION_STEPS):
        raw = (CORRECTION_START + CORRECTION_STEP * k + CORRECTION_STEP / 2) / 256
        low, high = -40.0, 22.0
        for _ in range(200):
            middle = (low + high) / 2
            if envelope_ratio_db(10 ** (middle / 10)) < raw:
                low = middle
            else:
                high = middle
        values.append(round(256 * (raw - low)))
    return values


def digamma(x):
    result = 0.0
    while x < 10.0:
        result -= 1.0 / x
        x += 1.0
    inv2 = 1.0 / (x * x)
    return (result + math.log(x) - 0.5 / x
            - inv2 * (1.0 / 12 - inv2 * (1.0 / 120 - inv2 * (1.0 / 252 - inv2 / 240))))


def window_biases():
    """Mean of the logarithm of a window's noise estimate at high C/N0, 1/256 dB, by log2 of the window."""
    values = [0]
    for shift in range(1, WINDOW_SHIFTS):
        updates = 2**shift
        values.append(round(2560 / math.log(10) * (math.log(updates / 2) - digamma((updates - 1) / 2))))
    return values


def length_offsets():
    """2560 log10(N) for N of 1 to 20 periods, the offset of a window of one-period integrations."""
    return [round(2560 * math.log10(n)) for n in range(1, LENGTHS + 1)]


def array_lines(name, width, values, per_line=1):
    lines = [f"  localparam logic [{width - 1}:0] {name}[{len(values)}] = '{{"]
    for start in range(0, len(values), per_line):
        chunk = values[start : start + per_line]
        text = ", ".join(f"{width}'d{value}" for value in chunk)
        last = start + per_line >= len(values)
        lines.append(f"      {text}{'' if last else ','}")
    lines.append("  };")
    return lines


def package_text(angles, seeds, points, scale, corrections, biases, offsets):
    bases = points[:SEGMENTS]
    slopes = [points[k + 1] - points[k] for k in range(SEGMENTS)]
    lines = [
        "// Loop engine arithmetic tables, generated by rtl/loop/gen_loop_tables.py (do not edit)",
        "package mgb_loop_tables_pkg;",
        "",
        "  // Every unit reads only its own tables",
        "  // verilator lint_off UNUSEDPARAM",
        "",
        "  // CORDIC angles, units of 2^-16 cycle",
        *array_lines("CordicAngle", 16, angles),
        "",
        "  // Reciprocal seeds, Q1.15",
        *array_lines("RecipSeed", 16, seeds),
        "",
        "  // log2 of the mantissa at each segment start, and its rise to the next, units of 2^-16",
        *array_lines("LogBase", 16, bases),
        "",
        *array_lines("LogSlope", 11, slopes),
        "",
        "  // 2560 log10(2) in units of 2^-10",
        f"  localparam logic [19:0] LogScale = 20'd{scale};",
        "",
        "  // C/N0 envelope correction, 1/256 dB, by 1/8 dB step of the estimated ratio",
        *array_lines("EnvelopeCorrection", 12, corrections),
        "",
        "  // C/N0 window bias, 1/256 dB, by log2 of the window in updates",
        *array_lines("WindowBias", 12, biases),
        "",
        "  // C/N0 offset of a window of one-period integrations, 1/256 dB, by N - 1",
        *array_lines("LengthOffset", 12, offsets),
        "  // verilator lint_on UNUSEDPARAM",
        "",
        "endpackage",
    ]
    return "\n".join(lines) + "\n"


def main():
    angles = cordic_angles()
    seeds = recip_seeds()
    points = log_points()
    scale = log_scale()
    assert max(points[k + 1] - points[k] for k in range(SEGMENTS)) < 2**11
    corrections = envelope_corrections()
    assert max(corrections) < 2**12
    biases = window_biases()
    offsets = length_offsets()
    assert max(biases) < 2**12 and max(offsets) < 2**12
    text = package_text(angles, seeds, points, scale, corrections, biases, offsets)

    if "--check" in sys.argv[1:]:
        if PACKAGE.read_text() != text:
            print(f"{PACKAGE.name} differs from the generator's output")
            return 1
        print(f"{PACKAGE.name} matches")
    else:
        PACKAGE.write_text(text)
        print(f"wrote {PACKAGE}")

    seed_error, newton_low, newton_high, fraction_max, level_max, log_error = figures(
        seeds, points, scale
    )
    assert fraction_max < 2**16 and level_max < 2**16
    print(f"CORDIC angle sum {sum(angles) % 2**16}")
    print(f"seed relative error at most {seed_error:.6f}")
    print(f"Newton step relative error {newton_low:.3e} to {newton_high:.3e}")
    print(f"log2 fraction at most {fraction_max}, level at most {level_max}")
    print(f"level error against 2560 log10(v) at most {log_error:.4f} units")
    return 0


if __name__ == "__main__":
    sys.exit(main())
