# Aubergine-CHEST

Aubergine-CHEST is a multi-stream MIMO single-carrier receiver front end for sub-THz
point-to-point links. It takes two or four ADC chains at 1.76 GS/s (eight samples per
220 MHz clock), detects a Golay preamble, synchronizes timing, frequency and sampling
clock, estimates every chain-to-stream channel and equalizes 512-chip blocks in the
frequency domain into 6-bit LLRs per stream. One Verilog-2005 source gives a 2x2
(small) and a 4x4 (large) build.

```
  ADC 0..NC-1 (AXI4-Stream, 8 x 10-bit I/Q per beat)
      |
  input conditioner ---> search correlator (S_L) ---> detector ----------+
      |                                                                  |
  NCO + Farrow resampler (slips) ---> slot A / slot B correlators ---> CFO/SCO estimator
      |        ^                              |                        timing regression
      |        +---- CFO, SCO, fractional timing -------------------  frame sequencer
      |                                       |
      |                               channel estimator, denoiser
      |                                       |
  block buffer ---> forward FFT ---> apply MMSE W <--- weights <--- pruned CIR FFTs
                                          |
                                     inverse FFT ---> GI phase/noise ---> LLRs
                                                                           |
  AXI4-Lite registers, status records, interrupt         LLR output per stream (AXI4-Stream)
```

## Features

- Golay vectors (delay and weight words) loaded over AXI4-Lite. One delay-adder
  correlator structure for lengths 32 to 256, eight lanes per clock.
- L-STF of 32 or 64 chips, STF and CEF of 128 or 256 chips, in any combination. The
  32-chip L-STF doubles the coarse CFO range to +-27.5 MHz. Frame fields outside their
  range are clamped when the configuration is applied.
- Power-normalized threshold detection with the window scan over one L-STF period,
  main-tone choice and a periodicity check; preemption by a new preamble.
- Boundary detection by sign inversion of the stream-combined L-STF autocorrelation,
  stream-combined coarse and fine CFO through a pipelined CORDIC, SCO from the CFO.
- Two-stage quadratic-regression timing per chain, applied by a cubic B-spline Farrow
  resampler with an elastic buffer and counted sample slips. From the CEF on the
  interpolator phase is held, slips fall between two FFT windows, and each block's
  residual delay is removed as a linear phase across its bins.
- CEF channel estimation with prefix and postfix (exact zero-correlation window),
  power-ratio precursor search, joint ISI-free timing, a CIR cut and FFT window that
  start a six-lag precursor margin ahead of it, and counted-rank denoising. In the
  large build the two copies of the CEF are moved to the sampling phase of its centre
  by a 17-tap cyclic filter before they are combined.
- Eight-lane 512-point FFT engines, a pruned 512-point transform for the 64-tap CIRs,
  2x2 and 4x4 MMSE weights per subcarrier, GI-based phase and noise tracking, max-log
  LLRs for Gray QPSK, 16-QAM and 64-QAM.
- Band-edge tracking of the sampling drift: the weights of the 103 band-edge bins are
  recomputed for every block from the chain's sampling phase at the CEF and the
  block's residual delay, with the radio pulse's fold-ratio table loaded over
  AXI4-Lite (raised cosine of excess bandwidth 0.2 at reset, all zeros for a
  full-band pulse).
- Credit-based block admission, output FIFOs with reserved terminator beats, one
  status record and one TLAST per started frame. A missed final GI is flagged and kept
  out of the record SNR.
- Arrays over 4,096 bits sit behind a RAM wrapper that is built from the ASAP7
  register-file macros by shape.
- Pending and active configuration sets, per-frame snapshots, event counters and a
  masked interrupt.

## Using it

