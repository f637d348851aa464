"""Stimulus and NumPy steps for the decision update of the band-edge tracker
(agc_fw_track_update), written by gen.py beside the other track vectors."""
import math
import os

import numpy as np

WORDS = 64
LANES = 8
BIN_W = 18
EDGE_FIRST = 205
TABLE_ONE = 1 << 15
POWER_FLOOR = 1.0 / 64.0
STEP_SCALE = 1 << 16           # psi and the step in 2^-16 sample
EXPECT_FRAC = 8                # expected steps and bounds in 2^-8 of that unit
H_LEAD = 26                    # frame start to the first H beat
BLOCK0_LAG = {2: 1, 4: 256}    # frame start to block 0's issue
Y_LAG = 88                     # issue to the block's first forward bin
LATENCY = 8
ROOT2 = math.sqrt(2.0)


def bitrev(value, bits):
    return int(format(value, f"0{bits}b")[::-1], 2)


def quarter(index):
    return int(math.floor(32767 * math.sin(math.pi / 2 * (index + 0.5) / 256) + 0.5))


def table(phase):
    quadrant, index = phase >> 8, phase & 255
    direct, mirror = quarter(index), quarter(255 - index)
    return {0: (mirror, direct), 1: (-direct, mirror), 2: (-mirror, -direct),
            3: (direct, -mirror)}[quadrant]


def lane_bin(word, lane):
    """Signed bin of lane 1 (lane 0 here) or lane 6 (lane 1) of a W memory word."""
    k = bitrev(8 * word + (1 if lane == 0 else 6), 9)
    return k - 512 if k >= 256 else k


BINS = np.array([[lane_bin(w, lane) for lane in range(2)] for w in range(WORDS)])
EDGE = np.abs(BINS) >= EDGE_FIRST
SIGN = np.where(BINS > 0, 1.0, -1.0)


def ratio_of(fold, bins):
    """R(k) of every word and lane from a 52-entry table, 0 outside the band edge."""
    out = np.zeros(bins.shape)
    edge = np.abs(bins) >= EDGE_FIRST
    out[edge] = np.array(fold)[np.abs(bins[edge]) - EDGE_FIRST] / TABLE_ONE
    return out


def turn(index, sign):
    cos, sin = table(index & 1023)
    return complex(cos, sign * sin) / TABLE_ONE


def step_and_bound(h0, x, y, delay, fold, index_start, index_block, shift):
    """Step of one chain in 2^-16 sample, in double precision with the table's phases, and
    the bound of the RTL's fixed-point error. h0 (word, lane, stream), x (word, lane,
    stream) and y (word, lane) are the integers the unit reads."""
    r = ratio_of(fold, BINS)
    e_start = np.array([[turn(index_start, SIGN[w, l]) for l in range(2)] for w in range(WORDS)])
    e_block = np.array([[turn(index_block, SIGN[w, l]) for l in range(2)] for w in range(WORDS)])
    z_start = 1.0 + r * e_start
    z_block = 1.0 + r * e_block
    power = np.maximum(np.abs(z_start) ** 2, POWER_FLOOR)
    inverse = np.conj(z_start) / power
    q = z_block * inverse
    diff = z_block - z_start
    g = 2.0 * np.pi * diff * inverse ** 2
    model = np.sum(h0 * x, axis=2)
    phases = np.array([[((int(BINS[w, l]) * delay) >> 13) & 1023 for l in range(2)]
                       for w in range(WORDS)])
    rotation = np.array([[complex(*table(p)) for p in row] for row in phases])
    turned = y * rotation / 4.0
    error = turned - q * model
    slope = 1j * SIGN * g * model
    a = np.sum(np.real(np.conj(slope) * error)[EDGE])
    b = np.sum(np.abs(slope[EDGE]) ** 2)
    c = np.sum(np.abs(model[EDGE]) ** 2)
    step = 0.5 * a / (b + c) * STEP_SCALE

    # Fixed-point error, every term a magnitude in the units of model
    scale = 2.0 ** shift
    d_model = ROOT2 * 0.5 * scale
    d_turned = ROOT2 * 0.5 * scale
    d_z = ROOT2 * 2.0 ** -16
    d_inverse = d_z / power + np.abs(inverse) * 2.0 ** -15 + ROOT2 * 2.0 ** -14
    d_q = d_z * np.abs(inverse) + np.abs(z_block) * d_inverse + ROOT2 * 2.0 ** -13
    d_k = 2 * d_z * np.abs(inverse) + np.abs(diff) * d_inverse + ROOT2 * 2.0 ** -13
    scaled = 2.0 * np.pi * inverse
    d_scaled = 2.0 * np.pi * d_inverse + np.abs(scaled) * 1e-5 + ROOT2 * 2.0 ** -12
    d_g = d_k * np.abs(scaled) + np.abs(diff * inverse) * d_scaled + ROOT2 * 2.0 ** -8
    d_error = d_turned + d_q * np.abs(model) + np.abs(q) * d_model + d_q * d_model + ROOT2 * 0.5 * scale
    d_slope = d_g * np.abs(model) + np.abs(g) * d_model + d_g * d_model + ROOT2 * 0.5 * 8 * scale
    d_a = np.sum((d_slope * np.abs(error) + np.abs(slope) * d_error + d_slope * d_error)[EDGE])
    d_den = np.sum((2 * np.abs(slope) * d_slope + d_slope ** 2 + 2 * np.abs(model) * d_model
                    + d_model ** 2)[EDGE])
    den = b + c
    bound = 0.5 * (d_a + abs(a) * d_den / den) / (den - d_den) * STEP_SCALE
    bound = 1.05 * bound + abs(step) * (2.0 ** -15 + 2.0 ** -21) + 0.5
    # The unit saturates none of these for the stimulus below.
    assert np.max(np.abs(model)) < 2 ** 21 * scale
    assert np.max(np.abs(turned)) < 2 ** 21 * scale
    assert np.max(np.abs(error)) < 2 ** 23 * scale
    assert np.max(np.abs(slope)) < 2 ** 23 * 8 * scale
    return step, bound


