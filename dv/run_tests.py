#!/usr/bin/env python3
"""Runs the test list of one build in parallel and prints one line per test."""
import argparse
import os
import re
import shlex
import shutil
import subprocess
import sys
import threading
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


# KNOWN ISSUES
# A row reads "test build expects reason", where expects lists the checks that the test
# fails as check<=figure joined by commas. The figure is the most by which a failure may
# miss its limit. Rows of the coverage run name a cover point or a unit test in place of
# the test and carry a reason only.
KNOWN_ISSUES = "dv/tests/known_issues.txt"
COVERAGE_PREFIXES = ("cover:", "coverage:")
KNOWN_CHECKS = ("bits", "block", "flips", "snr", "nvar", "reference", "ber", "model")
EXPECTS = re.compile(r"^(%s)<=(\d+(\.\d+)?)$" % "|".join(KNOWN_CHECKS))


class KnownIssue:
    def __init__(self, reason, expects=None):
        self.reason = reason
        self.expects = expects or {}

    def __str__(self):
        return self.reason


class KnownIssueError(Exception):
    pass


def parse_expects(text):
    expects = {}
    for item in text.split(","):
        match = EXPECTS.match(item)
        if not match or match.group(1) in expects:
            return None
        expects[match.group(1)] = float(match.group(2))
    return expects


def known_issues(build):
    known = {}
    with open(os.path.join(ROOT, KNOWN_ISSUES)) as handle:
        for number, line in enumerate(handle, 1):
            row = line.split("#", 1)[0].split()
            if not row:
                continue
            where = f"{KNOWN_ISSUES} line {number}"
            if len(row) < 3 or row[1] not in ("small", "large", "all"):
                raise KnownIssueError(f"{where}: not a row of test, build and reason")
            if row[0].startswith(COVERAGE_PREFIXES):
                issue = KnownIssue(" ".join(row[2:]))
            else:
                expects = parse_expects(row[2])
                if expects is None or len(row) < 4:
                    raise KnownIssueError(
                        f"{where}: {row[0]} names no expected check, the row must read "
                        f"'test build check<=figure[,check<=figure] reason' with a check "
                        f"among {', '.join(KNOWN_CHECKS)}")
                issue = KnownIssue(" ".join(row[3:]), expects)
            if row[1] in (build, "all"):
                if row[0] in known:
                    raise KnownIssueError(f"{where}: second row of {row[0]} for the {build} build")
                known[row[0]] = issue
    return known


# A known issue holds only while the test fails by its listed checks alone, each within its
# figure. The testbench prints each error as "[time] ERROR source: message" up to a limit,
# counts them all in result.txt and closes with "FAIL <test> <first error>". A listed case
# prints up to ERROR_PRINTS errors, so that a record mismatch after many blocks over their
# bound is still seen. Any other error line, or an error that the listed checks do not
# account for, is another failure.
ERROR_PRINTS = 1000
TB_ERROR = re.compile(r"^\[[^\]]*\] ERROR (\S+): (.*)$")
ASSERTION = re.compile(r"(?i)\b(error|fatal)\b.*?([\w./-]+\.(sv|v|svh|vh):\d+)")
BLOCK = re.compile(r"frame \d+ block \d+: (\d+) bit errors, the model makes \d+, the limit is (\d+)$")
BITS = re.compile(r"beat \d+ hard bits [0-9a-f]+, expected [0-9a-f]+ \((\d+) differ( above the margin)? *\)$")
FLIPS = re.compile(r"beat \d+: \d+ flips among the \d+ marginal decisions, the limit is \d+$")
SNR_FIELD = re.compile(r" snr\d (-?\d+)/(-?\d+)\.\.(-?\d+)")
SNR = re.compile(r"record \d+ \(seen/expected\):(%s)+$" % SNR_FIELD.pattern)
NVAR_FIELD = re.compile(r" chain \d+ (\d+)/(\d+)\.\.(\d+)")
NVAR = re.compile(r"frame \d+ noise variance \(seen/expected\):(%s)+$" % NVAR_FIELD.pattern)
REFERENCE_FIELD = re.compile(r" (boundary|nt|start) (-?\d+)/(-?\d+)(\.\.(-?\d+))?")
REFERENCE = re.compile(r"record \d+ \(seen/expected\):(%s)+$" % REFERENCE_FIELD.pattern)
BER = re.compile(r"BER ([\d.]+) ppm above the limit of (\d+) ppm$")
MODEL = re.compile(r"^FAIL .* decodes (error free with the delay correction|with the tracker, errors only "
                   r"near half a sample): (\d+) bit errors")