```
make test BUILD=small     # unit tests, model self-test, top-level cases of the 2x2 build
make test BUILD=large     # the same for the 4x4 build
make lint BUILD=small     # Verilator -Wall and slang
make elab BUILD=small     # elaboration check: no latch, loop, undriven or multiply driven net
make mutants              # deliberate one-line faults, each against its test
make coverage BUILD=small # line, branch and cover-point coverage of one build
make formal               # bounded and inductive proofs at small sizes, and their planted faults
make measure BUILD=small  # long runs: 4096-block frames, long random seeds, detection,
                          # false starts, implementation loss
make gate BUILD=small     # gate-level runs of the unit netlists from an unknown state
make gate-top BUILD=small # gate-level run of the whole-top netlist of make synth
make synth-unit UNIT=agc_detector   # synthesis of one unit
make synth BUILD=small    # synthesis of the whole top
make pnr                  # layout and equivalence, unit by unit
```

CI (`.ci/run`) runs lint, elab, test and coverage of both builds, the mutants and the
proofs with their planted faults, in three lanes side by side (`doc/verification.rst`).

The commands of the simulator, synthesis and layout tools sit in `tools/`
(`tools/README.rst` lists versions and which tool runs each step). Python 3 with NumPy
and SciPy runs the reference model. The register map for software is `sw/agc_regs.h`.

## Documents

`doc/spec.rst` is the entry point. `doc/interface.rst` specifies ports, registers,
records and reset, `doc/units/` has one note per unit, `doc/design_review.rst` lists
review findings and their tests, `doc/verification.rst` is the test plan and
`doc/implementation.rst` holds the synthesis and layout figures.

## Measured results

Only figures that a make target measured are listed. `make test` writes each top-level
case's measurements to `build/<build>/tests/<case>/result.txt`. Per-unit synthesis and
layout figures are in `doc/implementation.rst`.

