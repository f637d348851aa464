#!/usr/bin/env python3
"""Cycle script and expected results for the timing-regression unit test.

Usage: gen.py OUT_DIR [SEED]
"""

import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

import agc_golay  # noqa: E402
import agc_regress  # noqa: E402
import regress_weights  # noqa: E402

CHAINS = 4
SMALL = 2
XC3_W = 108
IDX_W = 32
FRAC_W = 16
STF_SPACING = 16
RANDOM_FRAMES = 24
XC_MAX = (1 << (agc_regress.XC_W - 1)) - 1
XC_MIN = -(1 << (agc_regress.XC_W - 1))

# UNIT TIMING
STAGE1_PICK = 1           # close to the earliest stage-1 result
STAGE1_DIVIDE = 15        # report to the stage-1 result that includes it
STAGE2_LATENCY = 15       # close to the stage-2 result
HISTORY = 8               # results kept per chain

# CONTROL BITS OF A CYCLE
CLEAR = 1 << 16
S1_CLOSE = 1 << 17
S2_CLOSE = 1 << 18
SHORT_LSTF = 1 << 19
S1_VALID_SHIFT = 20
S2_VALID_SHIFT = 24
XC3_SHIFT = 32
IDX_SHIFT = XC3_SHIFT + 2 * CHAINS * XC3_W
PB_SHIFT = IDX_SHIFT + CHAINS * IDX_W
LINE_W = PB_SHIFT + IDX_W


def lstf_format(short):
    """Report spacing in cycles and period in samples."""
    return (4, 32) if short else (8, 64)


def after(index, pb):
    """Signed modular distance of a report index past p_b."""
    distance = (index - pb) & 0xFFFFFFFF
    return distance - (1 << 32) if distance >> 31 else distance


