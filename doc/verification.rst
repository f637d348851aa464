Verification
============

The receiver is checked against a transaction-level reference model written in Python
(NumPy and SciPy) from the specification documents, without reading the RTL. The model
builds frames, passes them through the team's own sparse MIMO channel and a 10-bit ADC,
and writes one case folder per test (see the case file note). The top-level testbench
replays the ADC beats and register writes and compares the LLR beats and status records
with the folder's expectations. A double-precision receiver of the same algorithms
decodes every generated stimulus as well, so each case is checked for consistency
before it reaches the simulator, and it gives the reference BER for the
implementation-loss tests.

Model
-----

=======================  ==============================================================
file                     content
=======================  ==============================================================
``agc_golay.py``         Golay pair from a vector word, correlation, CEF fields, and
                         the CEF combination ``C(tau)`` of the frame format note
``agc_config.py``        configuration words, defaults read from
                         ``rtl/agc_cfg_defaults.vh``, field decoding, register map
``agc_tx.py``            frame builder for both builds, Gray mapping
``agc_channel.py``       sparse MIMO channel, fractional timing, CFO, SCO, AWGN, ADC
``agc_rx.py``            double-precision receiver (detection to LLRs)
``gen_case.py``          case folders for the testbench
``agc_impair.py``        tones, gain steps, input conditioner (clips, dropouts, windowed
                         power and gain requests, beat-exact)
``agc_random.py``        random case draws from a seed
``agc_measure.py``       detection and false starts measured on the RTL
``agc_loss.py``          implementation loss, RTL against the model, 16-QAM and 64-QAM
``drift_floor.py``       channel error after a sampling drift, and the pulse's tails
``selftest_drift.py``    band-edge tracker checks on the model
``start_phase.py``       fit of the tracker's starting-phase correction
``agc_stats.py``         BER curves, detection rate and false starts at model level
``selftest.py``          the model's own invariants
=======================  ==============================================================

Case definitions (names, seeds, channel and frame parameters, builds) are kept in
``dv/tests/cases/cases.json``. Generated folders go to ``build/`` at test time only.
A case is generated with

.. code-block:: text

   python3 dv/model/gen_case.py --case clean_qam16 --build small --out build/small/tests/clean_qam16

and the self-test runs with ``python3 dv/model/selftest.py``.

Stimulus
--------

Every stream sends the frame of the frame format note with its own random bits. The
channel has, per chain and stream, a main tap and a few echoes between 4 and 40 chips
after it (-24 to -12 dB), and an optional precursor. The diagonal CIR has unit energy
and the cross CIRs are 15 dB below, because the analog combiner has already separated
the streams. The SNR is the diagonal energy over the noise variance per sample. The
ADC is scaled so that the rms of signal plus noise is a quarter of full scale, and it
rounds and clips to 10 bits.

The carrier offset rotates the received samples. The sampling-clock offset is tied to
it through the carrier implied by ``SCO_K`` (eq. 23), and the time base is anchored on
the boundary chip of each frame so that the boundary index is an exact integer.
Every chain is rendered at continuous time through the raised-cosine pulse of the frame
format note (``beta = 0.2``), at the sampling instants that the fractional offset and
the SCO give. A case or frame can ask for the older full-band windowed sinc with
``"pulse": "full_band"``. By default every chain gets a fractional delay drawn within a
quarter of a sample. Cases that write ``SCO_K = 0`` have no SCO, and cases that write
``frac`` fix the delay, each with the reason in its ``note``.

The model's receiver corrects timing as the specification says: the two-stage
regression gives each chain's fractional offset, and the frame is resampled with the
same prefilter and cubic B-spline at the SCO that the register formula gives. The
stage-1 offset acts from the boundary (the RTL loads it within the first STF periods,
which nothing captures), the coarse SCO from chip ``p_b + 513``, and the fine SCO and
the stage-2 offset from the first CEF chip. From there the interpolator phase is held, a
chip is inserted or deleted at a block window boundary (from block 2 on) once the
residual delay reaches half a sample, and each block's equalized bins are rotated by
its residual delay before the inverse transform. The samples are derotated before they
are interpolated, as the NCO runs ahead of the Farrow stage.

The RTL builds the band-edge tracker (``units/tracker.rst``) with its starting phase
and per-block band-edge weights, but not its decision-directed phase update, and it
does not align the large build's two CEF copies (``units/chan_est.rst``). Both are
options of the model receiver. The case writer runs it as the RTL is built
(``BUILT_RECEIVER`` in ``gen_case.py``: tracking with a step of zero, no copy
alignment), so every case's expectations follow the RTL, and so does the model BER that
``ber_qam16``, ``ber_qam64`` and ``ber_qam64_drift`` compare with. The model-only figures
take the full specification (``SPECIFIED_RECEIVER``): the floor tables, the model side
of the loss measurement, ``selftest_drift`` and the table of the tracker note. Cases
that decode only with the missing steps are known issues. They are the large build's
16-QAM and 64-QAM drift cases. Cases rendered with the full-band pulse load an all-zero
fold-ratio table, which turns the band-edge correction off in the model and the RTL.

A 64-QAM block in which a chain's sampling phase (``psi_c + d_b`` of the tracker note)
lies within 0.05 sample of half a sample can make bit errors at any SNR, because of
the folded null of the pulse. With the chain phase known exactly, the model's 64-QAM
errors at 40 dB stayed within 0.03 sample of it. With the tracked phase, a few blocks of
the large build and of the 4096-block cases have errors 0.05 to 0.105 sample from it,
which the band leaves out (known issues). Cases with exact bits in which the model
makes bit errors, and cases with ``"exact": "floor"`` in which it makes bit errors or
meets such a block, are compared block by block (below).

The model is floating point and does not follow the RTL's integer rules bit for bit:

- its read positions advance by exactly one sample per chip from the held phase, and
  the free-mode ones by ``1 - rho`` per chip, where the RTL steps the phase once per beat
  (an error of at most ``7 rho``, 4.2e-4 sample at 60 ppm),
- it decides a slip on the residual delay at the last chip before a grid point, where
  the RTL takes the slip beat's residual less one beat step, which belongs to a chip up
  to eight chips later (4.8e-4 sample at 60 ppm),
- it rotates a block by its exact residual delay, where the RTL truncates ``d_b`` to
  2^-14 sample and the angle to a step of ``2 pi / 1024``.

A slip that the two decide differently leaves the blocks after it with a residual of
about half a sample on one side or the other, and each side is corrected by its own
rotation, so only the slip count differs, which its tolerance covers. The rounding of
``d_b`` and of the angle turns a bin by at most 0.004 rad.

With the default ``N_S = 128`` and ``R_S = 14`` the first STF capture of stage 2 ends at
chip ``p_b + 512``, one chip before the staged loads, so it sees neither the stage-1
offset nor the coarse SCO. The model reproduces this, and the loop filter gives that
capture about 13 % of the stage-2 result.

Every case starts with a noise lead-in, and a transmitter cut or a preemption stops
the signal while the ADC keeps delivering noise. A case can add a fixed echo to every
diagonal CIR (``"echo": [lag, dB]``, relative to the main tap, before the CIR is
normalized), and a frame can start a given number of chips after the previous frame's
first chip (``start_after``) so that two transmissions overlap. Register writes set every
configuration word that differs from its reset value and then RUN, all at beat 0.

A case can impair the stream (``impair``) with a tone, a gain step or an ADC dropout,
each placed at an absolute sample or at a field of a frame. A tone is given by its ISR
(``spec.rst``). When it is present from the first sample, the ADC scale is set for
signal, tone and noise together, as the gain control would have settled. A gain step
scales signal and noise until the next step, so a large one clips the ADC. It applies to
every chain unless it lists its own (``chains``), which can fade one chain. A dropout
sets the ADC samples of every chain, or of its ``chains``, to zero.
Writes between frames go 64 beats before the next frame, followed by CTRL with RUN and
APPLY. A case can
also write IRQ_ENABLE and IRQ_STATUS a given number of chips after a frame's first chip
(``register_writes``), repeated back to back to cover a record push whose cycle is not
known in advance.

Expected values
---------------

Expectations come from the transmitted frames and the rules of the specification,
never from the RTL.

- The boundary index is the sample index of the last L-STF chip on the main path,
  counted from the first beat accepted after reset. It is taken from the model's
  receiver, and the case writer refuses a case whose frame the model does not find
  within two samples of the transmitted boundary.
- ``n_t`` follows eq. 24 in the channel estimator's form ``P_n r_p > 256 P_m``
  applied to the true diagonal taps. It is 0 unless a case places a precursor that
  passes. Where the chains' paths lie whole samples apart, ``n_t`` is the model's,
  because every chain's own lag enters it and these lags depend on the chain that
  verifies first.
- The hard decisions of the LLR beats are the transmitted bits, 64 per beat in stream
  bit order. An aborted frame adds one beat of zero LLRs with TLAST and TUSER. A frame
  whose final GI is missing ends on its last LLR beat with TLAST and TUSER.
- A preempted frame keeps the blocks whose FFT window ended before the new preamble.
  The generator refuses a case in which a window ends within ``K_V + 2`` periods after
  the new preamble, because the abort time is not fixed to the sample.
- Warning bits are given with a mask of the bits that are certain. The CFO range bit
  is left out within 0.2 MHz of the limit. ``GI_ERROR`` depends on the fixed-point
  noise floor, so it is checked only in a frame that asks for it (``gi_error``), and
  the generator refuses such a frame unless the model's mean GI error variance is at
  least four times the register limit (the predicted variance ``1/beta - 1`` times the
  GI ratio) on some stream. ``LONG_LSTF`` is certain in every record. The generator
  expects it exactly in a frame joined by a later preamble whose L-STF keeps the
  locked phase hit for three periods from ``R_L - K_V + 2`` on, and the model must
  give the same value for every frame it receives.
- The generator runs the input conditioner's dropout rule on the ADC samples, with the
  exact DC removal and beat power of the unit note and the case's ``IN0`` and ``IN1``
  fields. A dropout event inside a frame, before the frame's own outcome is decided,
  ends it with ``INPUT`` and keeps the blocks written before the abort. With the reset
  values the event comes 65 low beats after the transmitter stops, so a frame cut in
  its CEF ends with ``INPUT`` about 75 cycles before the CEF power check could give
  ``NO_CEF``. A frame cut in its data ends with ``INPUT`` only when more than about
  520 samples of the frame remain after the cut.
- The saturation rule of the input conditioner runs beside the dropout rule, on the
  raw samples with the clip level, clip count and power window of the case. A
  saturation event inside a frame ends it like a dropout, with ``INPUT``.
- Gain requests follow the windowed power, coarse logarithm and hold rule of the input
  conditioner note. ``frame_active`` is taken as high from the frame's verification to
  the end of its last sample. A window that ends within 1024 samples of a frame's start,
  within 4096 samples after its end, or anywhere in an aborted frame may or may not
  raise its request, and so may the windows after it until one whose decision does not
  depend on its predecessor. Such requests are allowed but not required.
- In a case with a tone the coarse CFO of the record is compared with the model's
  estimate on the same samples rather than with the transmitted offset, because the
  tone biases the L-STF autocorrelation of both.
- A preempting frame's start index is the abort time of the frame before it, moved by
  the preempting frame's own delay, and a period earlier for each early hit of its
  main path (below).
- A final GI cut after ``k`` of its 64 chips is expected as missed. Because it counts as
  missed below half its correlation gain, cases keep ``k`` at 24 or below.
- An L-STF cut short never reaches its boundary. The frame ends with ``NO_BOUNDARY``
  after ``R_L + R_X`` periods, with ``INPUT`` if the silence becomes a dropout first,
  or with ``PREEMPTED`` when an overlapping preamble has recurred ``K_P`` times after
  the locked peak was lost. Its record has boundary 0, no block and no checked warning.
  The L-STF must last at least ``K_V + 2`` periods so that the frame surely starts.
- A preamble whose main path lies one or two samples before the locked phase of a
  frame's L-STF, or one after it (``joins``), goes on as that frame, as the detector
  note describes. The case gives the frame's code, NO_BOUNDARY or STREAM_COUNT, and the
  model must end the frame with the same code and boundary. A STREAM_COUNT boundary
  lies at the locked phase of the new inverted period, more than ``R_L N_L`` samples
  after the start index. Besides the code, the member mask and the boundary, only
  ``START_IDX`` and ``LONG_LSTF`` of such a record are compared.
- A chain can verify on the STF's correlation with ``S_L`` where a preamble goes on
  that the RTL does not receive as a frame of its own: a joined preamble after its
  frame has ended, and the rest of a frame cut by a reset. Every frame that the model
  starts there and that is none of the expected ones gets a record and a terminator
  beat, with the model's code, which must be NO_BOUNDARY or STREAM_COUNT, its boundary,
  member and STF masks, start index and stage-1 ``FRAC_TIMING``. Its ``CFO_COARSE`` is
  not compared. The two or three AC terms before its boundary come from a correlation
  of sidelobe size, whose angle moves by more than the L-STF tolerance with the
  rounding of the search input (model 106,696 against RTL 106,911 in
  ``preempt_near_lock``, and 106,765 with the estimator's two-bit shift alone).
- A frame marked ``missed`` was verified while no record slot or terminator beat was
  free. It has no record and no LLR beat, and frame numbers count started frames
  only. When the LLR sink stalls once from the start, the generator checks every such
  mark against the room rule of the 512-beat output FIFO. Inside the stall nothing
  drains, so a frame starts only while the beats and terminator reservations of the
  frames started before it leave at least one beat. A frame's last block must also find
  three beats to spare (its own terminator, the beat held back and the next frame's
  reservation). The generator refuses the case when one of these does not hold, when
  the room depends on when a block is admitted, or when a frame starts within 1024
  cycles of the end of the stall plus the time to drain it.
- A first frame whose last block cannot be admitted during such a stall admits
  ``floor(510 / b)`` blocks and waits for room with the rest in the block buffer, which
  must hold them, its final GI and the block read last. It holds its admitted beats and
  its terminator reservation and completes once the sink drains. Frames are served in
  order, so every frame started behind it during the stall finds the buffer held and
  ends with ``OVERFLOW`` and no block. The case marks each such frame as an overflow,
  and the generator refuses the case when a mark and the room rule disagree.
- Two abort causes of one frame must lie at least 128 samples apart, or the
  generator refuses the case.
- A case's ``aborts`` end frames where the case places them (``case_files.rst``). A stop
  clears RUN from an ADC line, and a drop presents a line with a chain not valid. The
  frame ends with ``STOPPED`` or ``TRUNCATED``: in the L-STF with the record of an L-STF
  cut short, in the STF and the CEF with no block, and in the data field with the
  blocks whose writing ended at least 320 samples before the abort point. The writer
  runs behind the port by the estimation path and a stop acts a few cycles after its
  line, so the generator refuses a point where a block's writing ends from 320 samples
  before it to 128 samples after it, and a point within 384 samples of a field edge or
  of the STF check. ``STF_MASK`` is not compared before the STF check, nor
  ``CFO_FINE`` before the CEF. RUN is set again 256 samples after the stopped frame's
  transmission, so its rest cannot start a frame, and after a drop the frame
  sequencer's quiet window keeps the rest of the preamble from starting one.
- An overflow frame starts with the output FIFOs empty while the LLR sink accepts
  nothing, and delivers its first ``floor(510 / b)`` blocks of ``b`` beats and a
  terminator (``interface.rst``). Its slips follow the whole frame, because the front
  end runs it to its end. The generator asks for a frame that runs on for the block
  buffer's depth and two more blocks after those, and for a stall that lasts 2048
  lines past the overflow.
- The CFO is checked against the fine field of the record in units of 2^-24 cycle per
  chip, with a tolerance of 50 (about 5 kHz) at high SNR and 200 below 30 dB.
- ``START_IDX`` is the main-path index of the L-STF peak ``K_V`` periods after the first,
  where the frame verifies, on the phase of the model's main tone when that is a
  neighbour of it (a delay near half a sample). Where the chains lock whole samples apart,
  it lies on the lock of the model's reference chain. A noise hit at the same phase in the period before the
  L-STF counts towards ``K_V``, so the generator runs the detector's integer hit rule
  (``peak`` within one sample) on the samples of the periods before, and each period
  with a hit on some chain moves the start one period earlier. A hit within 10 % of
  either threshold may go either way. A frame that starts on a preemption starts at the
  preempting candidate, the peak ``K_P - 1`` periods after the new preamble's first, or
  the first such peak after the lock was lost. After a preemption in the CEF or the
  data, a hit in the period before the new L-STF at a counter that its main path
  raises, from one sample before it to two after it, lets that counter reach ``K_P`` a
  period earlier, so the generator runs the same hit rule on those counters, and each
  such period moves the start one period earlier. The model receiver takes each
  chain's preemption candidate from the CEF on by the detector's rule: the first
  sample whose counter reaches ``K_P``, and the sample with the largest ``M`` among the
  two before it and the one after it. Its new frame starts on the candidate of the
  chain that reaches ``K_P`` first, and each chain's reports follow its own candidate.
- Every chain's main path has the same delay, so every ``MAIN_TONE`` entry is 0.
- An ``either_tone`` case compares each chain's ``START_IDX + MAIN_TONE + FRAC_TIMING``
  (modulo 32 samples) with the model's within the ``FRAC_TIMING`` tolerance, and
  ``BOUNDARY_IDX + NT``, the FFT window, with the model's within one sample, because a
  chain on a path of exactly half a sample may lock on either neighbour, which the
  specification leaves free while it fixes these timings.
- ``FRAC_TIMING`` is the model receiver's own estimate on the same samples, because the
  three-point fit is biased toward zero. It is the sum of both stages against the
  model's main tone, as in the record, so it is not wrapped and can lie just beyond half
  a sample. Without a model estimate the channel's delay is taken, wrapped to half a
  sample. A frame that aborts
  with STREAM_COUNT is compared with the model's stage-1 value. Another abort in the STF
  may fall before or after the stage-2 load, so it is not compared. The slip monitor
  also compares every completed frame with the channel's delay within 0.1 sample.
- ``CFO_COARSE`` is the model receiver's coarse estimate, whose range follows ``N_L``. A fractional delay and the SCO
  both bias the L-STF autocorrelation of the search path, which is not interpolated, and
  the RTL shares the bias. In ``cfo_ambiguity_sco`` (13.7 MHz, 91 ppm) the model lies 114
  below the true CFO, 29 below it without the SCO and 2 below it with neither. When the
  true CFO wraps, the STF peaks cancel and ``STF_MASK`` is 0. Otherwise ``STF_MASK`` has
  every stream but the silent ones.
- ``SCO`` is ``(CFO x SCO_K) >> 20`` of the expected CFO, within the CFO tolerance
  scaled the same way, and it must also follow exactly from the record's own
  ``CFO_FINE`` by that rule.
- ``SNR`` and ``MISSED_GI`` come from the model receiver run on the same samples,
  over the delivered blocks only. When its own search misses the frame, it is started
  at the true main tone. A GI counts as missed below half the expected gain, and GIs
  within 10 % of that threshold may go either way.
- The slips of a frame follow the resampler's rules up to where the frame ended, within
  one slip each way. In free mode the phase starts at 0 and the coarse register SCO acts
  from chip ``p_b + 513`` to ``T``, so a positive rate inserts on its first beat. In
  held mode a slip is due at a grid point ``G + 512 m`` up to ``T_end`` when the residual
  delay at the chip before it lies below -1/2 (insertion) or at 1/2 or above
  (deletion). The rates are the register SCO of the model receiver's coarse and fine
  CFO, or of the true CFO where the model has no frame. A frame that aborts with
  STREAM_COUNT ends at its STF check, a frame without a channel estimate gets no grid,
  and a frame that ends in the L-STF and every frame with ``SCO_K = 0`` have none.
- A case with ``slip_exact`` compares the slip counts without tolerance. The generator
  refuses it unless the counts stay the same with either rate moved by its CFO
  tolerance and every residual moved by one beat step, and unless no slip is due within
  64 chips of the frame end, where the count may or may not include it.
- Near half a sample the main tone can be either neighbour of the peak. For a frame
  whose delay lies within 0.01 of half a sample, the generator requires every chain to
  prefer the model's main tone by more than 10 % in each period from the main tone to
  the verification, so that the boundary index and ``MAIN_TONE`` are fixed.
- The counters follow from the records. ``STARTED`` counts them, ``COMPLETED`` and
  ``ABORTED e`` count them by error code, ``PREEMPT`` counts code 6 and ``MISSED_DET``
  counts the frames marked ``missed``. ``SLIP`` is the sum of the expected slips of
  every record, aborted ones included, within the sum of their tolerances. ``WARN``
  lies between the records with a certain warning and those with any possible one, and
  it must also equal the records with a warning seen on the port, as must the
  error-code counters.
- Clip and dropout events are counted by the input conditioner's rules on the ADC
  samples from the first processed beat after the last reset. A dropout event comes
  about 65 beats into every quiet stretch, so the noise lead-in and the tail of most
  cases give one each.
- ``DROPPED_CYCLE`` counts every cycle out of reset in which a chain is not valid, the
  cycles before the first ADC line and after the last included.
- ``FALSE_START`` depends on how noise peaks recur, and the model's detector does not
  have the RTL's rescan of a fresh candidate. We check only an upper bound of twice the
  model's rate of candidates that fail after a recurrence (4.5e-5 per chain and sample
  in ``agc_stats.py --what false``) plus 10.
