#!/usr/bin/env python3
"""Write the wrappers of one eqcheck job for each module built for a unit.

A kept module of the netlist stands for the unit at one or more places. For
each such module the first place gives the parameters, read from the boxes of
a reference of the top in which the unit is a box. Two wrappers with the same
name and the ports of the netlist module are written: wrapper_ref.sv holds
the RTL module with these parameters, and wrapped_net.v the netlist with the
netlist module below the wrapper. Each writes one line to standard output:
the module of the netlist and the place.
"""

import argparse
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from eq_boxes import MODULE, PORT, base_name, instance_paths, read_hierarchy  # noqa: E402

COMMENT = re.compile(r"^//\s*([A-Za-z_][\w$]*):\s*([A-Za-z_][\w$]*)\s*(#\(.*\))?\s*$")
REF_INSTANCE = re.compile(r"^\s+([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(\s*$")


def port_lines(netlist, module):
    """Header and port declarations of a module of the netlist."""
    header = []
    ports = []
    inside = False
    in_header = False
    with open(netlist) as text:
        for line in text:
            match = MODULE.match(line)
            if match:
                if inside:
                    break
                inside = match.group(1) == module
                in_header = inside
            if not inside:
                continue
            if in_header:
                header.append(line)
                if re.search(r"\);\s*$", line):
                    in_header = False
                continue
            if line.startswith("endmodule"):
                break
            if PORT.match(line):
                ports.append(line)
    if not header:
        sys.exit(f"eq_wrap: no module {module}")
    return header, ports


def port_names(header):
    text = "".join(header)
    inner = text[text.index("(") + 1:text.rindex(")")]
    return [name.strip() for name in inner.split(",") if name.strip()]


def wrapper(name, header, ports, inner, parameters):
    names = port_names(header)
    lines = [f"module {name}({', '.join(names)});\n"]
    lines.extend(ports)
    lines.append(f"  {inner} {parameters}u_unit (\n")
    lines.append(",\n".join(f"    .{port}({port})" for port in names))
    lines.append("\n  );\nendmodule\n")
    return "".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--reference", required=True)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--wrapper", required=True)
    parser.add_argument("--output", required=True)
    args = parser.parse_args()

    _, children = read_hierarchy(args.netlist)
    paths, _ = instance_paths(args.top, children)

    parameters = {}
    with open(args.reference + ".boxes") as boxes:
        for line in boxes:
            match = COMMENT.match(line)
            if match:
                parameters[match.group(1)] = match.group(3) or ""
    ref_at = {}
    with open(args.reference) as reference:
        for line in reference:
            match = REF_INSTANCE.match(line)
            if match and base_name(match.group(1)) == args.unit:
                instance = match.group(2)
                ref_at[instance[1:] if instance.startswith("\\") else instance] = match.group(1)

    variants = sorted((kind, sorted(kind_paths)) for kind, kind_paths in paths.items()
                      if base_name(kind) == args.unit)
    if not variants:
        sys.exit(f"eq_wrap: {args.unit} is not a module of its own in {args.netlist}")
    with open(args.netlist) as text:
        netlist_text = text.read()
    for kind, kind_paths in variants:
        place = kind_paths[0]
        if place not in ref_at:
            sys.exit(f"eq_wrap: the reference has no box {args.unit} at {place}")
        ref_box = ref_at[place]
        # Every place of one netlist module must have the same parameters.
        for other in kind_paths[1:]:
            if other not in ref_at or parameters.get(ref_at[other], "") != parameters.get(ref_box, ""):
                sys.exit(f"eq_wrap: {kind} stands for places with other parameters ({other})")
        header, ports = port_lines(args.netlist, kind)
        folder = os.path.join(args.output, kind)
        os.makedirs(folder, exist_ok=True)
        with open(os.path.join(folder, "wrapper_ref.sv"), "w") as out:
            params = parameters.get(ref_box, "")
            out.write(wrapper(args.wrapper, header, ports, args.unit, params + " " if params else ""))
        with open(os.path.join(folder, "wrapped_net.v"), "w") as out:
            out.write(netlist_text)
            out.write("\n")
            out.write(wrapper(args.wrapper, header, ports, kind, ""))
        print(kind, place)


if __name__ == "__main__":
    main()
