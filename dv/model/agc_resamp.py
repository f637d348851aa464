"""Bit-exact model of agc_derot_resamp: NCO, spline prefilter, elastic buffer and
cubic B-spline Farrow interpolator, cycle by cycle."""
import math
from collections import deque

import numpy as np

LANES = 8
PHASE_BITS = 24
TABLE_BITS = 8
AMPLITUDE = 32767
NCO_DELAY = 5                      # input beat to the prefilter input, cycles
PREFILTER_DELAY = 2                # beat after the filtered one to the buffer input
FARROW_DELAY = 4                   # emit decision to the output beat
PREFILTER_TAPS = (9457, -2531, 669, -157)
WINDOW = 32
NEED = 13
NEED_HELD = 14                     # a deletion on a slip beat reads one entry further
ROOM = WINDOW - LANES
FIFO_DEPTH = 32
MU_BITS = 28
MU_ONE = 1 << MU_BITS
FRAC_MIN = -4096
FRAC_MAX = 4095
DRIFT_BITS = 30
DRIFT_OUT_SHIFT = 14               # m_drift is r in 2^-14 sample
HALF_SAMPLE = 1 << (MU_BITS - 1)
GRID_SPACING = 512
CHIP_MASK = 0xFFFFFFFF


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def at_or_after(chip, mark):
    return ((chip - mark) & CHIP_MASK) < (1 << 31)


# NCO

def quarter_table():
    return [int(math.floor(AMPLITUDE * math.sin(math.pi / 2 * (k + 0.5) / (1 << TABLE_BITS)) + 0.5))
            for k in range(1 << TABLE_BITS)]


TABLE = quarter_table()


def cos_sin(phase):
    top = phase >> (PHASE_BITS - TABLE_BITS - 2)
    quadrant, index = top >> TABLE_BITS, top & ((1 << TABLE_BITS) - 1)
    direct, mirror = TABLE[index], TABLE[(1 << TABLE_BITS) - 1 - index]
    return {0: (mirror, direct), 1: (-direct, mirror), 2: (-mirror, -direct), 3: (direct, -mirror)}[quadrant]


def saturate(value, bits=12):
    limit = 1 << (bits - 1)
    return max(-limit, min(limit - 1, value))


def rotate(sample, cosine, sine):
    sample_i, sample_q = sample
    half = 1 << 14
    return (saturate((sample_i * cosine + sample_q * sine + half) >> 15),
            saturate((sample_q * cosine - sample_i * sine + half) >> 15))


# PREFILTER AND FARROW

def prefilter(window):
    """Spline coefficients g (2^-3 units, scaled by 1/6) of the eight middle samples of a
    24-sample window: the previous, the filtered and the next beat."""
    out = []
    for lane in range(LANES):
        centre = LANES + lane
        parts = []
        for part in range(2):
            acc = PREFILTER_TAPS[0] * window[centre][part]
            for distance in range(1, 4):
                acc += PREFILTER_TAPS[distance] * (window[centre - distance][part] + window[centre + distance][part])
            parts.append((acc + 2048) >> 12)
        out.append(tuple(parts))
    return out


def farrow(taps, mu):
    """One output sample from g at positions -1, 0, 1, 2 and the phase mu (UQ0.12)."""
    a, b, c, d = taps
    d0 = a + 4 * b + c + 4
    d1 = 3 * (c - a)
    d2 = 3 * (a - 2 * b + c)
    d3 = -a + 3 * b - 3 * c + d
    e2 = d2 + ((d3 * mu) >> 12)
    e1 = d1 + ((e2 * mu) >> 12)
    e0 = d0 + ((e1 * mu) >> 12)
    return saturate(e0 >> 3)


def interpolate_beat(window, offset, mu, last=LANES - 1, slip=0):
    """Output beat from the oldest window entries, the integer offset (-1, 0, 1) and the
    phase. Lanes after lane last read with the offset moved by slip (held-mode slip beat)."""
    beat = []
    for lane in range(LANES):
        first = lane + offset + 1 + (slip if lane > last else 0)
        beat.append(tuple(farrow([window[first + k][part] for k in range(4)], mu) for part in range(2)))
    return beat


# ELASTIC BUFFER

class BeatFifo:
    """The buffer's beat FIFO: RAM, one pending read, a skid and a head register."""

    def __init__(self):
        self.clear()

    def clear(self):
        self.ram = deque()
        self.pending = None
        self.skid = None
        self.head = None
        self.count = 0

    def step(self, push, pop, flush):
        if flush:
            self.clear()
            return
        out_kept = self.head is not None and not pop
        stage_fill = int(out_kept) + int(self.skid is not None) + int(self.pending is not None)
        issue = len(self.ram) > 0 and stage_fill < 2
        read = self.ram.popleft() if issue else None
        pending = self.pending
        if pop:
            self.head = None
        if not out_kept:
            if self.skid is not None:
                self.head, self.skid = self.skid, pending
            else:
                self.head = pending
        elif pending is not None:
            self.skid = pending
        self.pending = read
        if push is not None:
            self.ram.append(push)
        self.count += int(push is not None) - int(pop)


