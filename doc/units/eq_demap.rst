Equalizer output and demapper (agc_eq_demap)
============================================

The unit takes the equalized bins of every stream, transforms each block back to the
time domain, tracks the residual phase and the noise level on the guard intervals, and
turns the 448 data symbols of a block into 6-bit max-log LLRs. Each stream has its own
output FIFO and AXI4-Stream port. The unit also keeps the admission and terminator
reservations of the output FIFOs and builds the status record of every frame.

All streams run in lockstep. Every block of every stream passes the same fixed-latency
pipeline, and nothing inside a block ever stalls, because the admission rule below
guarantees FIFO room before a block enters the forward FFT.

Ports
-----

=====================  ===========  ====  =============================================
port                   width        dir   meaning
=====================  ===========  ====  =============================================
``eqb_*``              see streams  in    equalized bin stream
``term_valid``,        1, 592       in    terminator token and its frame descriptor
``term_ctx``
``blk_admit``          1            in    a block was admitted into the forward FFT
``blk_admit_beats``    6            in    LLR beats of that block (14, 28 or 42)
``eq_room_beats``      10           out   beats that may still be admitted
``frame_reserve``      1            in    a frame started, reserve its terminator beat
``term_slot_free``     1            out   every FIFO can take one more terminator
``eq_gi_abort``        1            out   pulse, ``K_G`` missed GIs in a row
``eq_gi_abort_frame``  32           out   frame number of that frame
``m_axis_llr_*``       per stream   out   LLR beats, TLAST, TUSER (error flag)
``rec_valid``,         1, 448       out   status record pulse and its contents
``rec_data``
``trk_valid``          1            out   one W memory word of one block's tracker bins
``trk_first``,         1, 1         out   word 0 and word 63 of the block
``trk_last``
``trk_keep``           1            out   with ``trk_first``, the block was demapped
``trk_bins``           NS x 72      out   ``{Q, I}`` of lanes 1 and 6 per stream (Tracker
                                          bins)
=====================  ===========  ====  =============================================

Frames on the input
-------------------

The first ``eqb_first`` after reset or after a terminator token starts a frame, and
that block is block 0. Its ``eqb_beta_inv`` is taken with its ``eqb_last`` and used for
every block of the frame. The per-block fields (modulation, ``LLR_SCALE``, ``K_G``,
``PHASE_GAIN``, GI word, GI ratio, frame number) are taken from ``eqb_ctx`` with each
``eqb_first``. Every frame ends with exactly one terminator token, after its blocks.
The token's descriptor is the base of the frame's record.

Time domain and scaling
-----------------------

Each stream has its own inverse FFT (bit-reversed in, natural out), whose output is
``2^10 beta_s x[n]`` as 16-bit I and Q. We multiply it by the frame's ``beta_inv``:

``y[n] = sat16((y_ifft[n] * beta_inv + 2^13) >> 14)``

so ``y = 2^10`` is a unit amplitude. Beats 0 to 55 of a block are its 448 data
symbols, and beats 56 to 63 are the 64 chips of the GI that follows them (the block's
trailing GI). Shifts of signed values are arithmetic, so ``>>`` rounds towards minus
infinity, and ``sat16`` clamps to -32768..32767.

GI tracking
-----------

The reference GI ``G[n]`` (n = 0..63, values +1 or -1) is Ga of the frame's GI word,
built with the Golay recursion of the internal streams note, where recursion step
``k = 1..6`` uses stage ``k - 1`` of the word. For the trailing GI of block ``b`` and
each stream, with ``r[n] = y[448 + n]``:

=============  ======================================================================
quantity       definition
=============  ======================================================================
correlation    ``c = sum_n G[n] r[n]`` (complex, exact, nominally ``2^16``)
power          ``P = sum_n |r[n]|^2`` (exact)
missed         ``|c|^2 < 2^30``, that is the gain is below half the expected one
error var.     ``e = clamp(floor((64 P - |c|^2) / 4096), 16, 2^24 - 1)``, unit ``2^-20``
phase          ``phi = angle(c)``, 16 bits, ``2^16`` is one turn
=============  ======================================================================

``e`` is the residual of the least-squares fit of ``(c / 64) G[n]`` to the GI, so it
is measured after phase and gain correction (its mean is ``63/64`` of the noise
variance). We use the exact ``c`` in ``e`` because a truncated gain makes ``e``
follow single-LSB changes of the samples at high SNR. A block's GI counts as missed
when it is missed on any stream.

