#!/usr/bin/env python3
"""Synthesis summary of one unit"""

import re
import sys


def read_stat(path):
    """Return the cell counts and area of the whole design from a Yosys stat report."""
    text = open(path).read()

    # Take the hierarchy total when the netlist keeps modules, otherwise the only module
    sections = re.split(r"^=== (.+?) ===$", text, flags=re.M)
    named = dict(zip(sections[1::2], sections[2::2]))
    body = named.get("design hierarchy", sections[-1])

    cells = {}
    for count, name in re.findall(r"^\s+(\d+)\s+(?:[\d.eE+-]+\s+)?(\S+_ASAP7\S*|fake\S+)\s*$", body, flags=re.M):
        cells[name] = cells.get(name, 0) + int(count)
    area = re.search(r"Chip area for (?:top )?module.*?:\s*([\d.]+)", body)
    return cells, float(area.group(1)) if area else None, named


def read_slack(path):
    text = open(path).read()
    wns = re.search(r"^wns\s+(?:max\s+)?(-?[\d.]+)", text, flags=re.M)
    tns = re.search(r"^tns\s+(?:max\s+)?(-?[\d.]+)", text, flags=re.M)
    failing = re.search(r"^failing endpoints: (\d+)", text, flags=re.M)
    return (wns.group(1) if wns else "?", tns.group(1) if tns else "?",
            failing.group(1) if failing else "?")


def main():
    stat_path, sta_path = sys.argv[1:3]
    cells, area, _ = read_stat(stat_path)
    flops = sum(count for name, count in cells.items() if name.startswith(("DFF", "DHL", "DLL", "SDF", "ASYNC")))
    macros = {name: count for name, count in cells.items() if name.startswith("fake")}
    wns, tns, failing = read_slack(sta_path)

    print(f"cells          {sum(cells.values())}")
    print(f"flops          {flops}")
    for name, count in sorted(macros.items()):
        print(f"macros         {count} {name}")
    print(f"area           {area} um2")
    print(f"worst slack    {wns} ps")
    print(f"total slack    {tns} ps")
    print(f"failing ends   {failing}")


if __name__ == "__main__":
    main()
