#!/usr/bin/env python3
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import agc_config  # noqa: E402
import agc_golay  # noqa: E402
import agc_resamp  # noqa: E402
import agc_rx  # noqa: E402
import agc_tx  # noqa: E402
import gen_case  # noqa: E402

RESULTS = []


def check(name, passed, detail=""):
    RESULTS.append(bool(passed))
    if passed:
        print("PASS %s" % name)
    else:
        print("FAIL %s%s" % (name, ": " + detail if detail else ""))


# GOLAY PAIRS

def default_lengths(cfg):
    return {"GOLAY_L": cfg.n_l, "GOLAY_S1": cfg.n_s, "GOLAY_S2": cfg.n_s, "GOLAY_S3": cfg.n_s,
            "GOLAY_S4": cfg.n_s, "GOLAY_CEF": cfg.n_c, "GOLAY_MATE": cfg.n_c, "GOLAY_GI": 64}


def test_pairs():
    cfg = agc_config.Config()
    for name, length in default_lengths(cfg).items():
        ga, gb = agc_golay.golay_pair(cfg.words[name], length)
        check("complementary %s N=%d" % (name, length), agc_golay.is_complementary(ga, gb))
    cef = cfg.golay_set()
    for pair_name, pair in (("cef", cef.cef), ("mate", cef.mate)):
        u_field, v_field = agc_golay.cef_fields(*pair)[1:3]
        sums = [int(np.dot(u_field, np.roll(u_field, lag)) + np.dot(v_field, np.roll(v_field, lag)))
                for lag in range(1, len(u_field))]
        check("U and V of %s periodic complementary" % pair_name, not any(sums))
    u_a, v_a = agc_golay.cef_fields(*cef.cef)[1:3]
    u_b, v_b = agc_golay.cef_fields(*cef.mate)[1:3]
    periodic = [int(np.dot(u_a, np.roll(u_b, lag)) + np.dot(v_a, np.roll(v_b, lag)))
                for lag in range(len(u_a))]
    check("U, V periodic zero cross-correlation with the mate", not any(periodic))


# CEF INVARIANT ON NOISELESS INPUT

# WORDS FOR THE OTHER LENGTHS
LONG_WORDS = {"FRAME0": 0x1885, "GOLAY_L": 0x12002303, "GOLAY_S1": 0x34EE9CA0,
              "GOLAY_S2": 0x49F160CD, "GOLAY_S3": 0x26F59832, "GOLAY_S4": 0x13EA0A5E,
              "GOLAY_CEF": 0x32F32A19, "GOLAY_MATE": 0x33F32A19}


def noiseless_cef(num_streams, taps, words=None):
    cfg = agc_config.Config(words)
    rng = np.random.default_rng(7)
    chips, _, layout = agc_tx.build_frame(cfg, num_streams, rng)
    golay = cfg.golay_set()
    n_c = cfg.n_c
    lags = np.arange(-n_c + 1, n_c)
    copies = 2 if num_streams > 2 else 1
    failures = []
    for source in range(num_streams):
        received = np.zeros(layout.end + 2 * n_c, dtype=complex)
        for delay, gain in taps:
            received[n_c + delay:n_c + delay + layout.end] += gain * chips[source]
        start = n_c + layout.cef
        for target in range(num_streams):
            ga, gb = golay.cef_pair(target)
            xa = agc_golay.correlate(received, ga.astype(float))
            xb = agc_golay.correlate(received, gb.astype(float))
            estimates = [agc_golay.cef_combine(xa, xb, start + copy * 10 * n_c, n_c, lags)
                         for copy in range(copies)]
            if copies == 2:
                total = estimates[0] + estimates[1] if target < 2 else estimates[0] - estimates[1]
            else:
                total = estimates[0]
            usable = np.array([all(abs(lag - delay) < n_c for delay, _ in taps) for lag in lags])
            expected = np.zeros(len(lags), dtype=complex)
            if target == source:
                for delay, gain in taps:
                    expected[lags == delay] += 8 * n_c * copies * gain
            if not np.array_equal(total[usable], expected[usable]):
                worst = np.max(np.abs(total[usable] - expected[usable]))
                failures.append("stream %d into slot of %d, worst %g" % (source + 1, target + 1, worst))
    return failures


def test_cef():
    single = [(0, 1)]
    spread = [(-16, 2), (0, 5), (9, -3), (40, 1)]
    late = [(-20, 1), (0, 4), (150, 2)]
    for build, streams in (("small", 2), ("large", 4)):
        for label, taps in (("single path", single), ("precursor and echoes", spread)):
            failures = noiseless_cef(streams, taps)
            check("CEF N delta and zero mate terms, %s build, %s" % (build, label),
                  not failures, "; ".join(failures[:3]))
        failures = noiseless_cef(streams, late, LONG_WORDS)
        check("CEF N delta and zero mate terms, %s build, N_C = 256, echo at lag 150" % build,
              not failures, "; ".join(failures[:3]))


