Channel estimator
=================

The channel estimator (``agc_chan_est``) turns the slot correlations of the CEF into
one impulse response (CIR) per chain and stream. It finds the joint ISI-free timing
of the first reference document (eqs. 24 and 25), cuts every CIR to ``L_CIR`` taps,
measures the noise variance per chain and flags delay spread beyond the cut. It works
on one frame at a time. Descriptors wait in a four-entry queue, so they leave in the
order in which they arrived.

Ports
-----

=====================  =================  ================================================
port                   width              meaning
=====================  =================  ================================================
``frame_cfg``          768                configuration snapshot of the current frame
``fe_ctx_valid``       1                  descriptor pulse, pushed into the queue
``fe_ctx``             ``AGC_CTX_W``      frame descriptor
``fe_stf_power``       NC x 32            STF main-tone power per chain, with the descriptor
``fe_ce_abort``        1                  the frame in capture ended, pulse
``fe_ce_abort_code``   8                  error code of that abort
``ce_slot_free``       1                  out: the queue keeps a place for one more frame
``est_hold_phase``     28                 held Farrow phase at ``T``, streams note
``est_hold_drift``     30                 residual delay at ``T``, streams note
``fold_table``         832                fold-ratio table of the frame, tracker note
``slot_*``             streams note       slot stream (slot A = CEF pair, slot B = mate)
``ce_fail``            1                  CEF power check failed, pulse
``cir_*``              streams note       CIR stream, no backpressure
``nt_valid``           1                  ``n_t`` report for the slip grid, pulse
``nt_ctx``             ``AGC_CTX_W``      descriptor with ``n_t``, with ``nt_valid``
=====================  =================  ================================================

The widths of the buses and the meaning of the descriptor fields are those of the
internal streams note. ``NC`` is ``NUM_CHAINS`` and ``NS`` is ``NUM_STREAMS``.

Configuration
-------------

The unit takes these fields from ``frame_cfg`` when it starts a capture and keeps them
until the frame's last CIR beat.

============  ===================  ===================================================
symbol        field                meaning
============  ===================  ===================================================
``K_C``       FRAME0 [11:8]        ``N_C = 2^K_C``
``L_CIR``     FRAME2 [22:16]       taps per CIR, 1 to 64
``W_P``       FRAME2 [29:24]       precursor search window, 0 to 32 lags
``r_p``       CE0 [15:0]           precursor ratio ``10^(P_t/10)``, UQ8.8
``r_d``       CE0 [31:16]          delay-spread ratio, UQ8.8
``r_c``       SYNC0 [31:16]        CEF power ratio, UQ8.8
============  ===================  ===================================================

The precursor margin ``M_P = 6`` is a constant of the design (``AGC_CIR_MARGIN``). It
follows from the overall pulse, which does not change from frame to frame, and a
constant leaves the register map, the software header and the field clamps as they
are. The unit works for ``N_C`` from 32 to 256 and needs ``W_P + M_P + L_CIR <= N_C``,
which the register ranges (``N_C`` of 128 or 256, at most 32 + 6 + 64 = 102) always
give. The first CEF
chip ``T`` (``AGC_CTX_CEF_IDX``) must be congruent to the slot tags modulo 8, which the
front end guarantees by putting the CEF on a beat boundary.

Capture
-------

A descriptor with error code 0 starts a capture. We set ``s_0 = T + 2 N_C - 1 - W_P - M_P``.
Lane ``j`` of a slot beat with tag ``t`` holds sample ``n = t + j``, and we write
``p = n - s_0``. The sample belongs to copy 1 when ``0 <= p < 8 N_C``. In the large
capture it belongs to copy 2 when ``0 <= p - 10 N_C < 8 N_C``, and we then use
``p' = p - 10 N_C`` in place of ``p``. The segment is ``i = floor(p / N_C)`` and the lag
is ``tau = p - i N_C - W_P - M_P``, so every segment covers
``tau = -W_P - M_P .. N_C - W_P - M_P - 1``.

The large capture is used when ``NUM_STREAMS > 2`` and ``AGC_CTX_LARGE_CEF`` is set.
Every other capture is small and takes copy 1 only.

Each sample adds one signed term to one accumulator per chain, stream and lag.

=======  ===========
segment  term
=======  ===========
0        ``-XB(n)``
1        ``-XA(n)``
2        ``+XB(n)``
3        ``-XA(n)``
4        ``-XB(n)``
5        ``+XA(n)``
6        ``-XB(n)``
7        ``-XA(n)``
=======  ===========

Stream ``s`` (counted from 0) reads slot A when ``s`` is even and slot B when it is odd.
Copy 1 always adds. Copy 2 adds for streams 0 and 1 and subtracts for streams 2 and 3.
The result ``A_cs(tau)`` is the sum ``C(tau)`` of the frame format note, or
``C1 + C2`` and ``C1 - C2`` in the large capture.

Copy alignment in the large capture
-----------------------------------

