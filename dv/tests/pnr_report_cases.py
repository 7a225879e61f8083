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

# Phase 0 of the sample: (skew + gate) at WC minus the same at BC; the phases
# differ only in their skew, which widens by 0.25 ps a phase at both corners
SPREAD = (-16.55 + 64.10) - (-8.15 + 26.60)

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
    ("skew at the top of its window",
     replace(SIGNOFF, "pwm 98.20 launch 90.05 skew -8.15", "pwm 98.20 launch 98.20 skew 0.00"),
     0, "pnr: phase 0 at the fast corner (BC): PWM rise 98.20 ps, launch 98.20 ps, skew: 0.00 ps ok"),
    ("launch too late", replace(SIGNOFF, "pwm 232.90 launch 215.60 skew -17.30",
                                "pwm 232.90 launch 233.10 skew 0.20"),
     1, "pnr: phase 3 at the slow corner (WC): PWM rise 232.90 ps, launch 233.10 ps, skew: 0.20 ps FAILED"),
    ("launch too early", replace(SIGNOFF, "pwm 101.70 launch 91.80 skew -9.90",
                                 "pwm 101.70 launch 71.60 skew -30.10"),
     1, "pnr: phase 7 at the fast corner (BC): PWM rise 101.70 ps, launch 71.60 ps, skew: -30.10 ps FAILED"),
    ("edge bound missed", replace(SIGNOFF, "skew -9.15 gate 26.60 slack 52.40", "skew -9.15 gate 26.60 slack -1.20"),
     1, "pnr: phase 4 at the fast corner (BC): gate 26.60 ps, worst slack of the edge bounds: -1.20 ps FAILED"),
    ("skew that is not launch minus PWM rise", replace(SIGNOFF, "launch 216.10 skew -17.80", "launch 216.10 skew -7.80"),
     1, "pnr: phase 5 at the slow corner (WC): skew -7.80 ps is not launch minus PWM rise (-17.80 ps) FAILED"),
    ("pulse line of one phase missing",
     replace(SIGNOFF, "pulse BC 5 pwm 100.70 launch 91.30 skew -9.40 gate 26.60 slack 52.40\n", ""),
     1, "pnr: phase 5 at the fast corner (BC): pulse figures missing FAILED"),
    ("pulse paths not found", replace(SIGNOFF, "pulse WC 2 pwm 232.40 launch 215.35 skew -17.05 gate 64.10 slack 185.30",
                                      "pulse WC 2 none"),
     1, "pnr: phase 2 at the slow corner (WC): pulse figures missing FAILED"),
    ("gate figure cut off", replace(SIGNOFF, "skew -16.80 gate 64.10 slack 185.30", "skew -16.80 gate"),
     1, "pnr: 6_signoff.rpt:8: pulse line not understood"),
    ("pulse phase not asked for",
     replace(SIGNOFF, "skew limits -30 0\n",
             "skew limits -30 0\npulse WC 8 pwm 1.00 launch 1.00 skew 0.00 gate 1.00 slack 1.00\n"),
     1, "pnr: pulse figures of corner WC, phase 8 were not asked for FAILED"),
    ("skew limits missing", replace(SIGNOFF, "skew limits -30 0\n", ""),
     1, "pnr: skew limits are missing FAILED"),
    ("skew limits not read from the constraints", replace(SIGNOFF, "skew limits -30 0", "skew limits none"),
     1, "pnr: 6_signoff.rpt:6: skew limits not understood: 'none' FAILED"),
    ("spread between corners", None, 0,
     f"pnr: worst spread between corners of the skew plus gate: {SPREAD:.2f} ps, "
     f"{SPREAD / 156.25:.3f} fine LSB"),
]


def run_case(name, edit, code, line):
    with tempfile.TemporaryDirectory() as temp:
        folder = Path(temp) / "run"
        shutil.copytree(SAMPLE, folder)
        if edit:
            edit(folder)
        result = subprocess.run(
            [sys.executable, str(READER), "--reports", str(folder / "reports"),
             "--logs", str(folder / "logs"), "--corner", "slow=WC", "--corner", "fast=BC", "--phases", "8"],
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
