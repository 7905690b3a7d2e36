#!/usr/bin/env python3
"""Cells, registers and macro area of each unit, from a netlist synthesized with its units kept as modules."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

MODULE = re.compile(r"^module\s+(\S+?)\s*\(")
INSTANCE = re.compile(r"^\s+(\S+)\s+(\\\S+|[A-Za-z_][\w$\[\].]*)\s*\(")
USAGE_HEAD = re.compile(r"^=== (\S+) ===$")
USAGE_ROW = re.compile(r"^\s+(\d+)\s+([\d.]+)\s+(\S+)$")
USAGE_TOTAL = re.compile(r"^\s+(\d+)\s+([\d.]+) cells$")
MACRO = re.compile(r"^fake(ram|regfile)")
REGISTER = re.compile(r"^(DFF|SDF|DHL|DLL|ASYNC_DFF)")


class ParseError(Exception):
    pass


def read_usage(path):
    """Leaf cells of each module: {module: {cell: (count, area)}}, with the module total checked."""
    usage = {}
    module = None
    totals = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("==="):
            head = USAGE_HEAD.match(line)
            module = head.group(1).lstrip("\\") if head else None
            if module:
                usage[module] = {}
            continue
        if module is None:
            continue
        total = USAGE_TOTAL.match(line)
        if total:
            totals[module] = int(total.group(1))
            continue
        row = USAGE_ROW.match(line)
        if row:
            usage[module][row.group(3)] = (int(row.group(1)), float(row.group(2)))
    if not usage:
        raise ParseError(f"{path}: no module in the cell report")
    for module, cells in usage.items():
        if module not in totals:
            raise ParseError(f"{path}: module {module} has no cell total")
    return usage, totals


def read_children(path, modules):
    """Instances of kept modules inside each module: {module: [(instance, module)]}."""
    children = defaultdict(list)
    current = None
    for line in path.read_text().splitlines():
        head = MODULE.match(line)
        if head:
            current = head.group(1)
            continue
        if line.startswith("endmodule"):
            current = None
            continue
        if current is None:
            continue
        instance = INSTANCE.match(line)
        if instance and instance.group(1) in modules:
            children[current].append((instance.group(2).lstrip("\\"), instance.group(1)))
    return children


def leaf_figures(cells):
    figures = {"cells": 0, "registers": 0, "macros": 0, "macro_area": 0.0, "cell_area": 0.0}
    for name, (count, area) in cells.items():
        if MACRO.match(name):
            figures["macros"] += count
            figures["macro_area"] += area
            continue
        figures["cells"] += count
        figures["cell_area"] += area
        if REGISTER.match(name):
            figures["registers"] += count
    return figures


def subtree(module, usage, children, memo):
    if module in memo:
        return memo[module]
    figures = leaf_figures(usage[module])
    for _, child in children.get(module, []):
        for key, value in subtree(child, usage, children, memo).items():
            figures[key] += value
    memo[module] = figures
    return figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path)
    parser.add_argument("usage", type=Path, help="cell usage by module")
    parser.add_argument("--top", default="lfg_top")
    args = parser.parse_args()
    try:
        usage, _ = read_usage(args.usage)
        if args.top not in usage:
            raise ParseError(f"{args.usage}: no module {args.top}")
        children = read_children(args.netlist, set(usage))
    except (OSError, ParseError) as error:
        print(f"unit_cells: {error}", file=sys.stderr)
        return 1

    memo = {}
    rows = [(instance, subtree(module, usage, children, memo)) for instance, module in children[args.top]]
    rows.append(("top level glue", leaf_figures(usage[args.top])))
    total = subtree(args.top, usage, children, memo)

    print(f"{'unit':<16} {'cells':>9} {'registers':>10} {'macros':>7} {'macro um2':>10} {'cell um2':>10}")
    for name, figures in sorted(rows, key=lambda row: -row[1]["cells"]) + [("total", total)]:
        print(f"{name:<16} {figures['cells']:>9,} {figures['registers']:>10,} {figures['macros']:>7} "
              f"{figures['macro_area']:>10,.0f} {figures['cell_area']:>10,.0f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