- IRQ_STATUS has RECORD after any record, ERROR after a record with an error code and
  WARNING after a record with a certain warning. STATUS shows RUN from the last CTRL
  write, no pending configuration, no active frame and an empty record FIFO.

Record tolerances
~~~~~~~~~~~~~~~~~

Tolerances of the estimated fields are four times the spread of the model receiver
over 16 noise seeds on one channel (16-QAM, 8 blocks, 3 MHz), measured with
``agc_stats.py --what spread`` in the small build. A row applies from its SNR up.

=======  ======================  ==================  ======================
SNR      CFO_COARSE, 2^-24       FRAC_TIMING,        SNR spread (8 blocks)
         cycle per chip          2^-12 sample
=======  ======================  ==================  ======================
30 dB    22 (rms 5.3)            35 (rms 0.0021)     0.26 dB
20 dB    58 (rms 14.3)           69 (rms 0.0042)     0.25 dB
15 dB    101 (rms 25.1)          118 (rms 0.0072)    0.26 dB
=======  ======================  ==================  ======================

``CFO_COARSE`` is compared with the model's own estimate, so the spread that matters is
the one around the model's mean, with the SCO tied to the CFO as in the top-level cases
(``agc_stats.py --what spread --sco``, with ``--cfo-mhz 13.7`` for the last column). It
stays within a quarter of the tolerance at 40 dB. At 30 dB and 13.7 MHz it is 6.6, just
above a quarter of 22, and no case runs there.

=======  ================  ==================  =====================
SNR      3 MHz, no SCO     3 MHz, 20 ppm       13.7 MHz, 91 ppm
=======  ================  ==================  =====================
40 dB    1.7               1.6                 2.4
30 dB    5.5               5.5                 6.6
20 dB    17.2              17.2                20.7
15 dB    31.1              30.8                35.6
=======  ================  ==================  =====================

The SNR spread of an 8-block frame is 0.26 dB at every SNR we measured, and it grows
with the square root of ``8 / N`` for ``N`` delivered blocks. The upper bound is the
model's SNR plus four spreads. The lower bound also allows the RTL's own rounding
noise. We take the most that the implementation-loss budget permits, a noise 33.5 dB
below the symbol energy, which costs 0.5 dB at the 64-QAM target of 24.4 dB. At 40 dB
the lower bound is therefore about 32.5 dB less four spreads.

Exact and statistical checks
----------------------------

=====================================  ================================================
compared exactly                       compared statistically
=====================================  ================================================
number of LLR beats, TLAST, TUSER      hard decisions of cases with ``exact = 0``,
per stream                             against ``max_ber_ppm``
hard decisions of ``exact = 1`` cases  bit errors of a block in which the model errs
hard decisions of a block in which     (``exact = 2``), against the block bound below
the model decodes every bit, above     flips of marginal decisions (``exact = 2``),
the margin (``exact = 2``)             against the stream's limit below
                                       fine and coarse CFO, fractional timing and SNR,
                                       against the tolerances above
record count and order, frame number,
error code, detection and STF masks,   ``MISSED_GI`` within its uncertain GIs
start index, boundary, ``n_t``, main   slips, within one each way
tones, delivered blocks, masked        ``WARN`` counter and IRQ_STATUS WARNING, within
warning bits                           the uncertain warnings
``SCO`` against the record's CFO       ``FALSE_START``, below its bound
counters of records, error codes,      ``DROPPED_CYCLE``, within 8 cycles of the port
preemptions, missed detections, clip   count
and dropout events                     detection rate at -5 dB and false starts per
IRQ_STATUS RECORD and ERROR, STATUS    10^7 noise samples (model level, see below)
=====================================  ================================================

For the implementation-loss cases the generator decodes the same frames, channels and
bits with the SNR lowered by 0.5 dB and writes that BER as ``max_ber_ppm``. The case
SNR is chosen so that the model is near 1.96e-4 on these frames.

Hard decisions block by block
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A case with exact bits or with ``"exact": "floor"`` is written with ``exact = 1`` when
the model as built decodes every bit and, for a floor case, meets no floor block. A
floor block is a 64-QAM block of a floor case in which a chain's sampling phase lies
within 0.05 sample of half a sample (``floor_blocks`` in ``gen_case.py``), and it
covers every stream of its frame. Otherwise the case is written with ``exact = 2``, and
the testbench compares the RTL's hard decisions with the model's block by block. The
model's bit errors are figures of the algorithm and do not fail the case. A block is
one stream's data block of one frame, and a terminator beat counts as a block. A block
that the model does not deliver is compared with the transmitted bits.

The bound of a block in which the model makes ``k`` bit errors against the transmitted
bits is ``q(k) + 2`` RTL bit errors, where ``q(k)`` is the smallest ``n`` with
``P(X <= n) >= 0.999`` for a Poisson variable ``X`` of mean ``k``. The 2 is an
allowance for the RTL's own rounding. The bound is 2 for ``k = 0``, 7 for ``k = 1``,
23 for ``k = 10`` and 134 for ``k = 100``.

- A floor block is always compared by its count against the bound, also when the model
  decodes it without error.
- Every other block is compared exactly when the model's hard decisions in it equal the
  transmitted bits, but for its marginal decisions (below), and by its count against the
  bound when they do not.
- A floor case that meets a floor block also keeps its limit on the whole case, the
  model's BER times ``ber_margin``.

Record fields, counters, TLAST, TUSER and every other check stay as for any case. The
case writer computes each block's limit (``block_limit`` in ``gen_case.py``) into
``llr_blocks_s<k>.txt``. The testbench writes the model's and the RTL's bit errors per
stream to ``result.txt`` and every block in which either errs to
``block_errors_s<k>.txt`` (case file note).

Marginal decisions
~~~~~~~~~~~~~~~~~~

A fixed-point receiver can turn a decision that the model makes with a small LLR, so a
block that is compared exactly in an ``exact = 2`` case is compared exactly only where
the model's LLR magnitude lies above a margin ``M``. The decisions at or below it are
the block's marginal decisions. The RTL's flips among them are counted over the case,
and a stream fails when its count exceeds its limit. ``exact = 1`` cases keep every
decision exact.

The margin is the LLR error that the unit tests of the weights and of the demapper allow,
carried into the model's LLR units (nats):

1. The weight test (``dv/unit/weights``) allows every equalized bin ``k`` to differ from
   the exact MMSE bin by ``tol_k`` (fft_weights note), where a unit symbol is
   ``2^10 beta sqrt(512)`` rms.
2. The tolerance's forward LSB through the weights (``2^12 sum_c |W[s][c]|``) grows as
   the chain level falls, because the weights scale with the inverse of the level. The
   test's chains carry 185 to 257 ADC LSB rms and the cases' 128 (a quarter of full
   scale), so that term is scaled by the ratio of the two. The other terms scale with
   the bins.
3. The inverse FFT spreads every bin error over the block's symbols. With every bin in
   error by its tolerance at a random phase, one axis of a symbol errs by
   ``sqrt(sum_k tol_k^2 / 2) / 512`` rms. Over the nine blocks and every stream of the
   test's vectors this is at most ``e_axis`` = 0.0094 of a unit symbol in the small build
   and 0.0165 in the large one (-40.5 and -35.7 dB), where the shared exponent of the
   4x4 weights widens the tolerance. ``gen_case.py --axis-error DIR`` computes it from
   the vectors that ``dv/unit/weights/gen.py`` writes into ``DIR``.
4. Near its threshold a max-log LLR is linear in the symbol, ``Lambda = 4 d x / sigma2``,
   with ``x`` the axis value's distance from the threshold, ``d`` half the point spacing
   (``1/sqrt(2)``, ``1/sqrt(10)`` or ``1/sqrt(42)``) and ``sigma2`` the noise variance of
   the block's LLRs. The axis error therefore moves a weak LLR by
   ``s = 4 d e_axis / sigma2`` rms.
5. The demapper test allows 2 LSB per LLR and compares a hard decision only where the
   model's unrounded value is at least 2.5 LSB from zero, so a decision within
   ``D = 2.5 * 8 / LLR_SCALE`` nats (1.25 at the default scale) may turn.
6. ``M = D + 5 s``, per block and stream. A decision at the margin then turns with a
   probability of at most ``Q(5) = 2.9e-7``, and the decisions further out less often.

The case writer takes ``sigma2`` from the model as its LLRs use it, ``1/beta - 1`` of the
frame's weights in block 0 and the GI error of the block before in every later block.
The mean LLR magnitude of the least significant bits times ``sigma2 / (4 d^2)``, which is
1 for a symbol on its point, lay between 0.95 and 1.02 in every block of
``echo_off_grid_qam16`` (small). The equalizer part of ``M`` is ``5 e_axis / d`` of that
typical LLR ``4 d^2 / sigma2``:

==========  ===========  ===========
modulation  small build  large build
==========  ===========  ===========
QPSK        7 %          12 %
16-QAM      15 %         26 %
64-QAM      30 %         53 %
==========  ===========  ===========

The limit of a stream comes from the same error model. A marginal decision with
``|Lambda| <= D`` counts as one expected flip, and one above ``D`` as
``Q((|Lambda| - D) / s)``. Their sum over the stream's exactly compared blocks is its
expected flip count ``mu``, and the limit is the smallest ``n`` with
``P(X <= n) >= 0.999`` for a Poisson variable ``X`` of mean ``mu``, as for the block
bound. The margin covers the forward FFT, the weights, the apply array and the demapper
from equal inputs. A difference of the RTL's channel estimate, timing or noise estimate
from the model's enters before them and is not part of it, and so does a case's own
channel where its faded bins carry more of the forward LSB than the test's channel.

The case writer writes every stream's marginal decisions to ``llr_marginal_s<k>.txt``
(``marginal`` in ``gen_case.py``), with the stream's count and limit. The testbench adds
the marginal decisions, the RTL's flips among them and the limit per stream to
``result.txt``, and the flips of each block to ``block_errors_s<k>.txt``.

Block-by-block results
~~~~~~~~~~~~~~~~~~~~~~

We ran the following on tree 6df5189, one or two simulations at a time on a shared
machine:

- ``make unit-<case> BUILD=small|large JOBS=2`` for every short case of the table,
- ``python3 dv/run_tests.py --build <build> --list dv/tests/measure.txt --only <case>
  --timeout 3600`` with the simulator options that ``make measure`` passes, for
  ``random_long_101`` to ``random_long_120``, ``random_long_104_directed`` and the
  4096-block cases, in both builds.

The table gives the bit errors of the model as built and of the RTL, the marginal
decisions of all streams and the RTL's flips among them, the stream whose flips came
closest to its limit, the RTL's bit errors above the margin, the floor blocks that the
model decodes without error and the RTL does not (with their RTL bit errors), the blocks
over their bound and the result. Every other run of the random seeds passed. We also
generated every top-level case of ``dv/tests/tests.txt`` in both builds, and the ones
written with ``exact = 2`` are all in the table.

================================  =====  =========  =========  ========  =======  ==========  =====  ==========  ====  ======
case                              build  model      RTL        marginal  flipped  worst       above  floor       over  result
================================  =====  =========  =========  ========  =======  ==========  =====  ==========  ====  ======
``sco_plus60_qam64``              small  21,611     22,023     3,435     10       10 / 218    0      0           0     pass
``sco_minus60_qam64``             small  998        1,207      9,092     53       28 / 293    0      0           0     pass
``drift_plus60_qam64``            small  315        271        63        0        0 / 3       0      1 (1)       0     pass
``drift_minus60_qam64``           small  302        310        99        1        1 / 12      0      5 (6)       0     pass
``drift_qam64_9mhz``              small  45         43         45        0        0 / 0       0      1 (1)       0     pass
``drift_beta010_table020_qam16``  small  100        101        49        0        0 / 8       0      0           0     pass
``echo_off_grid_qam16``           small  524        496        49        1        1 / 16      0      0           0     pass
``random_long_110``               small  275        249        65        2        2 / 10      0      1 (1)       0     pass
``random_long_119``               small  36         42         13        1        1 / 3       0      0           0     pass
``drift_plus60_qam64_long``       small  10,169     9,799      1,597     27       26 / 51     0      30 (41)     5     fail
``drift_minus60_qam64_long``      small  4,625      11,322     1,826     295      86 / 24     26     233 (1454)  291   fail
``sco_plus60_qam64_long``         small  943,258    956,965    0         0        0 / 0       0      0           0     pass
``sco_minus60_qam64_long``        small  452,305    461,492    30,514    185      80 / 490    0      0           46    fail
``sco_plus60_qam64``              large  45,707     49,706     24,218    41       11 / 140    0      0           2     fail
``sco_minus60_qam64``             large  53,680     61,865     38,965    97       39 / 306    0      0           52    fail
``drift_plus60_qam64``            large  1,466      1,581      3,673     2        2 / 169     0      15 (18)     1     fail
``drift_minus60_qam64``           large  2,956      3,094      2,054     0        0 / 1       0      8 (10)      2     fail
``drift_qam64_9mhz``              large  362        366        264       0        0 / 4       0      2 (2)       0     pass
``drift_qam16_9mhz``              large  0          2                                         2      0           0     fail
``drift_slip_block_qam16``        large  24         23         16        0        0 / 0       0      0           0     pass
``drift_beta010_qam16``           large  2          2          58        0        0 / 8       0      0           0     pass
``drift_beta010_table020_qam16``  large  68         73         534       2        1 / 10      0      0           0     pass
``sco_qam16_9mhz``                large  1          2          31        0        0 / 0       0      0           0     pass
``echo_off_grid_qam16``           large  944        933        374       1        1 / 29      0      0           0     pass
``random_long_108``               large  218        231        1,031     0        0 / 5       0      1 (1)       0     pass
``random_long_109``               large  198        193        309       1        1 / 8       0      1 (3)       1     fail
``random_long_110``               large  624        640        289       0        0 / 3       0      1 (3)       1     fail
``random_long_118``               large  10         12         163       0        0 / 0       0      0           0     pass
``random_long_119``               large  382        369        1,131     0        0 / 5       0      0           0     pass
``random_long_120``               large  0          0          29        0        0 / 0       0      0           0     pass
``drift_plus60_qam64_long``       large  47,571     33,239     194,957   173      131 / 233   0      107 (182)   19    fail
``drift_minus60_qam64_long``      large  21,299     25,016     336,569   711      652 / 1042  0      294 (539)   77    fail
``sco_plus60_qam64_long``         large  1,313,478  1,406,418  263,731   266      60 / 400    0      0           7     fail
``sco_minus60_qam64_long``        large  869,347    864,377    687,747   665      98 / 2045   0      0           51    fail
================================  =====  =========  =========  ========  =======  ==========  =====  ==========  ====  ======

- Every RTL flip in a block compared exactly lay at or below its margin, but for 26 bits
  of ``drift_minus60_qam64_long`` (small). There the RTL makes 2.4 times the model's bit
  errors, and its marginal flips reach 209 and 86 against limits of 63 and 24, so the
  RTL differs from the model by more than the weights and demapper allow. The 2 bit
  errors of ``drift_qam16_9mhz`` (large) lie at model LLRs of -1.70 and 5.58 against a
  margin of 24.3 in block 14, but that case is written with ``exact = 1``, because the
  model decodes every bit, and keeps every decision exact.
- We looked up the model's LLR at the RTL's flips that the logs show (up to 40 per
  stream) in every run with a flip. Outside ``drift_minus60_qam64_long`` (small) every
  flip lay at 0.00 to 0.73 of its margin and at most 0.34 of its block's median
  magnitude.
- The limits lie far above the flips. In the runs of the short cases and the random
  seeds the RTL flipped 212 of 86,054 marginal decisions against 2,246 expected,
  because the error model takes every bin at its tolerance. The unit test's worst bin
  reaches 0.71 of it. The exact comparison above the margin is the part of the rule that
  finds a fault in a single decision (see Planted faults).
- The other failures are blocks over their count bound. Among them are floor blocks
  that the model decodes without error, with 3 to 10 RTL bit errors against their bound
  of 2. Every flip that the trace shows in such blocks (the first 40 per stream) lay at
  0.00 to 0.77 of the margin that the block would have outside the floor band, in every
  run but ``drift_minus60_qam64_long`` (small), where 3 of 124 lay above it (up to 1.27
  of it). Such blocks would pass the exact part of the marginal rule, but the floor rule
  keeps counting them against the block bound.
- ``random_long_110`` (large) now fails in floor block 19 of frame 0, stream 3. It
  passed on tree eea08a0, before the copy alignment, when the model made 799 bit errors
  (624 now). ``random_long_120`` (large) passes, because the RTL now decodes it without
  error.
- The first runs of this tree (a64df08) took ``e_axis`` without the chain level of step
  2 (0.0084 and 0.0132). The same cases passed and failed. One bit of
  ``drift_plus60_qam64_long`` (large) then lay above its margin, at an LLR of -39.1
  against 34.1 (42.3 now), and 51 bits of ``drift_minus60_qam64_long`` (small).

