#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

FLOP_MEMORY_LIMIT = 4096


class Missing(Exception):
    pass


def read(path):
    path = Path(path)
    if not path.is_file():
        raise Missing(f"missing {path}")
    return path.read_text()


def field(text, pattern, path):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise Missing(f"no '{pattern}' in {path}")
    return match.group(1)


def synth_figures(folder):
    folder = Path(folder)
    results = read(folder / "synth_results.txt")
    cells_text = read(folder / "synth_cells.txt")
    memories = read(folder / "synth_memories.txt")
    log = read(folder / "synth.log")

    figures = {
        "cells": int(field(results, r"^cells (\d+)", folder / "synth_results.txt")),
        "registers": int(field(results, r"^registers (\d+)", folder / "synth_results.txt")),
        "area": float(field(results, r"^area ([\d.]+)", folder / "synth_results.txt")),
    }
    slack = field(results, r"^worst slack (\S+)", folder / "synth_results.txt")
    figures["static_slack"] = None if slack == "none" else float(slack)

    # Macros are the cells named after the models in rtl/macros.
    macros = 0
    for line in cells_text.splitlines():
        match = re.match(r"\s*(\d+)\s+[\d.]+\s+(fakeram\S+)", line)
        if match:
            macros += int(match.group(1))
    figures["macros"] = macros

    # FLOW-040 times the netlist with the buffers, wires and clock tree that layout will add.
    # report_results times it with ideal clocks and unbuffered fan-out, so it is kept as a
    # second figure.
    estimate = re.search(r"\[FLOW-040\] (.*)", log)
    if not estimate:
        raise Missing(f"no FLOW-040 note in {folder / 'synth.log'}")
    figures["estimate"] = estimate.group(1)
    met = re.search(r"met with (-?\d+) ps to spare", estimate.group(1))
    missed = re.search(r"missed by (\d+) ps", estimate.group(1))
    if met:
        figures["setup_slack"] = float(met.group(1))
    elif missed:
        figures["setup_slack"] = -float(missed.group(1))
    elif "no timed path" in estimate.group(1):
        figures["setup_slack"] = None
    else:
        raise Missing(f"unparsed FLOW-040 note: {estimate.group(1)}")

    flop_memories = []
    for line in memories.splitlines():
        match = re.match(r"(\S+) (\S+): (\d+) x (\d+) = (\d+) bits", line)
        if match and int(match.group(5)) > FLOP_MEMORY_LIMIT:
            flop_memories.append(line.strip())
    figures["flop_memories"] = flop_memories
    return figures


def synth_main(folder):
    try:
        figures = synth_figures(folder)
    except Missing as error:
        print(f"FAIL synthesis summary: {error}")
        return 1

    print(f"cells {figures['cells']}")
    print(f"registers {figures['registers']}")
    print(f"area_um2 {figures['area']:.1f}")
    print(f"macros {figures['macros']}")
    print(f"setup_slack_ps {figures['setup_slack']} (layout estimate)")
    print(f"static_setup_slack_ps {figures['static_slack']} (ideal clock, unbuffered fan-out)")
    print(f"FLOW-040: {figures['estimate']}")

    status = 0
    for memory in figures["flop_memories"]:
        print(f"FINDING memory over {FLOP_MEMORY_LIMIT} bits built from flops: {memory}")
        status = 1
    if figures["setup_slack"] is None:
        print("FAIL no timed path")
        status = 1
    elif figures["setup_slack"] < 0:
        print(f"FAIL negative setup slack, paths in {Path(folder) / 'synth_paths.txt'}")
        status = 1
    if status == 0:
        print("PASS synthesis")
    return status


