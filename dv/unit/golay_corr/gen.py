import os
import sys

import numpy as np

LANES = 8
XW = 20
DEFAULT_WORDS = {
    "L": (0x12015303, 6),
    "S1": (0x340E9CA0, 7),
    "S2": (0x491160CD, 7),
    "S3": (0x26159832, 7),
    "S4": (0x130A0A5E, 7),
    "CEF": (0x32132A19, 7),
    "MATE": (0x33132A19, 7),
    "GI": (0x0D00B154, 6),
}
TERMS = 8
CHIP_I = 1000
CHIP_Q = -700


def golay_pair(word, log2):
    """Ga, Gb from the generator recursion of the vector word."""
    size = 1 << log2
    a = np.zeros(size, dtype=np.int64)
    b = np.zeros(size, dtype=np.int64)
    a[0] = b[0] = 1
    for k in range(log2):
        delay = 1 << ((word >> (3 * k)) & 7)
        weight = 1 - 2 * ((word >> (24 + k)) & 1)
        b_delayed = np.roll(b, delay)
        a, b = weight * a + b_delayed, weight * a - b_delayed
    return a, b


def correlate(seq, r):
    """X[n] = sum_m seq[m] r[n-N+1+m], zero before the first sample."""
    size = len(seq)
    padded = np.concatenate([np.zeros(size - 1, dtype=np.int64), r])
    return np.array([np.dot(seq, padded[n:n + size]) for n in range(len(r))])


def random_word(rng, log2):
    exponents = list(rng.permutation(log2)) + list(rng.integers(0, 8, 8 - log2))
    word = sum(int(e) << (3 * k) for k, e in enumerate(exponents))
    return word | (int(rng.integers(0, 256)) << 24)


def cef_field(word, log2):
    a, b = golay_pair(word, log2)
    return np.concatenate([-a, -b, -a, b, -a, -b, a, -b, -a, -b])


