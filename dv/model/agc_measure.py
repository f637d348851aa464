#!/usr/bin/env python3
import argparse
import math
import os
import shlex
import subprocess
import sys
from concurrent.futures import ProcessPoolExecutor

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_case  # noqa: E402

ROOT = gen_case.ROOT
LANES = gen_case.LANES
DETECT_TARGET = 0.99
FALSE_START_LIMIT = 1.0               # per 10^7 noise samples
CONFIDENCE = 0.95
BOUNDARY_SLACK = 2
CHUNK = 5000000                       # noise samples per chain in one run


# RECORD FIELDS
def record_field(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


def read_records(path):
    records = []
    if not os.path.exists(path):
        return records
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line:
                continue
            value = int(line, 16)
            records.append({"start": record_field(value, 63, 32), "boundary": record_field(value, 95, 64),
                            "error": record_field(value, 103, 96),
                            "det_mask": record_field(value, 115, 112), "stf_mask": record_field(value, 119, 116)})
    return records


def read_result(path):
    values = {}
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if len(parts) == 2:
                values[parts[0]] = parts[1]
    return values


# STATISTICS
def binomial_tail(successes, trials, rate):
    """P(X >= successes) for X ~ Binomial(trials, rate)."""
    total = 0.0
    for count in range(successes, trials + 1):
        total += math.comb(trials, count) * rate ** count * (1.0 - rate) ** (trials - count)
    return total


def lower_bound(successes, trials, confidence=CONFIDENCE):
    """One-sided Clopper-Pearson lower bound of a rate."""
    if successes == 0:
        return 0.0
    low, high = 0.0, successes / trials
    for _ in range(60):
        middle = 0.5 * (low + high)
        if binomial_tail(successes, trials, middle) < 1.0 - confidence:
            low = middle
        else:
            high = middle
    return low


def upper_bound_count(events, confidence=CONFIDENCE):
    """One-sided upper bound of a Poisson mean after seeing events."""
    low, high = float(events), float(events) + 50.0
    for _ in range(60):
        middle = 0.5 * (low + high)
        below = sum(math.exp(-middle) * middle ** k / math.factorial(k) for k in range(events + 1))
        if below > 1.0 - confidence:
            low = middle
        else:
            high = middle
    return high


# CASE FOLDER AND SIMULATION
def write_case(stimulus, out_dir, max_cycles):
    os.makedirs(out_dir, exist_ok=True)
    for name in os.listdir(out_dir):
        if name in ("records.txt", "result.txt"):
            os.remove(os.path.join(out_dir, name))
    with open(os.path.join(out_dir, "adc.hex"), "w") as handle:
        handle.write(gen_case.adc_lines(stimulus.samples, stimulus.num_chains))
    with open(os.path.join(out_dir, "axil.hex"), "w") as handle:
        for beat, address, data in stimulus.writes:
            handle.write("%08x%04x%08x\n" % (beat, address, data))
    for stream in range(stimulus.num_streams):
        open(os.path.join(out_dir, "llr_s%d.hex" % stream), "w").close()
    open(os.path.join(out_dir, "status.txt"), "w").close()
    open(os.path.join(out_dir, "slips.txt"), "w").close()
    beats = stimulus.samples.shape[1] // LANES
    meta = [("nc", stimulus.num_chains), ("ns", stimulus.num_streams), ("beats", beats),
            ("axil_writes", len(stimulus.writes)), ("records", 0), ("exact", 0), ("max_ber_ppm", 0),
            ("ready_pct", 100), ("status_ready_pct", 100), ("reset_beat", -1), ("reset_len", 0),
            ("max_cycles", max_cycles), ("seed", int(stimulus.case["seed"])), ("measure", 1)]
    meta += [("llr_beats_s%d" % stream, 0) for stream in range(stimulus.num_streams)]
    with open(os.path.join(out_dir, "meta.txt"), "w") as handle:
        for key, value in meta:
            handle.write("%s %d\n" % (key, value))


def simulate(args, out_dir):
    nc, ns = gen_case.BUILD_SHAPE[args.build]
    defines = " ".join(args.sim_define.format(name=name, value=value)
                       for name, value in (("AGC_NC", nc), ("AGC_NS", ns)))
    command = args.sim_template.format(flist="dv/tb/tb.f", top="tb_top", seed=args.seed, defines=defines,
                                       plusargs="+case_dir=%s" % out_dir)
    command += " " + args.sim_random_init.format(seed=args.seed)
    with open(os.path.join(ROOT, out_dir, "log.txt"), "w") as log:
        log.write("$ %s\n" % command)
        log.flush()
        result = subprocess.run(shlex.split(command), cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    with open(os.path.join(ROOT, out_dir, "log.txt")) as log:
        text = log.read()
    if result.returncode != 0 or "PASS" not in text.split():
        raise RuntimeError("simulation failed, see %s/log.txt" % out_dir)
    return read_result(os.path.join(ROOT, out_dir, "result.txt"))


# DETECTION AT -5 DB
def detection_draws(args):
    rng = np.random.default_rng(args.seed)
    return [{"modulation": "qpsk", "n_b": 1, "snr_db": -5.0, "gap": 3000,
             "cfo_mhz": round(float(rng.uniform(-9.0, 9.0)), 3), "delay": int(rng.integers(0, 8))}
            for _ in range(args.frames)]


def detection_part(args, part, frames):
    """One run of consecutive frames. A frame counts as detected per stream when a record
    carries its boundary and the stream's STF bit. Frames started inside their L-STF are
    counted as well, for contrast."""
    out_dir = os.path.join("build", args.build, "measure", "detect_m5db_%d" % part)
    case = {"name": "detect_m5db", "builds": [args.build], "seed": 4000 + args.seed + part,
            "config": {"SCO_K": 0}, "frames": frames, "tail": 8192}
    stimulus = gen_case.Stimulus(case, args.build)
    stimulus.build_stream()
    write_case(stimulus, os.path.join(ROOT, out_dir), 20000)
    result = simulate(args, out_dir)
    os.remove(os.path.join(ROOT, out_dir, "adc.hex"))
    if "cnt_0" not in result:
        raise RuntimeError("the frame counter was not read back in %s" % out_dir)
    records = read_records(os.path.join(ROOT, out_dir, "records.txt"))
    tally = {"frames": len(stimulus.planned), "records": len(records), "found": 0, "codes": {},
             "started": int(result["cnt_0"]), "missed": [],
             "chains": np.zeros(stimulus.num_chains, dtype=int),
             "streams": np.zeros(stimulus.num_streams, dtype=int),
             "in_lstf": sum(1 for plan in stimulus.planned
                            if any(plan["first"] <= record["start"] < plan["boundary"] for record in records))}
    used = set()
    full = (1 << stimulus.num_streams) - 1
    for number, plan in enumerate(stimulus.planned):
        matched = None
        for index, record in enumerate(records):
            if index not in used and abs(record["boundary"] - plan["boundary"]) <= BOUNDARY_SLACK:
                used.add(index)
                matched = record
                break
        if matched is not None:
            tally["found"] += 1
            tally["chains"] += [(matched["det_mask"] >> chain) & 1 for chain in range(stimulus.num_chains)]
            tally["streams"] += [(matched["stf_mask"] >> stream) & 1 for stream in range(stimulus.num_streams)]
        if matched is None or matched["stf_mask"] != full:
            tally["missed"].append(part + number)
    for index, record in enumerate(records):
        if index not in used:
            tally["codes"][record["error"]] = tally["codes"].get(record["error"], 0) + 1
    return tally


def detection(args):
    draws = detection_draws(args)
    parts = list(range(0, len(draws), args.part_frames))
    # Each run renders its own stream, whose cost grows with the square of its length
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        tallies = list(pool.map(detection_part, [args] * len(parts), parts,
                                [draws[first:first + args.part_frames] for first in parts]))
    trials = sum(tally["frames"] for tally in tallies)
    found = sum(tally["found"] for tally in tallies)
    records = sum(tally["records"] for tally in tallies)
    chains = sum(tally["chains"] for tally in tallies)
    streams = sum(tally["streams"] for tally in tallies)
    codes = {}
    for tally in tallies:
        for code, count in tally["codes"].items():
            codes[code] = codes.get(code, 0) + count
    lines = ["frames %d" % trials, "runs %d" % len(tallies), "records %d" % records,
             "started_in_lstf %d" % sum(tally["in_lstf"] for tally in tallies),
             "frames_found %d" % found, "records_elsewhere %d" % (records - found),
             "started_counter %d" % sum(tally["started"] for tally in tallies)]
    lines += ["records_elsewhere_error%d %d" % (code, count) for code, count in sorted(codes.items())]
    lines += ["detect_chain%d %d" % (chain, count) for chain, count in enumerate(chains)]
    lines += ["stf_stream%d %d" % (stream, count) for stream, count in enumerate(streams)]
    lines.append("missed_frames %s" % (" ".join(str(frame) for tally in tallies for frame in tally["missed"])
                                       or "none"))
    worst = int(min(found, streams.min()))
    lines.append("detect_rate %.4f" % (worst / trials))
    lines.append("detect_lower_bound_95 %.4f" % lower_bound(worst, trials))
    passed = worst / trials >= DETECT_TARGET
    return lines, passed


# FALSE STARTS ON NOISE
def false_starts(args):
    """Noise in runs of at most CHUNK samples per chain, each from its own reset, so the
    stimulus of one run stays small. The counters of every run are added."""
    total = int(args.samples)
    started = released = records = 0
    run = 0
    done = 0
    while done < total:
        length = min(CHUNK, total - done)
        out_dir = os.path.join("build", args.build, "measure", "false_start_noise_%d" % run)
        case = {"name": "false_start_noise", "builds": [args.build], "seed": 5000 + 100 * args.seed + run,
                "noise_only": length, "frames": []}
        stimulus = gen_case.Stimulus(case, args.build)
        stimulus.build_stream()
        write_case(stimulus, os.path.join(ROOT, out_dir), 2000)
        del stimulus
        result = simulate(args, out_dir)
        if "cnt_0" not in result or "cnt_10" not in result:
            raise RuntimeError("the counters were not read back in %s" % out_dir)
        started += int(result["cnt_0"])
        released += int(result["cnt_10"])
        records += len(read_records(os.path.join(ROOT, out_dir, "records.txt")))
        os.remove(os.path.join(ROOT, out_dir, "adc.hex"))
        done += length
        run += 1
    per_1e7 = started * 1e7 / total
    lines = ["noise_samples_per_chain %d" % total, "runs %d" % run, "started_counter %d" % started,
             "records %d" % records, "false_start_counter %d" % released,
             "frames_started_per_1e7 %.3f" % per_1e7,
             "frames_started_per_1e7_upper_95 %.3f" % (upper_bound_count(started) * 1e7 / total)]
    passed = per_1e7 <= FALSE_START_LIMIT and started == records
    return lines, passed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="small", choices=sorted(gen_case.BUILD_SHAPE))
    parser.add_argument("--what", choices=["detect", "false"], required=True)
    parser.add_argument("--frames", type=int, default=2000)
    parser.add_argument("--part-frames", type=int, default=100, help="frames per simulation run")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--samples", type=float, default=3e7)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sim-template", required=True)
    parser.add_argument("--sim-random-init", required=True)
    parser.add_argument("--sim-define", required=True)
    args = parser.parse_args()
    try:
        lines, passed = detection(args) if args.what == "detect" else false_starts(args)
    except (RuntimeError, ValueError, OSError) as error:
        print("FAIL %s: %s" % (args.what, error))
        return 1
    out_dir = os.path.join(ROOT, "build", args.build, "measure")
    with open(os.path.join(out_dir, "%s.txt" % args.what), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    for line in lines:
        print("%s %s" % (args.what, line))
    print("%s %s" % ("PASS" if passed else "FAIL", args.what))
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
