#!/usr/bin/env python3
"""Expected search results for a snapshot that the top-level testbench fed to the engine."""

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


def read_case(path):
    """Settings, codes and the 4-bit I and Q codes of every snapshot sample."""
    settings = {}
    codes = []
    samples = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "code":
                values = [int(v, 0) for v in fields[2:]]
                codes.append((int(fields[1]), lfsr_code(*values)))
            elif fields[0] == "samples":
                for text in handle:
                    samples.extend(bytes.fromhex(text.strip()))
            else:
                settings[fields[0]] = int(fields[1], 0)
    packed = np.array(samples, dtype=np.int64)
    code_i = ((packed >> 4) ^ 8) - 8
    code_q = (packed & 15 ^ 8) - 8
    return settings, codes, code_i, code_q


def saturated(value):
    return (value < model.POINT_MIN) | (value > model.POINT_MAX)


def search(settings, codes, code_i, code_q):
    """Per code: peaks (value, lag, bin), noise floor and overflow, from the model's stages."""
    decimation = settings["decimation"]
    points = model.BLOCKS * model.POINTS
    if len(code_i) != points * decimation:
        raise ValueError(f"{len(code_i)} samples, expected {points * decimation}")
    snap_i, snap_q = model.capture_fixed(code_i, code_q, settings["shift"], decimation)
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
        c_re, c_im = model.code_spectrum_fixed(replica, replica_probe)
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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", help="settings, codes and samples written by the testbench")
    parser.add_argument("result", help="one line per code: index, count, overflow, floor, peaks")
    args = parser.parse_args()
    settings, codes, code_i, code_q = read_case(args.case)
    with open(args.result, "w") as out:
        for index, entries, floor, overflow in search(settings, codes, code_i, code_q):
            fields = [index, len(entries), int(overflow), floor]
            for p in range(model.PeakTracker.DEPTH):
                fields.extend(entries[p] if p < len(entries) else (0, 0, 0))
            out.write(" ".join(str(int(v)) for v in fields) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
