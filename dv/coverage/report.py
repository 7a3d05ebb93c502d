#!/usr/bin/env python3
import argparse
import fnmatch
import glob
import os
import re
import sys
from collections import defaultdict

RTL_PATTERNS = ("rtl/*.v", "rtl/common/*.v")
COVER_LABEL = re.compile(r"\b(c_\w+)\s*:\s*cover\s+property\b")


def rtl_name(path):
    if os.path.isabs(path):
        path = os.path.relpath(path)
    path = os.path.normpath(path)
    for pattern in RTL_PATTERNS:
        if fnmatch.fnmatch(path, pattern) and path.count("/") == pattern.count("/"):
            return path
    return None


def parse_lines(spec):
    lines = set()
    for part in spec.split(","):
        if not part:
            continue
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        else:
            lines.add(int(part))
    return lines


# Points of the merged database, summed over instances
def read_database(path, cover_file):
    points = defaultdict(int)
    covers = defaultdict(int)
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                raise SystemExit(f"coverage: unparsed line {number} of {path}")
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            count = int(match.group(2))
            kind = fields.get("t", "")
            if kind == "user":
                if os.path.basename(fields.get("f", "")) == cover_file:
                    covers[fields.get("o", "")] += count
                continue
            if kind not in ("line", "branch"):
                continue
            name = rtl_name(fields.get("f", ""))
            if name is None:
                continue
            key = (name, int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""),
                   fields.get("S", ""))
            points[key] += count
    return points, covers


def function_lines(text, function):
    header = re.compile(r"^\s*function\b.*\b" + re.escape(function) + r"\s*[;(]")
    for start, body in enumerate(text, 1):
        if header.search(body):
            for end in range(start, len(text) + 1):
                if re.match(r"^\s*endfunction\b", text[end - 1]):
                    return range(start, end + 1)
    return range(0)


def read_exclusions(path, sources):
    rules = []
    errors = []
    if not os.path.exists(path):
        errors.append(f"exclusion file {path} is missing")
        return rules, errors
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 1)
            where = f"{path}:{number}"
            if len(parts) < 2 or not parts[1].strip():
                errors.append(f"{where}: exclusion without a reason")
                continue
            spec, reason = parts
            if ":" not in spec:
                errors.append(f"{where}: expected FILE:LINES, FILE:/REGEX/ or FILE:@FUNCTION")
                continue
            file_pattern, selector = spec.split(":", 1)
            files = sorted(f for f in sources if fnmatch.fnmatch(f, file_pattern))
            if not files:
                errors.append(f"{where}: {file_pattern} names no measured RTL file")
                continue
            excluded = set()
            for name in files:
                if selector == "*":
                    excluded.update((name, line) for line in range(1, len(sources[name]) + 1))
                elif selector.startswith("/") and selector.endswith("/") and len(selector) > 2:
                    regex = re.compile(selector[1:-1])
                    excluded.update((name, line) for line, body in enumerate(sources[name], 1)
                                    if regex.search(body))
                elif re.fullmatch(r"@\w+(,\w+)*", selector):
                    for function in selector[1:].split(","):
                        span = function_lines(sources[name], function)
                        if not span:
                            errors.append(f"{where}: no function {function} in {name}")
                        excluded.update((name, line) for line in span)
                elif re.fullmatch(r"\d+(-\d+)?(,\d+(-\d+)?)*", selector):
                    excluded.update((name, line) for line in parse_lines(selector))
                else:
                    errors.append(f"{where}: bad line selector {selector}")
            rules.append({"where": where, "spec": spec, "reason": reason.strip(),
                          "lines": excluded, "used": 0})
    return rules, errors


# A file without points is structural if a build read it and instrumented none of its lines.
def unmeasured_reason(name, obj_dir):
    read = False
    instrumented = False
    for listing in glob.glob(os.path.join(obj_dir, "*", "*__verFiles.dat")):
        with open(listing, encoding="utf-8", errors="replace") as handle:
            if f'"{name}"' not in handle.read():
                continue
        read = True
        for source in glob.glob(os.path.join(os.path.dirname(listing), "*.cpp")):
            with open(source, encoding="utf-8", errors="replace") as handle:
                if any("__vlCoverInsert(" in text and f'"{name}"' in text for text in handle):
                    instrumented = True
                    break
        if instrumented:
            break
    if not read:
        return "not built by any test"
    if instrumented:
        return "no passing run"
    return ""


