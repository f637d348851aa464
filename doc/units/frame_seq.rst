Frame sequencer
===============

``agc_frame_seq`` starts frames on detector verifications, tracks the fields of a
frame by sample and chip index, loads the derotators, resamplers and slot correlators,
sends the frame descriptor and ends or aborts the frame. It sits in ``agc_front_end``
with the detectors and the CFO estimator. Times up to the boundary are sample indices
of the search path. From the boundary on, field times are chip indices of the
estimation stream (``doc/streams.rst``), which equal sample indices at the boundary.
Both are compared with stream tags by modular difference.

States
------

=========  ================================================================
state      meaning
=========  ================================================================
IDLE       no frame
LSTF       frame started, boundary not found
STF        boundary found, STF running
CEF        descriptor sent, channel estimation field running
DATA       data field running
=========  ================================================================

``frame_active`` is high in every state but IDLE.

Frame start
-----------

A frame starts in IDLE on the cycle a detector reports ``ver_valid``, when ``run``,
``rec_slot_free``, ``term_slot_free`` and ``ce_slot_free`` are all high. If several chains verify in the
same cycle, the lowest-numbered one is the reference and all of them are members. At
the start the sequencer:

- pulses ``frame_reserve``,
- copies ``cfg_active`` into ``frame_cfg``, which holds until the next start,
- gives the frame the next frame number (0 after reset, then counting up by one),
- takes the reference report's ``pk_idx`` as the start index ``s``,
- pulses ``freq_load`` with 0 and ``phase_clear`` to every derotator, and loads a zero
  rate and zero fractional offsets into every resampler.

A verification while ``run`` is high but a slot is missing pulses ``ev_missed_det``
and starts nothing. With ``run`` low a verification is ignored.

With the default vector words the STF of every stream correlates with ``S_L`` at one
phase every 64 chips, well enough for a detector to verify it. After a missed start or
the end of a frame we therefore open a quiet window, in which a verification is
dropped (its chain gets ``drop`` and re-arms) and counts as nothing:

- after a missed start at index ``v``, up to ``v + N_L R_L + R_S N_S + 128``,
- after a frame that ends in LSTF, up to ``s + N_L R_L + R_S N_S + 128``,
- after a frame that ends in STF, CEF or DATA, up to ``T + 64``.

The window closes when the conditioned stream passes its end plus 256 samples, which
covers the report latency. Only verifications whose report index lies inside it are
dropped, and a restart after preemption ignores it.

L-STF
-----

Chains that verify in LSTF join the member mask (det mask). Members hold their lock
(``hold``). A reference report with ``pk_hit`` low marks the lock as lost, and one with
``pk_hit`` high clears the mark. Further reports without the peak leave the mark as it
is. The mark counts for preemption once the period test (``per_valid``) of the period
before the marking report has arrived, and only while no boundary has been seen. The
reference peak also ends after the inverted period, and that period's test arrives
after the next reference report (at ``N_L = 32`` with the report after that), so
without the wait an echo's L-STF peaks (up to 96 chips behind the main path) would
preempt a frame whose boundary is on its way.

The wait is decided by the period number of the test (``per_num``), not by the order of
tests and reports. A preemption candidate a few samples after the locked phase can be
reported in every period between the reference report and the next test, so a wait
that started again at every report would not let it through.

The estimator reports a boundary for every period that passes its test, and the
sequencer takes the first. The test is made on the AC summed over the members and asks
for an inversion of at least a quarter of the mean AC per period
(``units/cfo_sco_est.rst``). A period without the L-STF gives a small AC of random sign
and fails it. No member needs its own peak in the inverted period, because at -5 dB
every member can miss its peak there while the summed AC still shows the inversion.

A member without its peak in the accepted period is treated as in any other period.
Its report still carries the locked phase, so its AC enters the sum, its offset
``off(c)`` is kept and its report goes to the timing regression. ``p_b`` is the
reference chain's report index of the period, with or without the reference peak.
When an accepted boundary arrives (``bnd_valid``, index ``p_b``) the sequencer, in the
next cycle:

