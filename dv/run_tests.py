#!/usr/bin/env python3
# ============================================================================
# run_tests.py : runs the registered tests and prints the tally
# ============================================================================
"""Test lists are dv/unit/*/tests.txt and dv/top/tests.txt, one test a line:

    name | timeout in seconds | shell command run from the repository root

The long runs (16K and 32K statistics, build sweeps) are listed the same way
in dv/top/tests_full.txt and run only with --suite full (make test SUITE=full).

A test passes when its command exits 0 and prints TEST PASSED. A test named
in dv/known_issues.txt still runs; its failure is reported as a known issue
and does not fail the run, and its pass is reported so the list can be
brought up to date.

Tests start longest first, so that the wall time is not set by a long test
that started late. The order comes from the durations of earlier runs on
this checkout (build/tests/durations.json), then from the seconds of the
last recorded run in dv/results.txt, which serve only for this ordering, and
last from the timeout. The job count is the number of processors the runner
may use (its CPU affinity, so taskset limits it).

Each run also writes build/tests/outcomes.json with the commit, outcome,
wall and processor seconds, suite and date of every test it ran;
dv/results.py merges that file into dv/results.txt.
"""
import argparse
import concurrent.futures
import datetime
import fnmatch
import glob
import json
import os
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


def load_tests(suite):
    """Tests of the suite as (name, timeout, command, list name)."""
    tests = []
    lists = sorted(glob.glob(os.path.join(ROOT, "dv/unit/*/tests.txt")))
    lists += sorted(glob.glob(os.path.join(ROOT, "dv/top/tests.txt")))
    lists += sorted(glob.glob(os.path.join(ROOT, "dv/mutants/tests.txt")))
    if suite == "full":
        lists += [os.path.join(ROOT, "dv/top/tests_full.txt")]
    for path in lists:
        origin = "full" if path.endswith("tests_full.txt") else "ci"
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                line = line.strip()
                if not line or line.startswith("#"):
                    continue
                fields = [field.strip() for field in line.split("|", 2)]
                if len(fields) != 3:
                    sys.exit(f"{path}:{number}: unparsed line")
                tests.append((fields[0], int(fields[1]), fields[2], origin))
    return tests


def load_known():
    known = {}
    path = os.path.join(ROOT, "dv/known_issues.txt")
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    name, _, reason = line.partition("|")
                    known[name.strip()] = reason.strip()
    return known


def load_durations(path):
    try:
        with open(path) as handle:
            return {name: float(seconds) for name, seconds in json.load(handle).items()}
    except (OSError, ValueError, AttributeError):
        return {}


def recorded_seconds():
    """Seconds of the last recorded run of each test, for the order alone."""
    seconds = {}
    try:
        with open(os.path.join(ROOT, "dv", "results.txt")) as handle:
            for line in handle:
                fields = line.split()
                if len(fields) >= 5 and not line.startswith("#"):
                    try:
                        seconds[fields[0]] = float(fields[4])
                    except ValueError:
                        pass
    except OSError:
        pass
    return seconds


def default_jobs():
    try:
        return max(1, len(os.sched_getaffinity(0)))
    except AttributeError:
        return max(1, os.cpu_count() or 1)


def commit_id():
    try:
        head = subprocess.run(["git", "rev-parse", "--short", "HEAD"], cwd=ROOT, check=True,
                              stdout=subprocess.PIPE, stderr=subprocess.DEVNULL).stdout
        dirty = subprocess.run(["git", "status", "--porcelain", "--untracked-files=no"],
                               cwd=ROOT, check=True, stdout=subprocess.PIPE,
                               stderr=subprocess.DEVNULL).stdout
    except (OSError, subprocess.CalledProcessError):
        return "unknown"
    return head.decode().strip() + ("+" if dirty.strip() else "")


def save_durations(path, durations):
    with open(path + ".tmp", "w") as handle:
        json.dump(durations, handle, indent=1, sort_keys=True)
    os.replace(path + ".tmp", path)


def longest_first(tests, durations, recorded):
    # A test without a duration of its own is placed by its last recorded
    # run, or else by its timeout scaled to the usual ratio of run time to
    # timeout.
    def expected(test):
        name, timeout = test[0], test[1]
        return durations.get(name, recorded.get(name, timeout * 0.25))
    return sorted(tests, key=expected, reverse=True)


