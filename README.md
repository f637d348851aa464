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
  recomputed for every block from the chain's sampling phase and the block's residual
  delay, with the predicted change within the block taken as noise of the chain. The
  phase starts from the CEF and is refined from the decisions of every second block,
  which the equalizer rebuilds and transforms. The radio pulse's fold-ratio table is
  loaded over AXI4-Lite (raised cosine of excess bandwidth 0.2 at reset, all zeros for
  a full-band pulse), and every frame keeps the table it started with.
- Credit-based block admission, output FIFOs with reserved terminator beats, one
  status record and one TLAST per started frame. A missed final GI is flagged and kept
  out of the record SNR.
- Arrays over 4,096 bits sit behind a RAM wrapper that is built from the ASAP7
  register-file macros by shape.
- Pending and active configuration sets, per-frame snapshots, event counters and a
  masked interrupt. A frame starts only with a record slot, a terminator beat and a
  place in the channel estimator's descriptor queue free.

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
make pnr                  # layout and equivalence of every unit of both builds, PNR_JOBS at a time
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
| first LLR after the last CEF sample, worst frame of every top-level case | 290 cycles | 657 cycles | 300 / 700 | `make test` |
| input beats lost, `tready` low outside reset (every top-level case) | 0 | 0 | 0 | `make test` |
| record fields, event counters, IRQ_STATUS, STATUS and `irq` against the model | every case but those listed below, 2 clear-and-set collisions | the same | all match | `make test` |
| output under sink backpressure (87 % random ready, 128 of 1024 cycles stalled, always ready), 64-QAM with the SCO of its carrier and a drawn delay per chain | lossless, no gap, no overflow; hard bits as the model's but in floor blocks of `burst_stall_qam64` (known issue) | the same | lossless | `make test` |
| one-point BER, RTL against the model's BER 0.5 dB lower: 64-QAM at 25.1 dB with the SCO of its carrier; 16-QAM at 20.4 dB and 64-QAM at 25.1 dB with +-60 ppm; each with a random delay per chain | 2,504 / 3,246 ppm; 484 / 709 ppm; 3,360 / 4,155 ppm | not run | RTL not above model | `make test` |
| implementation loss at +-60 ppm, SNR at BER 1.96e-4: known-channel bound / model / RTL, and the loss | 16-QAM 21.04 / 21.28 / 21.42 dB, 0.14 dB (pass); 64-QAM 38.44 dB / not reached (3.3e-4 at 40 dB) / not reached (3.0e-4 at 40 dB), not known (fail) | 16-QAM 20.85 / 21.42 / 21.56 dB, 0.13 dB (pass); 64-QAM 32.48 dB / not reached (2.0e-4 at 40 dB) / not reached (2.1e-4 at 40 dB), not known (fail) | at most 0.5 dB loss | loss step of `make measure` |
| noise-only input: frames started | 0 in 10^6 samples; 0 in 3x10^7 per chain (95 % bound 1.0 per 10^7) | the same | at most 1 per 10^7 | `make test`; `make measure` |
| detection at -5 dB, 2,000 QPSK frames, worst stream | 99.40 % (95 % bound 99.03 %) | 99.80 % (95 % bound 99.54 %) | at least 99 % | `make measure` |
| bad input and aborts: tones, clipping, dropout, level steps, Golay rewrite, resets in every frame phase and of one cycle, RUN cleared, dropped input cycles, overflow, truncation, frames queued behind an output stall (56 cases) | all pass | all pass | clean abort or flagged record | `make test` |
| chains whose paths lie 0.8 to 3 samples apart, or all half a sample late (3 cases) | error 0, exact bits | the same | received | `make test` |
| restart, preemption, stop and cut cases again from a four-state start (16 cases), seeded random regression (3 seeds) | all pass, no unknown bit | all pass, no unknown bit | all pass | `make test` |
| mutants (50 rows, deliberate test bugs in `dv/mutants/mutants.tsv`) | 47 killed, 2 proved equivalent, 1 waived | | all killed, at most 2 waived | `make mutants` |
| line and branch coverage, top-level cases and unit tests | 99.4 % lines, 98.6 % branches (top-level cases alone 91.6 %, 97.7 %), 16 unit tests | 99.6 % lines, 99.1 % branches (top-level cases alone 92.2 %, 98.3 %), 16 unit tests | 90 % | `make coverage` |
| test plan cover points, hits summed over the build's cases | 52 of 52 | 52 of 52 | all | `make coverage` |
| formal proofs and their planted faults (`dv/formal/faults.tsv`) | 23 jobs proved, 20 by k-induction and 3 by BMC over the whole burst, the room of the channel estimator's and the back end's descriptor queues and the back end's BLOCKS bound at both builds' CIR feeds among them; 70 of 70 planted faults caught | | all proved, all caught | `make formal` |
| gate-level runs of `clean_qpsk`, each unit's netlist in the RTL top and six together, four-state from X | 8 of 8 pass, port trace equal to the RTL run, control outputs known after reset | 8 of 8 pass on tree 8e3108c, the same checks; the run of all six together in a call of its own, 10.7 GB | one test passes, outputs known | `make gate` |
| gate-level runs on the whole-top netlist of `make synth`, four-state from X: `clean_qpsk`, `clean_qam16`, `reset_mid_traffic`, `reset_lstf` | `clean_qpsk` passes on the netlist of this tree's RTL in 110 s, port trace equal to the RTL run, control outputs of the top and its six units known after reset; all 4 passed on tree c3a134e with the port trace equal to the RTL run | not run | one test passes, outputs known | `make gate-top` |
| synthesis of the whole top, slow corner: cells, area, worst setup slack (timer, layout estimate) | 3,347,398 cells, 495,493 um^2, +335 ps, +246 ps | 7,016,860 cells, 1,034,016 um^2, -34 ps, +3 ps, two runs on an earlier tree (known issue) | 220 MHz | `make synth` |
| layout unit by unit at WC and BC: entries closed, worst setup and hold slack, DRC, equivalence | 100 entries closed in one run with the large build's below (3 h 8 min, 116 entries, exit 0): every unit whole, with its large sub-units as blocks (9 units, the front end among them) or through its units; setup at least +289 ps (WC) and +1,081 ps (BC), hold at least +4.8 ps (WC) and +2.8 ps (BC), 0 DRC, every routed netlist proved equal; the detector and the front end again on this tree's RTL: setup at least +829 ps (WC) and +2,066 ps (BC), hold at least +18.3 ps, 0 DRC, proved equal | 16 entries closed, of the modules that only the large build has (copy alignment, 4x4 weight cell and its three stages) and of the units whose parameters differ and stay near 40,000 cells: setup at least +443 ps (WC) and +1,274 ps (BC), hold at least +7.0 ps (WC) and +6.1 ps (BC), 0 DRC, proved equal; its larger units at the small build's parameters | no negative slack, 0 DRC, equivalent | `make pnr` |
| `.ci/run` on a fresh clone with an empty HOME, eight cores | 16 min 41 s and 104 CPU-minutes beside a layout run, passed (tree c287ef8); the previous tree took 212 CPU-minutes (known issue) | | about 30 min, at most 160 CPU-min | `.ci/run` |

