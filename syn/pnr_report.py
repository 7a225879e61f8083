#!/usr/bin/env python3
# Layout report check

import argparse
import json
import re
import sys
from pathlib import Path

SIGNOFF_REPORT = "6_signoff.rpt"
DRC_REPORT = "5_route_drc.rpt"
ROUTE_METRICS = "5_2_route.json"
DRC_METRIC = "detailedroute__route__drc_errors"
NUMBER = re.compile(r"^[-+]?(\d+(\.\d*)?|\.\d+)([eE][-+]?\d+)?$")


class Check:
    def __init__(self):
        self.failed = False

    def report(self, name, value, good):
        verdict = "ok" if good else "FAILED"
        self.failed |= not good
        print(f"pnr: {name}: {value} {verdict}")

    def fail(self, message):
        self.failed = True
        print(f"pnr: {message} FAILED")


def read_signoff(path, check):
    routed = None
    slacks = {}
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        words = raw.split()
        if not words:
            continue
        if len(words) == 2 and words[0] == "routed" and routed is None:
            routed = words[1]
        elif len(words) == 4 and words[0] == "corner" and words[2] in ("setup", "hold"):
            key = (words[1], words[2])
            if key in slacks:
                check.fail(f"{path.name}:{number}: second {words[2]} figure of corner {words[1]}")
            slacks[key] = words[3]
        else:
            check.fail(f"{path.name}:{number}: line not understood: {raw.strip()!r}")
    return routed, slacks


def count_drc_violations(path, check):
    violations = 0
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        text = raw.strip()
        if not text:
            continue
        if text.startswith("violation type:"):
            violations += 1
        elif violations == 0:
            # Only the detail lines of a violation may follow its first line
            check.fail(f"{path.name}:{number}: line not understood: {text!r}")
    return violations


def main():
    parser = argparse.ArgumentParser(description="Check the router's reports for sign-off.")
    parser.add_argument("--reports", type=Path, required=True, help="the flow's reports folder")
    parser.add_argument("--logs", type=Path, required=True, help="the flow's logs folder")
    parser.add_argument("--corner", action="append", required=True, metavar="LABEL=NAME",
                        help="a corner to check, such as slow=WC; give every corner")
    args = parser.parse_args()

    check = Check()
    corners = []
    for text in args.corner:
        label, _, name = text.partition("=")
        if not label or not name:
            sys.exit(f"pnr: --corner {text}: give it as LABEL=NAME")
        corners.append((label, name))

    # Read the sign-off figures
    signoff_path = args.reports / SIGNOFF_REPORT
    print(f"pnr: reading {signoff_path}")
    routed, slacks = (None, {})
    if signoff_path.is_file():
        routed, slacks = read_signoff(signoff_path, check)
    else:
        check.fail(f"{signoff_path} is missing")

    # Check that every net is routed
    if routed is None:
        check.fail("routing state is missing")
    else:
        check.report("every net routed", routed, routed == "yes")

    # Check the slack of each corner by name
    for label, name in corners:
        for kind in ("setup", "hold"):
            figure = slacks.get((name, kind))
            title = f"worst {kind} slack at the {label} corner ({name})"
            if figure is None:
                check.fail(f"{title}: missing")
            elif not NUMBER.match(figure):
                check.fail(f"{title}: {figure!r} is not a number")
            else:
                check.report(title, f"{float(figure):.2f} ps", float(figure) >= 0.0)
    known = {name for _, name in corners}
    for name, kind in sorted(slacks):
        if name not in known:
            check.fail(f"corner {name} is in the report but was not asked for")

    # Count the router's DRC violations
    drc_path = args.reports / DRC_REPORT
    print(f"pnr: reading {drc_path}")
    if drc_path.is_file():
        violations = count_drc_violations(drc_path, check)
        check.report("router DRC violations in the report", violations, violations == 0)
    else:
        check.fail(f"{drc_path} is missing")

    # Compare with the router's own count
    metrics_path = args.logs / ROUTE_METRICS
    print(f"pnr: reading {metrics_path}")
    try:
        metrics = json.loads(metrics_path.read_text())
    except (OSError, ValueError) as error:
        check.fail(f"{metrics_path} cannot be read ({error})")
        metrics = {}
    count = metrics.get(DRC_METRIC)
    if isinstance(count, int):
        check.report("router DRC violations in its metrics", count, count == 0)
    elif metrics:
        check.fail(f"{DRC_METRIC} is missing from {metrics_path.name} or not a count")

    print("pnr: layout reports FAILED" if check.failed else "pnr: layout reports pass")
    return 1 if check.failed else 0


if __name__ == "__main__":
    sys.exit(main())