def block_figures(build, block):
    build = Path(build)
    row = {"block": block}
    problems = []

    try:
        row.update({f"synth_{k}": v for k, v in synth_figures(build / "synth" / block).items()})
    except Missing as error:
        problems.append(str(error))

    base = build / "pnr" / block
    try:
        corners = read(base / "reports" / "asap7" / block / "base" / "6_corners.rpt")
        for match in re.finditer(r"^corner (\S+) setup_slack (\S+) hold_slack (\S+)", corners, re.M):
            row[f"{match.group(1)}_setup"] = float(match.group(2))
            row[f"{match.group(1)}_hold"] = float(match.group(3))
        for key in ("cells", "area", "unrouted_nets", "slew_violations", "capacitance_violations",
                    "slew_worst_slack", "macro_instances", "ram_instances", "macro_input_pins",
                    "macro_input_edge", "macro_input_slew_over", "macro_input_slew_worst"):
            row[key] = float(field(corners, rf"^{key} (\S+)", "6_corners.rpt"))
        macro_over = read(base / "reports" / "asap7" / block / "base" / "6_macro_slew.rpt")
        row["macro_violators"] = [line.strip() for line in macro_over.splitlines() if line.strip()]
        violators = read(base / "reports" / "asap7" / block / "base" / "6_slew.rpt")
        row["violators"] = [" ".join(line.split()) for line in violators.splitlines()
                            if "VIOLATED" in line]
        route = json.loads(read(base / "logs" / "asap7" / block / "base" / "5_2_route.json"))
        row["drc"] = route["detailedroute__route__drc_errors"]
    except (Missing, KeyError, ValueError) as error:
        problems.append(f"layout: {error}")

    for key in ("commit", "seconds"):
        path = base / key
        row[key] = path.read_text().strip() if path.is_file() else None

    try:
        row["eqcheck"] = int(read(build / "eq" / block / "exit_code").strip())
    except (Missing, ValueError) as error:
        problems.append(f"equivalence: {error}")

    try:
        row["reset"] = read(build / "sim" / block / "reset.result").strip()
    except Missing as error:
        problems.append(f"netlist reset: {error}")

    for corner in ("WC", "BC"):
        for kind in ("setup", "hold"):
            value = row.get(f"{corner}_{kind}")
            if value is None:
                problems.append(f"no {kind} slack at {corner}")
            elif value < 0:
                problems.append(f"{kind} slack {value} ps at {corner}")
    if row.get("drc", 1) != 0:
        problems.append(f"router DRC count {row.get('drc')}")
    if row.get("unrouted_nets", 1) != 0:
        problems.append(f"unrouted nets {row.get('unrouted_nets')}")
    for key in ("slew_violations", "capacitance_violations"):
        if row.get(key, 0) != 0:
            problems.append(f"{key} {row[key]:.0f}")
    for line in row.get("violators", [])[:5]:
        problems.append(f"over limit: {line}")
    # Every macro is a RAM, and a RAM input slew past the edge of its tables fails like any
    # other slew.
    if row.get("macro_instances") != row.get("ram_instances"):
        problems.append(f"macros {row.get('macro_instances')} but RAMs {row.get('ram_instances')}, "
                        "so some macro inputs were not counted")
    if row.get("macro_input_slew_over", 0) != 0:
        problems.append(f"RAM macro input pins over the {row['macro_input_edge']:.0f} ps table edge "
                        f"{row['macro_input_slew_over']:.0f} of {row['macro_input_pins']:.0f}, "
                        f"worst {row['macro_input_slew_worst']:.1f} ps")
    for line in row.get("macro_violators", [])[:5]:
        problems.append(f"RAM input over the table edge: {line}")
    if row.get("eqcheck") not in (None, 0):
        problems.append(f"eqcheck exit {row['eqcheck']}")
    if row.get("reset") not in (None, "PASS"):
        problems.append("netlist leaves reset with unknown control outputs")
    for memory in row.get("synth_flop_memories", []):
        problems.append(f"flop memory {memory}")
    return row, problems


def pnr_main(build, blocks, netlist_tests):
    status = 0
    header = ("block    commit          cells   area_um2  WC_setup  WC_hold  BC_setup  BC_hold"
              "  slew(worst ps)  ram_in(worst ps)  drc  unrouted  eqcheck  reset  layout_s")
    print(header)
    details = []
    for block in blocks:
        row, problems = block_figures(build, block)

        def show(key, form):
            value = row.get(key)
            return form.format(value) if value is not None else "-"

        slew = "-"
        if row.get("slew_violations") is not None and row.get("slew_worst_slack") is not None:
            slew = f"{row['slew_violations']:.0f} ({row['slew_worst_slack']:.1f})"
        ram_in = "-"
        if row.get("macro_input_slew_over") is not None:
            ram_in = f"{row['macro_input_slew_over']:.0f} ({row['macro_input_slew_worst']:.1f})"
        print(f"{block:8s} {row.get('commit') or '-':14s} {show('cells', '{:6.0f}')} "
              f"{show('area', '{:10.1f}')} "
              f"{show('WC_setup', '{:9.1f}')} {show('WC_hold', '{:8.1f}')} "
              f"{show('BC_setup', '{:9.1f}')} {show('BC_hold', '{:8.1f}')} {slew:>15s} {ram_in:>17s} "
              f"{show('drc', '{:4d}')} {show('unrouted_nets', '{:9.0f}')} "
              f"{show('eqcheck', '{:8d}')}  {row.get('reset') or '-':5s} {row.get('seconds') or '-':>9s}")
        for problem in problems:
            details.append(f"FAIL {block}: {problem}")
            status = 1

    # The netlist tests belong to the plain make pnr. A call for some blocks leaves them out and
    # says so, and its PASS covers only the blocks.
    if netlist_tests:
        for label, path in (("netlist unit test", Path(build) / "sim" / "netlist_test.result"),
                            ("netlist top-level test", Path(build) / "sim" / "top_test" / "top_test.result")):
            if not path.is_file():
                details.append(f"FAIL {label}: no result")
                status = 1
                continue
            result = path.read_text().split()
            print(f"{label}: {' '.join(result)}")
            if not result or result[0] != "PASS":
                details.append(f"FAIL {label}")
                status = 1
    else:
        print("netlist unit test: not part of this call")
        print("netlist top-level test: not part of this call")
    if not blocks and not netlist_tests:
        details.append("FAIL nothing to check")
        status = 1
    for line in details:
        print(line)
    if status == 0:
        print("PASS pnr" if netlist_tests else "PASS pnr of " + " ".join(blocks) + " (no netlist tests)")
    return status


def main(argv):
    if len(argv) >= 2 and argv[0] == "synth":
        return synth_main(argv[1])
    if len(argv) >= 2 and argv[0] == "pnr":
        netlist_tests = "--netlist-tests" in argv[2:]
        blocks = [name for name in argv[2:] if name != "--netlist-tests"]
        return pnr_main(argv[1], blocks, netlist_tests)
    print("usage: pnr_figures.py synth FOLDER | pnr PD_BUILD [--netlist-tests] [BLOCK..]")
    return 2


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
