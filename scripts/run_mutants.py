#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import shutil
import signal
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


def read_source(path):
    with open(path) as handle:
        return handle.readlines()


# TABLE CHECK
# A row applies only where its old text stands on its own line. A row that moved is a table
# error and is never run, so that it can neither be killed nor survive on another line.
def table_error(row):
    if not os.path.exists(row["file"]):
        return f"table error: {row['file']} is missing"
    text = read_source(row["file"])
    index = int(row["line"]) - 1
    if index < 0 or index >= len(text):
        return f"table error: line {row['line']} is past the end of the file"
    if text[index].strip() != row["old"]:
        return f"table error: old text not on line {row['line']}"
    return None


# Nearest line that holds the old text, with the number of lines holding it
def follow_row(row):
    if not os.path.exists(row["file"]):
        return None, "file is missing"
    text = read_source(row["file"])
    line = int(row["line"])
    matches = [number for number, body in enumerate(text, 1) if body.strip() == row["old"]]
    if not matches:
        return None, "old text is in no line of the file"
    distance = min(abs(number - line) for number in matches)
    nearest = [number for number in matches if abs(number - line) == distance]
    if len(nearest) > 1:
        return None, f"old text at {nearest[0]} and {nearest[1]}, equally near"
    return nearest[0], f"old text on {len(matches)} of the file's lines, moved by {nearest[0] - line:+d}"


def follow(rows, table, write):
    moved = {}
    unresolved = 0
    for row in rows:
        if not table_error(row):
            continue
        line, note = follow_row(row)
        if line is None:
            unresolved += 1
            print(f"{row['id']}\t{row['file']}:{row['line']}\tno proposal ({note})")
        else:
            moved[row["id"]] = line
            print(f"{row['id']}\t{row['file']}:{row['line']}\t-> {line}\t({note})")
    print(f"{len(moved)} rows moved, {unresolved} without a proposal, "
          f"{len(rows) - len(moved) - unresolved} in place")
    if write and moved:
        with open(table) as handle:
            lines = handle.readlines()
        header = None
        for index, text in enumerate(lines):
            if not text.strip() or text.startswith("#"):
                continue
            fields = text.rstrip("\n").split("\t")
            if header is None:
                header = fields
                continue
            row = dict(zip(header, fields))
            if row["id"] in moved:
                fields[header.index("line")] = str(moved[row["id"]])
                lines[index] = "\t".join(fields) + "\n"
        with open(table, "w") as handle:
            handle.writelines(lines)
        print(f"{table}: line numbers of {len(moved)} rows rewritten")
    return 1 if unresolved else 0


# RUN
# A test that runs past the time limit is stopped and counts as a failure of the run, never
# as a kill.
def run_test(command, cwd, timeout):
    process = subprocess.Popen(command, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, start_new_session=True)
    try:
        process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return None
    return process.returncode


def run_row(row, root, seed, timeout):
    work = os.path.join(root, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(".", work, ignore=shutil.ignore_patterns("build", ".git"))
    target = os.path.join(work, row["file"])
    text = read_source(target)
    index = int(row["line"]) - 1
    indent = text[index][: len(text[index]) - len(text[index].lstrip())]
    text[index] = indent + row["new"] + "\n"
    with open(target, "w") as handle:
        handle.writelines(text)
    build = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-f", "rtl/izs_top.f", "--top-module", "izs_top"],
                           cwd=work, capture_output=True, text=True)
    if build.returncode != 0:
        return row["id"], "does not build"
    status = run_test(["make", "--no-print-directory", f"test-{row['test']}", "BUILD=build", f"SEED={seed}"],
                      work, timeout)
    if status is None:
        return row["id"], f"timed out after {timeout} s"
    return row["id"], "survived" if status == 0 else "killed"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--enabled", default="dv/mutants/enabled.txt")
    parser.add_argument("--waivers", default="dv/mutants/waivers.txt")
    parser.add_argument("--root", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--seed", default="1")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds before a test is stopped")
    parser.add_argument("--only", nargs="*", help="run just these mutant ids")
    parser.add_argument("--test", help="run the chosen rows against this test instead of their own")
    parser.add_argument("--follow", action="store_true",
                        help="run nothing; propose the nearest line that holds each moved row's old text")
    parser.add_argument("--write", action="store_true", help="with --follow, write the proposed lines into the table")
    args = parser.parse_args()

    rows = load_rows(args.table)
    if args.follow:
        return follow(rows, args.table, args.write)

    enabled = load_set(args.enabled)
    waivers = load_set(args.waivers)
    chosen = [row for row in rows if row["test"] in enabled]
    if args.only:
        chosen = [row for row in rows if row["id"] in args.only]
    if args.test:
        chosen = [dict(row, test=args.test) for row in chosen]
    skipped = len(rows) - len(chosen)
    results = {row["id"]: table_error(row) for row in chosen}
    runnable = [row for row in chosen if not results[row["id"]]]
    os.makedirs(args.root, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        results.update(pool.map(lambda row: run_row(row, args.root, args.seed, args.timeout), runnable))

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
    errors = sum(1 for outcome in results.values() if outcome.startswith("table error"))
    print(f"{killed} killed, {len(chosen) - killed} not killed ({errors} table errors), "
          f"{skipped} rows not run (unit not yet enabled, or not chosen)")
    if errors:
        print("rows whose old text moved: scripts/run_mutants.py --follow proposes their new lines")
    print(f"{len(chosen) - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
