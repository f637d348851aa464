import numpy as np

import agc_config

LANES = 8
EVENT_DELAY = 7 * LANES               # input beat to ev_clip, ev_dropout and in_abort
GAIN_DELAY = 9                        # cycles from a window's last beat to its request
ACTIVE_LEAD = 1024                    # samples around a frame's start where frame_active is unsure
ACTIVE_TAIL = 4096                    # samples after a frame's last sample where it is unsure


# INTERFERENCE AND LEVEL CHANGES
def tone(length, freq_mhz, power, phase, first=0):
    index = np.arange(length) - first
    wave = np.sqrt(power) * np.exp(1j * (2.0 * np.pi * freq_mhz * 1e6 / agc_config.CHIP_RATE * index + phase))
    wave[:max(first, 0)] = 0.0
    return wave


def gain_profile(length, steps):
    """Amplitude factor per sample for a list of (first_sample, dB) steps, each holding
    until the next one."""
    profile = np.ones(length)
    for first, db in sorted(steps):
        profile[max(first, 0):] = 10.0 ** (db / 20.0)
    return profile


# INPUT CONDITIONER
def coarse_log(value):
    """Lg of the input conditioner note, in quarter octaves."""
    value = int(value)
    if value <= 0:
        return 0
    top = value.bit_length() - 1
    if top >= 2:
        frac = (value >> (top - 2)) & 3
    else:
        frac = (value << (2 - top)) & 3
    return 4 * top + frac


def gain_step(power_sum, cfg):
    window_log2 = cfg.words["IN1"] & 0xF
    target = (cfg.words["IN1"] >> 4) & 0xFFF
    delta = coarse_log(target) - (coarse_log(power_sum) - 4 * (window_log2 + 3))
    return max(-16, min(15, (3 * delta + 2) >> 2))


def beat_power(chain_samples, dc_shift):
    """Raw I and Q per beat and the beat power after the conditioner's DC removal."""
    beats = len(chain_samples) // LANES
    raw_i = np.asarray(chain_samples.real[:beats * LANES], dtype=np.int64).reshape(beats, LANES)
    raw_q = np.asarray(chain_samples.imag[:beats * LANES], dtype=np.int64).reshape(beats, LANES)
    sum_i = raw_i.sum(axis=1).tolist()
    sum_q = raw_q.sum(axis=1).tolist()
    dc_i = np.zeros(beats, dtype=np.int64)
    dc_q = np.zeros(beats, dtype=np.int64)
    acc_i = acc_q = 0
    for beat in range(beats):
        dc_i[beat] = (acc_i + (1 << 15)) >> 16
        dc_q[beat] = (acc_q + (1 << 15)) >> 16
        acc_i += (sum_i[beat] * (1 << 13) - acc_i) >> dc_shift
        acc_q += (sum_q[beat] * (1 << 13) - acc_q) >> dc_shift
    power = np.sum((raw_i - dc_i[:, None]) ** 2 + (raw_q - dc_q[:, None]) ** 2, axis=1)
    return raw_i, raw_q, power


class Conditioner:
    """Beat-exact input conditioner of one chain: DC removal, beat power, clips, windows."""

    def __init__(self, cfg, chain_samples):
        self.cfg = cfg
        words_in0, words_in1 = cfg.words["IN0"], cfg.words["IN1"]
        self.dc_shift = words_in0 & 0xF
        self.clip_level = (words_in0 >> 4) & 0x3FF
        self.clip_count = (words_in0 >> 16) & 0xFF
        self.drop_level = (words_in0 >> 24) & 0xFF
        self.window_log2 = words_in1 & 0xF
        self.drop_count = (words_in1 >> 16) & 0xFF
        self.hold = (words_in1 >> 24) & 0x1F

        raw_i, raw_q, self.power = beat_power(chain_samples, self.dc_shift)
        self.beats = len(self.power)
        clipped = (np.abs(raw_i) >= self.clip_level) | (np.abs(raw_q) >= self.clip_level)
        self.clips = clipped.sum(axis=1)

    def dropout_beats(self):
        events, run = [], 0
        for beat, low in enumerate((self.power < LANES * self.drop_level).tolist()):
            run = run + 1 if low else 0
            if run == self.drop_count + 1:
                events.append(beat)
        return events

    def clip_beats(self):
        size = 1 << self.window_log2
        events = []
        for first in range(0, self.beats, size):
            counts = np.cumsum(self.clips[first:first + size])
            over = np.nonzero(counts > self.clip_count)[0]
            if len(over):
                events.append(first + int(over[0]))
        return events

    def windows(self):
        """(last beat, step) of every complete power window."""
        size = 1 << self.window_log2
        result = []
        for first in range(0, self.beats - size + 1, size):
            total = int(self.power[first:first + size].sum())
            result.append((first + size - 1, gain_step(total, self.cfg)))
        return result


def event_sample(beat):
    return LANES * beat + LANES - 1 + EVENT_DELAY


def gain_requests(conditioner, activity):
    """Possible gain requests as (last beat, step, certain). activity(sample) gives
    'idle', 'frame' or 'unsure' for the sample at which a window closes."""
    requests = []
    previous = "no"                     # the previous window raised: no, yes or maybe
    for last_beat, step in conditioner.windows():
        state = activity(LANES * last_beat + LANES - 1)
        big = abs(step) > conditioner.hold
        if state == "frame" or not big or previous == "yes":
            raised = "no"
        elif state == "idle" and previous == "no":
            raised = "yes"
        else:
            raised = "maybe"
        if raised != "no":
            requests.append((last_beat, step, raised == "yes"))
        previous = raised
    return requests
