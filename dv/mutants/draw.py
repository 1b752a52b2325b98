#!/usr/bin/env python3
# ============================================================================
# draw.py : draws mutant lines with shuf and picks each fault
# ============================================================================
"""Adds rows to mutants.tsv for the units named on the command line.

Each unit is given as FILE[+FILE...]:TEST:COUNT, with RTL file stems. Its
lines are drawn with shuf from a fixed random source, half from control
logic and half from datapath logic (the odd row goes to control). Each drawn
line gets the first operator of the fixed list below that applies to it.
Rows already in the table are kept as they are, and a line already in the
table is never drawn again. Only synthesized logic is drawn: lines in an
`ifndef SYNTHESIS block or below a ruled Assertions title are left out. With
--since REV, only the lines that differ from git revision REV are drawn, so a
later draw can cover the new and changed lines of a feature.

usage: draw.py [--since REV] UNIT:TEST:COUNT ...
"""

import csv
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]
SEED = "murnavo-pcu-mutants"
NOTE = ("# Deliberate test bugs: one-line RTL faults that run.py applies to copies under\n"
        "# build/mutants, never to the RTL itself. Rows are only ever added.\n")

# Fixed operator lists, tried in order: (name, pattern, replacement)
CONTROL_OPS = [
    ("negate-if", r"\bif \((.*)\) begin", r"if (!(\1)) begin"),
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("true-to-false", r"1'b1", "1'b0"),
    ("false-to-true", r"1'b0", "1'b1"),
]
DATA_OPS = [
    ("add-to-sub", r"(?<![+])\+(?![+:])", "-"),
    ("sub-to-add", r"(?<![-])-(?![-:>])", "+"),
    ("or-to-and", r"(?<![|])\|(?![|])", "&"),
    ("and-to-or", r"(?<![&])&(?![&])", "|"),
    ("xor-to-or", r"\^", "|"),
    ("index-up", r"\[(\d+)\]", None),
    ("const-up", r"(\d+)'d(\d+)", None),
]

CONTROL_HINT = re.compile(r"\bif \(|\bcase\b|\?|_valid|_ready|_req|_ack|_en\b|pending|state|_q <= 1'b")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|parameter|localparam|typedef|input|output|logic|for \(genvar|end\b|begin\b|\)|$)")
# Enumeration members only rename an encoding
ENUM_MEMBER = re.compile(r"^\s*\w+\s*=\s*\d*'[dbh][0-9a-fA-F_]+\s*,?\s*$")
# Declarations, and the reset branch of every flop, are never mutated
DECLARATION = re.compile(r"^\s*\w+(\s*\[[^]]*\])*\s+\w+(\s*\[[^]]*\])*\s*;")
RESET_BRANCH = re.compile(r"if \(!rst_ni\)")


def apply(ops, text):
    for name, pattern, repl in ops:
        match = re.search(pattern, text)
        if not match:
            continue
        if name == "index-up":
            new = text[: match.start()] + "[%d]" % (int(match.group(1)) + 1) + text[match.end():]
        elif name == "const-up":
            new = text[: match.start()] + "%s'd%d" % (match.group(1), int(match.group(2)) + 1) + text[match.end():]
        else:
            new = text[: match.start()] + re.sub(pattern, repl, match.group(0), count=1) + text[match.end():]
        if new != text:
            return name, new
    return None


SIM_ONLY_START = re.compile(r"^\s*`ifndef\s+SYNTHESIS\b")
CONDITIONAL_START = re.compile(r"^\s*`if(n?def)\b")
CONDITIONAL_ELSE = re.compile(r"^\s*`(else|elsif)\b")
CONDITIONAL_END = re.compile(r"^\s*`endif\b")
ASSERTIONS_TITLE = re.compile(r"^\s*//\s*Assertions\s*$")