# FRAME FIELD RANGES

def test_ranges():
    cases = (("FRAME0", 0x00003000, 0x00002775), ("FRAME0", 0xFFFFFFFF, 0xFFFFE886),
             ("FRAME0", 0x00001885, 0x00001885), ("FRAME1", 0x12340D07, 0x12340E08),
             ("FRAME2", 0x00000000, 0x00010001), ("FRAME2", 0xFFFFFFFF, 0xE0C0F000),
             ("FRAME2", 0x21411001, 0x20401000), ("DET0", 0x00000000, 0x00000000))
    wrong = ["%s %08x gave %08x" % (name, written, agc_config.active_word(name, written))
             for name, written, active in cases if agc_config.active_word(name, written) != active]
    check("frame fields clamped to their ranges", not wrong, "; ".join(wrong))
    cfg = agc_config.Config({"FRAME0": 0x3009})
    check("clamped lengths used by the model", (cfg.n_l, cfg.n_s, cfg.n_c, cfg.modulation) == (64, 128, 128, 2))


# COUNTED RANK

def test_counted_rank():
    rng = np.random.default_rng(11)
    mismatches = 0
    for trial in range(200):
        count = int(rng.integers(8, 130))
        power = rng.exponential(1.0, count) * rng.uniform(0.1, 4.0)
        indices = agc_rx.power_index(power, full_scale=8.0)
        for rank in (0, count // 2, (count - 1) // 2, count - 1):
            if agc_rx.counted_rank(indices, rank) != np.sort(indices)[rank]:
                mismatches += 1
    check("counted rank equals sorted rank (200 random CIRs)", mismatches == 0,
          "%d mismatches" % mismatches)


# RESAMPLER SLIPS

def test_slips():
    """Free-mode slips from a zero phase, and held-mode slips that keep the residual delay
    within half a sample at every grid point."""
    wrong = []
    beats = 4096
    for ppm in (-60.0, -17.5, 0.0, 33.0, 60.0):
        units = int(round(ppm * 1e-6 / agc_config.SCO_UNIT))
        kinds = [kind for _, kind in agc_rx.free_slips(units, beats)]
        drift = 8 * beats * units / 2.0 ** 28
        expected = (int(np.ceil(drift)), 0) if units > 0 else (0, int(np.floor(-drift)))
        if (kinds.count(1), kinds.count(-1)) != expected:
            wrong.append("free %.1f ppm: %d/%d, expected %d/%d" % ((ppm, kinds.count(1), kinds.count(-1)) + expected))

        rate = units * agc_config.SCO_UNIT
        hold = rate * 640
        points = agc_rx.held_slips(rate, hold, 1088, 1088 + 512 * 4096)
        shift = 0
        for point, kind in points:
            shift += kind
        last = 1088 + 512 * 4096
        residual = hold - rate * (last - 1) + shift
        if abs(residual) > 0.5 + 512 * abs(rate):
            wrong.append("held %.1f ppm: residual %.3f after %d slips" % (ppm, residual, len(points)))
    check("free-mode slips from a zero phase, held-mode residual within half a sample", not wrong,
          "; ".join(wrong))


# RESAMPLER BEATS WORKED BY HAND
# The window is a ramp g[i] = 8 i (I) and -8 i (Q). The spline reproduces a ramp, so lane j
# reading b = g[n] at phase m gives I = (48 n + 4 + floor(48 m / 4096)) >> 3, and with m =
# 2048 that is I = 6 n + 3 and Q = -6 n - 3.

def ramp_window(length):
    return [(8 * index, -8 * index) for index in range(length)]


def ramp_beat(centres, fraction):
    return [((48 * n + 4 + ((48 * fraction) >> 12)) >> 3, (-48 * n + 4 + ((-48 * fraction) >> 12)) >> 3)
            for n in centres]


def resamp_buffer(window, chip, mu=0, frac=0):
    buffer = agc_resamp.Buffer()
    buffer.window = ramp_window(window)
    buffer.chip, buffer.base = chip, chip - 2
    buffer.mu, buffer.frac = mu, frac
    return buffer


def test_resamp_beats():
    half = 1 << 27
    failures = []

    def expect(label, got, wanted):
        if got != wanted:
            failures.append("%s: %s, expected %s" % (label, got, wanted))

    # free-mode deletion with k = 1, m = 256
    buffer = resamp_buffer(16, 0x40, mu=0xF000000, frac=512)
    buffer.rate = -(1 << 23)
    out = buffer.step(None, {})
    expect("free deletion", out, (0x40, ramp_beat([j + 3 for j in range(8)], 256), False, True, 0))
    expect("free deletion take and phase", (len(buffer.window), buffer.mu), (7, 0x3000000))

    # staged hold and rate, entry beat on a grid point with M = 3, t = 2^27 exactly
    buffer = resamp_buffer(0, 0x100, mu=0x8000000)
    buffer.step(None, {"hold_load": True, "hold_drift": half + 8000, "rate_load": True, "rate": 1000,
                       "load_at": True, "load_chip": 0x100, "grid_load": True, "grid_chip": 0x104})
    expect("staged loads wait", (buffer.held, buffer.rate, buffer.grid), (False, 0, 0x104))
    buffer.window = ramp_window(20)
    out = buffer.step(None, {})
    lanes = [j + 2 if j <= 3 else j + 3 for j in range(8)]
    expect("entry beat deletes at t = 2^27", out, (0x100, ramp_beat(lanes, 2048), False, True, 8192))
    expect("entry beat take, r and held phase", (len(buffer.window), buffer.drift, buffer.mu, buffer.rate),
           (11, -half, 0x8000000, 1000))

    # held mode needs 14 entries
    out = buffer.step(None, {})
    buffer.window = ramp_window(13)
    out_13 = buffer.step(None, {})
    expect("held bubbles at fill 11 and 13", (out, out_13), (None, None))

    # beat off the grid, r only steps
    buffer.window = ramp_window(16)
    out = buffer.step(None, {"grid_load": True, "grid_chip": 0x118})
    expect("held beat off the grid", out, (0x108, ramp_beat([j + 2 for j in range(8)], 2048), False, False, -8192))
    expect("r steps off the grid", buffer.drift, -half - 8000)

    # insertion at M = 7 keeps every lane
    buffer.window = ramp_window(16)
    out = buffer.step(None, {})
    expect("insertion at M = 7", out, (0x110, ramp_beat([j + 2 for j in range(8)], 2048), True, False, -8193))
    expect("insertion take and r", (len(buffer.window), buffer.drift), (9, half - 16000))

    # t = -2^27 does not insert
    buffer = resamp_buffer(0, 0x200, mu=0x8000000)
    buffer.step(None, {"hold_load": True, "hold_drift": -half + 8000, "rate_load": True, "rate": 1000,
                       "grid_load": True, "grid_chip": 0x201})
    buffer.window = ramp_window(16)
    out = buffer.step(None, {})
    expect("no insertion at t = -2^27", out[2:], (False, False, -8192))

    # insertion at M = 0 moves lanes 1 to 7 back by one, k = -1 from frac
    buffer = resamp_buffer(0, 0x300, mu=0x8000000, frac=-3072)
    buffer.step(None, {"hold_load": True, "hold_drift": -half - 1, "grid_load": True, "grid_chip": 0x301})
    buffer.window = ramp_window(16)
    out = buffer.step(None, {})
    lanes = [j + 1 if j == 0 else j for j in range(8)]
    expect("insertion at M = 0", out, (0x300, ramp_beat(lanes, 3072), True, False, (-half - 1) >> 14))

    # a staged load whose chip has passed acts at the next emit, a later one replaces the chip
    buffer = resamp_buffer(0, 0x400)
    buffer.step(None, {"rate_load": True, "rate": 5, "load_at": True, "load_chip": 0x300})
    buffer.step(None, {"frac_load": True, "frac": 6000, "load_at": True, "load_chip": 0x410})
    for chip in (0x400, 0x408, 0x410):
        buffer.window = ramp_window(16)
        buffer.step(None, {})
        expect("rate and frac before chip %x" % chip, (buffer.rate, buffer.frac),
               (5, 4095) if chip == 0x410 else (0, 0))
    expect("joined loads at chip 0x410", buffer.event["staged"], {"rate": 5, "frac": 4095})

    # restart leaves held mode and drops the grid and the staged loads
    buffer = resamp_buffer(16, 0x500)
    buffer.step(None, {"hold_load": True, "hold_drift": 12345, "grid_load": True, "grid_chip": 0x520})
    buffer.step(None, {"rate_load": True, "rate": 7, "load_at": True, "load_chip": 0x600})
    buffer.step((0x800, True, ramp_window(8)), {})
    expect("restart state", (buffer.held, buffer.grid, buffer.staged, buffer.chip, buffer.mu),
           (False, None, {}, 0x802, 0))

    check("resampler beats worked by hand (free deletion, held entry, slips at M = 0, 3, 7, staged loads, "
          "restart)", not failures, "; ".join(failures))


# DETECTOR RESCAN

def test_rescan():
    """An S_L copy one period and one sample ahead of a clean L-STF, found by a scan that a
    weaker copy started in the beat before. The candidate's first check then sees a count of
    2 beside the first L-STF peak, and the rescan must move it onto the L-STF phase."""
    cfg = agc_config.Config()
    rng = np.random.default_rng(41)
    seq = cfg.golay_set().l_stf.astype(float)
    first = 1000
    peak = first + cfg.n_l - 1
    spike = peak - agc_rx.PERIOD - 1
    length = first + 64 * 40
    signal = np.zeros(length, dtype=complex)
    signal[first:first + 64 * 32] = np.tile(seq, 32)
    signal[spike - 63:spike + 1] += 1.4 * seq
    signal[spike - 76:spike - 12] += 0.5 * seq
    noise = rng.standard_normal(length) + 1j * rng.standard_normal(length)
    samples = np.round(80.0 * signal + 3.0 * noise)
    xc, xc_power, pngc = agc_rx.search_metrics(samples[None, :], seq)
    detector = agc_rx.Detector(cfg, xc_power[0], pngc[0], np.abs(samples) ** 2)

    start = spike - 16
    crossing = start + int(np.nonzero(detector.low[start:])[0][0])
    candidate, after = detector.scan(crossing // 8)
    check_at = candidate + agc_rx.PERIOD * ((after - candidate) // agc_rx.PERIOD + 1)
    premise = candidate == spike and detector.count[check_at] == 2 and detector.beside_peak(check_at)
    check("rescan case: the scan picks the copy and its first check lies beside the L-STF peak",
          premise, "candidate %d, first check %d, count %d" % (candidate, check_at, detector.count[check_at]))

    n_m, verified = detector.verify_from(start)
    phase = (verified - peak) % agc_rx.PERIOD if verified is not None else -1
    first_five = verified is not None and detector.count[verified] >= cfg.k_v + 1 \
        and detector.count[verified - agc_rx.PERIOD] < cfg.k_v + 1
    check("rescan moves the candidate onto the L-STF phase and verifies at its first count of K_V + 1",
          n_m is not None and (n_m - peak) % agc_rx.PERIOD == 0 and phase == 0 and first_five,
          "main tone %s verified at %s, first L-STF peak %d" % (n_m, verified, peak))


# CLEAN FRAMES THROUGH THE DOUBLE-PRECISION RECEIVER

def test_clean(build):
    for modulation, cfo_mhz, delay in (("qpsk", 7.1, 2), ("qam16", -8.6, 5), ("qam64", 3.3, 1)):
        # integer timing, as in the cases that keep the interpolator at phase 0
        case = {"name": "selftest", "seed": 500 + delay, "builds": [build],
                "config": {"SCO_K": 0}, "frac": 0,
                "frames": [{"modulation": modulation, "n_b": 4, "cfo_mhz": cfo_mhz, "delay": delay}]}
        stimulus = gen_case.Stimulus(case, build)
        stimulus.build_stream()
        records = stimulus.expect()
        notes, errors, total = stimulus.run_model(records)
        label = "%s build, %s at %.1f MHz" % (build, modulation, cfo_mhz)
        check("clean frame decodes, %s" % label, errors == 0 and total > 0 and not notes,
              "%d errors in %d bits %s" % (errors, total, "; ".join(notes)))


def test_lengths(build):
    frames = (("N_L = 32 at 20.3 MHz", dict(LONG_WORDS, FRAME0=0x1775), 20.3),
              ("N_S = N_C = 256", dict(LONG_WORDS, FRAME0=0x1886, GOLAY_L=0x12015303), -6.1),
              ("N_L = 32, N_S = 256, N_C = 128", dict(LONG_WORDS, FRAME0=0x1785), 4.4))
    for label, words, cfo_mhz in frames:
        config = {name: "0x%08X" % value for name, value in words.items()}
        config["SCO_K"] = 0
        config["CFO_LIMIT"] = "0x3A2E9"
        case = {"name": "selftest", "seed": 600, "builds": [build], "config": config, "frac": 0,
                "frames": [{"n_b": 4, "cfo_mhz": cfo_mhz, "delay": 3}]}
        stimulus = gen_case.Stimulus(case, build)
        stimulus.build_stream()
        records = stimulus.expect()
        notes, errors, total = stimulus.run_model(records)
        check("clean frame decodes, %s build, %s" % (build, label),
              errors == 0 and total > 0 and not notes,
              "%d errors in %d bits %s" % (errors, total, "; ".join(notes)))


def main():
    test_pairs()
    test_cef()
    test_ranges()
    test_counted_rank()
    test_slips()
    test_resamp_beats()
    test_rescan()
    test_clean("small")
    test_clean("large")
    test_lengths("small")
    test_lengths("large")
    passed = sum(RESULTS)
    failed = len(RESULTS) - passed
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
