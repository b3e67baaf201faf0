#!/usr/bin/env python3
"""Merge the coverage data left by make test and check it against the targets."""

import fnmatch
import glob
import os
import re
import subprocess
import sys

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
BRANCH_COMMENTS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}
COVER_FILE = "dv/tb/arn_tb_coverage.svh"
EXCLUSIONS = "dv/coverage/exclusions.txt"
POINT = re.compile(r"^C '(.*)' (\d+)$")

errors = []


def expected_runs():
    names = ["unit-" + os.path.basename(os.path.dirname(f)) for f in sorted(glob.glob("dv/unit/*/tb.f"))]
    with open("dv/tb/tests.txt") as tests:
        for row in tests:
            fields = row.split()
            if fields and not fields[0].startswith("#"):
                names.append(f"top-{fields[0]}-{fields[1]}")
    return names


def known_failures():
    if not os.path.exists("dv/known_failures.txt"):
        return set()
    with open("dv/known_failures.txt") as rows:
        return {row.strip() for row in rows if row.strip() and not row.startswith("#")}


# Exclusions: a file glob, a file with a line or line range, or "cover" and a bin name, then the reason
def read_exclusions():
    globs, lines, covers = [], {}, {}
    with open(EXCLUSIONS) as rows:
        for number, row in enumerate(rows, 1):
            row = row.strip()
            if not row or row.startswith("#"):
                continue
            fields = row.split(None, 2)
            if fields[0] == "cover" and len(fields) == 3:
                covers[fields[1]] = fields[2]
                continue
            target, _, reason = row.partition(" ")
            match = re.fullmatch(r"(rtl/[\w*.]+)(?::(\d+)(?:-(\d+))?)?", target)
            if not match or not reason.strip():
                errors.append(f"{EXCLUSIONS}:{number}: cannot parse '{row}'")
                continue
            path, first, last = match.groups()
            if first is None:
                globs.append(path)
            else:
                lines.setdefault(path, []).append((int(first), int(last or first), reason.strip()))
    return globs, lines, covers


def excluded_line(lines, path, number):
    return any(first <= number <= last for first, last, _ in lines.get(path, []))


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as rows:
        for number, row in enumerate(rows, 1):
            row = row.rstrip("\n")
            if number == 1 and row.startswith("# SystemC::Coverage"):
                continue
            match = POINT.match(row)
            if not match:
                errors.append(f"{path}:{number}: cannot parse coverage point")
                continue
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def read_info(path):
    hits = {}
    source = None
    with open(path) as rows:
        for row in rows:
            row = row.strip()
            if row.startswith("SF:"):
                source = os.path.relpath(row[3:])
            elif row.startswith("DA:"):
                number, count = row[3:].split(",")[:2]
                key = (source, int(number))
                hits[key] = max(hits.get(key, 0), int(count))
    return hits


def run_bins(path):
    bins = set()
    for point in read_points(path):
        if point.get("t") == "covergroup" and point["count"]:
            bins.add(point.get("h", "").replace("__vlAnonCG_", ""))
    return bins


