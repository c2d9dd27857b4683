#!/usr/bin/env python3
"""Draw mutant lines from the RTL of the named units and append them to mutants.tsv.

usage: dv/mutants/draw.py [--count N] [--test TARGET] [--seed WORD] UNIT...

Each unit (a folder under rtl/, or a folder and a file prefix such as
core/pcp_list) gets N rows, half on control lines and half on
data-path lines. Lines and faults are picked by shuf from a fixed seed stream,
and a fault is kept only if the whole design still compiles with it.
"""
import argparse
import hashlib
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
COLUMNS = ["id", "file", "line", "old", "new", "test", "waiver"]

# fixed operator list: (pattern, replacement)
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<= )\+(?= )", "-"),
    (r"(?<= )-(?= )", "+"),
    (r"(?<= )<(?= )", "<="),
    (r"(?<= )>(?= )", ">="),
    (r"(?<= )>=(?= )", ">"),
    (r"(?<= )&(?= )", "|"),
    (r"(?<= )\|(?= )", "&"),
    (r"(?<= )\^(?= )", "~^"),
    (r"(?<= )<<(?= )", ">>"),
    (r"(?<= )>>(?= )", "<<"),
    (r"!(?=[\w(])", ""),
    (r"~(?=[\w(])", ""),
]
CONDITION_LE = (r"(?<= )<=(?= )", "<")
TERNARY = re.compile(r"\?\s*([^?:;]+?)\s*:\s*([^?:;]+?)\s*;")
LITERAL = re.compile(r"(?<![\w'$])(\d+)?'([bdh])([0-9a-fA-F_]+)\b|(?<![\w'$])'([01])\b|(?<![\w'$.])(\d+)\b(?!')")
CONDITION = re.compile(r"\bif\s*\(|\bcase\w*\s*\(|\?|==|!=|&&|\|\||(?<![<>])[<>]=?\s|^\s*[\w']+\s*(,\s*[\w']+)*\s*:")
ASSIGNMENT = re.compile(r"^\s*(assign\s+)?([\w.]+)[^=<>!]*?(<=|(?<![<>=!])=(?!=))")
STATE = re.compile(r"(state|fsm)\w*_[qd]$")
SKIP = re.compile(r"^\s*(`|logic\b|localparam\b|parameter\b|typedef\b|input\b|output\b|for\s*\(|end\b(?!\s+else\s+if)|begin\b|else\s*begin|default\s*:\s*begin)")


def seed_stream(word, path):
    with open(path, "wb") as out:
        for block in range(1 << 15):
            out.write(hashlib.sha256(f"{word}:{block}".encode()).digest())


def shuf(items, source):
    if not items:
        return []
    text = "\n".join(str(i) for i in range(len(items))) + "\n"
    order = subprocess.run(["shuf", f"--random-source={source}"], input=text,
                           capture_output=True, text=True, check=True).stdout.split()
    return [items[int(i)] for i in order]


def literal_plus_one(match):
    width, base, digits, fill, decimal = match.groups()
    if fill is not None:
        return "'1" if fill == "0" else "'0"
    if decimal is not None:
        return str(int(decimal) + 1)
    value = int(digits.replace("_", ""), {"b": 2, "d": 10, "h": 16}[base]) + 1
    if width:
        value %= 1 << int(width)
    text = format(value, {"b": "b", "d": "d", "h": "x"}[base])
    if base != "d":
        text = text.zfill(len(digits.replace("_", "")))
    return f"{width or ''}'{base}{text}"


def faults(line):
    """every one-site mutation of a line"""
    code = line.split("//")[0]
    rest = line[len(code):]
    found = []
    operators = list(OPERATORS)
    if re.match(r"\s*(assign\b|if\s*\(|else if\s*\()", code):
        operators.append(CONDITION_LE)
    for pattern, replacement in operators:
        for match in re.finditer(pattern, code):
            found.append(code[:match.start()] + replacement + code[match.end():] + rest)
    match = TERNARY.search(code)
    if match:
        found.append(code[:match.start()] + f"? {match.group(2)} : {match.group(1)};" + code[match.end():] + rest)
    for match in LITERAL.finditer(code):
        found.append(code[:match.start()] + literal_plus_one(match) + code[match.end():] + rest)
    return [f for f in found if f != line]


