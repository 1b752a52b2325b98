#!/usr/bin/env python3
# ============================================================================
# report.py : coverage of both builds with exclusions
# ============================================================================
"""Merges the builds' info files and annotated sources from verilator_coverage,
applies the exclusion table and checks lines, branches and cover points."""

import argparse
import csv
import os
import re
import sys
from collections import Counter

INFO_LINE = re.compile(r"^(TN:.*|SF:(.+)|DA:(\d+),(\d+)|BRDA:(\d+),\d+,([^,]*),(\d+|-)|"
                       r"(LF|LH|BRF|BRH):\d+|end_of_record)$")
POINT_LINE = re.compile(r"^[+-](\d+)\s+point: type=(\w+) comment=(\S*) hier=(\S*)$")
SOURCE_LINE = re.compile(r"^([ %~]\d{6,}\s|\s|$|//      // verilator_coverage annotation$)")


class CoverageError(Exception):
    pass


def read_sources(path):
    root = os.environ.get("MVP_ROOT", os.path.dirname(os.path.dirname(os.path.abspath(path))))
    sources = {}
    for raw in open(path, encoding="utf-8"):
        line = raw.split("//")[0].strip()
        if line and not line.startswith(("+", "-")):
            full = line.replace("${MVP_ROOT}", root)
            if not os.path.isfile(full):
                raise CoverageError(f"{full} of {path} is missing")
            sources[os.path.basename(full)] = full
    return sources


def read_info(path, sources, record):
    """DA (line) or BRDA (branch arm) records of the RTL files. An arm is keyed
    by file, line, name and its place among the arms of that name on the line,
    so that the same arm of two builds meets under one key."""
    points, seen, name = {}, Counter(), None
    for number, raw in enumerate(open(path, encoding="utf-8"), start=1):
        match = INFO_LINE.match(raw.rstrip("\n"))
        if not match:
            raise CoverageError(f"{path}:{number}: unparsed line")
        if match.group(2):
            name = os.path.basename(match.group(2))
        elif name in sources and record == "DA" and match.group(3):
            points[name, int(match.group(3)), "", 0] = int(match.group(4))
        elif name in sources and record == "BRDA" and match.group(5):
            arm = (name, int(match.group(5)), match.group(6))
            seen[arm] += 1
            points[(*arm, seen[arm])] = 0 if match.group(7) == "-" else int(match.group(7))
    return points


def check_measured(points, sources, record):
    """Every RTL file with procedural code must have records in some build.
    A build option can leave a module out of one build, but not of all."""
    procedural = {name for name, full in sources.items()
                  if re.search(r"\balways_(ff|comb)\b", open(full, encoding="utf-8").read())}
    missing = sorted(procedural - {point[0] for point in points})
    if missing:
        raise CoverageError(f"no build has a {record} record of {' '.join(missing)}")


def read_cover_points(folder):
    """Cover points by file, name and scope. A point that spans lines is
    listed under each of them."""
    points = {}
    for name in sorted(os.listdir(folder)):
        for number, raw in enumerate(open(os.path.join(folder, name), encoding="utf-8"), 1):
            text = raw.rstrip("\n")
            match = POINT_LINE.match(text)
            if match and match.group(2) == "user":
                key = (name, match.group(3), match.group(4))
                points[key] = max(points.get(key, 0), int(match.group(1)))
            elif not match and not SOURCE_LINE.match(text):
                raise CoverageError(f"{folder}/{name}:{number}: unparsed line")
    if not points:
        raise CoverageError(f"{folder} holds no cover point")
    return points


def merge(builds):
    """Sum of the counts of every key over the builds that have it."""
    merged = {}
    for points in builds:
        for key, count in points.items():
            merged[key] = merged.get(key, 0) + count
    return merged


