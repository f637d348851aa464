#!/usr/bin/env python3
import argparse
import json
import sys

import numpy as np

# With RESAMPLER every frame has the SCO of its CFO and the drawn fractional delay. Without
# it both are still drawn, so every seed keeps its frames, and the case writes SCO_K = 0.
RESAMPLER = True

MODULATIONS = ("qpsk", "qam16", "qam64")
SNR_RANGE = {"qpsk": (18.0, 40.0), "qam16": (26.0, 40.0), "qam64": (32.0, 40.0)}
CFO_MAX_MHZ = 8.8                     # inside the default 9 MHz limit by more than its margin
SCO_MAX_PPM = 60.0
FRAC_RANGE = 0.25                     # clear of half a sample, where the main tone is ambiguous
READY_MIN_PCT = 88                    # 12.5 % guard-interval fraction, rounded up
ATTEMPTS = 50
# The final GI counts as missed below half its correlation gain, so a cut keeps at most
# 24 of its 64 chips to stay clear of that limit after the equalizer.
FINAL_GI_CUT_MAX = 24


def draw_frame(rng, index, max_blocks):
    modulation = MODULATIONS[rng.integers(len(MODULATIONS))]
    low, high = SNR_RANGE[modulation]
    frame = {
        "modulation": modulation,
        "n_b": int(rng.integers(1, max_blocks + 1)),
        "cfo_mhz": round(float(rng.uniform(-CFO_MAX_MHZ, CFO_MAX_MHZ)), 3),
        "delay": int(rng.integers(0, 8)),
        "snr_db": round(float(rng.uniform(low, high)), 1),
        "gap": int(rng.choice([64, 200, 600, 1200, 3000])) if index else 1200,
    }
    # The SCO draw is kept for the random stream only. The receiver takes its SCO from the
    # CFO, so a frame's SCO must follow its CFO through SCO_K.
    rng.uniform(-SCO_MAX_PPM, SCO_MAX_PPM)
    frac = [round(float(FRAC_RANGE * (2.0 * value - 1.0)), 3) for value in rng.uniform(0.0, 1.0, 4)]

    if RESAMPLER:
        frame["frac"] = frac
    ending = rng.random()
    if ending < 0.07:
        frame["cut"] = {"field": "final_gi", "chips": int(rng.integers(4, FINAL_GI_CUT_MAX + 1))}
    elif ending < 0.14:
        frame["cut"] = {"field": "block", "chips": int(rng.integers(50, 400))}
    elif ending < 0.25:
        frame["preempt_at"] = {"field": "data", "block": int(rng.integers(0, frame["n_b"])),
                               "chips": int(rng.integers(0, 448))}
    return frame


def draw_case(entry, attempt=0):
    """One random case from the entry's seed. attempt moves to the next draw of the same
    seed when the case writer refuses a draw (an abort too close to a block end)."""
    settings = entry["random"]
    seed = int(settings["seed"])
    rng = np.random.default_rng([seed, attempt])
    count = int(rng.integers(settings.get("min_frames", 1), settings.get("max_frames", 3) + 1))
    frames = [draw_frame(rng, index, settings.get("max_blocks", 8)) for index in range(count)]

    # The noise level of a case is set by its first frame, so every frame gets one SNR that
    # suits its highest modulation
    low = max(SNR_RANGE[frame["modulation"]][0] for frame in frames)
    snr_db = round(float(rng.uniform(low, 40.0)), 1)
    for frame in frames:
        frame["snr_db"] = snr_db

    # A preemption needs a following frame to preempt with
    if "preempt_at" in frames[-1]:
        del frames[-1]["preempt_at"]

    case = {key: value for key, value in entry.items() if key != "random"}
    case["seed"] = seed * 1000 + attempt
    case["frames"] = frames
    config = dict(entry.get("config", {}))
    if not RESAMPLER:
        config["SCO_K"] = 0
    case["config"] = config
    case["ready_pct"] = int(rng.integers(READY_MIN_PCT, 101))
    case["status_ready_pct"] = int(rng.integers(READY_MIN_PCT, 101))
    if rng.random() < 0.3:
        case["stall_period"] = 1024
        case["stall_len"] = int(rng.integers(16, 1024 // 8 + 1))
        case["ready_pct"] = 100
    blocks = sum(frame["n_b"] for frame in frames)
    case["max_cycles"] = 20000 + 200 * blocks
    case["exact"] = int(all("cut" not in frame and "preempt_at" not in frame for frame in frames))
    if case["exact"] and RESAMPLER and any(frame["modulation"] == "qam64" for frame in frames):
        case["exact"] = "floor"
    return case


def expand(entry, build, build_stimulus):
    """The first draw of the seed that the case writer accepts."""
    last_error = None
    for attempt in range(ATTEMPTS):
        case = draw_case(entry, attempt)
        try:
            stimulus = build_stimulus(case, build)
            return case, stimulus
        except ValueError as error:
            last_error = error
    raise ValueError("seed %s: no usable draw in %d attempts (%s)" % (entry["random"]["seed"], ATTEMPTS,
                                                                     last_error))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--attempt", type=int, default=0)
    parser.add_argument("--max-frames", type=int, default=3)
    parser.add_argument("--max-blocks", type=int, default=8)
    args = parser.parse_args()
    entry = {"name": "random_%d" % args.seed, "builds": ["small", "large"],
             "random": {"seed": args.seed, "max_frames": args.max_frames, "max_blocks": args.max_blocks}}
    print(json.dumps(draw_case(entry, args.attempt)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
