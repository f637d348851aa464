Frame format
============

The receiver expects the team's own multi-stream preamble, built from Golay
complementary pairs that software loads as delay and weight vectors (see the Golay
vector word in the internal streams note). Every chip is +1 or -1 on the real axis.
The format follows the multi-stream layout of the first reference document (Fig. 1);
no standard's sequence tables are used and no standard is claimed.

Fields
------

Lengths are in chips. ``N_L = 2^K_L``, ``N_S = 2^K_S`` and ``N_C = 2^K_C`` come from
configuration word FRAME0, the repetition counts from FRAME1 and ``N_B`` from FRAME2.
``N_L`` is 32 or 64, and ``N_S`` and ``N_C`` are 128 or 256, in any combination. The
block layout does not depend on them.

=========  ====================================================  ================
field      content                                               default length
=========  ====================================================  ================
L-STF      ``R_L`` copies of ``S_L``, then one ``-S_L``          33 x 64 = 2112
STF        stream ``s`` sends ``R_S`` copies of its ``S_s``      14 x 128 = 1792
CEF        prefix, U, V, postfix per stream (below)              10 x 128 = 1280
CEF large  the CEF twice, second copy inverted for streams 3, 4  2560
data       ``N_B`` blocks of GI and 448 symbols, then one GI     512 N_B + 64
=========  ====================================================  ================

``S_L`` is Ga of the L-STF word, ``S_s`` is Ga of word S1 to S4, and the GI is Ga of
the GI word (``N = 64``). Every stream sends the same L-STF and the same GIs.

The CEF of a stream uses one pair ``(Ga, Gb)`` of length ``N_C``: streams 1 and 3 the
CEF word, streams 2 and 4 the mate word. With ``N = N_C``:

.. code-block:: text

   prefix  = -Ga
   U       = [ -Gb  -Ga  +Gb  -Ga ]
   V       = [ -Gb  +Ga  -Gb  -Ga ]
   postfix = -Gb

The prefix equals U's last segment and the postfix equals V's first segment, and V's
last segment equals U's last segment, so U and V are each cyclic over ``+-N_C`` lags.
U and V form a periodic complementary pair of length ``4 N_C`` (their aperiodic
sidelobes do not cancel, which the prefix and postfix make harmless), and U, V of the
mate are periodic zero-cross-correlation partners of U, V. In the large build the whole
10 ``N_C`` sequence is sent twice; streams 3 and 4 send copy 2 negated.

The default vector words in ``rtl/agc_cfg_defaults.vh`` satisfy all of this at the
default lengths, and the reference model checks them. A word used at length ``N`` must
have delays that are a permutation of ``1 .. N/2`` over its first ``log2 N`` stages.
The defaults of S1 to S4, CEF and mate use stages 0 to 6 only, so for 256 chips stage 7
needs the delay 128 (exponent 7), and the default ``S_L`` word has no valid 32-chip
form. The top-level cases at other lengths (``dv/tests/cases/cases.json``) carry such
words.

Data symbols are Gray-mapped QPSK, 16-QAM or 64-QAM with unit average energy. For
``m`` bits per axis the first bit of the axis is the sign (0 positive) and the rest
select the magnitude in Gray order (16-QAM: 0 -> 1, 1 -> 3; 64-QAM: 00 -> 1,
01 -> 3, 11 -> 5, 10 -> 7, in units of ``1/sqrt(10)`` and ``1/sqrt(42)``). A symbol's
bits are the I bits, then the Q bits. Symbol ``k`` of block ``b`` carries bits
``(448 b + k) 2m`` onward of the stream's bit sequence.

Channel estimate
----------------

Let ``T`` be the sample index of the first CEF chip on the main path, and
``e_j = T + N (2 + j) - 1`` the last chip of U's segment ``j``, ``f_j = T + N (6 + j) - 1``
that of V's segment ``j``. For a correlator slot loaded with the pair of stream
``s``, and a lag ``tau`` relative to the main tone,

.. code-block:: text

   C(tau) = - XB(e_0+tau) - XA(e_1+tau) + XB(e_2+tau) - XA(e_3+tau)
            - XB(f_0+tau) + XA(f_1+tau) - XB(f_2+tau) - XA(f_3+tau)

