Detector
========

There is one detector per chain. It sits on the chain's search correlator, which is
loaded with ``S_L`` (``N_L = 2^K_L`` chips) and runs in every cycle, in and out of
frames. The detector finds L-STF candidates with the power-normalized Golay
correlation of eqs. 5 to 8 of the first reference document, verifies that the peak
recurs every ``N_L`` samples, and then reports the locked peak once per period to the
sequencer and the CFO estimator. Eight samples are handled per cycle and nothing is
divided.

``N_L`` is 64 or 32. The front end sets ``short_lstf`` when the search correlator holds
a vector of 32 chips, so the period changes only with a correlator load, which flushes
the detector.

Detection metric
----------------

For sample ``n`` the correlator gives ``XA[n]`` (``{Q, I}``, exact) and the input
sample ``r[n]``. The detector takes I and Q of ``XA`` saturated to 18 bits, which is
exact for 12-bit input and ``N_L <= 64``, and forms

.. code-block:: text

   M[n]    = XA_I[n]^2 + XA_Q[n]^2
   P[n]    = M[n] + M[n-1]                       (numerator of eq. 5)
   P'[n]   = P[n] at N_L = 64,  2 P[n] at N_L = 32
   E[b]    = sum over the 8 samples of beat b of r_I^2 + r_Q^2
   W[b]    = E[b] + E[b-1] + ... + E[b-7]         (64-sample power)
   S[b]    = sum of P[n] over the same 64 samples

Beat ``b`` holds samples ``8b`` to ``8b+7``. All eight lanes of a beat share ``W[b]``
and ``S[b]``, so a lane's power window is the 64 samples ending with its beat rather
than with the sample itself. We accept the offset of up to seven samples to avoid
eight multipliers per threshold. The thresholds are UQ12.4 register values, and each
comparison is exact integer arithmetic:

.. code-block:: text

   low[n]  = P'[n] * 1024 > DET0[15:0]  * W[b]    (eq. 6, low threshold)
   ver[n]  = P'[n] * 1024 > DET0[31:16] * W[b]    (verify threshold)
   ptm[n]  = P[n] * 1024 > DET1[31:16] * S[b]     (peak-to-mean floor)
   peak[n] = ver[n] and ptm[n]

``P * 1024 > th * W`` is ``P-NGC > th / 16`` with P-NGC of eq. 5, and
``P * 1024 > floor * S`` is ``P / mean(P) > floor / 16``. A constant tone has a
peak-to-mean ratio near 1, so it never gives ``peak``.

The correlation of noise has a power of ``N_L`` times the input power, so ``P`` of
noise halves at ``N_L = 32``. Doubling it there gives noise the same metric at both
lengths, and the default thresholds keep their false-start rate. The windows ``W`` and
``S`` stay at 64 samples, which is two whole periods at ``N_L = 32`` and gives the same
mean.

Recurrence counters
-------------------

A counter ``C[phi]`` (6 bits, saturating at 63) is kept for each phase
``phi = n mod N_L``. There are 64 counters, and at ``N_L = 32`` only the lower 32 are
used. With ``hit[n] = peak[n-1] or peak[n] or peak[n+1]``, the counter of
``n mod N_L`` is updated once per period when sample ``n`` is processed:

.. code-block:: text

   C[n mod N_L] = hit[n] ? min(C + 1, 63) : 0

``C[n mod N_L]`` is then the number of consecutive periods, ending at ``n``, in which a
peak was found within one sample of ``n``. The counters run without a break, whatever
the detector state, so a preamble that starts while another candidate is being checked
is counted from its first period.

Single low-threshold crossings are common on noise (about one sample in ten at the
default threshold), so a candidate that never recurred is released without a count.

Candidate search
----------------

The detector has four states.

=========  ================================================================
state      behaviour
=========  ================================================================
SEARCH     waits for the first sample with ``low`` (``n_c``, eq. 6)
SCAN       keeps the largest ``P`` among samples with ``low`` from the crossing
           beat to the end of the ``N_L / 8``-th beat after it (``N_L + 1``
           to ``N_L + 8`` samples, eq. 7), giving ``n_f``
