#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import subprocess
import sys

# PLANTED FAULT
# A deliberate test bug in a copy of the tree: one checker assertion is inverted so that it fails
# on the first APB access of any top-level test. The testbench itself sees nothing wrong.
FAULT_FILE = "dv/checkers/izs_regs_chk.sv"
FAULT_OLD = "s_apb_pready |=> !s_apb_pready"
FAULT_NEW = "s_apb_pready |=> s_apb_pready"
FAULT_MESSAGE = "PREADY high for two cycles"


def fail(message):
    print(f"FAIL failure count check: {message}")
    sys.exit(1)


def copy_tree(root, copy):
    listed = subprocess.run(["git", "ls-files", "-z", "--cached", "--others", "--exclude-standard"],
                            cwd=root, capture_output=True, check=True).stdout
    names = [name for name in listed.decode().split("\0") if name]
    if not names:
        fail("no files listed in the tree")
    for name in names:
        source = os.path.join(root, name)
        if not os.path.isfile(source):
            continue
        target = os.path.join(copy, name)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(source, target)


def plant(copy):
    path = os.path.join(copy, FAULT_FILE)
    if not os.path.exists(path):
        fail(f"{FAULT_FILE} is missing")
    with open(path) as handle:
        text = handle.read()
    if text.count(FAULT_OLD) != 1:
        fail(f"the fault's old text stands {text.count(FAULT_OLD)} times in {FAULT_FILE}, not once")
    with open(path, "w") as handle:
        handle.write(text.replace(FAULT_OLD, FAULT_NEW))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default="build/failure_count")
    parser.add_argument("--test", default="top_pass0")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--timeout", type=int, default=3600)
    args = parser.parse_args()

    root = subprocess.run(["git", "rev-parse", "--show-toplevel"], capture_output=True, text=True)
    if root.returncode != 0:
        fail("not inside a git work tree")
    root = root.stdout.strip()
    copy = os.path.abspath(args.root)
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    copy_tree(root, copy)
    plant(copy)

    # RUN
    make_log = os.path.join(copy, "make.log")
    try:
        with open(make_log, "w") as handle:
            make = subprocess.run(["make", "--no-print-directory", f"test-{args.test}", f"SEED={args.seed}",
                                   "BEAMS=2", "BUILD=build"], cwd=copy, stdout=handle,
                                  stderr=subprocess.STDOUT, timeout=args.timeout)
    except subprocess.TimeoutExpired:
        fail(f"test-{args.test} did not end within {args.timeout} s")
    test_log = os.path.join(copy, "build", "logs", f"{args.test}.log")
    if not os.path.exists(test_log):
        fail(f"no test log at {test_log} (make log {make_log})")
    with open(test_log, errors="replace") as handle:
        lines = handle.read().splitlines()

    # VERDICT
    # The fault must have been reached, the test must have run to its closing line, and both that
    # line and the make target must report the failure.
    reached = sum(FAULT_MESSAGE in line for line in lines)
    passed = [line for line in lines if line.startswith("TEST PASSED")]
    verdict = [line for line in lines if "TEST FAILED" in line]
    counts = [int(match.group(1)) for line in verdict
              for match in [re.search(r"(\d+) assertion failures", line)] if match]
    print(f"{args.test} on {copy}: make exit {make.returncode}, planted assertion failed {reached} "
          f"times, closing line: {verdict[0].strip() if verdict else 'none'}")
    if reached == 0:
        fail("the planted assertion never failed, so the check proves nothing")
    if passed:
        fail("the test printed TEST PASSED")
    if not verdict:
        fail("the test printed no TEST FAILED line")
    if not counts or counts[0] == 0:
        fail("the closing line gives no assertion failures")
    if make.returncode == 0:
        fail(f"make test-{args.test} passed")
    print("PASS failure count check")


if __name__ == "__main__":
    main()
