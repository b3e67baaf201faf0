#!/usr/bin/env python3
"""Synthesis summary of one unit"""

import os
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
    round_trip = re.search(r"^round trip worst slack (-?[\d.]+)", text, flags=re.M)
    round_valid = re.search(r"^round trip through check_valid worst slack (-?[\d.]+)", text, flags=re.M)
    return [match.group(1) if match else "?" for match in (raw, wns, tns, failing, round_trip, round_valid)]


def read_endpoints(path):
    # Every line of the table must be an endpoint, or the report is not what this script expects
    lines = open(path).read().splitlines()
    rule = next((index for index, line in enumerate(lines) if line.startswith("----")), None)
    if rule is None:
        sys.exit(f"summary: no endpoint table in {path}")
    endpoints = []
    for line in lines[rule + 1:]:
        if not line.strip():
            break
        match = re.match(r"^(\S+) \((\S+)\)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \((?:MET|VIOLATED)\)$", line)
        if not match:
            sys.exit(f"summary: unparsed endpoint line in {path}: {line}")
        endpoints.append((float(match.group(5)), match.group(1), match.group(2)))
    return endpoints


def main():
    stat_path, sta_path = sys.argv[1:3]
    round_trip_wanted = "--round-trip" in sys.argv[3:]
    endpoints_path = os.path.join(os.path.dirname(sta_path), "endpoints.txt")
    cells, total, area, modules = read_stat(stat_path)
    flops = sum(count for name, count in cells.items() if name.startswith(FLOP_PREFIXES))
    macros = {name: count for name, count in cells.items() if name.startswith("fake")}
    raw, wns, tns, failing, round_trip, round_valid = read_slack(sta_path)
    endpoints = read_endpoints(endpoints_path)

    # Print the unit totals
    print(f"worst slack      {wns} ps with high-fanout nets buffered, {raw} ps as synthesized")
    print(f"total slack      {tns} ps")
    print(f"failing ends     {failing}")
    if round_trip_wanted:
        print(f"round trip       {round_trip} ps from the matcher through the regulators and back,"
              f" {round_valid} ps through check_valid")
    print(f"cells            {total}")
    print(f"flops            {flops}")
    print(f"register files   {sum(macros.values())}")
    for name, count in sorted(macros.items()):
        print(f"                 {count} {name}")
    print(f"area             {area} um2")

    # Print the ten worst endpoints after buffering
    print(f"  {'slack ps':>9s}  endpoint")
    for slack, pin, cell in endpoints[:10]:
        print(f"  {slack:9.1f}  {pin} ({cell})")

    # Print the kept modules, each without its submodules
    if modules:
        print(f"  {'module':64s} {'cells':>8s} {'flops':>8s} {'area um2':>12s}")
    for name, count, module_flops, module_area in sorted(modules):
        short = name.split("$")[-1].lstrip("\\")
        print(f"  {short:64s} {count:8d} {module_flops:8d} {module_area:12.1f}")

    # Fail when a figure could not be read
    if "?" in (raw, wns, tns, failing) or total is None or area is None:
        sys.exit("summary: a figure is missing from the synthesis or timing report")
    if round_trip_wanted and "?" in (round_trip, round_valid):
        sys.exit("summary: no round trip slack in the timing report")
    if len(endpoints) < 10:
        sys.exit(f"summary: {len(endpoints)} endpoints in {endpoints_path}, ten expected")
    if abs(endpoints[0][0] - float(wns)) > 0.1:
        sys.exit(f"summary: worst endpoint {endpoints[0][0]} ps disagrees with worst slack {wns} ps")


if __name__ == "__main__":
    main()
