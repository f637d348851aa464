#!/usr/bin/env python3
import math
import os
import sys


def half_up(value):
    return int(math.floor(value + 0.5))


def away(value):
    return int(math.copysign(math.floor(abs(value) + 0.5), value))


def twiddle_exponent(fine, lane, beat):
    if fine:
        rev = ((beat >> 2) & 1) * 1 + ((beat >> 1) & 1) * 2 + (beat & 1) * 4
        return 8 * lane * rev
    rev = ((beat >> 5) & 1) * 1 + ((beat >> 4) & 1) * 2 + ((beat >> 3) & 1) * 4
    return (8 * (beat & 7) + lane) * rev


def write(out_dir, name, values, width):
    digits = (width + 3) // 4
    mask = (1 << width) - 1
    with open(os.path.join(out_dir, f"{name}.hex"), "w") as handle:
        for value in values:
            handle.write(format(value & mask, f"0{digits}x") + "\n")


def main():
    out_dir = sys.argv[1]
    os.makedirs(out_dir, exist_ok=True)

    # 2^24 / M rounded, zero for M = 0
    write(out_dir, "chan_est_recip",
          [0] + [half_up((1 << 24) / count) for count in range(1, 256)], 25)

    # denoising threshold gain 2 ln(N) sqrt(2 / ln 4) in UQ4.12, zero outside N = 2 .. 64
    gains = []
    for count in range(128):
        value = 2 * math.log(count) * math.sqrt(2 / math.log(4)) if 2 <= count <= 64 else 0.0
        gains.append(half_up(value * 4096))
    write(out_dir, "denoise_gain", gains, 16)

    # 2^15 / (1 + (a + 0.5) / 256)
    write(out_dir, "recip_seed",
          [half_up((1 << 15) / (1 + (addr + 0.5) / 256)) for addr in range(256)], 15)

    # 10 log10(1 + (i + 0.5) / 128) in Q8.8
    write(out_dir, "db_table",
          [half_up(2560 * math.log10(1 + (index + 0.5) / 128)) for index in range(128)], 10)

    # NCO sine and cosine at the middle of every phase step, {sine, cosine}
    words = []
    for phase in range(1024):
        angle = 2 * math.pi * (phase + 0.5) / 1024
        sine = away(32767 * math.sin(angle))
        cosine = away(32767 * math.cos(angle))
        words.append(((sine & 0xFFFF) << 16) | (cosine & 0xFFFF))
    write(out_dir, "sincos", words, 32)

    # FFT twiddles {-sin, cos} scaled by 2^16, address {fine, lane, beat}
    words = []
    for addr in range(1024):
        fine, lane, beat = addr >> 9, (addr >> 6) & 7, addr & 63
        angle = 2 * math.pi * twiddle_exponent(fine, lane, beat) / 512
        real = away(math.cos(angle) * (1 << 16))
        imag = away(-math.sin(angle) * (1 << 16))
        words.append(((imag & 0x3FFFF) << 18) | (real & 0x3FFFF))
    write(out_dir, "twiddle", words, 36)


if __name__ == "__main__":
    main()
