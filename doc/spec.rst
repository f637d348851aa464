Aubergine-CHEST design specification
====================================

Aubergine-CHEST receives two or four ADC chains at 1.76 GS/s, finds a multi-stream
Golay preamble, synchronizes in time and frequency, estimates every chain-to-stream
channel and equalizes 512-chip single-carrier blocks in the frequency domain into
6-bit LLRs per stream. One clock (``clk``, 220 MHz) carries eight complex samples per
chain in every cycle. The small build has two chains and two streams, the large build
four and four, from one source (``agc_top`` parameters ``NUM_CHAINS`` and
``NUM_STREAMS``).

The algorithms follow the first reference document (Golay-correlation based
synchronization and channel estimation for multi-stream sub-THz receivers): threshold
detection with the adaptive window scan (eqs. 6 to 8), quadratic-regression timing
(eqs. 9 to 18), the boundary test (eq. 20), stream-combined CFO (eq. 22) and SCO
(eq. 23), power-ratio precursor search (eqs. 24, 25), the shared multi-length Golay
correlator and counted-rank threshold selection for denoising (eq. 27).

Documents
---------

=======================  ===============================================================
document                 content
=======================  ===============================================================
interface.rst            ports, registers, status record, LLR beats, reset, collisions
frame_format.rst         preamble, CEF construction, data blocks, timing reference
streams.rst              buses between the units, sample index, frame descriptor
units/\*.rst             each unit's function, formats, thresholds and latency
design_review.rst        review findings, their fixes and the tests that cover them
verification.rst         test plan and how expected values are produced
case_files.rst           files exchanged between the reference model and testbench
=======================  ===============================================================

Data flow
---------

.. code-block:: text

   ADC chain c --> input conditioner --+--> search correlator (S_L) --> detector --+
                                       |                                           |
                                       +--> derotator --> slot A, slot B corr. ----+--> CFO/SCO estimator
                                              |                |                   |        |
                                              |                +--> channel est. --+   frame sequencer
                                              |                        |
                                              +--> block buffer --> forward FFT --> apply W --> inverse FFT
                                                                        ^                          |
                                                  CIR FFTs --> MMSE weights --> W memory      GI tracking, LLRs
                                                                                                   |
                                                                                     output FIFO per stream

The search path runs in every cycle, whether or not a frame is in progress, so a new
preamble is seen during any field. The estimation path (derotator, slot correlators,
block buffer) follows the frame sequencer's field timing. There is no delay line
between the two paths.

Frame sequence
--------------

==========  ==========================================================================
phase       what happens
==========  ==========================================================================
search      every chain's detector scans for the L-STF; the first chain to verify
            starts a frame if a status slot and a terminator beat per output FIFO are
            free
L-STF       per period the stream-combined autocorrelation of the main-tone peaks is
            accumulated and the boundary test runs
boundary    coarse CFO and the integer alignment are loaded into the derotators, and
            slot A gets each chain's STF sequence
STF         three periods settle, the fine CFO accumulates and closes three periods
            before the CEF, every chain's STF peak is checked
CEF         slot A and slot B correlate the CEF pair and its mate; the channel
            estimator builds every CIR, finds ``n_t`` and the noise level
data        blocks are buffered, transformed, equalized and demapped; the detector
            keeps searching for preemption
==========  ==========================================================================

Sampling drift
--------------

Every chain is sampled at one sample per chip, and we take the overall pulse of the
radio to be a raised cosine with an excess bandwidth of 0.2 (``frame_format.rst``). The
resampler holds its phase from the CEF on and slips whole samples between two FFT
windows, and the delay correction removes each block's residual delay as a linear phase
across its bins. What the pulse folds onto the band edge turns with the sampling phase,
so the band-edge tracker (``units/tracker.rst``) recomputes the band-edge weights of
every block for its own phase. The large build moves the two copies of its CEF to the
phase of the CEF's centre before it combines them (``units/chan_est.rst``). The CIR cut
starts a precursor margin of 6 lags ahead of ``n_t``, which keeps the pulse's tails.

