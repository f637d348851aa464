import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

import agc_resamp  # noqa: E402

LANES = 8
PPM_60 = 16106                     # 60e-6 in 2^-28 sample per sample
FAST_RATE = (1 << 23) - 1          # a slip about every four beats
BLOCK_BEATS = 64
FLAGS = ("valid", "freq_load", "phase_clear", "align_load", "rate_load", "frac_load",
         "hold_load", "load_at", "grid_load")


def to_hex(value, bits):
    return format(int(value) & ((1 << bits) - 1), "0{}x".format((bits + 3) // 4))


def segments(rng):
    """Test phases: (name, cycles, valid probability, settings at the first cycle)."""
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
        ("random loads", 2500, 0.9, {"random": True}),
    ]
    return plan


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

    tag = int(rng.integers(0, 1 << 32)) & ~7
    tag_base = tag
    stim, expect = [], []
    counts = {"beats": 0, "ins": 0, "del": 0, "overflow": 0, "bubbles": 0,
              "slip_first": 0, "slip_last": 0, "full": 0, "empty": 0}
    origin = None
    previous_valid = True
    for name, cycles, valid_rate, settings in segments(rng):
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
            out, overflow = unit.step(valid, tag, samples, controls)
            if controls.get("align_load"):
                origin = None
            row = {"overflow": overflow}
            if out is not None:
                out_tag, beat, ins, dele, drift = out
                if origin is None:
                    origin = out_tag
                position = ((out_tag - origin) >> 3) % BLOCK_BEATS
                if ins or dele:
                    counts["slip_first"] += int(position == 0)
                    counts["slip_last"] += int(position == BLOCK_BEATS - 1)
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

    missing = [key for key, value in counts.items() if value == 0]
    print("derot vectors: " + ", ".join("%s %d" % item for item in counts.items()))
    if missing:
        print("FAIL derot vectors do not reach: " + ", ".join(missing))
        return 1

    write_vectors(out_dir, stim, expect, tag_base, counts["beats"])
    return 0


if __name__ == "__main__":
    sys.exit(main())
