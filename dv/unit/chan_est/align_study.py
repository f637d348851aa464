#!/usr/bin/env python3
"""Copy alignment of the large CEF realized as a cyclic filter of K taps over the lags.
Without options, the error of the truncated filter against the exact alignment over the
chain phase. With --cases, the large build's drift cases decoded by the model with its
own alignment, exact and with the delay factor alone, then with the truncated filter in
its place, and with --window only over the lags of the precursor search and every
possible cut.

Usage: align_study.py [--cases [--window] [--tap-bits N]] [--taps K ...]
"""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

import agc_rx  # noqa: E402

SCO_PPM = 60.0
PHASES = 512
FLOOR_BAND = 0.105                       # distance from half a sample of the blocks compared by BER
CASES = ("drift_qam16_9mhz", "drift_qam64_9mhz", "drift_plus60_qam64", "sco_qam16_9mhz")


def response(length, phase, delay):
    """Exact correction of one copy per bin, as the specification gives it."""
    bins = np.fft.fftfreq(length, 1.0 / length)
    side = np.where(bins > 0, 1.0, -1.0)
    ratio = agc_rx.fold_ratio(bins, length=length)
    moved = 1.0 + ratio * np.exp(2j * np.pi * side * (phase + delay))
    fold = (1.0 + ratio * np.exp(2j * np.pi * side * phase)) * np.conj(moved)
    return (np.exp(2j * np.pi * bins * delay / length) * fold
            / np.maximum(np.abs(moved) ** 2, agc_rx.FOLD_FLOOR))


def truncated(exact, taps, bits=None):
    """The cyclic impulse response of a correction, cut to lags -(K-1)/2 .. (K-1)/2 and
    rounded to 2^-bits when bits is given."""
    length = len(exact)
    impulse = np.fft.ifft(exact)
    kept = np.arange(-(taps // 2), taps - taps // 2) % length
    cut = np.zeros(length, dtype=complex)
    cut[kept] = impulse[kept]
    if bits is not None:
        step = 2.0 ** -bits
        cut = step * (np.floor(cut.real / step + 0.5) + 1j * np.floor(cut.imag / step + 0.5))
    return np.fft.fft(cut)


def pulse_spectrum(length):
    magnitude = np.abs(np.fft.fftfreq(length, 1.0 / length)) / length
    low = (1.0 - agc_rx.ROLL_OFF) / 2.0
    edge = 0.5 * (1.0 + np.cos(np.pi / agc_rx.ROLL_OFF * (magnitude - low)))
    return np.where(magnitude <= low, 1.0, np.where(magnitude <= 1.0 - low, edge, 0.0))


def rule_table(tap_counts):
    print("error of one aligned copy against the exact alignment, dB of the channel, %g ppm" % SCO_PPM)
    print("%-6s %-8s %-6s %-10s %-16s" % ("N_C", "delta", "K", "mean", "worst off floor"))
    phases = np.arange(PHASES) / PHASES
    for length in (128, 256):
        delay = 5 * length * SCO_PPM * 1e-6
        pulse = pulse_spectrum(length)
        bins = np.fft.fftfreq(length, 1.0 / length)
        side = np.where(bins > 0, 1.0, -1.0)
        ratio = agc_rx.fold_ratio(bins, length=length)
        for taps in tap_counts:
            errors = []
            for phase in phases:
                exact = response(length, phase, delay)
                captured = pulse * (1.0 + ratio * np.exp(2j * np.pi * side * (phase + delay)))
                wrong = (truncated(exact, taps) - exact) * captured
                errors.append(np.sum(np.abs(wrong) ** 2) / np.sum(pulse ** 2))
            errors = np.array(errors)
            far = np.minimum(np.abs(phases - 0.5), np.abs(phases + delay - 0.5)) >= FLOOR_BAND
            print("%-6d %-8.4f %-6d %-10.1f %-16.1f" % (length, delay, taps, 10.0 * np.log10(np.mean(errors)),
                                                         10.0 * np.log10(np.max(errors[far]))))


def case_table(tap_counts, window, bits):
    import drift_floor
    import gen_case
    cases = gen_case.load_cases()
    options = {"tracking": True, "track_step": 0.0, "align_copies": "full"}
    for name in CASES:
        for mode in ("full", "delay"):
            errors, off_floor = drift_floor.case_errors(cases[name], "large", dict(options, align_copies=mode))
            print("model's own alignment, %-5s %-22s %d (%d) bit errors outside the floor blocks (in all)"
                  % (mode, name, off_floor, errors))
    print("bit errors outside the floor blocks (in all), large build, starting phase alone%s%s"
          % (", lags past the cut window unaligned" if window else "",
             ", taps rounded to 2^-%d" % bits if bits is not None else ""))
    for taps in tap_counts:
        worst = []

        def align_copy(receiver, estimate, chain, centre, reference, lags, taps=taps):
            delay = receiver.residual[centre] - receiver.residual[reference]
            exact = response(len(estimate), receiver.cef_phase[chain], delay)
            spectrum = np.fft.fft(estimate)
            aligned = np.fft.ifft(spectrum * truncated(exact, taps, bits))
            if window:
                cfg = receiver.cfg
                aligned[cfg.w_p + receiver.margin + cfg.l_cir:] = estimate[cfg.w_p + receiver.margin + cfg.l_cir:]
            error = np.max(np.abs(aligned - np.fft.ifft(spectrum * exact)) ** 2)
            worst.append(error / np.max(np.abs(estimate) ** 2))
            return aligned

        # The study swaps the receiver's exact alignment for the truncated filter.
        agc_rx.Receiver.align_copy = align_copy
        for name in CASES:
            worst.clear()
            errors, off_floor = drift_floor.case_errors(cases[name], "large", options)
            print("K %-3d %-22s %d (%d), worst lag %.1f dB of the largest tap" % (
                taps, name, off_floor, errors, 10.0 * np.log10(max(worst))))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cases", action="store_true")
    parser.add_argument("--window", action="store_true", help="align the search and cut window only")
    parser.add_argument("--tap-bits", type=int, help="round the taps to 2^-N")
    parser.add_argument("--taps", type=int, nargs="+", default=[1, 9, 17, 33])
    arguments = parser.parse_args()
    if arguments.cases:
        case_table(arguments.taps, arguments.window, arguments.tap_bits)
    else:
        rule_table(arguments.taps)
    return 0


if __name__ == "__main__":
    sys.exit(main())
