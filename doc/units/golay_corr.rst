Golay correlator
================

``agc_golay_corr`` correlates the sample stream with both sequences of a loaded Golay
pair at once. It is the efficient Golay correlator of the first reference document: a
chain of delay-adder stages that mirrors the generator recursion, so a length ``N``
pair costs ``2 log2(N)`` adds per sample instead of ``2N``. Each chain has three
instances: the search correlator (``MAX_LOG2 = 6``, loaded with ``N_L`` of 32 or 64)
and estimation slots A and B (``MAX_LOG2 = 8``, loaded with ``N_S`` or ``N_C`` of 128
or 256). All eight lanes of a beat are processed every cycle.

Matched filter recursion
------------------------

The generator of the Golay vector word (internal streams note) builds ``Ga`` and
``Gb`` of length ``N = 2^K`` from stages ``k = 0 .. K-1`` with delays ``D_k`` and
weights ``w_k``. We need ``XA[n] = sum_m Ga[m] r[n-N+1+m]``, which is the input
filtered by the time-reversed sequence ``Ga[N-1-m]``.

Write the generator in the z domain as ``A_k = w_k A_{k-1} + z^-D_k B_{k-1}`` and
``B_k = w_k A_{k-1} - z^-D_k B_{k-1}``, with ``A_0 = B_0 = 1``. After stage ``k`` the
sequences span ``L_k = 1 + D_0 + ... + D_k`` chips. The reversed sequences are
``A~_k(z) = z^-(L_k - 1) A_k(1/z)``, and substituting the recursion gives

.. code-block:: text

   A~_k = w_k z^-D_k A~_{k-1} + B~_{k-1}
   B~_k = w_k z^-D_k A~_{k-1} - B~_{k-1}

Because the delays are a permutation of ``1 .. N/2``, ``L_K = N`` and ``A~_K`` is
exactly the reversed ``Ga``. In the time domain, with ``x_a^0 = x_b^0 = r``:

.. code-block:: text

   x_a^k[n] = w_k x_a^{k-1}[n - D_k] + x_b^{k-1}[n]
   x_b^k[n] = w_k x_a^{k-1}[n - D_k] - x_b^{k-1}[n]
   XA[n] = x_a^K[n],  XB[n] = x_b^K[n]

The stages run in the same order as in the generator (stage 0 nearest the input), and
the delay sits on the ``a`` branch. The filter is causal and its output index is the
last sample of the window, so ``XA[n]`` leaves in the same beat position as ``r[n]``.

Ports
-----

==============  ======  ===========================================================
port            width   description
==============  ======  ===========================================================
``load``        1       take ``load_word`` and ``load_log2`` in this cycle
``load_word``   32      Golay vector word, delays and weights of stages 0 to 7
``load_log2``   4       ``K``, 5 to ``MAX_LOG2``
``s_valid``     1       input beat valid, bubbles allowed in any cycle
``s_tag``       32      sample index of lane 0
``s_data``      192     eight 12-bit ``{Q, I}`` samples, lane 0 lowest
``m_valid``     1       output beat valid
``m_tag``       32      tag of the input beat that completed this output beat
``m_xc``        640     lane ``j`` at ``[80j+79:80j]`` is ``{XB, XA}``, each ``{Q, I}``
                        of 20 bits, for sample ``n = m_tag + j``
``m_data``      192     the input beat whose tag is ``m_tag``
==============  ======  ===========================================================

Numbers for verification
------------------------

===================================  =================================================
item                                 value
===================================  =================================================
latency, ``s_valid`` to ``m_valid``  9 cycles for every ``MAX_LOG2``
throughput                           one beat per cycle, no stall
output format                        20-bit two's complement, exact (no rounding,
                                     no saturation)
valid output after a load            from the ``2^K``-th valid sample after the load
                                     on, that is once ``n - n_0 >= 2^K - 1`` where
                                     ``n_0`` is the first sample after the load
