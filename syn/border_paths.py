#!/usr/bin/env python3
"""Find the unit ports that a path without a register joins, and write or check
the border budgets that follow from them."""

import argparse
import re
import sys
from collections import defaultdict

MODULE = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)")
PORT = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s*)?(\\\S+\s|[A-Za-z_][\w$]*)\s*;")
HEAD = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s*(?:#\s*\(.*\))?\s+(\\\S+\s|[A-Za-z_][\w$]*)\s*\($")
PIN = re.compile(r"^\s*\.(\\\S+\s|\w+)\s*\((.*)\),?\s*$")
ASSIGN = re.compile(r"^\s*assign\s+(.*?)\s*=\s*(.*?)\s*;\s*$")
NET = re.compile(r"\\\S+(?:\s|$)(?:\[\d+\])?|[A-Za-z_][\w$]*(?:\s*\[\d+\])?|\d+'[bh][0-9a-fA-F]+")

# Output pins of the standard cells; a cell of any other kind (registers and
# macros) ends a path
OUTPUT_PINS = {"Y", "CON", "SN"}
STATE = re.compile(r"^(DFF|DHL|DLL|SDF|ASYNC|ICG|fake)")


def nets(text):
    text = text.strip() + " "
    if text.startswith("{"):
        text = text[1:-2] + " "
    return [re.sub(r"\s+", "", word) for word in NET.findall(text)]


def module_lines(path, top):
    """Lines of module top after its header, up to its endmodule."""
    inside = False
    with open(path) as handle:
        for line in handle:
            if not inside:
                match = MODULE.match(line)
                inside = bool(match) and match.group(1).strip() == top
                continue
            if line.strip().startswith("endmodule"):
                return
            yield line


def cell_io(pins):
    """Input and output nets of a cell, by its pin names."""
    outputs = [net for pin, value in pins.items() if pin in OUTPUT_PINS for net in value]
    inputs = [net for pin, value in pins.items() if pin not in OUTPUT_PINS for net in value]
    return inputs, outputs


def read(path, top):
    ports = {}
    cell = None
    pins = {}
    edges = defaultdict(set)
    for line in module_lines(path, top):
        match = PORT.match(line)
        if match:
            kind, high, low, name = match.groups()
            name = name.strip()
            bits = [name] if high is None else [f"{name}[{bit}]" for bit in range(int(low), int(high) + 1)]
            for bit in bits:
                ports[bit] = kind
            continue
        match = ASSIGN.match(line)
        if match:
            left, right = nets(match.group(1)), nets(match.group(2))
            for target, source in zip(left, right):
                edges[source].add(target)
            continue
        match = HEAD.match(line)
        if match:
            cell = match.group(1)
            pins = {}
            continue
        if cell is not None:
            match = PIN.match(line)
            if match:
                pins[match.group(1).strip()] = nets(match.group(2))
            elif line.strip().startswith(");"):
                if not STATE.match(cell):
                    inputs, outputs = cell_io(pins)
                    for source in inputs:
                        edges[source].update(outputs)
                cell = None
    if not ports:
        sys.exit(f"border_paths: no module {top} with ports in {path}")
    return ports, edges


def through(path, top, clocks=("clk", "smp_clk")):
    ports, edges = read(path, top)
    outputs = {name for name, kind in ports.items() if kind == "output"}
    found = {}
    for name, kind in sorted(ports.items()):
        if kind != "input" or name in clocks:
            continue
        seen = {name}
        pending = [name]
        while pending:
            for target in edges.get(pending.pop(), ()):
                if target not in seen:
                    seen.add(target)
                    pending.append(target)
        reached = seen & outputs
        if reached:
            found[name] = reached
    return ports, found


def bits(ports, name):
    # Bits of a port, highest first, as a concatenation lists them
    if name in ports:
        return [name]
    found = [port for port in ports if port.startswith(name + "[")]
    return sorted(found, key=lambda port: -int(port[len(name) + 1:-1]))


def glue_drivers(path, top, units):
    """Map each unit input bit to the unit output bits that drive it through the glue."""
    pin_of = defaultdict(list)
    cells = []
    cell = instance = None
    pins = {}
    for line in module_lines(path, top):
        match = HEAD.match(line)
        if match:
            cell, instance, pins = match.group(1), match.group(2).strip(), {}
            continue
        if cell is None:
            continue
        match = PIN.match(line)
        if match:
            pins[match.group(1).strip()] = nets(match.group(2))
        elif line.strip().startswith(");"):
            if instance in units:
                unit_ports = units[instance]
                for pin, value in pins.items():
                    for bit, net in zip(bits(unit_ports, pin), value):
                        pin_of[net].append((instance, bit, unit_ports[bit]))
            else:
                cells.append((cell, pins))
            cell = None
    # Glue logic between units is followed backwards to unit outputs
    driven_by = defaultdict(set)
    for cell, pins in cells:
        if STATE.match(cell):
            continue
        inputs, outputs = cell_io(pins)
        for net in outputs:
            driven_by[net].update(inputs)
    sources = defaultdict(set)
    for net, users in pin_of.items():
        sinks = [(instance, bit) for instance, bit, kind in users if kind == "input"]
        if not sinks:
            continue
        seen = {net}
        pending = [net]
        while pending:
            current = pending.pop()
            for instance, bit, kind in pin_of.get(current, ()):
                if kind == "output":
                    for sink in sinks:
                        sources[sink].add((instance, bit))
            for previous in driven_by.get(current, ()):
                if previous not in seen:
                    seen.add(previous)
                    pending.append(previous)
    return sources


def budgets(glue, top, entries):
    modules = {}
    units = {}
    paths = {}
    for entry in entries:
        instance, module, path = entry.split("=", 2)
        modules[instance] = module
        units[instance], paths[instance] = through(path, module)
    sources = glue_drivers(glue, top, units)
    lines = set()
    for instance, found in paths.items():
        for name in found:
            lines.add(f"{modules[instance]} input {name.lstrip(chr(92))}")
            for source_instance, bit in sources.get((instance, name), ()):
                # The budgets allow one unit without a register on a path
                if any(bit in reached for reached in paths[source_instance].values()):
                    sys.exit(f"border_paths: {source_instance} {bit} ends one such path and starts another")
                lines.add(f"{modules[source_instance]} output {bit.lstrip(chr(92))}")
    return sorted(lines)


HEADER = """# Unit ports on paths through a unit without a register, written by
# syn/border_paths.py from the unit netlists and the glue (make synth-pnr
# checks it). Inputs of such a path take a quarter of the period as their
# outside delay, and the outputs of other units that drive them three quarters.
"""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["through", "write", "check", "sdc"])
    parser.add_argument("path", help="netlist (through), glue netlist (write, check) or budget file (sdc)")
    parser.add_argument("--top", required=True, help="top module, or the unit module for sdc")
    parser.add_argument("--unit", action="append", default=[], metavar="INSTANCE=MODULE=NETLIST")
    parser.add_argument("--budgets", help="budget file to write or check")
    args = parser.parse_args()

    if args.command == "through":
        _, found = through(args.path, args.top)
        for name in sorted(found):
            print(name, " ".join(sorted(found[name])))
    elif args.command in ("write", "check"):
        lines = budgets(args.path, args.top, args.unit)
        text = HEADER + "".join(line + "\n" for line in lines)
        if args.command == "write":
            with open(args.budgets, "w") as handle:
                handle.write(text)
            print(f"border_paths: {len(lines)} budget lines into {args.budgets}")
        else:
            with open(args.budgets) as handle:
                kept = [line.strip() for line in handle if line.strip() and not line.startswith("#")]
            if kept != lines:
                for line in sorted(set(lines) - set(kept)):
                    print(f"border_paths: new {line}")
                for line in sorted(set(kept) - set(lines)):
                    print(f"border_paths: gone {line}")
                sys.exit(f"border_paths: {args.budgets} does not match the netlists")
            print(f"border_paths: {len(lines)} budget lines match {args.budgets}")
    else:
        shares = {"input": ("set_input_delay", 0.25), "output": ("set_output_delay", 0.75)}
        with open(args.path) as handle:
            for line in handle:
                words = line.split()
                if len(words) == 3 and words[0] == args.top:
                    command, share = shares[words[1]]
                    print(f"{command} -clock clk -max [expr {{{share} * $core_period}}] [get_ports {{{words[2]}}}]")


if __name__ == "__main__":
    main()
