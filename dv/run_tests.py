#!/usr/bin/env python3
"""Murter-COT test runner.

A test list has one line for each test: its name, an optional time-out in
seconds as timeout=N, and the shell command that runs it from the top of the
repository. Lines named "build" are build steps: they run first, one at a time
and in list order, and when one fails every test of that list fails. Blank
lines and lines that begin with # are passed over.

A test passes only if its command exits with 0 and its log holds a line that
reads exactly "TEST PASSED". A line that begins with "TEST FAILED", or a
command still running at its time-out, fails it. Tests named in the known-issue
list (name, then the reason) run as usual but are counted apart and never fail
the run.

Every command gets MRT_RTL_ROOT, MRT_BUILD_ROOT, MRT_TEST_NAME and
MRT_TEST_LOG in its environment.

Each build step and test is timed: its wall time and the CPU time (user and
system) of its command and every process below it that was waited for. The
times go to times.tsv in the log folder, and the closing lines add them up.

With --needed-builds, a list's build steps run only until the program of every
picked test is there, where each such program lies below MRT_BUILD_ROOT; a
test whose program lies elsewhere still gets every build step. The mutant
runner uses it, because each mutant builds into an empty folder.
"""

import argparse
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
PASS_LINE = "TEST PASSED"
FAIL_PREFIX = "TEST FAILED"
NAME_PATTERN = re.compile(r"^[A-Za-z0-9_.+-]+$")


class Entry:
    def __init__(self, name, command, timeout, source, line):
        self.name = name
        self.command = command
        self.timeout = timeout
        self.source = source
        self.line = line


def parse_list(path, default_timeout):
    builds, tests = [], []
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        words = text.split(None, 1)
        if len(words) < 2:
            raise SystemExit(f"{path}:{number}: a test needs a name and a command")
        name, rest = words
        timeout = default_timeout
        match = re.match(r"timeout=(\d+)\s+(.*)$", rest)
        if match:
            timeout = int(match.group(1))
            rest = match.group(2)
        if not NAME_PATTERN.match(name):
            raise SystemExit(f"{path}:{number}: bad test name {name!r}")
        entry = Entry(name, rest, timeout, path, number)
        (builds if name == "build" else tests).append(entry)
    return builds, tests


def parse_known(path):
    known = {}
    if path is None or not path.exists():
        return known
    for raw in path.read_text().splitlines():
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        words = text.split(None, 1)
        known[words[0]] = words[1] if len(words) > 1 else ""
    return known


def stop_group(pid, finished):
    """Stop a process group that ran past its time-out, gently first."""
    for sig in (signal.SIGTERM, signal.SIGKILL):
        try:
            os.killpg(pid, sig)
        except ProcessLookupError:
            return
        if finished.wait(5):
            return


def run_command(entry, log_path, env):
    """Run one command into its log; return (exit code or None, wall s, CPU s)."""
    env = dict(env, MRT_TEST_NAME=entry.name, MRT_TEST_LOG=str(log_path))
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write(f"# {entry.source}:{entry.line}: {entry.command}\n")
        log.flush()
        process = subprocess.Popen(
            ["bash", "-c", entry.command], cwd=ROOT, env=env,
            stdin=subprocess.DEVNULL, stdout=log, stderr=subprocess.STDOUT,
            start_new_session=True)

        # Reap the command with wait4, which also gives the CPU time of every
        # process below it that was waited for; a timer stops it at its time-out
        finished = threading.Event()
        timed_out = threading.Event()

        def expire():
            timed_out.set()
            stop_group(process.pid, finished)

        timer = threading.Timer(entry.timeout, expire)
        timer.daemon = True
        timer.start()
        while True:
            try:
                _, status, usage = os.wait4(process.pid, 0)
                break
            except InterruptedError:
                continue
        finished.set()
        timer.cancel()
        code = os.waitstatus_to_exitcode(status)
        process.returncode = code
    seconds = time.monotonic() - start
    cpu = usage.ru_utime + usage.ru_stime
    if timed_out.is_set():
        code = None
        with open(log_path, "a") as log:
            log.write(f"\nrunner: wall-clock time-out after {entry.timeout} s\n")
    return code, seconds, cpu


