#!/usr/bin/env python3
"""Assemble the block netlist from the glue and the netlists of its units."""

import argparse
import re
import sys

from eq_netlist import read_modules

MODULE = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)")
HEAD = re.compile(r"^(\s*)(\\\S+|[A-Za-z_][\w$]*)\s*(#\s*\(.*\))?\s+(\\\S+\s|[A-Za-z_][\w$]*)\s*\($")
PIN = re.compile(r"^\s*\.(\\\S+\s|[A-Za-z_][\w$]*)\s*\(")
PORT = re.compile(r"^\s*(input|output|inout)\s+(\[[^\]]*\]\s*)?(\\\S+\s|[A-Za-z_][\w$]*)\s*;")


def ports(lines):
    found = {}
    for line in lines:
        match = PORT.match(line)
        if match:
            found[match.group(3).strip()] = match.group(1)
    return found


def rename_references(lines, renames):
    # Module names appear at the head of a module and of each instance
    out = []
    for line in lines:
        match = MODULE.match(line) or HEAD.match(line)
        if match:
            name = match.group(1) if MODULE.match(line) else match.group(2)
            if name in renames:
                line = line.replace(name, renames[name], 1)
        out.append(line)
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("glue", help="netlist of the top with the units as boxes")
    parser.add_argument("output")
    parser.add_argument("--top", required=True)
    parser.add_argument("--unit", action="append", default=[], metavar="INSTANCE=MODULE=NETLIST")
    args = parser.parse_args()

    glue, glue_order = read_modules(args.glue, unique=True)
    if args.top not in glue:
        sys.exit(f"assemble: no module {args.top} in {args.glue}")

    units = []
    for entry in args.unit:
        instance, module, path = entry.split("=", 2)
        modules, order = read_modules(path, unique=True)
        if module not in modules:
            sys.exit(f"assemble: no module {module} in {path}")
        units.append((instance, module, modules, order))

    # A module name that two unit netlists share, such as the netlists of the
    # two engines, takes the instance name in every netlist that holds it
    seen = {}
    for instance, _, modules, _ in units:
        for name in modules:
            seen.setdefault(name, []).append(instance)
    for name in glue:
        seen.setdefault(name, []).append("glue")
    clashes = {name for name, owners in seen.items() if len(owners) > 1}
    if any("glue" in seen[name] for name in clashes):
        sys.exit(f"assemble: the glue and a unit share module names: {sorted(clashes)}")

    placed = {}
    unit_text = []
    for instance, module, modules, order in units:
        suffix = instance[2:] if instance.startswith("u_") else instance
        renames = {}
        for name in clashes & set(modules):
            bare = name.lstrip("\\").rstrip()
            renames[name] = ("\\" if name.startswith("\\") else "") + f"{bare}_{suffix}"
        for name in order:
            unit_text.append(rename_references(modules[name], renames))
        top = renames.get(module, module)
        placed[instance] = (top, ports(modules[module]))

    # Each unit instance of the glue takes its netlist's module, without the
    # parameters, which the unit netlist already holds
    lines = glue[args.top]
    out = [lines[0]]
    index = 1
    done = set()
    while index < len(lines):
        line = lines[index]
        match = HEAD.match(line)
        if match and match.group(4).strip() in placed:
            instance = match.group(4).strip()
            top, unit_ports = placed[instance]
            out.append(f"{match.group(1)}{top} {instance} (\n")
            index += 1
            connected = set()
            while not lines[index].strip().startswith(");"):
                pin = PIN.match(lines[index])
                if pin:
                    connected.add(pin.group(1).strip())
                out.append(lines[index])
                index += 1
            unknown = connected - set(unit_ports)
            if unknown:
                sys.exit(f"assemble: {instance} has no ports {sorted(unknown)[:5]}")
            open_inputs = [port for port, kind in unit_ports.items() if kind == "input" and port not in connected]
            if open_inputs:
                sys.exit(f"assemble: inputs of {instance} left open: {sorted(open_inputs)[:5]}")
            done.add(instance)
        out.append(lines[index])
        index += 1
    missing = set(placed) - done
    if missing:
        sys.exit(f"assemble: no instance {sorted(missing)} in the glue")

    with open(args.output, "w") as handle:
        for name in glue_order:
            handle.writelines(out if name == args.top else glue[name])
        for text in unit_text:
            handle.writelines(text)
    print(f"assemble: {args.top} with {len(done)} units into {args.output}")


if __name__ == "__main__":
    main()
