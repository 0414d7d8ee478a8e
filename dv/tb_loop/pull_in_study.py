#!/usr/bin/env python3
"""Pull-in of the FLL-assisted PLL from acquisition-grade starts, in floating point."""

import argparse

import numpy as np

TWO_PI = 2.0 * np.pi


def gains(pll_hz, third, fll_hz, t):
    """Loop gains in Hz per cycle, as the specification's profile rules give them."""
    if third:
        wn = pll_hz / 0.7845
        return 2.4 * wn, 1.1 * t * wn ** 2, t * t * wn ** 3, 4.0 * fll_hz
    wn = pll_hz / 0.53
    return 1.414 * wn, t * wn ** 2, 0.0, 4.0 * fll_hz


def run(args, rng, start_hz, third, scheme):
    """Time to a lasting PLL lock in ms for each trial (inf for none), and the switch results."""
    trials = args.trials
    t = 1.0e-3
    k1, k2, k3, kf = gains(args.pll_third if third else args.pll, third, args.fll, t)
    sigma = 1.0
    amplitude = sigma * np.sqrt(2.0 * 10.0 ** (args.cn0 / 10.0) * t)
    truth = start_hz + rng.uniform(-5.0, 5.0, trials)
    code = rng.uniform(-args.code, args.code, trials)
    velocity = np.zeros(trials)
    acceleration = np.zeros(trials)
    carrier = np.zeros(trials)
    phase = rng.uniform(0.0, 1.0, trials)
    edge = rng.integers(0, 20, trials)
    bit = rng.choice([-1.0, 1.0], trials)
    old = np.zeros(trials, dtype=complex)
    cross_sum = np.zeros(trials)
    dot_sum = np.zeros(trials)
    fp = np.zeros(trials)
    fd = np.zeros(trials)
    locked_since = np.full(trials, np.inf)
    switched = np.zeros(trials, dtype=bool)
    lost = np.zeros(trials, dtype=bool)
    window = 1 << args.window
    for k in range(args.steps):
        # one integration with data bits, at the rate of the last command
        if k > 0:
            new_bit = (k - edge) % 20 == 0
            bit = np.where(new_bit & (rng.random(trials) < 0.5), -bit, bit)
        span = (truth - carrier) * t
        mid = phase + 0.5 * span
        gain = amplitude * np.sinc(span) * (1.0 - np.abs(code))
        prompt = gain * bit * np.exp(1j * TWO_PI * mid)
        prompt += sigma * (rng.normal(size=trials) + 1j * rng.normal(size=trials))
        phase = phase + span
        code *= np.exp(-8.0 * t)

        # discriminators
        real = np.where(prompt.real == 0.0, 1e-30, prompt.real)
        ep = np.arctan(prompt.imag / real) / TWO_PI
        product = prompt * np.conj(old)
        ef = np.zeros(trials)
        if k > 0:
            if scheme == "folded":
                ef = np.arctan(product.imag / np.where(product.real == 0, 1e-30, product.real))
                ef /= TWO_PI
            elif scheme in ("wide", "gated-wide"):
                ef = np.angle(product) / TWO_PI
            else:
                cross_sum += product.imag
                dot_sum += product.real
                if k % window == 0:
                    ef = np.angle(dot_sum + 1j * cross_sum) / TWO_PI * window
                    cross_sum[:] = 0.0
                    dot_sum[:] = 0.0
        old = prompt
        ef = np.where(switched, 0.0, ef)
        fp += (np.abs(prompt) ** 2 - fp) / 16.0
        fd += (prompt.real ** 2 - prompt.imag ** 2 - fd) / 16.0
        lock = fd >= 38.0 / 64.0 * fp
        if scheme.startswith("gated"):
            ef = np.where(lock, 0.0, ef)

        # filters
        carrier = velocity + k1 * ep
        velocity = velocity + acceleration + k2 * ep + kf * ef
        acceleration = acceleration + k3 * ep
        locked_since = np.where(lock & ~np.isfinite(locked_since), k, locked_since)
        locked_since = np.where(~lock & ~switched, np.inf, locked_since)

        # switch to tracking from the rate in force: no FLL, integrators restarted
        if args.switch > 0:
            now = ~switched & np.isfinite(locked_since) & (k - locked_since >= args.switch)
            velocity = np.where(now, carrier, velocity)
            acceleration = np.where(now, 0.0, acceleration)
            switched |= now
            lost |= switched & (np.abs(truth - carrier) > 25.0)
    return locked_since, switched, lost


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--trials", type=int, default=200)
    parser.add_argument("--steps", type=int, default=3000, help="1 ms updates per trial")
    parser.add_argument("--cn0", type=float, default=40.0)
    parser.add_argument("--pll", type=float, default=15.0)
    parser.add_argument("--pll-third", type=float, default=18.0)
    parser.add_argument("--fll", type=float, default=10.0)
    parser.add_argument("--window", type=int, default=3, help="log2 of the FLL average")
    parser.add_argument("--switch", type=int, default=100,
                        help="ms of lock before the switch to tracking, 0 for none")
    parser.add_argument("--schemes", default="folded,wide,average,gated-wide,gated")
    parser.add_argument("--orders", default="2,3")
    parser.add_argument("--code", type=float, default=0.25, help="largest code error, chips")
    parser.add_argument("--starts", default="-250,-240,-150,150,240,250")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    print(f"{args.trials} trials, {args.cn0:g} dB-Hz, data bits, PLL {args.pll:g} Hz "
          f"(third order {args.pll_third:g} Hz), FLL {args.fll:g} Hz, average of "
          f"{1 << args.window}")
    print("scheme   order  start Hz   locked  95% ms  worst ms  held after switch")
    for scheme in args.schemes.split(","):
        for third in [order == "3" for order in args.orders.split(",")]:
            for start in [float(value) for value in args.starts.split(",")]:
                since, switched, lost = run(args, rng, start, third, scheme)
                done = np.isfinite(since) | switched
                p95 = np.percentile(np.where(done, since, 1e9), 95)
                worst = since[done].max() if done.any() else np.inf
                print(f"{scheme:8} {'3rd' if third else '2nd':5}  {start:+7.0f}  "
                      f"{done.mean():7.1%}  {p95:6.0f}  {worst:8.0f}  "
                      f"{(switched & ~lost).sum()}/{switched.sum()}")


if __name__ == "__main__":
    main()
