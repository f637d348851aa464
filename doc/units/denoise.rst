Denoiser
========

The denoiser (``agc_denoise``) sits on the CIR stream between the channel estimator and
the FFT and weight unit. It applies the two-stage universal threshold of the first
reference document (eqs. 26 and 27, Fig. 13) to every CIR of a burst, with all CIRs in
parallel and eight taps a cycle each. We find the median with the indexing-count method
of that document (section IV.E). Every tap power is mapped to a 6-bit index and counted
into a bank of 64 counters per CIR, and a prefix sum over the bank gives the median rank
without sorting. The burst waits in a buffer while the thresholds are worked out, and
then leaves with every tap at or below its CIR's final threshold set to zero.

Ports
-----

===================  ===================  ================================================
port                 width                meaning
===================  ===================  ================================================
``frame_cfg``        768                  configuration snapshot, L_CIR is read from it
``s_cir_*``          streams note         CIR stream from the channel estimator
``m_cir_*``          streams note         denoised CIR stream, same layout
===================  ===================  ================================================

There is no backpressure on either side. ``NC`` is ``NUM_CHAINS`` and ``NS`` is
``NUM_STREAMS``, and CIR ``i = c NS + s`` is numbered as in the streams note.

==============  =======  =============================================================
parameter       default  meaning
==============  =======  =============================================================
``BYPASS``      0        1 forces every threshold to zero, so taps pass unchanged with
                         the same latency
==============  =======  =============================================================

``frame_cfg`` has no spare field for a run-time bypass, so the unit always denoises in
operation. ``BYPASS`` is meant for comparison runs.

Configuration
-------------

``L_CIR`` (FRAME2 [22:16], 1 to 64) is taken from ``frame_cfg`` in the cycle of the first
beat of a good burst. Only taps ``0 .. L_CIR - 1`` are counted, so a CIR shorter than
eight taps is ranked over the taps that are present. The other fields of ``frame_cfg``
are not used.

Algorithm
---------

For tap ``n`` of a CIR, with I and Q as carried on the stream (``8 h``), the power is
``P = I^2 + Q^2`` (32 bits, at most ``2^31``). Its index is

.. code-block:: text

   idx(P) = 0                               P = 0
   idx(P) = min(63, 2 e + m + 1)            e = floor(log2 P), m = bit e-1 of P (0 when e = 0)

so bin ``k > 0`` holds ``[2^e (1 + m/2), 2^e (1.5 + m/2))`` with ``k = 2 e + m + 1``.
Bins are half an octave wide, and the median is read to within one bin. We represent
every value in bin ``k`` by its midpoint ``(5 + 2 m) 2^(e-2)``, and bin 0 by zero.

The threshold for a median bin ``k`` over ``N`` taps is

.. code-block:: text

   G(N)      = round(4096 * 2 ln(N) * sqrt(2) / sqrt(ln 4))     N >= 2, else 0
   lam(k, N) = 0                                                k = 0
   lam(k, N) = min(2^32 - 1, floor((5 + 2 m) G(N) 2^e / 2^14))  k > 0

This is eq. 27 (``sigma^2 = sqrt(2) median / sqrt(ln 4)``) times the universal factor
``2 ln N``, with both constants in the one table ``G`` (UQ4.12, 16 bits, ``G(64) = 40922``).
The table is ``rtl/agc_denoise_gain.v``, written by ``dv/gen/gen_denoise_tables.py``.

With ``L = L_CIR`` the two stages are:

#. The rank is ``r1 = floor((L - 1) / 2)``, the lower median. ``k1`` is the smallest bin
   whose cumulative count exceeds ``r1``. Then ``lambda1 = lam(k1, L)``.
#. The first-stage threshold is placed on the upper edge of the bin ``q1 = idx(lambda1)``.
   The noise taps are those with ``idx(P) <= q1``, so their count ``N2`` is the
   cumulative count at ``q1`` and their histogram is bins ``0 .. q1`` of the same bank.
   With ``r2 = floor((N2 - 1) / 2)`` (0 when ``N2 = 0``), ``k2`` is the smallest bin whose
   cumulative count exceeds ``r2``, and ``lambda2 = lam(k2, N2)``.

A tap is set to zero when ``P <= lambda2`` (eq. 26). Taps past ``L_CIR`` arrive as zero
and stay zero. ``N2 = 0`` happens only for ``L_CIR = 1``, and ``lambda2`` is then 0.

The ranks stay over the cut. With the raised-cosine pulse and the precursor margin, a
cut sampled half a sample off the chip grid holds dense tails, and we checked whether
its median lands on them and zeroes tails that carry energy. The model decoded
``clean_qam64`` (64-QAM, 40 dB SNR, small build) with the ranks over the cut and with
the ranks over the ``N_C - L_CIR`` lags outside it, which hold noise only:

=================  ======================  ======================
fractional delay   ranks over the cut      ranks outside the cut
                   (worst block)           (worst block)
=================  ======================  ======================
0.25               EVM -36.9 dB, 0 errors  EVM -37.0 dB, 0 errors
0.50               EVM -13.6 dB            EVM -13.7 dB
=================  ======================  ======================

