#!/usr/bin/env python3
"""Netlist and RTL of one top side by side, picked per instance by the parameter Gate."""
import argparse
import re
import sys

PREFIX = "gate_"


def renamed(name):
    if name.startswith("\\"):
        return "\\" + PREFIX + name[1:]
    return PREFIX + name


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--rtl-top", required=True, help="RTL source of the top module")
    parser.add_argument("--out", required=True, help="folder of the three written files")
    arguments = parser.parse_args()

    with open(arguments.netlist) as netlist:
        lines = netlist.readlines()

    # module names defined in the netlist
    declaration = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(?")
    modules = set()
    for line in lines:
        match = declaration.match(line)
        if match:
            modules.add(match.group(1))
    if arguments.top not in modules:
        sys.exit(f"{arguments.top} is not defined in {arguments.netlist}")

    # renamed declarations and instances, and the ports of the top
    instance = re.compile(r"^(\s+)(\\\S+|[A-Za-z_][\w$]*)(\s+)")
    port = re.compile(r"^\s*(input|output)\s+(\[[^\]]+\]\s+)?(\\\S+|\w+)\s*;")
    ports = []
    inside_top = False
    with open(f"{arguments.out}/{PREFIX}netlist.v", "w") as out:
        for line in lines:
            match = declaration.match(line)
            if match:
                inside_top = match.group(1) == arguments.top
                line = line.replace(match.group(1), renamed(match.group(1)), 1)
            elif line.startswith("endmodule"):
                inside_top = False
            else:
                match = instance.match(line)
                if match and match.group(2) in modules:
                    line = match.group(1) + renamed(match.group(2)) + match.group(3) + line[match.end():]
                elif inside_top:
                    match = port.match(line)
                    if match:
                        ports.append((match.group(1), (match.group(2) or "").strip(), match.group(3)))
            out.write(line)
    if not ports:
        sys.exit(f"no ports of {arguments.top} found")

    # the RTL top under its own name
    with open(arguments.rtl_top) as rtl:
        source = rtl.read()
    source, count = re.subn(rf"^module\s+{arguments.top}\b", f"module {arguments.top}_rtl",
                            source, count=1, flags=re.M)
    if count != 1:
        sys.exit(f"no module {arguments.top} in {arguments.rtl_top}")
    with open(f"{arguments.out}/{arguments.top}_rtl.sv", "w") as out:
        out.write(source)

    # the wrapper
    declarations = ",\n".join(
        f"    {direction} wire {width + ' ' if width else ''}{name}" for direction, width, name in ports)
    connections = ",\n".join(f"        .{name}({name})" for _, _, name in ports)
    with open(f"{arguments.out}/{arguments.top}_pick.sv", "w") as out:
        out.write(f"module {arguments.top} #(\n    parameter bit Gate = 1'b0\n) (\n{declarations}\n);\n")
        out.write(f"  if (Gate) begin : g_gate\n    {renamed(arguments.top)} u_dut (\n{connections}\n    );\n")
        out.write(f"  end else begin : g_rtl\n    {arguments.top}_rtl u_dut (\n{connections}\n    );\n")
        out.write("  end\nendmodule\n")
    print(f"{arguments.top}: {len(modules)} netlist modules renamed, {len(ports)} ports in the wrapper")


if __name__ == "__main__":
    main()