The phase loop runs per stream on 16-bit phases that wrap. With ``theta_b`` the phase
used for block ``b`` and ``PG`` the ``PHASE_GAIN`` field:

``theta_0 = 0``, ``theta_{b+1} = theta_b + ((phi_b - theta_b) >> PG)``

where the difference is taken as a signed 16-bit value before the shift. The angle
comes from a 14-iteration CORDIC on ``c >> 6``, which is within ``3.7 + 11090 / r`` LSB
of the exact angle of ``c >> 6`` at ``|c >> 6| = r`` (Tracker bins), so within 15 LSB
at the nominal ``r = 1024``.

Phase correction
----------------

Block ``b`` is rotated by ``-theta_b``. A second CORDIC gives ``C = cos(theta)`` and
``S = sin(theta)`` scaled by ``2^14`` (``C + jS`` within 6.2 LSB of ``2^14 exp(j theta)``
over all 2^16 phases), and

``yr_I = sat16((y_I C + y_Q S + 2^13) >> 14)``,
``yr_Q = sat16((y_Q C - y_I S + 2^13) >> 14)``.

Noise variance
--------------

The noise variance ``sigma2`` of block 0 is ``clamp((beta_inv - 2^14) * 64, 16, 2^24 - 1)``
in the same ``2^-20`` unit, so it is ``1/beta - 1`` with no division. Block ``b > 0``
uses ``e`` of the trailing GI of block ``b - 1``, with no smoothing.

LLRs
----

The rotated symbol is normalized to the constellation grid, ``u = yr / (2^10 d)``,
where ``d`` is ``1/sqrt(2)``, ``1/sqrt(10)`` or ``1/sqrt(42)``, so the points sit at odd
integers. ``u`` is computed per axis as ``(yr * K + 2^14) >> 15`` with ``K`` = 11585,
25905 or 53090, gives 8 fractional bits, and is clamped to ``+-8191/256``. For each bit
of the Gray mapping the max-log LLR in nats is

``Lambda = d^2 (min_{s in S1} (u - s)^2 - min_{s in S0} (u - s)^2) / sigma2``

over the axis points ``S0`` and ``S1`` that carry 0 and 1 in that bit, with ``sigma2``
taken as a fraction of the unit symbol energy (``sigma2 / 2^20``). The output is

``L = clamp(round(Lambda * LLR_SCALE / 8), -31, 31)``

so the default ``LLR_SCALE`` of 16 gives two LSB per nat. A positive ``L`` means bit 0,
and the sign bit of ``L`` is the hard decision. We compute ``Lambda`` from the
piecewise-linear form of the max-log expression, which is exact, and ``1/sigma2`` from
the reciprocal unit. Against a double-precision model that starts from the same bins
the testbench allows 2 LSB per LLR, and it compares the hard decision exactly wherever
the model's unrounded value is at least 2.5 LSB from zero. The 2 LSB differences occur
after a missed GI, whose phase is taken from noise.

Packing and output
------------------

A beat holds 64 LLRs, slot ``i`` at bits ``[6i+5:6i]``. Slots are filled in stream bit
order, so symbol ``k`` contributes its I bits and then its Q bits, and a symbol may
straddle two beats. A block is 14, 28 or 42 beats for QPSK, 16-QAM and 64-QAM.

Each stream has an ``agc_fifo`` of 512 beats, whose word is ``{tuser, tlast, llr[383:0]}``.
The streams always receive the same beat structure.

=============================================  =========================================
frame outcome                                  last beat of the frame
=============================================  =========================================
last block delivered, its trailing GI found    last LLR beat, TLAST, TUSER 0
last block delivered, its trailing GI missed   last LLR beat, TLAST, TUSER 1
token with a nonzero error code                extra beat of zero LLRs, TLAST, TUSER 1
``K_G`` missed GIs in a row                    extra beat of zero LLRs, TLAST, TUSER 1
=============================================  =========================================

A token with a nonzero code adds its terminator beat after the blocks delivered before
it. A token that finds the frame already ended by its last block adds nothing. A token
with code zero whose frame has not ended also adds a terminator beat, and the record
then carries the truncation warning.

Missed GIs and aborts
---------------------

