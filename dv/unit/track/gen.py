#!/usr/bin/env python3
"""Block starts and expected band-edge factors for the tracker factor unit test, and frames,
channels, block issues and NumPy MMSE weights for the per-block band-edge weight test."""
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import agc_rx  # noqa: E402
import gen_update  # noqa: E402
import gen_rsqrt_seed  # noqa: E402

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


def drift_gain(psi, bin_abs, sign, edge):
    """R^2 |inv(1 + R e(psi))|^2 with e from the table, zero outside the band edge."""
    if not edge:
        return 0.0
    r = ratio(bin_abs) / RATIO_ONE
    cos_s, sin_s = table(psi >> 6)
    z_start = 1.0 + r * complex(cos_s, sign * sin_s) / TABLE_ONE
    power = abs(z_start) ** 2
    return r * r * power / max(power, POWER_FLOOR) ** 2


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


# PER-BLOCK BAND-EDGE WEIGHTS

LANES = 8
BIN_W = 18
FIELD_W = 40                 # expected weight parts, 2^-16 of 2^12 W
EXPECT_FRAC = 16
CELL_RELATIVE = 2.0 ** -10   # weight cell rounding against the largest weight of a bin
H_LEAD = 26                  # frame start to the first H beat
BLOCK0_LAG = {2: 1, 4: 256}  # frame start to block 0's issue
FRAME_GAP = 66               # last issue of a frame to the next frame start
EDGE_LANES = (1, 6)


def bitrev9(value):
    return int(format(value, "09b")[::-1], 2)


def draw_channel(rng, chains, scale, cross=50):
    """H_q of every chain and stream at the 512 bins, from taps of a sparse channel."""
    taps = np.zeros((chains, chains, 64), dtype=complex)
    for chain in range(chains):
        for stream in range(chains):
            gain = 150 if chain == stream else cross
            taps[chain, stream, 12] = gain * np.exp(2j * np.pi * rng.random())
            for _ in range(3):
                lag = int(rng.integers(0, 40))
                taps[chain, stream, lag] += 25 * (rng.normal() + 1j * rng.normal())
    spectrum = np.fft.fft(np.round(8 * scale * taps), 512, axis=2)
    return np.round(spectrum.real) + 1j * np.round(spectrum.imag)   # chain, stream, k


def mmse(channel, sigma2):
    gram = channel.conj().T @ channel + sigma2 * np.eye(channel.shape[1])
    return np.linalg.solve(gram, channel.conj().T), gram


def scale_bound(scale):
    """Bound of the RTL's D: 2^-12 of it for the truncations of A and of the scale's
    floats, whose relative error of v / sigma^2 stays below 2^-12 and moves D by half of
    it, and 2^-16 for the Newton step and the rounding to UQ1.16."""
    return 2.0 ** -12 * scale + 2.0 ** -16


def lead(value):
    return max(int(value), 1).bit_length() - 1


def lane_raise(scale, q, dq, h_q, nvar):
    """Least m the RTL can take for a lane: for every chain at most 30 less the sum of the
    leading ones of D and of the larger part of q, and 40 less that sum and the leading one
    of the larger part of the row of H_0, within the noise field's headroom, and 0 where D
    is one. The leads are taken at the top of D's and q's bounds."""
    if np.all(scale >= 1.0 - 2.0 ** -15):
        return 0
    sums = []
    for chain in range(len(scale)):
        d_top = min((scale[chain] + scale_bound(scale[chain])) * 2 ** 16, 2 ** 16)
        q_top = (max(abs(q[chain].real), abs(q[chain].imag)) + dq[chain]) * 2 ** Q_FRAC + 1
        h_top = np.max(np.maximum(np.abs(h_q[chain].real), np.abs(h_q[chain].imag)))
        sums.append(min(30 - lead(d_top) - lead(q_top), 40 - lead(d_top) - lead(q_top) - lead(h_top)))
    return max(0, min(min(sums), 15, (23 - lead(nvar)) >> 1))


