#!/usr/bin/env python3
# picks a unit's netlist by the parameter that bnc_top sets on its instance;
# each netlist is renamed <unit>_<parameter><value>, and a value whose netlist
# is not run keeps the RTL, renamed <unit>_rtl
import argparse
import re
import sys
from pathlib import Path

NETLIST_PORT = re.compile(r"^\s*(input|output)\s*(\[(\d+):(\d+)\])?\s*([A-Za-z_][A-Za-z0-9_$]*)\s*;")


def copy_netlist(path, unit, name, output):
    ports = []
    inside = False
    found = False
    with open(path) as netlist, open(output, "w") as copy:
        for line in netlist:
            if line.startswith("module "):
                inside = line.startswith(f"module {unit}(")
                if inside:
                    line = line.replace(f"module {unit}(", f"module {name}(", 1)
                    found = True
            copy.write(line)
            match = NETLIST_PORT.match(line) if inside else None
            if match:
                width = int(match.group(3)) - int(match.group(4)) + 1 if match.group(2) else 1
                ports.append((match.group(1), match.group(5), width))
    if not found or not ports:
        sys.exit(f"{path}: no ports of module {unit}")
    return ports


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("parameter")
    parser.add_argument("rtl")
    parser.add_argument("outdir")
    parser.add_argument("netlists", nargs="+", help="<value>=<netlist> or <value>=rtl")
    args = parser.parse_args()
    unit = args.unit
    outdir = Path(args.outdir)

    # every netlist must have the ports of the first, in the same order
    values = []
    files = []
    ports = None
    for item in args.netlists:
        value, path = item.split("=", 1)
        if not re.fullmatch(r"\d+", value):
            sys.exit(f"{unit}: {args.parameter} value {value} is not a number")
        if path == "rtl":
            values.append((value, f"{unit}_rtl"))
            continue
        name = f"{unit}_{args.parameter.lower()}{value}"
        these = copy_netlist(path, unit, name, outdir / f"{name}.v")
        if ports is None:
            ports = these
            first = value
        elif these != ports:
            sys.exit(f"{path}: ports differ from those of the {args.parameter} {first} netlist")
        values.append((value, name))
        files.append(outdir / f"{name}.v")
    if ports is None:
        sys.exit(f"{unit}: no netlist named")

    if any(name == f"{unit}_rtl" for _, name in values):
        text = Path(args.rtl).read_text()
        renamed, count = re.subn(rf"^module {unit}\b", f"module {unit}_rtl", text, flags=re.MULTILINE)
        if count != 1:
            sys.exit(f"{args.rtl}: no single module {unit}")
        (outdir / f"{unit}_rtl.sv").write_text(renamed)
        files.append(outdir / f"{unit}_rtl.sv")

    lines = [f"module {unit}", "#(", f"    parameter int {args.parameter} = {values[0][0]}", ")", "("]
    declarations = []
    for direction, name, width in ports:
        kind = "input" if direction == "input" else "output"
        declarations.append(f"    {kind} wire [{width - 1}:0] {name}")
    lines.append(",\n".join(declarations))
    lines.append(");")
    lines.append("")
    connections = ",\n".join(f"        .{name}({name})" for _, name, _ in ports)
    for index, (value, name) in enumerate(values):
        keyword = "if" if index == 0 else "end else if"
        lines.append(f"  {keyword} ({args.parameter} == {value}) begin : g_{args.parameter.lower()}{value}")
        if name == f"{unit}_rtl":
            lines.append(f"    {name} #(")
            lines.append(f"        .{args.parameter}({value})")
            lines.append("    ) u_rtl (")
        else:
            lines.append(f"    {name} u_netlist (")
        lines.append(connections)
        lines.append("    );")

    # a value that the table does not name has neither netlist nor RTL
    lines.append("  end else begin : g_missing")
    lines.append("    initial begin")
    lines.append(f'      $fatal(1, "no netlist or RTL of {unit} for {args.parameter} %0d", {args.parameter});')
    lines.append("    end")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    (outdir / f"{unit}_wrapper.sv").write_text("\n".join(lines) + "\n")
    files.append(outdir / f"{unit}_wrapper.sv")
    (outdir / f"{unit}_files.f").write_text("".join(f"{path}\n" for path in files))


if __name__ == "__main__":
    main()
