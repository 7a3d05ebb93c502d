#!/usr/bin/env python3
"""Runs the mutant table: each row is applied to a copy of the tree and run against its test.

The mutants are deliberate test bugs and never enter the product. A row is killed when
its test fails on the mutated copy. A row whose copy does not build, or whose line no
longer holds the old text, is reported as an error of the table, never as a kill.
Only rows of units listed in the enabled file run; a survivor fails the run unless the
waiver file names it with a reason.
"""
import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys


def load_rows(path):
    with open(path) as handle:
        lines = [line.rstrip("\n").split("\t") for line in handle if line.strip() and not line.startswith("#")]
    header, rows = lines[0], lines[1:]
    return [dict(zip(header, row)) for row in rows]


def load_set(path):
    if not os.path.exists(path):
        return {}
    result = {}
    with open(path) as handle:
        for line in handle:
            if line.strip() and not line.startswith("#"):
                key, _, reason = line.strip().partition(" ")
                result[key] = reason.strip()
    return result


def run_row(row, root, seed):
    work = os.path.join(root, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(".", work, ignore=shutil.ignore_patterns("build", ".git"))
    target = os.path.join(work, row["file"])
    with open(target) as handle:
        text = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(text) or text[index].strip() != row["old"]:
        # A line that moved is found again by its text, if that text is unique in the file.
        matches = [number for number, line in enumerate(text) if line.strip() == row["old"]]
        if len(matches) != 1:
            return row["id"], "line gone"
        index = matches[0]
    indent = text[index][: len(text[index]) - len(text[index].lstrip())]
    text[index] = indent + row["new"] + "\n"
    with open(target, "w") as handle:
        handle.writelines(text)
    build = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-f", "rtl/izs_top.f", "--top-module", "izs_top"],
                           cwd=work, capture_output=True, text=True)
    if build.returncode != 0:
        return row["id"], "does not build"
    test = subprocess.run(["make", "--no-print-directory", f"test-{row['test']}", "BUILD=build", f"SEED={seed}"],
                          cwd=work, capture_output=True, text=True)
    return row["id"], "survived" if test.returncode == 0 else "killed"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--enabled", default="dv/mutants/enabled.txt")
    parser.add_argument("--waivers", default="dv/mutants/waivers.txt")
    parser.add_argument("--root", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--seed", default="1")
    parser.add_argument("--only", nargs="*", help="run just these mutant ids")
    parser.add_argument("--test", help="run the chosen rows against this test instead of their own")
    args = parser.parse_args()

    rows = load_rows(args.table)
    enabled = load_set(args.enabled)
    waivers = load_set(args.waivers)
    chosen = [row for row in rows if row["test"] in enabled]
    if args.only:
        chosen = [row for row in rows if row["id"] in args.only]
    if args.test:
        chosen = [dict(row, test=args.test) for row in chosen]
    skipped = len(rows) - len(chosen)
    os.makedirs(args.root, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        results = dict(pool.map(lambda row: run_row(row, args.root, args.seed), chosen))

    failures = 0
    for row in chosen:
        outcome = results[row["id"]]
        note = ""
        if outcome == "survived" and row["id"] in waivers:
            note = f" (waived: {waivers[row['id']]})"
        elif outcome != "killed":
            failures += 1
        print(f"{row['id']}\t{row['file']}:{row['line']}\t{row['test']}\t{outcome}{note}")
    killed = sum(1 for outcome in results.values() if outcome == "killed")
    print(f"{killed} killed, {len(chosen) - killed} not killed, {skipped} rows not run (unit not yet enabled, or not chosen)")
    print(f"{len(chosen) - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