CAND       candidate main tone ``n_m``, checked once per period
LOCK       verified, reports the peak at ``n_m + N_L l`` every period
=========  ================================================================

At the end of the scan the main tone is ``n_m = n_f - 1`` if ``M[n_f - 1] > M[n_f]``
and ``n_m = n_f`` otherwise (eq. 8). The candidate is held as its phase
``n_m mod N_L``.

In CAND, every update of the candidate's counter is a check:

- at the candidate's first check, a counter below ``K_V + 1`` that is 1, or 2 with ``M``
  of ``n_m - 1`` or ``n_m + 1`` larger than ``M[n_m]``, starts the scan again from the
  checking beat. The
  new candidate is the largest ``P`` of that scan, and it is not scanned again. A count
  of 1 means that no peak was found near the candidate in its own period, and a count of
  2 with a larger neighbour means that a noise peak one period before the L-STF was
  followed by the first L-STF peak one sample away. Either way the candidate was set on
  noise next to the L-STF, and it can lie one sample from the peak or, at a CFO near the
  coarse ambiguity limit, on a sidelobe four samples before it that recurs above the
  verify threshold. A re-arm after a failed check counts as a new candidate;
- otherwise, if the counter is at least ``K_V + 1`` (``K_V`` = DET1[3:0]), the candidate is
  verified, which means the main tone and ``K_V`` recurrences, and the state is LOCK;
- if the counter is 0, the candidate fails and the detector re-arms on the best peak of
  the current period, which is the largest ``P`` with ``low`` in the ``N_L / 8`` beats
  ending with the failing check's beat. ``ev_false_start`` is pulsed if the candidate had
  recurred at least once (a check saw a counter of 2 or more). The eq. 8
  choice is applied to it and it becomes the new candidate, whose counter already
  holds every period it has recurred. If no sample of those beats had ``low``,
  the state is SEARCH.

Because the re-armed candidate lies in the period ending with the check, its next
update comes in a later beat and no check is lost. A candidate is moved only by a
failed check or at a first check with a count of at most 2, so a one-sample step of
the peak later in the L-STF leaves its phase as it was. The scan spans more than a
period, so a candidate taken on the first L-STF peak is often first checked two periods
after it, with a count of 3, and a step after the second period is kept as well.

A scan that starts on noise just before the L-STF can end between a precursor path and
the main path of the first L-STF period. The precursor is then the largest ``P`` of the
scan, and because it recurs in every period the candidate verifies there, ahead of the
chains that locked on the main path. The sequencer then takes the frame's boundary from
the main path (``units/frame_seq.rst``), so the lock is kept as it is.

Locked state and reports
------------------------

In LOCK the detector reports the locked phase once per period, on the update of its
counter, with ``pk_valid``, the sample index ``pk_idx``, ``pk_xc`` (``XA`` at that
sample, 18-bit I and Q), ``pk_xc_prev`` and ``pk_xc_next`` (``XA`` at ``pk_idx - 1``
and ``pk_idx + 1``, same format) and ``pk_hit`` (the counter is not 0). The three
samples feed the timing regression. A report on lane 0 or 7 takes its neighbour from
the previous or the next beat, which the decided stage already holds. The report of the
verifying check carries ``ver_valid`` as well, and ``pk_idx`` of that report is the
start index of a frame started on it.

While ``hold`` is high (the chain belongs to a frame that has not found its boundary)
the detector stays in LOCK whatever the peak does. Without ``hold`` it returns to
SEARCH on the first report with ``pk_hit`` low. ``drop`` returns it to SEARCH at
once.

Preemption candidates
---------------------

