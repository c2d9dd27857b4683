#!/usr/bin/env python3

import collections
import glob
import os
import re
import subprocess
import sys

LIMIT = 90.0
ARMS = {"if", "else", "elsif", "case"}
CLOSING = re.compile(r"^.*: (\d+) passed, (\d+) failed$", re.M)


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


def squeeze(text):
    return " ".join(text.split())


class Exclusion:
    def __init__(self, where, name, first, last, kinds, reason):
        self.where, self.name, self.first, self.last, self.reason = where, name, first, last, reason
        self.kinds = set(kinds.split(",")) if kinds else set()
        self.points, self.hit = set(), set()

    def label(self):
        return f"{self.name}:{self.first}-{self.last}"


def find_text(lines, text, start=0):
    # the file as one line with runs of blanks squeezed, and the file line of every character
    joined, owner = "", []
    for number, line in enumerate(lines, 1):
        part = squeeze(line)
        if not part:
            continue
        if joined:
            joined += " "
            owner.append(number)
        joined += part
        owner += [number] * len(part)
    needle = squeeze(text)
    found, offset = [], joined.find(needle)
    while offset >= 0:
        if owner[offset] >= start:
            found.append((owner[offset], owner[offset + len(needle) - 1]))
        offset = joined.find(needle, offset + 1)
    return found


# An entry names a file and a piece of its text, the excluded lines, then the reason. The text may
# run over several lines, and "A" .. "B" names the lines from A to the first B after it. The
# text is searched for in the current file, so that edits above an entry do not move it. A list
# of point kinds in brackets, such as [case,if], limits the entry to points of those kinds.
def read_exclusions(path):
    exclusions, plan_waivers, errors = [], {}, []
    pattern = re.compile(r'(\S+)\s+"([^"]+)"(?:\s*\.\.\s*"([^"]+)")?(?:\s+\[([\w,]+)\])?\s+(\S.*)$')
    with open(path, encoding="utf-8") as table:
        for number, line in enumerate(table, 1):
            if not line.strip() or line.startswith("#"):
                continue
            where = f"{path}:{number}"
            match = pattern.match(line.strip())
            if not match:
                errors.append(f'{where}: expected FILE "TEXT" [.. "TEXT"] [KINDS] REASON or cover "POINT" REASON')
                continue
            name, first_text, last_text, kinds, reason = match.groups()
            if name == "cover":
                plan_waivers[first_text] = reason
                continue
            if not os.path.isfile(name):
                errors.append(f"{where}: no file {name}")
                continue
            lines = open(name, encoding="utf-8").read().splitlines()
            first = find_text(lines, first_text)
            if len(first) != 1:
                errors.append(f'{where}: "{first_text}" is found {len(first)} times in {name}, not once')
                continue
            last = find_text(lines, last_text, first[0][0]) if last_text else first
            if not last:
                errors.append(f'{where}: "{last_text}" is not found in {name} after line {first[0][0]}')
                continue
            exclusions.append(Exclusion(where, name, first[0][0], last[0][1], kinds, reason))
    return exclusions, plan_waivers, errors


def coverage_files(folder):
    # the model folders hold a file list of the same extension
    return sorted(path for path in glob.glob(f"{folder}/*.dat") if not path.endswith("__verFiles.dat"))


def default_build_files(list_path):
    files = []
    for line in open(list_path, encoding="utf-8"):
        item = line.split("//")[0].strip()
        if item.startswith("-f "):
            files += default_build_files(item[3:].strip())
        elif item.endswith(".sv"):
            files.append(os.path.normpath(item))
    return files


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


def percent(pair):
    return 100.0 * pair[1] / pair[0] if pair[0] else 100.0