- pulses ``freq_load`` with the coarse CFO and ``align_load`` with
  ``align_phase = (p_m + 1) mod 8``, where ``p_m`` is the boundary on the main path
  (see Main path),
- loads slot A of chain ``c`` with ``S_{c+1}`` (word GOLAY_S1 + c, length ``N_S``),
- starts the STF captures,
- fixes ``T = p_m + 1 + R_S N_S``, ``T_data = T + 10 N_C`` (``20 N_C`` when
  ``NUM_STREAMS > 2``) and ``T_end = T_data + 512 N_B + 64``,
- records the main tone of each member chain (its offset ``off(c)``, 0 for others),
  CFO_RANGE from the coarse CFO and CHAIN_MISSING if a chain is not a member.

These loads come at most 32 cycles after the search correlator output the beat that
holds ``p_b``, which the front-end checker asserts. The estimator's SCO follows its CFO
by two cycles, so the coarse SCO is loaded as the resampler rate two cycles after the
other boundary loads, as a staged load (``load_at``) for the chip ``p_m + 513``, 64
beats into the STF. It therefore takes effect exactly there whatever the resampler's
backlog, and the read point is still before that chip when it arrives. The stage-1
fractional timing is loaded into every chain's resampler at once when the regression
unit reports it in the STF, and acts from the read point of that cycle. That point lies
before ``p_b + 369``, so the offset is in force for every stage-2 capture and every
fine-CFO period, which begin after three STF periods (``p_b + 385`` at ``N_S = 128``).
The front-end checker asserts both. A coarse rate that falls in the cycle of the
stage-1 load waits one cycle.

If a period test at period ``R_L + R_X`` or later gives no accepted boundary, the frame
aborts with NO_BOUNDARY. Periods are counted from the start index, so this is
``R_L + R_X + K_V`` periods into the L-STF.

Both exits rest on reports from other units. If the reference chain misses one period's
report, the estimator can pass the next period's test with no coarse angle to wait for
and never send the boundary report, and the test-driven NO_BOUNDARY needs a test at
or after period ``R_L + R_X``. LSTF therefore also ends on the estimation stream. At every start,
including a restart after preemption, the sequencer registers the deadline

.. code-block:: text

   d_L = s + (R_L + R_X) N_L + 512

When an estimation beat in LSTF holds or passes ``d_L``, the frame aborts with
NO_BOUNDARY in the next cycle, whether or not a test has passed. The comparison is
registered to keep ``est_tag`` off the abort decision, which also sets the quiet
window.

The 512 samples are 16 periods at ``N_L = 32`` and 8 at ``N_L = 64``, and they are
counted past the last period test so that no frame with a working detector and
estimator is cut:

- a boundary report comes at most 31 cycles after the search correlator output the
  beat that holds ``p_b`` (the boundary loads follow one cycle later), which is
  ``AGC_CORR_LAT`` (9) cycles after the conditioned stream carried it,
- the estimation stream carries a sample later than the conditioned stream, and a
  frame in LSTF has no gaps because a cycle without ``all_valid`` aborts it,
- so the beat at ``d_L`` comes at least 64 cycles after the conditioned beat of
  ``p_b = s + (R_L + R_X) N_L``, against at most 40 for the boundary report.

A boundary from a test two periods past ``R_L + R_X`` (after missed reports) is still
taken, and a failed test of period ``R_L + R_X`` arrives before the boundary report of
that period would. The watchdog abort sends the same descriptor as any other
NO_BOUNDARY abort and opens the same quiet window.

The model receiver has no watchdog. It makes a test in every period and takes a
boundary only up to period ``R_L + R_X``, so no frame that it can express is still in
LSTF at ``d_L``. The checker ``agc_frame_seq_progress_chk`` asserts that LSTF is left
within two cycles of the estimation beat at ``d_L`` (``a_lstf_deadline``), and the
formal job ``fs_progress`` proves it with every input free.

