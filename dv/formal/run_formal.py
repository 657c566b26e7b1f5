#!/usr/bin/env python3
import argparse
import functools
import re
import shlex
import shutil
import sys
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
from run_tests import JobSlots, execute, run_in_order, stop_running  # noqa: E402
FORMAL = ROOT / "dv" / "formal"
COPIED = ("rtl", "include", "dv/formal")
DEFAULT_DEPTH = 20
PROOF_MODES = ("prove", "bmc")


@dataclass
class Task:
    name: str
    mode: str
    depth: int
    engine: str

    def describe(self):
        if self.mode == "prove" and self.engine.startswith("abc pdr"):
            return "prove, pdr, unbounded"
        if self.mode == "prove":
            return f"prove, k-induction k={self.depth}, unbounded"
        if self.mode == "bmc":
            return f"bmc, depth {self.depth}, bounded"
        return f"{self.mode}, depth {self.depth}"


@dataclass
class Fault:
    ident: str
    path: str
    old: str
    new: str
    effect: str


@dataclass
class Proof:
    name: str
    folder: Path
    sby: Path
    tasks: list = field(default_factory=list)
    faults: list = field(default_factory=list)
    files: int = 0
    problem: str = ""


@dataclass
class Result:
    name: str
    passed: bool
    mode: str
    seconds: float
    note: str


def sections(text):
    found = {}
    current = None
    for raw in text.splitlines():
        line = raw.strip()
        heading = re.fullmatch(r"\[(\w+)\]", line)
        if heading:
            current = heading.group(1)
            found.setdefault(current, [])
        elif current is not None and line and not line.startswith("#"):
            found[current].append(line)
    return found


def for_task(lines, tags):
    chosen = []
    for line in lines:
        prefix = re.match(r"^([\w ~]+):\s*(.*)$", line)
        if prefix:
            names = prefix.group(1).split()
            wanted = [n for n in names if not n.startswith("~")]
            unwanted = [n[1:] for n in names if n.startswith("~")]
            if (wanted and not tags.intersection(wanted)) or tags.intersection(unwanted):
                continue
            chosen.append(prefix.group(2))
        else:
            chosen.append(line)
    return chosen


def parse_sby(path):
    found = sections(path.read_text())
    declared = []
    for line in found.get("tasks", []):
        words = line.replace(":", " ").split()
        if words:
            declared.append((words[0], set(words)))
    if not declared:
        declared = [("", set())]
    tasks = []
    for name, tags in declared:
        options = {}
        for line in for_task(found.get("options", []), tags):
            parts = line.split(None, 1)
            if len(parts) == 2:
                options[parts[0]] = parts[1].strip()
        engines = for_task(found.get("engines", []), tags)
        if "mode" not in options:
            raise ValueError(f"task '{name or 'default'}' has no mode")
        if not engines:
            raise ValueError(f"task '{name or 'default'}' has no engine")
        depth = int(options.get("depth", DEFAULT_DEPTH))
        tasks.append(Task(name, options["mode"], depth, engines[0]))
    return tasks


def unescape(text):
    return text.replace("\\t", "\t").replace("\\n", "\n").replace("\\\\", "\\")


def parse_faults(path):
    faults = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        columns = raw.split("\t")
        if len(columns) != 5 or not all(c.strip() for c in (columns[0], columns[1], columns[2])):
            raise ValueError(f"{path.name} line {number}: expected five tab-separated columns")
        ident, file_name, old, new, effect = columns
        faults.append(Fault(ident.strip(), file_name.strip(), unescape(old), unescape(new), effect))
    if not faults:
        raise ValueError(f"{path.name} lists no fault")
    return faults


def discover(only):
    proofs = []
    for folder in sorted(p for p in FORMAL.iterdir() if p.is_dir()):
        if folder.name.startswith((".", "_")):
            continue
        if only and folder.name != only:
            continue
        proof = Proof(folder.name, folder, folder / f"{folder.name}.sby")
        try:
            if not proof.sby.is_file():
                raise ValueError(f"missing {proof.sby.name}")
            proof.tasks = parse_sby(proof.sby)
            proof.files = len(sections(proof.sby.read_text()).get("files", []))
            faults = folder / "faults.tsv"
            if not faults.is_file():
                raise ValueError("missing faults.tsv")
            proof.faults = parse_faults(faults)
        except (ValueError, OSError) as error:
            proof.problem = str(error)
        proofs.append(proof)
    return proofs


def stage(proof, target):
    if target.exists():
        shutil.rmtree(target)
    source = target / "src"
    for part in COPIED:
        shutil.copytree(ROOT / part, source / part,
                        ignore=shutil.ignore_patterns("__pycache__", "*.pyc"))
    shutil.copy2(proof.sby, target / proof.sby.name)
    return source


def apply_fault(source, fault):
    path = source / fault.path
    if not path.is_file():
        raise ValueError(f"{fault.path} not found")
    text = path.read_text()
    count = text.count(fault.old)
    if count != 1:
        raise ValueError(f"old text found {count} times in {fault.path}")
    path.write_text(text.replace(fault.old, fault.new))


def run_sby(folder, sby_name, task, timeout):
    command = ["sby", "-f", "-j", "1", sby_name]
    if task:
        command.append(task)
    log = folder / (f"{task or 'default'}.log")
    log.write_text("")
    status, seconds, _ = execute(shlex.join(command), log, timeout, cwd=folder)
    workdir = folder / (f"{Path(sby_name).stem}_{task}" if task else Path(sby_name).stem)
    return status is None, seconds, log, workdir


