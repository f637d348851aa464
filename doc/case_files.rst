Test case files
===============

The reference model writes one folder per test case and the top-level testbench reads
it. Numbers in ``.txt`` files are decimal and separated by white space. Hex files hold
one value per line, most significant digit first, for ``$readmemh``.

=====================  ==========================================================================
file                   content
=====================  ==========================================================================
meta.txt               ``key value`` lines (below)
adc.hex                one line per ADC cycle: ``{valid[NC-1:0], data[NC*160-1:0]}``, chain 0 lowest.
                       A line with a valid bit low is a dropped cycle, which carries no sample,
                       so every later line is one line after its sample beat
axil.hex               one line per register write: ``{beat[31:0], addr[15:0], data[31:0]}``. The
                       write is issued when ADC cycle ``beat`` is presented, in beat order and in
                       file order within a beat; beat 0 writes happen before the ADC stream
                       starts. A write that falls due while ``rst_n`` is low is dropped
llr_s<k>.hex           expected LLR beats of stream ``k``: ``{tlast, tuser, hard[63:0]}``, where
                       ``hard[i]`` is the transmitted bit of slot ``i``
llr_blocks_s<k>.txt    one line per data block and terminator beat of ``llr_s<k>.hex``, in its
                       order: ``beats model_errors limit``, the model's bit errors in that block
                       and the most RTL bit errors that pass, read with ``exact = 2``
llr_marginal_s<k>.txt  with ``exact = 2``, the marginal decisions of the blocks with limit 0: a
                       first line ``bits limit`` (their count and the most RTL flips among them
                       that pass), then ``beat mask`` for every beat of ``llr_s<k>.hex`` that has
                       one, in beat order from 0, with bit ``i`` of the hex mask for slot ``i``
status.txt             one line per expected record: ``frame error det_mask boundary nt blocks
                       warn_mask warn_value cfo cfo_tol boundary_tol window_tol``; ``cfo_tol < 0``
                       skips the CFO check, ``BOUNDARY_IDX`` passes within ``boundary_tol`` of
                       ``boundary``, and with ``window_tol >= 0`` ``NT`` is compared as the FFT
                       window, ``BOUNDARY_IDX + NT`` within ``window_tol`` of ``boundary + nt``
fields.txt             one line per expected record with the remaining fields (below)
counters.txt           expected event counters, IRQ_STATUS and STATUS at the end of the case
                       (below)
slips.txt              one line per expected record: ``ins del slip_tol frac_tol f0 f1 f2 f3``, the
                       expected SLIP_INS and SLIP_DEL with their tolerance and the expected
                       FRAC_TIMING per chain (2^-12 sample, compared modulo one sample) with its
                       tolerance; a tolerance below 0 skips that check
frames.txt             one line per transmitted frame: ``first_beat last_cef_beat``
gain.txt               with ``check_gain``, one line per possible gain request: ``line chain step
                       certain``, where ``line`` is the ADC line of the window's last beat and
                       ``certain`` is 1 when the request must come
nvar.txt               with ``check_nvar``, one line per completed frame: ``frame low0 high0 ..
                       low3 high3``, the range of ``cir_nvar`` per chain (UQ18.6) on the CIR
                       stream into the denoiser, 0.5 dB and 2 LSB either side of the model's
case.json              a random case as drawn from its seed, in the form of ``cases.json``
records.txt            written by the testbench in a measuring run: one record per line, 448
                       bits in hex
result.txt             written by the testbench: ``key value`` lines of what it measured
block_errors_s<k>.txt  written by the testbench with ``exact = 2``: ``frame block model_errors
                       limit rtl_errors marginal_errors`` for every block in which the model or
                       the RTL errs, the last being the RTL's flips among its marginal decisions
=====================  ==========================================================================

Keys of ``meta.txt``:

==================  ==========================================================================
key                 meaning
==================  ==========================================================================
nc, ns              chains and streams of the build the case is for
beats               lines in adc.hex
axil_writes         lines in axil.hex
llr_beats_s<k>      lines in llr_s<k>.hex
records             lines in status.txt
exact               1: every LLR beat's hard decisions, TLAST and TUSER must match; 2: the
                    same, but the hard decisions of a block with a nonzero limit in
                    ``llr_blocks_s<k>.txt`` only by their count, and the marginal decisions
                    of ``llr_marginal_s<k>.txt`` by their stream's count; 0: beat structure
                    must match and hard-decision errors are counted
max_ber_ppm         with ``exact = 0``, and with ``exact = 2`` when above 0, the highest bit
                    error rate that passes, in parts per million
ready_pct           LLR sink: probability in percent that ``tready`` is high in a cycle
stall_period        LLR sink: every ``stall_period`` cycles ``tready`` drops for
stall_len           ``stall_len`` cycles (0 for none), on top of ``ready_pct``
status_ready_pct    status sink ready probability in percent
reset_beat          ADC cycle at which ``rst_n`` is pulled low for ``reset_len`` cycles
                    (-1 for none); expected outputs then cover only what follows the reset,
                    and sample 0 after it is line ``reset_beat + reset_len + 1``