The two copies of the large CEF are ``10 N_C`` chips apart, and the resampler holds its
phase from ``T`` on, so under an SCO copy 2 is sampled ``10 N_C`` times the SCO later
than copy 1 (0.077 sample at 60 ppm and ``N_C = 128``). Streams 2 and 3 are the
difference of the copies, so streams 0 and 1 leak into them through that difference.
The model measured -22 to -24 dB EVM from block 0 on (``sco_plus60_qam64``, large,
40 dB SNR) against -34 dB in the small build. We therefore move both copies to the
phase of the CEF's centre before they are combined.

The large capture keeps ``A1_cs`` and ``A2_cs``, the sums of copy 1 and copy 2, apart.
For copy ``i`` (1 or 2) we take its centre ``t_i = T + 5 N_C + 10 N_C (i - 1)`` and
``delta_i = d(t_i) - d(T + 10 N_C)``, the residual delays of the resampler note, so
``delta_2 = -delta_1``. Over the ``N_C`` captured lags, position ``p = tau + W_P + M_P``,
each copy is transformed, corrected per bin ``m`` (signed ``m_s``, ``-N_C / 2`` counted
negative) and transformed back:

.. code-block:: text

   V_i(m)  = DFT_NC(A_i)(m) exp(j 2 pi m_s delta_i / N_C)
             * (1 + R_N(m) e(psi_c)) inv(1 + R_N(m) e(psi_c + delta_i))
   A'_i    = IDFT_NC(V_i)

with ``R_N(m) = P(1 - |m_s| / N_C) / P(|m_s| / N_C)`` and ``e``, ``inv`` and the chain
phase ``psi_c`` as in the tracker note (its starting phase). The first factor removes
the delay of the copy, the second turns its folded band edge back. ``A'_1 + A'_2`` and
``A'_1 - A'_2`` then take the place of ``C1 + C2`` and ``C1 - C2``. With the
alignment the model gave -29 to -34 dB EVM in block 0 of the same case, and -26 to
-31 dB with the delay factor alone. Without an SCO both factors are one.

The capture is cyclic over ``N_C`` lags, which is why the correction is applied to the
whole window before the cut. Applied to the 64-tap cuts in the 512-bin domain, it left
the EVM at -23 dB, because the leakage of a fractional delay spreads over every lag.
The RTL may realize the correction as a cyclic filter over the lags, provided that its
taps stay within the tolerance of the unit test. The small capture is not changed.

The RTL realizes the correction as the cyclic filter below. The case writer takes the
large build's expectations from the model's form of it (``align_copies`` set to
``"filter"`` in ``dv/model/agc_rx.py``), which uses the same taps, window and table.

Cyclic filter
~~~~~~~~~~~~~

We realize the correction of copy ``i`` as a cyclic filter of ``K = 17`` complex taps
over the positions, lags ``-8 .. 8`` of the inverse DFT of the correction above.

.. code-block:: text

   A'_i(p) = sum_k g_i(k) A_i((p - k) mod N_C),      k = -8 .. 8
   g_i(k)  = IDFT_NC(H_i)(k),   H_i(m) = exp(j 2 pi m_s delta_i / N_C)
             * (1 + R_N(m) e(psi_c)) inv(1 + R_N(m) e(psi_c + delta_i))

The design rule is the error of one aligned copy against the exact correction, relative
to the channel, for a single path of the raised-cosine pulse captured at phase
``psi_c + delta_i``, over 512 chain phases at 60 ppm. The floor band is the phases
within 0.105 sample of half a sample, which the 64-QAM floor blocks already cover.
``K = 1`` is no alignment.

=====  ========  ====  ========  ====================
N_C    delta_1   K     mean      worst off the floor
=====  ========  ====  ========  ====================
128    0.0384    1     -23.4 dB  -22.8 dB
128    0.0384    9     -32.2 dB  -29.6 dB
128    0.0384    17    -35.2 dB  -34.1 dB
128    0.0384    33    -38.8 dB  -43.6 dB
256    0.0768    17    -29.2 dB  -28.3 dB
256    0.0768    33    -32.8 dB  -37.8 dB
=====  ========  ====  ========  ====================

The taps decay slowly because ``inv`` is sharp near the folded null. We take 17 taps,
which the large build's drift cases need. The model with the 17-tap filter in place of
the exact alignment decodes them as follows (large build, starting phase alone).

======================  =====================  =====================  =====================
case                    exact alignment        17 taps                9 taps
======================  =====================  =====================  =====================
``drift_qam16_9mhz``    0                      0                      1 (1)
``drift_qam64_9mhz``    0 (360)                0 (359)                0 (372)
``drift_plus60_qam64``  0 (1,487)              0 (1,457)              0 (1,454)
``sco_qam16_9mhz``      1 (1)                  1 (1)                  1 (1)
======================  =====================  =====================  =====================

