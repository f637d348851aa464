#!/usr/bin/env python3
import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import agc_channel  # noqa: E402
import agc_config  # noqa: E402
import agc_rx  # noqa: E402
import agc_tx  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES_FILE = os.path.join(ROOT, "dv", "tests", "cases", "cases.json")
BUILD_SHAPE = {"small": (2, 2), "large": (4, 4)}
LANES = 8
CFO_TOL_DEFAULT = 50                 # record units of 2^-24 cycle per chip, about 5 kHz
WARN_CERTAIN = 0x0F                   # GI_ERROR depends on the fixed-point noise floor
GI_ERROR_MARGIN = 4.0                 # model ratio over the register limit for a certain warning
ABORT_GUARD = 128                     # least spacing of two abort causes, in samples
IN_ABORT_DELAY = 7 * LANES            # input beat to in_abort
CE_FAIL_DELAY = 19 * LANES            # last captured sample to the error beat
OUT_FIFO_BEATS = 512                  # LLR output FIFO of every stream
STALL_GUARD = 1024                    # cycles kept clear of the end of an LLR stall
ADMIT_SETTLE = 4096                   # samples after a frame's end by which its blocks are admitted
SLIP_TOL = 1                          # the estimated rate and the start of the count move it by one
FRAC_RANGE = 0.25                     # drawn delays stay clear of half a sample, where the main tone is ambiguous
FRAC_TOL = 0.1                        # record FRAC_TIMING against the channel's delay, in samples
FRAC_SALT = 0x5F1C                    # own random stream, so the other draws of a case do not move

FRAME_DEFAULTS = {
    "modulation": None,              # None keeps the configured one
    "n_b": None,
    "cfo_mhz": 0.0,
    "sco_ppm": None,                 # None follows the CFO through the carrier register
    "delay": 0,                      # extra integer offset before the frame
    "frac": None,                    # per-chain fractional delay in samples, None draws one
    "snr_db": 40.0,
    "channel": "sparse",
    "precursor": None,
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
    "expect": {},                    # record fields fixed by the case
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
    "slip_edge": 0,                  # 1: a slip must fall on the first or last beat of a data block
    "frac": None,                    # fractional delay of every frame that sets none
}


def load_cases(path=CASES_FILE):
    with open(path) as handle:
        cases = json.load(handle)
    return {case["name"]: case for case in cases}


def hz_to_record(cfo_hz):
    return int(round(cfo_hz / agc_config.CHIP_RATE / agc_config.CFO_UNIT))