The BER figures come from a few hundred to a few thousand bit errors each, so they show
the order of the loss, not a tight bound. Detection and false starts are counted on
the RTL with a one-sided 95 % bound beside each rate (`doc/verification.rst`). The
`make test`, coverage, mutant and proof figures come from `.ci/run`, and the small
top's synthesis and the layouts from `make synth` and `make pnr` on clean clones of this
tree's RTL but for one duplicate register in `agc_chan_est_acc`, removed later and not
laid out or synthesized again, and the detector's preemption window, widened later.
The detector and the front end, which holds it as a block, were laid out again on the
widened window. `make pnr` lays out both builds unit by unit, as the requirements allow past
40,000 cells: every unit whole, with its large sub-units as blocks, or through its
units (the top, `agc_fft_weights` and `agc_eq_demap`), and the large build through its
own modules and the units whose parameters differ, with its larger units at the small
build's parameters (`doc/implementation.rst`, Layout and Coverage of the top). The
loss, detection and false-start figures (trees fc45058 and earlier), the small top's
gate-level runs of the three cases other than `clean_qpsk` (tree c3a134e), the unit
gate-level runs and the large top's synthesis predate this tree's changes to the channel estimator's noise variance, main tap and
lane control, the back end's descriptor queue and start rule, and the front end's
dropped-cycle count, estimator clear and preemption candidate, and were not run again.
The whole-top synthesis and the gate-level runs also predate the widened window.

## Known issues

Every failing test, missed target and feature not yet built, one line each. The failing
cases are listed with their figures and traced causes in `dv/tests/known_issues.txt`.

