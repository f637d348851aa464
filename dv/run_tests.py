#!/usr/bin/env python3
"""Runs the test list of one build in parallel and prints one line per test."""
import argparse
import os
import re
import shlex
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD_SHAPE = {"small": (2, 2), "large": (4, 4)}


def read_list(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].split()
            if line:
                rows.append(line)
    return rows


def known_issues(build):
    known = {}
    for row in read_list(os.path.join(ROOT, "dv/tests/known_issues.txt")):
        if row[1] in (build, "all"):
            known[row[0]] = " ".join(row[2:])
    return known


def sim_command(args, flist, top, seed, defines, plusargs, random_init):
    define_text = " ".join(
        args.sim_define.format(name=name, value=value) for name, value in defines)
    command = args.sim_template.format(
        flist=flist, top=top, seed=seed, defines=define_text, plusargs=" ".join(plusargs))
    if random_init:
        command += " " + args.sim_random_init.format(seed=seed)
    return command


def steps_for(args, name, kind, out_dir):
    nc, ns = BUILD_SHAPE[args.build]
    seed = str(args.seed)
    if kind == "model":
        return [f"python3 dv/model/{name}.py"]
    if kind == "check":
        return [f"python3 dv/checks/{name}.py"]
    if kind == "unit":
        steps = []
        unit = os.path.join("dv/unit", name)
        plusargs = []
        if os.path.exists(os.path.join(ROOT, unit, "gen.py")):
            steps.append(f"python3 {unit}/gen.py {out_dir}")
            plusargs.append(f"+vec_dir={out_dir}")
        steps.append(sim_command(args, f"{unit}/tb.f", f"tb_{name}", seed, [], plusargs, False))
        return steps
    if kind in ("top", "top-x"):
        # A top-x row runs the case again from a four-state start, every flop unknown
        defines = [("AGC_NC", nc), ("AGC_NS", ns)]
        return [
            f"python3 dv/model/gen_case.py --case {name} --build {args.build} --out {out_dir}",
            sim_command(args, "dv/tb/tb.f", "tb_top", seed, defines, [f"+case_dir={out_dir}"],
                        kind == "top"),
        ]
    raise ValueError(f"unknown test kind {kind}")


def run_name(row):
    return row[0] + ".x" if row[1] == "top-x" else row[0]


def run_one(args, row):
    name, kind, builds = row[0], row[1], row[2].split(",")
    if args.build not in builds:
        return None
    out_dir = os.path.join("build", args.build, "tests", run_name(row))
    os.makedirs(os.path.join(ROOT, out_dir), exist_ok=True)
    log_path = os.path.join(ROOT, out_dir, "log.txt")
    start = time.time()
    status, reason = "PASS", ""
    with open(log_path, "w") as log:
        for step in steps_for(args, name, kind, out_dir):
            log.write(f"$ {step}\n")
            log.flush()
            try:
                result = subprocess.run(shlex.split(step), cwd=ROOT, stdout=log,
                                        stderr=subprocess.STDOUT, timeout=args.timeout)
            except subprocess.TimeoutExpired:
                status, reason = "FAIL", f"time-out after {args.timeout} s"
                break
            if result.returncode != 0:
                status, reason = "FAIL", f"exit {result.returncode} in: {step.split()[0]}"
                break
    if status == "PASS":
        with open(log_path) as log:
            text = log.read()
        if not re.search(r"\bPASS\b", text) or re.search(r"\bFAIL\b", text):
            status, reason = "FAIL", "no PASS line, or a FAIL line, in the log"
    return run_name(row), status, reason, time.time() - start, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="small", choices=sorted(BUILD_SHAPE))
    parser.add_argument("--list", default="dv/tests/tests.txt")
    parser.add_argument("--only", nargs="*")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--sim-template", required=True)
    parser.add_argument("--sim-random-init", required=True)
    parser.add_argument("--sim-define", required=True)
    args = parser.parse_args()

    rows = read_list(os.path.join(ROOT, args.list))
    if args.only:
        rows = [row for row in rows if row[0] in args.only]
    known = known_issues(args.build)

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = [r for r in pool.map(lambda row: run_one(args, row), rows) if r]

    passed = failed = known_failed = 0
    for name, status, reason, seconds, log_path in results:
        if status == "PASS":
            passed += 1
            note = "  (listed as a known issue, now passes)" if name in known else ""
            print(f"PASS  {name}  {seconds:.1f} s{note}")
        elif name in known:
            known_failed += 1
            print(f"KNOWN {name}  {reason}  [{known[name]}]  log: {log_path}")
        else:
            failed += 1
            print(f"FAIL  {name}  {reason}  log: {log_path}")
    if not results:
        print("no test ran")
        return 1
    print(f"known issues still failing: {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