def edge_weights(h_q, sigma2, q, dq, gain, drift, nvar):
    """2^12 W of one bin for H_b = q H_0 (rows per chain) with the drift noise
    v_c = sin^2(pi r) / 3 gain_c sum_s |H_0|^2 of every chain, and the bound of the RTL's
    error. The RTL scales row c of H_b by D_c = (1 + v_c / sigma^2)^-1/2, runs the cell and
    scales column c of its weights W_u by D_c. The factor's error, the scale's error, the
    rounding of D q and of H_b are carried through the first-order change of W_u in every
    entry's real and imaginary direction, and the scale's error and the roundings of the
    cell and the column scaling are added. A lane whose rows are raised by 2^m rounds H_b
    at 2^-m of the unscaled rows."""
    channel = q[:, None] * h_q / 8.0
    spread = math.sin(math.pi * drift) ** 2 / 3.0 * gain * np.sum(np.abs(h_q / 8.0) ** 2, axis=1)
    scale = (1.0 + spread / sigma2) ** -0.5
    scaled = scale[:, None] * channel
    unscaled, gram = mmse(scaled, sigma2)
    weights = unscaled * scale[None, :]
    adjoint = (channel / (sigma2 + spread)[:, None]).conj().T
    direct = np.linalg.solve(adjoint @ channel + np.eye(channel.shape[1]), adjoint)
    assert np.allclose(direct, weights, rtol=1e-9, atol=1e-12 * np.max(np.abs(weights)))
    scale_error = scale_bound(scale)
    rows = 2.0 ** -lane_raise(scale, q, dq, h_q, nvar)
    inverse = np.linalg.inv(gram)
    chains, streams = channel.shape
    first_order = 0.0
    for chain in range(chains):
        factor_error = scale[chain] * dq[chain] + abs(q[chain]) * scale_error[chain] + math.sqrt(2.0) * 2.0 ** -13
        entry_error = factor_error * np.abs(h_q[chain]) / 8.0 + rows * math.sqrt(2.0) / 2.0 / 8.0
        for stream in range(streams):
            for step in (1.0, 1.0j):
                change = np.zeros_like(scaled)
                change[chain, stream] = step
                slope = inverse @ (change.conj().T - (change.conj().T @ scaled + scaled.conj().T @ change) @ unscaled)
                first_order += entry_error[stream] * np.linalg.norm(slope)
    largest = np.max(np.abs(unscaled))
    column = sum(scale_error[chain] * np.linalg.norm(unscaled[:, chain]) for chain in range(chains))
    rounding = (CELL_RELATIVE + 0.5 * math.sqrt(2.0 * chains * streams) * 2.0 ** -16) * largest
    bound = 2 ** 12 * (first_order + column + rounding) + 2.0 ** -6
    faults = {"no_drift_noise": 2 ** 12 * mmse(channel, sigma2)[0], "no_column_scaling": 2 ** 12 * unscaled}
    return 2 ** 12 * weights, bound, scale, faults