The difference is within the spread of one noise draw, because the pulse's tails fall
as the cube of the lag. Review finding R4-6 saw the rank over the cut zero the tails of
the full-band sinc, which fall only as the lag. The EVM at half a sample is the
folded null of the frame format note, which no threshold affects.

Noise variance
--------------

``m_cir_nvar`` is ``s_cir_nvar`` unchanged. The channel estimator averages the exact power
of every lag outside the cut over all CIRs of a chain, at least ``N_C - L_CIR`` lags per
CIR, and scales it to the data's noise variance. Our estimate is a median read to within
one half-octave bin over at most 64 taps. Also note that for complex Gaussian noise the
median of ``|w|^2`` is ``sigma^2 ln 2``, so eq. 27 returns about ``0.83 sigma^2``. That
bias is harmless inside the threshold but would pull the MMSE weights, so we keep the
estimator's value.

Error descriptors
-----------------

A beat with ``s_cir_first`` and ``s_cir_last`` high and a nonzero ``AGC_REC_ERROR`` in
``s_cir_ctx`` is not counted. It passes through the same buffer, so it stays in order
with the bursts around it, and leaves unchanged (taps, noise variance and descriptor).

Timing
------

=============================================  ==========================================
quantity                                       value
=============================================  ==========================================
``s_cir_last`` to ``m_cir_first``, good burst  14 cycles
error beat in to out, buffer empty             4 cycles
beats of one burst out                         consecutive, ``ceil(L_CIR / 8)``
buffer                                         16 beats
threshold queue                                2 bursts
=============================================  ==========================================

The last beats of two good bursts must be at least 5 cycles apart, because the prefix
sums of a burst are read until step 6 below. The channel estimator sends one burst per
CEF capture, which is at least 32 beats long, so the rule holds with a wide margin. An
error beat queued behind a burst waits for it. A good burst leaves 14 cycles after its
last beat unless beats still ahead of it in the buffer hold it back, which needs
bursts closer than about 24 cycles.

Implementation
--------------

Cycle ``t`` is the cycle of ``s_cir_last``.

==========  ==========================================================================
cycle       step
==========  ==========================================================================
``t``       tap powers (one multiply and add per I and Q)
``t+1``     power indices, write of taps, powers and descriptor into the buffer
``t+2``     counter update (one-hot match, eight-input count, add)
``t+3``     step 0, prefix sum distances 1, 2, 4
``t+4``     step 1, prefix sum distances 8, 16, 32
``t+5``     step 2, ``k1`` by binary search on the comparisons with ``r1``
``t+6``     step 3, ``lambda1``
``t+7``     step 4, ``q1``
``t+8``     step 5, ``N2``
``t+9``     step 6, ``k2`` and ``G(N2)``
``t+10``    step 7, ``lambda2``
``t+11``    thresholds enter the queue
``t+12``    buffer read of the first beat
``t+13``    compare and zero
``t+14``    ``m_cir_first``
==========  ==========================================================================

The counters of the first beat of a burst are loaded rather than added to, so a bank
needs no clearing between bursts. The buffer is three ``agc_ram_1r1w`` instances (taps,
powers, descriptor with noise variance). The powers are stored rather than computed
again at the output. The per-beat flags sit in flops, so the read side sees whether the
head beat starts a good burst and must wait for its thresholds.

Verification
------------

The unit test (``dv/unit/denoise``) runs a small (2x2), a large (4x4) and a small
``BYPASS = 1`` instance side by side. Its NumPy model follows the rules above but takes
each median from a sort rather than a count. The test compares, for every CIR of every
burst, the counted bins ``k1``, ``q1``, ``k2``, the count ``N2`` and both thresholds with
the sorted-rank values. The output taps, noise variance and descriptor must match
exactly, and the latency of every good burst that was not held back is checked against
14 cycles. Before any vector is written, the model itself compares counted and sorted
ranks on 20,000 random CIRs.

The CIRs are sparse channels in complex noise (noise from 0.5 to 3000 tap units),
all-zero, flat (all taps equal), small integers that fall on bin edges, uniform over the
full range, and full-scale taps (``P = 2^31``). ``L_CIR`` covers 1 to 64 with weight on 1
to 9 and on the multiples of 8 and their neighbours. Error beats with random taps are
placed before and right behind good bursts, and every ninth burst has the shortest legal
spacing, which fills the threshold queue.

==========  ======  ======  ==========  =========
instance    bursts  CIRs    beats out   result
==========  ======  ======  ==========  =========
small       140     560     640         pass
large       110     1760    527         pass
bypass      40      160     179         pass
==========  ======  ======  ==========  =========

A synthesis estimate at the slow corner, with the buffer RAMs as black boxes, meets the
220 MHz clock in both builds. Most of the area is in the counter banks and their prefix
sums, one per CIR.

=======  ========  =========  =====================
build    cells     registers  slack at 4545 ps
=======  ========  =========  =====================
small    74,729    10,892     631 ps
large    286,824   39,320     667 ps
=======  ========  =========  =====================

The bound checker ``dv/checkers/agc_denoise_chk.sv`` holds the stream rules on both
sides, ``L_CIR`` in range, the burst length against ``L_CIR``, the 5-cycle spacing and the
room in the buffer and the threshold queue.
