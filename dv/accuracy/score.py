#!/usr/bin/env python3
import argparse
import csv
import os
import sys
from collections import Counter, defaultdict

import numpy as np

WIDTHS = 9
RECOVERY_TARGET = 0.95
SNR_BAND = 0.20
SMEAR = 2  # pass samples, bound of the tree's departure from a linear sweep

FLAGS = ["SUMMARY", "STORM", "SHED", "MEM_ERR", "COLD", "PARTIAL", "CFG_EDGE", "EDGE"]


class Unreadable(Exception):
    pass


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def signed48(value):
    return value - (1 << 48) if value >> 47 else value


def read_records(path):
    candidates, summaries = [], []
    with open(path) as lines:
        for number, line in enumerate(lines, 1):
            parts = line.split()
            if len(parts) != 3 or len(parts[1]) != 32:
                raise Unreadable(f"{path}:{number}: '{line.strip()}'")
            try:
                cycle, value, last = int(parts[0]), int(parts[1], 16), int(parts[2])
            except ValueError:
                raise Unreadable(f"{path}:{number}: '{line.strip()}'")
            record = {
                "cycle": cycle,
                "flags": field(value, 0, 8),
                "beam": field(value, 8, 6),
                "pass": field(value, 14, 2),
                "sample": signed48(field(value, 32, 48)),
                "live": field(value, 112, 11),
            }
            if record["flags"] & 1:
                record.update(count=field(value, 16, 16), block=field(value, 80, 32))
                summaries.append(record)
            else:
                record.update(trial=field(value, 16, 10), width_index=field(value, 26, 4),
                              snr=field(value, 80, 16) / 256.0)
                if record["width_index"] >= WIDTHS:
                    raise Unreadable(f"{path}:{number}: width index {record['width_index']}")
                candidates.append(record)
    return candidates, summaries


def read_truth(path):
    with open(path) as table:
        rows = list(csv.DictReader(table))
    pulses = []
    for row in rows:
        pulses.append({
            "pulse": int(row["pulse"]),
            "beam": int(row["beam"]),
            "pass": int(row["pass"]),
            "width_index": int(row["width_index"]),
            "width": int(row["width"]),
            "start": int(row["start"]),
            "dm": float(row["dm"]),
            "block": int(row["block"]),
            "snr": float(row["snr"]),
        })
    return pulses


def matches(pulse, cand):
    """Same beam, boxcar start within the wider width plus smearing, trial near the DM."""
    if cand["beam"] != pulse["beam"]:
        return False
    scale = 1 << cand["pass"]
    cand_width = (1 << cand["width_index"]) * scale
    if abs(cand["sample"] - pulse["start"]) > max(pulse["width"], cand_width) + SMEAR * scale:
        return False
    trial_tolerance = SMEAR + pulse["width"] / scale / 2
    return abs(cand["trial"] - pulse["dm"] / scale) <= trial_tolerance


def score(pulses, candidates):
    for pulse in pulses:
        found = [c for c in candidates if matches(pulse, c)]
        pulse["cand"] = max(found, key=lambda c: c["snr"]) if found else None
        pulse["ratio"] = pulse["cand"]["snr"] / pulse["snr"] if found else 0.0
        pulse["good"] = bool(found) and abs(pulse["ratio"] - 1.0) <= SNR_BAND
        for c in found:
            c["matched"] = True


def table(title, pulses, key, labels):
    print(f"\n{title}")
    print(f"  {'':12s} {'pulses':>6s} {'found':>6s} {'in band':>8s} {'recovered':>9s} "
          f"{'median S/N ratio':>16s}")
    for label in labels:
        group = [p for p in pulses if key(p) == label]
        if not group:
            continue
        found = [p for p in group if p["cand"]]
        good = sum(p["good"] for p in group)
        median = f"{np.median([p['ratio'] for p in found]):16.3f}" if found else f"{'-':>16s}"
        print(f"  {str(label):12s} {len(group):6d} {len(found):6d} {good:8d} "
              f"{100.0 * good / len(group):8.1f}% {median}")


def describe_miss(pulse, candidates):
    scale = 1 << pulse["pass"]
    where = (f"pulse {pulse['pulse']:4d} run {pulse['run']} beam {pulse['beam']} pass {pulse['pass']} "
             f"w {pulse['width'] // scale:3d} start {pulse['start']:7d} trial {pulse['dm'] / scale:7.1f} "
             f"block {pulse['block']:3d} NumPy S/N {pulse['snr']:5.2f}")
    if pulse["cand"]:
        c = pulse["cand"]
        return (f"{where}: S/N {c['snr']:5.2f} (ratio {pulse['ratio']:.3f}) at pass {c['pass']} "
                f"trial {c['trial']} w {1 << c['width_index']} sample {c['sample']}")
    near = [c for c in candidates if c["beam"] == pulse["beam"]
            and abs(c["sample"] - pulse["start"]) <= pulse["width"] + 4096]
    if not near:
        return f"{where}: no candidate"
    best = max(near, key=lambda c: c["snr"])
    return (f"{where}: no match; nearest strong candidate pass {best['pass']} trial {best['trial']} "
            f"w {1 << best['width_index']} sample {best['sample']} S/N {best['snr']:.2f}")


def raw_candidates(path):
    with open(path) as lines:
        return Counter(parts[1] for parts in (line.split() for line in lines) if not int(parts[1], 16) & 1)


