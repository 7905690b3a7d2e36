#!/usr/bin/env python3
"""Sign-off figures of one layout run, read from the flow's reports."""

import argparse
import json
import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text(errors="replace")


def corner_figures(path):
    """Setup and hold slack by corner, and the clock skew, from the closing hook's report."""
    figures = {}
    for number, line in enumerate(read_text(path).splitlines(), 1):
        if not line.strip():
            continue
        match = re.fullmatch(r"corner (\w+) (setup|hold) worst (-?[\d.]+) total (-?[\d.]+)", line.strip())
        if match:
            corner, check, worst, total = match.groups()
            figures[(corner, check)] = (float(worst), float(total))
            continue
        match = re.fullmatch(r"skew setup (-?[\d.]+) hold (-?[\d.]+)", line.strip())
        if match:
            figures["skew"] = (float(match.group(1)), float(match.group(2)))
            continue
        raise ReportError(f"{path}:{number}: line not understood: {line.strip()}")
    for key in (("WC", "setup"), ("BC", "hold"), "skew"):
        if key not in figures:
            raise ReportError(f"{path}: no figure for {key}")
    return figures


# Receivers of a crossing, by the register that ends the path
CROSSING_RECEIVERS = (
    ("synchronizer first flop", re.compile(r"meta_q")),
    ("handshake data register", re.compile(r"dst_data_q")),
    ("FIFO read-side register", re.compile(r"hold_(word|tag)_q")),
)
CROSSING_CORNERS = ("WC", "BC")
CROSSING_DIRECTIONS = (("clk", "smp_clk"), ("smp_clk", "clk"))


def crossing_paths(path):
    """Worst crossing path to every endpoint, by corner and direction, from the closing hook's list."""
    paths = {}
    counts = {}
    for number, line in enumerate(read_text(path).splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if words[0] == "path" and len(words) == 7:
            corner, launch, capture, slack, start, end = words[1:]
            if slack == "unconstrained":
                value = None
            else:
                try:
                    value = float(slack)
                except ValueError:
                    raise ReportError(f"{path}:{number}: slack not understood: {slack}") from None
            paths.setdefault((corner, launch, capture), []).append((value, start, end))
            continue
        if words[0] == "count" and len(words) == 5 and words[4].isdigit():
            counts[tuple(words[1:4])] = int(words[4])
            continue
        raise ReportError(f"{path}:{number}: line not understood: {line.strip()}")
    for corner in CROSSING_CORNERS:
        for launch, capture in CROSSING_DIRECTIONS:
            key = (corner, launch, capture)
            if key not in counts:
                raise ReportError(f"{path}: no crossing count from {launch} to {capture} at {corner}")
            listed = len(paths.get(key, []))
            if counts[key] != listed:
                raise ReportError(f"{path}: {counts[key]} crossing paths from {launch} to {capture} at {corner}, "
                                  f"{listed} listed")
            if listed == 0:
                raise ReportError(f"{path}: no bounded crossing path from {launch} to {capture} at {corner}")
    return paths


def crossing_rows(paths):
    """Worst slack of each direction and receiver kind, and the endpoints that fit no kind."""
    rows = []
    strays = set()
    unbounded = set()
    for launch, capture in CROSSING_DIRECTIONS:
        for corner in CROSSING_CORNERS:
            found = paths[(corner, launch, capture)]
            for value, _, end in found:
                if value is None:
                    unbounded.add(end)
            slacks = [value for value, _, _ in found if value is not None]
            worst = min(slacks) if slacks else float("nan")
            rows.append((f"crossing {launch} to {capture} at {corner} (ps)",
                         f"{worst:.1f} ({len(found)})", bool(slacks) and worst >= 0))
        for kind, pattern in CROSSING_RECEIVERS:
            for corner in CROSSING_CORNERS:
                slacks = [value for value, _, end in paths[(corner, launch, capture)]
                          if value is not None and pattern.search(end)]
                if slacks:
                    rows.append((f"  {kind} at {corner} (ps)", f"{min(slacks):.1f} ({len(slacks)})", None))
        for _, _, end in paths[("WC", launch, capture)]:
            if not any(pattern.search(end) for _, pattern in CROSSING_RECEIVERS):
                strays.add(end)
    rows.append(("crossing endpoints without a bound", f"{len(unbounded)}", not unbounded))
    rows.append(("crossing endpoints of no known kind", f"{len(strays)}", not strays))
    return rows, sorted(strays | unbounded)


def drc_count(report, metrics_path):
    """Violations left by the router. Its report lists one 'violation type' line per violation, and the
    route step's metric must agree."""
    listed = sum(1 for line in read_text(report).splitlines() if line.startswith("violation type:"))
    metrics = read_metrics(metrics_path)
    counts = [value for key, value in metrics.items() if key.endswith("route__drc_errors")]
    if len(counts) != 1:
        raise ReportError(f"{metrics_path}: {len(counts)} route__drc_errors figures, not one")
    if int(counts[0]) != listed:
        raise ReportError(f"{metrics_path} counts {counts[0]} violations and {report} lists {listed}")
    return listed


def read_metrics(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from None


def metric(metrics, path, key):
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    try:
        return float(metrics[key])
    except (TypeError, ValueError):
        raise ReportError(f"{path}: {key} is not a number: {metrics[key]!r}") from None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("flow_dir", type=Path, help="folder the flow ran in")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--design", default="lfg_top")
    parser.add_argument("--variant", default="base")
    args = parser.parse_args()

    stem = Path(args.platform) / args.design / args.variant
    reports = args.flow_dir / "reports" / stem
    logs = args.flow_dir / "logs" / stem
    try:
        corners = corner_figures(reports / "6_corners.rpt")
        violations = drc_count(reports / "5_route_drc.rpt", logs / "5_2_route.json")
        crossings = crossing_paths(reports / "6_crossings.rpt")
        metrics_path = logs / "6_report.json"
        metrics = read_metrics(metrics_path)
        cells = metric(metrics, metrics_path, "finish__design__instance__count__stdcell")
        macros = metric(metrics, metrics_path, "finish__design__instance__count__macros")
        core_area = metric(metrics, metrics_path, "finish__design__core__area")
        utilization = metric(metrics, metrics_path, "finish__design__instance__utilization")
    except ReportError as error:
        print(f"layout report: {error}")
        return 2

    setup_worst, setup_total = corners[("WC", "setup")]
    hold_worst, _ = corners[("BC", "hold")]
    skew_setup, skew_hold = corners["skew"]
    rows = [
        ("setup worst slack at WC (ps)", f"{setup_worst:.1f}", setup_worst >= 0),
        ("setup total negative slack at WC (ps)", f"{setup_total:.1f}", setup_total >= 0),
        ("hold worst slack at BC (ps)", f"{hold_worst:.1f}", hold_worst >= 0),
        ("router DRC violations", f"{violations}", violations == 0),
        ("standard cells (with fill and taps)", f"{cells:.0f}", None),
        ("macros", f"{macros:.0f}", None),
        ("core area (um^2)", f"{core_area:.0f}", None),
        ("utilization (%)", f"{100 * utilization:.1f}", None),
        ("clock skew, setup and hold (ps)", f"{skew_setup:.1f} {skew_hold:.1f}", None),
    ]
    crossing_table, odd_endpoints = crossing_rows(crossings)
    rows.extend(crossing_table)
    missed = 0
    for name, value, met in rows:
        verdict = "" if met is None else ("  met" if met else "  MISSED")
        missed += met is False
        print(f"{name:40s} {value:>14s}{verdict}")
    for end in odd_endpoints[:20]:
        print(f"  crossing endpoint to check: {end}")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
