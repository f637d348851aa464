#!/usr/bin/env python3
"""Writes an estimation stream, CIR bursts, descriptors and NumPy MMSE bins for the
weight testbench, one folder per build (small 2x2, large 4x4)."""
import importlib.util
import math
import os
import sys

import numpy as np

# The band-edge factor of the tracker's unit test, from the spec formula and the NCO table
_TRACK_GEN = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "track", "gen.py")
_spec = importlib.util.spec_from_file_location("track_gen", _TRACK_GEN)
track_gen = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(track_gen)

BUILDS = [("small", 2, 2), ("large", 4, 4)]
LANES = 8
N = 512
BEATS = 1760
TAG_BASE = (1 << 32) - 8 * 300
CTX_W = 592
BIN_W = 18
MARGIN = 6  # cut and FFT window start this many lags ahead of n_t


def bitrev9(value):
    return int(format(value, "09b")[::-1], 2)


ORDER = np.array([bitrev9(p) for p in range(N)])

# frame: name, descriptor beat, data beat, CIR beat, N_B, error, n_t, abort beat, abort code
FRAMES = [
    dict(num=1, ctx_beat=40, data_beat=200, cir_beat=210, nb=3, error=0, nt=-5, abort=None),
    dict(num=2, ctx_beat=700, data_beat=None, cir_beat=720, nb=2, error=3, nt=0, abort=None),
    dict(num=3, ctx_beat=850, data_beat=900, cir_beat=905, nb=4, error=0, nt=-16,
         abort=(900 + 180, 4)),
    dict(num=4, ctx_beat=1110, data_beat=1150, cir_beat=1160, nb=2, error=0, nt=-9, abort=None),
    dict(num=5, ctx_beat=1450, data_beat=1520, cir_beat=1470, nb=2, error=0, nt=-3, abort=None),
]
MOD_QAM16 = 1

# Residual delay of each block in 2^-14 sample (0, about +-0.3 and +-0.55 sample). The
# writer takes it from the frame's beat 40 + 64 b, and every other beat carries a value at
# least SPREAD away, so a delay taken from another beat is seen.
DRIFT_ONE = 1 << 14
BLOCK_DRIFT = {1: [0, 4931, -9013], 3: [9007, -4919, 2311, -1207], 4: [-6977, 7411], 5: [3119, -7507]}
SPREAD = DRIFT_ONE // 10
DRIFT_BEAT = 40

# Error of the quarter-wave table of the rotation, T / 2^15 against sin and cos
TABLE_ERROR = max(
    abs(round(32767 * math.sin(math.pi / 2 * (k + 0.5) / 256)) / 32768 -
        math.sin(math.pi / 2 * (k + 0.5) / 256)) for k in range(256))
# The rotation angle is 2 pi (p + 0.5) / 1024 with p the floor of the exact phase in
# steps, so it is off by at most half a step.
PHASE_ERROR = 2 * math.sin(math.pi / 2048)


# Held Farrow phase (2^-28 sample), residual delay at T (2^-28 sample, signed), fine SCO
# (2^-28 sample per sample) and fractional timing per chain (2^-12 sample) of every frame
# with data. The other beats carry random values, so a hold taken from another beat fails.
HOLD = {1: (0x5A3C6E1, -3411201, 9120, [1210, -1830, 377, -2047]),
        3: (0xE0F1234, 8123456, -15234, [-95, 2001, -1333, 640]),
        4: (0x7FF0000, -12000, 0, [2047, 1024, -2048, -512]),
        5: (0x2B4D3C5, 5123401, -7011, [-1500, 733, 1999, -222])}
EDGE_FIRST = 205


def start_phase(read_phase, fracs, drift, rate):
    """psi per chain in 2^-16 sample, bit for bit as the starting-phase unit forms it."""
    rate_part = ((205 * rate) >> 11) & 0x1FFFF
    common = ((read_phase >> 11) - (((drift & 0x3FFFFFFF) >> 11) & 0x1FFFF) - rate_part + 485) & 0x1FFFF
    phases = []
    for frac in fracs:
        frac &= 0xFFFF
        sine = track_gen.table((frac >> 2) & 0x3FF)[1]
        bias = (5282 * sine) >> 15
        total = (common + ((frac & 0xFFF) << 5) + bias + 1) & 0x1FFFF
        phases.append(total >> 1)
    return phases


