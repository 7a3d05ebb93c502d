#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

from baseline import detrend, tree_delays
from gen_pulses import BEATS, CHANNELS, ROWS, brute_force_snr, channel_lag, channel_sweep
from predict import decimate, read_header, rows_of, scale_factor
from score import SNR_BAND, read_records, read_truth, score


def read_config(path):
    words = open(path).read().split()
    return {key: int(words[at + 1]) for at, key in enumerate(words[:8]) if key in ("beams", "frames")}


def beam_window(path, config, beam, first, last):
    raw = np.memmap(path, dtype=np.uint8, mode="r", shape=(config["frames"], config["beams"], BEATS, 16))
    return np.ascontiguousarray(raw[first:last, beam, :, ::-1]).reshape(last - first, CHANNELS)


def dedispersed(data, sweep, dm):
    """Brute-force series of one beam at dm, as gen_pulses.brute_force_snr forms it."""
    lag = channel_lag(sweep, dm)
    times = np.arange(int(lag.max()), data.shape[0])
    series = data[times[:, None] - lag[None, :], np.arange(CHANNELS)[None, :]].sum(axis=1, dtype=np.float64)
    return times, series


def snr_of(times, series, start, width):
    """S/N of a top-hat with the noise statistics of gen_pulses.brute_force_snr."""
    reach = max(4096, 4 * width)
    inside = (times >= start - reach) & (times < start + width + reach)
    quiet = inside & ((times < start - width - 64) | (times >= start + 2 * width + 64))
    on = (times >= start) & (times < start + width)
    mean, sigma = series[quiet].mean(), series[quiet].std()
    return (series[on].sum() - width * mean) / (sigma * np.sqrt(width))


def search_grid(data, first, sweep, pulse, cand, phi):
    """Best NumPy S/N over the trials, widths and boxcar ends that the search tests near the pulse.

    Widths 64 to 256 pass samples, ends on the stride w/8, trials of the pass from 16 below the
    lower to 16 above the higher of the pulse's and the candidate's trial.
    """
    scale = 1 << pulse["pass"]
    low = int(min(pulse["dm"] / scale, cand["trial"])) - 16
    high = int(np.ceil(max(pulse["dm"] / scale, cand["trial"]))) + 16
    best = (-np.inf, None)
    first_k = (pulse["start"] - phi) // scale
    for trial in range(max(low, 0 if pulse["pass"] == 0 else 512), min(high, 1023) + 1):
        times, series = dedispersed(data, sweep, trial * scale)
        for index in (6, 7, 8):
            width = 1 << index
            stride = width // 8
            for k in range(first_k - width, first_k + 2 * width + 1):
                if k % stride != stride - 1:
                    continue
                start = scale * (k - width + 1) + phi
                snr = snr_of(times, series, start - first, width * scale)
                if snr > best[0]:
                    best = (snr, (trial, width, start))
    return best


def trial_series(folder, beam, pas, trial):
    """Level-2 series of one trial from sample `trial` on, with the specified baseline and sigma.

    Rows and decimation come from predict.py, the tree's delays and detrending from baseline.py.
    """
    config = read_header(os.path.join(folder, "stim.hdr"))
    raw = np.memmap(os.path.join(folder, "stim.bin"), dtype=np.uint8, mode="r",
                    shape=(config["frames"], config["beams"], BEATS, 16))
    spectra = np.ascontiguousarray(raw[:, beam, :, ::-1]).reshape(-1, CHANNELS).astype(np.int32)
    rows, _ = rows_of(spectra, config["remap"], np.zeros(CHANNELS, dtype=bool))
    level = np.ascontiguousarray(decimate(rows, beam, [pas])[pas].T)
    series = np.zeros(level.shape[1], dtype=np.int64)
    for row, delay in enumerate(tree_delays(trial, ROWS)):
        series[delay:] += level[row, :level.shape[1] - delay]
    x = series[trial:]
    base, have_base, sigma, have_scale = detrend(x)
    return x, base, sigma, have_base & have_scale