class Buffer:
    def __init__(self):
        self.rate = 0
        self.frac = 0
        self.align = 0
        self.skip_pending = False
        self.window = []
        self.base = 0
        self.chip = 0
        self.mu = 0
        self.held = False
        self.drift = 0
        self.grid = None
        self.staged = {}
        self.staged_chip = 0
        self.fifo = BeatFifo()
        self.overflow = False
        self.event = None
        self.stats = {"written": 0, "consumed": 0, "skipped": 0, "ins": 0, "del": 0, "dropped": 0}

    def slip_lane(self, chip):
        """Last lane before the grid point if the beat at chip is a slip beat, else None."""
        if self.grid is None or not at_or_after(chip, self.grid - LANES):
            return None
        last = (self.grid - 1 - chip) % GRID_SPACING
        return last if last < LANES else None

    def emit_beat(self, due):
        """Phase step, slip decision and interpolation of one emit. Returns the output beat
        and the take."""
        rate = self.staged.get("rate", self.rate) if due else self.rate
        frac = self.staged.get("frac", self.frac) if due else self.frac
        entry = due and "hold" in self.staged
        held = self.held or entry
        mu_used = self.mu
        phase = (self.mu >> (MU_BITS - 12)) + frac
        offset, mu = phase >> 12, phase & 4095
        last, slip = LANES - 1, 0
        if held:
            drift = self.staged["hold"] if entry else self.drift
            step = wrap(drift - LANES * rate, DRIFT_BITS)
            split = self.slip_lane(self.chip)
            ins = split is not None and step < -HALF_SAMPLE
            dele = split is not None and step >= HALF_SAMPLE
            if ins or dele:
                last, slip = split, (1 if dele else -1)
            self.drift = wrap(step + MU_ONE if ins else (step - MU_ONE if dele else step), DRIFT_BITS)
            output_drift = drift >> DRIFT_OUT_SHIFT
        else:
            step = self.mu - LANES * rate
            ins, dele = step < 0, step >= MU_ONE
            self.mu = step & (MU_ONE - 1)
            output_drift = 0
            split = None
        self.event = {"held": held, "entry": entry, "due": due, "staged": dict(self.staged) if due else {},
                      "chip": self.chip, "staged_chip": self.staged_chip, "mu": mu_used, "frac": frac,
                      "offset": offset, "split": split, "ins": ins, "del": dele, "step": step,
                      "fill": len(self.window)}
        emitted = (self.chip, interpolate_beat(self.window, offset, mu, last, slip), ins, dele, output_drift)
        if due:
            self.rate, self.frac = rate, frac
            self.held = held
            self.staged = {}
        self.chip = (self.chip + LANES) & CHIP_MASK
        return emitted, 7 if ins else (9 if dele else 8)

    def step(self, beat, controls):
        """beat is None or (tag, restart, samples). Returns the emitted beat or None."""
        emitted = None
        fifo = self.fifo
        restart = beat is not None and beat[1]
        fill = len(self.window)
        due = bool(self.staged) and at_or_after(self.chip, self.staged_chip)
        need = NEED_HELD if self.held or (due and "hold" in self.staged) else NEED
        skip = not restart and self.skip_pending and fill >= LANES
        emit = not restart and not skip and fill >= need
        overflow = False
        self.event = None
        if restart:
            fifo.step(None, False, True)
            self.window = list(beat[2])
            self.base = beat[0]
            self.chip = (beat[0] + 2) & CHIP_MASK
            self.mu = 0
            self.held = False
            self.drift = 0
            self.grid = None
            self.staged = {}
            self.stats["written"] += LANES
        else:
            take = 0
            if emit:
                emitted, take = self.emit_beat(due)
                self.stats["consumed"] += take
                self.stats["ins"] += int(emitted[2])
                self.stats["del"] += int(emitted[3])
            delta = (self.align - self.base - 2) & 7
            shift = take if emit else (delta if skip else 0)
            if skip:
                self.stats["skipped"] += delta
                self.chip = (self.base + delta + 2) & CHIP_MASK
                self.skip_pending = False
            kept = self.window[shift:]
            room = len(kept) <= ROOM
            busy = fifo.count > 0
            take_fifo = busy and fifo.head is not None and room
            take_input = not busy and beat is not None and room
            push = beat if beat is not None and (busy or not room) else None
            if push is not None and fifo.count == FIFO_DEPTH:
                push = None
                overflow = True
                self.stats["dropped"] += LANES
            if take_input and fill == 0:
                self.base = beat[0]
                self.chip = (beat[0] + 2) & CHIP_MASK
            else:
                self.base = (self.base + shift) & CHIP_MASK
            if take_fifo:
                kept += list(fifo.head[2])
            elif take_input:
                kept += list(beat[2])
            if beat is not None and not overflow:
                self.stats["written"] += LANES
            self.window = kept
            fifo.step(push, take_fifo, False)

        # control registers, staged ones only with load_at
        staging = controls.get("load_at", False)
        loads = {}
        if controls.get("rate_load"):
            loads["rate"] = wrap(controls["rate"], 24)
        if controls.get("frac_load"):
            loads["frac"] = max(FRAC_MIN, min(FRAC_MAX, wrap(controls["frac"], 16)))
        if controls.get("hold_load"):
            loads["hold"] = wrap(controls.get("hold_drift", 0), DRIFT_BITS)
        if staging and loads:
            self.staged.update(loads)
            self.staged_chip = controls.get("load_chip", 0) & CHIP_MASK
        elif loads:
            self.rate = loads.get("rate", self.rate)
            self.frac = loads.get("frac", self.frac)
            if "hold" in loads:
                self.held = True
                self.drift = loads["hold"]
        if controls.get("grid_load"):
            self.grid = controls.get("grid_chip", 0) & CHIP_MASK
        if controls.get("align_load"):
            self.align = controls["align_phase"] & 7
            self.skip_pending = True
        self.overflow = overflow
        return emitted

    def occupancy(self):
        return len(self.window) + LANES * self.fifo.count