- The 64-QAM loss cannot be measured: the model levels off above BER 1.96e-4 (3.3e-4 small, 2.0e-4 large, at 40 dB) and the RTL with it, mostly from the chain phase's error, while the known-channel bound with the drift noise reaches the target (38.4 dB and 32.5 dB).
- The RTL's record SNR falls below its bound in `drift_half_sample_qpsk` (both builds), `drift_half_sample_qam16` (small), `half_sample_timing` and `random_2_sco` (large), and stream 2 of `sco_minus60_qam64` (large) errs more than the model: traced to the denoiser's half-octave median, which on CIR taps with 3 fraction bits sets the threshold of weak CIRs up to 17 times the model's exact median.
- Blocks over their count bound, mostly floor blocks that the model decodes without error (3 to 5 RTL bit errors against 2): `drift_minus60_qam64` (both builds), `drift_qam64_9mhz` (small), `sco_plus60_qam64` (large), and in `make measure` `random_long_108`, `random_long_110` and `random_long_118` (large) and the 4096-block drift and SCO cases; in `drift_minus60_qam64_long` (small) the RTL makes 2.9 times the model's bit errors, not traced.
- `level_sweep_qam16` (both builds) fails its noise-variance window at the levels from 6.5 to 1 dB below `P_target`: the RTL's variance holds the 0.2 to 0.5 LSB^2 that the derotator's and the resampler's rounding add to the samples, which the model's unrounded samples lack, and in the small build record 0's SNR lies under its bound for the same reason; `GI_ERROR` stays clear.
- `burst_stall_qam64` (both builds) and `backpressure_qam64_long` (small, `make measure`) take bit errors in floor blocks, up to 26 in a block where the model makes none; the same case folders give the same errors with the sink always ready, so the output is lossless and the errors come from the sampling phase.
- The record SNR lies above its upper bound in `sco_minus60_qam64` (large) and in the 4096-block drift and SCO cases that fail, not traced.
- The full-band `sco_*` cases and `selftest_sco` show the model's own errors with the band-edge correction off; `selftest_drift` fails 1 of 15 checks on one block near the folded null.
- `reset_axil_write` runs without drift, because with the SCO of its carrier the coverage build no longer sees its write open when the reset starts (cover point `cg_reset.cp_write`), not traced.
- The copy alignment's tap count at `N_C = 256` is open (`doc/units/chan_est.rst`).
- A chain whose own lock lies past the CIR window's end is checked at lag 0 alone, and one ahead of `-W_P` is cut from `-W_P`; chains are not moved onto a common sample, so a path keeps its whole-sample distance from the main path.
- The random case draw cuts a final GI after up to 24 chips and expects it missed, while with `n_t` of -2 or less the GI test can find such a GI (`doc/interface.rst`, Status records); the drawn seeds were not checked for it.
- A preamble joined within two samples of a locked L-STF phase does not preempt, and the frame usually ends NO_BOUNDARY, flagged `LONG_LSTF` when the new L-STF starts four or more periods late.
- The model starts a preempting frame's other chains on their own preemption candidates, where the RTL drops them and lets each verify again one to two periods later, so the model's AC and stage-1 reports of such a chain can begin earlier than the RTL's; where a hit before the new L-STF is uncertain, `START_IDX` is checked within the range of periods it allows, not on the main path's phase.
- Detection at -5 dB meets 99 % but misses 12 (small) and 9 (large) of 2,000 frames on some stream; detection at `N_L = 32` is not specified at -5 dB.
- The L-STF's normal exit rests on the reference detector's reports, with a proved watchdog behind it (`dv/formal/notes.rst`).
- Layout does not cover the logic that joins the units of the top, of `agc_fft_weights` and of `agc_eq_demap`, which are laid out unit by unit, nor the large build's units past 40,000 cells at its own parameters, which are laid out at the small build's; no whole-chip layout exists.
- The large top is not synthesized on this tree: its back end alone (4,632,499 cells) meets the timer by 142 ps but misses the layout estimate by 5 ps, and the run of the rest stopped out of memory under the 14 GB limit; the figures in the table predate the decision update, the drift noise, the smaller copy alignment and the table snapshot. Eight units miss the timer of their own synthesis by up to 459 ps (`agc_fw_quad_schur`) and meet setup after layout.
- The CPU time of `.ci/run` varies from run to run and is not traced: 212 and 196 CPU-minutes on the tree before the detector's widened window, 104 on the tree with it, and 133 to 157 on earlier trees, so a run may pass the 160 CPU-minute budget.
- Gate-level runs are zero-delay; the unit netlists predate this tree's changes to the back end, the equalizer, the estimator, the registers and the detector's preemption candidate (the large build's on tree 8e3108c, the small build's earlier), the large whole top was not run, and the whole-top netlist runs without most unit checkers and the cover points.
- `fakeregfile_128x64` is not used, because the router leaves violations at its pins, so arrays of 128 words and more take banks of `fakeregfile_64x64` at about 1.7 times the area.
- `agc_fw_track_edge` has weight cells of its own (248,164 cells with the drift noise, small build) instead of sharing the frame's.
- The detector takes a counter that reaches `K_P` within four samples after the previous beat's report as the same peak, so a peak whose counters spread over more than five samples (paths about a sample apart) could give a second preemption candidate in the next beat; reasoned from the window rule, not seen in a case.
- A new `S_L` or `N_L` applied during a frame loads only when the detectors are idle.
- Mutant M28 is waived, and M20 and M24 are proved equivalent by PDR alone.
- `FALSE_START` is checked against an upper bound only, `GI_ERROR` mostly within a range, and event counters within 8 counts; `irq_clear_collision` meets its collision only through the back end's timing.
- Gain requests are compared only in the bad-input, random and reset cases, and under Verilator a sampled-value function on a signal declared inside a generate loop reads the first turn's register, which no checker uses.
