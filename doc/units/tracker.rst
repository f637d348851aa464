Band-edge tracker
=================

The tracker gives every data block the channel of its own sampling phase. The
resampler holds its phase from the CEF on, so block ``b`` is read ``d_b`` samples off
the phase at which the channel was estimated, and the delay correction removes the
linear phase of ``d_b`` (``units/fft_weights.rst``). With the raised-cosine pulse of the
frame format note, the band from 0.4 to 0.6 of the chip rate folds onto the band edge,
and the folded part turns with the sampling phase. The tracker recomputes the MMSE
weights of the band-edge bins for every block from the CIR spectrum ``H_0`` and the
block's phase, and it takes the change of the band-edge channel within the block as
noise of the chain (drift noise). It needs one real parameter per chain, the chain's
sampling phase at the CEF, which it refines from the block's decisions.

This brings forward, as far as the sampling drift needs, the decision-directed channel
tracking that the requirements list as later work. The in-band channel is not
tracked, and the tracker assumes that every path into a chain lies on the chip grid of
the chain's main path (our sparse channel, below).

Status
------

The RTL builds the tracker as specified in both builds: the starting phase, the
per-block band-edge weights and the decision update inside ``agc_fft_weights``
(``units/fft_weights.rst``), and the rebuilt and transformed decisions in
``agc_eq_demap`` (``units/eq_demap.rst``), which ``agc_top`` connects on ``trk_*``. The
large build aligns the copies of the large CEF with the cyclic filter of
``units/chan_est.rst``.

- ``agc_fw_track_start`` computes ``psi_c`` at the frame's start from the held Farrow
  phase and the residual delay at ``T``, which the front end passes on
  (``est_hold_phase`` and ``est_hold_drift`` in ``streams.rst``), and from the
  descriptor's ``FRAC_TIMING`` and ``SCO``.
- ``agc_fw_track_factor`` gives ``q_bc(k)`` for lanes 1 and 6 of every W memory word,
  and the drift-noise scale of each chain one cycle later.
- ``agc_fw_track_edge`` keeps ``H_0`` of lanes 1 and 6, forms ``H_b = q H_0`` and
  computes the MMSE weights of those lanes for every block in two weight cells of its
  own, with the drift noise of every chain from the descriptor's ``SCO``. They go into a
  W memory of their own, which the apply array reads in place of lanes 1 and 6 of the
  frame's weights.
- ``agc_fw_track_update`` keeps each block's ``d_b`` and forward bins of lanes 1 and 6
  until the block's transformed decisions arrive, forms the error, the derivative and
  the step, keeps the phase history and gives the band-edge unit the phase of every
  block's pass.

The case writer runs the model receiver as the RTL is built, with the tracker at
``TRACK_STEP = 0.5``, the drift noise and the copy alignment's filter form
(``BUILT_RECEIVER`` in ``dv/model/gen_case.py``). The model figures of this note are
taken with the tracker as specified, which includes the drift noise. The tracker column
of Starting phase alone was taken again with the update from every second block. The
last table of Model figures was taken with an update from every block and without the
drift noise, and was not taken again.

The loss measurement of the test plan (``make measure``) was taken before the decision
update and the drift noise were built, and counted the missing steps against the RTL.
With 16-QAM at +-60 ppm the small build then lost 0.26 dB at the target BER, of which
0.14 dB was the decision update. The large build's RTL had not reached the target BER at
24 dB, the end of the grid, and its loss was therefore more than 2.6 dB. The model as
built reached the target
2.49 dB after the model, mostly for want of the copy alignment.

For a case whose frames all have the full-band pulse, the case writer loads the all-zero
fold-ratio table, and the model uses it as the RTL does. ``sco_qam16_9mhz`` then passes
in the small build (``make unit-sco_qam16_9mhz BUILD=small``), and its large build's model
makes 5 bit errors without the copy alignment.

``dv/model/drift_floor.py --cases`` measured the drift cases as the case writer renders
them (table in Starting phase alone). With the starting phase alone the small build's
model makes no bit error outside the floor blocks. The large build's model needs the
copy alignment for that in five of the seven cases, and with it still leaves 85 bit
errors in ``drift_minus60_qam64`` and 30 in ``drift_slip_block_qam16``, which the
decision update takes to 1 and 0.

The RTL decodes the drift cases as below with the decision update and the drift noise
(``make test BUILD=small|large``), with the model's bit errors in parentheses. Every
top-level case kept the first LLR within 289 cycles (small) and 657 cycles (large).

