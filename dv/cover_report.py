#!/usr/bin/env python3
"""Murter-COT cover point report.

Reads the merged coverage data that verilator_coverage writes, sums the hits of
every cover property declared in the cover modules of both blocks
(dv/checkers/*_cover.sv and dv/dpc/checkers/*_cover.sv) and fails on a point
that has no hit and no waiver. A point is named by its label, which must be
unique across the cover modules. A waiver line holds the point name and then
its reason, and a point may be waived in one waiver file only.
"""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
LABEL_PATTERN = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property\b")
DATA_PATTERN = re.compile(r"^C '(.*)' (\d+)$")
COVER_PATTERN = re.compile(r"\bcover\s+property\b")


def read_points(sources):
    """Return {label: file name} for every labelled cover property."""
    points = {}
    for path in sources:
        for number, line in enumerate(path.read_text().splitlines(), start=1):
            match = LABEL_PATTERN.match(line)
            if not match:
                # A point whose label is not on its own line would be missed
                if COVER_PATTERN.search(line.split("//")[0]):
                    raise SystemExit(f"cover: {path.name}:{number}: a cover property needs its "
                                     f"label on the same line")
                continue
            label = match.group(1)
            if label in points:
                raise SystemExit(f"cover: {path.name}:{number}: point {label} is also "
                                 f"declared in {points[label]}")
            points[label] = path.name
    return points


def read_hits(data_path, files):
    """Sum the hits of the user points of the given files, by label."""
    hits = defaultdict(int)
    for number, line in enumerate(data_path.read_text(errors="replace").splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        match = DATA_PATTERN.match(line)
        if not match:
            raise SystemExit(f"cover: {data_path}:{number}: line not understood")
        fields = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                key, value = item.split("\x02", 1)
                fields[key] = value
        if fields.get("t") != "user" or Path(fields.get("f", "")).name not in files:
            continue
        hits[fields.get("o", "")] += int(match.group(2))
    return hits


def shown(path):
    """Name a file by its path in the repository where it lies there."""
    try:
        return str(path.resolve().relative_to(ROOT))
    except ValueError:
        return str(path)


def read_waivers(paths, points):
    """Return {label: file} of the waived points, and the problems found."""
    waivers = {}
    problems = []
    for path in paths:
        read_waiver_file(path, points, waivers, problems)
    return waivers, problems


def read_waiver_file(path, points, waivers, problems):
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        words = text.split(None, 1)
        where = f"{shown(path)}:{number}"
        if words[0] not in points:
            problems.append(f"{where}: {words[0]} is not a cover point")
        elif len(words) < 2 or not words[1].strip():
            problems.append(f"{where}: the waiver of {words[0]} has no reason")
        elif words[0] in waivers:
            problems.append(f"{where}: {words[0]} is waived twice")
        else:
            waivers[words[0]] = shown(path)


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("data", type=Path, help="merged coverage data")
    parser.add_argument("--waivers", type=Path, action="append", required=True,
                        help="waiver file, given once for each block")
    parser.add_argument("--sources", type=Path, nargs="*",
                        default=sorted((ROOT / "dv" / "checkers").glob("*_cover.sv")) +
                        sorted((ROOT / "dv" / "dpc" / "checkers").glob("*_cover.sv")))
    parser.add_argument("--report", type=Path, help="write the table here as well")
    args = parser.parse_args()

    # Read the points, the data and the waivers
    for path in [args.data, *args.waivers, *args.sources]:
        if not path.exists():
            print(f"cover: FAILED, {path} is missing")
            return 1
    if not args.sources:
        print("cover: FAILED, there is no cover module")
        return 1
    points = read_points(args.sources)
    if not points:
        print("cover: FAILED, the cover modules declare no point")
        return 1
    print(f"cover: {len(points)} points in {len(args.sources)} cover modules")
    hits = read_hits(args.data, set(points.values()))
    waivers, problems = read_waivers(args.waivers, points)

    # Judge every point
    rows = []
    missed = []
    absent = []
    stale = []
    for label in sorted(points, key=lambda name: (points[name], name)):
        if label not in hits:
            status = "waived" if label in waivers else "NOT IN DATA"
            if label not in waivers:
                absent.append(label)
        elif hits[label] > 0:
            status = "hit"
            if label in waivers:
                stale.append(label)
        elif label in waivers:
            status = "waived"
        else:
            status = "MISSED"
            missed.append(label)
        count = str(hits[label]) if label in hits else "-"
        rows.append(f"{points[label]:26} {label:28} {count:>10}  {status}")
    table = "\n".join(rows)
    print(table)
    if args.report:
        args.report.write_text(table + "\n")

    # Summary
    hit = sum(1 for label in points if hits.get(label, 0) > 0)
    print(f"cover: {hit} of {len(points)} points hit, {len(waivers)} waived")
    for label in stale:
        print(f"cover: {label} is hit, take its waiver off {waivers[label]}")
    for problem in problems:
        print(f"cover: {problem}")
    for label in absent:
        print(f"cover: {label} is not in the data, so no test built its module")
    for label in missed:
        print(f"cover: {label} has no hit and no waiver")
    if problems or absent or missed:
        print("cover: FAILED")
        return 1
    print("cover: every point is hit or waived")
    return 0


if __name__ == "__main__":
    sys.exit(main())
