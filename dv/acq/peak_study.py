#!/usr/bin/env python3
"""Detection rate of candidate peak statistics on the same fixed-point searches."""

import argparse
import multiprocessing
import sys
import time
from math import comb

import numpy as np

import acq_model as model
from acq_study import circular_distance, data_flip, rng_bits

# The tracker's first peak is the largest value it is given, the earliest among
# equals, whatever the neighbour rule, so each statistic is judged on the
# argmax of its values in stream order. Every statistic sees the same
# searches. A statistic returns its values, lags and reported bins, each an
# array of bins x positions in stream order.


def right(grid):
    return np.roll(grid, -1, axis=-1)


def left(grid):
    return np.roll(grid, 1, axis=-1)


def in_place(values):
    lags = np.broadcast_to(np.arange(model.POINTS), values.shape)
    bins = np.broadcast_to(np.arange(values.shape[0])[:, None], values.shape)
    return values, lags, bins


def single(grid, blocks):
    return in_place(grid)


def previous_bin(grid, blocks):
    # w = v + larger lag neighbour / 2 on a wrapping line, then (w + w of the bin
    # before) / 4 at the stronger bin of the pair, position 0 last in each line
    w = grid + (np.maximum(left(grid), right(grid)) >> 1)
    previous = np.zeros_like(w)
    previous[1:] = w[:-1]
    values = (w + previous) >> 2
    bins = np.arange(grid.shape[0])[:, None] - (previous > w).astype(np.int64)
    order = np.concatenate([np.arange(1, model.POINTS), [0]])
    return values[:, order], np.broadcast_to(order, values.shape), bins[:, order]


def lag_half(grid, blocks):
    return in_place(grid + (np.maximum(left(grid), right(grid)) >> 1))


def lag_pair_sum(grid, blocks):
    return in_place(grid + right(grid))


def both_bins(weight_shift):
    def statistic(grid, blocks):
        w = grid + (np.maximum(left(grid), right(grid)) >> 1)
        padded = np.pad(w, ((1, 1), (0, 0)))
        return in_place(w + (np.maximum(padded[:-2], padded[2:]) >> weight_shift))
    return statistic


def coherent_or_single(grid, blocks):
    # With the matched replica, adjacent lags share half their noise, so
    # z[t] + z[t + 1] has three times the noise power of z[t].
    z_re, z_im = blocks
    s_re = z_re + right(z_re)
    s_im = z_im + right(z_im)
    pair = ((s_re * s_re + s_im * s_im) >> 2).sum(axis=1)
    return in_place(np.maximum(3 * grid, pair))


# name, statistic, and the hardware it needs besides the cell sums
VARIANTS = [
    ("cell", single, "the cell alone: nothing"),
    ("previous_bin", previous_bin, "(w + w of the bin before) / 4, w = v + larger lag neighbour / 2: "
     "two line banks"),
    ("lag_half", lag_half, "w alone: registers"),
    ("lag_pair", lag_pair_sum, "v[t] + v[t+1]: registers"),
    ("both_bins_half", both_bins(1), "w + 1/2 of the larger w of both bin neighbours: "
     "two lines of storage and a line of delay"),
    ("both_bins_full", both_bins(0), "w + the larger w of both bin neighbours: "
     "two lines of storage and a line of delay"),
    ("coherent_or_single", coherent_or_single,
     "larger of 3|z[t]|^2 and |z[t] + z[t+1]|^2, each summed: a second pair of sum RAMs"),
]


def first_peak(values, lags, bins):
    flat = int(np.argmax(values.reshape(-1)))
    return int(lags.reshape(-1)[flat]), int(bins.reshape(-1)[flat])


STATISTICS = {name: statistic for name, statistic, _ in VARIANTS}
# the statistic that the model's tracker ranks by
TRACKED = "cell"


def trial(arguments):
    seed, index, cn0, shift, names = arguments
    chosen = [v for v in VARIANTS if v[0] in names]
    frequencies, words = model.standard_bins()
    rng = np.random.default_rng([seed, index])
    prn = int(rng.integers(1, 33))
    doppler = float(rng.uniform(-10000.0, 10000.0))
    phase = float(rng.uniform(0.0, 20 * model.CA_LENGTH))
    code_i, code_q = model.front_end(rng, prn, cn0, doppler, phase)
    lag, bin_index = model.true_cell(phase, doppler)
    grid, stages = model.search_fixed(code_i, code_q, model.ca_code(prn), shift, words)
    tracker = model.track_peaks(grid)
    expected = first_peak(*STATISTICS[TRACKED](grid, None))
    if expected != tuple(int(v) for v in tracker.entries[0][1:]):
        raise AssertionError(f"seed {seed} trial {index}: argmax {expected} "
                             f"differs from the tracker's first peak {tracker.entries[0]}")
    hits = {}
    found = {}
    for name, statistic, _ in chosen:
        cell, found_bin = first_peak(*statistic(grid, stages["z"]))
        hits[name] = circular_distance(cell, round(lag)) <= 1 and abs(found_bin - bin_index) <= 1
        found[name] = (cell, found_bin)
    return dict(seed=seed, trial=index, prn=prn, lag=lag, bin=bin_index,
                lag_offset=abs(lag - round(lag)), bin_offset=doppler - frequencies[bin_index],
                flip=data_flip(rng_bits(seed, index), phase, doppler), hits=hits, found=found)


