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
- Boundary detection by sign inversion in any member chain's peak period,
  stream-combined coarse and fine CFO through a pipelined CORDIC, SCO from the CFO.
- Two-stage quadratic-regression timing per chain, applied by a cubic B-spline Farrow
  resampler with an elastic buffer and counted sample slips. From the CEF on the
  interpolator phase is held, slips fall between two FFT windows, and each block's
  residual delay is removed as a linear phase across its bins.
- CEF channel estimation with prefix and postfix (exact zero-correlation window),
  power-ratio precursor search, joint ISI-free timing and counted-rank denoising.
- Eight-lane 512-point FFT engines, a pruned 512-point transform for the 64-tap CIRs,
  2x2 and 4x4 MMSE weights per subcarrier, GI-based phase and noise tracking, max-log
  LLRs for Gray QPSK, 16-QAM and 64-QAM.
- Credit-based block admission, output FIFOs with reserved terminator beats, one
  status record and one TLAST per started frame.
- Pending and active configuration sets, per-frame snapshots, event counters and a
  masked interrupt.

## Using it

```
make test BUILD=small     # unit tests, model self-test, top-level cases of the 2x2 build
make test BUILD=large     # the same for the 4x4 build
make lint BUILD=small     # Verilator -Wall and slang
make elab BUILD=small     # elaboration check: no latch, loop, undriven or multiply driven net
make mutants              # deliberate one-line faults, each against its test
make measure BUILD=small  # long runs: 4096-block frames, long random seeds, detection, false starts
make coverage             # line and branch coverage of the small build
make formal               # bounded and inductive proofs at small sizes
make synth-unit UNIT=agc_detector   # synthesis of one unit
make synth BUILD=small    # synthesis of the whole top
```

The commands of the simulator, synthesis and layout tools sit in `tools/`
(`tools/README.rst` lists versions and which tool runs each step). Python 3 with NumPy
and SciPy runs the reference model. The register map for software is `sw/agc_regs.h`.

## Documents

`doc/spec.rst` is the entry point. `doc/interface.rst` specifies ports, registers,
records and reset, `doc/units/` has one note per unit, `doc/design_review.rst` lists
review findings and their tests, `doc/verification.rst` is the test plan and
`doc/implementation.rst` holds the synthesis figures.

## Measured results

Only figures that a make target measured are listed. `make test` writes each top-level
case's measurements to `build/<build>/tests/<case>/result.txt`.

| figure | small build | large build | target | make target |
| --- | --- | --- | --- | --- |
| first LLR after the last CEF sample, worst frame of every top-level case (checked) | 289 cycles | 528 cycles | 300 / 700 | `make test` |
| input beats lost, `tready` low outside reset (every top-level case) | 0 | 0 | 0 | `make test` |
| record fields, event counters, IRQ_STATUS and STATUS against the model | every case but those listed below | every case but those listed below | all match | `make test` |
| `irq` against the replayed registers in every cycle, clears meeting a record push | match, 2 collisions | match, 2 collisions | match, at least 1 | `make test` |
| 64-QAM, 64 blocks, sink ready 87 % of cycles at random | lossless | lossless | lossless | `make test` |
| 64-QAM, 256 blocks, sink stalled 128 of every 1024 cycles | lossless | lossless | lossless | `make test` |
| 64-QAM, 256 blocks, sink always ready | no gap, no overflow | no gap, no overflow | no gap, no overflow | `make test` |
| 64-QAM, 4096 blocks, sink ready 87 % of cycles at random | lossless | lossless | lossless | `make measure` |
| 16-QAM at 20.4 dB: RTL BER against the model's BER 0.5 dB lower | 218 ppm against 324 ppm | not run | RTL not above model | `make test` |
| 64-QAM at 25.1 dB: RTL BER against the model's BER 0.5 dB lower | 255 ppm against 451 ppm | not run | RTL not above model | `make test` |
| noise-only input, 10^6 samples: frames started | 0 | 0 | at most 1 per 10^7 | `make test` |
| noise-only input, 3x10^7 samples per chain: frames started | 0 (95 % bound 1.0 per 10^7) | 0 (95 % bound 1.0 per 10^7) | at most 1 per 10^7 | `make measure` |
| detection at -5 dB, 600 QPSK frames, worst stream | 591, 98.5 % (95 % bound 97.4 %) | 596, 99.3 % (95 % bound 98.5 %) | at least 99 % | `make measure` |
| bad input: tones, clipping, dropout, level steps, Golay rewrite, resets (16 cases) | 16 pass | 14 pass | clean abort or flagged record | `make test` |
| seeded random regression, 3 seeds | all pass | all pass | all pass | `make test` |
| seeded random regression, 20 long seeds | 19 pass | 20 pass | all pass | `make measure` |
| mutants (35 rows, deliberate test bugs in `dv/mutants/mutants.tsv`) | 32 killed, 2 proved equivalent, 1 waived | | all killed, at most 2 waived | `make mutants` |
| line and branch coverage, top-level cases and four unit tests | 99.6 % lines, 98.3 % branches (top-level cases alone 88.5 %, 97.8 %) | not run | 90 % | `make coverage` |
| formal proofs (FIFO order, status record reservation) | 2 proved by k-induction | | all proved | `make formal` |
| synthesis, whole top: cells, flops, area | 2,632,802 cells, 446,748 flops, 390,302 um^2 | 5,583,533 cells, 931,097 flops, 824,185 um^2 (two runs) | | `make synth` |
| synthesis, whole top: worst setup slack at the slow corner (timer, layout estimate) | +53 ps, +208 ps | +57 ps, +129 ps (worst of two runs) | 220 MHz | `make synth` |