Whenever a counter is updated to a value of at least ``K_P`` (DET1[9:4], 0 turns this
off) the detector pulses ``pre_valid``, so a recurring peak is reported once per period.
The first such lane of the beat wins. A peak raises the counters of up to five
consecutive samples, because ``P`` and ``hit`` each widen it, and these can straddle a
beat. A counter that reaches ``K_P`` at most four samples after the previous beat's
report is therefore taken as the same peak and not reported. Otherwise its own
``pre_idx`` could overwrite the pending candidate between the report and ``take``,
and the new frame would lock up to two samples late. While the detector is in LOCK
with ``hold`` high, the locked phase and the three phases on either side are excluded,
because ``P`` and ``hit`` spread a peak over that range. ``take`` moves the detector to
LOCK on the pending candidate, and its first report comes one period after
``pre_idx``. The sequencer decides whether a ``pre_valid`` preempts the frame.

``pre_idx`` is the sample among ``n - 3`` to ``n + 2`` with the largest ``M``, in every
state, where ``n`` is the sample of the reporting counter, and it is kept as the
pending preemption candidate. A tie goes to the sample nearest ``n``, and between two
equally near samples to the earlier one, so the order is ``n``, ``n - 1``, ``n + 1``,
``n - 2``, ``n + 2``, ``n - 3``.

The window follows from the spread of one path. A path at ``p`` with a fractional
delay has a large ``M`` at ``p`` and, unless it lies close to the sample, a smaller one
at ``p - 1`` or ``p + 1``. Its flags (``P`` over the verify threshold) then lie at
``p - 1`` to ``p + 1`` for a path before the sample and at ``p`` to ``p + 2`` for a path
after it, and the counters that count the peak lie one sample further out on either
side, from ``p - 2`` to ``p + 2`` or from ``p - 1`` to ``p + 3``. Any of these five can
reach ``K_P`` first, because a single hit in an earlier period advances it. The first
period of a new L-STF is such a period, because its metric pairs the new preamble with
the signal before it. ``n`` therefore lies between ``p - 2`` and ``p + 3``, and ``p``
between ``n - 3`` and ``n + 2``. A narrower window misses the main path at one edge of
the spread, and the new frame locks a sample or two beside it. Under ``hold`` the
same window applies to the counters past the exclusion. A lead of one period moves
the candidate and the new frame's start one period earlier, on the same phase.

The exclusion costs a preamble that arrives during an L-STF with its main path one or
two samples before the locked phase or one after it. Such a preamble raises only
excluded counters, so it gives no ``pre_valid``, and its peaks are hits of the locked
phase, so the frame goes on with the new L-STF as if it were its own. The new preamble
starts no frame and ``PREEMPT`` does not count it. The sequencer sets the ``LONG_LSTF``
warning when the locked phase goes on hitting past what one L-STF gives
(``units/frame_seq.rst``), which shows the joined preamble in the frame's record.

The boundary test then sees the new L-STF only at the locked phase, off its main path,
while the running sum still holds the periods of the old L-STF taken on its main path.
The new inverted period is accepted exactly when its AC meets the test of
``units/cfo_sco_est.rst``, a quarter of the mean AC per period against the sum, as in
any frame:

- If the test fails, the frame ends with NO_BOUNDARY at period ``R_L + R_X``. Its
  record differs from that of an L-STF cut short by ``LONG_LSTF``, which is set when
  the new L-STF starts at least four periods after the old one. This is the usual
  outcome,
  because ``XA`` one or two samples off the main path is a sidelobe. In
  ``preempt_near_lock`` the new AC along the sum is 3 % (small build) and 5 % (large
  build) of the mean, against the 25 % needed.
- If the test passes, which needs the locked phase to carry a large part of the new
  peak (a fractional delay or an echo there), the boundary is taken at the locked
  phase. The STF captures then lie off the new main path, and a chain whose STF check
  fails ends the frame with STREAM_COUNT. A frame that passes every STF check goes on
  to the CEF like any other. When the new preamble starts more than ``K_V`` periods
  after the old one, ``BOUNDARY_IDX`` lies more than ``R_L N_L`` samples after
  ``START_IDX``, which one L-STF cannot give.

