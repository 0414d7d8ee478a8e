#!/usr/bin/env python3
"""Expected search results, or the captured snapshot, for samples that the top-level testbench fed to the engine."""

import argparse
import sys

import numpy as np

import acq_model as model


def lfsr_code(length1, taps1, init1, reload1, length2, taps2, init2, reload2, code_length):
    """One period of chips from the two registers, stepped as the specification's code chips."""
    registers = [[length1, taps1, init1, reload1, init1, 0], [length2, taps2, init2, reload2, init2, 0]]
    chips = np.zeros(code_length, dtype=np.int64)
    for chip in range(code_length):
        out = 0
        for length, _, _, _, state, _ in registers:
            if length > 0:
                out ^= (state >> (length - 1)) & 1
        chips[chip] = out
        for reg in registers:
            length, taps, init, reload, state, count = reg
            if length == 0:
                continue
            feedback = bin(state & taps & ((1 << length) - 1)).count("1") & 1
            state = ((state << 1) | feedback) & ((1 << length) - 1)
            count += 1
            if reload != 0 and count == reload:
                state, count = init, 0
            reg[4], reg[5] = state, count
    return chips


CODE_MEMORY_BITS = 131072
CODE_MEMORY_WORD_BITS = 256
REGISTER_BITS = 32
SEGMENT_STEP_MASK = (1 << 32) - 1


def memory_code(registers, base, length):
    """Chips of a memory code: chip n is bit (256 base + n) mod 131072 of the code memory."""
    bits = (CODE_MEMORY_WORD_BITS * base + np.arange(length)) % CODE_MEMORY_BITS
    chips = np.zeros(length, dtype=np.int64)
    for position, bit in enumerate(bits):
        word = int(bit) // REGISTER_BITS
        if word not in registers:
            raise ValueError(f"code-memory register {word} was not written by the test")
        chips[position] = (registers[word] >> (int(bit) % REGISTER_BITS)) & 1
    return chips


def read_case(path):
    """Settings, codes and the 4-bit I and Q codes of every snapshot sample.

    Besides the LFSR code lines, a case may hold code-memory registers
    ("memory WORD VALUE") and memory codes ("memory_code INDEX BASE LENGTH").
    """
    settings = {}
    codes = []
    samples = []
    registers = {}
    memory_codes = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "code":
                values = [int(v, 0) for v in fields[2:]]
                codes.append((int(fields[1]), lfsr_code(*values)))
            elif fields[0] == "memory":
                registers[int(fields[1], 0)] = int(fields[2], 0)
            elif fields[0] == "memory_code":
                memory_codes.append(tuple(int(v, 0) for v in fields[1:4]))
            elif fields[0] in ("samples", "points"):
                # "points" holds the snapshot itself, as the engine dumped it
                settings["points"] = int(fields[0] == "points")
                for text in handle:
                    samples.extend(bytes.fromhex(text.strip()))
            else:
                settings[fields[0]] = int(fields[1], 0)
    for index, base, length in memory_codes:
        codes.append((index, memory_code(registers, base, length)))
    codes.sort(key=lambda entry: entry[0])
    packed = np.array(samples, dtype=np.int64)
    code_i = ((packed >> 4) ^ 8) - 8
    code_q = (packed & 15 ^ 8) - 8
    return settings, codes, code_i, code_q


def saturated(value):
    return (value < model.POINT_MIN) | (value > model.POINT_MAX)


def snapshot(settings, code_i, code_q):
    """The 8,192 snapshot codes, captured here from the samples or given as dumped points."""
    decimation = settings["decimation"]
    points = model.BLOCKS * model.POINTS
    if settings.get("points"):
        if len(code_i) != points:
            raise ValueError(f"{len(code_i)} points, expected {points}")
        return code_i, code_q
    if len(code_i) != points * decimation:
        raise ValueError(f"{len(code_i)} samples, expected {points * decimation}")
    return model.capture_fixed(code_i, code_q, settings["shift"], decimation)


def search(settings, codes, code_i, code_q):
    """Per code: peaks (value, lag, bin), noise floor and overflow, from the model's stages."""
    decimation = settings["decimation"]
    snap_i, snap_q = snapshot(settings, code_i, code_q)
    bins = np.arange(settings["bins"], dtype=np.int64)
    words = (settings["first_bin"] + bins * settings["bin_step"]) & ((1 << model.MIXER_PHASE_BITS) - 1)
    m_re, m_im = model.mix_fixed(snap_i, snap_q, words)
    signal_probe = {}
    x_re, x_im = model.fft_forward(m_re, m_im, model.SIGNAL_SCHEDULE, signal_probe)
    signal_overflow = bool(signal_probe["overflow"].any())
    results = []
    for index, chips in codes:
        replica = model.replica_points(chips, 0, settings["rate"], decimation=decimation)
        replica_probe, inverse_probe = {}, {}
        c_re, c_im = model.code_spectrum_fixed(replica, replica_probe, decimation)
        raw_re = model.round_shift(x_re * c_re + x_im * c_im, model.PRODUCT_SHIFT)
        raw_im = model.round_shift(x_im * c_re - x_re * c_im, model.PRODUCT_SHIFT)
        product_overflow = bool(saturated(raw_re).any() or saturated(raw_im).any())
        p_re, p_im = model.product_fixed(x_re, x_im, c_re, c_im)
        z_re, z_im = model.fft_inverse(p_re, p_im, model.INVERSE_SCHEDULE, inverse_probe)
        grid = model.magnitude_fixed(z_re, z_im).sum(axis=1)
        tracker = model.track_peaks(grid)
        overflow = (signal_overflow or product_overflow or bool(replica_probe["overflow"].any())
                    or bool(inverse_probe["overflow"].any()))
        results.append((index, tracker.entries, tracker.noise_floor(), overflow))
    return results


