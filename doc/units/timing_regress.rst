Timing regression
=================

``agc_timing_regress`` finds the fractional timing of every chain from the Golay
correlation around its main tone. It follows the two-stage quadratic regression of the
first reference document (Section III-B, eqs. 9 to 19, and Section IV-C) in the
three-point form of eqs. 18 and 19. Stage 1 runs on the search correlator's ``XA``
over the L-STF periods, and stage 2 on slot A over the STF, after the derotator and
resampler have applied the stage-1 result. Each chain has its own datapath and
divider, so both builds have the same latency.

The detector's ``pk_xc_prev``, ``pk_xc`` and ``pk_xc_next`` give ``s1_xc3`` with
``pk_valid`` and ``pk_idx``. The front end passes every report of the L-STF, and the
unit itself keeps to the reports up to the boundary, including one that lies less than
half a period after ``p_b``, which is how the model counts them (see ``frame_seq.rst``).
The CFO and SCO estimator gives ``s2_valid``, ``s2_xc3`` and ``s2_close`` directly (see
``cfo_sco_est.rst``).

Fit of one report
-----------------

A report holds ``y[k] = XA[n + k]`` for ``k = -1, 0, 1`` around the main tone ``n``,
each as 18-bit signed I and Q. The unit forms the inner products of eq. 19 and the
two terms of the three-point least-squares fit:

.. code-block:: text

   yh[k] = I[k] I[0] + Q[k] Q[0]              Re{ y[k] conj(y[0]) }, exact
   P     = yh[1] - yh[-1]                      slope term
   Q     = 2 yh[0] - yh[-1] - yh[1]            curvature term, positive at a peak

The vertex of the parabola through the three points is at ``x = P / (2 Q)`` samples
after ``n``. This is eq. 17 with ``x_k = -1, 0, 1``. Eq. 18 as printed carries the
opposite sign. We keep the sign of eqs. 15 to 17, because it is the one that makes the
sampling point of eq. 9 converge. So a positive result means that the correlation
peak lies after ``n`` and the chain must be sampled later.

Note that ``yh`` does not change when every ``y[k]`` is negated, so the inverted
L-STF copy at the boundary gives the same fit as the others. A CFO turns ``y[-1]``
and ``y[1]`` by equal and opposite angles and scales both ``yh`` by the same cosine,
so it adds no bias to ``P``.

Loop filters
------------

``W1`` filters the slope term and ``W2`` the curvature term, which is how we read the
factors ``(1 - W1)`` and ``(1 - W2)`` of eq. 18. Each stage of each chain has its own
pair of states ``Pf`` and ``Qf``. The first report of a stage after ``clear`` loads
them, and every later report updates them:

.. code-block:: text

   first report:   Pf = P,   Qf = Q
   later reports:  Pf = Pf + (((P - Pf) (256 - W1)) >> 8)
                   Qf = Qf + (((Q - Qf) (256 - W2)) >> 8)

``W1`` and ``W2`` are UQ0.8 (``cfg_w[7:0]`` and ``cfg_w[15:8]``), and the shift is
arithmetic (floor). Loading the first report avoids the start-up bias that a filter
starting from zero would have when ``W1`` and ``W2`` differ. ``W = 0`` keeps only the
latest report.

Iteration and the two stages
----------------------------

Eq. 9 moves the sampling point of every iteration by the estimates so far. The search
path is not interpolated, so in stage 1 every L-STF period sees the peak at the same
fractional position relative to the locked main tone. The periods are therefore
repeated measurements of one offset, and the loop filters average them instead of
steering a sampling point. The stage-1 value ``F1`` of a chain is the division of its
filter states after its newest report lying less than ``N_L/2`` after ``p_b``, as
described under Stage-1 pick.

The derotator and resampler apply ``F1`` from the STF on, which is the one step of
eq. 9 that moves the sampling point. Stage 2 then measures the residual on slot A
over STF periods 4 to ``R_S - 3``, with the same filters and the correlation length
``N_S``. At ``s2_close`` its value ``F2`` is added to ``F1``:

