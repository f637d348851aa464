#!/usr/bin/env python3
"""Known-channel bound of the loss measurement, and the BER floor split by estimate."""
import argparse
import copy
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import numpy as np  # noqa: E402

import agc_channel  # noqa: E402
import agc_loss  # noqa: E402
import agc_rx  # noqa: E402
import agc_tx  # noqa: E402
import gen_case  # noqa: E402

BLOCK = agc_tx.BLOCK_LEN
QUANTIZATION_VAR = 1.0 / 6.0            # rounding of I and Q at the ADC, in LSB^2

# Every estimate the equalizer uses, true or as the receiver takes it
ESTIMATES = ("cef", "phase", "fold", "delay", "bias", "gi", "noise")
BOUND = {name: "true" for name in ESTIMATES}

# Estimates taken back one at a time, from the bound to the receiver as specified
LADDER = (
    ("bound", {}),
    ("cef", {"cef": "estimate"}),
    ("fold", {"fold": "estimate"}),
    ("delay", {"delay": "estimate"}),
    ("phase", {"phase": "estimate"}),
    ("bias", {"bias": "estimate"}),
    ("gi", {"gi": "estimate"}),
    ("noise", {"noise": "estimate"}),
)


def ladder_steps(last=None):
    """Cumulative settings of the ladder, up to the named step."""
    settings, steps = dict(BOUND), []
    for name, change in LADDER:
        settings = dict(settings, **change)
        steps.append((name, dict(settings)))
        if name == last:
            break
    return steps


def probe_chips(length, centre):
    """One chip every 512 with one of them at chip centre. A window centred on a probe
    chip gives the channel at that instant, with no spread from the drift across it."""
    chips = np.zeros(length, dtype=complex)
    chips[centre % BLOCK::BLOCK] = 1.0
    return chips


def held_phase(tracker, block):
    """Chain phase that the tracker uses for a block."""
    return tracker.history[max([b for b in tracker.history if b <= block - tracker.latency], default=-1)]


def wrapped(value):
    return (np.asarray(value, dtype=float) + 0.5) % 1.0 - 0.5


