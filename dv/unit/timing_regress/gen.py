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
XC3_W = 108
FRAC_W = 16
LSTF_SPACING = 8
STF_SPACING = 16
RANDOM_FRAMES = 24
XC_MAX = (1 << (agc_regress.XC_W - 1)) - 1
XC_MIN = -(1 << (agc_regress.XC_W - 1))

# CONTROL BITS OF A CYCLE
CLEAR = 1 << 16
S1_CLOSE = 1 << 17
S2_CLOSE = 1 << 18
S1_VALID_SHIFT = 20
S2_VALID_SHIFT = 24


class Script:
    """Cycle-by-cycle stimulus with the model run alongside."""

    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.expected = []
        self.cfg_w = agc_golay.read_defaults()["TIMING0"] & 0xFFFF
        self.model = agc_regress.TimingRegress(CHAINS, self.cfg_w & 0xFF, self.cfg_w >> 8)
        self.pending = []

    def junk(self):
        return int(self.rng.integers(0, 1 << 62)) << 46 | int(self.rng.integers(0, 1 << 46))

    def cycle(self, clear=False, s1_close=False, s2_close=False, s1=None, s2=None):
        s1 = s1 or {}
        s2 = s2 or {}
        now = len(self.lines)
        control = self.cfg_w
        words = [[self.junk() for _ in range(CHAINS)], [self.junk() for _ in range(CHAINS)]]
        for stage, reports in enumerate((s1, s2)):
            for chain, xc3 in reports.items():
                words[stage][chain] = agc_regress.join_xc3(xc3)
                control |= 1 << ((S2_VALID_SHIFT if stage else S1_VALID_SHIFT) + chain)
        if clear:
            control |= CLEAR
        if s1_close:
            control |= S1_CLOSE
        if s2_close:
            control |= S2_CLOSE
        line = control
        for stage in range(2):
            for chain in range(CHAINS):
                line |= words[stage][chain] << (32 + XC3_W * (CHAINS * stage + chain))
        self.lines.append(line)

        if clear:
            self.model.clear()
            self.expected = [e for e in self.expected if e[0] - agc_regress.LATENCY < now - 16]
            return
        for stage, reports in enumerate((s1, s2)):
            for chain, xc3 in reports.items():
                self.model.report(stage, chain, xc3)
        if s1_close or s2_close:
            stage = 1 if s2_close else 0
            self.expected.append((now + agc_regress.LATENCY, stage, self.model.close(stage)))

    def idle(self, count):
        for _ in range(count):
            self.cycle()

    def set_weights(self, w1, w2):
        self.cfg_w = w2 << 8 | w1
        self.model.w1 = w1
        self.model.w2 = w2

    def stage(self, stage, reports, offsets, close_delay=None):
        """Reports per chain, chain c in cycle offsets[c] of each period, then the close
        unless close_delay is None."""
        spacing = STF_SPACING if stage else LSTF_SPACING
        periods = max((len(r) for r in reports.values()), default=0)
        schedule = {}
        for chain, chain_reports in reports.items():
            for period, xc3 in enumerate(chain_reports):
                schedule.setdefault(period * spacing + offsets[chain], {})[chain] = xc3
        last = max(schedule) if schedule else -1
        end = last if close_delay is None else max(last + close_delay, 0)
        for step in range(end + 1):
            batch = schedule.get(step, {})
            close = close_delay is not None and step == end
            if stage:
                self.cycle(s2=batch, s2_close=close)
            else:
                self.cycle(s1=batch, s1_close=close)

    def write(self, out):
        os.makedirs(out, exist_ok=True)
        digits = (32 + 2 * CHAINS * XC3_W) // 4
        with open(os.path.join(out, "stim.hex"), "w") as handle:
            for line in self.lines:
                handle.write("%0*x\n" % (digits, line))
        with open(os.path.join(out, "expect.hex"), "w") as handle:
            for when, stage, frac in self.expected:
                word = 0
                for chain in range(CHAINS):
                    word |= (frac[chain] & 0xFFFF) << (FRAC_W * chain)
                handle.write("%08x%x%016x\n" % (when, stage, word))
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
    script.stage(0, stage1, [0, 3, 5, 7], 6)
    script.idle(30)
    convex = shape(rng, [5000, 3000, 5000])
    flat = shape(rng, [7000, 7000, 7000])
    stage2 = {0: [convex] * 8, 1: [tuple(early)] * 8, 3: [flat] * 8}
    script.stage(1, stage2, [1, 2, 0, 9], 3)
    script.idle(30)


def same_cycle_close_frame(script, rng):
    script.cycle(clear=True)
    script.idle(3)
    reports = {c: [parabola(rng, rng.uniform(-0.5, 0.5)) for _ in range(6)] for c in range(CHAINS)}
    script.stage(0, reports, [2, 2, 2, 2], 0)
    script.idle(25)
    reports = {c: [parabola(rng, rng.uniform(-0.3, 0.3)) for _ in range(5)] for c in range(CHAINS)}
    script.stage(1, reports, [4, 4, 4, 4], 0)
    script.idle(25)


def cancelled_close_frames(script, rng):
    for delay in (0, 5, 16, 17):
        script.cycle(clear=True)
        script.idle(2)
        reports = {c: [parabola(rng, rng.uniform(-0.5, 0.5)) for _ in range(4)] for c in range(CHAINS)}
        script.stage(0, reports, [0, 1, 2, 3])
        script.idle(2)
        if delay == 0:
            script.cycle(clear=True, s1_close=True)
        else:
            script.cycle(s1_close=True)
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
    script.stage(1, reports, [0, 0, 0, 0], 4)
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
        script.stage(0, reports, [0, 1, 6, 7], 3)
        script.idle(25)
        reports = {c: [random_full_scale(rng) for _ in range(8)] for c in range(CHAINS)}
        script.stage(1, reports, [0, 5, 10, 15], 2)
        script.idle(25)


# RANDOM FRAMES FROM THE CHANNEL

def channel_frame(script, rng, golay):
    script.set_weights(int(rng.integers(0, 256)), int(rng.integers(0, 256)))
    script.cycle(clear=True)
    script.idle(int(rng.integers(1, 6)))
    snr_db = float(rng.choice([-5.0, 0.0, 10.0, 30.0]))
    delays = rng.uniform(-0.5, 0.5, CHAINS)
    present = [c for c in range(CHAINS) if c == 0 or rng.uniform() > 0.15]
    periods = int(rng.integers(8, 27))
    reports = {c: regress_weights.reports(rng, golay.l_stf, periods, delays[c], snr_db, 0)
               for c in present}
    script.stage(0, reports, [int(x) for x in rng.integers(0, LSTF_SPACING, CHAINS)],
                 int(rng.integers(0, 9)))
    residual = delays - np.array(script.model.stage1) / 4096.0
    script.idle(int(rng.integers(20, 40)))
    reports = {c: regress_weights.reports(rng, golay.stf[c], 8, residual[c], snr_db, 1)
               for c in present}
    script.stage(1, reports, [int(x) for x in rng.integers(0, STF_SPACING, CHAINS)],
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
    same_cycle_close_frame(script, rng)
    cancelled_close_frames(script, rng)
    empty_frames(script, rng)
    full_scale_frames(script, rng)
    for _ in range(RANDOM_FRAMES):
        channel_frame(script, rng, golay)
    script.write(out)
    stages = [e[1] for e in script.expected]
    print("%d cycles, %d results (%d of stage 2)" % (len(script.lines), len(script.expected),
                                                   sum(stages)))


if __name__ == "__main__":
    main()
