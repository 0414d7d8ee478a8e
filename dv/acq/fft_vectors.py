#!/usr/bin/env python3
"""Input frames and expected outputs for the FFT testbench."""

import argparse
import os
import sys

import numpy as np

import acq_model as model

FULL = model.POINT_MAX


def tone(bin_position, amplitude):
    n = np.arange(model.POINTS)
    angle = 2.0 * np.pi * bin_position * n / model.POINTS
    return (np.round(amplitude * np.cos(angle)).astype(np.int64),
            np.round(amplitude * np.sin(angle)).astype(np.int64))


def impulse(position, value_re, value_im):
    re = np.zeros(model.POINTS, dtype=np.int64)
    im = np.zeros(model.POINTS, dtype=np.int64)
    re[position] = value_re
    im[position] = value_im
    return re, im


def chain_frames(rng):
    """A mixer output frame, a replica frame and a product frame from the model's own chain."""
    prn = 5
    code_i, code_q = model.front_end(rng, prn, 45.0, 1750.0, 100.25)
    _, words = model.standard_bins()
    _, stages = model.search_fixed(code_i, code_q, model.ca_code(prn), 2, words[23:24])
    snap_i, snap_q = stages["snap"]
    m_re, m_im = model.mix_fixed(snap_i, snap_q, words[23:24])
    replica = model.replica_points(model.ca_code(prn), 0, model.code_rate_word()) << model.REPLICA_SHIFT
    p_re, p_im = stages["p"]
    return (m_re[0, 0], m_im[0, 0]), (replica, np.zeros_like(replica)), (p_re[0, 1], p_im[0, 1])


def frame_list(rng):
    """(name, inverse, schedule, idle cycles before the frame, re, im)."""
    signal = model.SIGNAL_SCHEDULE
    replica = model.REPLICA_SCHEDULE
    inverse = model.INVERSE_SCHEDULE
    every = (1 << model.STAGES) - 1
    mixed, replica_frame, product = chain_frames(rng)
    uniform = lambda: rng.integers(model.POINT_MIN, model.POINT_MAX + 1, size=model.POINTS)
    gauss = lambda sigma: np.clip(np.round(rng.normal(0.0, sigma, model.POINTS)),
                                  model.POINT_MIN, model.POINT_MAX).astype(np.int64)
    signs = lambda: np.where(rng.integers(0, 2, size=model.POINTS) == 1, model.POINT_MIN, FULL)
    frames = [
        ("impulse_0", False, every, 0, *impulse(0, 16384, -16384)),
        ("impulse_1", False, signal, 0, *impulse(1, 1000, 0)),
        ("impulse_2047", False, signal, 0, *impulse(2047, -1, 1)),
        ("full_scale_dc", False, every, 0, np.full(model.POINTS, FULL), np.full(model.POINTS, model.POINT_MIN)),
        ("full_scale_dc_signal", False, signal, 0, np.full(model.POINTS, FULL), np.full(model.POINTS, FULL)),
        ("full_scale_signs", False, every, 0, signs(), signs()),
        ("tone_bin_5", False, every, 0, *tone(5, 20000)),
        ("tone_bin_1023_5", False, signal, 0, *tone(1023.5, 3000)),
        ("tone_bin_minus_300", False, replica, 0, *tone(-300, 200)),
        ("random_full", False, every, 0, uniform(), uniform()),
        ("random_noise_signal", False, signal, 0, gauss(850.0), gauss(850.0)),
        ("mixer_output", False, signal, 0, *mixed),
        ("replica", False, replica, 0, *replica_frame),
        ("random_gap", False, signal, 37, gauss(850.0), gauss(850.0)),
        ("random_gap_long", False, every, 2100, uniform(), uniform()),
        ("inverse_impulse_0", True, every, 0, *impulse(0, 16384, 16384)),
        ("inverse_impulse_1", True, inverse, 0, *impulse(1, -3000, 77)),
        ("inverse_full_scale_dc", True, inverse, 0, np.full(model.POINTS, FULL), np.full(model.POINTS, FULL)),
        ("inverse_full_scale_signs", True, every, 0, signs(), signs()),
        ("inverse_tone", True, inverse, 0, *tone(77, 400)),
        ("inverse_random_full", True, every, 0, uniform(), uniform()),
        ("inverse_product", True, inverse, 0, *product),
        ("inverse_random_product", True, inverse, 0, gauss(1800.0), gauss(1800.0)),
        ("inverse_random_gap", True, inverse, 5, gauss(1800.0), gauss(1800.0)),
    ]
    for k in range(4):
        frames.append((f"back_to_back_{k}", False, signal, 0, gauss(850.0), gauss(850.0)))
        frames.append((f"inverse_back_to_back_{k}", True, inverse, 0, gauss(1800.0), gauss(1800.0)))
    return frames


def hex_lines(re, im):
    mask = (1 << model.POINT_BITS) - 1
    return "".join(f"{int(a) & mask:04x} {int(b) & mask:04x}\n" for a, b in zip(re, im))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--fft", default="exact", choices=["exact"],
                        help="FFT arithmetic; only the exact rules are modelled")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.folder, exist_ok=True)

    files = {name: open(os.path.join(args.folder, name + ".hex"), "w")
             for name in ("forward_in", "forward_out", "inverse_in", "inverse_out")}
    with open(os.path.join(args.folder, "frames.txt"), "w") as listing:
        listing.write("# frame fft schedule idle overflow name\n")
        for index, (name, is_inverse, schedule, idle, re, im) in enumerate(frame_list(rng)):
            re = np.asarray(re, dtype=np.int64)
            im = np.asarray(im, dtype=np.int64)
            assert re.min() >= model.POINT_MIN and re.max() <= model.POINT_MAX
            assert im.min() >= model.POINT_MIN and im.max() <= model.POINT_MAX
            probe = {}
            transform = model.fft_inverse if is_inverse else model.fft_forward
            out_re, out_im = transform(re, im, schedule, probe)
            side = "inverse" if is_inverse else "forward"
            listing.write(f"{index} {side} {schedule:03x} {idle} {int(probe['overflow'])} {name}\n")
            files[side + "_in"].write(hex_lines(re, im))
            files[side + "_out"].write(hex_lines(out_re, out_im))
    for handle in files.values():
        handle.close()
    return 0


if __name__ == "__main__":
    sys.exit(main())
