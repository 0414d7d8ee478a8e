#!/usr/bin/env python3
"""Fixed-point loss and detection rate of the acquisition chain."""

import argparse
import sys
import time

import numpy as np

import acq_model as model

LOSS_LIMIT_DB = 0.3
LOSS_ERROR_LIMIT_DB = 0.1
DETECTION_TARGET = 0.95
DETECTION_BUDGET = 0.986
GUARD_CELLS = 3


def circular_distance(a, b, wrap=model.POINTS):
    d = abs(a - b) % wrap
    return min(d, wrap - d)


def deflection(grid, lag, bin_index):
    """(S at the true cell - mean of the noise cells) / their standard deviation."""
    cell = int(round(lag)) % model.POINTS
    lags = np.arange(model.POINTS)
    distance = np.minimum((lags - cell) % model.POINTS, (cell - lags) % model.POINTS)
    noise = grid[:, distance > GUARD_CELLS].astype(np.float64)
    return (float(grid[bin_index, cell]) - noise.mean()) / noise.std()


def detected(tracker, lag, bin_index):
    value, cell, found_bin = tracker.entries[0]
    return circular_distance(cell, round(lag)) <= 1 and abs(found_bin - bin_index) <= 1


def rng_bits(seed, trial):
    """The generator state that front_end() used for the data bits of a trial."""
    rng = np.random.default_rng([seed, trial])
    rng.integers(1, 33)
    rng.uniform(-10000.0, 10000.0)
    rng.uniform(0.0, 20 * model.CA_LENGTH)
    return rng


def data_flip(rng, phase, doppler):
    """Whether a data-bit change falls inside the snapshot."""
    samples = model.BLOCKS * model.POINTS * model.DECIMATION
    chips = phase + samples * model.CHIP_RATE * (1.0 + doppler / model.CARRIER) / model.SAMPLE_RATE
    first = int(np.floor(phase / (20 * model.CA_LENGTH)))
    last = int(np.floor(chips / (20 * model.CA_LENGTH)))
    values = rng.integers(0, 2, size=last + 1)
    return "yes" if values[first] != values[last] else "no"


def run_trials(count, seed, cn0, shift, verbose):
    frequencies, words = model.standard_bins()
    rows = []
    misses = []
    for trial in range(count):
        rng = np.random.default_rng([seed, trial])
        prn = int(rng.integers(1, 33))
        doppler = float(rng.uniform(-10000.0, 10000.0))
        phase = float(rng.uniform(0.0, 20 * model.CA_LENGTH))
        code_i, code_q = model.front_end(rng, prn, cn0, doppler, phase)
        code = model.ca_code(prn)
        lag, bin_index = model.true_cell(phase, doppler)

        fixed, stages = model.search_fixed(code_i, code_q, code, shift, words)
        floating = model.search_float(code_i, code_q, code, frequencies)
        fixed_peaks = model.track_peaks(fixed)
        float_peaks = model.track_peaks(floating)

        row = dict(d_fixed=deflection(fixed, lag, bin_index),
                   d_float=deflection(floating, lag, bin_index),
                   d_requantized=deflection(
                       model.search_float(code_i, code_q, code, frequencies, shift), lag, bin_index),
                   hit_fixed=detected(fixed_peaks, lag, bin_index),
                   hit_float=detected(float_peaks, lag, bin_index),
                   clipped=stages["clipped"])
        rows.append(row)
        if not row["hit_fixed"]:
            top = fixed_peaks.entries[0]
            bin_offset = doppler - frequencies[bin_index]
            flip = data_flip(rng_bits(seed, trial), phase, doppler)
            misses.append(f"  trial {trial}: PRN {prn}, Doppler {doppler:.1f} Hz (bin {bin_index}, "
                          f"{bin_offset:+.0f} Hz off), epoch lag {lag:.2f}, data-bit flip {flip}; "
                          f"top peak lag {top[1]} bin {top[2]}, "
                          f"{top[0] / fixed_peaks.noise_floor():.2f} x floor")
        if verbose and (trial + 1) % 50 == 0:
            print(f"  {trial + 1} trials", file=sys.stderr)
    return rows, misses