Main path
---------

A detector can lock on a precursor path, when its scan ends between the precursor and
the main path of the first L-STF period and the precursor has the largest ``P`` it saw
(``units/detector.rst``). That chain verifies first and becomes the reference, while
the other members lock on the main path a few samples later. A precursor inside the
precursor window is part of the channel that the CEF's precursor search is made for
(``units/chan_est.rst``), so the frame must be received, with its CEF and FFT windows
placed from the main path.

At the boundary the sequencer therefore takes ``d``, the largest member offset
``off(c)`` from 2 to ``W_P`` (FRAME2[29:24]), or 0 when no member offset lies there,
and sets the boundary on the main path

.. code-block:: text

   p_m = p_b + d

``p_m`` is the record's BOUNDARY_IDX, and ``T``, the alignment phase and the staged
coarse rate are counted from it. What the estimator and the timing regression take from
the reference report stays with ``p_b``:

- the STF captures lie at each chain's own lock, ``p_b + (k + 1) N_S + off(c)``
  (``units/cfo_sco_est.rst``), so a chain locked on the precursor checks its STF power
  and adds its fine-CFO terms there,
- stage 1 of the timing regression picks each chain's reports by ``p_b``,
- START_IDX and MAIN_TONE keep the locks as they are, so BOUNDARY_IDX lies ``d``
  samples past a whole number of periods after START_IDX.

Every chain's resampler is aligned to ``p_m`` by whole samples and applies only the
chain's own fraction, which the timing regression measures from the chain's own lock.
A chain's MAIN_TONE and FRAC_TIMING therefore refer to the same point, its lock, and the
chain's path reaches the channel estimator at lag ``off(c) - d`` of its own CIRs. This
holds for a precursor lock, for chains whose paths lie a few samples apart and for a
path near half a sample, where neighbouring chains can lock on either side of it
(MAIN_TONE 0 with FRAC_TIMING +0.5 on one chain and MAIN_TONE 1 with -0.5 on another
describe the same timing). The channel estimator takes ``off(c) - d`` from the
descriptor and looks for each chain's main tap there as well as at lag 0
(``units/chan_est.rst``). The alignment stays common because every chain's output beat
must carry the same chip index, and the shared window and slips keep the chains in step.

The limits follow the precursor search. It never flags lag -1, and a member one sample
after the reference sees the same path near half a sample, so that member does not move
the boundary. A lock more than ``W_P`` samples after the reference cannot be a precursor
that the search keeps, and it does not move the boundary either.

``d`` and the lead ``R_S N_S + 1 + d`` of ``T`` are registered in every cycle from the
member mask and offsets of the cycle before, which keeps the compares off the adders of
the field indices. A chain that verifies in the cycle before the boundary report, or
later, joins the member mask but does not move the boundary. The model receiver takes
the offsets of every chain that it counts as a member, which includes a chain that
verifies after the boundary and before the L-STF timeout. The checker
``agc_frame_seq_main_chk`` asserts ``p_m - p_b`` at every boundary load.

In ``slip_grid_boundary`` (large build) chain 3 verifies frame 1 on its -8 dB precursor
at lag -6, one beat before the other chains, and the boundary moves by 6 samples.
``precursor_lock_chain0`` puts the precursor on chain 0 alone, which locks on it in both
builds.

STF
---

When the estimator reports ``fine_valid``, a chain whose STF power check failed makes
the frame abort with STREAM_COUNT, the pass mask going into the STF mask. Otherwise the
total CFO is kept, CFO_RANGE is raised if it is out of range, and the total is loaded
with ``freq_load`` in the cycle after the conditioned stream presents the beat before
the one holding ``T``. That beat therefore runs with the new frequency, up to seven
samples ahead of ``T``. If the estimate is late, it is loaded when it arrives and the
checker flags it.

