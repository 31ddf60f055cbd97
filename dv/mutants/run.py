#!/usr/bin/env python3
# ============================================================================
# run.py : applies each mutant to a copy and runs its test
# ============================================================================
"""Each row of mutants.csv is a deliberate test bug. It is applied to a copy of
the tree under build/mutants/, never to the product, and the row's tests are
run on that copy. A mutant is killed when a test fails on a check, assertion
or the cycle watchdog. A copy that does not build, or a test that reaches its
wall-clock limit, is no kill. Rows listed in waivers.txt are reported apart.

A row listed in equivalent.txt is proved equal to the design by eqy instead,
or by a Yosys script under seq/ where the row needs a sequential proof. Its
configuration names the design @GOLD@ and the copy @GATE@, and
@GOLD_LIST:file.f@ or @GATE_LIST:file.f@ stands for the files of a file list.
Only a proof that passes is a verdict; a failed, undecided or timed-out proof
leaves the row without one.

With --ci one row runs as a test of the CI suite. It prints TEST PASSED when
the mutant is killed or proved equal, and fails in every other case.
"""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv/mutants/mutants.csv")
WAIVERS = os.path.join(ROOT, "dv/mutants/waivers.txt")
EQUIVALENT = os.path.join(ROOT, "dv/mutants/equivalent.txt")
PROOF_TIMEOUT = 3600
COPY_ITEMS = ["rtl", "dv", "tools", "Makefile"]
INNER_JOBS = int(os.environ.get("MUTANT_TEST_JOBS", "2"))
KILL_MARKS = (r"TEST FAILED|\bERROR\b|[Aa]ssertion|\$fatal|[Ww]atchdog|"
              r"%Fatal|\bFAIL(ED)?\b|\bmismatch")


def load_waivers():
    waived = {}
    if os.path.exists(WAIVERS):
        with open(WAIVERS) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    name, _, reason = line.partition("|")
                    waived[name.strip()] = reason.strip()
    return waived


def load_equivalent():
    proofs = {}
    if os.path.exists(EQUIVALENT):
        with open(EQUIVALENT) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    fields = [field.strip() for field in line.split("|", 2)]
                    proofs[fields[0]] = fields[1]
    return proofs


def list_files(root, filelist):
    files = []
    with open(os.path.join(root, filelist)) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#") or line.startswith("+"):
                continue
            if line.startswith("-f "):
                files += list_files(root, line[3:].strip())
            else:
                files.append(os.path.join(root, line))
    return files


def expand(text, gold, gate):
    for name, root in (("GOLD", gold), ("GATE", gate)):
        text = re.sub(r"@%s_LIST:([^@]+)@" % name,
                      lambda match: " ".join(list_files(root, match.group(1))), text)
        text = text.replace("@%s@" % name, root)
    return text


