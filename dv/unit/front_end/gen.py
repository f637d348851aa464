#!/usr/bin/env python3
"""Vectors for the front-end testbench: one cycle script per case and the expected
descriptors, abort messages and events, all taken from the transmit timing."""

import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

import agc_channel  # noqa: E402
import agc_config  # noqa: E402
import agc_tx  # noqa: E402

LANES = 8
NUM_CHAINS = 2
NUM_STREAMS = 2
SNR_DB = 40.0
CROSS_DB = -15.0
TAIL_BEATS = 120

# CONTROL BITS OF A CYCLE
RUN = 1 << 4
REC_FREE = 1 << 5
TERM_FREE = 1 << 6
CE_FAIL = 1 << 7
GI_ABORT = 1 << 8
CE_FREE = 1 << 9
GI_FRAME_SHIFT = 10

# MESSAGE KINDS OF A FRAME
ENDS_WITH_DESCRIPTOR = 0
ENDS_WITH_CE_ABORT = 1
ENDS_WITH_DATA_ABORT = 2
ENDS_SILENT = 3

# FIELDS TO COMPARE
CHECK_BOUNDARY = 1
CHECK_CEF = 2
CHECK_DATA = 4
CHECK_CFO = 8
CHECK_STF = 16
CHECK_DET = 32
CHECK_ALIGN = 64
CHECK_ALL = 127

ERR_NONE = 0
ERR_NO_BOUNDARY = 1
ERR_STREAM_COUNT = 2
ERR_INPUT = 3
ERR_TRUNCATED = 4
ERR_PREEMPTED = 6
ERR_STOPPED = 8

CFO_TOL = 50
DROPOUT_CHIP = 1136               # STF chip where chain 1 falls silent in dropout_fine
MASKING_GAIN = 3.0                # inverted period of boundary_without_peak, 10 dB above the L-STF


def cfo_record(cfo_hz):
    return int(round(cfo_hz / agc_config.CHIP_RATE / agc_config.CFO_UNIT))


# WORDS FOR THE OTHER LENGTHS
LSTF32_WORDS = {"FRAME0": 0x00001775, "GOLAY_L": 0x12002303}
RL16_WORDS = {"FRAME1": 0x00040E10}
LONG_WORDS = {"FRAME0": 0x00001886, "GOLAY_S1": 0x34EE9CA0, "GOLAY_S2": 0x49F160CD,
              "GOLAY_S3": 0x26F59832, "GOLAY_S4": 0x13EA0A5E,
              "GOLAY_CEF": 0x32F32A19, "GOLAY_MATE": 0x33F32A19}


