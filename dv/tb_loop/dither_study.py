#!/usr/bin/env python3
"""Phase error and loss of the wipe-off's carrier table, and the PLL jitter it gives."""

import argparse

import numpy as np

TWO_PI = 2.0 * np.pi
BLOCK = 512


def rotations(quadrant):
    """Every entry of a table from its first quarter, each quarter turned by 90 degrees."""
    first = np.array([x + 1j * y for x, y in quadrant])
    return np.concatenate([first * 1j ** r for r in range(4)])


# Each scheme: table as complex COS + j SIN, index bits, dither span in table steps, and
# whether the dither has the block term
SCHEMES = {
    # 16 entries at the sector centres, no dither
    "plain16": (rotations([(3, 1), (2, 2), (2, 2), (1, 3)]), 4, 0, False),
    # 16 entries whose neighbouring pairs sum to the phase, two steps of dither
    "dither16": (np.roll(rotations([(3, 0), (2, 2), (2, 2), (0, 3)]), 1), 4, 2, False),
    # 32 entries whose neighbouring pairs sum to the phase, two steps of dither
    "pairs32": (np.roll(rotations([(3, 0), (2, 1), (3, 1), (3, 3), (3, 3), (1, 3), (1, 2), (0, 3)]), 1),
                5, 2, False),
    # the specified table: 32 entries whose runs of four sum to the phase, four steps of dither
    # that changes from block to block
    "dither32": (np.roll(rotations([(3, 0), (2, 1), (3, 1), (2, 2), (2, 2), (1, 3), (1, 2), (0, 3)]), 2),
                 5, 4, True),
}

# The specification's table, to check the scheme against it
SPEC_COS = [2, 3, 3, 2, 3, 2, 2, 1, 1, 0, 0, -1, -1, -2, -2, -3,
            -2, -3, -3, -2, -3, -2, -2, -1, -1, 0, 0, 1, 1, 2, 2, 3]
SPEC_SIN = [-1, 0, 0, 1, 1, 2, 2, 3, 2, 3, 3, 2, 3, 2, 2, 1,
            1, 0, 0, -1, -1, -2, -2, -3, -2, -3, -3, -2, -3, -2, -2, -1]


def bit_reverse(offset):
    """The nine bits of a block offset in reverse order."""
    result = np.zeros_like(offset)
    for b in range(9):
        result |= ((offset >> b) & 1) << (8 - b)
    return result


def table_index(phase, offset, block, bits, span, blocks):
    """Table index from the 32-bit phase fraction, the sample's block offset and its block."""
    if span == 0:
        return phase >> (32 - bits)
    fraction = 9 - int(np.log2(span))
    dither = bit_reverse(offset)
    if blocks:
        turned = (block % BLOCK) ^ ((block >> 2) & 3)
        dither = dither ^ bit_reverse((91 * turned) % BLOCK)
    return (((phase >> (32 - bits - fraction)) + dither) >> fraction) & ((1 << bits) - 1)


def static(name, points=4096):
    """Replica averaged over a block at fixed phases: angle error, slope and loss."""
    table, bits, span, blocks = SCHEMES[name]
    offsets = np.arange(BLOCK)
    phase = np.arange(points, dtype=np.int64) << (32 - int(np.log2(points)))
    entries = table[table_index(phase[:, None], offsets[None, :], 0, bits, span, blocks)]
    replica = entries.mean(axis=1)
    power = (np.abs(entries) ** 2).mean(axis=1)
    theta = TWO_PI * phase / 2.0 ** 32
    error = np.angle(replica * np.exp(-1j * theta))
    angle = np.unwrap(np.angle(replica))
    slope = np.diff(np.append(angle, angle[0] + TWO_PI)) / (TWO_PI / points)
    along = np.real(replica * np.exp(-1j * theta))
    loss = np.maximum(-10.0 * np.log10(along ** 2 / power), 0.0)
    swept = 20.0 * np.log10(np.sqrt((np.abs(table) ** 2).mean()) / along.mean())
    amplitude = np.abs(replica).std() / np.abs(replica).mean()
    slopes = f"{slope.min():4.2f} to {slope.max():4.2f}" if span else "steps       "
    print(f"{name:9} error {np.degrees(np.sqrt((error ** 2).mean())):6.3f} rms {np.degrees(np.abs(error).max()):6.3f} "
          f"max deg  slope {slopes}  fixed-phase loss {loss.min():5.3f} to "
          f"{loss.max():5.3f} (mean {loss.mean():5.3f}) dB  swept loss {swept:5.3f} dB  "
          f"amplitude {100.0 * amplitude:5.2f}% rms")


def gain(value):
    """A loop gain as the profile's mantissa and shift round it."""
    for shift in range(63, -1, -1):
        mantissa = value * 2.0 ** (shift - 8)
        if mantissa + 0.5 < 1024.0:
            return np.floor(mantissa + 0.5) * 2.0 ** (8 - shift)
    return 1023.0 * 2.0 ** 8