We count missed GIs per frame (saturating at 255) and the missed GIs in a row. When a
block other than the frame's last completes its ``K_G``-th missed GI in a row
(``K_G`` = 0 disables this), its LLRs are still delivered, and then:

- the terminator beat is written right after its last LLR beat,
- ``eq_gi_abort`` pulses with the frame number,
- every later block of the frame and its terminator token are discarded, and the
  token's descriptor is kept only for the record, whose error code is ``TRUNCATED``.

The trailing GI of the frame's last block is the final GI of the frame. A missed final
GI never aborts. It finishes the frame with TUSER 1 and the ``TRUNCATED`` warning.

The final GI sets the phase and noise variance of no block, because the next frame
starts again from ``theta_0 = 0`` and the noise variance of its own block 0. The last
block is rotated and scaled with the result of the GI before it, like every other
block. A transmitter that stops early in the final GI leaves it missed, and a later stop
leaves it found (``interface.rst``, Status records, gives the limit). The error variance
of a missed final GI measures where the transmission ended rather than the noise, so it
is counted in ``MISSED_GI`` but left out of the SNR and of the ``GI_ERROR`` test (see
Status record). Note that the last block's FFT window holds the final GI, so a cut
there also leaves the end of the window without the chips that the circular channel
model expects. The block is still delivered, and its first and last symbols can carry
hard-decision errors that no GI shows. After an early stop, TUSER 1 on its last beat and
the ``TRUNCATED`` warning are the only marks of them.

Flow control and reservations
-----------------------------

For every stream we keep ``room = 512 - count - inflight - term_reserved``, where
``count`` is the FIFO occupancy, ``inflight`` the beats admitted and not yet written
and ``term_reserved`` the terminator beats reserved and not yet used.

- ``blk_admit`` adds ``blk_admit_beats`` to ``inflight``. Every LLR beat written, or
  discarded after an abort, takes one away.
- ``frame_reserve`` adds one to ``term_reserved``. Writing the frame's TLAST beat, data
  or terminator, takes it away.
- ``eq_room_beats`` is ``max(0, min_s room_s - 1)`` and ``term_slot_free`` is
  ``min_s room_s >= 1``. Both are registered and include every event up to the cycle
  before. We hold one beat back from admission because an admission and a frame
  reservation can arrive in the same cycle.

The checker asserts that no FIFO ever refuses a write and that ``count`` never exceeds
512. The FIFO sizing works out as follows at 64-QAM, which fills 42 beats per 64
cycles:

- A block is reserved from its admission until its last LLR beat is written, about 280
  cycles including the forward FFT and weight apply. At 64-QAM that holds at most 184
  beats reserved.
- Up to four terminator beats are reserved and one beat is held back, so a steady
  stream with an always-ready sink needs ``184 + 4 + 1 + 42 = 231`` beats of room before
  each admission.
- Under a sink stall the occupancy grows by 42 beats per 64 cycles, and admission
  continues while ``count <= 512 - 231 = 281``. The FIFO therefore absorbs a stall of
  428 cycles with no pause in admission. The forward FFT takes at most one block per
  64 cycles, the same rate at which blocks arrive, so a pause in admission would never
  be recovered. A sink within the 12.5 % allowance in bursts of up to 428 cycles
  therefore loses nothing.
- Between bursts such a sink drains 56 beats per 64 cycles against 42 filled, so the
  backlog of a burst is cleared at 14 beats per 64 cycles.

Status record
-------------

After the frame's TLAST beat is in every FIFO and its token has arrived, ``rec_valid``
pulses once with ``rec_data``. Records leave in frame order. The record is the token's
descriptor with these fields replaced.

==================  =====================================================================
field               value
==================  =====================================================================
``ERROR``           ``TRUNCATED`` if we aborted the frame, else the token's code
``WARN``            the token's warnings, plus bit ``TRUNCATED`` for a missed final GI or
                    an unended frame, plus bit ``GI_ERROR`` (below)
``SNR``             per stream ``s`` at ``[320+16s+15 : 320+16s]``, signed Q8.8 dB, unused
                    streams zero
``BLOCKS``          blocks whose LLRs were delivered
``MISSED_GI``       missed GIs of delivered blocks, saturating at 255
==================  =====================================================================

