#!/usr/bin/env python3
"""Draws one-line RTL faults for the mutant table.

Lines are drawn with shuf from a fixed random source, half from control logic and half
from the datapath, spread over the units. Each line's fault is the first operator of
OPERATORS that applies to it. Rows are appended to mutants.tsv; existing rows are kept.
"""
import argparse
import os
import re
import subprocess

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv/mutants/mutants.tsv")
HEADER = ("# Deliberate test bugs. Each row is applied to a copy of the tree by run.py, never "
          "to the product. Drawn by draw.py.\n"
          "id\tunit\tfile\tline\tclass\told\tnew\ttest\n")

# Fault operators, tried in this order.
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"(?<![<>=!])<(?![<=])", ">="),
    (r"(?<![<>=!-])>(?![>=])", "<="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<=\S )\+ 1'b1", "- 1'b1"),
    (r"(?<=\S )- 1'b1", "+ 1'b1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<=\S) \+ (?=\S)", " - "),
    (r"(?<=\S) - (?=\S)", " + "),
    (r">>>", ">>"),
    (r"if \(", "if (!"),
]

CONTROL_WORDS = re.compile(r"state|valid|ready|count|first|last|abort|load|arm|pending|busy|_en\b|if \(")


def candidates(units):
    rows = []
    for unit, (_, files) in units.items():
        for path in files:
            with open(os.path.join(ROOT, path)) as handle:
                lines = handle.readlines()
            reset_depth = 0
            for number, text in enumerate(lines, 1):
                # Skip reset branches and loop headers: a reset value only moves the
                # start state, and a broken loop bound hangs instead of failing.
                if "if (!rst_n" in text:
                    reset_depth = 6
                    continue
                if reset_depth:
                    reset_depth -= 1
                    if "end else" in text:
                        reset_depth = 0
                    continue
                if "rst_n" in text or "for (" in text:
                    continue
                row = mutate(unit, path, number, text)
                if row:
                    rows.append(row)
    return rows


def mutate(unit, path, number, text):
    code = text.split("//", 1)[0]
    stripped = code.strip()
    if not stripped or stripped.startswith(("module", "input", "output", "parameter",
                                            "localparam", "`", "wire [", "reg [")):
        return None
    if "<=" not in code and "assign" not in code and "if (" not in code:
        return None
    for pattern, replacement in OPERATORS:
        if re.search(pattern, code):
            new = re.sub(pattern, replacement, text.rstrip("\n"), count=1)
            kind = "control" if CONTROL_WORDS.search(code) else "datapath"
            return (unit, path, number, kind, text.strip(), new.strip())
    return None


def shuffled(items, seed_file):
    data = "\n".join(str(index) for index in range(len(items))) + "\n"
    out = subprocess.run(["shuf", f"--random-source={seed_file}"], input=data, text=True,
                         capture_output=True, check=True).stdout.split()
    return [items[int(index)] for index in out]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("units", nargs="+", help="UNIT=TEST:FILE,FILE,...")
    args = parser.parse_args()

    units = {}
    for spec in args.units:
        unit, rest = spec.split("=", 1)
        test, files = rest.split(":", 1)
        units[unit] = (test, files.split(","))
    seed_file = os.path.join(ROOT, "dv/mutants/random_source.txt")
    existing = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            existing = [line.rstrip("\n").split("\t") for line in handle
                        if not line.startswith("#")][1:]
    taken = {(row[2], row[3]) for row in existing}

    pool = [row for row in candidates(units) if (row[1], str(row[2])) not in taken]
    control = shuffled([row for row in pool if row[3] == "control"], seed_file)
    datapath = shuffled([row for row in pool if row[3] == "datapath"], seed_file)

    # Round robin over units so every unit gets its share.
    chosen = []
    for group, quota in ((control, args.count // 2), (datapath, args.count - args.count // 2)):
        by_unit = {}
        for row in group:
            by_unit.setdefault(row[0], []).append(row)
        names = sorted(by_unit)
        picked = 0
        while picked < quota and any(by_unit.values()):
            for unit in names:
                if by_unit[unit] and picked < quota:
                    chosen.append(by_unit[unit].pop(0))
                    picked += 1

    next_id = max((int(row[0][1:]) for row in existing), default=0) + 1
    with open(TABLE, "a" if existing else "w") as handle:
        if not existing:
            handle.write(HEADER)
        for unit, path, number, kind, old, new in chosen:
            handle.write(f"M{next_id:02d}\t{unit}\t{path}\t{number}\t{kind}\t{old}\t{new}\t"
                         f"{units[unit][0]}\n")
            next_id += 1


if __name__ == "__main__":
    main()