MODEL_TOTAL = re.compile(r"^(\d+) passed, (\d+) failed$")


def read_values(path):
    values = {}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 2:
                values[fields[0]] = fields[1]
    return values


def last_step(text):
    # The log holds every step of the test, and only the last one failed.
    start = text.rfind("\n$ ")
    return text[start + 1:] if start >= 0 else text


def tb_error_check(source, message):
    if source.startswith("llr_s"):
        match = BITS.match(message)
        if match:
            return "bits", int(match.group(1))
        match = BLOCK.match(message)
        if match:
            return "block", int(match.group(1)) - int(match.group(2))
        if FLIPS.match(message):
            return "flips", None
    if source == "status" and SNR.match(message):
        fields = [(int(seen), int(low), int(high)) for seen, low, high in SNR_FIELD.findall(message)]
        return "snr", max(max(low - seen, seen - high) for seen, low, high in fields)
    if source == "nvar" and NVAR.match(message):
        fields = [(int(seen), int(low), int(high)) for seen, low, high in NVAR_FIELD.findall(message)]
        return "nvar", max(max(low - seen, seen - high) for seen, low, high in fields)
    if source == "status" and REFERENCE.match(message):
        figure = 0
        for _, seen, low, _, high in REFERENCE_FIELD.findall(message):
            seen, low, high = int(seen), int(low), int(high or low)
            figure = max(figure, low - seen, seen - high)
        return "reference", figure
    if source == "end":
        match = BER.match(message)
        if match:
            return "ber", float(match.group(1)) - int(match.group(2))
    return None, None


def top_failure(name, out_dir, text, start):
    """Figures of a top-level case that failed by the listed checks, or what else failed."""
    result = os.path.join(ROOT, out_dir, "result.txt")
    if not os.path.exists(result) or os.path.getmtime(result) < start:
        return None, "no result.txt of this run"
    values = read_values(result)
    if values.get("verdict") != "fail":
        return None, "result.txt gives no failing verdict"
    errors = int(values["errors"])
    streams = int(values["ns"])
    figures = {}
    counts = {"bits": 0, "block": 0, "flips": 0, "snr": 0, "nvar": 0, "reference": 0, "ber": 0}
    verdict_line = False
    lines = [line.strip() for line in last_step(text).splitlines()]

    # The closing count may be reported twice at its source line, as a fatal and a stop,
    # and the two may name the file by different paths.
    closing = {os.path.basename(match.group(2)) for match in map(ASSERTION.search, lines)
               if match and match.string.endswith(f": {errors} errors")}
    for line in lines:
        match = TB_ERROR.match(line)
        if match:
            check, figure = tb_error_check(match.group(1), match.group(2))
            if check is None:
                return None, f"{match.group(1)}: {match.group(2)}"
            counts[check] += 1
            if check == "bits":
                figures[check] = figures.get(check, 0) + figure
            elif figure is not None:
                figures[check] = max(figures.get(check, figure), figure)
        elif line.startswith(f"FAIL {name} "):
            verdict_line = True
        elif ASSERTION.search(line) and os.path.basename(ASSERTION.search(line).group(2)) not in closing:
            return None, f"design or testbench assertion: {line}"
    if not verdict_line:
        return None, "no FAIL line of the testbench"

    # Errors past the print limit are counted from result.txt and the block traces.
    counts["block"] = sum(int(values[f"bound_misses_s{s}"]) for s in range(streams)) \
        if "bound_misses_s0" in values else 0
    over = [int(values[f"marginal_errors_s{s}"]) - int(values[f"marginal_limit_s{s}"])
            for s in range(streams)] if "marginal_errors_s0" in values else []
    counts["flips"] = sum(1 for excess in over if excess > 0)
    if counts["flips"]:
        figures["flips"] = max(over)
    for stream in range(streams):
        trace = os.path.join(ROOT, out_dir, f"block_errors_s{stream}.txt")
        if not os.path.exists(trace) or os.path.getmtime(trace) < start:
            continue
        for row in read_list(trace):
            limit, rtl = int(row[3]), int(row[4])
            if limit and rtl > limit:
                figures["block"] = max(figures.get("block", 0), rtl - limit)
    if sum(counts.values()) != errors:
        return None, f"{errors} errors, of which the listed kinds of check account for " \
            f"{sum(counts.values())}"
    return figures, ""


