"""Vectors for the detector unit test (search correlator and detector).

Usage: gen.py OUT_DIR [SEED]
"""

import os
import sys

import numpy as np

LANES = 8
GOLAY_L = 0x12015303
GOLAY_L32 = 0x12002303               # S_L of 32 chips
LOG2_L = 6
PERIOD = 64
K_V = 4
K_P = 16
R_L = 32


def golay_a(word, log2):
    """Ga of the generator recursion of a vector word."""
    size = 1 << log2
    a = np.zeros(size)
    b = np.zeros(size)
    a[0] = b[0] = 1.0
    for stage in range(log2):
        delay = 1 << ((word >> (3 * stage)) & 7)
        weight = 1 - 2 * ((word >> (24 + stage)) & 1)
        shifted = np.roll(b, delay)
        a, b = weight * a + shifted, weight * a - shifted
    return a


def search_word(log2):
    return GOLAY_L32 if log2 == 5 else GOLAY_L


def lstf(extra_after=None, log2=LOG2_L):
    """R_L copies of S_L, then -S_L, optionally with one chip repeated after a period."""
    seq = golay_a(search_word(log2), log2)
    parts = []
    for period in range(R_L):
        parts.append(seq)
        if extra_after is not None and period == extra_after:
            parts.append(seq[-1:])
    parts.append(-seq)
    return np.concatenate(parts)


def delayed(field, shift, taps=16):
    """field delayed by a fraction of a sample through a Hann-windowed sinc."""
    offsets = np.arange(-taps, taps + 1)
    kernel = np.sinc(offsets - shift) * np.hanning(2 * taps + 3)[1:-1]
    return np.convolve(field, kernel)[taps:taps + len(field)]


def search_xa(samples, log2=LOG2_L):
    """XA of the search correlator for every sample, I and Q saturated to 18 bits."""
    q = np.clip(np.round(samples), -2048, 2047)
    seq = golay_a(search_word(log2), log2)
    length = len(seq)
    xa = np.zeros(len(q), dtype=complex)
    for n in range(length - 1, len(q)):
        xa[n] = np.dot(seq, q[n - length + 1:n + 1])
    limit = 1 << 17
    return (np.clip(xa.real, -limit, limit - 1).astype(np.int64),
            np.clip(xa.imag, -limit, limit - 1).astype(np.int64))


def search_power(samples):
    """M of the saturated XA."""
    real, imag = search_xa(samples)
    return real.astype(float) ** 2 + imag.astype(float) ** 2


def write_xa(path, samples, log2=LOG2_L):
    real, imag = search_xa(samples, log2)
    with open(path, "w") as handle:
        for i, q in zip(real, imag):
            handle.write("%09x\n" % (((int(q) & 0x3FFFF) << 18) | (int(i) & 0x3FFFF)))


def noise(rng, count, sigma):
    return sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count)) / np.sqrt(2)