Planted faults
~~~~~~~~~~~~~~

We checked that the rule fails on copies of the case folder of
``echo_off_grid_qam16`` (small, tree 6df5189), each run with the simulator command of
``make unit-echo_off_grid_qam16`` on the copy, which passes unchanged:

==================================================  ====================================
change to the copy                                  result
==================================================  ====================================
bit of beat 10, slot 5 of ``llr_s0.hex`` flipped,   fail at beat 10, 1 bit differs above
a decision above the margin in a block compared     the margin
exactly
bit of beat 198, slot 35 flipped, a marginal        pass, 1 flip on stream 0 (limit 2)
decision
the same, with the limit in                         fail, 1 flip against the limit of 0
``llr_marginal_s0.txt`` set to 0
mask of beat 354 removed from                       fail at beat 354, as without the
``llr_marginal_s1.txt``, where the RTL flips a      rule
marginal decision
a mask at beat 112, in a block compared by count    fail at beat 112
count line of ``llr_marginal_s0.txt`` raised by     fail at the last beat
one
``llr_marginal_s1.txt`` removed                     stops at the start
==================================================  ====================================

The testbench built as ``make coverage`` builds it gave the same results on the
unchanged folder (the same counts in ``result.txt``) and on the first, third, fourth and
sixth change.

Top-level testbench
-------------------

The testbench in ``dv/tb`` is module-based SystemVerilog with tasks. It reads the case
folder named by ``+case_dir=DIR`` and stops at once if ``nc`` and ``ns`` of
``meta.txt`` differ from the ``tb_top`` parameters ``NUM_CHAINS`` and ``NUM_STREAMS``
(defaults from the macros ``AGC_NC`` and ``AGC_NS``). ``dv/tb/tb.f`` lists the RTL
through ``rtl/agc.f``, every bound checker and the testbench, and is read from the
repository root.

=====================  ===================================================================
module                 role
=====================  ===================================================================
``tb_top``             clock, reset schedule, DUT, latency, watchdogs, verdict
``agc_adc_bfm``        one ``adc.hex`` line per cycle, never stalls
``agc_axil_bfm``       AXI4-Lite master for ``axil.hex``, read-back, post-reset access,
                       counter reads at the end
``agc_llr_sink``       one per stream, random ``tready``, compares ``llr_s<k>.hex``,
                       and with ``exact = 2`` counts each block's bit errors against
                       ``llr_blocks_s<k>.txt``
``agc_status_sink``    random ``tready``, compares ``status.txt`` and ``fields.txt``
``agc_irq_monitor``    replays IRQ_STATUS and IRQ_ENABLE and checks ``irq`` in every cycle
``agc_slip_monitor``   watches the status stream and chain 0's resampler, compares the
                       slip counts and FRAC_TIMING with ``slips.txt`` and the resampler,
                       checks the resampler's sample balance at the end
``agc_tb_pkg``         error log, random generator, case paths
=====================  ===================================================================

A run holds ``rst_n`` low for 16 cycles, issues the beat-0 writes in file order, reads
back every configuration word they wrote, and then starts the ADC. Line ``n`` of
``adc.hex`` is presented in ADC cycle ``n``. Later writes are queued in beat order as
their ADC cycle is presented and are issued one at a time. The AXI4-Lite master picks
AW first, W first or both together, with random gaps before each valid and before
``bready`` and ``rready``. After the last line the run goes on until every expected
LLR beat and record has arrived, then for 2000 more cycles (``+drain_cycles``) to catch
extra output.

Every random ready signal and AXI4-Lite delay comes from a xorshift generator per port,
seeded from ``seed`` of ``meta.txt`` at the first edge with ``enable`` high. The simulator's own generator is not used, so a
case gives the same handshake pattern in every simulator and a failure in one can be
replayed in the other.

The checks are:

- every ADC line with a valid chain presented out of reset meets ``tready`` high on that
  chain, or it counts as input loss, and all chains are ready in the first cycle after
  every reset;
- in reset every ready and valid output, ``gain_req_valid`` and ``irq`` are low;
- on the LLR and status streams ``tvalid`` never drops, and data, ``tlast`` and
  ``tuser`` never change, before the handshake, and ``tuser`` is never set without
  ``tlast``;
- the hard decision of LLR slot ``i`` is bit ``6i+5``, compared with every TLAST and
  TUSER as in the table above, and the first mismatches are printed with their beat
  index;
- a record is 7 beats with TLAST on beat 6 only and no gap while ``tready`` is high,
  and its reserved bits and the fields of missing chains and streams are zero;
- every record field is compared with ``status.txt`` and ``fields.txt``;
- the counts of LLR beats and records equal those of ``meta.txt``, with nothing extra;
- after the drain every event counter, IRQ_STATUS and STATUS are read and compared with
  ``counters.txt``;
- ``irq`` equals the OR of IRQ_STATUS and IRQ_ENABLE in every cycle out of reset, and
  every read of IRQ_STATUS returns the replayed value (below);
- the first LLR of every frame comes at most 300 cycles (small build) or 700 cycles
  (large build) after its last CEF sample;
- with ``check_gain``, every gain request matches a line of ``gain.txt`` on its chain,
  the ADC line accepted nine cycles before it and its step, and every certain line is
  met (a window that closes in the last nine lines is not required);
- a case can require its reset to fall inside a status record (``reset_in_record``) or
  to abandon at least a number of AXI4-Lite writes (``min_writes_dropped``), so that a
  change of timing cannot quietly turn it into a plain reset case.

A run fails when the output is not complete ``max_cycles`` after the last ADC line, or
when no LLR beat or record moves for 20000 cycles (``+stall_limit``) while output is
still expected. The last line of the log is ``PASS <case>`` or ``FAIL <case> <first
error>``, and a failing run ends in ``$fatal`` so the simulator exits nonzero.

With ``reset_beat`` set, ``rst_n`` is low while lines ``reset_beat`` to
``reset_beat + reset_len - 1`` are presented, so the first line processed after the
reset is ``reset_beat + reset_len + 1``. The AXI4-Lite master drops its valid signals
on the edge where ``rst_n`` falls and abandons the transfer in flight and the queued
writes that fall due in reset. In the first cycle after reset it offers a write of
FRAME0's reset value and a read of ID at once, and all three handshakes must complete
in that cycle. It then reads FRAME0 back. The same access follows the initial reset.
Output accepted before the reset is counted as ignored, and comparison starts again at
beat 0 and record 0. Gain requests are compared on both sides of the reset. The windows,
the DC estimate and the skip rule start again at the first line processed after it, and
a window that closes on one of the eight lines before ``reset_beat`` raises no request,
because its request would fall in reset. Every reset case sets ``check_gain``.

In a measuring run (``measure 1``) nothing is compared. The run ends ``drain_cycles``
after the last ADC line, the protocol checks and the counter read-back still run, and
every record is written as one hex line to ``records.txt``.

The first-LLR latency of a frame is counted from the cycle in which ADC line
``last_cef_beat`` is presented to the cycle in which the first LLR beat of the frame is
presented on stream 0, whatever the sink's ``tready``. Each output frame is matched to
the latest frame of ``frames.txt`` whose ``last_cef_beat`` came before it, and a frame
whose output is a single terminator beat gets no latency. Every frame is held to the
limit, also in the cases with a stalled sink, because none of them has yet delayed a
first LLR beat beyond it.

The interrupt monitor follows the AXI4-Lite writes to IRQ_ENABLE and IRQ_STATUS, which
take effect at the end of the cycle after their later handshake, and the record pushes.
A push is seen only on the status port, two cycles after it when the record FIFO was
empty, so the monitor stores ``irq`` and replays the registers when a reset starts and
at the end of the run. A clear and a push of the same bit in one cycle leave the bit
set. When the previous record left the FIFO less than three cycles before a first beat,
the push time is only known to lie after the previous push, and ``irq`` is not compared
in that window while one of the record's bits is enabled. ``min_irq_collisions`` in
``meta.txt`` makes a run fail unless that many clears met a push of the same bit.

The testbench writes ``result.txt`` into the case folder (``+result=FILE`` moves it):

===========================  ================================================================
key                          meaning
===========================  ================================================================
``verdict``                  ``pass`` or ``fail``
``cycles``                   clock cycles of the run
``adc_beats``                ADC lines with a valid chain presented out of reset
``adc_beats_in_reset``       such lines presented in reset
``input_loss``               lines lost to ``tready`` low
``adc_tready_low_cycles``    cycles out of reset with ``tready`` low on any chain
``adc_lines_dropped``        ADC lines presented with a chain not valid, which must equal
                             ``dropped_lines`` of ``meta.txt``
``llr_beats_s<k>``           compared LLR beats of stream ``k``, ``llr_frames_s<k>`` of
                             them with TLAST
``llr_beats_ignored_s<k>``   beats accepted before a mid-run reset
``bit_errors_s<k>``          hard-decision errors of stream ``k``
``bits``, ``bit_errors``     over all streams, and ``ber_ppm``
``records``                  compared records, ``records_ignored`` before a mid-run reset
``axil_writes_dropped``      writes abandoned or discarded by a reset
``latency_f<n>``             first-LLR latency of frame ``n`` in cycles, -1 if none
``latency_max``              largest latency of the run
``cnt_<k>``                  event counter ``k`` at the end, ``irq_status`` and
                             ``status_reg`` the two registers
``dropped_cycles_at_read``   cycles with a chain not valid, counted at the port up to the
                             read of ``DROPPED_CYCLE``
``latency_limit``            the first-LLR latency limit of the build
``irq_compared_cycles``      cycles in which ``irq`` was compared, ``irq_skipped_cycles``
                             not compared, ``irq_high_cycles`` with ``irq`` high and
                             ``irq_collisions`` clears that met a push
``slips``                    slips of chain 0's resampler inside frames
``slip_mismatches``          records whose slip counts or FRAC_TIMING were wrong
``slip_edge_hits``           slips in the GI beats of a data block
===========================  ================================================================

Model self-test
---------------

``selftest.py`` checks:

- every default vector word gives a complementary pair at its default length, and the
  CEF fields U and V are periodic complementary and have zero periodic cross-correlation
  with the mate's U and V;
- on noiseless input the CEF sum is exactly ``8 N_C g`` (``16 N_C g`` in the large build)
  and the mate terms are exactly zero, at every lag within ``N_C`` of every tap,
  precursor lags included, with a single path and with a precursor and echoes. In the
  large build this includes zero leakage from stream 1 into stream 3;
- the counted rank (64-bin histogram of a 6-bit power index, prefix sum) equals the
  sorted rank on 200 random CIRs;
- from -60 to +60 ppm, free mode from a zero phase inserts on the first beat of a
  positive rate and slips once per sample of drift, and held mode keeps the residual
  delay within half a sample plus one block's drift at every grid point over 4096
  blocks (the cycle-exact resampler model is checked against the RTL in
  ``dv/unit/derot``);
- the double-precision receiver decodes clean QPSK, 16-QAM and 64-QAM frames in both
  builds with no bit error and the expected boundary, ``n_t`` and CFO;
- the detector's rescan: an ``S_L`` copy one period and one sample ahead of an L-STF,
  found by a scan that a weaker copy started a beat earlier, is first checked with a
  count of 2 beside the L-STF peak, and the candidate moves onto the L-STF phase and
  verifies at its first count of ``K_V + 1``.

``selftest_sco.py`` decodes ``sco_plus60_qam64`` and ``sco_minus60_qam64`` in both
builds with the model receiver, once with the delay correction and once without. It
checks that a held-mode slip happens, that the frame decodes without a bit error with
the correction, and that it decodes with more errors without it. The error-free check
fails in both builds (see the known issues), and each run prints both error counts.

The model receiver works on the input conditioner's output. Each rail of each chain
has the DC estimate ``D`` of the conditioner note in its fixed point, with the time
constant of ``IN0``. ``D`` is held from the beat whose input cycle is 24 cycles after that
of a frame's verifying report (4 in the conditioner, 9 in the correlator and 11 in the
detector) to the same lag after the frame's end, and the hold runs on into a frame that
restarts on a preemption. The end is taken at the last L-STF test of a NO_BOUNDARY
frame, at the STF check of a STREAM_COUNT frame and at the model's end sample
otherwise, which can lie a few beats from the cycle in which the sequencer ends the
frame. A frame that only a second search finds, such as one sent with a rewritten
``S_L``, holds ``D`` in the other searches as well. A reset sets ``D`` to zero, and the
model then searches afresh from the first sample after it, so a frame found again there
is the one that gives the record fields.

The model's detector follows the detector note: beat-wide power windows, one
recurrence counter per phase, the scan with the main-tone choice, the rescan at a first
check and the re-arm after a failed check. Its sample power is that of the conditioned
samples. As in the sequencer note, the receiver takes as the boundary the first period
whose stream-combined autocorrelation points against the running sum with at least a
quarter of the mean per period, counts the ``R_L + R_X`` periods of the boundary search
from the start index, and sums a chain's autocorrelation only from its second report
after it verified. Stage 1 of the timing
regression takes the reports of the sequencer's L-STF state: the reference chain's from
the period after its verification, those of a chain that joins later from its verifying
report, and none from a chain outside the member mask, which gives 0. Its STF check
uses the estimator's eight captures and the ``SYNC0`` scale. After a frame ends, a
verification whose report index lies in the sequencer's quiet window is dropped and its
chain re-arms from the next sample.

The model's equalizer saturates every equalized bin to 18 bits at the apply array's
scale, as the FFT and weight engine does. After a frame whose L-STF was cut, the model
searches again from the cut, and of its results near a frame's boundary the one whose
search started earliest gives the expected record, because the frame sequencer restarts
on a new preamble as soon as the old lock is lost.

Model-level measurements
------------------------

``agc_stats.py`` measures what is too long for the simulator.

=============================  =================  =====================================
quantity                       command            result (small build)
=============================  =================  =====================================
SNR at BER 1.96e-4, 16-QAM     ``--what ber``     19.05 dB (3 frames of 64 blocks per
                                                  point)
SNR at BER 1.96e-4, 64-QAM     ``--what ber``     24.4 dB
detection per chain at -5 dB   ``--what detect``  0.26 and 0.32 with the reset value of
                                                  DET1, 0.99 with a peak-to-mean
                                                  floor of 4 (200 frames)
false starts per 10^7 samples  ``--what false``   0 per chain (305666 candidates
                                                  released)
candidates failing after a     ``--what false``   4.5e-5 per chain and sample (179 on
recurrence                                        two chains of 2x10^6 samples)
record estimate spread         ``--what spread``  table under Record tolerances
=============================  =================  =====================================

The detection and false-start rows were measured with the model's earlier detector,
before it gained the rescan and the beat-wide windows of the detector note.

The RTL runs the ``noise_only`` case (10^6 samples per chain) and must produce no
record and no LLR beat.

Implementation loss
-------------------

``make measure`` runs ``agc_loss.py`` after the detection and false-start runs. For each
of 16-QAM and 64-QAM it writes one case per SNR point (16-QAM 19 to 24 dB, 64-QAM 24
to 40 dB, in steps of 0.5 dB), all from one seed so that only the noise level changes
along the curve, each with four frames that alternate between +60 and
-60 ppm (7.2 MHz with the ``SCO_K`` of a 120 GHz carrier), a random delay per chain and
the sparse channel, 64 blocks per frame at 16-QAM and 48 at 64-QAM. The model's bit
errors come from the model receiver as specified, with the tracker and the copy
alignment. The RTL's come from the testbench on the same stimulus
(``bit_errors_s<k>`` of ``result.txt``), in a folder that the case writer fills from
the model as built, so the loss also counts the steps that the RTL lacks. For each side
the SNR at the BER of 1.96 x 10^-4 is taken between the two points that bracket it, with
the logarithm of the BER linear in the SNR. Both points must hold at least 100 bit
errors. The run fails when either side does not bracket the target with enough errors,
or when the RTL needs more than 0.5 dB above the model. ``--model-only`` runs the model side alone, which
cannot pass. The results go to ``build/<build>/measure/loss.txt``.

Every point also gives the bit errors of the model as the RTL is built
(``BUILT_RECEIVER``), and the run reports that model's SNR at the target too. It splits
the loss between the missing steps and the RTL's own arithmetic, and decides nothing.
``agc_loss.py --trace <SNR>`` decodes one point with the model alone, once as
specified, once without the decision update, once without the copy alignment and once
as built. It counts the bit errors in three bands of blocks, by how close the block's
chain nearest to half a sample lies to it: within 0.05 sample (floor), from 0.05 to
0.105 sample (near), and further (other). The trace goes to
``build/<build>/measure/trace_<modulation>_<SNR>.txt``.

