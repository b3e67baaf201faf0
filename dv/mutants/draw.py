#!/usr/bin/env python3
"""Mutant draw: pick RTL lines with shuf and add one fault per line to the table."""
import re
import subprocess
import sys
from pathlib import Path

TABLE = Path("dv/mutants/mutants.tsv")
CONTROL = re.compile(r"\b(if|else|case|valid|ready|count|credit|full|empty|stall|state|head|done|busy|push|pop)\b")

# Operators, tried in this order on each drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" >= ", " > "),
    (r" <= (?=[^;]*[<>=])", " < "),
    (r" > ", " >= "),
    (r" < ", " <= "),
    (r" \+ 1'b1", " - 1'b1"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"'0", "'1"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r" & ", " | "),
    (r" \| ", " & "),
]


def candidates(units):
    lines = []
    for unit in units:
        path = Path(unit)
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            code = text.split("//")[0]
            if not code.strip() or code.strip().startswith(("input", "output", "logic", "localparam", "parameter", "import", "module", "end", "typedef")):
                continue
            for pattern, replacement in OPERATORS:
                if re.search(pattern, code):
                    new = re.sub(pattern, replacement, code, count=1)
                    lines.append((str(path), number, text, new + text[len(code):]))
                    break
    return lines


def shuffled(items):
    listing = "\n".join(str(index) for index in range(len(items)))
    order = subprocess.run(["shuf"], input=listing, capture_output=True, text=True, check=True).stdout.split()
    return [items[int(index)] for index in order]


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: draw.py COUNT FILE:TEST...")
    count = int(sys.argv[1])
    unit_test = dict(arg.split(":", 1) for arg in sys.argv[2:])
    pool = candidates(unit_test)
    control = [entry for entry in pool if CONTROL.search(entry[2])]
    data = [entry for entry in pool if not CONTROL.search(entry[2])]
    taken = set()
    if TABLE.exists():
        for row in TABLE.read_text().splitlines()[1:]:
            fields = row.split("\t")
            taken.add((fields[1], int(fields[2])))
    picked = []
    for group, share in ((control, count - count // 2), (data, count // 2)):
        for entry in shuffled(group):
            if len([p for p in picked if p in group]) >= share:
                break
            if (entry[0], entry[1]) not in taken:
                picked.append(entry)
                taken.add((entry[0], entry[1]))
    rows = TABLE.read_text().splitlines() if TABLE.exists() else ["id\tfile\tline\tkind\told\tnew\ttest"]
    start = 1 + max((int(row.split("\t")[0][1:]) for row in rows[1:]), default=0)
    for offset, (path, number, old, new) in enumerate(picked):
        kind = "control" if CONTROL.search(old) else "data"
        rows.append("\t".join([f"M{start + offset:02d}", path, str(number), kind, old.strip(), new.strip(), unit_test[path]]))
    TABLE.write_text("\n".join(rows) + "\n")
    print(f"added {len(picked)} mutants to {TABLE}")


if __name__ == "__main__":
    main()
