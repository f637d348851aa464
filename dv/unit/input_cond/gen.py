import os
import sys

import numpy as np

LANES = 8
TAIL = 16
BEAT_LATENCY = 4
EVENT_LATENCY = 7
GAIN_LATENCY = 9


def to_hex(value, bits):
    return format(int(value) & ((1 << bits) - 1), "0{}x".format((bits + 3) // 4))


def quarter_log2(value):
    if value <= 0:
        return 0
    lead = value.bit_length() - 1
    below = (value << 2 >> lead) & 3
    return 4 * lead + below


class Config:
    def __init__(self, shift, clip_level, clip_count, dropout_level, window, target,
                 dropout_count, hold):
        self.shift = shift
        self.clip_level = clip_level
        self.clip_count = clip_count
        self.dropout_level = dropout_level
        self.window = window
        self.target = target
        self.dropout_count = dropout_count
        self.hold = hold

    def words(self):
        in0 = self.shift | (self.clip_level << 4) | (self.clip_count << 16) | (self.dropout_level << 24)
        in1 = self.window | (self.target << 4) | (self.dropout_count << 16) | (self.hold << 24)
        return in0, in1


class Model:
    """Beat-level model of the conditioner, written from its unit note."""

    def __init__(self):
        self.dc = [0, 0]
        self.track = [0, 0]
        self.tag = 0
        self.window_beat = 0
        self.window_power = 0
        self.window_clips = 0
        self.saturated = False
        self.low_run = 0
        self.holdoff = False

    def beat(self, raw_i, raw_q, cfg, hold):
        offsets = [(d + (1 << 15)) >> 16 for d in self.dc]
        out_i = [x - offsets[0] for x in raw_i]
        out_q = [x - offsets[1] for x in raw_q]
        tracked = [(t + (1 << 15)) >> 16 for t in self.track]
        power = sum((i - tracked[0]) ** 2 + (q - tracked[1]) ** 2 for i, q in zip(raw_i, raw_q))
        for part, raw in enumerate((raw_i, raw_q)):
            target = sum(raw) << 13
            if not hold:
                self.dc[part] += (target - self.dc[part]) >> cfg.shift
            self.track[part] += (target - self.track[part]) >> cfg.shift
        clips = sum(
            1 for i, q in zip(raw_i, raw_q) if abs(i) >= cfg.clip_level or abs(q) >= cfg.clip_level
        )

        power_total = self.window_power + power
        clips_total = self.window_clips + clips
        saturation = (not self.saturated) and clips_total > cfg.clip_count
        low = power < 8 * cfg.dropout_level
        run_next = min(self.low_run + 1, 511)
        dropout = low and run_next == cfg.dropout_count + 1
        self.low_run = run_next if low else 0
        mask = (1 << cfg.window) - 1
        window_sum = None
        if (self.window_beat & mask) == mask:
            window_sum = power_total
            self.window_beat = 0
            self.window_power = 0
            self.window_clips = 0
            self.saturated = False
        else:
            self.window_beat += 1
            self.window_power = power_total
            self.window_clips = clips_total
            self.saturated = self.saturated or saturation
        tag = self.tag
        self.tag = (self.tag + LANES) & 0xFFFFFFFF
        return tag, out_i, out_q, saturation, dropout, window_sum

    def gain(self, window_sum, cfg, frame_active):
        delta = quarter_log2(cfg.target) - quarter_log2(window_sum) + 4 * (cfg.window + 3)
        step = max(-16, min(15, (3 * delta + 2) >> 2))
        if self.holdoff:
            self.holdoff = False
            return None
        if not frame_active and abs(step) > cfg.hold:
            self.holdoff = True
            return step
        return None


def main():
    out_dir = sys.argv[1]
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    rng = np.random.default_rng(seed)

    base = Config(shift=4, clip_level=500, clip_count=20, dropout_level=16, window=4,
                  target=1024, dropout_count=10, hold=4)
    # (beats, rms, dc_i, dc_q, clip burst, frame, config changes, DC hold)
    # A DC hold is a list of cycle spans [first, last) counted from the segment's first
    # beat cycle, so holds start and end between beats and around bubbles.
    segments = [
        (200, 30.0, 40, -25, False, False, {}),
        (150, 5.0, 0, 0, False, False, {}),
        (150, 200.0, -10, 10, False, False, {}),
        (100, 200.0, 0, 0, False, True, {}),
        (150, 32.0, 0, 0, False, False, {"hold": 1}),
        (120, 60.0, 5, 5, True, False, {}),
        (120, 60.0, 5, 5, True, True, {}),
        (60, 0.0, 0, 0, False, False, {}),
        (40, 100.0, 0, 0, False, False, {}),
        (60, 0.0, 0, 0, False, True, {}),
        (40, 100.0, 0, 0, False, True, {}),
        (80, 25.0, 100, -100, False, False, {"shift": 0, "window": 0, "hold": 0}),
        (120, 300.0, 0, 0, True, False, {"window": 6, "clip_level": 300, "clip_count": 3}),
        (100, 1.0, 0, 0, False, False, {"window": 2, "dropout_count": 0, "dropout_level": 255}),
        (120, 45.0, 20, 0, False, False, {"shift": 10, "window": 3, "target": 4095, "hold": 31}),
        (100, 512.0, 0, 0, False, False, {"clip_level": 0, "clip_count": 255, "window": 5}),
        # holds on a large ADC offset, apart from frame_active
        (150, 30.0, 300, -200, False, False, {"shift": 4, "window": 4, "hold": 4,
                                              "clip_level": 500, "clip_count": 20,
                                              "dropout_level": 16, "dropout_count": 10,
                                              "target": 1024}),
        (150, 30.0, 0, 0, False, False, {}, [(0, 1000)]),
        (150, 30.0, -150, 250, False, True, {}, [(0, 1000)]),
        (200, 30.0, 40, -60, False, False, {}, [(37, 91), (130, 131), (160, 200)]),
        (200, 80.0, -200, 100, False, True, {}, [(0, 57), (58, 140), (203, 204)]),
        # a stuck ADC is a dropout under a hold as well
        (150, 20.0, 100, -50, False, False, {}),
        (100, 0.0, 0, 0, False, True, {}, [(0, 1000)]),
        (100, 0.0, 0, 0, False, False, {}),
        # the default time constant
        (300, 40.0, 200, 150, False, False, {"shift": 10}, [(50, 180)]),
    ]

    cycles = []  # (all_valid, frame_active, dc_hold, in0, in1, raw_i, raw_q)
    cfg = base
    for segment in segments:
        beats, rms, dc_i, dc_q, burst, frame, changes = segment[:7]
        holds = segment[7] if len(segment) > 7 else []

        def held(cycle):
            return int(any(first <= cycle < last for first, last in holds))

        # idle gap so a configuration change meets an empty pipeline
        in0, in1 = cfg.words()
        for _ in range(TAIL):
            cycles.append((0, int(frame), held(0), in0, in1, [0] * LANES, [0] * LANES))
        if changes:
            fields = dict(vars(cfg))
            fields.update(changes)
            cfg = Config(**fields)
        in0, in1 = cfg.words()
        cycles.append((0, int(frame), held(0), in0, in1, [0] * LANES, [0] * LANES))
        sent = 0
        step = 0
        while sent < beats:
            valid = rng.random() > 0.2
            raw_i = np.clip(np.round(rng.normal(dc_i, rms, LANES)), -512, 511).astype(int)
            raw_q = np.clip(np.round(rng.normal(dc_q, rms, LANES)), -512, 511).astype(int)
            if burst and (sent // 8) % 4 == 0:
                raw_i = rng.choice([-512, 511], LANES)
            cycles.append((int(valid), int(frame), held(step), in0, in1, list(raw_i), list(raw_q)))
            step += 1
            if valid:
                sent += 1
    in0, in1 = cfg.words()
    for _ in range(TAIL):
        cycles.append((0, 0, 0, in0, in1, [0] * LANES, [0] * LANES))

    total = len(cycles)
    frame_at = [c[1] for c in cycles]
    hold_at = [c[2] for c in cycles]
    expect_event = [[0, 0, 0, 0, 0] for _ in range(total)]
    beats_out = []
    model = Model()
    cfg_now = None
    configs = {}
    held_beats = 0
    for cycle, (valid, _frame, _hold, in0, in1, raw_i, raw_q) in enumerate(cycles):
        if not valid:
            continue
        key = (in0, in1)
        if key not in configs:
            configs[key] = Config(
                in0 & 15, (in0 >> 4) & 0x3FF, (in0 >> 16) & 0xFF, (in0 >> 24) & 0xFF,
                in1 & 15, (in1 >> 4) & 0xFFF, (in1 >> 16) & 0xFF, (in1 >> 24) & 0x1F,
            )
        cfg_now = configs[key]
        # dc_hold counts in the cycle after the input cycle
        hold = bool(hold_at[cycle + 1])
        held_beats += int(hold)
        tag, out_i, out_q, saturation, dropout, window_sum = model.beat(
            [int(v) for v in raw_i], [int(v) for v in raw_q], cfg_now, hold
        )
        data = 0
        for lane in range(LANES):
            data |= (out_i[lane] & 0xFFF) << (24 * lane)
            data |= (out_q[lane] & 0xFFF) << (24 * lane + 12)
        beats_out.append(to_hex(tag, 32) + to_hex(data, 192))
        when = cycle + EVENT_LATENCY
        expect_event[when][0] = int(saturation)
        expect_event[when][1] = int(dropout)
        expect_event[when][2] = int((saturation or dropout) and frame_at[when - 1])
        if window_sum is not None:
            when = cycle + GAIN_LATENCY
            step = model.gain(window_sum, cfg_now, frame_at[when - 1])
            if step is not None:
                expect_event[when][3] = 1
                expect_event[when][4] = step & 0x1F

    stim = []
    for valid, frame, hold, in0, in1, raw_i, raw_q in cycles:
        data = 0
        for lane in range(LANES):
            data |= (int(raw_i[lane]) & 0x3FF) << (20 * lane)
            data |= (int(raw_q[lane]) & 0x3FF) << (20 * lane + 10)
        flags = valid | (frame << 1) | (hold << 2)
        stim.append(to_hex(flags, 4) + to_hex(in1, 32) + to_hex(in0, 32) + to_hex(data, 160))
    events = []
    for clip, drop, abort, request, step in expect_event:
        events.append(to_hex(clip | (drop << 1) | (abort << 2) | (request << 3) | (step << 4), 12))

    os.makedirs(out_dir, exist_ok=True)
    for name, lines in (("stim", stim), ("beats", beats_out), ("events", events)):
        with open(os.path.join(out_dir, name + ".hex"), "w") as handle:
            handle.write("\n".join(lines) + "\n")
    print("input_cond vectors: %d cycles, %d beats, %d of them held" % (total, len(beats_out), held_beats))
    counts = [total, len(beats_out)] + [sum(e[k] for e in expect_event) for k in range(4)]
    with open(os.path.join(out_dir, "count.hex"), "w") as handle:
        handle.write("\n".join(to_hex(c, 32) for c in counts) + "\n")


if __name__ == "__main__":
    main()