The figures are bit errors outside the floor blocks, with all bit errors in
parentheses. With the delay factor alone the model makes 1 and 5 bit errors outside
the floor blocks in ``drift_qam64_9mhz`` and ``drift_plus60_qam64``, so the fold factor
is needed as well. Taps rounded to 2^-10 or 2^-12 changed no count outside the floor
blocks, also with the window alone below (``--cases --window --tap-bits 10``). Against
the exact alignment the worst aligned lag of the 17-tap filter lies 36.2 dB below the
largest tap of its CIR (``drift_qam16_9mhz``) and 50 dB below it in the other cases. Every drift case has
``N_C = 128``. At ``N_C = 256`` the copies lie twice as far apart, and 17 taps leave
-29 dB, 6 dB above the error at 128. Matching that needs 33 taps, which the stream below
could take only with twice its products or at two cycles a lag, over the latency
limit. This choice is still open, and no case with ``N_C = 256`` and a drift has been
decoded with either filter.
Both tables come from ``dv/unit/chan_est/align_study.py`` (no make target, the
second with ``--cases``). The model as built, over the window alone with the table's
ratio and the arithmetic below, makes 0, 0 (360), 0 (1,460) and 1 (1) bit errors in the
four cases (``dv/unit/chan_est/align_evm.py``, no make target).

Arithmetic of the filter
~~~~~~~~~~~~~~~~~~~~~~~~

The filter is built as a correction of the captured copy, because all of ``g_i`` but
the unit centre tap is small:

.. code-block:: text

   A'_i(p) = A_i(p) + sum_k c_i(k) floor(A_i((p - k) mod N_C) / 2^8),   k = -8 .. 8
   c_i(k)  = g_i(k) - d(k),   d(0) = 1,  d(k) = 0 elsewhere

The lags enter the products without their 8 low bits, which is the CIR LSB at
``N_C = 128`` and half of it at 256. Because the taps of ``c_i`` sum to zero (``H_i(0) = 1``),
the bias of the floor cancels. The error that it adds is 0.03 CIR LSB rms at 60 ppm, at
``N_C`` of 128 and 256, against 0.29 LSB of the CIR's own rounding. The centre lag itself
passes exactly, so a frame without an SCO is replayed as captured.

Each rounded tap is kept as ``c_i(k)`` in 2^-12. Taps ``-1`` and ``1`` take 12 bits
and the others 10 bits, and the imaginary part of tap 1 takes 6 bits. A kept tap
outside its range is saturated. Over the chain phase, both copies and the three tables
of the unit test, the largest magnitudes are these (in 2^-12):

=====  ========  ==============  ==============  ==The tap generator reads the table that the register block took at the frame's start. It
holds until the next frame starts, which comes only after this frame has ended or left
its CEF.

Taps
~~~~

The correction is conjugate-symmetric except in the Nyquist bin, so each copy's taps
are formed from bins ``m = 1 .. N_C / 2`` alone:

.. code-block:: text

   g(k) = ( 1 + sum_{m=1}^{N_C/2-1} 2 Re(H(m) e^{j 2 pi m k / N_C})
              + (-1)^k conj(H(N_C / 2)) ) / N_C

with ``H(m)`` the positive-side correction above. The imaginary part of every tap comes
from the Nyquist bin, with the sign of ``(-1)^(k+1)``, and is zero for the reset table,
whose ratio there is one. Below the first bin of the table (``m`` with
``512 m / N_C < 205``, the first 51 bins at ``N_C = 128``) the ratio is zero and ``H(m)``
is the delay factor alone, which is the same for every chain.

A single ``agc_chan_est_taps`` serves all chains. It evaluates one bin a cycle in a
21-stage pipeline and takes, for each copy, the bins below the table once into a common
sum and then the bins of the band edge once per chain, each chain's sum starting from the
common one. The factors ``e(psi)``, ``e(psi + delta)`` and the delay factor come from the
NCO's sine table with a first-order step below its resolution (``agc_chan_est_sincos``),
and ``1 / max(|1 + R e(psi + delta)|^2, 2^-6)`` from ``agc_recip``. The chain's two
phases are selected with the bin, three stages ahead of the ratio products. The twiddles
``e^{j 2 pi m k / N_C}`` are the sum of the two table entries around their grid point
of 1/256 turn, read from a first-quadrant table of these sums that is built from the
NCO's table at constant phases. The taps are rounded to 2^-12 and kept as described
above. The sums and the rounding are those of one generator per chain, so the taps are
the same.

The generator starts with the first captured beat. With ``E`` the bins of the band
edge and ``NC`` chains it needs ``2 (N_C / 2 - E + NC E) + 23`` cycles, 229 at
``N_C = 128`` (``E = 13``) and 435 at 256 (``E = 26``), so the taps are ready before
the 288 or 576 beats of the capture end. A checker asserts that they are.

