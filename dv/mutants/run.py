#!/usr/bin/env python3
# ============================================================================
# run.py : applies each mutant to a copy and runs its test
# ============================================================================
"""Runs the rows of mutants.tsv and fails unless every mutant is killed.

Each mutant is applied to its own copy of rtl/ and dv/ under build/mutants,
and the row's make target is run there. A mutant is killed when the test
fails at run time, the testbench's cycle watchdog included. A build error or
a wall-clock time-out is no kill. Rows named in waivers.tsv are reported and
not counted against the result. Rows named in dropped.tsv did not build and are
not run.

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
TIMEOUT_S = 600
BUILD_ERROR = re.compile(r"Exiting due to \d+ error|: error:|No rule to make target")


def run_one(row):
    copy = os.path.join(WORK, row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for part in ("rtl", "dv"):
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

    command = ["make", "--no-print-directory", "-C", copy, row["test"],
               "BUILD=" + os.path.join(copy, "build"), "JOBS=1"]
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=TIMEOUT_S)
    except subprocess.TimeoutExpired:
        return row, "timeout", ""
    log = result.stdout + result.stderr
    with open(os.path.join(copy, "run.log"), "w") as handle:
        handle.write(log)
    if result.returncode == 0:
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
    if os.path.exists(WAIVERS):
        with open(WAIVERS) as handle:
            waived = {row["id"]: row["reason"] for row in csv.DictReader(handle, delimiter="\t")}

    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome, _ in pool.map(run_one, rows):
            note = ""
            if outcome != "killed":
                if row["id"] in waived:
                    note = "waived: " + waived[row["id"]]
                else:
                    failed += 1
            print("%-4s %-18s %-10s %-12s %s %s" % (row["id"], row["unit"], row["kind"], outcome,
                                                    row["test"], note))
    print("mutants: %d run, %d not killed without a waiver" % (len(rows), failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