The fine SCO (two cycles behind ``fine_valid``) and the stage-2 fractional timing are
loaded into the resamplers in the same cycle as the fine CFO, together with
``hold_load``, all staged for the chip ``T``. The resampler's read point then lies at
least two beats before ``T``, so the fine rate, the stage-2 offset and held mode take
effect exactly at the first CEF chip. The hold starts with

.. code-block:: text

   hold_drift = rho_f (L_CEF / 2),    L_CEF = 10 N_C (20 N_C when NUM_STREAMS > 2)

so that the residual delay ``r`` passes zero in the middle of the CEF, where the channel
estimate refers. ``rho_f`` is the fine SCO sign-extended from 16 bits, and the product
is exact in 30 bits. A stage-2 result that arrives after the fine load is not loaded. The
offset in force is the record's FRAC_TIMING. If the fine load itself is late, the
staged loads take effect at the first emit after they arrive, and the checker flags
the frame as it does today.

When the estimation stream reaches the beat at ``T``, the sequencer loads slot A with
the CEF word and slot B with the mate word (length ``N_C``), sends the descriptor
(``fe_ctx_valid``) with error code 0 and enters CEF.

CEF and data
------------

The channel estimator reports each frame's ``n_t`` after the CEF. The front end
passes the start of the FFT windows, ``n_t - M_P`` with the precursor margin ``M_P``
of the channel estimator note, on ``ce_nt_valid`` and ``ce_nt``. The sequencer then
pulses ``grid_load`` with

.. code-block:: text

   grid_chip = T_data + 64 + 1024 + n_t - M_P

the start of block 2's FFT window, so the first slip can come between the windows of
blocks 1 and 2. From the CEF middle to the last chip before it ``|r|`` grows by at most
``(L_CEF / 2 + 1088) |rho|``, which is 0.45 sample for the largest SCO that the 16-bit
field holds (2^-13) and 0.22 sample at 60 ppm, so no slip is due before the grid. The report arrives well before the
resampler reads ``grid_chip - 8``, which the front-end checker asserts. A frame whose
channel estimate fails gets no grid and never slips in held mode.

The state is DATA from the estimation beat at ``T_data``. The frame ends without a
message when the estimation stream reaches ``T_end``, or when ``ce_fail`` arrives in CEF
or DATA (the channel estimator reports NO_CEF itself). ``ce_fail`` in any other state
is ignored.

Fractional timing
-----------------

The front end connects ``agc_timing_regress`` (``units/timing_regress.rst``) as
follows:

==================  ==============================================================
port                source
==================  ==============================================================
``clear``           ``frame_reserve``, the cycle after a frame start
``cfg_w``           TIMING0[15:0] of ``frame_cfg``
``short_lstf``      ``N_L = 32`` of the loaded search vector
``s1_valid``        every chain's ``pk_valid`` in LSTF
``s1_idx``          every chain's ``pk_idx``
``s1_xc3``          ``{pk_xc_next, pk_xc, pk_xc_prev}`` of the chain
``s1_close``        ``est_stf_start``, with the boundary loads
``s1_pb``           ``p_b``
``s2_*``            the CFO and SCO estimator's ``s2_valid``, ``s2_xc3``, ``s2_close``
==================  ==============================================================

Stage 1 must take each chain's reports up to ``p_b + N_L/2`` and none after. The
boundary is accepted only after the reference report of a later STF period (about four
periods late at ``N_L = 32``), so the regression unit takes every L-STF report, divides
after each one and keeps each chain's last eight results. At the close it picks each
chain's result of its newest report lying less than ``N_L/2`` samples (16 or 32) after
``p_b``. The pick uses the accepted boundary, so a sign change that the sequencer
rejects earlier in the L-STF costs no report. A member chain reports in every period,
so by the close it has at most five reports after the picked one at ``N_L = 32`` and
two at ``N_L = 64``, well inside the history. The unit's checker asserts at every
stage-1 result that each chain picked exactly this report.