The BER figures come from a few hundred bit errors each, so they show the order of the
loss, not a tight bound. Detection and false starts are counted on the RTL with a
one-sided 95 % bound beside each rate (`doc/verification.rst`). The `make test`,
`make coverage` and `make synth` figures come from this release's tree. The
coverage run counted the default arm of the back end's state decode as uncovered,
because its exclusion still named an old line, which is corrected since. The
detection and false-start runs of `make measure` were rerun on this tree. Its long
cases (4096-block frames and the 20 long random seeds) were taken on earlier trees,
before the held resampler phase, and were not rerun.

## Known issues

Every failing test, missed target and feature not yet built, one line each:

- 16-QAM and 64-QAM with an SCO or a fractional delay: the held interpolator phase and the per-block delay correction remove the drift, but the model and the RTL still decode `sco_qam16_9mhz`, `sco_plus60_qam64`, `sco_minus60_qam64` and their 4096-block variants with 0.1 to 15 % bit errors (`selftest_sco` shows it in the model alone), and `sco_qam64_9mhz` passes only because it is compared with the model's own 1.8 % (small) and 4.9 % (large). In the full-band chip stream the channel and interpolator response of a fractional delay has tails of -20 to -40 dB on both sides of the main tap, the CIR cut starts at `n_t` (0 without a strong precursor) and the denoiser's rank-based noise level zeroes the dense tails (`doc/design_review.rst`, R4-6). Most 16/64-QAM cases therefore keep `SCO_K = 0` and no fractional delay, with the reason in their note.
- The random cases draw no SCO or fractional delay (`RESAMPLER` in `dv/model/agc_random.py` is clear), because the model itself makes bit errors on a large-build seed with them.
- `random_2_sco`, `cfo_ambiguity_sco`, `tone_isr_m10_qpsk` and `tone_mid_frame_m10` (large): the model itself decodes the exact case with bit errors in the 4x4 build (SCO or fractional delay as above), so the RTL is not run.
- `half_sample_sco_qam64` (large): record `N_T` is -1 against the model's 0, because at exactly half a sample the tap before the main tap lies near the precursor ratio; not traced further.
- Detection at -5 dB is 98.5 % on the worst stream of the small build (`make measure`), below 99 %, because 6 of 600 frames still end with `NO_BOUNDARY` and 2 with `STREAM_COUNT`; the cause is not found.
- `random_long_104` (small): one bit error in a last block whose final GI is cut, whose phase comes from a missed GI that the model's BER limit does not allow for.
- Record SNR at 40 dB is below the model by more than the spread in most cases and passes only through the rounding-noise allowance. Part of the gap was the preamble's DC, which the input conditioner now holds out of the data, and the rest is the rounding noise of the front end, which the allowance is for.
- The input conditioner's held DC estimate keeps what it learned from the L-STF before detection, and in a run of short frames it is updated mostly from such L-STF samples. Some records of `status_stall_short_frames`, `terminator_reservation` and `llr_stall_back_to_back` come out 1 to 4 dB lower than before the hold, still inside their bounds. Leaving the samples just before a frame start out of the estimate would need a delayed update, which is not built.
- Detection at `N_L = 32` is not specified at -5 dB: the model detects 31 to 42 % there and 96 to 98 % at -2 dB (`dv/model/agc_stats.py`, no make target).
- A new `S_L` or `N_L` applied during a frame loads only while every detector is idle or at the frame's end, so a preamble of the new format during that frame may not preempt it.
- A new preamble within 3 samples of a locked L-STF phase cannot preempt it (the detector's exclusion), and no case covers it.
- The apply array synthesized alone misses the timer by 217 ps (small) and 44 ps (large) on its 18 x 18 products, as it did before this release; the layout estimate meets it, and the whole tops meet the timer.
- Large top: synthesized in two runs (the back end apart) because one run exceeds 14 GB, so paths between the back end and the rest are timed only at each side's port budget.
- Layout beyond one unit, RAM macro binding, equivalence checking and gate-level simulation have not been run.
- The line coverage target is met only with four unit tests counted; the top-level cases alone reach 88.5 % of lines (`make coverage`).
- Coverage and formal proofs are make targets outside CI.
- Mutant M28 is waived (a reset value read only when it cannot differ); M20 and M24 are proved equivalent in every run.
- Unknown descriptor bits after an L-STF restart were once seen in four-state simulation and are not reproduced. A trace of every descriptor field found none that can be sent before it is written, and the front-end unit test starts four-state with restart cases, but the top-level tests start two-state.
- `FALSE_START` is checked against an upper bound only, and `GI_ERROR` in most records only within a range.
- `irq_clear_collision` meets the clear-and-set collision twice in each build only through the back end's timing, so a latency change can leave it without one.
- Gain requests are compared only in the bad-input and random cases and never across a reset.
