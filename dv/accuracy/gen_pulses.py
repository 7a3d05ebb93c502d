#!/usr/bin/env python3
import argparse
import csv
import os
import sys

import numpy as np

CHANNELS = 768
ROWS = 1024
BEATS = 48
BLOCK = 1024
WIDTHS = 9
MAX_TRIAL = 1023


def channel_sweep(f_top, f_bottom):
    """Fraction x of the band delay for each channel, 0 at the top channel, 1 at the bottom."""
    freq = np.linspace(f_top, f_bottom, CHANNELS)
    inv = freq ** -2.0
    return (inv - inv[0]) / (inv[-1] - inv[0])


def remap_table(sweep):
    # highest frequency to row 1023, rows uniform in 1/f^2
    return np.rint((ROWS - 1) * (1.0 - sweep)).astype(int)


def channel_lag(sweep, dm):
    """Integer lag of each channel behind its arrival at the bottom of the band."""
    return np.rint(dm * (1.0 - sweep)).astype(np.int64)


def brute_force_snr(data, sweep, dm, start, width):
    """S/N of a top-hat of the given width at start in the series dedispersed at dm.

    data is (samples, channels) of one beam. The noise mean and sigma come from the
    dedispersed series around the pulse, away from it.
    """
    samples = data.shape[0]
    lag = channel_lag(sweep, dm)
    reach = max(4096, 4 * width)
    first = max(int(lag.max()), start - reach)
    last = min(samples, start + width + reach)
    times = np.arange(first, last)
    series = data[times[:, None] - lag[None, :], np.arange(CHANNELS)[None, :]].sum(axis=1, dtype=np.float64)

    # noise away from the pulse
    quiet = (times < start - width - 64) | (times >= start + 2 * width + 64)
    mean = series[quiet].mean()
    sigma = series[quiet].std()
    on = (times >= start) & (times < start + width)
    return (series[on].sum() - width * mean) / (sigma * np.sqrt(width))


def add_pulse(field, sweep, dm, start, width, amplitude):
    lag = channel_lag(sweep, dm)
    for offset in range(width):
        field[start - lag + offset, np.arange(CHANNELS)] += amplitude


def pass_phase(beam, pas):
    return beam % (1 << pas)


def block_offset(beam, pas):
    return pass_phase(beam, pas) << (10 - pas)