def model_failure(text):
    figures = {}
    failed = None
    lines = last_step(text).splitlines()
    for line in lines:
        line = line.strip()
        match = MODEL.match(line)
        if match:
            figures["model"] = max(figures.get("model", 0), int(match.group(2)))
        elif line.startswith("FAIL ") or line.startswith("Traceback"):
            return None, line
        total = MODEL_TOTAL.match(line)
        if total:
            failed = int(total.group(2))
    if failed is None:
        return None, "no closing count of the self-test"
    if failed != sum(1 for line in lines if MODEL.match(line.strip())):
        return None, f"{failed} checks failed, not all of them listed"
    return figures, ""


def known_failure(issue, name, kind, out_dir, log_path, reason, start):
    """What differs from the failure that the known issue expects, empty when nothing does,
    and the figures of the failed checks."""
    if not reason.startswith("exit "):
        return reason, {}
    with open(log_path) as handle:
        text = handle.read()
    if kind == "model":
        figures, other = model_failure(text)
    elif kind in ("top", "top-x"):
        figures, other = top_failure(name, out_dir, text, start)
    else:
        return f"a {kind} test has no known checks", {}
    if other:
        return other, {}
    if not figures:
        return "no failed check", {}
    for check, figure in sorted(figures.items()):
        if check not in issue.expects:
            return f"{check} failed, which the known issue does not list", figures
        if figure > issue.expects[check] + 1e-9:
            return f"{check} misses its limit by {figure:g}, the known issue allows " \
                f"{issue.expects[check]:g}", figures
    return "", figures


def figure_text(figures):
    return ", ".join(f"{check} {figure:g}" for check, figure in sorted(figures.items()))


def sim_command(args, flist, top, seed, defines, plusargs, random_init):
    define_text = " ".join(
        args.sim_define.format(name=name, value=value) for name, value in defines)
    command = args.sim_template.format(
        flist=flist, top=top, seed=seed, defines=define_text, plusargs=" ".join(plusargs))
    if random_init:
        command += " " + args.sim_random_init.format(seed=seed)
    return command


# A case folder or a unit's vectors do not depend on the RTL, so callers may generate
# once and simulate many times.
def generate_steps(args, name, kind, out_dir):
    if kind == "unit":
        unit = os.path.join("dv/unit", name)
        if os.path.exists(os.path.join(ROOT, unit, "gen.py")):
            return [f"python3 {unit}/gen.py {out_dir}"]
        return []
    if kind in ("top", "top-x"):
        return [f"python3 dv/model/gen_case.py --case {name} --build {args.build} --out {out_dir}"]
    return []