``N`` counts the delivered blocks whose trailing GI enters the SNR, which is every
delivered block but a last block whose final GI was missed. With ``E_s`` the sum of
``e`` over those ``N`` GIs on stream ``s``, the SNR is ``10 log10(2^20 N / E_s)`` and is
zero when ``N`` is zero, as in a one-block frame whose only GI was missed. We
compute it from a 128-entry table of ``10 log10`` of the mantissa, so it is within
0.05 dB of the formula. ``GI_ERROR`` is set when on any stream the mean error variance
exceeds the variance predicted at block 0 times the GI ratio, exactly when
``4 E_s > N * (beta_inv_s - 2^14) * GI_RATIO`` with ``beta_inv_s`` of block 0 and
``GI_RATIO`` in UQ8.8. It is never set when ``N`` is zero.

The SNR and ``GI_ERROR`` are measured on the bins as they arrive. The DC that the input
conditioner learns from the preamble and leaves in the data lowers the SNR, and a tone
that saturates bins in the apply array raises it, because the clipped part of the tone
never reaches the GI. A reference for the record must include both steps.

Tracker bins
------------

The decision update of the band-edge tracker (``units/tracker.rst``) compares each
block's forward bins with the spectrum that its decisions predict. For every block and
stream we rebuild the 512 chips, transform them and rotate the result by the phase of
the block's trailing GI:

``X_s(k) = exp(j phi_bs) sum_n x_s[n] exp(-j 2 pi k n / 512)``

where ``x_s[n]`` for ``n < 448`` is the hard decision of data symbol ``n``,
``x_s[448 + m] = G[m]``, and ``phi_bs`` is the angle ``phi`` of the GI tracking, not the
loop phase ``theta``. Every block that enters leaves as one block of 64 words, in order,
including blocks that are discarded after an abort.

Chips
~~~~~

The decision is taken on the value ``u`` of the LLR lanes, which is rotated by
``-theta_b`` and normalized to the odd-integer grid. On each axis it is the nearest odd
integer, clamped to the outer point of the frame's modulation, and a value that lies
exactly on an even integer takes the outer of its two neighbours. The chip is the point
at unit mean energy times 2^10, rounded, as 12-bit two's complement. The GI beats
(56 to 63) carry ``+-1024`` on I and zero on Q.

==========  ==================  ==========================
modulation  axis amplitudes     chip magnitudes
==========  ==================  ==========================
QPSK        1                   724
16-QAM      1, 3                324, 971
64-QAM      1, 3, 5, 7          158, 474, 790, 1106
==========  ==================  ==========================

Transform and rotation
~~~~~~~~~~~~~~~~~~~~~~

Each stream has its own ``agc_fft512`` with ``IN_W`` 12, ``OUT_W`` 19 and ``SCALE_LOG2``
2, so it gives ``2^8`` times the unrotated ``X`` in bit-reversed order. Beat ``w`` lane
``j`` holds bin ``bitrev9(8w + j)``, which is the W memory word order. We keep lanes 1
and 6, the bins 256 to 319 and 192 to 255. The 19-bit output never saturates, because
``|Re X|`` and ``|Im X|`` stay below ``448 x 1.08 x sqrt(2) + 64 < 1024``.

The angle ``phi`` of every block's trailing GI goes through a rotating CORDIC per
stream, which gives ``C`` and ``S`` at ``2^14``, as for the phase correction. With ``F``
the engine's bin,

``trk_I = sat18((F_I C - F_Q S + 2^13) >> 14)``,
``trk_Q = sat18((F_Q C + F_I S + 2^13) >> 14)``.

``C`` and ``S`` are split at bit 8, as the FFT twiddle splits its factors, so one stage
holds the partial products, the next their sums and the last the rounding and
saturation. ``trk_bins[(2s + l) 36 +: 36]`` holds stream ``s`` and lane 1 (``l = 0``)
or lane 6 (``l = 1``).

``trk_keep`` is 1 when the output stage wrote the block's LLRs and 0 when it discarded
them after a ``K_G`` abort. It is taken when the block's last LLR beat is packed.

Timing
~~~~~~

The chips enter the engines five cycles after the block's beats leave the delay line,
64 in a row, so word 63 of a block leaves at a fixed time after the block's first
``eqb`` beat:

============================  ======
path                          cycles
============================  ======
28-cycle line                 270
block 0 in the 2-cycle line   244
interface limit               330
============================  ======

