#!/usr/bin/env python3
import math
import os
import sys

import numpy as np

LANES = 8
CTX_W = 592
NVAR_W = 24
REC_ERROR = 96
GAIN_FRAC = 12
MID_FRAC = 2
LATENCY = 14
MIN_LAST_GAP = 5
SAFE_GAP = 24
BUILDS = (("small", 2, 2, False, 140), ("large", 4, 4, False, 110), ("bypass", 2, 2, True, 40))
LENGTHS = (1, 2, 3, 5, 7, 8, 9, 15, 16, 17, 24, 31, 33, 40, 48, 56, 63, 64)
SELF_CHECK_CIRS = 20000


# FIXED-POINT MODEL

def power_index(power):
    power = int(power)
    if power == 0:
        return 0
    lead = power.bit_length() - 1
    half = (power >> (lead - 1)) & 1 if lead > 0 else 0
    return min(63, 2 * lead + half + 1)


def table_gain(count):
    if count < 2:
        return 0
    return int(np.floor(2.0 * np.log(count) / np.sqrt(np.log(2.0)) * 2 ** GAIN_FRAC + 0.5))


def threshold(median_bin, gain):
    if median_bin == 0:
        return 0
    lead, half = divmod(median_bin - 1, 2)
    value = ((5 + 2 * half) * gain << lead) >> (GAIN_FRAC + MID_FRAC)
    return min(value, 2 ** 32 - 1)