def simulate_steps(args, name, kind, in_dir, out_dir, error_prints=0):
    nc, ns = BUILD_SHAPE[args.build]
    seed = str(args.seed)
    if kind == "model":
        return [f"python3 dv/model/{name}.py"]
    if kind == "check":
        return [f"python3 dv/checks/{name}.py"]
    if kind == "unit":
        unit = os.path.join("dv/unit", name)
        plusargs = []
        if os.path.exists(os.path.join(ROOT, unit, "gen.py")):
            plusargs.append(f"+vec_dir={in_dir}")
        return [sim_command(args, f"{unit}/tb.f", f"tb_{name}", seed, [], plusargs, False)]
    if kind in ("top", "top-x"):
        # A top-x row runs the case again from a four-state start, every flop unknown
        defines = [("AGC_NC", nc), ("AGC_NS", ns)]
        plusargs = [f"+case_dir={in_dir}"]
        if error_prints:
            plusargs.append(f"+error_prints={error_prints}")
        if in_dir != out_dir:
            plusargs.append(f"+result={out_dir}/result.txt")
        return [sim_command(args, "dv/tb/tb.f", "tb_top", seed, defines, plusargs, kind == "top")]
    raise ValueError(f"unknown test kind {kind}")


# ONE CPU PER STEP
# The simulator keeps a second thread building code beside the one that simulates, and
# with a free CPU that thread doubles the CPU time for little gain in wall time. Held to
# one CPU, cases took 30 to 45 % less CPU time and 14 to 24 % more wall time, so with
# --one-cpu every step is placed on the least used CPU of this process. The kernel cannot
# move a held step, and two runners started at once may share a CPU, so the start of the
# search depends on the process.
class CpuPool:
    def __init__(self):
        self.cpus = sorted(os.sched_getaffinity(0))
        self.users = {cpu: 0 for cpu in self.cpus}
        self.start = os.getpid() % len(self.cpus)
        self.lock = threading.Lock()

    def take(self):
        with self.lock:
            order = self.cpus[self.start:] + self.cpus[:self.start]
            cpu = min(order, key=lambda cpu: self.users[cpu])
            self.users[cpu] += 1
            return cpu

    def give(self, cpu):
        with self.lock:
            self.users[cpu] -= 1


CPU_POOL = CpuPool()
TASKSET = shutil.which("taskset")


# The CPU time of a step is its user and system time with its children, taken from wait4,
# because several steps run at once and the totals of this process would mix them.
def run_step(command, log, timeout, cwd=ROOT, one_cpu=False):
    # Without taskset the step runs free, and its log names no CPU.
    cpu = CPU_POOL.take() if one_cpu and TASKSET else None
    try:
        return timed_step(command, log, timeout, cwd, cpu)
    finally:
        if cpu is not None:
            CPU_POOL.give(cpu)


def timed_step(command, log, timeout, cwd, cpu):
    # taskset executes the command in its own process, so wait4 still times the step.
    if cpu is not None:
        command = [TASKSET, "--cpu-list", str(cpu)] + command
        log.write(f"on CPU {cpu}\n")
        log.flush()
    process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT)
    expired = threading.Event()

    def expire():
        expired.set()
        process.kill()

    timer = threading.Timer(timeout, expire)
    timer.start()
    try:
        _, status, usage = os.wait4(process.pid, 0)
    finally:
        timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    seconds = usage.ru_utime + usage.ru_stime
    return (None if expired.is_set() else process.returncode), seconds


# A case compared block by block reports the model's bit errors as figures of the algorithm,
# beside the RTL's, whatever its verdict.
def bit_error_figures(out_dir, start):
    path = os.path.join(ROOT, out_dir, "result.txt")
    if not os.path.exists(path) or os.path.getmtime(path) < start:
        return ""
    values = {}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 2:
                values[fields[0]] = fields[1]
    streams = int(values.get("ns", 0))
    if "model_bit_errors_s0" not in values:
        return ""
    model = sum(int(values["model_bit_errors_s%d" % s]) for s in range(streams))
    rtl = sum(int(values["bit_errors_s%d" % s]) for s in range(streams))
    misses = sum(int(values["bound_misses_s%d" % s]) for s in range(streams))
    text = f"model {model}, RTL {rtl} bit errors in {values['bits']}, {misses} blocks over their bound"
    if "marginal_bits_s0" in values:
        flips = ", ".join("%s of %s (limit %s)" % (values["marginal_errors_s%d" % s], values["marginal_bits_s%d" % s],
                                                   values["marginal_limit_s%d" % s]) for s in range(streams))
        text += f", marginal decisions flipped per stream {flips}"
    return text


