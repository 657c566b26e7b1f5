#!/usr/bin/env python3
"""Applies each mutant of the table to a copy of the repository and runs its test there.

A mutant is killed when its test fails; a run that does not build is reported as such, never as a kill.
"""

import argparse
import concurrent.futures
import pathlib
import shutil
import subprocess
import sys


def read_table(path):
    rows = []
    for line in pathlib.Path(path).read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        identifier, file, number, kind, old, new, test = line.split("\t")
        rows.append(dict(id=identifier, file=file, line=int(number), kind=kind, old=old, new=new, test=test))
    return rows


def run_one(row, args):
    copy = pathlib.Path(args.work) / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(".", copy, ignore=shutil.ignore_patterns("build", ".git"))
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    original = lines[row["line"] - 1]
    if row["old"] not in original:
        return row, "line gone", ""
    lines[row["line"] - 1] = original.replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))
    command = f"make -s {row['test']} BUILD_DIR=build JOBS=1"
    result = subprocess.run(command, shell=True, cwd=copy, capture_output=True, text=True, timeout=args.timeout)
    output = result.stdout + result.stderr
    (copy / "mutant.log").write_text(output)
    if result.returncode == 0:
        return row, "survived", output
    if "does not build" in output or "syntax error" in output.lower() or "%Error" in output:
        return row, "does not build", output
    return row, "killed", output


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", default="", help="comma-separated ids")
    args = parser.parse_args()

    rows = read_table(args.table)
    if args.only:
        wanted = set(args.only.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    pathlib.Path(args.work).mkdir(parents=True, exist_ok=True)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, verdict, _ in pool.map(lambda row: run_one(row, args), rows):
            print(f"{row['id']}  {verdict:15s} {row['file']}:{row['line']}  {row['test']}", flush=True)
            results.append(verdict)
    killed = results.count("killed")
    print(f"{killed} killed, {len(results) - killed} not killed")
    return 0 if killed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