| figure | small build | large build | target | make target |
| --- | --- | --- | --- | --- |
| first LLR after the last CEF sample, worst frame of every top-level case | 289 cycles | 651 cycles | 300 / 700 | `make test` |
| input beats lost, `tready` low outside reset (every top-level case) | 0 | 0 | 0 | `make test` |
| record fields, event counters, IRQ_STATUS, STATUS and `irq` against the model | every case but those listed below, 2 clear-and-set collisions | the same | all match | `make test` |
| output under sink backpressure (87 % random ready, 128 of 1024 cycles stalled, always ready), 64-QAM | lossless, no gap, no overflow | lossless, no gap, no overflow | lossless | `make test` |
| one-point BER, RTL against the model's BER 0.5 dB lower: 64-QAM at 25.1 dB without drift; 16-QAM at 20.4 dB and 64-QAM at 25.1 dB with +-60 ppm and a random delay per chain | 265 / 463 ppm; 500 / 702 ppm; 3,438 / 4,223 ppm | not run | RTL not above model | `make test` |
| implementation loss at +-60 ppm, SNR at BER 1.96e-4, model / RTL / difference, and the known-channel bound | 16-QAM 21.27 / 21.53 dB / 0.26 dB (pass), bound 21.04 dB; 64-QAM not reached by either, floor 3.9e-4 / 5.1e-4 at 40 dB, bound not reached either (4.4e-4 at 40 dB) | 16-QAM 21.40 dB / not reached by 24.0 dB (2.04e-4 there) / over 2.6 dB (fail), bound 20.86 dB; 64-QAM not reached by either, floor 2.7e-4 / 2.2e-3 at 40 dB, bound 34.06 dB but above the target again from 38 dB (2.3e-4 at 40 dB) | at most 0.5 dB loss | loss step of `make measure` |
| noise-only input: frames started | 0 in 10^6 samples; 0 in 3x10^7 per chain (95 % bound 1.0 per 10^7) | the same | at most 1 per 10^7 | `make test`; `make measure` |
| detection at -5 dB, 2,000 QPSK frames, worst stream | 99.40 % (95 % bound 99.03 %) | 99.80 % (95 % bound 99.54 %) | at least 99 % | `make measure` |
| bad input and aborts: tones, clipping, dropout, level steps, Golay rewrite, resets in every frame phase, RUN cleared, dropped input cycles, overflow, truncation (51 cases) | all pass | all pass | clean abort or flagged record | `make test` |
| restart, preemption, stop and cut cases again from a four-state start (16 cases), seeded random regression (3 seeds) | all pass, no unknown bit | all pass, no unknown bit | all pass | `make test` |
| mutants (48 rows, deliberate test bugs in `dv/mutants/mutants.tsv`) | 45 killed, 2 proved equivalent, 1 waived | | all killed, at most 2 waived | `make mutants` |
| line and branch coverage, top-level cases and unit tests | 99.3 % lines, 98.3 % branches (top-level cases alone 89.8 %, 97.3 %), 16 unit tests | 99.5 % lines, 98.8 % branches (top-level cases alone 90.9 %, 98.1 %), 16 unit tests | 90 % | `make coverage` |
| test plan cover points, hits summed over the build's cases | 52 of 52 | 52 of 52 | all | `make coverage` |
| formal proofs and their planted faults (`dv/formal/faults.tsv`) | 21 jobs proved, 18 by k-induction and 3 by BMC over the whole burst; 63 of 63 planted faults caught (22 jobs before the descriptor pacing joined `fs_progress`); the room of the channel estimator's descriptor queue not proved (known issue) | | all proved, all caught | `make formal` |
| gate-level runs of `clean_qpsk`, each unit's netlist in the RTL top and six together, four-state from X | 8 of 8 pass, port trace equal to the RTL run, control outputs known after reset | 8 of 8 pass on tree 8e3108c, the same checks; the run of all six together in a call of its own, 10.7 GB | one test passes, outputs known | `make gate` |
| gate-level runs on the whole-top netlist of `make synth`, four-state from X: `clean_qpsk`, `clean_qam16`, `reset_mid_traffic`, `reset_lstf` | 4 of 4 pass, port trace equal to the RTL run, control outputs of the top and its six units known after reset; `clean_qpsk` in 100 s and 4.3 GB | not run | one test passes, outputs known | `make gate-top` |
| synthesis of the whole top, slow corner: cells, area, worst setup slack (timer, layout estimate) | 2,874,075 cells, 425,581 um^2, +19 ps, +259 ps | 7,016,860 cells, 1,034,016 um^2, -34 ps (known issue), +3 ps (two runs) | 220 MHz | `make synth` |
| layout unit by unit at WC and BC: units closed, worst setup and hold slack, DRC, equivalence | 91 units, sub-units and FFT stage sets closed: setup at least +289 ps (WC) and +1,081 ps (BC), hold at least +4 ps (WC) and +3 ps (BC), 0 DRC, every routed netlist proved equal | 5 units at the large build's parameters closed: setup at least +843 ps (WC) and +2,032 ps (BC), hold at least +14 ps (WC) and +6 ps (BC), 0 DRC, proved equal. The rest not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| `.ci/run` on a fresh clone with an empty HOME, eight cores | 29 min 31 s and 171 CPU-minutes (known issue) | | about 30 min, at most 160 CPU-min | `.ci/run` |

The BER figures come from a few hundred to a few thousand bit errors each, so they show
the order of the loss, not a tight bound. Detection and false starts are counted on
the RTL with a one-sided 95 % bound beside each rate (`doc/verification.rst`). The
detection, false-start, loss and unit gate-level runs and the large build's synthesis
were made on the release RTL. The small build's whole-top synthesis and its gate-level
runs were made on tree 47c6daa, with the registered Farrow tap select, and
`doc/implementation.rst` gives the tree of each layout run.

## Known issues

Every failing test, missed target and feature not yet built, one line each. The failing
cases are listed with their figures and traced causes in `dv/tests/known_issues.txt`.

