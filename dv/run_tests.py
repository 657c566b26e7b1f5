#!/usr/bin/env python3
"""Runs the top-level test lists in parallel and summarises the results."""

import argparse
import functools
import os
import pathlib
import queue
import re
import select
import signal
import subprocess
import sys
import threading
import time


class JobSlots:
    """JOBS slots for runs, or the slots of make's job server when make passes one down.

    The runner holds one slot of make's of its own, as every job of make does, and takes a token
    from the server for each further run, so that checks started side by side share one pool.
    """

    def __init__(self, jobs):
        self.free = threading.Semaphore(max(1, jobs))
        self.lock = threading.Lock()
        self.own_free = True
        self.reader = None
        self.writer = None
        auth = re.findall(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        if auth:
            try:
                self.reader = os.open(auth[-1], os.O_RDONLY | os.O_NONBLOCK)
                self.writer = os.open(auth[-1], os.O_WRONLY)
            except OSError:
                self.reader = self.writer = None

    def shared(self):
        return self.reader is not None

    def acquire(self):
        if self.reader is None:
            self.free.acquire()
            return None
        while True:
            with self.lock:
                if self.own_free:
                    self.own_free = False
                    return b""
            ready, _, _ = select.select([self.reader], [], [], 0.2)
            if not ready:
                continue
            try:
                token = os.read(self.reader, 1)
            except BlockingIOError:
                continue
            if token:
                return token

    def release(self, token):
        if token is None:
            self.free.release()
        elif token:
            os.write(self.writer, token)
        else:
            with self.lock:
                self.own_free = True


def run_in_order(calls, slots):
    """Starts the calls in their order, each once a slot is free, and yields their results as they end.

    A call that raises yields its exception.
    """
    done = queue.Queue()

    def work(call, token):
        try:
            result = call()
        except Exception as error:
            result = error
        finally:
            slots.release(token)
        done.put(result)

    def dispatch():
        for call in calls:
            token = slots.acquire()
            threading.Thread(target=work, args=(call, token), daemon=True).start()

    threading.Thread(target=dispatch, daemon=True).start()
    for _ in calls:
        yield done.get()


RUNNING = set()
RUNNING_LOCK = threading.Lock()


def stop_running():
    with RUNNING_LOCK:
        for pid in list(RUNNING):
            try:
                os.killpg(pid, signal.SIGKILL)
            except ProcessLookupError:
                pass


def execute(command, log, timeout, cwd=None, env=None):
    """Runs one shell command with its output appended to log.

    Returns the exit status (None on the time limit), the wall seconds and the processor seconds
    of the command and every process under it.
    """
    timed_out = threading.Event()

    def expire(pid):
        timed_out.set()
        try:
            os.killpg(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    start = time.monotonic()
    with open(log, "a") as out:
        process = subprocess.Popen(command, shell=True, stdout=out, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, cwd=cwd, env=env,
                                   start_new_session=True)
    with RUNNING_LOCK:
        RUNNING.add(process.pid)
    timer = threading.Timer(timeout, expire, (process.pid,))
    timer.start()
    try:
        _, status, usage = os.wait4(process.pid, 0)
    finally:
        timer.cancel()
        with RUNNING_LOCK:
            RUNNING.discard(process.pid)
    process.returncode = os.waitstatus_to_exitcode(status)
    elapsed = time.monotonic() - start
    processor = usage.ru_utime + usage.ru_stime
    if timed_out.is_set():
        with open(log, "a") as out:
            out.write(f"\nwall-clock limit of {timeout} s reached\n")
        return None, elapsed, processor
    return process.returncode, elapsed, processor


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
    """The listed runs, each with the error it is expected to fail on and its reason."""
    known = {}
    file = pathlib.Path(path)
    if not file.exists():
        sys.exit(f"{path}: no such file")
    for number, line in enumerate(file.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 2)
        match = re.fullmatch(r"/(.+?)/(?:\s+(.*))?", fields[2]) if len(fields) == 3 else None
        if not match or not match.group(2):
            sys.exit(f"{path}:{number}: expected 'test build /expected error/ reason', got '{line}'")
        try:
            expected = re.compile(match.group(1))
        except re.error as error:
            sys.exit(f"{path}:{number}: the expected error /{match.group(1)}/ does not parse: {error}")
        if expected.search(""):
            sys.exit(f"{path}:{number}: the expected error /{match.group(1)}/ matches any message")
        known[(fields[0], fields[1])] = (expected, match.group(2))
    return known


def read_left_out(path):
    pairs = set()
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) != 2:
            sys.exit(f"{path}:{number}: expected 'test build', got '{line}'")
        pairs.add((fields[0], fields[1]))
    return pairs


def build_size(params):
    values = dict(item.split("=", 1) for item in params.split())
    return int(values.get("NUM_HOSTS", 1))


def plural(count, noun):
    return f"{count} {noun}" + ("" if count == 1 else "s")


def describe_exit(status):
    if status < 0:
        return f"killed by signal {-status}"
    if status >= 128:
        return f"killed by signal {status - 128}"
    return f"exit {status}"


def judge_known(name, errors, expected):
    """Why a listed run that ended on an error is not its known failure, or None when it is.

    Errors after the fatal line of the finish report are the simulator's own ending.
    """
    finish = next((index for index, line in enumerate(errors)
                   if re.search(rf"TEST {re.escape(name)} FAILED\s*$", line)), None)
    tally = None
    unexpected = []
    matched = 0
    for line in errors[:finish]:
        counts = re.search(rf"TEST {re.escape(name)}: (\d+) testbench and (\d+) model errors", line)
        if counts:
            tally = (int(counts.group(1)), int(counts.group(2)))
        elif expected.search(line):
            matched += 1
        else:
            unexpected.append(line)
    first = f", first: {unexpected[0]}" if unexpected else ""
    if finish is None:
        return f"it did not reach its finish report and has {plural(len(unexpected), 'other error')}{first}"
    if unexpected:
        return f"{plural(len(unexpected), 'other error')}{first}"
    if not matched:
        return "the expected error was not reported"
    if tally != (matched, 0):
        counted = f"{tally[0]} testbench and {tally[1]} model errors" if tally else "no error count"
        return f"its finish report gives {counted} against {matched} expected"
    return None


def run_one(run, args, builds, known):
    """Runs one test; its outcome is PASSED, KNOWN or FAILED."""
    name, build, seed, cycles = run
    if build not in builds:
        return run, "FAILED", f"unknown build '{build}'", [], 0.0, 0.0
    params = " ".join(
        args.param_format.format(name=key, value=value)
        for key, value in (item.split("=") for item in builds[build].split())
    )
    plusargs = f"+TEST={name} +SEED={seed} +CYCLES={cycles}"
    command = args.template.format(seed=seed, params=params, plusargs=plusargs, build=build, name=name)
    log = pathlib.Path(args.out) / f"{name}.{build}.{seed}.log"
    log.write_text(f"$ {command}\n")
    status, elapsed, processor = execute(command, log, args.timeout)
    output = log.read_text(errors="replace")
    figures = re.findall(r"^FIGURE .*$", output, re.M)
    errors = [line.strip() for line in output.splitlines() if args.error_line.search(line)]
    reported_pass = re.search(rf"^TEST {re.escape(name)} PASSED\s*$", output, re.M) is not None
    if status == 0 and reported_pass and not errors:
        return run, "PASSED", "", figures, elapsed, processor

    if status is None:
        reason = f"timed out after {args.timeout} s"
    elif status == 0 and reported_pass:
        reason = f"passed with {plural(len(errors), 'error')}, first: {errors[0]}"
    else:
        reason = describe_exit(status)

    # a listed run is known only when it ended on its own error exit with the expected error alone
    if (name, build) in known:
        expected, _ = known[(name, build)]
        reason += f", listed for /{expected.pattern}/"
        if status is not None and 0 < status < 128:
            miss = judge_known(name, errors, expected)
            if miss is None:
                shown = next(expected.search(line).group(0) for line in errors if expected.search(line))
                return run, "KNOWN", f"failed as listed ({shown}), see {log}", figures, elapsed, processor
            reason += f" but {miss}"
    return run, "FAILED", f"{reason}, see {log}", figures, elapsed, processor


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True, action="append", help="a test list, given once or more")
    parser.add_argument("--known", required=True, help="the known failures")
    parser.add_argument("--error-line", required=True,
                        help="regular expression on a line that the simulator prints for an error, a fatal "
                             "error or a failed assertion")
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=4, help="runs at once, without a job server of make")
    parser.add_argument("--template", required=True)
    parser.add_argument("--param-format", required=True)
    parser.add_argument("--build", nargs=2, action="append", metavar=("NAME", "PARAMS"), required=True)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--select-builds", default="", help="space-separated builds to run, all when empty")
    parser.add_argument("--leave-out", action="append", default=[],
                        help="a list of 'test build' pairs not to run, given once or more")
    args = parser.parse_args()
    try:
        args.error_line = re.compile(args.error_line)
    except re.error as error:
        sys.exit(f"--error-line does not parse: {error}")
    if args.error_line.search(""):
        sys.exit(f"--error-line /{args.error_line.pattern}/ matches every line")

    builds = dict(args.build)
    runs = [run for path in args.list for run in read_list(path)]
    for path in args.leave_out:
        pairs = read_left_out(path)
        # a line that names no run is refused, so the list follows renamed tests
        stale = pairs - {(run[0], run[1]) for run in runs}
        if stale:
            sys.exit(f"{path}: no run in the lists for " + ", ".join(f"{name} {build}" for name, build in sorted(stale)))
        runs = [run for run in runs if (run[0], run[1]) not in pairs]
        print(f"{len(pairs)} runs left out, as {path} lists")
    runs = [run for run in runs if re.search(args.only, run[0])]
    if args.select_builds:
        selected = args.select_builds.split()
        print(f"runs of the builds {', '.join(selected)} only")
        runs = [run for run in runs if run[1] in selected]
    if not runs:
        sys.exit("no test selected")
    known = read_known(args.known)
    pathlib.Path(args.out).mkdir(parents=True, exist_ok=True)

    # longest first, so that no long run is left alone at the end: the cycle limit times the hosts
    runs.sort(key=lambda run: run[3] * build_size(builds.get(run[1], "")), reverse=True)

    slots = JobSlots(args.jobs)
    start = time.monotonic()
    passed, failed, known_failed, fixed, figures = [], [], [], [], []
    processor_total = {}
    calls = [functools.partial(run_one, run, args, builds, known) for run in runs]
    try:
        for result in run_in_order(calls, slots):
            if isinstance(result, Exception):
                raise result
            run, outcome, reason, run_figures, elapsed, processor = result
            name, build, seed, _ = run
            processor_total[build] = processor_total.get(build, 0.0) + processor
            label = f"{name} ({build}, seed {seed})"
            times = f"{elapsed:.0f} s, {processor:.0f} s of processor time"
            figures += [f"{line} [{build}]" for line in run_figures]
            if outcome == "PASSED":
                print(f"PASSED  {label}  {times}", flush=True)
                (fixed if (name, build) in known else passed).append(label)
            elif outcome == "KNOWN":
                print(f"KNOWN   {label}  {reason}: {known[(name, build)][1]}", flush=True)
                known_failed.append(label)
            else:
                print(f"FAILED  {label}  {reason}  {times}", flush=True)
                failed.append(label)
    except KeyboardInterrupt:
        stop_running()
        return 130

    pathlib.Path(args.out, "figures.txt").write_text("".join(line + "\n" for line in figures))
    for line in sorted(figures):
        print(line)
    for label in fixed:
        print(f"listed as a known failure but passed: {label}")
    if known_failed:
        print(f"{len(known_failed)} known failures, each in the known-issues list: " + ", ".join(sorted(known_failed)))
    shares = ", ".join(f"{build} {seconds:.0f} s" for build, seconds in sorted(processor_total.items()))
    print(f"{len(runs)} runs in {time.monotonic() - start:.0f} s, {sum(processor_total.values()):.0f} s of "
          f"processor time ({shares}), {'slots of the make job server' if slots.shared() else f'{args.jobs} jobs'}")
    print(f"{len(passed) + len(fixed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