def judge(code, log_path):
    """Return the status of a finished test and a short reason."""
    if code is None:
        return "TIMEOUT", "wall-clock time-out"
    lines = [line.rstrip("\n") for line in
             open(log_path, errors="replace").readlines()]
    if any(line.startswith(FAIL_PREFIX) for line in lines):
        return "FAIL", "the test reported TEST FAILED"
    if code != 0:
        return "FAIL", f"exit code {code}"
    if not any(line.strip() == PASS_LINE for line in lines):
        return "FAIL", f"no {PASS_LINE} line"
    return "PASS", ""


def tail(path, count=25):
    lines = open(path, errors="replace").read().splitlines()
    return "\n".join("    " + line for line in lines[-count:])


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("lists", nargs="+", type=Path, help="test list files")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=1200,
                        help="default wall-clock time-out of a test, seconds")
    parser.add_argument("--known-issues", type=Path, action="append", default=[],
                        help="known-issue list (repeatable)")
    parser.add_argument("--only", action="append", default=[],
                        help="run only this test (repeatable)")
    parser.add_argument("--needed-builds", action="store_true",
                        help="stop a list's build steps once its tests' programs are there")
    parser.add_argument("--log-dir", type=Path)
    parser.add_argument("--results", type=Path,
                        help="write name, status, exit code and seconds here")
    args = parser.parse_args()

    env = dict(os.environ)
    env.setdefault("MRT_RTL_ROOT", str(ROOT / "rtl"))
    env.setdefault("MRT_BUILD_ROOT", str(ROOT / "build"))
    Path(env["MRT_BUILD_ROOT"]).mkdir(parents=True, exist_ok=True)
    log_dir = args.log_dir or Path(env["MRT_BUILD_ROOT"]) / "tests"
    log_dir = log_dir if log_dir.is_absolute() else ROOT / log_dir
    log_dir.mkdir(parents=True, exist_ok=True)
    known = {}
    for path in args.known_issues:
        known.update(parse_known(path))

    # Read the lists and pick the tests
    plan = []
    seen = {}
    for path in args.lists:
        if not path.exists():
            print(f"runner: test list {path} is missing")
            return 1
        builds, tests = parse_list(path, args.timeout)
        for test in tests:
            if test.name in seen:
                print(f"runner: test {test.name} is named in {seen[test.name]} "
                      f"and {path}")
                return 1
            seen[test.name] = path
        if args.only:
            tests = [test for test in tests if test.name in args.only]
        if tests:
            plan.append((path, builds, tests))
    missing = sorted(set(args.only) - set(seen))
    if missing:
        print(f"runner: no such test: {' '.join(missing)}")
        return 1

    total = sum(len(tests) for _, _, tests in plan)
    print(f"runner: {total} tests from {len(plan)} lists, {args.jobs} at a time,"
          f" logs in {log_dir}")
    sys.stdout.flush()

    results = {}
    times = []
    lock = threading.Lock()
    run_start = time.monotonic()

    def report(test, status, reason, code, seconds, log_path, cpu=0.0):
        is_known = test.name in known
        shown = status
        if is_known:
            shown = "KNOWN-FAIL" if status != "PASS" else "KNOWN-PASS"
        with lock:
            results[test.name] = (status, code, seconds, is_known)
            if status != "BUILD":
                times.append(("test", test.name, status, seconds, cpu))
            note = f" ({reason})" if reason else ""
            print(f"{shown:10} {test.name}  {seconds:.1f} s, {cpu:.1f} s CPU{note}")
            if status != "PASS" and not is_known:
                print(f"    log: {log_path}")
                if status != "BUILD":
                    print(tail(log_path))
            sys.stdout.flush()

    # Tests, in parallel
    def run_one(test):
        log_path = log_dir / f"{test.name}.log"
        code, seconds, cpu = run_command(test, log_path, env)
        status, reason = judge(code, log_path)
        report(test, status, reason, code, seconds, log_path, cpu)

    # Build each list in order, the lists side by side, and queue a list's
    # tests as soon as its own builds are done
    def build_list(pool, path, builds, tests):
        slug = re.sub(r"[^A-Za-z0-9]+", "_", f"{list_name(path)}/{path.stem}")
        programs = [test_program(test, env) for test in tests]
        for number, build in enumerate(builds, start=1):
            if args.needed_builds and all(program and program.exists() for program in programs):
                with lock:
                    print(f"{'BUILD-SKIP':10} {build.command}  (every picked test's program is built)")
                    sys.stdout.flush()
                continue
            log_path = log_dir / f"build-{slug}-{number}.log"
            with lock:
                print(f"{'BUILD':10} {build.command}")
                sys.stdout.flush()
            code, seconds, cpu = run_command(build, log_path, env)
            status, reason = judge_build(code)
            with lock:
                times.append(("build", f"{slug}-{number}", status, seconds, cpu))
                print(f"{'BUILT' if status == 'PASS' else 'BUILD-END':10} {build.command}  "
                      f"{seconds:.1f} s, {cpu:.1f} s CPU")
                sys.stdout.flush()
            if status != "PASS":
                with lock:
                    print(f"{'BUILD-FAIL':10} {build.command}  {seconds:.1f} s ({reason})")
                    print(f"    log: {log_path}")
                    print(tail(log_path))
                for test in tests:
                    report(test, "BUILD", "its list's build failed", None, 0.0, log_path)
                return []
        return [pool.submit(run_one, test) for test in tests]

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool, \
            ThreadPoolExecutor(max_workers=max(1, len(plan))) as builders:
        queued = [builders.submit(build_list, pool, path, builds, tests)
                  for path, builds, tests in plan]
        for future in [f for q in queued for f in q.result()]:
            future.result()

    if args.results:
        with open(args.results, "w") as out:
            for name, (status, code, seconds, _) in sorted(results.items()):
                out.write(f"{name}\t{status}\t{'' if code is None else code}\t{seconds:.1f}\n")

    # Times, longest CPU first
    wall = time.monotonic() - run_start
    with open(log_dir / "times.tsv", "w") as out:
        out.write("kind\tname\tstatus\twall_s\tcpu_s\n")
        for kind, name, status, seconds, cpu in sorted(times, key=lambda t: -t[4]):
            out.write(f"{kind}\t{name}\t{status}\t{seconds:.1f}\t{cpu:.1f}\n")
    build_cpu = sum(t[4] for t in times if t[0] == "build")
    test_cpu = sum(t[4] for t in times if t[0] == "test")

    # Summary
    passed = sorted(n for n, r in results.items() if not r[3] and r[0] == "PASS")
    failed = sorted(n for n, r in results.items() if not r[3] and r[0] != "PASS")
    known_failed = sorted(n for n, r in results.items() if r[3] and r[0] != "PASS")
    known_passed = sorted(n for n, r in results.items() if r[3] and r[0] == "PASS")
    print()
    for name in failed:
        print(f"failed: {name} ({results[name][0]})")
    for name in known_failed:
        print(f"known issue, still failing: {name} ({known[name]})")
    for name in known_passed:
        lists = " or ".join(str(path) for path in args.known_issues)
        print(f"known issue, now passing: {name} (take it off {lists})")
    if known_failed or known_passed:
        print(f"{len(known_failed) + len(known_passed)} known issues: "
              f"{len(known_failed)} failed, {len(known_passed)} passed")
    if not results:
        print("runner: no test ran")
    print(f"runner: {wall:.0f} s wall, {build_cpu + test_cpu:.0f} s CPU "
          f"({build_cpu:.0f} s in builds, {test_cpu:.0f} s in tests), "
          f"times in {log_dir / 'times.tsv'}")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed or not results else 0


def list_name(path):
    folder = path.resolve().parent
    try:
        return str(folder.relative_to(ROOT))
    except ValueError:
        return str(folder)


def test_program(test, env):
    """Return the program that a test runs if it lies below MRT_BUILD_ROOT, else None."""
    try:
        words = shlex.split(test.command)
    except ValueError:
        return None
    if not words:
        return None
    build_root = Path(env["MRT_BUILD_ROOT"]).resolve()
    program = Path(os.path.expandvars(words[0].replace("$MRT_BUILD_ROOT", env["MRT_BUILD_ROOT"])))
    if not program.is_absolute() or "$" in str(program):
        return None
    try:
        program.resolve().relative_to(build_root)
    except ValueError:
        return None
    return program


def judge_build(code):
    if code is None:
        return "TIMEOUT", "wall-clock time-out"
    if code != 0:
        return "FAIL", f"exit code {code}"
    return "PASS", ""


if __name__ == "__main__":
    sys.exit(main())
