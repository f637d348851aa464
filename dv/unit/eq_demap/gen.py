#!/usr/bin/env python3
"""Vectors for the equalizer output and demapper unit test."""
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import agc_rx  # noqa: E402

NS = 2
CTX_W = 592
BIN_W = 18
ERR_NONE, ERR_NO_CEF, ERR_TRUNCATED, ERR_OVERFLOW = 0, 5, 4, 7
WARN_TRUNCATED, WARN_GI_ERROR = 2, 4
GI_WORD = 0x0D00B154
LLR_TOL = 2
SNR_TOL = 16

# BOUND OF THE TRACKER BINS, IN LSB OF 2^-8 PER AXIS (derivation in units/eq_demap.rst)
TRK_ENGINE = 10.7                       # rounding of the chip transform, complex
TRK_TABLE_LSB = 6.25                    # |C + jS - 2^14 exp(j phi)|, checked by the testbench
TRK_TABLE = TRK_TABLE_LSB / 2 ** 14
TRK_STEPS_LSB = 3.7                     # vectoring CORDIC: rounded arctangents and last step
TRK_SHIFT_LSB = 11090                   # and its truncated shifts, over |c >> 6|
TRK_TRUNC = 64 * np.sqrt(2)             # c >> 6 drops less than 64 per axis
TRK_DC = 64 * 2 * np.sqrt(2)            # y within 2 LSB per axis of the model's
TRK_FRAC = 16                           # expected values and bounds in 1/16 LSB
TRK_LATENCY = 330
TRK_VECTORS = 4096                      # vectoring CORDIC inputs checked by the testbench
LSB_RAD = 2 * np.pi / 65536

GRID = {0: 1, 1: 2, 2: 3}                      # bits per axis
DSQ = {0: 1 / 2, 1: 1 / 10, 2: 1 / 42}
LEVELS = {1: [((), 1)], 2: [((0,), 1), ((1,), 3)], 3: [((0, 0), 1), ((0, 1), 3), ((1, 1), 5), ((1, 0), 7)]}


def golay_a(word, length_log2=6):
    a = np.zeros(1 << length_log2)
    b = np.zeros(1 << length_log2)
    a[0] = b[0] = 1
    for k in range(length_log2):
        delay = 1 << ((word >> (3 * k)) & 7)
        weight = -1 if (word >> (24 + k)) & 1 else 1
        shifted = np.concatenate([np.zeros(delay), b[:-delay]])
        a, b = weight * a + shifted, weight * a - shifted
    return a


def axis_points(m):
    """Map of bit tuples to odd amplitudes for one axis, sign bit first."""
    points = {}
    for sign in (0, 1):
        for magnitude_bits, amplitude in LEVELS[m]:
            points[(sign,) + magnitude_bits] = (1 - 2 * sign) * amplitude
    return points


def modulate(bits, m):
    points = axis_points(m)
    scale = np.sqrt(DSQ[{1: 0, 2: 1, 3: 2}[m]])
    groups = bits.reshape(-1, 2 * m)
    i = np.array([points[tuple(g[:m])] for g in groups])
    q = np.array([points[tuple(g[m:])] for g in groups])
    return scale * (i + 1j * q)


def maxlog(u, m):
    """Max-log LLR per bit of one axis in grid units, brute force over the points."""
    points = axis_points(m)
    out = np.zeros((len(u), m))
    for bit in range(m):
        zero = np.array([v for k, v in points.items() if k[bit] == 0])
        one = np.array([v for k, v in points.items() if k[bit] == 1])
        d0 = np.min((u[:, None] - zero[None, :]) ** 2, axis=1)
        d1 = np.min((u[:, None] - one[None, :]) ** 2, axis=1)
        out[:, bit] = d1 - d0
    return out


def bitrev9(x):
    return int(f"{x:09b}"[::-1], 2)


BITREV = np.array([bitrev9(i) for i in range(512)])


def field(value, lo):
    return int(value) << lo


def make_ctx(frame, mod, scale, kg, pg, ratio, error=0, warn=0):
    ctx = field(frame & 0xFFFFFFFF, 0) | field(0x1234, 32) | field(error, 96) | field(warn, 104)
    ctx |= field(0xABCD, 192) | field(7, 397)
    ctx |= field(mod, 512) | field(16, 514) | field(scale, 527) | field(kg, 535) | field(pg, 539)
    ctx |= field(GI_WORD, 543) | field(ratio, 576)
    return ctx