===========================  ===========================  ================================
case                         small, RTL bit errors        large
===========================  ===========================  ================================
``drift_plus60_qam64``       156 (160) of 1,376,256,      331 (301) of 2,752,512, one
                             pass                         floor block over its bound
``drift_minus60_qam64``      44 (44), one floor block     281 (274), two floor blocks
                             over its bound               over their bound
``drift_qam16_9mhz``         0, pass                      0, pass
``drift_qam64_9mhz``         26 (17) of 344,064, pass     152 (154) of 688,128, pass
``drift_slip_block_qam16``   0, pass                      0, pass
``drift_half_sample_qpsk``   0, record SNR low            0, record SNR low
``drift_half_sample_qam16``  0, record SNR low            0, pass
``ber_qam64_drift``          4,634 of 1,376,256, pass     not defined for the large build
===========================  ===========================  ================================

Before the decision update and the drift noise the small build's RTL made 271, 310, 43
and 4,732 bit errors in the 64-QAM cases, in the order of the table. The blocks over
their bound and the low record SNRs are listed in ``dv/tests/known_issues.txt``. In the
small build the SNR lies 0.1 to 0.9 dB below its bound, which the list traces in part to
the rounding of the CIR taps, whose error is largest in the weak bins near Nyquist, where
the factor raises the channel again.

Channel model
-------------

Bins are signed, ``k_s = k`` for ``k < 256`` and ``k_s = k - 512`` otherwise, so the
Nyquist bin is ``-256``. The band-edge set ``E`` is every bin with ``|k_s| >= 205``
(bins 205 to 307, 103 bins). Other bins keep the frame's weights. We write
``sgn(k)`` for the sign of ``k_s`` and

.. code-block:: text

   e(x)  = exp(j 2 pi sgn(k) x)
   R(k)  = P(1 - |k_s| / 512) / P(|k_s| / 512)

where ``P`` is the spectrum of the radio's overall pulse. For the raised cosine with
``beta = 0.2`` of the frame format note, ``R`` rises from 0 at ``|k_s| = 205`` to 1 at
256. ``R`` is a table of 52 entries that software loads (fold-ratio table in
``interface.rst``), and it resets to this raised cosine.

A radio with another pulse loads that pulse's ratio. A full-band pulse folds nothing onto
the band edge, so it loads all zeros, which makes ``q`` exactly 1 and turns the
band-edge correction off. The widest excess bandwidth the tracker supports is 0.2. The
set ``E`` is fixed at ``|k_s| >= 205`` by the per-block refresh of lanes 1 and 6, and a
wider pulse would fold onto bins below 205, which keep the frame's weights.

``agc_fw_track_edge`` takes the table that the register block snapshotted at the frame's
start (Configuration sets in ``interface.rst``) when the frame's first block enters its
factor pass, and keeps it for the frame, so every block of a frame uses the table the
frame started with.

Let ``psi_c`` be the sampling phase of chain ``c`` at the centre of the CEF, in samples.
When every path into chain ``c`` lies on the chip grid of its main path, the CEF
measures ``H_0(k)[c, s] = A(k)[c, s] (1 + R(k) e(psi_c))`` for every stream ``s``, and
block ``b`` sees

.. code-block:: text

   H_b(k)[c, s] = q_bc(k) H_0(k)[c, s]
   q_bc(k)      = (1 + R(k) e(psi_c + d_b)) * inv(1 + R(k) e(psi_c))
   inv(z)       = conj(z) / max(|z|^2, 1/64)

after its delay correction. The floor in ``inv`` keeps a CEF taken near half a sample
from dividing by its folded null. ``q`` is periodic in ``d_b``, so a slip, which moves
``d_b`` by one sample, leaves it unchanged. We checked the model against a noiseless
render (``dv/model/agc_channel.py`` through the interpolator): with the right
``psi`` it predicts the band-edge bins to -90 dB at ``d_b`` of 0.25 and 0.5.

Starting phase
--------------

At the frame's first block the tracker takes, for every chain,

.. code-block:: text

   psi_c = frac(p_c(T) - d(T) + S0 + S1 sin(2 pi f_c) - S2 rho)

