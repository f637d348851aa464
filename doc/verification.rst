Verification
============

The receiver is checked against a transaction-level reference model written in Python
(NumPy and SciPy) from the specification documents, without reading the RTL. The model
builds frames, passes them through the team's own sparse MIMO channel and a 10-bit ADC,
and writes one case folder per test (see the case file note). The top-level testbench
replays the ADC beats and register writes and compares the LLR beats and status records
with the folder's expectations. A double-precision receiver of the same algorithms
decodes every generated stimulus as well, so each case is checked for consistency
before it reaches the simulator, and it gives the reference BER for the
implementation-loss tests.

Model
-----

=======================  ==============================================================
file                     content
=======================  ==============================================================
``agc_golay.py``         Golay pair from a vector word, correlation, CEF fields, and
                         the CEF combination ``C(tau)`` of the frame format note
``agc_config.py``        configuration words, defaults read from
                         ``rtl/agc_cfg_defaults.vh``, field decoding, register map
``agc_tx.py``            frame builder for both builds, Gray mapping
``agc_channel.py``       sparse MIMO channel, fractional timing, CFO, SCO, AWGN, ADC
``agc_rx.py``            double-precision receiver (detection to LLRs)
``gen_case.py``          case folders for the testbench
``agc_stats.py``         BER curves, detection rate and false starts at model level
``selftest.py``          the model's own invariants
=======================  ==============================================================

Case definitions (names, seeds, channel and frame parameters, builds) are kept in
``dv/tests/cases/cases.json``. Generated folders go to ``build/`` at test time only.
A case is generated with

.. code-block:: text

   python3 dv/model/gen_case.py --case clean_qam16 --build small --out build/small/tests/clean_qam16

and the self-test runs with ``python3 dv/model/selftest.py``.

Stimulus
--------

Every stream sends the frame of the frame format note with its own random bits. The
channel has, per chain and stream, a main tap and a few echoes between 4 and 40 chips
after it (-24 to -12 dB), and an optional precursor. The diagonal CIR has unit energy
and the cross CIRs are 15 dB below, because the analog combiner has already separated
the streams. The SNR is the diagonal energy over the noise variance per sample. The
ADC is scaled so that the rms of signal plus noise is a quarter of full scale, and it
rounds and clips to 10 bits.

The carrier offset rotates the received samples. The sampling-clock offset is tied to
it through the carrier implied by ``SCO_K`` (eq. 23), and the time base is anchored on
the boundary chip of each frame so that the boundary index is an exact integer.
Fractional offsets and the SCO are rendered by band-limited interpolation of the chip
sequence. Cases that write ``SCO_K = 0`` have no SCO, which is what the current RTL
(integer timing, no resampler) expects.

Every case starts with a noise lead-in, and a transmitter cut or a preemption stops
the signal while the ADC keeps delivering noise. Register writes set every
configuration word that differs from its reset value and then RUN, all at beat 0.
Writes between frames go 64 beats before the next frame, followed by CTRL with RUN and
APPLY.

Expected values
---------------

Expectations come from the transmitted frames and the rules of the specification,
never from the RTL.

- The boundary index is the sample index of the last L-STF chip on the main path,
  counted from the first beat accepted after reset.
- ``n_t`` follows eq. 24 in the channel estimator's form ``P_n r_p > 256 P_m``
  applied to the true diagonal taps. It is 0 unless a case places a precursor that
  passes.
- The hard decisions of the LLR beats are the transmitted bits, 64 per beat in stream
  bit order. An aborted frame adds one beat of zero LLRs with TLAST and TUSER. A frame
  whose final GI is missing ends on its last LLR beat with TLAST and TUSER.
- A preempted frame keeps the blocks whose FFT window ended before the new preamble.
  The generator refuses a case in which a window ends within ``K_V + 2`` periods after
  the new preamble, because the abort time is not fixed to the sample.
- Warning bits are given with a mask of the bits that are certain. The CFO range bit
  is left out within 0.2 MHz of the limit. ``GI_ERROR`` is never checked because it
  depends on the fixed-point noise floor.
- The CFO is checked against the fine field of the record in units of 2^-24 cycle per
  chip, with a tolerance of 50 (about 5 kHz) at high SNR and 200 below 30 dB.

Exact and statistical checks
----------------------------

=====================================  ================================================
compared exactly                       compared statistically
=====================================  ================================================
number of LLR beats, TLAST, TUSER      hard decisions of cases with ``exact = 0``,
per stream                             against ``max_ber_ppm``
hard decisions of ``exact = 1`` cases  CFO, against ``cfo_tol``
record count and order, frame number,  detection rate at -5 dB and false starts per
error code, detection mask, boundary,  10^7 noise samples (model level, see below)
``n_t``, delivered blocks, masked
warning bits
=====================================  ================================================

For the implementation-loss cases the generator decodes the same frames, channels and
bits with the SNR lowered by 0.5 dB and writes that BER as ``max_ber_ppm``. The case
SNR is chosen so that the model is near 1.96e-4 on these frames.

Model self-test
---------------

``selftest.py`` checks:

- every default vector word gives a complementary pair at its default length, and the
  CEF fields U and V are periodic complementary and have zero periodic cross-correlation
  with the mate's U and V;
- on noiseless input the CEF sum is exactly ``8 N_C g`` (``16 N_C g`` in the large build)
  and the mate terms are exactly zero, at every lag within ``N_C`` of every tap,
  precursor lags included, with a single path and with a precursor and echoes. In the
  large build this includes zero leakage from stream 1 into stream 3;