A stage-1 result (``frac_stage`` low) that arrives in STF is loaded into every chain's
resampler in the next cycle and becomes the frame's FRAC_TIMING. A stage-2 result is
kept and loaded with the fine CFO, as described under STF.

The stage-1 load comes at most 32 cycles after the search correlator output the beat
that holds ``p_b``, like the other boundary loads, and the front-end checker asserts
it for every frame that reaches the STF. Counted from that beat, the close comes with
the boundary loads, no later than cycle 30 since the coarse SCO follows two cycles
later, and the unit answers one cycle after it. A picked report lies less than
``N_L/2`` after ``p_b``, so it leaves the detector at most 15 cycles after the beat,
and the unit answers at most 15 cycles after the report. Either way the load is in
cycle 32 or earlier, which the checker confirms in every top-level case of both builds
(``make test``).

Slips
-----

While a frame is active, every estimation beat of chain 0 with ``m_ins`` or ``m_del``
pulses ``ev_slip`` one cycle later and counts into the frame's insertion or deletion
count (8 bits each, saturating). Every chain slips in the same beats. The record is
written long after the front end has left the frame, so the counts of the last eight
frames are kept in ``slip_table`` (16 bits per frame, ``{deletions, insertions}`` at
``16 (n mod 8)`` for frame number ``n``), which holds its entry while the frame runs.
``agc_top`` copies the entry of the record's frame number into SLIP_INS and SLIP_DEL
when the record is written. A frame cannot start while eight records are reserved, so
an entry is never reused before its record is out.

Descriptor
----------

=============================  ================================================
field                          value
=============================  ================================================
``AGC_REC_FRAME_NUM``          frame number
``AGC_REC_START_IDX``          start index ``s``
``AGC_REC_BOUNDARY_IDX``       ``p_m``, 0 before the boundary
``AGC_REC_ERROR``              0, or the abort code of a frame ending before T
``AGC_REC_WARN``               CFO_RANGE, CHAIN_MISSING, LONG_LSTF
``AGC_REC_DET_MASK``           member chains
``AGC_REC_STF_MASK``           chains that passed the STF check
``AGC_REC_CFO_COARSE``         coarse CFO
``AGC_REC_CFO_FINE``           total CFO (the coarse CFO until the fine step)
``AGC_REC_SCO``                SCO from the latest CFO
``AGC_REC_MAIN_TONE``          ``off(c)`` per chain in the boundary period, 16-bit
``AGC_REC_FRAC_TIMING``        fractional offset in force per chain, 16-bit
``AGC_CTX_DATA_IDX``           ``T_data``
``AGC_CTX_CEF_IDX``            ``T``
``AGC_CTX_MOD``, ``NB``        FRAME0[13:12], FRAME2[12:0] of ``frame_cfg``
``AGC_CTX_LLR_SCALE``, ``KG``  EQ0[7:0], EQ0[11:8]
``AGC_CTX_PHASE_GAIN``         EQ0[15:12]
``AGC_CTX_GI_WORD``            GOLAY_GI word
``AGC_CTX_LARGE_CEF``          1 when ``NUM_STREAMS > 2``
``AGC_CTX_GI_RATIO``           EQ0[31:16]
=============================  ================================================

Slips, ``n_t``, SNR, blocks and missed GIs are zero.
``fe_stf_power`` is valid from ``fine_valid`` to the next frame's STF.

Aborts
------

Every cause is evaluated in every cycle of a frame, in the fields listed below.

