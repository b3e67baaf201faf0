#!/usr/bin/env python3
"""Mutant draw: pick RTL lines with shuf and add one fault per line to the table.

draw.py COUNT FILE:TEST...           draw from every line of the files
draw.py --since REV COUNT FILE:TEST...   draw only from lines added or changed since REV
draw.py --relocate                   move rows whose line moved to the line now holding it
"""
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


def changed_lines(path, since):
    """Line numbers of path that were added or changed since the revision."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", path], capture_output=True, text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        first, count = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(first, first + count))
    return numbers


def candidates(units, since=None):
    lines = []
    for unit in units:
        path = Path(unit)
        allowed = changed_lines(str(path), since) if since else None
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if allowed is not None and number not in allowed:
                continue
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


def relocate():
    """Point each row at the line that now holds its old text, nearest to its old line."""
    rows = TABLE.read_text().splitlines()
    moved = 0
    for index, row in enumerate(rows[1:], start=1):
        fields = row.split("\t")
        if len(fields) < 7:
            continue
        lines = Path(fields[1]).read_text().splitlines()
        number = int(fields[2])
        if number <= len(lines) and lines[number - 1].strip() == fields[4]:
            continue
        places = [n for n, text in enumerate(lines, start=1) if text.strip() == fields[4]]
        if not places:
            print(f"{fields[0]}: line gone from {fields[1]}, row kept as stale")
            continue
        fields[2] = str(min(places, key=lambda n: abs(n - number)))
        print(f"{fields[0]}: {fields[1]} line {number} moved to {fields[2]}")
        rows[index] = "\t".join(fields)
        moved += 1
    TABLE.write_text("\n".join(rows) + "\n")
    print(f"moved {moved} rows")


def main():
    if sys.argv[1:2] == ["--relocate"]:
        relocate()
        return
    since = None
    if sys.argv[1:2] == ["--since"]:
        since = sys.argv[2]
        del sys.argv[1:3]
    if len(sys.argv) < 3:
        sys.exit("usage: draw.py [--since REV] COUNT FILE:TEST... | draw.py --relocate")
    count = int(sys.argv[1])
    unit_test = dict(arg.split(":", 1) for arg in sys.argv[2:])
    pool = candidates(unit_test, since)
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
