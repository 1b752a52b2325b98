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

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")
DROPPED = os.path.join(ROOT, "dv", "mutants", "dropped.tsv")
WORK = os.path.join(ROOT, "build", "mutants")
# Wall-clock limit of a row's build and run, and of its proof, as a backstop
# for a hung tool or run. The rows with the energy-carry test run for about
# four minutes on an idle machine, and the limit leaves room for a loaded one.
TIMEOUT_S = 1200
BUILD_ERROR = re.compile(r"Exiting due to \d+ error|: error:|No rule to make target")
RTL_LIST = os.path.join(ROOT, "rtl", "mvp_pcu.f")

# Gold and gate are read alike, except that the gate accepts an out-of-range
# select, which Verilator builds and slang refuses by default
EQY_CONFIG = """[gold]
read_slang -DSYNTHESIS -I {root}/rtl --top {top} {params} {gold}
prep -top {top}
memory_map
opt_clean

[gate]
read_slang -Wno-error=range-oob -DSYNTHESIS -I {copy}/rtl --top {top} {params} {gate}
prep -top {top}
memory_map
opt_clean

[strategy sat]
use sat
depth 2
"""


def rtl_sources(base):
    with open(RTL_LIST) as handle:
        names = [line.strip() for line in handle
                 if line.strip().endswith(".sv") and not line.startswith("//")]
    return " ".join(name.replace("${MVP_ROOT}", base) for name in names)


def prove(copy, proof):
    """Runs eqy on the mutated module against the original; True when proved.
    A NAME=VALUE word of the proof column sets a parameter of the module."""
    top, *extra = proof.split()
    params = " ".join("-G " + word for word in extra if "=" in word)
    extra = [word for word in extra if "=" not in word]
    config = os.path.join(copy, "equiv.eqy")
    with open(config, "w") as handle:
        handle.write(EQY_CONFIG.format(root=ROOT, copy=copy, top=top, params=params,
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
        # Edits above the line move it. Where the text stands more than once,
        # the copy nearest the recorded line is taken, and a tie is no line.
        matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        distances = sorted((abs(match - number), match) for match in matches)
        if not distances or (len(distances) > 1 and distances[0][0] == distances[1][0]):
            return row, "line-gone", ""
        number = distances[0][1]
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


def start_order(rows, waived):
    """Rows that build the whole block start first, because they take
    longest, and among them the waived rows, which run every test to the end
    where a killed mutant stops at its first failing check."""
    return sorted(rows, key=lambda row: (not row["test"].startswith("test-top-"), row["id"] not in waived))


def verdict(row, outcome, waived, proofs):
    """Note and failure of a row's outcome. A waiver covers a survivor only,
    so a row that timed out, did not build or did not run fails."""
    if outcome == "equivalent":
        return "proved by eqy", False
    if outcome == "killed":
        return "", False
    if outcome == "survived" and row["id"] in waived and row["id"] not in proofs:
        return "waived: " + waived[row["id"]], False
    return "", True


def row_line(row, outcome, note):
    return "%-4s %-18s %-10s %-12s %s %s" % (row["id"], row["unit"], row["kind"], outcome, row["test"], note)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--list", action="store_true", help="print the rows to run in start order")
    parser.add_argument("--row", action="store_true",
                        help="run the rows given and keep each outcome for --report")
    parser.add_argument("--report", action="store_true",
                        help="report the kept outcomes of the rows given, or of every row")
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
        unknown = sorted(set(args.ids) - {row["id"] for row in rows})
        if unknown:
            print("not rows to run (unknown or dropped): " + " ".join(unknown))
            return 1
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

    if args.list:
        print(" ".join(row["id"] for row in start_order(rows, waived)))
        return 0

    # The copies share the main build's object cache
    os.environ.setdefault("CCACHE_DIR", os.path.join(ROOT, "build", "ccache"))

    # Under make each row is a target of its own, so that make -j schedules
    # the rows with its other targets. The outcome is kept in the row's copy,
    # which the next run of the row removes first.
    if args.row:
        for row in rows:
            _, outcome, _ = run_one(row, proofs.get(row["id"]))
            with open(os.path.join(WORK, row["id"], "outcome"), "w") as handle:
                handle.write(outcome + "\n")
            print(row_line(row, outcome, verdict(row, outcome, waived, proofs)[0]))
        return 0

    if args.report:
        outcomes = {}
        for row in rows:
            try:
                with open(os.path.join(WORK, row["id"], "outcome")) as handle:
                    outcomes[row["id"]] = handle.read().strip()
            except OSError:
                outcomes[row["id"]] = "not-run"
        results = ((row, outcomes[row["id"]]) for row in rows)
    else:
        pool = concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs)
        futures = {row["id"]: pool.submit(run_one, row, proofs.get(row["id"]))
                   for row in start_order(rows, waived)}
        results = (futures[row["id"]].result()[:2] for row in rows)

    failed = 0
    for row, outcome in results:
        note, fails = verdict(row, outcome, waived, proofs)
        failed += fails
        print(row_line(row, outcome, note))
    print("mutants: %d run, %d not killed without a waiver" % (len(rows), failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