def build_edge(rng, name, chains, out_dir):
    streams = chains
    rounds = 2 if chains == 4 else 1
    engines = chains * streams // rounds
    frames = [
        # A weak channel under strong noise, where the cells' noise floor sets the exponent,
        # ahead of a frame with little noise: the last words of frame 1 must keep its noise.
        # The SCOs are -60 ppm, +60 ppm and the field's largest magnitudes.
        dict(nvar=(1 << 22) + 5, scale=0.25, rate=-16106, phases=[0x8000 - 0x180 * c for c in range(chains)],
             delays=[0, 0x2000, -0x1F00, 0x4000, 0x0100, int(rng.integers(-0x3000, 0x3000))]),
        dict(nvar=256 + 77, scale=1.0, rate=16106, phases=[int(v) for v in rng.integers(0, 1 << 16, chains)],
             delays=[int(v) for v in rng.integers(-0x4000, 0x4000, 4)] + [-0x2000]),
        dict(nvar=20000, scale=0.5, rate=-32768, phases=[0x6000 + 0x0900 * c for c in range(chains)],
             delays=[0x1000, -0x3000, int(rng.integers(-0x4000, 0x4000)), 0x3F00]),
        # Chains on both sides of half a sample, whose powers near Nyquist are floored,
        # with little noise and the largest positive SCO.
        dict(nvar=500, scale=1.0, rate=32767, phases=[(0x7F00 + 0x0100 * c) & 0xFFFF for c in range(chains)],
             delays=[0x2000]),
    ]
    frame_lines, h_lines, block_lines, expect_lines, bound_lines, scale_lines = [], [], [], [], [], []
    cycle = 20
    worst_frame = []
    stats = dict(edge=0, caught=0, checked=0, no_drift_noise=0, no_column_scaling=0)
    for index, frame in enumerate(frames):
        h_q = draw_channel(rng, chains, frame["scale"])
        sigma2 = frame["nvar"] / 64.0
        drift = frame["rate"] * 2.0 ** -19
        start = cycle
        phase_word = sum(p << (16 * c) for c, p in enumerate(frame["phases"]))
        frame_word = start | frame["nvar"] << 32 | (frame["rate"] & 0xFFFF) << 56 | phase_word << 72
        frame_lines.append(f"{frame_word:0{(72 + 16 * chains) // 4}x}")
        for round_index in range(rounds):
            for beat in range(64):
                word = 0
                for engine in range(engines):
                    entry = round_index * engines + engine
                    chain, stream = divmod(entry, streams)
                    for lane in range(LANES):
                        k = bitrev9(8 * beat + lane)
                        value = h_q[chain, stream, k]
                        part = (int(value.real) & 0x3FFFF) | (int(value.imag) & 0x3FFFF) << BIN_W
                        word |= part << (2 * BIN_W * (engine * LANES + lane))
                h_lines.append(f"{word:0{engines * LANES * 9}x}")
        issue = start + BLOCK0_LAG[chains]
        for block, delay in enumerate(frame["delays"]):
            if block:
                issue += 64 + (int(rng.integers(1, 30)) if block % 2 == 0 else 0)
            delay &= 0xFFFF
            block_lines.append(f"{issue | delay << 32 | index << 48:014x}")
            for word_index in range(WORDS):
                bins = lane_bins(word_index)
                line = 0
                bound_word = 0
                scale_word = 0
                for slot, (edge, bin_abs, sign) in enumerate(bins):
                    k = bitrev9(8 * word_index + EDGE_LANES[slot])
                    q = np.ones(chains, dtype=complex)
                    dq = np.zeros(chains)
                    gain = np.zeros(chains)
                    for chain in range(chains):
                        q[chain], dq[chain] = factor(frame["phases"][chain], signed16(delay), bin_abs, sign, edge)
                        gain[chain] = drift_gain(frame["phases"][chain], bin_abs, sign, edge)
                    target, bound, scale, faults = edge_weights(h_q[:, :, k], sigma2, q, dq, gain, drift,
                                                                frame["nvar"])
                    frame_target = 2 ** 12 * mmse(h_q[:, :, k] / 8.0, sigma2)[0]
                    if edge:
                        stats["edge"] += 1
                        miss = np.linalg.norm(frame_target - target)
                        stats["caught"] += int(miss > bound)
                        worst_frame.append(miss / bound)
                        for fault, weights in faults.items():
                            stats[fault] += int(np.linalg.norm(weights - target) > bound)
                    for chain in range(chains):
                        at = 40 * (2 * chain + slot)
                        expected = int(round(scale[chain] * 2 ** 20))
                        limit = int(math.ceil(scale_bound(scale[chain]) * 2 ** 20))
                        scale_word |= (expected | limit << 24 | int(edge) << 39) << at
                    for stream in range(streams):
                        for chain in range(chains):
                            value = target[stream, chain]
                            at = (slot * streams * chains + stream * chains + chain) * 2
                            for part, number in enumerate((value.real, value.imag)):
                                fixed = int(round(number * 2 ** EXPECT_FRAC)) & ((1 << FIELD_W) - 1)
                                line |= fixed << (FIELD_W * (at + part))
                    bound_word |= min(int(math.ceil(bound * 2 ** EXPECT_FRAC)), 0xFFFFFFFF) << (32 * slot)
                    stats["checked"] += 1
                edges = int(bins[0][0]) | int(bins[1][0]) << 1
                line |= edges << (FIELD_W * 4 * streams * chains)
                expect_lines.append(f"{line:0{(FIELD_W * 4 * streams * chains + 2 + 3) // 4}x}")
                bound_lines.append(f"{bound_word:016x}")
                scale_lines.append(f"{scale_word:0{80 * chains // 4}x}")
        cycle = issue + FRAME_GAP
    # Frame weights on the band edge must miss the bound in most of its lanes, so the test
    # fails when a block's own phase is not used.
    assert stats["caught"] >= stats["edge"] // 2, stats
    # So must the weights without the drift noise and those without the column scaling.
    # The drift noise moves the weights of a well-conditioned bin little, so fewer of its
    # lanes fail.
    assert stats["no_drift_noise"] >= 20 and stats["no_column_scaling"] >= stats["edge"] // 4, stats
    for suffix, lines in (("edge_frames", frame_lines), ("edge_h", h_lines), ("edge_blocks", block_lines),
                          ("edge_expect", expect_lines), ("edge_bound", bound_lines), ("edge_scale", scale_lines)):
        with open(os.path.join(out_dir, f"{name}_{suffix}.hex"), "w") as handle:
            handle.write("\n".join(lines) + "\n")
    with open(os.path.join(out_dir, f"{name}_edge_count.hex"), "w") as handle:
        handle.write(f"{len(frames):08x}\n{len(block_lines):08x}\n")
    print(f"{name}: {len(block_lines)} blocks of band-edge weights, frame weights miss the bound in "
          f"{stats['caught']} of {stats['edge']} band-edge lanes, median {np.median(worst_frame):.1f} times; "
          f"weights without the drift noise miss it in {stats['no_drift_noise']}, without the column "
          f"scaling in {stats['no_column_scaling']}")


