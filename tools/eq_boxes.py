#!/usr/bin/env python3
"""Box the units of a hierarchical gatesyn netlist for one eqcheck job.

The modules named on the command line lose their cells and keep their
headers and port declarations. gatesyn ref names the variants of a boxed
module by a hash of their parameters, and synthesis by a hash of its own, so
each boxed module of the netlist takes the name of the reference's box at the
same instance path. A netlist module that two reference names would share is
an error, and so is a box of the reference that the netlist lacks.
"""

import argparse
import re
import sys

MODULE = re.compile(r"^module\s+([^\s(]+)\s*\(")
# gatesyn ends an instance's first line at the parenthesis, the layout's
# netlist writer puts the first connection there.
INSTANCE = re.compile(r"^\s+([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(\s*(\.|$)")
PORT = re.compile(r"^\s*(input|output|inout)\s")
REF_BOX = re.compile(r"^\s+([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(\s*$")


def base_name(name):
    return re.sub(r"(__[0-9a-f]+|\$v?[0-9]+)$", "", name)


def plain(instance):
    return instance[1:] if instance.startswith("\\") else instance


def read_hierarchy(path):
    """Module names and, for each module, the instances of other modules."""
    modules = []
    children = {}
    current = None
    with open(path) as netlist:
        for line in netlist:
            match = MODULE.match(line)
            if match:
                current = match.group(1)
                modules.append(current)
                children[current] = []
                continue
            if current is None or line.startswith("endmodule"):
                continue
            match = INSTANCE.match(line)
            if match:
                children[current].append((match.group(1), plain(match.group(2))))
    known = set(modules)
    for module in modules:
        children[module] = [(kind, name) for kind, name in children[module] if kind in known]
    return modules, children


def instance_paths(top, children):
    """Instance path of every kept module below the top, by module name, and
    the path of the instance above each ("" for the top). Instance names may
    hold dots, as generate blocks do."""
    paths = {}
    parents = {}
    stack = [(top, "")]
    while stack:
        module, above = stack.pop()
        for kind, name in children.get(module, []):
            path = above + "." + name if above else name
            paths.setdefault(kind, []).append(path)
            parents[path] = above
            stack.append((kind, path))
    return paths, parents


def read_reference_boxes(path, boxes_file):
    """Instance path to box name, for the boxes of the reference."""
    names = set()
    with open(boxes_file) as boxes:
        for line in boxes:
            match = MODULE.match(line)
            if match:
                names.add(match.group(1))
    by_path = {}
    with open(path) as reference:
        for line in reference:
            match = REF_BOX.match(line)
            if match and match.group(1) in names:
                by_path[plain(match.group(2))] = match.group(1)
    return names, by_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--reference", required=True)
    parser.add_argument("--output", required=True)
    parser.add_argument("--list-frontier", metavar="MODULE",
                        help="print the kept modules to box when MODULE is proved, and stop")
    parser.add_argument("boxes", nargs="*", help="modules of the RTL to box")
    args = parser.parse_args()

    modules, children = read_hierarchy(args.netlist)
    if args.top not in children:
        sys.exit(f"eq_boxes: no module {args.top} in {args.netlist}")
    paths, parents = instance_paths(args.top, children)

    if args.list_frontier:
        # The unit's own instances, those above them, and the kept modules
        # right below either; the last are the boxes of the unit's job.
        target = args.list_frontier
        own = {""} if target == base_name(args.top) else set()
        for kind, kind_paths in paths.items():
            if base_name(kind) == target:
                own.update(kind_paths)
        if not own:
            sys.exit(f"eq_boxes: {target} is not a module of its own in {args.netlist}")
        above = {""}
        for path in own:
            while path:
                path = parents[path]
                above.add(path)
        frontier = set()
        for kind, kind_paths in paths.items():
            for path in kind_paths:
                if path not in own and path not in above and (parents[path] in own or
                                                              parents[path] in above):
                    frontier.add(base_name(kind))
        print(" ".join(sorted(frontier)))
        return

    ref_names, ref_by_path = read_reference_boxes(args.reference, args.reference + ".boxes")
    wanted = set(args.boxes)
    rename = {}
    for kind, kind_paths in paths.items():
        if base_name(kind) not in wanted:
            continue
        for path in kind_paths:
            if path not in ref_by_path:
                continue
            target = ref_by_path[path]
            if rename.setdefault(kind, target) != target:
                sys.exit(f"eq_boxes: {kind} stands for {rename[kind]} and {target}")
    missing = [path for path, name in ref_by_path.items()
               if base_name(name) in wanted and not any(
                   path in paths.get(kind, []) for kind in rename)]
    if missing:
        sys.exit("eq_boxes: the netlist has no box at " + ", ".join(sorted(missing)))

    boxed = set(rename)
    with open(args.netlist) as netlist, open(args.output, "w") as output:
        box = False
        header = False
        for line in netlist:
            match = MODULE.match(line)
            if match and match.group(1) in boxed:
                name = match.group(1)
                output.write("(* blackbox *)\n")
                line = line.replace(name, rename[name], 1)
                box = True
                header = True
            if box:
                if header:
                    output.write(line)
                    if re.search(r"\);\s*$", line):
                        header = False
                elif line.startswith("endmodule"):
                    output.write(line)
                    box = False
                elif PORT.match(line):
                    output.write(line)
                continue
            match = INSTANCE.match(line)
            if match and match.group(1) in rename:
                line = line.replace(match.group(1), rename[match.group(1)], 1)
            output.write(line)
    for kind in sorted(rename):
        print(f"{kind} -> {rename[kind]}")


if __name__ == "__main__":
    main()
