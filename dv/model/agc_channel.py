import numpy as np

CHIP_RATE = 1.76e9
ADC_BITS = 10
ADC_MAX = (1 << (ADC_BITS - 1)) - 1
ADC_MIN = -(1 << (ADC_BITS - 1))
KERNEL_HALF = 64
KAISER_BETA = 7.0
ROLL_OFF = 0.2                          # excess bandwidth of the raised-cosine overall pulse
PULSES = ("raised_cosine", "full_band")


class Taps:
    """Sparse CIR of one chain and stream, delays in chips relative to the main tone."""

    def __init__(self, delays=(0,), gains=(1.0,), off_grid=()):
        self.delays = np.asarray(delays, dtype=np.int64)
        self.gains = np.asarray(gains, dtype=complex)
        self.off_grid = list(off_grid)              # (delay, gain) between chips, rendered through the pulse

    def energy(self):
        return float(np.sum(np.abs(self.gains) ** 2)) + sum(abs(gain) ** 2 for _, gain in self.off_grid)

    def dense(self, first, length):
        out = np.zeros(length, dtype=complex)
        for delay, gain in zip(self.delays, self.gains):
            if first <= delay < first + length:
                out[delay - first] += gain
        return out


class Channel:
    def __init__(self, taps, delay=0, frac=None, cfo_hz=0.0, sco=None, carrier_hz=150e9,
                 snr_db=40.0, rms_fraction=0.25, phase=0.0, pulse="raised_cosine", roll_off=ROLL_OFF):
        if pulse not in PULSES:
            raise ValueError("unknown pulse %r" % pulse)
        self.taps = taps                            # taps[chain][stream]
        self.pulse = pulse
        self.roll_off = float(roll_off)
        self.num_chains = len(taps)
        self.num_streams = len(taps[0])
        self.delay = int(delay)
        self.frac = np.zeros(self.num_chains) if frac is None else np.asarray(frac, dtype=float)
        self.cfo_hz = float(cfo_hz)
        self.sco = self.cfo_hz / carrier_hz if sco is None else float(sco)
        self.snr_db = float(snr_db)
        self.rms_fraction = float(rms_fraction)
        self.phase = float(phase)

    @property
    def noise_var(self):
        return 10.0 ** (-self.snr_db / 10.0)

    def signal_power(self, chain):
        return sum(self.taps[chain][s].energy() for s in range(self.num_streams))

    def adc_scale(self, chain):
        level = self.rms_fraction * (ADC_MAX + 1)
        return level / np.sqrt(self.signal_power(chain) + self.noise_var)

    def precursor_depth(self):
        return max(0, -min(int(t.delays.min()) for row in self.taps for t in row))


def random_sparse_channel(rng, num_chains, num_streams, post_taps=2, post_range=(4, 48),
                          post_db=(-24.0, -12.0), cross_db=-15.0, precursor=None, echo=None):
    """Diagonal-dominant CIRs, the analog combiner having separated the streams.

    precursor is None or (lag, power_db) with lag < 0, and echo is None or (lag, power_db)
    with lag > 0, both relative to the main tap and placed on every diagonal CIR.
    """
    taps = []
    for chain in range(num_chains):
        row = []
        for stream in range(num_streams):
            main = 1.0 if chain == stream else 10.0 ** (cross_db / 20.0)
            delays = [0]
            gains = [main * np.exp(2j * np.pi * rng.random())]
            count = post_taps if chain == stream else 1
            lags = rng.choice(np.arange(post_range[0], post_range[1]), size=count, replace=False)
            for lag in sorted(lags):
                power = rng.uniform(*post_db)
                delays.append(int(lag))
                gains.append(main * 10.0 ** (power / 20.0) * np.exp(2j * np.pi * rng.random()))
            if precursor is not None and chain == stream:
                lag, power = precursor
                delays.insert(0, int(lag))
                gains.insert(0, 10.0 ** (power / 20.0) * np.exp(2j * np.pi * rng.random()))
            off_grid = []
            if echo is not None and chain == stream:
                lag, power = echo
                gain = 10.0 ** (power / 20.0) * np.exp(2j * np.pi * rng.random())
                if lag == int(lag):
                    delays.append(int(lag))
                    gains.append(gain)
                else:
                    off_grid.append((float(lag), gain))
            gains = np.asarray(gains)
            if chain == stream:
                norm = np.sqrt(np.sum(np.abs(gains) ** 2) + sum(abs(gain) ** 2 for _, gain in off_grid))
                gains = gains / norm
                off_grid = [(lag, gain / norm) for lag, gain in off_grid]
            row.append(Taps(delays, gains, off_grid))
        taps.append(row)
    return taps


def identity_channel(num_chains, num_streams, cross_db=None):
    taps = []
    for chain in range(num_chains):
        row = []
        for stream in range(num_streams):
            if chain == stream:
                row.append(Taps([0], [1.0]))
            elif cross_db is None:
                row.append(Taps([0], [0.0]))
            else:
                row.append(Taps([0], [10.0 ** (cross_db / 20.0)]))
        taps.append(row)
    return taps


# BAND-LIMITED SAMPLING

def sinc_kernel(offsets):
    window = np.kaiser(2 * KERNEL_HALF + 1, KAISER_BETA)
    position = offsets / KERNEL_HALF
    inside = np.abs(position) <= 1.0
    shape = np.interp(position, np.linspace(-1.0, 1.0, 2 * KERNEL_HALF + 1), window)
    return np.where(inside, np.sinc(offsets) * shape, 0.0)