# A unit bench takes no build parameter, so a passed run in one build stands for the
# other while its commands are the same and nothing that it reads has changed since.
UNIT_INPUTS = ["rtl", "dv/checkers", "dv/unit", "dv/model"]
SHARED_STAMP = "shared.txt"


def newest_input(folders):
    newest = 0.0
    for folder in folders:
        for base, subfolders, files in os.walk(os.path.join(ROOT, folder)):
            # A generator that imports a module of the model writes its byte code beside it.
            if "__pycache__" in subfolders:
                subfolders.remove("__pycache__")
            for file_name in files:
                newest = max(newest, os.path.getmtime(os.path.join(base, file_name)))
    return newest


def unit_commands(args, name, out_dir):
    steps = generate_steps(args, name, "unit", out_dir)
    steps += simulate_steps(args, name, "unit", out_dir, out_dir)
    return "".join(step + "\n" for step in steps)


def shared_unit_run(args, name):
    newest = None
    for build in sorted(BUILD_SHAPE):
        other_dir = os.path.join("build", build, "tests", name)
        stamp = os.path.join(ROOT, other_dir, SHARED_STAMP)
        if build == args.build or not os.path.exists(stamp):
            continue
        with open(stamp) as handle:
            if handle.read() != unit_commands(args, name, other_dir):
                continue
        if newest is None:
            newest = newest_input(UNIT_INPUTS)
        if os.path.getmtime(stamp) > newest:
            return other_dir
    return None


def run_name(row):
    return row[0] + ".x" if row[1] == "top-x" else row[0]


def run_steps(args, steps, log, cwd=ROOT):
    cpu = 0.0
    for step in steps:
        log.write(f"$ {step}\n")
        log.flush()
        returncode, seconds = run_step(shlex.split(step), log, args.timeout, cwd,
                                       getattr(args, "one_cpu", False))
        cpu += seconds
        log.write(f"cpu {seconds:.1f} s\n")
        if returncode is None:
            return f"time-out after {args.timeout} s", cpu
        if returncode != 0:
            return f"exit {returncode} in: {step.split()[0]}", cpu
    return "", cpu


# A top-x row reads the case folder of its top row, which the same run generates.
def shared_cases(rows):
    shared = {}
    for row in rows:
        if row[1] == "top" and row[0] not in shared:
            shared[row[0]] = {"done": threading.Event(), "ok": False, "dir": None}
    return shared


