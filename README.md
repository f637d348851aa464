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
| first LLR after the last CEF sample, worst frame of every top-level case | 289 cycles | 528 cycles before the copy alignment, 635 in the five cases rerun with it | 300 / 700 | `make test`; `make unit-<case>` |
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
| line and branch coverage, top-level cases and unit tests | 99.4 % lines, 98.2 % branches (top-level cases alone 89.8 %, 97.9 %), 16 unit tests | 99.6 % lines, 98.7 % branches (top-level cases alone 90.6 %, 98.4 %), 16 unit tests | 90 % | `make coverage` |
| test plan cover points, hits summed over the build's cases | 52 of 52 | 52 of 52 | all | `make coverage` |
| formal proofs and their planted faults (`dv/formal/faults.tsv`) | 22 jobs proved, 19 by k-induction and 3 by BMC over the whole burst; 63 of 63 planted faults caught; the room of the channel estimator's descriptor queue not proved (known issue) | | all proved, all caught | `make formal` |
| gate-level runs of `clean_qpsk`, each unit's netlist in the RTL top and six together, four-state from X | 8 of 8 pass, port trace equal to the RTL run, control outputs known after reset | not run | one test passes, outputs known | `make gate` |
| gate-level runs on the whole-top netlist of `make synth`, four-state from X: `clean_qpsk`, `clean_qam16`, `reset_mid_traffic`, `reset_lstf` | 4 of 4 pass, port trace equal to the RTL run, control outputs of the top and its six units known after reset; `clean_qpsk` in 100 s and 4.3 GB | not run | one test passes, outputs known | `make gate-top` |
| synthesis of the whole top, slow corner: cells, area, worst setup slack (timer, layout estimate) | 2,874,075 cells, 425,581 um^2, +19 ps, +259 ps | 7,016,860 cells, 1,034,016 um^2, -34 ps (known issue), +3 ps (two runs) | 220 MHz | `make synth` |
| layout unit by unit at WC and BC: units closed, worst setup and hold slack, DRC, equivalence | 91 units, sub-units and FFT stage sets closed: setup at least +289 ps (WC) and +1,081 ps (BC), hold at least +4 ps (WC) and +3 ps (BC), 0 DRC, every routed netlist proved equal | 5 units at the large build's parameters closed: setup at least +843 ps (WC) and +2,032 ps (BC), hold at least +14 ps (WC) and +6 ps (BC), 0 DRC, proved equal. The rest not run | no negative slack, 0 DRC, equivalent | `make pnr` |
| `.ci/run` on a fresh clone, eight cores | 42 min 21 s and 260 CPU-minutes, before `make test` held its steps to one CPU (known issue) | | about 30 min, at most 160 CPU-min | `.ci/run` |

The BER figures come from a few hundred to a few thousand bit errors each, so they show
the order of the loss, not a tight bound. Detection and false starts are counted on
the RTL with a one-sided 95 % bound beside each rate (`doc/verification.rst`). The
detection, false-start, loss and unit gate-level runs and the large build's synthesis
were made on the release RTL. The small build's whole-top synthesis and its gate-level
runs were made on tree 47c6daa, with the registered Farrow tap select, and
`doc/implementation.rst` gives the tree of each layout run.

## Known issues

Every failing test, missed target and feature not yet built, one line each. The failing
cases are listed with their traced causes in `dv/tests/known_issues.txt`.

