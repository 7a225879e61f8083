#!/usr/bin/env python3
"""Check the layout's metrics: every net routed, no router DRC violation, and
no negative setup or hold slack at any corner. The argument is the folder of
the flow's JSON metrics."""

import json
import sys
from pathlib import Path

folder = Path(sys.argv[1])


def metrics(stage):
    path = folder / f"{stage}.json"
    if not path.exists():
        sys.exit(f"pnr: FAILED, {path} is missing")
    return json.loads(path.read_text())


route = metrics("5_2_route")
finish = metrics("6_report")
checks = [
    ("router DRC violations", route.get("detailedroute__route__drc_errors"), lambda v: v == 0),
    ("nets routed of all nets",
     None if "detailedroute__route__net" not in route else
     (route["detailedroute__route__net"] + route.get("detailedroute__route__net__special", 0),
      finish.get("finish__design__nets")),
     lambda v: v[1] is not None and v[0] == v[1]),
    ("worst setup slack (ps)", finish.get("finish__timing__setup__ws"), lambda v: v >= 0),
    ("worst hold slack (ps)", finish.get("finish__timing__hold__ws"), lambda v: v >= 0),
]
failed = False
for name, value, good in checks:
    if value is None:
        print(f"pnr: {name}: missing from the metrics")
        failed = True
        continue
    verdict = "ok" if good(value) else "FAILED"
    failed |= verdict != "ok"
    print(f"pnr: {name}: {value} {verdict}")
sys.exit(1 if failed else 0)