class Frame:
    def __init__(self, frame, mod, blocks, snr_db, rng, scale=16, kg=4, pg=1, ratio=1024,
                 pred_var=None, missed=(), code=None, code_after=None, tone=None, final_gi_chips=None,
                 phase=0.05):
        self.frame, self.mod, self.blocks, self.rng = frame, mod, blocks, rng
        self.var = 10 ** (-snr_db / 10)
        self.pred = self.var if pred_var is None else pred_var
        self.scale, self.kg, self.pg, self.ratio = scale, kg, pg, ratio
        self.missed = set(missed)
        self.code = code
        self.code_after = code_after
        self.tone = tone                        # power, frequency in bins, first block
        self.final_gi_chips = final_gi_chips    # transmission ends inside the final GI
        self.phase = phase                      # largest phase offset of a stream, rad


def cordic_error(radius):
    """Bound of the vectoring CORDIC's angle error in LSB, for |c >> 6| of at least radius."""
    return TRK_STEPS_LSB + TRK_SHIFT_LSB / radius if radius > 1 else 32768.0


def angle_error(c):
    """Bound of |angle(RTL c >> 6 by the CORDIC) - angle(model c)| in rad, at most pi."""
    size = abs(c)
    ratio = (TRK_DC + TRK_TRUNC) / max(size, 1e-9)
    if ratio >= 1:
        return np.pi
    return min(np.pi, np.arcsin(ratio) + cordic_error((size - TRK_DC - TRK_TRUNC) / 64) * LSB_RAD)


def grid_decide(u, m):
    """Nearest odd integer, clamped to the outer point."""
    return np.clip(2 * np.floor(u / 2) + 1, -(2 ** m) + 1, 2 ** m - 1)


def track_bins(frame, data, c, gi, theta_error):
    """X_s(k) of one block from the model's decisions, with the bound of each bin."""
    m = GRID[frame.mod]
    d = np.sqrt(DSQ[frame.mod])
    decided = agc_rx.decide(data, m)
    chips = np.concatenate([decided, gi.astype(complex)])
    phase = np.exp(1j * np.angle(c)) if c != 0 else 1.0
    spectrum = np.fft.fft(chips) * phase
    fixed = np.round(1024 * decided.real) + 1j * np.round(1024 * decided.imag)
    chip_error = np.abs(np.fft.fft(np.concatenate([fixed / 1024 - decided, np.zeros(64)])))
    # The RTL's u lies within margin of the model's, so its decision may be any point
    # that a value in that interval decides.
    u = data / d
    near = 0
    ambiguity = 0.0
    for axis in (u.real, u.imag):
        margin = (2.5 / (1024 * d) + 1 / 256
                  + np.abs(axis) * (min(theta_error, 32768) * LSB_RAD + TRK_TABLE))
        own = grid_decide(axis, m)
        spread = np.maximum(np.abs(grid_decide(axis + margin, m) - own),
                            np.abs(grid_decide(axis - margin, m) - own)) * d
        near += int(np.sum(spread > 0))
        ambiguity += 256 * float(np.sum(spread + (spread > 0) / 1024))
    turn = min(2.0, angle_error(c))
    magnitude = 256 * (np.abs(spectrum) + chip_error) + ambiguity
    bound = (256 * chip_error + magnitude * (TRK_TABLE + turn) + TRK_ENGINE * (1 + TRK_TABLE) + 0.5
             + ambiguity)
    return spectrum, bound, near