def scope_lines(path, scope):
    """Source lines of an exclusion scope: ifndef SYNTHESIS (every such block),
    function NAME (its body), line REGEX or arm NAME REGEX (every matching line)
    or default after REGEX (the first default arm below the one matching line)."""
    text = open(path, encoding="utf-8").read().splitlines()
    kind, _, argument = scope.partition(" ")
    lines, depth, inside = set(), 0, False
    if kind == "ifndef" and argument == "SYNTHESIS":
        for number, line in enumerate(text, start=1):
            inside = inside or bool(re.match(r"\s*`ifndef\s+SYNTHESIS\b", line))
            if inside:
                depth += bool(re.match(r"\s*`if(n)?def\b", line))
                depth -= bool(re.match(r"\s*`endif\b", line))
                lines.add(number)
                inside = depth > 0
    elif kind == "function":
        for number, line in enumerate(text, start=1):
            inside = inside or bool(re.search(rf"\bfunction\b.*\b{re.escape(argument)}\s*\(", line))
            if inside:
                lines.add(number)
                inside = not re.search(r"\bendfunction\b", line)
    elif kind in ("line", "arm"):
        pattern = argument.partition(" ")[2] if kind == "arm" else argument
        lines = {number for number, line in enumerate(text, start=1) if re.search(pattern, line)}
    elif kind == "default" and argument.startswith("after "):
        found = [number for number, line in enumerate(text, start=1)
                 if re.search(argument[len("after "):], line)]
        if len(found) != 1:
            raise CoverageError(f"'{scope}' matches {len(found)} lines of {path}")
        lines = {next(number for number in range(found[0] + 1, len(text) + 1)
                      if re.match(r"\s*default\s*:", text[number - 1]))}
    else:
        raise CoverageError(f"unknown exclusion scope '{scope}'")
    return lines


def apply_exclusions(path, sources, code_points, cover_points):
    rows = list(csv.reader(open(path, encoding="utf-8"), delimiter="\t"))
    if not rows or rows[0] != ["file", "scope", "reason"]:
        raise CoverageError(f"{path}: the header must be file, scope, reason")
    excluded = set()
    for number, row in enumerate(rows[1:], start=2):
        if len(row) != 3 or not row[2].strip():
            raise CoverageError(f"{path}:{number}: a row needs a file, a scope and a reason")
        name, scope, _ = row
        if scope.startswith("cover "):
            found = {key for key in cover_points if key[:2] == (name, scope[len("cover "):])}
        elif name in sources:
            lines = scope_lines(sources[name], scope)
            arm = scope.split(" ")[1] if scope.startswith("arm ") else None
            found = {key for key in code_points
                     if key[0] == name and key[1] in lines and arm in (None, key[2])}
        else:
            raise CoverageError(f"{path}:{number}: {name} is not in the source list")
        if not found:
            raise CoverageError(f"{path}:{number}: the row matches no point")
        excluded |= found
    return excluded


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rtl-list", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("builds", nargs="+",
                        help="build folders, each with lines.info, branches.info and annotated")
    args = parser.parse_args()
    try:
        sources = read_sources(args.rtl_list)
        lines = merge(read_info(os.path.join(build, "lines.info"), sources, "DA")
                      for build in args.builds)
        branches = merge(read_info(os.path.join(build, "branches.info"), sources, "BRDA")
                         for build in args.builds)
        check_measured(lines, sources, "DA")
        check_measured(branches, sources, "BRDA")
        covers = merge(read_cover_points(os.path.join(build, "annotated")) for build in args.builds)
        excluded = apply_exclusions(args.exclusions, sources, {**lines, **branches}, covers)
    except (OSError, re.error, CoverageError) as error:
        print(f"coverage: {error}", file=sys.stderr)
        return 1

    print(f"{'cover point':<52} {'hits':>10}")
    for key, count in sorted(covers.items()):
        state = "excluded" if key in excluded else ("" if count else "NOT HIT")
        print(f"{key[0] + ':' + key[1]:<52} {count:>10}  {state}")
    unhit = [key for key, count in covers.items() if not count and key not in excluded]
    failed = bool(unhit)

    total = Counter()
    for kind, points in (("lines", lines), ("branches", branches)):
        kept = {key: count for key, count in points.items() if key not in excluded}
        missed = sorted(f"{key[0]}:{key[1]}{'/' + key[2] if key[2] else ''}"
                        for key, count in kept.items() if not count)
        covered = len(kept) - len(missed)
        percent = 100.0 * covered / len(kept)
        failed |= percent < args.target
        total.update(covered=covered, all=len(kept))
        print(f"{kind} not covered: {' '.join(missed) or 'none'}")
        print(f"{kind}: {covered} of {len(kept)}, {percent:.1f}%")
    kept = [count for key, count in covers.items() if key not in excluded]
    print(f"total: {total['covered']} of {total['all']}, "
          f"{100.0 * total['covered'] / total['all']:.1f}% (target {args.target:g}% each)")
    print(f"cover points: {sum(1 for count in kept if count)} of {len(kept)} hit, "
          f"{len(covers) - len(kept)} excluded")
    print("coverage-fail" if failed else "coverage-pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
