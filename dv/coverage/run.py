#!/usr/bin/env python3
import argparse
import os
import re
import shlex
import shutil
import subprocess
import sys
import time
from collections import defaultdict
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))

from run_tests import (BUILD_SHAPE, ERROR_PRINTS, SHARED_STAMP, KnownIssueError, known_failure,  # noqa: E402
                       known_issues, read_list, run_step)

COV_ROOT = "build/cov"
OUT = COV_ROOT
UNIT_OUT = f"{COV_ROOT}/units"
TARGET = 90.0
WORST = 10
COVER_FILE = "dv/tb/agc_cover.sv"
COVER_PREFIX = "cover:"
UNIT_PREFIX = "coverage:"


CPU = defaultdict(float)
REUSED = set()


# The CPU time of each command is summed by the kind of its log, for the closing line.
def run(command, log_path, timeout=None):
    with open(os.path.join(ROOT, log_path), "w") as log:
        log.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        status, seconds = run_step(command, log, timeout or 1e9)
        log.write(f"cpu {seconds:.1f} s\n")
    kind = os.path.basename(log_path).split(".")[0]
    CPU[("unit " if "/units/" in log_path else "") + kind] += seconds
    return status


def listed_tests(build, wanted_kind):
    names = []
    for row in read_list(os.path.join(ROOT, "dv/tests/tests.txt")):
        name, kind, builds = row[0], row[1], row[2].split(",")
        if kind == wanted_kind and build in builds:
            names.append(name)
    return names


def top_cases(build, only):
    names = listed_tests(build, "top")
    if only:
        names = [name for name in names if name in only]
    return names


# BUILD
# The ROM and FFT tables give functions of several megabytes. Split functions and -Og
# keep the C++ compile near four minutes, where -Os had not finished after 25. -Og took a
# fifth less CPU time than -O1 for the small testbench, and its cases ran as fast.
# coverage.vlt keeps the table ROMs out of line, so that their case rows are compiled once
# per module and not once per instance.
VERILATOR_OPTIONS = [
    "--binary", "--timing", "--assert",
    "--coverage-line", "--coverage-user",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--output-split-cfuncs", "2000", "dv/coverage/coverage.vlt",
]
TESTBENCH_OPTIONS = ["-MAKEFLAGS", "OPT_FAST=-Og"]

# The unit benches run for seconds each, so their model code is compiled without
# optimization. That took a fifth less CPU time to build the weights bench, and its run
# took 9 s longer. Files ten times the default size cut the compile by another 15 %,
# because fewer files each start the compiler and read the precompiled header.
UNIT_OPTIONS = ["-MAKEFLAGS", "OPT_FAST=-O0", "--output-split", "200000"]

# Every bench is built with the same options, so Verilator's runtime objects come out the
# same in each. The testbench build keeps them, and each later build copies them into its
# object folder and tells make to take them as they are.
RUNTIME = f"{COV_ROOT}/runtime"
RUNTIME_OBJECTS = ["verilated", "verilated_cov", "verilated_covergroup", "verilated_timing",
                   "verilated_threads"]


def runtime_key():
    version = subprocess.run(["verilator", "--version"], capture_output=True, text=True).stdout
    return version + " ".join(VERILATOR_OPTIONS) + "\n"


def reuse_runtime(obj):
    folder = os.path.join(ROOT, RUNTIME)
    key_path = os.path.join(folder, "key.txt")
    if not os.path.exists(key_path):
        return []
    with open(key_path) as handle:
        if handle.read() != runtime_key():
            return []
    os.makedirs(os.path.join(ROOT, obj), exist_ok=True)
    flags = []
    for name in RUNTIME_OBJECTS:
        shutil.copy2(os.path.join(folder, name + ".o"), os.path.join(ROOT, obj, name + ".o"))
        flags += ["-MAKEFLAGS", f"--assume-old={name}.o"]
    return flags