The chain phase ``psi_c`` is the held phase at ``T`` less the held residual delay plus
the chain's fractional timing (``est_hold_phase``, ``est_hold_drift`` and
``AGC_REC_FRAC_TIMING``), rounded to 2^-16 sample. It is the phase that the model's
alignment uses, without the tracker's fitted starting correction, so no second
``agc_fw_track_start`` is needed. ``delta_1 = 5 N_C rho`` comes from ``AGC_REC_SCO``.
The held values are taken with the first captured beat, when the resampler already
holds the frame's phase.

Schedule and latency
~~~~~~~~~~~~~~~~~~~~

The accumulation is not changed. After copy 2 the RAM holds ``S = A1 + A2`` and
``D = A1 - A2`` of each slot pair, so ``A1 = (S + D) / 2`` and ``A2 = (S - D) / 2`` are
exact in integers, and no second RAM is needed. In the large capture the last segment
is not streamed to the statistics. Once the capture is written, ``agc_chan_est_align``
replays every word of the RAMs in lag order, starting with the word of the first
captured lag, as the last segment did:

- The words from the one before the first beat to the one after the last beat that
  holds window lags stream through the filter one lag a cycle. Each word is read in each
  of its eight cycles and one lane taken from it.
- The lags pass a window of 17 entries, all chains, pairs and both copies in parallel.
  Entry 8 holds the lag being aligned while entry 0 holds the lag 8 positions after it.
  Its products are summed in that cycle, and the aligned lane is written into the output
  word in the next, from entry 9. The entries after 9 keep only the bits above the 8 low
  ones.
- The products of every chain, pair, copy and part (32 sums of 17 products of 12 or 10
  by 16 bits) and the Nyquist product are summed in one stage. The alternating sum that
  the Nyquist part takes follows the window as it shifts (the new lag added, the old sum
  subtracted, the lag that leaves added back), so it costs one adder per sum.
- Lanes outside the window keep the capture. The output word is built lane by lane and
  written back and streamed to the statistics in the cycle after its last lane.
- The beats after the window are read and streamed one a cycle, starting three cycles
  after the last streamed lag.
- The statistics then run as before, with the re-read and the cut read from the RAMs.

Only the window ``tau = -W_P - M_P .. L_CIR - M_P - 1`` is aligned (86 lags with the
defaults, 102 at most), because the precursor search, ``n_t`` and every possible cut lie
inside it. The search therefore runs after the alignment, as in the model. Lags
outside the window keep the copies as captured and go into the noise variance and the
delay-spread check unaligned, and the model does the same. The window and the filter
span of 8 lags on either side must stay clear of the wrap, ``W_P + M_P + L_CIR + 16 <=
N_C``, which holds for ``N_C`` of 128 and 256. A large capture with a shorter CEF, which
the register ranges do not allow, is replayed without alignment.

We give up the plan of aligning copy 1 during the gap and copy 2, because the replay
after the capture needs neither a second RAM nor a schedule across the capture, and the
alignment has no port to the capture's beats. The stream adds the 16 lags of the filter
span to the window, and the first CIR beat leaves 133 cycles after the last captured
sample with the defaults, against 20 in the small capture, and 149 at most in the unit
test (``W_P = 32`` or ``N_C = 256``). This is 6 cycles more than the replay from three
buffered words that it replaces. The first LLR of the large build's top-level cases is
given under Verification, against the limit of 700.

The slip grid needs ``n_t`` before the resampler reads ``grid_chip - 8`` (frame
sequencer note), which the first CIR beat of the large build now comes too late for.
The unit therefore reports ``n_t`` on ``nt_valid`` and ``nt_ctx`` in the cycle after it
is found, about 45 cycles after the last captured sample, and ``agc_top`` passes that
report to the front end in place of the first CIR beat. An error burst is reported
with its beat as before. The small build keeps the first CIR beat as its report.

Taps and powers
---------------

With ``k = K_C`` for a small capture and ``k = K_C + 1`` for a large one, the I and Q
parts of every tap are

.. code-block:: text

   h_cs(tau) = sat16( floor( (A_cs(tau) + 2^(k-1)) / 2^k ) )

where ``sat16`` clips to -32768 .. 32767. On noiseless input a tap is exactly ``8 g``,
where ``g`` is the channel in ADC LSB per chip. The tap power is
``P_cs(tau) = I^2 + Q^2`` (32 bits, unsigned).

Precursor search and cut
------------------------

For every stream ``s`` we search the diagonal CIR (chain ``s``, stream ``s``). The
resampler aligns every chain to the main path by whole samples and applies only the
chain's own fraction, which the timing regression measured from the chain's own lock
(``units/derot_resamp.rst``). A chain that locked ``k`` samples from the main path
therefore has its path at lag ``k`` of its own CIRs. The descriptor gives this own lag
of chain ``s`` as

.. code-block:: text

   d      = (BOUNDARY_IDX - START_IDX) mod 32
   L(s)   = MAIN_TONE(s) - d

because the main path lies 0 to 31 samples past whole L-STF periods after START_IDX
(``units/frame_seq.rst``). ``L(s)`` is 0 for a chain locked on the main path, ``-d`` for
a chain locked on a precursor or on a path of its own ahead of the others, and 1 for a
chain that locked on the later neighbour of a path near half a sample. The main tap is
the stronger of the two places where the chain's path can lie,

