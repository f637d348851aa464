import copy

import numpy as np

import agc_golay
import agc_resamp
import agc_tx
from agc_config import CFO_UNIT, CHIP_RATE, SCO_UNIT

ERR_NONE = 0
ERR_NO_BOUNDARY = 1
ERR_STREAM_COUNT = 2
ERR_INPUT = 3
ERR_TRUNCATED = 4
ERR_NO_CEF = 5
ERR_PREEMPTED = 6
ERR_OVERFLOW = 7
ERR_STOPPED = 8

WARN_DELAY_SPREAD = 0
WARN_CFO_RANGE = 1
WARN_TRUNCATED = 2
WARN_CHAIN_MISSING = 3
WARN_GI_ERROR = 4
WARN_LONG_LSTF = 5

LLR_PER_BEAT = 64
PERIOD = 64                             # default L-STF period, N_L
POWER_WINDOW = 64                       # input power window of eq. 5 at every N_L


class FrameResult:
    def __init__(self):
        self.error = ERR_NONE
        self.warnings = 0
        self.det_mask = 0
        self.stf_mask = 0
        self.start = None
        self.main_tone = None
        self.boundary = None
        self.shift = 0                          # boundary on the main path after the reference chain's report
        self.tones = None                       # member locks after the start index, MAIN_TONE
        self.cfo_coarse = 0.0                   # cycle per chip
        self.cfo_fine = 0.0
        self.sco = 0.0
        self.frac_timing = None
        self.n_t = 0
        self.n_w = 0                            # FFT window and cut start, n_t less the margin
        self.cir = None
        self.cir_raw = None
        self.noise_var = None
        self.blocks = 0
        self.missed_gi = 0
        self.hard = None
        self.llr = None
        self.snr_db = None
        self.end = None
        self.block_last_sample = []
        self.boundary_tests = []                # (period index, (4 n d + |S|^2) / |S|^2) of each test
        self.block_delay = []
        self.slips = []                         # (chip after the boundary, +1 insertion or -1 deletion)
        self.last_gi_missed = False
        self.gi_error_ratio = None
        self.gi_error_blocks = np.zeros((0, 0))        # block, stream
        self.gi_gain_blocks = np.zeros((0, 0))
        self.snr_blocks = 0                     # leading blocks whose GI enters the SNR

    def warn(self, bit):
        self.warnings |= 1 << bit


# SEARCH PATH

def search_metrics(samples, seq):
    """P-NGC of eq. 5 and the raw correlation, per chain. At N_L = 32 the metric is
    doubled, so noise gives the same values as at N_L = 64."""
    xc = np.array([agc_golay.correlate(chain.astype(complex), seq) for chain in samples])
    power = np.abs(samples) ** 2
    window = np.cumsum(power, axis=1)
    window[:, POWER_WINDOW:] = window[:, POWER_WINDOW:] - window[:, :-POWER_WINDOW]
    mean_power = np.maximum(window / POWER_WINDOW, 1e-12)
    xc_power = np.abs(xc) ** 2
    pair = xc_power.copy()
    pair[:, 1:] += xc_power[:, :-1]
    gain = PERIOD / len(seq)
    return xc, xc_power, gain * pair / mean_power


