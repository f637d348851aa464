# Aubergine-CHEST

Aubergine-CHEST is a multi-stream MIMO single-carrier receiver front end for sub-THz
point-to-point links. It takes two or four ADC chains at 1.76 GS/s (eight samples per
220 MHz clock), detects a Golay preamble, synchronizes timing and frequency, estimates
every chain-to-stream channel and equalizes 512-chip blocks in the frequency domain into
6-bit LLRs per stream. One Verilog-2005 source gives a 2x2 (small) and a 4x4 (large)
build.

```
  ADC 0..NC-1 (AXI4-Stream, 8 x 10-bit I/Q per beat)
      |
  input conditioner ---> search correlator (S_L) ---> detector ----+
      |                                                            |
  derotator (NCO, alignment) ---> slot A / slot B correlators ---> CFO/SCO estimator
      |                                   |                        frame sequencer
      |                            channel estimator
      |                                   |
  block buffer ---> forward FFT ---> apply MMSE W <--- weights <--- CIR FFTs
                                          |
                                     inverse FFT ---> GI phase/noise ---> LLRs
                                                                           |
  AXI4-Lite registers, status records, interrupt         LLR output per stream (AXI4-Stream)
```

## Features

- Golay vectors (delay and weight words) loaded over AXI4-Lite; one delay-adder
  correlator structure for lengths 32 to 256, eight lanes per clock.
- L-STF of 32 or 64 chips, STF and CEF of 128 or 256 chips, in any combination. The
  32-chip L-STF doubles the coarse CFO range to +-27.5 MHz. Frame fields outside their
  range are clamped when the configuration is applied.
- Power-normalized threshold detection with the window scan over one L-STF period,
  main-tone choice and a periodicity check; preemption by a new preamble after a
  longer check.
- Boundary detection by sign inversion, stream-combined coarse and fine CFO through a
  pipelined CORDIC, SCO from the CFO.
- Two-stage quadratic-regression timing per chain, applied with the SCO by a cubic
  B-spline Farrow resampler with an elastic buffer and sample slips.
- CEF channel estimation with prefix and postfix (exact zero-correlation window),
  power-ratio precursor search and joint ISI-free timing.
- 512-point eight-lane FFT engines, 2x2 MMSE weights per subcarrier, GI-based phase
  and noise tracking, max-log LLRs for Gray QPSK, 16-QAM and 64-QAM.
- Credit-based block admission, output FIFOs with reserved terminator beats, one
  status record and one TLAST per started frame.
- Pending and active configuration sets, per-frame snapshots, event counters.

## Using it

```
make test BUILD=small     # unit tests, model self-test, top-level cases of the 2x2 build
make test BUILD=large     # the same for the 4x4 build
make lint BUILD=small     # Verilator -Wall and slang
make elab BUILD=small     # elaboration check: no latch, loop, undriven or multiply driven net
make mutants              # deliberate one-line faults, each against its test
make measure BUILD=small  # long measuring runs outside CI
make coverage             # line and branch coverage of the small build
make formal               # bounded and inductive proofs at small sizes
make synth-unit UNIT=agc_detector   # synthesis of one unit
```

The commands of the simulator, synthesis and layout tools sit in `tools/`
(`tools/README.rst` lists versions and which tool runs each step). Python 3 with NumPy
and SciPy runs the reference model. The register map for software is `sw/agc_regs.h`.

## Documents

`doc/spec.rst` is the entry point; `doc/interface.rst` specifies ports, registers,
records and reset; `doc/units/` has one note per unit; `doc/design_review.rst` lists
review findings and their tests; `doc/verification.rst` is the test plan.

## Measured results

Only figures that a make target measured are listed. `make test` writes each top-level
case's measurements to `build/<build>/tests/<case>/result.txt`.