Configuration ranges
--------------------

The configuration words are listed in ``interface.rst``. The frame fields take these
values. A field outside its range is clamped to the nearest end of the range when the
pending set is copied to the active set, as ``interface.rst`` describes.

==================  ============  =========  ============================================
field               range         default    note
==================  ============  =========  ============================================
``N_L``             32, 64        64         the coarse CFO lag, see the frequency plan
``N_S``             128, 256      128
``N_C``             128, 256      128        CIR window of ``N_C`` lags
``R_L``             8 to 255      32         copies before the inverted one
``R_S``             14 to 255     14         three settle, eight fine peaks, three close
``R_X``             0 to 255      4          extra periods before the no-boundary abort
``N_B``             1 to 4096     16
``L_CIR``           1 to 64       64
``W_P``             0 to 32       16
modulation          0, 1, 2       1          QPSK, 16-QAM, 64-QAM
==================  ============  =========  ============================================

Frequency plan
--------------

The 64-chip coarse estimator is unambiguous to +-1.76 GHz / (2 x 64) = +-13.75 MHz.
A +-60 ppm offset at a 150 GHz carrier is 9 MHz, which is the default CFO limit, and
reception is specified up to that limit. A larger estimate sets the CFO range warning
and does not abort the frame. Near the ambiguity limit the L-STF correlation loses gain,
and a detector can lock on a sidelobe four samples before the peak
(``units/detector.rst``, Candidate search), so such a frame may end with an error code.
Carriers above about 229 GHz (where 60 ppm reaches 13.75 MHz) are outside the range of
the default length.

With ``N_L = 32`` the coarse lag halves and the range doubles to +-27.5 MHz, which
covers +-60 ppm up to about 458 GHz. The fine step over ``N_S`` chips is unambiguous
to +-6.875 MHz around the coarse estimate at ``N_S = 128`` and +-3.44 MHz at 256, both
far above the error of the coarse estimate at the operating SNR. The shorter L-STF
period halves the correlation gain of the search path. An L-STF at 0 dB then gives the
detector the mean metric that one at -5 dB gives at ``N_L = 64``, so the detection
target at -5 dB applies to the default length (see ``units/detector.rst``).

Errors
------

Every started frame ends with exactly one status record and one TLAST beat on every
stream. The error codes, their priority and the warning bits are listed in
``interface.rst``; each unit's document says when it raises them.

Narrowband interference
-----------------------

A continuous tone on the ADC input is rated by its power over the received signal
power of the chain (interference-to-signal ratio, ISR), both taken after the gain
control has settled. The tone's own peak-to-mean ratio is near 1, so it never starts a
frame by itself. Its effect on a preamble follows from the detector thresholds
(``units/detector.rst``). The tone raises the 64-sample power that normalizes the
L-STF peak, and its correlation with ``S_L`` raises the mean of ``P`` that the
peak-to-mean floor compares with.

=====================  =====================================================================
ISR                    outcome with the reset thresholds
=====================  =====================================================================
-10 dB or below        every frame is detected as without the tone, and the tone biases the
                       CFO estimates. After the equalizer the tone adds an error of relative
                       amplitude ``10^(ISR/20)`` times the gain of the inverse channel onto
                       each stream, so at high SNR the hard decisions of a stream are exact
                       while that error stays below ``10^(-10/20)`` for QPSK,
                       ``10^(-20/20)`` for 16-QAM and ``10^(-26/20)`` for 64-QAM
above -10 dB, below    not fixed: a frame may decode, decode with errors, end with an
+20 dB                 error code or not start
+20 dB or above        no frame starts, because the L-STF peak stays below the verify
                       threshold or the peak-to-mean floor in every period
=====================  =====================================================================

Whatever the ISR, every started frame ends with one status record and one TLAST beat
on every stream. A tone that starts in mid-frame and clips the ADC ends the frame with
``INPUT`` through the saturation rule of ``units/input_cond.rst``.