The GI angle of block ``b`` is ready before its bins leave the engine (10 cycles ahead
for block 0 in the 2-cycle line, 36 in the long line), and its keep flag 25 cycles
ahead. The next block's angle can arrive while a block's bins are still leaving, so the
rotations and the keep flags wait in queues of four blocks. The checker asserts that a
queue is never empty when a block's first bin leaves and never full when a block
arrives.

Accuracy
~~~~~~~~

Against ``X`` in double precision from the same symbols and the exact angle of the
model's ``c``, each part of a bin lies within, in LSB of ``2^-8``,

``B(k) = 2^8 E(k) + (2^8 (|X(k)| + E(k)) + A) (t + p) + 10.7 (1 + t) + 0.5 + A``

=========  =====================================================================
term       origin
=========  =====================================================================
``E(k)``   magnitude of the DFT of the chip rounding, ``chip / 2^10 - point``, which
           the decisions fix
10.7       engine rounding, below
``t``      ``6.25 / 2^14``, the largest ``|C + jS - 2^14 exp(j phi)|``
``p``      the angle error of ``phi``, below, at most 2
``A``      ``2^8 (D + 2^-10)`` summed over the axes where a value within the margin
           of the model's ``u`` decides a point at a distance ``D`` from the model's
0.5        rounding of the rotation
=========  =====================================================================

The engine bound adds, for every rounding, 0.5 LSB per part at its stage times the
``2^(9-i)`` nodes after stage ``i`` that reach one output, and for every factor its
coefficient error (``2^-17`` per part of a twiddle, 46341 / 2^16 for ``1/sqrt(2)``)
times the largest value at that stage. The twiddles after stages 3 and 6 give 1.4 and
0.2 LSB of rounding and 2.2 LSB each of coefficient error, the eighth-root rotation
after stage 2 gives 2.8 LSB, and the rest, the halvings and the output rounding give
2.0 LSB.

The rotating CORDIC's error ``t`` was found over all 2^16 phases, whose worst is
6.19 LSB of 2^14 (3.9 LSB of angle and 1.7 LSB of gain). The angle error ``p`` covers
three differences. ``c >> 6`` drops less than 64 per part. The model's samples lie
within 2 LSB per part of the RTL's (the inverse engine within 1 LSB, times ``beta_inv``
below 2), so ``c`` differs by less than ``128 sqrt(2)``. The vectoring CORDIC is within
``3.7 + 11090 / r`` LSB of ``2^-16`` turn at ``|c >> 6| = r``: 2.4 LSB of rounded
arctangents and 1.3 LSB for the last step, plus the truncated shifts of 14 iterations,
each less than one guard LSB, over the vector length ``1.647 x 8 r``. Together,

``p = min(2, asin(192 sqrt(2) / |c|) + (3.7 + 11090 / r) 2 pi / 2^16)``

with ``r = (|c| - 192 sqrt(2)) / 64``. A missed GI leaves ``p`` at 2, so the rotation
of such a block is not checked.

The margin of a model's ``u`` is ``2.5 / (2^10 d) + 2^-8 + |u| (theta_e + t)``. It covers
the sample difference and the rounding of the rotated sample, the rounding of ``u``,
the error of the phase correction's cos and sin and the difference ``theta_e`` between
the RTL's loop phase and the model's. ``theta_e`` starts at zero with block 0 and grows
through the loop by ``2^-PG`` of each angle's error plus 1 LSB for the shift. A missed GI
sets it to half a turn, and it comes down again only as the loop forgets that angle, so
the symbols of the blocks that follow may decide anything until then.

Latency
-------

The pipeline from the inverse FFT output to the FIFO write is fixed. The trailing GI of
block ``b`` sets the phase and noise variance of block ``b + 1``, so the data beats
wait in a 28-cycle delay line (``agc_ram_1r1w``) while the GI is measured. The reciprocal
unit may take at most 21 cycles for this to hold.

Block 0 has no earlier GI to wait for. Its rotation by zero and its noise scale are
started when its descriptor is pushed with its last ``eqb`` beat, and its beats are read
back from the same RAM after 2 cycles. We cannot go lower, because the output stage needs
the result of the block's own trailing GI with its last LLR beat (TUSER, the missed-GI
count and the abort rule), and with 2 cycles the two arrive in the same cycle. The early
start assumes that the inverse FFT takes 17 to 39 cycles from its last input beat to its
first output beat (22 today).