def draw_channel(rng, chains, streams, gain):
    taps = np.zeros((chains, streams, 64), dtype=complex)
    for chain in range(chains):
        for stream in range(streams):
            taps[chain, stream, 12] = (1.0 if chain == stream else 0.3) * np.exp(2j * np.pi * rng.random())
            for _ in range(3):
                taps[chain, stream, int(rng.integers(0, 40))] += 0.15 * (rng.normal() + 1j * rng.normal())
    return np.fft.fft(gain * taps, 512, axis=2)   # chain, stream, k


def fold_curve(bins_abs, power):
    low = 0.4
    freq = bins_abs / 512.0
    spectrum = lambda f: np.where(f <= low, 1.0, np.where(f <= 1.0 - low, 0.5 * (1.0 + np.cos(np.pi / 0.2 * (f - low))), 0.0))
    return (spectrum(1.0 - freq) / spectrum(freq)) ** power


def true_factor(fold, psi, delay):
    """q of the channel the stimulus renders, exact e at the true phase, per chain."""
    r = ratio_of(fold, BINS)
    e = lambda x: np.exp(2j * np.pi * SIGN * x)
    start = 1.0 + r * e(psi)
    return (1.0 + r * e(psi + delay)) / start


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (width * index)
    return word


def cplx_word(value):
    re = int(np.clip(np.round(value.real), -(1 << 17), (1 << 17) - 1))
    im = int(np.clip(np.round(value.imag), -(1 << 17), (1 << 17) - 1))
    return (re & 0x3FFFF) | (im & 0x3FFFF) << 18


