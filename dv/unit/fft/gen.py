#!/usr/bin/env python3
"""Writes random blocks and NumPy transforms for the FFT engine testbench."""
import os
import sys

import numpy as np

LANES = 8
N = 512
BLOCKS = 12
RECIPS = 256
GAPS = [0, 0, 3, 0, 1, 37, 0, 64, 2, 0, 130, 0]


def bitrev9(value):
    return int(format(value, "09b")[::-1], 2)


ORDER = np.array([bitrev9(p) for p in range(N)])


def pack(values, width):
    """Packs complex values into beats of eight {Q, I} lanes, lane 0 lowest."""
    mask = (1 << width) - 1
    lines = []
    for beat in range(len(values) // LANES):
        word = 0
        for lane in range(LANES):
            value = values[beat * LANES + lane]
            re = int(value.real) & mask
            im = int(value.imag) & mask
            word |= (re | (im << width)) << (2 * width * lane)
        lines.append(f"{word:0{(16 * width + 3) // 4}x}")
    return lines


def saturate(values, width):
    top = (1 << (width - 1)) - 1
    re = np.clip(values.real, -top - 1, top)
    im = np.clip(values.imag, -top - 1, top)
    return re + 1j * im


def round_half_up(values):
    return np.floor(values.real + 0.5) + 1j * np.floor(values.imag + 0.5)


def random_block(rng, kind, width, span):
    top = (1 << (width - 1)) - 1
    block = np.zeros(N, dtype=complex)
    if kind == "uniform":
        block[:span] = rng.integers(-top - 1, top + 1, span) + 1j * rng.integers(-top - 1, top + 1, span)
    elif kind == "gauss":
        block[:span] = np.round(rng.normal(0, top / 4, span)) + 1j * np.round(rng.normal(0, top / 4, span))
    elif kind == "impulse":
        block[rng.integers(0, span)] = top + 1j * (-top - 1)
    elif kind == "tone":
        bin_index = rng.integers(0, N)
        block[:span] = np.round(top * 0.99 * np.exp(2j * np.pi * bin_index * np.arange(span) / N))
    elif kind == "max":
        block[:span] = top + 1j * top
    block.real = np.clip(block.real, -top - 1, top)
    block.imag = np.clip(block.imag, -top - 1, top)
    return block


# FIXED-POINT CIR TRANSFORM
GUARD = 3
TW_FRAC = 16
HALF_ROOT2 = 46341


def bitrev3(value):
    return ((value & 1) << 2) | (value & 2) | ((value >> 2) & 1)


def twiddle_word(exponent):
    """Table value of e^(-j 2 pi e / 512) scaled by 2^16, as the ROM holds it."""
    angle = 2 * np.pi * exponent / N
    return int(round(np.cos(angle) * (1 << TW_FRAC))), int(round(-np.sin(angle) * (1 << TW_FRAC)))


def rotate_twiddle(re, im, exponent):
    wr, wi = twiddle_word(exponent)
    half = 1 << (TW_FRAC - 1)
    return (re * wr - im * wi + half) >> TW_FRAC, (re * wi + im * wr + half) >> TW_FRAC


def rotate_w8(re, im, power):
    """Multiplies by e^(-j pi power / 4); odd powers are scaled by 46341 / 2^16 with rounding."""
    half = 1 << (TW_FRAC - 1)
    if power == 0:
        return re, im
    if power == 2:
        return im, -re
    if power == 1:
        u, v = re + im, im - re
    else:
        u, v = im - re, -(re + im)
    return (u * HALF_ROOT2 + half) >> TW_FRAC, (v * HALF_ROOT2 + half) >> TW_FRAC


def cir_fixed(block, out_w):
    """Radix-2^3 decimation in frequency over the 64 nonzero taps, in integers.

    The first three stages of the 512-point flow graph only copy the taps, so index
    i = 64 g + n carries tap n times e^(-j 2 pi n bitrev3(g) / 512). Stages 4 to 9 follow
    as in the full engine, and the output is the array in bit-reversed bin order.
    """
    re = [0] * N
    im = [0] * N
    for index in range(N):
        tap = block[index % 64]
        re[index], im[index] = rotate_twiddle(int(tap.real) << GUARD, int(tap.imag) << GUARD,
                                              (index % 64) * bitrev3(index >> 6))
    for stage in range(3, 9):
        span = N >> (stage + 1)
        for index in range(N):
            if index & span:
                continue
            low, high = index, index + span
            re[low], re[high] = re[low] + re[high], re[low] - re[high]
            im[low], im[high] = im[low] + im[high], im[low] - im[high]
        for index in range(N):
            bit = 8 - stage
            if stage % 3 == 0 and (index >> (bit - 1)) & 3 == 3:
                re[index], im[index] = im[index], -re[index]
            elif stage % 3 == 1 and (index >> (bit - 1)) & 1:
                power = 2 * ((index >> bit) & 1) + ((index >> (bit + 1)) & 1)
                re[index], im[index] = rotate_w8(re[index], im[index], power)
            elif stage == 5:
                re[index], im[index] = rotate_twiddle(re[index], im[index],
                                                      8 * (index & 7) * bitrev3((index >> 3) & 7))
    top = (1 << (out_w - 1)) - 1
    result = np.zeros(N, dtype=complex)
    for index in range(N):
        value_re = min(max((re[index] + (1 << (GUARD - 1))) >> GUARD, -top - 1), top)
        value_im = min(max((im[index] + (1 << (GUARD - 1))) >> GUARD, -top - 1), top)
        result[index] = value_re + 1j * value_im
    return result


KINDS = ["uniform", "gauss", "impulse", "tone", "uniform", "max", "gauss", "uniform",
         "tone", "gauss", "uniform", "impulse"]

# name, forward, IN_W, OUT_W, SCALE_LOG2, input span
ENGINES = [
    ("fwd", True, 12, 18, 4, N),
    ("data", True, 12, 18, 2, N),
    ("cir", True, 16, 18, 0, 64),
    ("inv", False, 18, 16, 9, N),
]


CIR_TOLERANCE = 4


def model_error(fixed, block, out_w):
    reference = saturate(round_half_up(np.fft.fft(block)[ORDER]), out_w)
    return int(max(np.max(np.abs(fixed.real - reference.real)),
                   np.max(np.abs(fixed.imag - reference.imag))))


def main():
    out_dir = sys.argv[1]
    os.makedirs(out_dir, exist_ok=True)
    rng = np.random.default_rng(int(sys.argv[2]) if len(sys.argv) > 2 else 1)
    with open(os.path.join(out_dir, "gaps.hex"), "w") as handle:
        handle.write("\n".join(f"{gap:04x}" for gap in GAPS) + "\n")
    for name, forward, in_w, out_w, scale, span in ENGINES:
        stimulus = []
        expected = []
        exact = []
        worst_model = 0
        for kind in KINDS[:BLOCKS]:
            if forward:
                block = random_block(rng, kind, in_w, span)
                if name == "cir":
                    block = np.round(block / 8)  # taps of 8 h with |h| up to 512 ADC LSB
                    fixed = cir_fixed(block, out_w)
                    exact += pack(fixed, out_w)
                    worst_model = max(worst_model, model_error(fixed, block, out_w))
                result = np.fft.fft(block)[ORDER] / 2.0 ** scale
                stimulus += pack(block, in_w)
            else:
                spectrum = random_block(rng, kind, in_w, N)
                result = np.fft.ifft(spectrum)
                stimulus += pack(spectrum[ORDER], in_w)
            expected += pack(saturate(round_half_up(result), out_w), out_w)
        with open(os.path.join(out_dir, f"{name}_in.hex"), "w") as handle:
            handle.write("\n".join(stimulus) + "\n")
        with open(os.path.join(out_dir, f"{name}_out.hex"), "w") as handle:
            handle.write("\n".join(expected) + "\n")
        if exact:
            # The integer model must itself stay within the engine tolerance of NumPy.
            if worst_model > CIR_TOLERANCE:
                sys.exit(f"integer CIR model is {worst_model} LSB off NumPy")
            with open(os.path.join(out_dir, f"{name}_exact.hex"), "w") as handle:
                handle.write("\n".join(exact) + "\n")
    recip_vectors(rng, out_dir, 24, RECIPS)
    recip_vectors(rng, out_dir, 48, RECIPS)


def recip_vectors(rng, out_dir, width, count):
    """Inputs and exact reciprocals as m 2^-15 2^-e with m in [2^15, 2^16)."""
    values = [1, 2, 3, (1 << width) - 1, 1 << (width - 1), (1 << (width - 1)) + 1]
    while len(values) < count:
        bits = int(rng.integers(1, width + 1))
        values.append(int(rng.integers(1 << (bits - 1), 1 << bits)))
    stimulus = []
    expected = []
    for value in values:
        exponent = value.bit_length()
        if value == 1 << (exponent - 1):
            exponent -= 1
        mantissa = (1 << (15 + exponent)) / value
        stimulus.append(f"{value:0{(width + 3) // 4}x}")
        expected.append(f"{int(round(mantissa * 256)):08x}{exponent:02x}")
    with open(os.path.join(out_dir, f"recip{width}_in.hex"), "w") as handle:
        handle.write("\n".join(stimulus) + "\n")
    with open(os.path.join(out_dir, f"recip{width}_out.hex"), "w") as handle:
        handle.write("\n".join(expected) + "\n")


if __name__ == "__main__":
    main()
