#!/usr/bin/env python3
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import agc_rx  # noqa: E402
import gen_case  # noqa: E402

CASES = ("sco_plus60_qam64", "sco_minus60_qam64")
RESULTS = []


def check(name, passed, detail=""):
    RESULTS.append(bool(passed))
    print("%s %s%s" % ("PASS" if passed else "FAIL", name, ": " + detail if detail and not passed else ""))


def decode(stimulus, delay_correction):
    """Bit errors of the model receiver on the case's only frame."""
    plan = stimulus.planned[0]
    receiver = agc_rx.Receiver(stimulus.cfg, stimulus.num_chains, stimulus.num_streams,
                               schedule=stimulus.schedule, delay_correction=delay_correction,
                               fold_table=stimulus.fold_table)
    found = [result for result in receiver.run(stimulus.samples)
             if result.boundary is not None and abs(result.boundary - plan["boundary"]) <= 2]
    if not found or found[0].hard is None:
        return None, 0, []
    result = found[0]
    count = min(result.hard.shape[1], plan["bits"].shape[1])
    errors = int(np.sum(result.hard[:, :count] != plan["bits"][:, :count]))
    return errors, count * stimulus.num_streams, result.slips


def main():
    cases = gen_case.load_cases()
    for build in ("small", "large"):
        for name in CASES:
            stimulus = gen_case.Stimulus(cases[name], build)
            stimulus.build_stream()
            corrected, total, slips = decode(stimulus, True)
            uncorrected, _, _ = decode(stimulus, False)
            label = "%s, %s build" % (name, build)
            if corrected is None or uncorrected is None:
                check("model finds the frame of %s" % label, False)
                continue
            held = sum(1 for chip, _ in slips if chip > stimulus.planned[0]["layout"].cef)
            check("%s slips on the block grid" % label, held > 0, "no held-mode slip")
            check("%s decodes error free with the delay correction" % label, corrected == 0,
                  "%d bit errors in %d" % (corrected, total))
            check("%s decodes with more errors without the delay correction" % label,
                  uncorrected > corrected,
                  "%d bit errors without, %d with the correction" % (uncorrected, corrected))
            print("     %s: %d bit errors with the correction, %d without, in %d bits" % (
                label, corrected, uncorrected, total))
    passed = sum(RESULTS)
    print("%d passed, %d failed" % (passed, len(RESULTS) - passed))
    return 0 if passed == len(RESULTS) else 1


if __name__ == "__main__":
    sys.exit(main())