def run_stream_model(frame, bins_q, beta_q, gi):
    """Returns per block LLR values (float, before rounding), GI results and tracker bins."""
    m = GRID[frame.mod]
    theta = 0
    theta_error = 0.0                           # bound of the RTL's loop phase against theta, LSB
    results = []
    sigma_first = min(max((beta_q - 16384) * 64, 16), (1 << 24) - 1)
    sigma = sigma_first
    for b, bins in enumerate(bins_q):
        y_ifft = np.fft.ifft(bins)
        y_ifft = np.round(y_ifft.real) + 1j * np.round(y_ifft.imag)
        yi = (y_ifft.real.astype(np.int64) * beta_q + 8192) >> 14
        yq = (y_ifft.imag.astype(np.int64) * beta_q + 8192) >> 14
        yi, yq = np.clip(yi, -32768, 32767), np.clip(yq, -32768, 32767)
        ri, rq = yi[448:], yq[448:]
        ci = int(np.sum(gi * ri))
        cq = int(np.sum(gi * rq))
        gi_, gq = ci >> 6, cq >> 6
        csq = ci * ci + cq * cq
        power = int(np.sum(ri * ri + rq * rq))
        err = min(max((64 * power - csq) >> 12, 16), (1 << 24) - 1)
        missed = csq < (1 << 30)
        angle = int(np.round(np.angle(gi_ + 1j * gq) / (2 * np.pi) * 65536)) & 0xFFFF
        # data of this block
        rot = np.exp(-1j * 2 * np.pi * theta / 65536)
        y = (yi[:448] + 1j * yq[:448]) * rot / 1024
        u = y / np.sqrt(DSQ[frame.mod])
        ui = np.clip(u.real, -8191 / 256, 8191 / 256)
        uq = np.clip(u.imag, -8191 / 256, 8191 / 256)
        lam_i = maxlog(ui, m) * DSQ[frame.mod] / (sigma / 2 ** 20)
        lam_q = maxlog(uq, m) * DSQ[frame.mod] / (sigma / 2 ** 20)
        llr = np.concatenate([lam_i, lam_q], axis=1).reshape(-1) * frame.scale / 8
        spectrum, bound, near = track_bins(frame, y, ci + 1j * cq, gi, theta_error)
        results.append((llr, err, missed, spectrum, bound, near))
        diff = (angle - theta) & 0xFFFF
        if diff >= 32768:
            diff -= 65536
        theta = (theta + (diff >> frame.pg)) & 0xFFFF
        # the model's angle is rounded and taken on its own c >> 6
        size = abs(ci + 1j * cq)
        ratio = (TRK_DC + 2 * TRK_TRUNC) / max(size, 1e-9)
        if ratio >= 1:
            phi_error = 32768.0
        else:
            phi_error = (0.5 + np.arcsin(ratio) / LSB_RAD
                         + cordic_error((size - TRK_DC - TRK_TRUNC) / 64))
        theta_error = min(32768.0, theta_error * (1 - 2.0 ** -frame.pg) + phi_error * 2.0 ** -frame.pg + 1)
        sigma = err
    return results


def outer_decide(u, m):
    """Nearest odd integer, an even integer taking the outer point, clamped."""
    sign = np.where(u < 0, -1.0, 1.0)
    return sign * np.minimum(2 * np.floor(np.abs(u) / 2) + 1, 2 ** m - 1)


