CFO and SCO estimator
=====================

``agc_cfo_sco_est`` is shared by all chains. During the L-STF it sums the peak
autocorrelation of every verified chain, runs the boundary test of eq. 20 on the
stream-combined sum and turns that sum into the coarse CFO (eq. 22 with lag ``N_L``).
During the STF it captures slot A at each chain's STF main tone, forms the fine CFO over
lag ``N_S`` and the STF peak powers, and checks the stream count. SCO follows from the
CFO by eq. 23 with the register constant. One pipelined CORDIC serves both steps.

``N_L`` is 64 or 32 and ``N_S`` is 128 or 256. ``short_lstf`` marks ``N_L = 32``. It
comes from the search correlator load, like the detector's period, so the reports and
their period count always agree. ``R_S`` must be at least 14, which the registers
enforce.

L-STF peak autocorrelation
--------------------------

The sequencer gives the frame's start index ``s`` (period 0 of the reference chain),
the reference chain and the member mask. For a report of a member chain with index
``n`` and ``XA`` of 18-bit I and Q:

.. code-block:: text

   half   = N_L / 2
   r      = (n - s + half) mod 2^32
   l      = r >> K_L                      period number
   off    = (r mod N_L) - half            offset from the reference, -half .. half - 1
   x      = (XA_I >> 2) + j (XA_Q >> 2)   16-bit parts, arithmetic shift
   AC(c)  = conj(x_previous) x            exact, from the chain's second report on

The chain's offset of its latest report is kept for the record and the STF. Seven
cycles after the reference chain's report of period ``l`` (five at ``N_L = 32``), the AC
of every chain that has one for period ``l`` is summed into ``AC_l``. Chain reports are
kept by period parity, which covers offsets of ``+-half`` samples.

Boundary test
-------------

``S_l`` is the sum of ``AC_m`` over the periods before ``l`` (45-bit parts). Both
``AC_l`` and ``S_l`` are scaled by the shift that brings ``S_l`` to 20 bits:

.. code-block:: text

   b   = (S_re xor sign(S_re)) or (S_im xor sign(S_im))
   e   = h - 18 if the highest set bit h of b is 19 or more, else 0
   Sn  = sat20(S_l >> e),   An = sat20(AC_l >> e)       (arithmetic shifts)
   d   = An_re Sn_re + An_im Sn_im
   boundary at l  if  4 n_l d + Sn_re^2 + Sn_im^2 < 0  and S_l has at least one term

``n_l`` is the number of periods summed into ``S_l``, counting only periods in which at
least one chain had an AC. The test asks the period's AC to point against the running
sum with at least a quarter of the mean AC per period (``S_l / n_l``). The
inverted period gives about the mean with the opposite sign, while a period without the
L-STF (every lock lost, or the STF behind an L-STF without the inverted period) gives a
small AC of random sign and fails. The test is taken on the sum over the member chains
only, so no chain needs its own peak in the inverted period.

``4 n_l Sn`` (33-bit parts) and ``|Sn|^2`` are formed from the registered sum in every
cycle. A new sum is ready at least two cycles before the next period's products, and the
count moves in the cycle that loads the test, so both belong to the periods before the
tested one and the test adds no pipeline stage. ``n_l`` stays below 1024 because a frame
without a boundary ends at period ``R_L + R_X``. The two products and ``|Sn|^2`` enter the
sum with their 14 lowest bits dropped (rounded down), which keeps it to 41 bits on its way
to the sequencer. Once ``S_l`` fills the 20 bits, ``|Sn|^2`` is at least 2^36, so the
threshold moves by less than 2^-20 of it.

Coarse CFO
----------

After each period the normalized ``Sn`` of the new sum goes through the CORDIC. At
``N_L = 64`` the angle of ``S_l`` is ready when period ``l`` is tested. A 32-chip period
lasts four beats, shorter than the CORDIC, so there the boundary waits for the angle,
and the shorter combine wait above keeps the boundary loads within 32 cycles of the
last L-STF chip. At every boundary found while
``coarse_en`` is high the estimator reports ``bnd_valid`` with ``p_b``, the reference
chain's report index of that period, and

.. code-block:: text

   coarse = angle(Sn_l) >> K_L      signed 24-bit, 2^-24 cycle per chip
   coarse_range = |coarse| > CFO_LIMIT[23:0]

The angle is ``atan2`` in 2^-24 cycle modulo 2^24 (a full turn). ``bnd_valid`` comes
at most 6 cycles after the test at ``N_L = 64`` and 9 cycles after it at ``N_L = 32``.
The sequencer takes the first boundary of the frame, and the coarse outputs always hold
the latest report.

STF captures
------------

At ``stf_start`` the estimator sets, per chain, the STF main tones

.. code-block:: text

   q_k(c) = p_b + (k + 1) N_S + off(c),    k = R_S - 11 .. R_S - 4

