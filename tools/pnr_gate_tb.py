#!/usr/bin/env python3
import re
import sys

RESET_CYCLES = 16
CHECK_CYCLES = 8


def top_body(netlist, top):
    text = open(netlist).read()
    body = re.search(rf"^module {re.escape(top)}\s*\(.*?\);(.*?)^endmodule", text, re.S | re.M)
    if not body:
        sys.exit(f"module {top} not found in {netlist}")
    return body.group(1)


def ports(netlist, top):
    found = []
    for match in re.finditer(r"^\s*(input|output)\s+(\[(\d+):(\d+)\]\s+)?(\w+)\s*;", top_body(netlist, top), re.M):
        width = abs(int(match.group(3)) - int(match.group(4))) + 1 if match.group(2) else 1
        found.append((match.group(1), width, match.group(5)))
    if not found:
        sys.exit(f"no ports of {top} in {netlist}")
    return found


def declarations(port_list):
    lines = []
    for direction, width, name in port_list:
        kind = "reg" if direction == "input" else "wire"
        vector = f"[{width - 1}:0] " if width > 1 else ""
        lines.append(f"  {kind} {vector}{name};")
    return lines


def check_payload_names(port_list, top, payload_names):
    one_bit = {name for direction, width, name in port_list if direction == "output" and width == 1}
    strays = sorted(payload_names - one_bit)
    if strays:
        sys.exit(f"payload names that are no one-bit output of {top}: {' '.join(strays)}")


def reset_bench(netlist, top, payload_names):
    port_list = ports(netlist, top)
    check_payload_names(port_list, top, payload_names)
    names = [name for _, _, name in port_list]
    if "clk" not in names or "rst_n" not in names:
        sys.exit(f"{top} needs the ports clk and rst_n")

    lines = ["`timescale 1ns / 1ps", "module tb_reset;", ""]
    lines += declarations(port_list)
    lines += ["", f"  {top} dut ("]
    lines += [f"      .{name}({name})," for name in names[:-1]]
    lines += [f"      .{names[-1]}({names[-1]})", "  );", ""]

    inputs = [name for direction, _, name in port_list if direction == "input" and name != "clk"]

    # A one-bit output is a control unless the unit's payload list names it. Buses are payload.
    controls = [name for direction, width, name in port_list
                if direction == "output" and width == 1 and name not in payload_names]
    payload_outputs = [name for direction, width, name in port_list
                       if direction == "output" and (width > 1 or name in payload_names)]

    lines += ["  integer unknown_controls;", "  integer unknown_payload;", "", "  initial begin"]
    lines.append("    clk = 1'b0;")
    lines += [f"    {name} = '0;" for name in inputs]
    lines += ["    forever #1 clk = !clk;", "  end", ""]

    lines += ["  task automatic sample(input integer cycle);", "    begin"]
    for name in controls:
        lines += [f"      if ($isunknown({name})) begin",
                  f"        $display(\"unknown control output {name} at cycle %0d after reset\", cycle);",
                  "        unknown_controls = unknown_controls + 1;", "      end"]
    for name in payload_outputs:
        lines += [f"      if ($isunknown({name})) begin",
                  f"        $display(\"note: payload output {name} holds unknown bits at cycle %0d\", cycle);",
                  "        unknown_payload = unknown_payload + 1;", "      end"]
    lines += ["    end", "  endtask", ""]

    lines += ["  initial begin", "    unknown_controls = 0;", "    unknown_payload = 0;",
              f"    repeat ({RESET_CYCLES}) @(posedge clk);", "    @(negedge clk);", "    rst_n = 1'b1;",
              "    @(posedge clk);", "    @(negedge clk);", "    sample(1);",
              f"    repeat ({CHECK_CYCLES}) @(posedge clk);", "    @(negedge clk);",
              f"    sample({CHECK_CYCLES + 1});",
              f"    $display(\"one-bit payload: {' '.join(sorted(payload_names)) or 'none'}\");",
              f"    $display(\"{len(controls)} control outputs, {len(payload_outputs)} payload outputs, %0d unknown controls, %0d unknown payload\",",
              "             unknown_controls, unknown_payload);",
              "    if (unknown_controls == 0) $display(\"TEST PASSED\");",
              "    else $error(\"control outputs unknown after reset\");", "    $finish;", "  end", "",
              "endmodule"]
    print("\n".join(lines))


