#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import agc_channel  # noqa: E402
import agc_config  # noqa: E402
import agc_rx  # noqa: E402
import gen_case  # noqa: E402

TARGET_BER = 1.96e-4
LSTF32_WORDS = {"FRAME0": "0x1775", "GOLAY_L": "0x12002303"}


def frame_ber(modulation, snr_db, seed, build="small", n_b=64, cfo_mhz=3.0):
    case = {"name": "stats", "seed": seed, "builds": [build], "config": {"SCO_K": 0},
            "frames": [{"modulation": modulation, "n_b": n_b, "cfo_mhz": cfo_mhz,
                        "snr_db": snr_db, "delay": seed % 8}]}
    stimulus = gen_case.Stimulus(case, build)
    stimulus.build_stream()
    records = stimulus.expect()
    _, errors, total = stimulus.run_model(records)
    return errors, total


def ber_curve(modulation, snrs, frames, build):
    curve = []
    for snr in snrs:
        errors = total = 0
        for seed in range(frames):
            e, t = frame_ber(modulation, snr, 1000 + seed, build)
            errors += e
            total += t
        curve.append((snr, errors / max(total, 1), errors, total))
        print("%s %s snr %.2f dB ber %.3e (%d of %d)" % (build, modulation, snr, errors / max(total, 1),
                                                       errors, total), flush=True)
    return curve


def target_snr(curve):
    snrs = np.array([c[0] for c in curve])
    logs = np.log10(np.maximum([c[1] for c in curve], 1e-9))
    order = np.argsort(logs)
    return float(np.interp(np.log10(TARGET_BER), logs[order], snrs[order]))


def detection_rate(snr_db, trials, build="small", words=None):
    num_chains, num_streams = gen_case.BUILD_SHAPE[build]
    words = words or {}
    cfg = agc_config.Config({name: int(value, 0) for name, value in words.items()})
    hits = np.zeros(num_chains)
    streams = np.zeros(num_streams)
    for trial in range(trials):
        case = {"name": "det", "seed": 3000 + trial, "builds": [build],
                "config": dict(words, SCO_K=0),
                "frames": [{"modulation": "qpsk", "n_b": 1, "snr_db": snr_db,
                            "cfo_mhz": float(np.random.default_rng(trial).uniform(-9, 9))}]}
        stimulus = gen_case.Stimulus(case, build)
        stimulus.build_stream()
        boundary = stimulus.planned[0]["boundary"]
        layout = stimulus.planned[0]["layout"]
        first = boundary - layout.boundary
        xc, xc_power, pngc = agc_rx.search_metrics(stimulus.samples, cfg.golay_set().l_stf)
        for chain in range(num_chains):
            detector = agc_rx.Detector(cfg, xc_power[chain], pngc[chain], np.abs(stimulus.samples[chain]) ** 2)
            n_m, _ = detector.verify_from(max(agc_rx.PERIOD, first - 512))
            if n_m is not None and (n_m - (first + cfg.n_l - 1)) % cfg.n_l in (0, 1, cfg.n_l - 1) \
                    and n_m < boundary:
                hits[chain] += 1

        # Whole receiver, counted like the RTL measurement: the boundary within two samples
        # and the stream's STF bit
        receiver = agc_rx.Receiver(cfg, num_chains, num_streams)
        for result in receiver.run(stimulus.samples):
            if result.boundary is not None and abs(result.boundary - boundary) <= 2:
                streams += [(result.stf_mask >> stream) & 1 for stream in range(num_streams)]
                break
    return hits / trials, streams / trials


def false_starts(samples_count, seed=5, build="small", words=None):
    num_chains, _ = gen_case.BUILD_SHAPE[build]
    cfg = agc_config.Config({name: int(value, 0) for name, value in (words or {}).items()})
    rng = np.random.default_rng(seed)
    chunk = 1 << 20
    starts = released = recurred = 0
    done = 0
    while done < samples_count:
        length = min(chunk, samples_count - done)
        noise = agc_channel.add_noise(np.zeros((num_chains, length), dtype=complex), 1.0, rng)
        samples = agc_channel.adc(noise, np.full(num_chains, 128.0))
        xc, xc_power, pngc = agc_rx.search_metrics(samples, cfg.golay_set().l_stf)
        for chain in range(num_chains):
            detector = agc_rx.Detector(cfg, xc_power[chain], pngc[chain], np.abs(samples[chain]) ** 2)
            position = agc_rx.PERIOD
            while True:
                n_m, _ = detector.verify_from(position)
                if n_m is None:
                    break
                starts += 1
                position = n_m + cfg.n_l * (cfg.r_l + cfg.r_x + 2)
            released += detector.false_starts
            recurred += detector.recurred_failures
        done += length
    return starts, released, recurred