Every point is also decoded with the known-channel bound of ``agc_bound.py``, which
decides nothing. For each frame and stream the script renders the same channel once
more without noise, from a probe of one chip in every 512 on that stream alone. The
receiver derotates and interpolates the probe with its own timing, CFO and held
phase, so a 512-chip window centred on a probe chip gives the channel of that instant
in every bin, folded band edge and interpolator included. The bound equalizes each
block with the channel at the block's centre, the noise variance of the channel model
(the thermal noise at the ADC scale plus the ADC's rounding), the bias of its own
weights on that channel and no GI phase. Detection, timing, CFO and the interpolator
stay the receiver's own. Each point's line gives ``bound_errors`` and the run gives the
bound's SNR at the target. The bound made our model-only runs of the grid about 15
(small build) and 47 (large build) CPU-minutes longer.

The floor ladder (``agc_bound.py``, the last step of ``make measure``) takes the
equalizer's estimates back one at a time, from the bound to the receiver as specified.
Each step keeps the estimates taken back before it.

=========  ==================================================================
step       estimate taken back
=========  ==================================================================
``cef``    channel at the CEF: the denoised CEF estimate, carried to the block
           by the true change of each chain
``fold``   fold model: the tracker's factor ``q`` with the true chain phase and
           the true residual delay, in place of the true change
``delay``  residual delay: the block's ``d_b`` from the fine SCO and the slips
``phase``  chain phase: the tracker's ``psi_c``, starting phase and decision
           update
``bias``   bias: the frame's ``beta``
``gi``     GI phase: the GI phase loop in place of the true common phase
``noise``  noise: the frame's ``sigma^2`` from the CIR lags outside the cut
=========  ==================================================================

Two causes are not estimates and stay in the bound. The change of the channel within
a block is measured by the drift-noise variants below, and the spline at its held
phase by the windowed-sinc variant. After the last step the script runs the model
receiver itself. At 64-QAM and 40 dB its
bit errors equal those of the model side of the loss step in both builds, and in the small
build its decisions were compared bit for bit. The variants below change one thing against the bound or the model and are
named by ``--steps``.

==========================================  ==========================================
variant                                     change
==========================================  ==========================================
``bound_noise_estimate``                    bound with the frame's ``sigma^2`` estimate
``bound_ideal_interpolator``                bound with a windowed sinc of 128 taps in
                                            place of the spline, at the same positions
``bound_no_drift_noise``                    bound without the drift noise of the
                                            band-edge weights
``bound_noise_estimate_no_drift_noise``     both of the above
``model_no_drift_noise``                    model receiver without the drift noise
``model_phase_noise``                       model receiver with the chain-phase term at
                                            a spread of 0.01 sample in the drift noise
``model_edge_noise_4``                      model receiver with ``sigma^2`` four times
                                            larger in the band-edge bins
``model_true_phase``                        model receiver with the true chain phase
``model_true_phase_no_drift_noise``         the same without the drift noise
``model_noise_half``                        model receiver with the frame's ``sigma^2``
                                            estimate halved
``model_noise_double``                      the same, doubled
``model_noise_true_double``                 model receiver with twice the true noise
``model_track_latency_1``                   model receiver with a tracker latency of one
                                            block
==========================================  ==========================================

``--noise-trace`` prints the frame's noise estimate over the thermal and ADC noise of
the renders without the ladder.

``make measure`` runs every step and variant at 64-QAM and 40 dB
(``--modulation qam64 --snrs 40``) and writes ``build/<build>/measure/bound_qam64.txt``,
with the bit errors of every step split into floor, near and other blocks by the true
phase of the chain nearest to half a sample. The SNR at the target of a step is taken
as in the loss step from the points given in ``--snrs``.

Results
~~~~~~~

We ran the loss step and the bound step of ``make measure`` (``agc_loss.py`` and
``agc_bound.py --modulation qam64 --snrs 40``) in both builds on tree fc45058, whose RTL
and models are those of the release, with the decision update from every second block
and the drift noise in the band-edge weights. The table gives the SNR at the target BER
of 1.96 x 10^-4, with the smaller bit-error count of the two bracketing points in
parentheses, and for a curve that does not reach the target its BER at 40 dB. A point
holds 917,504 bits (16-QAM) or 1,032,192 bits (64-QAM) in the small build and twice as
many in the large build.

======  ==========  ================  ================  ================  ===========  ======
build   modulation  known-channel     model             RTL               loss         result
                    bound
======  ==========  ================  ================  ================  ===========  ======
small   16-QAM      21.04 dB (129)    21.28 dB (155)    21.42 dB (170)    0.14 dB      pass
large   16-QAM      20.85 dB (313)    21.42 dB (339)    21.56 dB (255)    0.13 dB      pass
small   64-QAM      38.44 dB (201)    not reached,      not reached,      not known    fail
                                      3.33e-4 at 40 dB  3.02e-4 at 40 dB
large   64-QAM      32.48 dB (403)    not reached,      not reached,      not known    fail
                                      2.02e-4 at 40 dB  2.09e-4 at 40 dB
======  ==========  ================  ================  ================  ===========  ======

- 16-QAM meets the 0.5 dB limit in both builds. The model as built equals the model
  within 0.01 dB, so the loss is the RTL's own arithmetic. Before the decision update,
  the drift noise and the copy alignment the large build lost more than 2.6 dB.
- 64-QAM cannot be measured, because the model levels off above the target BER in both
  builds: at 3.3 to 3.8 x 10^-4 from 35 dB on (small build) and at 2.0 to 2.2 x 10^-4
  from 36 dB on (large build), just above the target. The RTL levels off with it, at
  3.0 to 3.7 x 10^-4 and 2.1 to 2.4 x 10^-4, within 10 % of the model from 34 dB on. The
  known-channel bound now reaches the target in both builds and stays below it up to
  40 dB.

The floor ladder of the bound step splits the 64-QAM bit errors at 40 dB:

========================================  ===================  ===================
step or variant                           small build          large build
========================================  ===================  ===================
bound                                     1.73e-4 (179)        1.03e-4 (212)
``cef`` taken back                        1.98e-4 (204)        1.06e-4 (218)
``fold`` taken back                       2.01e-4 (207)        1.05e-4 (216)
``delay`` taken back                      2.00e-4 (206)        1.05e-4 (216)
``phase`` taken back                      3.79e-4 (391)        2.19e-4 (452)
``bias`` taken back                       3.80e-4 (392)        2.23e-4 (461)
``gi`` taken back                         3.81e-4 (393)        2.22e-4 (458)
``noise`` taken back, the model           3.33e-4 (344)        2.02e-4 (416)
``bound_noise_estimate``                  1.85e-4 (191)        1.04e-4 (215)
``bound_ideal_interpolator``              2.21e-4 (228)        0.96e-4 (199)
``bound_no_drift_noise``                  4.42e-4 (456)        2.29e-4 (473)
``bound_noise_estimate_no_drift_noise``   2.09e-4 (216)        1.14e-4 (236)
``model_no_drift_noise``                  3.91e-4 (404)        2.97e-4 (612)
``model_phase_noise``                     3.37e-4 (348)        1.99e-4 (411)
``model_edge_noise_4``                    3.43e-4 (354)        2.04e-4 (420)
``model_true_phase``                      2.17e-4 (224)        1.12e-4 (231)
``model_true_phase_no_drift_noise``       2.27e-4 (234)        1.22e-4 (251)
``model_noise_half``                      3.57e-4 (368)        2.16e-4 (445)
``model_noise_double``                    3.31e-4 (342)        1.89e-4 (390)
``model_noise_true_double``               3.65e-4 (377)        2.12e-4 (438)
``model_track_latency_1``                 2.97e-4 (307)        1.17e-4 (241)
========================================  ===================  ===================

- The drift noise takes the bound from 4.42e-4 to 1.73e-4 (small build) and from
  2.29e-4 to 1.03e-4 (large build), below the target. Every bit error of the bound lies
  in a floor block.
- Of the estimates only the chain phase adds much, 90 % (small build) and 109 % (large
  build) of the bit errors before it. With the true chain phase the model reaches
  2.17e-4 and 1.12e-4. The CEF estimate, the fold model, the residual delay, the bias
  and the GI phase each move the count by less than 15 %.
- The frame's noise estimate reads 3.5 to 4.8 (small build) and 3.2 to 4.0 (large
  build) times the thermal noise. It takes away 12 % and 9 % of the bit errors before
  it, and with the true noise the model makes more bit errors than with the estimate
  (tracker note, Limits), so the drift noise does not make the excess unnecessary.
  Halving or doubling it moves the count by 7 % at most.
- The decision update is used eight blocks after its block, from every second block. A
  latency of one block would give 2.97e-4 and 1.17e-4, the second below the target.
- The windowed sinc in place of the spline raises the small build's bound and lowers the
  large build's by 6 %, so the spline is not the cause of the floor.

Detection and false starts on the RTL
-------------------------------------

``make measure`` runs ``agc_measure.py``, which writes its case folders to
``build/<build>/measure/`` and runs the testbench in its measuring mode.

- Detection: 2,000 QPSK frames of one block at -5 dB SNR, in 20 runs of 100, 3000 noise
  samples apart, each with a CFO drawn from -9 to +9 MHz and an integer delay of 0 to 7
  samples. A frame is detected when a record carries its boundary within two samples.
  The rate per chain comes from ``DET_MASK`` and the rate per stream from ``STF_MASK``
  of those records. The reported rate is the lowest over frames and streams, with its one-sided 95 %
  Clopper-Pearson lower bound. With no miss in 2,000 frames that bound is 99.85 %. The
  run fails below 99 %.
- False starts: 3x10^7 noise samples per chain, in six runs of 5x10^6 that each start
  from reset. ``STARTED`` (frames started on noise) and ``FALSE_START`` (recurring
  candidates released) are read over AXI4-Lite at the end of every run and added up.
  With no start in 3x10^7 samples, the one-sided 95 % upper bound of the rate is one
  per 10^7. The run fails when the rate is above one per 10^7 or a started frame left
  no record.

Random regression
-----------------

A case entry with ``random`` (``seed``, ``max_frames``, ``max_blocks``) is drawn by
``agc_random.py`` when the case is generated. Every frame gets a modulation, a block
count, a CFO within +-8.8 MHz, an integer delay of 0 to 7 and a gap from 64 to 3000
samples. The case has one SNR, because its noise level follows the first frame, drawn
up to 40 dB from a floor at which its highest modulation decodes without error (18, 26
and 32 dB). About one frame in seven is cut in its final GI or last block, and one in
nine is preempted in its data by the next frame. The LLR sink is ready in 88 to 100 %
of cycles at random, or stalled for up to 128 of every 1024 cycles, and the status sink
is ready in 88 to 100 % of cycles. A case with a cut or a preemption compares its hard
decisions statistically. Gain requests are checked as in the bad-input cases.

Every draw also takes an SCO within +-60 ppm and a fractional delay per chain. With
``RESAMPLER`` set in ``agc_random.py``, which is the default, every frame takes the drawn
delay scaled into a quarter of a sample and the case keeps the default ``SCO_K``, so
its SCO follows the CFO as in the directed cases. The drawn SCO only keeps the random
stream in step, because the receiver takes its SCO from the CFO. A case with a 64-QAM
frame and no cut or preemption is written with ``"exact": "floor"``. Without the switch
every random case writes ``SCO_K = 0`` and the case writer's own delay, and the switch
changes no other draw of a seed. With the switch set, the model with the tracker
decoded ``random_1`` to ``random_3`` and 37 of the 40 long runs as their cases expect.
``random_long_108`` to ``random_long_110`` of the large build had one or two bit errors
outside the 64-QAM blocks near half a sample (known issues). With the case writer
running the model as the RTL is built, ``random_1`` to ``random_3`` pass against the
RTL in both builds. The long runs were run against the RTL block by block in both
builds (above), and 8 of the 40 fail.

A draw that the case writer refuses (an abort too close to a block end) moves to the
next draw of the same seed. The expanded case is written to ``case.json`` in the case
folder, so a failing seed can be copied into ``cases.json`` as a directed case. CI runs
``random_1`` to ``random_3`` (up to two frames of four blocks), and ``make measure``
runs ``random_long_101`` to ``random_long_120`` (two to four frames of up to 32 blocks).

Test plan
---------

All cases run in the small build and, unless marked, in the large build too. The
default list (``dv/tests/tests.txt``) is what CI runs. Cases marked as measuring runs
are too long for it and are run by hand before a release. The covers column names the
requirement or the design review row (``design_review.rst``).

Top-level cases start the design two-state from a random state. The cases that cut, stop
or restart a frame in its L-STF, STF or CEF, drop an input cycle there, or preempt it,
run a second time from a four-state start with every flop unknown (rows of kind
``top-x``, reported as ``<case>.x``), so that an unknown descriptor or record bit fails
the frame sequencer's checker or the sinks.

