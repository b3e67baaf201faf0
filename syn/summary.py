#!/usr/bin/env python3
"""Synthesis summary of one unit"""

import re
import sys

FLOP_PREFIXES = ("DFF", "SDF", "ASYNC_DFF")


def read_stat(path):
    text = open(path).read()

    # Use the hierarchy totals when modules were kept, otherwise the only module
    parts = re.split(r"^=== (.+?) ===$", text, flags=re.M)
    sections = dict(zip(parts[1::2], parts[2::2]))
    body = sections.get("design hierarchy", parts[-1])

    cells = {}
    for count, name in re.findall(r"^\s+(\d+)\s+\S+\s+((?:\S+_ASAP7_\S+)|(?:fake\S+))\s*$", body, flags=re.M):
        cells[name] = cells.get(name, 0) + int(count)
    total = re.search(r"^\s+(\d+)\s+\S+\s+cells\s*$", body, flags=re.M)
    area = re.search(r"Chip area for (?:top )?module '.*?': ([\d.]+)", body)

    # List the local cells, flops and area of each kept module
    modules = []
    for name, section in sections.items():
        if name == "design hierarchy" or len(sections) == 1:
            continue
        local = {}
        for count, cell in re.findall(r"^\s+(\d+)\s+\S+\s+((?:\S+_ASAP7_\S+)|(?:fake\S+))\s*$", section, flags=re.M):
            local[cell] = local.get(cell, 0) + int(count)
        local_area = re.search(r"Chip area for module '.*?': ([\d.]+)", section)
        local_flops = sum(count for cell, count in local.items() if cell.startswith(FLOP_PREFIXES))
        modules.append((name, sum(local.values()), local_flops, float(local_area.group(1)) if local_area else 0.0))
    return cells, int(total.group(1)) if total else None, float(area.group(1)) if area else None, modules


def read_slack(path):
    text = open(path).read()
    raw = re.search(r"^unbuffered worst slack (-?[\d.]+)", text, flags=re.M)
    wns = re.search(r"^worst slack\s+(?:max\s+)?(-?[\d.]+)", text, flags=re.M)
    tns = re.search(r"^tns\s+(?:max\s+)?(-?[\d.]+)", text, flags=re.M)
    failing = re.search(r"^failing endpoints: (\d+)", text, flags=re.M)
    return [match.group(1) if match else "?" for match in (raw, wns, tns, failing)]


def main():
    stat_path, sta_path = sys.argv[1:3]
    cells, total, area, modules = read_stat(stat_path)
    flops = sum(count for name, count in cells.items() if name.startswith(FLOP_PREFIXES))
    raw, wns, tns, failing = read_slack(sta_path)

    # Print the unit totals
    print(f"cells            {total}")
    print(f"flops            {flops}")
    for name, count in sorted(cells.items()):
        if name.startswith("fake"):
            print(f"macros           {count} {name}")
    print(f"area             {area} um2")
    print(f"worst slack      {raw} ps as synthesized, {wns} ps with high-fanout nets buffered")
    print(f"total slack      {tns} ps")
    print(f"failing ends     {failing}")

    # Print the kept modules, each without its submodules
    if modules:
        print(f"  {'module':64s} {'cells':>8s} {'flops':>8s} {'area um2':>12s}")
    for name, count, module_flops, module_area in sorted(modules):
        short = name.split("$")[-1].lstrip("\\")
        print(f"  {short:64s} {count:8d} {module_flops:8d} {module_area:12.1f}")

    # Fail when a figure could not be read
    if "?" in (raw, wns, tns, failing) or total is None or area is None:
        sys.exit("summary: a figure is missing from the synthesis or timing report")


if __name__ == "__main__":
    main()
