#!/usr/bin/env python3
"""Slot-stream vectors and expected CIR bursts for the channel estimator unit test."""
import os
import re
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
LANES = 8
XW = 20
XBEAT_W = 640
CTX_W = 592
CFG_WORDS = 24
NVAR_W = 24
TAG_BASE = 0xFFFFC000
ADC_MAX = 2047
PRE_BEATS = 8
POST_BEATS = 8
GAP_BEATS = 16
LARGE_GAP_BEATS = 112                   # the copy alignment keeps the large build busy longer
STEADY = 1 << 18
FULL_BAND = 1 << 19                     # ctl bit with a descriptor: the all-zero fold-ratio table
FOLD_ENTRIES = 52
MARGIN = 6
FINE_BITS = 6                           # sum bits below the tap LSB in the noise sums
FINE_SHIFT = 2 * (FINE_BITS + 1)        # fraction bits of a fine power
NVAR_CLOSE_DB = 0.1                     # expected nvar against the exact one

ERR_STREAM_COUNT = 2
ERR_INPUT = 3
ERR_NO_CEF = 5
ERR_PREEMPTED = 6

WORD_INDEX = {
    "FRAME0": 0, "FRAME1": 1, "FRAME2": 2, "DET0": 3, "DET1": 4, "SYNC0": 5,
    "CFO_LIMIT": 6, "SCO_K": 7, "CE0": 8, "IN0": 9, "IN1": 10, "EQ0": 11,
    "GOLAY_L": 16, "GOLAY_S1": 17, "GOLAY_S2": 18, "GOLAY_S3": 19, "GOLAY_S4": 20,
    "GOLAY_CEF": 21, "GOLAY_MATE": 22, "GOLAY_GI": 23,
}

# Context fields (bit positions)
REC_START = 32
REC_BOUNDARY = 64
REC_ERROR = 96
REC_WARN = 104
REC_NT = 120
REC_SCO = 176
REC_MAIN_TONE = 192
REC_FRAC = 256
ACC_W = 24
ALIGN_SHIFT = 8                         # data LSBs below the alignment's products
ALIGN_TOLERANCE = 1 << 9                # bit of exp_info: taps and nvar compared within tolerance
CTX_CEF_IDX = 480
CTX_LARGE_CEF = 575


def default_words():
    words = [0] * CFG_WORDS
    pattern = re.compile(r"`define\s+AGC_DEF_(\w+)\s+32'h([0-9A-Fa-f_]+)")
    with open(os.path.join(ROOT, "rtl/agc_cfg_defaults.vh")) as handle:
        for line in handle:
            match = pattern.search(line)
            if match and match.group(1) in WORD_INDEX:
                words[WORD_INDEX[match.group(1)]] = int(match.group(2).replace("_", ""), 16)
    return words


def golay(word, log2):
    length = 1 << log2
    a = np.zeros(length, np.int64)
    b = np.zeros(length, np.int64)
    a[0] = b[0] = 1
    delays = []
    for stage in range(log2):
        delay = 1 << ((word >> (3 * stage)) & 7)
        weight = 1 - 2 * ((word >> (24 + stage)) & 1)
        delays.append(delay)
        shifted = np.zeros(length, np.int64)
        shifted[delay:] = b[:length - delay]
        a, b = weight * a + shifted, weight * a - shifted
    assert sorted(delays) == [1 << k for k in range(log2)], "delays are not a permutation"
    assert np.all(np.abs(a) == 1) and np.all(np.abs(b) == 1)
    return a, b


def cef_chips(ga, gb):
    return np.concatenate([-ga, -gb, -ga, gb, -ga, -gb, ga, -gb, -ga, -gb])


def correlate(samples, seq):
    """X[o] = sum_m seq[m] samples[o - N + 1 + m], zero where the window is incomplete."""
    length = len(seq)
    out = np.zeros(len(samples), np.int64)
    out[length - 1:] = np.correlate(samples, seq, mode="valid")
    return out


def sat16(values):
    return np.clip(values, -32768, 32767)


def to_bits(value, width):
    return int(value) & ((1 << width) - 1)