max_cycles          watchdog limit in clock cycles after the last ADC beat
seed                seed of the sinks' random ready signals
axil_gap            longest random AXI4-Lite delay in cycles (3 unless a case sets it)
min_irq_collisions  IRQ_STATUS clears that must meet a record push of the same bit
check_gain          1: compare the gain requests with ``gain.txt``
min_writes_dropped  the mid-run reset must abandon at least this many AXI4-Lite writes
reset_in_record     1: the mid-run reset must fall after the first and before the last beat
                    of a status record
measure             1: compare nothing and log the records (measuring run)
slip_edge           1: at least one slip must fall in the GI beats (0 to 7) of a data block, where every window boundary lies
dropped_lines       lines of adc.hex with a valid bit low, which the ADC model must present (0 when
                    absent)
nvar_frames         lines in nvar.txt, each of which must meet its CIR burst (0 when absent)
reset_read          counter read in the first cycle after the mid-run reset instead of ID, which
                    must read 0 (-1 for none)
==================  ==========================================================================

The first-LLR latency in ``result.txt`` counts cycles from the ADC cycle of
``last_cef_beat`` to the first cycle in which the frame's first LLR beat of stream 0 is
presented (``tvalid`` high), whatever the sink's ``tready``.

Record fields
-------------

Line ``n`` of ``fields.txt`` belongs to line ``n`` of ``status.txt`` and holds 30
numbers in this order. A negative tolerance or flag skips the field, which the
generator does for fields the frame never reached.

==================================  ===================================================
numbers                             meaning
==================================  ===================================================
``start_low start_high``            range of ``START_IDX``
``stf_mask``                        expected ``STF_MASK``, -1 to skip
``tone_tol``                        tolerance of every ``MAIN_TONE`` entry around 0
``frac0 .. frac3 frac_tol``         ``FRAC_TIMING`` per chain, 2^-12 sample
``coarse coarse_tol``               ``CFO_COARSE``, compared modulo 2^24
``sco_k sco sco_tol sco_rel``       the frame's ``SCO_K``, expected ``SCO`` and its
                                    tolerance, and 1 when ``SCO`` must equal
                                    ``sat16((CFO_FINE * SCO_K) >> 20)`` of the same
                                    record
``snr_check snr_low0..3``           1 to check ``SNR``, with the lowest and highest
``snr_high0..3``                    Q8.8 value per stream
``missed_low missed_high``          range of ``MISSED_GI``
``slip_ins slip_del slip_tol``      ``SLIP_INS`` and ``SLIP_DEL`` and their tolerance
``frac_start``                      1 when ``frac0 .. frac3`` hold each chain's
                                    ``START_IDX + MAIN_TONE + FRAC_TIMING`` modulo 32
                                    samples, in 2^-12 sample, compared modulo 32
                                    samples within ``frac_tol``
==================================  ===================================================

Counters
--------

``counters.txt`` has one ``cnt k low high`` line for each of the 24 event counters,
then ``irq_status value mask`` and ``status value mask``. The testbench reads every
counter, IRQ_STATUS and STATUS once all output has drained and checks
``low <= CNT k <= high`` and ``(read & mask) == (value & mask)``. For ``DROPPED_CYCLE``
the testbench adds its own count of the cycles out of reset in which a chain was not
valid, up to the AR handshake of that read, and lowers ``low`` by 8 cycles for the path
from the port to the counter.

The slip monitor in the testbench also compares each record's slip counts with the
slips that chain 0's resampler reported while that frame was active, and at the end of
the case it checks the resampler's sample balance: samples written equal samples
consumed, skipped, dropped and held, and output samples equal consumed samples plus
insertions minus deletions.

Case entries in ``dv/tests/cases/cases.json`` take a frame's SCO from its CFO through
the carrier of ``SCO_K`` and draw a fractional delay per chain within a quarter of a
sample, unless the case or the frame sets ``frac``. A ``frac`` beyond half a sample delays that chain's path by whole samples as well. Such
chains lock their main tones whole samples apart, so every ``MAIN_TONE`` entry is compared
within the spread of the chains' rounded delays, and the model's boundary is taken within
it. ``START_IDX`` and ``n_t`` are the model's, because the frame sequencer's rule fixes
the reference chain. A case with ``"either_tone": 1`` lets every chain lock on
either neighbour of a half-sample delay, which widens ``START_IDX``, ``MAIN_TONE`` and
``BOUNDARY_IDX`` by one sample. Its records compare the FFT window with ``window_tol``
of 1 and each chain's timing with ``frac_start``. Every chain is rendered through the
raised-cosine pulse of the frame format note, unless the case or the frame sets
``"pulse": "full_band"``. The raised cosine has an excess bandwidth of 0.2 unless the
case sets ``roll_off``.

