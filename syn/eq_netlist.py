#!/usr/bin/env python3
"""Cut one module and what it instantiates out of a structural netlist."""

import argparse
import re
import sys

MODULE = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)")
INSTANCE = re.compile(r"^(\s*)(\\\S+|[A-Za-z_][\w$]*)(\s+)(\\\S+\s|[A-Za-z_][\w$]*)(\s*\(.*)$")


def read_modules(path, unique=False):
    """Lines of each module of a netlist by name, and the names in file order."""
    modules = {}
    order = []
    name = None
    with open(path) as handle:
        for line in handle:
            if name is None:
                match = MODULE.match(line)
                if match:
                    name = match.group(1).strip()
                    if unique and name in modules:
                        sys.exit(f"{path}: module {name} twice")
                    modules[name] = [line]
                    order.append(name)
                continue
            modules[name].append(line)
            if line.strip().startswith("endmodule"):
                name = None
    if name is not None:
        sys.exit(f"{path} ends inside module {name}")
    return modules, order


def instances(lines):
    for index, line in enumerate(lines[1:], start=1):
        match = INSTANCE.match(line)
        if match and match.group(2) not in ("input", "output", "inout", "wire", "assign"):
            yield index, match


def box_names(golden_path, boxes):
    # The reference names each box after its parameters, so take the name
    # that it gives each instance of a boxed module
    names = {}
    pattern = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+\s|[A-Za-z_][\w$]*)\s*\(")
    with open(golden_path) as handle:
        for line in handle:
            match = pattern.match(line)
            if not match:
                continue
            module = match.group(1).lstrip("\\")
            if any(module == box or module.startswith(box + "__") for box in boxes):
                names[match.group(2).strip()] = match.group(1)
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("output")
    parser.add_argument("--top", required=True)
    parser.add_argument("--name", required=True, help="name of the top module in the copy")
    parser.add_argument("--boxes-from", help="reference that holds the boxed instances")
    parser.add_argument("--boxes", nargs="*", default=[], help="modules left out and kept as boxes")
    args = parser.parse_args()

    modules, order = read_modules(args.netlist)
    top = args.top if args.top in modules else "\\" + args.top
    if top not in modules:
        sys.exit(f"eq_netlist: no module {args.top} in {args.netlist}")

    # Boxed instances take the reference's name of their box
    renames = box_names(args.boxes_from, args.boxes) if args.boxes else {}
    top_lines = list(modules[top])
    top_lines[0] = top_lines[0].replace(top, args.name, 1)
    renamed = 0
    for index, match in instances(top_lines):
        instance = match.group(4).strip()
        if instance in renames:
            indent, _, gap, written, rest = match.groups()
            top_lines[index] = f"{indent}{renames[instance]}{gap}{written}{rest}\n"
            renamed += 1
    if renamed != len(renames):
        sys.exit(f"eq_netlist: {len(renames)} boxed instances in the reference, {renamed} found in {args.top}")
    modules[top] = top_lines

    # The top and every module below it that is not a box
    keep = []
    pending = [top]
    while pending:
        name = pending.pop()
        if name in keep:
            continue
        keep.append(name)
        for _, match in instances(modules[name]):
            child = match.group(2)
            if child in modules and child not in keep and child.lstrip("\\") not in args.boxes:
                pending.append(child)

    with open(args.output, "w") as handle:
        for name in order:
            if name in keep:
                handle.writelines(modules[name])
    print(f"eq_netlist: {args.top} with {len(keep) - 1} modules below it, {renamed} boxes, into {args.output}")


if __name__ == "__main__":
    main()