def search_segments(settings, codes, code_i, code_q):
    """Segment search of code 0 over hypotheses h = 0 .. 1,025 G - 1, as one result.

    Slice (s, j) holds 1,024 replica points from phase Q + (1,025 s + 1,024 + 2,048 j) D R,
    then 1,024 zeros, and lag t of segment s is hypothesis 1,025 s + 1,024 - t.
    """
    decimation = settings["decimation"]
    segments = settings["segments"]
    rate = settings["rate"]
    index, chips = codes[0]
    step = (decimation * rate) & SEGMENT_STEP_MASK
    start = (settings["window_index"] << model.RATE_FRACTION_BITS) | settings["window_frac"]
    snap_i, snap_q = snapshot(settings, code_i, code_q)
    bins = np.arange(settings["bins"], dtype=np.int64)
    words = (settings["first_bin"] + bins * settings["bin_step"]) & ((1 << model.MIXER_PHASE_BITS) - 1)
    m_re, m_im = model.mix_fixed(snap_i, snap_q, words)
    signal_probe = {}
    x_re, x_im = model.fft_forward(m_re, m_im, model.SIGNAL_SCHEDULE, signal_probe)
    overflow = bool(signal_probe["overflow"].any())
    tracker = model.PeakTracker(wrap=0)
    padding = np.zeros(model.POINTS - model.SEGMENT_POINTS, dtype=np.int64)
    lags = np.arange(model.SEGMENT_LAGS)
    for segment in range(segments):
        c_re, c_im = [], []
        for block in range(model.BLOCKS):
            first = start + (model.SEGMENT_LAGS * segment + model.SEGMENT_POINTS + model.POINTS * block) * step
            slice_points = model.replica_points(chips, first, rate, model.SEGMENT_POINTS, decimation)
            probe = {}
            spectrum = model.code_spectrum_fixed(np.concatenate([slice_points, padding]), probe, decimation)
            overflow |= bool(probe["overflow"].any())
            c_re.append(spectrum[0])
            c_im.append(spectrum[1])
        c_re = np.stack(c_re)[None]
        c_im = np.stack(c_im)[None]
        raw_re = model.round_shift(x_re * c_re + x_im * c_im, model.PRODUCT_SHIFT)
        raw_im = model.round_shift(x_im * c_re - x_re * c_im, model.PRODUCT_SHIFT)
        overflow |= bool(saturated(raw_re).any() or saturated(raw_im).any())
        p_re, p_im = model.product_fixed(x_re, x_im, c_re, c_im)
        inverse_probe = {}
        z_re, z_im = model.fft_inverse(p_re, p_im, model.INVERSE_SCHEDULE, inverse_probe)
        overflow |= bool(inverse_probe["overflow"].any())
        grid = model.magnitude_fixed(z_re, z_im).sum(axis=1)[:, :model.SEGMENT_LAGS]
        for b in range(grid.shape[0]):
            tracker.push_line(grid[b], model.SEGMENT_LAGS * segment + model.SEGMENT_POINTS - lags, b)

    # The model's own segment chain is written for the standard decimation and
    # rate arithmetic. Where it applies, it must agree with the chain above.
    dumped = settings.get("points", 0)
    if not dumped and decimation == model.DECIMATION and decimation * rate <= SEGMENT_STEP_MASK:
        reference = model.search_segments_fixed(code_i, code_q, chips, settings["shift"], words, start,
                                                segments, rate)
        if reference.entries != tracker.entries or reference.noise_floor() != tracker.noise_floor():
            raise AssertionError("segment chain disagrees with acq_model.search_segments_fixed")
    return [(index, tracker.entries, tracker.noise_floor(), overflow)]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", help="settings, codes and samples written by the testbench")
    parser.add_argument("result", help="one line per code: index, count, overflow, floor, peaks")
    parser.add_argument("--snapshot", action="store_true",
                        help="write the 8,192 captured points instead, I code in the upper four bits, "
                             "two hex digits a point and 32 points a line")
    args = parser.parse_args()
    settings, codes, code_i, code_q = read_case(args.case)
    if args.snapshot:
        snap_i, snap_q = snapshot(settings, code_i, code_q)
        packed = ((snap_i & 15) << 4) | (snap_q & 15)
        with open(args.result, "w") as out:
            for row in range(0, len(packed), 32):
                out.write("".join(f"{int(v):02x}" for v in packed[row:row + 32]) + "\n")
        return 0
    if settings.get("segments", 0):
        results = search_segments(settings, codes, code_i, code_q)
    else:
        results = search(settings, codes, code_i, code_q)
    with open(args.result, "w") as out:
        for index, entries, floor, overflow in results:
            fields = [index, len(entries), int(overflow), floor]
            for p in range(model.PeakTracker.DEPTH):
                fields.extend(entries[p] if p < len(entries) else (0, 0, 0))
            out.write(" ".join(str(int(v)) for v in fields) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
