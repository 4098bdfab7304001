#!/usr/bin/env python3
# ports come from the netlist, struct types from the unit's RTL port list
import argparse
import re
import sys
from pathlib import Path

NETLIST_PORT = re.compile(r"^\s*(input|output|inout)\s*(\[(\d+):(\d+)\])?\s*([A-Za-z_][A-Za-z0-9_$]*)\s*;")
RTL_PORT = re.compile(r"^\s*(input|output)\s+(.*?)\s*([A-Za-z_][A-Za-z0-9_]*)\s*,?\s*(//.*)?$")


def netlist_ports(path, unit):
    ports = []
    inside = False
    with open(path) as netlist:
        for line in netlist:
            if line.startswith("module "):
                inside = line.startswith(f"module {unit}(")
                continue
            if inside and line.startswith("endmodule"):
                break
            match = NETLIST_PORT.match(line) if inside else None
            if match:
                width = int(match.group(3)) - int(match.group(4)) + 1 if match.group(2) else 1
                if match.group(2) and int(match.group(4)) != 0:
                    sys.exit(f"{path}: port {match.group(5)} does not end at bit 0")
                ports.append((match.group(1), match.group(5), width))
    if not ports:
        sys.exit(f"{path}: no ports of module {unit}")
    return ports


def rtl_types(path, unit):
    types = {}
    inside = False
    with open(path) as rtl:
        for line in rtl:
            if re.match(rf"^module\s+{unit}\b", line):
                inside = True
                continue
            if inside and re.match(r"^\s*\);", line):
                break
            match = RTL_PORT.match(line) if inside else None
            if match:
                types[match.group(3)] = match.group(2)
    return types


def control_outputs(path, unit):
    checks = None
    with open(path) as table:
        for line in table:
            words = line.split("#")[0].split()
            if words and words[0] == unit:
                checks = (checks or []) + words[1:]
    if checks is None:
        sys.exit(f"{path}: no line for {unit}")
    return [] if checks == ["none"] else checks