def candidates(path):
    """(line number, text, is_control) for statement lines in processes and assigns"""
    result = []
    comment = False
    ifdef = 0
    process = 0
    depth = 0
    reset = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        code = line.split("//")[0]
        if comment or "/*" in code:
            comment = "*/" not in code
            continue
        if re.match(r"\s*`(ifdef|ifndef)\b", code):
            ifdef += 1
        elif re.match(r"\s*`endif\b", code):
            ifdef -= 1
        opens = len(re.findall(r"\bbegin\b", code))
        closes = len(re.findall(r"\bend\b", code))
        # the reset branch of a process, from its if to the end that closes it
        if reset is not None and depth - closes <= reset:
            reset = None
        in_reset = reset is not None
        if process and re.search(r"if \(!rst_ni\)", code):
            reset = depth
        if re.match(r"\s*always(_ff|_comb|_latch)?\b", code):
            depth = opens - closes
            process = depth > 0
        elif process:
            depth += opens - closes
            if depth <= 0 and closes:
                process = 0
        statement = process or re.match(r"\s*assign\b", code)
        if not statement or ifdef or SKIP.match(code) or not code.strip():
            continue
        if re.match(r"\s*always", code) or "PCP_" in code or re.search(r"if \(!rst_ni\)", code):
            continue
        if not code.rstrip().endswith((";", "begin", ")")):
            continue
        assignment = ASSIGNMENT.match(code)
        if assignment:
            control = bool(STATE.search(assignment.group(2)) or CONDITION.search(code[assignment.end():]))
        else:
            control = bool(CONDITION.search(code))
        # a data register's reset value is never relied on, so a fault there cannot be caught
        if in_reset and not control:
            continue
        result.append((number, line, control))
    return result


def compiles(files):
    """whole design with the mutated files in place"""
    with tempfile.TemporaryDirectory() as scratch:
        shutil.copytree(ROOT / "rtl", Path(scratch) / "rtl")
        for name, text in files.items():
            (Path(scratch) / name).write_text(text)
        commands = [["verilator", "--lint-only", "-f", "rtl/pcp.f", "--top-module", "pcp_top"],
                    ["slang", "--quiet", "-f", "rtl/pcp.f", "--top", "pcp_top"]]
        return all(subprocess.run(c, cwd=scratch, capture_output=True).returncode == 0 for c in commands)


def read_table():
    rows = []
    if TABLE.exists():
        for line in TABLE.read_text().splitlines():
            if line and not line.startswith("#") and not line.startswith("id\t"):
                rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=4)
    parser.add_argument("--test")
    parser.add_argument("--seed", default="porcupine")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    if args.count % 2:
        sys.exit("draw: --count must be even")
    if not compiles({}):
        sys.exit("draw: the unmodified design does not compile")

    rows = read_table()
    taken = {(r["file"], r["old"]) for r in rows}
    next_id = 1 + max([int(r["id"][1:]) for r in rows] or [0])
    added = []
    with tempfile.TemporaryDirectory() as scratch:
        source = Path(scratch) / "random"
        seed_stream(args.seed, source)
        for unit in args.units:
            # a unit is a folder, or a folder and a file prefix such as core/pcp_list
            folder, _, prefix = unit.partition("/")
            files = sorted((ROOT / "rtl" / folder).glob(f"{prefix}*.sv"))
            if not files:
                sys.exit(f"draw: no RTL in rtl/{unit}")
            pool = {True: [], False: []}
            for path in files:
                for number, line, control in candidates(path):
                    name = str(path.relative_to(ROOT))
                    if (name, line.strip()) not in taken and faults(line):
                        pool[control].append((name, number, line))
            for control in (True, False):
                kept = 0
                for name, number, line in shuf(pool[control], source):
                    if kept == args.count // 2:
                        break
                    for new in shuf(faults(line), source):
                        text = (ROOT / name).read_text().splitlines(keepends=True)
                        text[number - 1] = new + "\n"
                        if compiles({name: "".join(text)}):
                            added.append([f"m{next_id:03d}", name, str(number), line.strip(), new.strip(),
                                          args.test or f"test-{folder}", ""])
                            taken.add((name, line.strip()))
                            next_id += 1
                            kept += 1
                            break
                if kept < args.count // 2:
                    print(f"draw: rtl/{unit} gave only {kept} {'control' if control else 'data'} rows",
                          file=sys.stderr)

    if not TABLE.exists():
        TABLE.write_text(
            "# Deliberate one-line faults for mutation testing, drawn by draw.py from the RTL.\n"
            "# run.sh applies each fault only to a copy of the repository under build/mutants/,\n"
            "# never to the working tree, and the named test must then fail. Rows are only added.\n"
            "# A row leaves the table only when its line is gone or the fault no longer builds.\n"
            "# At most two rows are waived, each with its reason in the last column.\n"
            + "\t".join(COLUMNS) + "\n")
    with TABLE.open("a") as table:
        for row in added:
            table.write("\t".join(row) + "\n")
    print(f"draw: added {len(added)} rows to {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
