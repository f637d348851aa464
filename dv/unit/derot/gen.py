import math
import os
import sys

import numpy as np

LANES = 8
PHASE_BITS = 24
TABLE_BITS = 8
AMPLITUDE = 32767
CYCLES = 6000


def quarter_table():
    return [
        int(math.floor(AMPLITUDE * math.sin(math.pi / 2 * (k + 0.5) / (1 << TABLE_BITS)) + 0.5))
        for k in range(1 << TABLE_BITS)
    ]


def cos_sin(phase, table):
    """Cosine and sine of 2 pi (p + 0.5) / 1024, p the top ten phase bits."""
    top = phase >> (PHASE_BITS - TABLE_BITS - 2)
    quadrant, index = top >> TABLE_BITS, top & ((1 << TABLE_BITS) - 1)
    direct, mirror = table[index], table[(1 << TABLE_BITS) - 1 - index]
    return {
        0: (mirror, direct),
        1: (-direct, mirror),
        2: (-mirror, -direct),
        3: (direct, -mirror),
    }[quadrant]


def saturate(value):
    return max(-2048, min(2047, value))


def rotate(sample_i, sample_q, cosine, sine):
    half = 1 << 14
    out_i = (sample_i * cosine + sample_q * sine + half) >> 15
    out_q = (sample_q * cosine - sample_i * sine + half) >> 15
    return saturate(out_i), saturate(out_q)


def to_hex(value, bits):
    return format(int(value) & ((1 << bits) - 1), "0{}x".format((bits + 3) // 4))


def main():
    out_dir = sys.argv[1]
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    rng = np.random.default_rng(seed)
    table = quarter_table()

    tag = int(rng.integers(0, 1 << 32))
    tag_base = tag
    accum = 0
    freq = 0
    align = 0
    previous = None
    stim = []
    expect = []

    for cycle in range(CYCLES):
        valid = rng.random() < (0.95 if cycle < CYCLES // 2 else 0.6)
        freq_load = rng.random() < 0.01
        phase_clear = rng.random() < 0.005
        align_load = rng.random() < 0.01
        new_freq = int(rng.choice([rng.integers(-(1 << 23), 1 << 23), rng.integers(-4000, 4000)]))
        if rng.random() < 0.05:
            new_freq = int(rng.choice([-(1 << 23), (1 << 23) - 1, 0, 1, -1]))
        new_align = int(rng.integers(0, LANES))
        if rng.random() < 0.2:
            amplitude = 2048
        else:
            amplitude = int(rng.integers(1, 2049))
        data_i = rng.integers(-amplitude, amplitude, LANES)
        data_q = rng.integers(-amplitude, amplitude, LANES)

        data = 0
        for lane in range(LANES):
            data |= (int(data_i[lane]) & 0xFFF) << (24 * lane)
            data |= (int(data_q[lane]) & 0xFFF) << (24 * lane + 12)
        flags = int(valid) | (int(freq_load) << 1) | (int(phase_clear) << 2) | (int(align_load) << 3)
        word = (flags << 220) | (new_align << 216) | ((new_freq & 0xFFFFFF) << 192) | data
        stim.append(to_hex(word, 224))

        # reference model, controls apply to the beat of the same cycle
        if freq_load:
            freq = new_freq & 0xFFFFFF
        if align_load:
            align = new_align
        if phase_clear:
            accum = 0
        if not valid:
            continue
        rotated = []
        for lane in range(LANES):
            phase = (accum + lane * freq) & 0xFFFFFF
            cosine, sine = cos_sin(phase, table)
            rotated.append(rotate(int(data_i[lane]), int(data_q[lane]), cosine, sine))
        accum = (accum + LANES * freq) & 0xFFFFFF

        shift = (align - tag) & (LANES - 1)
        offset = shift if shift else LANES
        window = (previous if previous is not None else [(0, 0)] * LANES) + rotated
        out = window[offset:offset + LANES]
        mask = 0
        out_data = 0
        for lane in range(LANES):
            if previous is not None or offset + lane >= LANES:
                mask |= 1 << lane
            out_data |= (out[lane][0] & 0xFFF) << (24 * lane)
            out_data |= (out[lane][1] & 0xFFF) << (24 * lane + 12)
        out_tag = (tag - LANES + offset) & 0xFFFFFFFF
        expect.append(to_hex((mask << 224) | (out_tag << 192) | out_data, 232))
        previous = rotated
        tag = (tag + LANES) & 0xFFFFFFFF

    os.makedirs(out_dir, exist_ok=True)
    with open(os.path.join(out_dir, "stim.hex"), "w") as handle:
        handle.write("\n".join(stim) + "\n")
    with open(os.path.join(out_dir, "expect.hex"), "w") as handle:
        handle.write("\n".join(expect) + "\n")
    with open(os.path.join(out_dir, "count.hex"), "w") as handle:
        handle.write("{}\n{}\n{}\n".format(to_hex(len(stim), 32), to_hex(len(expect), 32), to_hex(tag_base, 32)))


if __name__ == "__main__":
    main()