# STARTING PHASE

START_VECTORS = 256
START_BOUND = 11          # 2^-16 sample: half a table step of the sine, truncations, rounding


def start_phase(read_phase, fracs, drift, rate):
    """psi of every chain in samples, from the model's fitted correction."""
    phases = []
    for frac in fracs:
        held = frac / 4096.0
        value = read_phase / 2.0 ** 28 + held - drift / 2.0 ** 28 + agc_rx.START_OFFSET + \
            agc_rx.START_BIAS * math.sin(2.0 * math.pi * held) - agc_rx.START_RATE_CHIPS * rate / 2.0 ** 28
        phases.append(value % 1.0)
    return phases


def build_start(rng, name, chains, out_dir):
    vectors = [(0, [0] * chains, 0, 0), ((1 << 28) - 1, [2047, -2048] * (chains // 2), 0, 16106),
               (1 << 27, [-1, 1] * (chains // 2), (1 << 29) - 1, -16106),
               (12345, [1024, -1024] * (chains // 2), -(1 << 29), 32767),
               (99999, [512, -512] * (chains // 2), 1 << 20, -32768)]
    while len(vectors) < START_VECTORS:
        vectors.append((int(rng.integers(0, 1 << 28)), [int(v) for v in rng.integers(-2048, 2048, chains)],
                        int(rng.integers(-(1 << 24), 1 << 24)), int(rng.integers(-16200, 16200))))
    lines = []
    missed = 0
    for read_phase, fracs, drift, rate in vectors:
        phases = start_phase(read_phase, fracs, drift, rate)
        plain = [(read_phase / 2.0 ** 28 + f / 4096.0 - drift / 2.0 ** 28) % 1.0 for f in fracs]
        missed += sum(int(abs((p - q + 0.5) % 1.0 - 0.5) * 2 ** 16 > START_BOUND) for p, q in zip(phases, plain))
        word = read_phase | (drift & 0x3FFFFFFF) << 28 | (rate & 0xFFFF) << 58
        for chain, frac in enumerate(fracs):
            word |= (frac & 0xFFFF) << (74 + 16 * chain)
        for chain, phase in enumerate(phases):
            word |= int(round(phase * 2 ** 20)) % (1 << 20) << (74 + 16 * chains + 20 * chain)
        lines.append(f"{word:0{(74 + 36 * chains + 3) // 4}x}")
    # Without the fitted correction the phase must miss the bound in most chains.
    assert missed >= START_VECTORS * chains * 9 // 10, missed
    with open(os.path.join(out_dir, f"{name}_start_phase.hex"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"{name}: {len(lines)} starting phases, the uncorrected phase misses the bound in "
          f"{missed} of {len(lines) * chains}")


def main():
    out_dir = sys.argv[1]
    os.makedirs(out_dir, exist_ok=True)
    rng = np.random.default_rng(2024)
    assert ratio(256) == RATIO_ONE and ratio(EDGE_FIRST) == 0
    edge_bins = sum(int(edge) for word in range(WORDS) for edge, _, _ in lane_bins(word))
    assert edge_bins == 103, edge_bins
    # The seed table in the RTL must be the generator's.
    rom = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..", "rtl",
                       "agc_fw_track_rsqrt_rom.v")
    with open(rom) as handle:
        assert handle.read() == gen_rsqrt_seed.rom_text(), "rtl/agc_fw_track_rsqrt_rom.v differs from its generator"
    for name, chains in BUILDS:
        build(rng, name, chains, out_dir)
    for name, chains in BUILDS:
        build_edge(np.random.default_rng(31 + chains), name, chains, out_dir)
    for name, chains in BUILDS:
        build_start(np.random.default_rng(51 + chains), name, chains, out_dir)
    fold = [ratio(bin_abs) for bin_abs in range(EDGE_FIRST, 257)]
    for name, chains in BUILDS:
        gen_update.build_update(np.random.default_rng(71 + chains), name, chains, out_dir, fold)


if __name__ == "__main__":
    main()
