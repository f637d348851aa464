#!/usr/bin/env python3
import argparse
import os
import re
import shlex
import subprocess
import sys
import time
from collections import defaultdict
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))

from run_tests import BUILD_SHAPE, known_issues, read_list  # noqa: E402

OUT = "build/cov"
TARGET = 90.0
WORST = 10

# Unit tests whose benches also build under Verilator. They reach points that no
# top-level case reaches cheaply, such as every row of a constant table.
UNIT_TESTS = ["tables", "regs", "chan_est", "front_end"]


def run(command, log_path, timeout=None):
    with open(os.path.join(ROOT, log_path), "w") as log:
        log.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        try:
            result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=timeout)
        except subprocess.TimeoutExpired:
            return None
    return result.returncode


def top_cases(build, only):
    known = known_issues(build)
    names = []
    for row in read_list(os.path.join(ROOT, "dv/tests/tests.txt")):
        name, kind, builds = row[0], row[1], row[2].split(",")
        if kind == "top" and build in builds and name not in known:
            names.append(name)
    if only:
        names = [name for name in names if name in only]
    return names


# BUILD
# The ROM and FFT tables give functions of several megabytes. Split functions and -O1
# keep the C++ compile near four minutes, where -Os had not finished after 25.
def build_model(args):
    nc, ns = BUILD_SHAPE[args.build]
    command = [
        "verilator", "--binary", "--timing", "--assert",
        "--coverage-line", "--coverage-user",
        "--x-assign", "unique", "--x-initial", "unique",
        "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "--output-split-cfuncs", "2000", "-MAKEFLAGS", "OPT_FAST=-O1",
        "-j", str(args.jobs), "--build-jobs", str(args.jobs),
        "--top-module", "tb_top", "-f", args.flist,
        f"-DAGC_NC={nc}", f"-DAGC_NS={ns}",
        "-Mdir", f"{OUT}/obj", "-o", "Vtb_top",
    ]
    start = time.time()
    status = run(command, f"{OUT}/build.log")
    seconds = time.time() - start
    if status != 0:
        print(f"verilator build failed, see {OUT}/build.log")
        sys.exit(1)
    print(f"verilator build {seconds:.0f} s")


# UNIT TESTS
def build_unit(args, name):
    obj = f"{OUT}/units/{name}/obj"
    os.makedirs(os.path.join(ROOT, obj), exist_ok=True)
    command = [
        "verilator", "--binary", "--timing", "--assert",
        "--coverage-line", "--coverage-user",
        "--x-assign", "unique", "--x-initial", "unique",
        "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "--output-split-cfuncs", "2000", "-MAKEFLAGS", "OPT_FAST=-O1",
        "--top-module", f"tb_{name}", "-f", f"dv/unit/{name}/tb.f",
        "-Mdir", obj, "-o", "Vtb",
    ]
    return run(command, f"{OUT}/units/{name}/build.log")


def run_unit(args, name):
    unit_dir = f"{OUT}/units/{name}"
    os.makedirs(os.path.join(ROOT, unit_dir), exist_ok=True)
    start = time.time()
    if not args.no_build and build_unit(args, name) != 0:
        return name, "build failed", time.time() - start
    plusargs = []
    if os.path.exists(os.path.join(ROOT, "dv/unit", name, "gen.py")):
        generate = ["python3", f"dv/unit/{name}/gen.py", unit_dir]
        if run(generate, f"{unit_dir}/gen.log", args.timeout) != 0:
            return name, "gen failed", time.time() - start
        plusargs.append(f"+vec_dir={unit_dir}")
    data = f"{unit_dir}/coverage.dat"
    if os.path.exists(os.path.join(ROOT, data)):
        os.remove(os.path.join(ROOT, data))
    simulate = [f"{unit_dir}/obj/Vtb"] + plusargs + [
        "+verilator+rand+reset+2", "+verilator+seed+1", f"+verilator+coverage+file+{data}"]
    status = run(simulate, f"{unit_dir}/sim.log", args.timeout)
    with open(os.path.join(ROOT, unit_dir, "sim.log")) as log:
        text = log.read()
    if status is None:
        verdict = "time-out"
    elif status == 0 and re.search(r"\bPASS\b", text) and not re.search(r"\bFAIL\b", text):
        verdict = "PASS"
    else:
        verdict = "FAIL"
    return name, verdict, time.time() - start