def prove(tree, row, config):
    work = tree + "_eqy"
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    with open(os.path.join(ROOT, config)) as handle:
        text = expand(handle.read(), ROOT, tree)
    if config.endswith(".ys"):
        return prove_script(work, row, text)
    path = os.path.join(work, row["id"] + ".eqy")
    with open(path, "w") as handle:
        handle.write(text)
    try:
        result = subprocess.run(["eqy", "-f", "-j", "2", "-d", os.path.join(work, "run"), path],
                                cwd=work, capture_output=True, text=True, timeout=PROOF_TIMEOUT)
    except subprocess.TimeoutExpired:
        return "proof time-out, no verdict"
    with open(os.path.join(work, "eqy.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    if result.returncode == 0 and os.path.exists(os.path.join(work, "run", "PASS")):
        return "equivalent (eqy)"
    return "proof not passed, no verdict"


def prove_script(work, row, text):
    # The script must end with the pass line, so a run cut short is no verdict.
    path = os.path.join(work, row["id"] + ".ys")
    log = os.path.join(work, "yosys.log")
    with open(path, "w") as handle:
        handle.write(text)
    try:
        result = subprocess.run(["yosys", "-q", "-l", log, "-s", path], cwd=work,
                                capture_output=True, text=True, timeout=PROOF_TIMEOUT)
    except subprocess.TimeoutExpired:
        return "proof time-out, no verdict"
    with open(log) as handle:
        passed = "sequential proof passed" in handle.read()
    if result.returncode == 0 and passed:
        return "equivalent (sequential proof)"
    return "proof not passed, no verdict"


def make_copy(row):
    tree = os.path.join(ROOT, "build", "mutants", row["id"])
    shutil.rmtree(tree, ignore_errors=True)
    os.makedirs(tree)
    for item in COPY_ITEMS:
        source = os.path.join(ROOT, item)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(tree, item))
        else:
            shutil.copy(source, tree)
    path = os.path.join(tree, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        # a line that moved is found by its text when that text is unique
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return tree, "line gone"
        number = matches[0]
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return tree, None


def builds(tree, row):
    # The mutated unit is linted as the top, which takes a few seconds where
    # the whole block takes a quarter of a minute.
    unit = row["file"].split("/")[1]
    command = ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "-Irtl/include", "--top-module", f"bol_{unit}", "-f", "rtl/bol_demod.f",
               "rtl/macros/fakeram7_2048x39.v", "rtl/macros/fakeram7_256x32.v"]
    result = subprocess.run(command, cwd=tree, capture_output=True, text=True)
    return result.returncode == 0


def check_failed(tree, name):
    # A failed test is a kill only when its log shows a check, an assertion or
    # the watchdog; a testbench that stopped for another reason is not.
    path = os.path.join(tree, "build", "tests", name + ".log")
    if not os.path.exists(path):
        return False
    with open(path, errors="replace") as handle:
        text = handle.read()
    return re.search(KILL_MARKS, text) is not None


def run_row(row, test=None):
    tree, problem = make_copy(row)
    if problem:
        return row, problem
    if not builds(tree, row):
        return row, "does not build"
    proofs = load_equivalent()
    if row["id"] in proofs:
        return row, prove(tree, row, proofs[row["id"]])
    # the killing test may stand in either suite
    result = subprocess.run([sys.executable, "dv/run_tests.py", "--jobs", str(INNER_JOBS),
                             "--suite", "full", "--test", test or row["test"]],
                            cwd=tree, capture_output=True, text=True)
    output = result.stdout
    if "no test matched" in output:
        return row, "no test matched"
    failed = [line.split()[1] for line in output.splitlines() if line.startswith("FAIL ")]
    timed_out = "wall-clock limit" in output
    if timed_out:
        return row, "time-out, no kill"
    if failed and any(check_failed(tree, name) for name in failed):
        return row, "killed"
    if failed:
        return row, "test stopped without a failed check, no kill"
    return row, "survived"


def run_ci(rows, waived):
    if len(rows) != 1:
        print(f"TEST FAILED: a CI run takes exactly one row, {len(rows)} selected")
        return 1
    row = rows[0]
    if row["id"] in waived:
        print(f"TEST FAILED: {row['id']} is waived and is not run")
        return 1
    _, verdict = run_row(row)
    print(f"{row['id']}  {row['file']}:{row['line']}  {row['operator']}  {row['test']}  {verdict}")
    if verdict == "killed" or verdict.startswith("equivalent"):
        print("TEST PASSED")
        return 0
    print(f"TEST FAILED: {verdict}")
    return 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="", help="comma list of units to run, default all")
    parser.add_argument("--ids", default="", help="comma list of mutant ids, default all")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) - 1))
    parser.add_argument("--test", default="", help="glob of tests run in place of the row's")
    parser.add_argument("--ci", action="store_true",
                        help="one row, as a CI test: passes when it is killed or proved")
    args = parser.parse_args()
    if not os.path.exists(TABLE):
        print("mutants.csv is missing")
        return 1
    with open(TABLE) as handle:
        rows = list(csv.DictReader(handle))
    if args.units:
        wanted = set(args.units.split(","))
        rows = [r for r in rows if r["file"].split("/")[1] in wanted]
    if args.ids:
        wanted_ids = set(args.ids.split(","))
        rows = [r for r in rows if r["id"] in wanted_ids]
    waived = load_waivers()
    if args.ci:
        return run_ci(rows, waived)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, verdict in pool.map(lambda row: run_row(row, args.test), rows):
            results.append((row, verdict))
            print(f"{row['id']}  {row['file']}:{row['line']}  {row['operator']:14s} {verdict}",
                  flush=True)
    survivors = [r for r, v in results if v == "survived" and r["id"] not in waived]
    verdicts = ("killed", "survived", "equivalent (eqy)", "equivalent (sequential proof)")
    unclear = [r for r, v in results if v not in verdicts]
    killed = sum(1 for _, v in results if v == "killed")
    equal = sum(1 for _, v in results if v.startswith("equivalent"))
    print(f"mutants: {killed} killed, {equal} proved equivalent, {len(survivors)} survived "
          f"unwaived, {len(unclear)} without a verdict, {len(waived)} waived")
    return 1 if survivors or unclear else 0


if __name__ == "__main__":
    sys.exit(main())