class DerotResamp:
    """The whole unit. step() takes one cycle's inputs and returns that cycle's outputs."""

    def __init__(self):
        self.accum = 0
        self.freq = 0
        self.clear_pending = False
        self.pre_in = deque([None] * NCO_DELAY)
        self.pre_out = deque([None] * PREFILTER_DELAY)
        self.out = deque([None] * FARROW_DELAY)
        self.current = None
        self.previous = [(0, 0)] * LANES
        self.current_data = [(0, 0)] * LANES
        self.buffer = Buffer()
        self.overflow_pipe = False

    def restart_arriving(self):
        """True when the beat that reaches the buffer in the next cycle is a restart."""
        beat = self.pre_out[0]
        return beat is not None and beat[1]

    def step(self, valid, tag, data, controls):
        # NCO, controls apply to the beat of this cycle
        if controls.get("freq_load"):
            self.freq = controls["freq"] & 0xFFFFFF
        clear = controls.get("phase_clear", False)
        if clear:
            self.accum = 0
        rotated = None
        if valid:
            restart = clear or self.clear_pending
            self.clear_pending = False
            beat = []
            for lane in range(LANES):
                cosine, sine = cos_sin((self.accum + lane * self.freq) & 0xFFFFFF)
                beat.append(rotate(data[lane], cosine, sine))
            self.accum = (self.accum + LANES * self.freq) & 0xFFFFFF
            rotated = (tag, restart, beat)
        elif clear:
            self.clear_pending = True
        self.pre_in.append(rotated)
        arriving = self.pre_in.popleft()

        # prefilter: a beat leaves when the next one arrives
        filtered = None
        if arriving is not None:
            if self.current is not None:
                window = self.previous + self.current_data + arriving[2]
                filtered = (self.current[0], self.current[1], prefilter(window))
            self.previous = self.current_data
            self.current_data = arriving[2]
            self.current = (arriving[0], arriving[1])
        self.pre_out.append(filtered)
        to_buffer = self.pre_out.popleft()

        overflow = self.overflow_pipe
        emitted = self.buffer.step(to_buffer, controls)
        self.overflow_pipe = self.buffer.overflow
        self.out.append(emitted)
        return self.out.popleft(), overflow


# FLOATING-POINT VIEW FOR THE FRAME MODEL

def spline_coefficients(samples):
    """Prefilter of one chain in floating point, with the fixed-point taps."""
    taps = [tap * 6.0 / 32768.0 for tap in PREFILTER_TAPS]
    kernel = np.array(taps[:0:-1] + taps, dtype=float)
    return np.convolve(samples, kernel, mode="same")


def spline_sample_at(samples, positions):
    """Prefilter and cubic B-spline at fractional sample positions."""
    coef = spline_coefficients(np.asarray(samples, dtype=complex))
    positions = np.asarray(positions, dtype=float)
    base = np.floor(positions).astype(np.int64)
    mu = positions - base
    weights = [(1 - mu) ** 3 / 6, (3 * mu ** 3 - 6 * mu ** 2 + 4) / 6,
               (-3 * mu ** 3 + 3 * mu ** 2 + 3 * mu + 1) / 6, mu ** 3 / 6]
    out = np.zeros(len(positions), dtype=complex)
    for k, weight in zip(range(-1, 3), weights):
        index = base + k
        valid = (index >= 0) & (index < len(coef))
        out[valid] += weight[valid] * coef[index[valid]]
    return out