A block 0 whose first beat comes 25 cycles or less after the last beat of a block in the
28-cycle line would leave before that block, so it takes the 28-cycle line too. This
happens only when a frame starts right after the previous one.

The table gives the cycles from the last ``eqb`` beat of block 0 to its first LLR beat
at the output port, with the current inverse FFT.

=======================  ===========  ======================
modulation               block 0      block 0 in the 28-cycle
                                      line
=======================  ===========  ======================
QPSK                     40           66
16-QAM, 64-QAM           38           64
=======================  ===========  ======================

The checker asserts that the two delays never deliver in the same cycle, that every block
leaves the delay line as 64 consecutive beats, and that the phase, the noise scale and the
GI result of every block are ready in time and not overwritten before they are used.

Tests
-----

``dv/unit/eq_demap`` drives blocks built from known QPSK, 16-QAM and 64-QAM symbols
with noise, a small phase drift and ``beta``, through both inverse FFTs, with random
sink backpressure and stall bursts. It covers a token with an error code after two
blocks, a frame with no blocks, a missed final GI, a 16-QAM final GI cut after 14
chips, a one-block frame whose only GI is cut after 10 chips (SNR 0), ``K_G`` missed
GIs in a row with
the discarded remainder, the ``GI_ERROR`` warning, a tone from block 1 strong enough
to saturate its bins, and every record field. Record SNRs are compared within 16 LSB
(0.06 dB).

The tracker bins are checked on every word of every block. Three more frames have phase
offsets of up to 3, 1 and 2 rad and ``PHASE_GAIN`` 0, so that the rotation by ``phi`` is
large. ``gen.py`` computes ``X`` with the model's ``decide()`` and the bound ``B(k)``
above, and the testbench requires every part of every bin within its bound, word 0 and
word 63 flagged, ``trk_keep`` equal to the delivery of the block, one block out for
every block in and word 63 within 330 cycles of the block's first bin. The checker
``agc_eq_track_stream_chk`` asserts the block shape, the order and the latency in every
run that contains the unit, and that the queues of the rotation and the keep flag never
run empty or full.

The same bench drives a second tracker unit, ``agc_eq_track`` with four streams as in
the large build, with grid values, GI angles and keep flags of its own: 24 blocks of
all three modulations, random GI words, values on every threshold and at the clamp,
gaps of 0 to 30 cycles between blocks and the angle and the keep flag at random beats.
Its reference takes the decision rule of Chips and the exact angle, so its bound is
``B(k)`` with ``p`` and ``A`` zero, and its first word must leave exactly 89 cycles after
the block's first value. Its chips are also compared bit for bit with the chip table as
they enter the engines. The bench also checks the two figures that the bound takes
from the CORDIC, ``t`` over all 2^16 phases of the rotating CORDIC and ``3.7 + 11090 / r``
over 4,096 vectoring inputs with ``r`` from 16 to 23,000.

==============================================  ============================
``make unit-eq_demap``                          result
==============================================  ============================
blocks, bins checked                            42, 10,752
largest ratio of error to bound                 0.22
bins with a bound below 100 LSB                 8,437
worst error in those bins                       14.7 LSB
smallest bound                                  12.1 LSB
latency of word 63                              244 to 270 cycles
axes whose decision the margin leaves open      2,785 of 75,264
four-stream unit: blocks, bins checked          24, 12,288
four-stream unit: worst error, largest ratio    7.9 LSB, 0.36
rotating CORDIC, worst over all phases          6.19 LSB
vectoring CORDIC, largest ratio to its bound    0.77
==============================================  ============================

Blocks whose GI was missed, whose loop phase followed a missed GI or whose decisions
lie near the thresholds (the QPSK frame at 8 dB, and block 0 of the frames with large
offsets, which is rotated by zero) have bounds of hundreds to many thousands of LSB.

Faults were run on a copy of the tree. Each of these failed the test in thousands of
bins, or in every block for the keep flag:

- the rotation left out (``C = 2^14``, ``S = 0``),
- the rotation by ``-phi`` (``S`` negated),
- the GI chips with the opposite sign,
- the GI chip groups taken in reverse order,
- lane 2 kept in place of lane 1,
- a negative value on a threshold taking the inner point (four-stream unit only),
- the keep flag inverted.

A 16-QAM outer chip of 972 in place of 971 stays within the bounds of every bin, whose
error it raises by a few LSB, and fails only the chip comparison.
