Input conditioner
=================

``agc_input_cond`` is the first unit of each chain. It numbers the accepted beats,
removes DC, watches the ADC for clipping and dropouts, and measures the windowed
power that drives the external gain control. One instance runs per chain, and all
instances see the same ``all_valid``, so their tags are equal.

Ports
-----

===================  ======  =====================================================
port                 width   description
===================  ======  =====================================================
``s_adc_data``       160     ADC beat, sample ``k`` at ``[20k+19:20k]`` is
                             ``{Q, I}`` of 10 bits
``all_valid``        1       every chain's beat is valid this cycle
``cfg``              768     active configuration, words IN0 and IN1 are used
``frame_active``     1       a frame is in progress
``dc_hold``          1       hold the DC estimate
``m_valid``          1       conditioned beat valid
``m_tag``            32      sample index of lane 0
``m_data``           192     eight ``{Q, I}`` samples of 12 bits, ADC LSB
``gain_req_valid``   1       one-cycle gain request
``gain_req_step``    5       signed gain change in dB, positive means more gain
``in_abort``         1       one-cycle pulse, a saturation or dropout event while
                             ``frame_active`` is high
``ev_clip``          1       one-cycle pulse per saturation event
``ev_dropout``       1       one-cycle pulse per dropout event
===================  ======  =====================================================

Only cycles with ``all_valid`` high are processed, and every statement below about
beats counts processed beats only. The first processed beat after reset has tag 0,
and each beat adds 8.

Configuration
-------------

==============  ===========  ===================================================
field           bits         meaning
==============  ===========  ===================================================
``S``           IN0[3:0]     DC time constant, ``2^S`` beats
``L_clip``      IN0[13:4]    clip level, compared with ``|I|`` and ``|Q|``
``M_clip``      IN0[23:16]   clips allowed in one window
``V_drop``      IN0[31:24]   dropout level, mean ``|x|^2`` per sample
``W``           IN1[3:0]     power window, ``2^W`` beats
``P_target``    IN1[15:4]    power target, mean ``|x|^2`` per sample
``T_drop``      IN1[23:16]   low beats allowed in a row
``H``           IN1[28:24]   gain hold, dB
==============  ===========  ===================================================

DC removal
----------

Each of I and Q has a leaky integrator ``D`` in ADC LSB with 16 fractional bits,
reset to zero. For beat ``k`` with raw samples ``x_{k,j}`` and their sum
``Sigma_k = sum_j x_{k,j}``:

.. code-block:: text

   y_{k,j} = x_{k,j} - ((D + 2^15) >> 16)
   D      <- D + ((Sigma_k * 2^13 - D) >> S)

Shifts are arithmetic (floor). So ``y`` uses the estimate from the beats before
``k``. ``D`` stays between the smallest and largest raw value, so ``y`` lies in
-1023 .. 1023 and needs no saturation. ``S = 0`` removes the previous beat's mean.

A beat leaves ``D`` unchanged when ``dc_hold`` is high in the cycle after its input
cycle, and ``y`` keeps using the held value. The front end drives ``dc_hold`` with
``frame_active`` or ``ev_preempt`` of the frame sequencer. Both rise in the cycle after
the sequencer's decision, so ``D`` is held for the beats whose input cycle is at or
after the cycle in which a frame starts and before the cycle in which it ends, for
every kind of end. The idle cycle of a restart after preemption is covered by
``ev_preempt``, so the hold runs on into the new frame. We hold ``D`` because the
preamble's Golay sequences have nonzero sums, whose mean a tracking ``D`` would carry
into the data of short frames at about -27 dB of the signal. Before detection ``D`` has
seen only a few hundred L-STF samples and has moved by less than 1 % of their mean.

The beat power below is taken with a second estimate ``T`` per I and Q. It follows the
recursion of ``D`` from the same reset, is never held, and gives the samples
``z_{k,j} = x_{k,j} - ((T + 2^15) >> 16)``. Dropout and gain requests therefore behave
the same in and out of a frame, and a stuck ADC is still found during a frame.

Clip and saturation
-------------------

A raw sample is a clip when ``|I| >= L_clip`` or ``|Q| >= L_clip``, with
``|-512| = 512``. Clips are counted per power window. A saturation event is raised at
the beat where the window's count first exceeds ``M_clip``, at most once per
window.

Dropout
-------

The beat power is ``B_k = sum_j (z_I^2 + z_Q^2)`` over the eight samples ``z`` of the
beat. A beat is low when ``B_k < 8 V_drop``, that is when its mean power per sample is
below ``V_drop``. A dropout event is raised at the ``(T_drop + 1)``-th low beat in a
row, once per run. A beat that is not low ends the run.

Because ``T`` follows a stuck ADC, a constant input also ends as a dropout, during a
frame as well.

Windowed power and gain requests
--------------------------------

The windows follow one another over the processed beats from reset on. A beat counter
``b`` counts beats of the current window from 0, the window ends at the beat where the
low ``W`` bits of ``b`` are all ones, and ``b`` restarts at 0 after that beat. After a
change of ``W`` the current window therefore ends within ``2^W`` beats. The window sum
is ``P = sum B_k`` over its beats.

The gain step uses a coarse logarithm in quarter octaves. For ``x >= 1`` with its
leading one at bit ``p``, ``Lg(x) = 4 p + f``, where ``f`` is the two bits below the
leading one (missing bits read as 0). ``Lg(0) = 0``. Then

.. code-block:: text

   delta = Lg(P_target) - (Lg(P) - 4 (W + 3))       quarter octaves
   step  = clamp((3 delta + 2) >> 2, -16, 15)       dB

The term ``4 (W + 3)`` turns the sum into the mean per sample, and ``3/4`` dB per
quarter octave is the usual 3 dB per octave. At the end of each window a gain request
with ``gain_req_step = step`` is raised when all of these hold:

- ``frame_active`` is low,
- ``|step| > H``,
- the previous window did not raise a request.

The window after a request is skipped because the gain change lands inside it.
During a frame no request is raised, and requests resume with the first window that
ends after the frame.

Events and aborts
-----------------

``ev_clip`` and ``ev_dropout`` pulse for every event whether or not a frame is in
progress. ``in_abort`` pulses with them when ``frame_active`` is high in the cycle
the event is decided.

Timing
------

=====================================  ===========================================
item                                   value
=====================================  ===========================================
conditioned beat                       4 cycles after its input cycle
``ev_clip``, ``ev_dropout``,           7 cycles after the input cycle of the beat
``in_abort``                           that raised them, ``frame_active`` sampled
                                       one cycle before
``gain_req_valid``                     9 cycles after the input cycle of the
                                       window's last beat, ``frame_active``
                                       sampled one cycle before
``dc_hold``                            sampled 1 cycle after the input cycle
=====================================  ===========================================

Every stage accepts a beat per cycle, so there is no stall and no loss.

Verification
------------

The unit test (``dv/unit/input_cond``) drives random beats with bubbles through DC
offsets, clipping bursts, dropouts, power steps and frame periods. Holds of ``D`` are
driven apart from ``frame_active``, on a large ADC offset, with holds that start and
end between beats and around bubbles, and on a constant input that must still end as a
dropout. A NumPy model
written from this note gives every conditioned beat, event and gain request with its
expected cycle. The bound checker asserts the tag step, the one-cycle pulses, that
``in_abort`` only comes with an event, that no gain request is raised during a
frame and that the offset subtracted from a beat equals the one of the beat before
when that beat was held.
