Internal streams
================

The units talk over the buses below. Widths, field codes, the status record and the
frame context are defined once in ``rtl/agc_defs.vh``; this note gives their meaning
and timing. ``NC`` is ``NUM_CHAINS`` and ``NS`` is ``NUM_STREAMS``. Vectors of several
chains, streams or lanes are flattened with index 0 lowest. Every complex value is
``{Q, I}`` with I in the low half, two's complement.

Hierarchy
---------

.. code-block:: text

   agc_top
     agc_regs          AXI4-Lite, configuration sets, status FIFO, counters, interrupt
     agc_front_end     per chain: agc_input_cond, agc_golay_corr (search, slot A, slot B),
                       agc_detector, agc_derot_resamp
                       shared: agc_cfo_sco_est, agc_timing_regress, agc_frame_seq
     agc_chan_est      CIR capture, precursor search, cut, noise level
     agc_denoise       two-stage universal threshold (sits on the CIR stream)
     agc_fft_weights   block buffer, forward FFTs, CIR FFTs, MMSE weights, apply
     agc_eq_demap      inverse FFTs, GI tracking, LLRs, output FIFOs, records

Sample index
------------

The input conditioner counts every input sample that it accepts, starting at 0 with
the first accepted beat after reset. This count modulo 2^32 is the sample index. A
beat carries a 32-bit tag, the sample index of its lane 0, so lane ``j`` holds sample
``tag + j``. Every stream below that carries samples or correlations carries the tag
along, and units compare positions by tag (modular difference, never magnitude).

Chip index
----------

Everything after the resampler counts transmitter chips instead of ADC samples. The
resampler of every chain carries a chip counter that steps by 8 per output beat. When
it realigns at the boundary, the counter is set to the sample index of the first
sample it keeps, so at that point the chip index ``k`` and the sample index ``n`` of
the same sample agree. After that, chip ``k`` is read at input sample position

``n(k) = k - I(k) + D(k) + mu(k) + frac(c)``

where ``I`` and ``D`` count the insertions and deletions since the realignment, ``mu``
is the Farrow phase and ``frac(c)`` the chain's fractional offset. From the first CEF
chip on, ``mu`` is held and a slip falls between two chips inside a beat, at a data
block's window boundary, so ``I`` and ``D`` step at that chip. The position that the
SCO asks for is then ``n(k) + r(k)``, with ``r`` the residual delay that the resampler
reports on ``est_drift``. The relation holds to
within ``7 rho`` samples inside a beat (``units/derot_resamp.rst``). The estimation
stream, the slot correlators, the channel estimator, the block buffer and the field
times ``T``, ``T_data`` and ``T_end`` use chip indices. The search correlators, the
detectors, the boundary index ``p_b``, preemption and truncation detection stay in
sample indices. The two differ by at most the slips of one frame (126 at 60 ppm over
4096 blocks), so a comparison of a sample index with a chip time, such as the
preemption window, is off by that much at most.

A restart of the resampler (frame start) sets the chip counter the same way, to the
sample index of its first output sample, so the relation also holds before the
realignment.

A correlation output ``X[n]`` is indexed by the last input sample of its window:

``XA[n] = sum_{m=0}^{N-1} Ga[m] r[n-N+1+m]``, and ``XB`` likewise with ``Gb``.

So a sequence whose first chip arrives at sample ``t`` peaks at ``n = t + N - 1``.

Golay vector word
-----------------

A word holds the delay exponent ``e_k`` of stage ``k`` (bits ``3k+2:3k``) and its
weight bit ``c_k`` (bit ``24+k``, 1 meaning -1), for stages ``k = 0..7``. A sequence
of length ``N = 2^K`` uses stages ``0..K-1``, whose delays ``D_k = 2^e_k`` must be a
permutation of ``1, 2, ..., 2^(K-1)``. With ``w_k = 1 - 2 c_k``:

.. code-block:: text

   a_0[n] = b_0[n] = delta[n]
   a_k[n] = w_k a_{k-1}[n] + b_{k-1}[n - D_k]
   b_k[n] = w_k a_{k-1}[n] - b_{k-1}[n - D_k]
   Ga = a_K, Gb = b_K

Conditioned stream (agc_input_cond to the search correlator, detector and derotator)
-----------------------------------------------------------------------------------

============  ============  ======================================================
signal        width         meaning
============  ============  ======================================================
cond_valid    1             beat valid; low in cycles where not every chain was valid
cond_tag      32            sample index of lane 0
cond_data     192           8 samples of 12-bit I and Q, in ADC LSB, DC removed
============  ============  ======================================================

All chains' conditioners see the same valid pattern, so their tags are equal.

