#!/usr/bin/env python3
import argparse
import importlib.util
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import agc_channel  # noqa: E402
import agc_config  # noqa: E402
import agc_impair  # noqa: E402
import agc_random  # noqa: E402
import agc_rx  # noqa: E402
import agc_tx  # noqa: E402


# Importing the statistics module took about 1.5 CPU-s of every case, and only the
# cases compared block by block call it, so it loads on first use.
def lazy_module(name):
    spec = importlib.util.find_spec(name)
    spec.loader = importlib.util.LazyLoader(spec.loader)
    module = importlib.util.module_from_spec(spec)
    sys.modules[name] = module
    spec.loader.exec_module(module)
    return module


stats = lazy_module("scipy.stats")

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES_FILE = os.path.join(ROOT, "dv", "tests", "cases", "cases.json")
BUILD_SHAPE = {"small": (2, 2), "large": (4, 4)}
LANES = 8
CFO_TOL_DEFAULT = 50                 # record units of 2^-24 cycle per chip, about 5 kHz
WARN_CERTAIN = 0x2F                   # GI_ERROR depends on the fixed-point noise floor
GI_ERROR_MARGIN = 4.0                 # model ratio over the register limit for a certain warning
GI_CLEAN_MARGIN = 2.0                 # register limit over the model ratio for a certain absence
NVAR_TOL_DB = 0.5                     # CIR noise variance against the model's
NVAR_TOL_LSB = 2                      # and its UQ18.6 rounding
ABORT_GUARD = 128                     # least spacing of two abort causes, in samples
IN_ABORT_DELAY = 7 * LANES            # input beat to in_abort
CE_FAIL_DELAY = 19 * LANES            # last captured sample to the error beat
OUT_FIFO_BEATS = 512                  # LLR output FIFO of every stream
STALL_GUARD = 1024                    # cycles kept clear of the end of an LLR stall
ADMIT_SETTLE = 4096                   # samples after a frame's end by which its blocks are admitted
SLIP_TOL = 1                          # the estimated rate and the start of the count move it by one
SLIP_END_GUARD = 64                   # chips before the frame end where a due slip may or may not count
FRAC_RANGE = 0.25                     # drawn delays stay clear of half a sample, where the main tone is ambiguous
FRAC_TOL = 0.1                        # record FRAC_TIMING against the channel's delay, in samples
FRAC_SALT = 0x5F1C                    # own random stream, so the other draws of a case do not move
TIMING_SPAN = 32 * 4096               # a chain's timing from START_IDX, modulo the shorter L-STF period

# Record tolerances, four times the model's spread over 16 noise seeds (agc_stats.py --what
# spread): lowest frame SNR of the row in dB, coarse CFO in 2^-24 cycle per chip and fractional
# timing in 2^-12 sample
RECORD_TOLERANCE = [
    (30.0, 22, 35),
    (20.0, 58, 69),
    (15.0, 101, 118),
]
SNR_SPREAD_DB = 0.263                 # model SNR spread of an 8-block frame
SNR_SPREAD_BLOCKS = 8
SPREAD_MULTIPLE = 4
IMPLEMENTATION_NOISE_DB = -33.5       # costs 0.5 dB at the 64-QAM BER target of 24.4 dB
FALSE_START_RATE = 2 * 4.5e-5         # per chain and sample, twice the model's rate
FALSE_START_SLACK = 10
GI_FOUND = 0.5                        # GI gain against the expected one
GI_GAIN_MARGIN = 0.1                  # relative band around GI_FOUND where a miss is uncertain
HIT_MARGIN = 0.1                      # relative band around a detector threshold left uncertain
TEST_MARGIN = 0.1                     # boundary test over |S|^2 this close to 0 is left uncertain
HALF_SAMPLE_BAND = 0.01               # delays this close to half a sample get the main-tone check
FLOOR_BAND = 0.05                     # chain phases this close to half a sample leave 64-QAM a floor
BLOCK_CONFIDENCE = 0.999              # one-sided Poisson bound on a block's RTL bit errors
BLOCK_ALLOWANCE = 2                   # bit errors per block added to that bound
BY_BLOCK = 2                          # meta exact value: hard decisions compared block by block

# Marginal decisions of a block that the model decodes without error (verification.rst).
# AXIS_ERROR is the per-axis rms symbol error that the weight unit's bin tolerances allow
# at the cases' input level, carried through the inverse FFT (axis_error below, on the
# vectors of make unit-weights).
AXIS_ERROR = {"small": 0.0094, "large": 0.0165}
CHAIN_RMS = 128.0                     # ADC LSB, signal and noise at a quarter of full scale
MARGIN_SIGMAS = 5.0                   # equalizer part of the margin, in AXIS_ERROR
DEMAP_ALLOWANCE_LSB = 2.5             # LLR error of the demapper's unit test at a hard decision
MARGINAL_CONFIDENCE = 0.999           # one-sided Poisson bound on a stream's marginal flips
WARN_BITS = 0x3F
LONG_LSTF = 1 << agc_rx.WARN_LONG_LSTF
COUNTERS = 24

# The RTL builds the band-edge tracker with its decision update and the drift noise, and
# the large-CEF copy alignment as a filter, so the cases' expectations come from the model
# receiver built the same way. Model-only figures pass SPECIFIED_RECEIVER to see the
# receiver as specified.
BUILT_RECEIVER = {"tracking": True, "track_step": agc_rx.TRACK_STEP, "align_copies": "filter",
                  "drift_noise": True}
SPECIFIED_RECEIVER = {"tracking": True, "align_copies": "full", "drift_noise": True}

FRAME_DEFAULTS = {
    "modulation": None,              # None keeps the configured one
    "n_b": None,
    "cfo_mhz": 0.0,
    "sco_ppm": None,                 # None follows the CFO through the carrier register
    "delay": 0,                      # extra integer offset before the frame
    "frac": None,                    # per-chain fractional delay in samples, None draws one
    "pulse": None,                   # raised_cosine or full_band, None takes the case's
    "roll_off": None,                # excess bandwidth of the frame's raised cosine, None takes the case's
    "snr_db": 40.0,
    "channel": "sparse",
    "precursor": None,
    "precursor_chains": None,        # chains whose diagonal CIR keeps the precursor, None for all
    "echo": None,                    # [lag, dB] on every diagonal CIR
    "cross_db": -15.0,
    "gap": 1200,                     # noise samples before the frame
    "cut": None,                     # {"field": "lstf"|"cef"|"block"|"final_gi", "chips": n}
    "missing_stf": [],
    "writes": {},                    # configuration words written before this frame
    "write_ctrl": "apply",           # apply or run: the CTRL bit that activates the writes
    "preempt_at": None,              # {"field": "cef"|"data", "block": b, "chips": n}
    "start_after": None,             # chips after the previous frame's first chip, overlapping it
    "missed": False,                 # verified while no record slot or terminator beat was free
    "gi_error": False,               # GI_ERROR warning expected, the model must show a wide margin
    "gi_clean": False,               # GI_ERROR checked clear, the model must show a wide margin
    "expect": {},                    # record fields fixed by the case
    "undetected": False,             # never verified, so no record and no output
    "joins": False,                  # L-STF near the locked phase of the frame before, which goes on with it
    "write_at": None,                # where in the previous frame this frame's writes go
    "mask_boundary": 0.0,            # quadrature sequence orthogonal to S_L in the inverted period, amplitude
}

CASE_DEFAULTS = {
    "builds": ["small"],
    "seed": 1,
    "config": {},
    "frames": [],
    "noise_only": 0,
    "tail": 2048,
    "rms_fraction": 0.25,
    "exact": 1,
    "max_ber_ppm": 0,
    "ber_margin": 2.0,
    "ready_pct": 100,
    "stall_period": 0,
    "stall_len": 0,
    "status_ready_pct": 100,
    "reset_beat": -1,
    "reset_len": 0,
    "max_cycles": 20000,
    "check_model": True,
    "impair": [],                    # tones, gain steps and ADC dropouts over the stream
    "check_gain": 0,                 # compare gain requests with gain.txt
    "min_writes_dropped": 0,         # the reset must abandon at least this many writes
    "reset_in_record": 0,            # the reset must fall inside a status record
    "extra_writes": [],              # [beat, word, value] writes without APPLY
    "reset_at": None,                # where the mid-run reset starts, instead of reset_beat
    "write_before_reset": None,      # [beats before the reset, word, value]
    "register_writes": [],           # {"frame": i, "after": chips after its first chip, "reg", "data", "repeat"}
    "axil_gap": 3,                   # longest random AXI4-Lite delay in cycles
    "min_irq_collisions": 0,         # W1C clears that must meet a record push
    "slip_edge": 0,                  # 1: a slip must fall in the GI beats of a data block
    "slip_exact": 0,                 # 1: slip counts without tolerance, refused unless every decision is clear
    "frac": None,                    # fractional delay of every frame that sets none
    "pulse": "raised_cosine",        # overall pulse of every frame that sets none
    "roll_off": agc_channel.ROLL_OFF,  # excess bandwidth of the raised-cosine pulse
    "fold_table": "match",           # match: fold-ratio table of the case's pulse, default: the reset table
    "fold_copies": [],               # {"frame", "field", "chips", "block", "roll_off" or "zero"}: a table copied there
    "either_tone": 0,                # 1: a chain's main tone may be either neighbour of a half-sample delay
    "check_nvar": 0,                 # 1: compare the CIR stream's noise variance with the model's
    "reset_read": -1,                # counter read in the first cycle after the mid-run reset
}
REGISTERS = {"IRQ_STATUS": 0x00C, "IRQ_ENABLE": 0x010}

# Aborts placed inside a frame (case key "aborts")
FIELD_GUARD = 384                     # an abort point keeps this far from a field edge, in samples
WRITE_LEAD = 320                      # a block written this far before the abort point is delivered
WRITE_LAG = 128                       # a block written this far after it is not
RESUME_AFTER = 256                    # RUN is set again this many samples after the stopped frame's end

# Fold-ratio table copies (case key "fold_copies")
FOLD_LEAD = 320                       # the pending table is written this many beats ahead of its APPLY
FOLD_GUARD = 1024                     # an APPLY keeps this far from every frame's start, in samples
BUFFER_BLOCKS = {"small": 4, "large": 8}
OVERFLOW_SPARE = 2                    # blocks the frame runs on after the block buffer is full


def load_cases(path=CASES_FILE):
    with open(path) as handle:
        cases = json.load(handle)
    return {case["name"]: case for case in cases}


def hz_to_record(cfo_hz):
    return int(round(cfo_hz / agc_config.CHIP_RATE / agc_config.CFO_UNIT))


def check_long_lstf(index, result, record, source):
    """The model's LONG_LSTF must equal the record's expected bit."""
    if (result.warnings ^ record["warn_value"]) & LONG_LSTF:
        raise ValueError("frame %d: the model gives LONG_LSTF %d, %s %d" % (
            index, result.warnings >> agc_rx.WARN_LONG_LSTF & 1, source,
            record["warn_value"] >> agc_rx.WARN_LONG_LSTF & 1))


