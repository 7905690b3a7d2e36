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
    missed = 0
    for name, value, met in rows:
        verdict = "" if met is None else ("  met" if met else "  MISSED")
        missed += met is False
        print(f"{name:40s} {value:>14s}{verdict}")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