def write_beats(path, samples):
    q = np.clip(np.round(samples), -2048, 2047)
    with open(path, "w") as handle:
        for beat in range(len(q) // LANES):
            word = 0
            for lane in range(LANES):
                value = q[LANES * beat + lane]
                word |= ((int(value.imag) & 0xFFF) << 12 | (int(value.real) & 0xFFF)) << (24 * lane)
            handle.write("%048x\n" % word)


def main():
    out = sys.argv[1]
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    rng = np.random.default_rng(seed)
    os.makedirs(out, exist_ok=True)
    cases = []
    beats = 1600
    total = beats * LANES

    # noise only: no verification
    rx = noise(rng, total, 60.0)
    cases.append(("noise", rx, 0, 0, 0))

    # constant tone with a little noise: no verification
    n = np.arange(total)
    rx = 400.0 * np.exp(2j * np.pi * 0.0371 * n) + noise(rng, total, 4.0)
    cases.append(("tone", rx, 0, 0, 0))

    # a spike makes a candidate, and the L-STF starts 40 samples later
    rx = noise(rng, total, 20.0)
    spike = 2003
    rx[spike] += 1900.0
    start = spike + 40
    field = 300.0 * lstf()
    rx[start:start + len(field)] += field
    first_peak = start + PERIOD - 1
    cases.append(("spike then preamble", rx, 1, first_peak + K_V * PERIOD, first_peak + K_V * PERIOD))

    # one chip repeated after the second period moves the peak by one sample
    rx = noise(rng, total, 20.0)
    start = 1501
    field = 300.0 * lstf(extra_after=1)
    rx[start:start + len(field)] += field
    first_peak = start + PERIOD - 1
    cases.append(("one-sample step", rx, 1, first_peak + K_V * PERIOD, first_peak + K_V * PERIOD))

    # peaks on the first and the last lane of a beat, whose neighbours lie in the adjacent beats
    for start, lane in ((1601, 0), (1600, 7)):
        rx = noise(rng, total, 20.0)
        field = 300.0 * lstf()
        rx[start:start + len(field)] += field
        first_peak = start + PERIOD - 1
        cases.append(("peak on lane %d" % lane, rx, 1, first_peak + K_V * PERIOD,
                      first_peak + K_V * PERIOD))

    # L-STF at -5 dB: verified on a recurrence of the first peak, within one sample
    signal = 100.0
    sigma = signal * np.sqrt(10 ** 0.5)
    rx = noise(rng, total, sigma)
    start = 2405
    field = signal * lstf() * np.exp(2j * np.pi * (1e6 / 1.76e9) * np.arange(len(lstf())))
    rx[start:start + len(field)] += field
    first_peak = start + PERIOD - 1
    cases.append(("L-STF at -5 dB", rx, 2, first_peak + K_V * PERIOD - 1, first_peak + 12 * PERIOD + 1))

    # One period of S_L ends three chips into the L-STF, so its peak, one period before the
    # L-STF's first, lies three samples after the L-STF's phase. Its verify-level flags give
    # the counters two to five samples after the phase one hit ahead, and the counter two
    # after it, which the L-STF's peak keeps counting, reaches K_P first, one period before
    # the others. Every preemption candidate must still lie on the L-STF's peak.
    rx = noise(rng, total, 20.0)
    start = 1701
    seq = golay_a(search_word(LOG2_L), LOG2_L)
    field = 300.0 * lstf()
    rx[start:start + len(field)] += field
    rx[start - PERIOD + 3:start + 3] += 300.0 * seq
    first_peak = start + PERIOD - 1
    cases.append(("extra hit two samples after the peak", rx, 3, first_peak,
                  first_peak + (K_P - 2) * PERIOD))

    # A path 0.375 sample before or after p has a large M at p and p - 1 or p + 1, and its
    # counters run from p - 2 to p + 2 or from p - 1 to p + 3. One period of S_L placed a
    # period early, with its own peak four samples beside p, gives only the outer edge
    # counter one hit ahead, so that counter reaches K_P a period before the others.
    # The early period is kept weak and, after the path, p + 2 is put on lane 0. Otherwise
    # its peak enters the peak-to-mean window of p + 2 in the L-STF's first period, the
    # flag there is lost, and the hit on p + 3 does not carry over.
    for shift, side, start in ((0.625, -1, 1805), (0.375, 1, 1911)):
        rx = noise(rng, total, 20.0)
        field = delayed(300.0 * lstf(), shift)
        rx[start:start + len(field)] += field
        power = search_power(rx)
        first_peak = start + PERIOD - 1
        peak = first_peak - 2 + int(np.argmax(power[first_peak - 2:first_peak + 3]))
        assert power[peak + side] > power[peak - side], "path spread on the wrong side"

        early = peak + 4 * side - PERIOD
        rx[early - PERIOD + 1:early + 1] += 120.0 * seq
        power = search_power(rx)
        assert early - 1 + int(np.argmax(power[early - 1:early + 2])) == early, "early peak moved"
        assert peak - 2 + int(np.argmax(power[peak - 2:peak + 3])) == peak, "main peak moved"

        name = ("path before the peak, extra hit at p - 2" if side < 0 else
                "path after the peak, extra hit at p + 3")
        cases.append((name, rx, 3, peak, peak + (K_P - 2) * PERIOD))
    cases = [case + (LOG2_L,) for case in cases]

    # N_L = 32: noise, a spike before the preamble, a one-sample step and a weak L-STF. At
    # 0 dB the metric is that of N_L = 64 at -5 dB, since the correlation gain is halved.
    period = 32
    rx = noise(rng, total, 60.0)
    cases.append(("noise, N_L = 32", rx, 0, 0, 0, 5))

    rx = noise(rng, total, 20.0)
    spike = 3011
    rx[spike] += 1900.0
    start = spike + 24
    field = 300.0 * lstf(log2=5)
    rx[start:start + len(field)] += field
    first_peak = start + period - 1
    cases.append(("spike then preamble, N_L = 32", rx, 1, first_peak + K_V * period,
                  first_peak + K_V * period, 5))

    rx = noise(rng, total, 20.0)
    start = 1503
    field = 300.0 * lstf(extra_after=1, log2=5)
    rx[start:start + len(field)] += field
    first_peak = start + period - 1
    cases.append(("one-sample step, N_L = 32", rx, 1, first_peak + K_V * period,
                  first_peak + K_V * period, 5))

    sigma = signal
    rx = noise(rng, total, sigma)
    start = 2406
    field = signal * lstf(log2=5) * np.exp(2j * np.pi * (1e6 / 1.76e9) * np.arange(len(lstf(log2=5))))
    rx[start:start + len(field)] += field
    first_peak = start + period - 1
    cases.append(("L-STF at 0 dB, N_L = 32", rx, 2, first_peak + K_V * period - 1,
                  first_peak + 12 * period + 1, 5))

    with open(os.path.join(out, "cases.hex"), "w") as handle:
        for index, (name, rx, mode, low, high, log2) in enumerate(cases):
            write_beats(os.path.join(out, "case%d.hex" % index), rx)
            write_xa(os.path.join(out, "xa%d.hex" % index), rx, log2)
            handle.write("%01x%04x%02x%08x%08x\n" % (log2, beats, mode, low, high))
            print("case %d: %s, mode %d, %d..%d" % (index, name, mode, low, high))


if __name__ == "__main__":
    main()
