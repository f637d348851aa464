#!/usr/bin/env python3
"""RMS timing error of the two-stage regression against the loop-filter weights.

Usage: regress_weights.py [TRIALS] [SEED]
"""
import sys

import numpy as np

import agc_channel
import agc_golay
import agc_regress

N_L = 64
N_S = 128
LSTF_REPORTS = 26          # R_L = 32 less the periods spent on verification
STF_REPORTS = 8            # periods 4 to R_S - 3 with R_S = 14
AMPLITUDE = 128.0          # input rms in ADC LSB
SNR_DB = (-5.0, 0.0, 10.0)
WEIGHTS = (0, 128, 192, 224, 240, 248)


def quantize(values, shift):
    limit = 2 ** (agc_regress.XC_W - 1)
    parts = (np.floor(np.real(values) / 2 ** shift), np.floor(np.imag(values) / 2 ** shift))
    return tuple(np.clip(part, -limit, limit - 1).astype(int) for part in parts)


def reports(rng, sequence, periods, delay, snr_db, shift):
    """Correlation of a repeated sequence delayed by delay samples, three points per period."""
    length = len(sequence)
    chips = np.tile(sequence, periods + 2).astype(complex)
    times = np.arange(len(chips)) - delay
    signal = AMPLITUDE * agc_channel.sample_at(chips, times)
    sigma = AMPLITUDE * 10 ** (-snr_db / 20.0)
    signal += sigma * (rng.standard_normal(len(signal)) + 1j * rng.standard_normal(len(signal))) / np.sqrt(2)
    signal = np.round(signal)
    xa = agc_golay.correlate(signal, sequence.astype(float))
    real, imag = quantize(xa, shift)
    out = []
    for period in range(1, periods + 1):
        n = period * length + length - 1
        out.append(tuple((int(real[n + k]), int(imag[n + k])) for k in (-1, 0, 1)))
    return out


def trial(rng, golay, delay, snr_db, w1, w2):
    model = agc_regress.TimingRegress(1, w1, w2)
    for xc3 in reports(rng, golay.l_stf, LSTF_REPORTS, delay, snr_db, 0):
        model.report(0, 0, xc3)
    stage1 = model.close(0)[0]
    residual = delay - stage1 / 4096.0
    for xc3 in reports(rng, golay.stf[0], STF_REPORTS, residual, snr_db, 1):
        model.report(1, 0, xc3)
    total = model.close(1)[0]
    return stage1 / 4096.0 - delay, total / 4096.0 - delay


def main():
    trials = int(sys.argv[1]) if len(sys.argv) > 1 else 200
    rng = np.random.default_rng(int(sys.argv[2]) if len(sys.argv) > 2 else 1)
    golay = agc_golay.GolaySet(agc_golay.read_defaults())
    print("rms error in samples over %d trials, delay uniform in [-0.5, 0.5)" % trials)
    print("W1=W2   " + "".join("  stage 1 %5.1f dB  total %5.1f dB" % (s, s) for s in SNR_DB))
    for weight in WEIGHTS:
        row = []
        for snr_db in SNR_DB:
            errors = np.array([trial(rng, golay, rng.uniform(-0.5, 0.5), snr_db, weight, weight)
                               for _ in range(trials)])
            row.append(np.sqrt(np.mean(errors ** 2, axis=0)))
        print("%3d     " % weight + "".join("  %16.4f  %12.4f" % tuple(r) for r in row))


if __name__ == "__main__":
    main()