A preamble that starts ``K_V + R_X`` periods or more after the old one is still going
on when the frame ends with NO_BOUNDARY, whatever its AC.

After a NO_BOUNDARY end the sequencer's quiet window is counted from the old
``START_IDX`` (``units/frame_seq.rst``). It ends ``K_V N_L + 128`` samples after the
old preamble's own STF would have, and the new STF ends later than that by the time
the new preamble started after the old one. When that time is longer than
``K_V N_L + 128`` samples, the last STF periods lie past the window, and a chain can verify there on the STF's correlation
with ``S_L``. In ``preempt_near_lock`` the new STF ends 64 samples past the window.
In the small build chain 0 starts a frame at 5543 there, which ends with STREAM_COUNT
at boundary 5735, and in the large build no chain verifies.

We keep the exclusion, because without it every frame would report its own peak as a
candidate.

Flush and settling
------------------

``flush`` (after a new ``S_L`` is loaded into the search correlator) and reset clear
the counters, the power and ``P`` windows and the state. For the next 24 input beats
``low`` and ``peak`` are forced low, which covers the correlator refill of at most 64
samples and the 64-sample windows. A flush during LOCK drops the lock without a report.

Timing
------

Only beats with the correlator's ``m_valid`` are processed. The correlator output is
registered at the input, so the squares get a whole cycle. A beat is decided when the
following beat has reached the comparators, because ``hit`` needs ``peak[n+1]``. With
no gaps, a report (``pk_valid``, ``ver_valid``, ``pre_valid``) comes out 11 cycles after
the correlator presented the beat that holds its sample. ``pwr`` is ``W[b]`` of the
newest beat, 4 cycles after the correlator presented it.

Ports
-----

==================  =====  ==================================================
port                width  meaning
==================  =====  ==================================================
``cfg_low_th``      16     DET0[15:0]
``cfg_ver_th``      16     DET0[31:16]
``cfg_ptm_floor``   16     DET1[31:16]
``cfg_kv``          4      DET1[3:0]
``cfg_kp``          6      DET1[9:4]
``short_lstf``      1      ``N_L = 32``, from the search correlator load
``flush``           1      restart after a search correlator load
``c_*``             -      search correlator output (valid, tag, xc, data)
``hold``            1      stay in LOCK
``drop``            1      back to SEARCH
``take``            1      lock on the pending preemption candidate
``busy``            1      state is not SEARCH
``locked``          1      state is LOCK
``pwr``             30     ``W[b]`` of the newest beat
``ver_valid``       1      verification (with a report)
``pk_valid``        1      report of the locked phase
``pk_idx``          32     sample index of the report
``pk_xc``           36     ``{Q, I}`` of ``XA``, 18 bits each
``pk_xc_prev``      36     ``XA`` at ``pk_idx - 1``, same format
``pk_xc_next``      36     ``XA`` at ``pk_idx + 1``, same format
``pk_hit``          1      the counter of the report is not 0
``pre_valid``       1      a counter of at least ``K_P`` was updated
``pre_idx``         32     preemption candidate
``ev_false_start``  1      a candidate that had recurred failed
==================  =====  ==================================================

Thresholds
----------

The defaults are a low threshold of 256 and a verify threshold of 512 (P-NGC), a
peak-to-mean floor of 4 (DET1 = ``0x0040_0104``), ``K_V = 4`` and ``K_P = 16``. On
noise only ``P'`` over its mean power is about 128 at both lengths, so the low
threshold crosses often and the verify threshold rarely. A clean L-STF gives about
4096 at ``N_L = 64`` and 2048 at ``N_L = 32``. An L-STF at -5 dB gives about 1000 at
``N_L = 64``, and one at 0 dB about the same at ``N_L = 32``. At -5 dB the
peak-to-mean ratio of a period is about 8, so a floor of 8 misses frames and the
default is 4. A constant tone gives at most 128 at both lengths (``2 N_L`` before the
doubling, because the Golay pair is flat in sum), which is below the verify threshold.

Detection rate
--------------

