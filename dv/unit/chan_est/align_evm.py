#!/usr/bin/env python3
"""EVM of data block 0 of the large build's cases, decoded by the model with the copy
alignment as built ("filter") and as specified ("full"), and without it ("none"). The EVM
is decision-directed, over the data symbols of every stream of every decoded frame, and
the built filter passes when it lies within LIMIT_DB of the specified alignment.

Usage: align_evm.py [--cases NAME ...] [--modes MODE ...]
"""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

import agc_rx  # noqa: E402
import drift_floor  # noqa: E402
import gen_case  # noqa: E402

LIMIT_DB = 1.0
CASES = ("clean_qam16", "drift_plus60_qam64", "drift_qam64_9mhz", "drift_slip_block_qam16",
         "half_sample_timing", "random_2_sco", "sco_qam16_9mhz")


class BlockZero:
    """Error and symbol power of block 0, taken from the symbols the model turns into LLRs."""

    def __init__(self):
        self.error = 0.0
        self.power = 0.0
        self.calls = 0
        self.streams = 0

    def equalize(self, original):
        def wrapped(receiver, *args, **kwargs):
            self.calls = 0
            self.streams = receiver.num_streams
            return original(receiver, *args, **kwargs)
        return wrapped

    def symbol_llrs(self, original):
        def wrapped(symbols, noise_var, bits_per_axis):
            if self.calls < self.streams:
                decided = agc_rx.decide(symbols, bits_per_axis)
                self.error += float(np.sum(np.abs(symbols - decided) ** 2))
                self.power += float(np.sum(np.abs(decided) ** 2))
            self.calls += 1
            return original(symbols, noise_var, bits_per_axis)
        return wrapped

    def db(self):
        if self.power == 0.0:
            raise RuntimeError("no block 0 was decoded")
        return 10.0 * np.log10(self.error / self.power)


def block_zero_evm(case, mode):
    meter = BlockZero()
    equalize = agc_rx.Receiver.equalize
    symbol_llrs = agc_rx.symbol_llrs
    agc_rx.Receiver.equalize = meter.equalize(equalize)
    agc_rx.symbol_llrs = meter.symbol_llrs(symbol_llrs)
    try:
        options = dict(gen_case.BUILT_RECEIVER, align_copies=mode)
        errors, off_floor = drift_floor.case_errors(case, "large", options)
    finally:
        agc_rx.Receiver.equalize = equalize
        agc_rx.symbol_llrs = symbol_llrs
    return meter.db(), errors, off_floor


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cases", nargs="+", default=list(CASES))
    parser.add_argument("--modes", nargs="+", default=["full", "filter", "none"])
    arguments = parser.parse_args()
    cases = gen_case.load_cases()
    status = 0
    print("block 0 EVM, large build, decision-directed; bit errors outside the floor blocks (in all)")
    for name in arguments.cases:
        figures = {}
        for mode in arguments.modes:
            figures[mode] = block_zero_evm(cases[name], mode)
        row = "  ".join("%s %.2f dB %d (%d)" % (mode, evm, off_floor, errors)
                        for mode, (evm, errors, off_floor) in figures.items())
        verdict = ""
        if "full" in figures and "filter" in figures:
            loss = figures["filter"][0] - figures["full"][0]
            passed = loss <= LIMIT_DB
            verdict = "  filter - full %+.2f dB %s" % (loss, "pass" if passed else "FAIL")
            status |= 0 if passed else 1
        print("%-24s %s%s" % (name, row, verdict))
    return status


if __name__ == "__main__":
    sys.exit(main())