.. code-block:: text

   P_m(s) = max( P_ss(0), P_ss(L(s)) )

where a lag outside the captured window counts as zero power. We flag a lag ``n`` in
``-W_P .. -2`` when

.. code-block:: text

   P_ss(n) * r_p > 256 * P_m(s)

which is eq. 24 without the logarithm. ``n_r(s)`` is the smallest flagged lag or
``min(0, max(L(s), -W_P))``, whichever is earlier, so that every chain's own path keeps
the full margin ahead of it. Lag -1 is never flagged. The margin keeps it in the cut
whatever ``n_t`` is, and near half a sample the pulse's tail there lies at about the
precursor ratio, where the model's floating-point powers and the RTL's integer ones could
fall on either side of the rule (``half_sample_sco_qam64``). It becomes ``n_t`` only as a
chain's own lag. The sequencer places ``T`` from
the main path even when the reference chain's detector locked on a precursor
(``units/frame_seq.rst``), so lag 0 holds the main path and the precursor lies at a
negative lag. The joint timing is ``n_t = min_s n_r(s)`` (eq. 25), so
``-W_P <= n_t <= 0``. Chains whose paths lie a few samples apart (different cable or
antenna delays) all fall inside the cut in this way, and the data FFT windows start
ahead of the earliest of them. The search window is not widened by the margin. Every CIR is cut
to ``L_CIR`` taps starting ``M_P`` lags ahead of ``n_t``, so tap ``k`` of the cut is
``h_cs(n_t - M_P + k)`` and the cut is the lag set ``n_t - M_P .. n_t - M_P + L_CIR - 1``.
The data FFT windows start at the same lag (frame format note).

The margin keeps the pulse's precursor tail in the cut. At half a sample off the chip
grid the tail ahead of ``-M_P`` is -44 dB of the path. The supported path span is
``L_CIR - 2 M_P`` lags (52 with the defaults): a path at lags ``n_t .. n_t + 51`` keeps
both tails inside the cut. A path beyond the cut is delay spread and raises the warning
below when it passes the ratio ``r_d``. A path between the span and the cut end is kept,
but its late tail is lost.

Noise variance
--------------

The noise variance of chain ``c`` comes from every lag of the window that lies outside
the cut (``N_C - L_CIR`` lags), over all ``NS`` CIRs of the chain. A tap's noise power is
only ``sigma^2 / 16`` tap LSB squared at ``N_C = 128`` (``sigma^2`` the noise variance
of the data in ADC LSB squared) and half that in the large capture. Rounded taps would
turn most noise lags into zero at the low end of the gain hold, so the sum keeps
``F = 6`` bits of ``A_cs(tau)`` below the tap LSB. Each part (I or Q) of a tap is taken
at ``2^-(F+1)`` tap LSB as

.. code-block:: text

   u        = floor( A_cs(tau) / 2^(k-F) )
   q        = 2^(F+1) h_cs(tau) + 2 ((u + 2^(F-1)) mod 2^F) + 1 - 2^F

which is ``2 u + 1`` for every tap that is not saturated, the sum with a centred error
of at most half of ``2^-F`` tap LSB. With ``Q_cs(tau) = q_I^2 + q_Q^2``, ``S_c`` the sum
of ``Q_cs(tau)`` over those lags, ``M = N_C - L_CIR`` and ``R(M) = floor(2^24 / M +
1/2)`` from a constant table (``rtl/agc_chan_est_recip.v``, made by
``dv/gen/chan_est_recip.py``):

.. code-block:: text

   g        = K_C + 3 - log2(NS)       small capture
   g        = K_C + 4 - log2(NS)       large capture
   nvar_c   = min( 2^24 - 1, floor( (S_c * R(M) * 2^g + 2^37) / 2^38 ) )

This is ``N_C / 8`` times the mean tap power in the small capture and ``N_C / 4`` times
it in the large one, in UQ18.6. A large-capture tap sums 16 correlations and is divided
by ``2 N_C``, so its noise power is half that of a small-capture tap. Both give the
per-sample noise variance of the data in ADC LSB squared. The error of ``q`` adds
``2^-(2F+1) / 3`` tap LSB squared to a tap's power, which is 0.07 dB of the noise that
ADC rounding alone leaves in the large capture at ``N_C = 256``. The unit test asserts
that every expected ``nvar_c`` lies within 0.1 dB (or one LSB) of the same variance
computed from the unrounded sums.

Delay spread
------------

We set the ``AGC_WARN_DELAY_SPREAD`` bit of the record when any chain ``c`` has a lag
outside the cut, in any of its CIRs, with

.. code-block:: text

   256 * P_cs(tau) > r_d * P_m(c)

where ``P_m(c)`` is the main-tap power of the diagonal CIR of chain ``c``. The other
warning bits of the descriptor are kept.

