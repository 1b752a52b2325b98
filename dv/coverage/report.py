#!/usr/bin/env python3
# ============================================================================
# report.py : per-file line and branch coverage with exclusions
# ============================================================================
"""Line and branch coverage per RTL file from a merged Verilator coverage file.

A point is counted once over every instance and build, and is covered when
any of them reached it. User cover points are counted apart.
"""

import argparse
import csv
import os
import re
import sys
from collections import defaultdict

LINE_TYPES = ("line", "branch")
USER_TYPE = "user"


class ReportError(Exception):
    pass


# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
def read_rtl_list(path):
    """Source files of the list, by base name, in list order."""
    root = os.environ.get("MVP_ROOT", os.path.dirname(os.path.dirname(os.path.abspath(path))))
    files = {}
    with open(path, encoding="utf-8") as handle:
        for raw in handle:
            line = raw.split("//")[0].strip()
            if not line or line.startswith("+") or line.startswith("-"):
                continue
            full = line.replace("${MVP_ROOT}", root)
            files[os.path.basename(full)] = full
    if not files:
        raise ReportError(f"no source files in {path}")
    for full in files.values():
        if not os.path.isfile(full):
            raise ReportError(f"source file {full} of {path} is missing")
    return files


def read_points(path, spans=None):
    """Points of the data file, merged by file, line, column, type and arm.
    The source lines of each point go to spans when it is given."""
    if not os.path.isfile(path):
        raise ReportError(f"coverage data {path} is missing")
    points = defaultdict(int)
    with open(path, encoding="utf-8", errors="replace") as handle:
        header = handle.readline()
        if not header.startswith("# SystemC::Coverage"):
            raise ReportError(f"{path} is not a Verilator coverage file")
        for number, raw in enumerate(handle, start=2):
            match = re.match(r"^C '(.*)' (\d+)$", raw.rstrip("\n"))
            if not match:
                raise ReportError(f"{path}:{number}: unreadable line")
            keys = {}
            for field in match.group(1).split("\x01")[1:]:
                key, _, value = field.partition("\x02")
                keys[key] = value
            try:
                point = (
                    os.path.basename(keys["f"]),
                    int(keys["l"]),
                    int(keys.get("n", "0")),
                    keys["t"],
                    keys.get("o", ""),
                )
            except (KeyError, ValueError) as error:
                raise ReportError(f"{path}:{number}: point without {error}") from error
            points[point] += int(match.group(2))
            if spans is not None and keys.get("S"):
                spans.setdefault(point, keys["S"])
    if not points:
        raise ReportError(f"{path} holds no coverage point")
    return points


def synthesis_blocks(path):
    """Line ranges of `ifndef SYNTHESIS blocks, up to their `else or `endif."""
    blocks = []
    depth = 0
    start = None
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, start=1):
            text = line.strip()
            if start is None:
                if re.match(r"`ifndef\s+SYNTHESIS\b", text):
                    start = number
                    depth = 1
                continue
            if re.match(r"`if(n)?def\b", text):
                depth += 1
            elif depth == 1 and re.match(r"`(else|elsif)\b", text):
                blocks.append((start, number))
                start = None
            elif re.match(r"`endif\b", text):
                depth -= 1
                if depth == 0:
                    blocks.append((start, number))
                    start = None
    if start is not None:
        raise ReportError(f"{path}:{start}: `ifndef SYNTHESIS is never closed")
    return blocks


def function_lines(path, function):
    """Lines from the header of a function to its endfunction."""
    header = re.compile(r"\bfunction\b.*\b" + re.escape(function) + r"\s*\(")
    lines = set()
    start = None
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, start=1):
            if start is None and header.search(text):
                start = number
            if start is not None:
                lines.add(number)
                if re.search(r"\bendfunction\b", text):
                    break
    return lines


CASE_HEADER = re.compile(r"\bcase[xz]?\s*\(")
CASE_END = re.compile(r"\bendcase\b")
DEFAULT_ARM = re.compile(r"^\s*default\s*:")


def default_arms(path, first, last, outer_only):
    """Lines of the default arms of the case statements that open on lines
    first to last, of the outermost one only when outer_only is set."""
    with open(path, encoding="utf-8") as handle:
        text = handle.read().splitlines()
    arms = set()
    depth = 0
    for number in range(first, len(text) + 1):
        if number > last and depth == 0:
            break
        line = text[number - 1].split("//")[0]
        if CASE_HEADER.search(line):
            depth += 1
        elif CASE_END.search(line):
            depth -= 1
        elif depth > 0 and DEFAULT_ARM.search(line) and (depth == 1 or not outer_only):
            arms.add(number)
    return arms