.. code-block:: text

   after stage 1:  frac = F1
   after stage 2:  frac = F1 + F2

``frac`` is always the total to apply relative to the integer main tone. Note that
the sum is only right when the STF reaching slot A has been resampled by ``F1``. As
long as the resampler does not interpolate, stage 2 sees the whole offset again and
``F1 + F2`` counts it about twice.

Stage-1 pick
------------

The boundary is known only some periods after its own reports, about four at
``N_L = 32``, so stage 1 is divided speculatively. Every stage-1 report is divided as
soon as it is in the filter states, and each chain keeps the results of its last eight
reports with their indices. At ``s1_close`` each chain picks, in the same cycle, the
result of its newest report whose index lies less than ``N_L/2`` after ``s1_pb``
(modular difference, so every earlier report counts). The later reports have changed
the filter states but not the picked result. A chain without such a report gives 0.

Reports of one chain arrive in index order, so the reports inside the window are the
oldest ones of the history. When the picked report is still in the divider, the
result waits for it. ``frac_valid`` comes in the cycle after the close at the
earliest. The close, and any report in its cycle or after it, ends stage 1 until the
next ``clear``.

Division
--------

Each chain divides its own ``Pf`` by ``2 Qf``, once per stage-1 report and at
``s2_close`` for stage 2:

.. code-block:: text

   Qf <= 0:           F = 0                        no peak (flat, convex or no report)
   |Pf| >= Qf:        F = 2048 with the sign of Pf  vertex at or beyond half a sample
   otherwise:
     h  = position of the highest set bit of Qf
     s  = h - 19
     p  = |Pf| >> s,  q = Qf >> s                   (left shifts by -s when s < 0)
     u  = floor(p 2^12 / q)                         0 .. 4096, exact
     F  = ((u + 1) >> 1) with the sign of Pf        2^-12 sample, 0 .. 2048

``q`` lies in ``[2^19, 2^20)``, so the quotient keeps at least 19 significant bits
before rounding. The division is exact, digit by digit on these 20-bit values, and no
divide operator is used. Since ``|Pf| < Qf`` gives ``p <= q``, the quotient bit of
weight 2^12 is set only when truncation makes ``p = q``. The divider therefore finds
only the 12 lower bits, three per cycle. Each cycle forms ``8 r - k q`` for
``k = 1 .. 7`` side by side from the remainder ``r``, and the largest ``k`` that leaves
no negative result is the next octal digit and selects the new remainder. For
``p = q`` every digit is 7, so ``u`` is 4095 instead of 4096, which rounds to the same
``F = 2048``. A peak exactly half a sample late gives ``yh[0] = yh[1]``, so
``|P| = Q`` and ``F = 2048``.

Each stage value lies in ``[-2048, 2048]`` (half a sample), and the total in
``[-4096, 4096]``. An out-of-range fit gives these results:

- a curvature of the wrong sign or zero (``Qf <= 0``), as from a flat peak, a chain
  with no signal or a stage closed without any report, gives 0 for that stage;
- a vertex at or beyond half a sample gives ``+-2048`` for that stage;
- a stage-2 close without a stage-1 result since ``clear`` adds ``F2`` to 0.

Formats
-------

================  ======================  ==========================================
value             format                  note
================  ======================  ==========================================
``I[k], Q[k]``    signed 18 bits          ``XA`` parts, stage 2 from slot A ``>> 1``
report index      32 bits                 ``pk_idx``, kept with each stage-1 result
``yh[k]``         signed 37 bits          exact
``P``, ``Q``      signed 40 bits          exact
``Pf``, ``Qf``    signed 40 bits          filter states, one pair per stage and chain
``W1``, ``W2``    UQ0.8                   ``cfg_w``
``p``, ``q``      unsigned 20 bits        normalized divider inputs
``F1``, ``F2``    signed, 2^-12 sample    each within ``+-2048``
``frac``          signed 16 bits,         within ``+-4096``, the record's
                  2^-12 sample            ``FRAC_TIMING`` unit
