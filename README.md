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
  start a six-lag precursor margin ahead of it, and counted-rank denoising.
- Eight-lane 512-point FFT engines, a pruned 512-point transform for the 64-tap CIRs,
  2x2 and 4x4 MMSE weights per subcarrier, GI-based phase and noise tracking, max-log
  LLRs for Gray QPSK, 16-QAM and 64-QAM.
- Credit-based block admission, output FIFOs with reserved terminator beats, one
  status record and one TLAST per started frame. A missed final GI is flagged and kept
  out of the record SNR.
- Arrays over 4,096 bits sit behind two RAM wrappers that are built from the ASAP7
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
make synth-unit UNIT=agc_detector   # synthesis of one unit
make synth BUILD=small    # synthesis of the whole top
make pnr                  # layout and equivalence, unit by unit
```

CI (`.ci/run`) runs lint, elab, test and coverage of both builds, the mutants and the
proofs with their planted faults.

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
| 64-QAM at 25.1 dB, no SCO or delay: RTL BER against the model's BER 0.5 dB lower | 265 ppm against 463 ppm | not run | RTL not above model | `make test` |
| 16-QAM at 20.4 dB, +-60 ppm and a random delay per chain, no tracker: RTL BER against the model's BER 0.5 dB lower | 24,110 ppm against 24,545 ppm | not run | RTL not above model | `make test` |
| 64-QAM at 25.1 dB, +-60 ppm and a random delay per chain, no tracker: the same | 78,208 ppm against 77,852 ppm (known issue) | not run | RTL not above model | `make test` |
| implementation loss at +-60 ppm, SNR at BER 1.96e-4 | model with the tracker: 16-QAM 21.3 dB, 64-QAM floor above the target BER; RTL not run | model with the tracker: 16-QAM 21.4 dB, 64-QAM floor above the target BER; RTL not run | at most 0.5 dB loss | model side of `make measure` |
| noise-only input, 10^6 samples: frames started | 0 | 0 | at most 1 per 10^7 | `make test` |
| noise-only input, 3x10^7 samples per chain: frames started | 0 (95 % bound 1.0 per 10^7) | 0 (95 % bound 1.0 per 10^7) | at most 1 per 10^7 | `make measure` |
| detection at -5 dB, 2,000 QPSK frames, worst stream | 1,988 of 2,000, 99.40 % (95 % bound 99.03 %) | 1,996 of 2,000, 99.80 % (95 % bound 99.54 %) | at least 99 % | `make measure` |
| bad input: tones, clipping, dropout, level steps, Golay rewrite, resets (21 cases) | 19 pass | 19 pass | clean abort or flagged record | `make test` |
| restart, preemption and cut cases run again from a four-state start (10 cases) | 9 pass, no unknown bit | 10 pass, no unknown bit | all pass | `make test` |
| seeded random regression with SCO and random delay, 3 seeds | all pass | all pass | all pass | `make test` |
| mutants (38 rows, deliberate test bugs in `dv/mutants/mutants.tsv`) | 35 killed, 2 proved equivalent, 1 waived | | all killed, at most 2 waived | `make mutants` |
| line and branch coverage, top-level cases and unit tests | 99.4 % lines, 98.0 % branches (top-level cases alone 88.7 %, 98.1 %), 14 of 15 unit tests counted | 99.5 % lines, 98.6 % branches (top-level cases alone 89.9 %, 98.5 %), 14 of 15 unit tests counted | 90 % | `make coverage` |
| test plan cover points, hits summed over the build's cases | 48 of 52, the other 4 listed below | 48 of 52, the other 4 listed below | all | `make coverage` |
| formal proofs (FIFO order, status record reservation, AXI4-Lite slave, denoiser median rank, resampler sample balance, equalizer TLAST and record per token, back-end progress) | 9 pass: 6 by k-induction, 3 by BMC over the whole burst | | all proved | `make formal` |
| planted faults against the proofs (`dv/formal/faults.tsv`) | 27 of 27 caught | | all caught | `make formal` |
| gate-level runs of `clean_qpsk`: each unit's netlist in the RTL top, then all six together, four-state from X | 8 of 8 pass, port trace equal to the RTL run, control outputs known after reset | not run | one top-level test passes, control outputs known | `make gate` |
| synthesis, whole top: cells, flops, area | 2,632,802 cells, 446,748 flops, 390,302 um^2 | 5,583,533 cells, 931,097 flops, 824,185 um^2 (two runs) | | `make synth` |
| synthesis, whole top: worst setup slack at the slow corner (timer, layout estimate) | +53 ps, +208 ps | +57 ps, +129 ps (worst of two runs) | 220 MHz | `make synth` |
| layout of `agc_denoise_index` | 120 cells, no macro, 11 um^2, 57 %, setup +874 / +1366 ps, hold +134 / +87 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_denoise_gain` | 169 cells, no macro, 15 um^2, 47 %, setup +1020 / +1432 ps, hold +130 / +85 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_chan_est_recip` | 556 cells, no macro, 50 um^2, 44 %, setup +289 / +1081 ps, hold +146 / +92 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_eq_golay` | 2,199 cells, no macro, 233 um^2, 43 %, setup +325 / +1094 ps, hold +160 / +97 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_fft_lanes` | 2,208 cells, no macro, 242 um^2, 63 %, setup +2228 / +2723 ps, hold +36 / +18 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_fw_beta_inv` | 2,284 cells, no macro, 292 um^2, 42 %, setup +2431 / +2975 ps, hold +37 / +25 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_fft_round` | 2,519 cells, no macro, 264 um^2, 59 %, setup +2436 / +2818 ps, hold +18 / +12 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_eq_cordic` | 3,030 cells, no macro, 423 um^2, 43 %, setup +1998 / +2781 ps, hold +55 / +27 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_eq_cordic` (VECTORING=0) | 3,111 cells, no macro, 453 um^2, 43 %, setup +2162 / +2808 ps, hold +36 / +19 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_fft_w8` | 3,135 cells, no macro, 374 um^2, 58 %, setup +2305 / +2754 ps, hold +28 / +16 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_eq_noise` | 3,658 cells, no macro, 485 um^2, 42 %, setup +2027 / +2634 ps, hold +54 / +27 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_fft_sdf` | 5,606 cells, 6 macros, 1,233 um^2, 49 %, setup +2051 / +2641 ps, hold +39 / +9 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_cordic` | 6,645 cells, no macro, 1,039 um^2, 42 %, setup +1443 / +2349 ps, hold +63 / +27 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_eq_llr_lane` | 8,253 cells, no macro, 1,097 um^2, 42 %, setup +1227 / +2243 ps, hold +65 / +30 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_eq_packer` | 9,793 cells, no macro, 1,174 um^2, 54 %, setup +2623 / +2926 ps, hold +19 / +9 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_input_cond` | 11,028 cells, no macro, 1,466 um^2, 44 %, setup +1579 / +2404 ps, hold +50 / +16 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_denoise_cir` | 11,476 cells, no macro, 1,556 um^2, 42 %, setup +1797 / +2538 ps, hold +75 / +34 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_fw_buffer` | 11,480 cells, 24 macros, 6,734 um^2, 45 %, setup +2458 / +2865 ps, hold +77 / +26 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_nco` | 11,937 cells, no macro, 1,242 um^2, 42 %, setup +1931 / +2577 ps, hold +46 / +20 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_eq_record` | 12,068 cells, no macro, 1,498 um^2, 50 %, setup +1254 / +2270 ps, hold +51 / +18 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_fifo` (DATA_W=384 DEPTH_LOG2=8) | 12,747 cells, 24 macros, 6,914 um^2, 45 %, setup +1971 / +2638 ps, hold +77 / +38 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_eq_gi_track` | 14,111 cells, no macro, 1,890 um^2, 43 %, setup +1235 / +2250 ps, hold +70 / +29 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_golay_stage` | 16,709 cells, no macro, 2,204 um^2, 47 %, setup +1965 / +2602 ps, hold +40 / +17 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_resamp_prefilter` | 16,761 cells, no macro, 2,244 um^2, 44 %, setup +1573 / +2414 ps, hold +39 / +16 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_frame_seq` ((CORE_UTILIZATION=15)) | 17,307 cells, no macro, 1,820 um^2, 24 %, setup +321 / +1189 ps, hold +34 / +20 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_resamp_buffer` | 17,496 cells, 5 macros, 2,514 um^2, 50 %, setup +961 / +1651 ps, hold +62 / +22 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_fft_twiddle` | 25,163 cells, no macro, 3,395 um^2, 44 %, setup +2392 / +2841 ps, hold +73 / +28 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_timing_regress` | 26,490 cells, no macro, 3,707 um^2, 44 %, setup +1054 / +2151 ps, hold +46 / +18 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_fw_control` | 27,369 cells, no macro, 3,815 um^2, 48 %, setup +616 / +1228 ps, hold +60 / +28 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_regs` | 27,958 cells, no macro, 3,714 um^2, 46 %, setup +1640 / +2439 ps, hold +58 / +20 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_resamp_farrow` | 32,995 cells, no macro, 4,588 um^2, 44 %, setup +1455 / +2369 ps, hold +50 / +21 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_cfo_sco_est` | 42,298 cells, no macro, 5,597 um^2, 46 %, setup +919 / +2090 ps, hold +51 / +21 ps (WC / BC), 0 DRC, equivalent only with the reference's x as don't-care | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_fw_delay_rot` | 46,075 cells, no macro, 6,022 um^2, 43 %, setup +1140 / +2222 ps, hold +63 / +28 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_golay_corr` (MAX_LOG2=6) | 51,460 cells, no macro, 7,234 um^2, 43 %, setup +2692 / +2962 ps, hold +71 / +27 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_detector` | 54,419 cells, no macro, 7,413 um^2, 44 %, setup +1293 / +2292 ps, hold +74 / +28 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_eq_output` | 58,586 cells, 112 macros, 31,920 um^2, 46 %, setup +122 / +991 ps, hold +21 / +4 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_chan_est_stats` | 67,447 cells, no macro, 8,884 um^2, 45 %, setup +899 / +2096 ps, hold +63 / +24 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_fw_weight_cell` | 82,335 cells, no macro, 11,837 um^2, 42 %, setup +1180 / +2668 ps, hold +49 / +20 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_chan_est_acc` ((hold repair cap 100 %)) | 87,640 cells, 34 macros, 12,862 um^2, 67 %, setup +400 / +1892 ps, hold +20 / +21 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_cir_fft` (IN_W=16 OUT_W=18) | 90,171 cells, no macro, 12,959 um^2, 43 %, setup +2096 / +2682 ps, hold +43 / +18 ps (WC / BC), 0 DRC, equivalence not proved (no answer in its budget) | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_derot_resamp` | 90,756 cells, 5 macros, 12,542 um^2, 43 %, setup +976 / +2124 ps, hold +52 / +11 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_golay_corr` (MAX_LOG2=8) | 96,838 cells, 27 macros, 16,293 um^2, 43 %, setup +2493 / +2881 ps, hold +69 / +14 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_denoise` | 110,645 cells, 60 macros, 19,674 um^2, 48 %, setup +967 / +2133 ps, hold +51 / +12 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_fw_apply` | 129,184 cells, no macro, 16,573 um^2, 51 %, setup +745 / +1580 ps, hold +72 / +30 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| layout of `agc_chan_est` | 172,518 cells, 34 macros, 25,351 um^2, 51 %, setup +1591 / +2467 ps, hold +46 / +9 ps (WC / BC), 0 DRC, equivalent | not run | no negative slack, 0 DRC, equivalent | `make pnr` |

