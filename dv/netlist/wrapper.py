#!/usr/bin/env python3
# wraps a netlist whose internal registers the testbench reads, exposing them
# under their RTL names and types; the netlist is renamed <unit>_netlist
import argparse
import re
import sys
from pathlib import Path

NETLIST_PORT = re.compile(r"^\s*(input|output)\s*(\[(\d+):(\d+)\])?\s*([A-Za-z_][A-Za-z0-9_$]*)\s*;")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("netlist")
    parser.add_argument("table")
    parser.add_argument("outdir")
    args = parser.parse_args()
    unit = args.unit
    outdir = Path(args.outdir)

    signals = []
    with open(args.table) as table:
        for line in table:
            words = line.split("#")[0].split()
            if words and words[0] == unit:
                signals.append((words[1], words[2]))

    ports = []
    bits = {}
    flops = {}
    inside = False
    renamed = outdir / f"{unit}_netlist.v"
    with open(args.netlist) as netlist, open(renamed, "w") as copy:
        for line in netlist:
            if line.startswith("module "):
                inside = line.startswith(f"module {unit}(")
                if inside:
                    line = line.replace(f"module {unit}(", f"module {unit}_netlist(", 1)
            copy.write(line)
            if not inside:
                continue
            match = NETLIST_PORT.match(line)
            if match:
                width = int(match.group(3)) - int(match.group(4)) + 1 if match.group(2) else 1
                ports.append((match.group(1), match.group(5), width))
                continue
            match = re.match(r"^\s*wire \\(\S+?)(\[(\d+)\])? ;", line)
            if match:
                bits.setdefault(match.group(1), set()).add(int(match.group(3)) if match.group(2) else None)
                continue

            # a register whose output net took a port's name keeps its name on the flip-flop
            match = re.match(r"^\s*(DFF\w+) \\(\S+?)(\[(\d+)\])?(\$\S*)\s+\(", line)
            if match:
                index = int(match.group(4)) if match.group(3) else None
                flops.setdefault(match.group(2), {})[index] = (match.group(1), match.group(2) + (match.group(3) or "") + match.group(5))

    lines = [f"module {unit}", "("]
    declarations = []
    for direction, name, width in ports:
        kind = "input" if direction == "input" else "output"
        declarations.append(f"    {kind} wire [{width - 1}:0] {name}")
    lines.append(",\n".join(declarations))
    lines.append(");")
    lines.append("")
    lines.append(f"  {unit}_netlist u_netlist (")
    lines.append(",\n".join(f"      .{name}({name})" for _, name, _ in ports))
    lines.append("  );")
    for path, type_name in signals:
        if path in bits:
            found = bits[path]
            bit = {index: f"u_netlist.\\{path}" + (f"[{index}] " if index is not None else " ") for index in found}
        elif path in flops:
            found = set(flops[path])
            bit = {}
            for index, (cell, name) in flops[path].items():
                bit[index] = f"u_netlist.\\{name} .Q" if cell.startswith("DFFHQx") else f"~u_netlist.\\{name} .QN"
        else:
            sys.exit(f"{args.netlist}: no net or flip-flop {path} in {unit}")
        if found == {None}:
            value = bit[None]
        else:
            top = max(index for index in found if index is not None)
            if found != set(range(top + 1)):
                sys.exit(f"{args.netlist}: {path} lacks bits {sorted(set(range(top + 1)) - found)}")
            value = "{" + ", ".join(bit[index] for index in range(top, -1, -1)) + "}"
        scopes = path.split(".")
        lines.append("")
        for depth, scope in enumerate(scopes[:-1]):
            lines.append("  " * (depth + 1) + f"if (1) begin : {scope}")
        indent = "  " * len(scopes)
        lines.append(f"{indent}{type_name} {scopes[-1]};")
        lines.append(f"{indent}assign {scopes[-1]} = {value};")
        for depth in range(len(scopes) - 2, -1, -1):
            lines.append("  " * (depth + 1) + "end")
    lines.append("")
    lines.append("endmodule")
    (outdir / f"{unit}_wrapper.sv").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
