#!/usr/bin/env python3
"""Runs every planted fault of faults.tsv on a copy of the RTL and expects its proof to fail."""
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv/formal/faults.tsv")
OUT = os.path.join(ROOT, "build/formal-faults")
JOBS = int(os.environ.get("FAULT_JOBS", "2"))
TIMEOUT = 600


def load_rows():
    with open(TABLE) as handle:
        lines = [line.rstrip("\n") for line in handle if line.strip() and not line.startswith("#")]
    header = lines[0].split("\t")
    rows = [dict(zip(header, line.split("\t"))) for line in lines[1:]]
    # A fault that spans lines writes each line break as \n.
    for row in rows:
        row["old"] = row["old"].replace("\\n", "\n")
        row["new"] = row["new"].replace("\\n", "\n")
    return rows


def run_row(row):
    work = os.path.join(OUT, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, "rtl"))
    target = os.path.join(work, row["file"])
    with open(target) as handle:
        text = handle.read()
    if text.count(row["old"]) != 1:
        return row, "NOT APPLIED", 0.0
    with open(target, "w") as handle:
        handle.write(text.replace(row["old"], row["new"]))

    # The job reads the faulty copy in place of rtl/.
    with open(os.path.join(ROOT, "dv/formal", row["job"] + ".sby")) as handle:
        job = handle.read()
    # A counterexample is searched by BMC to the row's depth, because a failed induction
    # step alone does not show that the fault is reachable.
    job = re.sub(r"^rtl/", os.path.relpath(os.path.join(work, "rtl"), ROOT) + "/", job, flags=re.M)
    job = re.sub(r"^mode .*$", "mode bmc", job, flags=re.M)
    job = re.sub(r"^depth .*$", "depth " + row["depth"], job, flags=re.M)
    # A long counterexample is searched by the row's own engine where it names one, and
    # with the row's parameters of the property module (its induction helpers off, say).
    if row.get("engine"):
        job = re.sub(r"^\[engines\]\n.*$", "[engines]\n" + row["engine"], job, flags=re.M)
        # The trace of such an engine is replayed by the simulator, not by the SMT solver.
        job = re.sub(r"^mode bmc$", "mode bmc\nvcd_sim on", job, flags=re.M)
    if row.get("params"):
        job = re.sub(r"^(read_slang .*?)( --top )", lambda m: m.group(1) + " " + row["params"] + m.group(2),
                     job, flags=re.M)
    job_path = os.path.join(work, row["job"] + ".sby")
    with open(job_path, "w") as handle:
        handle.write(job)

    start = time.time()
    try:
        result = subprocess.run(["sby", "-f", "-d", os.path.join(work, "sby"), job_path],
                                cwd=ROOT, capture_output=True, text=True, timeout=TIMEOUT)
        log = result.stdout
    except subprocess.TimeoutExpired:
        return row, "TIMEOUT", time.time() - start
    seconds = time.time() - start
    with open(os.path.join(work, "sby.log"), "w") as handle:
        handle.write(log)
    # Only a counterexample counts; an error or an undecided run does not.
    if "DONE (FAIL, rc=2)" in log and ("Assert failed" in log or "failed assertion" in log):
        return row, "CAUGHT", seconds
    return row, "MISSED", seconds


def main():
    picked = sys.argv[1:]
    rows = [row for row in load_rows() if not picked or row["job"] in picked or row["id"] in picked]
    os.makedirs(OUT, exist_ok=True)
    caught = 0
    with ThreadPoolExecutor(max_workers=JOBS) as pool:
        for row, verdict, seconds in pool.map(run_row, rows):
            caught += verdict == "CAUGHT"
            print(f"{verdict:12s} {row['id']}  {row['job']}  {seconds:.0f} s  {row['what']}")
    print(f"{caught} of {len(rows)} caught")
    return 0 if rows and caught == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