def model_checks(seed):
    """Checks of the model against independent arithmetic. Returns failure messages."""
    failures = []
    rng = np.random.default_rng(seed)
    order = model.bit_reverse()

    # FFT against the DFT with the search masks, far from saturation
    re = rng.integers(-3000, 3000, size=(2, model.POINTS))
    im = rng.integers(-3000, 3000, size=(2, model.POINTS))
    out_re, out_im = model.fft_forward(re, im, model.SIGNAL_SCHEDULE)
    spectrum = np.empty((2, model.POINTS), dtype=complex)
    spectrum[:, order] = out_re + 1j * out_im
    reference = np.fft.fft(re + 1j * im, axis=-1) / 2**bin(model.SIGNAL_SCHEDULE).count("1")
    error = np.abs(spectrum - reference).max() / np.abs(reference).std()
    if error > 0.25:
        failures.append(f"forward FFT differs from the DFT by {error:.4f} of its rms")
    spectrum = (rng.integers(-2000, 2000, size=(2, model.POINTS))
                + 1j * rng.integers(-2000, 2000, size=(2, model.POINTS)))
    back_re, back_im = model.fft_inverse(spectrum[:, order].real.astype(np.int64),
                                         spectrum[:, order].imag.astype(np.int64),
                                         model.INVERSE_SCHEDULE)
    reference = (np.fft.ifft(spectrum, axis=-1) * model.POINTS
                 / 2**bin(model.INVERSE_SCHEDULE).count("1"))
    error = np.abs(back_re + 1j * back_im - reference).max() / np.abs(reference).std()
    if error > 0.25:
        failures.append(f"inverse FFT differs from the DFT by {error:.4f} of its rms")

    # Peak tracker: skipping cells must not change the list
    grid = rng.integers(0, 50, size=(5, model.POINTS))
    grid[2, 100] = 500
    grid[1, 101] = 400
    grid[3, 2047] = 450
    grid[3, 0] = 460
    grid[4, 500] = 300
    grid[4, 501] = 300
    fast = model.track_peaks(grid)
    slow = model.PeakTracker()
    for b in range(grid.shape[0]):
        for cell in range(model.POINTS):
            slow.push(grid[b, cell], cell, b)
    if fast.entries != slow.entries:
        failures.append(f"peak tracker shortcut differs: {fast.entries} against {slow.entries}")
    values = [e[0] for e in fast.entries]
    if ([e[1:] for e in fast.entries[:3]] != [(100, 2), (0, 3), (500, 4)] or 400 in values
            or 450 in values or values.count(300) != 1):
        failures.append(f"peak tracker neighbour rule: {fast.entries}")

    # Segment search geometry at 45 dB-Hz. A C/A period is 2,048 points, so hypotheses that
    # differ by 2,048 are the same code phase.
    _, words = model.standard_bins()
    step = model.DECIMATION * model.code_rate_word()
    for trial in range(3):
        prn = int(rng.integers(1, 33))
        phase = float(rng.uniform(0.0, model.CA_LENGTH))
        doppler = float(rng.uniform(-2000.0, 2000.0))
        code_i, code_q = model.front_end(rng, prn, 45.0, doppler, phase)
        hypothesis = int(rng.integers(0, 3 * model.SEGMENT_LAGS))
        start = int(round(phase * 2**32 - hypothesis * step)) % (model.CA_LENGTH << 32)
        _, bin_index = model.true_cell(phase, doppler)
        tracker = model.search_segments_fixed(code_i, code_q, model.ca_code(prn), 2,
                                              words[bin_index - 3:bin_index + 4], start, 3)
        _, found, found_bin = tracker.entries[0]
        if circular_distance(found, hypothesis) > 1 or abs(found_bin - 3) > 1:
            failures.append(f"segment search: hypothesis {found} bin {found_bin}, "
                            f"expected {hypothesis} bin 3")
    return failures


BUDGET_CASES = ("all losses", "code phase on a lag", "Doppler on a bin centre", "no data bits",
                "none of the three")


def budget_trial(arguments):
    """Floating-point detection of one trial with each grid loss taken out in turn."""
    seed, trial, cn0 = arguments
    frequencies, _ = model.standard_bins()
    rng = np.random.default_rng([seed, trial])
    prn = int(rng.integers(1, 33))
    doppler = float(rng.uniform(-10000.0, 10000.0))
    phase = float(rng.uniform(0.0, 20 * model.CA_LENGTH))
    carrier = float(rng.random())
    chips_per_point = model.DECIMATION * model.CHIP_RATE / model.SAMPLE_RATE
    on_lag = phase - (phase % model.CA_LENGTH) % chips_per_point
    centre = float(frequencies[int(round((doppler + 10000.0) / 500.0))])
    cases = [(doppler, phase, True), (doppler, on_lag, True), (centre, phase, True),
             (doppler, phase, False), (centre, on_lag, False)]
    code = model.ca_code(prn)
    hits = []
    for case_doppler, case_phase, data in cases:
        noise = np.random.default_rng([seed, trial, 1])
        code_i, code_q = model.front_end(noise, prn, cn0, case_doppler, case_phase, carrier, data)
        grid = model.search_float(code_i, code_q, code, frequencies)
        lag, bin_index = model.true_cell(case_phase, case_doppler)
        hits.append(detected(model.track_peaks(grid), lag, bin_index))
    return hits