# Fewest runs that together hit every hit bin of each covergroup, for the test plan
def runs_by_group(files):
    hits = {os.path.basename(path)[:-4]: run_bins(path) for path in files}
    groups = {}
    for bins in hits.values():
        for name in bins:
            groups.setdefault(name.split(".")[0], set()).add(name)
    chosen = {}
    for group, wanted in sorted(groups.items()):
        left, picks = set(wanted), []
        while left:
            run = max(sorted(hits), key=lambda name: len(hits[name] & left))
            picks.append(run)
            left -= hits[run]
        chosen[group] = picks
    return chosen


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    build = sys.argv[1] if len(sys.argv) > 1 else "build"
    data = os.path.join(build, "coverage")
    merged = os.path.join(data, "merged.dat")
    info = os.path.join(data, "coverage.info")
    summary_path = os.path.join(data, "summary.txt")

    # Find one data file per run
    print("== coverage: collecting data of make test")
    runs = expected_runs()
    xfail = known_failures()
    files = []
    for name in runs:
        path = os.path.join(data, name + ".dat")
        if os.path.exists(path):
            files.append(path)
        elif name in xfail:
            print(f"   {name}: no data, listed as a known failure")
        else:
            errors.append(f"{name}: no coverage data ({path}), run make test first")
    print(f"   {len(files)} of {len(runs)} runs have data")
    if not files:
        errors.append("no coverage data at all")
        return report([], build)

    # Merge, write lcov and annotated sources
    print("== coverage: merging with verilator_coverage")
    subprocess.run(["verilator_coverage", "--write", merged] + files, check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate-min", "1", "--write-info", info, merged],
                   check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate-min", "1", "--annotate",
                    os.path.join(data, "annotated"), merged], check=True, stdout=subprocess.DEVNULL)

    globs, excluded, covers = read_exclusions()
    shipped = sorted(f for f in glob.glob("rtl/*.sv")
                     if not any(fnmatch.fnmatch(f, pattern) for pattern in globs))
    points = read_points(merged)
    line_hits = read_info(info)

    # Lines per shipped file
    lines_total, lines_hit, branches_total, branches_hit = {}, {}, {}, {}
    missed_lines, missed_branches, stale = [], [], []
    for (path, number), count in sorted(line_hits.items()):
        if path not in shipped:
            continue
        if excluded_line(excluded, path, number):
            if count:
                stale.append(f"{path}:{number} is excluded but was hit {count} times")
            continue
        lines_total[path] = lines_total.get(path, 0) + 1
        if count:
            lines_hit[path] = lines_hit.get(path, 0) + 1
        else:
            missed_lines.append(f"{path}:{number}")

    # Branch arms, summed over instances and testbenches
    arms = {}
    for point in points:
        path = os.path.relpath(point.get("f", ""))
        if path not in shipped or point.get("o") not in BRANCH_COMMENTS:
            continue
        key = (path, int(point["l"]), int(point.get("n", 0)), point["o"])
        arms[key] = arms.get(key, 0) + point["count"]
    for (path, number, column, comment), count in sorted(arms.items()):
        if excluded_line(excluded, path, number):
            if count:
                stale.append(f"{path}:{number} ({comment}) is excluded but was hit {count} times")
            continue
        branches_total[path] = branches_total.get(path, 0) + 1
        if count:
            branches_hit[path] = branches_hit.get(path, 0) + 1
        else:
            missed_branches.append(f"{path}:{number}:{column} {comment}")

    # Verilator counts procedural code of modules only, so a package or a file of assignments and
    # instances has no counter
    unmeasured = []
    for path in shipped:
        if path in lines_total or path in branches_total:
            continue
        with open(path) as source:
            text = source.read()
        package = re.search(r"^\s*package\b", text, re.M)
        procedural = re.search(r"^\s*(always\w*|initial|function)\b", text, re.M)
        if package:
            unmeasured.append(f"{path}: no counters, Verilator counts no package code")
        elif not procedural:
            unmeasured.append(f"{path}: no counters, continuous assignments and instances only")
        elif path in excluded:
            for first, last, reason in excluded[path]:
                unmeasured.append(f"{path}:{first}-{last}: excluded, {reason}")
        else:
            errors.append(f"{path}: procedural code without coverage data")
    errors.extend(stale)

    # Test plan cover points
    bins, unhit = {}, []
    for point in points:
        if point.get("t") != "covergroup" or os.path.relpath(point.get("f", "")) != COVER_FILE:
            continue
        name = point.get("h", "").replace("__vlAnonCG_", "")
        bins[name] = bins.get(name, 0) + point["count"]
    if not bins:
        errors.append(f"no cover points of {COVER_FILE} in the data")
    for name, count in sorted(bins.items()):
        if count == 0 and name not in covers:
            unhit.append(name)
        if count != 0 and name in covers:
            errors.append(f"cover point {name} is listed in {EXCLUSIONS} but was hit {count} times")
    for name in covers:
        if name not in bins:
            errors.append(f"{EXCLUSIONS} lists cover point {name}, which is not in the data")

    # Summary
    out = []
    out.append(f"{'File':40} {'Lines':>15} {'Branches':>15}")
    for path in shipped:
        lt, lh = lines_total.get(path, 0), lines_hit.get(path, 0)
        bt, bh = branches_total.get(path, 0), branches_hit.get(path, 0)
        out.append(f"{path:40} {lh:6}/{lt:<5} {percent(lh, lt):3.0f}% {bh:6}/{bt:<5} {percent(bh, bt):3.0f}%")
    lt, lh = sum(lines_total.values()), sum(lines_hit.values())
    bt, bh = sum(branches_total.values()), sum(branches_hit.values())
    out.append(f"{'total':40} {lh:6}/{lt:<5} {percent(lh, lt):5.1f}% {bh:6}/{bt:<5} {percent(bh, bt):5.1f}%")
    out.append("")
    out.append(f"line coverage {percent(lh, lt):.1f}% ({lh} of {lt}), target {LINE_TARGET:.0f}%")
    out.append(f"branch coverage {percent(bh, bt):.1f}% ({bh} of {bt}), target {BRANCH_TARGET:.0f}%")
    hit_bins = sum(1 for count in bins.values() if count)
    out.append(f"cover points {hit_bins} of {len(bins)} hit, {len(covers)} listed as not reachable")
    out.extend(unmeasured)
    out.append("")
    out.extend("missed line " + item for item in missed_lines)
    out.extend("missed branch " + item for item in missed_branches)
    out.extend("cover point never hit " + name for name in unhit)
    for group, picks in runs_by_group(files).items():
        out.append(f"cover group {group} hit by {', '.join(picks)}")
    for name, reason in sorted(covers.items()):
        out.append(f"cover point excluded {name}: {reason}")
    with open(summary_path, "w") as summary:
        summary.write("\n".join(out) + "\n")

    if percent(lh, lt) < LINE_TARGET:
        errors.append(f"line coverage {percent(lh, lt):.1f}% below {LINE_TARGET:.0f}%")
    if percent(bh, bt) < BRANCH_TARGET:
        errors.append(f"branch coverage {percent(bh, bt):.1f}% below {BRANCH_TARGET:.0f}%")
    if unhit:
        errors.append(f"{len(unhit)} cover points never hit and not listed in {EXCLUSIONS}")
    return report(out, build)


def report(out, build):
    print("\n".join(line for line in out if not line.startswith(("missed", "cover point never"))))
    print(f"missed lines, branches and cover points are listed in {build}/coverage/summary.txt")
    for message in errors:
        print("ERROR: " + message)
    print("coverage " + ("failed" if errors else "passed"))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