def keep_runtime(obj):
    folder = os.path.join(ROOT, RUNTIME)
    objects = [os.path.join(ROOT, obj, name + ".o") for name in RUNTIME_OBJECTS]
    if os.path.exists(os.path.join(folder, "key.txt")) or not all(map(os.path.exists, objects)):
        return
    os.makedirs(folder, exist_ok=True)
    for path in objects:
        shutil.copy2(path, folder)
    with open(os.path.join(folder, "key.txt"), "w") as handle:
        handle.write(runtime_key())


def build_model(args):
    nc, ns = BUILD_SHAPE[args.build]
    obj = f"{OUT}/obj"
    command = ["verilator"] + VERILATOR_OPTIONS + TESTBENCH_OPTIONS + reuse_runtime(obj) + [
        "-j", str(args.jobs), "--build-jobs", str(args.jobs),
        "--top-module", "tb_top", "-f", args.flist,
        f"-DAGC_NC={nc}", f"-DAGC_NS={ns}",
        "-Mdir", obj, "-o", "Vtb_top",
    ]
    start = time.time()
    status = run(command, f"{OUT}/build.log")
    seconds = time.time() - start
    if status != 0:
        print(f"verilator build failed, see {OUT}/build.log")
        sys.exit(1)
    keep_runtime(obj)
    print(f"verilator build {seconds:.0f} s")


# UNIT TESTS
# A unit bench does not depend on the build, so its object and its run are shared by both
# builds. The object is rebuilt only when a file it can read has changed, and the run is
# repeated only when the object or a file of its vectors is newer than its last run.
UNIT_SOURCES = ["rtl", "dv/checkers", "dv/coverage"]
UNIT_INPUTS = ["dv/unit", "dv/model", "rtl"]


def newest_source(folders):
    newest = 0.0
    for folder in folders:
        for base, subfolders, files in os.walk(os.path.join(ROOT, folder)):
            # Python writes its byte code beside a module that a generator imports.
            if "__pycache__" in subfolders:
                subfolders.remove("__pycache__")
            for file_name in files:
                newest = max(newest, os.path.getmtime(os.path.join(base, file_name)))
    return newest


def unit_run_dir(name):
    return f"{UNIT_OUT}/{name}/run"


def build_unit(args, name):
    obj = f"{UNIT_OUT}/{name}/obj"
    binary = os.path.join(ROOT, obj, "Vtb")
    os.makedirs(os.path.join(ROOT, obj), exist_ok=True)
    sources = newest_source(UNIT_SOURCES + [f"dv/unit/{name}"])
    if os.path.exists(binary) and os.path.getmtime(binary) > sources:
        return 0
    command = ["verilator"] + VERILATOR_OPTIONS + UNIT_OPTIONS + reuse_runtime(obj) + [
        "--top-module", f"tb_{name}", "-f", f"dv/unit/{name}/tb.f",
        "-Mdir", obj, "-o", "Vtb",
    ]
    return run(command, f"{UNIT_OUT}/{name}/build.log")


def unit_verdict(unit_dir, status):
    with open(os.path.join(ROOT, unit_dir, "sim.log")) as log:
        text = log.read()
    if status is None:
        return "time-out"
    if status == 0 and re.search(r"\bPASS\b", text) and not re.search(r"\bFAIL\b", text):
        return "PASS"
    return "FAIL"


# The vectors of a unit test that make test passed are read in place while its stamp is
# newer than every file they come from.
def made_vectors(name):
    newest = None
    for build in sorted(BUILD_SHAPE):
        folder = f"build/{build}/tests/{name}"
        stamp = os.path.join(ROOT, folder, SHARED_STAMP)
        if not os.path.exists(stamp):
            continue
        with open(stamp) as handle:
            if f"python3 dv/unit/{name}/gen.py {folder}\n" not in handle.read():
                continue
        if newest is None:
            newest = newest_source(UNIT_INPUTS)
        if os.path.getmtime(stamp) > newest:
            return folder
    return None


