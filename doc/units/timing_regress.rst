Timing regression
=================

``agc_timing_regress`` finds the fractional timing of every chain from the Golay
correlation around its main tone. It follows the two-stage quadratic regression of the
first reference document (Section III-B, eqs. 9 to 19, and Section IV-C) in the
three-point form of eqs. 18 and 19. Stage 1 runs on the search correlator's ``XA``
over the L-STF periods, and stage 2 on slot A over the STF, after the derotator and
resampler have applied the stage-1 result. Each chain has its own datapath and
divider, so both builds have the same latency.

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
steering a sampling point. The division is done once, when ``s1_close`` arrives at
the boundary, and gives the stage-1 value ``F1``.

The derotator and resampler apply ``F1`` from the STF on, which is the one step of
eq. 9 that moves the sampling point. Stage 2 then measures the residual on slot A
over STF periods 4 to ``R_S - 3``, with the same filters and the correlation length
``N_S``. At ``s2_close`` its value ``F2`` is added to ``F1``:

.. code-block:: text

   after stage 1:  frac = F1
   after stage 2:  frac = F1 + F2

``frac`` is always the total to apply relative to the integer main tone.

Division
--------

When a stage closes, each chain divides its own ``Pf`` by ``2 Qf``:

.. code-block:: text

   Qf <= 0:           F = 0                        no peak (flat, convex or no report)
   |Pf| >= Qf:        F = 2048 with the sign of Pf  vertex at or beyond half a sample
   otherwise:
     h  = position of the highest set bit of Qf
     s  = h - 19
     p  = |Pf| >> s,  q = Qf >> s                   (left shifts by -s when s < 0)
     u  = floor(p 2^12 / q)                         0 .. 4096, restoring division
     F  = ((u + 1) >> 1) with the sign of Pf        2^-12 sample, 0 .. 2048

``q`` lies in ``[2^19, 2^20)``, so the quotient keeps at least 19 significant bits
before rounding. The division is an exact 13-step restoring division on these 20-bit
values, and no divide operator is used. A peak exactly half a sample late gives
``yh[0] = yh[1]``, so ``|P| = Q`` and ``F = 2048``.

Each stage value lies in ``[-2048, 2048]`` (half a sample), and the total in
``[-4096, 4096]``. An out-of-range fit gives these results:

- a curvature of the wrong sign or zero (``Qf <= 0``), as from a flat peak, a chain
  with no signal or a stage closed without any report, gives 0 for that stage;
- a vertex at or beyond half a sample gives ``+-2048`` for that stage;
- a stage-2 close without a stage-1 close since ``clear`` adds ``F2`` to 0.

Formats
-------

================  ======================  ==========================================
value             format                  note
================  ======================  ==========================================
``I[k], Q[k]``    signed 18 bits          ``XA`` parts, stage 2 from slot A ``>> 1``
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
close in cycle ``t`` reads the states in cycle ``t + 7``, so it includes every report
up to and including its own cycle, and ``frac_valid`` is high in cycle ``t + 17``.
Both stages have this latency, well inside the 24 cycles that the load deadlines
allow.

Reports of one chain and stage must be at least four cycles apart, which the one
report per period of the front end always gives. ``s1_valid`` and ``s2_valid`` of one
chain must not be high in the same cycle, and neither may ``s1_close`` and
``s2_close``. If they are, stage 2 is taken and the stage-1 input is dropped.

``clear`` zeroes every filter state, ``F1`` and ``frac``, marks every stage as not
yet reported, and cancels a close still in the pipeline, so a preempted frame's
result never reaches the next frame.

Ports
-----

==================  ============  ====  ==================================================
port                width         dir   meaning
==================  ============  ====  ==================================================
``clear``           1             in    frame start, filters and results to zero
``cfg_w``           16            in    ``W1`` [7:0] and ``W2`` [15:8], UQ0.8
``s1_valid``        NC            in    stage-1 report of chain ``c``
``s1_xc3``          108 NC        in    chain ``c`` at ``[108c+107:108c]``:
                                        ``{XA[n+1], XA[n], XA[n-1]}``, each ``{Q, I}``
                                        of 18 bits
``s1_close``        1             in    boundary found, divide stage 1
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
is ``W1 = W2 = 0.75`` (``0xC0C0``). ``dv/model/regress_weights.py`` runs the model on
a single-path channel with a delay drawn uniformly from half a sample either side, 26
L-STF reports and 8 STF reports, and prints the RMS error of stage 1 and of the total
for equal weights from 0 to 0.97.

Verification
------------

The model is ``dv/model/agc_regress.py``. The unit test ``dv/unit/timing_regress``
runs vectors from ``gen.py``, which drives the model report by report, and compares
every ``frac_valid`` with it exactly, in both builds. The cases are:

- a peak exactly half a sample late and half a sample early, in both stages;
- peaks at the ends of the fit range and beyond it, which must clamp;
- a flat peak, a convex fit and a stage closed without reports, which give 0;
- a report in the same cycle as its close;
- a ``clear`` with a close in the pipeline;
- random frames of both stages with random weights and chain offsets.

The checker ``agc_timing_regress_chk`` is bound in the test. It asserts exactly one
``frac_valid`` 17 cycles after every close that no ``clear`` cancelled, none
otherwise, every stage value within ``+-2048`` and every total within ``+-4096``, and
the input rules above.