.. list-table::
   :header-rows: 1
   :widths: 22 40 24 14

   * - test
     - what it checks
     - covers
     - build
   * - ``selftest``
     - model invariants listed above
     - N delta and zero mate terms, counted rank, slip count, DR-5
     - model
   * - ``clean_qpsk``, ``clean_qam16``, ``clean_qam64``
     - high-SNR frame with CFO up to 8.3 MHz, exact bits, record; ``clean_qam64``
       without SCO and with an integer delay
     - end-to-end function, first-LLR latency (``frames.txt``)
     - both
   * - ``sco_qam16_9mhz``
     - 8.9 MHz with the SCO tied to it (59 ppm), exact bits, full-band pulse
     - DR-4, SCO
     - both
   * - ``drift_qam16_9mhz``, ``drift_qam64_9mhz``
     - 8.9 MHz and 59 ppm, 64 blocks of 16-QAM (exact bits) and of 64-QAM (floor
       rule), random delay per chain, raised-cosine pulse
     - R5-1, R5-4, SCO
     - both
   * - ``drift_plus60_qam64``, ``drift_minus60_qam64``
     - +-60 ppm, 256 blocks of 64-QAM, random delay per chain, floor rule, slip
       counts and FRAC_TIMING
     - R5-2, R5-4, R5-5
     - both
   * - ``drift_plus60_qam64_long``, ``drift_minus60_qam64_long``
     - the same over 4096 blocks (measuring runs outside CI)
     - R5-4, elastic buffer depth
     - both
   * - ``drift_slip_block_qam16``
     - 60 ppm 16-QAM with held-mode slips in the GI beats of a data block, exact bits
     - slip on a block boundary, R5-4
     - both
   * - ``drift_beta010_qam16``
     - +60 ppm 16-QAM, random delay per chain, raised cosine of excess bandwidth 0.1
       with its own fold-ratio table, exact bits
     - pulse shape, R5-4
     - both
   * - ``drift_beta010_table020_qam16``
     - as ``drift_beta010_qam16`` with the reset table of 0.2
     - fold-ratio table mismatch
     - both
   * - ``fold_copy_fields_qam16``
     - seven frames of 16 blocks, 16-QAM at +-60 ppm, random delay per chain, raised
       cosines of 0.2 and 0.1 in turn, most 200 samples apart; the next frame's table
       is copied in the L-STF, STF, CEF and block 0 of a frame, between two frames and
       in block 0 of a frame that the last one preempts, exact bits but for the two
       blocks under the preempting L-STF, so every frame must decode with the table of
       its start
     - R5-24, fold-table snapshot
     - both
   * - ``echo_off_grid_qam16``
     - -60 ppm 16-QAM, random delay per chain, an echo of -15 dB at 10.5 chips on
       every chain
     - echo off the chip grid, R5-4
     - both
   * - ``drift_half_sample_qpsk``, ``drift_half_sample_qam16``
     - every chain exactly half a sample late, +60 and then -60 ppm, exact bits
     - half a sample, R5-2, R5-6
     - both
   * - ``spread_past_span``, ``spread_inside_cut``
     - an echo past the cut (delay-spread warning, BER against the model) and one
       past the 52-lag span but inside the cut (no warning, exact bits)
     - R5-3, delay spread
     - both
   * - ``selftest_drift``
     - the tracker's band-edge prediction on a noiseless render, and the model
       decoding the drift cases with errors only near half a sample and with more
       errors without the tracker
     - R5-4
     - model
   * - ``sco_qam64_9mhz``
     - -8.9 MHz and -59 ppm at 64-QAM, BER against the model
     - DR-4, SCO
     - both
   * - ``selftest_sco``
     - the model decodes the two 60 ppm 64-QAM cases with the delay correction and
       with more errors without it
     - SCO, held phase, delay correction
     - model
   * - ``sco_plus60_qam64``, ``sco_minus60_qam64``
     - +60 and -60 ppm (7.2 MHz with the SCO_K of a 120 GHz carrier), 256 blocks of
       64-QAM, random fractional delay, exact bits, slip counts and FRAC_TIMING
     - SCO, slips, elastic buffer
     - both
   * - ``sco_plus60_qam64_long``, ``sco_minus60_qam64_long``
     - the same over 4096 blocks, about 126 slips (measuring runs outside CI)
     - SCO, elastic buffer depth
     - both
   * - ``slip_block_boundary``, ``slip_block_boundary_4x4``
     - 60 ppm QPSK frame with held-mode insertions, each between two FFT windows in the
       GI beats of a data block (``slip_edge``), BER against the model
     - slip on a block boundary
     - small, large
   * - ``slip_grid_boundary``
     - +60 and -60 ppm QPSK frames with ``n_t = -6``: a free-mode insertion at
       ``p_b + 513``, then one held-mode slip each on a window start of the grid, slip
       counts without tolerance (``slip_exact``), exact bits. In the large build chain
       3 locks frame 1 on its precursor and verifies first, so the boundary is taken 6
       samples after the reference report, and the other chains' MAIN_TONE entries of 6
       are checked within 6 of 0
     - slip on a block boundary, staged loads, grid from ``n_t``, boundary on the main
       path
     - both
   * - ``precursor_lock_chain0``
     - 16-QAM frame with a -8 dB precursor at lag -6 on chain 0 alone, which locks on
       it and verifies one beat before the other chains: boundary on the main path,
       ``n_t = -6``, START_IDX on the precursor, MAIN_TONE within 6 of 0, exact bits
     - boundary on the main path after a precursor lock
     - both
   * - ``half_sample_sco_qam64``
     - 64-QAM at +60 and -60 ppm, every chain exactly half a sample late at the boundary
       chip, main tone checked clear, BER against the model
     - fractional timing of exactly half a sample
     - both
   * - ``half_sample_timing``
     - 0.45 sample on every chain, FRAC_TIMING within 0.1 sample, BER against the
       model
     - quadratic-regression timing
     - both
   * - ``chain_lock_split_half``
     - twelve 2-block QPSK frames 600 chips apart, one path per chain 10.5 samples late
       on every chain (``either_tone``): error 0 and exact bits in every frame, also
       where the chains lock their main tones on different neighbours, BOUNDARY_IDX,
       START_IDX and MAIN_TONE within one sample, each chain's timing and the FFT
       window against the model's
     - fractional timing of exactly half a sample, per-chain MAIN_TONE and FRAC_TIMING
     - both
   * - ``chain_offset_late``, ``chain_offset_early``
     - 2-block QPSK frames 600 chips apart, one path per chain at 10 samples, chain 1's
       0.8, 1, 2 and 3 samples later (1 and 3 samples earlier, locked in the same beat as
       chain 0, which stays the reference): error 0 and exact bits, START_IDX,
       BOUNDARY_IDX and ``n_t`` of the model, MAIN_TONE within the chains' lock spread
     - per-chain delay, per-chain MAIN_TONE and FRAC_TIMING
     - both
   * - ``cfo_ambiguity_sco``
     - 13.7 MHz with its 91 ppm SCO at the default carrier, exact bits
     - frequency plan, SCO
     - both
   * - ``random_2_sco``
     - ``random_2`` as drawn with ``RESAMPLER`` set, exact bits, record and slips
     - SCO, quadratic-regression timing
     - both
   * - ``lstf32_qam16``
     - 32-chip L-STF: 16-QAM at -6.2 MHz, then QPSK at 19.5 MHz, which lies outside
       the 64-chip range, exact bits and records
     - ``N_L = 32``, coarse CFO range
     - both
   * - ``stf_cef256``
     - 256-chip STF and CEF: 16-QAM at 5.3 MHz, then 64-QAM at -7.9 MHz, exact bits
     - ``N_S = N_C = 256``
     - both
   * - ``mixed_lengths``
     - 32-chip L-STF, 256-chip STF and 128-chip CEF, one 16-QAM frame, exact bits
     - lengths in combination
     - both
   * - ``range_clamped``
     - FRAME0 to FRAME2 written with fields out of range (``K_L = 9``, ``K_S = 10``,
       modulation 3, ``R_S = 10``, ``N_B = 0``), decoded with the clamped values
     - range clamping at APPLY
     - both
   * - ``preempt_lstf32``
     - QPSK frame with a 32-chip L-STF preempted in data block 3 by a second frame,
       BER against the model
     - preemption at ``N_L = 32``
     - both
   * - ``length_change``
     - three frames with every length and ``S_L`` rewritten between them (64, 32 and
       64 chips of L-STF), exact bits
     - search vector reload between frames
     - both
   * - ``cfo_over_limit``
     - 11 MHz, decoded, CFO range warning set
     - frequency plan
     - both
   * - ``cfo_ambiguity_inside``
     - 13.70 MHz, decoded, CFO range warning set
     - corner: offset at the 64-chip limit
     - both
   * - ``cfo_ambiguity_alias``
     - 13.80 MHz aliases to -13.70 MHz, the STF peak is lost, stream-count abort with a
       terminator beat
     - corner: offset at the 64-chip limit
     - both
   * - ``noise_only``
     - 10^6 noise samples, no record and no output
     - false starts, noise-only input
     - both
   * - ``preempt_data``
     - second preamble in block 3 of frame 1: three blocks, terminator, ``PREEMPTED``,
       frame 2 decoded
     - second preamble mid-frame, R2-1, invariant: one record and one TLAST per frame
     - both
   * - ``preempt_cef``
     - second preamble in the CEF: terminator only, ``PREEMPTED``, frame 2 decoded
     - corner: preamble during the CEF
     - both
   * - ``preempt_cef_lead_counter``
     - a CEF cut after 144 chips and a preamble at the next sample, whose first L-STF
       period gives chain 0's counter two samples after the new main path one hit
       ahead: frame 2 starts a period early on its main path and is decoded exactly
     - corner: preamble during the CEF, R5-33
     - both
   * - ``preempt_frac_early``
     - data cut 808 chips after the data start and a preamble at the next sample, with
       chain 0's path 0.367 sample before a sample: frame 2 starts on its main path and
       is decoded exactly
     - corner: preemption with a fractional path, R5-34
     - both
   * - ``lstf_restart``
     - a preamble starts 3 periods and 23 chips into another L-STF, which stops after
       8 periods: the first frame ends with ``PREEMPTED`` and a terminator only, the
       second is decoded with its own boundary
     - R2-4
     - both
   * - ``lstf_cut_no_boundary``
     - an L-STF cut after 10 periods with a dropout level of 0: ``NO_BOUNDARY`` after
       ``R_L + R_X`` periods, then a clean frame
     - boundary timeout
     - both
   * - ``boundary_without_peak``
     - a quadrature sequence orthogonal to ``S_L``, 12 dB above the L-STF, in the
       inverted period of every stream: no chain has its peak there, the boundary is
       found in that period and the frame is decoded with exact bits
     - boundary test on the combined AC, R3-10
     - both
   * - ``preempt_near_lock``, ``joined_stream_count``
     - a preamble one sample before the locked phase of a cut L-STF joins the frame.
       With its peak off the locked phase the frame ends NO_BOUNDARY, and in the small
       build chain 0 verifies on the joined STF past the quiet window and that frame
       ends STREAM_COUNT. With chain 0 0.45 sample late the new inverted period passes
       the boundary test at the locked phase, chain 1 fails its STF check and the frame
       ends STREAM_COUNT, then a clean frame
     - R3-6, quiet window, STREAM_COUNT of a joined preamble
     - both
   * - ``preempt_near_lock_after``
     - as ``preempt_near_lock`` with the new main path one sample after the locked
       phase: ``NO_BOUNDARY`` with ``LONG_LSTF``, which ``preempt_near_lock`` and
       ``joined_stream_count`` carry as well and ``lstf_cut_no_boundary`` does not
     - R3-6, joined preamble shown in the record
     - both
   * - ``chain_missing_lstf``
     - chain 1 faded by 60 dB up to the boundary: ``DET_MASK`` without it,
       ``CHAIN_MISSING``, exact bits
     - chain-missing warning
     - both
   * - ``delay_spread_cut``
     - ``L_CIR = 16`` and an echo at +24 chips 6 dB below the main tap:
       ``DELAY_SPREAD``, BER against the model
     - delay-spread warning
     - both
   * - ``strong_echo_lstf``
     - as ``echo_beyond_window`` with the reset value of DET1, so the echo's own L-STF
       peaks recur ``K_P`` times while the main peak stays locked: no preemption, the
       frame is decoded
     - R2-4, corner: echo at another chip phase
     - both
   * - ``missing_stream``
     - stream 2 silent in the STF: ``STREAM_COUNT``, terminator
     - stream-count check
     - both
   * - ``truncated_last_block``
     - transmitter stops in the last block: all blocks, TUSER on the last beat,
       truncation warning
     - DR-8
     - both
   * - ``truncated_final_gi``
     - transmitter stops in the final GI: as above
     - DR-8
     - both
   * - ``truncated_cef``
     - ``N_B = 1``, transmitter stops after two CEF segments: the dropout rule fires
       before the CEF power check, so ``INPUT`` and a terminator
     - DR-8, dropout in a frame
     - both
   * - ``cef_missing``
     - as ``truncated_cef`` with a dropout level of 0, so the CEF power check ends the
       frame with ``NO_CEF`` and a terminator
     - CEF missing
     - both
   * - ``gi_missed_run``
     - 8 QPSK blocks cut in block 2 with a dropout level of 0: ``K_G`` missed GIs in a
       row end the frame with ``TRUNCATED`` after 6 blocks, without the truncation
       warning
     - GI tracking abort
     - both
   * - ``echo_beyond_window``
     - ``W_P = 32``, QPSK, an echo at +96 chips 6 dB below the main tap on every
       diagonal CIR, outside the captured lags: decoded (BER below 2 %), one record
       with ``GI_ERROR`` set, TLAST on the last beat. ``K_P = 0`` keeps the echo's
       L-STF peaks from preempting the frame
     - R2-3
     - both
   * - ``back_to_back_mod_change``
     - 16-QAM then 64-QAM 200 samples later, writes and APPLY between them
     - DR-7
     - both
   * - ``weight_hold_stall``
     - two 16-block QPSK frames 64 samples apart, one 640-cycle LLR stall that holds
       frame 1's last blocks in the output FIFO while frame 2's CIR arrives: both
       frames exact
     - DR-6
     - both
   * - ``llr_stall_back_to_back``
     - two 16-block 16-QAM frames, LLR sink stalled 600 cycles every 3000 (20 %, above
       the allowance)
     - DR-6, beyond the backpressure allowance
     - both
   * - ``backpressure_qam64``
     - 64 blocks of 64-QAM, sink ready 87 % of cycles, lossless
     - DR-2, output rate target
     - both
   * - ``burst_stall_qam64``
     - 256 blocks of 64-QAM, sink stalled 128 of every 1024 cycles (12.5 %), lossless
       with no abort
     - R2-2, output rate target
     - both
   * - ``backpressure_qam64_long``
     - as ``backpressure_qam64`` with 4096 blocks (measuring run outside CI)
     - DR-2
     - both
   * - ``full_rate_long``
     - 256 blocks of 64-QAM, sink always ready, no gap and no overflow
     - DR-1, throughput target
     - both
   * - ``status_stall_short_frames``
     - ten one-block frames, status sink ready 2 % of cycles, every record in order
     - DR-9, invariant: one record per frame
     - both
   * - ``terminator_reservation``
     - LLR sink stalled for its first 13000 cycles, status sink ready: a 12-block
       64-QAM frame fills 504 beats of the 512-beat output FIFO, eight frames cut in the
       CEF reserve the last eight beats for their terminators (``INPUT``), two clean
       frames during the stall find no terminator beat and do not start, and two frames
       after the stall start as usual
     - R2-5, DR-9, invariant: one record and one TLAST per started frame
     - both
   * - ``desc_queue_stall``
     - LLR sink stalled for its first 34600 cycles, status sink ready, eleven 38-block
       QPSK frames at 28 dB 400 to 800 chips apart: the first admits 36 blocks and
       waits, seven started behind it reserve the last seven beats and end with
       ``OVERFLOW`` and no block, three count in ``MISSED_DET``; after the stall the
       first completes with 38 blocks, the seven records and terminators follow in
       order, and a later frame decodes exactly
     - R2-5, DR-9, invariant: one record and one TLAST per started frame
     - both
   * - ``reset_mid_traffic``
     - reset while frame 1's last blocks are in the back end, registers rewritten,
       only frame 2 expected, an access in the first cycle after each reset
     - reset under traffic, access after reset
     - both
   * - ``irq_clear_collision``
     - four QPSK frames: a record sets RECORD while masked, enabling raises ``irq``, a
       clear lowers it, then bursts of back-to-back clears around a completed frame's,
       a stream-count abort's and a CFO warning's record pushes, the last with RECORD
       masked; at least one clear must meet a push
     - interrupt set, enable, clear and the clear-and-set collision
     - both
   * - ``precursor_edge``
     - -3 dB precursor at lag ``-W_P`` with ``r_p = 4.0``: ``n_t = -16``, exact bits
     - corner: precursor on the window edge
     - small
   * - ``ber_qam16``, ``ber_qam64``
     - four 64-block frames at the model's BER 1.96e-4 SNR, BER below the model's BER
       at 0.5 dB less
     - implementation-loss target
     - small
   * - ``tone_isr_m20_qam16``, ``tone_isr_m10_qpsk``
     - a tone from the first sample at -20 dB (16-QAM) and -10 dB (QPSK) against the
       signal: decoded exactly, gain requests and counters
     - narrowband interferer, ``spec.rst``
     - both
   * - ``tone_isr_p20_idle``, ``tone_isr_p30_idle``
     - a tone at +20 and +30 dB from the first sample: no record, no output, no frame
       started
     - narrowband interferer, ``spec.rst``
     - both
   * - ``tone_mid_frame_m10``, ``tone_mid_frame_p20``
     - a tone starting in the data at -10 dB (decoded exactly) and at +20 dB (it clips
       the ADC, ``INPUT`` with the blocks before the saturation event and a terminator)
     - narrowband interferer, saturated ADC
     - both
   * - ``saturate_idle``
     - the ADC clipped at full scale for 8900 samples before a frame: saturation events
       counted, gain requests of -16 dB every other window, the frame decodes after
     - saturated ADC
     - both
   * - ``saturate_frame``
     - the gain rises 20 dB in block 1: saturation event, ``INPUT`` with one block and a
       terminator
     - saturated ADC
     - both
   * - ``dropout_data``
     - ``T_drop = 8``, ADC at zero from block 2 for 1500 samples: ``INPUT`` with two
       blocks and a terminator
     - dropout in mid-frame
     - both
   * - ``dropout_fine_in_flight``
     - ``R_L = 16``, chain 1 at zero for 80 beats from STF chip 1136: the dropout event
       ends the frame with ``INPUT`` while the fine step's CORDIC operation is in flight,
       no result of it after the clear, then a frame decoded exactly
     - dropout in the STF, abort with a CORDIC result in flight
     - both
   * - ``stop_lstf``, ``stop_stf``, ``stop_cef``, ``stop_data``
     - RUN cleared in the L-STF, the STF, the CEF and block 3 of a 16-QAM frame:
       ``STOPPED`` with no block (three in the data) and a terminator, counters and
       IRQ_STATUS, then RUN set again and a frame decoded exactly
     - RUN cleared during a frame
     - both
   * - ``abort_last_block``
     - a dropped cycle on chain 1 in the only block of a 1-block frame and RUN cleared in
       the last block of a 2-block frame, 160 samples before each frame's end:
       ``TRUNCATED`` with no block and ``STOPPED`` with one block, each with its
       terminator, then a frame decoded exactly
     - an abort in the last block while the CIR feed may still run
     - both
   * - ``overflow_qam64``, ``overflow_qpsk``
     - LLR sink stalled for its first 5000 and 7000 cycles under a 24-block 64-QAM and a
       48-block QPSK frame: ``OVERFLOW`` with the first 12 and 36 blocks decoded
       exactly and a terminator, then a frame after the stall decoded exactly
     - block buffer overflow, blocks delivered before it
     - both
   * - ``dropped_cycle_lstf``, ``dropped_cycle_stf``, ``dropped_cycle_cef``,
       ``dropped_cycle_data``
     - one ADC line with chain 0, every chain, chain 1 and chain 1 not valid in the
       L-STF, the STF, the CEF and block 2 of a 16-QAM frame: ``TRUNCATED`` with no
       block (two in the data) and a terminator, counters, then a frame decoded exactly
     - a dropped input cycle in a frame
     - both
   * - ``dropped_cycle_count``
     - twelve frames each ended by one dropped cycle, in turn in the L-STF, STF, CEF and
       data, then a frame decoded exactly: ``DROPPED_CYCLE`` must count all twelve,
       more than the counter check's 8-cycle allowance (known issue)
     - ``DROPPED_CYCLE`` inside a frame
     - both
   * - ``dropped_cycle_after_reset``
     - every chain valid before, during and after a reset of 3 cycles between two
       frames, ``DROPPED_CYCLE`` read with its AR in the first cycle after the reset:
       it reads 0, then a clean frame
     - counters at their reset values after reset
     - both
   * - ``level_step``
     - the idle level steps by +18, +40 and -40 dB: every gain request and its step
       against the model
     - level step, gain requests
     - both
   * - ``level_sweep_qam16``
     - ten 2-block 16-QAM frames at 24 dB, one path per chain, the level stepped
       between frames from 6.5 dB below ``P_target`` to 17 dB above it, inside the
       8 dB gain hold and above it: records and LLRs against the model, ``GI_ERROR``
       clear, and every chain's ``cir_nvar`` within 0.5 dB of the model's
     - any level inside the gain hold, noise variance, ``GI_ERROR``
     - both
   * - ``golay_rewrite_mid_frame``
     - ``GOLAY_L``, ``GOLAY_CEF`` and ``GOLAY_MATE`` rewritten with APPLY in block 2 of
       frame 1: frame 1 decodes with its snapshot, frame 2 with the new vectors
     - DR-7
     - both
   * - ``reset_lstf``, ``reset_cef``, ``reset_data``
     - reset in the L-STF (the rest of the L-STF is found again and the frame decodes),
       in the CEF and in the data, then an access in the first cycle after reset and a
       clean frame
     - reset under traffic, access after reset
     - both
   * - ``reset_lstf_late``, ``reset_stf``, ``reset_idle``, ``reset_back_end``
     - reset in the L-STF after the frame has started, 128 chips into the STF, between
       frames after the first has drained, and while a 64-QAM frame's blocks wait in the
       back end, then the access after reset and a clean frame. The reset of
       ``reset_stf`` comes before the boundary is taken, so the sequencer is still in
       its L-STF state, and chain 0 verifies on the rest of the STF and starts a frame
       that ends STREAM_COUNT
     - reset in every frame phase
     - both
   * - ``reset_one_cycle``
     - configuration written and RUN set, then ``rst_n`` low for exactly one cycle in
       frame 0's L-STF: no checker fires across the reset, the L-STF is found again and
       both frames decode
     - the shortest reset
     - both
   * - ``reset_lstf_state``, ``reset_stf_state``
     - reset 12 L-STF periods into a frame, four periods after its start, with the
       sequencer in its L-STF state, where the 20 periods left are found again and the
       frame decodes. Reset 12 STF periods into a frame, with the sequencer in its STF
       state, where the 256 chips left are too short to verify. A clean frame follows
       each
     - ``cg_reset.cp_phase`` bins ``lstf`` and ``stf``
     - both
   * - ``reset_axil_write``
     - reset while an AXI4-Lite write of FRAME0 is in flight (required), then the access
       after reset and a clean frame with the rewritten set
     - reset during a write
     - both
   * - ``reset_status_record``
     - status sink ready 1 % of cycles, reset while a record is half sent (required),
       then a clean frame
     - reset in a status record
     - both
   * - ``random_1`` to ``random_3``
     - seeded random frames, see above
     - regression
     - both
   * - ``random_long_101`` to ``random_long_120``
     - as above with longer frames (measuring runs outside CI)
     - regression
     - both

The model-level measurements above (``agc_stats.py``) are measuring runs outside CI
as well.

Known issues
------------

A test that fails on this tree is listed in ``dv/tests/known_issues.txt`` with the
checks that it fails, how far, and the traced cause. A row reads

.. code-block:: text

   test  build  check<=figure[,check<=figure]  reason

with ``small``, ``large`` or ``all`` as the build. The figure is the most that the
failure may reach, in the units of the table below. ``dv/run_tests.py`` reports a listed
test as KNOWN only when it fails by its listed checks alone, each within its figure. Any
other failure of the test reads FAIL: another check of the testbench (a lost record, an
abort code, a missing TLAST), a design assertion, a time-out, a crash or a failed case
generation. A listed test that passes is reported as a pass with a note. The runner
stops with an error on a row that names no check, so a row in the older form (test,
build, reason) is seen at once. Rows of the coverage run differ (see Coverage and
formal).

check   failure in the testbench's log                        figure
======  ===================================================  ==========================
bits    hard bits of a beat that must match exactly           bit errors summed over
        (``beat N hard bits ..., expected ...``)              these beats
block   a block compared by count over its limit              largest excess over the
        (``frame F block B: E bit errors ...``)               limit, from
                                                              ``block_errors_s<k>.txt``
flips   a stream's marginal flips over its limit              largest excess, from
                                                              ``result.txt``
snr     a record whose only differences are SNR fields        largest distance from the
        outside their bounds                                  bound, 1/256 dB
nvar    a chain's noise variance on the CIR stream outside    largest distance from the
        the case's window (``frame F noise variance ...``)    window, UQ18.6
ber     the case's BER over its limit                         excess, ppm
model   a decoding check of ``selftest_sco`` or               most bit errors that such a
        ``selftest_drift``                                    check reports
======  ===================================================  ==========================
=======
=========  ===================================================  ==========================
check      failure in the testbench's log                        figure
=========  ===================================================  ==========================
bits       hard bits of a beat that must match exactly           bit errors summed over
           (``beat N hard bits ..., expected ...``)              these beats
block      a block compared by count over its limit              largest excess over the
           (``frame F block B: E bit errors ...``)               limit, from
                                                                 ``block_errors_s<k>.txt``
flips      a stream's marginal flips over its limit              largest excess, from
                                                                 ``result.txt``
snr        a record whose only differences are SNR fields        largest distance from the
           outside their bounds                                  bound, 1/256 dB
reference  a record whose only differences are its               largest distance from the
           ``START_IDX``, ``BOUNDARY_IDX`` and ``NT``            expected value or range,
                                                                 samples
nvar       a chain's noise variance on the CIR stream outside    largest distance from the
           the case's window (``frame F noise variance ...``)    window, UQ18.6
ber        the case's BER over its limit                         excess, ppm
model      a decoding check of ``selftest_sco`` or               most bit errors that such a
           ``selftest_drift``                                    check reports
=========  ===================================================  ==========================

A listed case is simulated with ``+error_prints=1000``, so that the testbench prints
every error that a long case makes and not only its first 20. The error count of
``result.txt`` must equal the errors that the listed checks account for (blocks over
their bound and streams over their flip limit are counted from ``result.txt``, the
others from the log), and a line of the simulation that names a source line with an
error or a fatal message, other than the testbench's closing count, fails the test. A
self-test passes the rule when every failing check is one of its decoding checks and its
closing count agrees. ``make coverage`` judges the listed cases the same way and leaves
those that fail as their rows expect out of the coverage.

Not covered yet
---------------

- implementation loss with SCO and fractional timing against an ideal interpolator,
  and BER cases for the large build,
- a tone between -10 and +20 dB, whose outcome the specification leaves open,
- clipping that starts before a frame and lasts into it, because whether the clipped
  L-STF verifies before the first saturation event is not fixed,
- counters across a reset (the reset cases do not check them),
- the loss of a gain request whose window closes in the eight lines before a reset,
  because no reset case closes such a window outside a frame,
- random cases with an SCO, until ``RESAMPLER`` is set,
- an ``OVERFLOW`` of the resampler buffer, which needs an SCO register value above
  about 30,500 over a frame of close to 4096 blocks (``interface.rst``) and is reached
  only in the resampler's unit test, with its wider rate port.