============================================  ===============  ====  ====================================
cause                                         fields           code  message
============================================  ===============  ====  ====================================
no accepted boundary by period ``R_L + R_X``  LSTF             1     descriptor with the code
estimation stream at ``d_L``                  LSTF             1     descriptor with the code
failed STF power check at ``fine_valid``      STF              2     descriptor, STF mask from the check
``in_abort`` from any chain                   LSTF, STF        3     descriptor with the code
``in_abort`` from any chain                   CEF              3     ``fe_ce_abort``
``in_abort`` from any chain                   DATA             3     ``fe_data_abort``
a cycle without ``all_valid``                 LSTF, STF        4     descriptor with the code
a cycle without ``all_valid``                 CEF              4     ``fe_ce_abort``
a cycle without ``all_valid``                 DATA             4     ``fe_data_abort``
``eq_gi_abort`` for this frame number         DATA             4     ``fe_data_abort``
accepted preemption candidate                 LSTF, lock lost  6     descriptor with the code
accepted preemption candidate                 CEF              6     ``fe_ce_abort``
accepted preemption candidate                 DATA             6     ``fe_data_abort``
resampler ``overflow`` from any chain         LSTF, STF        7     descriptor with the code
resampler ``overflow`` from any chain         CEF              7     ``fe_ce_abort``
resampler ``overflow`` from any chain         DATA             7     ``fe_data_abort``
``run`` low                                   LSTF, STF        8     descriptor with the code
``run`` low                                   CEF              8     ``fe_ce_abort``
``run`` low                                   DATA             8     ``fe_data_abort``
``ce_fail``                                   CEF, DATA        5     none, the channel estimator sends it
============================================  ===============  ====  ====================================

When several causes meet in one cycle the lowest code wins. ``ce_fail`` in CEF or DATA
takes precedence over all of them, because the channel estimator has already ended the
frame with NO_CEF. In cycle ``t + 1`` the frame is in IDLE, ``frame_active`` is low,
every detector is dropped and the estimator is cleared. A frame that ends in LSTF or
STF sends its only descriptor with the code. A frame that ends in CEF or DATA has
already sent its descriptor with code 0 and sends at most one of ``fe_ce_abort`` and
``fe_data_abort``, with the code on the matching code port. A boundary, a field change
or a normal end in the same cycle as an abort is dropped.

Preemption
----------

A ``pre_valid`` from any chain is accepted in LSTF when the reference lock is lost (as
defined under L-STF), and in CEF and DATA when its index lies at least 64 samples past
``T``. An echo's L-STF peaks end within about 100 samples of ``p_b``, in the STF,
where nothing is accepted. The frame's own STF can correlate with ``S_L`` every 64
chips, so reports from it are never taken. On an
accepted candidate the frame aborts with PREEMPTED and ``ev_preempt`` is pulsed. In the
next cycle (``t + 1``, state IDLE) a new frame starts on that candidate if the slots
are free and ``run`` is high: the start index is ``pre_idx``, the reporting chain is the
reference and the only member, and it is told to ``take`` its candidate. Its first
report follows one period after ``pre_idx``, so the new frame's L-STF continues and its
boundary is found as usual. Without a free slot ``ev_missed_det`` is pulsed instead.

Joined preamble
---------------

A preamble whose main path lies one or two samples before the reference chain's
locked phase, or one after it, raises no preemption candidate and keeps the lock hit
(``units/detector.rst``). The frame goes on with the new L-STF, and we mark it with
the ``LONG_LSTF`` warning, because its locked phase then has its peak in more periods
than one L-STF can give.

The reference reports of a frame are numbered by period from the start index,
``p = (pk_idx - s) / N_L``. One L-STF gives the locked phase its peak up to period
``R_L - K_V``, its inverted period, or one period later when a noise peak just before
the L-STF counted towards the verification. The period test of that period sets the
boundary mark before the third report after it. The sequencer therefore counts, in
LSTF while no boundary has been seen, the consecutive reference reports with
``pk_hit`` in periods ``R_L - K_V + 2`` to ``R_L + R_X``. A report without the peak,
or outside these periods, clears the count, and the third report in a row sets
``LONG_LSTF``. The warning stays set to the end of the frame and is cleared at the
next start.

Nothing else reaches that count:

- A cut L-STF has no peak at the locked phase after the cut. Noise can give a single
  hit there, which is why three reports in a row are needed.
