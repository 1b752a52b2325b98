#!/usr/bin/env python3
# ============================================================================
# run.py : applies each mutant to a copy and runs its test
# ============================================================================
"""Runs the rows of mutants.tsv and fails unless every mutant is killed.

Each mutant is applied to its own copy of rtl/, dv/ and sw/ under build/mutants,
and the row's make target is run there. A mutant is killed when the test
fails at run time, the testbench's cycle watchdog included. A build error or
a wall-clock time-out is no kill. A survivor whose waiver in waivers.tsv names
a module is checked for equivalence with eqy against the unmutated module, and
passes only when the proof succeeds. The proof column may name an .eqy file in
this folder after the module, whose sections are added to the configuration
for that row. Other rows named in waivers.tsv are reported and not counted
against the result. Rows named in dropped.tsv did not build and are not run.

usage: run.py [-j JOBS] [ID ...]
"""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
import threading

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")
DROPPED = os.path.join(ROOT, "dv", "mutants", "dropped.tsv")
WORK = os.path.join(ROOT, "build", "mutants")
TIMEOUT_S = 600
BUILD_ERROR = re.compile(r"Exiting due to \d+ error|: error:|No rule to make target")
RTL_LIST = os.path.join(ROOT, "rtl", "mvp_pcu.f")

# Gold and gate are read alike, except that the gate accepts an out-of-range
# select, which Verilator builds and slang refuses by default
EQY_CONFIG = """[gold]
read_slang -DSYNTHESIS -I {root}/rtl --top {top} {gold}
prep -top {top}
memory_map
opt_clean

[gate]
read_slang -Wno-error=range-oob -DSYNTHESIS -I {copy}/rtl --top {top} {gate}
prep -top {top}
memory_map
opt_clean

[strategy sat]
use sat
depth 2
"""


class Slots:
    """Job slots of the make jobserver this run was started under. The run
    holds one slot of its own and takes a token from the jobserver's fifo for
    each further row, so that the rows share make's -j with the other targets.
    Without a fifo jobserver every worker runs at once."""

    def __init__(self):
        self.fifo = None
        self.own = 1
        self.lock = threading.Lock()
        for flag in os.environ.get("MAKEFLAGS", "").split():
            if flag.startswith("--jobserver-auth=fifo:"):
                try:
                    self.fifo = os.open(flag[len("--jobserver-auth=fifo:"):], os.O_RDWR)
                except OSError:
                    self.fifo = None

    def take(self):
        with self.lock:
            if self.fifo is None or self.own:
                self.own -= 1
                return None
        return os.read(self.fifo, 1)

    def give(self, token):
        if token is None:
            with self.lock:
                self.own += 1
        else:
            os.write(self.fifo, token)


def rtl_sources(base):
    with open(RTL_LIST) as handle:
        names = [line.strip() for line in handle
                 if line.strip().endswith(".sv") and not line.startswith("//")]
    return " ".join(name.replace("${MVP_ROOT}", base) for name in names)


def prove(copy, proof):
    """Runs eqy on the mutated module against the original; True when proved."""
    top, *extra = proof.split()
    config = os.path.join(copy, "equiv.eqy")
    with open(config, "w") as handle:
        handle.write(EQY_CONFIG.format(root=ROOT, copy=copy, top=top,
                                       gold=rtl_sources(ROOT), gate=rtl_sources(copy)))
        for name in extra:
            with open(os.path.join(ROOT, "dv", "mutants", name)) as sections:
                handle.write("\n" + sections.read())
    try:
        result = subprocess.run(["eqy", "-f", config, "-d", os.path.join(copy, "equiv")],
                                capture_output=True, text=True, timeout=TIMEOUT_S)
    except subprocess.TimeoutExpired:
        return False
    with open(os.path.join(copy, "equiv.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    return result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout


def run_one(row, proof=None):
    copy = os.path.join(WORK, row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for part in ("rtl", "dv", "sw"):
        shutil.copytree(os.path.join(ROOT, part), os.path.join(copy, part),
                        ignore=shutil.ignore_patterns("mutants"))
    shutil.copy(os.path.join(ROOT, "Makefile"), copy)

    path = os.path.join(copy, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # Edits above the line move it; a line that still stands once is kept
        matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return row, "line-gone", ""
        number = matches[0]
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)

    # The test column holds a make target, optionally with variable settings
    command = ["make", "--no-print-directory", "-C", copy] + row["test"].split() + [
        "BUILD=" + os.path.join(copy, "build"), "JOBS=1"]
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=TIMEOUT_S)
    except subprocess.TimeoutExpired:
        return row, "timeout", ""
    log = result.stdout + result.stderr
    with open(os.path.join(copy, "run.log"), "w") as handle:
        handle.write(log)
    if result.returncode == 0:
        if proof:
            return row, "equivalent" if prove(copy, proof) else "survived", log
        return row, "survived", log
    if BUILD_ERROR.search(log):
        return row, "build-error", log
    return row, "killed", log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()

    with open(TABLE) as handle:
        rows = list(csv.DictReader((line for line in handle if not line.startswith("#")), delimiter="\t"))
    # A dropped row keeps its line out of later draws but is not run
    dropped = set()
    if os.path.exists(DROPPED):
        with open(DROPPED) as handle:
            dropped = {row["id"] for row in csv.DictReader(handle, delimiter="\t")}
    rows = [row for row in rows if row["id"] not in dropped]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print("no mutants to run")
        return 1
    waived = {}
    proofs = {}
    if os.path.exists(WAIVERS):
        with open(WAIVERS) as handle:
            for row in csv.DictReader(handle, delimiter="\t"):
                waived[row["id"]] = row["reason"]
                if row.get("proof"):
                    proofs[row["id"]] = row["proof"]

    # The copies share the main build's object cache
    os.environ.setdefault("CCACHE_DIR", os.path.join(ROOT, "build", "ccache"))
    slots = Slots()

    def run_row(row):
        token = slots.take()
        try:
            return run_one(row, proofs.get(row["id"]))
        finally:
            slots.give(token)

    # Rows that build the whole block start first, because they take longest
    order = sorted(rows, key=lambda row: not row["test"].startswith("test-top-"))
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {row["id"]: pool.submit(run_row, row) for row in order}
        for row, outcome, _ in (futures[row["id"]].result() for row in rows):
            note = ""
            if outcome == "equivalent":
                note = "proved by eqy"
            elif outcome != "killed":
                if row["id"] in waived and row["id"] not in proofs:
                    note = "waived: " + waived[row["id"]]
                else:
                    failed += 1
            print("%-4s %-18s %-10s %-12s %s %s" % (row["id"], row["unit"], row["kind"], outcome,
                                                    row["test"], note))
    print("mutants: %d run, %d not killed without a waiver" % (len(rows), failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