def run_one(args, row, shared):
    name, kind, builds = row[0], row[1], row[2].split(",")
    if args.build not in builds:
        return None
    out_dir = os.path.join("build", args.build, "tests", run_name(row))
    os.makedirs(os.path.join(ROOT, out_dir), exist_ok=True)
    log_path = os.path.join(ROOT, out_dir, "log.txt")
    start = time.time()
    in_dir = out_dir
    generate = generate_steps(args, name, kind, out_dir)
    case = shared.get(name) if kind in ("top", "top-x") else None
    reason, cpu = "", 0.0
    generated = True
    stamp = os.path.join(ROOT, out_dir, SHARED_STAMP)
    if os.path.exists(stamp):
        os.remove(stamp)
    shared_dir = shared_unit_run(args, name) if kind == "unit" else None
    with open(log_path, "w") as log:
        if shared_dir:
            with open(os.path.join(ROOT, shared_dir, "log.txt")) as shared_log:
                log.write(f"run of {shared_dir}, unchanged since\n" + shared_log.read())
        elif kind == "top-x" and case:
            case["done"].wait()
            if case["ok"]:
                in_dir = case["dir"]
                log.write(f"case folder {in_dir}\n")
            else:
                reason = f"case generation failed in {case['dir']}"
        else:
            try:
                reason, cpu = run_steps(args, generate, log)
                generated = not reason
            finally:
                if kind == "top" and case:
                    case["ok"], case["dir"] = not reason, out_dir
                    case["done"].set()
        if not reason and not shared_dir:
            prints = ERROR_PRINTS if run_name(row) in args.known else 0
            reason, seconds = run_steps(args, simulate_steps(args, name, kind, in_dir, out_dir, prints),
                                        log)
            cpu += seconds
    status = "FAIL" if reason else "PASS"
    if status == "PASS":
        with open(log_path) as log:
            text = log.read()
        if not re.search(r"\bPASS\b", text) or re.search(r"\bFAIL\b", text):
            status, reason = "FAIL", "no PASS line, or a FAIL line, in the log"
    if status == "PASS" and kind == "unit" and not shared_dir:
        with open(stamp, "w") as handle:
            handle.write(unit_commands(args, name, out_dir))
    issue = args.known.get(run_name(row))
    if status == "FAIL" and issue:
        other, found = known_failure(issue, name, kind, out_dir, log_path, reason, start) \
            if generated else (reason, {})
        if other:
            reason = f"{reason}, not its known issue: {other}"
        else:
            status = "KNOWN"
            listed = ",".join(f"{check}<={figure:g}" for check, figure in sorted(issue.expects.items()))
            reason = f"fails {figure_text(found)}, listed {listed}"
    note = f"run of {shared_dir}" if shared_dir else ""
    figures = bit_error_figures(out_dir, start) if kind in ("top", "top-x") else ""
    return run_name(row), status, reason, time.time() - start, cpu, log_path, note, figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="small", choices=sorted(BUILD_SHAPE))
    parser.add_argument("--list", default="dv/tests/tests.txt")
    parser.add_argument("--only", nargs="*")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--one-cpu", action="store_true")
    parser.add_argument("--sim-template", required=True)
    parser.add_argument("--sim-random-init", required=True)
    parser.add_argument("--sim-define", required=True)
    args = parser.parse_args()

    rows = read_list(os.path.join(ROOT, args.list))
    if args.only:
        rows = [row for row in rows if row[0] in args.only]
    try:
        known = known_issues(args.build)
    except KnownIssueError as error:
        print(f"error: {error}")
        return 2
    args.known = known

    rows = [row for row in rows if args.build in row[2].split(",")]
    # Every top row is queued ahead of the top-x rows that wait for its case.
    queue = [row for row in rows if row[1] != "top-x"] + [row for row in rows if row[1] == "top-x"]
    shared = shared_cases(rows)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = {id(row): pool.submit(run_one, args, row, shared) for row in queue}
        results = [jobs[id(row)].result() for row in rows]

    passed = failed = known_failed = 0
    for name, status, reason, seconds, cpu, log_path, shared, figures in results:
        if status == "PASS":
            passed += 1
            note = f"  ({shared}, unchanged since)" if shared else ""
            note += "  (listed as a known issue, now passes)" if name in known else ""
            print(f"PASS  {name}  {seconds:.1f} s, cpu {cpu:.1f} s{note}")
        elif status == "KNOWN":
            known_failed += 1
            print(f"KNOWN {name}  {reason}  log: {log_path}")
        else:
            failed += 1
            print(f"FAIL  {name}  {reason}  log: {log_path}")
        if figures:
            print(f"      {name}: {figures}")
    if not results:
        print("no test ran")
        return 1
    print(f"known issues still failing: {known_failed}")
    print(f"cpu {sum(result[4] for result in results) / 60:.1f} min over {len(results)} tests")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