- With the default vector words the STF of every stream correlates with ``S_L`` most
  strongly ten to sixteen samples away from the locked phase. Within a sample of it
  only stream 3 passes the default verify threshold, and only in every second period,
  because the two 64-chip halves of its 128-chip sequence differ there.
- A frame restarted after a preemption has its start index ``K_P`` periods into its
  L-STF, which only moves the window later.

The new L-STF must reach period ``R_L - K_V + 4``, so ``LONG_LSTF`` is set when its
first peak comes four periods or more after that of the old L-STF, and
``K_V + R_X`` must be at least 4 (it is 8 at the reset values). A preamble that joins
earlier is not told from an L-STF cut short.

Reports lie whole periods after ``s``, so the period of a report is taken from bits
15 to 5 of ``pk_idx - s``, which are registered in the cycle after the report. The
count and the warning follow one cycle later. The period test that can end the frame comes after the next report, at
least four cycles later, so the warning is always in the descriptor of its frame.

The bound checker ``agc_frame_seq_long_chk`` follows the reference reports on its own.
It asserts that every reference report in LSTF lies whole periods after ``s``, and
that ``LONG_LSTF`` rises two cycles after the third report of a run and at no other
time.

Detection at -5 dB
------------------

We traced every frame that the small build missed in the 600-frame detection run of
``make measure`` with the earlier boundary rule, which took a negative test only where
a member chain had its peak. The RTL and the model ran on the same stimulus. Every frame
started inside its L-STF, and all nine were lost at the boundary or after it:

- six ended with NO_BOUNDARY, because no member had its peak in the inverted period
  although the AC summed over the members was clearly inverted,
- two took a boundary 22 and 26 periods early, on a negative test in a period where a
  member had its peak, and ended with STREAM_COUNT,
- one took the boundary one sample early and failed the STF check of stream 1.

The model of that rule missed the same nine frames with the same codes, so the rule
itself fell short. The boundary test is now made on the magnitude of the combined AC
(``units/cfo_sco_est.rst``). On the same stimulus the model then finds seven of the
nine, and over 2,000 model frames it takes the right period in 1,996 against 1,965.
The two it still misses (the early boundary 26 periods ahead and the STF failure) were
locked one sample before the peak. These and the other remaining losses go back to the
detector's verification and lock (``units/detector.rst``).

Verification
------------

The front-end testbench (``dv/unit/front_end``) drives ``agc_front_end`` of the small
build with frames from the reference model's transmitter, a -15 dB cross-talk channel
at 40 dB SNR and a 1.5 MHz CFO. ``gen.py`` writes a cycle script per case (ADC beats,
``tvalid`` per chain, ``run``, the two slot flags, ``ce_fail`` and ``eq_gi_abort``) and
the expected messages, taken from the transmit timing. The testbench checks one
descriptor per started frame, at most one abort message in the right port, the
boundary, CEF and data indices, the masks, the CFO within 50 units, ``frame_active``
at the end, ``ev_missed_det`` and ``ev_preempt``, and ``est_tag mod 8 = (p_m + 1) mod 8``
from 512 samples after the boundary to the end of the frame. It also fails on a fine CFO
result of the estimator between a clear and the next STF start. Before the cases, a
reset of 3 cycles with every ``tvalid`` high must give no ``ev_dropped_cycle``, and one
cycle with a chain not valid after it exactly one. No case joins a preamble
at the locked phase, so ``LONG_LSTF`` must stay clear in every descriptor, which
``no_boundary`` and ``no_boundary_lstf32`` test with an STF that runs on into the lock.

The bound checker asserts that no bit of a descriptor is unknown while
``fe_ctx_valid`` is high. The unit test runs four-state, but registers without a reset
keep their contents from one case to the next, so only the first case starts from
unknown values. That case is ``preempt_lstf_near``, which covers a frame started after
power-up, its PREEMPTED descriptor and the restarted frame up to its CEF descriptor.
The top-level tests start the design two-state from a random state and cannot show
unknown bits.

