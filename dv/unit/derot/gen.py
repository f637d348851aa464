import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

import agc_resamp  # noqa: E402

LANES = 8
PPM_60 = 16106                     # 60e-6 in 2^-28 sample per sample
FAST_RATE = (1 << 23) - 1          # a slip about every four beats
BLOCK_BEATS = 64
GRID = agc_resamp.GRID_SPACING
HALF = agc_resamp.HALF_SAMPLE
MAX_CYCLES = 1 << 15               # testbench vector memory
FLAGS = ("valid", "freq_load", "phase_clear", "align_load", "rate_load", "frac_load",
         "hold_load", "load_at", "grid_load")


def to_hex(value, bits):
    return format(int(value) & ((1 << bits) - 1), "0{}x".format((bits + 3) // 4))


def segments(rng):
    """Test phases: (name, cycles, valid probability, settings at the first cycle). A
    script maps cycles to actions, each turned into loads with the model state of the
    cycle in which it is applied."""
    fractions = [0, 1024, 2048, 3072, int(rng.integers(-4096, 4096)), -2048, 30000, -30000]
    plan = [("start", 400, 1.0, {"phase_clear": True, "freq": 0, "rate": 0, "frac": 0})]
    for value in fractions:
        plan.append(("frac %d" % value, 150, 1.0, {"frac": value, "freq": int(rng.integers(-4000, 4000))}))
    plan += [
        ("plus 60 ppm", 2600, 1.0, {"phase_clear": True, "rate": PPM_60, "frac": 1024, "align": 3}),
        ("minus 60 ppm", 2600, 1.0, {"phase_clear": True, "rate": -PPM_60, "frac": -1024, "align": 5}),
        ("fast insertions", 1200, 1.0, {"phase_clear": True, "rate": FAST_RATE, "frac": 2048, "align": 0}),
        ("restart after overflow", 300, 1.0, {"phase_clear": True, "rate": 0, "frac": 0}),
        ("fast deletions", 1500, 1.0, {"phase_clear": True, "rate": -FAST_RATE, "frac": 3000, "align": 6}),
        ("deletions with bubbles", 1500, 0.6, {"rate": -FAST_RATE // 3, "frac": -700}),
        ("insertions with bubbles", 1500, 0.8, {"rate": FAST_RATE // 5, "frac": 500, "align": 2}),
    ]
    plan += held_segments(rng)
    plan.append(("random loads", 2500, 0.9, {"random": True}))
    return plan


# HELD-MODE SCRIPTS

def held_rate(rng):
    return int(rng.integers(1 << 18, 15 << 15))


def grid_ahead(last_lane, beats):
    """Grid point after lane last_lane of the beat that many beats on."""
    def action(ctx):
        return {"grid_load": True, "grid_chip": ctx.chip + LANES * beats + last_lane + 1}
    return action


def block_chip(ctx, position):
    """Chip counter of the next beat at a block position from the origin, at least eight
    beats on."""
    start = ctx.chip + LANES * LANES
    return start + ((ctx.origin + LANES * position - start) % GRID)


def grid_block(position):
    """Grid with M = 7 whose slip beats sit at a block position from the origin."""
    def action(ctx):
        return {"grid_load": True, "grid_chip": block_chip(ctx, position + 1)}
    return action


def rate_at_block(position, rate):
    def action(ctx):
        return {"rate_load": True, "rate": rate, "load_at": True, "load_chip": block_chip(ctx, position)}
    return action


def loads(ahead=None, offset=0, **values):
    """Rate, frac and hold loads, staged at the chip that many beats on (plus offset) when
    ahead is given. hold is the entry beat's r."""
    def action(ctx):
        controls = {}
        if "rate" in values:
            controls.update(rate_load=True, rate=values["rate"])
        if "frac" in values:
            controls.update(frac_load=True, frac=values["frac"])
        if "hold" in values:
            controls.update(hold_load=True, hold_drift=values["hold"])
        if ahead is not None:
            controls.update(load_at=True, load_chip=ctx.chip + LANES * ahead + offset)
        return controls
    return action


def hold_in_quarter(quarter, ahead, offset, rate, hold):
    """Staged hold and rate at the first beat from ahead on whose free-running phase falls
    in the given quarter of a sample."""
    def action(ctx):
        buffer = ctx.unit.buffer
        for beats in range(ahead, ahead + 64):
            steps = beats + int(offset > 0)
            mu = (buffer.mu - LANES * buffer.rate * steps) % agc_resamp.MU_ONE
            if mu >> (agc_resamp.MU_BITS - 2) == quarter:
                break
        return {"hold_load": True, "hold_drift": hold, "rate_load": True, "rate": rate,
                "load_at": True, "load_chip": ctx.chip + LANES * beats + offset}
    return action


def hold_on_slip_beat(step, rate):
    """Staged hold and rate at the next slip beat of the grid, with t of the entry beat."""
    def action(ctx):
        grid = ctx.unit.buffer.grid
        chip = ctx.chip + 3 * LANES
        last_lane = (grid - 1 - chip) % LANES
        first = grid - 1 - last_lane
        passed = (chip - first) & agc_resamp.CHIP_MASK if agc_resamp.at_or_after(chip, first) else 0
        beat = first + GRID * -(-passed // GRID)
        return {"hold_load": True, "hold_drift": step + LANES * rate, "rate_load": True, "rate": rate,
                "load_at": True, "load_chip": beat}
    return action


def immediate(**controls):
    def action(ctx):
        return dict(controls)
    return action


def held_segments(rng):
    # free-mode slips at block edges from a phase of exactly 0
    plan = [("staged slips at block edges", 500, 1.0, {
        "phase_clear": True, "rate": 0, "frac": -800, "script": {
            30: [immediate(align_load=True, align_phase=5)],
            100: [rate_at_block(BLOCK_BEATS - 1, 1)],
            200: [rate_at_block(0, -(1 << 20))]}})]
    entry_fracs = [-4096, 3500, -1500, 0, 4095, -3000, 700, 2048]
    for last_lane in range(LANES):
        sign = 1 if last_lane % 2 == 0 else -1
        free_rate = int(rng.choice([FAST_RATE // 7, -FAST_RATE // 9, FAST_RATE // 13, -FAST_RATE // 13]))
        entry = 70 + int(rng.integers(0, 30))
        rate, drift = sign * held_rate(rng), int(rng.integers(-(1 << 26), 1 << 26))
        if last_lane % 4 == 3:
            hold = loads(rate=rate, hold=drift)
        else:
            quarter = (last_lane + last_lane // 4) % 4
            hold = hold_in_quarter(quarter, int(rng.integers(2, 9)), int(rng.integers(0, LANES)), rate, drift)
        script = {
            30: [immediate(align_load=True, align_phase=int(rng.integers(0, LANES)))],
            entry - 5: [grid_ahead(last_lane, int(rng.integers(4, 12)))],
            entry: [hold],
            420: [immediate(rate_load=True, rate=-sign * held_rate(rng))],
        }
        plan.append(("held slips at M = %d" % last_lane, 750, 1.0,
                     {"phase_clear": True, "rate": free_rate, "frac": entry_fracs[last_lane], "script": script}))

    rate = held_rate(rng)
    plan.append(("held entries on slip beats", 400, 1.0, {
        "phase_clear": True, "rate": PPM_60, "frac": 1500, "script": {
            30: [immediate(align_load=True, align_phase=4)],
            80: [grid_ahead(3, 20)],
            90: [hold_on_slip_beat(HALF, rate)],
            130: [hold_on_slip_beat(-HALF, rate)],
            200: [hold_on_slip_beat(-HALF - 1, rate)],
            270: [hold_on_slip_beat(HALF - 1, -rate)]}}))

    for name, valid_rate, sign, frac in (("held deletions with bubbles", 0.7, -1, -500),
                                         ("held insertions with bubbles", 0.9, 1, 1900)):
        plan.append((name, 900, valid_rate, {
            "phase_clear": True, "rate": sign * PPM_60, "frac": frac, "script": {
                30: [immediate(align_load=True, align_phase=1)],
                60: [grid_ahead(int(rng.integers(0, LANES)), 6)],
                65: [loads(3, 0, rate=sign * (1 << 19) - sign * 3000, hold=0)],
                300: [grid_ahead(int(rng.integers(0, LANES)), 2)],
                550: [grid_ahead(int(rng.integers(0, LANES)), 9)]}}))

    rate = (1 << 19) - 5000
    plan.append(("held slips at block edges", 1300, 1.0, {
        "phase_clear": True, "rate": 0, "frac": 2048, "script": {
            30: [immediate(align_load=True, align_phase=7)],
            100: [grid_block(0)],
            105: [loads(hold=int(rng.integers(-(1 << 27), 1 << 27)), rate=-rate)],
            700: [grid_block(63), immediate(rate_load=True, rate=rate)]}}))

    plan.append(("staged loads", 1000, 1.0, {
        "phase_clear": True, "rate": 3 * PPM_60, "frac": 0, "script": {
            30: [immediate(align_load=True, align_phase=2)],
            100: [loads(30, 3, rate=-5 * PPM_60)],
            200: [loads(-5, 0, frac=-2000)],
            300: [loads(60, 0, rate=FAST_RATE // 9)],
            320: [loads(10, 5, frac=1700)],
            450: [loads(10, 0, frac=300)],
            455: [loads(40, 1, rate=-FAST_RATE // 11)],
            600: [grid_ahead(5, 6)],
            610: [loads(12, 7, frac=-3900, hold=int(rng.integers(-(1 << 27), 1 << 27)))],
            700: [loads(20, 0, rate=held_rate(rng))],
            800: [loads(-100, 0, frac=2500)]}}))

    rate = (1 << 19) - (1 << 16)
    plan.append(("restart in held mode", 900, 1.0, {
        "phase_clear": True, "rate": 0, "frac": 900, "script": {
            30: [immediate(align_load=True, align_phase=0)],
            80: [grid_ahead(2, 5)],
            85: [loads(hold=0, rate=held_rate(rng))],
            300: [loads(150, 0, hold=1 << 28, rate=-rate)],
            320: [immediate(phase_clear=True)],
            500: [loads(hold=0, rate=rate)],
            545: [grid_ahead(6, 70)]}}))
    return plan


# COVERAGE

class Context:
    """Model state seen by the scripts."""

    def __init__(self, unit):
        self.unit = unit
        self.origin = 0
        self.origin_pending = False

    @property
    def chip(self):
        return self.unit.buffer.chip


def conflicts(unit, controls):
    """Loads whose order against a restart or a staged load acting in the same cycle the
    note leaves open. The vectors keep them apart."""
    buffer = unit.buffer
    names = set()
    if unit.restart_arriving():
        names |= {"load_at", "hold_load", "grid_load"}
    if buffer.staged and agc_resamp.at_or_after(buffer.chip, buffer.staged_chip):
        names |= {"rate_load", "frac_load", "hold_load"}
    return [name for name in names if controls.get(name)]


HELD_ITEMS = (["held_ins_M%d" % lane for lane in range(LANES)] + ["held_del_M%d" % lane for lane in range(LANES)] +
              ["held_slip_first", "held_slip_last", "staged_at_chip", "staged_passed", "staged_replaced_earlier",
               "staged_replaced_later", "staged_rate", "staged_frac", "staged_hold", "entry_staged",
               "entry_immediate", "entry_k-1", "entry_k0", "entry_k1"] +
              ["entry_mu_q%d" % quarter for quarter in range(4)] +
              ["entry_slip", "t_half_deletes", "t_minus_half_keeps", "held_wait_13", "held_emit_14",
               "held_del_k1", "held_ins_k-1", "bubble_before_slip", "bubble_after_slip", "restart_held",
               "restart_grid", "restart_staged", "dropped_chip_passed", "held_no_grid_past_half",
               "grid_ahead_no_slip", "grid_after_restart"])


class Coverage:
    def __init__(self):
        self.counts = {"beats": 0, "ins": 0, "del": 0, "overflow": 0, "bubbles": 0,
                       "slip_first": 0, "slip_last": 0, "full": 0, "empty": 0}
        self.counts.update((item, 0) for item in HELD_ITEMS)
        self.replaced = None
        self.passed = False
        self.dropped_chip = None
        self.grid_forgotten = False
        self.grid_reloaded = False
        self.previous = "emit"
        self.slip_waiting = False

    def hit(self, item, condition=True):
        self.counts[item] += int(bool(condition))

    def before_step(self, unit, controls):
        buffer = unit.buffer
        self.restart = unit.restart_arriving()
        self.fill = len(buffer.window)
        self.held = buffer.held
        if self.restart:
            self.hit("restart_held", buffer.held)
            self.hit("restart_grid", buffer.grid is not None)
            self.hit("restart_staged", bool(buffer.staged))
            if buffer.staged:
                self.dropped_chip = buffer.staged_chip
            self.grid_forgotten = buffer.grid is not None
            self.grid_reloaded = False
        if controls.get("load_at") and any(controls.get(name) for name in ("rate_load", "frac_load", "hold_load")):
            chip = controls["load_chip"] & agc_resamp.CHIP_MASK
            if buffer.staged:
                later = agc_resamp.at_or_after(chip, buffer.staged_chip)
                self.replaced = "staged_replaced_later" if later else "staged_replaced_earlier"
            else:
                self.replaced = None
            self.passed = agc_resamp.at_or_after(buffer.chip, chip)
            self.dropped_chip = None
        if controls.get("grid_load") and self.grid_forgotten:
            self.grid_reloaded = True

    def after_step(self, unit, ctx):
        buffer = unit.buffer
        event = buffer.event
        if event is None:
            self.hit("held_wait_13", self.held and self.fill == 13 and not self.restart)
            if self.slip_waiting:
                self.hit("bubble_after_slip")
            self.previous, self.slip_waiting = "bubble", False
            return
        slip = event["held"] and (event["ins"] or event["del"])
        if slip and self.previous == "bubble":
            self.hit("bubble_before_slip")
        self.previous, self.slip_waiting = "emit", slip

        if ctx.origin_pending and not buffer.skip_pending:
            ctx.origin, ctx.origin_pending = event["chip"], False
        position = ((event["chip"] - ctx.origin) >> 3) % BLOCK_BEATS
        if (event["ins"] or event["del"]) and not event["held"]:
            self.hit("slip_first", position == 0)
            self.hit("slip_last", position == BLOCK_BEATS - 1)

        if event["due"]:
            staged = event["staged"]
            distance = (event["chip"] - event["staged_chip"]) & agc_resamp.CHIP_MASK
            self.hit("staged_at_chip", distance < LANES and not self.passed)
            self.hit("staged_passed", self.passed)
            if self.replaced:
                self.hit(self.replaced)
            self.replaced = None
            for name in ("rate", "frac", "hold"):
                self.hit("staged_" + name, name in staged)
        if self.dropped_chip is not None and agc_resamp.at_or_after(event["chip"], self.dropped_chip):
            self.hit("dropped_chip_passed")
            self.dropped_chip = None

        if not event["held"]:
            return
        split = event["split"]
        step = event["step"]
        if event["entry"]:
            self.hit("entry_staged" if "hold" in event["staged"] else "entry_immediate")
            self.hit("entry_k%d" % event["offset"])
            self.hit("entry_mu_q%d" % (event["mu"] >> (agc_resamp.MU_BITS - 2)))
            self.hit("entry_slip", slip)
        if slip:
            self.hit("held_%s_M%d" % ("ins" if event["ins"] else "del", split))
            self.hit("held_slip_first", position == 0)
            self.hit("held_slip_last", position == BLOCK_BEATS - 1)
            self.hit("held_del_k1", event["del"] and event["offset"] == 1 and split < LANES - 1)
            self.hit("held_ins_k-1", event["ins"] and event["offset"] == -1 and split < LANES - 1)
            self.hit("grid_after_restart", self.grid_reloaded)
        if split is not None:
            self.hit("t_half_deletes", step == HALF)
            self.hit("t_minus_half_keeps", step == -HALF)
        self.hit("held_emit_14", event["fill"] == 14)
        grid = buffer.grid
        if abs(step) >= HALF:
            self.hit("held_no_grid_past_half", grid is None and self.grid_forgotten)
            if grid is not None and split is None:
                self.hit("grid_ahead_no_slip", (grid - 1 - event["chip"]) % GRID < LANES)


def pack_stim(row):
    data = 0
    for lane in range(LANES):
        data |= (int(row["data_i"][lane]) & 0xFFF) << (24 * lane)
        data |= (int(row["data_q"][lane]) & 0xFFF) << (24 * lane + 12)
    flags = 0
    for bit, name in enumerate(FLAGS):
        flags |= int(bool(row.get(name, False))) << bit
    word = data
    word |= (row.get("freq", 0) & 0xFFFFFF) << 192
    word |= (row.get("rate", 0) & 0xFFFFFF) << 216
    word |= (row.get("frac", 0) & 0xFFFF) << 240
    word |= (row.get("align_phase", 0) & 7) << 256
    word |= flags << 259
    held = row.get("hold_drift", 0) & 0x3FFFFFFF
    held |= (row.get("load_chip", 0) & 0xFFFFFFFF) << 30
    held |= (row.get("grid_chip", 0) & 0xFFFFFFFF) << 62
    return to_hex(word, 268), to_hex(held, 94)


def pack_expect(row):
    line = int(row["overflow"]) << 227
    drift = 0
    if "tag" in row:
        value = 0
        for lane, (sample_i, sample_q) in enumerate(row["beat"]):
            value |= (sample_i & 0xFFF) << (24 * lane)
            value |= (sample_q & 0xFFF) << (24 * lane + 12)
        line |= 1 << 226 | int(row["ins"]) << 225 | int(row["dele"]) << 224 | (row["tag"] & 0xFFFFFFFF) << 192 | value
        drift = row["drift"]
    return to_hex(line, 228), to_hex(drift, 16)


def write_vectors(out_dir, stim, expect, tag_base, beats):
    # One line per cycle in every file except count.hex (cycles, output beats, first tag).
    # stim.hex keeps its 268-bit layout: data [191:0], freq [215:192], rate [239:216],
    # frac [255:240], align_phase [258:256], flags from bit 259 in the order of FLAGS, the
    # held-mode flags in the three top bits. stim_held.hex adds hold_drift [29:0],
    # load_chip [61:30] and grid_chip [93:62]. expect.hex keeps its 228-bit layout and
    # expect_drift.hex adds m_drift, written as 0 in cycles without an output beat.
    os.makedirs(out_dir, exist_ok=True)
    stim_lines = [pack_stim(row) for row in stim]
    expect_lines = [pack_expect(row) for row in expect]
    files = {"stim.hex": [line[0] for line in stim_lines], "stim_held.hex": [line[1] for line in stim_lines],
             "expect.hex": [line[0] for line in expect_lines],
             "expect_drift.hex": [line[1] for line in expect_lines],
             "count.hex": [to_hex(len(stim), 32), to_hex(beats, 32), to_hex(tag_base, 32)]}
    for name, lines in files.items():
        with open(os.path.join(out_dir, name), "w") as handle:
            handle.write("\n".join(lines) + "\n")


def main():
    out_dir = sys.argv[1]
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    rng = np.random.default_rng(seed)
    unit = agc_resamp.DerotResamp()
    ctx = Context(unit)
    coverage = Coverage()
    counts = coverage.counts

    tag = int(rng.integers(0, 1 << 32)) & ~7
    tag_base = tag
    stim, expect = [], []
    previous_valid = True
    for name, cycles, valid_rate, settings in segments(rng):
        script = settings.get("script", {})
        waiting = []
        for cycle in range(cycles):
            controls = {}
            random_loads = settings.get("random", False)
            if cycle == 0:
                if settings.get("phase_clear"):
                    controls["phase_clear"] = True
                if "freq" in settings:
                    controls.update(freq_load=True, freq=settings["freq"])
                if "rate" in settings:
                    controls.update(rate_load=True, rate=settings["rate"])
                if "frac" in settings:
                    controls.update(frac_load=True, frac=settings["frac"])
                if "align" in settings:
                    controls.update(align_load=True, align_phase=settings["align"])

            # scripted loads wait a cycle when they would meet a restart or a staged load acting
            waiting += script.get(cycle, [])
            postponed = []
            for action in waiting:
                loads_now = action(ctx)
                if conflicts(unit, loads_now) or any(key in controls for key in loads_now):
                    postponed.append(action)
                else:
                    controls.update(loads_now)
            waiting = postponed

            if random_loads:
                if rng.random() < 0.01:
                    controls.update(freq_load=True, freq=int(rng.integers(-(1 << 23), 1 << 23)))
                if rng.random() < 0.01:
                    controls.update(rate_load=True, rate=int(rng.choice([PPM_60, -PPM_60, FAST_RATE, -FAST_RATE,
                                                                         int(rng.integers(-(1 << 23), 1 << 23))])))
                if rng.random() < 0.01:
                    controls.update(frac_load=True, frac=int(rng.integers(-5000, 5000)))
                if rng.random() < 0.01:
                    controls.update(align_load=True, align_phase=int(rng.integers(0, LANES)))
                if rng.random() < 0.003:
                    controls["phase_clear"] = True
                if rng.random() < 0.004:
                    controls.update(hold_load=True, hold_drift=int(rng.integers(-(1 << 29), 1 << 29)))
                if rng.random() < 0.005:
                    controls.update(grid_load=True, grid_chip=int(ctx.chip + rng.integers(-600, 1200)))
                if rng.random() < 0.4 and any(controls.get(key) for key in ("rate_load", "frac_load", "hold_load")):
                    controls.update(load_at=True, load_chip=int(ctx.chip + rng.integers(-200, 600)))
                for key in conflicts(unit, controls):
                    del controls[key]
            valid = rng.random() < valid_rate
            if valid_rate < 1.0 and rng.random() < 0.02:
                valid = False
            amplitude = 2048 if rng.random() < 0.2 else int(rng.integers(1, 2049))
            data_i = rng.integers(-amplitude, amplitude, LANES)
            data_q = rng.integers(-amplitude, amplitude, LANES)
            if not valid and not previous_valid:
                counts["bubbles"] += 1
            previous_valid = valid

            stim.append(dict(controls, valid=valid, data_i=data_i, data_q=data_q))

            samples = [(int(data_i[lane]), int(data_q[lane])) for lane in range(LANES)]
            coverage.before_step(unit, controls)
            out, overflow = unit.step(valid, tag, samples, controls)
            if controls.get("align_load"):
                ctx.origin_pending = True
            coverage.after_step(unit, ctx)
            row = {"overflow": overflow}
            if out is not None:
                out_tag, beat, ins, dele, drift = out
                row.update(tag=out_tag, beat=beat, ins=ins, dele=dele, drift=drift)
                counts["beats"] += 1
                counts["ins"] += int(ins)
                counts["del"] += int(dele)
            counts["overflow"] += int(overflow)
            occupancy = unit.buffer.occupancy()
            counts["full"] += int(occupancy >= 256)
            counts["empty"] += int(0 < occupancy < agc_resamp.NEED)
            expect.append(row)
            if valid:
                tag = (tag + LANES) & 0xFFFFFFFF
        if waiting:
            print("FAIL derot vectors: %d scripted loads of segment %s never applied" % (len(waiting), name))
            return 1

    missing = [key for key, value in counts.items() if value == 0]
    print("derot vectors: %d cycles, " % len(stim) + ", ".join("%s %d" % item for item in counts.items()))
    if missing:
        print("FAIL derot vectors do not reach: " + ", ".join(missing))
        return 1
    if len(stim) > MAX_CYCLES:
        print("FAIL derot vectors: %d cycles, the testbench holds %d" % (len(stim), MAX_CYCLES))
        return 1

    write_vectors(out_dir, stim, expect, tag_base, counts["beats"])
    return 0


if __name__ == "__main__":
    sys.exit(main())
