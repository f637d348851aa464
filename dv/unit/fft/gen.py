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


KINDS = ["uniform", "gauss", "impulse", "tone", "uniform", "max", "gauss", "uniform",
         "tone", "gauss", "uniform", "impulse"]

# name, forward, IN_W, OUT_W, SCALE_LOG2, input span
ENGINES = [
    ("fwd", True, 12, 18, 4, N),
    ("data", True, 12, 18, 2, N),
    ("cir", True, 16, 18, 0, 64),
    ("inv", False, 18, 16, 9, N),
]


def main():
    out_dir = sys.argv[1]
    os.makedirs(out_dir, exist_ok=True)
    rng = np.random.default_rng(int(sys.argv[2]) if len(sys.argv) > 2 else 1)
    with open(os.path.join(out_dir, "gaps.hex"), "w") as handle:
        handle.write("\n".join(f"{gap:04x}" for gap in GAPS) + "\n")
    for name, forward, in_w, out_w, scale, span in ENGINES:
        stimulus = []
        expected = []
        for kind in KINDS[:BLOCKS]:
            if forward:
                block = random_block(rng, kind, in_w, span)
                if name == "cir":
                    block = np.round(block / 8)  # taps of 8 h with |h| up to 512 ADC LSB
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