def wrapper_header(top, values, port_list):
    # The netlist was built for these parameter values alone, so any other stops the run.
    if values:
        lines = [f"module {top} #("]
        lines += [f"    parameter {name} = {value}," for name, value in values[:-1]]
        lines += [f"    parameter {values[-1][0]} = {values[-1][1]}", ") ("]
    else:
        lines = [f"module {top} ("]
    declarations = []
    for direction, width, name in port_list:
        vector = f"[{width - 1}:0] " if width > 1 else ""
        declarations.append(f"    {direction} wire {vector}{name}")
    lines.append(",\n".join(declarations))
    lines += [");", ""]
    for name, value in values:
        lines += ["  initial begin", f"    if ({name} != {value}) begin",
                  f"      $fatal(1, \"netlist of {top} is built for {name} = {value}\");", "    end",
                  "  end", ""]
    return lines


def shim(netlist, top, params):
    port_list = ports(netlist, top)
    values = [param.split("=", 1) for param in params]
    lines = wrapper_header(top, values, port_list)

    lines += [f"  {top}_gates gates ("]
    lines.append(",\n".join(f"      .{name}({name})" for _, _, name in port_list))
    lines += ["  );", "", "endmodule"]
    print("\n".join(lines))


def strobe_of(name, width, outputs, payload_names):
    # A bus rides beside the longest-prefix strobe ending in "valid" (ing_valid for ing_frame).
    # A one-bit output is a control unless it is named as payload.
    if name.endswith("valid") or (width == 1 and name not in payload_names):
        return None
    for cut in range(len(name) - 1, 0, -1):
        if f"{name[:cut]}valid" in outputs:
            return f"{name[:cut]}valid"
    return None


def lockstep(netlist, top, arguments):
    params = [argument for argument in arguments if "=" in argument]
    payload_names = {argument for argument in arguments if "=" not in argument}
    port_list = ports(netlist, top)
    check_payload_names(port_list, top, payload_names)
    names = [name for _, _, name in port_list]
    if "clk" not in names or "rst_n" not in names:
        sys.exit(f"{top} needs the ports clk and rst_n")
    values = [param.split("=", 1) for param in params]
    outputs = {name for direction, _, name in port_list if direction == "output"}

    lines = wrapper_header(top, values, port_list)

    # The RTL drives the design, and the netlist runs beside it on the same inputs.
    for direction, width, name in port_list:
        if direction == "output":
            vector = f"[{width - 1}:0] " if width > 1 else ""
            lines.append(f"  wire {vector}gates_{name};")
    lines.append("")
    if values:
        lines.append(f"  {top}_rtl #(")
        lines.append(",\n".join(f"      .{name}({name})" for name, _ in values))
        lines.append("  ) rtl (")
    else:
        lines.append(f"  {top}_rtl rtl (")
    lines.append(",\n".join(f"      .{name}({name})" for name in names))
    lines += ["  );", "", f"  {top}_gates gates ("]
    lines.append(",\n".join(f"      .{name}(gates_{name})" if name in outputs else f"      .{name}({name})"
                            for name in names))
    lines += ["  );", ""]

    # Outputs without a strobe are compared every cycle, payload only while its strobe is high.
    # Payload that differs while its strobe is low is counted apart and does not fail.
    lines += ["  localparam SHOWN = 20;", "", "  integer cycle = 0;", "  integer checked = 0;", "  integer control_mismatches = 0;",
              "  integer payload_mismatches = 0;", "  integer idle_mismatches = 0;",
              "  integer rtl_unknown = 0;", "  integer last_control = -1;", "  integer last_payload = -1;",
              "  reg reset_seen = 1'b0;", "",
              "  always @(posedge clk) begin", "    cycle <= cycle + 1;",
              "    if (rst_n === 1'b0) reset_seen <= 1'b1;", "  end", ""]
    lines += ["  always @(negedge clk) begin", "    if (reset_seen && rst_n === 1'b1) begin",
              "      checked = checked + 1;"]
    for direction, width, name in port_list:
        if direction != "output":
            continue
        strobe = strobe_of(name, width, outputs, payload_names)
        lines.append(f"      if ({name} !== gates_{name}) begin")
        lines.append(f"        if ($isunknown({name})) rtl_unknown = rtl_unknown + 1;")
        if strobe:
            lines += [f"        else if ({strobe} !== 1'b1) begin",
                      "          idle_mismatches = idle_mismatches + 1;",
                      "          if (idle_mismatches <= SHOWN)",
                      f"            $display(\"LOCKSTEP idle payload %m.{name} cycle %0d: rtl %h netlist %h ({strobe} low)\",",
                      f"                     cycle, {name}, gates_{name});",
                      "        end else begin",
                      "          payload_mismatches = payload_mismatches + 1;",
                      "          last_payload = cycle;",
                      "          if (payload_mismatches <= SHOWN)",
                      f"            $display(\"LOCKSTEP payload %m.{name} cycle %0d: rtl %h netlist %h\",",
                      f"                     cycle, {name}, gates_{name});",
                      "        end"]
        else:
            lines += ["        else begin",
                      "          control_mismatches = control_mismatches + 1;",
                      "          last_control = cycle;",
                      "          if (control_mismatches <= SHOWN)",
                      f"            $display(\"LOCKSTEP control %m.{name} cycle %0d: rtl %h netlist %h\",",
                      f"                     cycle, {name}, gates_{name});",
                      "        end"]
        lines.append("      end")
    lines += ["    end", "  end", ""]
    lines += ["  final begin",
              "    $display(\"LOCKSTEP %m: %0d cycles compared, %0d control, %0d payload, %0d idle payload mismatches, %0d with the RTL unknown\",",
              "             checked, control_mismatches, payload_mismatches, idle_mismatches, rtl_unknown);",
              "    $display(\"LOCKSTEP %m: last control mismatch at cycle %0d, last payload mismatch at cycle %0d\",",
              "             last_control, last_payload);",
              "    if (checked > 0 && control_mismatches == 0 && payload_mismatches == 0)",
              "      $display(\"LOCKSTEP PASSED\");", "    else $display(\"LOCKSTEP FAILED\");", "  end", ""]
    print("\n".join(lines + ["endmodule"]))