def main():
    build, exclusion_path, runs = sys.argv[1], sys.argv[2], sys.argv[3:]
    failed = passed = 0

    # every run: its log, its closing line and its own data
    data = []
    suites = collections.OrderedDict()
    for run in runs:
        folder = f"{build}/{run}"
        suite = suites.setdefault(run.split("/")[0], [0, 0, 0, 0])
        suite[0] += 1
        found = coverage_files(folder)
        data += found
        suite[3] += len(found)
        log = f"{folder}/run.log"
        closing = CLOSING.findall(open(log, errors="replace").read()) if os.path.exists(log) else []
        if closing:
            suite[1] += int(closing[-1][0])
            suite[2] += int(closing[-1][1])
        if not closing or not found:
            why = "no log" if not os.path.exists(log) else "no closing line" if not closing else "no coverage data"
            print(f"run {run}: {why}, see {folder}")
            failed += 1
    for name, (count, tests_passed, tests_failed, files) in suites.items():
        print(f"suite {name}: {count} runs, {tests_passed} tests passed, {tests_failed} failed, {files} data files")

    merged = f"{build}/merged.dat"
    if not data:
        print("coverage: 0 passed, 1 failed")
        return 1
    subprocess.run(["verilator_coverage", "--write", merged] + data, check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", f"{build}/annotated", "--annotate-all", "--annotate-min", "1", merged],
                   check=True, stdout=subprocess.DEVNULL)
    points = read_points(merged)

    exclusions, plan_waivers, errors = read_exclusions(exclusion_path)
    for error in errors:
        print(error)
        failed += 1

    def excluded(key, line, count):
        name, comment = key[0], key[4]
        for exclusion in exclusions:
            if exclusion.name == name and exclusion.first <= line <= exclusion.last and (
                    not exclusion.kinds or comment in exclusion.kinds):
                exclusion.points.add(key)
                if count:
                    exclusion.hit.add(key)
                return True
        return False

    line_hits = collections.defaultdict(lambda: True)
    branches = collections.defaultdict(lambda: [0, 0])
    covers = {}
    missed_branches = []
    for key, count in points.items():
        name, line, _, kind, comment, lines = key
        if kind == "user":
            covers[f"{name}:{line}"] = covers.get(f"{name}:{line}", 0) + count
            continue
        if kind == "line":
            for number in span(lines) or {line}:
                if not excluded(key, number, count):
                    line_hits[(name, number)] &= count > 0
        if (kind == "branch" or comment in ARMS) and not excluded(key, line, count):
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

    # files of the default build that no suite instrumented
    measured = {name for name, *_ in points}
    bare = [name for name in default_build_files("rtl/pcp.f") if name not in measured]
    if bare:
        print(f"files of the default build without coverage points (no statements): {' '.join(bare)}")

    # uncovered line ranges, largest first, into a file
    areas = [(last - first + 1, f"{name}:{first}-{last}") for name, numbers in missed.items()
             for first, last in ranges(numbers)]
    areas.sort(key=lambda area: (-area[0], area[1]))
    with open(f"{build}/uncovered.txt", "w", encoding="utf-8") as table:
        table.writelines(f"{size:4} {where}\n" for size, where in areas)
        table.writelines(f"branch {where}\n" for where in sorted(missed_branches))
    print(f"uncovered lines and branches in {build}/uncovered.txt, annotated sources in {build}/annotated")

    # an exclusion must name points, and none of them may be hit
    for exclusion in exclusions:
        if not exclusion.points:
            print(f"exclusion {exclusion.label()} ({exclusion.where}) matches no point")
            failed += 1
        elif exclusion.hit:
            print(f"exclusion {exclusion.label()} ({exclusion.where}): {len(exclusion.hit)} of its "
                  f"{len(exclusion.points)} points are hit")
            failed += 1
    print(f"exclusions: {len(exclusions)}, "
          f"{sum(len(exclusion.points) for exclusion in exclusions)} points excluded")

    # design cover properties
    missed_covers = sorted(where for where, count in covers.items() if not count)
    print(f"cover properties: {len(covers) - len(missed_covers)} of {len(covers)} hit")
    for where in missed_covers:
        print(f"  not hit: {where}")

    # the test plan cover points are counted by the data suite, which lists those it missed
    plan = open(f"{build}/data/default/run.log", errors="replace").read() if os.path.exists(
        f"{build}/data/default/run.log") else ""
    plan_line = re.findall(r"^cover: (\d+) of (\d+) points hit$", plan, re.M)
    plan_missed = sorted(set(re.findall(r"^      (\S.*)$", plan.split("cover points missed:")[-1], re.M))) if (
        "cover points missed:" in plan) else []
    plan_ok = bool(plan_line) and int(plan_line[-1][0]) + len(plan_missed) == int(plan_line[-1][1])
    if plan_line:
        print(f"test plan cover points: {plan_line[-1][0]} of {plan_line[-1][1]} hit")
    else:
        print("test plan cover points: not counted")
    for point in plan_missed:
        if point in plan_waivers:
            print(f"  not hit, waived: {point} ({plan_waivers[point]})")
        else:
            print(f"  not hit: {point}")
            plan_ok = False
    for point in sorted(set(plan_waivers) - set(plan_missed)):
        print(f"  waiver of a point that was hit or does not exist: {point}")
        plan_ok = False

    checks = [("lines", percent(total_lines) >= LIMIT), ("branches", percent(total_branches) >= LIMIT),
              ("cover properties", bool(covers) and not missed_covers), ("test plan cover points", plan_ok)]
    for name, ok in checks:
        passed += ok
        failed += not ok
        if not ok:
            print(f"FAIL {name}")
    print(f"coverage: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