def run_unit(args, name):
    unit_dir = unit_run_dir(name)
    os.makedirs(os.path.join(ROOT, unit_dir), exist_ok=True)
    start = time.time()
    if build_unit(args, name) != 0:
        return name, "build failed", time.time() - start
    log = os.path.join(ROOT, unit_dir, "sim.log")
    status_path = os.path.join(ROOT, unit_dir, "status.txt")
    binary = os.path.join(ROOT, UNIT_OUT, name, "obj", "Vtb")
    if os.path.exists(status_path) and os.path.exists(log) and \
            os.path.getmtime(status_path) > max(os.path.getmtime(binary), newest_source(UNIT_INPUTS)):
        with open(status_path) as handle:
            status = handle.read().split()
        REUSED.add(name)
        return name, unit_verdict(unit_dir, None if status[0] == "none" else int(status[0])), 0.0
    if os.path.exists(status_path):
        os.remove(status_path)
    plusargs = []
    if os.path.exists(os.path.join(ROOT, "dv/unit", name, "gen.py")):
        vec_dir = made_vectors(name)
        if vec_dir:
            with open(os.path.join(ROOT, unit_dir, "gen.log"), "w") as log:
                log.write(f"vectors of {vec_dir}\n")
        else:
            vec_dir = unit_dir
            generate = ["python3", f"dv/unit/{name}/gen.py", unit_dir]
            if run(generate, f"{unit_dir}/gen.log", args.timeout) != 0:
                return name, "gen failed", time.time() - start
        plusargs.append(f"+vec_dir={vec_dir}")
    data = f"{unit_dir}/coverage.dat"
    if os.path.exists(os.path.join(ROOT, data)):
        os.remove(os.path.join(ROOT, data))
    # Unit benches start from zero, as make test runs them without a random initial state.
    simulate = [f"{UNIT_OUT}/{name}/obj/Vtb"] + plusargs + [
        "+verilator+rand+reset+0", f"+verilator+coverage+file+{data}"]
    status = run(simulate, f"{unit_dir}/sim.log", args.timeout)
    with open(status_path, "w") as handle:
        handle.write(f"{'none' if status is None else status}\n")
    return name, unit_verdict(unit_dir, status), time.time() - start


# CASES
def up_to_date(case_dir, build):
    # A folder is reused while it is newer than the model and the case definitions.
    meta = os.path.join(ROOT, case_dir, "meta.txt")
    if not os.path.exists(meta):
        return False
    sources = [os.path.join(ROOT, "dv/tests/cases/cases.json")]
    model = os.path.join(ROOT, "dv/model")
    sources += [os.path.join(model, name) for name in os.listdir(model) if name.endswith(".py")]
    with open(meta) as handle:
        if f"nc {BUILD_SHAPE[build][0]}\n" not in handle.read():
            return False
    return os.path.getmtime(meta) > max(os.path.getmtime(path) for path in sources)


def run_case(args, name):
    work_dir = f"{OUT}/cases/{name}"
    os.makedirs(os.path.join(ROOT, work_dir), exist_ok=True)
    start = time.time()
    # A folder that make test generated from the same model and definitions is read as
    # it is; the testbench writes its result into the coverage folder.
    case_dir = f"build/{args.build}/tests/{name}"
    if not up_to_date(case_dir, args.build):
        case_dir = work_dir
        generate = ["python3", "dv/model/gen_case.py", "--case", name, "--build", args.build,
                    "--out", case_dir]
        if not up_to_date(case_dir, args.build) and \
                run(generate, f"{case_dir}/gen.log", args.timeout) != 0:
            return name, "gen failed", time.time() - start
    data = f"{work_dir}/coverage.dat"
    if os.path.exists(os.path.join(ROOT, data)):
        os.remove(os.path.join(ROOT, data))
    simulate = [f"{OUT}/obj/Vtb_top", f"+case_dir={case_dir}", f"+result={work_dir}/result.txt",
                "+verilator+rand+reset+2", "+verilator+seed+1",
                f"+verilator+coverage+file+{data}"]
    if name in args.known:
        simulate.append(f"+error_prints={ERROR_PRINTS}")
    status = run(simulate, f"{work_dir}/sim.log", args.timeout)
    with open(os.path.join(ROOT, work_dir, "sim.log")) as log:
        text = log.read()
    if status is None:
        verdict = "time-out"
    elif status == 0 and f"PASS {name}" in text:
        verdict = "PASS"
    else:
        verdict = "FAIL"

    # A known issue is left out of the coverage only when it fails as its row expects.
    issue = args.known.get(name)
    if verdict == "FAIL" and issue:
        other, _ = known_failure(issue, name, "top", work_dir, os.path.join(ROOT, work_dir, "sim.log"),
                                 f"exit {status}", start)
        verdict = "FAIL" if other else "KNOWN"
        if other:
            print(f"{name} fails other than its known issue: {other}")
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
    return "\n".join(out) + "\n", {"line": line_total, "branch": branch_total}