Correlator stream (agc_golay_corr)
----------------------------------

============  ============  ======================================================
signal        width         meaning
============  ============  ======================================================
m_valid       1             beat valid, ``AGC_CORR_LAT`` cycles after its input beat
m_tag         32            tag of the input beat that completed this output beat
m_xc          640           lane ``j`` at ``[80j+79:80j]``: ``{XB, XA}``, each
                            ``{Q, I}`` of 20 bits, exact (no scaling)
============  ============  ======================================================

Estimation stream (agc_derot_resamp to the slot correlators and the block buffer)
--------------------------------------------------------------------------------

Same layout as the conditioned stream (``est_valid``, ``est_tag``, ``est_data`` per
chain). Samples are derotated and resampled, 12-bit I and Q in ADC LSB, and
``est_tag`` is a chip index. The stream is realigned so that from the first STF chip
on, ``est_tag`` of every beat is congruent to the first STF chip index modulo 8, which
puts the STF, the CEF and every data block on beat boundaries. Tags step by exactly 8
from beat to beat across slips. A beat may be a bubble (``est_valid`` low), which
happens after a deletion and in the cycle of the realignment, so every unit on this
stream and on the slot stream advances on valid beats only.

``est_drift`` (16 bits, chain 0's ``m_drift``) rides with every beat: the signed residual
delay ``r`` in 2^-14 sample, 0 before the CEF. The block buffer writer takes one value
per data block from it.

Two levels carry the hold of the frame in progress to the back end's band-edge tracker
(``units/tracker.rst``) and to the copy alignment of the channel estimator. They are not
tied to a beat. Each is constant from the beat that holds the first CEF chip ``T`` to
the last beat of the frame's data. The block buffer writer takes both with the frame's
first data beat, and the channel estimator with its first captured slot beat.

==============  =====  ==============================================================
signal          width  meaning
==============  =====  ==============================================================
est_hold_phase  28     chain 0's held Farrow phase ``mu`` at ``T``, 2^-28 sample
                       (``u_buffer.mu_reg`` of ``agc_derot_resamp``), which every
                       chain shares
est_hold_drift  30     residual delay at ``T``, signed, 2^-28 sample, the
                       ``hold_drift`` that ``agc_frame_seq`` loads into the resamplers
==============  =====  ==============================================================

Both change only after the frame's end. ``mu`` restarts with the next frame's
restart, and ``hold_drift`` is loaded again with the next frame's fine SCO.

Slot stream (agc_front_end to agc_chan_est)
-------------------------------------------

============  ================  ==================================================
signal        width             meaning
============  ================  ==================================================
slot_valid    1                 beat valid
slot_tag      32                tag (sample index of lane 0)
slot_xc       NC x 2 x 640      chain ``c``, slot ``k`` (0 = A, 1 = B) at
                                ``[640(2c+k)+639 : 640(2c+k)]``, lanes as in the
                                correlator stream
============  ================  ==================================================

During the CEF, slot A of every chain holds the CEF pair and slot B its mate.

Frame descriptor (agc_front_end to agc_chan_est to agc_denoise to agc_fft_weights)
--------------------------------------------------------------------------------

A started frame sends exactly one descriptor down this path, as a single-cycle pulse
``*_ctx_valid`` with ``*_ctx`` (``AGC_CTX_W`` bits). A frame that reaches the CEF sends
it at the first CEF chip with the error field zero; a frame that ends before the CEF
sends it when it ends, with its error code. The front end raises ``fe_ce_abort`` with
a code when a frame that has sent its descriptor ends during the CEF; the channel
estimator then forwards that descriptor with the code and no CIR.

Extra fields that ride with the descriptor into the channel estimator:

==================  ==========  ==============================================
signal              width       meaning
==================  ==========  ==============================================
fe_stf_power        NC x 32     per chain, STF main-tone power in CIR units
                                squared (``|8 h|^2``), for the CEF power check
==================  ==========  ==============================================

CIR stream (agc_chan_est to agc_denoise to agc_fft_weights)
-----------------------------------------------------------

Per frame that reached the CEF and passed its checks, ``L_CIR`` taps of every CIR
are sent eight taps a cycle, on ``ceil(L_CIR/8)`` consecutive beats, all CIRs in
parallel, followed by nothing else. Taps past ``L_CIR`` in the last beat are zero.

============  ====================  ==========================================
signal        width                 meaning
============  ====================  ==========================================
cir_valid     1                     beat valid (no gaps inside a burst)
cir_first     1                     first beat of the burst
cir_last      1                     last beat of the burst
cir_taps      NC x NS x 8 x 32      CIR of chain ``c`` and stream ``s`` is number
                                    ``i = c NS + s``; tap lane ``j`` of beat ``b``
                                    (tap ``8b+j``) at ``[32(8i+j)+31 : 32(8i+j)]``
cir_nvar      NC x 24               per chain noise variance, UQ18.6 ADC LSB^2,
                                    valid with ``cir_first``
cir_ctx       AGC_CTX_W             frame descriptor, valid with ``cir_first``
============  ====================  ==========================================

A tap is ``8 h`` rounded, where ``h`` is the channel in ADC LSB per unit chip
(16-bit I and Q, 3 fractional bits). Tap 0 is the lag ``n_t`` of eq. 25, and the
descriptor's ``AGC_REC_NT`` field holds ``n_t`` relative to the main tone. The noise
variance is the per-sample variance of the received noise, in the units of the data.

A descriptor with a nonzero error code travels on the same bus as a one-beat burst
with ``cir_first`` and ``cir_last`` both high and zero taps; the back end then emits
the frame's terminator and record only.

The front end's slip grid takes ``n_t`` and the frame number from the channel
estimator's report (``nt_valid``, ``nt_ctx``), not from the CIR stream. In the small
build the report is the first beat of every burst. In the large build it is a pulse in
the cycle after ``n_t`` is found, ahead of the burst by the copy alignment's replay,
and an error burst is reported with its beat.

Data abort (agc_front_end to agc_fft_weights)
---------------------------------------------

``fe_data_abort`` is a single-cycle pulse with ``fe_data_abort_code`` (8 bits) when a
frame ends during its data field. Blocks completely written before it are still
equalized; the frame then ends with a terminator beat.

GI abort (agc_eq_demap to agc_front_end)
----------------------------------------

``eq_gi_abort`` is a single-cycle pulse with ``eq_gi_abort_frame`` (32-bit frame number)
when ``K_G`` GIs in a row were not found. The equalizer terminates that frame at once
(code ``TRUNCATED``) and discards whatever of it still arrives, terminator included.
If the front end is still in that frame's data field, it ends the frame with a data
abort of the same code.

Equalized bin stream (agc_fft_weights to agc_eq_demap)
------------------------------------------------------

============  ====================  ==========================================
signal        width                 meaning
============  ====================  ==========================================
eqb_valid     1                     beat valid; 64 beats per block, no gaps
eqb_first     1                     first beat of a block
eqb_last      1                     last beat of a block
eqb_bins      NS x 8 x 36           stream ``s``, lane ``j`` at
                                    ``[36(8s+j)+35 : 36(8s+j)]``, 18-bit I, Q
eqb_frame_last 1                    this block is its frame's last (with eqb_first)
eqb_ctx       AGC_CTX_W             frame descriptor, valid with eqb_first
eqb_beta_inv  NS x 16               ``1/beta_s``, UQ2.14, valid with ``eqb_last``
                                    of each frame's block 0
term_valid    1                     terminator token (no bins): the frame ends now
term_ctx      AGC_CTX_W             descriptor of the terminated frame, with code
============  ====================  ==========================================

Beat ``b``, lane ``j`` of a block holds subcarrier ``k = bitrev9(8b + j)``. The bins
are ``X[k] = sum_n 2^10 x[n] e^{-j 2 pi k n / 512}`` of the stream's equalized
512-chip window, where ``x`` is the unbiased estimate of the unit-energy symbol
scaled by ``beta_s``. So an inverse transform with ``1/512`` gives ``2^10 beta_s x[n]``,
and multiplying by ``eqb_beta_inv`` gives ``2^10 x[n]``. The window of block ``b``
starts ``64 + 512 b + n_t`` chips after the first data chip: 448 data symbols, then
the next GI.

A terminator always follows the frame's last block in order. ``term_valid`` and
``eqb_valid`` are never high together.

Record stream (agc_eq_demap to agc_regs)
----------------------------------------

``rec_valid`` is a single-cycle pulse with ``rec_data`` (``AGC_REC_W``). The record is
emitted after the frame's TLAST beat has been written into every output FIFO.

Reservations
------------

A frame starts only when ``agc_regs`` has a free status slot (``rec_slot_free``) and
``agc_eq_demap`` has one free terminator beat in every output FIFO
(``term_slot_free``). The front end pulses ``frame_reserve`` to both when it starts a
frame. Reserved terminator beats are excluded from the room used for block admission.

Events
------

Single-cycle pulses to ``agc_regs`` for the counters: ``ev_false_start``,
``ev_preempt``, ``ev_missed_det``, ``ev_slip``, ``ev_dropped_cycle``, ``ev_clip``
(per chain), ``ev_dropout`` (per chain). Started, completed and aborted frames are
counted from ``frame_reserve`` and from the records' error codes.