def jitter(name, args, offset, rng, start=None):
    """PLL phase jitter in rad of one-channel loops on the jitter profile, and the mean C/N0
    estimate of windows of 32 envelopes."""
    table, bits, span, blocks = SCHEMES[name]
    fs = args.fs
    samples = int(round(fs * 1.0e-3))
    channels = args.channels
    natural = args.pll / 0.53
    carrier = 2.0 ** 32 / fs
    k1 = gain(1.414 * natural * carrier)
    k2 = gain(1.0e-3 * natural ** 2 * carrier)
    amplitude = np.sqrt(2.0 * 10.0 ** (args.cn0 / 10.0) / fs)
    truth = rng.uniform(0.0, 1.0, channels) if start is None else np.full(channels, start)
    rate_word = np.round(offset / fs * 2.0 ** 32)
    phase = np.round(truth * 2.0 ** 32).astype(np.int64) & 0xFFFFFFFF
    velocity = np.full(channels, rate_word * 2.0 ** 16)
    rate = np.full(channels, rate_word)
    pending = None
    first = 211
    n = np.arange(samples)
    errors = []
    envelopes = []
    for update in range(int(args.seconds * 1000)):
        index = first + update * samples + n

        # a new rate takes effect at the start of the second block after the epoch's
        steps = np.broadcast_to(rate[:, None], (channels, samples)).copy()
        if pending is not None:
            boundary = ((index[0] - 1) // BLOCK + 2) * BLOCK - index[0]
            steps[:, boundary:] = pending[:, None]
        advance = np.concatenate([np.zeros((channels, 1)), np.cumsum(steps[:, :-1], axis=1)], axis=1)
        nco = (phase[:, None] + advance.astype(np.int64)) & 0xFFFFFFFF
        entries = table[table_index(nco, index % BLOCK, index // BLOCK, bits, span, blocks)]

        # prompt: signal wiped off, plus the noise of the same replica
        signal = TWO_PI * (truth[:, None] + offset * index / fs)
        prompt = (amplitude * np.exp(1j * signal) * np.conj(entries)).sum(axis=1)
        prompt += np.sqrt((np.abs(entries) ** 2).sum(axis=1)) * (rng.normal(size=channels) +
                                                                  1j * rng.normal(size=channels))

        # measurement at the epoch, modulo half a cycle
        error = signal[:, 0] / TWO_PI - nco[:, 0] / 2.0 ** 32
        error -= 0.5 * np.floor(2.0 * error + 0.5)
        if update >= args.settle * 1000:
            errors.append(TWO_PI * error)
            envelopes.append(np.abs(prompt))

        phase = (nco[:, -1] + steps[:, -1].astype(np.int64)) & 0xFFFFFFFF
        if pending is not None:
            rate = pending

        # Costas angle in 2^-16 cycle, then the second-order filter with its update of delay
        real = np.where(prompt.real == 0.0, 1e-30, prompt.real)
        costas = np.round(np.arctan(prompt.imag / real) / TWO_PI * 65536.0)
        extended = velocity + k1 * costas
        velocity = velocity + k2 * costas
        pending = np.floor(extended / 2.0 ** 16)
    errors = np.array(errors)
    errors -= errors.mean(axis=0)

    # C/N0 of the loop engine's envelope windows: twice the variance as noise, with the
    # window bias B[5] and no low-ratio correction, which is negligible at 45 dB-Hz
    envelopes = np.array(envelopes)
    windows = len(envelopes) // 32
    envelopes = envelopes[:windows * 32].reshape(windows, 32, channels)
    mean = envelopes.mean(axis=1)
    variance = envelopes.var(axis=1)
    cn0 = 10.0 * np.log10((mean ** 2 - variance) / (2.0 * variance)) + 30.0 - 72.0 / 256.0
    return np.sqrt((errors ** 2).mean()), cn0.mean()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--schemes", default="plain16,dither16,pairs32,dither32")
    parser.add_argument("--loop", action="store_true", help="also run the PLL at each offset")
    parser.add_argument("--offsets", default="0,3,-3,12,-12,40,700", help="carrier offsets, Hz")
    parser.add_argument("--phases", default="", help="fixed start phases in cycles for 0 Hz runs")
    parser.add_argument("--fs", type=float, default=4.096e6)
    parser.add_argument("--cn0", type=float, default=45.0)
    parser.add_argument("--pll", type=float, default=15.0)
    parser.add_argument("--channels", type=int, default=16)
    parser.add_argument("--seconds", type=float, default=3.0)
    parser.add_argument("--settle", type=float, default=0.5)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    table = SCHEMES["dither32"][0]
    if not (np.array_equal(np.round(table.real), SPEC_COS) and np.array_equal(np.round(table.imag), SPEC_SIN)):
        raise SystemExit("dither32 differs from the specification's table")

    names = args.schemes.split(",")
    for name in names:
        static(name)
    if not args.loop:
        return

    c = 10.0 ** (args.cn0 / 10.0)
    theory = np.sqrt(args.pll / c * (1.0 + 1.0 / (2.0e-3 * c)))
    print(f"PLL jitter at {args.cn0:g} dB-Hz, {args.pll:g} Hz, 1 ms, {args.fs / 1e6:g} Msps, "
          f"{args.channels} channels of {args.seconds - args.settle:g} s: theory {theory:.4f} rad. The C/N0 "
          f"estimate should read {args.cn0:g} dB-Hz less the table's swept loss.")
    rng = np.random.default_rng(args.seed)
    for name in names:
        runs = [(float(v), None) for v in args.offsets.split(",")]
        runs += [(0.0, float(v)) for v in args.phases.split(",") if v]
        for offset, start in runs:
            sigma, cn0 = jitter(name, args, offset, rng, start)
            where = f"{offset:+7.1f} Hz" + (f" at phase {start:.5f}" if start is not None else "")
            print(f"{name:9} {where}  {sigma:.4f} rad  ratio {sigma / theory:.3f}  C/N0 estimate {cn0:.2f} dB-Hz",
                  flush=True)


if __name__ == "__main__":
    main()