def default_of(path, pattern):
    """Default arm of the one case statement whose header matches pattern."""
    header = re.compile(pattern)
    with open(path, encoding="utf-8") as handle:
        found = [
            number
            for number, line in enumerate(handle, start=1)
            if CASE_HEADER.search(line) and header.search(line)
        ]
    if len(found) != 1:
        raise ReportError(f"'{pattern}' matches {len(found)} case statements in {path}")
    arms = default_arms(path, found[0], found[0], outer_only=True)
    if len(arms) != 1:
        raise ReportError(f"the case statement on {path}:{found[0]} has {len(arms)} default arms")
    return arms


# ----------------------------------------------------------------------------
# Exclusions
# ----------------------------------------------------------------------------
# Each row names a file (or * for every RTL file), a scope and its reason:
#   ifndef SYNTHESIS   every point inside an `ifndef SYNTHESIS block
#   match REGEX        every point on a source line matching REGEX
#   function NAME      every point in the body of function NAME
#   default of REGEX   the default arm of the one case statement matching REGEX
#   default in function NAME
#                      the default arms of the case statements in function NAME
#   lines N-M          every point on lines N to M
def read_exclusions(path, sources):
    rules = []
    with open(path, encoding="utf-8") as handle:
        rows = csv.reader(handle, delimiter="\t")
        header = next(rows, None)
        if header != ["file", "scope", "reason"]:
            raise ReportError(f"{path}: header must be file, scope, reason")
        for number, row in enumerate(rows, start=2):
            if not row or row[0].startswith("#"):
                continue
            if len(row) != 3 or not row[2].strip():
                raise ReportError(f"{path}:{number}: a row needs a file, a scope and a reason")
            name, scope, _ = row
            names = sorted(sources) if name == "*" else [name]
            for file_name in names:
                if file_name not in sources:
                    raise ReportError(f"{path}:{number}: {file_name} is not in the source list")
            rules.append((number, names, scope.strip()))
    return rules


def excluded_lines(rule, sources):
    number, names, scope = rule
    lines = defaultdict(set)
    for name in names:
        if scope == "ifndef SYNTHESIS":
            for first, last in synthesis_blocks(sources[name]):
                lines[name].update(range(first, last + 1))
        elif scope.startswith("match "):
            pattern = re.compile(scope[len("match ") :])
            with open(sources[name], encoding="utf-8") as handle:
                for line_number, text in enumerate(handle, start=1):
                    if pattern.search(text):
                        lines[name].add(line_number)
        elif scope.startswith("default of "):
            lines[name].update(default_of(sources[name], scope[len("default of ") :]))
        elif scope.startswith("default in function "):
            function = scope[len("default in function ") :].strip()
            body = function_lines(sources[name], function)
            if not body:
                raise ReportError(f"exclusion row {number}: no function {function} in {name}")
            lines[name].update(default_arms(sources[name], min(body), max(body), outer_only=False))
        elif scope.startswith("function "):
            found = function_lines(sources[name], scope[len("function ") :].strip())
            if not found:
                raise ReportError(f"exclusion row {number}: no function in {name}")
            lines[name].update(found)
        elif re.fullmatch(r"lines \d+-\d+", scope):
            first, last = (int(value) for value in scope.split()[1].split("-"))
            lines[name].update(range(first, last + 1))
        else:
            raise ReportError(f"exclusion row {number}: unknown scope '{scope}'")
    return lines


# ----------------------------------------------------------------------------
# Uncovered groups
# ----------------------------------------------------------------------------
def source_lines(sources):
    text = {}
    for name, path in sources.items():
        with open(path, encoding="utf-8") as handle:
            text[name] = handle.read().splitlines()
    return text


def span_lines(span):
    """Line numbers of a span such as 131-133,137."""
    lines = []
    for part in span.split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def return_arm(point, spans, text):
    """An if arm that leaves its function with return. Verilator 5.052 places
    the counter of such an arm after the jump, so it reads zero even when the
    arm is taken."""
    name, _, _, kind, arm = point
    if kind != "branch" or arm != "if" or point not in spans:
        return False
    body = text[name]
    return any(
        body[line - 1].strip().startswith("return")
        for line in span_lines(spans[point])
        if 0 < line <= len(body)
    )


def uncovered_groups(points):
    """Runs of uncovered points in line order, each broken by a covered point."""
    by_file = defaultdict(list)
    for point, count in points.items():
        by_file[point[0]].append((point[1:], point, count))
    groups = []
    for name, entries in by_file.items():
        run = []
        for _, point, count in sorted(entries):
            if count == 0:
                run.append(point)
                continue
            if run:
                groups.append(run)
            run = []
        if run:
            groups.append(run)
    groups.sort(key=lambda run: (-len(run), run[0][0], run[0][1]))
    return groups


