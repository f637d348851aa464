import copy

import agc_golay

# CONFIGURATION WORD INDICES
WORD_INDEX = {
    "FRAME0": 0, "FRAME1": 1, "FRAME2": 2, "DET0": 3, "DET1": 4, "SYNC0": 5,
    "CFO_LIMIT": 6, "SCO_K": 7, "CE0": 8, "IN0": 9, "IN1": 10, "EQ0": 11, "TIMING0": 12,
    "GOLAY_L": 16, "GOLAY_S1": 17, "GOLAY_S2": 18, "GOLAY_S3": 19, "GOLAY_S4": 20,
    "GOLAY_CEF": 21, "GOLAY_MATE": 22, "GOLAY_GI": 23,
}

# REGISTER MAP
REG_CTRL = 0x004
REG_CFG_BASE = 0x040
REG_FOLD_BASE = 0x300                  # pending fold-ratio word j at REG_FOLD_BASE + 4j
FOLD_WORDS = 26
FOLD_ENTRIES = 52
CTRL_RUN = 1 << 0
CTRL_APPLY = 1 << 1

MODULATIONS = {"qpsk": 0, "qam16": 1, "qam64": 2}

# FRAME FIELD RANGES: word, high bit, low bit, least and largest value. The registers clamp
# a field outside its range when the set is copied to the active set.
FIELD_RANGES = [
    ("FRAME0", 3, 0, 5, 6), ("FRAME0", 7, 4, 7, 8), ("FRAME0", 11, 8, 7, 8),
    ("FRAME0", 13, 12, 0, 2),
    ("FRAME1", 7, 0, 8, 255), ("FRAME1", 15, 8, 14, 255),
    ("FRAME2", 12, 0, 1, 4096), ("FRAME2", 22, 16, 1, 64), ("FRAME2", 29, 24, 0, 32),
]
BITS_PER_AXIS = {0: 1, 1: 2, 2: 3}

CHIP_RATE = 1.76e9
CFO_UNIT = 2.0 ** -24                  # cycle per chip
SCO_UNIT = 2.0 ** -28                  # sample per sample


def cfg_address(name):
    return REG_CFG_BASE + 4 * WORD_INDEX[name]


def field(word, high, low):
    return (word >> low) & ((1 << (high - low + 1)) - 1)


def set_field(word, high, low, value):
    mask = ((1 << (high - low + 1)) - 1) << low
    return (word & ~mask) | ((int(value) << low) & mask)


def active_word(name, word):
    """The word as the active set holds it after a copy."""
    for range_name, high, low, least, largest in FIELD_RANGES:
        if range_name == name:
            word = set_field(word, high, low, min(max(field(word, high, low), least), largest))
    return word


class Config:
    """Decoded view of one configuration set."""

    def __init__(self, words=None):
        self.defaults = agc_golay.read_defaults()
        self.words = dict(self.defaults)
        if words:
            self.words.update(words)

    def copy(self):
        return copy.deepcopy(self)

    def active(self, name):
        return active_word(name, self.words[name])

    def changed_words(self):
        return {name: value for name, value in self.words.items()
                if self.defaults.get(name) != value}

    # FRAME FIELDS
    @property
    def n_l(self):
        return 1 << field(self.active("FRAME0"), 3, 0)

    @property
    def n_s(self):
        return 1 << field(self.active("FRAME0"), 7, 4)

    @property
    def n_c(self):
        return 1 << field(self.active("FRAME0"), 11, 8)

    @property
    def modulation(self):
        return field(self.active("FRAME0"), 13, 12)

    @property
    def bits_per_axis(self):
        return BITS_PER_AXIS[self.modulation]

    @property
    def r_l(self):
        return field(self.active("FRAME1"), 7, 0)

    @property
    def r_s(self):
        return field(self.active("FRAME1"), 15, 8)

    @property
    def r_x(self):
        return field(self.active("FRAME1"), 23, 16)

    @property
    def n_b(self):
        return field(self.active("FRAME2"), 12, 0)

    @property
    def l_cir(self):
        return field(self.active("FRAME2"), 22, 16)

    @property
    def w_p(self):
        return field(self.active("FRAME2"), 29, 24)

    # DETECTION AND SYNCHRONIZATION
    @property
    def low_threshold(self):
        return field(self.words["DET0"], 15, 0) / 16.0

    @property
    def verify_threshold(self):
        return field(self.words["DET0"], 31, 16) / 16.0

    @property
    def k_v(self):
        return field(self.words["DET1"], 3, 0)

    @property
    def k_p(self):
        return field(self.words["DET1"], 9, 4)

    @property
    def peak_to_mean(self):
        return field(self.words["DET1"], 31, 16) / 16.0

    @property
    def stf_peak_threshold(self):
        return field(self.words["SYNC0"], 15, 0) / 16.0

    @property
    def cef_power_ratio(self):
        return field(self.words["SYNC0"], 31, 16) / 256.0

    @property
    def cfo_limit(self):
        return field(self.words["CFO_LIMIT"], 23, 0) * CFO_UNIT

    @property
    def sco_k(self):
        return field(self.words["SCO_K"], 23, 0)

    @property
    def carrier_hz(self):
        if self.sco_k == 0:
            return float("inf")
        return CHIP_RATE * 16.0 * 2.0 ** 20 / self.sco_k

    @property
    def timing_weights(self):
        word = self.words.get("TIMING0", 0)
        return field(word, 7, 0), field(word, 15, 8)

    @property
    def precursor_ratio(self):
        return field(self.words["CE0"], 15, 0) / 256.0

    @property
    def delay_spread_ratio(self):
        return field(self.words["CE0"], 31, 16) / 256.0

    @property
    def dc_shift(self):
        return field(self.words["IN0"], 3, 0)

    @property
    def dropout_level(self):
        return field(self.words["IN0"], 31, 24)

    @property
    def dropout_count(self):
        return field(self.words["IN1"], 23, 16)

    @property
    def llr_scale(self):
        return field(self.words["EQ0"], 7, 0)

    @property
    def k_g(self):
        return field(self.words["EQ0"], 11, 8)

    @property
    def phase_gain(self):
        return field(self.words["EQ0"], 15, 12)

    @property
    def gi_ratio(self):
        return field(self.words["EQ0"], 31, 16) / 256.0

    # SETTERS USED BY THE CASES
    def set_modulation(self, name):
        self.words["FRAME0"] = set_field(self.words["FRAME0"], 13, 12, MODULATIONS[name])

    def set_blocks(self, n_b):
        self.words["FRAME2"] = set_field(self.words["FRAME2"], 12, 0, n_b)

    def set_precursor_ratio(self, ratio):
        self.words["CE0"] = set_field(self.words["CE0"], 15, 0, round(ratio * 256))

    def golay_set(self):
        return agc_golay.GolaySet(self.words, self.n_l, self.n_s, self.n_c)