def specified_snr(x, base, sigma, end, index):
    total = int((16 * x[end - (1 << index) + 1:end + 1] - base[end - (1 << index) + 1:end + 1]).sum())
    return min(65535, (total << 23) // (int(sigma[end]) * scale_factor(index))) / 256.0


def decompose(folder, pulse, cand):
    """The specified algorithm at the candidate, and the same boxcar with NumPy's noise statistics.

    The local mean and std are those of the candidate trial's searched samples within 4,096 pass
    samples of the pulse, leaving out the pulse and a width on both sides, the two-sided noise
    estimate that brute_force_snr makes at the native rate. Returns the specified S/N, the same boxcar over the local mean with the specified
    sigma, over the local mean with the local std, the specified sigma and the local std, the
    local mean less the mean baseline under the boxcar in local stds, and the best specified S/N
    of the pulse's own trial and width over the boxcar ends that the search tests near the pulse.
    """
    pas, beam = cand["pass"], cand["beam"]
    scale, phi = 1 << pas, beam % (1 << pas)
    x, base, sigma, searched = trial_series(folder, beam, pas, cand["trial"])
    width = 1 << cand["width_index"]
    end = (cand["sample"] - phi) // scale + width - 1 - cand["trial"]
    on = np.arange(end - width + 1, end + 1)
    spec = specified_snr(x, base, sigma, end, cand["width_index"])

    centre = (pulse["start"] - phi) // scale - cand["trial"]
    pulse_width = pulse["width"] // scale
    near = np.arange(max(0, centre - 4096), min(len(x), centre + 4096))
    near = near[searched[near]]
    quiet = near[(near < centre - pulse_width - 16) | (near >= centre + 2 * pulse_width + 16)]
    mean, std = x[quiet].mean(), x[quiet].std()
    local_base = (x[on] - mean).sum() / (sigma[end] / 16.0 * np.sqrt(width))
    local = (x[on] - mean).sum() / (std * np.sqrt(width))
    offset = (mean - base[on].mean() / 16.0) / std
    cand_sigma = sigma[end] / 16.0

    own = int(round(pulse["dm"] / scale))
    x, base, sigma, searched = trial_series(folder, beam, pas, own)
    index = pulse["width_index"]
    stride = max(1, (1 << index) // 8)
    last = (pulse["start"] - phi) // scale + pulse_width - 1
    ends = [k - own for k in range(last - pulse_width, last + pulse_width + 1) if k % stride == stride - 1]
    best_own = max(specified_snr(x, base, sigma, e, index) for e in ends if searched[e - (1 << index) + 1:e + 1].all())
    return spec, local_base, local, cand_sigma, std, offset, own, best_own


def main():
    parser = argparse.ArgumentParser(
        description="NumPy S/N at each candidate's own trial, width and sample, for pulses whose "
        "reported S/N lies above the band.")
    parser.add_argument("--dir", required=True, help="folder of the runs")
    parser.add_argument("--rtl", default="", help="runs scored on the RTL's records")
    parser.add_argument("--width", type=int, default=256, help="pass width of the pulses listed")
    parser.add_argument("--grid", action="store_true", help="also search the NumPy grid near each pulse")
    parser.add_argument("--decompose", action="store_true",
                        help="also give the specified algorithm's S/N and noise at the candidate")
    parser.add_argument("runs", nargs="+")
    args = parser.parse_args()
    sweep = channel_sweep(1500.0, 1000.0)

    rows = []
    for run in args.runs:
        folder = os.path.join(args.dir, run) if run in args.rtl.split() else os.path.join(args.dir, run, "model")
        truth = read_truth(os.path.join(args.dir, run, "truth.csv"))
        candidates, _ = read_records(os.path.join(folder, "records.txt"))
        score(truth, candidates)
        config = read_config(os.path.join(args.dir, run, "stim.hdr"))
        for pulse in truth:
            scale = 1 << pulse["pass"]
            if pulse["width"] != args.width * scale or not pulse["cand"]:
                continue
            cand = pulse["cand"]
            phi = pulse["beam"] % scale
            cand_width = (1 << cand["width_index"]) * scale
            reach = max(4096, 4 * max(pulse["width"], cand_width)) + 4 * pulse["width"]
            first = max(0, min(pulse["start"], cand["sample"]) - reach - int(np.ceil(pulse["dm"])) - 64 * scale)
            last = min(config["frames"], max(pulse["start"], cand["sample"]) + 3 * cand_width + reach)
            data = beam_window(os.path.join(args.dir, run, "stim.bin"), config, pulse["beam"], first, last)
            at_pulse = brute_force_snr(data, sweep, pulse["dm"], pulse["start"] - first, pulse["width"])
            at_cand = brute_force_snr(data, sweep, cand["trial"] * scale, cand["sample"] - first, cand_width)
            row = (f"{run} pulse {pulse['pulse']:2d} beam {pulse['beam']} pass {pulse['pass']} "
                   f"trial {pulse['dm'] / scale:6.1f} start {pulse['start']:7d}: NumPy {pulse['snr']:.2f} "
                   f"({at_pulse:.2f} here); candidate trial {cand['trial']} w {1 << cand['width_index']} "
                   f"sample {cand['sample']} S/N {cand['snr']:.2f} (ratio {pulse['ratio']:.3f}), "
                   f"NumPy there {at_cand:.2f} (ratio {cand['snr'] / at_cand:.3f})")
            if args.grid:
                snr, (trial, width, start) = search_grid(data, first, sweep, pulse, cand, phi)
                row += f"; NumPy best near the pulse {snr:.2f} at trial {trial} w {width} sample {start}"
            if args.decompose:
                spec, local_base, local, sigma, std, offset, own, best_own = decompose(
                    os.path.join(args.dir, run), pulse, cand)
                row += (f"\n    specified S/N {spec:.2f}; over the local mean {local_base:.2f}; with the local "
                        f"std too {local:.2f}. sigma {sigma:.1f}, local std {std:.1f}, baseline {offset:+.3f} "
                        f"std below the local mean. Specified S/N at the pulse's trial {own}, best end: "
                        f"{best_own:.2f}")
            above = pulse["ratio"] > 1.0 + SNR_BAND
            rows.append((above, row))
    for above, row in sorted(rows, key=lambda r: not r[0]):
        print(("ABOVE BAND " if above else "           ") + row)
    if not rows:
        print(f"cand_snr: no found pulse of width {args.width}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