class Case:
    def __init__(self, name, rng, cfg, words=None):
        self.name = name
        self.rng = rng
        self.words = dict(words or {})
        self.cfg = agc_config.Config(self.words) if words else cfg
        self.layout = agc_tx.FrameLayout(self.cfg, NUM_STREAMS)
        self.parts = []
        self.frames = []
        self.missed = 0
        self.preempts = 0
        self.length = 0

    # TRANSMISSIONS
    def frame_chips(self, missing_stf=(), invert_last=True, lstf_periods=None):
        chips, _, _ = agc_tx.build_frame(self.cfg, NUM_STREAMS, self.rng, missing_stf=missing_stf)
        if lstf_periods is not None:
            chips = np.tile(self.cfg.golay_set().l_stf, (NUM_STREAMS, lstf_periods)).astype(complex)
        elif not invert_last:
            last = slice(self.layout.stf - self.cfg.n_l, self.layout.stf)
            chips[:, last] = -chips[:, last]
        return chips

    def send(self, chips, first, cfo_hz, stop=None):
        if stop is not None:
            chips = chips[:, :stop]
        self.parts.append((chips, first, cfo_hz))
        self.length = max(self.length, first + chips.shape[1])

    def timing(self, first):
        """Sample indices of the boundary, the first CEF chip, the first data chip and the end."""
        return (first + self.layout.boundary, first + self.layout.cef, first + self.layout.data,
                first + self.layout.end)

    def expect(self, code, kind, first, flags, cfo_hz=0.0, det=3, stf=3, before_boundary=False):
        boundary, cef, data, _ = self.timing(first)
        if before_boundary:
            boundary = cef = data = 0
        self.frames.append((code, kind, boundary, cef, data, det, stf, cfo_record(cfo_hz), CFO_TOL,
                            flags))

    # RECEIVED STREAM
    def render(self):
        beats = (self.length + LANES - 1) // LANES + TAIL_BEATS
        total = beats * LANES
        signal = np.zeros((NUM_CHAINS, total), dtype=complex)
        taps = agc_channel.identity_channel(NUM_CHAINS, NUM_STREAMS, CROSS_DB)
        for chips, first, cfo_hz in self.parts:
            placed = np.zeros((NUM_CHAINS, total), dtype=complex)
            for chain in range(NUM_CHAINS):
                for stream in range(NUM_STREAMS):
                    gain = taps[chain][stream].gains[0]
                    placed[chain, first:first + chips.shape[1]] += gain * chips[stream]
            signal += agc_channel.apply_cfo(placed, cfo_hz, 2 * np.pi * self.rng.random())
        noise_var = 10.0 ** (-SNR_DB / 10.0)
        power = 1.0 + 10.0 ** (CROSS_DB / 10.0) * (NUM_STREAMS - 1)
        scale = 0.25 * (agc_channel.ADC_MAX + 1) / np.sqrt(power + noise_var)
        received = agc_channel.add_noise(signal, noise_var, self.rng)
        self.samples = agc_channel.adc(received, np.full(NUM_CHAINS, scale))
        self.beats = beats
        self.control = np.full(beats, RUN | REC_FREE | TERM_FREE | CE_FREE | ((1 << NUM_CHAINS) - 1),
                               dtype=np.int64)
        self.gaps = []

    def saturate(self, first, count):
        self.samples[:, first:first + count] = agc_channel.ADC_MAX + 1j * agc_channel.ADC_MAX

    def set_bits(self, sample, bits, hold=False):
        beat = sample // LANES
        if hold:
            self.control[beat:] |= bits
        else:
            self.control[beat] |= bits

    def clear_bits(self, sample, bits, hold=False):
        beat = sample // LANES
        if hold:
            self.control[beat:] &= ~bits
        else:
            self.control[beat] &= ~bits

    def gap_before(self, sample, chain_mask, extra=0):
        """An extra cycle before the beat holding sample, in which only chain_mask is valid."""
        self.gaps.append((sample // LANES, chain_mask, extra))

    # FILES
    def lines(self):
        words = (np.asarray(self.samples.imag, dtype=np.int64) & 0x3FF) << 10
        words |= np.asarray(self.samples.real, dtype=np.int64) & 0x3FF
        digits = (16 + NUM_CHAINS * LANES * 20) // 4
        gaps = {beat: (mask, extra) for beat, mask, extra in self.gaps}
        out = []
        for beat in range(self.beats):
            if beat in gaps:
                mask, extra = gaps[beat]
                control = (int(self.control[beat]) & ~0xF) | mask | extra
                out.append("%0*x\n" % (digits, control << (NUM_CHAINS * LANES * 20)))
            value = int(self.control[beat])
            for chain in range(NUM_CHAINS - 1, -1, -1):
                for lane in range(LANES - 1, -1, -1):
                    value = (value << 20) | int(words[chain, LANES * beat + lane])
            out.append("%0*x\n" % (digits, value))
        return out


def build_cases(rng):
    cfg = agc_config.Config()
    layout = agc_tx.FrameLayout(cfg, NUM_STREAMS)
    first = 1203                     # (p_b + 1) mod 8 = 3
    cfo_hz = 1.5e6
    cases = []

    # clean frame
    case = Case("clean", rng, cfg)
    case.send(case.frame_chips(), first, cfo_hz)
    case.expect(ERR_NONE, ENDS_WITH_DESCRIPTOR, first, CHECK_ALL, cfo_hz)
    case.render()
    cases.append(case)

    # L-STF without the inverted period
    case = Case("no_boundary", rng, cfg)
    case.send(case.frame_chips(invert_last=False), first, cfo_hz)
    case.expect(ERR_NO_BOUNDARY, ENDS_WITH_DESCRIPTOR, first,
                CHECK_BOUNDARY | CHECK_CEF | CHECK_DATA | CHECK_STF | CHECK_DET, stf=0,
                before_boundary=True)
    case.render()
    cases.append(case)

    # stream 2 missing in the STF
    case = Case("stream_count", rng, cfg)
    case.send(case.frame_chips(missing_stf=(1,)), first, cfo_hz)
    case.expect(ERR_STREAM_COUNT, ENDS_WITH_DESCRIPTOR, first,
                CHECK_BOUNDARY | CHECK_CEF | CHECK_DATA | CHECK_STF | CHECK_DET | CHECK_ALIGN, stf=1)
    case.render()
    cases.append(case)

    # saturated burst in data block 2
    case = Case("input", rng, cfg)
    case.send(case.frame_chips(), first, cfo_hz)
    case.expect(ERR_INPUT, ENDS_WITH_DATA_ABORT, first, CHECK_ALL, cfo_hz)
    case.render()
    case.saturate(first + layout.block_start(2) + 100, 64 * LANES)
    cases.append(case)

    # one cycle without chain 1 in the CEF
    case = Case("truncated_gap", rng, cfg)
    case.send(case.frame_chips(), first, cfo_hz)
    case.expect(ERR_TRUNCATED, ENDS_WITH_CE_ABORT, first, CHECK_ALL, cfo_hz)
    case.render()
    case.gap_before(first + layout.cef + 400, 0x1)
    cases.append(case)

    # GI abort in the data, after one for another frame number that must be ignored
    case = Case("truncated_gi", rng, cfg)
    case.send(case.frame_chips(), first, cfo_hz)
    case.expect(ERR_TRUNCATED, ENDS_WITH_DATA_ABORT, first, CHECK_ALL, cfo_hz)
    case.render()
    case.set_bits(first + layout.block_start(1), GI_ABORT | (5 << GI_FRAME_SHIFT))
    case.set_bits(first + layout.block_start(4), GI_ABORT)
    cases.append(case)

    # RUN cleared in the STF
    case = Case("stopped", rng, cfg)
    case.send(case.frame_chips(), first, cfo_hz)
    case.expect(ERR_STOPPED, ENDS_WITH_DESCRIPTOR, first,
                CHECK_BOUNDARY | CHECK_CEF | CHECK_DATA | CHECK_DET, stf=0)
    case.render()
    case.clear_bits(first + layout.stf + 600, RUN, hold=True)
    cases.append(case)

    # channel estimator fails the CEF
    case = Case("ce_fail", rng, cfg)
    case.send(case.frame_chips(), first, cfo_hz)
    case.expect(ERR_NONE, ENDS_SILENT, first, CHECK_ALL, cfo_hz)
    case.render()
    case.set_bits(first + layout.cef + 300, CE_FAIL)
    cases.append(case)

    # second preamble in data block 3, first transmission stops there
    case = Case("preempt_data", rng, cfg)
    second = first + layout.block_start(3) + 64 + 101
    case.send(case.frame_chips(), first, cfo_hz, stop=second - first)
    case.send(case.frame_chips(), second, -2.0e6)
    case.expect(ERR_PREEMPTED, ENDS_WITH_DATA_ABORT, first, CHECK_ALL, cfo_hz)
    case.expect(ERR_NONE, ENDS_WITH_DESCRIPTOR, second, CHECK_ALL & ~CHECK_DET, -2.0e6)
    case.preempts = 1
    case.render()
    cases.append(case)

    # first transmission stops in its L-STF and another starts at another chip phase
    case = Case("preempt_lstf", rng, cfg)
    stop = 14 * cfg.n_l
    second = first + stop + 37
    case.send(case.frame_chips(), first, cfo_hz, stop=stop)
    case.send(case.frame_chips(), second, 3.0e6)
    case.expect(ERR_PREEMPTED, ENDS_WITH_DESCRIPTOR, first,
                CHECK_BOUNDARY | CHECK_CEF | CHECK_DATA | CHECK_STF | CHECK_DET, stf=0,
                before_boundary=True)
    case.expect(ERR_NONE, ENDS_WITH_DESCRIPTOR, second, CHECK_ALL & ~CHECK_DET, 3.0e6)
    case.preempts = 1
    case.render()
    cases.append(case)

    # no status slot at detection
    case = Case("missed", rng, cfg)
    case.send(case.frame_chips(), first, cfo_hz)
    case.missed = 1
    case.render()
    case.clear_bits(0, REC_FREE, hold=True)
    cases.append(case)

    # no place in the channel estimator's descriptor queue at detection
    case = Case("missed_queue", rng, cfg)
    case.send(case.frame_chips(), first, cfo_hz)
    case.missed = 1
    case.render()
    case.clear_bits(0, CE_FREE, hold=True)
    cases.append(case)

    # gap and RUN low in the same STF cycle: TRUNCATED wins over STOPPED
    case = Case("two_causes", rng, cfg)
    case.send(case.frame_chips(), first, cfo_hz)
    case.expect(ERR_TRUNCATED, ENDS_WITH_DESCRIPTOR, first,
                CHECK_BOUNDARY | CHECK_CEF | CHECK_DATA | CHECK_DET, stf=0)
    case.render()
    stop_at = first + layout.stf + 800
    case.clear_bits(stop_at, RUN, hold=True)
    case.gap_before(stop_at, 0x2)
    cases.append(case)

    # L-STF of 32 chips at a CFO beyond the 64-chip limit
    case = Case("clean_lstf32", rng, cfg, LSTF32_WORDS)
    case.send(case.frame_chips(), first, 19.0e6)
    case.expect(ERR_NONE, ENDS_WITH_DESCRIPTOR, first, CHECK_ALL, 19.0e6)
    case.render()
    cases.append(case)

    # L-STF of 32 chips without the inverted period
    case = Case("no_boundary_lstf32", rng, cfg, LSTF32_WORDS)
    case.send(case.frame_chips(invert_last=False), first, cfo_hz)
    case.expect(ERR_NO_BOUNDARY, ENDS_WITH_DESCRIPTOR, first,
                CHECK_BOUNDARY | CHECK_CEF | CHECK_DATA | CHECK_STF | CHECK_DET, stf=0,
                before_boundary=True)
    case.render()
    cases.append(case)

    # STF and CEF of 256 chips
    case = Case("clean_256", rng, cfg, LONG_WORDS)
    case.send(case.frame_chips(), first, -cfo_hz)
    case.expect(ERR_NONE, ENDS_WITH_DESCRIPTOR, first, CHECK_ALL, -cfo_hz)
    case.render()
    cases.append(case)

    # stream 2 missing in an STF of 256 chips
    case = Case("stream_count_256", rng, cfg, LONG_WORDS)
    case.send(case.frame_chips(missing_stf=(1,)), first, cfo_hz)
    case.expect(ERR_STREAM_COUNT, ENDS_WITH_DESCRIPTOR, first,
                CHECK_BOUNDARY | CHECK_CEF | CHECK_DATA | CHECK_STF | CHECK_DET | CHECK_ALIGN, stf=1)
    case.render()
    cases.append(case)

    # ce_fail and RUN low in the same CEF cycle: the frame ends without a message
    case = Case("ce_fail_stopped", rng, cfg)
    case.send(case.frame_chips(), first, cfo_hz)
    case.expect(ERR_NONE, ENDS_SILENT, first, CHECK_ALL, cfo_hz)
    case.render()
    fail_at = first + layout.cef + 500
    case.set_bits(fail_at, CE_FAIL)
    case.clear_bits(fail_at, RUN, hold=True)
    cases.append(case)

    # L-STF cut after 10 periods and a second preamble at -2 MHz that preempts it
    stop = 10 * cfg.n_l

    def cut_lstf_case(name, second):
        case = Case(name, rng, cfg)
        case.send(case.frame_chips(), first, cfo_hz, stop=stop)
        case.send(case.frame_chips(), second, -2.0e6)
        case.expect(ERR_PREEMPTED, ENDS_WITH_DESCRIPTOR, first,
                    CHECK_BOUNDARY | CHECK_CEF | CHECK_DATA | CHECK_STF | CHECK_DET, stf=0,
                    before_boundary=True)
        case.preempts = 1
        return case

    # the second preamble sits seven chips after the cut one's phase and starts 199 chips
    # after the cut, so its reports come one beat after the reference report, before the test
    case = cut_lstf_case("preempt_lstf_near", first + stop + 199)
    case.expect(ERR_NONE, ENDS_WITH_DESCRIPTOR, first + stop + 199, CHECK_ALL & ~CHECK_DET, -2.0e6)
    case.render()
    cases.append(case)

    # the same second preamble starting inside the first L-STF
    case = cut_lstf_case("preempt_lstf_overlap", first + 199)
    case.expect(ERR_NONE, ENDS_WITH_DESCRIPTOR, first + 199, CHECK_ALL & ~CHECK_DET, -2.0e6)
    case.render()
    cases.append(case)

    # RUN low in the L-STF of a restarted frame: its own descriptor comes from an abort
    second = first + stop + 199
    case = cut_lstf_case("restart_stopped", second)
    case.expect(ERR_STOPPED, ENDS_WITH_DESCRIPTOR, second,
                CHECK_BOUNDARY | CHECK_CEF | CHECK_DATA | CHECK_STF, stf=0, before_boundary=True)
    case.render()
    case.clear_bits(second + cfg.n_l * (cfg.k_p + 4), RUN, hold=True)
    cases.append(case)

    # A quadrature sequence orthogonal to S_L added to the inverted period raises its power
    # tenfold, so no chain has its peak there, while the correlation at the main tone and the
    # combined AC keep their full size.
    case = Case("boundary_without_peak", rng, cfg)
    chips = case.frame_chips()
    lstf = cfg.golay_set().l_stf.astype(float)
    masking = lstf * np.where(np.arange(cfg.n_l) % 2 == 0, 1.0, -1.0)
    chips[:, layout.stf - cfg.n_l:layout.stf] += 1j * MASKING_GAIN * masking
    case.send(chips, first, cfo_hz)
    case.expect(ERR_NONE, ENDS_WITH_DESCRIPTOR, first, CHECK_ALL, cfo_hz)
    case.render()
    cases.append(case)

    # the second preamble's main path two chips after the locked phase, where only the
    # counter two samples past it lies outside the exclusion
    case = cut_lstf_case("preempt_lstf_late2", first + stop + 2 * cfg.n_l + 2)
    case.expect(ERR_NONE, ENDS_WITH_DESCRIPTOR, first + stop + 2 * cfg.n_l + 2, CHECK_ALL & ~CHECK_DET,
                -2.0e6)
    case.render()
    cases.append(case)

    # One chain silent for 80 beats of the STF, so the dropout event ends the frame while
    # the fine step's CORDIC operation is in flight.
    case = Case("dropout_fine", rng, cfg, RL16_WORDS)
    case.send(case.frame_chips(), first, cfo_hz)
    case.expect(ERR_INPUT, ENDS_WITH_DESCRIPTOR, first,
                CHECK_BOUNDARY | CHECK_CEF | CHECK_DATA | CHECK_DET, stf=0)
    case.render()
    silent = first + case.layout.stf + DROPOUT_CHIP
    case.samples[1, silent:silent + 80 * LANES] = 0
    cases.append(case)

    # Only the first case starts from unknown register contents, so a restart runs first.
    # The random draws keep the order above.
    first_case = [case.name for case in cases].index("preempt_lstf_near")
    cases.insert(0, cases.pop(first_case))
    return cases


def main():
    out = sys.argv[1]
    rng = np.random.default_rng(int(sys.argv[2]) if len(sys.argv) > 2 else 1)
    os.makedirs(out, exist_ok=True)
    cases = build_cases(rng)
    with open(os.path.join(out, "expect.txt"), "w") as expect:
        expect.write("%d\n" % len(cases))
        for index, case in enumerate(cases):
            lines = case.lines()
            with open(os.path.join(out, "case%d.hex" % index), "w") as handle:
                handle.writelines(lines)
            expect.write("%d %d %d %d %d\n" % (len(lines), len(case.frames), case.missed,
                                               case.preempts, len(case.words)))
            for name, value in case.words.items():
                expect.write("%d %08x\n" % (agc_config.WORD_INDEX[name], value))
            for frame in case.frames:
                expect.write(" ".join(str(value) for value in frame) + "\n")
            print("case %d: %s, %d cycles, %d frames" % (index, case.name, len(lines),
                                                        len(case.frames)))


if __name__ == "__main__":
    main()