def mcnemar(gained, lost):
    """Exact two-sided McNemar test: binomial on the discordant trials, p = 1/2."""
    pairs = gained + lost
    if pairs == 0:
        return 1.0
    tail = sum(comb(pairs, k) for k in range(min(gained, lost) + 1)) / 2.0**pairs
    return min(1.0, 2.0 * tail)


def pass_chance(rate, trials=100, needed=95):
    return sum(comb(trials, k) * rate**k * (1.0 - rate)**(trials - k) for k in range(needed, trials + 1))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--trials", type=int, default=1000, help="trials per seed")
    parser.add_argument("--seed", type=int, default=1, help="first seed")
    parser.add_argument("--seeds", type=int, default=1, help="number of seeds, pooled")
    parser.add_argument("--cn0", type=float, default=40.0)
    parser.add_argument("--shift", type=int, default=2, help="requantization shift")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--variants", default=",".join(v[0] for v in VARIANTS),
                        help="statistics to compare, cell first")
    parser.add_argument("--misses", default="", help="variants whose misses are listed")
    args = parser.parse_args()
    names = [n for n in args.variants.split(",") if n]
    unknown = [n for n in names if n not in STATISTICS]
    if unknown or "cell" not in names:
        parser.error(f"unknown variants {unknown}, or cell missing")
    chosen = [v for v in VARIANTS if v[0] in names]

    start = time.time()
    seeds = list(range(args.seed, args.seed + args.seeds))
    work = [(seed, index, args.cn0, args.shift, names) for seed in seeds for index in range(args.trials)]
    with multiprocessing.Pool(args.jobs) as pool:
        rows = pool.map(trial, work, chunksize=10)
    total = len(rows)

    print(f"peak statistics, fixed point: {args.trials} trials for each of seeds "
          f"{', '.join(str(s) for s in seeds)} at {args.cn0:.1f} dB-Hz, requantization shift {args.shift}")
    print("rate with its binomial standard error, hits per seed, trials gained and lost against the "
          "cell alone with the exact two-sided McNemar p-value, and the chance that 100 trials reach "
          "95 at that rate")
    baseline = np.array([r["hits"]["cell"] for r in rows])
    for name, _, hardware in chosen:
        hit = np.array([r["hits"][name] for r in rows])
        rate = hit.mean()
        error = np.sqrt(rate * (1.0 - rate) / total)
        per_seed = "/".join(str(int(sum(r["hits"][name] for r in rows if r["seed"] == s))) for s in seeds)
        gained = int((hit & ~baseline).sum())
        lost = int((~hit & baseline).sum())
        print(f"  {name:18s} {int(hit.sum()):5d} of {total} = {100.0 * rate:5.2f} % "
              f"(se {100.0 * error:.2f} %), per seed {per_seed}, +{gained} -{lost} "
              f"p = {mcnemar(gained, lost):.3f}, "
              f"pass {100.0 * pass_chance(rate):.0f} %; {hardware}")

    print("misses by cause: lag more than 0.25 point off the grid, Doppler more than 125 Hz off a "
          "bin centre, data-bit change inside the snapshot")
    for name, _, _ in chosen:
        missed = [r for r in rows if not r["hits"][name]]
        far_lag = sum(r["lag_offset"] > 0.25 for r in missed)
        far_bin = sum(abs(r["bin_offset"]) > 125.0 for r in missed)
        flip = sum(r["flip"] == "yes" for r in missed)
        print(f"  {name:18s} {len(missed):4d} misses: lag {far_lag}, Doppler {far_bin}, data bit {flip}")

    for name in [n for n in args.misses.split(",") if n]:
        print(f"misses of {name}:")
        for r in rows:
            if not r["hits"][name]:
                cell, found_bin = r["found"][name]
                print(f"  seed {r['seed']} trial {r['trial']}: PRN {r['prn']}, lag {r['lag']:.2f} "
                      f"bin {r['bin']} ({r['bin_offset']:+.0f} Hz off), data-bit flip {r['flip']}; "
                      f"top peak lag {cell} bin {found_bin}")
    print(f"time {time.time() - start:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
