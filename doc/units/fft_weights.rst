FFT and weight engine
=====================

``agc_fft_weights`` sits between the front end and the equalizer. It keeps the data
blocks of every chain in a time-domain block buffer, transforms each frame's CIRs,
computes one set of MMSE weights per frame into the W memory (2x2 in the small build,
4x4 in the large build), and feeds every
admitted block through a forward FFT per chain and the apply array. The result is the
equalized bin stream of the internal streams note, one 64-beat block at a time,
followed by exactly one terminator per frame.

Sub-modules:

- ``agc_fw_control``: block buffer writer, frame table, descriptor and tap-slot
  bookkeeping, frame sequencer, admission and output tokens
- ``agc_fw_buffer``: block buffer (two banks per build) and the rotating window read
- ``agc_fw_cir``: tap buffer and the CIR engines
- ``agc_fw_weights``: weights, bias and ``1/beta``, with eight ``agc_fw_weight_cell``
  (small build) or the H memory and two ``agc_fw_quad_cell`` (large build)
- ``agc_fw_quad_cell``: 4x4 weights of one subcarrier per cycle, built from
  ``agc_fw_quad_gram`` (normalization and Gram matrix), ``agc_fw_quad_schur`` (block
  ``A`` and the Schur complement), ``agc_fw_quad_output`` (shared exponent, apply shift
  and bias), ``agc_fw_cdot`` (sums of complex products), ``agc_fw_block_norm`` and
  ``agc_fw_delay``
- ``agc_fw_apply``: ``X = W Y`` per subcarrier and stream
- ``agc_fw_track_start``, ``agc_fw_track_factor`` and ``agc_fw_track_edge``: the
  band-edge tracker's starting phase and per-block weights of lanes 1 and 6, with the
  frame's fold-ratio table from the registers
- ``agc_fw_track_update`` with ``agc_fw_track_upd_bins``: the tracker's decision update
  and the phase of every block's pass
- ``agc_fw_delay_rot``: delay correction, the rotation of every bin by its block's
  residual delay

Ports are those of ``u_fft_weights`` in ``agc_top``.

Normal operation
----------------

Writer
~~~~~~

A descriptor on ``fe_ctx_valid`` takes the next entry of an eight-entry frame table.
With error code 0 it arms the writer with ``T_data`` (``AGC_CTX_DATA_IDX``) and
``N_B``. The writer starts at the first ``est`` beat whose tag is at or past
``T_data`` (modular compare) and writes ``64 N_B + 8`` beats, which include the final
GI. Block ``b`` counts as written once ``64 (b + 1) + 8`` beats are in, so its window
is complete for any start ``n_t - M_P`` in ``-38 .. -6``. The writer also keeps each block's residual delay
``d_b``, the ``est_drift`` of the frame's beat ``40 + 64 b`` (tag ``T_data + 320 + 512 b``),
which lies within 32 chips of the middle of block ``b``'s window. It travels with the
block to the delay correction. With the frame's first written beat the writer also
takes ``est_hold_phase`` and ``est_hold_drift`` into the frame's table entry. A frame
whose CIR burst starts it before that beat takes the levels as they are, which already
hold the frame's values, because its CEF has passed. The writer does not stall; a beat that
finds the buffer full ends the frame's writing (see Overflow).

The delays are kept in a table of one 16-bit entry per buffered block (4 or 8). Blocks
are numbered in the order in which they are completed, over all frames, and block
``b``'s delay is written to the entry of its number modulo the table size at beat
``40 + 64 b``. At that beat the blocks before it are complete, so its number is the
count of completed blocks. A block that is never completed (the writing ends between its beat 40
and its last beat) leaves its entry to the next block written. Each frame table entry
keeps the number of the frame's block 0, and the sequencer reads the entry of block
``b`` when it issues it. An entry is overwritten only at beat 40 of a block a whole
table later, which cannot be written while the earlier block waits for its issue,
because the buffer would then hold more than its depth.

The block buffer holds ``64 x 4`` beats (small build) or ``64 x 8`` beats (large build)
of all chains. Even beats sit in one ``agc_ram_1r1w`` bank and odd beats in another.

CIR bursts
~~~~~~~~~~

A CIR burst is queued with its descriptor, the chain mean of ``cir_nvar`` (rounded
down, UQ18.6) and its beat count. Its taps go into one of two tap slots
(``agc_ram_1r1w``, 16 x 1024 bits in the small build, 16 x 4096 bits in the large
build). Bursts arrive in the order of the descriptors
on ``fe_ctx``, so the n-th burst belongs to the n-th frame table entry.

The descriptor queue has eight places, one per frame table entry. A frame at the head
can wait in BLOCKS for output room as long as the sink stalls, and every frame started
behind it sends its burst in that time, so only the table bounds the queue. The record
slots bound the table (``interface.rst``). The queue keeps the context without the
record fields from ``SNR`` on, which are zero until the equalizer fills them, so that
the eight places fit in flops. Those fields leave the unit as zero.

Frame sequencer
~~~~~~~~~~~~~~~

Frames are served strictly in order. A frame starts when the previous frame's
terminator has been issued, its burst is at the head of the queue and the decision
update holds no block of the frame two before it (``start_free``, see Decision update).
The sequencer then:

1. feeds the tap slot to the CIR engines for 64 cycles per round (taps past ``L_CIR``
   are zero), one round in the small build and two in the large build, and gives the
   tracker the frame's held phase, residual delay at ``T``, ``FRAC_TIMING`` and ``SCO``
   with ``frame_start``,
2. issues block 0 no earlier than 1 cycle (small) or 256 cycles (large) after the CIR
   feed started, so that every weight is in the W memory before block 0 reads it and
   ``1/beta`` is ready before block 0's last beat,
3. issues block ``b`` when it is written, no block is being read, and
   ``eq_room_beats`` is at least the block's LLR beats (14, 28 or 42 for QPSK, 16-QAM and
   64-QAM from ``AGC_CTX_MOD``), pulsing ``blk_admit`` with ``blk_admit_beats``,
4. issues the terminator when ``N_B`` blocks have been issued or the frame's writing
   has ended without more complete blocks.

A block reads 64 consecutive cycles and nothing stalls inside it, so blocks leave at
most one per 64 cycles. The next frame's CIR feed starts after the previous frame's
terminator is issued, more than 64 cycles after its last block was issued. Its weight
writes start 46 cycles (small) or 147 cycles (large) after the feed. The writes and
the reads of a block both walk the W memory upwards from word 0, the reads one word a
cycle from 88 cycles after the block's issue and the writes at most one word a cycle.
Every word is therefore rewritten after the last block of the previous frame has read
it, so one W memory serves both frames. The frame's W memory keeps lanes 0, 2 to 5 and
7 (``agc_ram_1r1w``, 64 x 900 bits in the small build, 64 x 3492 bits in the large
build). Lanes 1 and 6 come from the band-edge W memory for every block (Band-edge
weights below).

