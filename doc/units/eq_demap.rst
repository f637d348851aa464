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
comes from a 14-iteration CORDIC on ``c >> 6``, which is within a few LSB of the
exact angle when the GI is found.

Phase correction
----------------

Block ``b`` is rotated by ``-theta_b``. A second CORDIC gives ``C = cos(theta)`` and
``S = sin(theta)`` scaled by ``2^14`` (within 2 LSB), and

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
block. A transmitter that stops inside the final GI leaves it missed, and then its
error variance measures where the transmission ended rather than the noise, so a
missed final GI is counted in ``MISSED_GI`` but left out of the SNR and of the
``GI_ERROR`` test (see Status record). Note that the last block's FFT window holds the
final GI, so a cut there also leaves the end of the window without the chips that the
circular channel model expects. The block is still delivered, and its first and last
symbols can carry hard-decision errors that no GI shows. TUSER 1 on its last beat
and the ``TRUNCATED`` warning are the only marks of them.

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
