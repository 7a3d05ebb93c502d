#!/usr/bin/env python3
import collections
import os
import re
import shutil
import sys

REFERENCE_DFF = re.compile(r"^\s*\\\$dff\s+#\((?P<params>.*?)\)\s*(?P<name>\\\S+|[\w$]+)\s*\(\s*"
                           r"\.CLK\((?P<clk>[^()]*)\),\s*\.D\((?P<d>.*?)\),\s*\.Q\((?P<q>.*?)\)\s*\);\n",
                           re.S | re.M)
DECLARATION = re.compile(r"^\s*(?:wire|input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|[A-Za-z_][\w$]*)\s*;", re.M)
INSTANCE = re.compile(r"^\s*(?P<cell>[A-Za-z_]\w*)\s+(?P<name>\\\S+|[A-Za-z_][\w$]*)\s*\((?P<pins>[^;]*?)\);\n",
                      re.M)
PIN = re.compile(r"\.(\w+)\(\s*(.*?)\s*\)(?:,|\s*$)", re.S)
SEQUENTIAL = re.compile(r"^(DFF|SDF|DHL|DLL|ICG|ASYNC)")
FLOP = re.compile(r"^DFFHQNx\d+_ASAP7_75t_[RLS]$")


def fail(message):
    print(f"eq_cut: {message}", file=sys.stderr)
    sys.exit(1)


def bare(name):
    name = name.strip()
    return name[1:].rstrip() if name.startswith("\\") else name


def spell(name):
    return name if re.fullmatch(r"[A-Za-z_][\w$]*", name) else "\\" + name + " "


def read_ladder(path):
    fates = {}
    with open(path) as ladder:
        for line in ladder:
            fields = line.rstrip("\n").split("\t")
            if line.startswith("#") or len(fields) < 6 or fields[0] in ("stage", "array"):
                continue
            if fields[0] in fates:
                fail(f"{fields[0]} is named twice in {path}")
            fates[fields[0]] = fields
    if not fates:
        fail(f"no register fates in {path}")
    return fates


def q_bits(expression, widths):
    """Names of the bits that a Q connection drives, lowest first, as the record names them."""
    items = expression.strip()
    if items.startswith("{"):
        items = [item.strip() for item in items.strip("{} \n").split(",")]
        items.reverse()
    else:
        items = [items]
    bits = []
    for item in items:
        match = re.fullmatch(r"(\\\S+|[A-Za-z_][\w$]*)\s*(?:\[(\d+)(?::(\d+))?\])?", item)
        if match is None:
            fail(f"register output {item} is not a wire or a part of one")
        wire = bare(match.group(1))
        if wire not in widths:
            fail(f"register output {wire} is not declared")
        if match.group(2) is None:
            span = widths[wire]
            if span is None:
                bits.append((wire, None))
                continue
            msb, lsb = span
        else:
            msb = int(match.group(2))
            lsb = int(match.group(3)) if match.group(3) is not None else msb
        bits.extend((wire, bit) for bit in range(lsb, msb + 1))
    return bits


def bit_name(wire, bit):
    return wire if bit is None else f"{wire}[{bit}]"


def bit_spelling(wire, bit):
    return spell(wire) if bit is None else f"{spell(wire)}[{bit}]"


def add_ports(text, top, ports, declarations, body):
    head = re.search(r"^module\s+" + re.escape(top) + r"\s*\((.*?)\);", text, re.S | re.M)
    if head is None:
        fail(f"module {top} not found")
    names = "".join(f", {name}" for _, name in ports)
    lines = "".join(f"\n  {direction} {name};" for direction, name in ports)
    lines += "".join("\n" + line for line in declarations)
    end = text.index("\nendmodule", head.end())
    return (text[:head.end(1)] + names + text[head.end(1):head.end()] + lines + text[head.end():end]
            + "\n" + "\n".join(body) + text[end:])