def lower_median(values):
    ordered = np.sort(np.asarray(values, dtype=np.int64))
    return int(ordered[(len(ordered) - 1) // 2])


def denoise(powers):
    """Sorted-rank form of the two-stage threshold; powers holds the L_CIR taps."""
    median1 = power_index(lower_median(powers))
    lambda1 = threshold(median1, table_gain(len(powers)))
    edge1 = power_index(lambda1)
    noise = [p for p in powers if power_index(p) <= edge1]
    median2 = power_index(lower_median(noise) if noise else int(np.min(powers)))
    lambda2 = threshold(median2, table_gain(len(noise)))
    return {"median1": median1, "lambda1": lambda1, "edge1": edge1,
            "noise": len(noise), "median2": median2, "lambda2": lambda2}


def counted_bin(indices, rank):
    cumulative = np.cumsum(np.bincount(indices, minlength=64))
    return int(np.argmax(cumulative > rank))


def self_check(rng):
    """Counted rank against sorted rank on random CIRs, before any vector is written."""
    for _ in range(SELF_CHECK_CIRS):
        length = int(rng.integers(1, 65))
        taps = random_cir(rng, length)
        powers = [int(i) * int(i) + int(q) * int(q) for i, q in taps]
        indices = np.array([power_index(p) for p in powers])
        rank = (length - 1) // 2
        sorted_bin = power_index(int(np.sort(np.array(powers, dtype=np.int64))[rank]))
        assert counted_bin(indices, rank) == sorted_bin, (powers, rank)


# STIMULUS

def random_cir(rng, length):
    kind = rng.choice(["sparse", "sparse", "sparse", "zero", "flat", "small", "uniform", "extreme"])
    taps = np.zeros((length, 2), np.int64)
    if kind == "zero":
        return taps
    if kind == "flat":
        taps[:, 0] = int(rng.integers(-3000, 3000))
        taps[:, 1] = int(rng.integers(-3000, 3000))
        return taps
    if kind == "uniform":
        return rng.integers(-32768, 32768, size=(length, 2))
    if kind == "extreme":
        taps[:, :] = rng.choice([-32768, 32767, 0, 1, -1, 2, 3], size=(length, 2))
        return taps
    sigma = 0.4 if kind == "small" else float(np.exp(rng.uniform(np.log(0.5), np.log(3000.0))))
    noise = rng.normal(0.0, sigma / np.sqrt(2.0), size=(length, 2))
    for _ in range(int(rng.integers(0, 7))):
        position = int(rng.integers(0, length))
        amplitude = float(np.exp(rng.uniform(np.log(20.0), np.log(30000.0))))
        angle = rng.uniform(0.0, 2.0 * np.pi)
        noise[position, 0] += amplitude * np.cos(angle)
        noise[position, 1] += amplitude * np.sin(angle)
    return np.clip(np.round(noise), -32768, 32767).astype(np.int64)


def pack_taps(taps):
    """taps[cir][lane] = (I, Q) for one beat, CIR i lane j at bits 32(8i+j)."""
    word = 0
    for cir, lanes in enumerate(taps):
        for lane, (i, q) in enumerate(lanes):
            tap = ((int(q) & 0xFFFF) << 16) | (int(i) & 0xFFFF)
            word |= tap << (32 * (LANES * cir + lane))
    return word


def random_ctx(rng, error):
    ctx = int.from_bytes(rng.bytes(CTX_W // 8), "little")
    ctx &= ~(0xFF << REC_ERROR)
    return ctx | (error << REC_ERROR)


def random_bits(rng, width):
    return int.from_bytes(rng.bytes((width + 7) // 8), "little") & ((1 << width) - 1)


def hexline(value, width):
    return f"{value:0{(width + 3) // 4}x}"


def build(rng, name, num_chains, num_streams, bypass, bursts):
    cirs = num_chains * num_streams
    taps_w = cirs * LANES * 32
    nvar_w = num_chains * NVAR_W
    cycles = []
    expected = []
    ranks = []
    last_good = -1000

    def idle(count):
        for _ in range(count):
            cycles.append((0, 0, 0, int(rng.integers(0, 128)), 0, 0, 0))

    def error_beat(checked):
        ctx = random_ctx(rng, int(rng.integers(1, 9)))
        nvar = random_bits(rng, nvar_w)
        taps = random_bits(rng, taps_w) if checked else 0
        cycles.append((1, 1, 1, int(rng.integers(0, 128)), taps, nvar, ctx))
        expected.append((1, 1, 0, taps, nvar, ctx))

    idle(4)
    for burst in range(bursts):
        tight = burst % 9 == 8
        before = int(rng.integers(0, 3)) if rng.random() < 0.3 else 0
        for _ in range(before):
            error_beat(rng.random() < 0.5)
        length = int(rng.choice(LENGTHS)) if rng.random() < 0.6 else int(rng.integers(1, 65))
        beats = (length + LANES - 1) // LANES
        if tight:
            length = int(rng.integers(1, 9))
            beats = 1
        gap = (MIN_LAST_GAP if tight else SAFE_GAP) - (len(cycles) + beats - 1 - last_good)
        idle(max(0, gap))
        channel = [random_cir(rng, length) for _ in range(cirs)]
        padded = np.zeros((cirs, beats * LANES, 2), np.int64)
        for cir in range(cirs):
            padded[cir, :length] = channel[cir]
        ctx = random_ctx(rng, 0)
        nvar = random_bits(rng, nvar_w)
        results = []
        for cir in range(cirs):
            powers = [int(i) * int(i) + int(q) * int(q) for i, q in channel[cir]]
            results.append(denoise(powers))
            ranks.append(results[-1])
        kept = padded.copy()
        for cir in range(cirs):
            power = kept[cir, :, 0] ** 2 + kept[cir, :, 1] ** 2
            limit = 0 if bypass else results[cir]["lambda2"]
            kept[cir, power <= limit] = 0
        for beat in range(beats):
            lanes = slice(LANES * beat, LANES * beat + LANES)
            first, last = int(beat == 0), int(beat == beats - 1)
            cycles.append((1, first, last, length, pack_taps(padded[:, lanes]),
                           nvar if first else 0, ctx if first else 0))
            expected.append((first, last, int(first and not tight), pack_taps(kept[:, lanes]),
                             nvar if first else 0, ctx if first else 0))
        last_good = len(cycles) - 1
        after = int(rng.integers(1, 4)) if rng.random() < 0.3 else 0
        for _ in range(after):
            error_beat(rng.random() < 0.5)
        if rng.random() < 0.5:
            idle(int(rng.integers(0, 12)))
    idle(8)
    return cycles, expected, ranks, taps_w, nvar_w


def write(out_dir, name, cycles, expected, ranks, taps_w, nvar_w):
    def dump(suffix, rows):
        with open(os.path.join(out_dir, f"{name}_{suffix}.hex"), "w") as handle:
            handle.write("\n".join(rows) + "\n")

    goods = len(ranks)
    dump("count", [hexline(len(cycles), 32), hexline(len(expected), 32), hexline(goods, 32)])
    dump("in_ctl", [hexline(v | f << 1 | l << 2 | n << 3, 32) for v, f, l, n, *_ in cycles])
    dump("in_taps", [hexline(row[4], taps_w) for row in cycles])
    dump("in_nvar", [hexline(row[5], nvar_w) for row in cycles])
    dump("in_ctx", [hexline(row[6], CTX_W) for row in cycles])
    dump("exp_ctl", [hexline(f | l << 1 | c << 2, 32) for f, l, c, *_ in expected])
    dump("exp_taps", [hexline(row[3], taps_w) for row in expected])
    dump("exp_nvar", [hexline(row[4], nvar_w) for row in expected])
    dump("exp_ctx", [hexline(row[5], CTX_W) for row in expected])
    dump("exp_rank", [hexline(r["median1"] | r["edge1"] << 8 | r["noise"] << 16 | r["median2"] << 24
                              | r["lambda1"] << 32 | r["lambda2"] << 64, 96) for r in ranks])


def main():
    out_dir = sys.argv[1] if len(sys.argv) > 1 else "build/dn/vec"
    os.makedirs(out_dir, exist_ok=True)
    rng = np.random.default_rng(20260)
    assert table_gain(64) == int(math.floor(2 * math.log(64) * math.sqrt(2 / math.log(4)) * 4096 + 0.5))
    self_check(rng)
    for name, num_chains, num_streams, bypass, bursts in BUILDS:
        rows = build(rng, name, num_chains, num_streams, bypass, bursts)
        write(out_dir, name, *rows)
        print(f"{name}: {len(rows[0])} cycles, {len(rows[1])} output beats, "
              f"{len(rows[2])} CIRs")
    print(f"counted rank equals sorted rank on {SELF_CHECK_CIRS} random CIRs")


if __name__ == "__main__":
    main()