def candidates(path):
    control, data = [], []
    # Depth of nested conditionals, and the depth at which a simulation-only
    # branch started
    depth = 0
    sim_only = None
    in_assertions = False
    with open(path) as handle:
        for number, text in enumerate(handle, start=1):
            body = text.rstrip("\n")
            if SIM_ONLY_START.match(body):
                depth += 1
                if sim_only is None:
                    sim_only = depth
                continue
            if CONDITIONAL_START.match(body):
                depth += 1
                continue
            if CONDITIONAL_ELSE.match(body):
                if sim_only == depth:
                    sim_only = None
                continue
            if CONDITIONAL_END.match(body):
                if sim_only == depth:
                    sim_only = None
                depth -= 1
                continue
            if ASSERTIONS_TITLE.match(body):
                in_assertions = True
            if sim_only is not None or in_assertions:
                continue
            if SKIP.match(body) or DECLARATION.match(body) or RESET_BRANCH.search(body) \
                    or ENUM_MEMBER.match(body):
                continue
            if "MVP_" in body or "assert" in body or "|->" in body or "|=>" in body:
                continue
            if CONTROL_HINT.search(body) and apply(CONTROL_OPS, body):
                control.append((number, body))
            elif apply(DATA_OPS, body):
                data.append((number, body))
    return control, data


def changed_lines(path, revision):
    """Numbers of the lines of path that differ from the file at revision."""
    out = subprocess.run(["git", "diff", "-U0", revision, "--", path], cwd=ROOT,
                         capture_output=True, text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", out, re.MULTILINE):
        first, count = int(match.group(1)), int(match.group(2) or "1")
        numbers.update(range(first, first + count))
    return numbers


def shuffled(items, tag):
    """Returns the items in the order shuf gives with the fixed random source."""
    if not items:
        return []
    work = os.path.join(ROOT, "build", "mutants")
    os.makedirs(work, exist_ok=True)
    item_file = os.path.join(work, "draw-%s.txt" % tag)
    seed_file = os.path.join(work, "draw-seed.bin")
    with open(item_file, "w") as handle:
        handle.write("".join("%d\n" % index for index in range(len(items))))
    with open(seed_file, "wb") as handle:
        handle.write((SEED * 4096).encode())
    out = subprocess.run(["shuf", "--random-source=" + seed_file, item_file],
                         capture_output=True, text=True, check=True).stdout
    return [items[int(row)] for row in out.split()]


def main():
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            rows = list(csv.DictReader((line for line in handle if not line.startswith("#")), delimiter="\t"))
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    args = sys.argv[1:]
    since = None
    if args[:1] == ["--since"]:
        since, args = args[1], args[2:]
    for spec in args:
        stems, test, count = spec.split(":")
        count = int(count)
        pools = {"control": [], "data": []}
        for stem in stems.split("+"):
            path = os.path.join("rtl", stem + ".sv")
            control, data = candidates(os.path.join(ROOT, path))
            if since is not None:
                fresh = changed_lines(path, since)
                control = [(n, t) for n, t in control if n in fresh]
                data = [(n, t) for n, t in data if n in fresh]
            pools["control"] += [(path, n, t) for n, t in control if (path, str(n)) not in taken]
            pools["data"] += [(path, n, t) for n, t in data if (path, str(n)) not in taken]
        unit = stems.split("+")[0]
        picks = [("control", line) for line in shuffled(pools["control"], unit + "-control")[: (count + 1) // 2]]
        picks += [("data", line) for line in shuffled(pools["data"], unit + "-data")[: count // 2]]
        for kind, (path, number, text) in picks:
            name, new = apply(CONTROL_OPS if kind == "control" else DATA_OPS, text)
            rows.append({"id": "M%02d" % next_id, "unit": unit, "file": path, "line": str(number),
                         "kind": kind, "operator": name, "old": text.strip(), "new": new.strip(),
                         "test": test})
            taken.add((path, str(number)))
            next_id += 1
    with open(TABLE, "w", newline="") as handle:
        handle.write(NOTE)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print("%d rows in %s" % (len(rows), os.path.relpath(TABLE, ROOT)))


if __name__ == "__main__":
    main()
