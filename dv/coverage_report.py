#!/usr/bin/env python3
"""Line and branch coverage of the RTL and the test plan's cover points from Verilator coverage data."""

import argparse
import collections
import pathlib
import re
import sys

KINDS = ("line", "branch")


def read_data(path):
    points = []
    for number, text in enumerate(pathlib.Path(path).read_text(errors="replace").splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        match = re.fullmatch(r"C '\x01(.*)' (\d+)", text)
        if not match:
            sys.exit(f"{path}:{number}: unparsed line")
        fields = {}
        for item in match.group(1).split("\x01"):
            key, separator, value = item.partition("\x02")
            if not separator:
                sys.exit(f"{path}:{number}: unparsed field '{item}'")
            fields[key] = value
        points.append((fields, int(match.group(2))))
    if not points:
        sys.exit(f"{path}: no coverage points")
    return points


# files of a unit whose names do not start with the unit's own file name
UNIT_OF_FILE = {
    "edg_counter": "regs",
    "edg_extent_reverse": "extent_table",
    "edg_replay_unpack": "replay_sequencer",
    "edg_trace_pack": "trace_logger",
    "edg_trace_ring": "trace_logger",
    "edg_trace_spill": "trace_logger",
}


def group_of(file, source):
    """The unit of an RTL file: the shortest file name of the design that starts its name."""
    path = pathlib.PurePosixPath(file)
    if "common" in path.parts:
        return "common"
    if path.stem in UNIT_OF_FILE:
        return UNIT_OF_FILE[path.stem]
    stems = {other.stem for other in pathlib.Path(source).glob("*.sv")} | {path.stem}
    owners = [stem for stem in stems if path.stem == stem or path.stem.startswith(stem + "_")]
    return min(owners, key=len).removeprefix("edg_")


def code_points(points, source):
    """Line and branch points of the design, merged over instances."""
    counts = collections.Counter()
    for fields, count in points:
        kind, file = fields.get("t"), fields.get("f", "")
        if kind not in KINDS:
            continue
        parts = pathlib.PurePosixPath(file).parts
        if source not in parts or "checkers" in parts:
            continue
        file = "/".join(parts[parts.index(source):])
        key = (file, int(fields["l"]), int(fields.get("n", 0)), kind, fields.get("o", ""))
        counts[key] += count
    return counts


def cover_points(points):
    """Cover property hits by checker and label, covergroup bins by group, point and bin."""
    properties = collections.Counter()
    bins = collections.Counter()
    for fields, count in points:
        if fields.get("t") == "user":
            # parameterized modules carry their parameters after a double underscore
            module = fields.get("page", "").removeprefix("v_user/").split("__")[0]
            properties[f"{module}.{fields.get('o', '')}"] += count
        elif fields.get("t") == "covergroup":
            bins[fields["h"]] += count
    return properties, bins


def read_exclusions(path):
    lines, points, known, problems = {}, {}, {}, []
    for number, text in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 2)
        if fields[0] in ("point", "known"):
            if len(fields) < 3:
                problems.append(f"{path}:{number}: a cover point line without its reason")
                continue
            (points if fields[0] == "point" else known)[fields[1]] = fields[2]
            continue
        location, reason = (text.split(None, 1) + [""])[:2]
        match = re.fullmatch(r"([\w/.]+):(\d+)(?::(\w+))?", location)
        if not match or not reason.strip():
            problems.append(f"{path}:{number}: expected 'file:line[:arm] reason' or 'point name reason'")
            continue
        lines[(match.group(1), int(match.group(2)), match.group(3) or "")] = reason.strip()
    return lines, points, known, problems


def excluded_by(key, exclusions):
    file, line, _, _, arm = key
    for location in ((file, line, ""), (file, line, arm)):
        if location in exclusions:
            return location
    return None


def read_plan(path):
    """Cover point names of the table in the Coverage section of the test plan."""
    text = pathlib.Path(path).read_text().splitlines()
    names, inside = [], False
    for index, line in enumerate(text):
        following = text[index + 1] if index + 1 < len(text) else ""
        if re.fullmatch(r"=+", following.strip()) and line.strip():
            inside = line.strip() == "Coverage"
            continue
        match = re.match(r"\s*\* - ``([\w.\[\]]+)``\s*$", line)
        if inside and match:
            names.append(match.group(1))
    return names