def edge_factor(psi, delay):
    """q of every chain at the 512 bins for a block of residual delay delay (2^-14 sample)."""
    q = np.ones((len(psi), N), dtype=complex)
    for k in range(N):
        k_s = k - N if k >= N // 2 else k
        if abs(k_s) < EDGE_FIRST:
            continue
        sign = 1 if k_s > 0 else -1
        for chain, phase in enumerate(psi):
            q[chain, k], _ = track_gen.factor(phase, delay, abs(k_s), sign, True)
    return q


def field(ctx, hi, lo, value):
    mask = (1 << (hi - lo + 1)) - 1
    return (ctx & ~(mask << lo)) | ((value & mask) << lo)


def make_ctx(frame, tag_of_beat):
    ctx = 0
    ctx = field(ctx, 31, 0, frame["num"])
    ctx = field(ctx, 103, 96, frame["error"])
    ctx = field(ctx, 127, 120, frame["nt"])
    if frame["data_beat"] is not None:
        ctx = field(ctx, 479, 448, tag_of_beat(frame["data_beat"]))
    ctx = field(ctx, 513, 512, MOD_QAM16)
    ctx = field(ctx, 526, 514, frame["nb"])
    ctx = field(ctx, 534, 527, 16)
    if frame["num"] in HOLD:
        _, _, rate, fracs = HOLD[frame["num"]]
        ctx = field(ctx, 191, 176, rate)
        for chain, frac in enumerate(fracs):
            ctx = field(ctx, 271 + 16 * chain, 256 + 16 * chain, frac)
    return ctx


def qam16(rng, count):
    levels = np.array([-3, -1, 1, 3]) / np.sqrt(10)
    return rng.choice(levels, count) + 1j * rng.choice(levels, count)


def pack_complex(values, width):
    mask = (1 << width) - 1
    word = 0
    for index, value in enumerate(values):
        re = int(value.real) & mask
        im = int(value.imag) & mask
        word |= (re | (im << width)) << (2 * width * index)
    return word


def hexline(word, bits):
    return f"{word:0{(bits + 3) // 4}x}"


def quantize(values):
    """Rounds to integers and saturates to 18 bits."""
    top = (1 << (BIN_W - 1)) - 1
    values = np.round(values.real) + 1j * np.round(values.imag)
    return np.clip(values.real, -top - 1, top) + 1j * np.clip(values.imag, -top - 1, top)