The generator loads the fold-ratio table that matches the case's pulse over AXI4-Lite
before RUN is set, and the model uses the same table:

* every frame full-band: all zeros, which turns the band-edge correction off,
* raised cosine with another ``roll_off``: ``R(k)`` of that pulse, rounded to UQ1.15 as
  the reset table is,
* raised cosine of 0.2: no write, so the reset table stays.

A case with ``"fold_table": "default"`` writes no table and keeps the reset one whatever
its pulse.

A case may copy new tables while it runs. Each entry of its ``fold_copies`` list names a
frame, a place in it (``lstf``, ``stf``, ``cef`` or ``data`` with ``chips`` and, in the
data field, ``block``, or ``after`` with ``chips`` past the frame's end) and the new
table, as a ``roll_off`` or ``"zero"``. The generator writes the table's words 320 beats
ahead and sets APPLY at the chosen sample. It refuses a copy within 1024 samples of any
frame's start (longer before a preempting frame), one that follows the last too closely
and a case with a reset. A frame of such a case may set its own ``roll_off`` for its
pulse, with ``"fold_table": "default"`` for the case, and the model decodes every frame
with the table that was active at the frame's verification. A frame's ``"echo": [lag, dB]`` may have a lag between chips (10.5), and such
an echo is rendered through the overall pulse at that delay.

A case entry with ``"exact": 1`` or ``"exact": "floor"`` is written with ``exact = 1``
when the model decodes every bit and a floor case meets no floor block, and otherwise
with ``exact = 2`` and the block limits of ``verification.rst``. A floor block is a
64-QAM block of a floor case in which the model has a chain within 0.05 sample of half a
sample. Its limit is nonzero even where the model decodes it without error. A floor case
that meets a floor block also writes the model's BER times ``ber_margin`` as
``max_ber_ppm``. With ``exact = 2`` the testbench adds ``model_bit_errors_s<k>``,
``bounded_blocks_s<k>`` (blocks with a nonzero limit), ``bounded_bit_errors_s<k>`` (the
RTL's bit errors in them), ``bound_misses_s<k>``, ``marginal_bits_s<k>``,
``marginal_errors_s<k>`` (the RTL's flips among them) and ``marginal_limit_s<k>`` to
``result.txt``. The writer also puts each stream's marginal decisions, their expected
flips and the limit into ``model.txt``. A case that needs
``SCO_K = 0`` or ``frac = 0`` says why in its ``note``.

A frame with ``"gi_clean": true`` has the ``GI_ERROR`` bit of its record checked clear.
The generator refuses it unless the model's GI error ratio lies below half the
register's GI ratio. A case with ``"check_nvar": 1`` writes ``nvar.txt``, and the
testbench compares the noise variance of every completed frame's CIR burst with it.

A frame with ``"mask_boundary": a`` has ``j a`` times ``S_L`` with every other chip negated
added to its inverted L-STF period on every stream. The sequence is orthogonal to ``S_L``
at the main tone, so it hides every chain's detector peak there while the combined AC
stays inverted, and the generator refuses the frame if a chain's peak in that period
comes within 10 % of its detector threshold.

A case entry with ``"slip_exact": 1`` writes a slip tolerance of 0 to ``slips.txt`` and
``fields.txt``. The generator refuses such a case when a slip decision is close enough
to its threshold that the RTL's rate or beat-wise residual could move it, or when a slip
is due within 64 chips of a frame's end (``verification.rst``).

A case entry's ``aborts`` list ends frames inside a field. Each entry names its
``frame`` and ``kind``, and ``at`` places it by ``field``, ``chips`` and ``block`` as a
``cut`` does:

- ``"kind": "stop"`` writes CTRL with RUN clear at the ADC line of ``at`` and with RUN
  set 256 samples after the frame's transmission has ended (``resume`` moves that).
- ``"kind": "drop"`` inserts one ADC line before the sample of ``at``, with the chains
  of ``chains`` (every chain by default) not valid and the next line's data. The
  generator moves the later lines of ``axil.hex`` and ``frames.txt`` by one and writes
  ``dropped_lines``. A drop is not combined with a reset or ``check_gain``.
- ``"kind": "overflow"`` marks the case's first frame as ended by a block buffer
  overflow. It needs a single LLR stall from the start (``stall_period`` longer than
  the case) that lasts 2048 lines past the overflow. On a later frame it marks a frame
  started during the stall behind a first frame that waits for output room
  (``verification.rst``), which ends with ``OVERFLOW`` and no block.

The generator refuses a stop or a drop within 384 samples of a field edge or of the
STF check (within an entry's ``end_guard``, at least 128 samples, of the frame's end), and one in the data field where a block's writing ends from 320 samples
before it to 128 samples after it. The expected records are described in
``verification.rst``.