Coverage and formal
-------------------

Line and branch coverage of the RTL is measured with Verilator, once per build
(``make coverage BUILD=small`` and ``make coverage BUILD=large``). ``dv/coverage/run.py``
builds ``tb_top`` from ``dv/tb/tb.f`` with line and user coverage, runs every top-level
case of the build with ``+verilator+rand+reset+2 +verilator+seed+1``, runs every unit
test of ``tests.txt`` and merges the data, leaving out the cases that fail as their
known issues expect (above). The unit
benches start from a zero state, because ``make test`` runs them without a random
initial state. Everything goes to ``build/cov/<build>``.

The testbench is built once per build and every case reuses it. A unit bench does not
depend on the build, so its object in ``build/cov/units`` serves both builds and is
rebuilt only when a file under ``rtl``, ``dv/checkers`` or its own folder has changed.
A case folder that ``make test`` wrote (``build/<build>/tests/<case>``) is read as it
is while it is newer than the model and ``cases.json``, and otherwise the case is
generated into the coverage folder. ``COV_JOBS`` sets the parallel jobs (``JOBS``, the number of cores, by default).

``make coverage`` fails when any of these holds:

- lines or branches of the RTL, counted over the cases and the unit tests, are below
  90 %,
- a case does not pass, unless it fails as its known issue expects,
- a unit test does not pass, unless it is listed as ``coverage:<test>`` in
  ``dv/tests/known_issues.txt``,
- a cover point (below) is never hit over the cases of the build, unless it is listed
  there as ``cover:<point>``,
- the data holds no cover point at all.

A ``coverage:`` or ``cover:`` row gives the build and the reason and names no check.

The summary in ``build/cov/<build>/summary.txt`` lists lines and branches per RTL file,
the totals, the totals of the top-level cases alone and the hit count of every cover
point. A line or branch counts as hit when any instance of its module hits it.

A point is excluded only by a line of ``dv/coverage/exclusions.txt`` (file, line, point
kind, branch arm, reason). Every rule names code that cannot be reached: the
read-during-write arm of ``agc_ram_1r1w``, which returns X by the contract of the
register-file macro, the defaults of two state decodes whose spare codes are never
loaded, and the defaults of the CORDIC angle function and of three full tables. The
summary names a rule that matches no point, because an RTL edit has moved its line.

Cover points
~~~~~~~~~~~~

The test plan's cover points are covergroups and one cover property in
``dv/tb/agc_cover.sv``, which is bound into ``agc_top``. Each bin must be hit in each
build, and the hits of all cases of the build are added up.

.. list-table::
   :header-rows: 1
   :widths: 30 46 24

   * - point
     - bins
     - sampled at
   * - ``cg_outcome.cp_error``
     - each error code 0 to 8, with ``OVERFLOW`` from the block buffer (the resampler's
       overflow lies outside the supported SCO range, ``interface.rst``)
     - every record push
   * - ``cg_outcome.cp_final_gi_missed``
     - a completed frame with the truncation warning, whose final GI was missed
     - every record push
   * - ``cg_outcome.cp_missed_gi``
     - a completed frame with ``MISSED_GI`` above 0
     - every record push
   * - ``cg_warning.cp_warning``
     - each of the five warning bits
     - every record push
   * - ``c_missed_detection``
     - a detection with no free record slot
     - every cycle
   * - ``cg_modulation.cp_modulation``
     - QPSK, 16-QAM and 64-QAM
     - first beat of every equalized block
   * - ``cg_lengths.cp_lstf``, ``cp_stf``, ``cp_cef``
     - ``N_L`` of 32 and 64 chips, ``N_S`` and ``N_C`` of 128 and 256 chips
     - every frame start, from the frame's own set
   * - ``cg_slip.cp_boundary_slip``
     - an insertion and a deletion of chain 0 in the GI beats of a data block
     - every slip in a frame
   * - ``cg_backpressure.cp_stall``
     - 128 to 191 cycles (the GI fraction) and 192 or more with ``tready`` low on stream
       0, in a window where ``tvalid`` was high in at least half the cycles
     - end of every 1024-cycle window
   * - ``cg_bad_input.cp_kind``
     - clip and dropout events while idle and in a frame, gain requests up and down, a
       released false start, a preemption, APPLY during a frame and a chain not valid
       during a frame
     - every event
   * - ``cg_reset.cp_phase``
     - reset while idle, in the L-STF, STF, CEF and data, and with the sequencer idle
       but LLR output waiting (back end)
     - first edge that samples ``rst_n`` low
   * - ``cg_reset.cp_record``, ``cp_write``
     - reset inside a status record, reset with an AXI4-Lite write open
     - first edge that samples ``rst_n`` low
   * - ``cg_first_access.cp_write``, ``cp_read``
     - write and read handshakes in the first cycle after the initial reset and after a
       mid-run reset
     - end of the first cycle after reset

A tone cannot be told from other input at the ports or in the input conditioner, so
the tone cases are checked by their own expectations and have no cover point.

Results
~~~~~~~

Both builds were run on this tree with ``COV_JOBS=3`` on a shared 8-core machine whose
load average stayed between 17 and 37 throughout, so the times are long.

=========================  =====================  =====================
measure                    small build            large build
=========================  =====================  =====================
top-level cases counted    72 (5 known issues     65 (9 known issues
                           left out)              left out)
unit tests counted         14 of 15               14 of 15
lines                      3016 of 3034, 99.4 %   3019 of 3034, 99.5 %
branches                   1567 of 1599, 98.0 %   1576 of 1599, 98.6 %
lines, cases alone         2569 of 2893, 88.8 %   2647 of 2943, 89.9 %
branches, cases alone      1473 of 1503, 98.0 %   1526 of 1551, 98.4 %
cover points hit           48 of 52               48 of 52
testbench compile          394 s                  809 s
cases and unit tests       156 s (421 s CPU)      388 s (740 s CPU)
=========================  =====================  =====================

The last two rows were taken with the unit objects and the case folders already in
place, as they are after ``make test`` and the first build. A fresh run of the small
build, which compiled the testbench and the 15 unit benches and ran every case, took
652 s at 3 jobs once the load had fallen to about 12: 197 s for the testbench and
448 s for the unit benches and cases, of which the weights bench compile alone took
239 s on one core. It used 1434 s of CPU time. From these figures we expect about
6 minutes per build on 8 cores. Most of it is the C++ compile of the testbench (twice
as long in the large build) and, in the first build only, of the unit benches.

The top-level cases alone miss mostly rows of three constant tables (252 reciprocal
rows, 27 denoiser gain rows and 33 dB rows), which the ``tables`` unit test reaches.
The ``timing_regress`` unit bench stopped at a checker assertion under Verilator in
that run, so it was not counted then. Since the checker keeps its previous values in
registers of its own (review row R3-14), it passes in both coverage builds and is
counted.

Four cover points stayed unhit in each build in the run above, each listed as a known
issue with its reason:

- ``STOPPED`` and ``OVERFLOW`` records and a chain not valid during a frame, in both
  builds. The abort cases (``stop_*``, ``overflow_*`` and ``dropped_cycle_*``) were
  added after that run and hit all three in both builds, in a run of those ten cases
  alone (``dv/coverage/run.py --only``), so the three are no longer listed,
- a reset in the sequencer's L-STF state in the small build, whose only case
  (``reset_lstf_late``) is a known issue there,
- a reset in the STF in the large build, whose only case (``reset_stf``) is a known
  issue in both builds.

The last two have been hit since. ``dv/coverage/run.py --only`` with ``reset_lstf_state``,
``reset_stf_state``, ``reset_stf`` and ``joined_stream_count`` alone hits
``cg_reset.cp_phase.lstf`` twice (``reset_lstf_state`` and ``reset_stf``, whose reset
comes before the boundary is taken) and ``cg_reset.cp_phase.stf`` once
(``reset_stf_state``) in each build. The whole of ``make coverage`` has not been run
again, so the table above still holds the figures of the earlier run.

``make formal`` runs every ``.sby`` job of ``dv/formal`` with SymbiYosys into
``build/formal/<job>`` and prints the number of passed and failed jobs. An undecided
proof counts as failed. Each job reads the RTL and a property module, and each proved
property also runs in simulation as a concurrent assertion of a bound checker. The
times below are wall-clock times of one run of all fifteen jobs in sequence
(430 s, and 596 s for ``make formal`` with the planted faults) on the shared machine
at a load average of 20 to 36 on 8 cores. The four newer jobs (``fw_table``,
``chan_est_burst``, ``denoise_burst`` and ``eq_record``) were timed in a later run of
all nineteen jobs in sequence (640 s, and 1,078 s for ``make formal JOBS=1`` with the
planted faults) at a load average of about 14. The newest (``chan_est_pace`` and ``denoise_room``, and
``fs_progress`` with the descriptor pacing, then a job of its own) were timed in a run of ``make formal JOBS=2``,
two jobs side by side, at a load average of about 13.

====================  ==================================  =====================  ========
job                   design, sizes                       method                 result
====================  ==================================  =====================  ========
``fifo_flop``         ``agc_fifo_flop``, 4 words of 4     k-induction, depth 8,  proved,
                      bits                                Yices                  0 s
``fifo_ram``          ``agc_fifo_ram``, 32 words of 4     k-induction, depth 2,  proved,
                      bits                                Yices                  2 s
``fifo_ram512``       ``agc_fifo_ram``, 512 words of 4    k-induction, depth 2,  proved,
                      bits                                Yices                  2 s
``status_fifo``       ``agc_regs_status_fifo``, 4         k-induction, depth 6,  proved,
                      records                             Bitwuzla               3 s
``axil``              ``agc_regs_axil`` as built          k-induction, depth 4,  proved,
                                                          Yices                  1 s
``denoise_median``    ``agc_denoise_cir``, one beat of    BMC, depth 12 (the     passed,
                      1 to 4 taps, every index            whole burst), Yices    11 s
``denoise_beats``     ``agc_denoise_cir``, two beats of   BMC, depth 12 (the     passed,
                      2 to 4 taps, every index            whole burst), Yices    17 s
``denoise_noise``     ``agc_denoise_cir``, one beat of    BMC, depth 12 (the     passed,
                      1 or 2 taps, every index and gain   whole burst), Yices    13 s
``eq_output``         ``agc_eq_output``, 2 streams,       k-induction, depth 2,  proved,
                      512-word FIFOs, as built            Bitwuzla               34 s
``resamp_buffer``     ``agc_resamp_buffer`` with its      k-induction, depth 2,  proved,
                      32-beat FIFO, as built              Yices                  10 s
``resamp_identity``   ``agc_resamp_buffer`` with its      k-induction, depth 1,  proved,
                      32-beat FIFO, one tracked sample    Bitwuzla               31 s
``fs_progress``       ``agc_frame_seq``, 2 chains, 2      k-induction, depth 2,  proved,
                      streams                             Yices                  2 s
``fw_order``          ``agc_fw_control``, 2 buffered      k-induction, depth 1,  proved,
                      blocks, one chain                   Yices                  20 s
``fw_buffer``         ``agc_fw_control``, 2 buffered      k-induction, depth 1,  proved,
                      blocks, one chain                   Bitwuzla               141 s
``fw_progress``       ``agc_fw_control``, 2 buffered      k-induction, depth 2,  proved,
                      blocks, one chain                   Yices                  1 s
``fw_progress_large`` as ``fw_progress``, two CIR         k-induction, depth 2,  proved,
                      rounds (the large build's feed)     Yices                  1 s
``fw_table``          ``agc_fw_control`` as in            k-induction, depth 2,  proved,
                      ``fw_progress``, status FIFO of 8   Yices                  2 s
                      records
``chan_est_burst``    ``agc_chan_est``, 2 chains, 2       k-induction, depth 4,  proved,
                      streams, statistics results and     Yices                  5 s
                      RAM data cut
``denoise_burst``     ``agc_denoise``, 2 chains, 2        k-induction, depth 4,  proved,
                      streams, zero taps                  Bitwuzla               9 s
``eq_record``         ``agc_eq_output`` and               k-induction, depth 6,  proved,
                      ``agc_eq_record``, 2 streams        Yices                  2 s
``chan_est_pace``     ``agc_chan_est`` as in              k-induction, depth     proved,
                      ``chan_est_burst``, queue room      14, Yices              21 s
                      proved from the start rule
``denoise_room``      ``agc_denoise``, 2 chains, 2        k-induction, depth 4,  proved,
                      streams, zero taps, the             Bitwuzla               26 s
                      estimator's queue as a count
``fw_desc_room``      ``agc_fw_control`` and status FIFO  k-induction, depth 2,  proved,
                      as in ``fw_table``, queue room      Yices                  1 s
                      proved from the record slots
====================  ==================================  =====================  ========

``dv/formal/notes.rst`` gives each job's assumptions, abstractions and bounds.
``python3 dv/formal/faults.py`` applies every planted fault of ``dv/formal/faults.tsv``
to a copy of the RTL (never the product) and runs the job named in its row by BMC.
A fault counts as caught only by a counterexample. A fault that needs a long
counterexample names ABC's ``bmc3`` in its row, and the back end's faults B1 to B5 also
turn the property module's induction helpers off, so that only the properties can
catch them. All 56 rows of that table were caught, in 412 s one at a time in the later
run. With the rows of the three newest jobs the table has 63, and ``make formal JOBS=2``
proved all 22 jobs in 403 s and caught all 63 rows in 236 s more. The descriptor pacing was then moved into ``fs_progress``, which
shares its harness, so the table ran 21 jobs. ``fs_progress`` with it proved in 3 s,
and its faults G1 to G11 and H1 were caught again. ``fw_desc_room`` and
``fw_progress_large`` make 23 jobs. Fault P6 of ``fw_progress_large`` is caught at
cycle 132.

The back end's progress is proved from the moment each state's exit rule holds: IDLE
is left in the next cycle (for a frame that starts, once the decision update holds no
block of the frame two before), TERM in the first cycle with room in the token queue and
BLOCKS within 64 cycles for each round of the CIR feed (64 in the small build and 128
in the large build). The front end's frame sequencer is treated the same way: every
state is left in the cycle after its exit rule holds, and the STF, CEF and data field
last ``R_S N_S + 1``, ``10 N_C`` and ``512 N_B + 64`` chips from the boundary.
``fw_order`` proves that the back end starts the blocks of every frame in order from
block 0, at their windows, never more than ``N_B``, and admits a block only with room
for its LLR beats. ``fw_buffer`` adds that a block starts only when its window is
written and still held, and that the writer never overwrites a beat still to be read. ``resamp_identity`` follows one sample picked by a free input
through the resampler's window and FIFO, so no sample is lost, duplicated or moved,
and ``fifo_ram`` proves the same of the RAM FIFO on its own at both sizes that are
built. ``eq_output`` proves that each token of the back end gives one TLAST per stream
and one record request and that every word finds room, with the frame starts and the
tokens as rules on its inputs.

One record and one TLAST per stream for every started frame is composed from
``fs_progress`` (a frame starts only with its slots free and sends exactly one
descriptor), ``fw_progress`` (one terminator token per table entry), ``eq_output`` and
``status_fifo``. Four jobs prove the links that those take as rules on their inputs.
``fw_table`` runs the back end against the status FIFO and shows that a descriptor
always finds a free table entry, because every table entry holds an open reservation.
``chan_est_burst`` shows that the channel estimator sends exactly one CIR burst per
descriptor, in queue order, ``denoise_burst`` that the denoiser passes every burst on
as one burst, in order, and ``eq_record`` that every token taken pushes exactly one
record, its own, 5 cycles later. Each proof takes the proved behaviour of its neighbours
as rules on its inputs (``dv/formal/notes.rst``).

Three jobs prove the room rules of the denoiser, which ``denoise_burst`` takes on
trust. ``fs_progress`` also shows that the front end never sends descriptors in two
cycles in a row, never with a capture abort, and never aborts a capture with a zero
code. ``chan_est_pace`` shows from these that the channel estimator ends a burst only
for a descriptor taken two cycles or more before, keeps at most 3 descriptors queued
after a burst, sends good bursts of at most 8 beats and starts a good burst at least 12
cycles after the last one ended. ``denoise_room`` shows from these that no beat finds
the denoiser's 16-beat buffer full and no threshold its two-entry queue full. The
estimator's descriptor queue finds room for every descriptor, because the sequencer
starts a frame only while ``ce_slot_free`` is high (``fs_progress``), and
``chan_est_pace`` proves the room from that start rule. The back end's descriptor queue
has a place for every frame table entry, and ``fw_desc_room`` proves from the record
slots and one burst per descriptor that every burst finds room, also behind a frame
that waits for output room. The bound of the front end's L-STF
rests on units that no job covers, the reference chain's detector and the estimator's
period tests and boundary report. The top-level checks of record and TLAST counts and
the watchdog of 20000 cycles without output cover these in simulation.

The FIFO and status FIFO proofs follow one word (record) picked by a free input at its
push. Its position behind the words already stored is counted down on every pop, and at
position zero the output must be that word (each 64-bit beat in turn for a record).
This proves that nothing is lost, duplicated or reordered. Shadow counts prove that the
level equals pushes minus pops, that the open reservations equal grants minus records,
and that records plus reservations never exceed the depth. A few further assertions on
the internal pointers let the induction close at a small depth.

The status FIFO proof assumes that a record is pushed only against a reservation.
Without that rule an unreserved push can take a reserved slot, so the register block
checks it in simulation (``a_push_reserved``).

=====================================  ==============================================
proved property                        simulation assertion
=====================================  ==============================================
FIFO level, bound, ready and valid     ``agc_fifo_chk``: ``a_count_step``,
                                       ``a_count_bound``, ``a_ready_full``,
                                       ``a_no_valid_empty``
FIFO valid, order, no loss or          ``agc_fifo_order_chk``: ``a_valid_stored``,
duplicate                              ``a_level``, ``a_order``
reservations, bound, slot free,        ``agc_regs_chk``: ``a_count_bound``,
no overflow, valid, last beat          ``a_slot_free``, ``a_no_overflow``,
                                       ``a_valid_stored``, ``a_last_beat``
reservation count, record level and    ``agc_status_order_chk``: ``a_reserved_step``,
record order                           ``a_level``, ``a_order``
=====================================  ==============================================

The order checkers keep a reference queue and are bound to ``agc_fifo_flop``,
``agc_fifo_ram`` and ``agc_regs_status_fifo``. The RAM FIFO counts a word before it
reaches the output, so ``a_valid_stored`` is off there.

Every checker property is off while ``rst_n`` is low and at every edge that samples it
low (``in_reset`` of each checker), because a reset of one cycle has released ``rst_n``
again when that edge's attempts start. A property that looks back with ``$past``,
``$stable``, ``$rose``, ``$fell`` or a register of its own also needs ``rst_n`` high at
every edge it looks back to (``$past(rst_n)``, or a count of edges since reset for a
longer reach), so no comparison spans a reset edge.

The newer proofs have checkers of their own, bound to every instance of the unit in the
unit tests that contain it and in the top-level testbench.

=====================================  ==============================================
proved property                        simulation assertion
=====================================  ==============================================
AXI4-Lite ready while nothing open,    ``agc_regs_axil_inv_chk``: ``a_aw_ready``,
one effect and one response per        ``a_w_ready``, ``a_ar_ready``,
request at the bus note's cycles,      ``a_write_effect``, ``a_write_payload``,
payload and read data, held while      ``a_write_response``, ``a_write_count``,
stalled, quiet in reset                ``a_read_address``, ``a_read_response``,
                                       ``a_read_data``, ``a_read_count``, ``a_okay``,
                                       ``a_b_held``, ``a_r_held``, ``a_reset_quiet``
counted ``k1``, ``N2`` and ``k2``      ``agc_denoise_rank_chk``: ``a_rank1``,
against the sorted taps                ``a_median1``, ``a_noise_count``, ``a_median2``
resampler chips against samples,       ``agc_resamp_buffer_inv_chk``:
take, samples in the window before     ``a_chip_balance``, ``a_sample_balance``,
an emit, window and FIFO samples in    ``a_take``, ``a_emit_fill``,
order                                  ``a_window_samples``, ``a_fifo_samples``
=====================================  ==============================================

``agc_eq_output_inv_chk`` holds the TLAST and record counts per token and the room of
every write (``a_tlast_per_token``, ``a_record_per_token``, ``a_write_room``).
``agc_fw_control_inv_chk`` holds the back end's progress bounds (``a_idle_left``,
``a_term_left``, ``a_blocks_left``), the properties of ``fw_order`` (``a_block_order``,
``a_admit_read``, ``a_admit_beats``, with the room for an admitted block asserted by
``a_admit_room`` of the back-end checker) and those of ``fw_buffer``
(``a_block_written``, ``a_block_held``, ``a_write_behind_read``) in simulation. Its
module ``agc_fw_control_term_chk`` holds one terminator per table entry
(``a_entry_count``, ``a_terminator_per_entry``, ``a_release_terminates``).
``agc_frame_seq_progress_chk``, in ``agc_frame_seq_chk.sv``, holds the properties of
``fs_progress`` (``a_state_left``, ``a_lstf_deadline``, ``a_stf_chips``, ``a_cef_chips``,
``a_data_chips``, ``a_one_descriptor``). ``agc_chan_est_chk`` holds those of ``chan_est_burst``
(``a_burst_per_descriptor``, ``a_last_after_pop``, ``a_first_once``, ``a_no_gap``,
``a_burst_frame``), ``agc_denoise_chk`` those of ``denoise_burst`` (``a_beat_order``,
``a_out_first_once``) and of ``denoise_room`` (``a_buffer_room``, ``a_queue_room``),
``agc_frame_seq_chk`` those of the descriptor pacing in ``fs_progress`` (``a_descriptor_gap``,
``a_descriptor_alone`` and the check of the abort codes), ``agc_chan_est_chk`` also those
of ``chan_est_pace`` (``a_end_after_descriptor``, ``a_room_after_end``,
``a_burst_beats``, ``a_good_gap``), and ``agc_eq_record_chk``, in ``agc_eq_demap_chk.sv``, those of
``eq_record`` (``a_record_push``, ``a_record_fields``, ``a_record_warnings``). The
properties of ``fw_table`` are ``a_table`` of ``agc_fft_weights_chk`` and
``a_reserve_free`` and ``a_push_reserved`` of ``agc_regs_chk``, and those of
``fw_desc_room`` are ``a_desc_fifo`` and ``a_desc_table`` of ``agc_fft_weights_chk``. The order checker
``agc_fifo_order_chk`` holds those of ``fifo_ram`` and ``fifo_ram512`` in the top-level
testbench, and ``agc_resamp_buffer_inv_chk`` those of ``resamp_identity``.