- the counted rank (64-bin histogram of a 6-bit power index, prefix sum) equals the
  sorted rank on 200 random CIRs;
- the slip log of the resampler model gives output count = input count + insertions -
  deletions from -60 to +60 ppm;
- the double-precision receiver decodes clean QPSK, 16-QAM and 64-QAM frames in both
  builds with no bit error and the expected boundary, ``n_t`` and CFO.

Model-level measurements
------------------------

``agc_stats.py`` measures what is too long for the simulator.

=============================  =================  =====================================
quantity                       command            result (small build)
=============================  =================  =====================================
SNR at BER 1.96e-4, 16-QAM     ``--what ber``     19.05 dB (3 frames of 64 blocks per
                                                  point)
SNR at BER 1.96e-4, 64-QAM     ``--what ber``     24.4 dB
detection per chain at -5 dB   ``--what detect``  0.26 and 0.32 with the reset value of
                                                  DET1, 0.99 with a peak-to-mean
                                                  floor of 4 (200 frames)
false starts per 10^7 samples  ``--what false``   0 per chain (305666 candidates
                                                  released)
=============================  =================  =====================================

The RTL runs the ``noise_only`` case (10^6 samples per chain) and must produce no
record and no LLR beat.

Test plan
---------

All cases run in the small build and, unless marked, in the large build too.

.. list-table::
   :header-rows: 1
   :widths: 22 40 24 14

   * - test
     - what it checks
     - covers
     - build
   * - ``selftest``
     - model invariants listed above
     - N delta and zero mate terms, counted rank, slip count, DR-5
     - model
   * - ``clean_qpsk``, ``clean_qam16``, ``clean_qam64``
     - high-SNR frame with CFO up to 8.3 MHz and integer offset, exact bits, record
     - end-to-end function, first-LLR latency (``frames.txt``)
     - both
   * - ``sco_qam16_9mhz``
     - 8.9 MHz with the SCO tied to it (59 ppm), exact bits
     - DR-4, SCO
     - both
   * - ``sco_qam64_9mhz``
     - -8.9 MHz and -59 ppm at 64-QAM, BER against the model
     - DR-4, SCO
     - both
   * - ``cfo_over_limit``
     - 11 MHz, decoded, CFO range warning set
     - frequency plan
     - both
   * - ``cfo_ambiguity_inside``
     - 13.70 MHz, decoded, CFO range warning set
     - corner: offset at the 64-chip limit
     - both
   * - ``cfo_ambiguity_alias``
     - 13.80 MHz aliases to -13.70 MHz, the STF peak is lost, stream-count abort with a
       terminator beat
     - corner: offset at the 64-chip limit
     - both
   * - ``noise_only``
     - 10^6 noise samples, no record and no output
     - false starts, noise-only input
     - both
   * - ``preempt_data``
     - second preamble in block 3 of frame 1: three blocks, terminator, ``PREEMPTED``,
       frame 2 decoded
     - second preamble mid-frame, invariant: one record and one TLAST per frame
     - both
   * - ``preempt_cef``
     - second preamble in the CEF: terminator only, ``PREEMPTED``, frame 2 decoded
     - corner: preamble during the CEF
     - both
   * - ``missing_stream``
     - stream 2 silent in the STF: ``STREAM_COUNT``, terminator
     - stream-count check
     - both
   * - ``truncated_last_block``
     - transmitter stops in the last block: all blocks, TUSER on the last beat,
       truncation warning
     - DR-8
     - both
   * - ``truncated_final_gi``
     - transmitter stops in the final GI: as above
     - DR-8
     - both
   * - ``truncated_cef``
     - ``N_B = 1``, transmitter stops after two CEF segments: ``NO_CEF``, terminator
     - DR-8
     - both
   * - ``back_to_back_mod_change``
     - 16-QAM then 64-QAM 200 samples later, writes and APPLY between them
     - DR-7
     - both
   * - ``llr_stall_back_to_back``
     - two 16-block frames, LLR sink stalled 600 cycles every 3000
     - DR-6
     - both
   * - ``backpressure_qam64``
     - 64 blocks of 64-QAM, sink ready 87 % of cycles, lossless
     - DR-2, output rate target
     - both
   * - ``backpressure_qam64_long``
     - as above with 4096 blocks (long measuring run, not in the default list)
     - DR-2
     - both
   * - ``full_rate_long``
     - 256 blocks of 64-QAM, sink always ready, no gap and no overflow
     - DR-1, throughput target
     - both
   * - ``status_stall_short_frames``
     - ten one-block frames, status sink ready 2 % of cycles, every record in order
     - DR-9, invariant: one record per frame
     - both
   * - ``reset_mid_traffic``
     - reset in frame 1's data, registers rewritten, only frame 2 expected
     - reset under traffic
     - both
   * - ``precursor_edge``
     - -3 dB precursor at lag ``-W_P`` with ``r_p = 4.0``: ``n_t = -16``, exact bits
     - corner: precursor on the window edge
     - small
   * - ``ber_qam16``, ``ber_qam64``
     - four 64-block frames at the model's BER 1.96e-4 SNR, BER below the model's BER
       at 0.5 dB less
     - implementation-loss target
     - small

Not covered yet
---------------

- fractional timing of half a sample and a slip on a block boundary (the RTL applies
  integer timing and has no resampler yet),
- implementation loss with SCO and fractional timing, and BER cases for the large
  build,
- narrowband interferer, saturated ADC and dropout cases.