================  ======================  ==========================================

Timing
------

A report presented in cycle ``t`` is in the filter states from cycle ``t + 7``. A
stage-1 report's result leaves the divider in cycle ``t + 14``. A close in cycle ``c``
gives ``frac_valid`` in these cycles:

=========  =====================================================================
stage      ``frac_valid``
=========  =====================================================================
1          ``max(c + 1, t + 15)``, ``t`` the latest cycle of a picked report
2          ``c + 15``, with every stage-2 report up to and including cycle ``c``
=========  =====================================================================

Stage 1 thus answers in the cycle after the close unless a picked report came less
than 14 cycles before it. The boundary load deadline is met either way, as shown in
``frame_seq.rst``.

Reports of one chain and stage must be at least four cycles apart, which the one
report per period of the front end always gives. A 32-chip L-STF period is exactly four
beats, so at ``N_L = 32`` stage 1 runs at that limit, and at most four stage-1 reports
of a chain are in the divider at once. The weights are registered before use, so
``cfg_w`` must be steady from the cycle before the first report of a frame, which the
frame's configuration snapshot gives. The inputs must also keep to these rules:

- ``s1_valid`` and ``s2_valid`` of one chain are never high in the same cycle, and
  neither are ``s1_close`` and ``s2_close``. If they are, stage 2 is taken and the
  stage-1 input is dropped;
- no ``s1_valid`` comes in the cycle of ``s2_close``, where it would be dropped too;
- ``s2_close`` comes only after the stage-1 result of an earlier ``s1_close``;
- a chain has at most seven reports newer than the one it must pick when the close
  comes, so that one is still in the history.

``clear`` zeroes every filter state, the history, ``F1`` and ``frac``, and marks every
stage as not yet reported. Reports in flight or in the cycle of ``clear`` are dropped.
A ``clear`` in the cycle of a close or in any cycle before its result cancels that
close, so a preempted frame's result never reaches the next frame.

Ports
-----

==================  ============  ====  ==================================================
port                width         dir   meaning
==================  ============  ====  ==================================================
``clear``           1             in    frame start, filters and results to zero
``cfg_w``           16            in    ``W1`` [7:0] and ``W2`` [15:8], UQ0.8
``short_lstf``      1             in    ``N_L = 32``, window of 16 samples, else 32
``s1_valid``        NC            in    stage-1 report of chain ``c``
``s1_idx``          32 NC         in    report index of chain ``c`` at ``[32c+31:32c]``
``s1_xc3``          108 NC        in    chain ``c`` at ``[108c+107:108c]``:
                                        ``{XA[n+1], XA[n], XA[n-1]}``, each ``{Q, I}``
                                        of 18 bits
``s1_close``        1             in    boundary accepted, pick the stage-1 results
``s1_pb``           32            in    ``p_b``, read with ``s1_close``
``s2_valid``        NC            in    stage-2 capture of chain ``c`` (slot A)
``s2_xc3``          108 NC        in    same layout as ``s1_xc3``
``s2_close``        1             in    last stage-2 period done, divide stage 2
``frac_valid``      1             out   one-cycle pulse with a new ``frac``
``frac_stage``      1             out   0 after stage 1, 1 after stage 2
``frac``            16 NC         out   chain ``c`` at ``[16c+15:16c]``, total of both
                                        stages, held until the next result
==================  ============  ====  ==================================================

Configuration
-------------

``cfg_w`` comes from the configuration word TIMING0 (word 12, bits 15:0). The default
is ``W1 = W2 = 0.75`` (``0xC0C0``). We chose it with ``dv/model/regress_weights.py``,
which runs the model on a single-path channel with a delay drawn uniformly from half a
sample either side, 26 L-STF reports and 8 STF reports, and prints the RMS error of
stage 1 and of the total. The table holds its output for 200 trials per point
(``python3 dv/model/regress_weights.py 200 2``, no make target).