def pass_samples(frames, beam, pas):
    """Number of complete pass-p samples of a beam in the run."""
    scale = 1 << pas
    return max(0, (frames - pass_phase(beam, pas)) // scale)


def place_pulses(rng, args, frames):
    """Pulses on one timeline per beam, each clear of the baseline window of the next.

    A pulse starts at least the previous pulse's width, their DM difference and
    --isolation samples of its own pass after the previous one ends, so the earlier
    pulse's energy stays out of the later one's detrend window. Each pass deals its
    nine widths out evenly.
    """
    pulses = []
    decks = {p: [] for p in args.passes}
    for beam in range(args.beams):
        previous = None
        for _ in range(10000):
            pas = args.passes[int(rng.integers(0, len(args.passes)))]
            if not decks[pas]:
                decks[pas] = list(rng.permutation(WIDTHS))
            scale = 1 << pas
            phi = pass_phase(beam, pas)
            width = (1 << int(decks[pas][-1])) * scale
            trial = rng.uniform(0 if pas == 0 else 512, MAX_TRIAL)
            dm = trial * scale
            earliest = (int(np.ceil(trial)) + args.warmup) * scale + phi
            if previous is not None:
                earliest = max(earliest, previous["start"] + previous["width"]
                               + int(np.ceil(abs(dm - previous["dm"]))) + args.isolation * scale)
            # random place on the pass's sample grid
            k = -(-(earliest - phi) // scale) + int(rng.integers(0, 256))
            start = k * scale + phi
            if start + width + 64 * scale > frames:
                if previous is None or start > frames:
                    break
                continue
            decks[pas].pop()
            previous = {
                "beam": beam,
                "pass": pas,
                "width_index": int(np.log2(width // scale)),
                "width": width,
                "start": start,
                "dm": dm,
                "block": (k + block_offset(beam, pas)) >> 10,
            }
            pulses.append(previous)
    return pulses


def main():
    parser = argparse.ArgumentParser(
        description="Writes stim.hdr, stim.bin and truth.csv of the accuracy run into --out.")
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--beams", type=int, default=1)
    parser.add_argument("--blocks", type=int, default=8, help="native blocks of input")
    parser.add_argument("--passes", default="0", help="enabled passes, for example 0123")
    parser.add_argument("--isolation", type=int, default=4000,
                        help="pass samples between a pulse and the end of the one before")
    parser.add_argument("--warmup", type=int, default=2304,
                        help="pass samples of each trial series before a pulse")
    parser.add_argument("--mean", type=float, default=96.0)
    parser.add_argument("--sigma", type=float, default=12.0)
    parser.add_argument("--f-top", type=float, default=1500.0, help="MHz, channel 0")
    parser.add_argument("--f-bottom", type=float, default=1000.0, help="MHz, channel 767")
    parser.add_argument("--snr", type=float, default=10.0)
    parser.add_argument("--snr-thr", type=float, default=8.0)
    args = parser.parse_args()
    args.passes = sorted({int(c) for c in args.passes})

    rng = np.random.default_rng(args.seed)
    frames = args.blocks * BLOCK
    sweep = channel_sweep(args.f_top, args.f_bottom)
    remap = remap_table(sweep)

    pulses = place_pulses(rng, args, frames)
    if not pulses:
        sys.exit("gen_pulses: no pulse fits; give more blocks or a shorter warm-up")

    # NOISE
    noise = [rng.normal(args.mean, args.sigma, size=(frames, CHANNELS)).astype(np.float32)
             for _ in range(args.beams)]
    field = [np.zeros((frames, CHANNELS), dtype=np.float32) for _ in range(args.beams)]

    # AMPLITUDES
    # Scale each pulse by the secant method on its measured S/N, since quantization and
    # the noise under the pulse make the S/N only roughly linear in the amplitude.
    for pulse in pulses:
        pulse["amp"] = args.snr * args.sigma / np.sqrt(CHANNELS * pulse["width"])
        pulse["prev"] = (0.0, None)
    for step in range(8):
        for beam in range(args.beams):
            field[beam][:] = 0.0
        for pulse in pulses:
            add_pulse(field[pulse["beam"]], sweep, pulse["dm"], pulse["start"], pulse["width"], pulse["amp"])
        data = [np.clip(np.rint(noise[b] + field[b]), 0, 255).astype(np.uint8) for b in range(args.beams)]
        worst = 0.0
        for pulse in pulses:
            snr = brute_force_snr(data[pulse["beam"]], sweep, pulse["dm"], pulse["start"], pulse["width"])
            pulse["snr"] = snr
            worst = max(worst, abs(snr - args.snr))
            amp_prev, snr_prev = pulse["prev"]
            pulse["prev"] = (pulse["amp"], snr)
            if snr_prev is not None and abs(snr - snr_prev) > 1e-6:
                pulse["amp"] += (args.snr - snr) * (pulse["amp"] - amp_prev) / (snr - snr_prev)
            else:
                pulse["amp"] *= args.snr / max(snr, 1.0)
        print(f"gen_pulses: step {step}, largest S/N error {worst:.3f}")
        if worst < 0.05:
            break
    else:
        sys.exit("gen_pulses: pulse amplitudes did not settle")

    # OUTPUT
    os.makedirs(args.out, exist_ok=True)
    pass_en = sum(1 << p for p in args.passes)
    with open(os.path.join(args.out, "stim.hdr"), "w") as hdr:
        hdr.write(f"beams {args.beams}\npass_en {pass_en}\n")
        hdr.write(f"snr_thr {int(round(args.snr_thr * 256))}\nframes {frames}\nremap\n")
        for base in range(0, CHANNELS, 16):
            hdr.write(" ".join(str(r) for r in remap[base:base + 16]) + "\n")
        hdr.write("mask\n")
        for beam in range(args.beams):
            hdr.write(" ".join("0" for _ in range(24)) + "\n")
        hdr.write("end\n")

    # Each 16-byte beat is stored last channel first, so that a 128-bit read of it puts
    # channel 16n + i in byte i.
    with open(os.path.join(args.out, "stim.bin"), "wb") as spectra:
        for base in range(0, frames, 256):
            chunk = np.stack([d[base:base + 256] for d in data], axis=1)
            beats = chunk.reshape(chunk.shape[0], args.beams, BEATS, 16)[..., ::-1]
            spectra.write(np.ascontiguousarray(beats).tobytes())

    with open(os.path.join(args.out, "truth.csv"), "w", newline="") as table:
        writer = csv.writer(table)
        writer.writerow(["pulse", "beam", "pass", "width_index", "width", "start", "dm", "trial",
                         "block", "snr", "amplitude"])
        for number, p in enumerate(sorted(pulses, key=lambda q: (q["beam"], q["start"]))):
            writer.writerow([number, p["beam"], p["pass"], p["width_index"], p["width"], p["start"],
                             f"{p['dm']:.3f}", f"{p['dm'] / (1 << p['pass']):.3f}", p["block"],
                             f"{p['snr']:.3f}", f"{p['amp']:.5f}"])

    print(f"gen_pulses: {args.beams} beam(s), {frames} frames, passes "
          f"{''.join(map(str, args.passes))}, {len(pulses)} pulses in {args.out}")


if __name__ == "__main__":
    main()