where ``off(c)`` is the chain's L-STF offset, or 0 for a chain outside the member mask.
These are eight peaks. Periods 0 to ``R_S - 12`` let the derotator and slot A settle,
and the last three periods before the CEF leave time to load the result. For every
capture the estimator takes slot A's ``XA[q_k]`` (20-bit parts) and the chain's
detector power ``W`` of the same cycle.

The STF steps read the member mask of the previous cycle, both at ``stf_start`` and
for the fine sum, to keep the sequencer's start logic away from the target adder. The
sequencer holds the mask steady from the boundary on, so the values match those of the
current mask.

Stage-2 timing reports
----------------------

Each capture is also sent to the timing regression as ``s2_xc3``, which holds
``XA[q_k - 1]``, ``XA[q_k]`` and ``XA[q_k + 1]`` of slot A in the layout of the
regression's ``s1_xc3``. Every part is shifted right by one (arithmetic) and saturated
to 18 bits. A part of ``XA`` is at most ``1024 N_S`` (a 10-bit ADC word less its DC
estimate), so the halved value can reach the saturation only at ``N_S = 256``, with
input at full scale and a large DC offset. A neighbour of a capture on
lane 0 or 7 lies in the previous or the next valid slot beat. Every capture is
therefore sent, with ``s2_valid`` of its chain, in the cycle after the next valid
slot beat. ``s2_close`` is a one-cycle pulse in the cycle after the eighth report of
the last chain. A ``clear`` or ``stf_start`` restarts the count.

The bound checker keeps the last three valid slot beats of every chain and asserts
that each report is three consecutive samples around a sample of the middle beat, that
a chain sends at most eight reports per STF, and that ``s2_close`` comes exactly once,
when the last chain has sent its eighth.

Fine CFO
--------

.. code-block:: text

   y_k   = (XA_I >> 4) + j (XA_Q >> 4)                  16-bit parts
   F(c)  = sum over the seven pairs of  conj(y_{k-1}) y_k  >> 3   (per part, arithmetic)
   F     = sum of F(c) over the member chains
   residual = angle(sat20(F >> e_F)) >> K_S             (same normalization as above)
   fine  = coarse + residual   (modulo 2^24),   fine_range = |fine| > CFO_LIMIT

``fine_valid`` carries the total, the stream-count result and the powers.

Stream count and STF power
--------------------------

For each chain, with ``X2 = sum of XA_I^2 + XA_Q^2`` over the eight captures and
``W2`` the sum of the eight detector powers:

.. code-block:: text

   pass(c)       = (X2 << (18 - 2 K_S))  >  SYNC0[15:0] * W2
   stf_power(c)  = min(X2 >> (2 K_S - 3), 2^32 - 1)

The test is ``mean(|XA|^2) / N_S^2 > (SYNC0[15:0] / 4096) * (W / 64)``, the STF main-tone
power against the mean input power per sample, with SYNC0[15:0] in UQ4.12. The default
256 (1/16) passes a stream down to about -10 dB per chain and rejects an absent stream
on a chain of noise, whose ratio is about ``1 / N_S``. Because the test is normalized by
the chain's own input power, a chain whose stream is absent can still pass on the other
streams it receives. In the large build the default S4 word correlates with S2 and with
S3 at zero lag at ``N_S / 4``, a power ratio of 1/16 that equals the default threshold,
so a stream missing from the STF alone can go on to its CEF. ``stf_power`` is the mean
peak power in ``|8 h|^2`` units (``|XA|^2 >> (2 K_S - 6)`` averaged). Every chain is
checked, members or not.

SCO
---

``sco = sat16((cfo * SCO_K[23:0]) >> 20)`` in 2^-28 sample per sample, computed from the
coarse CFO at the boundary and again from the total at ``fine_valid``, two cycles later.
It is recorded only.

CORDIC
------

``agc_cordic`` is a vectoring CORDIC with 20 iterations and a latency of 11 cycles at
one operation per cycle. A ``clear`` drops the operations in flight, so no coarse or fine
result of an ended frame leaves the estimator after it. The first stage holds the half-plane fold and the first
iteration, the nine middle stages two iterations each and the last stage the 20th
iteration, which only changes the angle. A middle stage registers both outcomes of its
second iteration and the next stage picks one by the registered sign. Inputs are
20-bit signed and six guard bits are carried.

The pick is held in one register per datapath (x, y and z), and so is the sign of
the picked y, which the stage before forms from the signs of both candidates. A stage
therefore starts its first iteration from flops that each drive about 28 loads. With
a single pick register and the sign muxed behind it, that register drove 73 loads and
missed the clock in the whole small top. The copies carry the ``keep`` attribute to
stop synthesis from merging them again.

The unit test (``dv/unit/cordic``) checks 2010 vectors, axes and the fold included, against
``atan2`` within 16 units of 2^-24 cycle and the fixed latency.
