#!/usr/bin/env python3
"""Applies each mutant of the table to a copy of the tree and runs the test that should catch it."""
import argparse
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))

import run_tests  # noqa: E402

TABLE = os.path.join(ROOT, "dv/mutants/mutants.tsv")
WAIVED = os.path.join(ROOT, "dv/mutants/waived.txt")
OPEN = os.path.join(ROOT, "dv/mutants/open.txt")
PROVED = os.path.join(ROOT, "dv/mutants/proved.txt")
EQUIV = os.path.join(ROOT, "dv/mutants/equiv")
PROOF_JOBS = 2
# M20's proof needs about five CPU-minutes in 191 partitions; the limit leaves room for a
# two-core machine that runs the test suites beside it.
PROOF_TIMEOUT = 3600
LINKED_ITEMS = ["dv", "tools", "Makefile"]
INPUTS = "build/mutants/inputs"
REFERENCE = "build/mutants/reference"
BUILD = "small"


def load_rows():
    with open(TABLE) as handle:
        lines = [line.rstrip("\n") for line in handle if line.strip() and not line.startswith("#")]
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:]]


def load_waived(path=WAIVED):
    waived = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                words = line.split("#", 1)[0].split(None, 1)
                if words:
                    waived[words[0]] = words[1].strip() if len(words) > 1 else ""
    return waived


def apply_mutant(path, row):
    with open(path) as handle:
        lines = handle.readlines()
    # The drawn line may have moved since the draw; take the nearest exact match.
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return False
    number = min(matches, key=lambda index: abs(index - (int(row["line"]) - 1)))
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


def prove_mutant(row):
    work = os.path.join(ROOT, "build/eq", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)

    # gold is the tree as it stands, gate the same copy with the row applied
    gold = os.path.join(work, "gold")
    gate = os.path.join(work, "gate")
    shutil.copytree(os.path.join(ROOT, "rtl"), gold)
    shutil.copytree(gold, gate)
    if not apply_mutant(os.path.join(gate, os.path.relpath(row["file"], "rtl")), row):
        return "line gone"

    config = os.path.join(EQUIV, row["id"] + ".eqy")
    command = ["eqy", "-f", "-j", str(PROOF_JOBS), "-d", "proof", config]
    try:
        with open(os.path.join(work, "proof.log"), "w") as log:
            result = subprocess.run(command, cwd=work, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=PROOF_TIMEOUT)
    except subprocess.TimeoutExpired:
        return "time-out"
    if result.returncode == 0 and os.path.exists(os.path.join(work, "proof", "PASS")):
        return "pass"
    return "not proved"


# INPUTS
# A test's case folder or vectors do not depend on the RTL, so each named test is
# generated once from the tree as it stands and every mutant reads that folder.
def test_rows():
    rows = {}
    for row in run_tests.read_list(os.path.join(ROOT, "dv/tests/tests.txt")):
        if BUILD in row[2].split(",") and row[1] != "top-x":
            rows.setdefault(row[0], row)
    return rows


def test_failed(reason, log_path):
    with open(log_path) as log:
        text = log.read()
    return bool(reason) or not re.search(r"\bPASS\b", text) or re.search(r"\bFAIL\b", text)


# The test must pass on the tree as it stands with these inputs, or no failure of a
# mutant could count as a kill.
def generate_inputs(args, name, kind):
    in_dir = os.path.join(INPUTS, name)
    shutil.rmtree(os.path.join(ROOT, in_dir), ignore_errors=True)
    os.makedirs(os.path.join(ROOT, in_dir))
    with open(os.path.join(ROOT, in_dir, "log.txt"), "w") as log:
        reason, _ = run_tests.run_steps(args, run_tests.generate_steps(args, name, kind, in_dir),
                                        log)
    if reason:
        return f"generation failed, see {in_dir}/log.txt"

    out_dir = os.path.join(REFERENCE, name)
    shutil.rmtree(os.path.join(ROOT, out_dir), ignore_errors=True)
    os.makedirs(os.path.join(ROOT, out_dir))
    log_path = os.path.join(ROOT, out_dir, "log.txt")
    with open(log_path, "w") as log:
        reason, _ = run_tests.run_steps(
            args, run_tests.simulate_steps(args, name, kind, in_dir, out_dir), log)
    if test_failed(reason, log_path):
        return f"fails without a mutant, see {out_dir}/log.txt"
    return ""