def read_status(log, workdir):
    status = None
    status_file = workdir / "status"
    if status_file.is_file():
        words = status_file.read_text().split()
        if words:
            status = words[0]
    done = None
    if log.is_file():
        match = re.findall(r"DONE \((\w+), rc=\d+\)", log.read_text())
        if match:
            done = match[-1]
    if status is None and done is None:
        return None
    if status is not None and done is not None and status != done:
        return None
    return status or done


def counterexample(log, workdir):
    text = log.read_text() if log.is_file() else ""
    failed = re.findall(r"failed assertion (\S+) at (\S+) step (\d+)", text)
    traces = list(workdir.glob("engine_*/trace*.vcd")) if workdir.is_dir() else []
    if not failed or not traces:
        return None
    name, where, step = failed[0]
    return f"counterexample at step {step}, {where}"


def run_task(proof, task, out, timeout):
    label = f"{proof.name}/{task.name or 'default'}"
    folder = out / proof.name / (task.name or "default")
    try:
        stage(proof, folder)
    except OSError as error:
        return Result(label, False, task.describe(), 0.0, f"staging failed: {error}")
    timed_out, seconds, log, workdir = run_sby(folder, proof.sby.name, task.name, timeout)
    if timed_out:
        return Result(label, False, task.describe(), seconds, f"timed out after {timeout} s")
    status = read_status(log, workdir)
    if status is None:
        return Result(label, False, task.describe(), seconds, f"unparsed status, see {log}")
    if status != "PASS":
        return Result(label, False, task.describe(), seconds, f"{status}, see {log}")
    return Result(label, True, task.describe(), seconds, "")


def run_fault(proof, task, fault, out, timeout):
    label = f"{proof.name}/fault {fault.ident}"
    folder = out / proof.name / "faults" / fault.ident
    try:
        source = stage(proof, folder)
        apply_fault(source, fault)
    except (OSError, ValueError) as error:
        return Result(label, False, task.describe(), 0.0, f"not applied: {error}")
    timed_out, seconds, log, workdir = run_sby(folder, proof.sby.name, task.name, timeout)
    if timed_out:
        return Result(label, False, task.describe(), seconds, f"timed out after {timeout} s")
    status = read_status(log, workdir)
    if status is None:
        return Result(label, False, task.describe(), seconds, f"unparsed status, see {log}")
    if status != "FAIL":
        return Result(label, False, task.describe(), seconds,
                      f"{status} where a counterexample was required, see {log}")
    found = counterexample(log, workdir)
    if found is None:
        return Result(label, False, task.describe(), seconds, f"FAIL without a trace, see {log}")
    return Result(label, True, task.describe(), seconds, f"caught: {found}")


def report(result):
    verdict = "PASS" if result.passed else "FAIL"
    line = f"{result.name:<28} {verdict:<5} {result.mode:<36} {result.seconds:8.1f} s"
    if result.note:
        line += f"  {result.note}"
    print(line, flush=True)


def main():
    parser = argparse.ArgumentParser(description="SymbiYosys proofs and their planted faults")
    parser.add_argument("--out", required=True, type=Path, help="work folder")
    parser.add_argument("--jobs", type=int, default=1, help="runs in parallel without a job server of make")
    parser.add_argument("--only", default="", help="run one proof")
    parser.add_argument("--no-faults", action="store_true", help="skip the planted faults")
    parser.add_argument("--timeout", type=int, default=900, help="seconds for each run")
    args = parser.parse_args()

    if shutil.which("sby") is None:
        print("formal: sby is not on PATH", flush=True)
        return 1

    out = args.out.resolve()
    out.mkdir(parents=True, exist_ok=True)
    proofs = discover(args.only)
    if not proofs:
        print(f"formal: no proof found{' named ' + args.only if args.only else ''}", flush=True)
        return 1

    # the largest proofs first, each proof's inductions ahead of its searches, so that the long
    # runs start at once and none is left running alone at the end
    proofs.sort(key=lambda proof: proof.files, reverse=True)
    rank = {"prove": 0, "cover": 1, "bmc": 2}
    results = []
    work = []
    for proof in proofs:
        if proof.problem:
            results.append(Result(proof.name, False, "-", 0.0, proof.problem))
            report(results[-1])
            continue
        proving = [t for t in proof.tasks if t.mode in PROOF_MODES]
        if not proving:
            results.append(Result(proof.name, False, "-", 0.0, "no prove or bmc task"))
            report(results[-1])
            continue
        for task in sorted(proof.tasks, key=lambda task: rank.get(task.mode, len(rank))):
            work.append((run_task, (proof, task, out, args.timeout)))
        if args.no_faults:
            print(f"{proof.name + '/faults':<28} SKIP  {len(proof.faults)} planted faults not run "
                  f"(--no-faults)", flush=True)
            continue
        # a planted fault must give a counterexample, which only a bounded search returns
        searching = [t for t in proving if t.mode == "bmc"] or proving
        for fault in proof.faults:
            work.append((run_fault, (proof, searching[0], fault, out, args.timeout)))

    calls = [functools.partial(function, *arguments) for function, arguments in work]
    try:
        for result in run_in_order(calls, JobSlots(args.jobs)):
            if isinstance(result, Exception):  # a crash of one run is that run's failure
                result = Result("formal", False, "-", 0.0, f"runner error: {result!r}")
            results.append(result)
            report(result)
    except KeyboardInterrupt:
        stop_running()
        return 130

    failed = [r for r in results if not r.passed]
    print(f"formal: {len(results) - len(failed)} as required, {len(failed)} not", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