| figure | small build | large build | target | make target |
| --- | --- | --- | --- | --- |
| first LLR after the last CEF sample (every frame of every top-level case, worst, checked) | 280 cycles | 519 cycles | 300 / 700 | `make test` |
| record fields, event counters, IRQ_STATUS and STATUS against the model (top-level cases) | all match but the SNR in `status_stall_short_frames` | all match but the SNR in `status_stall_short_frames` and `cfo_ambiguity_inside` | all match | `make test` |
| `irq` against the replayed registers in every cycle, clears meeting a record push | match, 2 collisions | match, 1 collision | match, at least 1 collision | `make test` |
| `DROPPED_CYCLE` against the cycles with a chain not valid at the port | equal in every case | equal in every case | equal | `make test` |
| `FALSE_START` on noise-only input, 10^6 samples | 2 | 3 | none set, checked at most 191 and 371 | `make test` |
| input beats lost, `tready` low outside reset (every top-level case) | 0 | 0 | 0 | `make test` |
| 64-QAM, 64 blocks, sink ready 87 % of cycles at random | lossless | lossless | lossless | `make test` |
| 64-QAM, 4096 blocks, sink ready 87 % of cycles at random | lossless | lossless | lossless | `make measure` |
| 64-QAM, 256 blocks, sink stalled 128 of every 1024 cycles | lossless | lossless | lossless | `make test` |
| 64-QAM, 256 blocks, sink always ready | no gap, no overflow | no gap, no overflow | no gap, no overflow | `make test` |
| 16-QAM at 20.4 dB: RTL BER against the model's BER 0.5 dB lower | 119 ppm against 313 ppm | not run | RTL not above model | `make test` |
| 64-QAM at 25.1 dB: RTL BER against the model's BER 0.5 dB lower | 207 ppm against 417 ppm | not run | RTL not above model | `make test` |
| noise-only input, 10^6 samples | no frame started | no frame started | at most 1 false start per 10^7 | `make test` |
| noise-only input, 3x10^7 samples per chain: frames started (`STARTED`) | 0 (95 % bound 1.0 per 10^7) | 0 (95 % bound 1.0 per 10^7) | at most 1 per 10^7 | `make measure` |
| the same: recurring candidates released (`FALSE_START`) | 66 | 144 | | `make measure` |
| detection at -5 dB SNR, 600 QPSK frames: boundary and STF peak found, worst stream | 590 of 600, 98.3 % (95 % bound 97.2 %) | 596 of 600, 99.3 % (95 % bound 98.5 %) | at least 99 % per stream | `make measure` |
| the same: frame started inside its L-STF | 600 of 600 | 600 of 600 | | `make measure` |
| bad input: tones, clipping, dropout, level steps, Golay rewrite, resets (16 cases) | 15 pass, `tone_mid_frame_m10` listed | 15 pass, `tone_mid_frame_m10` listed | clean abort or flagged record | `make test` |
| seeded random regression, 3 seeds in CI | all pass | all pass | all pass | `make test` |
| seeded random regression, 20 long seeds | 19 pass, `random_long_104` listed | all pass | all pass | `make measure` |
| mutants killed by their tests (30 rows) | 27 killed, 2 proved equivalent, 1 waived | | all killed, at most 2 waived | `make mutants` |
| line and branch coverage, top-level cases and four unit tests | 99.7 % lines, 98.2 % branches (top-level cases alone 86.9 %, 97.7 %) | not run | 90 % | `make coverage` |
| formal proofs (FIFO order, status record reservation) | 2 proved by k-induction | | all proved | `make formal` |
| synthesis, per unit: worst setup slack at the slow corner | every unit positive, see `doc/implementation.rst` | | 220 MHz | `make synth-unit` |
| synthesis, whole top: cells, flops, area | 2,576,538 cells, 445,831 flops, 383,353 um^2 | 5,260,918 cells, 900,904 flops, 777,694 um^2 (two runs) | | `make synth` |
| synthesis, whole top: worst setup slack at the slow corner (timer, layout estimate) | -50 ps, +204 ps | +142 ps, +95 ps (worst of two runs) | 220 MHz | `make synth` |

Before the pruned CIR transform the first LLR came 288 cycles (small) and 580 cycles
(large) after the last CEF sample. While the sequencer took a boundary only in a period
with the reference chain's peak, 283 (small) and 288 (large) of the first 300 detection
frames were found, against 296 and 298 now. The BER figures come from a few hundred bit errors each, so they show the order of the
loss, not a tight bound. Detection and false starts are measured on the RTL as
`doc/verification.rst` describes, with a one-sided 95 % confidence bound beside each
rate. The random LLR and status backpressure rows hold only from the commit that seeds
the sinks' generators at the first clock edge. Before it, both sinks were ready in every
cycle whatever the case asked for.
With a 32-chip L-STF the model found no false start in 10^7 noise samples per chain
(small build, `python3 dv/model/agc_stats.py --what false --lstf32`, no make target).

## Known issues

Every failing test, missed target and feature not yet built:

- The cubic B-spline resampler cannot keep 16-QAM and 64-QAM frames error free once
  the SCO has moved its phase by more than about a tenth of a sample after the CEF.
  At one sample per chip its response near half the chip rate depends on the phase,
  and the channel is estimated at the CEF phase only. `sco_qam16_9mhz` (2.7 % bit
  errors), `sco_plus60_qam64` and `sco_minus60_qam64` fail, and `sco_qam64_9mhz` passes
  only against the model's own 12 % BER (`make test`, `dv/tests/known_issues.txt`). A fixed
  fractional offset hurts the same way, because the interpolator's tails fall outside
  the 64-tap CIR. Most 16-QAM and 64-QAM cases therefore keep `SCO_K = 0` and no
  fractional delay, with the reason in their `note`. A much longer interpolator or a
  per-block delay correction after the forward FFT would be needed, and neither has been
  tried in the RTL.
- The stage-1 fractional timing misses the 32-cycle load deadline that the other
  boundary loads meet, because the regression answers 17 cycles after its close, which
  follows the boundary. The STF's settling periods absorb it.
- At `N_L = 32` the search correlation has half the gain, so the detection target at
  -5 dB applies to the default `N_L = 64` only. On the reference model (small build,
  200 frames per point, `python3 dv/model/agc_stats.py --what detect --lstf32 --snr S`,
  no make target) a 32-chip L-STF is detected on the two chains in 31 and 42 % of
  frames at -5 dB, 96 and 98 % at -2 dB and in every frame at 0 dB. The RTL detector
  is checked at 0 dB by its unit test only.
