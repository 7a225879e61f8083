#!/usr/bin/env python3
# Layout report reader on sample reports

import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
READER = ROOT / "syn" / "pnr_report.py"
SAMPLE = ROOT / "dv" / "tests" / "cases" / "pnr_report"

SIGNOFF = "reports/6_signoff.rpt"
DRC = "reports/5_route_drc.rpt"
METRICS = "logs/5_2_route.json"

VIOLATION = """violation type: Short
\tsrcs: net:u_vloop/n_1 net:u_vloop/n_2
\tbbox = ( 10.1, 20.2 ) - ( 10.3, 20.4 ) on Layer M3
"""


def replace(path, old, new):
    def edit(folder):
        file = folder / path
        text = file.read_text()
        assert old in text, f"{old!r} is not in the sample {path}"
        file.write_text(text.replace(old, new))
    return edit


def write(path, text):
    def edit(folder):
        (folder / path).write_text(text)
    return edit


def remove(path):
    def edit(folder):
        (folder / path).unlink()
    return edit


# Each case: name, edit of the sample, expected exit code, a line the reader must print
CASES = [
    ("clean sample", None, 0, "pnr: layout reports pass"),
    ("hold slack of exactly 0", replace(SIGNOFF, "corner WC hold 18.70", "corner WC hold 0.00"),
     0, "pnr: worst hold slack at the slow corner (WC): 0.00 ps ok"),
    ("negative setup at the slow corner", replace(SIGNOFF, "corner WC setup 112.40", "corner WC setup -3.10"),
     1, "pnr: worst setup slack at the slow corner (WC): -3.10 ps FAILED"),
    ("negative hold at the fast corner", replace(SIGNOFF, "corner BC hold 4.20", "corner BC hold -0.40"),
     1, "pnr: worst hold slack at the fast corner (BC): -0.40 ps FAILED"),
    ("fast corner missing", replace(SIGNOFF, "corner BC setup 905.10\ncorner BC hold 4.20\n", ""),
     1, "pnr: worst setup slack at the fast corner (BC): missing FAILED"),
    ("hold figure without a path", replace(SIGNOFF, "corner BC hold 4.20", "corner BC hold none"),
     1, "pnr: worst hold slack at the fast corner (BC): 'none' is not a number FAILED"),
    ("setup figure cut off", replace(SIGNOFF, "corner WC setup 112.40", "corner WC setup"),
     1, "pnr: 6_signoff.rpt:2: line not understood: 'corner WC setup' FAILED"),
    ("corner not asked for", replace(SIGNOFF, "routed yes\n", "routed yes\ncorner TC setup 300.00\n"),
     1, "pnr: corner TC is in the report but was not asked for FAILED"),
    ("unrouted nets", replace(SIGNOFF, "routed yes", "routed no"),
     1, "pnr: every net routed: no FAILED"),
    ("sign-off report missing", remove(SIGNOFF), 1, "6_signoff.rpt is missing FAILED"),
    ("DRC violation in the report", write(DRC, VIOLATION),
     1, "pnr: router DRC violations in the report: 1 FAILED"),
    ("DRC report not understood", write(DRC, "no violations\n"),
     1, "pnr: 5_route_drc.rpt:1: line not understood: 'no violations' FAILED"),
    ("DRC report missing", remove(DRC), 1, "5_route_drc.rpt is missing FAILED"),
    ("DRC count in the metrics", replace(METRICS, '"detailedroute__route__drc_errors": 0',
                                          '"detailedroute__route__drc_errors": 3'),
     1, "pnr: router DRC violations in its metrics: 3 FAILED"),
    ("DRC count missing from the metrics", replace(METRICS, '"detailedroute__route__drc_errors": 0,', ""),
     1, "pnr: detailedroute__route__drc_errors is missing from 5_2_route.json or not a count FAILED"),
    ("metrics missing", remove(METRICS), 1, "5_2_route.json cannot be read"),
]


def run_case(name, edit, code, line):
    with tempfile.TemporaryDirectory() as temp:
        folder = Path(temp) / "run"
        shutil.copytree(SAMPLE, folder)
        if edit:
            edit(folder)
        result = subprocess.run(
            [sys.executable, str(READER), "--reports", str(folder / "reports"),
             "--logs", str(folder / "logs"), "--corner", "slow=WC", "--corner", "fast=BC"],
            capture_output=True, text=True, check=False)
    output = result.stdout + result.stderr
    seen = any(line in out_line for out_line in output.splitlines())
    good = result.returncode == code and seen
    print(f"{name}: exit {result.returncode}, expected {code}; "
          f"{'found' if seen else 'missing'} {line!r}: {'ok' if good else 'MISMATCH'}")
    if not good:
        print(output)
    return good


def main():
    failures = 0
    for name, edit, code, line in CASES:
        failures += not run_case(name, edit, code, line)
    if failures:
        print(f"TEST FAILED: {failures} of {len(CASES)} cases")
        return 1
    print(f"{len(CASES)} cases as expected")
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