# COVER POINTS
# Every bin and cover property of the test plan's cover file must be hit over the cases of
# the build. A point listed in known_issues.txt as "cover:<point>" is reported, not failed.
def cover_points(merged):
    points = defaultdict(int)
    with open(os.path.join(ROOT, merged), encoding="latin-1") as data:
        for line in data:
            if not line.startswith("C '"):
                continue
            fields, count = parse_point(line.rstrip("\n"))
            if fields.get("f") != COVER_FILE or fields.get("t") not in ("covergroup", "user"):
                continue
            if fields.get("bin_type") in ("default", "ignore", "illegal"):
                continue
            name = fields.get("h", "") if fields.get("t") == "covergroup" else fields.get("o", "")
            points[name] += count
    return points


def cover_summary(points, build):
    known = known_issues(build)
    out = ["", f"cover points ({COVER_FILE})"]
    unhit, known_unhit = [], []
    for name in sorted(points):
        count = points[name]
        note = ""
        if count == 0 and COVER_PREFIX + name in known:
            known_unhit.append(name)
            note = f"  KNOWN [{known[COVER_PREFIX + name]}]"
        elif count == 0:
            unhit.append(name)
            note = "  UNHIT"
        elif COVER_PREFIX + name in known:
            note = "  (listed as a known issue, now hit)"
        out.append(f"  {name:52} {count:>9}{note}")
    for name in sorted(key[len(COVER_PREFIX):] for key in known if key.startswith(COVER_PREFIX)):
        if name not in points:
            out.append(f"  known issue names no cover point: {name}")
    hit = sum(1 for count in points.values() if count)
    out.append(f"cover points hit {hit}/{len(points)}, {len(known_unhit)} unhit as known issues, "
               f"{len(unhit)} unhit")
    return "\n".join(out) + "\n", unhit


def merge(data, merged):
    if run(["verilator_coverage", "--write", merged] + data, f"{merged}.log") != 0:
        print(f"merge failed, see {merged}.log")
        return False
    return True


# The testbench and the unit benches can be built ahead, while make test runs.
def build_only(args):
    start = time.time()
    os.makedirs(os.path.join(ROOT, OUT), exist_ok=True)
    build_model(args)
    units = listed_tests(args.build, "unit")
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        statuses = list(pool.map(lambda name: build_unit(args, name), units))
    failed = [name for name, status in zip(units, statuses) if status != 0]
    for name in failed:
        print(f"unit bench {name} did not build, see {UNIT_OUT}/{name}/build.log")
    print(f"builds {time.time() - start:.0f} s, cpu {sum(CPU.values()) / 60:.1f} min")
    return 1 if failed else 0