class Detector:
    """Per-chain detector of the detector note: beat-wide power windows, recurrence
    counters per phase of N_L, the scan over a period with the main-tone choice (eqs. 6
    to 8), the rescan of a first check that lands beside the peak, and re-arming after a
    failed check."""

    SETTLE = 24 * 8                    # samples after a flush with low and peak forced off

    def __init__(self, cfg, xc_power, pngc, sample_power):
        self.cfg = cfg
        self.period = cfg.n_l
        self.xc_power = np.asarray(xc_power, dtype=float)
        self.pair_power = self.xc_power.copy()
        self.pair_power[1:] += self.xc_power[:-1]
        self.pngc = pngc
        self.length = len(self.xc_power)
        self.false_starts = 0
        self.recurred_failures = 0              # failed after recurring at least once
        self.metrics(np.asarray(sample_power, dtype=float))

    def metrics(self, sample_power):
        length = self.length
        beats = (length + 7) // 8
        padded_power = np.zeros(beats * 8)
        padded_power[:length] = sample_power[:length]
        padded_pair = np.zeros(beats * 8)
        padded_pair[:length] = self.pair_power
        energy = np.cumsum(padded_power.reshape(beats, 8).sum(axis=1))
        pair_sum = np.cumsum(padded_pair.reshape(beats, 8).sum(axis=1))
        window = energy.copy()
        window[8:] -= energy[:-8]
        mean_sum = pair_sum.copy()
        mean_sum[8:] -= pair_sum[:-8]
        beat_of = np.arange(length) // 8
        scaled = self.pair_power * 1024.0
        doubled = scaled * (PERIOD // self.period)
        words = self.cfg.words
        low_th = words["DET0"] & 0xFFFF
        ver_th = (words["DET0"] >> 16) & 0xFFFF
        floor = (words["DET1"] >> 16) & 0xFFFF
        self.low = doubled > low_th * window[beat_of]
        peak = (doubled > ver_th * window[beat_of]) & (scaled > floor * mean_sum[beat_of])
        self.low[:self.SETTLE] = False
        peak[:self.SETTLE] = False
        hit = peak.copy()
        hit[1:] |= peak[:-1]
        hit[:-1] |= peak[1:]
        count = np.zeros(length, dtype=np.int64)
        period = self.period
        for first in range(0, length, period):
            last = min(length, first + period)
            before = count[first - period:last - period] if first >= period else 0
            count[first:last] = np.where(hit[first:last], np.minimum(before + 1, 63), 0)
        self.count = count

    def main_tone(self, n_f):
        if n_f > 0 and self.xc_power[n_f - 1] > self.xc_power[n_f]:
            return n_f - 1
        return n_f

    def best(self, first, stop):
        """Eq. 8 choice on the largest P with low in [first, stop), or None."""
        first, stop = max(first, 0), min(stop, self.length)
        above = np.nonzero(self.low[first:stop])[0]
        if len(above) == 0:
            return None
        index = first + above[int(np.argmax(self.pair_power[first + above]))]
        return self.main_tone(int(index))

    def scan(self, beat):
        """Scan from a beat to the end of the N_L / 8-th beat after it (eq. 7)."""
        stop = 8 * beat + self.period + 8
        return self.best(8 * beat, stop), stop - 1

    def beside_peak(self, check):
        """First-check count of 2 with a larger neighbour of the checked sample."""
        left = self.xc_power[check - 1] if check > 0 else 0.0
        right = self.xc_power[check + 1] if check + 1 < self.length else 0.0
        return max(left, right) > self.xc_power[check]

    def preempt_from(self, position, accept):
        """First preemption candidate at or after position whose index the sequencer
        accepts, at accept or later: the first sample n whose counter reaches K_P, and the
        sample among n - 3 to n + 2 with the largest M, a tie going to the sample nearest
        n and then to the earlier one (units/detector.rst). Gives the candidate and n."""
        k_p = self.cfg.k_p
        position = max(position, 3)
        order = (0, -1, 1, -2, 2, -3)
        for n in position + np.nonzero(self.count[position:self.length - 2] >= k_p)[0]:
            n = int(n)
            index = n
            for offset in order[1:]:
                if self.xc_power[n + offset] > self.xc_power[index]:
                    index = n + offset
            if index >= accept:
                return index, n
        return None, None

    def verify_from(self, position, periods=None):
        """First verified main tone at or after position, and the sample of the verifying check."""
        periods = self.cfg.k_v if periods is None else periods
        position = max(position, 0)
        while True:
            # SEARCH
            above = np.nonzero(self.low[position:])[0]
            if len(above) == 0:
                return None, None
            n_m, after = self.scan((position + int(above[0])) // 8)
            first_check, rescanned, recurred = True, False, False

            # CANDIDATE
            while n_m is not None:
                check = n_m + self.period * ((after - n_m) // self.period + 1)
                if check >= self.length:
                    return None, None
                count = int(self.count[check])
                if first_check and not rescanned and count < periods + 1 and \
                        (count == 1 or (count == 2 and self.beside_peak(check))):
                    n_m, after = self.scan(check // 8)
                    rescanned = True
                    continue
                first_check = False
                if count >= periods + 1:
                    return n_m, check
                if count == 0:
                    self.false_starts += 1
                    if recurred:
                        self.recurred_failures += 1
                    beat = check // 8
                    n_m = self.best(8 * (beat + 1) - self.period, 8 * beat + 8)
                    after = 8 * beat + 7
                    first_check, rescanned, recurred = True, False, False
                    continue
                if count >= 2:
                    recurred = True
                after = check
            position = after + 1


# INPUT CONDITIONER

LANES = 8
# Input cycles from the beat of a verified sample to the frame start, with no gaps:
# conditioner 4, correlator 9, detector 11. The end is taken with the same lag.
HOLD_LAG = 24


def reports_after_boundary(period):
    """Reference reports after the boundary period that still count towards LONG_LSTF. The
    boundary mark follows the next report, and the one after that at N_L = 32."""
    return 2 if period == 32 else 1


def long_lstf(count, start, period, cfg, last):
    """LONG_LSTF of the frame sequencer: three reference reports in a row with the peak in
    periods R_L - K_V + 2 to R_L + R_X after the start index, up to report period last."""
    run = 0
    for number in range(max(cfg.r_l - cfg.k_v + 2, 1), min(cfg.r_l + cfg.r_x, last) + 1):
        index = start + period * number
        if index >= len(count):
            break
        run = run + 1 if count[index] > 0 else 0
        if run >= 3:
            return True
    return False


def main_path_shift(offsets, window):
    """Samples from the reference chain's lock to the frame's main path: the latest member
    lock 2 to W_P samples after it, or 0."""
    later = [offset for offset in offsets if 2 <= offset <= window]
    return max(later, default=0)


def dc_offsets(values, shift, held, first=0):
    """Offset ((D + 2^15) >> 16) subtracted from every beat of one rail. D leaks with
    2^shift beats, stays as it is on a held beat and restarts from zero at beat first."""
    beats = (len(values) + LANES - 1) // LANES
    padded = np.zeros(beats * LANES, dtype=np.int64)
    padded[:len(values)] = np.rint(values).astype(np.int64)
    sums = padded.reshape(beats, LANES).sum(axis=1).tolist()
    held = held.tolist()
    level = 0
    offsets = []
    for beat in range(beats):
        if beat == first:
            level = 0
        offsets.append((level + (1 << 15)) >> 16)
        if not held[beat]:
            level += (sums[beat] * (1 << 13) - level) >> shift
    return np.array(offsets, dtype=np.int64)


def shifted(result, offset):
    """A frame result with its sample indices moved by offset."""
    moved = copy.copy(result)
    for name in ("start", "main_tone", "boundary", "end"):
        if getattr(result, name) is not None:
            setattr(moved, name, getattr(result, name) + offset)
    moved.block_last_sample = [last + offset for last in result.block_last_sample]
    moved.boundary_tests = [(where + offset, value) for where, value in result.boundary_tests]
    return moved


def stage1_first_report(verified, start, period, member):
    """Index of a chain's first stage-1 report. The regression unit is cleared the cycle after
    the frame start and takes the reports of the L-STF state, so a chain that verified in the
    start cycle reports from the next period and a chain that joins later from its verifying
    report. A chain that is no member has no report and gives 0."""
    if not member or verified is None:
        return None
    return verified + period if verified // LANES == start // LANES else verified


def quiet_end(result, cfg):
    """Last report index of the quiet window after a frame: from the start index after an
    end in the L-STF, from T after a later end."""
    if result.boundary is None:
        return result.start + cfg.n_l * cfg.r_l + cfg.r_s * cfg.n_s + 128
    return result.boundary + 1 + cfg.r_s * cfg.n_s + 64


def release_sample(result, cfg):
    """Sample at which the sequencer ends a frame: the last L-STF test of a NO_BOUNDARY
    frame, the STF check of a STREAM_COUNT frame, otherwise the model's end."""
    if result.error == ERR_NO_BOUNDARY:
        return result.end - cfg.n_l
    if result.error == ERR_STREAM_COUNT:
        return result.boundary + (cfg.r_s - 3) * cfg.n_s
    return result.end


# QUADRATIC REGRESSION TIMING (EQS. 9 TO 19)

def regression_fit(reports, weights):
    """Loop-filtered three-point fit of a list of (y[-1], y[0], y[1]), in samples.
    The signs follow the regression unit: positive when the peak lies after y[0]."""
    w1, w2 = weights
    p_bar = q_bar = None
    for y_minus, y_zero, y_plus in reports:
        y_hat = [np.real(v * np.conj(y_zero)) for v in (y_minus, y_zero, y_plus)]
        p = y_hat[2] - y_hat[0]
        q = 2.0 * y_hat[1] - y_hat[0] - y_hat[2]
        if p_bar is None:
            p_bar, q_bar = p, q
        else:
            p_bar += (p - p_bar) * (256 - w1) / 256.0
            q_bar += (q - q_bar) * (256 - w2) / 256.0
    if p_bar is None or q_bar <= 0.0:
        return 0.0
    return float(np.clip(p_bar / (2.0 * q_bar), -0.5, 0.5))


STAGE_CHIP = 513                        # staged coarse SCO, chips after p_b
GRID_LAG = 64 + 2 * agc_tx.BLOCK_LEN    # first slip grid point after T_data, before n_t
BIN_BITS = 18                           # apply array output, I and Q
DELAY_CHIP = 320                        # chip of a block's residual delay after its block start
CIR_MARGIN = 6                          # precursor margin M_P ahead of n_t, lags


def register_units(cfo, sco_k):
    """Register SCO of a CFO in cycle per chip, in 2^-28 sample per sample."""
    units = int(round(cfo / CFO_UNIT))
    return max(-32768, min(32767, (units * sco_k) >> 20))


def free_slips(rate_units, beats):
    """Beats with an insertion (+1) or a deletion (-1) among the first beats of free mode
    at one register rate, the Farrow phase starting at 0."""
    mu, one = 0, 1 << 28
    slips = []
    for beat in range(beats):
        step = mu - 8 * rate_units
        if step < 0:
            slips.append((beat, 1))
            step += one
        elif step >= one:
            slips.append((beat, -1))
            step -= one
        mu = step
    return slips


def held_slips(rate, hold_drift, grid, stop):
    """Slips of held mode at the grid points below stop, as (point, +1 insertion or -1
    deletion). grid is the first point in chips after T and rate the SCO in sample per
    sample. The residual at the last chip before a point decides, and a slip moves it by
    one sample."""
    slips = []
    shift = 0
    point = grid
    while point <= stop:
        residual = hold_drift - rate * (point - 1) + shift
        if residual < -0.5:
            slips.append((point, 1))
            shift += 1
        elif residual >= 0.5:
            slips.append((point, -1))
            shift -= 1
        point += agc_tx.BLOCK_LEN
    return slips


def interpolate(samples, positions):
    return agc_resamp.spline_sample_at(samples, positions)


def register_sco(cfo, sco_k):
    """SCO as the estimator computes it from a CFO in cycle per chip, in sample per sample."""
    return register_units(cfo, sco_k) * SCO_UNIT


# CHANNEL ESTIMATION HELPERS

def eq27_variance(powers):
    if len(powers) == 0:
        return 0.0
    return np.sqrt(2.0) * float(np.median(powers)) / np.sqrt(np.log(4.0))


def denoise(taps, reference=None):
    """Two-stage universal threshold; returns the kept taps and the second-stage
    noise level. The ranks are taken over reference, lags that hold noise only, or
    over the taps themselves when it is None."""
    power = np.abs(taps) ** 2
    ranked = power if reference is None else np.abs(reference) ** 2
    count = len(ranked)
    sigma1 = eq27_variance(ranked)
    lambda1 = 2.0 * np.log(count) * sigma1
    noise = ranked[ranked <= lambda1]
    sigma2 = eq27_variance(noise) if len(noise) else sigma1
    lambda2 = 2.0 * np.log(max(len(noise), 2)) * sigma2
    return np.where(power > lambda2, taps, 0.0), sigma2


def counted_rank(indices, rank, bins=64):
    histogram = np.bincount(np.asarray(indices, dtype=np.int64), minlength=bins)
    cumulative = np.cumsum(histogram)
    return int(np.searchsorted(cumulative, rank + 1))


def power_index(power, full_scale):
    index = np.floor(np.asarray(power) / full_scale * 64.0)
    return np.clip(index, 0, 63).astype(np.int64)


def maxlog_llr(values, noise_var, bits_per_axis):
    levels, labels = agc_tx.axis_constellation(bits_per_axis)
    distance = (values[:, None] - levels[None, :]) ** 2
    out = np.zeros((len(values), bits_per_axis))
    for k in range(bits_per_axis):
        zero = labels[:, k] == 0
        out[:, k] = (np.min(distance[:, ~zero], axis=1) - np.min(distance[:, zero], axis=1))
    return out / np.maximum(noise_var, 1e-12)


def symbol_llrs(symbols, noise_var, bits_per_axis):
    llr_i = maxlog_llr(symbols.real, noise_var, bits_per_axis)
    llr_q = maxlog_llr(symbols.imag, noise_var, bits_per_axis)
    return np.concatenate([llr_i, llr_q], axis=1).reshape(-1)


class Timing:
    """Read positions of one frame in ADC samples, per chip after the boundary. Free mode
    runs without an SCO up to the staged coarse rate at STAGE_CHIP and at the coarse rate up to
    T. From T the Farrow phase is held, a residual delay takes the fine rate, and whole
    samples are slipped at the grid points."""

    def __init__(self, boundary, cef_offset, cef_len, coarse_rate):
        self.boundary = boundary
        self.cef_offset = cef_offset
        self.cef_len = cef_len
        self.coarse_rate = coarse_rate
        self.fine_rate = coarse_rate
        self.held_slips = []
        beats = (cef_offset - STAGE_CHIP) // 8
        units = int(round(coarse_rate / SCO_UNIT))
        self.slips = [(STAGE_CHIP + 8 * beat, kind) for beat, kind in free_slips(units, beats)]
        self.free_count = len(self.slips)

    def hold(self, fine_rate):
        self.fine_rate = fine_rate
        self.hold_drift = fine_rate * self.cef_len / 2

    def free_length(self):
        """Samples from the boundary to T."""
        return STAGE_CHIP + (self.cef_offset - STAGE_CHIP) * (1.0 - self.coarse_rate)

    def set_grid(self, grid_offset, stop_offset):
        """Grid from chip grid_offset after the boundary, slips at points up to stop_offset."""
        points = held_slips(self.fine_rate, self.hold_drift, grid_offset - self.cef_offset,
                            stop_offset - self.cef_offset)
        self.held_slips = [(self.cef_offset + point, kind) for point, kind in points]
        self.slips = self.slips[:self.free_count] + self.held_slips

    def shifts(self, chips):
        """Insertions minus deletions of held mode before each chip."""
        shift = np.zeros(len(chips))
        for point, kind in self.held_slips:
            shift[chips >= point] += kind
        return shift

    def positions(self, length):
        chips = np.arange(length, dtype=float)
        # The stage-1 offset is loaded at once and acts long before any STF capture, so
        # the model takes it from the boundary on.
        stage = np.ones(length, dtype=np.int64)
        stage[self.cef_offset:] = 2
        free = np.where(chips < STAGE_CHIP, chips, STAGE_CHIP + (chips - STAGE_CHIP) * (1.0 - self.coarse_rate))
        held = self.free_length() + chips - self.cef_offset - self.shifts(chips)
        return self.boundary + np.where(stage == 2, held, free), stage

    def residual(self, length):
        chips = np.arange(length, dtype=float)
        if not hasattr(self, "hold_drift"):
            return np.zeros(length)
        value = self.hold_drift - self.fine_rate * (chips - self.cef_offset) + self.shifts(chips)
        return np.where(chips >= self.cef_offset, value, 0.0)


def decide(symbols, bits_per_axis):
    """Nearest constellation point on each axis."""
    levels, _ = agc_tx.axis_constellation(bits_per_axis)

    def axis(values):
        return levels[np.argmin(np.abs(values[..., None] - levels), axis=-1)]
    return axis(symbols.real) + 1j * axis(symbols.imag)


EDGE_FIRST = 205                        # lowest |k| of the band-edge bins
ROLL_OFF = 0.2                          # excess bandwidth of the stated overall pulse
TRACK_LATENCY = 8                       # blocks from a block's decisions to the weights they change
TRACK_STEP = 0.5
TRACK_EVERY = 2                         # blocks 0, 2, 4, ... of a frame update the phase
# Starting-phase correction of the tracker, fitted by start_phase.py
START_OFFSET = 0.0037
START_BIAS = 0.0403
START_RATE_CHIPS = 205
FOLD_FLOOR = 1.0 / 64.0                 # least |1 + R exp(j theta_0)|^2 taken when dividing by it


def fold_ratio(bins, roll_off=ROLL_OFF, length=512):
    """R(k) = P(1 - |f|) / P(|f|) of the raised cosine at signed bins of a transform."""
    magnitude = np.abs(bins) / float(length)
    low = (1.0 - roll_off) / 2.0

    def spectrum(freq):
        edge = 0.5 * (1.0 + np.cos(np.pi / roll_off * (freq - low)))
        return np.where(freq <= low, 1.0, np.where(freq <= 1.0 - low, edge, 0.0))
    return spectrum(1.0 - magnitude) / spectrum(magnitude)


def table_ratio(bins, table):
    """R(k) from a loaded fold-ratio table, entry i at |k| = EDGE_FIRST + i in UQ1.15."""
    index = np.abs(bins).astype(int) - EDGE_FIRST
    return np.asarray(table, dtype=float)[index] / 32768.0


def weighted_mmse(channel, variance):
    """MMSE weights (bin, stream, chain) with a noise variance per bin and chain,
    (H^H S^-1 H + I)^-1 H^H S^-1 with S = diag(variance)."""
    adjoint = np.conj(np.transpose(channel / variance[:, :, None], (0, 2, 1)))
    identity = np.eye(channel.shape[2])[None]
    return np.linalg.solve(adjoint @ channel + identity, adjoint)


class Tracker:
    """Channel of the band-edge bins at each block's sampling phase. With every path into a
    chain on the chip grid of its main path, the CEF measures H_0 = A (1 + R e(psi)) and a
    block at residual delay r sees A (1 + R e(psi + r)), e(x) = exp(j 2 pi sgn(k) x), where
    psi is the chain's sampling phase at the CEF. psi starts from the corrected held
    interpolator phase and is refined from the remodulated decisions of every second block."""

    def __init__(self, h, phase, latency=TRACK_LATENCY, step=TRACK_STEP, table=None,
                 every=TRACK_EVERY):
        signed = np.fft.fftfreq(len(h), 1.0 / len(h))
        self.edge = np.abs(signed) >= EDGE_FIRST
        self.side = np.where(signed[self.edge] > 0, 1.0, -1.0)
        if table is None:
            self.ratio = fold_ratio(signed[self.edge])[:, None]
        else:
            self.ratio = table_ratio(signed[self.edge], table)[:, None]
        self.h0 = h[self.edge]
        self.phase = np.asarray(phase, dtype=float).copy()
        self.history = {-1: self.phase.copy()}
        self.latency = latency
        self.step = step
        self.every = every

    def turn(self, phase):
        return np.exp(2j * np.pi * self.side[:, None] * phase[None, :])

    def inverse_start(self, phase):
        start = 1.0 + self.ratio * self.turn(phase)
        return np.conj(start) / np.maximum(np.abs(start) ** 2, FOLD_FLOOR)

    def factor(self, phase, delay):
        """q = (1 + R e(psi + r)) / (1 + R e(psi)) per edge bin and chain."""
        return (1.0 + self.ratio * self.turn(phase + delay)) * self.inverse_start(phase)

    def held(self, block):
        """Chain phase that the weights of a block use."""
        known = max([b for b in self.history if b <= block - self.latency], default=-1)
        return self.history[known]

    def channel(self, block, delay):
        return self.h0 * self.factor(self.held(block), delay)[:, :, None]

    def drift_power(self, phase, drift):
        """v_c(k), the change of the band-edge channel across a block of drift r samples
        taken as noise: |q(d - r/2) - q(d + r/2)|^2 / 12 sum_s |H_0|^2, which does not
        depend on d."""
        gain = np.abs(self.ratio * self.inverse_start(np.asarray(phase, dtype=float))) ** 2
        return np.sin(np.pi * drift) ** 2 / 3.0 * gain * np.sum(np.abs(self.h0) ** 2, axis=2)

    def update(self, block, delay, spectrum, decided):
        """spectrum (bin, chain) is the block's delay-corrected input, decided (bin, stream)
        the remodulated decisions. Only every `every`-th block updates, because the RTL
        needs more than one block period from a block's first decision to its step."""
        if block % self.every:
            return
        model = np.einsum("kcs,ks->kc", self.h0, decided[self.edge])
        error = spectrum[self.edge] - self.factor(self.phase, delay) * model
        inverse = self.inverse_start(self.phase)
        slope = (2j * np.pi * self.side[:, None] * self.ratio * self.turn(self.phase)
                 * (np.exp(2j * np.pi * self.side * delay)[:, None] - 1.0) * inverse ** 2 * model)
        # The model's own power in the denominator damps the step of a block near d = 0,
        # whose bins say little about psi.
        weight = np.sum(np.abs(slope) ** 2, axis=0) + np.sum(np.abs(model) ** 2, axis=0)
        change = np.real(np.sum(np.conj(slope) * error, axis=0)) / np.maximum(weight, 1e-30)
        self.phase = self.phase + self.step * change
        self.history[block] = self.phase.copy()


class Receiver:
    def __init__(self, cfg, num_chains, num_streams, regression=True, phase_gain=None,
                 use_fine=True, gi_threshold=0.5, schedule=None, delay_correction=True,
                 margin=CIR_MARGIN, noise_rank="cut", tracking=True,
                 track_latency=TRACK_LATENCY, track_step=TRACK_STEP, align_copies="full",
                 start_correction=True, conditioner=True, dc_first=0, fold_table=None,
                 fold_schedule=None, drift_noise=True):
        self.cfg = cfg
        self.base_cfg = cfg
        self.schedule = schedule or []
        self.num_chains = num_chains
        self.num_streams = num_streams
        self.large = num_streams > 2
        self.golay = cfg.golay_set()
        self.regression = regression
        self.phase_gain = phase_gain
        self.use_fine = use_fine
        self.gi_threshold = gi_threshold
        self.delay_correction = delay_correction
        self.margin = margin
        self.noise_rank = noise_rank
        self.tracking = tracking
        self.track_latency = track_latency
        self.track_step = track_step
        self.align_copies = align_copies
        self.start_correction = start_correction
        self.conditioner = conditioner
        self.dc_first = dc_first
        self.fold_table = fold_table            # None is the raised cosine of the reset table
        self.base_fold_table = fold_table
        self.fold_schedule = fold_schedule or []  # (sample, table) of every later copy
        self.drift_noise = drift_noise          # band-edge channel change across a block as noise
        self.fixed_holds = []                   # holds of frames that other searches found

    # WHOLE STREAM
    def run(self, samples, valid_length=None, max_frames=None, start=PERIOD):
        samples = np.asarray(samples)
        if start < self.dc_first < samples.shape[1]:
            return self.run_reset(samples, valid_length, max_frames, start)
        self.valid_length = samples.shape[1] if valid_length is None else valid_length
        self.samples = samples
        self.searches = {}
        self.start_conditioner(samples)
        frames = []
        position = start
        self.quiet = -1
        found = self.verify_all(start)
        while found is not None and (max_frames is None or len(frames) < max_frames):
            found = self.hold_from(found, position)
            result = self.frame(self.samples, found)
            frames.append(result)
            if result.end is None:
                break
            following = None
            if result.boundary is not None and self.cfg.k_p > 0:
                # The default S1 word correlates with S_L every 64 samples, so the model
                # looks for a preempting preamble only from the CEF on.
                cef_start = result.boundary + 1 + self.cfg.r_s * self.cfg.n_s
                following = self.preempt_all(cef_start)
            # The new frame starts on the candidate, its chain's lock, and every chain's
            # reports follow its own candidate.
            if following is not None and min(t for _, t in following if t is not None) < result.end:
                self.preempt(result, min(t for _, t in following if t is not None))
                found = [(index, index) for index, _ in following]
            else:
                self.release(result)
                position = result.end
                self.quiet = quiet_end(result, self.cfg)
                found = self.verify_quiet(result.end, self.quiet)
        return frames

    # INPUT CONDITIONER
    def start_conditioner(self, samples):
        self.raw = samples
        self.holds = []
        if self.conditioner:
            self.condition()

    def condition(self):
        """Samples as the conditioner gives them under the DC holds so far, and a new search."""
        raw = self.raw
        beats = (raw.shape[1] + LANES - 1) // LANES
        first = self.dc_first // LANES
        held = np.zeros(beats, dtype=bool)
        for begin, end in self.holds + self.fixed_holds:
            stop = beats if end is None else min(end, beats)
            # A reset ends the frame and clears the estimate
            if begin < first:
                stop = min(stop, first)
            held[max(begin, 0):max(stop, 0)] = True
        shift = self.base_cfg.dc_shift
        out = np.zeros(raw.shape, dtype=complex)
        for chain in range(raw.shape[0]):
            for part, unit in ((raw[chain].real, 1.0), (raw[chain].imag, 1j)):
                offsets = np.repeat(dc_offsets(part, shift, held, first), LANES)[:len(part)]
                out[chain] += unit * (part - offsets)
        self.samples = out
        self.searches = {}

    def hold_from(self, found, position):
        """Holds the estimate from the start of the frame on found, unless a preempted frame
        already holds it. The other chains are searched again on the held samples."""
        if not self.conditioner or (self.holds and self.holds[-1][1] is None):
            return found
        start = min(t for _, t in found if t is not None)
        self.holds.append((start // LANES + HOLD_LAG, None))
        self.condition()
        again = self.verify_quiet(position, self.quiet)
        if again is None or min(t for _, t in again if t is not None) != start:
            raise ValueError("the held estimate moved the verification at %d" % start)
        return again

    # QUIET WINDOW
    def verify_quiet(self, position, last):
        """verify_all with the quiet window after a frame: a verification whose report index
        lies at or before last is dropped, and its chain re-arms from the next sample."""
        for begin, cfg in self.segments(position):
            found = []
            for detector in self.search(cfg)[1]:
                n_m, when = detector.verify_from(begin)
                while when is not None and when <= last:
                    n_m, when = detector.verify_from(when + 1)
                found.append((n_m, when))
            if not all(t is None for _, t in found):
                return found
        return None

    def run_reset(self, samples, valid_length, max_frames, start):
        """Frames found before a reset at sample dc_first, and the frames that a receiver
        started afresh on the first sample after it finds, because the reset clears the
        estimate, the detectors and the sequencer. The later ones come first in the list,
        so that a frame found again after the reset is matched to the one the RTL receives."""
        first = self.dc_first
        beat = first // LANES
        self.dc_first = 0
        before = [frame for frame in self.run(samples, valid_length, max_frames, start)
                  if frame.start is not None and frame.start < first]
        holds = [(begin, beat if end is None else min(end, beat)) for begin, end in self.holds if begin < beat]

        after = copy.copy(self)
        after.fixed_holds = [(begin - beat, None if end is None else end - beat)
                             for begin, end in self.fixed_holds if begin >= beat]
        after.schedule = [(begin - first, cfg) for begin, cfg in self.schedule if begin >= first]
        after.fold_schedule = [(begin - first, table) for begin, table in self.fold_schedule if begin >= first]
        after.cfg = self.base_cfg
        after.golay = self.base_cfg.golay_set()
        valid = None if valid_length is None else valid_length - first
        frames = [shifted(frame, first) for frame in after.run(samples[:, first:], valid, max_frames, 0)]
        self.holds = holds + [(begin + beat, None if end is None else end + beat) for begin, end in after.holds]
        self.dc_first = first
        return frames + before

    def release(self, result):
        if not self.conditioner or not self.holds or self.holds[-1][1] is not None:
            return
        self.holds[-1] = (self.holds[-1][0], release_sample(result, self.cfg) // LANES + HOLD_LAG)
        self.condition()

    def search(self, cfg):
        """Search correlation and detectors of one configuration."""
        key = (cfg.words["GOLAY_L"], cfg.n_l, cfg.words["DET0"], cfg.words["DET1"])
        if key not in self.searches:
            xc, xc_power, pngc = search_metrics(self.samples, cfg.golay_set().l_stf)
            power = np.abs(self.samples) ** 2
            detectors = [Detector(cfg, xc_power[c], pngc[c], power[c]) for c in range(self.num_chains)]
            self.searches[key] = (xc, detectors)
        return self.searches[key]

    def segments(self, position):
        """The configuration in force at position, then each scheduled one from the point
        where it takes over, as (begin, cfg) pairs, because a new S_L or N_L reloads the
        search correlator."""
        segments = [(position, self.base_cfg)]
        for begin, scheduled in self.schedule:
            if begin <= position:
                segments = [(position, scheduled)]
            else:
                segments.append((begin, scheduled))
        return segments

    def verify_all(self, position, periods=None):
        """Searches with the configuration in force at position, then with each scheduled
        configuration from the point where it takes over, because a new S_L or N_L
        reloads the search correlator."""
        for begin, cfg in self.segments(position):
            found = [d.verify_from(begin, periods) for d in self.search(cfg)[1]]
            if not all(t is None for _, t in found):
                return found
        return None

    def preempt_all(self, cef_start):
        """Each chain's first preemption candidate from the CEF on, taken when its index
        lies at least 64 samples past the CEF start (units/frame_seq.rst), with the
        configuration in force there and then with each scheduled one from the point where
        it takes over, as verify_all. The chain whose counter reaches K_P first preempts."""
        for begin, cfg in self.segments(cef_start):
            found = [d.preempt_from(begin, cef_start + PERIOD) for d in self.search(cfg)[1]]
            if not all(t is None for _, t in found):
                return found
        return None

    def preempt(self, result, abort_at):
        result.error = ERR_PREEMPTED
        result.end = abort_at
        complete = [b for b, last in enumerate(result.block_last_sample) if last < abort_at]
        keep = len(complete)
        per_block = agc_tx.DATA_LEN * 2 * self.cfg.bits_per_axis
        result.blocks = keep
        if result.hard is not None:
            result.hard = result.hard[:, :keep * per_block]
            result.llr = result.llr[:, :keep * per_block]
        result.warnings &= ~(1 << WARN_TRUNCATED)

    # ONE FRAME
    def frame(self, samples, found):
        result = FrameResult()
        # The sequencer sees verifications a beat at a time, and of chains that verify in the
        # same beat the lowest-numbered one is the reference
        first = int(np.argmin([t // LANES if t is not None else np.inf for _, t in found]))
        n_m, start = found[first]
        for begin, scheduled in self.schedule:
            if begin <= n_m:
                self.cfg = scheduled
        cfg = self.cfg
        # The frame keeps the table that was active at its start, the verification on which
        # the sequencer starts it
        self.fold_table = self.base_fold_table
        for begin, table in self.fold_schedule:
            if begin < start:
                self.fold_table = table
        period = cfg.n_l
        self.golay = cfg.golay_set()
        xc = self.search(cfg)[0]
        result.start = start
        result.main_tone = n_m
        length = samples.shape[1]

        # L-STF PERIODS AND BOUNDARY (EQS. 20, 22)
        # A chain can count its first hit a period later than the reference, so its tone is
        # taken modulo the period. It joins if it verifies before the L-STF timeout.
        main_tones = []
        timeout = start + period * (cfg.r_l + cfg.r_x)
        for chain in range(self.num_chains):
            tone, when = found[chain]
            if tone is not None and when is not None and when <= timeout:
                main_tones.append(n_m + (tone - n_m + period // 2) % period - period // 2)
                result.det_mask |= 1 << chain
            else:
                main_tones.append(n_m)
        accumulated = 0.0 + 0.0j
        boundary = None
        # Periods are counted from the start index, which lies K_V periods after the main tone
        last_number = (start - n_m) // period + cfg.r_l + cfg.r_x
        terms = 0
        periods = 0
        for number in range(1, last_number + 1):
            product = 0.0 + 0.0j
            added = 0
            for chain in range(self.num_chains):
                if not result.det_mask >> chain & 1:
                    continue
                index = main_tones[chain] + period * number
                if index >= length:
                    break
                # A chain reports from its verification on, and its AC needs two reports
                if found[chain][1] is None or index - period < found[chain][1]:
                    continue
                product += np.conj(xc[chain, index - period]) * xc[chain, index]
                added += 1
            # A period without the L-STF gives a small AC of random sign, so the inverted one
            # must also reach a quarter of the mean AC per period along the running sum.
            # A rejected one leaves the search running.
            dot = np.real(product * np.conj(accumulated))
            if terms and added and abs(accumulated) > 0:
                result.boundary_tests.append((n_m + period * number,
                                              4.0 * periods * dot / abs(accumulated) ** 2 + 1.0))
            if terms and added and 4.0 * periods * dot + abs(accumulated) ** 2 < 0:
                boundary = n_m + period * number
                break
            accumulated += product
            terms += added
            periods += 1 if added else 0
        offset = (start - n_m) // period
        last_report = cfg.r_l + cfg.r_x
        if boundary is not None:
            last_report = (boundary - n_m) // period - offset + reports_after_boundary(period)
        if long_lstf(self.search(cfg)[1][first].count, start, period, cfg, last_report):
            result.warn(WARN_LONG_LSTF)
        if boundary is None:
            result.error = ERR_NO_BOUNDARY
            result.end = n_m + period * (last_number + 1)
            return result
        if result.det_mask != (1 << self.num_chains) - 1:
            result.warn(WARN_CHAIN_MISSING)

        # MAIN PATH
        # A reference chain that locked on a precursor lies ahead of the members locked on
        # the main path, so the frame's timing follows the latest member lock in the
        # precursor window. The reference chain's report stays the stage-1 limit, and
        # every chain's STF peaks stay at its own lock.
        tones = np.array([tone - n_m for tone in main_tones])
        result.tones = tones
        members = [tones[chain] for chain in range(self.num_chains) if result.det_mask >> chain & 1]
        shift = main_path_shift(members, cfg.w_p)
        reference_boundary = boundary
        boundary += shift
        result.shift = shift
        result.boundary = boundary
        coarse = np.angle(accumulated) / (2.0 * np.pi * period)
        result.cfo_coarse = coarse
        if abs(coarse) > cfg.cfo_limit:
            result.warn(WARN_CFO_RANGE)

        # STAGE-1 FRACTIONAL TIMING
        frac = np.zeros(self.num_chains)
        if self.regression:
            for chain in range(self.num_chains):
                reports = []
                first_report = stage1_first_report(found[chain][1], start, period, result.det_mask >> chain & 1)
                for number in range((reference_boundary + period // 2 - main_tones[chain]) // period + 1):
                    index = main_tones[chain] + period * number
                    if first_report is None or index < first_report:
                        continue
                    reports.append((xc[chain, index - 1], xc[chain, index], xc[chain, index + 1]))
                frac[chain] = regression_fit(reports, cfg.timing_weights)
        result.frac_timing = frac.copy()
        stage1 = frac.copy()

        # CORRECTED STREAM
        layout = agc_tx.FrameLayout(cfg, self.num_streams)
        cef_offset = layout.cef - layout.boundary
        frame_len = layout.end - layout.boundary + agc_tx.GI_LEN
        timing = Timing(boundary, cef_offset, layout.cef_len, register_sco(coarse, cfg.sco_k))
        corrected = self.correct(samples, timing, coarse, coarse, cef_offset + cfg.n_s + 8, frac, frac)

        # STF PEAKS AND FINE CFO
        stf_product = 0.0 + 0.0j
        stf_power = np.zeros(self.num_chains)
        n_s = cfg.n_s
        for chain in range(self.num_chains):
            stream = chain
            xs = agc_golay.correlate(corrected[chain, :cef_offset + n_s], self.golay.stf[stream].astype(float))
            lock = tones[chain] - shift
            peaks = np.array([xs[n_s * p + lock] for p in range(1, cfg.r_s + 1)])
            if self.regression:
                reports = [(xs[n_s * p + lock - 1], xs[n_s * p + lock], xs[n_s * p + lock + 1])
                           for p in range(4, cfg.r_s - 2)]
                frac[chain] += regression_fit(reports, cfg.timing_weights)
            segment = corrected[chain, 1:cfg.r_s * n_s + 1]
            mean_power = max(np.mean(np.abs(segment) ** 2), 1e-12)
            stf_power[chain] = np.mean(np.abs(peaks[cfg.r_s - 11:cfg.r_s - 3]) ** 2)
            # Main-tone power over N_S^2 against the mean input power, SYNC0[15:0] in UQ4.12
            metric = stf_power[chain] / (n_s * n_s * mean_power)
            if metric > cfg.stf_peak_threshold / 256.0:
                result.stf_mask |= 1 << chain
            for p in range(4, cfg.r_s - 3):
                stf_product += np.conj(peaks[p - 1]) * peaks[p]
        fine = coarse + np.angle(stf_product) / (2.0 * np.pi * n_s)
        result.cfo_fine = fine
        # A stream-count abort comes before the stage-2 load, so stage 1 stays in force
        if result.stf_mask != (1 << self.num_chains) - 1:
            result.error = ERR_STREAM_COUNT
            result.end = boundary + cef_offset
            return result
        result.frac_timing = frac.copy()
        frac_held = frac.copy() if self.use_fine else stage1
        fine_used = fine if self.use_fine else coarse
        timing.hold(register_sco(fine_used, cfg.sco_k))
        data_offset = layout.data - layout.boundary
        corrected = self.correct(samples, timing, coarse, fine_used, data_offset + 2 * cfg.n_c, stage1,
                                 frac_held)
        result.sco = fine * CHIP_RATE / cfg.carrier_hz

        # CEF CHANNEL ESTIMATE
        n_c = cfg.n_c
        margin = self.margin
        self.cef_phase = np.mod(self.positions[cef_offset] + frac_held - timing.hold_drift, 1.0)
        lags = np.arange(-cfg.w_p - margin, n_c - cfg.w_p - margin)
        cir = np.zeros((self.num_chains, self.num_streams, len(lags)), dtype=complex)
        copies = 2 if self.large else 1
        scale = 8.0 * n_c * copies
        for chain in range(self.num_chains):
            for pair_index in range(2):
                ga, gb = self.golay.cef if pair_index == 0 else self.golay.mate
                xa = agc_golay.correlate(corrected[chain], ga.astype(float))
                xb = agc_golay.correlate(corrected[chain], gb.astype(float))
                estimates = [agc_golay.cef_combine(xa, xb, cef_offset + copy * 10 * n_c, n_c, lags)
                             for copy in range(copies)]
                if self.large and self.align_copies != "none":
                    estimates = [self.align_copy(estimate, chain, cef_offset + copy * 10 * n_c + 5 * n_c,
                                                 cef_offset + 10 * n_c, lags) for copy, estimate in enumerate(estimates)]
                if self.large:
                    cir[chain, pair_index] = (estimates[0] + estimates[1]) / scale
                    cir[chain, pair_index + 2] = (estimates[0] - estimates[1]) / scale
                else:
                    cir[chain, pair_index] = estimates[0] / scale
        result.cir_raw = cir
        zero = cfg.w_p + margin
        # A chain's resampler keeps the frame's whole-sample alignment and applies only the
        # chain's own fraction, so its path lies at the lag of its own lock
        own_lag = [int(tones[chain]) - shift for chain in range(self.num_chains)]
        main_power = np.zeros(self.num_chains)
        for chain in range(self.num_chains):
            diagonal = np.abs(cir[chain, chain]) ** 2
            main_power[chain] = diagonal[zero]
            if 0 <= zero + own_lag[chain] < len(lags):
                main_power[chain] = max(main_power[chain], diagonal[zero + own_lag[chain]])
        for chain in range(self.num_chains):
            if main_power[chain] < cfg.cef_power_ratio * stf_power[chain] / n_s ** 2:
                result.error = ERR_NO_CEF
                result.end = boundary + cef_offset + layout.cef_len
                return result

        # PRECURSOR SEARCH AND JOINT TIMING (EQS. 24, 25)
        n_t = 0
        for stream in range(self.num_streams):
            diagonal = np.abs(cir[stream, stream]) ** 2
            main = main_power[stream]
            n_t = min(n_t, max(own_lag[stream], -cfg.w_p))
            for lag in range(-cfg.w_p, -1):
                if diagonal[zero + lag] * cfg.precursor_ratio > main:
                    n_t = min(n_t, lag)
                    break
        result.n_t = n_t
        n_w = n_t - margin
        result.n_w = n_w
        cut = slice(zero + n_w, zero + n_w + cfg.l_cir)
        outside = np.ones(len(lags), dtype=bool)
        outside[cut] = False
        for chain in range(self.num_chains):
            main = main_power[chain]
            if np.any(np.abs(cir[chain][:, outside]) ** 2 > cfg.delay_spread_ratio * main):
                result.warn(WARN_DELAY_SPREAD)

        # NOISE VARIANCE OUTSIDE THE CUT, THEN DENOISING
        noise_var = np.array([np.mean(np.abs(cir[chain][:, outside]) ** 2) * scale
                              if np.any(outside) else 0.0 for chain in range(self.num_chains)])
        taps = cir[:, :, cut].copy()
        for chain in range(self.num_chains):
            for stream in range(self.num_streams):
                reference = cir[chain, stream, outside] if self.noise_rank == "outside" else None
                taps[chain, stream], _ = denoise(taps[chain, stream], reference)
        result.cir = taps
        result.noise_var = noise_var

        # DATA BLOCKS FROM THE SLIP GRID ON
        timing.set_grid(data_offset + GRID_LAG + n_w, layout.end - layout.boundary)
        result.slips = timing.slips
        corrected = self.correct(samples, timing, coarse, fine_used, frame_len + 2 * 256, stage1, frac_held)
        held_phase = np.mod(self.positions[cef_offset] + frac_held - timing.hold_drift, 1.0)
        if self.start_correction:
            held_phase = np.mod(held_phase + START_OFFSET + START_BIAS * np.sin(2.0 * np.pi * frac_held)
                                - START_RATE_CHIPS * timing.fine_rate, 1.0)
        result.psi = held_phase
        self.block_drift = agc_tx.BLOCK_LEN * timing.fine_rate
        self.equalize(result, corrected, layout, taps, noise_var, held_phase)
        result.end = boundary + layout.end - layout.boundary
        return result

    def align_copy(self, estimate, chain, centre, reference, lags):
        """One copy of the large CEF moved to the sampling phase of the CEF's centre: its
        residual delay removed as a linear phase and its folded band edge turned back. The
        option "filter" is the RTL's form, a cyclic filter of 17 rounded taps over the lags
        of the precursor search and every possible cut, with R from the loaded table."""
        length = len(estimate)
        delay = self.residual[centre] - self.residual[reference]
        bins = np.fft.fftfreq(length, 1.0 / length)
        side = np.where(bins > 0, 1.0, -1.0)
        if self.align_copies == "filter":
            return self.align_filter(estimate, self.align_taps(length, self.cef_phase[chain], delay))
        # lag lags[0] is position 0 of the transform
        spectrum = np.fft.fft(estimate) * np.exp(2j * np.pi * bins * lags[0] / length)
        spectrum = spectrum * np.exp(2j * np.pi * bins * delay / length)
        if self.align_copies == "full":
            ratio = fold_ratio(bins, length=length)
            phase = self.cef_phase[chain]
            moved = 1.0 + ratio * np.exp(2j * np.pi * side * (phase + delay))
            spectrum = spectrum * ((1.0 + ratio * np.exp(2j * np.pi * side * phase))
                                   * np.conj(moved) / np.maximum(np.abs(moved) ** 2, FOLD_FLOOR))
        return np.fft.ifft(spectrum * np.exp(-2j * np.pi * bins * lags[0] / length))

    ALIGN_HALF = 8                      # taps -8 .. 8
    ALIGN_TAP_BITS = 12                 # taps rounded to 2^-12
    ALIGN_WIDE_MAX = 2047               # taps -1 and 1 less the unit tap, kept in 12 bits
    ALIGN_NARROW_MAX = 511              # the other taps, 10 bits
    ALIGN_NYQUIST_MAX = 31              # Nyquist part, 6 bits
    ALIGN_SHIFT = 8                     # data LSBs below the filter's products

    def align_taps(self, length, phase, delay):
        """Taps -8 .. 8 of the copy's correction, R(m) taken from the table at
        |k| = 512 |m_s| / N_C and zero below the table. Each tap less the unit centre tap is
        saturated to the width the generator keeps it in, and every imaginary part is that of
        tap 1 with the sign of (-1)^(k + 1)."""
        bins = np.fft.fftfreq(length, 1.0 / length)
        side = np.where(bins > 0, 1.0, -1.0)
        if self.fold_table is None:
            table = [np.floor(value * 32768.0 + 0.5)
                     for value in fold_ratio(np.arange(EDGE_FIRST, 257))]
        else:
            table = self.fold_table
        index = (np.abs(bins) * 512 // length).astype(int)
        ratio = np.where(index >= EDGE_FIRST, table_ratio(np.maximum(index, EDGE_FIRST), table), 0.0)
        moved = 1.0 + ratio * np.exp(2j * np.pi * side * (phase + delay))
        response = (np.exp(2j * np.pi * bins * delay / length)
                    * (1.0 + ratio * np.exp(2j * np.pi * side * phase))
                    * np.conj(moved) / np.maximum(np.abs(moved) ** 2, FOLD_FLOOR))
        offsets = np.arange(-self.ALIGN_HALF, self.ALIGN_HALF + 1)
        taps = np.fft.ifft(response)[offsets]
        scale = 2.0 ** self.ALIGN_TAP_BITS
        unit = np.where(offsets == 0, scale, 0.0)
        limit = np.where(np.abs(offsets) == 1, self.ALIGN_WIDE_MAX, self.ALIGN_NARROW_MAX)
        real = np.clip(np.floor(taps.real * scale + 0.5) - unit, -limit - 1, limit) + unit
        nyquist = np.clip(np.floor(taps[self.ALIGN_HALF + 1].imag * scale + 0.5),
                          -self.ALIGN_NYQUIST_MAX - 1, self.ALIGN_NYQUIST_MAX)
        imag = np.where(offsets % 2 == 1, nyquist, -nyquist)
        return (real + 1j * imag) / scale

    def align_filter(self, estimate, taps):
        """A'(p) = A(p) + sum_k (g(k) - d(k)) A((p - k) mod N_C) at the positions of the search
        and cut window, position p at lag p - W_P - M_P, with d the unit tap and the lags taken
        without their ALIGN_SHIFT low bits. The other positions keep the capture."""
        window = self.cfg.w_p + self.margin + self.cfg.l_cir
        offsets = np.arange(-self.ALIGN_HALF, self.ALIGN_HALF + 1)
        correction = taps - np.where(offsets == 0, 1.0, 0.0)
        step = 2.0 ** self.ALIGN_SHIFT
        coarse = step * (np.floor(estimate.real / step) + 1j * np.floor(estimate.imag / step))
        aligned = estimate.astype(complex)
        for position in range(window):
            source = (position - offsets) % len(estimate)
            aligned[position] = estimate[position] + np.sum(correction * coarse[source])
        return aligned

    def correct(self, samples, timing, coarse, fine, length, frac_stage1, frac_held):
        """Derotated, resampled copy of the first length chips of the frame in transmitter
        chip time, index 0 at the boundary chip. The NCO runs in ADC time ahead of the
        interpolator, so the samples are derotated first."""
        positions, stage = timing.positions(length)
        n_cef = timing.boundary + timing.free_length()
        index = np.arange(samples.shape[1], dtype=float)
        phase = 2.0 * np.pi * np.where(index < n_cef, coarse * index, coarse * n_cef + fine * (index - n_cef))
        rotation = np.exp(-1j * phase)
        out = np.zeros((self.num_chains, length), dtype=complex)
        for chain in range(self.num_chains):
            offset = np.choose(stage, [0.0, frac_stage1[chain], frac_held[chain]])
            out[chain] = interpolate(samples[chain] * rotation, positions + offset)
        self.positions = positions
        self.residual = timing.residual(length)
        return out

    def equalize(self, result, corrected, layout, taps, noise_var, frac):
        cfg = self.cfg
        fft_len = agc_tx.BLOCK_LEN
        response = np.fft.fft(taps, n=fft_len, axis=2)                  # chain, stream, bin
        h = np.transpose(response, (2, 0, 1))                           # bin, chain, stream
        sigma2 = float(np.mean(noise_var))
        identity = np.eye(self.num_streams)[None]

        def mmse(channel):
            gram = np.conj(np.transpose(channel, (0, 2, 1))) @ channel
            return np.linalg.solve(gram + sigma2 * identity, np.conj(np.transpose(channel, (0, 2, 1))))

        weights = mmse(h)                                               # bin, stream, chain
        beta = np.real(np.mean(np.einsum("ksc,kct->kst", weights, h), axis=0)).diagonal()
        gi = self.golay.gi.astype(float)
        data_offset = layout.data - layout.boundary
        signed_bins = np.fft.fftfreq(fft_len, 1.0 / fft_len)
        tracker = None
        if self.tracking:
            tracker = Tracker(h, frac, self.track_latency, self.track_step, self.fold_table)
        theta = np.zeros(self.num_streams)
        error_var = (1.0 - beta) / beta
        bits_per_axis = cfg.bits_per_axis
        hard, llrs, gi_errors, gi_gains = [], [], [], []
        missed_run = 0
        self.phase_shift = cfg.phase_gain if self.phase_gain is None else self.phase_gain
        result.block_last_sample = []
        for block in range(cfg.n_b):
            start = data_offset + agc_tx.GI_LEN + fft_len * block + result.n_w
            last_sample = self.positions[start + fft_len - 1]
            if last_sample >= self.valid_length:
                result.error = ERR_TRUNCATED
                break
            result.block_last_sample.append(last_sample)
            window = corrected[:, start:start + fft_len]
            spectrum = np.fft.fft(window, axis=1).T                     # bin, chain
            delay = self.residual[data_offset + DELAY_CHIP + fft_len * block]
            result.block_delay.append(delay)
            block_weights = weights
            if tracker is not None:
                block_weights = weights.copy()
                edge = tracker.edge
                channel = tracker.channel(block, delay)
                if self.drift_noise:
                    spread = tracker.drift_power(tracker.held(block), self.block_drift)
                    block_weights[edge] = weighted_mmse(channel, sigma2 + spread)
                else:
                    block_weights[edge] = mmse(channel)
            estimate = np.einsum("ksc,kc->ks", block_weights, spectrum)
            # The apply array saturates every bin to 18 bits at X = 2^10 W Y
            limit = float(1 << (BIN_BITS - 1))
            estimate = (np.clip(estimate.real * 1024.0, -limit, limit - 1.0) +
                        1j * np.clip(estimate.imag * 1024.0, -limit, limit - 1.0)) / 1024.0
            if self.delay_correction:
                estimate = estimate * np.exp(2j * np.pi * signed_bins * delay / fft_len)[:, None]
            symbols = np.fft.ifft(estimate.T, axis=1) / beta[:, None]
            symbols = symbols * np.exp(-1j * theta)[:, None]
            data = symbols[:, :agc_tx.DATA_LEN]
            block_llr = np.array([symbol_llrs(data[s], error_var[s], bits_per_axis)
                                  for s in range(self.num_streams)])
            llrs.append(block_llr)
            hard.append((block_llr < 0).astype(np.int64))
            result.blocks = block + 1

            # GI PHASE AND NOISE
            guard = symbols[:, agc_tx.DATA_LEN:] * np.exp(1j * theta)[:, None]
            gain = guard @ gi / len(gi)
            found = np.abs(gain) >= self.gi_threshold
            gi_gains.append(np.abs(gain))
            result.last_gi_missed = not np.all(found)
            if result.last_gi_missed:
                result.missed_gi += 1
                missed_run += 1
            else:
                missed_run = 0
            step = np.angle(gain * np.exp(-1j * theta)) / 2.0 ** self.phase_shift
            theta = theta + step
            if tracker is not None:
                decided = np.concatenate([decide(data, bits_per_axis),
                                          np.tile(gi, (self.num_streams, 1))], axis=1)
                rotation = np.exp(2j * np.pi * signed_bins * delay / fft_len)
                tracker.update(block, delay, spectrum * rotation[:, None],
                               np.fft.fft(decided, axis=1).T * np.exp(1j * np.angle(gain))[None, :])
            error_var = np.maximum(np.mean(np.abs(guard) ** 2, axis=1) - np.abs(gain) ** 2, 1e-6)
            gi_errors.append(error_var)
            if missed_run >= cfg.k_g > 0 and block < cfg.n_b - 1:
                result.error = ERR_TRUNCATED
                break
        # A missed final GI stays out of the SNR and the GI_ERROR rule, because the
        # transmission may have ended inside it
        counted = gi_errors
        if result.blocks == cfg.n_b and result.last_gi_missed:
            result.warn(WARN_TRUNCATED)
            counted = gi_errors[:-1]
        result.snr_blocks = len(counted)
        if gi_errors:
            result.gi_error_blocks = np.array(gi_errors)
            result.gi_gain_blocks = np.array(gi_gains)
        if counted:
            result.snr_db = -10.0 * np.log10(np.mean(counted, axis=0))

            # Mean GI error over the variance predicted from the bias, the GI_ERROR rule
            predicted = np.maximum((1.0 - beta) / beta, 1e-12)
            result.gi_error_ratio = float(np.max(np.mean(counted, axis=0) / predicted))
        result.hard = np.concatenate(hard, axis=1) if hard else np.zeros((self.num_streams, 0), dtype=np.int64)
        result.llr = np.concatenate(llrs, axis=1) if llrs else np.zeros((self.num_streams, 0))
