#!/usr/bin/env python3
import argparse
import sys

import numpy as np

from gen_pulses import CHANNELS, ROWS, channel_lag, channel_sweep, remap_table
from predict import WIDTHS, taylor_tree

ARRIVAL = ROWS + 8  # bottom-of-band arrival sample of the test pulse
TAIL = 2 * (1 << (WIDTHS - 1))


def best_boxcar(series):
    """Largest boxcar sum over sqrt(width) of one series, with the width-16-and-up stride rule."""
    prefix = np.concatenate([[0.0], np.cumsum(series, dtype=np.float64)])
    best = 0.0
    for index in range(WIDTHS):
        width = 1 << index
        ends = np.arange(width - 1, len(series))
        if width >= 16:
            stride = width // 8
            ends = ends[ends % stride == stride - 1]
        sums = prefix[ends + 1] - prefix[ends + 1 - width]
        best = max(best, sums.max() / np.sqrt(width))
    return best


def main():
    parser = argparse.ArgumentParser(
        description="Width-1 pulse S/N kept by the Taylor tree at every pass-0 trial, in NumPy.")
    parser.add_argument("--f-top", type=float, default=1500.0)
    parser.add_argument("--f-bottom", type=float, default=1000.0)
    parser.add_argument("--step", type=int, default=1, help="trial step, 1 for every trial")
    args = parser.parse_args()

    sweep = channel_sweep(args.f_top, args.f_bottom)
    remap = remap_table(sweep)
    channels = np.arange(CHANNELS)
    samples = ARRIVAL + TAIL
    trials = np.arange(0, ROWS, args.step)
    to_channels = np.zeros(len(trials))
    to_rows = np.zeros(len(trials))
    at_trial = np.zeros(len(trials), dtype=int)
    for n, dm in enumerate(trials):
        # one unit per channel, on the integer lags of the brute-force dedispersion
        lag = channel_lag(sweep, dm)
        rows = np.zeros((samples, ROWS), dtype=np.int64)
        np.add.at(rows, (ARRIVAL - lag, remap[channels]), 1)

        # exact per-row delays on the same rows, each row at its own 1/f^2 delay
        row_lag = np.rint(dm * np.arange(ROWS) / (ROWS - 1)).astype(int)
        exact = np.zeros(samples)
        for row in np.flatnonzero(rows.any(axis=0)):
            exact[row_lag[row]:] += rows[:samples - row_lag[row], row]

        tree = taylor_tree(rows)
        scores = [best_boxcar(tree[t]) for t in range(max(0, dm - 8), min(ROWS, dm + 9))]
        at_trial[n] = max(0, dm - 8) + int(np.argmax(scores))
        to_channels[n] = max(scores) / CHANNELS
        to_rows[n] = max(scores) / best_boxcar(exact)

    print("Width-1 pulse at every pass-0 trial: best S/N over trials and widths from the Taylor tree")
    print("(NumPy tree of predict.py), relative to brute-force dedispersion on the per-channel lags")
    print("of gen_pulses.py (all 768 channels in one sample), and to exact per-row delays.")
    print(f"  trials measured {len(trials)}, best trial within +-8 of the DM")
    for name, ratio in (("brute force", to_channels), ("exact rows", to_rows)):
        quantiles = np.percentile(ratio, [0, 5, 25, 50, 75, 95, 100])
        print(f"  against {name:11s}: mean {ratio.mean():.3f}, min {quantiles[0]:.3f}, 5% {quantiles[1]:.3f}, "
              f"25% {quantiles[2]:.3f}, median {quantiles[3]:.3f}, 75% {quantiles[4]:.3f}, "
              f"95% {quantiles[5]:.3f}, max {quantiles[6]:.3f}")
        for limit in (0.7, 0.8, 0.9):
            print(f"    below {limit:.1f}: {np.mean(ratio < limit) * 100:5.1f}% of trials")
    print("  by trial range (mean and min against brute force):")
    for low in range(0, ROWS, 128):
        part = (trials >= low) & (trials < low + 128)
        print(f"    {low:4d} to {low + 127:4d}: {to_channels[part].mean():.3f} {to_channels[part].min():.3f}")
    print(f"  S/N 10 width-1 pulse reported at or above 8.0 for {np.mean(to_channels >= 0.8) * 100:.1f}% "
          f"of trials")
    return 0


if __name__ == "__main__":
    sys.exit(main())