where ``p_c(T)`` is the interpolator's read position of chain ``c`` for the first CEF
chip ``T`` (held from there on), ``d(T)`` the residual delay at ``T`` (half the CEF's
drift, so that the residual is zero at the CEF's centre), ``f_c`` the chain's held
fractional timing and ``rho`` the fine SCO in sample per sample. The constants are
``S0 = 0.0037``, ``S1 = 0.0403`` and ``S2 = 205`` chips.

The correction is needed because the three-point regression pulls its estimate of a
raised-cosine peak towards the nearer sample, by up to 0.04 sample as a sine of the
offset, and because under an SCO its estimate belongs to a point about 205 chips
before the one the resampler takes it for. Without the correction the starting phase
was 0.01 to 0.05 sample off at +-60 ppm, and the model decoded blocks 0 to 7 with bit
errors at 16-QAM and 64-QAM whenever a chain neared half a sample. The constants were
fitted by ``dv/model/start_phase.py`` on a noiseless single-path channel at 0 and
+-60 ppm with delays up to 0.35 sample, where the largest remaining error was 0.007
sample (small build). The same constants left at most 0.004 sample in the large build.
The fractional timing itself is not changed, so the record's ``FRAC_TIMING`` keeps its
definition.

``agc_fw_track_start`` sums the terms in 2^-17 sample with the constants 485, 5282 and
205 and rounds to the 16-bit ``psi_c``. The sine comes from the NCO's table at the upper
ten bits of ``f_c``, whose half step of phase is the largest error, so ``psi_c`` lies
within 11 x 2^-16 sample of the formula. The result leaves two cycles after the inputs.

Decisions and error
-------------------

The equalizer side of the update, the chips and ``X_s(k)`` of lanes 1 and 6, is built in
``agc_eq_demap``, which exports them on ``trk_*`` (Tracker bins in
``units/eq_demap.rst``). ``agc_fw_track_update`` in ``agc_fft_weights`` builds the rest
(Decision update in ``units/fft_weights.rst``).

Once block ``b`` is demapped, each stream's 512 chips are rebuilt: the hard decision of
each of the 448 data symbols (the constellation point of its LLR signs) and the 64 GI
chips. Their 512-point DFT, rotated by the phase ``phi_bs`` that the stream's trailing
GI of block ``b`` measured (the angle of ``c`` in the equalizer note, not the smoothed
loop phase), is ``X_s(k)``. For ``k`` in ``E`` and every chain,

.. code-block:: text

   M_c(k) = sum_s H_0(k)[c, s] X_s(k)
   err_c(k) = Y_c(k) exp(j 2 pi k_s d_b / 512) - q_bc(k) M_c(k)
   J_c(k) = j 2 pi sgn(k) R(k) e(psi_c) (e(d_b) - 1) inv(1 + R(k) e(psi_c))^2 M_c(k)

where ``Y_c`` is the block's forward bin of chain ``c`` and the rotation is the block's
delay correction. ``J`` is the derivative of ``q M`` with respect to ``psi_c``. The
update is a Gauss-Newton step of one half:

.. code-block:: text

   psi_c <- psi_c + (1/2) Re(sum_k conj(J_c(k)) err_c(k))
                    / (sum_k |J_c(k)|^2 + sum_k |M_c(k)|^2)

over the bins of ``E``. ``err``, ``J`` and ``M`` must be in the same units, so the step
does not depend on the scale of ``H_0``, ``Y`` or ``X``. ``psi`` wraps modulo one
sample. The second sum damps the step of a block with ``d_b`` near zero, whose bins
carry almost no information on ``psi``. Without it the model's phase jumped by 0.17
sample at such a block of ``sco_qam16_9mhz`` and the block eight later failed.

Only the even blocks of a frame (0, 2, 4, ...) give an update, and the odd blocks'
decisions are dropped. ``q``, ``inv`` and ``J`` of a block depend on the phase left by
the update before, which is known only after that block's last decision word, the
sums and the reciprocal, while the next block's words can follow its last word at
once. With one update every two blocks the 64 words of the odd block lie in between.
The model follows the rule (``TRACK_EVERY = 2`` in ``agc_rx.py``).

Latency and frame start
-----------------------

The update from block ``b`` is used for the weights of block ``b + 8`` on. Blocks ``0``
to ``7`` use the starting phase. Updates are applied in block order, and each uses the
phase left by the one before. A new frame starts from its own starting phase and
forgets the last frame's. A block without decisions (a frame cut short) gives no update.

Eight blocks are 512 cycles. Measured from a block's issue, its last equalized bin
leaves after about 160 cycles, its last symbol after the inverse FFT and the GI
measurement after about 250, and the rebuilt chips pass a forward FFT (85 cycles and 64
beats) to give the last ``X`` 364 cycles after the issue (``units/eq_demap.rst``). The
new phase is needed when the weight pass of block ``b + 8`` starts, 24 cycles (small
build) or 12 cycles (large build) after its issue (Weights below), so at least ``8 x 64 + 12 = 524`` cycles after block ``b``'s
issue. A shorter latency is allowed, and the model's ``TRACK_LATENCY`` must then follow
it.

The interface allows the last ``X`` word of block ``b`` up to 424 cycles after the
issue, and ``agc_fw_track_update`` holds the new phase 41 cycles after that word, so
the update is in place at most 465 cycles after the issue (405 with the equalizer's 364).
The unit gives the band-edge unit the phase of each block 11 cycles after the block's
issue, from a history of the phase after each block. A block whose decisions never come
leaves its history entry unwritten, and its pass then takes the phase of the pass
before. The first word of an updating block needs the update of the block two before
it, which its last word preceded by at least 65 cycles, 24 more than the unit needs.

Starting phase alone
--------------------

We measured whether the starting phase suffices without the decision update
(``TRACK_STEP = 0``). ``dv/model/drift_floor.py --cases`` decodes the drift cases as the
case writer renders them, over all their blocks, without the tracker, with the starting
phase alone and with the tracker as specified. The table gives the bit errors outside
the floor blocks, with all bit errors in parentheses where they differ. The large build
is decoded with the large-CEF copy alignment. The table was measured before the drift
noise was built and was not run again.

===========================  =====  ==================  ==============  ==============
case                         build  untracked           starting phase  tracker
                                                        alone
===========================  =====  ==================  ==============  ==============
``drift_plus60_qam64``       small  68,242 (84,720)     0 (315)         0 (193)
``drift_minus60_qam64``      small  45,727 (70,513)     0 (302)         0 (118)
``drift_qam16_9mhz``         small  1,990               0               0
``drift_qam64_9mhz``         small  11,912 (18,647)     0 (45)          0 (34)
``drift_slip_block_qam16``   small  2,358               0               0
``drift_half_sample_qpsk``   small  75                  0               0
``drift_half_sample_qam16``  small  5,282               0               0
``drift_plus60_qam64``       large  140,534 (186,331)   0 (1,488)       0 (351)
``drift_minus60_qam64``      large  71,784 (163,803)    85 (2,958)      1 (451)
``drift_qam16_9mhz``         large  14,647              0               0
``drift_qam64_9mhz``         large  23,776 (41,892)     0 (360)         0 (228)
``drift_slip_block_qam16``   large  15,044              30              0
``drift_half_sample_qpsk``   large  64                  0               0
``drift_half_sample_qam16``  large  8,987               0               0
===========================  =====  ==================  ==============  ==============

The starting phase alone removes nearly all of the untracked errors, but it leaves the
large build 85 and 30 bit errors where the tracker leaves 1 and 0, so the decision
update stays in the specification. We built the per-block weights from the starting
phase first, because they give most of the gain, and the decision update after them.
Without the copy alignment the large build's model makes 1,016, 591, 35, 101 and 69 bit
errors outside the floor blocks with the starting phase alone and 872, 447, 23, 65 and
171 with the tracker, in the order of the table, and none in the two half-sample
cases. The tracker column and these figures are those of the update from every second
block (Decisions and error). With an update from every block the tracker column read
0 (187), 0 (115) and 0 (29) in the small build's 64-QAM rows and 0 (378), 1 (438) and
0 (229) in the large build's, and the figures without the copy alignment 1,003, 590, 24,
69 and 283.

Weights
-------

Block ``b`` is equalized with the frame's weights outside ``E`` and with the weights of
the drift noise (below) in ``E``,
``W = (H_b^H S^-1 H_b + I)^-1 H_b^H S^-1`` with ``S = diag(sigma^2 + v_c)``, the frame's
``sigma^2`` and the weight cell's rounding. The bias ``1/beta`` stays the frame's.

The band edge falls on lanes 1 and 6 of the W memory words, so ``agc_fw_track_edge``
walks the 64 words of a block with two cells of its own, one per lane, rather than
borrowing the frame's cells. The small build's cells run in step with the CIR engines
while block 0 can already be issued, and the large build's two 4x4 cells would be busy
for 52 of every 64 cycles, so a shared engine would delay the next frame's weights and
the first LLR. The unit computes lanes 1 and 6 of every word. Outside ``E`` the factor
is exactly one, so those lanes hold the frame's weights bit for bit and the W memory of
the two lanes can replace them whole.

Word ``w`` of block ``b`` is written ``67 + w`` cycles (small build) or ``86 + w``
cycles (large build) after the block's issue. The apply array reads it ``88 + w``
cycles after the issue, and the block before read it at most ``24 + w`` cycles after
this block's issue, because issues are at least 64 cycles apart. One memory of the two
lanes therefore serves all blocks without double buffering. The pass of a block starts
24 cycles (small build) or 12 cycles (large build) after its issue. ``H_0`` of lanes 1
and 6 is kept from the frame's CIR beats and read ``43 + w`` (small) or ``31 + w``
(large) cycles after the issue, and the drift level of word ``w`` (below) is written four
cycles after its beat and read ``31 + w`` (small) or ``19 + w`` (large) cycles after the
issue. In the small build block 0 is issued at least one cycle after the CIR feed
starts, and the feed's beat ``w`` is written ``26 + w`` cycles after that start, so the
level's read follows its write by at least two cycles. The large build issues block 0
at least 256 cycles after the feed starts. The next frame's feed starts at least 66
cycles after the last issue, after the last block's reads.

Fixed point
-----------

============  =======================  ==================================================
quantity      format                   note
============  =======================  ==================================================
``psi_c``     16 bits, ``2^-16``       wraps, and ``d_b`` enters in its 2^-14 units
``R(k)``      UQ1.15, 52 entries       loaded, reset ``R(256) = 2^15``
``e(x)``      NCO quarter-wave table   as the delay correction, 1024 phases a turn
``inv``       per frame                one reciprocal per chain and bin
``H_b``       18-bit bins              ``2^m D q H_0`` rounded and saturated
``A``         16-bit mantissa, 8-bit   drift level ``sin^2(pi r) / (3 v) sum |H_0|^2``
              exponent                 per word, lane and chain, written with the CIR
``D``         UQ1.16                   drift-noise scale per word, lane and chain
``m``         0 to 15                  raise of a lane's rows, ``4^m v`` below 2^24
step          one reciprocal a chain   per block, from ``agc_recip``
============  =======================  ==================================================

The decision update (``agc_fw_track_update``) works in the formats below. ``L`` is the
leading one of the largest part of the frame's ``H_0`` in lanes 1 and 6, and ``M`` is
taken ``2^(L - 3)`` below ``H_q X``. The rotated ``Y`` is taken to the same unit
(``2^13 Y_q`` is the unit of ``H_q X``), and ``err``, ``J`` and ``M`` keep that unit up
to fixed powers of two, so the step does not depend on the scale of ``H_0``, ``Y`` or
``X``. ``q``, ``inv`` and ``J`` are taken at the table's 1024 phases, as in the
band-edge unit, whose weights see the same phases.

================  =============================  =============================================
quantity          format                         note
================  =============================  =============================================
``X_s``           18 bits, ``2^8``               from the equalizer, lanes 1 and 6
``M``             22 bits, ``2^(L-3)`` of        rounded and saturated, 2^6 above its rms
                  ``H_q X``
rotated ``Y``     22 bits, the unit of ``M``     delay correction's table and phase rule
``z``             Q2.15                          ``1 + R e`` at both phases
``inv``           Q4.13                          one reciprocal per chain, bin and block,
                                                 ``|inv| <= 8`` by the floor
``q``, ``D inv``  Q5.12                          ``|q| <= 16``, ``|D inv| <= 17``
``2 pi inv``      Q6.11                          below 51
``G``             Q10.7                          ``2 pi D inv^2``, below 870
``err``           24 bits, the unit of ``M``     saturated
``J``             24 bits, 2^3 of that unit      ``j sgn(k) G M``, saturated
sums              60 bits                        exact over the 103 bins of each chain
step              16 bits, ``2^-16`` sample      one reciprocal a chain, saturated at half a
                                                 sample
================  =============================  =============================================

A step beyond half a sample is saturated, where the model takes it whole modulo one
sample. Such a step comes only from decisions that do not fit the channel. ``Y`` and
``err`` saturate where the block's bin lies more than about 2^6 above the rms of ``M``,
which happens only in bins where the CEF's folded null (a chain within about 0.1 sample
of half a sample) takes ``H_0`` far below the channel, and the model takes them whole. The unit test
(``make unit-track``) bounds the RTL's step against NumPy's double-precision step by the
rounding of every row above, and the bounds of its stimulus lie below 11 x 2^-16 sample.

The tracker changes only the band-edge weights, so the apply array, the delay
correction and the equalizer keep their formats. The model computes ``q`` and the step
in double precision. The RTL is compared with it by hard decisions, which a phase off
by ``2^-12`` sample does not move at the SNRs of the cases.

Limits
------

- A path into a chain that lies off the chip grid of the chain's main path folds with a
  different phase. We rendered a chain with an echo 10.5 chips after the main path
  (``dv/model/agc_channel.py`` and the interpolator, noiseless): at ``d_b = 0.5`` the
  band-edge error is -23 dB of the channel for an echo of -12 dB, -26 dB when the echo
  is a quarter chip off, and -18 dB for an echo of -6 dB, against -13 to -16 dB without
  tracking. Paths on the grid give -90 dB. Every stream into a chain must also share the
  chain's phase.
- The fold-ratio table must match the pulse, and this limit and the one above both show
  at the top level. With 16-QAM at +-60 ppm over 32 blocks, the model as the RTL is
  built makes the following bit errors with the decision update
  (``make unit-<case> BUILD=small|large``, 114,688 bits in the small build and 229,376
  in the large one), with the RTL's in parentheses. ``drift_beta010_qam16`` passes in
  both builds and ``drift_beta010_table020_qam16`` in the small build. The others are
  listed in ``dv/tests/known_issues.txt``, each for single bit errors in blocks that
  the model decodes without error.

  ================================  ===========  ===========
  Case                              Small build  Large build
  ================================  ===========  ===========
  ``drift_beta010_qam16``           0 (0)        3 (5)
  ``drift_beta010_table020_qam16``  102 (103)    73 (73)
  ``echo_off_grid_qam16``           520 (499)    938 (940)
  ================================  ===========  ===========

  The first case is rendered with a raised cosine of excess bandwidth 0.1 and loads
  that pulse's table, and the second keeps the reset table of 0.2. The last case has the 0.2 pulse and its table, with an echo of -15 dB at 10.5
  chips on every chain.
- At ``psi_c + d_b`` within 0.05 sample of half a sample the folded null of the frame
  format note remains, and 64-QAM blocks there are compared by BER. Over frames at
  +-60 ppm this left the model a 64-QAM BER floor near 4 x 10^-4 (small build) and
  2.7 x 10^-4 (large build) in the loss measurement of the test plan, above the target
  BER of 1.96 x 10^-4, and the RTL levelled off near 5.1 x 10^-4 and 2.2 x 10^-3. Those
  runs predate the drift noise. With it the floor ladder gives the model 3.42 x 10^-4
  and 1.93 x 10^-4 at 40 dB (Drift noise). With the chain phase set to its true value
  the model's 64-QAM errors stayed within 0.03 sample of half a sample, and
  ``drift_slip_block_qam16`` decoded without error.
- The floor is not caused by an estimate alone. Without the drift noise the
  known-channel bound of the test plan, which equalizes every block with its own channel
  at the block's centre and the true noise variance, still leaves a BER of
  4.42 x 10^-4 (small build) and 2.29 x 10^-4 (large build) at 40 dB, all in floor
  blocks. At 60 ppm a chain's phase moves by 0.031 sample within one block, and near half
  a sample the folded band-edge bins pass through their null in that time. No weight of
  one block fits both ends of it, and the weak bins, which the weights raise most, take
  the change as interference. The smaller the noise term of the weights, the more they
  raise it, so the bound's BER grew again above 33.5 dB (small build). Taking the
  predicted change as noise (Drift noise) lowers the bound to 1.73 x 10^-4 and
  1.03 x 10^-4 at 40 dB, below the target BER, which supports this cause. It is a limit
  of one linear equalizer per block at one sample per chip, not of the spline, whose
  replacement by a windowed sinc did not lower the bound.
- With the drift noise, only the chain phase adds much to the floor. In the floor
  ladder of the test plan (64-QAM at 40 dB, below) the tracker's ``psi_c`` in place of
  the true phase raises the bit errors from 206 to 393 (small build) and from 216 to 439
  (large build). The CEF estimate adds 14 % (small build) and 3 % (large build), and the
  fold model, the residual delay, the bias and the GI phase each move them by less than
  3 %. The frame's noise estimate brings them down to the model's 353 and 399 (Noise
  estimate). With the true chain phase the model makes 2.17 x 10^-4 and 1.12 x 10^-4 at
  40 dB. We have no change to the phase estimate to propose yet. A decision update used
  one block after its block, in place of eight, gives 2.99 x 10^-4 (small build) and
  1.10 x 10^-4 (large build), but the eight blocks follow from the RTL's pipeline
  (Latency and frame start).
- Blocks 0 to 7 use the starting phase. Near half a sample the band-edge prediction is
  most sensitive to the phase, and delays within 0.1 sample of half a sample, where the
  main tone can move by one sample, leave the fitted correction up to 0.06 sample off.

Drift noise
-----------

The band-edge channel of chain ``c`` changes across block ``b`` from its value at
``d_b + r / 2`` to the one at ``d_b - r / 2``, where ``r = 512 rho`` is the drift over
one block and ``rho`` the frame's fine SCO in sample per sample, which the descriptor's
``SCO`` field carries. We take that change as noise of the chain in the band-edge
weights of every block from block 0. With ``psi_c`` as the block's weights use it,

.. code-block:: text

   v_c(k) = |q(psi_c, d_b - r/2) - q(psi_c, d_b + r/2)|^2 sum_s |H_0(k)[c, s]|^2 / 12
          = (1/3) sin^2(pi r) R(k)^2 |inv(1 + R(k) e(psi_c))|^2 sum_s |H_0(k)[c, s]|^2
   S(k)   = diag(sigma^2 + v_c(k))
   W      = (H_b^H S^-1 H_b + I)^-1 H_b^H S^-1

for ``k`` in ``E``. The factor 1/12 is the mean square of a linear change about its
middle. The difference of the two factors is
``R e(psi) (e(d - r/2) - e(d + r/2)) inv(1 + R e(psi))``, whose magnitude is
``2 |sin(pi r)| R |inv|`` for every ``d_b``, which gives the second form. The model
(``Tracker.drift_power`` in ``dv/model/agc_rx.py``) agreed with the difference of the two
factors, as ``agc_bound.py`` formed it before, to a relative 5 x 10^-9 over 200 random
phases, delays and drifts within the SCO field. ``v_c`` depends on ``psi_c``, so it
follows the phase that each block's weights use, and a decision update that moves
``psi_c`` moves ``v_c`` with it. At 40 dB ``v`` exceeds ``sigma^2`` in the bins next to
Nyquist of every block, because the folded part turns within each block. Near half a
sample it limits the gain of the bins that pass through the null.

The weight cell keeps its form. With ``D_c = (1 + v_c / sigma^2)^-1/2``, row ``c`` of
``H_b`` is scaled by ``D_c``, the usual MMSE cell runs with the frame's ``sigma^2`` and
column ``c`` of its result is scaled by ``D_c`` once more:

.. code-block:: text

   W = (H'^H H' + sigma^2 I)^-1 H'^H D,    H' = D H_b,    D = diag(D_c)

This equals the form above with ``S = sigma^2 D^-2``, and the two agreed in NumPy to a
relative 5 x 10^-9 over random 4x4 channels. ``D_c`` lies in (0, 1] and is one where
``R`` or the SCO is zero. The RTL computes ``D`` for every word and block in the factor's
pass, from the phase that the pass reads (``units/fft_weights.rst``). The model receiver
uses the first form in double precision, with the frame's ``sigma^2`` and the register
value of the fine SCO. It is the default of ``agc_rx.Receiver`` (``drift_noise``), and
``agc_bound.py`` takes the same formula for the bound and every step of its ladder.

The floor ladder of the test plan (``python3 dv/model/agc_bound.py --build small|large
--modulation qam64 --snrs 40``) gives the figures below at 64-QAM and 40 dB, with the
bit errors in parentheses. A point holds 1,032,192 bits in the small build and twice as
many in the large build.

=============================================  ==================  ==================
64-QAM at 40 dB, BER                           small build         large build
=============================================  ==================  ==================
model receiver (``noise`` step)                3.42 x 10^-4 (353)  1.93 x 10^-4 (399)
model without the drift noise                  3.94 x 10^-4 (407)  2.73 x 10^-4 (564)
known-channel bound (``bound`` step)           1.73 x 10^-4 (179)  1.03 x 10^-4 (212)
bound without the drift noise                  4.42 x 10^-4 (456)  2.29 x 10^-4 (473)
model with the true chain phase                2.17 x 10^-4 (224)  1.12 x 10^-4 (231)
=============================================  ==================  ==================

The rows without the drift noise are the variants ``model_no_drift_noise`` and
``bound_no_drift_noise``. The drift noise takes the bound below the target BER of
1.96 x 10^-4 in both builds, and the model of the large build just below it. The small
build's model stays above it, because the chain phase's own error remains (Limits).

Noise estimate
--------------

The frame's ``sigma^2`` is the mean power of the CIR lags outside the cut, from every
CIR of the chain (``noise_var`` in ``agc_rx.py``). The channel estimator's ``cir_nvar``
is built to follow the model's within 1/64 (``units/chan_est.rst``), so the model's
figures stand for both. In the floor ladder's loss case at 40 dB (small build) it reads
3.48, 4.12, 4.79 and 3.47 times the thermal noise at the ADC, the noise of the channel
model plus the ADC's rounding, in its four frames at +60, -60, +60 and -60 ppm. We
rendered the case again with one cause taken away at a time
(``python3 dv/model/agc_bound.py --build small|large --modulation qam64 --snrs 40
--noise-trace``). Each figure is the estimate over the thermal noise of the case as
given, frame by frame.

========================================  ==========================  ==========================
render                                    small build                 large build
========================================  ==========================  ==========================
as given                                  3.48, 4.12, 4.79, 3.47      3.81, 3.43, 3.15, 3.97
without noise                             3.06, 3.17, 4.00, 2.29      2.90, 2.57, 2.28, 3.04
without noise and SCO                     0.38, 0.33, 0.90, 0.55      0.86, 0.83, 0.64, 0.32
without noise, SCO and CFO                1.57, 0.91, 1.78, 1.23      1.34, 2.17, 3.35, 3.15
with noise, without SCO                   1.24, 1.08, 1.77, 1.30      1.75, 1.73, 1.49, 1.22
========================================  ==========================  ==========================

The excess is not noise. Without noise the estimate keeps 2.3 to 4 times the thermal
noise, and nearly all of it goes with the SCO. The resampler holds its phase during the
CEF, so the channel drifts by 0.077 sample across its 1,280 chips at 60 ppm, and the CEF's
sequences, which are combined to cancel their correlation sidelobes, see slightly
different channels. This points to the correlation residue of that drift, which falls
on every lag of the window and therefore on the cut's taps as well. The large build's
CEF is twice as long, with its copies aligned to the CEF's centre (``units/chan_est.rst``),
and shows the same pattern. We did not trace the CFO-free row, whose noiseless estimate
is higher than with the CFO in both builds.

The drift noise does not make the excess unnecessary. It covers the change within a
data block, while the excess, which helps only with the estimated channel, goes with an
error of the channel estimate itself. In the
ladder with the drift noise the true noise in place of the estimate (``gi`` step against
``noise`` step) raises the model's bit errors from 353 to 402 (small build) and from 399
to 438 (large build), while with the true channel the estimate costs 179 to 191 and 212
to 215. Other scales of the estimate gave no clear gain (variants ``model_noise_half``,
``model_noise_double`` and ``model_noise_true_double``). Half of it gave 375 (small
build) and 427 (large build) bit errors, twice it 346 and 371 and twice the true noise
382 and 422, against 353 and 399 with the estimate and a spread of about 20 at these
counts. The large build's 7 % with twice the estimate did not hold at 36 dB (444 and
437) or with the loss case's next seed at 40 dB (``--seed 2``, 616 and 613). The estimate
is therefore kept, in the model and in the RTL.