- The band-edge tracker's decision-directed phase update (`doc/units/tracker.rst`) is not built. The RTL tracks with the starting phase alone. The large-CEF copy alignment is built as a 17-tap cyclic filter over the search and cut window (`doc/units/chan_est.rst`). Its tap count at `N_C = 256` is still open, it adds 107 cycles to the large build's first LLR, and it was synthesized alone (821,938 cells), not yet in the whole large top. With it `drift_plus60_qam64` and `drift_qam64_9mhz` pass in the large build, `drift_minus60_qam64` and `drift_slip_block_qam16` stop at the model's own bit errors without the decision update, and in `drift_qam16_9mhz` the RTL makes 2 bit errors near the folded null where the model makes none. `random_2_sco` (large) now misses a record-SNR bound by 0.12 dB, because the alignment raised the model's SNR more than the RTL's. The small build decodes every raised-cosine drift case exactly outside the floor blocks.
- A case in which the model makes bit errors, or a floor case that meets a floor block (64-QAM with a chain within 0.05 sample of half a sample), is compared with the RTL block by block (`doc/verification.rst`). A floor block is always compared by its count against a 99.9 % Poisson bound of the model's count plus 2, and every other block exactly where the model's block has no bit error and against that bound elsewhere. Under this rule `drift_plus60_qam64` and `drift_qam64_9mhz` (small), `random_long_110` and `random_long_118` (large), `drift_beta010_table020_qam16` (small) and `sco_plus60_qam64` (large) pass. `drift_minus60_qam64`, `random_long_110` and `random_long_119` (small) still fail by 1 or 2 RTL bit errors in one block that the model decodes without error, with a chain 0.051 to 0.065 sample from half a sample, just outside the floor band, and `drift_plus60_qam64_long` (small) by 20 such blocks 0.050 to 0.102 sample from it and five floor blocks over their bound. The large build's 64-QAM drift cases and `random_long_108`, `random_long_109` and `random_long_119` fail by RTL bit errors in such blocks at any chain phase, and `random_long_120` (large) only by the floor case's BER limit of 1 ppm. The 16-QAM cases, `echo_off_grid_qam16` and the full-band `sco_*` cases, which have no floor blocks, fail as before. Nearly every RTL bit error of this kind lies at one of the model's weakest decisions of its block. The figures of each case are in `dv/tests/known_issues.txt`.
- `drift_half_sample_qpsk` and `drift_half_sample_qam16` (small) decode without bit errors, but record SNRs fall 0.3 to 1.0 dB below their bounds. The CEF lies near the folded null there, and the RTL's channel estimate, 40 dB below the channel, is 20 dB below it in the weak bins that the tracker scales up.
- Implementation loss at +-60 ppm (`make measure`, `doc/verification.rst`) meets 0.5 dB only for 16-QAM in the small build (0.26 dB). The large build's RTL stays above BER 1.96e-4 up to 24.0 dB, the end of the grid, against 21.40 dB for the model, a loss of more than 2.6 dB (over the limit by more than 2.1 dB), because the copy alignment and the decision update are not built (the model without them needs 23.89 dB). 64-QAM cannot be measured, because the model levels off near 4e-4 (small) and 2.7e-4 (large), above the target BER, from blocks whose chains lie within 0.05 sample of half a sample, and the RTL near 5.1e-4 and 2.2e-3. The known-channel bound also stays above the target at 40 dB (4.4e-4 and 2.3e-4, the large build's below it only from 34.1 to 37.5 dB), because the folded band edge changes within a block at 60 ppm, and of the estimates the chain phase adds most (`doc/verification.rst`). The drift noise in the band-edge weights that the tracker note proposes is not built. In the model it brings the bound to 1.7e-4 and 1.0e-4 and the model to 3.4e-4 and 1.9e-4 at 40 dB. In the 4096-block drift cases and three long random seeds (large) the model still errs in blocks 0.05 to 0.105 sample from half a sample, and `selftest_drift` fails one of its 15 checks for the same reason.
- The tracker assumes that every path into a chain lies on the chip grid of its main path and that the loaded table fits the radio's pulse. On `echo_off_grid_qam16` (a -15 dB echo at 10.5 chips) the model as built makes 524 (small) and 1,144 (large) bit errors, and on `drift_beta010_table020_qam16` (a 0.1 pulse with the 0.2 table) 100 and 269. With its matching table the 0.1 pulse decodes exactly in the small build, while on `drift_beta010_qam16` (large) the model makes 38 bit errors without the copy alignment.
- The full-band `sco_*` cases keep their pulse, with the band-edge correction off, and the model as built errs on them (`sco_qam16_9mhz` large, `sco_plus60_qam64`, `sco_minus60_qam64` and their 4096-block variants, 5 bit errors to 4.3 %). `selftest_sco` fails in the model for the same reason. The 4096-block `sco_*` cases and `drift_minus60_qam64_long`, and `drift_plus60_qam64_long` in the large build, were not run against the RTL since the block-by-block comparison.
- `half_sample_timing` (large): stream 2's record SNR is 0.96 dB below its bound with the copy alignment (0.04 dB before it), while its CIR taps match the model's. The equalized bins are about 32 dB below the signal in error near the folded band edge, and the last 1.5 dB was not traced.
- A new preamble one or two samples before a locked L-STF phase, or one after it, does not preempt (the detector's exclusion). The frame usually ends NO_BOUNDARY. Its record carries the `LONG_LSTF` warning, which also counts in `WARN`, when the new L-STF starts four periods or more after the old one (`preempt_near_lock`, `preempt_near_lock_after`). A preamble that joins earlier is still not told from an L-STF cut short.
- In the small build the line target is met only with the unit tests counted. Its top-level cases alone reach 89.8 % of lines (`make coverage`), missing mostly constant-table rows.
- Detection at -5 dB meets 99 % but still misses 12 of 2,000 frames on some stream in the small build and 9 in the large build (`make measure`). Detection at `N_L = 32` is not specified at -5 dB: the model receiver detects 61.5 % per stream there and 100 % at -2 dB (200 frames each, `dv/model/agc_stats.py`, no make target). The model receiver now searches the conditioned samples, and its detection rate was not measured again.
- Not proved formally, checked by simulation checkers only: the room rule of the channel estimator's four-entry descriptor queue, which the proofs of the end-to-end composition take on their inputs. After a frame's data field the front end can send a descriptor every second cycle (`fs_descriptors`) while the estimator still works on that frame, so the rule rests on how soon the detectors can start or preempt frames, which no job bounds (`dv/formal/notes.rst`). The denoiser's beat buffer and threshold queue are proved to have room (`denoise_room`). The front end's L-STF is bounded by a watchdog on the estimation stream, proved with every input free (`fs_progress`), but its normal exits by period R_L + R_X still rest on the reference chain's detector reporting once per period and on the estimator's period tests and boundary report. A cover probe of the estimator alone (`dv/formal/open/lstf_wait.sby`) shows that one missing reference report can leave the boundary report unsent after a passed test, and such a frame then ends with NO_BOUNDARY through the watchdog, 512 samples past period R_L + R_X. The denoiser rank proofs cover bursts of up to 4 taps (first median) and 2 taps (second).
- Under Verilator (`make coverage`), `$past` and `$stable` of a signal declared inside a generate loop read the first turn's register in every turn, so a checker must sample module-level signals there or keep its own registers. No checker uses that form now. `agc_eq_demap_chk` samples slices of its ports, which Verilator keeps per turn, and `agc_cfo_sco_est_chk` and `agc_cordic_chk` use no sampled-value function inside a loop.
- `.ci/run` took 42 min 21 s and 260 CPU-minutes on eight cores in its last whole run, above the aim of about 30 minutes and 160 CPU-minutes, so a two-core machine would not finish within the two-hour limit. `make test` (108 CPU-minutes of that run) now holds each step to one CPU and shares the unit tests between the builds, which took 26 % less CPU time in the small build, in the same wall time, and 14 % less in the large build when run alone. From the stage figures we expect about 240 CPU-minutes, still well over the aim. The coverage compiles (50) and the coverage runs, mutants and formal jobs were not changed, and the whole run has not been repeated (`doc/verification.rst`).
- Layout covers 91 units, sub-units and FFT stage sets of the small build and five units at the large build's parameters, all under the present constraints (`doc/implementation.rst` gives each run's tree). `agc_fw_track_edge` is laid out with its factor and weight cells as blocks from their own layouts, which are routed up to M6 for that. Not run: the whole top, the rest of the large build, and the other units past 40,000 cells as whole units (covered through their sub-units, without the logic between them).
- `fakeregfile_128x64` is not used because the router leaves violations at its pins. Arrays of 128 words and more take banks of `fakeregfile_64x64` at about 1.7 times the macro area.
- Gate-level simulation runs with zero delay and not in the large build. The whole-top netlist of the small build (`make gate-top`) ran `clean_qpsk`, `clean_qam16` and two reset cases only, without the unit checkers, the slip monitor and the cover points, which read signals inside the top. The unit netlists in the RTL top ran `clean_qpsk` only on the release RTL; four more cases passed on an earlier tree, before the band-edge tracker.
- The band-edge unit `agc_fw_track_edge` has weight cells of its own (192,813 cells in the small build and about 1.3 million in an earlier large-build run, in synthesis alone), rather than sharing the frame's weight cells between frames.
- Synthesis of the whole top meets the clock in the layout estimate, but the timer, which sees the netlist before any repair, missed by 34 ps in the large build on the Farrow tap select (`mu_reg` to the coefficient registers, nets of about 100 loads), and by 151 ps in a small-build run one frame-sequencer change earlier. Each lane's tap select is now registered in the buffer, in two copies that synthesis keeps apart. The small top with it meets the timer with 19 ps, down from 65 ps, on the channel estimator's capture accumulator, whose RTL did not change, and no resampler path is among its ten worst. The large top has not been synthesized again since. The apply array, `agc_eq_record` and `agc_eq_llr_lane` synthesized alone miss the timer by up to 217 ps and meet it after layout.
- Large top: synthesized in two runs (the back end apart) because one run exceeds 14 GB, so paths between the back end and the rest are timed only at each side's port budget.
- A new `S_L` or `N_L` applied during a frame loads only while every detector is idle or at the frame's end, so a preamble of the new format during that frame may not preempt it. A fold-ratio table applied while a frame is in the front end can reach that frame, so software changes it between frames.
- Mutant M28 is waived (a reset value read only when it cannot differ); M20 and M24 are proved equivalent in every run, by PDR alone, because the SAT induction used before also passed two mutants (M05, M37) that the tests kill.
- `FALSE_START` is checked against an upper bound only, `GI_ERROR` in most records only within a range, and event counters within 8 counts.
- `irq_clear_collision` meets the clear-and-set collision twice in each build only through the back end's timing, so a latency change can leave it without one.
- Gain requests are compared only in the bad-input, random and reset cases. The loss of a request whose window closes in the eight lines before a reset is not exercised. The only such window (`reset_status_record`, large build) closes inside a frame, where no request is raised anyway.