def raised_cosine(offsets, roll_off=ROLL_OFF):
    """Overall pulse of transmitter, radio and ADC filters, in chips. It is cut at
    KERNEL_HALF chips, where it is below -100 dB at the default roll-off."""
    offsets = np.asarray(offsets, dtype=float)
    denominator = 1.0 - (2.0 * roll_off * offsets) ** 2
    singular = np.abs(denominator) < 1e-9
    value = np.sinc(offsets) * np.cos(np.pi * roll_off * offsets) / np.where(singular, 1.0, denominator)
    value = np.where(singular, np.pi / 4.0 * np.sinc(1.0 / (2.0 * roll_off)), value)
    return np.where(np.abs(offsets) <= KERNEL_HALF, value, 0.0)


def pulse_spectrum(freq, roll_off=ROLL_OFF):
    """Raised-cosine spectrum at frequencies in units of the chip rate."""
    low, high = (1.0 - roll_off) / 2.0, (1.0 + roll_off) / 2.0
    magnitude = np.abs(np.asarray(freq, dtype=float))
    edge = 0.5 * (1.0 + np.cos(np.pi / roll_off * (magnitude - low)))
    return np.where(magnitude <= low, 1.0, np.where(magnitude <= high, edge, 0.0))


KERNELS = {"raised_cosine": raised_cosine, "full_band": sinc_kernel}


def sample_at(signal, times, pulse="raised_cosine", roll_off=ROLL_OFF):
    """Value of a chip-rate signal through the overall pulse at fractional times (chips).
    Both pulses are one at 0 and zero at the other whole chips."""
    times = np.asarray(times, dtype=float)
    base = np.floor(times).astype(np.int64)
    frac = times - base
    out = np.zeros(len(times), dtype=complex)
    if np.all(frac == 0.0):
        valid = (base >= 0) & (base < len(signal))
        out[valid] = signal[base[valid]]
        return out
    kernel = KERNELS[pulse]
    if pulse == "raised_cosine" and roll_off != ROLL_OFF:
        def kernel(offsets):
            return raised_cosine(offsets, roll_off)
    for k in range(-KERNEL_HALF + 1, KERNEL_HALF + 1):
        index = base + k
        weight = kernel(frac - k)
        valid = (index >= 0) & (index < len(signal))
        out[valid] += signal[index[valid]] * weight[valid]
    return out


def multipath(chips, taps_row, extra_delay):
    """Chip-rate sum over streams of every stream through its CIR."""
    depth = max(0, -min(int(t.delays.min()) for t in taps_row))
    span = max(int(t.delays.max()) for t in taps_row) + depth + 1
    out = np.zeros(chips.shape[1] + span, dtype=complex)
    for stream, taps in enumerate(taps_row):
        for delay, gain in zip(taps.delays, taps.gains):
            start = int(delay) + depth
            out[start:start + chips.shape[1]] += gain * chips[stream]
    return out, depth - extra_delay


def render_frame(chips, channel, boundary_chip, boundary_rx, rx_length):
    """Received noiseless samples of one frame, placed so that its main-path
    boundary chip lands exactly on rx sample boundary_rx."""
    out = np.zeros((channel.num_chains, rx_length), dtype=complex)
    stretch = 1.0 + channel.sco
    for chain in range(channel.num_chains):
        signal, lead = multipath(chips, channel.taps[chain], 0)
        # chip k of signal is tx chip k - lead on the main path
        # A chain delayed by more than half a sample widens its span by the whole samples
        early = max(0, int(np.ceil(-channel.frac[chain] - 0.5)))
        late = max([int(np.ceil(lag)) for taps in channel.taps[chain] for lag, _ in taps.off_grid] + [0])
        late += max(0, int(np.ceil(channel.frac[chain] - 0.5)))
        first = boundary_rx + (-lead - boundary_chip - KERNEL_HALF - early) / stretch
        last = boundary_rx + (len(signal) + late - lead - boundary_chip + KERNEL_HALF) / stretch
        start = max(0, int(np.floor(first)))
        stop = min(rx_length, int(np.ceil(last)) + 1)
        if stop <= start:
            continue
        rx_index = np.arange(start, stop)
        times = boundary_chip + (rx_index - boundary_rx) * stretch - channel.frac[chain] + lead
        out[chain, start:stop] = sample_at(signal, times, channel.pulse, channel.roll_off)

        # Paths off the chip grid
        for stream, taps in enumerate(channel.taps[chain]):
            for lag, gain in taps.off_grid:
                out[chain, start:stop] += gain * sample_at(chips[stream], times - lead - lag, channel.pulse,
                                                           channel.roll_off)
    return out


def apply_cfo(samples, cfo_hz, phase=0.0, first_index=0):
    index = np.arange(first_index, first_index + samples.shape[-1])
    return samples * np.exp(1j * (2.0 * np.pi * cfo_hz / CHIP_RATE * index + phase))


def add_noise(samples, noise_var, rng):
    noise = rng.standard_normal(samples.shape) + 1j * rng.standard_normal(samples.shape)
    return samples + noise * np.sqrt(noise_var / 2.0)


def adc(samples, scale):
    scaled = np.asarray(samples) * np.asarray(scale).reshape(-1, 1)
    real = np.clip(np.round(scaled.real), ADC_MIN, ADC_MAX).astype(np.int64)
    imag = np.clip(np.round(scaled.imag), ADC_MIN, ADC_MAX).astype(np.int64)
    return real + 1j * imag