``make measure`` counts detection at -5 dB on 2,000 QPSK frames per build, with the CFO
drawn within +-9 MHz, a delay of up to seven samples and the sparse channel of the
top-level cases. A frame counts for a stream when its record carries the boundary
within two samples and the stream's STF bit.

On the release RTL (tree b9c83aa) ``make measure`` gave 99.40 % on the worst stream of
the small build (95 % bound 99.03 %), with 12 frames missed on some stream, and
99.80 % in the large build (99.54 %), with 9. The causes below were traced on an
earlier tree, and the frames of the release run were not traced again. There the small
build missed 13 frames, and each goes back to the verification or the lock:

- 5 frames never start. The L-STF metric at -5 dB is about 1000 against a verify
  threshold of 512, so single periods fall below it, and neither chain saw ``K_V + 1``
  consecutive peaks within the L-STF.
- 7 frames are locked one or two samples beside the L-STF peak. A candidate there
  recurs through ``hit`` of the neighbouring peak and keeps its phase, because a
  candidate moves only on a failed check or a first check. Its AC is mostly noise, so
  four of these frames take a boundary 21 to 27 periods early, and three take it one or
  two samples off, where an STF capture misses the peak.
- 1 frame verifies in the last L-STF period, before the boundary test has a sum, and a
  later STF period is taken.

In the large build every frame starts and takes its boundary within two samples, and
10 frames fail the STF check of one stream. Six of them have the boundary one or two
samples off, as in the second group above. In the other four the failing chain's own
offset was not traced.

Run on the same stimulus, the model misses 14 of the small build's 2,000 frames, 11 of
them the RTL's own. In four of the five frames that only one of the two misses, that one
locked a sample or two beside the peak and the other on it. In the fifth the model took
the right boundary and failed the STF check of stream 0. In that run the model
searched the raw ADC samples and the RTL the DC-corrected ones, which can change the
candidates taken on noise before a frame. The model now searches the conditioner's
output too, and the comparison was not repeated. Which candidate set each off-peak lock was not traced. Moving the
lock to the largest of the three reported samples over a few periods would address the
second group. It is not built.

At ``N_L = 32`` the model reaches 61.5 % per stream at -5 dB and 100 % at -2 dB
(small build, 200 frames at each SNR, CFO within +-9 MHz, counted as above with the
whole model receiver, ``dv/model/agc_stats.py --what detect --lstf32``). At -5 dB a
single chain verifies only 31 to 42 % of the frames there. The 99 % target applies to
the default L-STF.

Verification
------------

The unit test (``dv/unit/detector``) runs the search correlator and the detector on
vectors from ``gen.py``. It checks that noise and a constant tone give no verification
and no preemption report, that a candidate made by a noise spike is released and a
preamble starting 40 samples after the spike verifies at its first peak plus
``N_L K_V``, that a one-sample step in the L-STF still verifies at the same index, and
that an L-STF at -5 dB verifies on a recurrence of its first peak within one sample.
Two more L-STF cases put the locked peak on lane 0 and on lane 7 of a beat. In
another, one period of ``S_L`` that ends three chips into the L-STF gives the counters
two to five samples after its phase one hit ahead, so the counter two samples after
the peak reaches ``K_P`` first, a period before the others. Every preemption candidate
must lie on the peak's phase, and the first at the peak ``K_P - 2`` periods after the
first one. Two cases give the L-STF a path 0.375 sample before and after a sample
``p`` and add one weak period of ``S_L`` a period early, which puts a single hit on the
counter at ``p - 2`` and at ``p + 3``, respectively. That edge counter reaches ``K_P``
first, and every candidate must be ``p`` (the larger ``M`` of the saturated ``XA``). At
``N_L = 32`` the test repeats the noise, spike, one-sample step and weak L-STF cases,
the last at 0 dB. On every report the testbench compares ``pk_xc``, ``pk_xc_prev`` and
``pk_xc_next`` with the saturated ``XA`` that ``gen.py`` computes from the same input
samples, and a case that verifies must give at least 20 reports.