Window read
~~~~~~~~~~~

Block ``b`` starts at sample ``T_data + 64 + 512 b + n_t - M_P`` (``n_t`` is the signed
``AGC_REC_NT`` and ``M_P`` the precursor margin ``AGC_CIR_MARGIN``), the lag at which
the CIR cut starts. The reader fetches beats ``q`` and ``q + 1`` from the two banks in
every cycle, with ``q`` the beat holding the window's first sample, and rotates them
by ``(n_t - M_P) mod 8`` samples. When that is 0 only beat ``q`` is read.

Transforms and lockstep
~~~~~~~~~~~~~~~~~~~~~~~~

Data blocks go through ``agc_fft512`` per chain (``IN_W`` 12, ``SCALE_LOG2`` 2). The CIRs
go through ``agc_cir_fft`` (``IN_W`` 16), the pruned transform of 64 taps, which gives
the bits of ``agc_fft512`` with ``SCALE_LOG2`` 0 and ``IN_SPAN_LOG2`` 6 in 24 cycles instead
of 85.
The small build has four CIR engines and transforms its four CIRs in one round. The
large build has eight CIR engines and transforms its sixteen CIRs in two rounds, chains
0 and 1 first, then chains 2 and 3. All engines deliver bit-reversed order, so the
weight cells, the H and W memories (64 words, one per beat) and the apply array all
work on beat ``b``, lane ``j`` = subcarrier ``bitrev9(8b + j)`` without reordering.

The large build does not borrow the forward engines for the second round. Their
inputs are 12 bits wide and scaled by 4, so carrying 16-bit taps at unit scale would
mean a wider forward engine and a mux and demux on the data path. We pay for four more
CIR engines instead. The latency is the same as with the borrowed engines.

Units and scaling
-----------------

=============  ======================================  ==============================
quantity       representation                          in ADC units
=============  ======================================  ==============================
tap            16-bit, ``8 h``                          ``h`` per unit chip
data sample    12-bit                                   ADC LSB
noise          UQ18.6 integer ``v``                     ``sigma^2 = v / 64`` LSB^2
``H_q``        CIR engine output                        ``8 H``
``Y_q``        data engine output                       ``Y / 4``
=============  ======================================  ==============================

Here ``H`` and ``Y`` are unnormalized 512-point DFTs. Because ``S = DFT(s)`` of
unit-energy symbols has variance 512 per bin and the noise has ``512 sigma^2``, the
MMSE weights are ``W = (H^H H + sigma^2 I)^-1 H^H`` in the units above (1/ADC LSB).
The bins are ``X = 2^10 W Y = 2^12 W Y_q``.

Note that ``(8 sigma)^2 = 64 sigma^2 = v``, so the noise term in ``H_q`` units is the
register value itself.

Weight cell
-----------

Per subcarrier the cell works on a normalized channel ``H' = H_q 2^-k``. The exponent
``k`` puts the largest I or Q component of the four entries into ``[2^14, 2^15)``, but
is never below ``k_N = -((32 - lead(v)) >> 1)``, which keeps the noise term below
2^29. Then (all products exact, one rounding per line):

- ``G'' = round((H'^H H') / 2^4) + round(v 2^-(2k + 4))``, 30-bit entries
- ``det = g00 g11 - |g01|^2``, at least 1
- ``A = adj(G'') H'^H``
- ``1/det = m 2^-15 2^-e`` from ``agc_recip``
- ``P = A m``, normalized to an 18-bit mantissa ``W_m`` with ``|W_m|`` max in
  ``[2^16, 2^17)`` and a per-subcarrier shift ``s = 20 + e + k - lead(P)``, clamped to
  ``0 .. 63`` (63 when the channel is zero)