def record_spread(snr_db, seeds, build="small", channel_seed=4000, sco=False, cfo_mhz=3.0):
    """Spread of the record estimates over noise seeds on one channel, bits and CFO. With
    sco, the SCO follows the CFO through the default SCO_K."""
    config = {} if sco else {"SCO_K": 0}
    case = {"name": "spread", "seed": channel_seed, "builds": [build], "config": config,
            "frames": [{"modulation": "qam16", "n_b": 8, "cfo_mhz": cfo_mhz, "snr_db": snr_db}]}
    real_add_noise = agc_channel.add_noise
    coarse, fine, snr, frac = [], [], [], []
    for seed in range(seeds):
        noise_rng = np.random.default_rng(5000 + seed)
        agc_channel.add_noise = lambda signal, var, rng: real_add_noise(signal, var, noise_rng)
        try:
            stimulus = gen_case.Stimulus(case, build)
            stimulus.build_stream()
        finally:
            agc_channel.add_noise = real_add_noise
        plan = stimulus.planned[0]
        truth = plan["channel"].cfo_hz / agc_config.CHIP_RATE / agc_config.CFO_UNIT
        result = stimulus.model_frame(plan, regression=True)
        coarse.append(result.cfo_coarse / agc_config.CFO_UNIT - truth)
        fine.append(result.cfo_fine / agc_config.CFO_UNIT - truth)
        snr.append(result.snr_db)
        frac.append(result.frac_timing - plan["channel"].frac)
    snr = np.array(snr)
    return {"coarse_rms": float(np.sqrt(np.mean(np.square(coarse)))),
            "coarse_std": float(np.std(coarse)),
            "frac_std": float(np.max(np.std(np.asarray(frac), axis=0))),
            "fine_rms": float(np.sqrt(np.mean(np.square(fine)))),
            "snr_std": float(np.max(np.std(snr, axis=0))),
            "snr_mean": float(np.mean(snr)),
            "frac_rms": float(np.sqrt(np.mean(np.square(frac))))}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--what", choices=["ber", "detect", "false", "spread"], default="ber")
    parser.add_argument("--build", default="small")
    parser.add_argument("--frames", type=int, default=4)
    parser.add_argument("--trials", type=int, default=200)
    parser.add_argument("--samples", type=float, default=1e7)
    parser.add_argument("--seeds", type=int, default=16)
    parser.add_argument("--sco", action="store_true", help="SCO from the CFO, as in the top-level cases")
    parser.add_argument("--cfo-mhz", type=float, default=3.0)
    parser.add_argument("--snr", type=float, default=-5.0)
    parser.add_argument("--lstf32", action="store_true", help="L-STF of 32 chips")
    args = parser.parse_args()
    words = LSTF32_WORDS if args.lstf32 else None
    label = args.build + (" N_L 32" if args.lstf32 else "")
    if args.what == "ber":
        for modulation, snrs in (("qam16", np.arange(16.0, 20.01, 0.5)),
                                 ("qam64", np.arange(22.0, 26.51, 0.5))):
            curve = ber_curve(modulation, snrs, args.frames, args.build)
            snr = target_snr(curve)
            print("%s %s: BER %.2e at %.2f dB" % (args.build, modulation, TARGET_BER, snr))
    elif args.what == "detect":
        rate, streams = detection_rate(args.snr, args.trials, args.build, words)
        print("%s detection at %g dB, %d frames: verified per chain %s, boundary and STF per stream %s" % (
            label, args.snr, args.trials, " ".join("%.4f" % r for r in rate),
            " ".join("%.4f" % r for r in streams)))
    elif args.what == "spread":
        for snr_db in (40.0, 30.0, 25.0, 20.0, 15.0):
            spread = record_spread(snr_db, args.seeds, args.build, sco=args.sco, cfo_mhz=args.cfo_mhz)
            print("%s %.1f dB: coarse rms %.1f std %.1f, fine rms %.1f (2^-24 cycle per chip), SNR %.2f dB "
                  "std %.3f dB, frac rms %.4f std %.4f sample" % (
                      args.build, snr_db, spread["coarse_rms"], spread["coarse_std"], spread["fine_rms"],
                      spread["snr_mean"], spread["snr_std"], spread["frac_rms"], spread["frac_std"]),
                  flush=True)
    else:
        starts, released, recurred = false_starts(int(args.samples), build=args.build, words=words)
        print("%s false starts %d in %d noise samples per chain, %d candidates released, %d of them "
              "after a recurrence" % (label, starts, int(args.samples), released, recurred))
    return 0


if __name__ == "__main__":
    sys.exit(main())