def hex_line(value, width):
    return format(value, "0{}x".format((width + 3) // 4))


class Build:
    def __init__(self, name, chains, streams):
        self.name = name
        self.nc = chains
        self.ns = streams
        self.rng = np.random.default_rng(7 if chains == 2 else 11)
        self.index_rng = np.random.default_rng(5 if chains == 2 else 13)
        self.beats = []
        self.ctl = []
        self.desc_ctx = []
        self.desc_cfg = []
        self.desc_stf = []
        self.exp_ctx = []
        self.exp_nvar = []
        self.exp_info = []
        self.exp_taps = []
        self.defaults = default_words()
        self.tag = TAG_BASE
        self.abort_beat = None

    # STIMULUS
    def junk_beat(self):
        value = 0
        for _ in range(self.nc * 2 * LANES * 4):
            value = (value << XW) | to_bits(self.rng.integers(-(1 << 19), 1 << 19), XW)
        return value

    def add_beat(self, xc, ctl=0):
        self.beats.append(xc)
        self.ctl.append(ctl)
        self.tag = (self.tag + LANES) & 0xFFFFFFFF

    def gap(self, count=None):
        if count is None:
            count = GAP_BEATS if self.ns <= 2 else LARGE_GAP_BEATS
        for _ in range(count):
            self.add_beat(self.junk_beat())

    def descriptor(self, cfg, stf, cef_idx, large, code=0, sco=0, frac=None, own_lags=None):
        ctx = int.from_bytes(self.rng.bytes(CTX_W // 8), "little")
        # The main path lies d samples past whole L-STF periods after START_IDX, and chain c's
        # lock own_lags[c] samples from it
        start = int(self.index_rng.integers(0, 1 << 32))
        shift = int(self.index_rng.integers(0, 32))
        boundary = (start + 64 * int(self.index_rng.integers(0, 1 << 20)) + shift) & 0xFFFFFFFF
        ctx &= ~(0xFFFFFFFF << REC_START) & ~(0xFFFFFFFF << REC_BOUNDARY)
        ctx &= ~(((1 << (16 * self.nc)) - 1) << REC_MAIN_TONE)
        ctx |= (start << REC_START) | (boundary << REC_BOUNDARY)
        for chain, lag in enumerate(own_lags or [0] * self.nc):
            ctx |= ((shift + lag) & 0xFFFF) << (REC_MAIN_TONE + 16 * chain)
        if self.ns > 2:
            # The SCO and the fractional timing set the copy alignment of the large build.
            ctx &= ~(0xFFFF << REC_SCO) & ~(((1 << (16 * self.nc)) - 1) << REC_FRAC)
            ctx |= (sco & 0xFFFF) << REC_SCO
            for chain, value in enumerate(frac or [0] * self.nc):
                ctx |= (value & 0xFFFF) << (REC_FRAC + 16 * chain)
        ctx &= ~(0xFF << REC_ERROR)
        ctx |= code << REC_ERROR
        ctx &= ~(0xFF << REC_NT)
        ctx &= ~(0xFFFFFFFF << CTX_CEF_IDX)
        ctx |= (cef_idx & 0xFFFFFFFF) << CTX_CEF_IDX
        ctx &= ~(1 << CTX_LARGE_CEF)
        ctx |= int(large) << CTX_LARGE_CEF
        ctx &= ~(1 << REC_WARN)
        cfg_value = 0
        for index, word in enumerate(cfg):
            cfg_value |= (word & 0xFFFFFFFF) << (32 * index)
        stf_value = 0
        for chain, power in enumerate(stf):
            stf_value |= (int(power) & 0xFFFFFFFF) << (32 * chain)
        self.desc_ctx.append(ctx)
        self.desc_cfg.append(cfg_value)
        self.desc_stf.append(stf_value)
        return len(self.desc_ctx) - 1, ctx

    def expect(self, ctx, nvar, taps_lines, ce_fail, tolerance=False):
        nvar_value = 0
        for chain, value in enumerate(nvar):
            nvar_value |= int(value) << (NVAR_W * chain)
        self.exp_info.append((len(taps_lines) & 0xFF) | (int(ce_fail) << 8) |
                             (ALIGN_TOLERANCE if tolerance else 0) | (len(self.exp_taps) << 16))
        self.exp_ctx.append(ctx)
        self.exp_nvar.append(nvar_value)
        self.exp_taps.extend(taps_lines)

    def expect_error(self, ctx, code, ce_fail=False):
        ctx = (ctx & ~(0xFF << REC_ERROR)) | (code << REC_ERROR)
        self.expect(ctx, [0] * self.nc, [0], ce_fail)

    # CHANNEL AND CORRELATIONS
    def frame(self, cef_log2=7, pre_lags=16, cir_len=64, large=False, channel=None,
              sigma=0.0, stf_scale=0.0, abort_at=None, extra_error_at=None, late=False,
              check_invariant=False, golay_words=None, desc_at=None, abort_after_last=None,
              pre_ratio=None, sco=0, frac=None, full_band=False, own_lags=None):
        nc, ns = self.nc, self.ns
        own = list(own_lags or [0] * nc)
        fold = FULL_BAND if full_band else 0
        large = large and ns > 2
        cfg = list(self.defaults)
        cfg[0] = (cfg[0] & ~(0xF << 8)) | (cef_log2 << 8)
        cfg[2] = (cfg[2] & ~((0x7F << 16) | (0x3F << 24))) | (cir_len << 16) | (pre_lags << 24)
        if golay_words:
            cfg[WORD_INDEX["GOLAY_CEF"]], cfg[WORD_INDEX["GOLAY_MATE"]] = golay_words
        if pre_ratio is not None:
            cfg[WORD_INDEX["CE0"]] = (cfg[WORD_INDEX["CE0"]] & ~0xFFFF) | pre_ratio
        n = 1 << cef_log2
        lead = pre_lags + MARGIN
        assert lead + cir_len <= n, "window too short for the margin and the cut"
        ga_a, gb_a = golay(cfg[WORD_INDEX["GOLAY_CEF"]], cef_log2)
        ga_b, gb_b = golay(cfg[WORD_INDEX["GOLAY_MATE"]], cef_log2)
        copies = 2 if large else 1
        cef_len = 10 * n * copies

        span_beats = PRE_BEATS
        first_tag = self.tag
        cef_idx = (first_tag + LANES * span_beats) & 0xFFFFFFFF
        beats = span_beats + cef_len // LANES + POST_BEATS
        pad = 4 * n + 64
        total = LANES * beats + 2 * pad
        base = LANES * span_beats + pad

        # Transmitted chips, with random chips around the CEF
        chips = []
        for stream in range(ns):
            ga, gb = (ga_a, gb_a) if stream % 2 == 0 else (ga_b, gb_b)
            one = cef_chips(ga, gb)
            cef = np.concatenate([one, -one if stream >= 2 else one]) if large else one
            x = self.rng.choice([-1, 1], size=total).astype(np.int64)
            x[base:base + cef_len] = cef
            chips.append(x)

        def receive(streams_on, noise):
            rx_i = np.zeros((nc, total))
            rx_q = np.zeros((nc, total))
            for chain in range(nc):
                for stream in streams_on:
                    for lag, gain in channel[chain][stream].items():
                        shifted = np.roll(chips[stream], lag)
                        rx_i[chain] += gain.real * shifted
                        rx_q[chain] += gain.imag * shifted
            if noise > 0:
                rx_i += self.rng.normal(0, noise, rx_i.shape)
                rx_q += self.rng.normal(0, noise, rx_q.shape)
            rx_i = np.clip(np.rint(rx_i), -ADC_MAX, ADC_MAX).astype(np.int64)
            rx_q = np.clip(np.rint(rx_q), -ADC_MAX, ADC_MAX).astype(np.int64)
            corr = {}
            for chain in range(nc):
                for slot, (ga, gb) in enumerate([(ga_a, gb_a), (ga_b, gb_b)]):
                    corr[chain, slot] = (
                        correlate(rx_i[chain], ga), correlate(rx_q[chain], ga),
                        correlate(rx_i[chain], gb), correlate(rx_q[chain], gb))
            return corr

        def accumulate(corr):
            """C(tau) of the frame format note, per chain and stream, as I and Q."""
            lags = np.arange(-lead, n - lead)
            result = {}
            for chain in range(nc):
                per_slot = []
                for slot in range(2):
                    xa_i, xa_q, xb_i, xb_q = corr[chain, slot]
                    copy_sums = []
                    for copy in range(copies):
                        start = base + copy * 10 * n
                        e = [start + n * (2 + k) - 1 for k in range(4)]
                        f = [start + n * (6 + k) - 1 for k in range(4)]
                        parts = []
                        for xa, xb in ((xa_i, xb_i), (xa_q, xb_q)):
                            parts.append(-xb[e[0] + lags] - xa[e[1] + lags] + xb[e[2] + lags]
                                         - xa[e[3] + lags] - xb[f[0] + lags] + xa[f[1] + lags]
                                         - xb[f[2] + lags] - xa[f[3] + lags])
                        copy_sums.append(parts)
                    per_slot.append(copy_sums)
                aligned = None
                if large and cef_log2 >= 7:
                    aligned = [align_copies(sums, chain, lead + cir_len) for sums in per_slot]
                for stream in range(ns):
                    sums = per_slot[stream % 2]
                    if aligned is not None:
                        value = aligned[stream % 2][0 if stream < 2 else 1]
                    elif large:
                        sign = 1 if stream < 2 else -1
                        value = [sums[0][p] + sign * sums[1][p] for p in range(2)]
                    else:
                        value = sums[0]
                    result[chain, stream] = value
            return result

        def align_copies(sums, chain, window):
            """Copy sums with the window positions moved by the RTL's filter, its taps those
            of the model within one LSB. The filter adds to each lag the correction of both
            copies, the kept taps less the unit centre tap applied to the lags without their
            low ALIGN_SHIFT bits."""
            phase = ((frac or [0] * nc)[chain] & 0xFFF) / 4096.0
            delay = 5.0 * n * sco * 2.0 ** -28
            corrections = []
            for copy, copy_delay in enumerate((delay, -delay)):
                taps = align_taps(n, phase, copy_delay, [0] * FOLD_ENTRIES if full_band else None) * 4096
                real = np.rint(taps.real).astype(np.int64)
                real[8] -= 4096
                nyquist = int(np.rint(taps[9].imag))
                coarse = [sums[copy][0] >> ALIGN_SHIFT, sums[copy][1] >> ALIGN_SHIFT]
                total = np.zeros((2, window), np.int64)
                for position in range(window):
                    alt_re = 0
                    alt_im = 0
                    for k in range(-8, 9):
                        source = (position - k) % n
                        value_re = int(coarse[0][source])
                        value_im = int(coarse[1][source])
                        total[0, position] += int(real[k + 8]) * value_re
                        total[1, position] += int(real[k + 8]) * value_im
                        sign = -1 if k % 2 else 1
                        alt_re += sign * value_re
                        alt_im += sign * value_im
                    total[0, position] += nyquist * alt_im
                    total[1, position] -= nyquist * alt_re
                corrections.append(total)
            limit = (1 << (ACC_W - 1)) - 1
            half = 1 << (11 - ALIGN_SHIFT)
            result = []
            for sign in (1, -1):
                moved = []
                for part in range(2):
                    value = sums[0][part] + sign * sums[1][part]
                    value = value.astype(np.int64).copy()
                    step = (corrections[0][part] + sign * corrections[1][part] + half) >> (12 - ALIGN_SHIFT)
                    value[:window] = np.clip(value[:window] + step, -limit - 1, limit)
                    moved.append(value)
                result.append(moved)
            return result

        gain_total = 16 * n if large else 8 * n
        if check_invariant:
            lags = np.arange(-lead, n - lead)
            for on in range(ns):
                acc = accumulate(receive([on], 0.0))
                for chain in range(nc):
                    for stream in range(ns):
                        want_i = np.zeros(len(lags), np.int64)
                        want_q = np.zeros(len(lags), np.int64)
                        if stream == on:
                            for lag, gain in channel[chain][stream].items():
                                assert -lead <= lag < n - lead, "tap outside the capture"
                                want_i[lag + lead] = int(gain.real) * gain_total
                                want_q[lag + lead] = int(gain.imag) * gain_total
                        got_i, got_q = acc[chain, stream]
                        assert np.array_equal(got_i, want_i) and np.array_equal(got_q, want_q), \
                            f"noiseless invariant fails: chain {chain} stream {stream} from {on}"

        corr = receive(range(ns), sigma)
        acc = accumulate(corr)

        # Taps and powers
        shift = cef_log2 + (1 if large else 0)
        taps = {}
        power = {}
        fine_power = {}
        exact_power = {}
        for key, (acc_i, acc_q) in acc.items():
            tap_i = sat16((acc_i + (1 << (shift - 1))) >> shift)
            tap_q = sat16((acc_q + (1 << (shift - 1))) >> shift)
            taps[key] = (tap_i, tap_q)
            power[key] = tap_i * tap_i + tap_q * tap_q
            # Each part as 2^(FINE_BITS + 1) h plus the odd error from the bits below the LSB
            parts = []
            for tap, value in ((tap_i, acc_i), (tap_q, acc_q)):
                below = ((value + (1 << (shift - 1))) >> (shift - FINE_BITS)) & ((1 << FINE_BITS) - 1)
                parts.append((tap << (FINE_BITS + 1)) + 2 * below + 1 - (1 << FINE_BITS))
            fine_power[key] = parts[0] * parts[0] + parts[1] * parts[1]
            exact_power[key] = (acc_i.astype(float) ** 2 + acc_q.astype(float) ** 2) / 4.0 ** shift
            if check_invariant and sigma == 0:
                for lag, gain in channel[key[0]][key[1]].items():
                    assert tap_i[lag + lead] == 8 * int(gain.real)

        def at(values, lag):
            return int(values[lag + lead])

        # Precursor search and cut
        pre_ratio = cfg[WORD_INDEX["CE0"]] & 0xFFFF
        spread_ratio = cfg[WORD_INDEX["CE0"]] >> 16
        cef_ratio = cfg[WORD_INDEX["SYNC0"]] >> 16
        # The main tap is the stronger of lag 0 and the chain's own lag inside the window, and
        # n_r(s) lies at or before the own lag clamped to -W_P .. 0
        main = [max(at(power[s, s], 0), at(power[s, s], own[s]) if -lead <= own[s] < n - lead else 0)
                for s in range(ns)]
        found = []
        for s in range(ns):
            first = 0
            for lag in range(-pre_lags, -1):
                if at(power[s, s], lag) * pre_ratio > 256 * main[s]:
                    first = lag
                    break
            found.append(min(first, max(min(own[s], 0), -pre_lags)))
        timing = min(found)
        cut = timing - MARGIN
        outside = [lag for lag in range(-lead, n - lead)
                   if not cut <= lag < cut + cir_len]

        # Noise, spread and CEF check
        count = n - cir_len
        recip = ((1 << 25) + count) // (2 * count)
        streams_log2 = 2 if ns > 2 else 1
        gain_log2 = cef_log2 + 3 - streams_log2 + (1 if large else 0)
        nvar = []
        spread = False
        for chain in range(nc):
            total_power = sum(at(fine_power[chain, s], lag) for s in range(ns) for lag in outside)
            nvar.append(min((1 << 24) - 1, (total_power * recip * (1 << gain_log2) + (1 << (23 + FINE_SHIFT)))
                            >> (24 + FINE_SHIFT)))
            # The variance from the unrounded sums, in UQ18.6
            positions = np.array(outside) + lead
            exact = (sum(np.sum(exact_power[chain, s][positions]) for s in range(ns)) / count
                     * 2.0 ** gain_log2)
            if exact > 0:
                error_db = 10.0 * np.log10(max(nvar[-1], 0.5) / exact)
                assert abs(error_db) <= NVAR_CLOSE_DB or abs(nvar[-1] - exact) <= 1.0, \
                    f"chain {chain} nvar {nvar[-1]} against {exact:.2f} from the unrounded sums"
            for s in range(ns):
                for lag in outside:
                    if 256 * at(power[chain, s], lag) > spread_ratio * main[chain]:
                        spread = True
        stf = [int(stf_scale * main[c]) & 0xFFFFFFFF for c in range(nc)]
        weak = any(256 * main[s] < cef_ratio * stf[s] for s in range(ns))

        # Beats of the span
        first_sample = cef_idx + 2 * n - 1 - lead
        last_sample = first_sample + (18 * n if large else 8 * n) - 1
        desc_beat = 0 if not late else ((first_sample - first_tag) & 0xFFFFFFFF) // LANES + 2
        last_beat = ((last_sample - first_tag) & 0xFFFFFFFF) // LANES
        if abort_after_last is not None:
            abort_at = last_beat + abort_after_last
        desc, ctx = self.descriptor(cfg, stf, cef_idx, large, sco=sco, frac=frac, own_lags=own)
        if desc_at is not None:
            self.ctl[desc_at] |= 1 | (desc << 8) | STEADY | fold
            desc_beat = None
        abort_code = ERR_PREEMPTED
        error_desc = None
        for beat in range(beats):
            value = 0
            for chain in reversed(range(nc)):
                for slot in reversed(range(2)):
                    xa_i, xa_q, xb_i, xb_q = corr[chain, slot]
                    for lane in reversed(range(LANES)):
                        o = base - LANES * span_beats + LANES * beat + lane
                        for part in (xb_q, xb_i, xa_q, xa_i):
                            value = (value << XW) | to_bits(part[o], XW)
            ctl = 0
            if beat == desc_beat:
                ctl |= 1 | (desc << 8) | fold
            if abort_at is not None and beat == abort_at:
                ctl |= (1 << 16) | (abort_code << 24)
                self.abort_beat = len(self.beats)
            if extra_error_at is not None and beat == extra_error_at:
                error_desc, error_ctx = self.descriptor(cfg, stf, 0, False, ERR_STREAM_COUNT)
                ctl |= 1 | (error_desc << 8)
            if beat == last_beat:
                ctl |= 1 << 17
            if abort_after_last is not None and last_beat < beat <= abort_at:
                ctl |= STEADY
            self.add_beat(value, ctl)

        # Expected bursts, in descriptor order
        if abort_at is not None:
            self.expect_error(ctx, abort_code)
        elif late or weak:
            self.expect_error(ctx, ERR_NO_CEF, ce_fail=True)
        else:
            out_ctx = ctx & ~(0xFF << REC_NT)
            out_ctx |= (timing & 0xFF) << REC_NT
            out_ctx |= int(spread) << REC_WARN
            lines = []
            for beat in range((cir_len + 7) // 8):
                line = 0
                for chain in range(nc):
                    for s in range(ns):
                        tap_i, tap_q = taps[chain, s]
                        for lane in range(LANES):
                            k = 8 * beat + lane
                            if k < cir_len:
                                word = (to_bits(at(tap_q, cut + k), 16) << 16) | to_bits(at(tap_i, cut + k), 16)
                                line |= word << (32 * (8 * (chain * ns + s) + lane))
                lines.append(line)
            self.expect(out_ctx, nvar, lines, False, tolerance=large and (sco != 0 or any(frac or [])))
        if error_desc is not None:
            self.expect(error_ctx, [0] * self.nc, [0], False)
        summary = f"{self.name}: N_C {n} W_P {pre_lags} L_CIR {cir_len} n_t {timing} spread {int(spread)}"
        summary += f" weak {int(weak)} own {own} nvar {nvar}"
        print(summary)

    def error_only(self, code):
        cfg = list(self.defaults)
        desc, ctx = self.descriptor(cfg, [0] * self.nc, 0, False, code)
        self.add_beat(self.junk_beat(), 1 | (desc << 8))
        self.expect(ctx, [0] * self.nc, [0], False)

    # OUTPUT
    def write(self, out_dir):
        nc, ns = self.nc, self.ns
        files = {
            "beats": (self.beats, nc * 2 * XBEAT_W),
            "ctl": (self.ctl, 32),
            "desc_ctx": (self.desc_ctx, CTX_W),
            "desc_cfg": (self.desc_cfg, 32 * CFG_WORDS),
            "desc_stf": (self.desc_stf, 32 * nc),
            "exp_ctx": (self.exp_ctx, CTX_W),
            "exp_nvar": (self.exp_nvar, NVAR_W * nc),
            "exp_info": (self.exp_info, 32),
            "exp_taps": (self.exp_taps, nc * ns * LANES * 32),
        }
        for name, (rows, width) in files.items():
            with open(os.path.join(out_dir, f"{self.name}_{name}.hex"), "w") as handle:
                for row in rows:
                    handle.write(hex_line(row, width) + "\n")
        with open(os.path.join(out_dir, f"{self.name}_count.hex"), "w") as handle:
            for value in (len(self.beats), len(self.desc_ctx), len(self.exp_ctx), len(self.exp_taps)):
                handle.write(hex_line(value, 32) + "\n")


def align_holder(agc_rx, fold_table):
    """The settings of the model's tap rule, for its align_taps alone."""
    import types
    names = ("ALIGN_HALF", "ALIGN_TAP_BITS", "ALIGN_WIDE_MAX", "ALIGN_NARROW_MAX", "ALIGN_NYQUIST_MAX")
    return types.SimpleNamespace(fold_table=fold_table,
                                 **{name: getattr(agc_rx.Receiver, name) for name in names})


def align_taps(length, phase, delay, fold_table=None):
    """The model's kept alignment taps of one copy, with the reset fold-ratio table unless
    another is given."""
    sys.path.insert(0, os.path.join(ROOT, "dv/model"))
    import agc_rx
    holder = align_holder(agc_rx, fold_table)
    return agc_rx.Receiver.align_taps(holder, length, phase, delay)


def sparse_channel(rng, chains, streams, extra=None):
    channel = []
    for chain in range(chains):
        row = []
        for stream in range(streams):
            main = 200 if chain == stream else 60
            taps = {0: complex(main, int(rng.integers(-40, 40)))}
            for lag in rng.choice(np.arange(1, 40), size=3, replace=False):
                taps[int(lag)] = complex(int(rng.integers(-30, 30)), int(rng.integers(-30, 30)))
            row.append(taps)
        channel.append(row)
    for (chain, stream, lag, gain) in (extra or []):
        channel[chain][stream][lag] = gain
    return channel


def build(name, chains, streams, out_dir):
    bench = Build(name, chains, streams)
    rng = bench.rng
    large = streams > 2
    bench.gap()

    # Noiseless, precursor inside the window and one exactly at the flag boundary
    channel = sparse_channel(rng, chains, streams, [
        (0, 0, -5, complex(80, 0)),
        (1, 1, -3, complex(50, 0)),
    ])
    channel[1][1][0] = complex(200, 0)
    bench.frame(channel=channel, large=large, check_invariant=True)
    bench.gap()

    # Precursor on the search window edge, and a late tap beyond the cut
    channel = sparse_channel(rng, chains, streams, [
        (1, 1, -16, complex(100, 40)),
        (0, 1, 70, complex(0, 70)),
    ])
    bench.frame(channel=channel, large=large, check_invariant=True)
    bench.gap()

    # Unaligned window and cut, with noise
    channel = sparse_channel(rng, chains, streams, [(0, 0, -9, complex(90, -20))])
    bench.frame(channel=channel, large=large, pre_lags=13, cir_len=37, sigma=12.0,
                check_invariant=True)
    bench.gap()

    # Weak CEF against the STF power
    channel = sparse_channel(rng, chains, streams)
    bench.frame(channel=channel, large=large, sigma=6.0, stf_scale=8.0)
    bench.gap()

    # Abort in the middle of the capture
    channel = sparse_channel(rng, chains, streams)
    bench.frame(channel=channel, large=large, sigma=6.0, abort_at=PRE_BEATS + 60)
    bench.gap()

    # An error descriptor queued behind a capture
    channel = sparse_channel(rng, chains, streams)
    bench.frame(channel=channel, large=large, sigma=20.0, extra_error_at=PRE_BEATS + 70)
    bench.gap()

    # Widest search window with a precursor on its edge and a short cut
    channel = sparse_channel(rng, chains, streams, [(0, 0, -32, complex(120, 0))])
    bench.frame(channel=channel, large=large, pre_lags=32, cir_len=8, check_invariant=True)
    bench.gap()

    # Shorter CEF
    channel = sparse_channel(rng, chains, streams, [(1, 1, -2, complex(100, 0))])
    short_delays = sum(exponent << (3 * stage) for stage, exponent in enumerate([1, 3, 0, 5, 2, 4]))
    bench.frame(channel=channel, large=large, cef_log2=6, pre_lags=8, cir_len=24, sigma=10.0,
                check_invariant=True, golay_words=(0x12000000 | short_delays, 0x13000000 | short_delays))
    bench.gap()

    # Longer CEF, with a tap at lag 150 that a window of 128 lags would fold onto lag 22
    channel = sparse_channel(rng, chains, streams, [(0, 0, -6, complex(90, 0)),
                                                    (1, 0, 150, complex(40, -30))])
    long_delays = sum(exponent << (3 * stage) for stage, exponent in enumerate([1, 3, 0, 5, 2, 6, 4, 7]))
    bench.frame(channel=channel, large=large, cef_log2=8, sigma=10.0, check_invariant=True,
                golay_words=(0x32000000 | long_delays, 0x33000000 | long_delays))
    bench.gap()

    # Error descriptor while idle, then a capture armed too late
    bench.error_only(ERR_INPUT)
    bench.gap(4)
    channel = sparse_channel(rng, chains, streams)
    bench.frame(channel=channel, large=large, sigma=6.0, late=True)
    bench.gap()

    # Next descriptor on the beat after an abort, and on the beat before one
    # An abort 5 beats after the last captured beat meets the first re-read request. At 8
    # beats the tap stage holds a re-read word of precursor lags when the flush comes, and
    # a stray beat from it would land in the noise sums of the next frame.
    for abort_delay in (5, 8):
        for offset in (1, -1):
            channel = sparse_channel(rng, chains, streams)
            bench.frame(channel=channel, large=large, sigma=6.0, abort_after_last=abort_delay)
            bench.gap()
            channel = sparse_channel(rng, chains, streams, [(0, 0, -4, complex(90, 30))])
            bench.frame(channel=channel, large=large, cir_len=16, sigma=8.0,
                        desc_at=bench.abort_beat + offset)
            bench.gap()

    # Next descriptor while the slot stream is still inside the window of an aborted capture.
    # The beats around the arm come without bubbles, so the first beat after it lies inside
    # the old window.
    channel = sparse_channel(rng, chains, streams)
    bench.frame(channel=channel, large=large, sigma=6.0, abort_at=PRE_BEATS + 40)
    inside = bench.abort_beat + 1
    channel = sparse_channel(rng, chains, streams, [(1, 1, -6, complex(80, -20))])
    bench.frame(channel=channel, large=large, sigma=6.0, desc_at=inside)
    for beat in range(inside, inside + 8):
        bench.ctl[beat] |= STEADY
    bench.gap()

    # Clean frame after all of the above
    channel = sparse_channel(rng, chains, streams, [(0, 0, -1, complex(150, 0))])
    bench.frame(channel=channel, large=large, sigma=4.0)
    bench.gap()

    # Precursor power just above and just below the flag threshold. With a main tap of 200,
    # (39 + 40j) 3281 and (30 + 37j) 4513 put P_ss(-3) r_p at 256 P_m + 64 and 256 P_m - 192,
    # so only the bits dropped by the division by 256 decide.
    for pre_ratio, gain in ((3281, complex(39, 40)), (4513, complex(30, 37))):
        channel = sparse_channel(rng, chains, streams, [(1, 1, -3, gain)])
        channel[1][1][0] = complex(200, 0)
        bench.frame(channel=channel, large=large, pre_ratio=pre_ratio, check_invariant=True)
        bench.gap()

    # Margin taps: a weak tap inside the cut ahead of n_t, a strong one ahead of the search
    # window, and taps on both sides of the cut's end
    margin_taps = [(0, 0, -MARGIN // 2 - 1, complex(30, 0)), (0, 0, -16 - MARGIN // 2, complex(90, 0)),
                   (0, 1, 64 - MARGIN - 1, complex(25, 0)), (1, 1, 64 - MARGIN, complex(25, 0))]
    channel = sparse_channel(rng, chains, streams, margin_taps)
    bench.frame(channel=channel, large=large, check_invariant=True)
    bench.gap()

    # Precursor on the search window edge and a tap on the first captured lag, where the cut
    # then starts
    channel = sparse_channel(rng, chains, streams, [(1, 1, -16, complex(100, 0)),
                                                    (0, 1, -16 - MARGIN, complex(40, 20))])
    bench.frame(channel=channel, large=large, sigma=3.0, check_invariant=True)
    bench.gap()

    # Strong taps at -1 on one diagonal and at -1 and -2 on the other: lag -1 is never
    # flagged, so n_t is -2
    channel = sparse_channel(rng, chains, streams, [(0, 0, -1, complex(150, 0)),
                                                    (1, 1, -1, complex(150, 0)),
                                                    (1, 1, -2, complex(120, 0))])
    bench.frame(channel=channel, large=large, sigma=2.0, check_invariant=True)
    bench.gap()

    # W_P + M_P + L_CIR = N_C, precursor on the window edge
    channel = sparse_channel(rng, chains, streams, [(0, 0, -8, complex(110, 0)),
                                                    (1, 0, -8 - MARGIN, complex(0, 30))])
    bench.frame(channel=channel, large=large, cef_log2=6, pre_lags=8, cir_len=64 - 8 - MARGIN,
                sigma=5.0, check_invariant=True,
                golay_words=(0x12000000 | short_delays, 0x13000000 | short_delays))
    bench.gap()

    # Copy alignment at +60 and -100 ppm, with the chains spread over the sampling phase, and
    # one chain's moved phase on the folded null
    if large:
        phases = [int(value) for value in rng.integers(-2048, 2048, size=chains)]
        channel = sparse_channel(rng, chains, streams, [(0, 0, -5, complex(70, 10))])
        bench.frame(channel=channel, large=large, sigma=6.0, sco=16106, frac=phases)
        bench.gap()
        channel = sparse_channel(rng, chains, streams)
        bench.frame(channel=channel, large=large, cef_log2=8, sigma=6.0, sco=-26844,
                    frac=[int(value) for value in rng.integers(-2048, 2048, size=chains)],
                    golay_words=(0x32000000 | long_delays, 0x33000000 | long_delays))
        bench.gap()
        # The all-zero table of a full-band pulse keeps the delay factor alone, whose Nyquist
        # bin gives every tap an imaginary part.
        channel = sparse_channel(rng, chains, streams, [(0, 0, -3, complex(60, -20))])
        bench.frame(channel=channel, large=large, sigma=6.0, sco=-16106, full_band=True,
                    frac=[int(value) for value in rng.integers(-2048, 2048, size=chains)])
        bench.gap()
        null = 2048 - ((5 * 16106 << 7) >> 16)
        channel = sparse_channel(rng, chains, streams)
        bench.frame(channel=channel, large=large, pre_lags=32, sigma=6.0, sco=16106,
                    frac=[null, 0, 1024, -1024])
        bench.gap()

    # Chains whose paths lie apart from the main path. The STF power puts the CEF floor at
    # half the path's power, so a check at lag 0 would fail every one of these frames.
    cef_ratio = bench.defaults[WORD_INDEX["SYNC0"]] >> 16
    half_floor = 128.0 / cef_ratio
    apart = [
        # chain 1 one sample late, as a half-sample tie resolves
        (dict(), [(1, 1, 1)]),
        # chain 0 three samples early, below the precursor ratio, so the own lag sets n_t
        (dict(pre_ratio=200), [(0, 0, -3)]),
        # chain 1 one sample early, n_t on lag -1
        (dict(), [(1, 1, -1)]),
        # chain 0 ahead of the search window, n_t clamped to -W_P
        (dict(), [(0, 0, -20)]),
    ]
    for settings, moves in apart:
        channel = sparse_channel(rng, chains, streams)
        own = [0] * chains
        for chain, stream, lag in moves:
            gain = channel[chain][stream].pop(0)
            channel[chain][stream].pop(lag, None)
            channel[chain][stream][lag] = gain
            own[chain] = lag
        bench.frame(channel=channel, large=large, sigma=3.0, stf_scale=half_floor, own_lags=own,
                    **settings)
        bench.gap()
    # An own lag past the window end is not searched, and lag 0 stays the main tap
    channel = sparse_channel(rng, chains, streams)
    bench.frame(channel=channel, large=large, cef_log2=6, pre_lags=32, cir_len=16, sigma=3.0,
                stf_scale=half_floor, own_lags=[0, 30] + [0] * (chains - 2),
                golay_words=(0x12000000 | short_delays, 0x13000000 | short_delays))
    bench.gap()
    # Noise a few dB below the gain target, where the noise power of a tap lies below a
    # quarter of its LSB squared, in the small and the large capture at N_C = 128 and 256
    channel = sparse_channel(rng, chains, streams)
    bench.frame(channel=channel, large=large, sigma=0.7)
    bench.gap()
    channel = sparse_channel(rng, chains, streams)
    bench.frame(channel=channel, large=large, cef_log2=8, sigma=0.5,
                golay_words=(0x32000000 | long_delays, 0x33000000 | long_delays))
    bench.gap(40)
    bench.write(out_dir)


def align_tables():
    """The reset table, all zeros and the table of a 0.1 raised cosine, UQ1.15."""
    import agc_rx
    bins = np.arange(agc_rx.EDGE_FIRST, 257)
    return [[int(np.floor(value * 32768.0 + 0.5)) for value in agc_rx.fold_ratio(bins, roll_off)]
            if roll_off else [0] * len(bins) for roll_off in (0.2, 0.0, 0.1)]


def align_vectors(out_dir):
    """Settings and the model's rounded taps of both copies for the tap generator."""
    sys.path.insert(0, os.path.join(ROOT, "dv/model"))
    import agc_rx
    rng = np.random.default_rng(7)
    tables = align_tables()
    holder = align_holder(agc_rx, None)
    settings = []
    # Four consecutive sets share all but the phase and run together, one a chain.
    for log2 in (7, 8, 6):
        for rate in (16106, -16106, 0, 26844, 32767, -32768, int(rng.integers(-16384, 16384))):
            phases = (int(rng.integers(0, 65536)), 32768, 32768 - (5 * rate << log2 >> 12), 61440)
            for table in range(len(tables)):
                for phase in phases:
                    settings.append((log2, rate, phase & 0xFFFF, table))
    lines = {"set": [], "fold": [], "taps1": [], "taps2": []}
    for log2, rate, phase, table in settings:
        holder.fold_table = tables[table]
        length = 1 << log2
        delay = 5.0 * length * rate * 2.0 ** -28
        words = []
        for copy_delay in (delay, -delay):
            taps = agc_rx.Receiver.align_taps(holder, length, phase / 65536.0, copy_delay)
            word = 0
            for index, tap in enumerate(taps):
                real = int(round(tap.real * 4096)) & 0xFFFF
                imag = int(round(tap.imag * 4096)) & 0xFFFF
                word |= (real | imag << 16) << (32 * index)
            words.append(word)
        fold = 0
        for index, value in enumerate(tables[table]):
            fold |= value << (16 * index)
        lines["set"].append(hex_line(log2 << 32 | (rate & 0xFFFF) << 16 | phase, 40))
        lines["fold"].append(hex_line(fold, 832))
        lines["taps1"].append(hex_line(words[0], 544))
        lines["taps2"].append(hex_line(words[1], 544))
    for name, rows in lines.items():
        with open(os.path.join(out_dir, f"align_{name}.hex"), "w") as handle:
            handle.write("\n".join(rows) + "\n")
    with open(os.path.join(out_dir, "align_count.hex"), "w") as handle:
        handle.write("%08x\n" % len(settings))


def main():
    out_dir = sys.argv[1]
    os.makedirs(out_dir, exist_ok=True)
    build("small", 2, 2, out_dir)
    build("large", 4, 4, out_dir)
    align_vectors(out_dir)


if __name__ == "__main__":
    main()
