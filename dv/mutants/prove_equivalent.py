#!/usr/bin/env python3
"""Proves a surviving mutant equivalent to the design with eqy, on the unit that holds its line."""

import argparse
import pathlib
import subprocess
import sys

from run_mutants import locate

CONFIG = """[gold]
read_slang {package} {sources} {gold} {parameters} --top {top}
prep -top {top}

[gate]
read_slang {package} {sources} {gate} {parameters} --top {top}
prep -top {top}

[strategy sat]
use sat
depth {depth}

[strategy sby]
use sby
depth {depth}
engine smtbmc bitwuzla
"""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("id")
    parser.add_argument("--top", required=True, help="module that holds the mutated line")
    parser.add_argument("--parameter", action="append", default=[], help="NAME=VALUE, to keep the proof small")
    parser.add_argument("--source", action="append", default=[], help="another file the unit needs")
    parser.add_argument("--depth", type=int, default=4)
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--work", default="build/mutants/equivalence")
    parser.add_argument("--jobs", type=int, default=8, help="partitions proved in parallel")
    args = parser.parse_args()

    rows = [line.split("\t") for line in pathlib.Path(args.table).read_text().splitlines()
            if line and not line.startswith("#")]
    row = next((row for row in rows if row[0] == args.id), None)
    if row is None:
        sys.exit(f"{args.id} is not in {args.table}")
    _, file, number, _, old, new, _ = row
    work = pathlib.Path(args.work, args.id).resolve()
    work.mkdir(parents=True, exist_ok=True)
    lines = pathlib.Path(file).read_text().splitlines(keepends=True)
    index = locate(lines, dict(line=int(number), old=old))
    if index is None:
        sys.exit(f"{args.id}: {file} no longer holds the old text on one line")
    lines[index] = lines[index].replace(old, new, 1)
    (work / "mutant.sv").write_text("".join(lines))
    config = CONFIG.format(package=pathlib.Path("rtl/edg_pkg.sv").resolve(), gold=pathlib.Path(file).resolve(),
                           gate=work / "mutant.sv", top=args.top, depth=args.depth,
                           sources=" ".join(str(pathlib.Path(item).resolve()) for item in args.source),
                           parameters=" ".join(f"-G {item}" for item in args.parameter))
    (work / "proof.eqy").write_text(config)
    result = subprocess.run(["eqy", "-f", "proof.eqy", "-j", str(args.jobs)], cwd=work, capture_output=True, text=True)
    (work / "eqy.log").write_text(result.stdout + result.stderr)
    verdict = "equivalent" if result.returncode == 0 and "PASS" in result.stdout else "not proved"
    print(f"{args.id}: {verdict} (see {work / 'eqy.log'})")
    return 0 if verdict == "equivalent" else 1


if __name__ == "__main__":
    sys.exit(main())