Model figures
-------------

``dv/model/drift_floor.py`` renders one noiseless block through the pulse and the
interpolator at a chain phase of 0.1 and compares the delay-corrected channel after a
drift ``r`` with the one at ``r = 0``. The error is given in dB of the channel, over all
512 bins. The last column has a -12 dB echo half a chip off the grid.

=======  ===========  ===============  ===============  ======================
``r``    full band,   raised cosine,   raised cosine,   raised cosine, tracked,
         untracked    untracked        tracked          off-grid echo
=======  ===========  ===============  ===============  ======================
0.125    -30.8        -22.2            -99.6            -31.9
0.25     -25.5        -16.8            -94.3            -26.5
0.5      -22.4        -13.5            -90.9            -23.2
=======  ===========  ===============  ===============  ======================

The full-band render drifts less, but its tail ahead of the cut is -19.7 dB at a margin
of 6 lags against -43.5 dB for the raised cosine (-15.7 and -23.3 dB at 3 lags), and
its drift cannot be predicted from one phase.

Before the drift noise was built, the model receiver decoded the cases below at 40 dB
SNR with the random delay per chain of their seeds, over 40 blocks (``sco_qam16_9mhz`` has 8 blocks in its case entry),
with the starting-phase correction. The 64-QAM blocks with bit errors under the tracker
are mostly those with a chain within 0.1 sample of half a sample, and the case writer
counts those within 0.05 sample as floor blocks.

=====================  =====  ===================  ==================
case, 40 blocks,       build  bit errors without   bit errors with
raised cosine                 the tracker          the tracker
=====================  =====  ===================  ==================
``sco_plus60_qam64``   small  11,371 of 215,040    108
``sco_minus60_qam64``  small  9,189                9
``sco_plus60_qam64``   large  25,155 of 430,080    99
``sco_minus60_qam64``  large  26,858               335
``sco_qam16_9mhz``     small  919 of 143,360       0
``sco_qam16_9mhz``     large  2,219 of 286,720     0
=====================  =====  ===================  ==================