# CASES
def up_to_date(case_dir):
    # A folder is reused while it is newer than the model and the case definitions.
    meta = os.path.join(ROOT, case_dir, "meta.txt")
    if not os.path.exists(meta):
        return False
    sources = [os.path.join(ROOT, "dv/tests/cases/cases.json")]
    model = os.path.join(ROOT, "dv/model")
    sources += [os.path.join(model, name) for name in os.listdir(model) if name.endswith(".py")]
    return os.path.getmtime(meta) > max(os.path.getmtime(path) for path in sources)


def run_case(args, name):
    case_dir = f"{OUT}/cases/{name}"
    os.makedirs(os.path.join(ROOT, case_dir), exist_ok=True)
    start = time.time()
    generate = ["python3", "dv/model/gen_case.py", "--case", name, "--build", args.build,
                "--out", case_dir]
    if not up_to_date(case_dir) and run(generate, f"{case_dir}/gen.log", args.timeout) != 0:
        return name, "gen failed", time.time() - start
    data = f"{case_dir}/coverage.dat"
    if os.path.exists(os.path.join(ROOT, data)):
        os.remove(os.path.join(ROOT, data))
    simulate = [f"{OUT}/obj/Vtb_top", f"+case_dir={case_dir}",
                "+verilator+rand+reset+2", "+verilator+seed+1",
                f"+verilator+coverage+file+{data}"]
    status = run(simulate, f"{case_dir}/sim.log", args.timeout)
    with open(os.path.join(ROOT, case_dir, "sim.log")) as log:
        text = log.read()
    if status is None:
        verdict = "time-out"
    elif status == 0 and f"PASS {name}" in text:
        verdict = "PASS"
    else:
        verdict = "FAIL"
    return name, verdict, time.time() - start


# SUMMARY
def parse_point(line):
    # C '<key><sep>value...' count, keys and values split by \x01 and \x02
    body, count = line.rsplit(" ", 1)
    fields = {}
    for item in body[3:-1].split("\x01"):
        if "\x02" in item:
            key, value = item.split("\x02", 1)
            fields[key] = value
    return fields, int(count)


def read_exclusions():
    rules = []
    path = os.path.join(ROOT, "dv/coverage/exclusions.txt")
    for row in read_list(path) if os.path.exists(path) else []:
        rules.append(tuple(row[:4]))  # file, line, kind, arm
    return rules


def excluded(rules, fields, used):
    for rule in rules:
        if (fields.get("f"), fields.get("l"), fields.get("t"), fields.get("o")) == rule:
            used.add(rule)
            return True
    return False


def summarize(merged):
    rules = read_exclusions()
    used = set()
    points = defaultdict(int)
    skipped = set()
    with open(os.path.join(ROOT, merged), encoding="latin-1") as data:
        for line in data:
            if not line.startswith("C '"):
                continue
            fields, count = parse_point(line.rstrip("\n"))
            kind = fields.get("t")
            if not fields.get("f", "").startswith("rtl/") or kind not in ("line", "branch"):
                continue
            # Instances of one module share a point, hit if any instance hits it.
            key = (fields["f"], kind, fields.get("l"), fields.get("n"), fields.get("o"),
                   fields.get("S"))
            if excluded(rules, fields, used):
                skipped.add(key)
                continue
            points[key] += count

    per_file = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    for (file_name, kind, *_), count in points.items():
        per_file[file_name][kind][1] += 1
        per_file[file_name][kind][0] += 1 if count else 0

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    rows = []
    totals = {"line": [0, 0], "branch": [0, 0]}
    for file_name in sorted(per_file):
        entry = per_file[file_name]
        for kind in totals:
            totals[kind][0] += entry[kind][0]
            totals[kind][1] += entry[kind][1]
        rows.append((file_name, entry["line"], entry["branch"]))

    out = []
    out.append(f"{'file':32} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}")
    for file_name, line, branch in rows:
        out.append(f"{file_name:32} {line[0]:>7}/{line[1]:<7} {percent(*line):6.1f} "
                   f"{branch[0]:>7}/{branch[1]:<7} {percent(*branch):6.1f}")
    worst = sorted(rows, key=lambda row: percent(*row[1]) + percent(*row[2]))[:WORST]
    out.append("")
    out.append("worst files (line + branch)")
    for file_name, line, branch in worst:
        out.append(f"  {file_name:30} lines {percent(*line):5.1f} %  branches {percent(*branch):5.1f} %")
    out.append("")
    out.append(f"excluded points: {len(skipped)} (dv/coverage/exclusions.txt)")
    # A rule that matches nothing has lost its line to an RTL edit and must be moved.
    for rule in rules:
        if rule not in used:
            out.append(f"exclusion matches no point: {' '.join(rule)}")
    line_total = percent(*totals["line"])
    branch_total = percent(*totals["branch"])
    out.append(f"total lines    {totals['line'][0]}/{totals['line'][1]} {line_total:.1f} % "
               f"(target {TARGET:.0f} %)")
    out.append(f"total branches {totals['branch'][0]}/{totals['branch'][1]} {branch_total:.1f} % "
               f"(target {TARGET:.0f} %)")
    return "\n".join(out) + "\n"


