#!/usr/bin/env python3
"""Prints one row per laid-out unit and fails if any unit misses a criterion."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
FIGURES = ["cells", "macros", "area", "utilization", "unrouted"]
FIGURES += [f"{check}_{corner}" for corner in CORNERS for check in ("setup", "hold")]
DRC_LINE = re.compile(r"^\s*(violation type:|srcs:|bbox\b|comment:)")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


def read_status(path):
    text = read_text(path).strip()
    if not re.fullmatch(r"\d+", text):
        raise ReportError(f"unparsed line in {path}: {text!r}")
    return int(text)


def read_figures(path):
    figures = {}
    for line in read_text(path).splitlines():
        match = re.fullmatch(r"(\w+) (-?\d+(?:\.\d+)?(?:e[+-]?\d+)?)", line.strip())
        if not match or match.group(1) not in FIGURES:
            raise ReportError(f"unparsed line in {path}: {line!r}")
        figures[match.group(1)] = float(match.group(2))
    missing = [name for name in FIGURES if name not in figures]
    if missing:
        raise ReportError(f"{path} lacks {', '.join(missing)}")
    return figures


def count_violations(path):
    count = 0
    for line in read_text(path).splitlines():
        if not line.strip():
            continue
        if not DRC_LINE.match(line):
            raise ReportError(f"unparsed line in {path}: {line!r}")
        count += line.lstrip().startswith("violation type:")
    return count


def unit_row(out_dir, unit):
    unit_dir = out_dir / unit
    reports = unit_dir / "flow" / "reports" / "asap7" / unit / "base"
    figures = read_figures(reports / "signoff.txt")
    figures["drc"] = count_violations(reports / "5_route_drc.rpt")
    figures["flow"] = read_status(unit_dir / "flow.status")
    figures["equivalence"] = read_status(unit_dir / "eq.status")
    figures["seconds"] = read_status(unit_dir / "seconds")

    misses = []
    if figures["flow"] != 0:
        misses.append(f"flow exit {figures['flow']}")
    if figures["unrouted"] > 0:
        misses.append(f"{figures['unrouted']:.0f} unrouted nets")
    if figures["drc"] > 0:
        misses.append(f"{figures['drc']} DRC violations")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if figures[f"{check}_{corner}"] < 0:
                misses.append(f"{check} slack at {corner}")
    if figures["equivalence"] != 0:
        misses.append(f"equivalence exit {figures['equivalence']}")
    return figures, misses


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out_dir", type=Path)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    header = (f"{'unit':<17} {'cells':>7} {'macros':>6} {'area um2':>9} {'util':>5} "
              f"{'setup WC':>9} {'hold WC':>8} {'setup BC':>9} {'hold BC':>8} "
              f"{'DRC':>4} {'open':>5} {'equiv':>6} {'min':>4}  result")
    print(header)
    failed = 0
    for unit in args.units:
        try:
            figures, misses = unit_row(args.out_dir, unit)
        except ReportError as error:
            print(f"{unit:<17} FAILED: {error}")
            failed += 1
            continue
        proof = "proved" if figures["equivalence"] == 0 else f"exit {figures['equivalence']}"
        print(f"{unit:<17} {figures['cells']:>7.0f} {figures['macros']:>6.0f} "
              f"{figures['area']:>9.1f} {figures['utilization']:>4.1f}% "
              f"{figures['setup_WC']:>9.1f} {figures['hold_WC']:>8.1f} "
              f"{figures['setup_BC']:>9.1f} {figures['hold_BC']:>8.1f} "
              f"{figures['drc']:>4} {figures['unrouted']:>5.0f} {proof:>6} "
              f"{figures['seconds'] / 60:>4.0f}  {'; '.join(misses) or 'pass'}")
        failed += bool(misses)
    print(f"layout: {len(args.units) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