def budget(count, seed, cn0, jobs):
    """Prints the floating-point detection rate with each loss of the grid taken out."""
    import multiprocessing
    with multiprocessing.Pool(jobs) as pool:
        rows = pool.map(budget_trial, [(seed, t, cn0) for t in range(count)], chunksize=5)
    print(f"loss budget, floating point: {count} trials at {cn0:.1f} dB-Hz, seed {seed}; "
          "detection rate")
    for index, name in enumerate(BUDGET_CASES):
        rate = np.mean([r[index] for r in rows])
        print(f"  {name:26s} {100.0 * rate:5.1f} % (se {100.0 * np.sqrt(rate * (1.0 - rate) / count):.1f} %)")


# Exceedance levels of the noise-only cells, in multiples of the floor
NOISE_LEVELS = (2.0, 3.0, 4.0, 4.5, 5.0, 5.5)
# False-alarm probability per standard search that sets the absent-satellite
# limit of the handover test
FALSE_ALARM = 0.01


def gamma4_tail(x):
    """P(X > x) for X ~ Gamma(4, 1/4), the ratio of a noise cell to its mean."""
    y = 4.0 * x
    return float(np.exp(-y) * (1.0 + y + y * y / 2.0 + y**3 / 6.0))


def noise_trial(arguments):
    """One noise-only standard search of one code: the tracked values over the floor."""
    seed, trial, shift = arguments
    _, words = model.standard_bins()
    rng = np.random.default_rng([seed, trial])
    code_i, code_q = model.front_end(rng, 1, -200.0, 0.0, 0.0, data=False)
    prn = trial % 32 + 1
    grid, _ = model.search_fixed(code_i, code_q, model.ca_code(prn), shift, words)
    tracker = model.track_peaks(grid)
    floor = tracker.noise_floor()
    ratio = grid / floor
    # mean of each lag over the bins, for the structured-error check
    return dict(prn=prn, cells=grid.size, top=tracker.entries[0][0] / floor,
                lag=int(tracker.entries[0][1]),
                above=[int(np.sum(ratio > level)) for level in NOISE_LEVELS],
                lag_means=grid.mean(axis=0) / floor)


def noise(count, seed, shift, jobs):
    """Prints noise-only statistics: the exceedance of the cells against Gamma(4, 1/4), the
    largest value over the floor and its lag, and the absent-satellite limit."""
    import multiprocessing
    with multiprocessing.Pool(jobs) as pool:
        rows = pool.map(noise_trial, [(seed, t, shift) for t in range(count)], chunksize=2)
    cells = rows[0]["cells"]
    total = cells * count
    print(f"noise-only standard searches: {count} (codes 1 to 32 in turn), seed {seed}, "
          f"requantization shift {shift}, {cells} cells each")
    print("  cells above a multiple of their search's floor, against Gamma(4, 1/4):")
    for k, level in enumerate(NOISE_LEVELS):
        seen = sum(r["above"][k] for r in rows)
        expected = total * gamma4_tail(level)
        print(f"    {level:3.1f}: {seen} of {total}, expected {expected:.1f} "
              f"(sd {np.sqrt(expected):.1f})")
    top = np.array([r["top"] for r in rows])
    lags = np.array([r["lag"] for r in rows])
    near = int(np.sum(np.minimum(lags, model.POINTS - lags) <= 3))
    print(f"  largest value over its floor: mean {top.mean():.2f}, sd {top.std():.2f}, "
          f"largest {top.max():.2f}; lag within 3 of lag 0 in {near} of {count} "
          f"(chance {7 * count / model.POINTS:.2f})")
    lag_means = np.mean([r["lag_means"] for r in rows], axis=0)
    spread = lag_means[GUARD_CELLS + 1:model.POINTS - GUARD_CELLS].std()
    print("  mean over the searches and bins at lags 0 to 3, over the floor: " +
          ", ".join(f"{v:.3f}" for v in lag_means[:GUARD_CELLS + 1]) +
          f" (other lags: sd {spread:.3f})")
    # smallest limit on a 0.1 grid whose union bound over the cells of a search is within
    # the false-alarm probability
    limit = 1.0
    while cells * gamma4_tail(limit) > FALSE_ALARM:
        limit = round(limit + 0.1, 1)
    print(f"  absent-satellite limit: {limit:.1f} x floor, false alarm at most "
          f"{cells * gamma4_tail(limit):.4f} per search ({cells} cells, bound {FALSE_ALARM})")