def to_hex(value, bits):
    return format(int(value) & ((1 << bits) - 1), "0{}x".format((bits + 3) // 4))


class Writer:
    def __init__(self, rng):
        self.rng = rng
        self.cases = []
        self.stim = []
        self.expect = []
        self.checks = []

    def add_case(self, word, log2, r_i, r_q, bubble, rows=()):
        samples = len(r_i)
        pad = (-samples) % LANES
        r_i = np.concatenate([r_i, self.rng.integers(-2048, 2048, pad)])
        r_q = np.concatenate([r_q, self.rng.integers(-2048, 2048, pad)])
        a, b = golay_pair(word, log2)
        xa_i, xa_q = correlate(a, r_i), correlate(a, r_q)
        xb_i, xb_q = correlate(b, r_i), correlate(b, r_q)
        beats = len(r_i) // LANES
        cycles = 0
        for beat in range(beats):
            while self.rng.random() < bubble:
                self.stim.append("0" + "0" * 48)
                cycles += 1
            data = 0
            lanes = 0
            for lane in range(LANES):
                n = beat * LANES + lane
                data |= (int(r_i[n]) & 0xFFF) << (24 * lane)
                data |= (int(r_q[n]) & 0xFFF) << (24 * lane + 12)
                xc = (
                    (int(xa_i[n]) & 0xFFFFF)
                    | ((int(xa_q[n]) & 0xFFFFF) << 20)
                    | ((int(xb_i[n]) & 0xFFFFF) << 40)
                    | ((int(xb_q[n]) & 0xFFFFF) << 60)
                )
                lanes |= xc << (80 * lane)
            self.stim.append("1" + to_hex(data, 192))
            self.expect.append(to_hex(lanes, 640))
            cycles += 1
        tag_base = int(self.rng.integers(0, 1 << 32))
        for row in rows:
            self.checks.append(row)
        info = (
            word
            | (log2 << 32)
            | (cycles << 48)
            | (beats << 64)
            | (tag_base << 80)
            | (len(rows) << 112)
        )
        self.cases.append(to_hex(info, 128))

    def write(self, out_dir):
        os.makedirs(out_dir, exist_ok=True)
        for name, lines in (
            ("cases", self.cases),
            ("stim", self.stim),
            ("expect", self.expect),
            ("checks", self.checks),
        ):
            with open(os.path.join(out_dir, name + ".hex"), "w") as handle:
                handle.write("\n".join(lines) + "\n")
        with open(os.path.join(out_dir, "count.hex"), "w") as handle:
            handle.write(to_hex(len(self.cases), 32) + "\n")


def check_row(expected_i, expected_q, terms):
    """terms: list of (negate, use_xb, sample offset)."""
    assert len(terms) <= TERMS
    bits = 0
    for slot, (negate, use_xb, offset) in enumerate(terms):
        bits |= ((1 << 19) | (negate << 18) | (use_xb << 17) | offset) << (20 * slot)
    return to_hex(expected_q, 32) + to_hex(expected_i, 32) + to_hex(bits, 20 * TERMS)


def pair_case(writer, word, source_word, log2, own):
    """Ga, a gap, Gb of source_word: sum of the pair correlations is 2N delta or zero."""
    size = 1 << log2
    a, b = golay_pair(source_word, log2)
    zeros = np.zeros(size, dtype=np.int64)
    chips = np.concatenate([zeros, a, zeros, b, zeros])
    start_a, start_b = size, 3 * size
    rows = []
    for lag in range(-(size - 1), size):
        peak = 2 * size if (own and lag == 0) else 0
        terms = [
            (0, 0, start_a + size - 1 + lag),
            (0, 1, start_b + size - 1 + lag),
        ]
        rows.append(check_row(peak * CHIP_I, peak * CHIP_Q, terms))
    writer.add_case(word, log2, CHIP_I * chips, CHIP_Q * chips, 0.2, rows)


def uv_case(writer, word, source_word, log2, own):
    """Prefix, U, V, postfix amid random samples: C(tau) = 8N delta or zero for |tau| <= N."""
    size = 1 << log2
    rng = writer.rng
    lead = 2 * size + 3
    field = cef_field(source_word, log2)
    tail = size + 5
    r_i = np.concatenate(
        [rng.integers(-1000, 1000, lead), CHIP_I * field, rng.integers(-1000, 1000, tail)]
    )
    r_q = np.concatenate(
        [rng.integers(-1000, 1000, lead), CHIP_Q * field, rng.integers(-1000, 1000, tail)]
    )
    signs_u = [(1, 1), (1, 0), (0, 1), (1, 0)]  # (negate, use_xb) for e_0..e_3
    signs_v = [(1, 1), (0, 0), (1, 1), (1, 0)]
    rows = []
    for tau in range(-size, size + 1):
        terms = []
        for j in range(4):
            negate, use_xb = signs_u[j]
            terms.append((negate, use_xb, lead + size * (2 + j) - 1 + tau))
        for j in range(4):
            negate, use_xb = signs_v[j]
            terms.append((negate, use_xb, lead + size * (6 + j) - 1 + tau))
        peak = 8 * size if (own and tau == 0) else 0
        rows.append(check_row(peak * CHIP_I, peak * CHIP_Q, terms))
    writer.add_case(word, log2, r_i, r_q, 0.15, rows)


def main():
    out_dir = sys.argv[1]
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    rng = np.random.default_rng(seed)
    writer = Writer(rng)

    # random input against the direct correlation
    for log2 in (5, 6, 7, 8):
        size = 1 << log2
        for variant in range(3):
            word = random_word(rng, log2)
            samples = size + 64 * LANES
            r_i = rng.integers(-2048, 2048, samples)
            r_q = rng.integers(-2048, 2048, samples)
            if variant == 1:
                # full-scale runs reach the edge of the 20-bit range
                a, _ = golay_pair(word, log2)
                r_i[: 2 * size] = np.where(np.tile(a, 2) > 0, 2047, -2048)
                r_q[: 2 * size] = np.where(np.tile(a, 2) > 0, -2048, 2047)
            bubble = (0.0, 0.3, 0.6)[variant]
            writer.add_case(word, log2, r_i, r_q, bubble)

    for name, (word, log2) in DEFAULT_WORDS.items():
        samples = (1 << log2) + 32 * LANES
        writer.add_case(
            word, log2, rng.integers(-2048, 2048, samples), rng.integers(-2048, 2048, samples), 0.25
        )

    # noiseless invariants
    for log2 in (5, 6, 7, 8):
        word = random_word(rng, log2)
        mate = word ^ (1 << 24)
        pair_case(writer, word, word, log2, True)
        pair_case(writer, word, mate, log2, False)
        uv_case(writer, word, word, log2, True)
        uv_case(writer, mate, word, log2, False)
    cef, log2 = DEFAULT_WORDS["CEF"]
    mate, _ = DEFAULT_WORDS["MATE"]
    for word, source, own in ((cef, cef, True), (mate, cef, False), (cef, mate, False), (mate, mate, True)):
        uv_case(writer, word, source, log2, own)
        pair_case(writer, word, source, log2, own)

    writer.write(out_dir)


if __name__ == "__main__":
    main()
