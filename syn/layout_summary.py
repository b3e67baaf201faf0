#!/usr/bin/env python3
"""Layout summary of each unit"""

import json
import math
import os
import re
import sys


CELL_LIMIT = 40000


def fail(message):
    sys.exit(f"layout summary: {message}")


def read_text(path):
    if not os.path.isfile(path):
        fail(f"missing report {path}")
    return open(path).read()


def read_metric(path, key):
    metrics = json.loads(read_text(path))
    if key not in metrics:
        fail(f"no {key} in {path}")
    try:
        return float(metrics[key])
    except (TypeError, ValueError):
        fail(f"{key} in {path} is not a number: {metrics[key]}")


def check_fresh(path, synth_path):
    # Reject a report left over from an earlier run, because a run that stops keeps the old files
    if os.path.isfile(path) and os.path.getmtime(path) < os.path.getmtime(synth_path):
        fail(f"{path} is older than the unit's synthesis")


def read_synth_cells(path):
    match = re.search(r"^\s+(\d+)\s+\S+\s+cells\s*$", read_text(path), flags=re.M)
    if not match:
        fail(f"no cell count in {path}")
    return int(match.group(1))


def read_slack(text):
    # Take OpenSTA's infinite slack (1e30 s, no timed path) as no figure
    slack = float(text)
    if not math.isfinite(slack) or abs(slack) > 1e6:
        raise ValueError
    return slack


def read_signoff(path):
    figures = {}
    for line in read_text(path).splitlines():
        fields = line.split()
        try:
            if len(fields) == 2 and fields[0] in ("nets", "unrouted"):
                figures[fields[0]] = int(fields[1])
            elif len(fields) == 3 and fields[1] in ("setup", "hold"):
                figures[(fields[0], fields[1])] = read_slack(fields[2])
            else:
                raise ValueError
        except ValueError:
            fail(f"unparsed line in {path}: {line}")
    for key in ("nets", "unrouted", ("WC", "setup"), ("WC", "hold"), ("BC", "setup"), ("BC", "hold")):
        if key not in figures:
            fail(f"no {' '.join(key) if isinstance(key, tuple) else key} in {path}")
    return figures


def check_synth(work, unit):
    cells = read_synth_cells(os.path.join(work, "reports", "asap7", unit, "base", "synth_stat.txt"))
    print(f"layout summary: {unit} has {cells} cells after synthesis")
    if cells > CELL_LIMIT:
        fail(f"{unit} is above {CELL_LIMIT} cells and is not laid out")


def main():
    if sys.argv[1] == "--synth":
        check_synth(sys.argv[2], sys.argv[3])
        return
    work = sys.argv[1]
    units = sys.argv[2:]
    header = ("unit", "synth cells", "cells", "area um2", "util %", "routed nets", "DRC",
              "WC setup", "WC hold", "BC setup", "BC hold")
    rows = []
    passed = True

    for unit in units:
        print(f"layout summary: reading {unit}", file=sys.stderr)
        logs = os.path.join(work, "logs", "asap7", unit, "base")
        reports = os.path.join(work, "reports", "asap7", unit, "base")

        # Read synthesis, route and final figures
        synth_stat = os.path.join(reports, "synth_stat.txt")
        synth_cells = read_synth_cells(synth_stat)
        route = os.path.join(logs, "5_2_route.json")
        final = os.path.join(logs, "6_report.json")
        signoff_path = os.path.join(reports, "6_signoff.rpt")
        for path in (route, final, signoff_path):
            check_fresh(path, synth_stat)
        drc = int(read_metric(route, "detailedroute__route__drc_errors"))
        cells = int(read_metric(final, "finish__design__instance__count"))
        area = read_metric(final, "finish__design__instance__area")
        utilization = 100.0 * read_metric(final, "finish__design__instance__utilization")
        signoff = read_signoff(signoff_path)

        routed = signoff["nets"] - signoff["unrouted"]
        slacks = [signoff[(corner, check)] for corner in ("WC", "BC") for check in ("setup", "hold")]
        if signoff["unrouted"] or drc or min(slacks) < 0 or synth_cells > CELL_LIMIT:
            passed = False
        rows.append((unit, str(synth_cells), str(cells), f"{area:.0f}", f"{utilization:.1f}",
                     f"{routed}/{signoff['nets']}", str(drc)) + tuple(f"{slack:.1f}" for slack in slacks))

    # Print one row per unit
    widths = [max(len(row[column]) for row in rows + [header]) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(field.rjust(width) for field, width in zip(row, widths)))

    if not passed:
        fail("a unit has unrouted nets, DRC violations, negative slack or more than 40,000 cells")
    print("layout summary passed")


if __name__ == "__main__":
    main()