The products ``P = A m`` and ``(A H')_ss`` are 49 x 16 bits. Each is taken in three
16-bit slices of ``A``, and the slices are added in later stages (the bias over the
stages that wait for the reciprocal).

The determinant products are 30 x 30 bits, which do not fit one cycle. We split every
Gram entry into two 15-bit halves (the upper half signed for ``g01``), take the half
products in one stage and add them, with the subtraction of ``|g01|^2``, into ``det``
in the next. The clamp to 1 then only looks at the sign and a zero test. The stage this
needs comes from the Gram sums, which add the four squares or cross products, the
rounding constant and the noise in one stage. The noise term ``round(v 2^-(2k + 4))``
is added four bits up, ahead of the shift, which gives the same result as adding it
after the rounding. The noise term itself is shifted in stage 3 with one extra bit and rounded
in stage 4, so neither stage holds a wide adder. The cell keeps its latency of 19
cycles.

A W memory word holds, per lane, ``W_m`` (stream ``s``, chain ``c`` at entry
``2s + c``) and ``s``. The apply array computes
``X_s = sat18((sum_c W_m[s][c] Y_q[c] + 2^(s-1)) >> s)``.

Delay correction
~~~~~~~~~~~~~~~~

The resampler holds its phase from the CEF on, so block ``b`` is read ``d_b`` samples
(2^-14 sample, signed 16 bits) ahead of where the channel estimate refers
(``units/derot_resamp.rst``). A delay is a linear phase across the bins, so the apply
array's output is rotated per bin and stream before the inverse transform. For beat
``q``, lane ``j`` the subcarrier is ``k = bitrev9(8 q + j)``, taken signed
(``k_s = k - 512`` for ``k >= 256``), and

.. code-block:: text

   p  = ((k_s d_b) >> 13) mod 1024
   theta = 2 pi (p + 0.5) / 1024
   X' = sat18((X_I cos - X_Q sin + 2^14) >> 15) + j sat18((X_Q cos + X_I sin + 2^14) >> 15)

which multiplies ``X`` by ``exp(+j 2 pi k_s d_b 2^-14 / 512)`` to within half a phase
step. Cosine and sine come from the quarter-wave table of the NCO, with the same
quadrant rules (``units/derot_resamp.rst``). The phase is the same for every stream of
a lane, so one phase per lane serves all streams. With ``d_b = 0`` the rotation is by
``pi / 1024`` on every bin, a common phase that the GI tracking removes.

The weights of the band-edge bins (``|k_s| >= 205``) are recomputed for every block
by the band-edge tracker (``units/tracker.rst``), which takes the same ``d_b``.

``agc_fw_delay_rot`` takes ``d_b`` with the block's issue into a queue of two entries,
because a block reaches the apply array 88 cycles after its issue and the next block
can be issued 64 cycles after it. The phase is computed while the beat is in the apply
array. Two cycles after the beat enters the apply array, the lane products
``k_s d_b`` (9 x 16 bits) are formed and ``p`` is registered. The table is read in the
next cycle, so cosine and sine are registered when the apply output arrives. The
rotation takes two stages. The first forms the two products of each part and adds them
with the rounding constant, and the second shifts and saturates.

To keep the added latency at one cycle, the apply array adds the complex terms of all
chains and its rounding constant in a single stage. Its stages are the W memory read,
the products, the sum and the shift with ``sat18``.

The bias uses ``(W H)_ss = (A H')_ss / (2^4 det)``, taken to UQ2.16 per subcarrier,
summed over the 512 subcarriers and divided by 512. ``eqb_beta_inv`` is its reciprocal
in UQ2.14 (saturated at 0xFFFF when ``beta`` is below 1/4). It is updated once per
frame and is valid with ``eqb_last`` of the frame's block 0 (the checker asserts this).

4x4 weight engine
-----------------

In the large build the weights cannot follow the CIR engines in lockstep, because the
engine handles two subcarriers per cycle. Every H beat therefore goes into the H memory,
two ``agc_ram_1r1w`` banks of 64 x 2304 bits, one per round, so that a round writes
whole words without a mask. The engine starts with the first beat of round 1 and reads
one beat of both banks every four cycles, so it never overtakes the round 1 writes.
Lanes ``2q`` and ``2q + 1`` of that beat go to the two ``agc_fw_quad_cell`` in cycle
``q``, and the W memory word of the beat is written once lanes 6 and 7 are out.

The cell normalizes ``H_q`` exactly like the 2x2 cell (``H' = H_q 2^-k`` with 16-bit
entries and the same noise floor on ``k``). From there on every matrix is kept as
mantissas with one shared exponent. A block normalization (``agc_fw_block_norm``, 3
cycles) finds the leading one of the group and rounds it to 22-bit mantissas. It
shifts first and then adds the rounding bit to the short result, which gives the same
mantissas as rounding the full value. With
``G = H'^H H' + v 2^-2k I`` split into 2x2 blocks ``A``, ``B``, ``r`` and ``H'`` into
streams 0 and 1 (``H1``) and streams 2 and 3 (``H2``), the cell computes:

- ``det(A)``, ``Pa = adj(A) B`` and ``Qa = adj(A) H1^H``
- ``S' = det(A) D - B^H Pa`` and ``R' = det(A) H2^H - B^H Qa``, where ``S' = det(A) S``
  and ``S = D - B^H A^-1 B`` is the Schur complement
- ``W2 = adj(S') R' / det(S')``, the rows of streams 2 and 3
- ``W1 = (Qa - Pa W2) / det(A)``, the rows of streams 0 and 1

Both reciprocals come from ``agc_recip``. The terms of a difference are aligned to the
larger exponent before they are subtracted. For ``U = Qa - Pa W2`` both shifts sit in the
stage that sums ``Pa W2``, so the subtraction has a stage of its own. ``Qa`` first gets 20 guard bits to keep the
precision of the cancellation in ``W1``. The two row pairs are then aligned to one
exponent ``e_W``, rounded to the 18-bit ``W_m`` of the W memory and given the apply
shift ``s = e_G + k - 15 - e_W``, clamped to ``0 .. 63``. The bias is
``(W H)_ss = Re(sum_c W_m[s][c] H'[c][s]) 2^(e_W - e_G)`` in UQ2.16. Its sum, mean and
reciprocal follow the small build with two cells instead of eight.

The 22-bit mantissas make most products of this cell 23 x 23 bits. With 18-bit
mantissas the worst test subcarrier (``cond(H)`` of 63) was 20 % off, because the
rounding of ``G`` grows with ``cond(H)^2``. A 23 x 23 product does not fit one cycle, so
``agc_fw_cdot`` takes every product of the ``adj(A)``, Schur, ``adj(S)``, ``Pa W2`` and
bias steps in two halves of its second factor (12 low bits unsigned, 11 high bits
signed). The half products are registered, and their sum is added into the
existing sum stage that follows, so the latency is unchanged. The Gram products are
16 x 16 bits and the products with a reciprocal are 23 x 17 bits, and both stay whole.
All results are bit-exact with the unsplit products.

Latency
-------

====================================================  ======  ======
step                                                  small   large
====================================================  ======  ======
block issue to window beat into the forward FFT       3       3
forward FFT, first beat in to first beat out          85      85
apply (W memory read, products, sum, shift)           4       4
delay correction (rotation, saturation)               2       2
block issue to first ``eqb`` beat                     94      94
CIR feed start to first H beat                        26      26
CIR feed start to first H beat of round 1             --      90
H memory read and lane select                         --      3
weight cell and write register                        20      51
CIR feed start to first W memory write                46      147
CIR feed start to last W memory write                 109     399
CIR feed start to block 0 issue                       1       256
CIR feed start to first ``eqb`` beat                  95      350
====================================================  ======  ======

A terminator leaves 94 cycles after it is issued, which is at least 64 cycles after the
frame's last block was issued, so it follows that block's last beat.

Special cases
-------------

- A descriptor or CIR burst with a nonzero error code gives a terminator only, in
  order, with that code. If the writer is on that frame, it stops at once.
- ``fe_data_abort`` ends the writing of the frame being written. Blocks written before
  it are still equalized, and the terminator carries the abort code. It is ignored
  when no frame is being written. Because a block can be issued before the abort
  arrives, ``eqb_frame_last`` marks block ``N_B - 1`` only, and a frame cut short ends
  with its terminator.
- A new ``fe_ctx_valid`` with code 0 while a frame is still being written ends that
  writing with code ``PREEMPTED``.
- Overflow: a beat that finds ``64 x 4`` (or ``64 x 8``) beats still held ends the
  frame's writing with code ``OVERFLOW``. Beats are held from the start of the block
  being read (at most 12 beats before its window). The frame then admits no further
  block, so its terminator follows its last admitted block, and its remaining input is
  dropped. A later frame that overflows while an earlier one is still being served
  gets a terminator only.
- A CIR burst that finds both tap slots in use gets a terminator with ``OVERFLOW``.
- ``term_ctx`` and ``eqb_ctx`` are the frame's ``cir_ctx`` with only the error field
  replaced in ``term_ctx``.

Band-edge factor
----------------

``agc_fw_track_factor`` computes the factor ``q_bc(k)`` of the band-edge tracker
(``units/tracker.rst``) for one block. It is used by the band-edge weights below.

The band-edge bins (``|k_s| >= 205``) fall on lanes 1 and 6 of the W memory words only.
Lane 6 of word ``w`` holds ``k = 192 + bitrev6(w)``, which is in the band edge for
``bitrev6(w) >= 13``, and lane 1 holds ``k_s = bitrev6(w) - 256``, which is in it for
``bitrev6(w) <= 51``. The unit therefore walks the 64 words of a block in order, one a
cycle, and gives the factor of both lanes for every chain, so it can run in step with
the apply array's reads.

============================  =========  ================================================
port                          width      meaning
============================  =========  ================================================
``start``                     1          pulse, a block's pass starts
``start_delay``               16         ``d_b``, 2^-14 sample, with the start
``start_phase``               NC x 16    ``psi_c``, 2^-16 sample, with the start
``m_valid``, ``m_first``,     1 each     one beat per word, words 0 to 63 in order
``m_last``
``m_word``                    6          W memory word
``m_edge``                    2          lane 1 (bit 0) and lane 6 (bit 1) in the band edge
``m_factor``                  NC x 144   per chain lane 1 then lane 6, {Q, I} each, Q5.12
``ahead_valid``,              1, 6       the word whose drift levels are wanted, ten cycles
``ahead_word``                           ahead of its beat
``drift_level``               NC x 48    ``A`` of lanes 1 and 6 per chain, one cycle after
                                         ``ahead_valid``, as the memory gives it
``m_scale``                   NC x 34    ``D`` of lanes 1 and 6 per chain, UQ1.16, one cycle
                                         after the beat
============================  =========  ================================================

Starts must be at least 64 cycles apart, because a start reloads the phase table that
the previous block still reads. The first beat leaves 17 cycles after the start. The
drift-noise scale (Band-edge weights below) takes the power, ``|z_start|^2`` and ``R`` of
each lane and chain from the factor's own stages.

Per block and chain the table of the NCO gives ``e(psi_c)`` and ``e(psi_c + d_b)`` at
the upper 10 bits of the phase (``psi_c + 4 d_b`` in 2^-16 sample). Lane 1 takes the
conjugates. Per word the steps are:

#. bins of the two lanes and ``R(k)`` from the frame's fold-ratio table (UQ1.15, 52
   entries, reset values made by ``dv/gen/gen_fold_ratio.py``), 0 outside the band edge.
   The table is laid out by word, so the entry is a plain mux on the word counter
#. ``R cos`` and ``R sin`` of both phases, 17 x 16 bits
#. ``z = 1 + R e`` for both phases, rounded to Q2.15
#. ``|z_start|^2`` and the four cross products of ``z_block conj(z_start)``
#. the power floored at 1/64 (2^24 in Q4.30) and the complex numerator
#. ``1/power`` from ``agc_recip`` (16-bit mantissa, 7 cycles), with the numerator delayed
#. numerator times mantissa, as an upper signed and a lower 18-bit unsigned half of the
   numerator, each times the mantissa
#. sum of the two products and shift by ``e + 2``
#. add one, shift by one and saturate to 18 bits

The last two steps round exactly as a rounding half added ahead of the whole shift
would, without a second wide adder in the shift stage. The sines are also registered
negated with the table values, so the conjugate of lane 1 adds no negation ahead of the
ratio products. Outside the band edge ``R = 0`` gives
``q = 1`` exactly. The floor bounds ``|q|`` by 16, so the saturation never acts.

Synthesis alone at the slow corner (``make synth-unit UNIT=agc_fw_track_factor``, with
``PARAMS='NUM_CHAINS=4'`` for four chains) meets the clock:

======  =======  =========  =========  =========  ==========
chains  cells    registers  area um^2  WNS timer  WNS layout
                                                  estimate
======  =======  =========  =========  =========  ==========
2       75,668   9,313      10,695     497 ps     874 ps
4       148,044  18,181     21,011     573 ps     818 ps
======  =======  =========  =========  =========  ==========

These rows were taken on tree ca278b1 and include the drift-noise scale. On 8e3108c,
before it, the same runs gave 51,485 cells, 6,593 registers and 7,331 um^2 (2 chains)
and 101,376 cells, 12,981 registers and 14,463 um^2 (4 chains), so one
``agc_fw_track_drift`` per lane and chain costs about 840 um^2. On tree 5b29a00 the
four-chain factor missed the timer by 515 ps, because the drift
level entered the scale's exponent sum straight from the port, and the scale now
registers it first. The worst paths now lie in the scale's exponent sums and its final
shift.

Band-edge weights
-----------------

``agc_fw_track_edge`` gives lanes 1 and 6 of every W memory word for one block, from
the frame's ``H_0``, the block's factor and the drift noise of the tracker note
(``units/tracker.rst``, Drift noise). The H beats of a frame's CIR feed write lanes 1
and 6 of every entry into an H memory (``agc_ram_1r1w``, 64 x 288 bits in the small
build, two banks of 64 x 576 bits in the large build, one per round). A block's issue
starts ``agc_fw_track_factor`` 24 cycles (small build) or 12 cycles (large build) later
with the block's ``d_b`` and the frame's ``psi``, and the H memory is read one word a
cycle in step with the factor. Per word and lane the steps are:

#. the drift-noise scale ``D_c`` of every chain, one cycle after the factor
#. the lane's raise ``m`` and ``q' = 2^m D_c q``, rounded at 2^-12
#. ``q'`` of the entry's chain times ``H_0``, four 18 x 18-bit products per entry
#. the complex sum rounded at 2^-12 and saturated to the 18-bit bin
#. one ``agc_fw_weight_cell`` (small build) or ``agc_fw_quad_cell`` (large build) per
   lane, 19 or 50 cycles, with the noise ``4^m v``
#. column ``c`` of the cell's weights times ``D_c``, rounded, and the shift lowered by
   ``m``
#. the word ``{shift, W}`` of both lanes, in the W memory's lane format

Drift noise
~~~~~~~~~~~

The scale is ``D_c = p / sqrt(p^2 + A R^2 |z|^2)`` with ``z = 1 + R e(psi_c)`` and
``p = max(|z|^2, 1/64)`` from the factor, which is ``(1 + v_c / sigma^2)^-1/2``. The drift
level ``A = Kn sum_s |H_0[c, s]|^2`` holds the rest of ``v_c / sigma^2``, with
``Kn = sin^2(pi r) / (3 v)``, ``r = 2^-19 SCO`` and ``v`` the frame's noise register.

- Per frame, with ``frame_start``: ``1/v`` from ``agc_recip`` (a noise of 0 is taken as
  1), and ``sin^2(pi r) / 3`` as ``K0 (1 - K0)`` with ``K0 = (pi r)^2 / 3``. That series
  is within 2^-14 of the sine over the SCO field (its ``|r|`` is at most 1/16) and within
  2^-18 at 60 ppm. ``Kn`` is ready 9 cycles after ``frame_start``, long before the feed's
  first H beat.
- Per H beat: ``sum_s |H_0|^2`` of every chain and lane, as a 16-bit mantissa times
  ``Kn``, goes into the level memory four cycles after the beat, with the leading one of
  the row's largest part of ``H_0`` (``agc_ram_1r1w``, 64 x 116 bits, one bank per round).
- Per word of a pass: ``agc_fw_track_factor`` asks for the word's levels ten cycles
  ahead of its factor, and one ``agc_fw_track_drift`` per lane and chain forms ``D`` in
  floats of 18-bit mantissas. It adds ``p^2`` and ``A R^2 |z|^2`` as ``p (p + A R^2 u)``
  with ``u = |z|^2 / p``, which is 1 or ``64 |z|^2``, so no division is needed. The
  reciprocal square root is a seed from a 256-entry table
  (``agc_fw_track_rsqrt_rom``, made by ``dv/unit/track/gen_rsqrt_seed.py``) and one
  Newton step. ``D`` leaves 11 cycles after the factor's power, one cycle after ``q``.
  A zero ``R``, ``|z|``, SCO or ``sum |H_0|^2`` gives ``D = 1`` exactly.

Each float of the scale truncates at 2^-17 of its value, the Newton step leaves about
2^-17 and ``D`` is rounded at 2^-17. The truncations of ``A`` (16-bit mantissas of
``sum |H_0|^2``, ``Kn`` and their product) and the reciprocal of ``v`` stay below 2^-12 of
``v_c / sigma^2`` together with the sine's series, which moves ``D`` by at most half as
much. The unit test holds every band-edge ``D`` to ``2^-16 + 2^-12 D``, and its worst
error was 0.60 of that bound (``make unit-track``, Verification).

Rows scaled by a small ``D`` would lose their bits to the rounding of ``H_b`` at 2^-12,
and the weights take that loss in proportion to ``1 / D``. The unit therefore raises the
rows of a lane by ``2^m``, as far as every part of ``2^m D q`` and of ``H_b`` stays within
17 bits by the leading ones of ``D``, ``q`` and the row of ``H_0``, and as far as
``4^m v`` stays below 2^24, at most 15. The cell then works on ``2^m H'`` with the noise
``4^m v`` and gives ``2^-m`` of the weights, which the lower shift restores. A lane whose
every ``D`` is exactly one keeps ``m = 0``, so the lanes outside the band edge, and every
lane of a frame without SCO, give the frame engine's weights bit for bit. Each word
carries its own pass's noise and ``m`` to the cells, which read the exponent one cycle
and the noise two cycles after the word enters, and ``D`` and ``m`` wait for the cell's
output in a scale memory (``agc_ram_1r1w``, 64 x 76 bits small, 64 x 144 bits large),
which the next block overwrites 64 cycles after this one writes it. The last words of a
frame's last block thus keep their frame's noise while the next frame has already
started.

============================  =========================  ========================================
port                          width                      meaning
============================  =========================  ========================================
``frame_start``               1                          the frame's CIR feed starts
``frame_nvar``                24                         the frame's noise, with ``frame_start``
``frame_rate``                16                         the frame's ``SCO``, 2^-28 sample per
                                                         sample, with ``frame_start``
``phase_valid``               1                          take ``frame_phase``
``frame_phase``               NC x 16                    ``psi_c``, 2^-16 sample, with ``phase_valid``
``h_valid``, ``h_first``,     as ``agc_fw_weights``      the CIR engines' beats
``h_data``
``blk_start``                 1                          a block's issue
``blk_delay``                 16                         ``d_b``, 2^-14 sample, with the issue
``m_valid``, ``m_addr``       1, 6                       one W memory word a cycle, 0 to 63
``m_data``                    2 x (NC NS 36 + 6)         lane 1 then lane 6, ``{shift, W}`` each
============================  =========================  ========================================

Word ``w`` leaves 67 + ``w`` cycles (small build) or 86 + ``w`` cycles (large build)
after the issue (24 or 12 cycles of lag, 17 of the factor, one of the scale, two of the
scaled factor, two product stages, the cell, the column scaling and the output
register). The drift noise added 3 cycles to the path and 12 cycles of lag in the small
build, whose level memory must be written before block 0's pass reads it, and the large
build keeps 2 of the 5 cycles it had before the apply array's read. The tracker note
gives the W memory timing that this meets. Blocks must be issued at least 64 cycles
apart, and a frame must start at least 64 cycles after the last issue, which the
sequencer's block period and terminator rule give. The unit reads ``psi`` when a block's
pass starts, 24 cycles (small build) or 12 cycles (large build) after the issue, so
``phase_valid`` may follow the issue by up to 23 or 11 cycles. ``agc_fw_track_update``
gives it with every block, 11 cycles after the issue.

``agc_fw_track_start`` computes the starting phase (``units/tracker.rst``) in two
cycles. ``frame_start`` starts it with the frame's held phase, residual delay,
``FRAC_TIMING`` and ``SCO`` from the sequencer, and its result reaches the decision
update two cycles after ``frame_start``. Block 0 can be issued one cycle after
``frame_start`` in the small build, and the phase of its pass is taken nine cycles
after the starting phase. The sequencer's ``SCO`` goes to the band-edge unit as
``frame_rate`` with the same ``frame_start``.

The band-edge words go into a W memory of their own (``agc_ram_1r1w``, 64 x 300 bits in
the small build, 64 x 1164 bits in the large build), which the apply array reads with
the frame's W memory, at the same address and in the same cycle. Its lanes 1 and 6 take
the place of the frame's. Word ``w`` of a block is written ``67 + w`` (small) or
``86 + w`` (large) cycles after the block's issue and read ``88 + w`` cycles after it,
and the block before read it at most ``24 + w`` cycles after this issue, so one memory
serves every block (``units/tracker.rst``, Weights). Outside the band edge the unit
writes the frame's weights bit for bit, so the frame's W memory does not keep lanes 1
and 6. ``dv/checkers/agc_fft_weights_chk.sv`` asserts that every word the apply array
reads was written by the block being read, after the block's issue.

Synthesis alone at the slow corner (``make synth-unit UNIT=agc_fw_track_edge``, with
``PARAMS='NUM_CHAINS=4 NUM_STREAMS=4 CIR_ROUNDS=2'`` for the large build,
``UNIT=agc_fw_track_start PARAMS='NUM_CHAINS=4'`` and ``UNIT=agc_fft_weights`` for the
small back end) meets the clock:

======================  =========  =======  =========  =========  ==========  ==============================
unit                    cells      regs     area um^2  WNS timer  WNS layout  worst path
                                                                  estimate
======================  =========  =======  =========  =========  ==========  ==============================
edge, 2 chains          248,164    32,401   36,179     296 ps     401 ps      timer: H beat to the drift
                                                                              level's squares, estimate: H
                                                                              memory to the block's channel
edge, 4 chains          1,434,040  183,940  208,412    190 ps     47 ps       timer: H beat to the drift
                                                                              level's squares, estimate:
                                                                              quad cell, block normalization
start, 4 chains         4,475      187      496        637 ps     701 ps      sine times constant
back end, small build   1,388,582  206,792  208,259    143 ps     236 ps      estimation tag to the block
                                                                              buffer's write enable
======================  =========  =======  =========  =========  ==========  ==============================

The edge rows were taken on tree ca278b1, with the drift noise. On the tree before it
(8e3108c) the same runs gave 192,813 cells, 26,679 registers and 28,410 um^2 with 342 ps
and 406 ps (2 chains), and 1,314,803 cells, 173,098 registers and 191,386 um^2 with
211 ps and 72 ps (4 chains). The drift noise thus adds 7,769 um^2 (27 %) to the small
build's unit and 17,026 um^2 (9 %) to the large build's, RAM macros not counted: four or
eight ``agc_fw_track_drift``, the drift levels, the scaled factor and the column
scaling. The start and back-end rows predate it, and the back end was not synthesized
again. The layout estimate of the first tree with the drift noise (dfd5827) was 71 ps
(small) and 5 ps (large), on the paths from the level and scale memories into the
scale's exponent and the column products, so both memories are now read a cycle ahead
and registered. Before the factor took its products without the negation and in two
halves, the edge unit missed the timer by 243 ps (small) and 1 ps (large) on those two
paths.

Decision update
---------------

``agc_fw_track_update`` refines the chain phases from the decisions of the equalized
blocks and gives the band-edge unit the phase of every block (``units/tracker.rst``,
Decisions and error). It keeps:

- lanes 1 and 6 of every chain's forward bins, as they enter the apply array, for eight
  blocks (``agc_ram_1r1w``, 512 x 144 bits in the small build, 512 x 288 bits in the
  large build), with each block's ``d_b``, its frame's parity and whether it is its
  frame's block 0 and an even block,
- a copy of ``H_0`` in lanes 1 and 6, written from the frame's CIR beats as in the
  band-edge unit, under the frame's parity (``agc_ram_1r1w``, 128 x 288 bits in the
  small build, two banks of 128 x 576 bits in the large build, one per round), with the
  leading one of its largest part,
- the starting phase and the fold-ratio table of each parity, the table taken in the
  cycle the band-edge unit takes it,
- the running phase, and the phase after each of the last 16 blocks.

The two parities let the last blocks of a frame be updated while the next frame's CIR
beats arrive. A new frame takes the parity of the frame two before it, so the unit
counts the blocks of each parity between their issue and their update and drives
``parity_free`` while none of the other parity is held. The frame sequencer starts a
frame only then. Frames with a preamble between them never wait for it. Frames that
queue behind a frame waiting for output room can, because a frame without blocks
takes only its CIR feed, and a block may take 465 cycles from its issue to its update.

The decision blocks pair with the stored blocks in order. The first word of a block
takes the phase base, which is the frame's starting phase for the frame's block 0 and
the running phase otherwise, and reads ``e(psi_c)`` and ``e(psi_c + d_b)`` from the NCO
table. Per word the unit runs:

#. ``R(k)`` of both lanes from the table of the block's parity, laid out by word
#. ``agc_fw_track_upd_bins``: ``z = 1 + R e`` at both phases (Q2.15), ``|z_start|^2``
   floored at 1/64, ``agc_recip``, ``inv``, then ``q = z_block inv``, ``D inv`` and
   ``2 pi inv``, then ``G = 2 pi D inv^2``, 16 cycles to ``q`` and 18 to ``G``
#. in parallel, 11 cycles after the word, the reads of the stores, ``M = sum_s H_0 X_s``
   (one 18 x 18-bit product, then the sums over streams), the rotated ``Y`` with the
   delay correction's phase rule and table, both shifted by the frame's scale, rounded
   and saturated to 22 bits
#. ``err = Y - q M`` and ``J = j sgn(k) G M``, 24 bits each
#. ``Re(conj(J) err)``, ``|J|^2`` and ``|M|^2``, each product in a signed upper and an
   unsigned lower half of 12 bits of its first factor, the halves added in the next
   stage
#. the two lanes masked to the band edge and added, and the sums accumulated

After the block's last word the unit forms ``den = 2^6 sum |J|^2 + sum |M|^2`` (``J`` is
kept 2^3 up), takes ``1/den = m 2^-15 2^-e`` from ``agc_recip`` and the 24-bit mantissa
of ``A = sum Re(conj(J) err)``, and gives the step ``A m 2^(3 - e)`` in 2^-16 sample.
An even block whose ``trk_keep`` was set adds the step to its base. Every block then
writes the running phase and its history entry, in block order, 40 cycles after its
last word, so they hold the new phase from the 41st cycle on.

A block's history entry is cleared at the issue that reuses it. At a block's issue the
unit takes the frame's starting phase for blocks 0 to 7 of the frame and otherwise the
entry of the block eight before, and gives it 11 cycles later with ``m_valid``. An
entry that was never written leaves the phase of the pass before.

============================  =====================  ==============================================
port                          width                  meaning
============================  =====================  ==============================================
``frame_start``               1                      the frame's CIR feed starts
``fold_table``                832                    active fold-ratio table
``start_valid``               1                      take ``start_phase``
``start_phase``               NC x 16                the frame's ``psi_c``, 2^-16 sample
``h_valid``, ``h_first``,     as ``agc_fw_weights``  the CIR engines' beats
``h_data``
``blk_start``                 1                      a block's issue
``blk_delay``                 16                     ``d_b``, 2^-14 sample, with the issue
``y_valid``, ``y_first``,     1, 1, NC x 288         the forward bins of every chain, 64 beats a
``y_data``                                           block, as they enter the apply array
``trk_valid``,                1 each                 one decision word, words 0 to 63 in order,
``trk_first``, ``trk_last``                          gaps allowed
``trk_keep``                  1                      with ``trk_first``, the block may update
``trk_bins``                  NS x 72                ``X`` of lanes 1 and 6 per stream
                                                     (``units/tracker.rst``)
``m_valid``, ``m_phase``      1, NC x 16             the phase of the block issued 11 cycles
                                                     before
``parity_free``               1                      no block of the parity that the next
                                                     frame takes waits for its update
============================  =====================  ==============================================

The unit expects exactly one decision block for every issued block, in order, each word
after the same word of the block's forward bins, and the last word at most 424 cycles
after the issue. ``dv/checkers/agc_fw_track_update_chk.sv`` asserts the store's room
(a slot is reused eight blocks later only after its block's update), that decision
words come for a stored block and after its forward bins, the first and last flags,
the order of the updates, the update of the block two before an updating block's first
word, the history entry at the read and a free parity at a frame's start.

Verification
------------

``dv/unit/weights`` drives a synthetic estimation stream (tags wrap through 2^32 in the
first frame), five descriptors and CIR bursts made by NumPy:

- frame 1: 16-QAM, ``N_B`` 3, ``n_t = -5``, admission held off for its first blocks
- frame 2: error code 3 (terminator only)
- frame 3: ``N_B`` 4, ``n_t = -16``, data abort (code 4) after two complete blocks and
  beat 40 of the third
- frame 4: ``N_B`` 2, ``n_t = -9``
- frame 5: ``N_B`` 2, ``n_t = -3``, its CIR burst before its first data beat
- queue run, after the frames above: frame 6 (``N_B`` 1) sends its descriptor and
  burst but no data, so it waits at the head, and frames 7 to 13 with error code 3
  follow with a descriptor and a one-beat burst each. The descriptor queue then holds
  all eight. A data abort (code 8) ends frame 6, and all eight terminators must leave
  in order with their codes. With a queue of four places the fifth burst is refused.

The bench returns every equalized beat as a decision word with ``trk_keep`` low, so
every block passes its update without a step and the next frame can start.

The same frames run in both builds at once, one DUT each, from the ``small`` and
``large`` folders that ``gen.py`` writes. Tap ``l`` of a burst is the path at lag
``n_t - M_P + l``, so the main path sits at tap ``M_P - n_t``, and NumPy takes every
block's window from ``n_t - M_P``. A window placed at ``n_t`` shifts every bin's phase
and fails the test.

``est_drift`` carries the residual delays 0, 0.301 and -0.550 sample on the sampled
beats of frame 1's blocks, 0.550 and -0.300 sample on those of frame 3 and -0.426 and
0.452 sample on those of frame 4. Frame 3's third block, which is cut off, leaves 0.141
sample in the table entry that frame 4's block 0 takes. Every other beat carries a
random value at least 0.1 sample away from all of them, so a delay taken from another
beat, from another block or with the wrong sign of ``k`` fails the test. The blocks
also wrap the delay table of the small build.

The descriptors of the frames with data carry ``FRAC_TIMING`` and ``SCO``, and
``est_hold_phase`` and ``est_hold_drift`` carry each frame's held phase and residual
delay on its first data beat and random values on every other beat. NumPy forms the
starting phase bit for bit as ``agc_fw_track_start`` does and the factor ``q`` of every
band-edge bin and block from the spec formula with the NCO table
(``dv/unit/track/gen.py``). The band-edge bins of every block's window are multiplied by
``q`` before the samples are written, so the data follow ``H_b = q H_0`` as the tracker
assumes, and those bins take the weights of ``H_b`` with the drift noise of the
descriptor's ``SCO`` (in every block, also where ``q`` is one). With the frame's weights
instead, 1,461 of the small build's 1,640 and 2,984 of the large build's 3,324 band-edge
bins miss their tolerance, so a block that is not given its own band-edge weights fails
the test.

NumPy computes the exact MMSE from the same taps and samples (``sigma^2`` as the
rounded-down chain mean) and the bins ``2^10 W Y exp(+j 2 pi k_s d_b 2^-14 / 512)``.
The tolerance per bin is ``8 + peak / 512 + 2^12 sum_c |W[s][c]|``, where the last term
is one LSB of each chain's forward bin carried through the weights, which dominates in
faded subcarriers. The large build adds ``2^-2 max|W| sum_c |Y[c]|`` (``2^10`` times
``2^-12`` of the largest weight on every chain's bin), because its 16 weights of a
subcarrier share one exponent. Every entry therefore carries a few LSB of the largest
entry (``2^-17``), and the ``2^-12`` leaves room for the rounding of ``G`` in
ill-conditioned subcarriers. These terms bound the magnitude of the complex error,
which the rotation keeps. The rotation adds
``|X| (2 sin(pi / 2048) + sqrt(2) e_T) + 1``, with ``|X|`` the exact bin plus
``sqrt(2)`` times the tolerance above. The first
term is half a phase step, ``e_T`` (4.4e-5) is the largest error of ``T / 2^15``
against the sine, which enters once from each of ``X_I`` and ``X_Q``, and the last is
the rounding of the rotation. The test also checks flags, contexts, ``eqb_frame_last``,
terminator order and codes, admission beats and ``1/beta`` within 16 LSB.

==========================  ===============================  ===============================
``make unit-weights``       small                            large
==========================  ===============================  ===============================
worst bin error             670 LSB, 0.92 of its tolerance   817 LSB, 0.61 of its tolerance
worst ``1/beta`` error      0 LSB                            1 LSB
==========================  ===============================  ===============================

``dv/checkers/agc_fft_weights_chk.sv`` asserts: every band-edge word read by the apply
array was written by the pass of the block being read (``a_edge_written``), never in the
cycle of its read (``a_edge_collision``), and by a pass started by an issue
(``a_edge_after_issue``). A unit that started its pass 45 cycles after the issue failed
``a_edge_written``. It also asserts: no bins and terminator in one cycle,
64-beat blocks, admission only with room and at most one block per 64 cycles, no
frame table, descriptor or token queue overflow, no more descriptors queued than table
entries (``a_desc_table``), zero equalizer record fields on the CIR bursts
(``a_desc_unfilled``), block buffer occupancy below its depth, and ``1/beta`` ready at
block 0's last beat.

``dv/unit/track`` runs ``agc_fw_track_factor`` with two and four chains side by side
over 32 blocks each: the phases 0, half a sample, just below half a sample and just
below one sample, chains an eighth of a sample apart, random phases and delays, and
``d_b`` at 0, +-0.5 and +-1 sample and at the register's largest value, and starts 64 cycles apart with gaps between some. Between
starts the block inputs carry random values. NumPy takes ``R(k)`` from the raised
cosine, ``e`` from the quarter-wave table and computes ``q`` in double precision. Every
lane must lie within a bound of the fixed-point error (Q2.15 terms, one mantissa LSB of
the reciprocal, the final rounding), and every lane outside the band edge must be
exactly 1. The test also checks the words, flags, edge lanes and the 17-cycle latency.
The worst squared error was 0.71 of its bound, and 103 band-edge lanes per chain and
block were checked in both instances. ``dv/checkers/agc_fw_track_factor_chk.sv``
asserts the start spacing and the word order of the factor stream.

The same test runs ``agc_fw_track_edge`` with two and four chains beside an
``agc_fw_weights`` of the same shape, fed the same frames. Four frames carry NumPy
channels (a sparse channel of 64 taps per chain and stream, its 512-point transform
rounded), phases and SCOs. Frame 1 has a weak channel under strong noise (``nvar``
2^22 + 5), where the cells' noise floor sets the exponent of many lanes, every chain just
below half a sample and an SCO of -60 ppm. Frame 2 has little noise (333), random
phases and +60 ppm, frame 3 moderate noise (20,000), phases from 0.375 sample on and the
SCO field's largest negative value (-32,768), and frame 4 little noise (500), chains on
both sides of half a sample, whose powers near Nyquist are floored, and the field's
largest positive value. Frame 1 has six blocks with
``d_b`` of 0, half a sample, about -0.48 sample, one sample, 2^-6 sample and a random
value, frame 2 five blocks, frame 3 four and frame 4 one, and each frame starts 66 cycles after the
last issue of the one before. The phase arrives with ``phase_valid`` two cycles after
the frame start, as in ``agc_fft_weights``, and the small build issues block 0 one cycle
after the frame start. Block issues are 64 cycles apart with gaps between some, and the
frame and block inputs carry random values outside their pulses.

NumPy computes ``2^12 W`` of every lane in double precision from ``H_b = q H_0`` with the
drift noise, ``W = (H_b^H S^-1 H_b + I)^-1 H_b^H S^-1``, with ``q`` from the factor's
formula (NCO table and rounded ``R``) and ``v_c`` from the tracker note's formula with the
same ``R`` and ``e`` and the exact sine. It checks that the scaled form
``W_u D`` gives the same weights. The Frobenius norm of a lane's error must lie within a
bound that carries the errors of the factor, of ``D`` (``2^-16 + 2^-12 D``), of the
rounding of ``D q`` at 2^-13 and of the rounding of ``H_b`` at ``2^-m`` through the
first-order change of ``W_u`` in every entry's real and imaginary direction. It adds the
scale's error through the columns, 2^-10 of the lane's largest ``W_u`` for the cell and
half an LSB of every weight for the column scaling. ``m`` is the least the RTL can take.
Lanes outside the band edge must also equal the frame engine's lanes bit for bit, and
there ``D`` must be exactly one. The test holds every band-edge ``D`` that the factor
gives to its bound, and checks the address and the cycle of every word (67 + ``w`` or
86 + ``w`` after the issue).

Units with a planted fault, each on a copy of the tree, fail as below, counted in
failed checks of the 1,648 band-edge lanes per build (``make unit-track``). NumPy's own
counts, from ``gen.py``, are given where it forms the faulty weights as well.

=================================================  ===================  ===================
fault                                              small                large
=================================================  ===================  ===================
frame weights on the band edge (NumPy)             1,241                1,141
no drift noise (``Kn`` held at zero), lanes        100 (NumPy 98)       169 (NumPy 168)
no drift noise, lanes and scales                   1,955                3,953
column scaling by ``D`` left out                   714 (NumPy 713)      664 (NumPy 667)
``d_b`` tied to zero                               1,231                1,127
the frame's noise in place of the pass's           276                  192
=================================================  ===================  ===================

The drift noise moves the weights of a well-conditioned bin little, because with as
many chains as streams the weights tend to the channel's inverse whatever noise each
chain has, so fewer lanes fail without it than without the column scaling. The scale
check then fails as well, in 1,855 of the small build's 3,296 band-edge scales and 3,784
of the large build's 6,592.

``agc_fw_track_start`` runs with two and four chains over 256 inputs, most of them
random, one every two of three cycles. NumPy evaluates the formula with the model's
constants (``agc_rx.START_OFFSET``, ``START_BIAS``, ``START_RATE_CHIPS``) and the exact
sine, and every chain's phase must lie within 11 x 2^-16 sample, modulo one sample. The
phase without the correction misses that bound in all but 2 (small) and 2 (large) of
the chains' phases. ``dv/checkers/agc_fw_track_edge_chk.sv`` asserts the issue spacing,
the frame start after the last issue and the word order.

``agc_fw_track_update`` runs with two and four chains over two frames of 26 and 18
blocks (``dv/unit/track/gen_update.py``). Each frame has a sparse channel of its own,
the second 2^4 times weaker and with another fold-ratio table, and true chain phases
100 to 1,500 x 2^-16 sample off the starting phases, one chain near 0.44 sample and the
second frame's random phases at least 0.1 sample from half a sample. The
decisions are random 16-QAM chips with a random GI phase, transformed and rounded as
the interface gives them, and the forward bins are the channel of the true phase times
the decisions, with noise 30 and 35 dB below, turned back by the delay correction.
``d_b`` follows a drift of up to 0.7 sample, with one block at 0.002 sample. Block 4 of
the first frame and block 6 of the second have ``trk_keep`` at 0. The second frame starts 66 cycles after the
first frame's last issue, while that frame's last decision blocks are still to come.
Issues are 64 cycles apart with gaps, and the decision words come 140 to 424 cycles
after the issue, back to back or with gaps. Lanes other than 1 and 6 and every input
outside its valid cycles carry random values.

The test reads the step of block ``u`` as the change from the phase of block ``u + 7``
to that of block ``u + 8``. Blocks 0 to 7 of a frame must carry the frame's starting
phase exactly, a block that gives no update (odd, or ``trk_keep`` 0) must leave the
phase unchanged, and every phase must leave 11 cycles after its issue. An updating
block's step must lie within a bound of NumPy's step, computed in double precision at
the table indices of the base that the unit used, from the same integers. The bound
carries the rounding of every quantity of the tracker note's table through the sums
and the reciprocal's mantissa, and lies below 10.5 x 2^-16 sample. The checked steps
are up to 990 x 2^-16 sample, with a median of 15 (small) and 6 (large) times their
bound. Copies of the unit with the running phase in place of the history, with the
step's sign turned, ignoring ``trk_keep``, with the update used from seven blocks on,
and with every frame continuing from the last frame's phase, failed the update part of
the test with 82, 69, 14, 117 and 70 errors over both builds.

======================  ==================================  ==================================
``make unit-track``     small (two chains)                  large (four chains)
======================  ==================================  ==================================
band-edge weights       0.014 of the squared bound          0.014 of the squared bound
drift-noise scale       0.600 of its bound                  0.560 of its bound
starting phase          141 of 176 (2^-20 sample)           144 of 176 (2^-20 sample)
decision update         24 steps, worst 0.17 of its bound   48 steps, worst 0.15 of its bound
======================  ==================================  ==================================

``dv/checkers/agc_fw_delay_rot_chk.sv`` asserts that the delay correction's output
beats, first and last flags follow its input by exactly 2 cycles, that the phase of
every beat starts 2 cycles ahead of its bins, and that the delay queue neither
overflows nor is read empty.