class Stimulus:
    """The received stream of one case with the expectations of every frame."""

    def __init__(self, case, build):
        self.case = dict(CASE_DEFAULTS)
        self.case.update(case)
        self.build = build
        self.num_chains, self.num_streams = BUILD_SHAPE[build]
        self.rng = np.random.default_rng(self.case["seed"])
        self.frac_rng = np.random.default_rng([self.case["seed"], FRAC_SALT])
        self.cfg = agc_config.Config()
        for name, value in self.case["config"].items():
            self.apply_setting(self.cfg, name, value)
        self.writes = []
        self.frames = []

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
        cfo_hz = spec["cfo_mhz"] * 1e6
        sco = None if spec["sco_ppm"] is None else spec["sco_ppm"] * 1e-6
        return agc_channel.Channel(taps, delay=spec["delay"], frac=self.frame_frac(spec), cfo_hz=cfo_hz,
                                   sco=sco, carrier_hz=cfg.carrier_hz, snr_db=spec["snr_db"],
                                   rms_fraction=self.case["rms_fraction"],
                                   phase=2 * np.pi * self.rng.random())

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
            spec = dict(FRAME_DEFAULTS, frac=self.case["frac"])
            spec.update(frame)
            specs.append(spec)
        if specs:
            self.frame_settings(self.cfg, specs[0])
        self.initial_writes()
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
            if index > 0:
                self.frame_writes(cursor // LANES - 64, frame_cfg, active_cfg, spec["write_ctrl"])
            active_cfg = frame_cfg
            self.schedule.append((cursor, frame_cfg))
            channel = self.make_channel(spec, frame_cfg)
            layout = agc_tx.FrameLayout(frame_cfg, self.num_streams)
            stretch = 1.0 + channel.sco
            first = cursor + spec["delay"] + channel.precursor_depth()
            boundary_rx = first + int(round(layout.boundary / stretch))
            chips, bits, _ = agc_tx.build_frame(frame_cfg, self.num_streams, self.rng,
                                                missing_stf=spec["missing_stf"])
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
        received = agc_channel.add_noise(signal, noise_var, self.rng)
        self.samples = agc_channel.adc(received, scale)
        self.planned = planned
        self.total = total
        return self.samples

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
            cut = spec["cut"]
            early = (1 << agc_rx.WARN_CHAIN_MISSING) | (1 << agc_rx.WARN_CFO_RANGE)
            times = self.field_times(plan)
            decided = times["end"]
            if cut is not None and cut["field"] == "lstf":
                code, decided = self.lstf_outcome(index, plan)
                record.update(error=code, boundary=0, blocks=0, nt=0, cfo_tol=-1, warn_mask=0,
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
                record.update(error=agc_rx.ERR_PREEMPTED, blocks=self.blocks_before(plan))
                record["warn_mask"] &= early
                decided = plan["preempt"] + cfg.n_l - 1 + cfg.n_l * (cfg.k_p - 1)
            self.apply_dropout(plan, record, times, decided, early)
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
        and terminator reservations of the frames started before it is at least one."""
        case = self.case
        stall_len, stall_period = int(case["stall_len"]), int(case["stall_period"])
        if stall_len <= 0 or int(case["ready_pct"]) < 100:
            if any(record["missed"] for record in records) and int(case["status_ready_pct"]) >= 100:
                raise ValueError("a frame is marked missed, but neither sink stalls")
            return
        if stall_period < self.total // LANES + int(case["max_cycles"]):
            if any(record["missed"] for record in records):
                raise ValueError("missed frames need a single LLR stall from the start")
            return

        held_low = held_high = 0
        started = []
        for index, (plan, record) in enumerate(zip(self.planned, records)):
            start = self.field_times(plan)["start"]
            beat = int(start) // LANES
            if beat + STALL_GUARD <= stall_len:
                held_low = sum(self.frame_beats(p, r) if p["end"] + ADMIT_SETTLE <= start else 1
                               for p, r in started)
                held_high = sum(self.frame_beats(p, r) for p, r in started)
                if OUT_FIFO_BEATS - held_low < 1:
                    refused = True
                elif OUT_FIFO_BEATS - held_high >= 1:
                    refused = False
                else:
                    raise ValueError("frame %d: room at its start is between %d and %d beats"
                                     % (index, OUT_FIFO_BEATS - held_high, OUT_FIFO_BEATS - held_low))
            elif beat >= stall_len + held_high + STALL_GUARD:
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
            if not refused:
                started.append((plan, record))

            # The last block must still be admitted with the frame's own terminator reserved, one
            # beat held back and the next frame's reservation possibly in, so three beats spare.
            if not refused and record["blocks"] and beat + STALL_GUARD <= stall_len:
                data = self.frame_beats(plan, dict(record, error=agc_rx.ERR_NONE))
                if held_high + data + 3 > OUT_FIFO_BEATS:
                    raise ValueError("frame %d: its last block cannot be admitted during the stall" % index)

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
            beats = len(chain) // LANES
            raw_i = np.asarray(chain.real[:beats * LANES], dtype=np.int64).reshape(beats, LANES)
            raw_q = np.asarray(chain.imag[:beats * LANES], dtype=np.int64).reshape(beats, LANES)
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
            run = 0
            for beat, low in enumerate((power < level).tolist()):
                run = run + 1 if low else 0
                if run == run_limit:
                    events.add(LANES * beat + LANES - 1 + IN_ABORT_DELAY)
        self.dropouts = sorted(events)
        return self.dropouts

    def first_dropout(self, begin, end):
        for when in self.dropout_events():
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
        record.update(error=agc_rx.ERR_INPUT, blocks=blocks, final_gi_missed=False, dropout=True)
        record["warn_mask"] &= early
        record["warn_value"] &= early
        if when < times["cef"]:
            record["cfo_tol"] = -1

    def expected_nt(self, channel, cfg):
        n_t = 0
        for stream in range(self.num_streams):
            taps = channel.taps[stream][stream]
            main = sum(abs(g) ** 2 for d, g in zip(taps.delays, taps.gains) if d == 0)
            for delay, gain in sorted(zip(taps.delays, taps.gains), key=lambda item: item[0]):
                if -cfg.w_p <= delay < 0 and abs(gain) ** 2 * cfg.precursor_ratio > main:
                    n_t = min(n_t, int(delay))
                    break
        return n_t

    def blocks_before(self, plan):
        """Blocks whose FFT window ends before the preempting preamble has recurred K_P
        times. The report latency is a few beats, so no window may end near that point."""
        layout, cfg, stretch = plan["layout"], plan["cfg"], 1.0 + plan["channel"].sco
        n_t = self.expected_nt(plan["channel"], cfg)
        abort_rx = plan["preempt"] + cfg.n_l - 1 + cfg.n_l * (cfg.k_p - 1)
        complete = 0
        for block in range(cfg.n_b):
            last_chip = layout.block_start(block) + agc_tx.BLOCK_LEN + agc_tx.GI_LEN + n_t - 1
            last_rx = plan["boundary"] + (last_chip - layout.boundary) / stretch
            if abs(last_rx - abort_rx) < 128:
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

    # MODEL CROSS-CHECK
    def run_model(self, records):
        receiver = agc_rx.Receiver(self.cfg, self.num_chains, self.num_streams, schedule=self.schedule)
        results = receiver.run(self.samples)

        # The model follows one candidate to its end, so it searches again after every L-STF cut short
        for plan in self.planned:
            if plan["spec"]["cut"] is not None and plan["spec"]["cut"]["field"] == "lstf":
                again = agc_rx.Receiver(self.cfg, self.num_chains, self.num_streams, schedule=self.schedule)
                results += again.run(self.samples, start=plan["first"] + plan["stop_chip"] + agc_rx.PERIOD)
        self.model_results = results
        notes = []
        errors = total = 0
        for index, (plan, record) in enumerate(zip(self.planned, records)):
            if not record.get("model", True):
                continue
            match = [r for r in results if r.boundary is not None and abs(r.boundary - plan["boundary"]) <= 2]
            if not match:
                notes.append("frame %d: model found no frame at boundary %d" % (index, plan["boundary"]))
                continue
            result = match[0]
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
            if result.hard is not None:
                count = min(result.hard.shape[1], record["blocks"] * agc_tx.DATA_LEN * 2 * plan["cfg"].bits_per_axis)
                errors += int(np.sum(result.hard[:, :count] != plan["bits"][:, :count]))
                total += count * self.num_streams
        return notes, errors, total

    def reference_ber_ppm(self, offset_db):
        """BER of the model on the same frames and channels with the SNR moved by offset_db."""
        case = dict(self.case)
        case["frames"] = [dict(frame, snr_db=frame.get("snr_db", FRAME_DEFAULTS["snr_db"]) + offset_db)
                          for frame in self.case["frames"]]
        case.pop("ber_reference_db")
        reference = Stimulus(case, self.build)
        reference.build_stream()
        _, errors, total = reference.run_model(reference.expect())
        self.reference_ber = 1e6 * errors / max(total, 1)
        return int(np.ceil(self.reference_ber))

    # FILES
    def after_reset(self, records):
        """Keeps the frames that start after a mid-traffic reset and moves their sample
        index to the first beat accepted after it."""
        reset_beat = int(self.case["reset_beat"])
        if reset_beat < 0:
            return records
        first_line = reset_beat + int(self.case["reset_len"]) + 1
        kept_plans, kept = [], []
        for plan, record in zip(self.planned, records):
            if plan["first"] >= LANES * first_line:
                record = dict(record, boundary=record["boundary"] - LANES * first_line)
                kept_plans.append(plan)
                kept.append(record)
        self.planned = kept_plans
        again = [(first_line + 1, address, data) for beat, address, data in self.writes if beat == 0]
        self.writes.extend(again)
        return kept

    def write(self, out_dir):
        os.makedirs(out_dir, exist_ok=True)
        records = self.expect()
        self.check_reservations(records)
        started = [index for index, record in enumerate(records) if not record["missed"]]
        self.planned = [self.planned[index] for index in started]
        records = [records[index] for index in started]
        notes, errors, total = ([], 0, 0)
        if self.case["check_model"] and self.planned:
            notes, errors, total = self.run_model(records)
        records = self.after_reset(records)
        streams = self.beats(records)
        ber_ppm = 1e6 * errors / total if total else 0.0
        exact = int(self.case["exact"])
        max_ber_ppm = int(self.case["max_ber_ppm"])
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
        with open(os.path.join(out_dir, "status.txt"), "w") as handle:
            for number, record in enumerate(records):
                handle.write("%d %d %d %d %d %d %d %d %d %d\n" % (
                    number, record["error"], record["det_mask"], record["boundary"], record["nt"],
                    record["blocks"], record["warn_mask"], record["warn_value"], record["cfo"],
                    record["cfo_tol"]))
        with open(os.path.join(out_dir, "slips.txt"), "w") as handle:
            for plan, record in zip(self.planned, records):
                handle.write("%d %d %d %d %d %d %d %d\n" % expected_sync(plan, record))
        with open(os.path.join(out_dir, "frames.txt"), "w") as handle:
            for plan in self.planned:
                layout, stretch = plan["layout"], 1.0 + plan["channel"].sco
                first = plan["boundary"] - layout.boundary / stretch
                last_cef = plan["boundary"] + (layout.data - 1 - layout.boundary) / stretch
                handle.write("%d %d\n" % (int(first) // LANES, int(last_cef) // LANES))

        beats = self.samples.shape[1] // LANES
        meta = [("nc", nc), ("ns", self.num_streams), ("beats", beats),
                ("axil_writes", len(self.writes))]
        meta += [("llr_beats_s%d" % k, len(rows)) for k, rows in enumerate(streams)]
        meta += [("records", len(records)), ("exact", exact), ("max_ber_ppm", max_ber_ppm)]
        for key in ("ready_pct", "stall_period", "stall_len", "status_ready_pct", "reset_beat",
                    "reset_len", "max_cycles", "seed", "slip_edge"):
            meta.append((key, int(self.case[key])))
        with open(os.path.join(out_dir, "meta.txt"), "w") as handle:
            for key, value in meta:
                handle.write("%s %d\n" % (key, value))
        with open(os.path.join(out_dir, "model.txt"), "w") as handle:
            handle.write("model_bit_errors %d\nmodel_bits %d\nmodel_ber_ppm %.3f\n" % (errors, total, ber_ppm))
            for note in notes:
                handle.write("note %s\n" % note)
        return notes, errors, total


def expected_sync(plan, record):
    """Slips and fractional timing of a frame that ends normally: insertions, deletions,
    their tolerance, the FRAC_TIMING tolerance and four per-chain values (2^-12 sample),
    which the testbench compares modulo one sample because the main tone can take either
    neighbour of a delay near half a sample.
    The resampler runs at the register SCO from the boundary to the end of the data, and
    its phase starts at zero, so a positive rate slips on its first beat."""
    if record["error"] != agc_rx.ERR_NONE or record["missed"]:
        return (0, 0, -1, -1, 0, 0, 0, 0)
    cfg, layout, channel = plan["cfg"], plan["layout"], plan["channel"]
    rate = agc_rx.register_sco(channel.cfo_hz / agc_config.CHIP_RATE, cfg.sco_k)
    drift = rate * (layout.end - layout.boundary)
    if drift > 0:
        slips = (int(np.floor(drift)) + 1, 0)
    else:
        slips = (0, int(np.floor(-drift)))
    frac = [int(round(value * 4096)) for value in channel.frac] + [0] * (4 - channel.num_chains)
    return slips + (SLIP_TOL, int(round(FRAC_TOL * 4096))) + tuple(frac)


def pack_bits(bits):
    value = 0
    for index in np.nonzero(np.asarray(bits))[0]:
        value |= 1 << int(index)
    return value


def adc_lines(samples, num_chains):
    real = np.asarray(samples.real, dtype=np.int64) & 0x3FF
    imag = np.asarray(samples.imag, dtype=np.int64) & 0x3FF
    words = (imag << 10) | real                                    # chain, sample
    beats = words.shape[1] // LANES
    words = words[:, :beats * LANES].reshape(num_chains, beats, LANES)
    digits = (num_chains * 161 + 3) // 4
    lines = []
    for beat in range(beats):
        value = (1 << num_chains) - 1
        for chain in range(num_chains - 1, -1, -1):
            for lane in range(LANES - 1, -1, -1):
                value = (value << 20) | int(words[chain, beat, lane])
        lines.append("%0*x\n" % (digits, value))
    return "".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True)
    parser.add_argument("--build", default="small", choices=sorted(BUILD_SHAPE))
    parser.add_argument("--out", required=True)
    parser.add_argument("--cases", default=CASES_FILE)
    args = parser.parse_args()

    cases = load_cases(args.cases)
    if args.case not in cases:
        print("FAIL unknown case %s" % args.case)
        return 1
    case = cases[args.case]
    if args.build not in case.get("builds", CASE_DEFAULTS["builds"]):
        print("FAIL case %s is not defined for the %s build" % (args.case, args.build))
        return 1
    stimulus = Stimulus(case, args.build)
    stimulus.build_stream()
    notes, errors, total = stimulus.write(args.out)
    for note in notes:
        print("model: %s" % note)
    print("case %s: %d beats, %d records, model %d bit errors in %d bits" % (
        args.case, stimulus.samples.shape[1] // LANES, len(stimulus.planned), errors, total))
    if int(stimulus.case["exact"]) and errors:
        print("FAIL model decodes an exact case with bit errors")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