class Script:
    """Cycle-by-cycle stimulus with the model run alongside."""

    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.expected = []
        self.waited = 0
        self.cfg_w = agc_golay.read_defaults()["TIMING0"] & 0xFFFF
        self.short = False
        self.model = agc_regress.TimingRegress(CHAINS, self.cfg_w & 0xFF, self.cfg_w >> 8)
        self.reset_stage1()

    def reset_stage1(self):
        self.s1_open = True
        self.history = [[] for _ in range(CHAINS)]   # (index, cycle, value) per report

    def junk(self):
        return int(self.rng.integers(0, 1 << 62)) << 46 | int(self.rng.integers(0, 1 << 46))

    def cycle(self, clear=False, s1_close=False, s2_close=False, s1=None, s2=None, pb=None):
        """s1 maps a chain to (xc3, index), s2 a chain to xc3."""
        s1 = s1 or {}
        s2 = s2 or {}
        now = len(self.lines)
        control = self.cfg_w
        words = [[self.junk() for _ in range(CHAINS)], [self.junk() for _ in range(CHAINS)]]
        indices = [int(self.rng.integers(0, 1 << 32)) for _ in range(CHAINS)]
        for chain, (xc3, index) in s1.items():
            words[0][chain] = agc_regress.join_xc3(xc3)
            indices[chain] = index & 0xFFFFFFFF
            control |= 1 << (S1_VALID_SHIFT + chain)
        for chain, xc3 in s2.items():
            words[1][chain] = agc_regress.join_xc3(xc3)
            control |= 1 << (S2_VALID_SHIFT + chain)
        if clear:
            control |= CLEAR
        if s1_close:
            control |= S1_CLOSE
        if s2_close:
            control |= S2_CLOSE
        if self.short:
            control |= SHORT_LSTF
        if pb is None:
            pb = int(self.rng.integers(0, 1 << 32))
        line = control
        for stage in range(2):
            for chain in range(CHAINS):
                line |= words[stage][chain] << (XC3_SHIFT + XC3_W * (CHAINS * stage + chain))
        for chain in range(CHAINS):
            line |= indices[chain] << (IDX_SHIFT + IDX_W * chain)
        line |= (pb & 0xFFFFFFFF) << PB_SHIFT
        self.lines.append(line)

        # A clear cancels every result not yet out.
        if clear:
            self.model.clear()
            self.reset_stage1()
            self.expected = [e for e in self.expected if e[0][0] <= now]
            return
        for chain, xc3 in s2.items():
            self.model.report(1, chain, xc3)
        if self.s1_open and not s1_close:
            for chain, (xc3, index) in s1.items():
                self.model.report(0, chain, xc3)
                value = agc_regress.stage_value(self.model.p_bar[chain][0], self.model.q_bar[chain][0])
                self.history[chain].append((index & 0xFFFFFFFF, now, value))
        if s1_close and self.s1_open:
            self.s1_open = False
            self.pick(now, pb)
        if s2_close:
            when = now + STAGE2_LATENCY
            self.expected.append(((when, when), 1, self.model.close(1)))

    def pick(self, now, pb):
        """Each chain's result after its newest report less than N_L/2 past p_b."""
        half = lstf_format(self.short)[1] // 2
        when = [now + STAGE1_PICK] * 2
        for chain in range(CHAINS):
            value = 0
            inside = [r for r in self.history[chain] if after(r[0], pb) < half]
            if inside:
                newest = self.history[chain].index(inside[-1])
                assert len(self.history[chain]) - newest <= HISTORY, "pick beyond the history"
                _, cycle, value = inside[-1]
                when[0] = max(when[0], cycle + STAGE1_DIVIDE)
                if chain < SMALL:
                    when[1] = max(when[1], cycle + STAGE1_DIVIDE)
            self.model.stage1[chain] = value
            self.model.frac[chain] = value
        if when[0] > now + STAGE1_PICK:
            self.waited += 1
        self.expected.append((tuple(when), 0, list(self.model.frac)))

    def idle(self, count):
        for _ in range(count):
            self.cycle()

    def set_weights(self, w1, w2):
        self.cfg_w = w2 << 8 | w1
        self.model.w1 = w1
        self.model.w2 = w2

    def lstf(self, reports, offsets, close_at, short=False, boundary=None, sample_offsets=None,
             base=None):
        """Stage-1 reports per chain, one per period, chain c in cycle offsets[c] of each
        period and sample_offsets[c] from the reference index. The close comes close_at
        cycles after the first period's start, with p_b the reference index of period
        boundary (the last one by default)."""
        self.short = short
        spacing, period = lstf_format(short)
        periods = max((len(r) for r in reports.values()), default=1)
        boundary = periods - 1 if boundary is None else boundary
        sample_offsets = sample_offsets or [0] * CHAINS
        if base is None:
            base = int(self.rng.integers(0, 1 << 32))
        pb = (base + boundary * period) & 0xFFFFFFFF
        schedule = {}
        for chain, chain_reports in reports.items():
            for number, xc3 in enumerate(chain_reports):
                index = base + number * period + sample_offsets[chain]
                schedule.setdefault(number * spacing + offsets[chain], {})[chain] = (xc3, index)
        end = max(max(schedule, default=0), close_at)
        for step in range(end + 1):
            self.cycle(s1=schedule.get(step, {}), s1_close=(step == close_at), pb=pb)

    def stf(self, reports, offsets, close_delay):
        """Stage-2 reports per chain, then the close close_delay cycles after the last one."""
        schedule = {}
        for chain, chain_reports in reports.items():
            for number, xc3 in enumerate(chain_reports):
                schedule.setdefault(number * STF_SPACING + offsets[chain], {})[chain] = xc3
        last = max(schedule) if schedule else -1
        end = max(last + close_delay, 0)
        for step in range(end + 1):
            self.cycle(s2=schedule.get(step, {}), s2_close=(step == end))

    def write(self, out):
        os.makedirs(out, exist_ok=True)
        digits = LINE_W // 4
        with open(os.path.join(out, "stim.hex"), "w") as handle:
            for line in self.lines:
                handle.write("%0*x\n" % (digits, line))
        with open(os.path.join(out, "expect.hex"), "w") as handle:
            for (when, when_small), stage, frac in sorted(self.expected, key=lambda e: e[0]):
                word = 0
                for chain in range(CHAINS):
                    word |= (frac[chain] & 0xFFFF) << (FRAC_W * chain)
                handle.write("%08x%08x%x%016x\n" % (when, when_small, stage, word))
        with open(os.path.join(out, "count.hex"), "w") as handle:
            handle.write("%08x\n%08x\n" % (len(self.lines), len(self.expected)))


# REPORT SHAPES

def point(amplitude, phase):
    i = int(round(amplitude * np.cos(phase)))
    q = int(round(amplitude * np.sin(phase)))
    return (max(XC_MIN, min(XC_MAX, i)), max(XC_MIN, min(XC_MAX, q)))


def shape(rng, amplitudes):
    phase = rng.uniform(0, 2 * np.pi)
    return tuple(point(a, phase) for a in amplitudes)


def parabola(rng, vertex, peak=40000.0, curvature=0.3):
    return shape(rng, [peak * (1.0 - curvature * (x - vertex) ** 2) for x in (-1, 0, 1)])


def random_full_scale(rng):
    return tuple((int(rng.integers(XC_MIN, XC_MAX + 1)), int(rng.integers(XC_MIN, XC_MAX + 1)))
                 for _ in range(3))


