#!/usr/bin/env python3
"""Fit of the tracker's starting-phase correction on a noiseless single-path channel.

The chain phase at the CEF centre is known from the case (the delay at the boundary chip
less the drift from there), and the model receiver's starting phase is compared with it.
The error is fitted as c0 + c1 sin(2 pi f) - c2 rho, where f is the held fractional
timing and rho the fine SCO. The printed constants are START_OFFSET, START_BIAS and
START_RATE_CHIPS of agc_rx.py.

Usage: start_phase.py
"""
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import agc_rx  # noqa: E402
import gen_case  # noqa: E402

DELAYS = np.linspace(-0.35, 0.35, 15)     # clear of half a sample, where the main tone may move
SETTINGS = ((2.0, 0), (7.2, 246066), (-7.2, 246066))    # CFO in MHz and SCO_K


def main():
    rows, errors = [], []
    for cfo_mhz, sco_k in SETTINGS:
        for delay in DELAYS:
            case = {"name": "start_phase", "builds": ["small"], "seed": 300, "frac": float(delay),
                    "config": {"SCO_K": sco_k},
                    "frames": [{"modulation": "qpsk", "n_b": 1, "cfo_mhz": cfo_mhz, "channel": "identity",
                                "snr_db": 60.0}]}
            stimulus = gen_case.Stimulus(case, "small")
            stimulus.build_stream()
            plan = stimulus.planned[0]
            receiver = agc_rx.Receiver(stimulus.cfg, 2, 2, schedule=stimulus.schedule, start_correction=False)
            result = [r for r in receiver.run(stimulus.samples) if r.boundary is not None][0]
            layout = plan["layout"]
            centre = layout.cef - layout.boundary + layout.cef_len // 2
            rate = agc_rx.register_sco(result.cfo_fine, stimulus.cfg.sco_k)
            true_phase = delay - plan["channel"].sco * centre
            error = (true_phase - result.psi[0] + 0.5) % 1.0 - 0.5
            rows.append([1.0, np.sin(2.0 * np.pi * result.frac_timing[0]), -rate])
            errors.append(error)
    solution, *_ = np.linalg.lstsq(np.array(rows), np.array(errors), rcond=None)
    residual = np.array(errors) - np.array(rows) @ solution
    print("START_OFFSET %.4f" % solution[0])
    print("START_BIAS %.4f" % solution[1])
    print("START_RATE_CHIPS %.0f" % solution[2])
    print("largest residual %.4f sample over %d frames" % (np.max(np.abs(residual)), len(errors)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
