#!/usr/bin/env python3
"""Applies each mutant of the table to a copy of the tree and runs the test that should catch it."""
import argparse
import os
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv/mutants/mutants.tsv")
WAIVED = os.path.join(ROOT, "dv/mutants/waived.txt")
OPEN = os.path.join(ROOT, "dv/mutants/open.txt")
PROVED = os.path.join(ROOT, "dv/mutants/proved.txt")
EQUIV = os.path.join(ROOT, "dv/mutants/equiv")
PROOF_JOBS = 2
PROOF_TIMEOUT = 1200
COPY_ITEMS = ["rtl", "dv", "tools", "Makefile"]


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


def run_mutant(args, row):
    work = os.path.join(ROOT, "build/mutants", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for item in COPY_ITEMS:
        source = os.path.join(ROOT, item)
        target = os.path.join(work, item)
        if os.path.isdir(source):
            shutil.copytree(source, target)
        else:
            shutil.copy(source, target)

    if not apply_mutant(os.path.join(work, row["file"]), row):
        return row["id"], "line gone", ""

    lint = subprocess.run(["slang", "--quiet", "-Irtl", "-f", "rtl/agc.f", "--top", "agc_top"],
                          cwd=work, capture_output=True, text=True)
    if lint.returncode != 0:
        return row["id"], "no build", lint.stderr.splitlines()[0] if lint.stderr else ""

    command = [sys.executable, "dv/run_tests.py", "--build", "small", "--only", row["test"],
               "--jobs", "1", "--timeout", str(args.timeout),
               "--sim-template", args.sim_template, "--sim-random-init", args.sim_random_init,
               "--sim-define", args.sim_define]
    result = subprocess.run(command, cwd=work, capture_output=True, text=True)
    text = result.stdout
    if "time-out" in text:
        return row["id"], "time-out", ""
    if result.returncode != 0 and "FAIL" in text:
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

    # Proofs go in first because they take longer than most tests.
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        proofs = {row["id"]: pool.submit(prove_mutant, row) for row in rows if row["id"] in proved}
        results = list(pool.map(lambda row: run_mutant(args, row), rows))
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
