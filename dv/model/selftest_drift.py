#!/usr/bin/env python3
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import agc_tx  # noqa: E402
import agc_rx  # noqa: E402
import drift_floor  # noqa: E402
import gen_case  # noqa: E402

CASES = (("drift_plus60_qam64", 32), ("drift_minus60_qam64", 32), ("drift_qam16_9mhz", 16))
RESULTS = []


def check(name, passed, detail=""):
    RESULTS.append(bool(passed))
    print("%s %s%s" % ("PASS" if passed else "FAIL", name, ": " + detail if detail and not passed else ""))


def decode(stimulus, tracking):
    """Bit errors of the model receiver on the case's only frame, in total and outside the
    64-QAM blocks near half a sample."""
    plan = stimulus.planned[0]
    receiver = agc_rx.Receiver(stimulus.cfg, stimulus.num_chains, stimulus.num_streams,
                               schedule=stimulus.schedule, tracking=tracking)
    found = [result for result in receiver.run(stimulus.samples)
             if result.boundary is not None and abs(result.boundary - plan["boundary"]) <= 2]
    if not found or found[0].hard is None:
        return None, None, 0
    result = found[0]
    count = min(result.hard.shape[1], plan["bits"].shape[1])
    wrong = result.hard[:, :count] != plan["bits"][:, :count]
    per_block = agc_tx.DATA_LEN * 2 * plan["cfg"].bits_per_axis
    floor = gen_case.Stimulus.floor_blocks(plan, result)
    off_floor = sum(int(np.sum(wrong[:, block * per_block:(block + 1) * per_block]))
                    for block in range(count // per_block) if block not in floor)
    return int(np.sum(wrong)), off_floor, count * stimulus.num_streams


def prediction():
    """The tracker's band-edge prediction on a noiseless render with the chain phase known."""
    rng = np.random.default_rng(1)
    chips = np.exp(2j * np.pi * rng.integers(0, 4, drift_floor.BLOCK) / 4)
    start = drift_floor.response(chips, "raised_cosine", drift_floor.PHASE, 0.0)
    for drift in drift_floor.DRIFTS:
        actual = drift_floor.response(chips, "raised_cosine", drift_floor.PHASE, drift)
        tracked = drift_floor.error_db(drift_floor.tracked(start, drift_floor.PHASE, drift), actual)
        untracked = drift_floor.error_db(start, actual)
        check("band-edge prediction at a drift of %.3f sample" % drift, tracked < -80.0 and untracked > -35.0,
              "%.1f dB tracked, %.1f dB untracked" % (tracked, untracked))


def main():
    prediction()
    cases = gen_case.load_cases()
    for build in ("small", "large"):
        for name, blocks in CASES:
            case = dict(cases[name])
            case["frames"] = [dict(frame, n_b=blocks) for frame in case["frames"]]
            stimulus = gen_case.Stimulus(case, build)
            stimulus.build_stream()
            total_with, off_floor, bits = decode(stimulus, True)
            total_without, _, _ = decode(stimulus, False)
            label = "%s over %d blocks, %s build" % (name, blocks, build)
            if total_with is None or total_without is None:
                check("model finds the frame of %s" % label, False)
                continue
            check("%s decodes with the tracker, errors only near half a sample" % label, off_floor == 0,
                  "%d bit errors outside those blocks" % off_floor)
            check("%s decodes with more errors without the tracker" % label, total_without > total_with,
                  "%d bit errors without, %d with the tracker" % (total_without, total_with))
            print("     %s: %d bit errors with the tracker, %d without, in %d bits" % (
                label, total_with, total_without, bits))
    passed = sum(RESULTS)
    print("%d passed, %d failed" % (passed, len(RESULTS) - passed))
    return 0 if passed == len(RESULTS) else 1


if __name__ == "__main__":
    sys.exit(main())
