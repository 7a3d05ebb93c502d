#!/usr/bin/env python3
"""Draws the mutant lines once and writes the mutant table.

Lines are drawn with shuf from a fixed random source, half from control logic and
half from data logic, across the unit RTL files. Each drawn line gets the first
operator of a fixed list that applies to it (starting at a position set by the draw).
The table only grows: rows already present are kept, and new draws are appended.
"""
import argparse
import os
import re
import subprocess
import sys

OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" + ", " - "),
    (" - ", " + "),
    (" < ", " >= "),
    (" > ", " <= "),
    (" >= ", " > "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    (" >> ", " << "),
    (" << ", " >> "),
    ("!", ""),
    ("~", ""),
]

CONTROL = re.compile(r"\b(if|case)\b|==|!=|&&|\|\||valid|ready|state|pending|busy|done|last|first|count|_en\b")
SKIP = re.compile(r"^\s*(//|`|input|output|inout|wire|reg|localparam|parameter|module|endmodule|function|endfunction|integer|genvar|assert|property|end\b|begin\b|else\b|default)")


def candidate_lines(files, match=None):
    control, data = [], []
    for path in files:
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                body = text.split("//")[0].rstrip()
                if not body.strip() or SKIP.match(body):
                    continue
                if not any(old in body for old, _ in OPERATORS):
                    continue
                if match and not re.search(match, body):
                    continue
                entry = f"{path}:{number}"
                (control if CONTROL.search(body) else data).append(entry)
    return control, data


def shuf(items, count, seed):
    source = subprocess.run(
        ["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:{seed}", "-nosalt"],
        input=b"\0" * 65536, capture_output=True, check=True).stdout
    path = "build/mutant_random_source"
    os.makedirs("build", exist_ok=True)
    with open(path, "wb") as handle:
        handle.write(source)
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={path}"],
                            input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--tests", default="dv/mutants/unit_tests.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="izs-mutants-1")
    parser.add_argument("--files", nargs="*", help="draw from these RTL files only")
    parser.add_argument("--match", help="draw only lines that hold this regular expression")
    parser.add_argument("--test", help="the test of the drawn rows, in place of the unit's")
    args = parser.parse_args()

    unit_test = {}
    with open(args.tests) as handle:
        for line in handle:
            if line.strip() and not line.startswith("#"):
                prefix, test = line.split()
                unit_test[prefix] = test
    files = sorted(f"rtl/{name}" for name in os.listdir("rtl")
                   if name.startswith("izs_") and name.endswith(".v") and name != "izs_top.v")
    files = [f for f in files if any(os.path.basename(f).startswith(p) for p in unit_test)]
    if args.files:
        files = [f for f in files if f in args.files]

    control, data = candidate_lines(files, args.match)
    drawn = [(e, "control") for e in shuf(control, args.count // 2, args.seed + "-control")]
    drawn += [(e, "data") for e in shuf(data, args.count - args.count // 2, args.seed + "-data")]

    rows = []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            rows = [line.rstrip("\n") for line in handle if line.strip()]
    # Rows leave the table when their line is gone, so a new row takes the next id after the largest.
    ids = [int(r.split("\t", 1)[0][1:]) for r in rows if re.match(r"M\d+\t", r)]
    next_id = max(ids, default=0) + 1
    if not rows:
        rows.append("# Deliberate test bugs. Each row is applied to a copy of the RTL by scripts/run_mutants.py, never to the product.")
        rows.append("id\tfile\tline\tclass\told\tnew\ttest")
    for index, (entry, kind) in enumerate(drawn):
        path, number = entry.rsplit(":", 1)
        with open(path) as handle:
            text = handle.readlines()[int(number) - 1].rstrip("\n")
        applicable = [op for op in OPERATORS if op[0] in text.split("//")[0]]
        old, new = applicable[index % len(applicable)]
        prefix = max((p for p in unit_test if os.path.basename(path).startswith(p)), key=len)
        mutated = text.replace(old, new, 1)
        test = args.test or unit_test[prefix]
        rows.append("\t".join([f"M{next_id:02d}", path, number, kind, text.strip(), mutated.strip(), test]))
        next_id += 1
    with open(args.table, "w") as handle:
        handle.write("\n".join(rows) + "\n")
    print(f"{len(drawn)} rows added to {args.table}")


if __name__ == "__main__":
    sys.exit(main())
