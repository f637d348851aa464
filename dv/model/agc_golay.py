import os
import re

import numpy as np

STAGES = 8

DEFAULTS_FILE = os.path.join(os.path.dirname(os.path.abspath(__file__)),
                             "..", "..", "rtl", "agc_cfg_defaults.vh")

WORD_NAMES = ["GOLAY_L", "GOLAY_S1", "GOLAY_S2", "GOLAY_S3", "GOLAY_S4",
              "GOLAY_CEF", "GOLAY_MATE", "GOLAY_GI"]


def read_defaults(path=DEFAULTS_FILE):
    values = {}
    pattern = re.compile(r"`define\s+AGC_DEF_(\w+)\s+32'h([0-9A-Fa-f_]+)")
    with open(path) as handle:
        for line in handle:
            match = pattern.search(line)
            if match:
                values[match.group(1)] = int(match.group(2).replace("_", ""), 16)
    return values


def word_fields(word):
    exponents = [(word >> (3 * k)) & 7 for k in range(STAGES)]
    weights = [1 - 2 * ((word >> (24 + k)) & 1) for k in range(STAGES)]
    return exponents, weights


def word_is_valid(word, length):
    order = int(length).bit_length() - 1
    exponents, _ = word_fields(word)
    return sorted(exponents[:order]) == list(range(order))


def golay_pair(word, length):
    order = int(length).bit_length() - 1
    if 1 << order != length:
        raise ValueError("length must be a power of two")
    if not word_is_valid(word, length):
        raise ValueError("delays of word 0x%08x are no permutation for N=%d" % (word, length))
    exponents, weights = word_fields(word)
    a = np.zeros(length, dtype=np.int64)
    b = np.zeros(length, dtype=np.int64)
    a[0] = 1
    b[0] = 1
    for k in range(order):
        delay = 1 << exponents[k]
        shifted = np.zeros(length, dtype=np.int64)
        shifted[delay:] = b[:length - delay]
        a, b = weights[k] * a + shifted, weights[k] * a - shifted
    return a, b


def aperiodic_autocorrelation(seq):
    return np.correlate(seq, seq, mode="full")


def is_complementary(ga, gb):
    total = aperiodic_autocorrelation(ga) + aperiodic_autocorrelation(gb)
    expected = np.zeros_like(total)
    expected[len(ga) - 1] = 2 * len(ga)
    return bool(np.array_equal(total, expected))


# CEF FIELD

def cef_fields(ga, gb):
    prefix = -ga
    u_field = np.concatenate([-gb, -ga, gb, -ga])
    v_field = np.concatenate([-gb, ga, -gb, -ga])
    postfix = -gb
    return prefix, u_field, v_field, postfix


def cef_sequence(ga, gb):
    return np.concatenate(cef_fields(ga, gb))


def correlate(signal, seq):
    # X[n] = sum_m seq[m] r[n-N+1+m], indexed by the last sample of the window
    length = len(seq)
    signal = np.asarray(signal)
    full = np.convolve(signal, seq[::-1].astype(signal.dtype if np.iscomplexobj(signal) else float))
    out = np.zeros(len(signal), dtype=full.dtype)
    out[length - 1:] = full[length - 1:len(signal)]
    return out


def cef_combine(xa, xb, start, length, lags):
    lags = np.asarray(lags)
    e = [start + length * (2 + j) - 1 + lags for j in range(4)]
    f = [start + length * (6 + j) - 1 + lags for j in range(4)]
    return (-xb[e[0]] - xa[e[1]] + xb[e[2]] - xa[e[3]]
            - xb[f[0]] + xa[f[1]] - xb[f[2]] - xa[f[3]])


class GolaySet:
    """Every sequence of one configuration, built from its vector words."""

    def __init__(self, words, n_l=64, n_s=128, n_c=128, n_gi=64):
        self.words = dict(words)
        self.l_stf = golay_pair(words["GOLAY_L"], n_l)[0]
        self.stf = [golay_pair(words["GOLAY_S%d" % (s + 1)], n_s)[0] for s in range(4)]
        self.cef = golay_pair(words["GOLAY_CEF"], n_c)
        self.mate = golay_pair(words["GOLAY_MATE"], n_c)
        self.gi = golay_pair(words["GOLAY_GI"], n_gi)[0]
        self.n_c = n_c

    def cef_pair(self, stream):
        return self.cef if stream % 2 == 0 else self.mate