The BER figures come from a few hundred bit errors each, so they show the order of the
loss, not a tight bound. Detection and false starts are counted on the RTL with a
one-sided 95 % bound beside each rate (`doc/verification.rst`). The `make test`,
`make mutants`, `make coverage` and `make formal` figures come from this release's tree,
as do the detection and false-start runs of `make measure`. Its long cases (4096-block
frames and the long random seeds) were not rerun on this tree. The whole-top synthesis
figures come from an earlier tree and were not rerun. The gate-level runs and the
layouts were made on trees of this release before the precursor margin and the
combined boundary test were merged, so the layouts of `agc_chan_est` and its
sub-units, `agc_fw_control`, `agc_frame_seq` and `agc_cfo_sco_est` predate those
changes (`doc/implementation.rst` gives each run's tree).

## Known issues

Every failing test, missed target and feature not yet built, one line each. The failing
cases are listed with their traced causes in `dv/tests/known_issues.txt`.

- The band-edge tracker (`doc/units/tracker.rst`) is specified and modelled, but only its band-edge factor (`agc_fw_track_factor`) is built, unit-tested and not connected. The large-CEF copy alignment (`doc/units/chan_est.rst`) is not built either. The case writer follows the RTL as built, so 16-QAM and 64-QAM with the SCO of their carrier and a random delay per chain (`drift_*`, `ber_qam64_drift`) stop at the model's own bit errors, and the 16/64-QAM cases that passed before keep `SCO_K = 0` and no delay, with that reason in their note, until the tracker is built.
- Implementation loss at +-60 ppm is not measured on the RTL. With the tracker the model reaches BER 1.96e-4 for 16-QAM at 21.3 dB (small) and 21.4 dB (large), but 64-QAM levels off near 4e-4 (small) and 2.7e-4 (large), above the target BER, from blocks whose chains lie within 0.05 sample of half a sample (the folded null of the frame format note). In the 4096-block drift cases and three long random seeds (large) the model with the tracker still errs in blocks 0.05 to 0.105 sample from half a sample, and `selftest_drift` fails one of its 15 checks for the same reason.
- The tracker assumes that every path into a chain lies on the chip grid of its main path. A -12 dB echo half a chip off the grid leaves -23 dB of band-edge error at half a sample (model).
- The full-band `sco_*` cases keep their pulse and fail in the model as listed (`sco_qam16_9mhz` large, `sco_plus60_qam64`, `sco_minus60_qam64`, their 4096-block variants, `selftest_sco`).
- `slip_grid_boundary` (large): with the raised-cosine pulse chain 3 verifies frame 1 on its -8 dB precursor path six samples early, and the model ends that frame with STREAM_COUNT, so the case stops before the RTL runs.
- `status_stall_short_frames` (both builds) and `saturate_idle` (large): record SNRs fall below their bounds by what the input conditioner's held DC estimate explains. The model receiver does not apply that estimate. Run on the RTL conditioner's own output it reproduces the RTL's figures.
- `half_sample_timing` (large): stream 2's record SNR is 0.04 dB below its bound. The equalized bins are about 32 dB below the signal in error near the folded band edge; the last 1.5 dB was not traced.
- `preempt_near_lock` and its four-state run (small): record 0 ends NO_BOUNDARY as specified, but the joined preamble's STF lasts past the quiet window counted from the first preamble's start, so the RTL starts one more frame that the model has no rule for.
- `preempt_near_lock_late`: a preamble two samples after a locked L-STF phase preempts, but the new frame locks two samples late and aborts with STREAM_COUNT (`doc/design_review.rst`, R3-9).
- A new preamble one or two samples before a locked L-STF phase, or one after it, does not preempt (the detector's exclusion). The frame usually ends NO_BOUNDARY. Nothing in the record or counters tells such a loss from any other NO_BOUNDARY.
- `reset_stf`: after a reset in the STF the RTL starts a frame on the rest of that STF and ends it with STREAM_COUNT, which the model does not expect. Not traced.
- `reset_lstf_late` (small): the coarse CFO of the frame found again after the reset is 38 off the model's, above its tolerance of 22. Not traced.
- Cover points never hit: STOPPED and OVERFLOW records and a dropped input cycle inside a frame (both builds), because the case writer cannot yet produce them, and a reset in the frame sequencer's L-STF state (small) and STF state (large), whose cases are the two known issues above.
- The `timing_regress` unit bench stops at a checker assertion (`a_held`) under Verilator, though it passes in the simulator, so its coverage is not counted. Not traced.
- The line target is met only with the unit tests counted. The top-level cases alone reach 88.7 % (small) and 89.9 % (large) of lines (`make coverage`), missing mostly constant-table rows.
- Detection at -5 dB meets 99 % but still misses 12 of 2,000 frames on some stream in the small build and 9 in the large build (`make measure`). The misses traced on the tree before the pulse change mostly locked one or two samples beside the L-STF peak (R3-11), and five small-build frames never verified (`doc/units/detector.rst`).
- Detection at `N_L = 32` is not specified at -5 dB: the model receiver detects 61.5 % per stream there and 100 % at -2 dB (200 frames each, `dv/model/agc_stats.py`, no make target).
- The combined boundary test is covered by `boundary_without_peak` (front-end unit test and a top-level case), and the STREAM_COUNT path of a joined preamble is reached by no case.
- Not proved formally, checked by simulation checkers only: block admission, buffer order and credits in the back end (`dv/formal/open`, induction not closed), sample identity through the resampler's window and FIFO, one record and TLAST per started frame end to end (proved at the equalizer output and the status FIFO only), and progress of the front end's frame sequencer. The denoiser rank proofs cover bursts of up to 4 taps (first median) and 2 taps (second). The back end's BLOCKS bound and the output FIFO room property have not been seen to fail on a planted fault. The resampler unit test passes with the FIFO's skid register cleared.
- Layout has not been run for the whole top, the large build, `agc_front_end`, `agc_fft_weights` and `agc_eq_demap` as whole units, `agc_fft512` and `agc_ifft512` at their own parameters, `agc_fw_cir`, `agc_fw_weights` and `agc_fw_delay` (`doc/implementation.rst`).
- The routed netlist of `agc_cir_fft` is not proved: the equivalence check found no answer within its budget. `agc_cfo_sco_est` is proved only with the reference's x as don't-care, which an out-of-range read of `pk_idx` in its RTL produces.
- Units laid out alone get heavy hold padding behind their inputs and macros (`agc_chan_est_acc` grows from 29,500 to 87,640 cells) because the 20 ps minimum port delay is timed against the unit's own clock tree. The minimum delays are to be revisited when the top is laid out.
- `fakeregfile_128x64` is not used because the router leaves violations at its pins. Arrays of 128 words and more take banks of `fakeregfile_64x64` at about 1.7 times the macro area. `agc_ram_1rw` has no instance, and its SRAM mapping has not been laid out.
- Gate-level simulation runs the unit netlists in the RTL top, one at a time and all six together, not the whole-top netlist of `make synth` (its synthesis needs 14 GB). It runs with zero delay, on five cases, and not in the large build.
- `agc_frame_seq` synthesized alone misses the timer by 167 ps on a path from `det_pre_idx` to `quiet_idx_reg` (the layout estimate meets it by 2 ps, and its layout closes). The apply array, `agc_eq_record` and `agc_eq_llr_lane` alone miss the timer by up to 217 ps and meet it after layout.
- Large top: synthesized in two runs (the back end apart) because one run exceeds 14 GB, so paths between the back end and the rest are timed only at each side's port budget.
- A new `S_L` or `N_L` applied during a frame loads only while every detector is idle or at the frame's end, so a preamble of the new format during that frame may not preempt it.
- Mutant M28 is waived (a reset value read only when it cannot differ); M20 and M24 are proved equivalent in every run.
- `FALSE_START` is checked against an upper bound only, and `GI_ERROR` in most records only within a range.
- `irq_clear_collision` meets the clear-and-set collision twice in each build only through the back end's timing, so a latency change can leave it without one.
- Gain requests are compared only in the bad-input and random cases and never across a reset.