# MUTANTS
def run_mutant(args, row, kind, inputs):
    work = os.path.join(ROOT, "build/mutants", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    # Only rtl/ is copied, where every row's file lies; the rest is read from the tree.
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, "rtl"))
    for item in LINKED_ITEMS:
        os.symlink(os.path.join(ROOT, item), os.path.join(work, item))

    if not row["file"].startswith("rtl/"):
        return row["id"], "not in rtl", ""
    if not apply_mutant(os.path.join(work, row["file"]), row):
        return row["id"], "line gone", ""

    lint = subprocess.run(["slang", "--quiet", "-Irtl", "-f", "rtl/agc.f", "--top", "agc_top"],
                          cwd=work, capture_output=True, text=True)
    if lint.returncode != 0:
        return row["id"], "no build", lint.stderr.splitlines()[0] if lint.stderr else ""

    if kind is None:
        return row["id"], "no test", f"{row['test']} is not a {BUILD} test of tests.txt"
    if inputs.get(row["test"]):
        return row["id"], "no reference", inputs[row["test"]]

    # The inputs are read in place, and the test writes only into the copy.
    in_dir = os.path.join(ROOT, INPUTS, row["test"])
    out_dir = os.path.join("build", BUILD, "tests", row["test"])
    os.makedirs(os.path.join(work, out_dir))
    log_path = os.path.join(work, out_dir, "log.txt")
    steps = run_tests.simulate_steps(args, row["test"], kind, in_dir, out_dir)
    with open(log_path, "w") as log:
        reason, _ = run_tests.run_steps(args, steps, log, cwd=work)
    if reason.startswith("time-out"):
        return row["id"], "time-out", ""
    if test_failed(reason, log_path):
        return row["id"], "killed", ""
    return row["id"], "survived", ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="*", help="only rows of these units")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--sim-template", required=True)
    parser.add_argument("--sim-random-init", required=True)
    parser.add_argument("--sim-define", required=True)
    args = parser.parse_args()

    rows = [row for row in load_rows() if not args.units or row["unit"] in args.units]
    waived = load_waived()
    still_open = load_waived(OPEN)
    proved = load_waived(PROVED)

    args.build, args.seed = BUILD, 1
    tests = test_rows()
    kinds = {row["test"]: tests[row["test"]][1] if row["test"] in tests else None for row in rows}

    # The proofs take longer than all the tests, so they start at once in a pool of their own.
    proof_rows = [row for row in rows if row["id"] in proved]
    with ThreadPoolExecutor(max_workers=max(1, len(proof_rows))) as proof_pool, \
            ThreadPoolExecutor(max_workers=args.jobs) as pool:
        proofs = {row["id"]: proof_pool.submit(prove_mutant, row) for row in proof_rows}
        named = sorted(name for name, kind in kinds.items() if kind)
        inputs = dict(zip(named, pool.map(lambda name: generate_inputs(args, name, kinds[name]),
                                          named)))
        results = list(pool.map(lambda row: run_mutant(args, row, kinds[row["test"]], inputs),
                                rows))
        proofs = {ident: future.result() for ident, future in proofs.items()}

    killed = survived = listed = equivalent = 0
    for (ident, outcome, note), row in zip(results, rows):
        label = outcome
        if outcome == "killed":
            killed += 1
            if ident in still_open:
                label = "killed (listed as open, now killed)"
        elif ident in proofs and outcome == "survived" and proofs[ident] == "pass":
            killed += 1
            equivalent += 1
            label = "proved equivalent"
        elif ident in proofs and outcome == "survived":
            survived += 1
            label = f"survived, proof {proofs[ident]} (build/eq/{ident}/proof.log)"
        elif ident in waived:
            label = f"waived ({waived[ident]})"
        elif ident in still_open and outcome == "survived":
            listed += 1
            label = f"survived, listed as open ({still_open[ident]})"
        else:
            survived += 1
        print(f"{ident}  {row['unit']:<12} {label:<10} {row['test']}  {note}")
    print(f"open survivors still listed: {listed}")
    print(f"proved equivalent: {equivalent}")
    print(f"{killed} passed, {survived} failed")
    return 1 if survived else 0


if __name__ == "__main__":
    sys.exit(main())