The denoiser checker sorts the counted taps of every burst (up to 64) and reads the
ranks off the sorted list, so it covers the bursts longer than the proofs. The
resampler checker keeps every accepted sample in a queue and compares the window and
the FIFO head with it in every cycle. A dropped beat never enters the queue, so it
also holds across an overflow.

Mutants
-------

``dv/mutants/mutants.tsv`` holds deliberate test bugs: one-line faults drawn once by
``dv/mutants/draw.py`` with ``shuf`` from a fixed random source, half in control logic
and half in the datapath, spread over thirteen units, each with the fault of the first
operator of a fixed list that applies. Every row names the unit test that must catch
it. ``make mutants`` applies each row to a copy of the tree under ``build/mutants/``
(never to the product), checks that the copy still builds, and runs the named test. A
mutant is killed only when that test fails; a build error or a wall-clock time-out is
not a kill. The table was committed before the first run.

- One drawn row did not build and was removed, and one row was drawn in its place.
- M14 survived the first run; channel-estimator cases with a descriptor next to an
  abort, at abort delays of 5 and 8 beats after the last captured beat, kill it.
- M20 and M24 change a reset value that no later cycle reads. Each is proved
  equivalent with eqy (``dv/mutants/equiv/``, listed in ``dv/mutants/proved.txt``);
  the proof reruns in every ``make mutants`` on the RTL as it stands, and a failed or
  undecided proof counts as a survivor.
- M28 is waived in ``dv/mutants/waived.txt`` with its reason: its cone reaches an
  output only through ``busy``, which is low in the only cycle where it differs. Its
  proof needs the whole channel estimator and did not finish.
- M51 was placed by hand on the ``LONG_LSTF`` warning of the frame sequencer, with
  the operator that ``draw.py`` would apply to its line. It names the top-level case
  ``preempt_near_lock`` and runs alone with ``dv/mutants/run.py --units frame_seq``.
- M52 was placed by hand on the block buffer writer's room check, which no formal job
  reaches (``dv/formal/notes.rst``). It makes the check 8 beats too loose, and
  ``overflow_qam64`` kills it through the checker's ``a_buffer`` alone, while the LLRs
  and records still match.
- M53 and M54 were placed by hand on the copy alignment's Nyquist term, which only the
  ``chan_est`` unit test's frame with the all-zero fold table reaches.
- The drawn lines of M45 to M47 went when the drift noise rebuilt the band-edge unit's
  word path, so each was placed by hand on a line of the same kind there, with the
  operator of ``draw.py``. The first replacement for M47, on the round flag of the H
  memory, survived because it changes nothing with one round a frame, and was moved to
  the write enable of the drift-level memory. M40, M43 and M50 name the line of the
  nearest match again, because lines added above them had moved that match to another
  line with the same text.

Gate-level simulation
---------------------

``make gate`` runs one top-level case (``GATE_CASE``, by default ``clean_qpsk``) of
either build on the synthesized netlists with the top-level testbench and the
expected transactions of ``make test``. The whole top of ``make synth`` needs up to
14 GB to synthesize, more than a shared machine can always give beside other runs,
so ``make gate`` takes the top per unit, and ``make gate-top`` runs the whole-top netlist
once it has been synthesized (see Whole top). Each unit's netlist replaces its RTL in
the otherwise RTL top for one run. A last run puts all six netlists into one top,
where only the wiring of ``agc_top`` and the multiplexer that inserts the slip counts
into a record stay RTL, so every flop outside the RAM wrappers is a cell. The RAM
wrappers are black boxes in synthesis and run as their RTL models in every run.

``dv/gate/run.py`` does the following:

- It generates the case with the model into ``build/<build>/gate/cases/<case>``.
- It runs the RTL alone first with the same settings, as the reference of every
  netlist run.
- It copies each netlist, declaring the parameters that the top passes at the values
  that synthesis used, so that an instance with other values stops the run.
- It reads the ASAP7 RVT cell models from ``$(FLOW_HOME)`` as a library, with zero
  delay and the cells' timing checks off (``SIM_GATE_OPTIONS``).
- It starts every run four-state with every flop at X, without the random start of
  ``make test``.

A missing or stale netlist is synthesized first, with ``make synth-unit`` for most
units and with the build's parameters in the large build (``GATE_UNITS_large``).
``agc_fft_weights`` ran out of memory flat under an 8 GB limit, so it is built with its
engines kept (``agc_fft512``, ``agc_cir_fft`` and the weight cell), as in the
whole-top run. The weight cell is ``agc_fw_weight_cell`` in the small build and
``agc_fw_quad_cell`` in the large one, which has no instance of the former.
``agc_eq_demap`` keeps ``agc_ifft512`` so that the FFT checker binds to the inverse
engines. Keeping a module only stops optimization across its ports.

Checks
~~~~~~

A run passes only when all of the following hold, and it fails on a mismatch, an
assertion, an unknown value, a missing netlist, case file or cell model, or a time-out.
Each run prints one line, and ``make gate`` exits non-zero when any run failed.

- The testbench passes the case as in ``make test``: exact LLR hard decisions, TLAST and
  TUSER, record fields, event counters, STATUS, IRQ_STATUS and ``irq`` in every cycle.
- ``agc_port_trace``, bound to ``agc_top``, writes every output transfer with its cycle
  to ``trace.txt``: LLR beats with all soft bits, status beats, write responses, read
  data, gain requests and the edges of ``irq`` and ``s_axis_adc_tready``. The trace and
  ``result.txt`` must equal those of the RTL run line by line. This also compares the
  soft LLR bits, which the testbench leaves to the hard decisions.
- ``agc_known_chk`` is bound to the ports of ``agc_top`` and of each netlist unit. The
  valid, ready, interrupt, AXI4-Lite response and other control outputs must be known in
  every cycle from the first edge after reset to the end of the run. TLAST, TUSER, first
  flags and payload (LLRs, status beats, read data, gain steps) must be known on every
  valid beat. TLAST and TUSER of the LLR streams are read from the output FIFO's RAM and
  are X between beats in the RTL as well, so they are checked only with TVALID.
- The checkers of ``dv/checkers`` that bind to a module left in RTL run as usual. Each
  unit checker reads internal signals, which a netlist lacks, so the bind to the netlist
  unit is left out, and the checkers of modules inside a netlist have no instance.
  ``agc_fft_chk`` binds on ports alone and is bound to the engines kept in the netlists.
  Every log lists the checkers bound and those left out.
- The testbench's slip monitor reads signals inside the front end, so the runs with the
  front-end netlist define ``AGC_NO_FRONT_END_PROBES`` and leave it out. Its three lines
  of ``result.txt`` are then not compared, and the slip counts are checked only in the
  status record.

The checkers that did not run in each run are listed below. The known-checks ran in
every run, and ``agc_fft_chk`` ran on the netlist engines wherever they were kept.

====================  ============================================================
run                   checkers of ``dv/checkers`` not run
====================  ============================================================
RTL alone             none
``agc_regs``          ``agc_regs_chk``, ``agc_status_order_chk``
``agc_front_end``     ``agc_front_end_chk`` and the checkers of the input
                      conditioner, correlators, detector, CFO and SCO estimator,
                      resampler and frame sequencer, and the slip monitor
``agc_chan_est``      ``agc_chan_est_chk``
``agc_denoise``       ``agc_denoise_chk``
``agc_fft_weights``   ``agc_fft_weights_chk``, ``agc_fw_delay_rot_chk``
``agc_eq_demap``      ``agc_eq_demap_chk``, ``agc_eq_output_chk``
all six together      every checker but ``agc_fft_chk``
====================  ============================================================

Results
~~~~~~~

We ran ``make gate BUILD=small`` on ``clean_qpsk`` (one QPSK frame of 8 blocks, 3787
cycles out of reset, 112 LLR beats per stream, one record, 266 transfers in the trace)
with the netlists of the release RTL (tree b9c83aa), synthesized under the default
14 GB limit with four threads. Every run passed. The first attempt failed the
front-end run and the run of all six at elaboration, because the cover points bound
into ``agc_top`` read the frame sequencer's state and the slip strobes inside the front
end. They are now tied off under ``AGC_NO_FRONT_END_PROBES`` as well, and the cover
points are not collected in gate-level runs. The simulations ran one at a time on a
shared machine, so their times vary by up to a factor of two between runs.

======================  =========  =======  ==========
run                     cells      flops    clean_qpsk
======================  =========  =======  ==========
RTL alone                                   4 s
``agc_regs``            29,446     7,463    6 s
``agc_front_end``       701,960    150,074  28 s
``agc_chan_est``        110,477    19,413   13 s
``agc_denoise``         74,729     10,892   9 s
``agc_fft_weights``     1,491,389  223,572  33 s
``agc_eq_demap``        415,911    57,570   22 s
all six together        2,823,912  468,984  65 s
======================  =========  =======  ==========

With the netlists synthesized first, ``make gate`` took 7 min 37 s. The runs below
were made on an earlier tree, before the band-edge tracker and the fold-ratio
registers, and were not repeated. ``GATE_CASE=clean_qam16`` (one 16-QAM frame, 4285 cycles out of reset,
448 LLR beats per stream, one record, 936 transfers) passed every run.
``GATE_CASE=reset_mid_traffic`` and ``GATE_CASE=reset_lstf`` reset the receiver during
traffic and during an L-STF, so the netlists also leave a reset from a known state with
a frame in flight. Every run of both passed, with 4874 and 4624 cycles out of reset.
``make gate`` took 4 min 56 s and 4 min 23 s, and each run took from 6 s to 107 s.
``GATE_CASE=saturate_frame`` (a 20 dB level step in a frame's data that saturates the
ADC, with one record and two gain requests) passed every run as well, in 2 min 17 s.

We checked that the checks can fail, on copies of the netlists outside the tree. A flop
of ``agc_denoise`` with its clock tied low left ``m_cir_valid`` at X, which the
known-check reported from the first cycle after reset. An inverter turned into a buffer
on one hard-decision bit of ``agc_eq_demap`` failed the LLR comparison on the first
beat. The same change on the least significant bit of an LLR passed the testbench and
failed the trace comparison at the first beat of stream 0. A missing netlist and a
missing cell model file each failed the run before the simulator started. The
comparison of ``result.txt`` alone has not been tried on a fault of its own.

Large build
~~~~~~~~~~~

``make gate BUILD=large`` runs the same case and checks on the six units synthesized
with ``NUM_CHAINS=4`` and ``NUM_STREAMS=4``. We synthesized them on tree 8e3108c, one
run at a time with four threads under the 14 GB limit, on a machine shared with other
jobs (load average 17 to 27). The peak memory is the largest resident size that
``/usr/bin/time -v`` gave for each ``make`` call.

=====================  =========  =========  ===================  ==========
unit                   cells      flops      synthesis            clean_qpsk
=====================  =========  =========  ===================  ==========
RTL alone                                                         20 s
``agc_regs``           30,315     7,591      4 s, 0.3 GB          26 s
``agc_front_end``      1,395,248  302,238    1 min 23 s, 5.0 GB   190 s
``agc_chan_est``       1,129,356  159,524    9 min 8 s, 7.6 GB    370 s
``agc_denoise``        286,824    39,320     21 s, 1.1 GB         112 s
``agc_fft_weights``    4,111,699  624,968    14 min 25 s, 9.1 GB  219 s
``agc_eq_demap``       808,165    108,670    4 min 9 s, 3.2 GB    176 s
all six together       7,761,607  1,242,311                       191 s
=====================  =========  =========  ===================  ==========

``clean_qpsk`` has 4293 cycles out of reset in the large build, 112 LLR beats on each of
the four streams, seven status beats and 494 transfers in the trace. Every run passed,
with the trace and ``result.txt`` equal to those of the RTL run and every known-check
clean (17 in the run of all six). ``agc_regs``, ``agc_front_end`` and ``agc_denoise``
ran first in a call of their own (``GATE_UNITS`` set to their three folders), whose
five runs passed as well, the three together in 191 s.

The run of all six together needs up to 10.7 GB resident. In the call of all six it
was stopped at 10.3 GB, because the shared machine had less than 1 GB left, and it
passed in a second call that ran only the RTL and that run
(``GATE_OPTIONS=--together-only``, 4 min 39 s). The call of all six took 27 min 47 s
for its other seven runs.

The logs of the large build list these checkers as left out or without an instance.
The run of all six ran only ``agc_fft_chk``, on the kept engines.

=====================  ============================================================
run                    checkers of ``dv/checkers`` not run
=====================  ============================================================
``agc_regs``           ``agc_regs_chk``, ``agc_regs_axil_inv_chk``,
                       ``agc_status_order_chk``
``agc_front_end``      as in the small build
``agc_chan_est``       ``agc_chan_est_chk``, ``agc_chan_est_align_chk`` (the copy
                       alignment is inside the large channel estimator)
``agc_denoise``        ``agc_denoise_chk``, ``agc_denoise_rank_chk``
``agc_fft_weights``    ``agc_fft_weights_chk``, ``agc_fw_delay_rot_chk``,
                       ``agc_fw_control_inv_chk``, ``agc_fw_control_term_chk``
``agc_eq_demap``       ``agc_eq_demap_chk``, ``agc_eq_record_chk``,
                       ``agc_eq_output_chk``, ``agc_eq_output_inv_chk``
=====================  ============================================================

Whole top
~~~~~~~~~

``make gate-top BUILD=small`` runs the netlist of ``make synth``
(``build/syn/agc_top.small/agc_top.v``) in place of ``agc_top``, with the RTL run first
as the reference and the same checks as above. A missing netlist, or one older than
any RTL file or the SDC, stops the target, because synthesis of the whole top is left
to ``make synth``. The RAM wrappers are black boxes in that netlist and run as their
RTL models. Every flop of the top is a cell and starts at X. The checks differ from
those of the unit runs in two ways:

- ``agc_known_chk`` is bound to the ports of ``agc_top`` and of the six units, which
  the netlist keeps as modules with their own ports (``SYN_TOP_KEEP``).
- Every checker of ``dv/checkers`` but ``agc_fft_chk`` is left out, and so are the
  slip monitor and the cover points, which read wires inside ``agc_top`` that the
  netlist does not have.

We ran ``make gate-top BUILD=small`` on ``clean_qpsk`` with the netlist that
``make synth`` wrote on tree 47c6daa (2,874,075 cells, 479,912 flops,
``doc/implementation.rst``), under ``/usr/bin/time -v``, with the simulator held to
four threads. Both runs passed:

==================  ==========================================================
figure              ``clean_qpsk``, whole-top netlist
==================  ==========================================================
result              pass, 3787 cycles out of reset, 266 transfers, trace and
                    ``result.txt`` equal to the RTL run
known-checks        17 of 17 ran, no unknown value in any cycle or beat
RTL run             5.0 s
netlist run         99.8 s
``make gate-top``   4 min 15 s wall time, 312 CPU-seconds
peak memory         4,256,204 kB resident
==================  ==========================================================

Most of the other 150 s of the target went to ``dv/gate/run.py``, which reads the
netlist (a file of 211 MB) for its modules and ports and copies it.

Three more cases passed on the same netlist with ``GATE_CASE``, each with every
known-check clean and the trace equal to the RTL run. The two reset cases reset the
receiver during traffic and during an L-STF, so the netlist also leaves a reset from
a known state with a frame in flight.

=====================  ==========  =========  ===========  =================  ============
``GATE_CASE``          cycles out  transfers  netlist run  ``make gate-top``  peak memory
                       of reset