def run_one(test, log_dir):
    name, timeout, command = test[0], test[1], test[2]
    log_path = os.path.join(log_dir, name + ".log")
    start = time.time()
    env = dict(os.environ, BUILD_ROOT=os.path.join(ROOT, "build"))
    with open(log_path, "w+b") as log:
        # Each test runs in a session of its own, so a test that reaches its
        # wall-clock limit is ended with every simulator it started. The
        # shell is reaped with wait4, whose usage holds the processor time
        # of every process of the test.
        proc = subprocess.Popen(command, shell=True, cwd=ROOT, stdout=log,
                                stderr=subprocess.STDOUT, env=env, stdin=subprocess.DEVNULL,
                                start_new_session=True)
        timed_out = False
        while True:
            pid, code, usage = os.wait4(proc.pid, os.WNOHANG)
            if pid:
                break
            if time.time() - start > timeout:
                os.killpg(proc.pid, signal.SIGKILL)
                pid, code, usage = os.wait4(proc.pid, 0)
                timed_out = True
                break
            time.sleep(0.5)
        proc.returncode = os.waitstatus_to_exitcode(code)
        log.seek(0)
        output = log.read().decode(errors="replace")
        status = "pass" if proc.returncode == 0 and "TEST PASSED" in output else "fail"
        if timed_out:
            note = f"\nwall-clock limit of {timeout} s reached\n"
            status = "fail"
        elif proc.returncode != 0:
            note = f"\nexit status {proc.returncode}\n"
        else:
            note = ""
        output += note
        log.write(note.encode())
    return name, status, time.time() - start, usage.ru_utime + usage.ru_stime, output


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", default="*", help="glob of test names")
    parser.add_argument("--skip", action="append", default=[],
                        help="glob of test names left out, may be repeated")
    parser.add_argument("--jobs", type=int, default=default_jobs())
    parser.add_argument("--suite", choices=["ci", "full"], default="ci")
    parser.add_argument("--list", action="store_true")
    args = parser.parse_args()

    tests = [t for t in load_tests(args.suite) if fnmatch.fnmatch(t[0], args.test)
             and not any(fnmatch.fnmatch(t[0], skip) for skip in args.skip)]
    known = load_known()
    log_dir = os.path.join(ROOT, "build", "tests")
    durations_path = os.path.join(log_dir, "durations.json")
    durations = load_durations(durations_path)
    tests = longest_first(tests, durations, recorded_seconds())
    if args.list:
        for name, timeout, command, _ in tests:
            print(f"{name:40s} {timeout:6d}  {command}")
        return 0
    os.makedirs(log_dir, exist_ok=True)
    outcomes_path = os.path.join(log_dir, "outcomes.json")
    outcomes = {}
    commit = commit_id()
    origin = {t[0]: t[3] for t in tests}

    passed = failed = known_failed = 0
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, t, log_dir) for t in tests]
        for future in concurrent.futures.as_completed(futures):
            name, status, seconds, cpu, output = future.result()
            durations[name] = round(seconds, 1)
            save_durations(durations_path, durations)
            outcome = "pass" if status == "pass" else ("known" if name in known else "fail")
            outcomes[name] = {"commit": commit, "outcome": outcome, "seconds": round(seconds, 1),
                              "cpu": round(cpu, 1), "suite": origin[name],
                              "date": datetime.date.today().isoformat()}
            save_durations(outcomes_path, outcomes)
            figures = [l for l in output.splitlines() if l.startswith("FIGURE")]
            if status == "pass":
                passed += 1
                note = "  (listed as a known issue, now passes)" if name in known else ""
                print(f"PASS  {name}  {seconds:.0f} s{note}", flush=True)
            elif name in known:
                known_failed += 1
                print(f"KNOWN {name}  {seconds:.0f} s  {known[name]}", flush=True)
            else:
                failed += 1
                print(f"FAIL  {name}  {seconds:.0f} s  log: build/tests/{name}.log", flush=True)
                for line in output.splitlines()[-15:]:
                    print(f"      {line}")
            for line in figures:
                print(f"      {line}")
    if not tests:
        print("no test matched")
        return 1
    total_cpu = sum(entry["cpu"] for entry in outcomes.values())
    print(f"wall time {time.time() - start:.0f} s on {args.jobs} jobs, tests' processor time "
          f"{total_cpu:.0f} s")
    print(f"{known_failed} known-issue tests failed as listed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