# STIMULUS WITH NOISELESS PROBES
class KnownStimulus(gen_case.Stimulus):
    """The loss case with, for every frame and stream, the same channel rendered without
    noise from a periodic probe on that stream alone. The probes pass the receiver's own
    derotation and interpolator, so a block window of a probe gives the block's channel."""

    def __init__(self, case, build, settings, receiver_options=None, interpolator="spline", edge_noise=1.0,
                 drift_noise=None, phase_spread=0.0, noise_scale=1.0):
        super().__init__(case, build, receiver_options or gen_case.SPECIFIED_RECEIVER)
        if drift_noise is not None:
            self.receiver_options["drift_noise"] = drift_noise
        self.settings = settings
        self.noise_scale = noise_scale
        self.phase_spread = phase_spread
        self.interpolator = interpolator
        self.edge_noise = edge_noise
        self.block_log = []

    def build_stream(self):
        samples = super().build_stream()
        reference = self.planned[0]["channel"]
        self.scale = np.array([reference.adc_scale(chain) for chain in range(self.num_chains)])
        self.noise_adc = float(np.mean(reference.noise_var * self.scale ** 2)) + QUANTIZATION_VAR
        for plan in self.planned:
            layout = plan["layout"]
            centres = {"cef": layout.cef + layout.cef_len // 2, "blocks": layout.data + agc_rx.DELAY_CHIP}
            plan["renders"] = {}
            for name, centre in centres.items():
                probe = probe_chips(plan["chips"].shape[1], centre)
                renders = []
                for stream in range(self.num_streams):
                    single = np.zeros_like(plan["chips"])
                    single[stream] = probe
                    rendered = agc_channel.render_frame(single, plan["channel"], layout.boundary, plan["boundary"],
                                                        self.total)
                    rendered = agc_channel.apply_cfo(rendered, plan["channel"].cfo_hz, plan["channel"].phase)
                    renders.append(rendered * self.scale[:, None])
                plan["renders"][name] = renders
        return samples

    def receiver(self, cfg, **options):
        options.setdefault("dc_first", gen_case.LANES * self.first_line())
        options.setdefault("fold_table", self.fold_table)
        return KnownReceiver(cfg, self.num_chains, self.num_streams, self,
                             **dict(self.receiver_options, **options))

    def plan_at(self, boundary):
        for plan in self.planned:
            if abs(plan["boundary"] - boundary) <= 2:
                return plan
        raise ValueError("no transmitted frame near boundary %d" % boundary)


# RECEIVER WITH KNOWN ESTIMATES
class KnownReceiver(agc_rx.Receiver):
    """The model receiver with any of its equalizer's estimates replaced by the true value.
    With every setting "estimate" it decodes exactly as agc_rx.Receiver."""

    def __init__(self, cfg, num_chains, num_streams, stimulus, **options):
        super().__init__(cfg, num_chains, num_streams, **options)
        self.stimulus = stimulus
        self.settings = stimulus.settings

    def correct(self, samples, timing, coarse, fine, length, frac_stage1, frac_held):
        self.correct_args = (timing, coarse, fine, length, frac_stage1, frac_held)
        if self.stimulus.interpolator == "spline":
            return super().correct(samples, timing, coarse, fine, length, frac_stage1, frac_held)

        # Band-limited interpolator in place of the spline, same positions
        positions, stage = timing.positions(length)
        n_cef = timing.boundary + timing.free_length()
        index = np.arange(samples.shape[1], dtype=float)
        phase = 2.0 * np.pi * np.where(index < n_cef, coarse * index, coarse * n_cef + fine * (index - n_cef))
        rotation = np.exp(-1j * phase)
        out = np.zeros((self.num_chains, length), dtype=complex)
        for chain in range(self.num_chains):
            offset = np.choose(stage, [0.0, frac_stage1[chain], frac_held[chain]])
            out[chain] = agc_channel.sample_at(samples[chain] * rotation, positions + offset, "full_band")
        self.positions = positions
        self.residual = timing.residual(length)
        return out

    def true_channels(self, plan, layout, n_w, blocks):
        """Delay-corrected channel (bin, chain, stream) of every block window and of a
        window centred on the CEF, from the probes."""
        bins = np.fft.fftfreq(BLOCK, 1.0 / BLOCK)
        # The probe chip sits at 256 of the 512 chips of every reference
        sent = np.exp(-1j * np.pi * bins)

        def window(corrected, start, delay):
            spectra = [np.fft.fft(probe[:, start:start + BLOCK], axis=1) / sent for probe in corrected]
            channel = np.transpose(np.array(spectra), (2, 1, 0))
            return channel * np.exp(2j * np.pi * bins * delay / BLOCK)[:, None, None]

        cef_offset = layout.cef - layout.boundary
        centre = cef_offset + layout.cef_len // 2
        corrected = [self.correct(render, *self.correct_args) for render in plan["renders"]["cef"]]
        at_cef = window(corrected, centre - BLOCK // 2 + n_w, self.residual[centre])
        corrected = [self.correct(render, *self.correct_args) for render in plan["renders"]["blocks"]]
        data_offset = layout.data - layout.boundary
        per_block = []
        for block in range(blocks):
            start = data_offset + agc_tx.GI_LEN + BLOCK * block + n_w
            per_block.append(window(corrected, start, self.residual[data_offset + agc_rx.DELAY_CHIP + BLOCK * block]))
        return at_cef, per_block, centre

    def equalize(self, result, corrected, layout, taps, noise_var, frac):
        settings = self.settings
        cfg = self.cfg
        plan = self.stimulus.plan_at(result.boundary)
        channel = plan["channel"]
        data_offset = layout.data - layout.boundary
        blocks = cfg.n_b
        while blocks and self.positions[data_offset + agc_tx.GI_LEN + BLOCK * blocks + result.n_w - 1] \
                >= self.valid_length:
            blocks -= 1
        true_cef, true_blocks, centre = self.true_channels(plan, layout, result.n_w, blocks)

        # True chain phase at the CEF centre and residual delay of every block
        true_phase = np.mod(np.asarray(channel.frac, dtype=float) - channel.sco * centre, 1.0)
        chips = data_offset + agc_rx.DELAY_CHIP + BLOCK * np.arange(cfg.n_b)
        true_delay = -channel.sco * (chips - centre)

        estimated = np.transpose(np.fft.fft(taps, n=BLOCK, axis=2), (2, 0, 1))
        h = true_cef if settings["cef"] == "true" else estimated
        sigma2 = self.stimulus.noise_adc if settings["noise"] == "true" else float(np.mean(noise_var))
        sigma2 *= self.stimulus.noise_scale
        identity = np.eye(self.num_streams)[None]

        def mmse(matrix, scale=1.0):
            gram = np.conj(np.transpose(matrix, (0, 2, 1))) @ matrix
            return np.linalg.solve(gram + scale * sigma2 * identity, np.conj(np.transpose(matrix, (0, 2, 1))))

        weights = mmse(h)
        beta_frame = np.real(np.mean(np.einsum("ksc,kct->kst", weights, h), axis=0)).diagonal()
        gi = self.golay.gi.astype(float)
        signed_bins = np.fft.fftfreq(BLOCK, 1.0 / BLOCK)
        edge = np.abs(signed_bins) >= agc_rx.EDGE_FIRST
        tracker = agc_rx.Tracker(h, frac, self.track_latency, self.track_step, self.fold_table)
        theta = np.zeros(self.num_streams)
        error_var = (1.0 - beta_frame) / beta_frame
        bits_per_axis = cfg.bits_per_axis
        hard, llrs = [], []
        missed_run = 0
        self.phase_shift = cfg.phase_gain if self.phase_gain is None else self.phase_gain
        result.block_last_sample = []
        for block in range(cfg.n_b):
            start = data_offset + agc_tx.GI_LEN + BLOCK * block + result.n_w
            last_sample = self.positions[start + BLOCK - 1]
            if last_sample >= self.valid_length:
                result.error = agc_rx.ERR_TRUNCATED
                break
            result.block_last_sample.append(last_sample)
            window = corrected[:, start:start + BLOCK]
            spectrum = np.fft.fft(window, axis=1).T
            delay = self.residual[data_offset + agc_rx.DELAY_CHIP + BLOCK * block]
            result.block_delay.append(delay)
            exact = true_blocks[block]

            # Common phase of the block against the CEF, from the bins outside the band edge
            turn = np.sum(np.conj(true_cef[~edge]) * exact[~edge])
            common = np.exp(1j * np.angle(turn))

            # CHANNEL OF THE BLOCK
            if settings["fold"] == "true" and settings["cef"] == "true":
                used = exact if settings["gi"] == "true" else exact * np.conj(common)
            elif settings["fold"] == "true":
                # Exact change from the CEF to the block, per chain, applied to the estimate
                ratio = np.sum(np.conj(true_cef) * exact, axis=2) / np.maximum(
                    np.sum(np.abs(true_cef) ** 2, axis=2), 1e-30)
                used = h * ratio[:, :, None]
                if settings["gi"] == "estimate":
                    used = used * np.conj(common)
            else:
                phase = true_phase if settings["phase"] == "true" else held_phase(tracker, block)
                block_delay = delay
                used = h.copy()
                if settings["delay"] == "true":
                    offset = wrapped(true_delay[block] - delay)
                    used = used * np.exp(-2j * np.pi * signed_bins * offset / BLOCK)[:, None, None]
                    block_delay = delay + offset
                used[edge] = used[edge] * tracker.factor(np.asarray(phase), block_delay)[:, :, None]
                if settings["gi"] == "true":
                    used = used * common

            if settings["fold"] == "estimate" and settings["bias"] == "estimate" and settings["noise"] == \
                    "estimate" and settings["phase"] == "estimate" and settings["delay"] == "estimate":
                # The receiver as specified: frame weights outside the band edge
                block_weights = weights.copy()
                block_weights[edge] = mmse(used[edge], self.stimulus.edge_noise)
            else:
                block_weights = mmse(used)
                block_weights[edge] = mmse(used[edge], self.stimulus.edge_noise)
            if self.drift_noise:
                # Band-edge channel change across the block, from the fold model, as noise
                phase = true_phase if settings["phase"] == "true" else held_phase(tracker, block)
                spread = tracker.drift_power(phase, self.block_drift)
                if self.stimulus.phase_spread > 0.0:
                    # The chain phase's own error, as its slope times its spread
                    middle = delay + (wrapped(true_delay[block] - delay) if settings["delay"] == "true" else 0.0)
                    power = np.sum(np.abs(h[edge]) ** 2, axis=2)
                    step = 1e-3
                    slope = (tracker.factor(np.asarray(phase) + step, middle) -
                             tracker.factor(np.asarray(phase) - step, middle)) / (2.0 * step)
                    spread = spread + power * np.abs(slope) ** 2 * self.stimulus.phase_spread ** 2
                block_weights[edge] = agc_rx.weighted_mmse(used[edge], self.stimulus.edge_noise * sigma2 + spread)
            if settings["bias"] == "true":
                reference = exact if settings["gi"] == "true" else exact * np.conj(common)
                beta = np.real(np.mean(np.einsum("ksc,kct->kst", block_weights, reference), axis=0)).diagonal()
            else:
                beta = beta_frame

            estimate = np.einsum("ksc,kc->ks", block_weights, spectrum)
            limit = float(1 << (agc_rx.BIN_BITS - 1))
            estimate = (np.clip(estimate.real * 1024.0, -limit, limit - 1.0) +
                        1j * np.clip(estimate.imag * 1024.0, -limit, limit - 1.0)) / 1024.0
            estimate = estimate * np.exp(2j * np.pi * signed_bins * delay / BLOCK)[:, None]
            symbols = np.fft.ifft(estimate.T, axis=1) / beta[:, None]
            symbols = symbols * np.exp(-1j * theta)[:, None]
            data = symbols[:, :agc_tx.DATA_LEN]
            block_llr = np.array([agc_rx.symbol_llrs(data[s], error_var[s], bits_per_axis)
                                  for s in range(self.num_streams)])
            llrs.append(block_llr)
            hard.append((block_llr < 0).astype(np.int64))
            result.blocks = block + 1

            # GI PHASE AND TRACKER UPDATE
            guard = symbols[:, agc_tx.DATA_LEN:] * np.exp(1j * theta)[:, None]
            gain = guard @ gi / len(gi)
            result.last_gi_missed = not np.all(np.abs(gain) >= self.gi_threshold)
            missed_run = missed_run + 1 if result.last_gi_missed else 0
            result.missed_gi += int(result.last_gi_missed)
            if settings["gi"] == "estimate":
                theta = theta + np.angle(gain * np.exp(-1j * theta)) / 2.0 ** self.phase_shift
            decided = np.concatenate([agc_rx.decide(data, bits_per_axis),
                                      np.tile(gi, (self.num_streams, 1))], axis=1)
            rotation = np.exp(2j * np.pi * signed_bins * delay / BLOCK)
            tracker.update(block, delay, spectrum * rotation[:, None],
                           np.fft.fft(decided, axis=1).T * np.exp(1j * np.angle(gain))[None, :])
            error_var = np.maximum(np.mean(np.abs(guard) ** 2, axis=1) - np.abs(gain) ** 2, 1e-6)

            self.stimulus.block_log.append({
                "boundary": result.boundary, "block": block,
                "margin": float(0.5 - np.max(np.abs(wrapped(true_phase + true_delay[block]))))})
            if missed_run >= cfg.k_g > 0 and block < cfg.n_b - 1:
                result.error = agc_rx.ERR_TRUNCATED
                break
        result.snr_blocks = len(hard)
        result.hard = np.concatenate(hard, axis=1) if hard else np.zeros((self.num_streams, 0), dtype=np.int64)
        result.llr = np.concatenate(llrs, axis=1) if llrs else np.zeros((self.num_streams, 0))


# MEASUREMENT
def decode(case, build, settings, **options):
    """Bit errors and bits of one case with the given settings, and the errors by how
    close the block's chain nearest to half a sample truly lies to it."""
    stimulus = KnownStimulus(case, build, settings, **options)
    stimulus.build_stream()
    _, errors, total = stimulus.run_model(stimulus.expect())
    bands = {"floor": 0, "near": 0, "other": 0}
    ratios = [float(np.mean(plan["model"].noise_var)) / stimulus.noise_adc for plan in stimulus.planned]
    bands["noise_ratio"] = "%.2f-%.2f" % (min(ratios), max(ratios))
    for plan in stimulus.planned:
        result = plan["model"]
        per_block = agc_tx.DATA_LEN * 2 * plan["cfg"].bits_per_axis
        margins = {entry["block"]: entry["margin"] for entry in stimulus.block_log
                   if entry["boundary"] == result.boundary}
        for block in range(result.hard.shape[1] // per_block):
            margin = margins[block]
            band = "floor" if margin <= gen_case.FLOOR_BAND else "near" if margin <= agc_loss.NEAR_BAND else "other"
            span = slice(block * per_block, (block + 1) * per_block)
            bands[band] += int(np.sum(result.hard[:, span] != plan["bits"][:, span]))
    return errors, total, bands


def bound_errors(case, build):
    """Bit errors and bits of the known-channel bound on one loss case."""
    errors, total, _ = decode(case, build, BOUND)
    return errors, total


VARIANTS = {
    "bound_noise_estimate": (dict(BOUND, noise="estimate"), {}),
    "bound_ideal_interpolator": (BOUND, {"interpolator": "ideal"}),
    "model_edge_noise_4": ({name: "estimate" for name in ESTIMATES}, {"edge_noise": 4.0}),
    "model_no_drift_noise": ({name: "estimate" for name in ESTIMATES}, {"drift_noise": False}),
    "bound_no_drift_noise": (BOUND, {"drift_noise": False}),
    "bound_noise_estimate_no_drift_noise": (dict(BOUND, noise="estimate"), {"drift_noise": False}),
    "model_phase_noise": ({name: "estimate" for name in ESTIMATES}, {"phase_spread": 0.01}),
    "model_true_phase": (dict({name: "estimate" for name in ESTIMATES}, phase="true"), {}),
    "model_true_phase_no_drift_noise": (dict({name: "estimate" for name in ESTIMATES}, phase="true"),
                                        {"drift_noise": False}),
    "model_noise_half": ({name: "estimate" for name in ESTIMATES}, {"noise_scale": 0.5}),
    "model_noise_double": ({name: "estimate" for name in ESTIMATES}, {"noise_scale": 2.0}),
    "model_noise_true_double": (dict({name: "estimate" for name in ESTIMATES}, noise="true"), {"noise_scale": 2.0}),
    "model_track_latency_1": ({name: "estimate" for name in ESTIMATES},
                              {"receiver_options": dict(gen_case.SPECIFIED_RECEIVER, track_latency=1)}),
}


# NOISE ESTIMATE
# Renders of the loss case with one cause of the estimate's excess taken away at a time.
NOISE_TRACE = (
    ("as_is", {}),
    ("no_noise", {"snr_db": 300.0}),
    ("no_noise_no_sco", {"snr_db": 300.0, "sco_ppm": 0.0}),
    ("no_noise_no_sco_no_cfo", {"snr_db": 300.0, "sco_ppm": 0.0, "cfo_mhz": 0.0}),
    ("no_noise_full_band", {"snr_db": 300.0, "pulse": "full_band"}),
    ("no_sco", {"sco_ppm": 0.0}),
)


def noise_trace(case, build):
    """The frame's noise estimate over the thermal and ADC noise of the case as given, for
    each render of NOISE_TRACE."""
    reference = KnownStimulus(case, build, BOUND)
    reference.build_stream()
    thermal = reference.noise_adc
    lines = []
    for name, change in NOISE_TRACE:
        changed = copy.deepcopy(case)
        for frame in changed["frames"]:
            frame.update(change)
        stimulus = gen_case.Stimulus(changed, build, gen_case.SPECIFIED_RECEIVER)
        stimulus.build_stream()
        stimulus.run_model(stimulus.expect())
        ratios = [float(np.mean(plan["model"].noise_var)) / thermal for plan in stimulus.planned]
        lines.append("%s noise_trace %s estimate over thermal %s" % (
            case["name"], name, " ".join("%.2f" % ratio for ratio in ratios)))
        print(lines[-1], flush=True)
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="small", choices=sorted(gen_case.BUILD_SHAPE))
    parser.add_argument("--modulation", choices=sorted(agc_loss.SETTINGS), default="qam64")
    parser.add_argument("--snrs", default="40", help="comma-separated SNR points in dB")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--steps", default=",".join([name for name, _ in LADDER] + list(VARIANTS)),
                        help="ladder steps and variants (%s)" % ", ".join(sorted(VARIANTS)))
    parser.add_argument("--noise-trace", action="store_true",
                        help="only the noise estimate of the renders of NOISE_TRACE")
    args = parser.parse_args()
    settings = agc_loss.SETTINGS[args.modulation]
    snrs = [float(value) for value in args.snrs.split(",")]
    ladder = dict(ladder_steps())
    lines = []
    points = {}
    for snr_db in snrs:
        case = agc_loss.loss_case(args.modulation, snr_db, args.build, settings["frames"], settings["blocks"],
                                  settings["seed"] + args.seed)
        if args.noise_trace:
            lines += noise_trace(case, args.build)
            continue
        for name in args.steps.split(","):
            step, options = (ladder[name], {}) if name in ladder else VARIANTS[name]
            errors, total, bands = decode(case, args.build, step, **options)
            points.setdefault(name, []).append((snr_db, errors / total, errors))
            lines.append("%s snr %.1f %s errors %d bits %d ber %.3e floor %d near %d other %d "
                         "noise_over_thermal %s" % (
                             args.modulation, snr_db, name, errors, total, errors / total, bands["floor"],
                             bands["near"], bands["other"], bands["noise_ratio"]))
            print(lines[-1], flush=True)
    for name, curve in points.items():
        snr, count = agc_loss.crossing(curve)
        lines.append("%s %s snr_at_target %s (fewest errors at the bracketing points %d)" % (
            args.modulation, name, "none" if snr is None else "%.2f" % snr, count))
        print(lines[-1], flush=True)
    out_dir = os.path.join(gen_case.ROOT, "build", args.build, "measure")
    os.makedirs(out_dir, exist_ok=True)
    name = "noise_%s.txt" if args.noise_trace else "bound_%s.txt"
    with open(os.path.join(out_dir, name % args.modulation), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