def loss_figure(rows, resamples=2000, seed=7, fixed="d_fixed", floating="d_float"):
    """Loss in dB from paired deflections, and its bootstrap standard error."""
    d_fixed = np.array([r[fixed] for r in rows])
    d_float = np.array([r[floating] for r in rows])
    loss = 10.0 * np.log10(d_float.mean() / d_fixed.mean())
    rng = np.random.default_rng(seed)
    picks = rng.integers(0, len(rows), size=(resamples, len(rows)))
    spread = 10.0 * np.log10(d_float[picks].mean(axis=1) / d_fixed[picks].mean(axis=1))
    return loss, spread.std(), d_float.mean(), d_fixed.mean()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--trials", type=int, default=300)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cn0", type=float, default=40.0)
    parser.add_argument("--shift", type=int, default=2, help="requantization shift")
    parser.add_argument("--quick", action="store_true", help="20 trials, loss only checked for sign")
    parser.add_argument("--budget", action="store_true",
                        help="floating-point detection with each grid loss taken out")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--noise", action="store_true",
                        help="noise-only searches, one code each, instead of trials")
    args = parser.parse_args()
    if args.noise:
        noise(args.trials, args.seed, args.shift, args.jobs)
        return 0
    if args.budget:
        budget(args.trials, args.seed, args.cn0, args.jobs)
        return 0
    if args.quick:
        args.trials = 20

    start = time.time()
    failures = model_checks(args.seed)
    rows, misses = run_trials(args.trials, args.seed, args.cn0, args.shift, not args.quick)
    loss, error, d_float, d_fixed = loss_figure(rows)
    hits_fixed = sum(r["hit_fixed"] for r in rows)
    hits_float = sum(r["hit_float"] for r in rows)
    first = rows[:100]
    hits_first = sum(r["hit_fixed"] for r in first)

    print(f"acquisition model: {args.trials} trials at {args.cn0:.1f} dB-Hz, seed {args.seed}, "
          f"requantization shift {args.shift}")
    print(f"mean deflection: floating point {d_float:.3f}, fixed point {d_fixed:.3f}")
    print(f"fixed-point loss: {loss:.3f} dB, standard error {error:.3f} dB (limit {LOSS_LIMIT_DB} dB)")
    part, part_error, _, _ = loss_figure(rows, fixed="d_requantized")
    print(f"  of which requantization to 4 bits: {part:.3f} dB, standard error {part_error:.3f} dB")
    part, part_error, _, _ = loss_figure(rows, floating="d_requantized")
    print(f"  of which mixer, FFTs, product and magnitude: {part:.3f} dB, "
          f"standard error {part_error:.3f} dB")
    print(f"detection, fixed point: {hits_fixed} of {args.trials} ({100.0 * hits_fixed / args.trials:.1f} %), "
          f"budget {100 * DETECTION_BUDGET:.1f} %")
    print(f"detection, floating point: {hits_float} of {args.trials} "
          f"({100.0 * hits_float / args.trials:.1f} %)")
    print(f"detection, fixed point, first {len(first)} trials: {hits_first} of {len(first)} "
          f"(target {100 * DETECTION_TARGET:.0f} %)")
    print(f"misses, fixed point: {len(misses)}")
    for line in misses:
        print(line)
    clipped = {key: sum(r["clipped"][key] for r in rows) for key in rows[0]["clipped"]}
    print("saturated: " + ", ".join(f"{key} {value}" for key, value in clipped.items()) +
          f" (frames, or product points at full scale, in {args.trials} searches)")
    print(f"model checks: {'failed' if failures else 'passed'}")
    print(f"time {time.time() - start:.0f} s")

    if not np.isfinite(loss) or loss >= LOSS_LIMIT_DB:
        failures.append("fixed-point loss at or above the limit")
    if not args.quick and error >= LOSS_ERROR_LIMIT_DB:
        failures.append("loss figure not precise enough")
    if not args.quick and hits_first < DETECTION_TARGET * len(first):
        failures.append("detection below target in the first 100 trials")
    for failure in failures:
        print(f"FAIL: {failure}")
    print("PASS" if not failures else "FAIL")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