===================================  =================================================

With 12-bit input the exact result always fits in 20 bits. A Golay sequence has chips
of both signs, and the most negative input is -2048, so ``|XA| <= 2048 N - 1``.

Structure
---------

- Stage ``k`` holds a delay line of ``2^(MAX_LOG2-1)`` samples of its ``a`` input (16
  beats for the slots, 4 for search). The line shifts only on a valid beat, so
  bubbles change nothing in the result.
- A delay of 8 or more is a whole number of beats and is read from one tap of the
  line in the same lane. Delays 1, 2 and 4 cross lanes: lane ``j`` takes lane
  ``j - D`` of the current beat, or lane ``j - D + 8`` of the previous beat.
- A line of more than 4,096 bits (slot stages 4 to 7, inputs of 17 to 20 bits) keeps
  its newest beat in flops and the older beats in an ``agc_ram_1r1w`` of 16 words,
  written on every valid beat. The stage reads only the one tap its delay selects, so
  the read is issued a cycle ahead, for the next valid beat, at the slot written
  ``2^(e-3)`` valid beats before it (``e`` is the delay exponent, at most 16 beats).
  That slot is never the one written in the same cycle. Shorter lines stay flop
  shift registers.
- Each stage is one register stage with an 8-to-1 tap mux, a conditional negate and
  one add per output.
- Stage ``k`` output is ``14 + k`` bits wide up to 20, and the last stage is always
  20 bits. Partial sums past 20 bits wrap, which is harmless because only the final
  sum has to fit.
- Stages ``K`` and above pass ``a`` and ``b`` through unchanged, so the latency does
  not depend on ``K``. The instances with ``MAX_LOG2 < 8`` have extra input registers
  for the same reason.
- Tag and input data travel beside the stages in a register pipeline of the same
  length, loaded only on valid beats.

Loading
-------

A load takes effect in the next cycle. Stages that still hold older samples then
combine them with the new delays and weights, which is why the output is undefined for
the first ``2^K - 1`` samples. The delays of stages ``0 .. K-1`` must be a permutation
of ``1 .. 2^(K-1)``, and the checker asserts this. Exponents and weights of stages ``K``
and above are ignored. A ``load_log2`` below 5 acts as 5. For the ``S_L`` word of the
search correlators a permutation is not enough (``interface.rst``, Configuration words).

Right after a load, the RAM of a long line may deliver one beat read under the old
delay. That beat only reaches outputs within the first ``2^K - 1`` samples, because a
stage with such a line has a delay of at least 16 samples.

The delay lines are not reset. After reset the outputs are unknown in a four-state
simulation until ``2^K`` valid samples have entered, and consumers ignore them for
that long in any case.

Verification
------------

The unit test (``dv/unit/golay_corr``) runs one instance with ``MAX_LOG2 = 8`` and one
with 6 on the same stimulus. Expected values come from a direct NumPy correlation with
sequences built by the generator recursion.

- Lengths 32, 64, 128 and 256, three random delay orders each, without bubbles and
  with 30 % and 60 % bubbles, and every default word of the configuration at its own
  length. One case per length drives full-scale input matched to ``Ga`` to reach the
  edge of the 20-bit range.
- Input ``Ga`` ending at sample ``n_a``, a gap, then ``Gb`` ending at ``n_b``, with
  zeros elsewhere: ``XA[n_a + l] + XB[n_b + l]`` is ``2N`` at ``l = 0`` and zero for
  every other ``|l| < N``. With the mate pair (weight of stage 0 inverted) as input
  the sum is zero at every lag.
- The CEF of the frame format note, placed between random samples: ``C(tau)`` is
  ``8N`` at lag 0 and zero for every other ``|tau| <= N``, and zero at every lag when
  the correlator holds the mate pair. The default CEF and mate words are included.
- Every output beat is checked for its latency, tag and data. The bound checker
  asserts the fixed latency, the tag and the loaded permutation.
