import numpy as np

import agc_golay

BLOCK_LEN = 512
GI_LEN = 64
DATA_LEN = 448

# GRAY MAGNITUDE LEVELS, INDEXED BY THE MAGNITUDE BITS READ MSB FIRST
AXIS_LEVELS = {
    1: np.array([1.0]),
    2: np.array([1.0, 3.0]),
    3: np.array([1.0, 3.0, 7.0, 5.0]),
}
AXIS_SCALE = {1: 1.0 / np.sqrt(2.0), 2: 1.0 / np.sqrt(10.0), 3: 1.0 / np.sqrt(42.0)}


def axis_value(bits):
    bits = np.asarray(bits, dtype=np.int64)
    per_axis = bits.shape[-1]
    index = np.zeros(bits.shape[:-1], dtype=np.int64)
    for k in range(1, per_axis):
        index = 2 * index + bits[..., k]
    magnitude = AXIS_LEVELS[per_axis][index]
    sign = 1.0 - 2.0 * bits[..., 0]
    return sign * magnitude * AXIS_SCALE[per_axis]


def map_symbols(bits, bits_per_axis):
    grouped = np.asarray(bits).reshape(-1, 2, bits_per_axis)
    return axis_value(grouped[:, 0, :]) + 1j * axis_value(grouped[:, 1, :])


def axis_constellation(bits_per_axis):
    """Every level of one axis with its bit labels."""
    count = 1 << bits_per_axis
    labels = np.array([[(value >> (bits_per_axis - 1 - k)) & 1 for k in range(bits_per_axis)]
                       for value in range(count)])
    return axis_value(labels), labels


class FrameLayout:
    """Chip offsets of the fields, relative to the first L-STF chip."""

    def __init__(self, cfg, num_streams):
        self.large = num_streams > 2
        self.stf = (cfg.r_l + 1) * cfg.n_l
        self.cef = self.stf + cfg.r_s * cfg.n_s
        self.cef_len = (20 if self.large else 10) * cfg.n_c
        self.data = self.cef + self.cef_len
        self.end = self.data + BLOCK_LEN * cfg.n_b + GI_LEN
        self.boundary = self.stf - 1

    def block_start(self, block):
        return self.data + BLOCK_LEN * block


def stream_bits_per_frame(cfg):
    return cfg.n_b * DATA_LEN * 2 * cfg.bits_per_axis


def build_frame(cfg, num_streams, rng, bits=None, missing_stf=()):
    golay = cfg.golay_set()
    layout = FrameLayout(cfg, num_streams)
    length = layout.end
    chips = np.zeros((num_streams, length), dtype=complex)
    bit_count = stream_bits_per_frame(cfg)
    if bits is None:
        bits = rng.integers(0, 2, size=(num_streams, bit_count), dtype=np.int64)

    # L-STF
    l_stf = np.concatenate([np.tile(golay.l_stf, cfg.r_l), -golay.l_stf])
    chips[:, :layout.stf] = l_stf

    # STF
    for stream in range(num_streams):
        if stream in missing_stf:
            continue
        chips[stream, layout.stf:layout.cef] = np.tile(golay.stf[stream], cfg.r_s)

    # CEF
    for stream in range(num_streams):
        ga, gb = golay.cef_pair(stream)
        field = agc_golay.cef_sequence(ga, gb)
        if layout.large:
            second = -field if stream >= 2 else field
            field = np.concatenate([field, second])
        chips[stream, layout.cef:layout.data] = field

    # DATA BLOCKS
    per_block = DATA_LEN * 2 * cfg.bits_per_axis
    for stream in range(num_streams):
        for block in range(cfg.n_b):
            start = layout.block_start(block)
            chips[stream, start:start + GI_LEN] = golay.gi
            block_bits = bits[stream, block * per_block:(block + 1) * per_block]
            chips[stream, start + GI_LEN:start + BLOCK_LEN] = map_symbols(block_bits, cfg.bits_per_axis)
        chips[stream, length - GI_LEN:] = golay.gi

    return chips, bits, layout