- The top-level cases at the other lengths keep `SCO_K = 0` and no fractional delay,
  for the resampler issue above, so the lengths are not tested together with SCO
  correction and fractional timing.
- A new `S_L` or `N_L` applied during a frame is loaded in that frame only while every
  detector is idle, and otherwise when the frame ends. A preamble of the new format
  that arrives during the frame may then fail to preempt it.
- Stage 1 of the timing regression drops every report lying `N_L/2` or more after the
  boundary index of the first sign change in the L-STF. If the sequencer rejects that
  sign change because no member had its peak in the period, the reports dropped until
  the next one are lost to the fit. No test case produces such a period.
- At `N_L = 32` the coarse CFO of a preempting frame is 30 to 58 units of 2^-24 cycle
  per chip from the true CFO (`preempt_lstf32`), and the model's own estimate is 36
  units off. The record tolerance of 22 units was set for `N_L = 64`.
- Every unit meets 220 MHz at the slow corner in synthesis (`make synth-unit`). In the
  whole small top (`make synth BUILD=small`) the timer misses by 50 ps on 60 endpoints in
  the restoring divider of the timing regression. The layout estimate meets the clock with
  204 ps (see `doc/implementation.rst`). The
  large top does not fit one synthesis run under the 14 GB limit, so its back end is
  synthesized apart and the figures are summed over two runs. Both runs meet the
  clock, but the paths between the back end and the rest are not timed end to end,
  because the stitched netlist also ran out of memory in the timer. Layout (beyond one
  unit), RAM macro binding, equivalence checking and gate-level simulation have not
  been run.
- The line coverage target is met only with the unit tests counted. The top-level
  cases alone reach 86.9 % of lines (`make coverage`, small build), because most rows
  of the constant tables are read only by the table unit test. No test reaches the
  overflow path of the weight unit's block buffer, the SCO saturation, the shift
  limits of the GI noise scaling or the late fine CFO load of the frame sequencer.
- Coverage and formal proofs run as make targets, not yet in CI.
- Mutant M28 (a reset value in the channel estimator) is waived with a reason; M20 and
  M24 are proved equivalent in every mutant run.
- Unknown frame descriptor bits after an L-STF restart were once reported in four-state
  simulation, but the cause was not found and the effect is not reproduced. The
  frame sequencer's checker now asserts that every descriptor bit is known, and the
  four-state front-end unit test (`make unit-front_end`) passes it. The top-level
  tests start the design two-state, so they cannot show unknown bits.
- The record SNR is far below the model in one-block QPSK frames
  (`status_stall_short_frames`, both builds: 24 to 29 dB on streams 1 and 3 against 38
  to 40 dB) and at 13.7 MHz in the large build (`cfo_ambiguity_inside`, 30.2 dB against
  38.7 dB). Both cases are listed in `dv/tests/known_issues.txt`.
- At 40 dB the record SNR is 1.4 to 5 dB below the model (`clean_qam16`: 37.6 and
  37.9 dB against 39.4 and 39.3 dB). It passes only because the lower bound allows the
  rounding noise that the 0.5 dB loss budget permits, which the specification does not
  bound for this field.
- Fractional timing, slips and the SCO value are compared with what the specification
  says, but every passing case has no fractional offset and `SCO_K = 0` or frames too
  short for a slip, so these checks see zeros only.
- `FALSE_START` is checked against an upper bound only. `GI_ERROR` is uncertain in most
  records, so the `WARN` counter and the WARNING interrupt bit are checked within a
  range (the counter also exactly against the records seen on the port).
- In the large build `irq_clear_collision` meets the clear-and-set collision once. A
  change of the back-end timing can leave it without one, and the case then fails.
- Detection at -5 dB misses the 99 % target in the small build (`make measure`, 590 of
  600 on the worst stream). Every frame starts at the right index, but 7 end with
  `NO_BOUNDARY` (in one of them only the reference chain had joined), 2 with
  `STREAM_COUNT` and one more fails the STF check on stream 1. The large build reaches
  99.3 %, but its 95 % bound of 98.5 % does not show the target. The model has not been
  run on the measuring frames since the boundary rule changed.
- `random_long_104` (and its directed copy) fails in the small build on one bit in the
  last block of a frame whose final GI is cut after 14 chips. That block's phase comes
  from a missed GI, which the model's BER limit does not allow for.
- `tone_mid_frame_m10` fails: with a -10 dB tone from block 1 the record SNR is about
  2 dB above the model's. Which of the two follows the GI error rule of
  `doc/units/eq_demap.rst` is not settled yet.
- The random cases run without SCO and fractional timing until `RESAMPLER` is set in
  `dv/model/agc_random.py`, which waits for the resampler.
- `make test BUILD=small` now takes about five minutes at three jobs on a shared
  machine. The bad-input and random cases are 19 of its 62 entries.
- Gain requests are compared only in the bad-input and random cases, and never across a
  mid-run reset.