def rate_bench(netlist, top):
    port_list = ports(netlist, top)
    names = [name for _, _, name in port_list]
    if "clk" not in names or "rst_n" not in names:
        sys.exit(f"{top} needs the ports clk and rst_n")
    inputs = [(width, name) for direction, width, name in port_list
              if direction == "input" and name not in ("clk", "rst_n")]

    lines = ["`timescale 1ns / 1ps", "module tb_rate;", ""]
    lines += declarations(port_list)
    lines += ["", f"  {top}_gates dut ("]
    lines.append(",\n".join(f"      .{name}({name})" for name in names))
    lines += ["  );", "", "  integer cycles;", "  integer cycle = 0;", ""]

    lines += ["  initial begin", "    if (!$value$plusargs(\"CYCLES=%d\", cycles)) cycles = 10000;",
              "    clk = 1'b0;", "    rst_n = 1'b0;"]
    lines += [f"    {name} = '0;" for _, name in inputs]
    lines += ["    forever #1 clk = !clk;", "  end", ""]

    # Fresh random inputs every cycle, so the netlist is busy after its reset.
    lines += ["  always @(negedge clk) begin", "    cycle <= cycle + 1;",
              f"    if (cycle == {RESET_CYCLES}) begin", "      rst_n <= 1'b1;",
              "      $display(\"rate: reset done\");", "    end",
              f"    if (cycle == {RESET_CYCLES} + cycles) begin",
              "      $display(\"rate: %0d cycles done\", cycles);", "      $finish;", "    end"]
    for width, name in inputs:
        words = (width + 31) // 32
        value = "$urandom" if words == 1 else "{" + ", ".join(["$urandom"] * words) + "}"
        lines.append(f"    {name} <= {width}'({value});")
    lines += ["  end", "", "endmodule"]
    print("\n".join(lines))


if __name__ == "__main__":
    if len(sys.argv) >= 4 and sys.argv[1] == "reset":
        reset_bench(sys.argv[2], sys.argv[3], set(sys.argv[4:]))
    elif len(sys.argv) >= 4 and sys.argv[1] == "shim":
        shim(sys.argv[2], sys.argv[3], sys.argv[4:])
    elif len(sys.argv) >= 4 and sys.argv[1] == "lockstep":
        lockstep(sys.argv[2], sys.argv[3], sys.argv[4:])
    elif len(sys.argv) == 4 and sys.argv[1] == "rate":
        rate_bench(sys.argv[2], sys.argv[3])
    else:
        sys.exit("usage: pnr_gate_tb.py reset NETLIST TOP [NAME..] | "
                 "shim NETLIST TOP [NAME=VALUE..] | lockstep NETLIST TOP [NAME=VALUE..] [NAME..] | "
                 "rate NETLIST TOP")