# DIRECTED FRAMES

def half_sample_frame(script, rng):
    late = [(900, -2100), (40000, 17000), (40000, 17000)]
    early = [(-25000, 31000), (-25000, 31000), (-3000, 7000)]
    beyond = shape(rng, [1000, 2000, 2500])
    inside = parabola(rng, 0.4995, peak=120000.0, curvature=0.2)
    script.cycle(clear=True)
    script.idle(4)
    stage1 = {0: [tuple(late)] * 12, 1: [tuple(early)] * 12, 2: [inside] * 12, 3: [beyond] * 12}
    script.lstf(stage1, [0, 3, 5, 7], 11 * 8 + 7 + 6)
    script.idle(30)
    convex = shape(rng, [5000, 3000, 5000])
    flat = shape(rng, [7000, 7000, 7000])
    stage2 = {0: [convex] * 8, 1: [tuple(early)] * 8, 3: [flat] * 8}
    script.stf(stage2, [1, 2, 0, 9], 3)
    script.idle(30)


def equal_after_truncation_frame(script, rng):
    """|Pf| = Qf - 2 with Qf far above 2^20, so the normalized p and q are equal and the
    divider must still give 2048."""
    top = XC_MAX
    reports = {}
    for chain, (i, q) in enumerate([(-5000, 3), (-5000, 3), (70000, -12345), (70000, -12345)]):
        late = ((i, q), (top, 1), (top, 0))
        reports[chain] = [late if chain % 2 == 0 else tuple(reversed(late))]
    script.cycle(clear=True)
    script.idle(2)
    script.lstf(reports, [0, 1, 2, 3], 6)
    script.idle(20)
    script.stf(reports, [0, 1, 2, 3], 1)
    script.idle(20)


def same_cycle_close_frame(script, rng):
    """A stage-1 report in the close's cycle is left out, a stage-2 one is taken."""
    script.cycle(clear=True)
    script.idle(3)
    reports = {c: [parabola(rng, rng.uniform(-0.5, 0.5)) for _ in range(6)] for c in range(CHAINS)}
    script.lstf(reports, [2, 2, 2, 2], 5 * 8 + 2)
    script.idle(25)
    reports = {c: [parabola(rng, rng.uniform(-0.3, 0.3)) for _ in range(5)] for c in range(CHAINS)}
    script.stf(reports, [4, 4, 4, 4], 0)
    script.idle(25)


def cancelled_close_frames(script, rng):
    """Clears in the close's cycle, the next one and the last two before the result. Every
    chain reports in the same cycle, so both sizes have the same result cycle."""
    for variant in ("close", "next", "last", "out"):
        script.cycle(clear=True)
        script.idle(2)
        reports = {c: [parabola(rng, rng.uniform(-0.5, 0.5)) for _ in range(4)] for c in range(CHAINS)}
        if variant == "close":
            script.lstf(reports, [3, 3, 3, 3], -1)
            script.idle(1)
            script.cycle(clear=True, s1_close=True)
        else:
            close = 3 * 8 + 3 + 2
            script.lstf(reports, [3, 3, 3, 3], close)
            close_cycle = len(script.lines) - 1
            result = script.expected[-1][0][0] - close_cycle
            delay = {"next": 1, "last": result - 1, "out": result}[variant]
            script.idle(delay - 1)
            script.cycle(clear=True)
        script.idle(25)


def empty_frames(script, rng):
    script.cycle(clear=True)
    script.idle(3)
    script.cycle(s1_close=True)
    script.idle(25)
    script.cycle(clear=True)
    script.idle(3)
    reports = {1: [parabola(rng, 0.2) for _ in range(3)]}
    script.stf(reports, [0, 0, 0, 0], 4)
    script.idle(25)


def full_scale_frames(script, rng):
    extreme = ((XC_MIN, XC_MIN), (XC_MIN, XC_MIN), (XC_MAX, XC_MAX))
    for weights in ((0, 0), (255, 255), (17, 230)):
        script.set_weights(*weights)
        script.cycle(clear=True)
        script.idle(3)
        reports = {0: [extreme] * 5,
                   1: [((XC_MAX, XC_MIN), (XC_MIN, XC_MIN), (XC_MIN, XC_MAX))] * 5,
                   2: [random_full_scale(rng) for _ in range(9)],
                   3: [random_full_scale(rng) for _ in range(9)]}
        script.lstf(reports, [0, 1, 6, 7], 8 * 8 + 7 + 3, boundary=8)
        script.idle(25)
        reports = {c: [random_full_scale(rng) for _ in range(8)] for c in range(CHAINS)}
        script.stf(reports, [0, 5, 10, 15], 2)
        script.idle(25)