======================  ============================================================
case                    stimulus and expected result
======================  ============================================================
clean                   one frame, code 0, exact indices
no_boundary             the last L-STF period not inverted, NO_BOUNDARY descriptor
stream_count            stream 2 absent in the STF, STREAM_COUNT, STF mask 01
input                   saturated burst in block 2, ``fe_data_abort`` INPUT
truncated_gap           chain 2 invalid for one cycle in the CEF, ``fe_ce_abort``
                        TRUNCATED
truncated_gi            ``eq_gi_abort`` for frame 5 (ignored), then for frame 0 in the
                        data, ``fe_data_abort`` TRUNCATED
stopped                 ``run`` low in the STF, STOPPED descriptor
ce_fail                 ``ce_fail`` in the CEF, no abort message
preempt_data            a second frame in block 3, ``fe_data_abort`` PREEMPTED, then
                        the second frame with exact indices
preempt_lstf            the first L-STF stops after 14 periods and a frame starts 37
                        chips later, PREEMPTED descriptor, then the restarted frame
preempt_lstf_near       the first L-STF stops after 10 periods and a frame starts 199
                        chips later, 7 chips after the locked phase, PREEMPTED
                        descriptor, then the restarted frame (run first)
preempt_lstf_overlap    as ``preempt_lstf_near`` with the second frame starting 199
                        chips into the first L-STF
restart_stopped         as ``preempt_lstf_near``, then ``run`` low in the restarted
                        frame's L-STF, STOPPED descriptor of the restarted frame
missed                  ``rec_slot_free`` low, one ``ev_missed_det``, no frame
missed_queue            ``ce_slot_free`` low, one ``ev_missed_det``, no frame
two_causes              a gap and ``run`` low in one STF cycle, TRUNCATED descriptor
ce_fail_stopped         ``ce_fail`` and ``run`` low in one CEF cycle, no abort message
boundary_without_peak   a quadrature sequence orthogonal to ``S_L`` added to the
                        inverted period raises its power tenfold, so no chain has its
                        peak there, code 0, exact indices
preempt_lstf_late2      as ``preempt_lstf_near`` with the second frame starting 130
                        chips after the cut, its main path two chips after the locked
                        phase, PREEMPTED descriptor, then the restarted frame with
                        exact indices
dropout_fine            ``R_L = 16``, chain 2 silent for 80 beats from STF chip 1136,
                        so the dropout ends the frame 3 cycles after the fine step's
                        CORDIC launch, INPUT descriptor and no fine result after the
                        clear
======================  ============================================================

Other events
------------

``ev_dropped_cycle`` is pulsed one cycle after every cycle in which ``s_axis_adc_tready``
is high and a chain is not valid (``cycle_dropped`` from the front end), including the
one that ends a frame with ``TRUNCATED``. The last reset cycle, with ``tready`` still
low, is not counted. ``ev_missed_det`` is pulsed one cycle after a missed start.

Reset
-----

Reset returns the sequencer to IDLE with frame number 0, clears every mask, flag and
pending restart, clears the estimator and sends no message. A frame in progress is
lost without a descriptor or record. ``s_axis_adc_tready`` is low during reset and high
from the first cycle after it, and the search correlators are loaded with ``S_L`` in
that cycle.

No quiet window is open after a reset, because the sequencer no longer knows where the
lost frame lay. What is left of its preamble is searched like any other input:

- an L-STF that goes on is verified again and starts a frame, whose start index, sums
  and coarse CFO cover only the periods after the reset,
- an STF that goes on can be verified through its correlation with ``S_L`` (see Frame
  start). The frame started there is an ordinary frame. It usually ends with
  NO_BOUNDARY or STREAM_COUNT and sends its descriptor, so its record and terminator
  beat come out ahead of the next frame's.

Search vector reload
--------------------

The front end keeps the ``S_L`` word and length that the search correlators hold. When
``cfg_active`` differs, the new vector is loaded in a cycle where no detector is busy
and no chain is held, and the detectors are flushed at the same time.