def direct_track(rng, streams=4, blocks=24):
    """Vectors for a tracker unit of four streams driven with grid values of its own."""
    inputs, outputs, keeps, chip_lines = [], [], [], []
    for b in range(blocks):
        mod = int(rng.integers(0, 3)) if b >= 3 else b
        m = GRID[mod]
        d = np.sqrt(DSQ[mod])
        seq = int(rng.integers(0, 1 << 63)) | (int(rng.integers(0, 2)) << 63)
        gi = np.array([-1.0 if (seq >> n) & 1 else 1.0 for n in range(64)])
        angles = rng.integers(0, 65536, streams)
        keep = int(rng.integers(0, 2))
        gap = int(rng.choice([0, 0, 1, 7, 30]))
        angle_at = int(rng.integers(20, 64))
        done_at = int(rng.integers(20, 64))
        grid = np.zeros((streams, 512, 2), dtype=np.int64)
        for s in range(streams):
            points = 2 * rng.integers(0, 2 ** m, (448, 2)) - (2 ** m - 1)
            noise = np.round(rng.normal(0, 0.5, (448, 2)) * 256)
            values = points * 256 + noise
            special = rng.random((448, 2))
            ties = np.array([0, 512, -512, 1024, -1024, 1536, -1536, 8191, -8191])
            values = np.where(special < 0.05, rng.choice(ties, (448, 2)), values)
            wild = rng.integers(-8191, 8192, (448, 2))
            values = np.where((special >= 0.05) & (special < 0.07), wild, values)
            grid[s, :448] = np.clip(values, -8191, 8191)
            grid[s, 448:] = rng.integers(-8191, 8192, (64, 2))
        header = mod | (keep << 2) | (gap << 3) | (angle_at << 8) | (done_at << 16) | (seq << 24)
        for s in range(streams):
            header |= int(angles[s]) << (88 + 16 * s)
        inputs.append(header)
        for beat in range(64):
            word = 0
            for s in range(streams):
                for lane in range(8):
                    i, q = grid[s, 8 * beat + lane]
                    word |= ((int(q) & 0x3FFF) << 14 | (int(i) & 0x3FFF)) << (224 * s + 28 * lane)
            inputs.append(word)
        keeps.append(keep)
        spectra, bounds, fixed_all = [], [], []
        for s in range(streams):
            point = d * (outer_decide(grid[s, :448, 0] / 256, m)
                         + 1j * outer_decide(grid[s, :448, 1] / 256, m))
            chips = np.concatenate([point, gi.astype(complex)])
            fixed = np.round(1024 * point.real) + 1j * np.round(1024 * point.imag)
            fixed_all.append(np.concatenate([fixed, 1024 * gi.astype(complex)]))
            chip_error = np.abs(np.fft.fft(np.concatenate([fixed / 1024 - point, np.zeros(64)])))
            spectrum = np.fft.fft(chips) * np.exp(1j * angles[s] * LSB_RAD)
            spectra.append(spectrum)
            bounds.append(256 * chip_error + 256 * (np.abs(spectrum) + chip_error) * TRK_TABLE
                          + TRK_ENGINE * (1 + TRK_TABLE) + 0.5)
        for beat in range(64):
            word = 0
            for s in range(streams):
                for lane in range(8):
                    chip = fixed_all[s][8 * beat + lane]
                    word |= (((int(chip.imag) & 0xFFF) << 12) | (int(chip.real) & 0xFFF)) << (
                        192 * s + 24 * lane)
            chip_lines.append(word)
        for beat in range(64):
            word = 0
            for s in range(streams):
                for lane, j in enumerate((1, 6)):
                    k = BITREV[8 * beat + j]
                    value = np.clip(256 * spectra[s][k], -(1 << 17), (1 << 17) - 1)
                    want_i = int(np.round(TRK_FRAC * value.real))
                    want_q = int(np.round(TRK_FRAC * value.imag))
                    limit = int(np.ceil(TRK_FRAC * bounds[s][k])) + 1
                    word |= (((limit & 0xFFFFFFFF) << 64) | ((want_q & 0xFFFFFFFF) << 32)
                             | (want_i & 0xFFFFFFFF)) << (96 * (2 * s + lane))
            outputs.append(word)
    return inputs, outputs, keeps, chip_lines


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    rng = np.random.default_rng(7)
    gi = golay_a(GI_WORD).astype(np.int64)

    frames = [
        Frame(100, 0, 3, 8.0, rng, pg=1),
        Frame(101, 1, 3, 18.0, rng, pg=2),
        Frame(102, 2, 3, 25.0, rng, pg=1),
        Frame(103, 2, 2, 40.0, rng, pg=0, scale=4),
        Frame(104, 1, 2, 20.0, rng, code=ERR_OVERFLOW),
        Frame(105, 0, 0, 20.0, rng, code=ERR_NO_CEF),
        Frame(106, 0, 2, 12.0, rng, missed={1}),
        Frame(107, 1, 5, 20.0, rng, kg=2, missed={1, 2}, code=ERR_TRUNCATED),
        Frame(108, 0, 2, 10.0, rng, pred_var=0.01, ratio=512),
        Frame(109, 1, 2, 20.0, rng, pg=3),
        Frame(110, 0, 4, 30.0, rng, tone=(0.3, 25.25, 1)),
        Frame(111, 1, 3, 30.0, rng, final_gi_chips=14),
        Frame(112, 0, 1, 25.0, rng, final_gi_chips=10),
        Frame(113, 0, 3, 14.0, rng, pg=0, phase=3.0),
        Frame(114, 1, 3, 22.0, rng, pg=0, phase=1.0),
        Frame(115, 2, 4, 32.0, rng, pg=0, phase=2.0),
    ]

    events, bins_lines = [], []
    llr_lines = [[] for _ in range(NS)]
    records, aborts = [], []
    trk_lines, keep_lines = [], []
    ambiguous = 0
    for f in frames:
        m = GRID[f.mod]
        beta = 1 / (1 + f.pred)
        beta_q = [min(int(round((1 / beta) * 16384)), 65535)] * NS
        phase0 = rng.uniform(-f.phase, f.phase, NS)
        drift = rng.uniform(-2e-5, 2e-5, NS)
        blocks_q = [[] for _ in range(NS)]
        for b in range(f.blocks):
            for s in range(NS):
                bits = rng.integers(0, 2, 448 * 2 * m)
                x = np.concatenate([modulate(bits, m), gi.astype(complex)])
                if b in f.missed or (f.code_after is not None and b >= f.code_after):
                    x[448:] = 0
                if f.final_gi_chips is not None and b == f.blocks - 1:
                    x[448 + f.final_gi_chips:] = 0
                noise = np.sqrt(f.var / 2) * (rng.standard_normal(512) + 1j * rng.standard_normal(512))
                n = np.arange(512) + 512 * b
                rx = (x + noise) * np.exp(1j * (phase0[s] + drift[s] * n))
                if f.tone is not None and b >= f.tone[2]:
                    rx = rx + np.sqrt(f.tone[0]) * np.exp(2j * np.pi * f.tone[1] * n / 512)
                spec = np.fft.fft(1024 * beta * rx)
                qi = np.clip(np.round(spec.real), -(1 << 17), (1 << 17) - 1)
                qq = np.clip(np.round(spec.imag), -(1 << 17), (1 << 17) - 1)
                blocks_q[s].append(qi + 1j * qq)
        # bins file, bit-reversed order
        for b in range(f.blocks):
            for beat in range(64):
                word = 0
                for s in range(NS):
                    for j in range(8):
                        k = BITREV[8 * beat + j]
                        v = blocks_q[s][b][k]
                        lane = ((int(v.imag) & 0x3FFFF) << 18) | (int(v.real) & 0x3FFFF)
                        word |= lane << (36 * (8 * s + j))
                bins_lines.append(word)
        # model
        model = [run_stream_model(f, blocks_q[s], beta_q[s], gi) for s in range(NS)]
        # delivery and endings
        run = 0
        delivered = 0
        missed_count = 0
        err_sum = [0] * NS
        counted = 0
        aborted = False
        ended = False
        trunc = False
        beats = [[] for _ in range(NS)]
        for b in range(f.blocks):
            miss = any(model[s][b][2] for s in range(NS))
            last = b == f.blocks - 1
            run = run + 1 if miss else 0
            delivered += 1
            missed_count += int(miss)
            # A missed final GI stays out of the SNR and the GI error test
            if not (last and miss):
                counted += 1
                for s in range(NS):
                    err_sum[s] += model[s][b][1]
            for s in range(NS):
                llr = model[s][b][0]
                for beat in range(14 * m):
                    seg = llr[64 * beat:64 * beat + 64]
                    is_last = last and beat == 14 * m - 1
                    beats[s].append((seg, is_last, is_last and miss))
            if last:
                ended = True
                trunc = trunc or miss
            if not last and miss and f.kg and run >= f.kg:
                aborted = True
                aborts.append(f.frame)
                for s in range(NS):
                    beats[s].append((None, True, True))
                ended = True
                break
        # tracker bins of every block, kept while its LLRs are delivered
        for b in range(f.blocks):
            keep_lines.append(int(b < delivered))
            for beat in range(64):
                word = 0
                for s in range(NS):
                    spectrum, bound = model[s][b][3], model[s][b][4]
                    for lane, j in enumerate((1, 6)):
                        k = BITREV[8 * beat + j]
                        value = np.clip(256 * spectrum[k], -(1 << 17), (1 << 17) - 1)
                        want_i = int(np.round(TRK_FRAC * value.real))
                        want_q = int(np.round(TRK_FRAC * value.imag))
                        limit = int(np.ceil(TRK_FRAC * bound[k])) + 1
                        lane_word = ((limit & 0xFFFFFFFF) << 64) | ((want_q & 0xFFFFFFFF) << 32) | (
                            want_i & 0xFFFFFFFF)
                        word |= lane_word << (96 * (2 * s + lane))
                trk_lines.append(word)
            ambiguous += sum(model[s][b][5] for s in range(NS))
        code = f.code if f.code is not None else ERR_NONE
        if not ended:
            for s in range(NS):
                beats[s].append((None, True, True))
            if code == ERR_NONE:
                trunc = True
        for s in range(NS):
            for seg, tlast, tuser in beats[s]:
                if seg is None:
                    exp = np.zeros(64, dtype=int)
                    hard = (1 << 64) - 1
                else:
                    exp = np.clip(np.round(seg), -31, 31).astype(int)
                    hard = sum(1 << i for i in range(64) if abs(seg[i]) >= LLR_TOL + 0.5)
                word = 0
                for i in range(64):
                    word |= (int(exp[i]) & 0x3F) << (6 * i)
                llr_lines[s].append((int(tlast) << 449) | (int(tuser) << 448) | (hard << 384) | word)
        # record
        snr = []
        gi_error = False
        for s in range(NS):
            if counted:
                snr.append(int(np.round(256 * 10 * np.log10(2 ** 20 * counted / err_sum[s]))) & 0xFFFF)
                gi_error |= 4 * err_sum[s] > counted * max(beta_q[s] - 16384, 0) * f.ratio
            else:
                snr.append(0)
        warn = (int(trunc) << WARN_TRUNCATED) | (int(gi_error) << WARN_GI_ERROR)
        error = ERR_TRUNCATED if aborted else code
        rec = f.frame | (error << 32) | (warn << 40) | (delivered << 48) | (missed_count << 64)
        for s in range(NS):
            rec |= snr[s] << (72 + 16 * s)
        rec |= SNR_TOL << 136
        records.append(rec)
        # input events
        for b in range(f.blocks):
            flags = 1 | (int(b == f.blocks - 1) << 1) | (int(b == 0) << 2) | (m << 4)
            ctx = make_ctx(f.frame, f.mod, f.scale, f.kg, f.pg, f.ratio)
            beta_word = 0
            for s in range(NS):
                beta_word |= beta_q[s] << (16 * s)
            events.append((ctx << (16 * NS + 8)) | (beta_word << 8) | flags)
        ctx = make_ctx(f.frame, f.mod, f.scale, f.kg, f.pg, f.ratio, error=code)
        events.append((ctx << (16 * NS + 8)) | (int(f.blocks == 0) << 2))

    def write(name, lines, digits):
        with open(os.path.join(out, name), "w") as handle:
            for line in lines:
                handle.write(f"{line:0{digits}x}\n")

    width = CTX_W + 16 * NS + 8
    write("events.hex", events, (width + 3) // 4)
    write("bins.hex", bins_lines, (NS * 288 + 3) // 4)
    for s in range(NS):
        write(f"llr_s{s}.hex", llr_lines[s], 113)
    write("records.hex", records, 38)
    write("aborts.hex", aborts or [0], 8)
    write("trk.hex", trk_lines, (NS * 192 + 3) // 4)
    write("trk_keep.hex", keep_lines, 1)

    # tracker unit of the large build, driven directly
    direct_in, direct_out, direct_keep, direct_chips = direct_track(np.random.default_rng(11))
    write("trk4_in.hex", direct_in, 224)
    write("trk4_out.hex", direct_out, 192)
    write("trk4_keep.hex", direct_keep, 1)
    write("trk4_chips.hex", direct_chips, 192)

    # vectoring CORDIC inputs over the range of c >> 6
    cordic_rng = np.random.default_rng(13)
    radius = np.exp(cordic_rng.uniform(np.log(16), np.log(23000), TRK_VECTORS))
    turn = cordic_rng.uniform(-np.pi, np.pi, TRK_VECTORS)
    vec_x = np.clip(np.round(radius * np.cos(turn)), -32768, 32767).astype(int)
    vec_y = np.clip(np.round(radius * np.sin(turn)), -32768, 32767).astype(int)
    write("cordic_in.hex", [((int(x) & 0xFFFF) << 16) | (int(y) & 0xFFFF) for x, y in zip(vec_x, vec_y)], 8)
    write("counts.hex", [len(events), len(bins_lines) // 64, len(llr_lines[0]), len(records), len(aborts),
                         LLR_TOL, TRK_FRAC, TRK_LATENCY, ambiguous, len(direct_keep), TRK_VECTORS,
                         int(round(TRK_TABLE_LSB * 1000)), int(round(TRK_STEPS_LSB * 1000)),
                         TRK_SHIFT_LSB], 8)


if __name__ == "__main__":
    main()