On noiseless input, ``C(tau) = 8 N_C g_s(tau)`` exactly at every lag ``tau`` that lies
within ``N_C`` of every tap of the channel ``g``, and the same sum taken with
the other stream's pair gives exactly zero contribution from stream ``s``. This is the
summed pair correlation ``N delta`` (with ``N = 8 N_C``) and the zero mate cross term
of the requirements, and it holds at precursor lags as well. The large build forms
``C1 + C2`` for streams 1 and 2 and ``C1 - C2`` for streams 3 and 4 from the two copies,
so ``N = 16 N_C`` there.

The captured lags are ``tau = -W_P - M_P .. N_C - W_P - M_P - 1``, where ``M_P = 6`` is
the precursor margin (see the channel estimator note).

Timing reference
----------------

The detector's main tone ``n_m`` is the index of the L-STF correlation peak. The
boundary index ``p_b`` is the peak of the inverted last period, which is the last
L-STF chip on the main path. The STF starts at ``p_b + 1``, the CEF at
``T = p_b + 1 + R_S N_S`` and the data at ``T + 10 N_C`` (``20 N_C`` in the large
build). Block ``b``'s FFT window starts at ``T_data + 64 + 512 b + n_t - M_P``, where
``n_t <= 0`` is the joint ISI-free timing relative to the main tone and ``M_P`` the
precursor margin. The window and the CIR cut start at the same lag, so cut tap ``k`` is
the circular delay ``k`` of the window.

Every chain is sampled on the chip grid of the main path, each with its own fractional
timing. A chain whose path lies whole samples from the main path, for example through a
longer cable, keeps that distance as a lag of its own CIRs, and ``n_t`` lies at or
before it (channel estimator note).

Overall pulse
-------------

The receiver samples every chain at one sample per chip. We take the overall pulse of
transmitter, radio and ADC filters to be a raised cosine with an excess bandwidth of
``beta = 0.2``, so the spectrum is flat up to 0.4 of the chip rate and zero above 0.6 of
it. The reference model renders every chain at continuous time through this pulse
(``dv/model/agc_channel.py``), and the default cases, the random regression and the loss
measurement use it. A full-band windowed sinc stays available as an option of a case.

The pulse has two consequences for the receiver.

- At a sampling phase ``r`` off the chip grid the pulse has tails on both sides of every
  path. At ``r = 0.5`` the tail ahead of lag ``-M`` holds -29 dB of the path's energy
  for ``M = 4``, -36 dB for ``M = 5`` and -44 dB for ``M = 6`` (``M = 6`` is our margin).
- The band from 0.4 to 0.6 of the chip rate folds onto the band edge. After the
  per-block delay correction, bin ``k`` of chain ``c`` and stream ``s`` sees
  ``H_b(k) = A(k) + B(k) exp(j 2 pi sgn(k) r_b)`` (``k`` signed, the Nyquist bin counted
  as negative), where ``B`` is the folded part and ``r_b`` the block's residual delay.
  ``B`` is zero for ``|k| < 205``. The CEF measures ``H_0 = A + B``, so a block whose
  phase has drifted by ``r_b`` meets an error of ``B (exp(j 2 pi sgn(k) r_b) - 1)``.

The second effect sets the drift floor below. The folded term also leaves a null near
the Nyquist bin at exactly half a sample, which no processing at one sample per chip
restores. The model measured it on ``clean_qam64`` (no SCO, every chain at the same
fractional delay, 40 dB SNR, small build):

==================  ==============  ====================================
fractional delay    EVM, block 0    bit errors in 4 blocks
==================  ==============  ====================================
0.35                -35.1 dB        64-QAM: 0
0.40                -31.8 dB        64-QAM: 0
0.45                -23.6 dB        64-QAM: 16 in 21,504
0.50                -16.4 dB        64-QAM: 1,076 in 21,504
0.50                -14.7 dB        16-QAM: 20 in 14,336, QPSK: 0
==================  ==============  ====================================

Part of the null comes from the interpolator, whose symmetric kernel at a phase of half
a sample has a zero at the Nyquist bin. With a random delay per chain the chains cross
half a sample in different blocks, and the MMSE weights take the band edge from the
other chains through the cross coupling. A 64-QAM block in which a diagonal chain lies
within 0.05 sample of half a sample may make bit errors at any SNR, so such blocks are
compared by BER. With every chain at half a sample at once, 16-QAM is not exact either.
Over frames at +-60 ppm, where every chain crosses half a sample about once in 32
blocks, the model's 64-QAM BER levels off near 4 x 10^-4 above 36 dB SNR (small build,
``dv/model/agc_loss.py``).
