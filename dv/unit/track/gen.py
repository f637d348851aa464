#!/usr/bin/env python3
"""Block starts and expected band-edge factors for the tracker factor unit test."""
import math
import os
import sys

import numpy as np

BUILDS = (("small", 2), ("large", 4))
WORDS = 64
EDGE_FIRST = 205
ROLL_OFF = 0.2
RATIO_ONE = 1 << 15
TABLE_ONE = 1 << 15
POWER_FLOOR = 1.0 / 64.0
Q_FRAC = 12
REF_FRAC = 20
HALF_SAMPLE = 1 << 15


# SPEC FORMULAS

def bitrev6(value):
    return int(format(value, "06b")[::-1], 2)


def pulse(freq):
    low = (1.0 - ROLL_OFF) / 2.0
    if freq <= low:
        return 1.0
    if freq <= 1.0 - low:
        return 0.5 * (1.0 + math.cos(math.pi / ROLL_OFF * (freq - low)))
    return 0.0


def ratio(bin_abs):
    """R(k) in UQ1.15."""
    return int(math.floor(pulse(1.0 - bin_abs / 512.0) / pulse(bin_abs / 512.0) * RATIO_ONE + 0.5))


def quarter(index):
    return int(math.floor(32767 * math.sin(math.pi / 2 * (index + 0.5) / 256) + 0.5))


def table(phase):
    """Cosine and sine of the NCO's quarter-wave table at a 10-bit phase."""
    quadrant, index = phase >> 8, phase & 255
    direct, mirror = quarter(index), quarter(255 - index)
    return {0: (mirror, direct), 1: (-direct, mirror), 2: (-mirror, -direct),
            3: (direct, -mirror)}[quadrant]


def lane_bins(word):
    """(edge, |k_s|, sign) of lanes 1 and 6 of a W memory word."""
    reversed_word = bitrev6(word)
    lane1 = 256 - reversed_word
    lane6 = 192 + reversed_word
    return [(lane1 >= EDGE_FIRST, lane1, -1), (lane6 >= EDGE_FIRST, lane6, 1)]


def factor(psi, delay, bin_abs, sign, edge):
    """q = (1 + R e(psi + d)) inv(1 + R e(psi)) with e from the table, and its bound."""
    if not edge:
        return 1.0 + 0.0j, 0.0
    r = ratio(bin_abs) / RATIO_ONE
    turned = (psi + 4 * delay) & 0xFFFF
    cos_s, sin_s = table(psi >> 6)
    cos_n, sin_n = table(turned >> 6)
    e_start = complex(cos_s, sign * sin_s) / TABLE_ONE
    e_block = complex(cos_n, sign * sin_n) / TABLE_ONE
    z_start = 1.0 + r * e_start
    z_block = 1.0 + r * e_block
    power = abs(z_start) ** 2
    # Bound of the fixed-point error: both terms rounded to Q2.15 (half an LSB per part),
    # the reciprocal within one LSB of a 16-bit mantissa and the rounding to Q5.12.
    rounding = math.sqrt(2.0) * 2.0 ** -16
    if power >= POWER_FLOOR:
        q = z_block / z_start
        term = rounding * (1.0 + abs(q)) / abs(z_start) * 1.05
    else:
        q = z_block * np.conj(z_start) / POWER_FLOOR
        term = rounding * (abs(z_start) + abs(z_block)) / POWER_FLOOR * 1.05
    bound = term + abs(q) * 2.0 ** -15 + math.sqrt(2.0) * 2.0 ** -(Q_FRAC + 1) + 2.0 ** -18
    return q, bound


# STIMULUS

def draw_blocks(rng, chains):
    blocks = []
    specials = [
        ([0] * chains, 0),
        ([HALF_SAMPLE] * chains, 0),
        ([HALF_SAMPLE] * chains, 8192),
        ([0x2000 * c for c in range(chains)], -8192),
        ([0x7FC0 + 64 * c for c in range(chains)], 3000),
        ([0xFFFF - c for c in range(chains)], 16383),
        ([0x1234 * (c + 1) & 0xFFFF for c in range(chains)], -16384),
        ([0x8000 - 0x0400 * c for c in range(chains)], 0x7FFF),
    ]
    for phases, delay in specials:
        blocks.append((phases, delay & 0xFFFF))
    for _ in range(24):
        phases = [int(value) for value in rng.integers(0, 1 << 16, chains)]
        delay = int(rng.integers(-(1 << 15), 1 << 15)) & 0xFFFF
        blocks.append((phases, delay))
    return blocks


def signed16(value):
    return value - (1 << 16) if value & 0x8000 else value


def build(rng, name, chains, out_dir):
    blocks = draw_blocks(rng, chains)
    starts = []
    expected = []
    bounds = []
    cycle = 10
    worst = 0.0
    for index, (phases, delay) in enumerate(blocks):
        starts.append((cycle, phases, delay))
        # Blocks come 64 cycles apart, with a gap now and then
        cycle += 64 + (int(rng.integers(1, 40)) if index % 3 == 2 else 0)
        for word in range(WORDS):
            bins = lane_bins(word)
            value = 0
            bound_value = 0
            for chain in range(chains):
                for lane, (edge, bin_abs, sign) in enumerate(bins):
                    q, bound = factor(phases[chain], signed16(delay), bin_abs, sign, edge)
                    worst = max(worst, abs(q))
                    slot = chain * 2 + lane
                    re = int(round(q.real * 2 ** REF_FRAC))
                    im = int(round(q.imag * 2 ** REF_FRAC))
                    value |= ((re & 0xFFFFFFFF) | (im & 0xFFFFFFFF) << 32) << (64 * slot)
                    bound_value |= int(math.ceil(bound * 2 ** REF_FRAC)) << (32 * slot)
            edges = int(bins[0][0]) | int(bins[1][0]) << 1
            expected.append(value | edges << (64 * 2 * chains))
            bounds.append(bound_value)
    with open(os.path.join(out_dir, f"{name}_start.hex"), "w") as handle:
        for cycle_at, phases, delay in starts:
            word = cycle_at | delay << 32
            for chain, phase in enumerate(phases):
                word |= phase << (48 + 16 * chain)
            handle.write(f"{word:0{(48 + 16 * chains + 3) // 4}x}\n")
    with open(os.path.join(out_dir, f"{name}_expect.hex"), "w") as handle:
        for value in expected:
            handle.write(f"{value:0{(128 * chains + 2 + 3) // 4}x}\n")
    with open(os.path.join(out_dir, f"{name}_bound.hex"), "w") as handle:
        for value in bounds:
            handle.write(f"{value:0{(64 * chains + 3) // 4}x}\n")
    with open(os.path.join(out_dir, f"{name}_count.hex"), "w") as handle:
        handle.write(f"{len(starts):08x}\n")
    print(f"{name}: {len(starts)} blocks, largest |q| {worst:.3f}")


def main():
    out_dir = sys.argv[1]
    os.makedirs(out_dir, exist_ok=True)
    rng = np.random.default_rng(2024)
    assert ratio(256) == RATIO_ONE and ratio(EDGE_FIRST) == 0
    edge_bins = sum(int(edge) for word in range(WORDS) for edge, _, _ in lane_bins(word))
    assert edge_bins == 103, edge_bins
    for name, chains in BUILDS:
        build(rng, name, chains, out_dir)


if __name__ == "__main__":
    main()