Output
------

A frame that passes its checks leaves as ``ceil(L_CIR / 8)`` consecutive beats, with
all CIRs in parallel. Lane ``j`` of beat ``b`` carries cut tap ``8 b + j``, or zero when
``8 b + j >= L_CIR``. The first beat carries ``cir_nvar`` and ``cir_ctx``, which is the
descriptor with ``AGC_REC_NT`` set to ``n_t`` (8 bits, two's complement) and the warning
bit above.

The first CIR beat leaves 20 cycles after the slot beat that holds the last captured
sample, with the default ``W_P = 16`` and a slot stream without bubbles. In the large
capture the copy alignment adds the replay, and the first CIR beat leaves 127 cycles
after it (see above). The unit test
measured 19 to 22 cycles over its settings (``W_P`` from 8 to 32, ``N_C`` of 64, 128
and 256), with and without bubbles, and it fails above 24. For the large build it
measured 31 to 143 cycles and fails above 174, the 20 cycles of the small capture plus
the 150 that the first-LLR budget leaves for the alignment and the same 4 for bubbles. These figures hold while
``n_t`` is known before the capture ends, which is the case for ``N_C >= 64``. A longer
CEF lengthens the capture, not the time from its last sample to the CIR.

Errors and aborts
-----------------

A descriptor whose error code is not 0 leaves at once, as a one-beat burst with
``cir_first`` and ``cir_last`` high, zero taps and zero noise variance. A capture ends
early in three cases, and its descriptor then leaves in the same way with the code
shown.

===========================================================  ===========================
case                                                         code
===========================================================  ===========================
``fe_ce_abort`` before the CIR read-out starts               ``fe_ce_abort_code``
``256 * P_m(s) < r_c * fe_stf_power[s]`` for any stream       ``NO_CEF``, ``ce_fail``
the first beat that reaches the window has ``p > 0``         ``NO_CEF``, ``ce_fail``
===========================================================  ===========================

The last case catches a capture that started after its window had begun, for example
behind a queued descriptor. A capture takes slot beats from the second cycle after its
descriptor leaves the queue, when the new window bounds are loaded. A beat in the cycle
between is not tested, so a capture armed while the slot stream is still inside an
aborted frame's window starts cleanly. ``ce_fail`` is a one-cycle pulse in the cycle of the
error beat. When an abort and a failed check meet in one cycle, the abort wins. The
read-out starts four cycles before the first CIR beat, and an abort after that point
is ignored.

A descriptor has no backpressure. The front end sends one descriptor per frame, after
the frame's start and before the next start, and the next start may fall in the cycle
of that descriptor. ``ce_slot_free`` is therefore high while the queue holds at most 3
descriptors once the one arriving in this cycle is counted, and the frame sequencer
starts a frame only while it is high. Four frames whose descriptors wait behind a long
capture (aborted frames can follow each other within a few hundred cycles, while the
large build's capture, alignment and read-out hold the head for longer) then cost the
next detection a missed start, counted in ``ev_missed_det``, instead of a lost
descriptor and with it a lost record. ``chan_est_pace`` proves the room
(``dv/formal/notes.rst``), and ``a_queue_room`` asserts it in simulation.

Implementation
--------------

Each chain has one accumulator RAM of 32 words, each holding eight lags of all ``NS``
accumulators (24-bit I and Q). The slot stream passes an input register at the port,
because the tag path into the lane control cannot carry the input delay as well. A
word is read one cycle after its slot beat arrives and written two cycles later. The first segment of copy 1 starts every accumulator from zero. The read address
is ``(t - T) / 8`` modulo ``N_C / 8``, so the RAM position ``q`` of lag ``tau`` is
``(tau - 1)`` modulo ``N_C``. Consecutive visits to one word are ``N_C / 8`` beats apart,
which is why ``N_C`` must be at least 32.

The last segment produces every final value once, in lag order. We round and square
these values as they pass. The precursor lags of the diagonal CIRs are kept in a
five-beat register, which is frozen at the beat that holds lag 0. ``P_m(s)`` is kept as
a running maximum that takes lag 0 and lag ``L(s)`` as they pass, and the decision waits
for the beat that holds the later of lag 0 and every ``L(s)`` inside the window. Only a
chain whose own lag lies after lag 0 delays it, by the beats between the two. Flags and
a priority encoder then give ``n_r``, and one cycle later ``n_t``, which also takes the
bound ``min(0, max(L(s), -W_P))`` registered at the arm. The register keeps each
scaled precursor power as twice ``floor(P r_p / 256)`` plus a sticky bit, set when the
remainder is not zero, and the flag compares this with ``2 P_m``. That is the precursor
rule exactly, and the product stage holds only the 32 x 16 multiply. The delay-spread
floor ``r_d P_m / 256`` is formed in two halves, in the cycles that give ``n_r`` and
``n_t``, and is ready together with ``n_t``. Lags that pass after
``n_t`` is known are sorted into cut and noise on the fly. The lags before that point
(about 40 with the defaults) are read back from the RAM when the capture ends. The cut
is then read from the RAM one word a cycle and rotated to start at ``n_t - M_P``.

The statistics block registers ``r_p``, ``r_d``, ``L_CIR`` and the rounding half of the
noise variance at its port, because the products and the cut compare behind them
cannot also carry the port delay. These settings are loaded when a capture is armed,
long before the first tap arrives.

The tap stream carries the ``F`` sum bits below the LSB of every tap part. With ``e =
q - 2^(F+1) h``, a part's square is ``2^(2F+2) h^2 + 2^(F+2) h e + e^2``. Beside the
tap powers the statistics block sums ``h e`` and ``e^2`` over the CIRs of each chain and
lane, and the noise accumulators shift both sums and the tap powers into place, so the
squares of the taps serve the precursor search and the noise alike. The two sums stay
apart until then, because one signed sum behind the products missed the clock in the
large build. The noise sums grow to 56 bits, and the product with ``R(M)`` takes four
14-bit slices.

The capture start, the lag of every tap beat and the re-read all use the lead
``W_P + M_P``, which is registered when a capture is armed. The head register still
covers ``-W_P .. 0`` only, and the flags leave out lag -1. The own lags are formed from
the descriptor when a capture is armed and registered again at the port of the
statistics block. The cut start ``n_t - M_P``
is registered in the same cycle as ``n_t``, and the record keeps ``n_t``. With the
defaults the re-read now covers about 46 lags, and the first CIR beat still leaves 20
cycles after the last captured sample. In the large capture the lags come from the
alignment's replay instead of the last segment (copy alignment above).

Verification
------------

The unit test (``dv/unit/chan_est``) runs the small and the large build side by side.
Its model builds the CEF from the default vector words, passes it through a sparse
channel per chain and stream, correlates both slots exactly and derives every expected
value from the rules above. On noiseless input the model checks ``C = 8 N_C g``
(``16 N_C g`` in the large capture) at every captured lag, precursor lags included, with
each stream sent alone, and zero from the other streams. The slot stream carries random
bubbles, and its tags wrap through zero. The large build's descriptors carry no SCO
and no fractional timing, for which the alignment leaves the capture as it is, except
in the four aligned frames. Their expected taps come from the model's kept
taps applied to the exact copy sums with the arithmetic of the filter above, and they are
compared within the tolerance of the copy alignment. The fold-ratio table is the reset
table but in the frame that loads the all-zero one. Every descriptor carries a random
START_IDX and a BOUNDARY_IDX 0 to 31 samples past whole periods after it, with MAIN_TONE
set to the frame's own lags. The frames with own lags other than 0 set the STF power
so that the CEF floor lies at half the path's power, which a check at lag 0 alone fails. Frames of the large build lie 112 beats apart,
because the replay keeps the unit busy longer.

==============================================  ===========================================
frame                                           checked
==============================================  ===========================================
noiseless, precursor at -5                      taps, ``n_t``, zero noise, no warning
precursor power exactly at the flag threshold   lag -3 not flagged
precursor on the window edge (-16), late tap    ``n_t = -16``, delay-spread warning
``W_P = 13``, ``L_CIR = 37``, noise             unaligned cut and noise average
weak CEF                                        ``ce_fail`` and ``NO_CEF``
abort in mid-capture                            ``PREEMPTED`` beat, next frame clean
error descriptor queued behind a capture        order of the two bursts
``W_P = 32``, precursor at -32, ``L_CIR = 8``   cut ending before lag 0
``N_C = 64``                                    short window, other vector words
``N_C = 256``, tap at lag 150                   long window, other vector words, the tap
                                                goes into the noise average
error descriptor while idle, late capture       pass-through, ``NO_CEF``
descriptor inside an aborted capture's window   next frame clean, no ``NO_CEF``
``P r_p = 256 P_m + 64`` at lag -3              lag -3 flagged (``r_p = 3281``)
``P r_p = 256 P_m - 192`` at lag -3             lag -3 not flagged (``r_p = 4513``)
weak tap at -4, strong tap at -19, taps at 57   -4 kept as cut tap 2, -19 not searched and
and 58                                          counted as noise with the delay-spread
                                                warning, 57 the last cut tap, 58 noise
precursor on the window edge (-16), tap at -22  ``n_t = -16``, the cut starts on the first
                                                captured lag with that tap
``N_C = 64``, ``W_P = 8``, ``L_CIR = 50``,      ``W_P + M_P + L_CIR = N_C``, the cut starts
precursor at -8, tap at -14                     on the first captured lag
strong taps at -1 on both diagonals and at -2   ``n_t = -2``, lag -1 not flagged
on one
strong tap at -1 alone (last clean frame)       ``n_t = 0``
large build, +60 ppm, random chain phases       aligned CIR and noise, precursor at -5
large build, ``N_C = 256``, -100 ppm            aligned CIR and noise over the longer window
large build, -60 ppm, all-zero fold-ratio       delay factor alone, Nyquist part of the
table, random chain phases                      taps, precursor at -3
large build, +60 ppm, ``W_P = 32``, one chain   floored fold factor, widest window
on the folded null
chain 1's path alone at lag 1, own lag 1        no ``NO_CEF``, ``n_t = 0``
chain 0's path alone at -3, own lag -3,         no ``NO_CEF``, ``n_t = -3`` from the own lag
``r_p`` below 256
chain 1's path alone at -1, own lag -1          ``n_t = -1``
chain 0's path alone at -20, own lag -20        ``n_t = -16``, own lag clamped to ``-W_P``
``N_C = 64``, ``W_P = 32``, own lag 30 past     lag 0 stays the main tap
the window end
noise of 0.7 LSB rms per part                   noise variance where a tap's noise power
                                                is below a quarter of its LSB squared
noise of 0.5 LSB rms per part, ``N_C = 256``    the same over the longest window
==============================================  ===========================================

The same test runs the tap generator alone, with four chains, against the model's kept
taps over 252 settings: ``N_C`` of 64, 128 and 256, SCO of 0, +-60, +100, +-122 ppm and
one random value, chain phases at random, at half a sample and with the moved phase on
the folded null, and the reset, all-zero and 0.1 raised-cosine tables. The four chains
of a run take four settings that differ in the phase alone. The checker
``agc_chan_est_align_chk`` asserts the taps ready and the window clear of the wrap at
the start of every replay, no RAM read of the word written in the same cycle, and
replayed beats in lag order.

Both builds pass (``make unit-chan_est``). The first CIR beat left 19 to 22 cycles
after the last captured sample over these frames in the small build, and 20 with the
default settings. In the large build it left 31 to 149 cycles, 133 with the defaults.
Every tap of the tap generator lay within one LSB of the model's, and the generator
needed 435 cycles at most.

Faults in the alignment, each applied to a copy of the tree and run with
``make unit-chan_est BUILD=large``, were caught:
the sign of the Nyquist product and the lag that leaves the alternating sum (both only by
the frame with the all-zero table), the entry that feeds the coarse window, the sign of the
centre's copy sum, one cycle less before the passed beats (by the checker's lag order),
the restart phase of a chain's band edge, a chain's sum started without the common one,
a twiddle quadrant, and 9 bits for the narrow taps. The rounding half of the corrections
left out was not caught, because it moves a lag by at most one accumulator LSB, far
below the CIR's tolerance.

The large build's top-level cases ``clean_qam16``, ``drift_qam64_9mhz``,
``drift_slip_block_qam16`` and ``sco_qam16_9mhz`` pass, and ``drift_plus60_qam64``,
``half_sample_timing`` and ``random_2_sco`` fail as their known issues give
(``make unit-<case> BUILD=large``). Their first LLR came 638 to 641 cycles after the last
CEF sample, within the limit of 700, and 6 cycles later than with the replay from
buffered words (633 and 632 in ``clean_qam16`` and ``drift_qam64_9mhz``). The small
build's ``clean_qam16`` passes.

Synthesis of the unit at the slow corner, with the RAMs as black boxes, meets the
220 MHz clock in both builds, in the timer and in the layout estimate
(``make synth-unit UNIT=agc_chan_est``, with ``PARAMS='NUM_CHAINS=4 NUM_STREAMS=4'`` for
the large build). The large row contains the copy alignment.

=======  ========  =========  ==========  =========  ==========  ==================================
build    cells     registers  area        WNS timer  WNS layout  worst path
                              (um^2)                 estimate
=======  ========  =========  ==========  =========  ==========  ==================================
small    112,191   19,472     16,387      604 ps     159 ps      precursor scaling into the head
                                                                 register
large    586,712   73,392     85,503      115 ps     16 ps       capture start into the add
                                                                 stage (timer), precursor
                                                                 scaling (estimate)
=======  ========  =========  ==========  =========  ==========  ==================================

The noise variance adds its rounding half in the product stage, so its last stage
holds only the shift and the saturation. The large run took 3.7 GB at its peak.

The alignment alone (``make synth-unit UNIT=agc_chan_est_align PARAMS='NUM_CHAINS=4'``)
has 266,938 cells, 26,607 registers and 39,108 um^2, with 799 ps in the timer and 221 ps
in the layout estimate. Its worst path runs from the bin's tag into the tap sums of the
tap generator, in the timer and in the estimate. The run took 1.7 GB. The tap generator
alone (``make synth-unit UNIT=agc_chan_est_taps PARAMS='NUM_CHAINS=4'``) has 56,694
cells and 7,815 um^2, and the largest part of the rest is the filter's 544 products. The
alignment must stay within a third of its earlier form with four tap generators and a
replay from three buffered words (821,938 cells and 122,494 um^2, so at most 274,000
cells and 40,800 um^2), which could not be synthesized inside the large unit in 6 GB.