def signed_bins():
    k = np.arange(N)
    return np.where(k >= N // 2, k - N, k)


def make_drift(rng):
    """Per-beat est_drift with each block's delay on the beat the writer samples."""
    sampled = {}
    for frame in FRAMES:
        if frame["data_beat"] is None:
            continue
        for block, value in enumerate(BLOCK_DRIFT[frame["num"]]):
            sampled[frame["data_beat"] + DRIFT_BEAT + 64 * block] = value
    values = sorted(set(sampled.values()))
    drift = np.zeros(BEATS, dtype=np.int64)
    for beat in range(BEATS):
        if beat in sampled:
            drift[beat] = sampled[beat]
            continue
        while True:
            value = int(rng.integers(-10000, 10001))
            if min(abs(value - v) for v in values) >= SPREAD:
                break
        drift[beat] = value
    return drift


def make_hold(rng):
    """Per-beat held phase and residual delay with each frame's on its first data beat."""
    hold = [(int(rng.integers(0, 1 << 28)), int(rng.integers(-(1 << 26), 1 << 26))) for _ in range(BEATS)]
    for frame in FRAMES:
        if frame["num"] not in HOLD:
            continue
        hold[frame["data_beat"]] = HOLD[frame["num"]][:2]
        # The resampler holds a frame's values from its first CEF chip, where the
        # descriptor comes. A frame whose CIR burst comes before its data starts on
        # these, so they are written from the descriptor on.
        if frame["cir_beat"] < frame["data_beat"]:
            for beat in range(frame["ctx_beat"], frame["data_beat"]):
                hold[beat] = HOLD[frame["num"]][:2]
    return hold


def write_build(out_dir, NC, NS):
    os.makedirs(out_dir, exist_ok=True)
    rng = np.random.default_rng(7 if NC == 2 else 11)
    drift = make_drift(np.random.default_rng(5))
    hold = make_hold(np.random.default_rng(9))
    frame_misses = [0, 0]

    def tag_of_beat(beat):
        return (TAG_BASE + 8 * beat) % (1 << 32)

    noise_var = 4.0  # complex, ADC LSB^2 per sample
    samples = np.round(rng.normal(0, 20, (NC, BEATS * LANES)) +
                       1j * rng.normal(0, 20, (NC, BEATS * LANES)))
    gi = np.where(rng.integers(0, 2, 64) > 0, 1.0, -1.0)
    expected_bins = []
    tolerances = []
    expected_beta = []
    frame_lines = []
    cir_lines = []
    for frame in FRAMES:
        ctx = make_ctx(frame, tag_of_beat)
        nvar = [int(noise_var * 64) + 3 * chain for chain in range(NC)]
        taps = np.zeros((NC, NS, 64), dtype=complex)
        if frame["error"] == 0:
            main_lag = MARGIN - frame["nt"]
            for chain in range(NC):
                for stream in range(NS):
                    gain = 150 if chain == stream else 70
                    taps[chain, stream, main_lag] = gain * np.exp(2j * np.pi * rng.random())
                    for _ in range(3):
                        lag = int(rng.integers(0, 40))
                        taps[chain, stream, lag] += 30 * (rng.normal() + 1j * rng.normal())
            taps = np.round(8 * taps)
        # data field
        if frame["data_beat"] is not None:
            nb = frame["nb"]
            length = 512 * nb + 64
            chips = np.zeros((NS, length), dtype=complex)
            for stream in range(NS):
                for block in range(nb):
                    chips[stream, 512 * block:512 * block + 64] = gi
                    chips[stream, 512 * block + 64:512 * block + 512] = qam16(rng, 448)
                chips[stream, 512 * nb:] = gi
            start = frame["data_beat"] * LANES
            for chain in range(NC):
                received = np.zeros(length + 64, dtype=complex)
                for stream in range(NS):
                    h = taps[chain, stream] / 8
                    # tap l sits at lag n_t - M_P + l from the main tone
                    full = np.convolve(chips[stream], h)
                    received[:len(full)] += full
                shift = frame["nt"] - MARGIN
                segment = received[:length]
                positions = start + np.arange(length) + shift
                noise = rng.normal(0, np.sqrt(noise_var / 2), length) + \
                    1j * rng.normal(0, np.sqrt(noise_var / 2), length)
                samples[chain, positions] = np.round(segment + noise)
            samples = np.clip(samples.real, -2048, 2047) + 1j * np.clip(samples.imag, -2048, 2047)
            # reference MMSE
            h_freq = np.fft.fft(taps / 8, N, axis=2)  # [chain, stream, k]
            sigma2 = (sum(nvar) // NC) / 64.0  # UQ18.6 mean, rounded down
            frame_weights = np.zeros((N, NS, NC), dtype=complex)
            beta = np.zeros(NS)
            for k in range(N):
                hk = h_freq[:, :, k]
                gram = hk.conj().T @ hk + sigma2 * np.eye(NS)
                frame_weights[k] = np.linalg.solve(gram, hk.conj().T)
                beta += np.real(np.diag(frame_weights[k] @ hk)) / N
            expected_beta.append(beta)
            read_phase, hold_drift, rate, fracs = HOLD[frame["num"]]
            psi = start_phase(read_phase, fracs[:NC], hold_drift, rate)
            blocks = nb
            if frame["abort"] is not None:
                written = frame["abort"][0] - frame["data_beat"]
                blocks = max(0, (written - 8) // 64)
            for block in range(blocks):
                # The band-edge bins of the block's window are turned to H_b = q H_0 at the
                # block's delay, as the tracker assumes, and take the weights of H_b.
                delay = BLOCK_DRIFT[frame["num"]][block]
                q = edge_factor(psi, delay)
                begin = start + 64 + 512 * block + frame["nt"] - MARGIN
                turned = np.fft.ifft(np.fft.fft(samples[:, begin:begin + N], axis=1) * q, axis=1)
                turned = np.round(turned.real) + 1j * np.round(turned.imag)
                samples[:, begin:begin + N] = np.clip(turned.real, -2048, 2047) + \
                    1j * np.clip(turned.imag, -2048, 2047)
                window = samples[:, begin:begin + N]
                y_freq = np.fft.fft(window, axis=1)
                weights = frame_weights.copy()
                # The band-edge weights take the channel's change across the block as noise
                # of each chain, v_c = sin^2(pi r) / 3 R^2 |inv|^2 sum_s |H_0|^2.
                drift_term = math.sin(math.pi * rate * 2.0 ** -19) ** 2 / 3.0
                # It applies in every block, also where q is one.
                for k in np.nonzero(np.abs(signed_bins()) >= EDGE_FIRST)[0]:
                    k_s = k - N if k >= N // 2 else k
                    gain = np.array([track_gen.drift_gain(phase, abs(k_s), 1 if k_s > 0 else -1, True)
                                     for phase in psi])
                    spread = drift_term * gain * np.sum(np.abs(h_freq[:, :, k]) ** 2, axis=1)
                    hk = q[:, k, None] * h_freq[:, :, k]
                    adjoint = (hk / (sigma2 + spread)[:, None]).conj().T
                    weights[k] = np.linalg.solve(adjoint @ hk + np.eye(NS), adjoint)
                x_exact = np.einsum("ksc,ck->sk", weights, y_freq) * 2 ** 10
                x_frame = np.einsum("ksc,ck->sk", frame_weights, y_freq) * 2 ** 10
                # The delay correction multiplies bin k by exp(+j 2 pi k_s d_b 2^-14 / 512).
                rotation = np.exp(2j * np.pi * signed_bins() * delay / DRIFT_ONE / N)
                x = quantize(x_exact)
                # One forward LSB (4 ADC LSB of DFT) on each chain, through the weights,
                # plus 2^-9 of the block peak and 8 LSB. These terms bound the magnitude
                # of the complex error, which the rotation keeps.
                peak = np.max(np.abs(np.concatenate([x.real.ravel(), x.imag.ravel()])))
                tol = 8 + peak / 512 + 2 ** 12 * np.sum(np.abs(weights), axis=2).T  # [s, k]
                if NC == 4:
                    # The 4x4 weights share one exponent per subcarrier, so every entry
                    # carries an error of up to 2^-12 of the largest entry.
                    largest = np.max(np.abs(weights), axis=(1, 2))  # [k]
                    tol = tol + 2 ** 10 * 2.0 ** -12 * largest * np.sum(np.abs(y_freq), axis=0)
                # Rotation of the apply output X (within sqrt(2) tol of the exact bin):
                # half a phase step gives |X| 2 sin(pi / 2048), the table T / 2^15 gives
                # (|X_I| + |X_Q|) TABLE_ERROR <= sqrt(2) |X| TABLE_ERROR on each part, and
                # the rotation rounds once more (1 LSB with the reference's own rounding).
                magnitude = np.abs(x_exact) + np.sqrt(2) * tol
                tol = tol + magnitude * (PHASE_ERROR + np.sqrt(2) * TABLE_ERROR) + 1
                x = quantize(x_exact * rotation)
                frame_misses[0] += int(np.sum(np.abs(x_frame - x_exact) > tol))
                frame_misses[1] += int(np.sum(np.any(q != 1.0, axis=0))) * NS
                for beat in range(64):
                    word = 0
                    for stream in range(NS):
                        for lane in range(LANES):
                            value = int(np.ceil(tol[stream, ORDER[8 * beat + lane]]))
                            word |= min(value, 0xFFFF) << (16 * (stream * LANES + lane))
                    tolerances.append(hexline(word, NS * LANES * 16))
                    word = 0
                    for stream in range(NS):
                        word |= pack_complex(x[stream, ORDER[8 * beat:8 * beat + 8]], BIN_W) << (
                            stream * 8 * 2 * BIN_W)
                    expected_bins.append(hexline(word, NS * 8 * 2 * BIN_W))
        else:
            expected_beta.append(np.ones(NS))
        # CIR burst, 8 beats
        for beat in range(8):
            word = 0
            for chain in range(NC):
                for stream in range(NS):
                    index = chain * NS + stream
                    word |= pack_complex(taps[chain, stream, 8 * beat:8 * beat + 8], 16) << (
                        256 * index)
            cir_lines.append(hexline(word, NC * NS * 256))
        nvar_word = sum(value << (24 * chain) for chain, value in enumerate(nvar))
        abort_beat, abort_code = frame["abort"] if frame["abort"] else (0xFFFF, 0)
        beta_inv = [min(0xFFFF, int(round(2 ** 14 / b))) for b in expected_beta[-1]]
        held_phase, held_drift = HOLD[frame["num"]][:2] if frame["num"] in HOLD else (0, 0)
        frame_lines.append(" ".join([
            hexline(ctx, CTX_W), hexline(nvar_word, 24 * NC), f"{frame['ctx_beat']:04x}",
            f"{frame['cir_beat']:04x}", f"{1 if frame['error'] else 8:04x}",
            f"{abort_beat:04x}", f"{abort_code:02x}",
            hexline(sum(v << (16 * s) for s, v in enumerate(beta_inv)), 16 * NS),
            f"{(held_drift & 0x3FFFFFFF) << 28 | held_phase:015x}"]))

    est_lines = []
    for beat in range(BEATS):
        word = 0
        for chain in range(NC):
            word |= pack_complex(samples[chain, beat * 8:beat * 8 + 8], 12) << (192 * chain)
        est_lines.append(hexline(word, NC * 192))
    with open(os.path.join(out_dir, "est.hex"), "w") as handle:
        handle.write("\n".join(est_lines) + "\n")
    with open(os.path.join(out_dir, "hold.hex"), "w") as handle:
        handle.write("\n".join(f"{(d & 0x3FFFFFFF) << 28 | p:015x}" for p, d in hold) + "\n")
    # The frame's weights on the band edge must miss the tolerance in many bins, so the test
    # fails when a block is not given its own band-edge weights.
    assert frame_misses[0] >= frame_misses[1] // 4, frame_misses
    print(f"{os.path.basename(out_dir)}: frame weights miss the tolerance in {frame_misses[0]} of "
          f"{frame_misses[1]} band-edge bins")
    with open(os.path.join(out_dir, "drift.hex"), "w") as handle:
        handle.write("\n".join(f"{int(value) & 0xFFFF:04x}" for value in drift) + "\n")
    with open(os.path.join(out_dir, "cir.hex"), "w") as handle:
        handle.write("\n".join(cir_lines) + "\n")
    with open(os.path.join(out_dir, "tolerance.hex"), "w") as handle:
        handle.write("\n".join(tolerances) + "\n")
    with open(os.path.join(out_dir, "bins.hex"), "w") as handle:
        handle.write("\n".join(expected_bins) + "\n")
    # frame table, one field per file for $readmemh
    columns = list(zip(*[line.split() for line in frame_lines]))
    names = ["ctx", "nvar", "ctx_beat", "cir_beat", "cir_len", "abort_beat", "abort_code", "beta",
             "hold"]
    for name, column in zip(names, columns):
        with open(os.path.join(out_dir, f"frame_{name}.hex"), "w") as handle:
            handle.write("\n".join(column) + "\n")
    with open(os.path.join(out_dir, "tag_base.hex"), "w") as handle:
        handle.write(f"{TAG_BASE:08x}\n")


def main():
    for name, chains, streams in BUILDS:
        write_build(os.path.join(sys.argv[1], name), chains, streams)


if __name__ == "__main__":
    main()