# Cover points that no test reaches yet, one label and its reason a line
def read_known_unmet(path, labels):
    listed = {}
    errors = []
    if not path:
        return listed, errors
    if not os.path.exists(path):
        errors.append(f"known-unmet file {path} is missing")
        return listed, errors
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 1)
            where = f"{path}:{number}"
            label = parts[0]
            if len(parts) < 2 or not parts[1].strip():
                errors.append(f"{where}: {label} listed without a reason")
            elif label not in labels:
                errors.append(f"{where}: {label} is no cover point of the test plan")
            elif label in listed:
                errors.append(f"{where}: {label} listed twice")
            else:
                listed[label] = parts[1].strip()
    return listed, errors


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def unit_of(name):
    if name.startswith("rtl/common/"):
        return "common"
    stem = os.path.basename(name)[:-2]
    if stem.startswith("izs_"):
        stem = stem[4:]
    return stem.split("_")[0]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dat", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--known-unmet", default="")
    parser.add_argument("--tests", default="")
    parser.add_argument("--unknown", default="")
    parser.add_argument("--no-rtl", default="")
    parser.add_argument("--obj-dir", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--detail", default="")
    args = parser.parse_args()
    failures = []

    # RUNS
    tests = args.tests.split()
    known = set()
    if os.path.exists(args.known):
        with open(args.known, encoding="utf-8") as handle:
            known = {line.split()[0] for line in handle
                     if line.strip() and not line.startswith("#")}
    passed = []
    print("== runs")
    for test in args.no_rtl.split():
        print(f"  {test}: not built, no RTL file in its build")
    for test in args.unknown.split():
        print(f"  {test}: no sim_test entry found")
        failures.append(f"test {test} has no build")
    for test in tests:
        result_path = os.path.join(args.results, test + ".result")
        if os.path.exists(result_path):
            with open(result_path, encoding="utf-8") as handle:
                result = handle.read().strip() or "empty result"
        else:
            result = "not run (build failed)"
        if result == "PASS":
            passed.append(test)
            continue
        tag = "known issue" if test in known else "FAILED"
        print(f"  {test}: {result} ({tag}, not merged)")
        if test not in known:
            failures.append(f"run {test} failed")
    print(f"  {len(passed)} of {len(tests)} runs passed and are merged")

    # DATABASE
    points, covers = {}, {}
    if os.path.exists(args.dat):
        points, covers = read_database(args.dat, os.path.basename(args.points))
    else:
        failures.append("no merged coverage database")

    rtl_files = sorted({f for pattern in RTL_PATTERNS for f in glob.glob(pattern)})
    sources = {}
    for name in rtl_files:
        with open(name, encoding="utf-8", errors="replace") as handle:
            sources[name] = handle.read().split("\n")

    rules, errors = read_exclusions(args.exclusions, sources)
    for error in errors:
        failures.append(error)

    # Lines carry the point's own line and the lines its block spans, as verilator_coverage
    # counts them. Branches are the arms of if, else and ?:, and case items.
    line_hits = defaultdict(int)
    branches = []
    for (name, line, column, kind, comment, spans), count in points.items():
        covered = {line} | parse_lines(spans)
        for number in covered:
            line_hits[(name, number)] = max(line_hits[(name, number)], count)
        if kind == "branch" or comment == "case":
            branches.append((name, line, column, comment, count))

    def exclusion_of(name, line):
        for rule in rules:
            if (name, line) in rule["lines"]:
                return rule
        return None

    per_file = defaultdict(lambda: [0, 0, 0, 0, 0, 0])
    missed = []
    raw = [sum(1 for count in line_hits.values() if count), len(line_hits),
           sum(1 for branch in branches if branch[4]), len(branches)]
    for (name, line), count in sorted(line_hits.items()):
        rule = exclusion_of(name, line)
        figures = per_file[name]
        if rule:
            rule["used"] += 1
            figures[4] += 1
            continue
        figures[1] += 1
        if count:
            figures[0] += 1
        else:
            missed.append(f"{name}:{line} line")
    for name, line, column, comment, count in sorted(branches):
        rule = exclusion_of(name, line)
        figures = per_file[name]
        if rule:
            rule["used"] += 1
            figures[5] += 1
            continue
        figures[3] += 1
        if count:
            figures[2] += 1
        else:
            missed.append(f"{name}:{line} branch {comment} (column {column})")

    for rule in rules:
        if not rule["used"]:
            failures.append(f"{rule['where']}: exclusion {rule['spec']} matches no point")

    # FIGURES
    print()
    print(f"== line and branch coverage of the RTL (target {args.target:.0f}% of each)")
    print(f"  {'file':34} {'lines':>15} {'branches':>15} {'excluded':>9}")
    totals = [0, 0, 0, 0, 0, 0]
    units = defaultdict(lambda: [0, 0, 0, 0])
    for name in rtl_files:
        if name not in per_file:
            reason = unmeasured_reason(name, args.obj_dir)
            if reason:
                print(f"  {name:34} not measured, {reason}")
                failures.append(f"{name} not measured, {reason}")
            else:
                print(f"  {name:34} structural, no line or branch points")
            continue
        figures = per_file[name]
        for index in range(6):
            totals[index] += figures[index]
        for index in range(4):
            units[unit_of(name)][index] += figures[index]
        line_text = f"{figures[0]}/{figures[1]} {percent(figures[0], figures[1]):5.1f}%"
        branch_text = f"{figures[2]}/{figures[3]} {percent(figures[2], figures[3]):5.1f}%"
        print(f"  {name:34} {line_text:>15} {branch_text:>15} {figures[4] + figures[5]:>9}")
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    line_text = f"{totals[0]}/{totals[1]} {line_total:5.1f}%"
    branch_text = f"{totals[2]}/{totals[3]} {branch_total:5.1f}%"
    print(f"  {'total':34} {line_text:>15} {branch_text:>15} {totals[4] + totals[5]:>9}")
    line_text = f"{raw[0]}/{raw[1]} {percent(raw[0], raw[1]):5.1f}%"
    branch_text = f"{raw[2]}/{raw[3]} {percent(raw[2], raw[3]):5.1f}%"
    print(f"  {'total without exclusions':34} {line_text:>15} {branch_text:>15}")
    print()
    print("== per unit")
    for unit in sorted(units):
        figures = units[unit]
        print(f"  {unit:10} lines {percent(figures[0], figures[1]):5.1f}%"
              f"  branches {percent(figures[2], figures[3]):5.1f}%")
    if line_total < args.target:
        failures.append(f"line coverage {line_total:.1f}% is below {args.target:.0f}%")
    if branch_total < args.target:
        failures.append(f"branch coverage {branch_total:.1f}% is below {args.target:.0f}%")

    if rules:
        print()
        print("== exclusions")
        for rule in rules:
            print(f"  {rule['spec']}: {rule['used']} points, {rule['reason']}")

    # COVER POINTS
    labels = []
    with open(args.points, encoding="utf-8") as handle:
        labels = COVER_LABEL.findall(handle.read())
    unmet = [label for label in labels if covers.get(label, 0) == 0]
    listed, errors = read_known_unmet(args.known_unmet, labels)
    failures.extend(errors)
    print()
    print(f"== cover points: {len(labels) - len(unmet)} of {len(labels)} hit, "
          f"{len(listed)} listed as known unmet")
    for label in labels:
        count = covers.get(label, 0)
        if count:
            state = str(count) + (" (listed as known unmet)" if label in listed else "")
        else:
            state = "UNMET" + (" (known issue)" if label in listed else "")
        print(f"  {label:40} {state}")
    # A listed point that is met fails too, so that the list stays true.
    for label in labels:
        if covers.get(label, 0) == 0 and label not in listed:
            failures.append(f"cover point {label} unmet")
        elif covers.get(label, 0) and label in listed:
            failures.append(f"cover point {label} is met but listed as known unmet")
    if listed:
        print()
        print("== known unmet cover points")
        for label, reason in listed.items():
            print(f"  {label}: {reason}")

    if args.detail:
        with open(args.detail, "w", encoding="utf-8") as handle:
            handle.write("\n".join(missed) + ("\n" if missed else ""))

    print()
    if failures:
        print(f"coverage: FAILED ({len(failures)} reasons)")
        for failure in failures:
            print(f"  {failure}")
        return 1
    print("coverage: every target met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
