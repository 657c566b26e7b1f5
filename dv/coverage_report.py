#!/usr/bin/env python3
"""Summarises line and branch coverage of the RTL from a merged Verilator coverage file."""

import argparse
import collections
import pathlib
import sys


def read_points(path, source):
    points = {}
    for text in pathlib.Path(path).read_text(errors="replace").splitlines():
        if not text.startswith("C '"):
            continue
        body, count = text[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in body.split("\x01") if "\x02" in item)
        kind = fields.get("t")
        file = fields.get("f", "")
        if kind not in ("line", "branch") or f"/{source}/" not in f"/{file}" or "/checkers/" in file:
            continue
        file = file[file.index(source):] if source in file else file
        key = (file, int(fields.get("l", 0)), fields.get("n", ""), kind, fields.get("o", ""))
        points[key] = points.get(key, 0) + int(count)
    return points


def read_exclusions(path):
    excluded = {}
    if path and pathlib.Path(path).exists():
        for text in pathlib.Path(path).read_text().splitlines():
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            location, reason = text.split(None, 1)
            file, line = location.rsplit(":", 1)
            excluded[(file, int(line))] = reason
    return excluded


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged")
    parser.add_argument("--source", default="rtl")
    parser.add_argument("--exclusions", default="dv/coverage_exclusions.txt")
    parser.add_argument("--out", required=True)
    parser.add_argument("--target", type=float, default=None)
    args = parser.parse_args()

    points = read_points(args.merged, args.source)
    if not points:
        sys.exit(f"no line or branch points of {args.source}/ in {args.merged}")
    excluded = read_exclusions(args.exclusions)
    totals = collections.defaultdict(lambda: [0, 0])
    files = collections.defaultdict(lambda: collections.defaultdict(lambda: [0, 0]))
    missed = []
    for (file, line, _, kind, _), count in sorted(points.items()):
        if (file, line) in excluded:
            continue
        totals[kind][1] += 1
        files[file][kind][1] += 1
        if count > 0:
            totals[kind][0] += 1
            files[file][kind][0] += 1
        else:
            missed.append(f"{file}:{line} {kind}")

    def percent(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else 100.0

    lines = [f"{'file':45s} {'line %':>8s} {'branch %':>9s}"]
    for file in sorted(files):
        lines.append(f"{file:45s} {percent(files[file]['line']):8.1f} {percent(files[file]['branch']):9.1f}")
    lines.append(f"{'total':45s} {percent(totals['line']):8.1f} {percent(totals['branch']):9.1f}")
    lines.append(f"{len(excluded)} exclusions, each with its reason in {args.exclusions}")
    lines += ["", "points never reached:"] + missed
    pathlib.Path(args.out).write_text("\n".join(lines) + "\n")
    print("\n".join(lines[: len(files) + 3]))
    print(f"FIGURE coverage_line {percent(totals['line']):.1f} 90")
    print(f"FIGURE coverage_branch {percent(totals['branch']):.1f} 90")
    if args.target is not None and min(percent(totals["line"]), percent(totals["branch"])) < args.target:
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
