#!/usr/bin/env python3
"""Applies each mutant of the table to a copy of the repository and runs its test there.

A mutant is killed when its test fails; a run that does not build is reported as such, never as a kill.
Each test also runs on the unchanged copy, and the run fails when one of those fails.
"""

import argparse
import functools
import os
import pathlib
import re
import shutil
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from run_tests import JobSlots, execute, run_in_order, stop_running  # noqa: E402


# a compile or elaboration message of the simulator or of the lint tools, as opposed to a failed check
BUILD_ERROR = re.compile(r"^\S+:\d+(:\d+)?: error:|^%Error|cannot read the option file", re.M)


def read_table(path):
    rows = []
    for line in pathlib.Path(path).read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        identifier, file, number, kind, old, new, test = line.split("\t")
        rows.append(dict(id=identifier, file=file, line=int(number), kind=kind, old=old, new=new, test=test))
    return rows


def locate(lines, row):
    """The drawn line, followed when edits above it have moved it; None when its text is gone."""
    number = row["line"] - 1
    def code(text):
        return text.split("//", 1)[0].strip()

    if number < len(lines) and code(lines[number]) == row["old"]:
        return number
    matches = [index for index, text in enumerate(lines) if code(text) == row["old"]]
    return matches[0] if len(matches) == 1 else None


def read_survivors(path):
    """Mutants proved equivalent or waived, with the proof or the reason."""
    accepted = {}
    file = pathlib.Path(path)
    if file.exists():
        for line in file.read_text().splitlines():
            if line and not line.startswith("#"):
                identifier, verdict, reason = line.split("\t")
                accepted[identifier] = (verdict, reason)
    waived = [key for key, (verdict, _) in accepted.items() if verdict == "waived"]
    if len(waived) > 2:
        sys.exit(f"{len(waived)} mutants waived, at most two may be")
    return accepted


def snapshot(work):
    """One copy of the project's own files, taken before the first row, so every row sees the same tree."""
    tree = pathlib.Path(work) / "tree"
    if tree.exists():
        shutil.rmtree(tree)
    # scratch files of runs in progress are left behind
    listed = subprocess.run(["git", "ls-files", "--cached", "--others", "--exclude-standard"],
                            capture_output=True, text=True, check=True).stdout.splitlines()
    for name in listed:
        source = pathlib.Path(name)
        if source.is_file():
            (tree / source).parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(source, tree / source)
    return tree


def fresh_copy(name, args):
    copy = pathlib.Path(args.work) / name
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(args.tree, copy)
    return copy


def run_test(copy, test, log_name, args):
    """The test in the copy; returns its exit status (None on a time-out) and its output."""
    # JOBS tells the copy's make how many runs share the cores; the copy's make stays off the job
    # server, whose slot this runner holds for it
    command = f"make -s {test} BUILD_DIR=build JOBS={args.jobs}"
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    log = copy / log_name
    log.write_text("")
    status, _, _ = execute(command, log, args.timeout, cwd=copy, env=environment)
    return status, log.read_text(errors="replace")


def run_one(row, args):
    copy = fresh_copy(row["id"], args)
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = locate(lines, row)
    if index is None:
        return row, "line gone", ""
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))
    status, output = run_test(copy, row["test"], "mutant.log", args)
    if status is None:
        return row, "timed out", output
    if status == 0:
        return row, "survived", output
    logs = "".join(path.read_text(errors="replace") for path in (copy / "build").rglob("*.log"))
    if BUILD_ERROR.search(output + logs):
        return row, "does not build", output
    return row, "killed", output


def run_baseline(index, test, args):
    """The row's test on the copy as it is, which must pass for any kill to count."""
    copy = fresh_copy(f"baseline{index}", args)
    status, output = run_test(copy, test, "baseline.log", args)
    verdict = "timed out" if status is None else "passed" if status == 0 else "failed"
    return dict(id="base", file=str(copy), line=0, test=test), verdict, output


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", default="", help="comma-separated ids")
    parser.add_argument("--survivors", default="dv/mutants/survivors.tsv")
    args = parser.parse_args()

    rows = read_table(args.table)
    accepted = read_survivors(args.survivors)
    for row in rows:
        if row["id"] in accepted:
            print(f"{row['id']}  {accepted[row['id']][0]:15s} {row['file']}:{row['line']}  {accepted[row['id']][1]}")
    rows = [row for row in rows if row["id"] not in accepted]
    if args.only:
        wanted = set(args.only.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    pathlib.Path(args.work).mkdir(parents=True, exist_ok=True)
    args.tree = snapshot(args.work)
    results = []
    baselines = []
    # every test also runs once without a mutant, first in the queue, beside the rows
    tests = list(dict.fromkeys(row["test"] for row in rows))
    calls = [functools.partial(run_baseline, index, test, args) for index, test in enumerate(tests)]
    calls += [functools.partial(run_one, row, args) for row in rows]
    try:
        for result in run_in_order(calls, JobSlots(args.jobs)):
            if isinstance(result, Exception):
                raise result
            row, verdict, _ = result
            if row["id"] == "base":
                print(f"base {verdict:15s} {row['file']}  {row['test']}", flush=True)
                baselines.append(verdict)
                continue
            print(f"{row['id']}  {verdict:15s} {row['file']}:{row['line']}  {row['test']}", flush=True)
            results.append(verdict)
    except KeyboardInterrupt:
        stop_running()
        return 130
    killed = results.count("killed")
    print(f"{killed} killed, {len(results) - killed} not killed, {len(accepted)} proved equivalent or waived")
    failed = len(baselines) - baselines.count("passed")
    if failed:
        print(f"{failed} of {len(baselines)} tests fail without a mutant, so no kill counts")
        return 1
    return 0 if killed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
