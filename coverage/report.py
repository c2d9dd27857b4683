#!/usr/bin/env python3

import collections
import glob
import os
import re
import subprocess
import sys

LIMIT = 90.0
ARMS = {"if", "else", "elsif", "case"}


def read_points(path):
    # fields of a key are separated by \001, names from values by \002
    points = collections.defaultdict(int)
    with open(path, encoding="utf-8") as data:
        for line in data:
            match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.split("\002", 1) for item in match.group(1).split("\001") if "\002" in item)
            name = os.path.relpath(fields["f"])
            if not name.startswith("rtl/"):
                continue
            key = (name, int(fields["l"]), fields["n"], fields["t"], fields.get("o", ""), fields.get("S", ""))
            points[key] += int(match.group(2))
    return points


def span(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as table:
        for number, line in enumerate(table, 1):
            if not line.strip() or line.startswith("#"):
                continue
            match = re.match(r"(\S+):(\d+)(?:-(\d+))?\s+(\S.*)$", line.strip())
            if not match:
                sys.exit(f"{path}:{number}: expected FILE:LINE[-LINE] REASON")
            first = int(match.group(2))
            exclusions.append([match.group(1), first, int(match.group(3) or first), match.group(4), 0])
    return exclusions


def coverage_files(pattern):
    # the model folders hold a file list of the same extension
    return sorted(path for path in glob.glob(pattern, recursive=True) if not path.endswith("__verFiles.dat"))


def unit(name):
    parts = name.split("/")
    return parts[1] if len(parts) > 2 else "top"


def ranges(numbers):
    numbers = sorted(numbers)
    start = previous = numbers[0]
    for number in numbers[1:] + [None]:
        if number != previous + 1:
            yield start, previous
            if number is None:
                return
            start = number
        previous = number


def main():
    build, exclusion_path, suites = sys.argv[1], sys.argv[2], sys.argv[3:]
    failed = passed = 0

    # suites: closing lines of their runs, and their data
    for suite in suites:
        logs = sorted(glob.glob(f"{build}/{suite}/*/run.log"))
        totals = [0, 0]
        for log in logs:
            closing = re.findall(r"^.*: (\d+) passed, (\d+) failed$", open(log, errors="replace").read(), re.M)
            totals[0] += int(closing[-1][0]) if closing else 0
            totals[1] += int(closing[-1][1]) if closing else 1
        data = coverage_files(f"{build}/{suite}/**/*.dat")
        print(f"suite {suite}: {len(logs)} runs, {totals[0]} tests passed, {totals[1]} failed, {len(data)} data files")
        if not logs or not data:
            print(f"  {suite} left no coverage data")
            failed += 1

    data = [path for suite in suites for path in coverage_files(f"{build}/{suite}/**/*.dat")]
    merged = f"{build}/merged.dat"
    if not data:
        print("coverage: 0 passed, 1 failed")
        return 1
    subprocess.run(["verilator_coverage", "--write", merged] + data, check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", f"{build}/annotated", "--annotate-all", "--annotate-min", "1", merged],
                   check=True, stdout=subprocess.DEVNULL)
    points = read_points(merged)

    # exclusions by file and line
    exclusions = read_exclusions(exclusion_path)

    def excluded(name, line):
        for exclusion in exclusions:
            if exclusion[0] == name and exclusion[1] <= line <= exclusion[2]:
                exclusion[4] += 1
                return True
        return False

    line_hits = collections.defaultdict(lambda: True)
    branches = collections.defaultdict(lambda: [0, 0])
    covers = {}
    missed_branches = []
    for (name, line, _, kind, comment, lines), count in points.items():
        if kind == "user":
            covers[f"{name}:{line}"] = covers.get(f"{name}:{line}", 0) + count
            continue
        if kind == "line":
            for number in span(lines) or {line}:
                if not excluded(name, number):
                    line_hits[(name, number)] &= count > 0
        if (kind == "branch" or comment in ARMS) and not excluded(name, line):
            branches[unit(name)][0] += 1
            branches[unit(name)][1] += count > 0
            if not count:
                missed_branches.append(f"{name}:{line} {comment}")

    lines_by_unit = collections.defaultdict(lambda: [0, 0])
    missed = collections.defaultdict(set)
    for (name, number), hit in line_hits.items():
        lines_by_unit[unit(name)][0] += 1
        lines_by_unit[unit(name)][1] += hit
        if not hit:
            missed[name].add(number)

    # per unit and total
    def percent(pair):
        return 100.0 * pair[1] / pair[0] if pair[0] else 100.0

    print(f"{'unit':10} {'lines':>16} {'branches':>16}")
    total_lines, total_branches = [0, 0], [0, 0]
    for name in sorted(set(lines_by_unit) | set(branches)):
        line_pair, branch_pair = lines_by_unit[name], branches[name]
        print(f"{name:10} {line_pair[1]:6}/{line_pair[0]:<6} {percent(line_pair):5.1f}% "
              f"{branch_pair[1]:6}/{branch_pair[0]:<6} {percent(branch_pair):5.1f}%")
        total_lines = [total_lines[0] + line_pair[0], total_lines[1] + line_pair[1]]
        total_branches = [total_branches[0] + branch_pair[0], total_branches[1] + branch_pair[1]]
    print(f"{'total':10} {total_lines[1]:6}/{total_lines[0]:<6} {percent(total_lines):5.1f}% "
          f"{total_branches[1]:6}/{total_branches[0]:<6} {percent(total_branches):5.1f}%")

    # uncovered line ranges, largest first, into a file
    areas = [(last - first + 1, f"{name}:{first}-{last}") for name, numbers in missed.items()
             for first, last in ranges(numbers)]
    areas.sort(key=lambda area: (-area[0], area[1]))
    with open(f"{build}/uncovered.txt", "w", encoding="utf-8") as table:
        table.writelines(f"{size:4} {where}\n" for size, where in areas)
        table.writelines(f"branch {where}\n" for where in sorted(missed_branches))
    print(f"uncovered lines and branches in {build}/uncovered.txt, annotated sources in {build}/annotated")

    for exclusion in exclusions:
        if not exclusion[4]:
            print(f"exclusion {exclusion[0]}:{exclusion[1]}-{exclusion[2]} matches no point")
            failed += 1

    # design cover properties
    missed_covers = sorted(where for where, count in covers.items() if not count)
    print(f"cover properties: {len(covers) - len(missed_covers)} of {len(covers)} hit")
    for where in missed_covers:
        print(f"  not hit: {where}")

    # the test plan cover points are counted by the data suite
    plan = open(f"{build}/data/run/run.log", errors="replace").read() if os.path.exists(
        f"{build}/data/run/run.log") else ""
    plan_line = re.findall(r"^cover: (\d+) of (\d+) points hit$", plan, re.M)
    print(f"test plan cover points: {plan_line[-1][0]} of {plan_line[-1][1]} hit" if plan_line
          else "test plan cover points: not counted")

    checks = [("lines", percent(total_lines) >= LIMIT), ("branches", percent(total_branches) >= LIMIT),
              ("cover properties", bool(covers) and not missed_covers),
              ("test plan cover points", bool(plan_line) and plan_line[-1][0] == plan_line[-1][1])]
    for name, ok in checks:
        passed += ok
        failed += not ok
        if not ok:
            print(f"FAIL {name}")
    print(f"coverage: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