def merge(data, merged):
    if run(["verilator_coverage", "--write", merged] + data, f"{merged}.log") != 0:
        print(f"merge failed, see {merged}.log")
        return False
    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="small", choices=sorted(BUILD_SHAPE))
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--only", nargs="*")
    parser.add_argument("--units", nargs="*", default=UNIT_TESTS)
    parser.add_argument("--flist", default="dv/tb/tb.f")
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--no-build", action="store_true")
    args = parser.parse_args()

    start = time.time()
    os.makedirs(os.path.join(ROOT, OUT, "cases"), exist_ok=True)
    if not args.no_build:
        build_model(args)

    names = top_cases(args.build, args.only)
    units = args.units
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        unit_jobs = [pool.submit(run_unit, args, name) for name in units]
        results = list(pool.map(lambda name: run_case(args, name), names))
        unit_results = [job.result() for job in unit_jobs]
    for name, verdict, seconds in results:
        print(f"{verdict:8} {name}  {seconds:.0f} s")
    for name, verdict, seconds in unit_results:
        print(f"{verdict:8} unit {name}  {seconds:.0f} s")

    data = [f"{OUT}/cases/{name}/coverage.dat" for name, _, _ in results
            if os.path.exists(os.path.join(ROOT, OUT, "cases", name, "coverage.dat"))]
    unit_data = [f"{OUT}/units/{name}/coverage.dat" for name, _, _ in unit_results
                 if os.path.exists(os.path.join(ROOT, OUT, "units", name, "coverage.dat"))]
    if not data:
        print("no coverage data")
        return 1

    # TOP-LEVEL CASES ALONE, THEN WITH THE UNIT TESTS
    merged_top = f"{OUT}/merged_top.dat"
    merged = f"{OUT}/merged.dat"
    if not merge(data, merged_top) or not merge(data + unit_data, merged):
        return 1
    run(["verilator_coverage", "--annotate", f"{OUT}/annotated", "--annotate-min", "1", merged],
        f"{OUT}/annotate.log")

    top_totals = summarize(merged_top).splitlines()[-2:]
    text = summarize(merged)
    text += "top-level cases alone:\n" + "".join(f"  {line}\n" for line in top_totals)
    header = f"cases: {len(data)} of {len(names)} ({', '.join(sorted(n for n, _, _ in results))})\n"
    header += f"unit tests: {len(unit_data)} of {len(units)} ({', '.join(units)})\n"
    failed = [name for name, verdict, _ in results + unit_results if verdict != "PASS"]
    if failed:
        header += f"cases or unit tests that did not pass: {', '.join(failed)}\n"
    header += "\n"
    with open(os.path.join(ROOT, OUT, "summary.txt"), "w") as summary:
        summary.write(header + text)
    print(f"wall time {time.time() - start:.0f} s, summary in {OUT}/summary.txt")
    print(header + text, end="")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