=====================  ==========  =========  ===========  =================  ============
``clean_qam16``        4285        936        91.1 s       3 min 52 s         4,358,084 kB
``reset_mid_traffic``  4874        294        59.1 s       3 min 2 s          4,369,948 kB
``reset_lstf``         4624        286        42.2 s       2 min 40 s         4,138,888 kB
=====================  ==========  =========  ===========  =================  ============

The four cases passed again on the netlist of tree 51bbc4c (3,320,393 cells, with the
decision update, the drift noise and the table snapshot), run on tree c3a134e with
``make gate-top BUILD=small GATE_CASE=<case>``, with the known-checks clean and the
trace equal to the RTL run: ``clean_qpsk`` in 46.3 s, ``clean_qam16`` in 73.0 s,
``reset_mid_traffic`` in 66.0 s and ``reset_lstf`` in 98.1 s of netlist run, three of
them at once. The tracker bins' stream checker on the equalizer's ports is bound as
well. Memory was not recorded.

We checked on two copies of the whole-top netlist, outside the tree, that the checks
still fail there. Each copy was run with ``dv/gate/run.py`` as ``make gate-top`` calls
it, with ``--syn-root`` pointing at the copy.

- With the clock pin of the ``bvalid`` flop in ``agc_regs`` tied low, the testbench
  reported ``bvalid`` unknown in reset and stopped after 20000 cycles of register
  setup. The known-checks of ``agc_regs`` and ``agc_top`` counted every one of the
  19,983 cycles out of reset as unknown, and the run failed with the simulator's exit
  code (593 s).
- With an inverter placed on bit 0 of the read data of stream 0's output FIFO in
  ``agc_eq_demap``, the testbench passed, because the hard decisions did not change,
  and the run failed the trace comparison at the first LLR beat of stream 0
  (line 10 of ``trace.txt``).

The unit runs share ``dv/gate/run.py`` with the whole top. After the change,
``make gate BUILD=small GATE_UNITS=agc_regs`` passed its three runs, with the cover
points still bound in the RTL top.

Not run:

- the whole top of the large build, which ``make synth`` builds in two runs, and any
  case but ``clean_qpsk`` on the large build's unit netlists,
- timing, because the cells run with zero delay and no SDF is annotated,
- any case but these four on the whole-top netlist, among them the bad-input cases,
  and on the unit netlists of the release RTL any case but ``clean_qpsk``.

Continuous integration
----------------------

``.ci/run`` runs every check of both builds on a fresh clone and exits non-zero when
any of them fails. The test suites can use every core, while the mutants' equivalence
proofs, the formal jobs and the C++ compiles of the coverage benches hold one core each
for minutes. The script therefore runs three lanes at once:

- the test lane runs ``make test`` of both builds with ``JOBS`` jobs, then ``make
  coverage`` of both builds on the benches that the build lane compiled,
- the build lane compiles the coverage testbench of each build and the unit benches
  (``make coverage-build``) with half the jobs,
- the check lane runs ``make mutants``, lint and elab of both builds and ``make
  formal`` with half the jobs. The mutants go first, because their proofs have a
  wall-clock limit, and the other two lanes run at a lower priority (``nice -n 10``)
  so that the proofs keep their cores on a full machine.

``JOBS`` caps the jobs (the number of cores by default). The logs of the build and
check lanes are written to ``build/ci`` and printed at the end.

No input is generated twice in one run. A ``top-x`` row reads the case folder that its
``top`` row generated, and ``make coverage`` reads the case folders of ``make test``.
``make mutants`` generates the inputs of each named test once and runs that test on the
unmutated tree with them. A test that fails there kills no mutant, and its rows count
as failures. Each mutant then gets a copy of ``rtl/`` alone, with the rest of the tree
linked, and runs only its named test. The coverage benches share Verilator's runtime
objects, which the common options compile alike in every bench.

A unit bench does not depend on the build, so its runs are shared by both builds:

- ``make test`` of one build reads the unit test of the other build
  (``build/<build>/tests/<test>``) when that test passed with the same commands and
  its stamp (``shared.txt``) is newer than every file under ``rtl``, ``dv/checkers``,
  ``dv/unit`` and ``dv/model``. The test's line names the folder, and its log is
  copied and checked for its PASS line as if it had run. A failed test writes no
  stamp, so the other build runs it again.
- the coverage run of a unit bench is shared by both builds as its object is
  (``build/cov/units/<bench>/run``). ``make coverage`` of the second build reads that
  run while it is newer than the bench and than every file under ``rtl``, ``dv/unit``
  and ``dv/model``, and its line names the folder. Otherwise the bench runs again.
- a coverage run reads its vectors from the folder of ``make test`` under the rule of
  the first item, and its ``gen.log`` names that folder. It generates them itself only
  when no such folder is found.

Python's byte-code folders are left out of these age checks, because a generator that
imports another unit's module writes one.

The C++ of the coverage benches is compiled as follows:

- the testbench at ``-Og``, which compiles in a fifth less CPU time than ``-O1`` and
  runs its cases as fast (CPU budget below),
- the unit benches without optimization and in files ten times the default size,
  because each runs for seconds. The ``weights`` bench then ran 9 s longer, and its C++
  compile took a fifth less CPU time, and the larger files took 15 % more off it,
- the three table ROMs out of line in every bench (``dv/coverage/coverage.vlt``), so
  that their case rows are compiled once per module and not once per instance. The
  small testbench shrank from 148 MB to 95 MB of C++, and the ``fft`` bench compile
  from 199 s to 73 s of CPU time.

Neither setting changes the coverage data. The ``weights`` bench wrote the same coverage
file with each setting, and ``make coverage BUILD=small`` wrote the same summary before
and after the change. ``make coverage BUILD=large`` passed after the change, with every
cover point hit and every unit run read from the small build, but it was not run before
it, so its summary was not compared. Keeping the FFT engines out of line as well cut the
large testbench's C++ by only 7 %, and the register-file macros the small one's by 3 %,
so we left both inlined.

Two more settings were compiled once each, with the runtime objects read in both
builds. The small testbench at ``-Og`` took 256 CPU-s against 317 s at ``-O1``. Its case
runs and coverage data were later compared with those of ``-O1`` (CPU budget below), and
it replaced ``-O1``.
The ``weights`` bench with less inlining (``--inline-mult 100``) took 309 s against
291 s and was not kept.

The mutant proofs (``dv/mutants/equiv``) run PDR alone, on one partition per signal.
With one partition per bit, M20 needed 1,687 solver runs, and eight of them, the
detector's magnitude squares, took about a minute each in SAT. The SAT induction that
the proofs ran first also starts every register undefined, and it passed the
partitions of M05 (the inverted load enable of ``tag4_reg`` and its neighbours) and of
M37 (a reset value), which the unit tests kill. This was seen with one partition per
signal, and the per-bit proof of M05 was not run to its end. PDR rejects both and
proves M20 and M24.

The test, mutant and measuring runs hold each simulation to one simulating thread
(``SIM_BATCH_TEMPLATE``, see ``tools/``). With every core busy, the simulator's default
build threads cost about a third more CPU time for the same wall time. Even so, the
simulator builds code in one more thread, which takes a CPU of its own whenever one is
free, and a case used about twice its wall time in CPU time. ``make test`` therefore
holds every step to one CPU (``--one-cpu`` of ``dv/run_tests.py``). A step is placed on
the CPU that holds the fewest steps of its runner, and the log names that CPU. On single
cases this took 30 to 45 % less CPU time and 14 to 24 % more wall time
(``tools/README.rst``). The kernel cannot move a held step, so two runners that start
at once may put steps on the same CPU. ``make mutants`` and ``make measure`` do not hold
their steps yet, because their stages were not run with it.

None of the simulator's other options or commands that we tried lowered the CPU time
of ``make test``. In particular it has no compile that the cases of a build could share
(``tools/README.rst``).

``make test`` prints the CPU time (user and system, with children) of every test and
the sum, and ``make coverage`` the CPU time of its builds, case runs and unit runs.

CPU budget
~~~~~~~~~~

CI aims at about 30 minutes on eight cores and at most 160 CPU-minutes, so that a
two-core machine finishes within CI's limit of 120 minutes. The last whole ``.ci/run``
before the changes below took 42 min 21 s and 260 CPU-minutes on a fresh clone with an
empty HOME, eight cores. By their own counts ``make test`` took 108 CPU-minutes of it
and the coverage compiles 50.

We then ran single stages alone on the shared 8-core machine, whose load average from
other work lay between 7 and 19. The before and after runs did not run at the same
time, so they met different loads. The first after runs of ``make test`` had one job
each, so that the two builds could run side by side, and the small build ran once more
with 2 jobs. With 2 jobs its wall time stayed at 10 min 57 s.

=====================================  ==========================  =========================
stage                                  before                      after
=====================================  ==========================  =========================
``make test BUILD=small``              28.8 min (4.5 generation,   21.2 min (3.9 generation,
                                       24.2 simulation), 2 jobs,   17.4 simulation), 2 jobs,
                                       137 passed, 8 known issues  held to one CPU, the same
                                                                   counts, 21.9 min with 1
                                                                   job
``make test BUILD=large``              35.1 min with the unit      31.0 min (4.9 generation,
                                       tests read from the small   26.1 simulation), 1 job,
                                       build, 2 jobs, 126 passed,  held to one CPU, the same
                                       15 known issues             counts
unit tests of one build                0.9 min                     none in the second build
``make coverage-build BUILD=small``    20.6 min (testbench 5.2,    unchanged
                                       unit benches 15.4), 2 jobs
vectors of the coverage unit runs      0.5 min                     none, read from
                                                                   ``make test``
``make coverage BUILD=small``          not run                     11.4 min (cases 10.0, unit
                                                                   runs 1.2), 1 job, passed
                                                                   with the README's figures
=====================================  ==========================  =========================

The vectors that the coverage runs now read were the same, byte for byte, as those that
each unit's generator wrote into a fresh folder. Over the 26 top-level cases of the
small build whose logs were compared, the simulations took 211 CPU-s held to one CPU
against 314 s before, a third less.

``make coverage BUILD=small`` read its vectors from ``make test`` in 14 of its unit runs
and passed with 99.4 % of lines and 98.2 % of branches (89.8 % and 97.9 % from the
top-level cases alone) and 52 of 52 cover points, the figures of the README. Not run in
this round: ``make coverage BUILD=large``, the large testbench compile, ``make
mutants``, ``make formal``, lint, elab and the whole ``.ci/run``.

The two builds of ``make test`` took 52.2 CPU-minutes after the changes against 64.8
before, with the unit tests of the large build counted, which is 19 % less. From these
figures we expect the next whole run to need about 240 CPU-minutes. This assumes that
``make test`` saves the same share of its CI figure (108 CPU-minutes) as it did alone,
and counts no change in the contention between the lanes. That is still above the aim of 160 CPU-minutes. Most of
the rest is the coverage compiles (50 CPU-minutes) and the coverage runs, mutants and
formal jobs, which were not changed. The whole run prints the CPU time of each lane and
its total at the end of its log, so the next run shows where the rest goes. No case
was moved to ``measure.txt``. Of the longest cases, ``ber_qam16``, ``ber_qam64``,
``ber_qam64_drift`` and ``noise_only`` measure stated targets, and
``dropped_cycle_count``, ``terminator_reservation`` and ``drift_plus60_qam64`` are the
tests of design-review findings.

The whole run on a fresh clone with an empty HOME, eight cores, after these changes and
with the copy alignment, the block-by-block comparison and the new proofs in the tree,
took 29 min 31 s and 171 CPU-minutes (user 9,690 s, system 590 s, under
``/usr/bin/time``). The lanes printed 38.4 CPU-minutes for the coverage builds and 34.0 for
the mutants, lint, elaboration and proofs, user and system time together, and the rest for the two builds of ``make
test`` (31 and 29 CPU-minutes by their own counts) and the coverage runs. That is over the
aim of 160 CPU-minutes, so a two-core machine would need about 86 minutes.

We then measured single stages alone on tree 8e3108c, again on the shared 8-core machine,
whose load average lay between 11 and 27 throughout. The CPU figures are user and system
time from ``wait4`` or ``/usr/bin/time``. The before and after runs of a stage did not
run at the same time, so they met different loads.

=================================  ========================  ========================
stage                              before                    after
=================================  ========================  ========================
case generation of ``make test``   13.2 CPU-min (small 5.8,  8.6 CPU-min (small 3.5,
(216 folders, one CPU a step)      large 7.4)                large 5.0), files equal
``eq_output`` proof                119 CPU-s, Yices          34 CPU-s, Bitwuzla
``eq_output`` faults E1 to E4      11 CPU-s                  19 CPU-s, all caught
``resamp_identity`` proof          207 CPU-s, Yices          31 CPU-s, Bitwuzla
``resamp_identity`` fault R5       5 CPU-s                   9 CPU-s, caught
``make formal JOBS=2``             20.9 CPU-min              13.2 CPU-min, 21 proved,
                                                             63 of 63 caught
small coverage testbench compile   304 CPU-s, ``-O1``        246 CPU-s, ``-Og``
four coverage cases on it          73 CPU-s                  71 CPU-s, coverage equal
``weights`` coverage compile       325 CPU-s                 276 CPU-s, coverage equal
``fft`` coverage compile           71 CPU-s                  61 CPU-s, coverage equal
=================================  ========================  ========================

- Case generation. ``gen_case.py`` imported the statistics module of SciPy at its start,
  which took about 1.5 CPU-s of every case. Only the cases compared block by block call
  it, so it now loads on first use. The ADC lines and the LLR words, which were built
  one integer at a time, are now packed as arrays. We generated every top-level case of
  both builds with the old and the new script, two at a time and each held to one CPU as
  ``make test`` holds it, and the 216 folders were equal byte for byte (``diff -r``).
  What is left is mostly the model's own receiver and channel (``agc_rx.py`` and
  ``agc_channel.py``), which we did not change.
- Formal jobs. ``make formal JOBS=2`` took 1,255 CPU-s (20.9 CPU-min): 774 s of solver
  time in the 21 proofs and 416 s in the 63 planted faults. Three jobs held most of it:
  ``fw_buffer`` (269 s, already Bitwuzla), ``resamp_identity`` (207 s) and ``eq_output``
  (119 s). Both of the latter now run the same k-induction at the same depth with
  Bitwuzla, and their planted faults, which run BMC with the job's engine, are still
  caught. Boolector gave no induction answer on ``eq_output``, ``resamp_identity`` or
  ``fw_buffer`` within 8 minutes. Bitwuzla changed the other Yices jobs by a few seconds
  each (``fw_order`` 30 to 21 CPU-s, ``chan_est_pace`` 28 to 23, the three BMC jobs of
  the denoiser 57 to 57), so they were left with Yices. ``make formal JOBS=2`` then
  proved all 21 jobs and caught 63 of 63 planted faults in 791 CPU-s (13.2 CPU-min):
  413 s of solver time in the proofs, of which ``eq_output`` took 30 s and
  ``resamp_identity`` 20 s, and 313 s in the faults. It met a lower load (13 to 18)
  than the run before, which explains part of the drop (``fw_buffer`` 198 s against
  269 s).
- Coverage compiles. The four cases (``clean_qpsk``, ``ber_qam16``, ``noise_only`` and
  ``burst_stall_qam64``) wrote the same coverage and result files with the testbench
  compiled at ``-O1``, ``-O2``, ``-Og`` and ``-Og`` with larger files. ``-O2`` took
  425 CPU-s to compile and ran no faster, and ``-O0`` ran ``ber_qam16`` five times
  slower. Files ten times the default size (``--output-split 200000``) took 218 CPU-s
  at ``-Og`` but ran the four cases in 78 CPU-s, so the testbench keeps the default. The
  unit benches, whose runs take seconds, now use the larger files. Their runs took the
  same time and wrote the same coverage files. A profile of ``noise_only`` on the
  testbench showed the time spread over the model's evaluation, with no function above
  2 %, which is why the optimization level hardly moves the runs.
- Mutants. ``make mutants`` does not hold its steps to one CPU, as ``make test`` does.
  On the 15 rows of ``weights``, ``track`` and ``track_edge`` (``dv/mutants/run.py
  --units``, two jobs) it took 109 CPU-s and 2.0 minutes free and 124 CPU-s and 4.6
  minutes held, so it was left free.
- Model self-tests. ``selftest``, ``selftest_sco`` and ``selftest_drift`` cover both
  builds and run again in each ``make test``, but together they took 36 CPU-s, and the
  two that fail as known issues would run again under the unit tests' sharing rule, so
  they were not shared.

With both changes ``make coverage-build BUILD=small COV_JOBS=2`` took 15.4 CPU-min
(10 min 28 s): 240 CPU-s for the testbench with Verilator's runtime objects, and 685 s
for the 16 unit benches, of which ``weights`` took 207 s, ``denoise`` 112 s, ``track``
96 s and ``chan_est`` 81 s. ``make coverage-build BUILD=large`` then compiled only
the large testbench, because the unit benches were current, in 9.9 CPU-min at ``-Og``.
Neither was run with the old options on this tree. ``make
coverage BUILD=small COV_JOBS=2 COV_OPTIONS=--no-build`` then passed on these benches
with 99.3 % of lines and 98.3 % of branches (89.8 % and 97.3 % from the top-level cases
alone) and 52 of 52 cover points, the figures of the README. It took 17.3 CPU-min, of
which 4.0 went to case and vector generation that in CI is left to ``make test``.

We then ran ``.ci/run`` once on a fresh clone of tree a7d0d91 with an empty HOME,
eight cores, while other jobs shared the machine (load average 6 to 32, of which this
run made up to about 14). It passed and took 43 min 57 s and 137 CPU-minutes (user
7,753 s, system 440 s, under ``/usr/bin/time``). The lanes printed 25.4 CPU-minutes
for the coverage builds and 24.8 for the mutants, lint, elaboration and proofs.
``make test`` took 21.3 and 23.0 CPU-minutes by its own counts, and ``make coverage``
12.7 and 29.2, with the README's coverage figures in both builds. The drop is larger
than the single stages predict, and the wall time longer, so part of both comes from
the different load, and the team's own run on a quiet machine is still needed.

Before that run, from the stage figures alone, we expected about 155 to 160
CPU-minutes: about 3 to 5 fewer in the case generation of ``make test`` (a third of
its 9.4 CPU-min), 4 to 8 fewer in the proofs and about 3 fewer in the coverage
compiles. That meets the limit of 160 by little and leaves no room for the RTL that is
being added, so by these figures the aim of about 140 is not reached. The larger items left
are the simulations of ``make test`` (about 50 CPU-minutes), the coverage runs of the
top-level cases and unit benches (about 38) and the coverage compiles, which we found
no option to cut further without touching the coverage data. The model's receiver and
channel hold about half of the time of the case generation and could be vectorized
further.

The whole run on a fresh clone of tree ed4263d, with the decision update, the drift
noise and the smaller copy alignment in, on an empty HOME and a quiet machine (load
average below 13, all of it this run), passed in 21 min 52 s and 132 CPU-minutes (user
7,492 s, system 440 s, under ``/usr/bin/time``). The lanes printed 25.2 CPU-minutes for
the coverage builds and 24.5 for the mutants, lint, elaboration and proofs. ``make
test`` took 19.0 (small) and 33.4 (large) CPU-minutes by its own counts. A two-core
machine would need about 66 minutes.