=========  ===============  ===============  ===============  ===============  ===============  ===============
W1 = W2    stage 1, -5 dB   total, -5 dB     stage 1, 0 dB    total, 0 dB      stage 1, 10 dB   total, 10 dB
=========  ===============  ===============  ===============  ===============  ===============  ===============
0          0.139            0.069            0.106            0.054            0.097            0.045
0.5        0.120            0.061            0.107            0.051            0.094            0.043
0.75       0.113            0.055            0.109            0.050            0.097            0.044
0.875      0.114            0.055            0.101            0.047            0.097            0.044
0.9375     0.116            0.059            0.101            0.048            0.097            0.045
0.96875    0.110            0.057            0.104            0.053            0.095            0.044
=========  ===============  ===============  ===============  ===============  ===============  ===============

RMS errors are in samples. At -5 dB, the detection limit of the requirements, 0.75 gives
the lowest total error, and at 0 and 10 dB it is within 0.003 sample of the best
weight. With 200 trials an RMS figure is known to about 5 %, so 0.75 and 0.875 cannot
be told apart, and we took the one that averages fewer periods because stage 2 has
only eight. Above 0 dB the error hardly depends on the weights, because it is
set by the bias of the three-point parabola on the sinc-shaped peak (up to about 0.1
sample in stage 1), not by noise. The fit underestimates a band-limited peak, and the
model gives 0.17 sample after stage 1 and 0.24 after stage 2 for a peak 0.3 sample
late at 40 dB. Stage 2 halves the error because it fits a peak that stage 1 has
already moved close to the centre. An offset of exactly 0 or half a sample is found
exactly, because the three points are then symmetric.

Verification
------------

The model is ``dv/model/agc_regress.py``. The unit test ``dv/unit/timing_regress``
runs a cycle script from ``gen.py``, which drives the model report by report, keeps the
model's stage-1 value after every report and picks among them at the close by the rule
above. The test compares the cycle, stage and value of every ``frac_valid`` with it
exactly. One run drives a 4-chain and a 2-chain instance from the same script, each
with its own result cycles. The cases are:

- a peak exactly half a sample late and half a sample early, in both stages;
- peaks at the ends of the fit range and beyond it, which must clamp;
- ``|Pf| = Qf - 2`` far above 2^20, where truncation makes ``p = q``;
- a flat peak, a convex fit and a stage closed without reports, which give 0;
- a report in the same cycle as its close, left out in stage 1 and taken in stage 2;
- a ``clear`` in the cycle of a close, in the next cycle, in the last cycle before the
  result and in the result's cycle;
- full-scale inputs with weights of 0, 255 and two unequal values;
- at ``N_L = 64`` and 32, chains lying ``N_L/2 - 1`` and ``-N_L/2`` samples from
  ``p_b`` (in) and ``N_L/2`` (out), with reports before and after the close and
  indices that wrap past 2^32;
- a picked report with seven newer ones, the last in the close's cycle;
- closes zero to two cycles after the boundary period's reports, which wait for the
  divider;
- 24 frames of both stages on a single-path channel at -5 to 30 dB, with random
  ``N_L``, delays, weights, report offsets, sample offsets, boundary periods, close
  times and missing chains.

``make unit-timing_regress`` checks 69 results (31 of stage 2) in 9264 cycles, and 30
of the stage-1 results wait for the divider.

The checker ``agc_timing_regress_chk`` is bound in the test and in the front end. It
asserts that every stage-2 close that no ``clear`` cancelled gives exactly one
``frac_valid`` 15 cycles later, that the first stage-1 close after a ``clear`` gives
one result 1 to 14 cycles later, that each chain picked exactly the newest report it
took lying less than ``N_L/2`` after ``p_b`` (against a log of 32 reports, deeper than
the history), every stage value within ``+-2048`` and every total within ``+-4096``,
and the input rules above.
