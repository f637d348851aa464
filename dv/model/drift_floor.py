#!/usr/bin/env python3
"""Channel error after a sampling drift r, from a noiseless render through the pulse and
the interpolator, and the pulse's tail ahead of the CIR cut. With --cases, the bit errors
of the drift cases as the case writer renders them, decoded without the tracker, with the
starting phase alone and with the decision update.

Usage: drift_floor.py [--cases]
"""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import agc_channel  # noqa: E402
import agc_resamp  # noqa: E402
import agc_rx  # noqa: E402

BLOCK = 512
PHASE = 0.1                              # chain phase at the CEF
DRIFTS = (0.125, 0.25, 0.5)
MARGINS = (0, 3, 6)
ECHO = (10.5, -12.0)                     # lag in chips and power in dB of the off-grid echo


def response(chips, pulse, frac, drift, echo=None):
    """Delay-corrected block spectrum over the transmitted one, through the interpolator."""
    signal = np.tile(chips, 9)
    index = np.arange(len(signal))
    samples = agc_channel.sample_at(signal, index - frac + drift, pulse)
    if echo is not None:
        lag, power = echo
        samples = samples + 10.0 ** (power / 20.0) * agc_channel.sample_at(signal, index - frac + drift - lag,
                                                                           pulse)
    block = agc_resamp.spline_sample_at(samples, index + frac)[4 * BLOCK:5 * BLOCK]
    bins = np.fft.fftfreq(BLOCK, 1.0 / BLOCK)
    return np.fft.fft(block) * np.exp(-2j * np.pi * bins * drift / BLOCK) / np.fft.fft(chips)


def tracked(h0, frac, drift):
    """The tracker's band-edge prediction with the chain phase known."""
    bins = np.fft.fftfreq(BLOCK, 1.0 / BLOCK)
    side = np.where(bins > 0, 1.0, -1.0)
    ratio = agc_rx.fold_ratio(bins)
    factor = (1.0 + ratio * np.exp(2j * np.pi * side * (frac - drift))) / (1.0 + ratio * np.exp(2j * np.pi * side * frac))
    return np.where(np.abs(bins) >= agc_rx.EDGE_FIRST, h0 * factor, h0)


def error_db(estimate, actual):
    return 10.0 * np.log10(np.mean(np.abs(estimate - actual) ** 2) / np.mean(np.abs(actual) ** 2))


def tail_db(pulse, margin):
    """Energy of the pulse ahead of lag -margin at half a sample, of the whole pulse."""
    lags = np.arange(-agc_channel.KERNEL_HALF, agc_channel.KERNEL_HALF + 1)
    worst = -np.inf
    for offset in (0.5, -0.5):
        energy = np.abs(agc_channel.KERNELS[pulse](lags + offset)) ** 2
        worst = max(worst, 10.0 * np.log10(np.sum(energy[lags < -margin]) / np.sum(energy)))
    return worst


DRIFT_CASES = ("drift_plus60_qam64", "drift_minus60_qam64", "drift_qam16_9mhz", "drift_qam64_9mhz",
               "drift_slip_block_qam16", "drift_half_sample_qpsk", "drift_half_sample_qam16")


def case_errors(case, build, options):
    """Bit errors in all and outside the floor blocks of every frame of a case."""
    import gen_case
    stimulus = gen_case.Stimulus(case, build, receiver_options=options)
    stimulus.build_stream()
    records = stimulus.expect()
    started = [index for index, record in enumerate(records)
               if not record["missed"] and not stimulus.planned[index]["spec"]["undetected"]
               and not stimulus.planned[index]["spec"]["joins"]]
    stimulus.planned = [stimulus.planned[index] for index in started]
    _, errors, _ = stimulus.run_model([records[index] for index in started])
    return errors, stimulus.errors_off_floor


def decision_table():
    import gen_case
    cases = gen_case.load_cases()
    print("bit errors outside the floor blocks (in all): untracked, starting phase alone, tracker")
    for build, align in (("small", "none"), ("large", "full"), ("large", "none")):
        print("%s build, large-CEF copy alignment %s" % (build, align))
        for name in DRIFT_CASES:
            row = []
            for tracking, step in ((False, agc_rx.TRACK_STEP), (True, 0.0), (True, agc_rx.TRACK_STEP)):
                options = {"tracking": tracking, "align_copies": align, "track_step": step}
                row.append("%d (%d)" % tuple(reversed(case_errors(cases[name], build, options))))
            print("  %-24s %-18s %-18s %-18s" % ((name,) + tuple(row)))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cases", action="store_true")
    if parser.parse_args().cases:
        decision_table()
        return 0
    rng = np.random.default_rng(1)
    chips = np.exp(2j * np.pi * rng.integers(0, 4, BLOCK) / 4)
    print("channel error after a drift r, dB of the channel")
    print("%-6s %-12s %-12s %-12s %-14s" % ("r", "full band", "raised cos.", "tracked", "tracked, echo"))
    for drift in DRIFTS:
        row = []
        for pulse in ("full_band", "raised_cosine"):
            row.append(error_db(response(chips, pulse, PHASE, 0.0), response(chips, pulse, PHASE, drift)))
        start = response(chips, "raised_cosine", PHASE, 0.0)
        row.append(error_db(tracked(start, PHASE, drift), response(chips, "raised_cosine", PHASE, drift)))
        start = response(chips, "raised_cosine", PHASE, 0.0, ECHO)
        row.append(error_db(tracked(start, PHASE, drift), response(chips, "raised_cosine", PHASE, drift, ECHO)))
        print("%-6.3f %-12.1f %-12.1f %-12.1f %-14.1f" % ((drift,) + tuple(row)))
    print("pulse energy ahead of lag -M at half a sample, dB")
    for margin in MARGINS:
        print("M = %d  full band %.1f  raised cosine %.1f" % (margin, tail_db("full_band", margin),
                                                           tail_db("raised_cosine", margin)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
