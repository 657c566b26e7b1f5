#!/usr/bin/env python3
"""Runs the top-level test list in parallel and summarises the results."""

import argparse
import concurrent.futures
import pathlib
import re
import subprocess
import sys
import time


def read_list(path):
    runs = []
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) != 4:
            sys.exit(f"{path}:{number}: expected 'test build seed cycles', got '{line}'")
        name, build, seed, cycles = fields
        runs.append((name, build, int(seed), int(cycles)))
    return runs


def read_known(path):
    known = {}
    file = pathlib.Path(path)
    if not file.exists():
        return known
    for number, line in enumerate(file.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 2)
        if len(fields) < 3:
            sys.exit(f"{path}:{number}: expected 'test build reason', got '{line}'")
        known[(fields[0], fields[1])] = fields[2]
    return known


def run_one(run, args, builds):
    name, build, seed, cycles = run
    if build not in builds:
        return run, False, f"unknown build '{build}'", [], 0.0
    params = " ".join(
        args.param_format.format(name=key, value=value)
        for key, value in (item.split("=") for item in builds[build].split())
    )
    plusargs = f"+TEST={name} +SEED={seed} +CYCLES={cycles}"
    command = args.template.format(seed=seed, params=params, plusargs=plusargs, build=build, name=name)
    log = pathlib.Path(args.out) / f"{name}.{build}.{seed}.log"
    start = time.monotonic()
    try:
        result = subprocess.run(command, shell=True, capture_output=True, text=True,
                                timeout=args.timeout)
        output = result.stdout + result.stderr
        status = result.returncode
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace") if isinstance(expired.stdout, bytes) else (expired.stdout or "")
        output += f"\nwall-clock limit of {args.timeout} s reached\n"
        status = -1
    elapsed = time.monotonic() - start
    log.write_text(f"$ {command}\n{output}")
    passed = status == 0 and re.search(rf"^TEST {re.escape(name)} PASSED\s*$", output, re.M) is not None
    figures = re.findall(r"^FIGURE .*$", output, re.M)
    reason = "" if passed else f"exit {status}, see {log}"
    return run, passed, reason, figures, elapsed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--template", required=True)
    parser.add_argument("--param-format", required=True)
    parser.add_argument("--build", nargs=2, action="append", metavar=("NAME", "PARAMS"), required=True)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--select-builds", default="", help="space-separated builds to run, all when empty")
    args = parser.parse_args()

    builds = dict(args.build)
    runs = [run for run in read_list(args.list) if re.search(args.only, run[0])]
    if args.select_builds:
        selected = args.select_builds.split()
        print(f"runs of the builds {', '.join(selected)} only")
        runs = [run for run in runs if run[1] in selected]
    if not runs:
        sys.exit("no test selected")
    known = read_known(args.known)
    pathlib.Path(args.out).mkdir(parents=True, exist_ok=True)

    passed, failed, known_failed, fixed, figures = [], [], [], [], []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, run, args, builds) for run in runs]
        for future in concurrent.futures.as_completed(futures):
            run, ok, reason, run_figures, elapsed = future.result()
            name, build, seed, _ = run
            label = f"{name} ({build}, seed {seed})"
            figures += [f"{line} [{build}]" for line in run_figures]
            if ok:
                print(f"PASSED  {label}  {elapsed:.0f} s", flush=True)
                (fixed if (name, build) in known else passed).append(label)
            elif (name, build) in known:
                print(f"KNOWN   {label}  {reason}: {known[(name, build)]}", flush=True)
                known_failed.append(label)
            else:
                print(f"FAILED  {label}  {reason}", flush=True)
                failed.append(label)

    pathlib.Path(args.out, "figures.txt").write_text("".join(line + "\n" for line in figures))
    for line in sorted(figures):
        print(line)
    for label in fixed:
        print(f"listed as a known failure but passed: {label}")
    if known_failed:
        print(f"{len(known_failed)} known failures, each in the known-issues list: " + ", ".join(sorted(known_failed)))
    print(f"{len(passed) + len(fixed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