def idle_inputs(path, unit):
    values = {}
    if path:
        with open(path) as table:
            for line in table:
                words = line.split("#")[0].split()
                if words and words[0] == unit:
                    for word in words[1:]:
                        name, _, value = word.partition("=")
                        values[name] = value
    return values


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("netlist")
    parser.add_argument("rtl")
    parser.add_argument("table")
    parser.add_argument("output")
    parser.add_argument("--idle", help="inputs that idle at a value other than zero")
    args = parser.parse_args()

    ports = netlist_ports(args.netlist, args.unit)
    types = rtl_types(args.rtl, args.unit)
    checks = control_outputs(args.table, args.unit)
    idle = idle_inputs(args.idle, args.unit)
    widths = {name: width for _, name, width in ports}
    outputs = {name for direction, name, _ in ports if direction == "output"}
    if "i_clk" not in widths or "i_rst_n" not in widths:
        sys.exit(f"{args.netlist}: no i_clk or i_rst_n")

    lines = ["`timescale 1ns / 10ps", "module tb_reset_x;",
             "  import bnc_pkg::*;", "  import bnc_front_pkg::*;", "  import bnc_weights_pkg::*;",
             "  import bnc_detect_pkg::*;", "  import bnc_decode_pkg::*;", "  import bnc_ldpc_pkg::*;",
             "  import bnc_remap_pkg::*;", "  import bnc_rr_pkg::*;", "",
             "  int reset_cycles;", "  int check_cycles;", "  int unknown_count;", "  int cycle;", "  bit trace;", "",
             "  logic i_clk;", "  logic i_rst_n;"]

    # idle and known inputs
    for direction, name, width in ports:
        if name in ("i_clk", "i_rst_n"):
            continue
        if direction == "input":
            lines.append(f"  logic [{width - 1}:0] {name} = {idle.pop(name, chr(39) + '0')};")
        else:
            lines.append(f"  wire [{width - 1}:0] {name};")
    if idle:
        sys.exit(f"{args.idle}: {args.unit} has no input {' '.join(sorted(idle))}")
    lines.append("")
    connections = [f"      .{name}({name})" for _, name, _ in ports]
    lines.append(f"  {args.unit} u_unit (")
    lines.append(",\n".join(connections))
    lines.append("  );")
    lines.append("")

    # typed views of struct outputs
    expressions = []
    typed = set()
    for check in checks:
        early = check.startswith("port:")
        check = check.removeprefix("port:")
        match = re.match(r"^([A-Za-z_][A-Za-z0-9_]*)(.*)$", check)
        port, select = match.group(1), match.group(2)
        if port not in outputs:
            sys.exit(f"{args.table}: {args.unit} has no output {port}")
        if not select:
            expressions.append((check, early, port))
            continue
        if port not in types:
            sys.exit(f"{args.rtl}: no RTL type of {port}")
        if port not in typed:
            lines.append(f"  {types[port]} typed_{port};")
            lines.append(f"  assign typed_{port} = {port};")
            typed.add(port)
        if select.startswith("[*]"):
            expressions.append((check, early, f"typed_{port}[index]{select[3:]}"))
        else:
            expressions.append((check, early, f"typed_{port}{select}"))
    lines.append("")

    lines.append("  always #1.302 i_clk = ~i_clk;")
    lines.append("")
    # Every unit registers i_rst_n once, so its registers take reset one edge
    # after the first edge with i_rst_n low. A block port (port: in the table)
    # must already be known after that first edge.
    lines.append("  task automatic check_outputs();")
    lines.append("    bit reset_taken;")
    lines.append("    reset_taken = cycle > 1 - reset_cycles;")
    for check, early, expression in expressions:
        if not early:
            lines.append("    if (reset_taken) begin")
        if "[index]" in expression:
            port = check.split("[")[0]
            lines.append(f"    for (int index = 0; index < $size(typed_{port}); index++) begin")
            lines.append(f'      if (trace) $display("V cycle %0d {check} index %0d value %b", cycle, index, {expression});')
            lines.append(f"      if ($isunknown({expression})) begin")
            lines.append("        unknown_count++;")
            lines.append(f'        $display("X cycle %0d {check} index %0d value %b", cycle, index, {expression});')
            lines.append("      end")
            lines.append("    end")
        else:
            lines.append(f'    if (trace) $display("V cycle %0d {check} value %b", cycle, {expression});')
            lines.append(f"    if ($isunknown({expression})) begin")
            lines.append("      unknown_count++;")
            lines.append(f'      $display("X cycle %0d {check} value %b", cycle, {expression});')
            lines.append("    end")
        if not early:
            lines.append("    end")
    lines.append("  endtask")
    lines.append("")

    # reset from X, then the outputs after every rising edge
    lines += [
        "  initial begin",
        "    if (!$value$plusargs(\"reset_cycles=%d\", reset_cycles)) reset_cycles = 1;",
        "    if (!$value$plusargs(\"check_cycles=%d\", check_cycles)) check_cycles = 256;",
        "    trace = $test$plusargs(\"trace\");",
        "    unknown_count = 0;",
        "    i_clk = 1'b0;",
        "    i_rst_n = 1'b0;",
        "    #1;",
        "    if (trace) begin",
    ] + [f'      $display("R {name} %h", {name});' for direction, name, _ in ports if direction == "output"] + [
        "    end",
        "    for (cycle = 1 - reset_cycles; cycle <= check_cycles; cycle++) begin",
        "      @(posedge i_clk);",
        "      #0.1;",
        "      if (cycle == 0) i_rst_n = 1'b1;",
        "      @(negedge i_clk);",
        "      check_outputs();",
        "    end",
        f'    $display("checked {len(expressions)} control outputs of {args.unit} for %0d cycles '
        'after %0d cycles of reset", check_cycles + reset_cycles, reset_cycles);',
        "    if (unknown_count != 0) begin",
        f'      $display("FAIL {args.unit}: %0d unknown values", unknown_count);',
        "      $fatal(1);",
        "    end",
        f'    $display("PASS {args.unit}");',
        "    $finish;",
        "  end",
        "",
        "endmodule",
    ]
    Path(args.output).write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
