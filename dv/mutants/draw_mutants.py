#!/usr/bin/env python3
"""Draws mutant lines from the RTL units with shuf and picks each fault from a fixed operator list.

New rows are appended to the table; rows already in it are kept as they are.
"""

import argparse
import hashlib
import pathlib
import re
import subprocess
import sys

from run_mutants import locate

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?=\s*[^=])", "<"),
    (r"(?<![<=!])<(?![<=])", "<="),
    (r">=", ">"),
    (r"(?<![->=])>(?![>=])", ">="),
    (r"\+ 1'b1", "- 1'b1"),
    (r"- 1'b1", "+ 1'b1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?=[a-z(])", ""),
    (r"~(?=[a-z(])", ""),
    (r" & ", " | "),
    (r" \| ", " & "),
]

CONTROL = re.compile(r"\b(if|else|case|valid|ready|pop|push|grant|full|empty|count|credit|fatal|state|busy|done|stall|pending|wake|youngest|match)\b")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|parameter|localparam|input|output|typedef|function|endfunction|end\b|begin\b|\)|\(|assert|cover|property|endproperty)")
# reset branches and generate conditions make faults that any test catches or that do not build
TRIVIAL = re.compile(r"rst_n|:\s*g_\w+|\bgenvar\b")
LVALUE = re.compile(r"[\w\.\[\]:+'-]+\s*$")


def is_assignment(code, position):
    """True where the <= at position is a non-blocking assignment, not a compare."""
    before = LVALUE.sub("", code[:position].rstrip()).rstrip()
    return before == "" or before.endswith((")", "else", "begin"))


def candidates(files):
    lines = []
    for file in files:
        texts = pathlib.Path(file).read_text().splitlines()
        codes = [text.split("//", 1)[0].strip() for text in texts]
        for number, text in enumerate(texts, 1):
            code = text.split("//", 1)[0]
            if not code.strip() or SKIP.match(code) or TRIVIAL.search(code):
                continue
            # the runner finds a moved line by its text, which must then be the only such line
            if codes.count(code.strip()) > 1:
                continue
            if mutate(code) is not None:
                kind = "control" if CONTROL.search(code) else "data"
                lines.append(f"{file}\t{number}\t{kind}")
    return lines


def shuffled(lines, seed):
    source = pathlib.Path(f"build/mutants/shuf_source_{seed}")
    source.parent.mkdir(parents=True, exist_ok=True)
    # A repeated byte made shuf return the lines in their own order, only rotated, so the
    # source is a hash stream of the seed instead.
    source.write_bytes(b"".join(hashlib.sha256(f"{seed}:{block}".encode()).digest() for block in range(4096)))
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(lines) + "\n",
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def mutate(text):
    code, _, comment = text.partition("//")
    for pattern, replacement in OPERATORS:
        match = next((m for m in re.finditer(pattern, code)
                      if not (code[m.start():m.start() + 2] == "<=" and is_assignment(code, m.start()))), None)
        if match:
            new_code = code[:match.start()] + replacement + code[match.end():]
            return code.rstrip(), new_code.rstrip()
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--unit", action="append", nargs=3, metavar=("NAME", "TEST", "FILES"),
                        required=True, help="unit name, the test that should catch it, comma-separated files")
    parser.add_argument("--count", type=int, required=True, help="rows to add for each unit")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    rows = table.read_text().splitlines() if table.exists() else []
    taken = set()
    for row in rows:
        if row and not row.startswith("#"):
            _, file, number, _, old, _, _ = row.split("\t")
            taken.add((file, number))
            # a row whose line has moved holds it at its current place as well
            if pathlib.Path(file).exists():
                index = locate(pathlib.Path(file).read_text().splitlines(), dict(line=int(number), old=old))
                if index is not None:
                    taken.add((file, str(index + 1)))
    next_id = 1 + max((int(row.split("\t")[0][1:]) for row in rows if row and not row.startswith("#")), default=0)
    added = []
    for unit, test, file_list in args.unit:
        # lines of earlier rows are passed over, so that a later draw on the same file adds rows
        drawn = [line for line in shuffled(candidates(file_list.split(",")), args.seed)
                 if tuple(line.split("\t")[:2]) not in taken]
        control = [line for line in drawn if line.endswith("control")]
        data = [line for line in drawn if line.endswith("data")]
        picks = control[: (args.count + 1) // 2] + data[: args.count // 2]
        picks += [line for line in drawn if line not in picks][: args.count - len(picks)]
        for pick in picks:
            file, number, kind = pick.split("\t")
            if (file, number) in taken:
                continue
            text = pathlib.Path(file).read_text().splitlines()[int(number) - 1]
            fault = mutate(text)
            if fault is None:
                continue
            old, new = fault
            added.append(f"M{next_id:02d}\t{file}\t{number}\t{kind}\t{old.strip()}\t{new.strip()}\t{test}")
            taken.add((file, number))
            next_id += 1
    if not rows:
        rows = ["# Deliberate test bugs: each row is a one-line fault planted in a copy of the design, never in it.",
                "# id\tfile\tline\tkind\told text\tnew text\ttest that must catch it"]
    table.write_text("\n".join(rows + added) + "\n")
    print(f"{len(added)} rows added to {table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
