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
PULSE_FIELDS = ("pwm", "launch", "skew", "gate", "slack")
FINE_LSB_PS = 156.25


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
    skew_limits = None
    pulses = {}
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        words = raw.split()
        where = f"{path.name}:{number}"
        if not words:
            continue
        if len(words) == 2 and words[0] == "routed" and routed is None:
            routed = words[1]
        elif len(words) == 4 and words[0] == "corner" and words[2] in ("setup", "hold"):
            key = (words[1], words[2])
            if key in slacks:
                check.fail(f"{where}: second {words[2]} figure of corner {words[1]}")
            slacks[key] = words[3]
        elif words[:2] == ["skew", "limits"] and skew_limits is None:
            skew_limits = read_limits(words[2:], where, check)
        elif words[0] == "pulse" and len(words) >= 3:
            figures = read_pulse(words, where, check)
            key = (words[1], words[2])
            if key in pulses:
                check.fail(f"{where}: second pulse line of corner {words[1]}, phase {words[2]}")
            elif figures is not None:
                pulses[key] = figures
        else:
            check.fail(f"{where}: line not understood: {raw.strip()!r}")
    return routed, slacks, skew_limits, pulses


def read_limits(words, where, check):
    if len(words) != 2 or not all(NUMBER.match(word) for word in words):
        check.fail(f"{where}: skew limits not understood: {' '.join(words)!r}")
        return None
    low, high = (float(word) for word in words)
    if low > high:
        check.fail(f"{where}: skew limits {low} and {high} are in the wrong order")
        return None
    return low, high


def read_pulse(words, where, check):
    # pulse CORNER PHASE pwm X launch X skew X gate X slack X
    pairs = words[3:]
    names = tuple(pairs[0::2])
    values = pairs[1::2]
    if (not words[2].isdigit() or names != PULSE_FIELDS or len(values) != len(names)
            or not all(NUMBER.match(value) for value in values)):
        check.fail(f"{where}: pulse line not understood: {' '.join(words)!r}")
        return None
    return dict(zip(names, (float(value) for value in values)))


def check_pulses(pulses, skew_limits, corners, phases, check):
    known = {name for _, name in corners}
    for name, phase in sorted(pulses):
        if name not in known or int(phase) >= phases:
            check.fail(f"pulse figures of corner {name}, phase {phase} were not asked for")
    if phases == 0:
        return
    if skew_limits is None:
        check.fail("skew limits are missing")
        return
    low, high = skew_limits
    print(f"pnr: skew window {low:.2f} to {high:.2f} ps")

    # Check every phase at every corner
    terms = {}
    for label, name in corners:
        for phase in range(phases):
            figures = pulses.get((name, str(phase)))
            title = f"phase {phase} at the {label} corner ({name})"
            if figures is None:
                check.fail(f"{title}: pulse figures missing")
                continue
            skew = figures["skew"]
            check.report(f"{title}: PWM rise {figures['pwm']:.2f} ps, launch "
                         f"{figures['launch']:.2f} ps, skew", f"{skew:.2f} ps",
                         low <= skew <= high)
            difference = figures["launch"] - figures["pwm"]
            if abs(difference - skew) > 0.015:
                check.fail(f"{title}: skew {skew:.2f} ps is not launch minus PWM rise "
                           f"({difference:.2f} ps)")
            check.report(f"{title}: gate {figures['gate']:.2f} ps, worst slack of the edge "
                         "bounds", f"{figures['slack']:.2f} ps", figures["slack"] >= 0.0)
            terms.setdefault(phase, []).append((skew, figures["gate"]))

    # Give the worst corner spread of the skew and of the on-time term
    complete = [values for values in terms.values() if len(values) == len(corners)]
    if len(corners) > 1 and len(complete) == phases:
        for title, part in (("skew", lambda skew, gate: skew),
                            ("skew plus gate", lambda skew, gate: skew + gate)):
            worst = max(max(part(*value) for value in values) - min(part(*value) for value in values)
                        for values in complete)
            print(f"pnr: worst spread between corners of the {title}: {worst:.2f} ps, "
                  f"{worst / FINE_LSB_PS:.3f} fine LSB")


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
    parser.add_argument("--phases", type=int, default=0,
                        help="phases whose pulse edges the report must give")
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
    routed, slacks, skew_limits, pulses = (None, {}, None, {})
    if signoff_path.is_file():
        routed, slacks, skew_limits, pulses = read_signoff(signoff_path, check)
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

    # Check the pulse edges of every phase
    check_pulses(pulses, skew_limits, corners, args.phases, check)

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