class Stimulus:
    """The received stream of one case with the expectations of every frame."""

    def __init__(self, case, build, receiver_options=None):
        self.receiver_options = dict(BUILT_RECEIVER if receiver_options is None else receiver_options)
        self.case = dict(CASE_DEFAULTS)
        self.case.update(case)
        self.case.update(case.get("per_build", {}).get(build, {}))
        self.build = build
        self.num_chains, self.num_streams = BUILD_SHAPE[build]
        self.rng = np.random.default_rng(self.case["seed"])
        self.frac_rng = np.random.default_rng([self.case["seed"], FRAC_SALT])
        self.cfg = agc_config.Config()
        for name, value in self.case["config"].items():
            self.apply_setting(self.cfg, name, value)
        self.writes = []
        self.frames = []
        self.fold_table = self.case_fold_table()
        self.fold_schedule = []

    def case_fold_table(self):
        """All zeros when every frame has the full-band pulse, which turns the band-edge
        correction off, and the raised cosine's own table at another roll-off. None keeps
        the raised-cosine table of the reset."""
        if self.case["fold_table"] == "default":
            return None
        if any(frame.get("roll_off") is not None for frame in self.case["frames"]):
            raise ValueError("frames with a roll-off of their own take their tables from fold_copies")
        pulses = {frame.get("pulse") or self.case["pulse"] for frame in self.case["frames"]}
        if pulses == {"full_band"}:
            return [0] * agc_config.FOLD_ENTRIES
        if self.case["roll_off"] != agc_channel.ROLL_OFF:
            bins = np.arange(agc_rx.EDGE_FIRST, agc_rx.EDGE_FIRST + agc_config.FOLD_ENTRIES)
            ratio = agc_rx.fold_ratio(bins, self.case["roll_off"])
            return [int(np.floor(value * 32768.0 + 0.5)) for value in ratio]
        return None

    def receiver(self, cfg, **options):
        # The conditioner's estimate restarts with the reset
        options.setdefault("dc_first", LANES * self.first_line())
        options.setdefault("fold_table", self.fold_table)
        options.setdefault("fold_schedule", self.fold_schedule)
        return agc_rx.Receiver(cfg, self.num_chains, self.num_streams, **dict(self.receiver_options, **options))

    @staticmethod
    def apply_setting(cfg, name, value):
        if name == "modulation":
            cfg.set_modulation(value)
        elif name == "n_b":
            cfg.set_blocks(value)
        elif name == "precursor_ratio":
            cfg.set_precursor_ratio(value)
        else:
            cfg.words[name] = int(value, 0) if isinstance(value, str) else int(value)

    # REGISTER WRITES
    def initial_writes(self):
        for name, value in sorted(self.cfg.changed_words().items(),
                                  key=lambda item: agc_config.WORD_INDEX[item[0]]):
            self.writes.append((0, agc_config.cfg_address(name), value))
        if self.fold_table is not None:
            for word in range(agc_config.FOLD_WORDS):
                value = self.fold_table[2 * word] | (self.fold_table[2 * word + 1] << 16)
                self.writes.append((0, agc_config.REG_FOLD_BASE + 4 * word, value))
        self.writes.append((0, agc_config.REG_CTRL, agc_config.CTRL_RUN))

    def frame_writes(self, beat, frame_cfg, before_cfg, ctrl):
        changed = {name: value for name, value in frame_cfg.words.items()
                   if before_cfg.words.get(name) != value}
        for name, value in sorted(changed.items(), key=lambda item: agc_config.WORD_INDEX[item[0]]):
            self.writes.append((beat, agc_config.cfg_address(name), value))
        if changed:
            bits = agc_config.CTRL_RUN | (agc_config.CTRL_APPLY if ctrl == "apply" else 0)
            self.writes.append((beat, agc_config.REG_CTRL, bits))

    # CHANNEL
    def make_channel(self, spec, cfg):
        if spec["channel"] == "identity":
            taps = agc_channel.identity_channel(self.num_chains, self.num_streams, spec["cross_db"])
        else:
            taps = agc_channel.random_sparse_channel(
                self.rng, self.num_chains, self.num_streams, cross_db=spec["cross_db"],
                precursor=spec["precursor"], echo=spec["echo"])
            if spec["precursor"] is not None and spec["precursor_chains"] is not None:
                self.keep_precursor(taps, spec["precursor"][0], spec["precursor_chains"])
        cfo_hz = spec["cfo_mhz"] * 1e6
        sco = None if spec["sco_ppm"] is None else spec["sco_ppm"] * 1e-6
        return agc_channel.Channel(taps, delay=spec["delay"], frac=self.frame_frac(spec), cfo_hz=cfo_hz,
                                   sco=sco, carrier_hz=cfg.carrier_hz, snr_db=spec["snr_db"],
                                   rms_fraction=self.case["rms_fraction"],
                                   phase=2 * np.pi * self.rng.random(), pulse=spec["pulse"],
                                   roll_off=self.case["roll_off"] if spec.get("roll_off") is None
                                   else spec["roll_off"])

    def keep_precursor(self, taps, lag, chains):
        """Takes the precursor off the diagonal CIRs of the other chains, whose energy is
        then brought back to one."""
        for chain in range(self.num_chains):
            if chain in chains:
                continue
            diagonal = taps[chain][chain]
            keep = diagonal.delays != lag
            norm = np.sqrt(np.sum(np.abs(diagonal.gains[keep]) ** 2) +
                           sum(abs(gain) ** 2 for _, gain in diagonal.off_grid))
            taps[chain][chain] = agc_channel.Taps(diagonal.delays[keep], diagonal.gains[keep] / norm,
                                                  [(delay, gain / norm) for delay, gain in diagonal.off_grid])

    def frame_frac(self, spec):
        """Per-chain fractional delay: as given (one value for every chain, or a list), or
        drawn uniformly within FRAC_RANGE from the case's own stream for delays."""
        if spec["frac"] is None:
            return self.frac_rng.uniform(-FRAC_RANGE, FRAC_RANGE, self.num_chains)
        return np.resize(np.asarray(spec["frac"], dtype=float), self.num_chains)

    # WHOLE STREAM
    def build_stream(self):
        specs = []
        for frame in self.case["frames"]:
            spec = dict(FRAME_DEFAULTS, frac=self.case["frac"], pulse=self.case["pulse"])
            spec.update(frame)
            specs.append(spec)
        if specs:
            self.frame_settings(self.cfg, specs[0])
        self.initial_writes()
        for beat, name, value in self.case["extra_writes"]:
            self.writes.append((int(beat), agc_config.cfg_address(name), int(value, 0)))
        self.writes.sort(key=lambda write: write[0])
        self.schedule = []

        # PLACE FRAMES
        cursor = 0
        active_cfg = self.cfg.copy()
        planned = []
        for index, spec in enumerate(specs):
            frame_cfg = active_cfg.copy()
            self.frame_settings(frame_cfg, spec)
            if index > 0 and planned[-1]["preempt"] is not None:
                cursor = planned[-1]["preempt"]
            elif index > 0 and spec["start_after"] is not None:
                cursor = planned[-1]["first"] + int(spec["start_after"])
            else:
                cursor += spec["gap"]
            switch = cursor
            if index > 0:
                beat = cursor // LANES - 64
                if spec["write_at"] is not None:
                    beat = self.where_sample(dict(spec["write_at"], frame=index - 1), planned) // LANES
                self.frame_writes(beat, frame_cfg, active_cfg, spec["write_ctrl"])
                # The model picks a frame's set by its main tone, which can be a noise peak one
                # period ahead of the first L-STF chip, so the set switches when it is written.
                switch = min(cursor, LANES * beat)
            active_cfg = frame_cfg
            self.schedule.append((switch, frame_cfg))
            channel = self.make_channel(spec, frame_cfg)
            layout = agc_tx.FrameLayout(frame_cfg, self.num_streams)
            stretch = 1.0 + channel.sco
            first = cursor + spec["delay"] + channel.precursor_depth()
            boundary_rx = first + int(round(layout.boundary / stretch))
            chips, bits, _ = agc_tx.build_frame(frame_cfg, self.num_streams, self.rng,
                                                missing_stf=spec["missing_stf"])
            if spec["mask_boundary"]:
                inverted = slice(layout.stf - frame_cfg.n_l, layout.stf)
                chips[:, inverted] += 1j * spec["mask_boundary"] * boundary_mask(frame_cfg)
            stop_chip = self.cut_chip(spec, layout, frame_cfg)
            preempt = None
            if spec["preempt_at"] is not None:
                preempt_chip = self.field_chip(spec["preempt_at"], layout)
                stop_chip = preempt_chip if stop_chip is None else min(stop_chip, preempt_chip)
                preempt = boundary_rx + int(round((preempt_chip - layout.boundary) / stretch))
            if stop_chip is not None:
                chips[:, stop_chip:] = 0.0
            end_rx = boundary_rx + int(np.ceil((layout.end - layout.boundary) / stretch))
            planned.append({"spec": spec, "cfg": frame_cfg, "channel": channel, "layout": layout,
                            "boundary": boundary_rx, "first": first, "chips": chips, "bits": bits,
                            "stop_chip": stop_chip, "preempt": preempt, "end": end_rx})
            cursor = end_rx + 64

        if self.case["reset_at"] is not None:
            self.case["reset_beat"] = self.where_sample(self.case["reset_at"], planned) // LANES
        if self.case["write_before_reset"] is not None:
            before, name, value = self.case["write_before_reset"]
            self.writes.append((int(self.case["reset_beat"]) - int(before), agc_config.cfg_address(name),
                                int(value, 0)))

        # RENDER
        total = cursor + self.case["tail"] + self.case["noise_only"]
        total = (total + LANES - 1) // LANES * LANES
        signal = np.zeros((self.num_chains, total), dtype=complex)
        for plan in planned:
            rendered = agc_channel.render_frame(plan["chips"], plan["channel"], plan["layout"].boundary,
                                                plan["boundary"], total)
            signal += agc_channel.apply_cfo(rendered, plan["channel"].cfo_hz, plan["channel"].phase)
        reference = planned[0]["channel"] if planned else None
        if reference is None:
            noise_var = 1.0
            scale = np.full(self.num_chains, self.case["rms_fraction"] * 512.0 / np.sqrt(noise_var))
        else:
            noise_var = reference.noise_var
            scale = np.array([reference.adc_scale(c) for c in range(self.num_chains)])
        if self.case["impair"]:
            signal, scale, profile, zeroed = self.impairments(signal, planned, reference, scale, total)
        received = agc_channel.add_noise(signal, noise_var, self.rng)
        if self.case["impair"]:
            received = received * profile
        self.samples = agc_channel.adc(received, scale)
        if self.case["impair"]:
            for first, count, chains in zeroed:
                self.samples[chains, first:first + count] = 0
        self.planned = planned
        self.register_writes()
        self.abort_writes()
        self.fold_copy_writes()
        self.total = total
        return self.samples

    # IMPAIRMENTS
    def where_sample(self, where, planned):
        if isinstance(where, int):
            return where
        plan = planned[where["frame"]]
        chip = self.field_chip(where, plan["layout"])
        stretch = 1.0 + plan["channel"].sco
        return int(round(plan["boundary"] + (chip - plan["layout"].boundary) / stretch))

    def impairments(self, signal, planned, reference, scale, total):
        """Adds tones, and returns the ADC scale, the gain per sample and the zeroed spans.
        A tone present from the first sample is part of the level the ADC scale is set for,
        as the gain control would have settled on it."""
        signal = signal.copy()
        scale = np.array(scale, dtype=float)
        steps = [[] for _ in range(self.num_chains)]
        zeroed = []
        for item in self.case["impair"]:
            first = self.where_sample(item.get("at", 0), planned)
            if item["kind"] == "tone":
                for chain in range(self.num_chains):
                    power = reference.signal_power(chain) * 10.0 ** (item["isr_db"] / 10.0)
                    signal[chain] += agc_impair.tone(total, item["freq_mhz"], power,
                                                     2 * np.pi * self.rng.random(), first)
                    if first <= 0:
                        level = self.case["rms_fraction"] * 512.0
                        scale[chain] = level / np.sqrt(reference.signal_power(chain) + power
                                                       + reference.noise_var)
            elif item["kind"] == "gain":
                for chain in item.get("chains", range(self.num_chains)):
                    steps[chain].append((first, float(item["db"])))
                    if "until" in item:
                        steps[chain].append((self.where_sample(item["until"], planned), 0.0))
            elif item["kind"] == "dropout":
                zeroed.append((first, int(item["samples"]), item.get("chains", list(range(self.num_chains)))))
            else:
                raise ValueError("unknown impairment %s" % item["kind"])
        profile = np.array([agc_impair.gain_profile(total, chain_steps) for chain_steps in steps])
        return signal, scale, profile, zeroed

    def activity(self, records, planned=None, restart=False):
        """State of frame_active at a sample, from the frames that start. With restart, a
        frame found again after a reset starts where the search after the reset verifies it."""
        spans = []
        for plan, record in zip(self.planned if planned is None else planned, records):
            times = self.field_times(plan)
            start, end = times["start"], times["end"]
            if restart and "restart_start" in plan:
                start = plan["restart_start"]
            if record["error"] != agc_rx.ERR_NONE:
                spans.append((start - agc_impair.ACTIVE_LEAD, end + agc_impair.ACTIVE_TAIL, "unsure"))
            else:
                spans.append((start - agc_impair.ACTIVE_LEAD, start + agc_impair.ACTIVE_LEAD, "unsure"))
                spans.append((start, end, "frame"))
                spans.append((end - agc_impair.ACTIVE_LEAD, end + agc_impair.ACTIVE_TAIL, "unsure"))

        def state(sample):
            found = "idle"
            for low, high, kind in spans:
                if low <= sample <= high:
                    if kind == "unsure":
                        return "unsure"
                    found = kind
            return found
        return state

    def gain_lines(self, records):
        reset_beat = int(self.case["reset_beat"])
        if reset_beat < 0:
            return self.gain_part(self.activity(records), 0, None)

        # The windows, the DC estimate and the skip rule start again on the first line after
        # a reset. A window that closes on one of the GAIN_DELAY - 1 lines before the reset
        # would raise its request in reset, so it is left out.
        for name in ("IN0", "IN1"):
            if self.cfg.words[name] != self.cfg.defaults[name]:
                raise ValueError("gain requests across a reset need %s at its reset value" % name)
        plans, records_before = zip(*self.before_reset) if self.before_reset else ((), ())
        state = self.activity(list(records_before), list(plans))
        lines = [line for line in self.gain_part(state, 0, reset_beat)
                 if line[0] <= reset_beat - agc_impair.GAIN_DELAY]
        return lines + self.gain_part(self.activity(records, restart=True), self.first_line(), None)

    def gain_part(self, state, first, end):
        """Possible requests of the beats from first up to end, windows counted from first."""
        lines = []
        for chain, samples in enumerate(self.samples):
            part = samples[LANES * first:None if end is None else LANES * end]
            conditioner = agc_impair.Conditioner(self.cfg, part)
            shifted = lambda sample: state(sample + LANES * first)
            for beat, step, certain in agc_impair.gain_requests(conditioner, shifted):
                lines.append((beat + first, chain, step, int(certain)))
        return sorted(lines)

    def register_writes(self):
        """Writes of the interrupt registers placed relative to a frame's first chip. A
        repeated write goes out back to back, to cover a record push whose cycle is not
        known in advance."""
        for entry in self.case["register_writes"]:
            beat = (self.planned[entry["frame"]]["first"] + int(entry["after"])) // LANES
            address = REGISTERS[entry["reg"]]
            for _ in range(int(entry.get("repeat", 1))):
                self.writes.append((beat, address, int(entry["data"])))
        self.writes.sort(key=lambda write: write[0])

    def fold_copy_writes(self):
        """Writes of the table copies: the pending table FOLD_LEAD beats ahead, and APPLY in
        the beat of the copy's sample. A frame takes the table that was active at its start,
        the verification on which the sequencer starts it, so every APPLY keeps FOLD_GUARD
        samples from the expected starts, and the model takes the last copy before a start."""
        copies = self.case["fold_copies"]
        if not copies:
            return
        if int(self.case["reset_beat"]) >= 0:
            raise ValueError("table copies are not combined with a reset, which restores the reset table")
        # A frame that preempts starts when the preemption is taken, K_P periods after its
        # first peak, where the model counts K_V
        guards = []
        for index, plan in enumerate(self.planned):
            start, cfg = self.start_index(plan), plan["cfg"]
            late = 0
            if index > 0 and self.planned[index - 1]["preempt"] is not None:
                late = max(0, cfg.k_p - cfg.k_v) * cfg.n_l
            guards.append((start - FOLD_GUARD, start + late + FOLD_GUARD))
        spans = []
        for entry in copies:
            index = int(entry["frame"])
            if entry["field"] == "after":
                sample = self.planned[index]["end"] + int(entry["chips"])
            else:
                sample = self.where_sample(dict(entry, frame=index), self.planned)
            beat = sample // LANES
            for frame, (low, high) in enumerate(guards):
                if low < LANES * beat < high:
                    raise ValueError("the table copy at sample %d lies within %d samples of the start of frame %d"
                                     % (LANES * beat, FOLD_GUARD, frame))
            if spans and beat - FOLD_LEAD <= spans[-1][1]:
                raise ValueError("the table copy at beat %d follows the one before too closely" % beat)
            if entry.get("zero"):
                table = [0] * agc_config.FOLD_ENTRIES
            else:
                bins = np.arange(agc_rx.EDGE_FIRST, agc_rx.EDGE_FIRST + agc_config.FOLD_ENTRIES)
                ratio = agc_rx.fold_ratio(bins, float(entry["roll_off"]))
                table = [int(np.floor(value * 32768.0 + 0.5)) for value in ratio]

            # Another copy between the table words and this APPLY would take a part of the table
            for other, address, _ in self.writes:
                if address == agc_config.REG_CTRL and beat - FOLD_LEAD <= other <= beat:
                    raise ValueError("a CTRL write at beat %d falls inside the table copy at beat %d" % (other, beat))
            for word in range(agc_config.FOLD_WORDS):
                value = table[2 * word] | (table[2 * word + 1] << 16)
                self.writes.append((beat - FOLD_LEAD, agc_config.REG_FOLD_BASE + 4 * word, value))
            self.writes.append((beat, agc_config.REG_CTRL, agc_config.CTRL_RUN | agc_config.CTRL_APPLY))
            self.fold_schedule.append((LANES * beat, table))
            spans.append((beat - FOLD_LEAD, beat))
        self.writes.sort(key=lambda write: write[0])

    def frame_settings(self, cfg, spec):
        for name, value in spec["writes"].items():
            self.apply_setting(cfg, name, value)
        if spec["modulation"] is not None:
            cfg.set_modulation(spec["modulation"])
        if spec["n_b"] is not None:
            cfg.set_blocks(spec["n_b"])

    @staticmethod
    def field_chip(where, layout):
        field = where["field"]
        if field == "lstf":
            return where["chips"]
        if field == "cef":
            return layout.cef + where["chips"]
        if field == "stf":
            return layout.stf + where["chips"]
        if field == "data":
            return layout.block_start(where["block"]) + agc_tx.GI_LEN + where["chips"]
        raise ValueError("unknown field %s" % field)

    def cut_chip(self, spec, layout, cfg):
        cut = spec["cut"]
        if cut is None:
            return None
        if cut["field"] == "final_gi":
            return layout.end - agc_tx.GI_LEN + cut["chips"]
        if cut["field"] == "block":
            block = cut.get("block", cfg.n_b - 1)
            return layout.block_start(block) + agc_tx.GI_LEN + cut["chips"]
        return self.field_chip(cut, layout)

    # EXPECTED RECORDS AND BEATS
    def expect(self):
        expected = []
        for index, plan in enumerate(self.planned):
            spec, cfg, channel = plan["spec"], plan["cfg"], plan["channel"]
            record = {"error": agc_rx.ERR_NONE, "blocks": cfg.n_b, "warn_mask": WARN_CERTAIN, "final_gi_missed": False,
                      "warn_value": 0, "cfo": hz_to_record(channel.cfo_hz), "cfo_tol": CFO_TOL_DEFAULT,
                      "boundary": plan["boundary"], "det_mask": (1 << self.num_chains) - 1,
                      "nt": self.expected_nt(channel, cfg)}
            margin = 0.2e6 / agc_config.CHIP_RATE
            cfo_cycles = channel.cfo_hz / agc_config.CHIP_RATE
            if abs(abs(cfo_cycles) - cfg.cfo_limit) < margin:
                record["warn_mask"] &= ~(1 << agc_rx.WARN_CFO_RANGE)
            elif abs(cfo_cycles) > cfg.cfo_limit:
                record["warn_value"] |= 1 << agc_rx.WARN_CFO_RANGE
            if abs(abs(cfo_cycles) - 0.5 / cfg.n_l) < margin:
                record["cfo_tol"] = -1
            if spec["snr_db"] < 30.0:
                record["cfo_tol"] = 4 * CFO_TOL_DEFAULT if record["cfo_tol"] >= 0 else -1
            if spec["snr_db"] < 15.0:
                record["warn_mask"] &= ~((1 << agc_rx.WARN_DELAY_SPREAD) | (1 << agc_rx.WARN_GI_ERROR))
            if spec["gi_error"]:
                record["warn_mask"] |= 1 << agc_rx.WARN_GI_ERROR
                record["warn_value"] |= 1 << agc_rx.WARN_GI_ERROR
                record["gi_error"] = True
            if spec["gi_clean"]:
                if spec["gi_error"]:
                    raise ValueError("frame %d: GI_ERROR both expected and checked clear" % index)
                record["warn_mask"] |= 1 << agc_rx.WARN_GI_ERROR
                record["gi_clean"] = True
            cut = spec["cut"]
            early = (1 << agc_rx.WARN_CHAIN_MISSING) | (1 << agc_rx.WARN_CFO_RANGE) | LONG_LSTF
            times = self.field_times(plan)
            decided = times["end"]
            following = self.planned[index + 1] if index + 1 < len(self.planned) else None
            if cut is not None and cut["field"] == "lstf" and following is not None and following["spec"]["joins"]:
                boundary, decided = self.joined_outcome(plan, following)
                record.update(boundary=boundary, blocks=0, nt=0, cfo_tol=-1, warn_mask=LONG_LSTF,
                              warn_value=LONG_LSTF if plan["joined_long_lstf"] else 0, model=False,
                              joined=True)
            elif cut is not None and cut["field"] == "lstf":
                code, decided = self.lstf_outcome(index, plan)
                record.update(error=code, boundary=0, blocks=0, nt=0, cfo_tol=-1, warn_mask=LONG_LSTF,
                              warn_value=0, model=False)
            elif spec["missing_stf"]:
                record.update(error=agc_rx.ERR_STREAM_COUNT, blocks=0, cfo_tol=-1)
                record["warn_mask"] &= early
                decided = times["stf_check"]
            elif cut is not None and cut["field"] in ("cef", "stf"):
                record.update(error=agc_rx.ERR_NO_CEF, blocks=0)
                record["warn_mask"] &= early
                decided = times["cef_check"]
            elif cut is not None:
                record["warn_value"] |= 1 << agc_rx.WARN_TRUNCATED
                record["final_gi_missed"] = True
            if plan["preempt"] is not None:
                record.update(error=agc_rx.ERR_PREEMPTED, blocks=self.blocks_before(plan, following))
                record["warn_mask"] &= early
                decided = plan["preempt"] + cfg.n_l - 1 + cfg.n_l * (cfg.k_p - 1)
            self.apply_dropout(plan, record, times, decided, early)
            decided = self.apply_aborts(index, plan, record, times, decided, early)
            record["decided"] = decided
            for key, value in spec.get("expect", {}).items():
                record[key] = value
            record["missed"] = bool(spec["missed"])
            expected.append(record)
        return expected

    # TERMINATOR RESERVATIONS
    def frame_beats(self, plan, record):
        per_block = agc_tx.DATA_LEN * 2 * plan["cfg"].bits_per_axis // agc_rx.LLR_PER_BEAT
        return record["blocks"] * per_block + (1 if record["error"] != agc_rx.ERR_NONE else 0)

    def check_reservations(self, records):
        """Checks the missed flags against the output FIFO room while the LLR sink is in its
        first stall, where nothing drains. A frame starts when the room left after the beats
        and terminator reservations of the frames started before it is at least one. A
        frame that waits for room holds its admitted beats and its terminator reservation,
        and every frame started behind it must be marked as an overflow."""
        case = self.case
        stall_len, stall_period = int(case["stall_len"]), int(case["stall_period"])
        queued = [index for index, plan in enumerate(self.planned) if plan.get("queued")]
        if stall_len <= 0 or int(case["ready_pct"]) < 100:
            if any(record["missed"] for record in records) and int(case["status_ready_pct"]) >= 100:
                raise ValueError("a frame is marked missed, but neither sink stalls")
            if queued:
                raise ValueError("frame %d is marked as an overflow behind a waiting frame, but the LLR sink "
                                 "does not stall" % queued[0])
            return
        if stall_period < self.total // LANES + int(case["max_cycles"]):
            if any(record["missed"] for record in records) or queued:
                raise ValueError("missed and queued frames need a single LLR stall from the start")
            return

        def held(plan, record):
            if plan.get("waiting") is not None:
                return plan["waiting"] * self.block_beats(plan) + 1
            return self.frame_beats(plan, record)

        held_low = held_high = 0
        started = []
        in_stall = 0
        waiting = None
        for index, (plan, record) in enumerate(zip(self.planned, records)):
            start = self.field_times(plan)["start"]
            beat = int(start) // LANES
            if beat + STALL_GUARD <= stall_len:
                held_low = sum(held(p, r) if p["end"] + ADMIT_SETTLE <= start else 1 for p, r in started)
                held_high = sum(held(p, r) for p, r in started)
                if OUT_FIFO_BEATS - held_low < 1:
                    refused = True
                elif OUT_FIFO_BEATS - held_high >= 1:
                    refused = False
                else:
                    raise ValueError("frame %d: room at its start is between %d and %d beats"
                                     % (index, OUT_FIFO_BEATS - held_high, OUT_FIFO_BEATS - held_low))
            elif beat >= stall_len + sum(self.frame_beats(p, r) for p, r in started[:in_stall]) + STALL_GUARD:
                refused = False
            else:
                raise ValueError("frame %d starts at beat %d, too close to the end of the LLR stall "
                                 "at cycle %d" % (index, beat, stall_len))
            if refused != record["missed"]:
                if record["missed"] and int(case["status_ready_pct"]) < 100:
                    continue
                raise ValueError("frame %d: %s, the room rule says it %s" % (
                    index, "marked missed" if record["missed"] else "expected to start",
                    "is refused" if refused else "starts"))
            if refused:
                continue
            started.append((plan, record))
            if beat + STALL_GUARD <= stall_len:
                in_stall = len(started)

            # Behind a waiting frame the block buffer stays held until the stall ends
            behind = waiting is not None and beat + STALL_GUARD <= stall_len
            if behind != bool(plan.get("queued")):
                raise ValueError("frame %d: %s, but %s" % (
                    index, "marked as an overflow" if plan.get("queued") else "not marked as an overflow",
                    "no frame before it waits" if waiting is None else "frame %d waits for room" % waiting))
            if behind and self.field_times(plan)["data"] // LANES + STALL_GUARD > stall_len:
                raise ValueError("frame %d: its data field begins too close to the end of the LLR stall" % index)

            # The last block must still be admitted with the frame's own terminator reserved, one
            # beat held back and the next frame's reservation possibly in, so three beats spare.
            if record["blocks"] and beat + STALL_GUARD <= stall_len:
                data = self.frame_beats(plan, dict(record, error=agc_rx.ERR_NONE))
                if held_high + data + 3 > OUT_FIFO_BEATS:
                    plan["waiting"] = self.waiting_blocks(index, plan, record)
                    waiting = index
                    if self.field_times(plan)["end"] // LANES + STALL_GUARD > stall_len:
                        raise ValueError("frame %d: the LLR stall ends before its transmission" % index)

    def block_beats(self, plan):
        return agc_tx.DATA_LEN * 2 * plan["cfg"].bits_per_axis // agc_rx.LLR_PER_BEAT

    def waiting_blocks(self, index, plan, record):
        """Blocks admitted of a frame that completes after the stall. It starts with the
        output FIFOs empty and admits (512 - 2) // b blocks of b beats, as an overflow frame
        does. The blocks left wait in the block buffer for output room, so they, the final
        GI and the block read last (held from 12 beats before its window) must fit its depth."""
        if index != 0 or record["error"] != agc_rx.ERR_NONE:
            raise ValueError("frame %d: its last block cannot be admitted during the stall" % index)
        per_block = self.block_beats(plan)
        admitted = (OUT_FIFO_BEATS - 2) // per_block
        held = (record["blocks"] - admitted + 1) * agc_tx.BLOCK_LEN // LANES + agc_tx.GI_LEN // LANES + 12
        if held > agc_tx.BLOCK_LEN // LANES * BUFFER_BLOCKS[self.build]:
            raise ValueError("frame %d: %d blocks wait for output room, more than the block buffer holds"
                             % (index, record["blocks"] - admitted))
        if index + 1 < len(self.planned) and self.field_times(self.planned[index + 1])["start"] < plan["end"]:
            raise ValueError("frame %d: the next frame starts before its blocks are admitted" % index)
        return admitted

    # ABORT TIMES
    def field_times(self, plan):
        """Receive samples at which the frame's fields start and its checks are decided."""
        layout, cfg, stretch = plan["layout"], plan["cfg"], 1.0 + plan["channel"].sco

        def rx(chip):
            return plan["boundary"] + (chip - layout.boundary) / stretch

        cef = rx(layout.cef)
        return {"start": plan["first"] + cfg.n_l - 1 + cfg.n_l * cfg.k_v,
                "stf_check": plan["boundary"] + (cfg.r_s - 3) * cfg.n_s,
                "cef": cef,
                "cef_check": cef + layout.cef_len - cfg.w_p - 2 + CE_FAIL_DELAY,
                "data": rx(layout.data),
                "end": rx(layout.end)}

    def lstf_outcome(self, index, plan):
        """An L-STF cut short: the frame never finds its boundary. It ends with NO_BOUNDARY,
        with INPUT when the silence after it becomes a dropout first, or with PREEMPTED
        when an overlapping preamble recurs K_P times after the lock was lost."""
        cfg, spec = plan["cfg"], plan["spec"]
        periods = spec["cut"]["chips"] // cfg.n_l
        if periods < cfg.k_v + 2 and not spec["missed"]:
            raise ValueError("L-STF of %d periods may or may not verify" % periods)
        peak = plan["first"] + cfg.n_l - 1
        start = peak + cfg.n_l * cfg.k_v
        lock_lost = peak + cfg.n_l * periods
        causes = [(start + cfg.n_l * (cfg.r_l + cfg.r_x), agc_rx.ERR_NO_BOUNDARY)]
        if index + 1 < len(self.planned):
            following = self.planned[index + 1]
            if following["spec"]["start_after"] is not None:
                report = following["first"] + cfg.n_l - 1 + cfg.n_l * (cfg.k_p - 1)
                while report <= lock_lost:
                    report += cfg.n_l
                causes.append((report, agc_rx.ERR_PREEMPTED))
        dropout = self.first_dropout(lock_lost, causes[0][0])
        if dropout is not None:
            causes.append((dropout, agc_rx.ERR_INPUT))
        causes.sort()
        if len(causes) > 1 and causes[1][0] - causes[0][0] < ABORT_GUARD:
            raise ValueError("two abort causes within %d samples" % ABORT_GUARD)
        return causes[0][1], causes[0][0]

    def joined_outcome(self, plan, following):
        """An L-STF cut short and followed by a preamble whose main path lies one or two
        samples before or one after the locked phase. The new peaks raise only counters
        that the detector excludes around its lock and keep the lock hit, so nothing
        preempts and the frame goes on with the new L-STF. Its boundary test sees the new
        AC only at the locked phase, off the main path. When that inverted AC reaches a
        quarter of the mean of the running sum, the boundary is taken at the locked phase
        and the STF check fails (STREAM_COUNT). Otherwise the frame ends with NO_BOUNDARY
        at period R_L + R_X. The case gives the code in expect and the model confirms it.
        Gives the record's boundary and the time the frame ends."""
        cfg = plan["cfg"]
        code = plan["spec"]["expect"].get("error")
        if code not in (agc_rx.ERR_STREAM_COUNT, agc_rx.ERR_NO_BOUNDARY):
            raise ValueError("a frame joined by the next preamble is expected to end with STREAM_COUNT "
                             "or NO_BOUNDARY, which it must give in expect")
        start = self.start_index(plan)
        offset = (self.start_index(following) - start + cfg.n_l // 2) % cfg.n_l - cfg.n_l // 2
        if offset not in (-2, -1, 1):
            raise ValueError("the joining preamble lies %d samples from the locked phase, not 1 or 2 "
                             "before it or 1 after it" % offset)
        plan["joined_inversion"] = following["boundary"] - offset
        last_report = cfg.r_l + cfg.r_x
        if code != agc_rx.ERR_NO_BOUNDARY:
            last_report = ((plan["joined_inversion"] - start) // cfg.n_l
                           + agc_rx.reports_after_boundary(cfg.n_l))
        plan["joined_long_lstf"] = self.joined_long_lstf(plan, following, offset, last_report)
        if code == agc_rx.ERR_NO_BOUNDARY:
            peak = plan["first"] + cfg.n_l - 1
            return 0, peak + cfg.n_l * (cfg.k_v + cfg.r_l + cfg.r_x)
        boundary = plan["joined_inversion"]
        # One L-STF gives at most R_L periods from the start to the boundary, so a longer
        # span in the record is what shows the joined preamble
        if boundary - start <= cfg.n_l * cfg.r_l:
            raise ValueError("the joined boundary lies %d samples after the start, which one L-STF "
                             "could give" % (boundary - start))
        return boundary, self.field_times(following)["stf_check"]

    def joined_long_lstf(self, plan, following, offset, last_report):
        """LONG_LSTF of a joined frame from the transmit timing. The locked phase has its peak
        in every period of the old L-STF up to the cut and of the new one up to its inverted
        period, numbered from the frame's start index."""
        cfg = plan["cfg"]
        start = self.start_index(plan)
        old_periods = plan["spec"]["cut"]["chips"] // cfg.n_l
        hits = set(range(-cfg.k_v, old_periods - cfg.k_v))
        first_new = (self.start_index(following) - offset - start) // cfg.n_l - cfg.k_v
        hits |= set(range(first_new, first_new + cfg.r_l + 1))
        return agc_rx.long_lstf(np.array([1 if p in hits else 0 for p in range(last_report + 1)]),
                                0, 1, cfg, last_report)

    def check_joined(self, index, plan, record, results):
        """The sequencer stays on the first candidate, so the model's frame that started on the
        first preamble must end with the same code and boundary. With NO_BOUNDARY the new
        inversion must have been tested at the locked phase and rejected, and no test of the
        frame may lie near its threshold."""
        start = self.start_index(plan)
        match = [r for r in results if r.start is not None and abs(r.start - start) <= 2]
        if not match:
            raise ValueError("frame %d: the model finds no frame started near %d" % (index, start))
        result = match[0]
        boundary = 0 if result.boundary is None else result.boundary
        check_long_lstf(index, result, record, "the transmit timing")
        if boundary != record["boundary"] or result.error != record["error"]:
            raise ValueError("frame %d: the model ends the joined frame at boundary %d with code %d, expected "
                             "%d with code %d" % (index, boundary, result.error, record["boundary"],
                                                  record["error"]))
        if record["error"] != agc_rx.ERR_NO_BOUNDARY:
            return
        near = [(where, value) for where, value in result.boundary_tests if abs(value) < TEST_MARGIN]
        if near:
            raise ValueError("frame %d: the boundary test at %d is %.3f of |S|^2, too close to its threshold"
                             % (index, near[0][0], near[0][1]))
        inversion = [value for where, value in result.boundary_tests if where == plan["joined_inversion"]]
        if not inversion or inversion[0] >= 1.0:
            raise ValueError("frame %d: the model does not test an inverted AC at the joined boundary %d"
                             % (index, plan["joined_inversion"]))

    def dropout_events(self):
        """Input beats that raise a dropout event on any chain, as sample indices of the
        in_abort decision (beat power of the DC-removed samples, eight per beat)."""
        if getattr(self, "dropouts", None) is not None:
            return self.dropouts
        cfg = self.cfg
        level = LANES * cfg.dropout_level
        run_limit = cfg.dropout_count + 1
        events = set()
        for chain in self.samples:
            _, _, power = agc_impair.beat_power(chain, cfg.dc_shift)
            run = 0
            for beat, low in enumerate((power < level).tolist()):
                run = run + 1 if low else 0
                if run == run_limit:
                    events.add(LANES * beat + LANES - 1 + IN_ABORT_DELAY)
        self.dropouts = sorted(events)
        return self.dropouts

    def clip_events(self):
        """Saturation events of every chain as sample indices of the in_abort decision."""
        if getattr(self, "clips", None) is None:
            self.clips = sorted({agc_impair.event_sample(beat)
                                 for chain in self.samples
                                 for beat in agc_impair.Conditioner(self.cfg, chain).clip_beats()})
        return self.clips

    def check_undetected(self):
        """A frame marked undetected must not verify in the model either."""
        receiver = self.receiver(self.cfg, schedule=self.schedule)
        results = receiver.run(self.samples)
        for index, plan in enumerate(self.planned):
            if not plan["spec"]["undetected"]:
                continue
            for result in results:
                if result.start is not None and plan["first"] - 64 <= result.start <= plan["end"]:
                    raise ValueError("frame %d is marked undetected, the model starts a frame at %d"
                                     % (index, result.start))

    def first_dropout(self, begin, end):
        for when in sorted(self.dropout_events() + self.clip_events()):
            if begin <= when < end:
                return when
        return None

    def apply_dropout(self, plan, record, times, decided, early):
        """A dropout event inside the frame before its own outcome is decided ends it
        with INPUT, keeping the blocks written before the abort."""
        if plan["spec"]["cut"] is not None and plan["spec"]["cut"]["field"] == "lstf":
            return
        when = self.first_dropout(times["start"], decided + ABORT_GUARD)
        if when is None:
            return
        if abs(when - decided) < ABORT_GUARD:
            raise ValueError("dropout at %d too close to the frame's outcome at %d" % (when, decided))
        blocks = 0
        if when >= times["data"]:
            for block in range(plan["cfg"].n_b):
                written = times["data"] + agc_tx.BLOCK_LEN * (block + 1) + agc_tx.GI_LEN
                if abs(written - when) < ABORT_GUARD:
                    raise ValueError("dropout too close to the end of block %d" % block)
                if written <= when:
                    blocks += 1
        record.update(error=agc_rx.ERR_INPUT, blocks=blocks, final_gi_missed=False, dropout=True,
                      dropout_at=when)
        record["warn_mask"] &= early
        record["warn_value"] &= early
        if when < times["cef"]:
            # STF_MASK is loaded with the fine step's result, which the event can precede
            record["cfo_tol"] = -1
            record["stf_mask"] = -1

    def expected_nt(self, channel, cfg):
        n_t = 0
        for stream in range(self.num_streams):
            taps = channel.taps[stream][stream]
            main = sum(abs(g) ** 2 for d, g in zip(taps.delays, taps.gains) if d == 0)
            for delay, gain in sorted(zip(taps.delays, taps.gains), key=lambda item: item[0]):
                if -cfg.w_p <= delay < -1 and abs(gain) ** 2 * cfg.precursor_ratio > main:
                    n_t = min(n_t, int(delay))
                    break
        return n_t

    def blocks_before(self, plan, following):
        """Blocks whose FFT window ends before the preempting preamble has recurred K_P
        times, or a period earlier for each possible early hit of its main path. The report
        latency is a few beats, so no window may end near that point."""
        layout, cfg, stretch = plan["layout"], plan["cfg"], 1.0 + plan["channel"].sco
        n_w = self.expected_nt(plan["channel"], cfg) - agc_rx.CIR_MARGIN
        abort_rx = plan["preempt"] + cfg.n_l - 1 + cfg.n_l * (cfg.k_p - 1)
        early = self.preempt_early_periods(following)[1] if following is not None else 0
        complete = 0
        for block in range(cfg.n_b):
            last_chip = layout.block_start(block) + agc_tx.BLOCK_LEN + agc_tx.GI_LEN + n_w - 1
            last_rx = plan["boundary"] + (last_chip - layout.boundary) / stretch
            if abort_rx - cfg.n_l * early - 128 < last_rx < abort_rx + 128:
                raise ValueError("block %d ends too close to the preemption point" % block)
            if last_rx < abort_rx:
                complete += 1
        return complete

    def beats(self, records):
        streams = [[] for _ in range(self.num_streams)]
        for plan, record in zip(self.planned, records):
            cfg = plan["cfg"]
            per_block = agc_tx.DATA_LEN * 2 * cfg.bits_per_axis
            bit_count = record["blocks"] * per_block
            for stream in range(self.num_streams):
                bits = plan["bits"][stream, :bit_count].reshape(-1, agc_rx.LLR_PER_BEAT)
                rows = [[0, 0, word] for word in bits]
                if record["error"] != agc_rx.ERR_NONE:
                    rows.append([1, 1, np.zeros(agc_rx.LLR_PER_BEAT, dtype=np.int64)])
                elif rows:
                    rows[-1][0] = 1
                    rows[-1][1] = 1 if record["final_gi_missed"] else 0
                streams[stream].extend(rows)
        return streams

    def blocks(self, records):
        """Per stream, one (beats, model bit errors, limit) entry for every data block and
        terminator beat of the expected LLR stream, in its order. A limit of 0 compares
        the block exactly."""
        streams = [[] for _ in range(self.num_streams)]
        for plan, record in zip(self.planned, records):
            per_block = agc_tx.DATA_LEN * 2 * plan["cfg"].bits_per_axis
            beats = per_block // agc_rx.LLR_PER_BEAT
            model = plan.get("block_errors")
            floor = plan.get("floor_blocks", set()) if self.case["exact"] == "floor" else set()
            for stream in range(self.num_streams):
                for block in range(record["blocks"]):
                    errors = int(model[stream, block]) if model is not None and block < model.shape[1] else 0
                    limit = block_limit(errors) if errors or block in floor else 0
                    streams[stream].append((beats, errors, limit))
                if record["error"] != agc_rx.ERR_NONE:
                    streams[stream].append((1, 0, 0))
        return streams

    def marginal(self, records, blocks):
        """Per stream, the beats of the expected LLR stream with marginal decisions as (beat,
        mask), the number of such decisions and the RTL flips that pass among them. Only
        blocks compared exactly (limit 0) with the model's LLRs have marginal decisions."""
        marks = [[] for _ in range(self.num_streams)]
        counts = np.zeros(self.num_streams, dtype=np.int64)
        expected = np.zeros(self.num_streams)
        beat = np.zeros(self.num_streams, dtype=np.int64)
        row = np.zeros(self.num_streams, dtype=np.int64)
        for plan, record in zip(self.planned, records):
            cfg = plan["cfg"]
            per_block = agc_tx.DATA_LEN * 2 * cfg.bits_per_axis
            block_beats = per_block // agc_rx.LLR_PER_BEAT
            result = plan.get("model") if record.get("model", True) else None
            llr = getattr(result, "llr", None)
            decoded = 0 if llr is None else min(llr.shape[1] // per_block, record["blocks"])
            noise = block_noise_var(result) if decoded else None
            demap = DEMAP_ALLOWANCE_LSB * 8.0 / cfg.llr_scale
            spacing = agc_tx.AXIS_SCALE[cfg.bits_per_axis]
            for stream in range(self.num_streams):
                for block in range(record["blocks"]):
                    limit = blocks[stream][row[stream]][2]
                    row[stream] += 1
                    if block < decoded and limit == 0:
                        # An axis error e moves the LLR of a decision near its threshold by
                        # 4 d e / sigma2 nats, where d is half the point spacing.
                        slope = 4.0 * spacing / noise[block, stream]
                        spread = slope * AXIS_ERROR[self.build]
                        margin = demap + MARGIN_SIGMAS * spread
                        values = np.abs(llr[stream, block * per_block:(block + 1) * per_block])
                        weak = values <= margin
                        counts[stream] += int(np.sum(weak))
                        flip = np.where(values[weak] <= demap, 1.0,
                                        stats.norm.sf((values[weak] - demap) / spread))
                        expected[stream] += float(np.sum(flip))
                        for index in np.nonzero(weak.reshape(block_beats, agc_rx.LLR_PER_BEAT).any(axis=1))[0]:
                            bits = weak[index * agc_rx.LLR_PER_BEAT:(index + 1) * agc_rx.LLR_PER_BEAT]
                            marks[stream].append((int(beat[stream] + index), pack_bits(bits)))
                    beat[stream] += block_beats
                if record["error"] != agc_rx.ERR_NONE:
                    beat[stream] += 1
                    row[stream] += 1
        limits = [marginal_limit(mean) for mean in expected]
        return marks, counts, expected, limits

    # MODEL CROSS-CHECK
    def run_model(self, records):
        results = self.model_runs()
        # A frame that only a search started again finds holds the estimate for the other
        # frames as well, so the searches run once more with its hold in force
        extra = [(first, end) for first, end in self.model_holds
                 if not any(first < (other_end if other_end is not None else 1 << 62)
                            and other_first < (end if end is not None else 1 << 62)
                            for other_first, other_end in self.main_holds)]
        if extra:
            results = self.model_runs(extra)
        self.model_results = results
        self.floor_count = 0
        self.errors_off_floor = 0
        notes = []
        errors = total = 0
        for index, (plan, record) in enumerate(zip(self.planned, records)):
            if record.get("joined"):
                self.check_joined(index, plan, record, results)
            if not record.get("model", True):
                continue
            low, high = self.lock_offsets(plan)
            match = [r for r in results if r.boundary is not None
                     and -2 + low <= r.boundary - plan["boundary"] <= 2 + high]
            if not match:
                raise ValueError("frame %d: the model finds no frame near boundary %d" % (index, plan["boundary"]))
            # After an L-STF cut the model's first pass can follow the old frame to its
            # timeout and then catch the new L-STF late, with a single period of
            # autocorrelation. The frame sequencer restarts on the new preamble as soon as
            # the old lock is lost, so the search that started earliest stands for it.
            if index > 0 and (self.planned[index - 1]["spec"]["cut"] or {}).get("field") == "lstf":
                match.sort(key=lambda r: r.start if r.start is not None else 1 << 62)
            result = match[0]
            if result.boundary != record["boundary"]:
                notes.append("frame %d: boundary %d from the model, %d from the transmitter" % (
                    index, result.boundary, record["boundary"]))
                record["boundary"] = result.boundary
            plan["model"] = result
            check_long_lstf(index, result, record, "expected")
            # Chains that lock whole samples apart reach the channel estimator at their own
            # lags, and which lags these are depends on the chain that verifies first, so the
            # model's n_t stands in for the channel's
            if (low or high) and result.n_t is not None and result.n_t != record["nt"]:
                notes.append("frame %d: n_t %d from the model, %d from the channel" % (
                    index, result.n_t, record["nt"]))
                record["nt"] = result.n_t
            if self.case["either_tone"]:
                record["boundary_tol"] = 1
                record["window_tol"] = 1
            else:
                self.check_half_sample(plan, result)
            if plan["spec"]["mask_boundary"]:
                self.check_masked_peaks(plan, result)
            for key, value in (("error", result.error), ("boundary", result.boundary),
                               ("nt", result.n_t), ("blocks", result.blocks)):
                # The model receiver has no input conditioner, so it cannot see a dropout
                if record.get("dropout") and key in ("error", "blocks"):
                    continue
                if value != record[key]:
                    notes.append("frame %d: model %s %s, expected %s" % (index, key, value, record[key]))
            if record["cfo_tol"] >= 0:
                fine = int(round(result.cfo_fine / agc_config.CFO_UNIT))
                if abs(fine - record["cfo"]) > record["cfo_tol"]:
                    notes.append("frame %d: model CFO %d, expected %d" % (index, fine, record["cfo"]))
            if record.get("gi_error"):
                limit = GI_ERROR_MARGIN * plan["cfg"].gi_ratio
                ratio = result.gi_error_ratio
                if ratio is None or ratio < limit:
                    raise ValueError("frame %d: model GI error ratio %s is below %.1f, the warning is not certain"
                                     % (index, ratio, limit))
                notes.append("frame %d: model GI error ratio %.1f" % (index, ratio))
            if record.get("gi_clean") and record["error"] == agc_rx.ERR_NONE:
                limit = plan["cfg"].gi_ratio / GI_CLEAN_MARGIN
                ratio = result.gi_error_ratio
                if ratio is None or ratio > limit:
                    raise ValueError("frame %d: model GI error ratio %s is above %.1f, GI_ERROR may be set"
                                     % (index, ratio, limit))
            if result.hard is not None:
                count = min(result.hard.shape[1], record["blocks"] * agc_tx.DATA_LEN * 2 * plan["cfg"].bits_per_axis)
                wrong = result.hard[:, :count] != plan["bits"][:, :count]
                errors += int(np.sum(wrong))
                total += count * self.num_streams
                floor = self.floor_blocks(plan, result)
                plan["floor_blocks"] = floor
                per_block = agc_tx.DATA_LEN * 2 * plan["cfg"].bits_per_axis
                decoded = count // per_block
                plan["block_errors"] = wrong[:, :decoded * per_block].reshape(
                    self.num_streams, decoded, per_block).sum(axis=2)
                self.floor_count += len(floor)
                self.errors_off_floor += sum(int(np.sum(plan["block_errors"][:, block]))
                                             for block in range(decoded) if block not in floor)
        return notes, errors, total

    @staticmethod
    def floor_blocks(plan, result):
        """64-QAM blocks in which a chain is sampled within FLOOR_BAND of half a sample,
        where the folded null of the pulse may cause bit errors at any SNR."""
        if plan["cfg"].bits_per_axis != 3 or getattr(result, "psi", None) is None:
            return set()
        floor = set()
        for block, delay in enumerate(result.block_delay):
            phase = (np.asarray(result.psi) + delay + 0.5) % 1.0 - 0.5
            if np.any(np.abs(phase) >= 0.5 - FLOOR_BAND):
                floor.add(block)
        return floor

    def check_half_sample(self, plan, result):
        """Near half a sample the main tone can be either neighbour of the peak, and the
        boundary index and MAIN_TONE follow the one a detector locks to. A frame there is
        accepted only when every chain prefers the model's main tone by more than HIT_MARGIN
        in each period from the model's main tone to its verification."""
        wrapped = (np.asarray(plan["channel"].frac, dtype=float) + 0.5) % 1.0 - 0.5
        if np.all(0.5 - np.abs(wrapped) > HALF_SAMPLE_BAND):
            return
        cfg = plan["cfg"]
        power = np.abs(self.search_correlation(cfg)) ** 2
        for chain in range(self.num_chains):
            for peak in range(result.main_tone, result.start + 1, cfg.n_l):
                other = max(power[chain, peak - 1], power[chain, peak + 1])
                if power[chain, peak] < (1.0 + HIT_MARGIN) * other:
                    raise ValueError("chain %d: the main tone at %d is not clear of its neighbour "
                                     "(%.3f of it)" % (chain, peak, power[chain, peak] / max(other, 1e-12)))

    def check_masked_peaks(self, plan, result):
        """Refuses a masked inverted period in which a chain's detector could still see its
        peak. A hit also marks the two neighbours of a peak, so all three are checked."""
        cfg = plan["cfg"]
        xc = self.search_correlation(cfg)
        verify = agc_config.field(cfg.words["DET0"], 31, 16)
        floor = agc_config.field(cfg.words["DET1"], 31, 16)
        gain = agc_rx.PERIOD // cfg.n_l
        half = cfg.n_l // 2
        before = result.boundary - cfg.n_l
        for chain in range(self.num_chains):
            samples = self.samples[chain].astype(complex)
            power = np.abs(xc[chain]) ** 2
            tone = before - half + int(np.argmax(power[before - half:before + half])) + cfg.n_l
            for n in (tone - 1, tone, tone + 1):
                window = slice(LANES * (n // LANES - 7), LANES * (n // LANES + 1))
                energy = np.sum(np.abs(samples[window]) ** 2)
                pair = np.sum(power[window] + power[window.start - 1:window.stop - 1])
                value = (power[n] + power[n - 1]) * 1024
                ratio = min(gain * value / max(verify * energy, 1e-9), value / max(floor * pair, 1e-9))
                if ratio > 1.0 - HIT_MARGIN:
                    raise ValueError("chain %d: the masked inverted period still has a peak at %d "
                                     "(%.2f of the threshold)" % (chain, n, ratio))

    def reference_ber_ppm(self, offset_db):
        """BER of the model on the same frames and channels with the SNR moved by offset_db."""
        case = dict(self.case)
        case["frames"] = [dict(frame, snr_db=frame.get("snr_db", FRAME_DEFAULTS["snr_db"]) + offset_db)
                          for frame in self.case["frames"]]
        case.pop("ber_reference_db")
        reference = Stimulus(case, self.build, self.receiver_options)
        reference.build_stream()
        _, errors, total = reference.run_model(reference.expect())
        self.reference_ber = 1e6 * errors / max(total, 1)
        return int(np.ceil(self.reference_ber))


    # RECORD FIELDS
    def first_line(self):
        reset_beat = int(self.case["reset_beat"])
        return reset_beat + int(self.case["reset_len"]) + 1 if reset_beat >= 0 else 0

    def search_correlation(self, cfg):
        if getattr(self, "search", None) is None or self.search[0] != cfg.words["GOLAY_L"]:
            xc = agc_rx.search_metrics(self.samples, cfg.golay_set().l_stf)[0]
            self.search = (cfg.words["GOLAY_L"], xc)
        return self.search[1]

    def early_periods(self, plan):
        """Periods right before the L-STF in which a chain already has a detector hit at
        the phase of the main tone. Each one lets that chain verify a period earlier. Gives
        the most certain and the most possible such periods over the chains."""
        if "restart_start" in plan:
            return 0, 0
        cfg = plan["cfg"]
        return self.early_runs(plan, self.start_index(plan) - cfg.n_l * cfg.k_v, (0,), cfg.k_v)

    def preempt_early_periods(self, plan):
        """Periods right before a preempting frame's L-STF in which a chain already has a
        hit at a counter that the main path raises, from two samples before it to three
        after it. Each one lets that counter reach K_P a period earlier, and the candidate still
        lies on the main path (units/detector.rst), so the frame starts a period earlier.
        Gives the most certain and the most possible such periods over the chains."""
        cfg = plan["cfg"]
        return self.early_runs(plan, self.start_index(plan) - cfg.n_l * cfg.k_v, (-2, -1, 0, 1, 2, 3),
                               cfg.k_p - 1)

    def early_runs(self, plan, first_peak, counters, limit):
        """Most certain and most possible runs of periods right before first_peak, up to
        limit, in which the counter at first_peak plus one of counters hits: a flag on the
        sample before it, on it or on the sample after it."""
        cfg = plan["cfg"]
        xc = self.search_correlation(cfg)
        verify = agc_config.field(cfg.words["DET0"], 31, 16)
        floor = agc_config.field(cfg.words["DET1"], 31, 16)
        gain = agc_rx.PERIOD // cfg.n_l
        certain = possible = 0
        for chain in range(self.num_chains):
            samples = self.samples[chain].astype(complex)
            power = np.abs(xc[chain]) ** 2
            for counter in counters:
                runs = [0, 0]
                for period in range(1, limit + 1):
                    centre = first_peak + counter - cfg.n_l * period
                    if LANES * ((centre - 1) // LANES - 7) < 1:
                        break
                    ratio = 0.0
                    for n in (centre - 1, centre, centre + 1):
                        window = slice(LANES * (n // LANES - 7), LANES * (n // LANES + 1))
                        energy = np.sum(np.abs(samples[window]) ** 2)
                        pair = np.sum(power[window] + power[window.start - 1:window.stop - 1])
                        value = (power[n] + power[n - 1]) * 1024
                        ratio = max(ratio, min(gain * value / max(verify * energy, 1e-9),
                                               value / max(floor * pair, 1e-9)))
                    if ratio > 1.0 + HIT_MARGIN and runs[0] == period - 1:
                        runs[0] = period
                    if ratio > 1.0 - HIT_MARGIN and runs[1] == period - 1:
                        runs[1] = period
                certain = max(certain, runs[0])
                possible = max(possible, runs[1])
        return certain, possible

    def model_frame(self, plan, regression=False):
        """The model receiver on one frame, started at the frame's true main tone."""
        cfg = plan["cfg"]
        receiver = self.receiver(self.cfg, regression=regression, schedule=self.schedule)
        receiver.valid_length = self.samples.shape[1]
        receiver.samples = self.samples
        receiver.searches = {}
        start = self.start_index(plan, main_path=True)
        n_m = start - cfg.n_l * cfg.k_v
        self.hold_for(receiver, start)
        return receiver.frame(receiver.samples, [(n_m, start)] * self.num_chains)

    def model_runs(self, extra=()):
        """The model's own run and the searches started again, with extra estimate holds."""
        receiver = self.receiver(self.cfg, schedule=self.schedule)
        receiver.fixed_holds = list(extra)
        results = receiver.run(self.samples)
        self.main_holds = list(receiver.holds)
        self.model_holds = sorted(set(receiver.holds) | set(extra))

        # The model follows one candidate to its end, so it searches again after every L-STF cut short
        for plan in self.planned:
            if plan["spec"]["cut"] is not None and plan["spec"]["cut"]["field"] == "lstf":
                position = plan["first"] + plan["stop_chip"] + plan["cfg"].n_l
                again = self.receiver(self.cfg, schedule=self.schedule)
                again.fixed_holds = self.holds_before(position)
                results += again.run(self.samples, start=position)
                self.add_holds(again, position)
        # The model searches with one S_L, so a frame sent with a rewritten one is searched for again
        for plan in self.planned:
            if plan["cfg"].words["GOLAY_L"] != self.cfg.words["GOLAY_L"]:
                position = max(agc_rx.PERIOD, plan["first"] - 512)
                again = self.receiver(plan["cfg"])
                again.fixed_holds = self.holds_before(position)
                results += again.run(self.samples, start=position, max_frames=1)
                self.add_holds(again, position)
        return results

    def holds_before(self, position):
        """Estimate holds of the model's own run that began before a sample, ended there at
        the latest, for a search started again at that sample."""
        beat = position // LANES
        return [(first, beat if end is None else min(end, beat)) for first, end in self.model_holds if first < beat]

    def add_holds(self, receiver, position):
        """Adds the holds of a search started again at a sample to those of the model's run."""
        beat = position // LANES
        self.model_holds = sorted(self.model_holds + [hold for hold in receiver.holds if hold[0] >= beat])

    def hold_for(self, receiver, start):
        """Conditioned samples for a frame started at start, under the estimate holds of the
        frames before it in the model's own run."""
        receiver.start_conditioner(self.samples)
        if not receiver.conditioner:
            return
        begin = start // LANES + agc_rx.HOLD_LAG
        earlier = [hold for hold in getattr(self, "model_holds", []) if hold[0] < begin - agc_rx.HOLD_LAG]
        receiver.holds = [(first, end if end is not None and end <= begin else None) for first, end in earlier]
        if not receiver.holds or receiver.holds[-1][1] is not None:
            receiver.holds.append((begin, None))
        receiver.condition()

    def restart_start(self, plan, first_line):
        """Start index of a frame whose L-STF goes on after a reset, from the model's
        receiver on the samples after the reset, as a sample index of the whole stream."""
        offset = LANES * first_line
        receiver = self.receiver(plan["cfg"], dc_first=0)
        for result in receiver.run(self.samples[:, offset:], start=0):
            if result.boundary is not None and abs(result.boundary + offset - plan["boundary"]) <= 2:
                return result.start + offset
        raise ValueError("the model does not find the L-STF again after the reset")

    def start_index(self, plan, main_path=False):
        if "restart_start" in plan:
            return plan["restart_start"]
        layout, cfg, stretch = plan["layout"], plan["cfg"], 1.0 + plan["channel"].sco
        verified = cfg.n_l - 1 + cfg.n_l * cfg.k_v
        start = int(round(plan["boundary"] - (layout.boundary - verified) / stretch))

        # Near half a sample the main tone is the neighbour the model locked to, and a
        # reference chain locked on a precursor starts the frame on that path
        model = plan.get("model")
        if model is not None and model.start is not None:
            step = (model.start - start + cfg.n_l // 2) % cfg.n_l - cfg.n_l // 2
            if abs(step) == 1 or (step == -model.shift and not main_path):
                start += step
        return start

    def lock_offsets(self, plan):
        """Least and greatest main-tone lock of the chains against chain 0's, in samples:
        the chains' paths rounded to whole samples, and one sample either way where a
        half-sample delay may lock on either neighbour."""
        locks = np.round(np.asarray(plan["channel"].frac, dtype=float))
        either = 1 if self.case["either_tone"] else 0
        return int(min(0, np.min(locks - locks[0]))) - either, int(max(0, np.max(locks - locks[0]))) + either

    @staticmethod
    def tolerance(snr_db):
        for lowest, coarse, frac in RECORD_TOLERANCE:
            if snr_db >= lowest:
                return coarse, frac
        raise ValueError("no record tolerance below %.1f dB" % RECORD_TOLERANCE[-1][0])

    @staticmethod
    def snr_bounds(snr_db, blocks):
        """Q8.8 bounds of a record SNR. The RTL may add implementation noise, so the lower
        bound also allows the noise that the loss budget permits."""
        spread = SPREAD_MULTIPLE * SNR_SPREAD_DB * np.sqrt(SNR_SPREAD_BLOCKS / blocks)
        floor = -10.0 * np.log10(10.0 ** (-snr_db / 10.0) + 10.0 ** (IMPLEMENTATION_NOISE_DB / 10.0))
        return int(np.floor((floor - spread) * 256)), int(np.ceil((snr_db + spread) * 256))

    def stage(self, plan, record):
        """How far the frame got: lstf, stf or cef (the CEF or later)."""
        cut = plan["spec"]["cut"]
        if cut is not None and cut["field"] == "lstf":
            return "lstf"
        if record["error"] == agc_rx.ERR_STREAM_COUNT:
            return "stf"
        if record.get("dropout"):
            times = self.field_times(plan)
            if record["dropout_at"] < plan["boundary"]:
                return "lstf"
            if record["dropout_at"] < times["cef"] + ABORT_GUARD:
                return "stf"
        return "cef"

    def record_fields(self, records):
        rows = []
        offset = LANES * self.first_line()
        previous = previous_plan = None
        for plan, record in zip(self.planned, records):
            cfg, channel, spec = plan["cfg"], plan["channel"], plan["spec"]
            coarse_tol, frac_tol = self.tolerance(spec["snr_db"])
            stage = self.stage(plan, record)
            certain, possible = self.early_periods(plan)
            start = self.start_index(plan) - offset
            # The frame sequencer's rule fixes the reference chain unless a chain may lock on
            # either neighbour, and then the chain that verifies first can be any of them
            low, high = self.lock_offsets(plan) if self.case["either_tone"] else (0, 0)
            if low or high:
                plain = self.start_index(dict(plan, model=None)) - offset
                low, high = min(start, plain) - start + low, max(start, plain) - start + high
            row = {"start_low": start - cfg.n_l * possible + low, "start_high": start - cfg.n_l * certain + high,
                   "stf_mask": -1, "tone_tol": -1, "frac": [0] * 4, "frac_tol": -1, "coarse": 0,
                   "coarse_tol": -1, "sco_k": cfg.sco_k, "sco": 0, "sco_tol": -1, "sco_rel": 0,
                   "snr_check": 0, "snr_low": [0] * 4, "snr_high": [0] * 4, "missed_low": -1,
                   "missed_high": -1, "slip_ins": 0, "slip_del": 0, "slip_tol": -1, "frac_start": 0}

            # A preempting frame starts on the preemption candidate. After a preempt_at cut the
            # abort time counts from the cut, and this frame's own delay moves its peaks later.
            # After a preemption in the CEF or the data, where no counter is excluded, a hit
            # just before the L-STF at a counter of the main path moves it a period earlier.
            if previous is not None and previous["error"] == agc_rx.ERR_PREEMPTED:
                late = 0 if previous_plan["preempt"] is None else plan["first"] - previous_plan["preempt"]
                early_certain = early_possible = 0
                if previous_plan["preempt"] is not None:
                    early_certain, early_possible = self.preempt_early_periods(plan)
                candidate = int(round(previous["decided"])) + late - offset
                row["start_low"] = candidate - cfg.n_l * early_possible
                row["start_high"] = candidate - cfg.n_l * early_certain
            previous, previous_plan = record, plan
            if stage == "lstf":
                rows.append(row)
                continue

            # BOUNDARY ON
            # MAIN_TONE holds each member's lock after START_IDX. The record file has one bound
            # around 0, so a frame whose reference chain locked on a precursor is checked within
            # the model's largest member offset.
            row["tone_tol"] = 0
            model = plan.get("model")
            if model is not None and model.shift:
                row["tone_tol"] = max(abs(int(model.tones[chain])) for chain in range(self.num_chains)
                                      if model.det_mask >> chain & 1)
            low, high = self.lock_offsets(plan)
            row["tone_tol"] = max(row["tone_tol"], high, -low)
            # The regression fit is biased toward zero, so the reference is the model's own
            # estimate where it has one and the channel's delay otherwise
            # estimate where it has one and the channel's delay otherwise. The model's value is
            # the sum of both stages against its own main tone, as the record's is, so it is not
            # wrapped: near half a sample it can lie just beyond it.
            fractions = np.asarray(channel.frac, dtype=float)
            wrapped = (fractions + 0.5) % 1.0 - 0.5
            clear = np.all(0.5 - np.abs(wrapped) > frac_tol / 4096.0)
            if plan.get("model") is not None and plan["model"].frac_timing is not None:
                wrapped = np.asarray(plan["model"].frac_timing, dtype=float)
                clear = True
            row["frac"][:self.num_chains] = [int(round(value * 4096)) for value in wrapped]
            if clear:
                row["frac_tol"] = frac_tol
            # A chain on a half-sample path may lock on either neighbour, and its MAIN_TONE
            # and FRAC_TIMING then give one timing, which is compared from START_IDX on
            if self.case["either_tone"] and model is not None and model.tones is not None:
                row["frac_start"] = 1
                for chain in range(self.num_chains):
                    lock = model.start - offset + int(model.tones[chain])
                    row["frac"][chain] = (lock * 4096 + row["frac"][chain]) % TIMING_SPAN
            cycles = channel.cfo_hz / agc_config.CHIP_RATE
            half_range = 0.5 / cfg.n_l
            alias = (cycles + half_range) % (2.0 * half_range) - half_range
            row["coarse"] = int(round(alias / agc_config.CFO_UNIT))
            # A tone, a fractional delay and the SCO all bias the L-STF autocorrelation, so the
            # reference is the model's estimate where it has one
            if plan.get("model") is not None:
                row["coarse"] = int(round(plan["model"].cfo_coarse / agc_config.CFO_UNIT))
            if half_range - abs(alias) > coarse_tol * agc_config.CFO_UNIT:
                row["coarse_tol"] = coarse_tol
            row["stf_mask"] = ((1 << self.num_streams) - 1) & ~sum(1 << s for s in spec["missing_stf"])

            # A coarse CFO that aliased by 1/N_L cycle per chip turns at least twice over an
            # STF period, so every STF peak is lost
            if abs(alias - cycles) > 1.0 / 256.0:
                row["stf_mask"] = 0 if row["coarse_tol"] >= 0 else -1
            if "stf_mask" in spec["expect"]:
                row["stf_mask"] = spec["expect"]["stf_mask"]
            if record.get("stf_mask", 0) < 0:
                row["stf_mask"] = -1

            # A frame started on an STF's correlation with S_L has two or three AC terms of
            # sidelobe size before its boundary, and a rounding of the search input moves
            # their angle by more than the L-STF tolerance, so its CFO_COARSE is not checked
            if plan.get("model_started"):
                row["coarse_tol"] = -1

            # Slips from the boundary to where the frame ended
            end = record["decided"]
            if record["error"] == agc_rx.ERR_STREAM_COUNT:
                end = self.field_times(plan)["stf_check"]
            if cfg.sco_k:
                insertions, deletions, tolerance = slip_expectation(plan, record, end, self.case["slip_exact"])
                row.update(slip_ins=insertions, slip_del=deletions, slip_tol=tolerance)
            else:
                row["slip_tol"] = 0

            # Another abort in the STF may come before or after the stage-2 load
            if stage == "stf":
                if record["error"] != agc_rx.ERR_STREAM_COUNT:
                    row["frac_tol"] = -1
                rows.append(row)
                continue

            # FINE STEP ON
            row["sco_rel"] = 1
            if record["cfo_tol"] >= 0:
                row["sco"] = max(-32768, min(32767, (record["cfo"] * cfg.sco_k) >> 20))
                row["sco_tol"] = (record["cfo_tol"] * cfg.sco_k + (1 << 20) - 1) >> 20

            # SNR and missed GIs over the delivered blocks
            blocks = record["blocks"]
            if blocks == 0:
                row.update(snr_check=1, missed_low=0, missed_high=0)
                rows.append(row)
                continue
            result = plan.get("model")
            if result is None or len(result.gi_error_blocks) < blocks:
                result = self.model_frame(plan)
            if len(result.gi_error_blocks) < blocks:
                raise ValueError("the model delivers %d of the %d blocks of a frame, so its SNR is unknown"
                                 % (len(result.gi_error_blocks), blocks))
            # A missed final GI is not in the SNR, so a one-block frame cut there reports 0
            counted = min(blocks, result.snr_blocks)
            if counted:
                errors = np.mean(result.gi_error_blocks[:counted], axis=0)
                for stream, value in enumerate(errors):
                    row["snr_low"][stream], row["snr_high"][stream] = self.snr_bounds(-10.0 * np.log10(value),
                                                                                      counted)
            row["snr_check"] = 1
            lowest = np.min(result.gi_gain_blocks[:blocks], axis=1)
            row["missed_low"] = min(255, int(np.sum(lowest < GI_FOUND * (1 - GI_GAIN_MARGIN))))
            row["missed_high"] = min(255, int(np.sum(lowest < GI_FOUND * (1 + GI_GAIN_MARGIN))))
            rows.append(row)
        return rows

    # EVENT COUNTERS
    def input_events(self):
        """Saturation and dropout events per chain from the first processed beat on."""
        cfg = self.cfg
        for plan in self.planned:
            if any(plan["cfg"].words[name] != cfg.words[name] for name in ("IN0", "IN1")):
                raise ValueError("the input conditioner settings change within the case")
        clip_level = agc_config.field(cfg.words["IN0"], 13, 4)
        clip_count = agc_config.field(cfg.words["IN0"], 23, 16)
        window = 1 << agc_config.field(cfg.words["IN1"], 3, 0)
        level = LANES * cfg.dropout_level
        run_limit = cfg.dropout_count + 1
        first = LANES * self.first_line()
        clips, dropouts = [], []
        for chain in self.samples:
            chain = chain[first:]
            beats = len(chain) // LANES
            raw_i = np.asarray(chain.real[:beats * LANES], dtype=np.int64).reshape(beats, LANES)
            raw_q = np.asarray(chain.imag[:beats * LANES], dtype=np.int64).reshape(beats, LANES)

            # Saturation, at most once per power window
            hits = np.sum((np.abs(raw_i) >= clip_level) | (np.abs(raw_q) >= clip_level), axis=1)
            per_window = np.add.reduceat(hits, np.arange(0, beats, window)) if beats else np.zeros(0)
            clips.append(int(np.sum(per_window > clip_count)))

            # Dropout, once per run of low beats
            sum_i = raw_i.sum(axis=1).tolist()
            sum_q = raw_q.sum(axis=1).tolist()
            dc_i = np.zeros(beats, dtype=np.int64)
            dc_q = np.zeros(beats, dtype=np.int64)
            acc_i = acc_q = 0
            for beat in range(beats):
                dc_i[beat] = (acc_i + (1 << 15)) >> 16
                dc_q[beat] = (acc_q + (1 << 15)) >> 16
                acc_i += (sum_i[beat] * (1 << 13) - acc_i) >> cfg.dc_shift
                acc_q += (sum_q[beat] * (1 << 13) - acc_q) >> cfg.dc_shift
            power = np.sum((raw_i - dc_i[:, None]) ** 2 + (raw_q - dc_q[:, None]) ** 2, axis=1)
            run = events = 0
            for low in (power < level).tolist():
                run = run + 1 if low else 0
                if run == run_limit:
                    events += 1
            dropouts.append(events)
        return clips, dropouts

    def register_state(self):
        """STATUS bits that follow from the register writes after the last reset."""
        first = self.first_line()
        pending, active = {}, {}
        run = 0
        for beat, address, data in sorted(self.writes, key=lambda write: write[0]):
            if self.case["reset_beat"] >= 0 and beat < first:
                continue
            if address == agc_config.REG_CTRL:
                rising = data & agc_config.CTRL_RUN and not run
                run = data & agc_config.CTRL_RUN
                if rising or data & agc_config.CTRL_APPLY:
                    active = dict(pending)
            elif agc_config.REG_CFG_BASE <= address < agc_config.REG_CFG_BASE + 4 * 24:
                pending[address] = data
            elif agc_config.REG_FOLD_BASE <= address < agc_config.REG_FOLD_BASE + 4 * agc_config.FOLD_WORDS:
                pending[address] = data
        return {"run": 1 if run else 0, "cfg_pending": 1 if pending != active else 0}

    def counters(self, records, fields):
        """Expected [low, high] of every event counter, and IRQ_STATUS and STATUS with their
        checked bits."""
        bounds = [[0, 0] for _ in range(COUNTERS)]
        bounds[0] = [len(records)] * 2
        for code in range(9):
            count = sum(1 for record in records if record["error"] == code)
            bounds[1 if code == 0 else code + 1] = [count, count]
        bounds[11] = [sum(1 for record in records if record["error"] == agc_rx.ERR_PREEMPTED)] * 2
        slips = sum(row["slip_ins"] + row["slip_del"] for row in fields)
        slip_tol = sum(max(row["slip_tol"], 0) for row in fields)
        bounds[12] = [max(0, slips - slip_tol), slips + slip_tol]
        missed = sum(1 for spec in self.case["frames"] if spec.get("missed"))
        bounds[13] = [missed, missed]
        bounds[14] = [0, 0]                   # the testbench adds the cycles it presents invalid
        certain = sum(1 for record in records if record["warn_value"] & WARN_BITS)
        possible = sum(1 for record in records if record["warn_value"] & WARN_BITS
                       or ~record["warn_mask"] & WARN_BITS)
        bounds[15] = [certain, possible]
        clips, dropouts = self.input_events()
        for chain in range(self.num_chains):
            bounds[16 + chain] = [clips[chain]] * 2
            bounds[20 + chain] = [dropouts[chain]] * 2

        # Noise candidates that recur once and then fail count as false starts. The detector's
        # rescan is not modelled, so only an upper bound from the model's rate is checked.
        samples = self.samples.shape[1] - LANES * self.first_line()
        bounds[10] = [0, int(np.ceil(FALSE_START_RATE * self.num_chains * samples)) + FALSE_START_SLACK]

        irq_value = irq_mask = 0
        if records:
            irq_value |= 1
        if any(record["error"] for record in records):
            irq_value |= 2
        if certain:
            irq_value |= 4
        irq_mask = 3 | (4 if certain or certain == possible else 0)
        if any(address in tuple(REGISTERS.values())
               for _, address, _ in self.writes):
            irq_mask = 0
        state = self.register_state()
        status_value = state["run"] | state["cfg_pending"] << 2
        status_mask = 0xFF07
        return bounds, (irq_value, irq_mask), (status_value, status_mask)

    # FILES
    def after_reset(self, records):
        """Keeps the frames that start after a mid-traffic reset and moves their sample
        index to the first beat accepted after it."""
        reset_beat = int(self.case["reset_beat"])
        if reset_beat < 0:
            return records
        first_line = reset_beat + int(self.case["reset_len"]) + 1
        self.before_reset = list(zip(self.planned, records))
        kept_plans, kept = [], []
        for plan, record in zip(self.planned, records):
            # An L-STF that goes on long enough after the reset is found again
            periods_left = (plan["boundary"] - LANES * first_line) // plan["cfg"].n_l
            restarted = plan["first"] < LANES * first_line and periods_left >= plan["cfg"].k_v + 8
            if restarted:
                plan["restart_start"] = self.restart_start(plan, first_line)
            if plan["first"] >= LANES * first_line or restarted:
                record = dict(record, boundary=record["boundary"] - LANES * first_line)
                kept_plans.append(plan)
                kept.append(record)
        self.planned = kept_plans
        again = [(first_line + 1, address, data) for beat, address, data in self.writes if beat == 0]
        self.writes.extend(again)
        return kept

    # FRAMES STARTED ON THE REST OF A PREAMBLE
    def unreceived_spans(self, records):
        """Samples in which a preamble goes on that the RTL does not receive as a frame of its
        own: a joined preamble after the frame it joined has ended, and the rest of a frame
        cut by the reset. A detector can verify there on the STF's correlation with S_L."""
        spans = []
        for index, plan in enumerate(self.planned):
            if plan["spec"]["joins"] and index > 0:
                spans.append((plan, records[index - 1]["decided"], plan["end"]))
        reset_first = LANES * self.first_line()
        if int(self.case["reset_beat"]) >= 0:
            for plan in self.planned:
                if plan["first"] < reset_first <= plan["end"]:
                    spans.append((plan, reset_first, plan["end"]))
        return spans

    def add_model_frames(self, records, spans):
        """Adds the record of every frame that the model starts inside such a span and that is
        none of the expected ones. It must end before the CEF, with NO_BOUNDARY or
        STREAM_COUNT, and it leaves a terminator beat."""
        results = getattr(self, "model_results", None)
        if not spans or results is None:
            return records
        offset = LANES * self.first_line()
        early = (1 << agc_rx.WARN_CHAIN_MISSING) | (1 << agc_rx.WARN_CFO_RANGE) | LONG_LSTF
        found = []
        for host, begin, end in spans:
            for result in results:
                if result.start is None or not begin < result.start <= end or any(result is r for _, r in found):
                    continue
                if any(result.boundary is not None and abs(result.boundary - plan["boundary"]) <= 2
                       or abs(result.start - self.start_index(plan)) <= 2 for plan in self.planned):
                    continue
                if result.error not in (agc_rx.ERR_NO_BOUNDARY, agc_rx.ERR_STREAM_COUNT):
                    raise ValueError("the model starts a frame at %d on the rest of a preamble and ends it with "
                                     "code %d" % (result.start, result.error))
                found.append((host, result))

        for host, result in found:
            lstf = result.boundary is None
            spec = dict(host["spec"], cut={"field": "lstf", "chips": 0} if lstf else None, missing_stf=[],
                        expect={} if lstf else {"stf_mask": result.stf_mask}, joins=False, missed=False,
                        undetected=False, preempt_at=None)
            plan = dict(host, spec=spec, model=result, restart_start=result.start, preempt=None,
                        boundary=0 if lstf else result.boundary, model_started=True)
            warn_mask = LONG_LSTF if lstf else early
            # An estimate within a tenth of the limit may or may not raise CFO_RANGE
            if abs(abs(result.cfo_coarse) - plan["cfg"].cfo_limit) < 0.1 * plan["cfg"].cfo_limit:
                warn_mask &= ~(1 << agc_rx.WARN_CFO_RANGE)
            record = {"error": result.error, "blocks": 0, "warn_mask": warn_mask,
                      "warn_value": result.warnings & warn_mask, "final_gi_missed": False, "cfo": 0,
                      "cfo_tol": -1, "boundary": 0 if lstf else result.boundary - offset,
                      "det_mask": result.det_mask, "nt": 0, "missed": False, "model": False,
                      "decided": agc_rx.release_sample(result, plan["cfg"])}
            position = len([p for p in self.planned if p["first"] < result.start])
            self.planned.insert(position, plan)
            records.insert(position, record)
        return records

    def write(self, out_dir):
        os.makedirs(out_dir, exist_ok=True)
        records = self.expect()
        self.check_reservations(records)
        started = [index for index, record in enumerate(records)
                   if not record["missed"] and not self.planned[index]["spec"]["undetected"]
                   and not self.planned[index]["spec"]["joins"]]
        if self.case["check_model"]:
            self.check_undetected()
        hosts = self.unreceived_spans(records)
        self.planned = [self.planned[index] for index in started]
        records = [records[index] for index in started]
        notes, errors, total = ([], 0, 0)
        if self.case["check_model"] and self.planned:
            notes, errors, total = self.run_model(records)
        records = self.after_reset(records)
        records = self.add_model_frames(records, hosts)
        streams = self.beats(records)
        blocks = self.blocks(records)
        ber_ppm = 1e6 * errors / total if total else 0.0
        exact = self.case["exact"]
        floor = exact == "floor" and getattr(self, "floor_count", 0)
        if exact == "floor" and getattr(self, "errors_off_floor", 0):
            notes.append("%d bit errors outside the floor blocks" % self.errors_off_floor)
        if exact == "floor":
            exact = 1
        exact = int(exact)
        # The model's own bit errors are figures of the algorithm. Such a case, and a floor
        # case that meets a floor block, is compared block by block, and a floor case also
        # keeps its limit on the whole case's BER.
        max_ber_ppm = int(self.case["max_ber_ppm"])
        if exact and (errors or floor):
            exact = BY_BLOCK
            max_ber_ppm = int(np.ceil(max(ber_ppm * self.case["ber_margin"], 1.0))) if floor else 0
        self.case["exact_resolved"] = exact
        if "ber_reference_db" in self.case:
            max_ber_ppm = self.reference_ber_ppm(self.case["ber_reference_db"])
        if not exact and max_ber_ppm <= 0:
            max_ber_ppm = int(np.ceil(max(ber_ppm * self.case["ber_margin"], 1.0)))

        nc = self.num_chains
        with open(os.path.join(out_dir, "adc.hex"), "w") as handle:
            handle.write(adc_lines(self.samples, nc))
        with open(os.path.join(out_dir, "axil.hex"), "w") as handle:
            for beat, address, data in self.writes:
                handle.write("%08x%04x%08x\n" % (beat, address, data))
        for stream, rows in enumerate(streams):
            with open(os.path.join(out_dir, "llr_s%d.hex" % stream), "w") as handle:
                for tlast, tuser, bits in rows:
                    word = (tlast << 65) | (tuser << 64) | pack_bits(bits)
                    handle.write("%017x\n" % word)
        for stream, rows in enumerate(blocks):
            with open(os.path.join(out_dir, "llr_blocks_s%d.txt" % stream), "w") as handle:
                for row in rows:
                    handle.write("%d %d %d\n" % row)
        self.marginal_figures = None
        if exact == BY_BLOCK:
            marks, counts, expected, limits = self.marginal(records, blocks)
            self.marginal_figures = (counts, expected, limits)
            for stream, rows in enumerate(marks):
                with open(os.path.join(out_dir, "llr_marginal_s%d.txt" % stream), "w") as handle:
                    handle.write("%d %d\n" % (counts[stream], limits[stream]))
                    for beat, mask in rows:
                        handle.write("%d %016x\n" % (beat, mask))
        with open(os.path.join(out_dir, "status.txt"), "w") as handle:
            for number, record in enumerate(records):
                handle.write("%d %d %d %d %d %d %d %d %d %d %d %d\n" % (
                    number, record["error"], record["det_mask"], record["boundary"], record["nt"],
                    record["blocks"], record["warn_mask"], record["warn_value"], record["cfo"],
                    record["cfo_tol"], record.get("boundary_tol", 0), record.get("window_tol", -1)))
        if int(self.case["check_gain"]):
            with open(os.path.join(out_dir, "gain.txt"), "w") as handle:
                for beat, chain, step, certain in self.gain_lines(records):
                    handle.write("%d %d %d %d\n" % (beat, chain, step, certain))
        with open(os.path.join(out_dir, "slips.txt"), "w") as handle:
            for plan, record in zip(self.planned, records):
                handle.write("%d %d %d %d %d %d %d %d\n" % expected_sync(plan, record, self.case["slip_exact"]))
        with open(os.path.join(out_dir, "frames.txt"), "w") as handle:
            for plan in self.planned:
                layout, stretch = plan["layout"], 1.0 + plan["channel"].sco
                first = plan["boundary"] - layout.boundary / stretch
                last_cef = plan["boundary"] + (layout.data - 1 - layout.boundary) / stretch
                handle.write("%d %d\n" % (int(first) // LANES, int(last_cef) // LANES))
        fields = self.record_fields(records)
        with open(os.path.join(out_dir, "fields.txt"), "w") as handle:
            for row in fields:
                values = [row["start_low"], row["start_high"], row["stf_mask"], row["tone_tol"]]
                values += row["frac"] + [row["frac_tol"], row["coarse"], row["coarse_tol"], row["sco_k"],
                                         row["sco"], row["sco_tol"], row["sco_rel"]]
                values += [row["snr_check"]] + row["snr_low"] + row["snr_high"]
                values += [row["missed_low"], row["missed_high"], row["slip_ins"], row["slip_del"], row["slip_tol"]]
                values += [row["frac_start"]]
                handle.write(" ".join("%d" % value for value in values) + "\n")
        bounds, irq_status, status = self.counters(records, fields)
        with open(os.path.join(out_dir, "counters.txt"), "w") as handle:
            for index, (low, high) in enumerate(bounds):
                handle.write("cnt %d %d %d\n" % (index, low, high))
            handle.write("irq_status %d %d\n" % irq_status)
            handle.write("status %d %d\n" % status)

        beats = self.samples.shape[1] // LANES
        meta = [("nc", nc), ("ns", self.num_streams), ("beats", beats),
                ("axil_writes", len(self.writes))]
        meta += [("llr_beats_s%d" % k, len(rows)) for k, rows in enumerate(streams)]
        meta += [("records", len(records)), ("exact", exact), ("max_ber_ppm", max_ber_ppm)]
        for key in ("ready_pct", "stall_period", "stall_len", "status_ready_pct", "reset_beat",
                    "reset_len", "max_cycles", "seed", "axil_gap", "min_irq_collisions", "check_gain",
                    "min_writes_dropped", "reset_in_record", "slip_edge", "reset_read"):
            meta.append((key, int(self.case[key])))
        with open(os.path.join(out_dir, "meta.txt"), "w") as handle:
            for key, value in meta:
                handle.write("%s %d\n" % (key, value))
        with open(os.path.join(out_dir, "model.txt"), "w") as handle:
            handle.write("model_bit_errors %d\nmodel_bits %d\nmodel_ber_ppm %.3f\n" % (errors, total, ber_ppm))
            if self.marginal_figures is not None:
                for stream, (count, mean, limit) in enumerate(zip(*self.marginal_figures)):
                    handle.write("marginal_bits_s%d %d\nmarginal_flips_mean_s%d %.3f\nmarginal_limit_s%d %d\n" % (
                        stream, count, stream, mean, stream, limit))
            for note in notes:
                handle.write("note %s\n" % note)
        self.write_dropped_cycles(out_dir)
        if int(self.case["check_nvar"]):
            self.write_nvar(out_dir, records)
        return notes, errors, total

    def write_nvar(self, out_dir, records):
        """nvar.txt: the frame number and a UQ18.6 range per chain of the CIR stream's noise
        variance, around the model's estimate, for every frame that completes."""
        if int(self.case["reset_beat"]) >= 0:
            raise ValueError("the noise variance check counts frames from the first reset only")
        rows = []
        for number, (plan, record) in enumerate(zip(self.planned, records)):
            result = plan.get("model")
            if record["error"] != agc_rx.ERR_NONE or result is None or result.noise_var is None:
                continue
            row = [number]
            for chain in range(4):
                if chain < self.num_chains:
                    value = float(result.noise_var[chain]) * 64.0
                    low = int(np.floor(value * 10.0 ** (-NVAR_TOL_DB / 10.0))) - NVAR_TOL_LSB
                    high = int(np.ceil(value * 10.0 ** (NVAR_TOL_DB / 10.0))) + NVAR_TOL_LSB
                    row += [max(low, 0), high]
                else:
                    row += [0, 0]
            rows.append(row)
        if not rows:
            raise ValueError("check_nvar: no frame has a noise variance to compare")
        with open(os.path.join(out_dir, "nvar.txt"), "w") as handle:
            for row in rows:
                handle.write(" ".join("%d" % value for value in row) + "\n")
        with open(os.path.join(out_dir, "meta.txt"), "a") as handle:
            handle.write("nvar_frames %d\n" % len(rows))

    # ABORTS INSIDE A FRAME
    # Entries of the case's "aborts" list end a frame where the case says: "stop" clears RUN
    # there and sets it again after the frame, "drop" presents one ADC line with chains not
    # valid, and "overflow" is a frame whose sink stall overflows the block buffer.
    def abort_entries(self, index=None):
        return [entry for entry in self.case.get("aborts", [])
                if index is None or int(entry["frame"]) == index]

    def abort_sample(self, entry):
        return self.where_sample(dict(entry["at"], frame=int(entry["frame"])), self.planned)

    def abort_writes(self):
        """RUN cleared at each stop point and set again once the stopped frame's transmission
        has ended, so nothing of it can start a frame after the resume."""
        for entry in self.abort_entries():
            if entry["kind"] != "stop":
                continue
            index = int(entry["frame"])
            plan = self.planned[index]
            resume = plan["end"] + int(entry.get("resume", RESUME_AFTER))
            if index + 1 < len(self.planned) and self.planned[index + 1]["first"] < resume + FIELD_GUARD:
                raise ValueError("frame %d starts before RUN is set again after frame %d" % (index + 1, index))
            self.writes.append((self.abort_sample(entry) // LANES, agc_config.REG_CTRL, 0))
            self.writes.append((resume // LANES, agc_config.REG_CTRL, agc_config.CTRL_RUN))
        self.writes.sort(key=lambda write: write[0])

    def apply_aborts(self, index, plan, record, times, decided, early):
        """Record of a frame ended by an abort entry, and the sample where its front end
        leaves it."""
        for entry in self.abort_entries(index):
            if plan["spec"]["cut"] is not None or plan["preempt"] is not None or record.get("dropout"):
                raise ValueError("frame %d: an abort entry needs a frame without a cut, preemption or dropout"
                                 % index)
            if entry["kind"] == "overflow":
                self.overflow_outcome(index, plan, record, times, early)
                continue
            code = {"stop": agc_rx.ERR_STOPPED, "drop": agc_rx.ERR_TRUNCATED}[entry["kind"]]
            when = self.abort_sample(entry)
            self.abort_outcome(plan, record, times, when, code, early, int(entry.get("end_guard", FIELD_GUARD)))
            decided = when
        return decided

    def abort_outcome(self, plan, record, times, when, code, early, end_guard=FIELD_GUARD):
        """A frame ended at sample when. Before the boundary the record has the start only,
        before the data field no block, and in the data field the blocks written before the
        abort (the writer runs behind the input by the estimation path). An entry's
        end_guard brings the abort closer to the frame's end, into its last block."""
        edges = (times["start"], plan["boundary"], times["stf_check"], times["cef"], times["data"], times["end"])
        if when <= edges[0] or when >= edges[-1]:
            raise ValueError("abort at %d outside the frame (%d to %d)" % (when, edges[0], edges[-1]))
        if end_guard < WRITE_LAG:
            raise ValueError("an end guard below %d samples leaves the last block's writing open" % WRITE_LAG)
        near = [edge for edge in edges[:-1] if abs(when - edge) < FIELD_GUARD]
        near += [edges[-1]] if edges[-1] - when < end_guard else []
        if near:
            raise ValueError("abort at %d within %d samples of a field edge at %d" % (when, FIELD_GUARD, near[0]))
        blocks = 0
        if when > times["data"]:
            for block in range(plan["cfg"].n_b):
                written = times["data"] + agc_tx.BLOCK_LEN * (block + 1) + agc_tx.GI_LEN
                if when - WRITE_LEAD < written < when + WRITE_LAG:
                    raise ValueError("abort at %d too close to the end of block %d at %d" % (when, block, written))
                if written <= when - WRITE_LEAD:
                    blocks += 1
        record.update(error=code, blocks=blocks, final_gi_missed=False, dropout=True, dropout_at=when)
        record["warn_mask"] &= early
        record["warn_value"] &= early
        if when < plan["boundary"]:
            record.update(boundary=0, nt=0, cfo_tol=-1, warn_mask=LONG_LSTF, warn_value=0, model=False)
        elif when < times["data"]:
            record["nt"] = 0
            if when < times["cef"]:
                record["cfo_tol"] = -1
            if when < times["stf_check"]:
                record["stf_mask"] = -1

    def overflow_outcome(self, index, plan, record, times, early):
        """A frame that starts with every output FIFO empty under a sink stall. Admission
        stops once a block no longer fits the room left after the frame's terminator beat
        and the beat held back, so the frame delivers (512 - 2) // b blocks of b beats. The
        block buffer then fills, and the overflow ends the frame's writing. The front end
        runs the frame to its end, which is where its slips stop. A later frame marked as
        an overflow is one queued behind a waiting frame."""
        case, cfg = self.case, plan["cfg"]
        if index != 0:
            self.queued_outcome(plan, record, times, early)
            return
        per_block = agc_tx.DATA_LEN * 2 * cfg.bits_per_axis // agc_rx.LLR_PER_BEAT
        admitted = (OUT_FIFO_BEATS - 2) // per_block
        buffered = BUFFER_BLOCKS[self.build]
        if cfg.n_b < admitted + buffered + OVERFLOW_SPARE:
            raise ValueError("frame %d: %d blocks end before the block buffer overflows" % (index, cfg.n_b))
        overflow = times["data"] + agc_tx.BLOCK_LEN * (admitted + buffered)
        stall_len, stall_period = int(case["stall_len"]), int(case["stall_period"])
        if (int(case["ready_pct"]) < 100 or stall_period < self.total // LANES + int(case["max_cycles"])
                or stall_len < overflow // LANES + 2 * STALL_GUARD):
            raise ValueError("an overflow needs a single LLR stall from the start to past line %d"
                             % (overflow // LANES + 2 * STALL_GUARD))
        record.update(error=agc_rx.ERR_OVERFLOW, blocks=admitted, final_gi_missed=False, dropout=True,
                      dropout_at=overflow)
        record["warn_mask"] &= early
        record["warn_value"] &= early

    def queued_outcome(self, plan, record, times, early):
        """A frame that starts while an earlier frame waits for output room with its last
        blocks in the block buffer. Frames are served in order, so its writing finds the
        buffer held and overflows (or its CIR burst finds both tap slots in use), and it ends
        with OVERFLOW and no block. check_reservations confirms the waiting frame."""
        plan["queued"] = True
        record.update(error=agc_rx.ERR_OVERFLOW, blocks=0, final_gi_missed=False, dropout=True,
                      dropout_at=times["data"])
        record["warn_mask"] &= early
        record["warn_value"] &= early

    def dropped_lines(self):
        """(line, valid mask) of every dropped ADC cycle, as the sample beat before which the
        line is presented."""
        full = (1 << self.num_chains) - 1
        lines = []
        for entry in self.abort_entries():
            if entry["kind"] == "drop":
                chains = entry.get("chains", list(range(self.num_chains)))
                mask = full & ~sum(1 << int(chain) for chain in chains if int(chain) < self.num_chains)
                if mask == full:
                    raise ValueError("a dropped cycle needs a chain of the build that is not valid")
                lines.append((self.abort_sample(entry) // LANES, mask))
        return sorted(lines)

    def write_dropped_cycles(self, out_dir):
        """Inserts the dropped lines into adc.hex. A dropped cycle does not advance the sample
        index, so the model's samples stay as they are, and every later ADC line of
        axil.hex, frames.txt and meta.txt moves by one."""
        drops = self.dropped_lines()
        if not drops:
            return
        if int(self.case["reset_beat"]) >= 0 or int(self.case["check_gain"]):
            raise ValueError("dropped cycles are not combined with a reset or gain requests")

        def moved(line):
            return line + sum(1 for beat, _ in drops if beat <= line)

        data_bits = self.num_chains * LANES * 20
        digits = (self.num_chains * 161 + 3) // 4
        path = os.path.join(out_dir, "adc.hex")
        with open(path) as handle:
            lines = handle.read().split()
        for beat, mask in reversed(drops):
            if beat <= 0 or beat >= len(lines):
                raise ValueError("dropped line %d outside the ADC stream" % beat)
            data = int(lines[beat], 16) & ((1 << data_bits) - 1)
            lines.insert(beat, "%0*x" % (digits, (mask << data_bits) | data))
        with open(path, "w") as handle:
            handle.write("".join(line + "\n" for line in lines))

        with open(os.path.join(out_dir, "axil.hex"), "w") as handle:
            for beat, address, data in self.writes:
                handle.write("%08x%04x%08x\n" % (moved(beat) if beat > 0 else 0, address, data))
        path = os.path.join(out_dir, "frames.txt")
        with open(path) as handle:
            rows = [[int(value) for value in row.split()] for row in handle if row.strip()]
        with open(path, "w") as handle:
            for first, last_cef in rows:
                handle.write("%d %d\n" % (moved(first), moved(last_cef)))
        path = os.path.join(out_dir, "meta.txt")
        with open(path) as handle:
            meta = [row.split() for row in handle if row.strip()]
        with open(path, "w") as handle:
            for key, value in meta:
                handle.write("%s %d\n" % (key, len(lines) if key == "beats" else int(value)))
            handle.write("dropped_lines %d\n" % len(drops))


def boundary_mask(cfg):
    """S_L with every other chip negated. Added in quadrature it raises the period's power
    and hides the detector peak, while the correlation at the main tone keeps its size."""
    lstf = cfg.golay_set().l_stf.astype(float)
    return lstf * np.where(np.arange(cfg.n_l) % 2 == 0, 1.0, -1.0)


def expected_sync(plan, record, exact=0):
    """Slips and fractional timing of a frame that ends normally: insertions, deletions,
    their tolerance, the FRAC_TIMING tolerance and four per-chain values (2^-12 sample),
    which the testbench compares modulo one sample because the main tone can take either
    neighbour of a delay near half a sample."""
    if record["error"] != agc_rx.ERR_NONE or record["missed"]:
        return (0, 0, -1, -1, 0, 0, 0, 0)
    channel = plan["channel"]
    if plan["cfg"].sco_k:
        slips = slip_expectation(plan, record, plan["boundary"] + (plan["layout"].end - plan["layout"].boundary)
                                 / (1.0 + channel.sco), exact)
    else:
        slips = (0, 0, SLIP_TOL)
    frac = [int(round(value * 4096)) for value in channel.frac] + [0] * (4 - channel.num_chains)
    return slips + (int(round(FRAC_TOL * 4096)),) + tuple(frac)


def slip_rates(plan):
    """Coarse and fine register SCO of a frame, in 2^-28 sample per sample, from the model's
    estimates where it has them and from the true CFO otherwise."""
    cfg, channel = plan["cfg"], plan["channel"]
    cycles = channel.cfo_hz / agc_config.CHIP_RATE
    half_range = 0.5 / cfg.n_l
    fine = cycles
    coarse = (cycles + half_range) % (2.0 * half_range) - half_range
    model = plan.get("model")
    if model is not None and model.boundary is not None:
        coarse, fine = model.cfo_coarse, model.cfo_fine
    return agc_rx.register_units(coarse, cfg.sco_k), agc_rx.register_units(fine, cfg.sco_k)


def slip_counts(plan, n_t, end_chip, coarse_units, fine_units, held_bias=0.0):
    """Insertions and deletions from the boundary to chip end_chip (after the boundary):
    free mode from STAGE_CHIP to T at the coarse rate, held mode at the grid points from
    block 2's window on. held_bias moves the residual of every grid decision."""
    layout, cfg = plan["layout"], plan["cfg"]
    cef = layout.cef - layout.boundary
    beats = max(0, (min(end_chip, cef) - agc_rx.STAGE_CHIP + 7) // 8)
    slips = agc_rx.free_slips(coarse_units, beats)
    kinds = [kind for _, kind in slips]
    held = []
    if end_chip > cef:
        rate = fine_units * agc_config.SCO_UNIT
        grid = layout.data - layout.boundary + agc_rx.GRID_LAG + n_t - agc_rx.CIR_MARGIN
        stop = min(end_chip, layout.end - layout.boundary)
        held = agc_rx.held_slips(rate, rate * layout.cef_len / 2 + held_bias, grid - cef, stop - cef)
        kinds += [kind for _, kind in held]
    return kinds.count(1), kinds.count(-1), [cef + point for point, _ in held]


def slip_expectation(plan, record, end_sample, exact=0):
    """Expected insertions, deletions and their tolerance up to end_sample. With exact the
    tolerance is 0, and the case is refused unless the counts stay the same for a fine SCO
    anywhere in the CFO tolerance, the residual moved by the eight chips of a beat and the
    coarse SCO moved by the coarse tolerance, and no slip is due near the frame end."""
    channel, layout = plan["channel"], plan["layout"]
    end_chip = int(np.floor((end_sample - plan["boundary"]) * (1.0 + channel.sco)))
    if record["error"] == agc_rx.ERR_NO_CEF:
        end_chip = min(end_chip, layout.cef - layout.boundary)
    coarse, fine = slip_rates(plan)
    n_t = record["nt"]
    insertions, deletions, points = slip_counts(plan, n_t, end_chip, coarse, fine)
    if not exact:
        return insertions, deletions, SLIP_TOL
    cfg = plan["cfg"]
    cfo_tol = max(record["cfo_tol"], CFO_TOL_DEFAULT, Stimulus.tolerance(plan["spec"]["snr_db"])[0])
    rate_tol = (cfo_tol * cfg.sco_k + (1 << 20) - 1) >> 20
    beat = 8 * abs(fine) * agc_config.SCO_UNIT
    for coarse_step in (-rate_tol, 0, rate_tol):
        for fine_step in (-rate_tol, 0, rate_tol):
            for bias in (-beat, beat):
                counts = slip_counts(plan, n_t, end_chip, coarse + coarse_step, fine + fine_step, bias)[:2]
                if counts != (insertions, deletions):
                    raise ValueError("slip counts %s under a rate or residual within tolerance, %s expected"
                                     % (counts, (insertions, deletions)))
    if any(point > end_chip - SLIP_END_GUARD for point in points):
        raise ValueError("a slip is due within %d chips of the frame end" % SLIP_END_GUARD)
    return insertions, deletions, 0


def block_limit(model_errors):
    """Most RTL bit errors that pass in a block compared by count, where the model makes
    model_errors."""
    return int(stats.poisson.ppf(BLOCK_CONFIDENCE, model_errors)) + BLOCK_ALLOWANCE


def marginal_limit(mean_flips):
    """Most RTL flips that pass among a stream's marginal decisions, where the error model
    expects mean_flips."""
    return int(stats.poisson.ppf(MARGINAL_CONFIDENCE, mean_flips))


def block_noise_var(result):
    """Noise variance of the model's LLRs per block and stream: 1/beta - 1 of the frame's
    weights in block 0, and the GI error of the block before in every later block."""
    response = np.fft.fft(result.cir, n=agc_tx.BLOCK_LEN, axis=2)
    h = np.transpose(response, (2, 0, 1))
    h_adjoint = np.conj(np.transpose(h, (0, 2, 1)))
    streams = h.shape[2]
    weights = np.linalg.solve(h_adjoint @ h + float(np.mean(result.noise_var)) * np.eye(streams)[None], h_adjoint)
    beta = np.real(np.mean(np.einsum("ksc,kct->kst", weights, h), axis=0)).diagonal()
    first = ((1.0 - beta) / beta)[None, :]
    later = np.asarray(result.gi_error_blocks).reshape(-1, streams)
    return np.concatenate([first, later], axis=0)


def axis_error(vector_dir):
    """Largest per-axis rms symbol error, in unit amplitude, that the bin tolerances of the
    weight unit's vectors allow when every bin errs by its tolerance with a random phase.
    The tolerance's forward LSB through the weights is moved from the test's chain level
    to CHAIN_RMS, because the weights scale with the inverse of the level."""
    spec = importlib.util.spec_from_file_location(
        "weights_gen", os.path.join(ROOT, "dv", "unit", "weights", "gen.py"))
    weights_gen = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(weights_gen)
    rotation = 1.0 + np.sqrt(2.0) * (weights_gen.PHASE_ERROR + np.sqrt(2.0) * weights_gen.TABLE_ERROR)
    figures = {}
    for build, (chains, streams) in sorted(BUILD_SHAPE.items()):
        folder = os.path.join(vector_dir, build)
        tolerance = read_lanes(os.path.join(folder, "tolerance.hex"), 16, streams)
        bins = read_lanes(os.path.join(folder, "bins.hex"), 36, streams)
        bins = signed(bins & 0x3FFFF, 18) + 1j * signed(bins >> 18, 18)
        with open(os.path.join(folder, "cir.hex")) as handle:
            cir_words = [int(line, 16) for line in handle.read().split()]
        with open(os.path.join(folder, "frame_nvar.hex")) as handle:
            nvar_words = [int(line, 16) for line in handle.read().split()]

        # Forward LSB through the weights, 2^12 sum_c |W|, of every block's frame
        lsb_terms, levels = [], []
        for index, frame in enumerate(weights_gen.FRAMES):
            if frame["data_beat"] is None:
                continue
            blocks = frame["nb"]
            if frame["abort"] is not None:
                blocks = max(0, (frame["abort"][0] - frame["data_beat"] - 8) // 64)
            taps = np.zeros((chains, streams, 64), dtype=complex)
            for beat in range(8):
                word = cir_words[8 * index + beat]
                for chain in range(chains):
                    for stream in range(streams):
                        part = word >> (256 * (chain * streams + stream))
                        for lag in range(8):
                            value = (part >> (32 * lag)) & 0xFFFFFFFF
                            taps[chain, stream, 8 * beat + lag] = (signed(value & 0xFFFF, 16)
                                                                   + 1j * signed(value >> 16, 16))
            h = taps / 8.0
            sigma2 = (sum((nvar_words[index] >> (24 * chain)) & 0xFFFFFF for chain in range(chains))
                      // chains) / 64.0
            response = np.transpose(np.fft.fft(h, agc_tx.BLOCK_LEN, axis=2), (2, 0, 1))
            adjoint = np.conj(np.transpose(response, (0, 2, 1)))
            weights = np.linalg.solve(adjoint @ response + sigma2 * np.eye(streams)[None], adjoint)
            lsb = 2.0 ** 12 * np.sum(np.abs(weights), axis=2).T
            level = np.sqrt(np.mean(np.sum(np.abs(h) ** 2, axis=(1, 2))) + sigma2)
            lsb_terms += [lsb] * blocks
            levels += [level] * blocks
        scale = np.array(levels)[:, None, None] / CHAIN_RMS - 1.0
        tolerance = tolerance + scale * np.array(lsb_terms) * rotation

        # The rms bin of a block stands for a unit symbol, as after the demapper's 1/beta
        unit = np.sqrt(np.mean(np.abs(bins) ** 2, axis=2))
        error = np.sqrt(np.sum(tolerance ** 2, axis=2) / 2.0) / agc_tx.BLOCK_LEN
        figures[build] = float(np.max(error * np.sqrt(agc_tx.BLOCK_LEN) / unit))
    return figures


def read_lanes(path, width, streams):
    """A weight unit vector file as [block, stream, lane], in the file's bin order."""
    with open(path) as handle:
        words = [int(line, 16) for line in handle.read().split()]
    lanes = np.array([[(word >> (width * lane)) & ((1 << width) - 1) for lane in range(streams * LANES)]
                      for word in words], dtype=np.int64)
    lanes = lanes.reshape(-1, agc_tx.BLOCK_LEN // LANES, streams, LANES).transpose(0, 2, 1, 3)
    return lanes.reshape(-1, streams, agc_tx.BLOCK_LEN)


def signed(value, width):
    return value - ((value >> (width - 1)) << width)


def pack_bits(bits):
    flags = np.asarray(bits).ravel() != 0
    return int.from_bytes(np.packbits(flags, bitorder="little").tobytes(), "little")


HEX_DIGITS = np.frombuffer(b"0123456789abcdef", dtype=np.uint8)


def adc_lines(samples, num_chains):
    real = np.asarray(samples.real, dtype=np.int64) & 0x3FF
    imag = np.asarray(samples.imag, dtype=np.int64) & 0x3FF
    words = (imag << 10) | real                                    # chain, sample
    beats = words.shape[1] // LANES
    words = words[:, :beats * LANES].reshape(num_chains, beats, LANES)
    digits = (num_chains * 161 + 3) // 4
    if beats == 0:
        return ""

    # A line is the valid mask, then the 20-bit words from the last chain and lane down.
    ordered = words[::-1, :, ::-1].transpose(1, 0, 2).reshape(beats, num_chains * LANES)
    nibbles = (ordered[:, :, None] >> np.arange(16, -1, -4)) & 0xF
    mask = "%0*x" % (digits - num_chains * LANES * 5, (1 << num_chains) - 1)
    text = np.empty((beats, digits + 1), dtype=np.uint8)
    text[:, :len(mask)] = np.frombuffer(mask.encode(), dtype=np.uint8)
    text[:, len(mask):-1] = HEX_DIGITS[nibbles.reshape(beats, -1)]
    text[:, -1] = ord("\n")
    return text.tobytes().decode("ascii")


def checked_stimulus(case, build):
    """A built stimulus whose expectations the writer accepts, or ValueError."""
    stimulus = Stimulus(case, build)
    stimulus.build_stream()
    stimulus.check_reservations(stimulus.expect())
    return stimulus


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case")
    parser.add_argument("--axis-error", metavar="VECTORS",
                        help="print AXIS_ERROR from the vectors of dv/unit/weights/gen.py")
    parser.add_argument("--build", default="small", choices=sorted(BUILD_SHAPE))
    parser.add_argument("--out")
    parser.add_argument("--cases", default=CASES_FILE)
    args = parser.parse_args()
    if args.axis_error:
        for build, value in sorted(axis_error(args.axis_error).items()):
            print("%s %.5f" % (build, value))
        return 0
    if not args.case or not args.out:
        parser.error("--case and --out are required")

    cases = load_cases(args.cases)
    if args.case not in cases:
        print("FAIL unknown case %s" % args.case)
        return 1
    case = cases[args.case]
    if args.build not in case.get("builds", CASE_DEFAULTS["builds"]):
        print("FAIL case %s is not defined for the %s build" % (args.case, args.build))
        return 1
    if "random" in case:
        case, stimulus = agc_random.expand(case, args.build, checked_stimulus)
        os.makedirs(args.out, exist_ok=True)
        with open(os.path.join(args.out, "case.json"), "w") as handle:
            handle.write(json.dumps(case) + "\n")
    else:
        stimulus = Stimulus(case, args.build)
        stimulus.build_stream()
    notes, errors, total = stimulus.write(args.out)
    for note in notes:
        print("model: %s" % note)
    print("case %s: %d beats, %d records, model %d bit errors in %d bits" % (
        args.case, stimulus.samples.shape[1] // LANES, len(stimulus.planned), errors, total))
    if stimulus.case["exact_resolved"] == BY_BLOCK:
        print("hard decisions compared block by block, %d floor blocks by count" % (
            getattr(stimulus, "floor_count", 0) if stimulus.case["exact"] == "floor" else 0))
    return 0


if __name__ == "__main__":
    sys.exit(main())