def compare_predicted(runs):
    """Candidate records of the design against those of the specified algorithm in NumPy."""
    print("\nAgainst the specified algorithm (NumPy model of the same stimulus, information only):")
    for run in runs:
        path = os.path.join(run, "predicted", "records.txt")
        if not os.path.exists(path):
            print(f"  {run}: no prediction")
            continue
        design = raw_candidates(os.path.join(run, "records.txt"))
        expected = raw_candidates(path)
        same = sum((design & expected).values())
        print(f"  {run}: {same} identical candidate records, {sum(design.values()) - same} only from the "
              f"design, {sum(expected.values()) - same} only predicted")


def main():
    parser = argparse.ArgumentParser(description="Scores the accuracy run against its truth table.")
    parser.add_argument("runs", nargs="+", help="run folders with truth.csv, records.txt, counters.txt")
    args = parser.parse_args()

    pulses, candidates, summaries = [], [], []
    counters = defaultdict(int)
    try:
        for run in args.runs:
            truth = read_truth(os.path.join(run, "truth.csv"))
            found, jobs = read_records(os.path.join(run, "records.txt"))
            with open(os.path.join(run, "counters.txt")) as lines:
                for line in lines:
                    name, value = line.split()
                    counters[name] += int(value)
            if not jobs:
                raise Unreadable(f"{run}: no summary record, so the run did not complete")
            for p in truth:
                p["run"] = os.path.basename(os.path.normpath(run))
            score(truth, found)
            pulses += truth
            candidates += found
            summaries += jobs
    except (OSError, Unreadable, KeyError, ValueError) as error:
        print(f"ACCURACY CHECK FAILED TO RUN: {error}")
        return 2
    if not pulses:
        print("ACCURACY CHECK FAILED TO RUN: no pulse in the truth tables")
        return 2

    print(f"Pulses at S/N 10 by NumPy brute-force 1/f^2 dedispersion, {len(pulses)} in "
          f"{len(args.runs)} run(s). A pulse is recovered when a candidate of its beam has its")
    print(f"boxcar start within max(pulse width, boxcar width) + {SMEAR} pass samples of the pulse and")
    print(f"a trial within {SMEAR} + w/2 of the pulse's DM (w in pass samples), and the best such")
    print(f"candidate's S/N is within {100 * SNR_BAND:.0f}% of NumPy's. Widths are in pass samples.")

    # DISTRIBUTION
    print("\nPulse distribution")
    for pas in sorted({p["pass"] for p in pulses}):
        group = [p for p in pulses if p["pass"] == pas]
        widths = Counter(p["width_index"] for p in group)
        dms = [p["dm"] for p in group]
        print(f"  pass {pas}: {len(group)} pulses, DM {min(dms):.0f} to {max(dms):.0f} native samples, "
              f"widths " + " ".join(f"{1 << i}:{widths[i]}" for i in range(WIDTHS)))

    table("Per width (pass samples)", pulses, lambda p: 1 << p["width_index"], [1 << i for i in range(WIDTHS)])
    table("Per pass", pulses, lambda p: p["pass"], range(4))
    table("Per pass and width", pulses, lambda p: (p["pass"], 1 << p["width_index"]),
          [(pas, 1 << i) for pas in range(4) for i in range(WIDTHS)])

    # JOBS AND COUNTERS
    flag_counts = Counter(FLAGS[b] for s in summaries for b in range(1, 7) if s["flags"] >> b & 1)
    print(f"\nJobs: {sum(1 for s in summaries if not s['flags'] & 4)} summaries, flags "
          + (", ".join(f"{k} {v}" for k, v in sorted(flag_counts.items())) or "none"))
    print("Counters: " + ", ".join(f"{k} {v}" for k, v in counters.items()))
    if counters["cycles"]:
        print("Utilization: " + ", ".join(
            f"{name} {100.0 * counters[name] / counters['cycles']:.1f}%"
            for name in ("busy_tree1", "busy_tree2", "busy_back")))
    stray = [c for c in candidates if not c.get("matched")]
    far = [c for c in stray if all(c["beam"] != p["beam"] or abs(c["sample"] - p["start"]) > p["width"] + 9000
                                   for p in pulses)]
    print(f"Candidates: {len(candidates)}, {len(stray)} matched to no pulse, {len(far)} of them far from "
          f"every pulse")
    for c in sorted(far, key=lambda c: -c["snr"])[:10]:
        print(f"  stray beam {c['beam']} pass {c['pass']} trial {c['trial']} w {1 << c['width_index']} "
              f"sample {c['sample']} S/N {c['snr']:.2f}")

    compare_predicted(args.runs)

    # MISSES
    misses = [p for p in pulses if not p["good"]]
    print(f"\nMisses ({len(misses)}):")
    for p in misses:
        print("  " + describe_miss(p, candidates))

    good = sum(p["good"] for p in pulses)
    found = [p for p in pulses if p["cand"]]
    recovered = good / len(pulses)
    print(f"\nOverall: {good} of {len(pulses)} pulses recovered with S/N within {100 * SNR_BAND:.0f}% "
          f"({100 * recovered:.1f}%, target {100 * RECOVERY_TARGET:.0f}%); {len(found)} found at any S/N; "
          f"median S/N ratio {np.median([p['ratio'] for p in found]) if found else 0:.3f}")
    if recovered >= RECOVERY_TARGET:
        print("ACCURACY TARGET MET")
        return 0
    print("ACCURACY TARGET MISSED")
    return 1


if __name__ == "__main__":
    sys.exit(main())