def main():
    global OUT
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="small", choices=sorted(BUILD_SHAPE))
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--only", nargs="*")
    parser.add_argument("--units", nargs="*")
    parser.add_argument("--flist", default="dv/tb/tb.f")
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--no-build", action="store_true")
    parser.add_argument("--build-only", action="store_true")
    args = parser.parse_args()
    OUT = f"{COV_ROOT}/{args.build}"
    if args.build_only:
        return build_only(args)

    start = time.time()
    os.makedirs(os.path.join(ROOT, OUT, "cases"), exist_ok=True)
    if not args.no_build:
        build_model(args)

    try:
        args.known = known_issues(args.build)
    except KnownIssueError as error:
        print(f"error: {error}")
        return 2
    names = top_cases(args.build, args.only)
    units = listed_tests(args.build, "unit") if args.units is None else args.units
    pool_start = time.time()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        unit_jobs = [pool.submit(run_unit, args, name) for name in units]
        results = list(pool.map(lambda name: run_case(args, name), names))
        unit_results = [job.result() for job in unit_jobs]
    pool_seconds = time.time() - pool_start
    known = args.known
    left_out = [name for name, verdict, _ in results if verdict == "KNOWN"]
    results = [result for result in results if result[1] != "KNOWN"]
    for name in left_out:
        print(f"KNOWN    {name}  [{known[name]}]")
    for name, verdict, seconds in results:
        print(f"{verdict:8} {name}  {seconds:.0f} s")
    for name, verdict, seconds in unit_results:
        note = f"  [{known[UNIT_PREFIX + name]}]" if UNIT_PREFIX + name in known else ""
        if name in REUSED:
            note = f"  (run of {unit_run_dir(name)}, unchanged since){note}"
        print(f"{verdict:8} unit {name}  {seconds:.0f} s{note}")

    data = [f"{OUT}/cases/{name}/coverage.dat" for name, _, _ in results
            if os.path.exists(os.path.join(ROOT, OUT, "cases", name, "coverage.dat"))]
    unit_data = [f"{unit_run_dir(name)}/coverage.dat" for name, _, _ in unit_results
                 if os.path.exists(os.path.join(ROOT, unit_run_dir(name), "coverage.dat"))]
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

    top_text, top_totals = summarize(merged_top)
    text, totals = summarize(merged)
    text += "top-level cases alone:\n" + "".join(f"  {line}\n" for line in top_text.splitlines()[-2:])
    points = cover_points(merged_top)
    cover_text, unhit = cover_summary(points, args.build)
    text += cover_text

    header = f"build {args.build}\n"
    header += f"cases: {len(data)} of {len(results)} ({', '.join(sorted(n for n, _, _ in results))})\n"
    if left_out:
        header += f"cases failing as their known issues, left out: {', '.join(left_out)}\n"
    header += f"unit tests: {len(unit_data)} of {len(units)} ({', '.join(units)})\n"
    failed = [name for name, verdict, _ in results if verdict != "PASS"]
    failed += [name for name, verdict, _ in unit_results
               if verdict != "PASS" and UNIT_PREFIX + name not in known]
    known_units = [name for name, verdict, _ in unit_results
                   if verdict != "PASS" and UNIT_PREFIX + name in known]
    if known_units:
        header += f"unit tests failing as known issues, not counted: {', '.join(known_units)}\n"
    if failed:
        header += f"cases or unit tests that did not pass: {', '.join(failed)}\n"
    header += "\n"

    verdicts = []
    for kind in ("line", "branch"):
        if totals[kind] < TARGET:
            verdicts.append(f"{kind}s {totals[kind]:.1f} % below {TARGET:.0f} %")
    if not points:
        verdicts.append(f"no cover point of {COVER_FILE} in the data")
    if unhit:
        verdicts.append(f"{len(unhit)} cover points never hit")
    if failed:
        verdicts.append(f"{len(failed)} cases or unit tests did not pass")
    text += ("FAIL coverage: " + ", ".join(verdicts) if verdicts else "PASS coverage") + "\n"

    with open(os.path.join(ROOT, OUT, "summary.txt"), "w") as summary:
        summary.write(header + text)
    slowest = max(results + unit_results, key=lambda result: result[2])
    print(f"wall time {time.time() - start:.0f} s, cases and unit tests {pool_seconds:.0f} s on "
          f"{args.jobs} jobs, longest {slowest[0]} {slowest[2]:.0f} s, summary in {OUT}/summary.txt")
    print("cpu " + ", ".join(f"{kind} {seconds / 60:.1f} min" for kind, seconds in sorted(CPU.items()))
          + f", total {sum(CPU.values()) / 60:.1f} min")
    print(header + text, end="")
    return 1 if verdicts else 0


if __name__ == "__main__":
    sys.exit(main())