def read_runs(directory):
    runs = collections.defaultdict(list)
    problems = []
    for log in sorted(pathlib.Path(directory).glob("*.log")):
        match = re.fullmatch(r"(\w+)\.(\w+)\.(\d+)\.log", log.name)
        if not match:
            continue
        name, build, seed = match.groups()
        text = log.read_text(errors="replace")
        passed = re.search(rf"^TEST {name} PASSED\s*$", text, re.M) is not None
        seconds = re.search(r"walltime ([\d.]+) s", text)
        processor = re.search(r"cpu ([\d.]+) s on", text)
        data = log.with_suffix(".dat")
        if passed and not data.exists():
            problems.append(f"{log.name}: the run passed and left no coverage data")
        runs[build].append((name, passed, float(seconds.group(1)) if seconds else None,
                            float(processor.group(1)) if processor else None))
    return runs, problems


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def summarize(counts, exclusions, source):
    files = collections.defaultdict(lambda: {kind: [0, 0] for kind in KINDS})
    used = set()
    missed = []
    for key, count in sorted(counts.items()):
        location = excluded_by(key, exclusions)
        if location:
            used.add(location)
            continue
        file, line, _, kind, arm = key
        files[file][kind][1] += 1
        if count:
            files[file][kind][0] += 1
        else:
            missed.append(f"{file}:{line} {kind} {arm}")
    grouped = collections.defaultdict(list)
    for file in files:
        grouped[group_of(file, source)].append(file)
    return files, grouped, used, missed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged")
    parser.add_argument("--build", nargs=3, action="append", default=[], metavar=("NAME", "DATA", "SECONDS"),
                        help="coverage data of one build and the file holding its build time")
    parser.add_argument("--source", default="rtl")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--run-seconds", type=int, required=True, help="wall time of all runs")
    parser.add_argument("--threshold", type=float, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    failures = []
    merged = read_data(args.merged)
    counts = code_points(merged, args.source)
    if not counts:
        sys.exit(f"no line or branch points of {args.source}/ in {args.merged}")
    line_exclusions, point_exclusions, known_misses, problems = read_exclusions(args.exclusions)
    failures += problems
    files, grouped, used, missed = summarize(counts, line_exclusions, args.source)

    builds = []
    for name, data, seconds in args.build:
        build_files = summarize(code_points(read_data(data), args.source), line_exclusions, args.source)[0]
        builds.append((name, build_files, pathlib.Path(seconds).read_text().strip()))

    # exclusions that no longer hold
    for location in sorted(set(line_exclusions) - used):
        failures.append(f"exclusion {':'.join(str(part) for part in location if part)} matches no point")
    for key, count in counts.items():
        location = excluded_by(key, line_exclusions)
        if location and count:
            failures.append(f"exclusion {key[0]}:{key[1]} {key[3]} {key[4]} was reached {count} times")

    # line and branch table
    columns = [name for name, _, _ in builds] + ["merged"]
    header = f"{'unit and file':44s}" + "".join(f" {column + ' line':>13s} {column + ' branch':>15s}" for column in columns)
    table = [header]

    def row(label, selected):
        text = f"{label:44s}"
        for figures in [build_files for _, build_files, _ in builds] + [files]:
            for kind, width in (("line", 13), ("branch", 15)):
                hit = sum(figures[file][kind][0] for file in selected if file in figures)
                total = sum(figures[file][kind][1] for file in selected if file in figures)
                text += f" {percent(hit, total):{width - 1}.1f}%"
        return text

    for unit in sorted(grouped):
        members = sorted(grouped[unit])
        table.append(row(unit, members))
        if len(members) > 1:
            table += [row("  " + file, [file]) for file in members]
    table.append(row("total", list(files)))
    reached = {kind: sum(figures[kind][0] for figures in files.values()) for kind in KINDS}
    points_total = {kind: sum(figures[kind][1] for figures in files.values()) for kind in KINDS}
    line_total = percent(reached["line"], points_total["line"])
    branch_total = percent(reached["branch"], points_total["branch"])

    # cover points
    properties, bins = cover_points(merged)
    listed = read_plan(args.plan)
    if not listed:
        failures.append(f"{args.plan}: no cover point table in its Coverage section")
    points = [f"{'cover point':52s} {'hits':>10s}  result"]
    for name in listed:
        if name in properties:
            hits = properties[name]
            if name in point_exclusions:
                points.append(f"{name:52s} {hits:10d}  excluded")
            elif name in known_misses:
                points.append(f"{name:52s} {hits:10d}  {'hit, no longer a known miss' if hits else 'not hit, known issue'}")
                if hits:
                    failures.append(f"cover point {name} is listed as a known miss but was hit {hits} times")
            else:
                points.append(f"{name:52s} {hits:10d}  {'hit' if hits else 'NOT HIT'}")
                if not hits:
                    failures.append(f"cover point {name} not hit")
            continue
        members = {key: count for key, count in bins.items() if key.startswith(name + ".")}
        if not members:
            points.append(f"{name:52s} {'':10s}  NOT IN THE DATA")
            failures.append(f"cover point {name} is not in the coverage data")
            continue
        open_bins = [key for key in sorted(members) if key not in point_exclusions]
        empty = [key.removeprefix(name + ".") for key in open_bins if not members[key]]
        hits = min((members[key] for key in open_bins), default=0)
        result = "hit" if not empty else "NOT HIT: " + ", ".join(empty)
        points.append(f"{name:52s} {hits:10d}  {result} ({len(open_bins) - len(empty)} of {len(open_bins)} bins)")
        if empty:
            failures.append(f"cover point {name} not hit in bins {', '.join(empty)}")
    seen = set(properties) | {key.rsplit(".", 1)[0] for key in bins}
    for name in sorted(seen - set(listed)):
        failures.append(f"cover point {name} is in the coverage data but not in the test plan")
    for key in sorted(point_exclusions):
        count = properties.get(key, bins.get(key))
        if count is None:
            failures.append(f"exclusion of cover point {key} matches no point")
        elif count:
            failures.append(f"exclusion of cover point {key} was hit {count} times")

    # run and build times
    runs, problems = read_runs(args.runs)
    failures += problems
    timing = [f"all runs: {args.run_seconds} s of wall time"]
    for name, _, seconds in builds:
        wall, processor = seconds.split()
        taken = runs.get(name, [])
        measured = [run for run in taken if run[2] is not None and run[3] is not None]
        timing.append(
            f"{name}: built in {wall} s ({processor} s of processor time), {len(taken)} runs "
            f"({sum(run[1] for run in taken)} passed) took {sum(run[2] for run in measured):.0f} s "
            f"({sum(run[3] for run in measured):.0f} s of processor time), "
            f"the longest {max((run[2] for run in measured), default=0):.0f} s")
        if len(measured) < len(taken):
            timing[-1] += f", {len(taken) - len(measured)} runs without a time"

    exclusions = [f"{':'.join(str(part) for part in location if part)}  {reason}"
                  for location, reason in sorted(line_exclusions.items())]
    exclusions += [f"point {key}  {reason}" for key, reason in sorted(point_exclusions.items())]
    exclusions += [f"known {key}  {reason}" for key, reason in sorted(known_misses.items())]
    for key in sorted(known_misses):
        if key not in properties:
            failures.append(f"known miss {key} matches no cover property")
    summary = [f"line coverage {line_total:.1f}% ({reached['line']} of {points_total['line']} points), "
               f"branch coverage {branch_total:.1f}% ({reached['branch']} of {points_total['branch']}), "
               f"threshold {args.threshold:g}% each"]
    for kind, figure in (("line", line_total), ("branch", branch_total)):
        if figure < args.threshold:
            failures.append(f"{kind} coverage {figure:.1f}% is below the threshold of {args.threshold:g}%")

    report = (table + [""] + summary + ["", "cover points:"] + points + ["", "build and run times:"] + timing
              + ["", f"{len(exclusions)} exclusions:"] + exclusions + ["", "points never reached:"] + missed
              + ["", "failures:"] + (failures or ["none"]))
    pathlib.Path(args.out).write_text("\n".join(report) + "\n")
    print("\n".join(table + [""] + summary + ["", "cover points:"] + points + ["", "build and run times:"] + timing))
    print(f"FIGURE coverage_line {line_total:.1f} {args.threshold:g}")
    print(f"FIGURE coverage_branch {branch_total:.1f} {args.threshold:g}")
    for failure in failures:
        print(f"coverage: {failure}")
    print(f"coverage: {'FAILED' if failures else 'PASSED'}, report in {args.out}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
