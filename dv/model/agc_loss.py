#!/usr/bin/env python3
"""Implementation loss: BER against SNR of the RTL and of the double-precision model on the
same stimulus, 16-QAM and 64-QAM at +-60 ppm with a random delay per chain, and the
known-channel bound of agc_bound.py beside them."""
import argparse
import math
import os
import sys


sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import numpy as np  # noqa: E402

import agc_bound  # noqa: E402
import agc_measure  # noqa: E402
import agc_tx  # noqa: E402
import gen_case  # noqa: E402

ROOT = gen_case.ROOT
TARGET_BER = 1.96e-4
LOSS_LIMIT_DB = 0.5
MIN_ERRORS = 100                      # at each of the two points that bracket the target
SCO_K_120GHZ = 246066                 # 7.2 MHz is 60 ppm of a 120 GHz carrier
NEAR_BAND = 0.105                     # the model's errors outside the floor blocks stay this close to half a sample
SETTINGS = {
    "qam16": {"snrs": tuple(19.0 + 0.5 * step for step in range(11)), "frames": 4, "blocks": 64, "seed": 7100},
    "qam64": {"snrs": tuple(24.0 + 0.5 * step for step in range(33)), "frames": 4, "blocks": 48, "seed": 7200},
}


def loss_case(modulation, snr_db, build, frames, blocks, seed):
    """Frames alternate between +60 and -60 ppm, each chain with its own random delay."""
    return {"name": "loss_%s_%.1f" % (modulation, snr_db), "builds": [build], "seed": seed,
            "config": {"SCO_K": SCO_K_120GHZ}, "exact": 0, "max_ber_ppm": 1000000,
            "check_model": True, "max_cycles": 40000 + 600 * frames * blocks,
            "frames": [{"modulation": modulation, "n_b": blocks, "snr_db": snr_db, "gap": 600,
                        "cfo_mhz": 7.2 if index % 2 == 0 else -7.2} for index in range(frames)]}


# LOSS TRACE
TRACE_RECEIVERS = (
    ("specified", gen_case.SPECIFIED_RECEIVER),
    ("no_update", {"tracking": True, "track_step": 0.0, "align_copies": "full"}),
    ("no_alignment", {"tracking": True, "align_copies": "none"}),
    ("built", gen_case.BUILT_RECEIVER),
)