def build_update(rng, name, chains, out_dir, default_fold):
    streams = chains
    rounds = 2 if chains == 4 else 1
    engines = chains * streams // rounds
    fold_b = [int(v) for v in np.round(fold_curve(np.arange(EDGE_FIRST, 257), 1.5) * TABLE_ONE)]
    frames = [
        # True phases a little off the starting phases, one chain near 0.45 sample
        dict(blocks=26, gain=2.0 ** 9, fold=default_fold, snr_db=30.0,
             start=[0x7000 - 0x1500 * c for c in range(chains)],
             truth=[0x7000 - 0x1500 * c + 1500 - 700 * c for c in range(chains)],
             keep0=[4]),
        # A weak channel and another table, so the step must not depend on the scale
        dict(blocks=18, gain=2.0 ** 5, fold=fold_b, snr_db=35.0,
             start=[int(v) for v in rng.integers(0, 1 << 16, chains)],
             truth=None, keep0=[6]),
    ]
    # Random phases stay 0.1 sample away from half a sample, where the CEF's folded null
    # takes H_0 so far below the block's bins that the unit saturates Y.
    frames[1]["start"] = [(p + 0x2000) & 0xFFFF if abs(p - 0x8000) < 0x1A00 else p
                          for p in frames[1]["start"]]
    frames[1]["truth"] = [(s - 1100 + 400 * c) & 0xFFFF for c, s in enumerate(frames[1]["start"])]

    ctrl = {}                 # cycle -> dict of pulses
    h_lines, y_lines, x_lines, block_lines, step_lines = [], [], [], [], []
    x_schedule = []
    cycle = 40
    stats = dict(updates=0, worst=0.0, smallest=1e9)
    for number, frame in enumerate(frames):
        frame_start = cycle
        ctrl.setdefault(frame_start, {})["frame_start"] = 1
        ctrl.setdefault(frame_start + 2, {})["start_valid"] = pack(frame["start"], 16)
        response = draw_channel(rng, chains, streams, frame["gain"])
        h0_full = np.round(8 * response.real) + 1j * np.round(8 * response.imag)
        # H beats of every round, lanes 1 and 6 only (the bench fills the other lanes)
        for round_index in range(rounds):
            for beat in range(WORDS):
                parts = []
                for lane in range(2):
                    for local in range(engines):
                        entry = round_index * engines + local
                        k = BINS[beat, lane] % 512
                        parts.append(cplx_word(h0_full[entry // streams, entry % streams, k]))
                h_lines.append(pack(parts, 36))
                at = frame_start + H_LEAD + beat + 64 * round_index
                ctrl.setdefault(at, {})["h_valid"] = 1
        scale_or = 0
        for value in h0_full[:, :, BINS % 512].reshape(-1):
            for part in (int(value.real), int(value.imag)):
                scale_or |= (part if part >= 0 else ~part) & 0x1FFFF
        lead = scale_or.bit_length() - 1
        shift = max(lead - 3, 0)
        h0 = np.transpose(h0_full[:, :, BINS % 512], (2, 3, 0, 1))       # word, lane, chain, stream

        issue = frame_start + BLOCK0_LAG[chains] + int(rng.integers(0, 5))
        drift = rng.uniform(-0.7, 0.7)
        psi_ref = list(frame["start"])
        history = []
        for block in range(frame["blocks"]):
            delay_value = drift * (block - frame["blocks"] / 2) / frame["blocks"] * 2
            if block == 6:
                delay_value = 0.002        # nearly no information, the damping term acts
            delay = int(round(delay_value * (1 << 14))) & 0xFFFF
            delay_signed = delay - (1 << 16) if delay & 0x8000 else delay
            ctrl.setdefault(issue, {})["blk_start"] = delay
            # Decisions and the received bins
            chips = (rng.choice([-3, -1, 1, 3], (streams, 512)) + 1j * rng.choice([-3, -1, 1, 3], (streams, 512))) / math.sqrt(10)
            gi_phase = rng.uniform(-np.pi, np.pi, streams)
            spectrum = np.fft.fft(chips, axis=1).T * np.exp(1j * gi_phase)[None, :]   # k, stream
            x_int = np.round(256 * spectrum.real) + 1j * np.round(256 * spectrum.imag)
            x = np.transpose(x_int[BINS % 512], (0, 1, 2))                            # word, lane, stream
            truth = np.array(frame["truth"]) / STEP_SCALE
            q_true = np.stack([true_factor(frame["fold"], truth[c], delay_signed / (1 << 14))
                               for c in range(chains)], axis=2)                          # word, lane, chain
            clean = np.einsum("wlcs,wls->wlc", h0, x) * q_true / 8192.0
            power = np.mean(np.abs(clean) ** 2)
            noisy = clean + math.sqrt(power / 2 * 10 ** (-frame["snr_db"] / 10)) * (
                rng.normal(size=clean.shape) + 1j * rng.normal(size=clean.shape))
            undo = np.exp(-2j * np.pi * BINS * delay_signed / (1 << 14) / 512)
            y = noisy * undo[:, :, None]
            y_int = np.round(y.real) + 1j * np.round(y.imag)
            for word in range(WORDS):
                y_lines.append(pack([cplx_word(y_int[word, lane, c]) for c in range(chains)
                                     for lane in range(2)], 36))
                ctrl.setdefault(issue + Y_LAG + word, {})["y_valid"] = 1
                x_lines.append(pack([cplx_word(x[word, lane, s]) for s in range(streams)
                                     for lane in range(2)], 36))
            keep = 0 if block in frame["keep0"] else 1
            x_schedule.append((issue, keep))
            update = keep and block % 2 == 0
            # Steps at the reference indices and their neighbours
            steps = []
            index_start = [(p >> 6) & 1023 for p in psi_ref]
            index_block = [((p + 4 * delay) & 0xFFFF) >> 6 for p in psi_ref]
            for c in range(chains):
                for d_start in (-1, 0, 1):
                    for d_block in (-1, 0, 1):
                        if update:
                            step, bound = step_and_bound(h0[:, :, c, :], x, y_int[:, :, c], delay_signed,
                                                         frame["fold"], index_start[c] + d_start,
                                                         index_block[c] + d_block, shift)
                        else:
                            step, bound = 0.0, 0.0
                        steps.append((step, bound))
            if update:
                for c in range(chains):
                    step, bound = steps[c * 9 + 4]
                    stats["updates"] += 1
                    stats["worst"] = max(stats["worst"], bound)
                    stats["smallest"] = min(stats["smallest"], abs(step) / bound)
                    psi_ref[c] = (psi_ref[c] + int(round(step))) & 0xFFFF
            history.append(list(psi_ref))
            block_lines.append(pack([block, number, int(update), delay] +
                                    index_start + index_block + frame["start"],
                                    16))
            for step, bound in steps:
                step_lines.append((int(round(step * 2 ** EXPECT_FRAC)) & 0xFFFFFFFF)
                                  | int(math.ceil(bound * 2 ** EXPECT_FRAC)) << 32)
            issue += 64 + (int(rng.integers(1, 30)) if block % 5 == 3 else 0)
        cycle = issue - 64 + 66 + int(rng.integers(0, 4))
        frame["shift"] = shift
        frame["fold_at"] = frame_start

    # Decision words: the last word at most 424 cycles after the issue, back to back or with
    # gaps, in block order
    free = 0
    for index, (issue, keep) in enumerate(x_schedule):
        first = max(issue + 140 + int(rng.integers(0, 120)), free)
        gaps = index % 3 == 1
        at = first
        for word in range(WORDS):
            if gaps and word % 9 == 4:
                at += 1
            assert at <= issue + 424
            entry = ctrl.setdefault(at, {})
            entry["trk_valid"] = 1
            entry["trk_keep"] = keep
            at += 1
        free = at
    last = max(ctrl) + 200

    fold_words = [pack(frames[0]["fold"], 16), pack(frames[1]["fold"], 16)]
    ctrl_lines = []
    for at in range(last):
        entry = ctrl.get(at, {})
        assert not (entry.get("frame_start") and entry.get("blk_start") is not None)
        fold_select = 1 if at >= frames[1]["fold_at"] else 0
        word = (entry.get("frame_start", 0) | (1 if "start_valid" in entry else 0) << 1
                | entry.get("h_valid", 0) << 2 | (1 if "blk_start" in entry else 0) << 3
                | entry.get("y_valid", 0) << 4 | entry.get("trk_valid", 0) << 5
                | entry.get("trk_keep", 0) << 6 | fold_select << 7
                | entry.get("blk_start", 0) << 8 | entry.get("start_valid", 0) << 24)
        ctrl_lines.append(word)

    def write(suffix, lines, width):
        with open(os.path.join(out_dir, f"{name}_upd_{suffix}.hex"), "w") as handle:
            for value in lines:
                handle.write(f"{value:0{(width + 3) // 4}x}\n")

    write("ctrl", ctrl_lines, 24 + 16 * chains)
    write("h", h_lines, 2 * engines * 36)
    write("y", y_lines, chains * 2 * 36)
    write("x", x_lines, streams * 2 * 36)
    write("block", block_lines, 16 * (4 + 3 * chains))
    write("step", step_lines, 64)
    write("fold", fold_words, 832)
    write("count", [len(ctrl_lines), len(block_lines)], 32)
    print(f"{name}: {len(block_lines)} blocks in {len(frames)} frames, {stats['updates']} chain "
          f"updates, largest bound {stats['worst']:.2f} x 2^-16 sample, smallest step "
          f"{stats['smallest']:.1f} bounds, shifts {[f['shift'] for f in frames]}")