def window_edge_frames(script, rng):
    """Chains at the window's ends: half - 1 after p_b is in, half after it is out, and
    -half is in. Reports go on past the boundary and past the close."""
    for short in (False, True):
        spacing, period = lstf_format(short)
        half = period // 2
        script.cycle(clear=True)
        script.idle(2)
        reports = {c: [parabola(rng, rng.uniform(-0.5, 0.5)) for _ in range(12)]
                   for c in range(CHAINS)}
        boundary = 6
        close = boundary * spacing + 14 + (2 if short else 0)
        script.lstf(reports, [0, 1, 2, 3], close, short=short, boundary=boundary,
                    sample_offsets=[0, half - 1, half, -half], base=0xFFFFFF00)
        script.idle(25)


def history_depth_frame(script, rng):
    """At N_L = 32 the picked report of chain 0 has seven newer ones, the last in the
    close's own cycle, so it sits in the oldest slot."""
    script.cycle(clear=True)
    script.idle(2)
    reports = {c: [parabola(rng, rng.uniform(-0.5, 0.5)) for _ in range(14)]
               for c in range(CHAINS)}
    boundary = 5
    script.lstf(reports, [0, 1, 2, 3], (boundary + 7) * 4, short=True, boundary=boundary)
    script.idle(25)


def late_result_frames(script, rng):
    """A close up to two cycles after the boundary period's reports waits for the divider."""
    for delay in (0, 1, 2):
        script.cycle(clear=True)
        script.idle(2)
        reports = {c: [parabola(rng, rng.uniform(-0.5, 0.5)) for _ in range(5)]
                   for c in range(CHAINS)}
        script.lstf(reports, [0, 3, 5, 7], 4 * 8 + 7 + delay,
                    sample_offsets=[0, -20, 9, 31])
        script.idle(25)


# RANDOM FRAMES FROM THE CHANNEL

def channel_frame(script, rng, golay):
    script.set_weights(int(rng.integers(0, 256)), int(rng.integers(0, 256)))
    script.cycle(clear=True)
    script.idle(int(rng.integers(1, 6)))
    short = bool(rng.uniform() < 0.5)
    spacing, period = lstf_format(short)
    snr_db = float(rng.choice([-5.0, 0.0, 10.0, 30.0]))
    delays = rng.uniform(-0.5, 0.5, CHAINS)
    present = [c for c in range(CHAINS) if c == 0 or rng.uniform() > 0.15]
    periods = int(rng.integers(8, 27))
    boundary = periods - 1 - int(rng.integers(0, 6 if short else 3))
    offsets = [int(x) for x in rng.integers(0, spacing, CHAINS)]
    sample_offsets = [0] + [int(x) for x in rng.integers(-period // 2, period // 2, CHAINS - 1)]
    close = boundary * spacing + offsets[0] + int(rng.integers(0, 25 if short else 21))
    reports = {c: regress_weights.reports(rng, golay.l_stf, periods, delays[c], snr_db, 0)
               for c in present}
    script.lstf(reports, offsets, close, short=short, boundary=boundary,
                sample_offsets=sample_offsets)
    residual = delays - np.array(script.model.stage1) / 4096.0
    script.idle(int(rng.integers(20, 40)))
    reports = {c: regress_weights.reports(rng, golay.stf[c], 8, residual[c], snr_db, 1)
               for c in present}
    script.stf(reports, [int(x) for x in rng.integers(0, STF_SPACING, CHAINS)],
               int(rng.integers(0, 9)))
    script.idle(int(rng.integers(20, 30)))


def main():
    out = sys.argv[1]
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    rng = np.random.default_rng(seed)
    golay = agc_golay.GolaySet(agc_golay.read_defaults())
    script = Script(rng)
    script.idle(3)
    half_sample_frame(script, rng)
    equal_after_truncation_frame(script, rng)
    same_cycle_close_frame(script, rng)
    cancelled_close_frames(script, rng)
    empty_frames(script, rng)
    full_scale_frames(script, rng)
    window_edge_frames(script, rng)
    history_depth_frame(script, rng)
    late_result_frames(script, rng)
    for _ in range(RANDOM_FRAMES):
        channel_frame(script, rng, golay)
    script.write(out)
    stages = [e[1] for e in script.expected]
    print("%d cycles, %d results (%d of stage 2, %d of stage 1 waiting for the divider)" % (
        len(script.lines), len(script.expected), sum(stages), script.waited))


if __name__ == "__main__":
    main()