def trace(args, modulation, snr_db):
    """Model bit errors of one point with each step that the RTL lacks left out, split by
    how close the block's chain nearest to half a sample lies to it."""
    settings = SETTINGS[modulation]
    case = loss_case(modulation, snr_db, args.build, args.frames or settings["frames"],
                     args.blocks or settings["blocks"], settings["seed"] + args.seed)
    lines = []
    for name, options in TRACE_RECEIVERS:
        stimulus = gen_case.Stimulus(case, args.build, options)
        stimulus.build_stream()
        _, errors, total = stimulus.run_model(stimulus.expect())
        bands = {"floor": [0, 0], "near": [0, 0], "other": [0, 0]}
        for plan in stimulus.planned:
            result = plan["model"]
            per_block = agc_tx.DATA_LEN * 2 * plan["cfg"].bits_per_axis
            for block in range(result.hard.shape[1] // per_block):
                phase = (np.asarray(result.psi) + result.block_delay[block] + 0.5) % 1.0 - 0.5
                margin = 0.5 - np.max(np.abs(phase))
                band = "floor" if margin <= gen_case.FLOOR_BAND else "near" if margin <= NEAR_BAND else "other"
                span = slice(block * per_block, (block + 1) * per_block)
                bands[band][0] += int(np.sum(result.hard[:, span] != plan["bits"][:, span]))
                bands[band][1] += 1
        if sum(count for count, _ in bands.values()) != errors:
            raise ValueError("%s: the blocks do not add up to the %d bit errors" % (name, errors))
        lines.append("%s snr %.1f %s errors %d bits %d" % (modulation, snr_db, name, errors, total) + "".join(
            " %s %d in %d blocks" % (band, count, blocks) for band, (count, blocks) in bands.items()))
        print(lines[-1], flush=True)
    return lines


def crossing(points):
    """SNR at TARGET_BER from the two points that bracket it, log BER linear in SNR, and
    the error counts of those points. None when the points do not bracket the target."""
    for (snr_low, ber_low, errors_low), (snr_high, ber_high, errors_high) in zip(points, points[1:]):
        if ber_low >= TARGET_BER > ber_high and ber_high > 0.0:
            slope = (math.log10(ber_high) - math.log10(ber_low)) / (snr_high - snr_low)
            snr = snr_low + (math.log10(TARGET_BER) - math.log10(ber_low)) / slope
            return snr, min(errors_low, errors_high)
    return None, 0


def measure(args, modulation):
    settings = SETTINGS[modulation]
    frames = args.frames or settings["frames"]
    blocks = args.blocks or settings["blocks"]
    model_points, bound_points, built_points, rtl_points = [], [], [], []
    lines = []
    # Every point uses the same seed, so only the noise level changes along the curve
    for snr_db in settings["snrs"]:
        case = loss_case(modulation, snr_db, args.build, frames, blocks, settings["seed"] + args.seed)
        out_dir = os.path.join("build", args.build, "measure", case["name"])
        stimulus = gen_case.Stimulus(case, args.build, gen_case.SPECIFIED_RECEIVER)
        stimulus.build_stream()
        _, errors, total = stimulus.run_model(stimulus.expect())
        model_points.append((snr_db, errors / total, errors))
        line = "%s snr %.1f model_errors %d bits %d model_ber %.3e" % (modulation, snr_db, errors, total,
                                                                          errors / total)
        # The known-channel bound decides nothing
        bound, bound_total = agc_bound.bound_errors(case, args.build)
        if bound_total != total:
            raise ValueError("%s: %d bits from the bound, %d from the model" % (case["name"], bound_total, total))
        bound_points.append((snr_db, bound / total, bound))
        line += " bound_errors %d bound_ber %.3e" % (bound, bound / total)
        if not args.model_only:
            # The model side is the receiver as specified, and the RTL run is checked
            # against the model of what the RTL builds
            built = gen_case.Stimulus(case, args.build)
            built.build_stream()
            _, built_errors, built_total = built.write(os.path.join(ROOT, out_dir))
            if built_total != total:
                raise ValueError("%s: %d bits from the model as built, %d as specified" % (
                    case["name"], built_total, total))
            built_points.append((snr_db, built_errors / total, built_errors))
            result = agc_measure.simulate(args, out_dir)
            rtl_errors = sum(int(result["bit_errors_s%d" % stream]) for stream in range(stimulus.num_streams))
            rtl_bits = int(result["bits"])
            if rtl_bits != total:
                raise ValueError("%s: %d bits from the RTL, %d from the model" % (case["name"], rtl_bits, total))
            rtl_points.append((snr_db, rtl_errors / total, rtl_errors))
            line += " built_errors %d rtl_errors %d rtl_ber %.3e" % (built_errors, rtl_errors, rtl_errors / total)
        lines.append(line)
        print(line, flush=True)
    model_snr, model_count = crossing(model_points)
    passed = model_snr is not None and model_count >= MIN_ERRORS
    lines.append("%s model_snr_at_target %s (fewest errors at the bracketing points %d)" % (
        modulation, "none" if model_snr is None else "%.2f" % model_snr, model_count))
    bound_snr, bound_count = crossing(bound_points)
    lines.append("%s bound_snr_at_target %s (fewest errors at the bracketing points %d)" % (
        modulation, "none" if bound_snr is None else "%.2f" % bound_snr, bound_count))
    if args.model_only:
        lines.append("%s rtl not run" % modulation)
        return lines, False
    # The model as built splits the loss between the missing steps and the RTL, and decides nothing
    built_snr, built_count = crossing(built_points)
    lines.append("%s built_snr_at_target %s (fewest errors at the bracketing points %d)" % (
        modulation, "none" if built_snr is None else "%.2f" % built_snr, built_count))
    rtl_snr, rtl_count = crossing(rtl_points)
    lines.append("%s rtl_snr_at_target %s (fewest errors at the bracketing points %d)" % (
        modulation, "none" if rtl_snr is None else "%.2f" % rtl_snr, rtl_count))
    passed = passed and rtl_snr is not None and rtl_count >= MIN_ERRORS
    if passed:
        loss = rtl_snr - model_snr
        lines.append("%s loss_db %.2f limit %.1f" % (modulation, loss, LOSS_LIMIT_DB))
        passed = loss <= LOSS_LIMIT_DB
    return lines, passed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="small", choices=sorted(gen_case.BUILD_SHAPE))
    parser.add_argument("--modulation", choices=sorted(SETTINGS) + ["both"], default="both")
    parser.add_argument("--frames", type=int, default=0)
    parser.add_argument("--blocks", type=int, default=0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--model-only", action="store_true")
    parser.add_argument("--trace", type=float, default=None, metavar="SNR")
    parser.add_argument("--sim-template", default="")
    parser.add_argument("--sim-random-init", default="")
    parser.add_argument("--sim-define", default="")
    args = parser.parse_args()
    modulations = sorted(SETTINGS) if args.modulation == "both" else [args.modulation]

    # Model runs of one point, which decide nothing
    if args.trace is not None:
        lines = []
        for modulation in modulations:
            lines += trace(args, modulation, args.trace)
        out_dir = os.path.join(ROOT, "build", args.build, "measure")
        os.makedirs(out_dir, exist_ok=True)
        with open(os.path.join(out_dir, "trace_%s_%.1f.txt" % (args.modulation, args.trace)), "w") as handle:
            handle.write("\n".join(lines) + "\n")
        return 0

    if not args.model_only and not args.sim_template:
        print("FAIL loss: no simulator command given")
        return 1
    lines, passed = [], True
    for modulation in modulations:
        try:
            found, ok = measure(args, modulation)
        except (RuntimeError, ValueError, OSError, KeyError) as error:
            found, ok = ["%s error %s" % (modulation, error)], False
        lines += found
        passed = passed and ok
    out_dir = os.path.join(ROOT, "build", args.build, "measure")
    os.makedirs(out_dir, exist_ok=True)
    with open(os.path.join(out_dir, "loss.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    for line in lines:
        print("loss %s" % line)
    print("%s loss" % ("PASS" if passed else "FAIL"))
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
