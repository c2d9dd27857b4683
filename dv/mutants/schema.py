#!/usr/bin/env python3
"""Place many rows of mutants.tsv in one copy of the repository, each behind its own number.

usage: dv/mutants/schema.py COPY < rows

Each row whose line is a procedural assignment, a continuous assignment or an if condition is
rewritten so that the copy behaves as the row's one-line fault when the environment variable
PCP_MUTANT holds the row's number, and as the unchanged line otherwise:

  x <= old;                  if (pcp_mutant_q == 27) x <= new; else x <= old;
  assign y = old;            always_comb if (pcp_mutant_q == 27) y = new; else y = old;
  if (old) begin             if ((pcp_mutant_q == 27) ? (new) : (old)) begin

Every mutated module reads the variable once, in an initial block, through the simulator's
embedded C++, so only Verilator models can take the copy. The ids of the rows placed are printed,
one a line; every other row (a line of another shape, a package, a line two rows share) must run
in a copy of its own.
"""
import re
import sys
from pathlib import Path

DECLARATION = re.compile(
    r"^(assign|localparam|parameter|logic|wire|reg|bit|int|integer|genvar|typedef|for|foreach|while|"
    r"case|casez|unique|priority|return|input|output|inout|import|function|task|always|always_ff|"
    r"always_comb|initial|begin|end|else|if|default)\b")
LVALUE = r"(?:[A-Za-z_][\w.]*(?:\[[^\];]*\])*(?:\.[A-Za-z_]\w*(?:\[[^\];]*\])*)*|\{[^;]*\})"
PROCEDURAL = re.compile(r"^(" + LVALUE + r")\s*(<=|=)\s*(.+);$")
CONTINUOUS = re.compile(r"^assign\s+(" + LVALUE + r")\s*=\s*(.+);$")
CONDITION = re.compile(r"^((?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin)?$")
SELECT = 'std::getenv(\\"PCP_MUTANT\\") ? std::atoi(std::getenv(\\"PCP_MUTANT\\")) : 0'


def balanced(text):
    depth = 0
    for char in text:
        depth += char in "([{"
        depth -= char in ")]}"
        if depth < 0:
            return False
    return depth == 0


def rewrite(number, old, new):
    hit = f"(pcp_mutant_q == {number})"
    old_match, new_match = CONTINUOUS.match(old), CONTINUOUS.match(new)
    if old_match and new_match and old_match.group(1) == new_match.group(1):
        target = old_match.group(1)
        return f"always_comb if {hit} {target} = {new_match.group(2)}; else {target} = {old_match.group(2)};"
    if not DECLARATION.match(old) and not DECLARATION.match(new):
        old_match, new_match = PROCEDURAL.match(old), PROCEDURAL.match(new)
        if old_match and new_match and old_match.group(1, 2) == new_match.group(1, 2):
            return f"if {hit} {new} else {old}"
    old_match, new_match = CONDITION.match(old), CONDITION.match(new)
    if (old_match and new_match and old_match.group(1, 3) == new_match.group(1, 3)
            and balanced(old_match.group(2)) and balanced(new_match.group(2))):
        suffix = old_match.group(3) or ""
        return f"{old_match.group(1)}({hit} ? ({new_match.group(2)}) : ({old_match.group(2)})){suffix}"
    return None


def main():
    copy = Path(sys.argv[1])
    edits = {}
    for row in sys.stdin.read().splitlines():
        if not row.strip():
            continue
        ident, path, line, old, new = row.split("\t")[:5]
        number = int(ident.lstrip("m"))
        source = copy / path
        text = source.read_text().splitlines(keepends=True)
        if re.search(r"^\s*package\b", "".join(text), re.M) or not re.search(r"^\s*module\b", "".join(text), re.M):
            continue
        hits = [i for i, t in enumerate(text) if t.strip() == old.strip()]
        replacement = rewrite(number, old.strip(), new.strip())
        if not hits or replacement is None:
            continue
        index = min(hits, key=lambda i: abs(i + 1 - int(line)))
        taken = edits.setdefault(path, {})
        if index in taken:
            del taken[index]
            continue
        taken[index] = (ident, replacement)

    for path, taken in edits.items():
        if not taken:
            continue
        source = copy / path
        text = source.read_text().splitlines(keepends=True)
        for index, (_, replacement) in taken.items():
            indent = text[index][:len(text[index]) - len(text[index].lstrip())]
            text[index] = indent + replacement + "\n"
        header = next(i for i, t in enumerate(text) if re.match(r"^\s*module\b", t))
        close = next(i for i in range(header, len(text)) if text[i].strip() == ");")
        text[close + 1:close + 1] = [
            "  int unsigned pcp_mutant_q;\n",
            f'  initial pcp_mutant_q = $c32("{SELECT}");\n',
        ]
        source.write_text("".join(text))
        for ident, _ in taken.values():
            print(ident)


if __name__ == "__main__":
    main()
