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
| first LLR after the last CEF sample (every top-level case, worst) | 296 cycles | 588 cycles | 300 / 700 | `make test` |
| input beats lost, `tready` low outside reset (every top-level case) | 0 | 0 | 0 | `make test` |
| 64-QAM, 64 blocks, sink ready 87 % of cycles at random | lossless | lossless | lossless | `make test` |
| 64-QAM, 4096 blocks, sink ready 87 % of cycles at random | lossless | lossless | lossless | `make measure` |
| 64-QAM, 256 blocks, sink stalled 128 of every 1024 cycles | lossless | lossless | lossless | `make test` |
| 64-QAM, 256 blocks, sink always ready | no gap, no overflow | no gap, no overflow | no gap, no overflow | `make test` |
| 16-QAM at 20.4 dB: RTL BER against the model's BER 0.5 dB lower | 119 ppm against 313 ppm | not run | RTL not above model | `make test` |
| 64-QAM at 25.1 dB: RTL BER against the model's BER 0.5 dB lower | 207 ppm against 417 ppm | not run | RTL not above model | `make test` |
| noise-only input, 10^6 samples | no frame started | no frame started | at most 1 false start per 10^7 | `make test` |
| mutants killed by their tests (30 rows) | 27 killed, 2 proved equivalent, 1 waived | | all killed, at most 2 waived | `make mutants` |
| line and branch coverage, top-level cases | 86.7 % lines, 97.7 % branches | not run | 90 % | `make coverage` |
| formal proofs (FIFO order, status record reservation) | 2 proved by k-induction | | all proved | `make formal` |
| synthesis, per unit: worst setup slack at the slow corner | every unit positive, see `doc/implementation.rst` | | 220 MHz | `make synth-unit` |

The BER figures come from a few hundred bit errors each, so they show the order of the
loss, not a tight bound. Detection at -5 dB (99 %) and the false-start rate per 10^7
noise samples were measured on the reference model, not on the RTL. With a 32-chip
L-STF the model found no false start in 10^7 noise samples per chain
(`python3 dv/model/agc_stats.py --what false --lstf32`).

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
  -5 dB holds for the default `N_L = 64` only. On the reference model (200 frames per
  point, `python3 dv/model/agc_stats.py --what detect --lstf32 --snr S`, no make target)
  a 32-chip L-STF is detected per chain in 40 to 50 % of frames at -5 dB, 99 % at
  -2 dB and 100 % at 0 dB, against 99 % at -5 dB for 64 chips. The RTL detector is
  checked at 0 dB by its unit test only.
- The top-level cases at the other lengths keep `SCO_K = 0` and no fractional delay,
  for the resampler issue above, so the lengths are not tested together with SCO
  correction and fractional timing.
- A new `S_L` or `N_L` applied during a frame is loaded in that frame only while every
  detector is idle, and otherwise when the frame ends. A preamble of the new format
  that arrives during the frame may then fail to preempt it.
- Every unit meets 220 MHz at the slow corner in synthesis (`make synth-unit`), the
  4x4 weight cell with only 3 ps in the layout estimate. The whole top runs out of
  memory in synthesis on the build machine, so it is synthesized unit by unit. Layout
  (beyond one unit), RAM macro binding, equivalence checking and gate-level
  simulation have not been run.
- Line coverage is 86.7 % against the 90 % target (`make coverage`, small build);
  branch coverage is 97.7 %. Most missed lines are rows of constant tables.
- Coverage and formal proofs run as make targets, not yet in CI.
- Mutant M28 (a reset value in the channel estimator) is waived with a reason; M20 and
  M24 are proved equivalent in every mutant run.
- A Golay vector rewritten in mid-frame has no top-level test, and resets during an
  AXI4-Lite write, during the L-STF or CEF and in the middle of a status record are
  not tested.
- The channel estimator counts the first beat of a capture as late if it is armed
  while the slot stream is still inside an aborted frame's window. The front end's
  field timing does not produce this, and no test exercises it.
- After an L-STF restart some frame descriptor bits are unknown (X) in four-state
  simulation; the fields that the record carries are known.
- The reference model's detector lacks the RTL's rescan of a candidate beside the peak,
  so on some channels it finds no frame where the RTL does (the expected values come
  from the transmit timing, not from the model's receiver). Frame 0 of `lstf32_qam16`
  in the large build is one of them.