def write_groups(path, groups, spans, text):
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("# points  file:lines  first arm  first line of the group\n")
        for run in groups:
            name, first, last = run[0][0], run[0][1], run[-1][1]
            span = f"{first}" if first == last else f"{first}-{last}"
            note = ""
            if all(return_arm(point, spans, text) for point in run):
                note = "  [return arm, not counted by Verilator]"
            line = text[name][first - 1].strip()
            arm = f"{run[0][3]}/{run[0][4]}"
            handle.write(f"{len(run):6d}  {name}:{span}  {arm}  {line}{note}\n")


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def percent(covered, total):
    return 100.0 * covered / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", help="merged coverage data file")
    parser.add_argument("--rtl-list", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--uncovered", help="file for the groups of uncovered points")
    args = parser.parse_args()

    spans = {}
    try:
        sources = read_rtl_list(args.rtl_list)
        text = source_lines(sources)
        points = read_points(args.data, spans)
        rules = read_exclusions(args.exclusions, sources)
    except (OSError, ReportError) as error:
        print(f"coverage: {error}", file=sys.stderr)
        return 1

    # Points of the RTL only
    foreign = sorted({point[0] for point in points if point[0] not in sources})
    if foreign:
        print(f"coverage: points outside the source list ignored: {' '.join(foreign)}")
    points = {point: count for point, count in points.items() if point[0] in sources}
    unknown = sorted({point[3] for point in points} - set(LINE_TYPES) - {USER_TYPE})
    if unknown:
        print(f"coverage: unknown point types {' '.join(unknown)}", file=sys.stderr)
        return 1
    user = {point: count for point, count in points.items() if point[3] == USER_TYPE}
    points = {point: count for point, count in points.items() if point[3] in LINE_TYPES}

    # Exclusions, each of which must still match a point
    excluded = defaultdict(int)
    try:
        for rule in rules:
            lines = excluded_lines(rule, sources)
            matched = [point for point in points if point[1] in lines.get(point[0], ())]
            if not matched:
                raise ReportError(f"exclusion row {rule[0]} ({rule[2]}) matches no point")
            for point in matched:
                del points[point]
                excluded[point[0]] += 1
    except (OSError, re.error, ReportError) as error:
        print(f"coverage: {error}", file=sys.stderr)
        return 1

    # Per-file table
    covered = defaultdict(int)
    total = defaultdict(int)
    for (name, _, _, kind, _), count in points.items():
        total[name, kind] += 1
        covered[name, kind] += count > 0
    for name in sources:
        for kind in LINE_TYPES:
            total[name, "all"] += total[name, kind]
            covered[name, "all"] += covered[name, kind]
            total["total", kind] += total[name, kind]
            covered["total", kind] += covered[name, kind]
        total["total", "all"] += total[name, "all"]
        covered["total", "all"] += covered[name, "all"]
    excluded["total"] = sum(excluded.values())

    width = max(len(name) for name in sources)
    print(f"{'file':<{width}}  {'lines':>9}  {'branches':>9}  {'points':>9}  {'percent':>7}  excluded")
    for name in list(sources) + ["total"]:
        if total[name, "all"] == 0 and excluded[name] == 0:
            print(f"{name:<{width}}  {'-':>9}  {'-':>9}  {'-':>9}  {'-':>7}  {'-':>8}")
            continue
        fields = [f"{covered[name, kind]:4d}/{total[name, kind]:<4d}" for kind in LINE_TYPES + ("all",)]
        print(
            f"{name:<{width}}  {fields[0]:>9}  {fields[1]:>9}  {fields[2]:>9}  "
            f"{percent(covered[name, 'all'], total[name, 'all']):6.1f}%  {excluded[name]:8d}"
        )
    figure = percent(covered["total", "all"], total["total", "all"])
    for kind in LINE_TYPES:
        print(f"{kind} points: {percent(covered['total', kind], total['total', kind]):.1f}%")
    silent = [point for point, count in points.items() if count == 0 and return_arm(point, spans, text)]
    if silent:
        print(f"uncovered if arms that end in return, which Verilator does not count: {len(silent)}")
    if user:
        hit = sum(count > 0 for count in user.values())
        print(f"cover points: {hit} of {len(user)} reached")
    else:
        print("cover points: none in the RTL")

    if args.uncovered:
        write_groups(args.uncovered, uncovered_groups(points), spans, text)
        print(f"uncovered groups: {args.uncovered}")

    all_total = total["total", "all"]
    if all_total == 0:
        print("coverage: no point left after the exclusions", file=sys.stderr)
        return 1
    if figure >= args.target:
        print(f"coverage-pass: {figure:.1f}% of {all_total} points, target {args.target:g}%")
        return 0
    print(f"coverage-below-target: {figure:.1f}% of {all_total} points, target {args.target:g}%")
    missed = [name for name in sources if covered[name, "all"] < total[name, "all"]]
    worst = sorted(missed, key=lambda name: (covered[name, "all"] - total[name, "all"], name))[:10]
    for name in worst:
        print(f"  {name:<{width}}  {total[name, 'all'] - covered[name, 'all']:6d} uncovered")
    return 0


if __name__ == "__main__":
    sys.exit(main())