def main():
    if len(sys.argv) not in (7, 9):
        fail("usage: eq_cut.py LADDER REFERENCE NETLIST TOP GOLDEN_OUT CANDIDATE_OUT [STAGES STAGES_OUT]")
    ladder, reference_path, netlist_path, top, golden_path, candidate_path = sys.argv[1:7]
    fates = read_ladder(ladder)
    kept = sorted(source for source, fields in fates.items() if fields[1] == "kept")
    others = sorted(source for source, fields in fates.items() if fields[1] != "kept")
    index = {source: number for number, source in enumerate(kept)}
    label = {source: number for number, source in enumerate(others)}
    instance_of = {fates[source][2]: source for source in kept}
    for source in others:
        fields = fates[source]
        if fields[1] == "merged" and fields[5] not in index:
            fail(f"{source} is merged into {fields[5]}, which is not kept")
        if not (fields[1] == "merged" or fields[1] == "removed" and fields[5] in ("constant 0", "constant 1", "unused")):
            fail(f"unknown fate '{fields[1]} {fields[5]}' of {source}")

    # RELATION
    # A kept bit becomes an input eq_q_K read as the register and an output eq_d_K with its next
    # value. A merged bit is read as its partner, a constant bit as the constant, and each
    # compares its next value with that of the partner or the constant (eq_m_N, eq_c_N). An
    # unused bit is read from an input eq_u_N that the netlist leaves open. Equal outputs for
    # every input then show that this relation holds from any state of the netlist and survives
    # every clock edge, so the netlist acts as the reference started in the related state. A
    # wrong record makes the comparison fail, never pass.

    # PORTS
    # Every design gets the same ports, so that eqcheck can also read the stages as hints.
    ports = [("input", f"eq_q_{number}") for number in range(len(kept))]
    ports += [("output", f"eq_d_{number}") for number in range(len(kept))]
    for source in others:
        kind = {"merged": "m", "constant 0": "c", "constant 1": "c", "unused": "u"}[
            "merged" if fates[source][1] == "merged" else fates[source][5]]
        ports.append(("input" if kind == "u" else "output", f"eq_{kind}_{label[source]}"))

    def missing_registers(present, body):
        """Drive the outputs of record bits that a design has no register for."""
        for source in others:
            if source in present:
                continue
            fields = fates[source]
            if fields[1] == "merged":
                body.append(f"  assign eq_m_{label[source]} = eq_d_{index[fields[5]]};")
            elif fields[5] != "unused":
                body.append(f"  assign eq_c_{label[source]} = 1'b{fields[5][-1]};")

    def cut_words(text, every_bit):
        """Cut the $dff cells of a reference or of a stage of synthesis."""
        widths = {}
        for msb, lsb, name in DECLARATION.findall(text):
            widths[bare(name)] = (int(msb), int(lsb)) if msb else None
        lines, body = [], []
        seen = set()

        def cut(match):
            if "CLK_POLARITY(1'h1)" not in match.group("params").replace(" ", ""):
                fail(f"register {match.group('name')} is not clocked on the rising edge")
            bits = q_bits(match.group("q"), widths)
            next_wire = f"eq_next_{len(lines)}"
            lines.append(f"  wire [{len(bits) - 1}:0] {next_wire};")
            body.append(f"  assign {next_wire} = {match.group('d')};")
            for position, (wire, bit) in enumerate(bits):
                source = bit_name(wire, bit)
                if source not in fates:
                    fail(f"register bit {source} is missing from the record")
                if source in seen:
                    fail(f"register bit {source} is driven twice")
                seen.add(source)
                fields = fates[source]
                target = bit_spelling(wire, bit)
                next_bit = f"{next_wire}[{position}]"
                if fields[1] == "kept":
                    body.append(f"  assign {target} = eq_q_{index[source]};")
                    body.append(f"  assign eq_d_{index[source]} = {next_bit};")
                elif fields[1] == "merged":
                    body.append(f"  assign {target} = eq_q_{index[fields[5]]};")
                    body.append(f"  assign eq_m_{label[source]} = {next_bit};")
                elif fields[5] == "unused":
                    body.append(f"  assign {target} = eq_u_{label[source]};")
                else:
                    body.append(f"  assign {target} = 1'b{fields[5][-1]};")
                    body.append(f"  assign eq_c_{label[source]} = {next_bit};")
            return ""

        text = REFERENCE_DFF.sub(cut, text)
        if re.search(r"\\\$(a|s|al|d)?dff|\\\$(dlatch|sr|mem|ff)", text):
            fail("a register or memory cell other than $dff is left")
        if not set(kept) <= seen:
            fail(f"{len(set(kept) - seen)} kept bits of the record are no registers here")
        if every_bit and seen != set(fates):
            fail(f"{len(set(fates) - seen)} bits of the record are no registers of the reference")
        missing_registers(seen, body)
        return add_ports(text, top, ports, lines, body)

    # REFERENCE
    with open(reference_path) as handle:
        golden = cut_words(handle.read(), True)

    # NETLIST
    lines = [f"  wire eq_next_{number};" for number in range(len(kept))]
    body = []
    found = set()

    def cut_netlist(match):
        cell, name = match.group("cell"), bare(match.group("name"))
        if not SEQUENTIAL.match(cell):
            return match.group(0)
        if not FLOP.match(cell):
            fail(f"sequential cell {cell} ({name}) is not handled")
        if name not in instance_of:
            fail(f"flip-flop {name} of the netlist is not kept in the record")
        fields = fates[instance_of[name]]
        pins = dict((pin, net) for pin, net in PIN.findall(match.group("pins")))
        if set(pins) != {"QN", "CLK", "D"} or fields[3] != "QN":
            fail(f"flip-flop {name} has pins {sorted(pins)}, record pin {fields[3]}")
        number = index[instance_of[name]]
        found.add(name)
        # The record's 'inverted' means QN carries the complement of the register.
        if fields[4] == "inverted":
            body.append(f"  assign {pins['QN']} = ~eq_q_{number};")
            body.append(f"  assign eq_next_{number} = {pins['D']};")
        elif fields[4] == "same":
            body.append(f"  assign {pins['QN']} = eq_q_{number};")
            body.append(f"  assign eq_next_{number} = ~{pins['D']};")
        else:
            fail(f"unknown polarity {fields[4]} of {name}")
        body.append(f"  assign eq_d_{number} = eq_next_{number};")
        return ""

    with open(netlist_path) as handle:
        candidate = INSTANCE.sub(cut_netlist, handle.read())
    if len(found) != len(kept):
        fail(f"{len(kept) - len(found)} kept registers of the record have no flip-flop in the netlist")
    missing_registers(set(), body)
    candidate = add_ports(candidate, top, ports, lines, body)

    with open(golden_path, "w") as handle:
        handle.write(golden)
    with open(candidate_path, "w") as handle:
        handle.write(candidate)
    counts = collections.Counter(fates[source][1] if fates[source][1] == "merged" else fates[source][5]
                                 for source in others)
    print(f"registers: {len(kept)} kept, {counts['merged']} merged, "
          f"{counts['constant 0'] + counts['constant 1']} constant, {counts['unused']} unused")

    # STAGES
    # The stages of synthesis that hold only plain $dff cells are cut the same way and listed
    # in a ladder of their own, for eqcheck to read as hints.
    if len(sys.argv) == 9:
        stages, stages_out = sys.argv[7:9]
        os.makedirs(stages_out, exist_ok=True)
        kept_lines = []
        with open(os.path.join(stages, "ladder.txt")) as handle:
            for line in handle:
                fields = line.rstrip("\n").split("\t")
                if fields[0] == "stage":
                    with open(os.path.join(stages, fields[2])) as stage:
                        text = stage.read()
                    if set(re.findall(r"\\\$(\w*(?:dff|dlatch|mem|_ff)\w*)", text)) - {"dff"}:
                        continue
                    try:
                        text = cut_words(text, False)
                    except SystemExit:
                        print(f"stage {fields[1]} left out")
                        continue
                    with open(os.path.join(stages_out, fields[2]), "w") as stage:
                        stage.write(text)
                elif fields[0] == "array":
                    continue
                kept_lines.append(line)
        with open(os.path.join(stages_out, "ladder.txt"), "w") as handle:
            handle.writelines(kept_lines)
        hints = os.path.join(stages, "hints.lec")
        if os.path.exists(hints):
            shutil.copy(hints, stages_out)
        print(f"stages: {sum(1 for line in kept_lines if line.startswith('stage'))} cut")


if __name__ == "__main__":
    main()