- The band-edge tracker's decision-directed phase update (`doc/units/tracker.rst`) is not built, so the RTL tracks the sampling drift with the starting phase alone.
- The copy alignment's tap count at `N_C = 256` is open (`doc/units/chan_est.rst`), and its 576 products make `agc_chan_est_align` 821,938 cells (`make synth-unit`), because all of it runs after copy 2 to fit the latency.
- Cases compared block by block still fail where the RTL flips one of the model's weakest decisions in a block that the model decodes without error, or misses the count bound: `drift_minus60_qam64`, `echo_off_grid_qam16`, `sco_plus60_qam64` and `sco_minus60_qam64` (both builds), `drift_plus60_qam64`, `drift_qam16_9mhz` and `drift_beta010_table020_qam16` (large), and in `make measure` `random_long_110` and `random_long_119` (small) and `random_long_108`, `random_long_109`, `random_long_119` and `random_long_120` (large, run before the copy alignment).
- The full-band `sco_*` cases, their 4096-block variants and `selftest_sco` show the model's own errors with the band-edge correction off (5 bit errors to 4.3 %); `selftest_drift` fails 1 of 15 checks, and the 4096-block drift cases err in the model 0.05 to 0.105 sample from half a sample.
- Record SNR below its bound: `drift_half_sample_qpsk` and `drift_half_sample_qam16` (small, 0.3 to 1.0 dB, traced to the CIR's precision near the folded null), `half_sample_timing` (large, 0.96 dB on stream 2, after the apply array, not traced) and `random_2_sco` (large, 0.12 dB, since the copy alignment raised the model's SNR more than the RTL's).
- Implementation loss (`make measure`) meets 0.5 dB only for 16-QAM in the small build (0.26 dB); the large build's 16-QAM figure predates the copy alignment (loss over 2.6 dB), and 64-QAM cannot be measured because the model, and the known-channel bound too, level off above BER 1.96e-4 at 40 dB.
- A preamble joined within two samples of a locked L-STF phase does not preempt, and the frame usually ends NO_BOUNDARY, flagged `LONG_LSTF` when the new L-STF starts four or more periods late.
- Detection at -5 dB meets 99 % but misses 12 (small) and 9 (large) of 2,000 frames on some stream; detection at `N_L = 32` is not specified at -5 dB.
- The room rule of the channel estimator's descriptor queue is not proved and rests on simulation (`dv/formal/notes.rst`); the L-STF's normal exit rests on the reference detector's reports, with a proved watchdog behind it.
- `.ci/run` takes 171 CPU-minutes on eight cores, above the aim of 160, after `make test` was held to one CPU a step (260 before); most of the rest is the coverage builds and runs (38 CPU-minutes in their build lane) and the mutants, lint and proofs (34).
- Layout covers 91 units, sub-units and FFT stage sets of the small build and five units at the large build's parameters, and the three FFT engines, `agc_fw_cir` and `agc_fw_weights` whole with their sub-units as blocks; the whole top, the rest of the large build and the logic around the sub-units of `agc_front_end`, `agc_fft_weights` and `agc_eq_demap` are not laid out.
- The large top is synthesized in two runs and predates the registered Farrow tap select and the copy alignment (timer -34 ps then); the small top meets the timer by only 19 ps, and the apply array, `agc_eq_record` and `agc_eq_llr_lane` alone miss the timer by up to 217 ps but meet it after layout.
- Gate-level runs are zero-delay and small-build only; the whole-top netlist ran four cases without the unit checkers and cover points.
- `fakeregfile_128x64` is not used, because the router leaves violations at its pins, so arrays of 128 words and more take banks of `fakeregfile_64x64` at about 1.7 times the area.
- `agc_fw_track_edge` has weight cells of its own (192,813 cells, small build) instead of sharing the frame's.
- A new `S_L` or `N_L` applied during a frame loads only when the detectors are idle, and a fold-ratio table applied while a frame is in the front end can reach that frame.
- Mutant M28 is waived, and M20 and M24 are proved equivalent by PDR alone.
- `FALSE_START` is checked against an upper bound only, `GI_ERROR` mostly within a range, and event counters within 8 counts; `irq_clear_collision` meets its collision only through the back end's timing.
- Gain requests are compared only in the bad-input, random and reset cases, and under Verilator a sampled-value function on a signal declared inside a generate loop reads the first turn's register, which no checker uses.
- In the small build the coverage line target is met only with the unit tests counted (top-level cases alone 89.8 %).
