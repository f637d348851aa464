Interface
=========

The receiver has one clock, one reset and five bus interfaces. ADC beats arrive on one
AXI4-Stream per chain, LLR beats leave on one AXI4-Stream per stream, status records
leave on a 64-bit AXI4-Stream, and software configures the receiver over AXI4-Lite.
A gain request bus per chain and a level interrupt complete the boundary. Everything
below holds for both builds. ``NC`` is ``NUM_CHAINS`` and ``NS`` is ``NUM_STREAMS``
(2 and 2 in the small build, 4 and 4 in the large build). Vectors of several chains
or streams are flattened with index 0 in the lowest bits.

The frame format is described in ``frame_format.rst``, the internal buses in
``streams.rst`` and the algorithms in the unit notes under ``units/``.

Clock and reset
---------------

Every port is synchronous to the rising edge of ``clk`` (220 MHz). ``rst_n`` is a
synchronous, active-low reset for the whole receiver. We say the receiver is in reset
from the first rising edge that samples ``rst_n`` low up to and including the first
rising edge that samples it high again. The cycle after that edge is the first cycle
after reset.

In reset every ready and valid output is low, as are ``gain_req_valid`` and ``irq``.
No port accepts a transfer. From the first cycle after reset ``s_axis_adc_tready``,
``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` are high, so a transfer
offered in that cycle is accepted in it.

A reset returns every register and counter to its reset value, empties the record
FIFO and drops its reservations, and restarts the sample index and the frame number
at 0. A frame in progress is dropped without a record or a TLAST beat. An AXI4-Lite
transfer in progress is dropped without a response, so the master must issue it again.
Data registers behind a valid flag, such as the record slots, are not reset.

Ports
-----

=========================  ============  ====  ==========================================
port                       width         dir   meaning
=========================  ============  ====  ==========================================
``clk``                    1             in    clock, 220 MHz
``rst_n``                  1             in    synchronous reset, active low
``s_axis_adc_tdata``       160 NC        in    ADC beats, chain ``c`` at
                                               ``[160c+159:160c]``
``s_axis_adc_tvalid``      NC            in    beat valid, per chain
``s_axis_adc_tready``      NC            out   high in every cycle out of reset
``m_axis_llr_tdata``       384 NS        out   LLR beats, stream ``s`` at
                                               ``[384s+383:384s]``
``m_axis_llr_tvalid``      NS            out   beat valid, per stream
``m_axis_llr_tready``      NS            in    sink ready, per stream
``m_axis_llr_tlast``       NS            out   last beat of a frame
``m_axis_llr_tuser``       NS            out   error flag, with TLAST only
``m_axis_status_tdata``    64            out   status record beat
``m_axis_status_tvalid``   1             out   beat valid
``m_axis_status_tready``   1             in    sink ready
``m_axis_status_tlast``    1             out   last beat (beat 6) of a record
``s_axil_awaddr``          12            in    write byte address
``s_axil_awprot``          3             in    ignored
``s_axil_awvalid``         1             in    write address valid
``s_axil_awready``         1             out   write address ready
``s_axil_wdata``           32            in    write data
``s_axil_wstrb``           4             in    byte strobes, bit ``b`` for ``[8b+7:8b]``
``s_axil_wvalid``          1             in    write data valid
``s_axil_wready``          1             out   write data ready
``s_axil_bresp``           2             out   always OKAY (``2'b00``)
``s_axil_bvalid``          1             out   write response valid
``s_axil_bready``          1             in    write response ready
``s_axil_araddr``          12            in    read byte address
``s_axil_arprot``          3             in    ignored
``s_axil_arvalid``         1             in    read address valid
``s_axil_arready``         1             out   read address ready
``s_axil_rdata``           32            out   read data
``s_axil_rresp``           2             out   always OKAY (``2'b00``)
``s_axil_rvalid``          1             out   read data valid
``s_axil_rready``          1             in    read data ready
``gain_req_valid``         NC            out   one-cycle gain request, per chain
``gain_req_step``          5 NC          out   chain ``c`` at ``[5c+4:5c]``, signed dB
``irq``                    1             out   interrupt, active-high level
=========================  ============  ====  ==========================================

ADC input
---------

A beat carries eight complex samples of one chain. Sample ``k`` (``k = 0`` first in
time) is at ``[20k+19:20k]`` as ``{Q, I}``, with I in ``[20k+9:20k]`` and Q in
``[20k+19:20k+10]``. Both are 10-bit two's complement.

``s_axis_adc_tready`` is driven from a register. It is low in reset and high in every
cycle from the first cycle after reset, because the ADC cannot be stalled. The
receiver processes a cycle only when every chain's ``tvalid`` is high. A cycle in
which any chain is not valid is dropped for all chains, including the beats that were
valid. It is counted in ``DROPPED_CYCLE`` and does not advance the sample index. A
cycle in which no chain is valid counts as well.
Inside a frame such a cycle truncates the frame, which ends with error code
``TRUNCATED``. Outside a frame the detectors keep their counters, candidates and locks
over it, so a cycle that discards L-STF beats moves the rest of that L-STF 8 samples
earlier against them. A frame that starts after such a cycle on peaks before it is then
locked 8 samples off its L-STF. It ends with ``NO_BOUNDARY`` or ``STREAM_COUNT``, or with
``PREEMPTED`` when the L-STF goes on for ``K_P`` periods at its new phase before a
boundary is found.

The sample index counts processed samples from 0 after reset, modulo 2^32. All
indices in the status record use it.

LLR output
----------

Each stream has its own port. A beat holds 64 six-bit LLRs. Slot ``i`` is at
``[6i+5:6i]``, and slot ``i`` of a frame's beat ``j`` holds bit ``64j + i`` of the
stream's bit sequence, in the order given in ``frame_format.rst``. An LLR is
``log(P(b=0) / P(b=1))`` in two's complement, so its sign bit (``6i+5``) is the hard
decision. Every beat is full. A block is 14, 28 or 42 beats for QPSK, 16-QAM and
64-QAM.

Every started frame ends with exactly one TLAST beat on every stream, and every stream
carries the same number of beats for that frame. Frames do not interleave, and a
preempted frame is terminated before the next frame's first beat. ``tuser`` is low on
every beat without TLAST.

============================================  ==========================================
frame outcome                                 last beat of the frame
============================================  ==========================================
completed, final GI found                     last LLR beat, TLAST, TUSER 0
completed, final GI missed                    last LLR beat, TLAST, TUSER 1
aborted (nonzero error code)                  an extra beat of zero LLRs after the LLR
                                              beats already delivered, TLAST, TUSER 1
============================================  ==========================================

An aborted frame that delivered no block therefore consists of the terminator beat
only. The sink may deassert ``tready`` at any time. Output is never dropped. A slow
sink first fills the output FIFOs and then holds back the equalizer, which can end a
frame with ``OVERFLOW`` (see ``units/eq_demap.rst`` for the FIFO sizes).

Such a frame delivers the blocks admitted before the overflow and then its terminator
beat. A block is admitted only while every output FIFO has room for all its beats
besides the reserved terminator beats and one beat held back (``units/eq_demap.rst``).
A frame that starts with empty FIFOs under a sink that accepts nothing therefore
delivers its first ``floor(510 / b)`` blocks of ``b`` beats, which is 36, 18 and 12
blocks for QPSK, 16-QAM and 64-QAM. The block buffer then fills and the overflow ends
the frame's writing. The front end does not see a block buffer overflow, so the frame
stays active to the end of its data field, and its slips count up to there.

Frames that start while an earlier frame waits for output room queue behind it, up to
eight frames with the waiting one, as many as the record slots allow. Each ends in
order with its own record and terminator beat once the sink takes beats again. A frame whose data found
the block buffer full, or whose CIR found both tap slots in use
(``units/fft_weights.rst``), ends with ``OVERFLOW`` and no block.

Gain requests
-------------

``gain_req_valid[c]`` is high for one cycle with a signed step in ``gain_req_step``,
in dB, where a positive step asks for more gain. Requests are raised only while no
frame is in progress. The rule is given in ``units/input_cond.rst``.

Status records
--------------

Every started frame produces exactly one status record, and records leave in frame
order. A record is 448 bits sent as 7 beats of 64 bits, beat ``k`` carrying record
bits ``[64k+63:64k]``, beat 0 first and TLAST on beat 6. While ``tready`` is high the
beats of a record follow in consecutive cycles.

====================  ===========  ==========================================================
field                 bits         meaning
====================  ===========  ==========================================================
``FRAME_NUM``         31:0         frame number, started frames counted from 0 after reset,
                                   modulo 2^32
``START_IDX``         63:32        sample index of the main tone of the chain that verified
                                   first (the frame start), in the period where it verified
``BOUNDARY_IDX``      95:64        sample index of the last L-STF chip on the main path, or
                                   on a precursor (below)
``ERROR``             103:96       error code (below), 0 for a completed frame
``WARN``              111:104      warning bits (below)
``DET_MASK``          115:112      bit ``c`` set when chain ``c`` verified before the boundary
``STF_MASK``          119:116      bit ``s`` set when the STF peak of stream ``s`` passed its
                                   threshold
``NT``                127:120      ``n_t``, signed samples relative to the main tone
``CFO_COARSE``        151:128      coarse CFO, signed, 2^-24 cycle per chip
``CFO_FINE``          175:152      total CFO after the fine step, signed, same unit
``SCO``               191:176      SCO, signed, 2^-28 sample per sample
``MAIN_TONE``         255:192      chain ``c`` at ``[192+16c+15:192+16c]``, signed offset in
                                   samples of the chain's main tone from ``START_IDX``
``FRAC_TIMING``       319:256      chain ``c`` at ``[256+16c+15:256+16c]``, signed fractional
                                   offset in force in the chain's resampler when the frame
                                   left the STF or ended, 2^-12 sample, from the chain's
                                   main tone
``SNR``               383:320      stream ``s`` at ``[320+16s+15:320+16s]``, signed dB in Q8.8,
                                   from the GIs of the delivered blocks without a missed
                                   final GI, 0 when no GI is left
``BLOCKS``            396:384      data blocks whose LLRs were delivered
``MISSED_GI``         407:400      missed GIs of the delivered blocks, saturating at 255
``SLIP_INS``          415:408      resampler insertions (output beats that consumed seven
                                   input samples) while the frame was active, saturating at
                                   255
``SLIP_DEL``          423:416      resampler deletions (nine input samples), the same way
====================  ===========  ==========================================================

Bits 399:397 and 447:424 are zero, as are the fields of chains and streams that the
build does not have. Fields that an aborted frame never reached are not defined.

The chain that verifies first can have locked on a precursor path. ``START_IDX`` and
``MAIN_TONE`` then give the locks as they are, and ``BOUNDARY_IDX`` lies on the main
path, the latest member lock 2 to ``W_P`` samples after the first chain's
(``units/frame_seq.rst``). The members locked on the main path then have that distance
as their ``MAIN_TONE``, and ``BOUNDARY_IDX`` lies as far past a whole number of L-STF
periods after ``START_IDX``.
When no member lock lies 2 to ``W_P`` samples after the first chain's, as when every
member locked on the precursor, ``BOUNDARY_IDX`` lies on the precursor.

The chains of one frame can lock on different samples, when their paths lie whole
samples apart or near half a sample between two locks. A chain's path then lies at its
main tone plus its ``FRAC_TIMING``, both taken from its own lock, and
``START_IDX + MAIN_TONE`` of two chains near half a sample can differ by one while
``MAIN_TONE + FRAC_TIMING`` agrees. Such frames are received like any other, with
``NT`` at or before every chain's path (``units/chan_est.rst``).

A new preamble whose main path lies one or two samples before the locked L-STF phase
of a frame, or one after it, does not preempt that frame (``units/detector.rst``), and
``PREEMPT`` does not count. The frame goes on with the new L-STF, which the boundary
test sees only off its main path. Such a frame usually ends with ``NO_BOUNDARY``. When
the new L-STF starts four periods or more after the first, the frame's record carries
the ``LONG_LSTF`` warning, which tells it from an L-STF cut short, and the record
counts in ``WARN`` and raises the WARNING interrupt like any other warning. The rule
is given in ``units/frame_seq.rst``. A preamble that joins earlier leaves no mark.
Only when the new inverted period passes the boundary test at the locked phase does
the record keep ``START_IDX`` of the first preamble with ``BOUNDARY_IDX`` of the
second, and the frame then ends with ``STREAM_COUNT`` if an STF check fails. When the
new preamble starts more than ``K_V`` periods after the first, the two indices lie
more than ``R_L N_L`` samples apart, which a single L-STF never gives.

A transmission that stops within about the first ``26 + n_t`` chips of its final GI
leaves that GI missed. The last block's FFT window takes the last ``6 - n_t`` chips of
the GI from the GI ahead of the block (``frame_format.rst``), so such a stop leaves it
fewer than 32 of the 64 chips, below the half gain of the GI test
(``units/eq_demap.rst``). The missed GI counts in ``MISSED_GI`` and sets the
``TRUNCATED`` warning and TUSER, but ``SNR`` and the ``GI_ERROR`` warning are taken
without it, so they describe the noise of the frame and not the cut. A one-block frame
cut there therefore reports an SNR of 0. A later stop leaves the GI found, with TUSER 0
and no ``TRUNCATED`` warning, and the missing chips then enter ``SNR`` and can set
``GI_ERROR``. Either way the last block is delivered, and its hard decisions near the
block edges may be wrong, because its FFT window includes the missing chips.

``FRAC_TIMING``, ``SLIP_INS`` and ``SLIP_DEL`` are defined for every frame that found
its boundary, aborted or not. A completed frame holds the sum of both regression stages.
A frame that aborts in the STF with STREAM_COUNT ends before the stage-2 load, so it
holds the stage-1 offset. A frame that ends in the L-STF holds 0 and has no slips,
because its resampler runs at zero rate.

Error codes
~~~~~~~~~~~

A frame ends with at most one error code. When two abort causes arise in the same
cycle, the one listed first below (the lower code) is recorded.

====  ==================  ==============================================================
code  name                cause
====  ==================  ==============================================================
0     ``NONE``            frame completed
1     ``NO_BOUNDARY``     no sign inversion within ``R_L + R_X`` L-STF periods, or the
                          L-STF still running 512 samples past those periods
2     ``STREAM_COUNT``    an STF peak below its threshold (``STF_MASK`` shows which)
3     ``INPUT``           clipping or dropout on a chain during the frame
4     ``TRUNCATED``       a dropped input cycle in the frame, or ``K_G`` GIs in a row not
                          found
5     ``NO_CEF``          CEF missing or too weak against the STF peak
6     ``PREEMPTED``       a new preamble verified during the frame, which starts a new
                          frame
7     ``OVERFLOW``        block buffer or resampler buffer overflow
8     ``STOPPED``         RUN cleared during the frame
====  ==================  ==============================================================

The resampler buffer (``units/derot_resamp.rst``) overflows only when the insertions of
one frame exceed what its window and FIFO hold beyond their working fill, about 260
samples. That needs an SCO register value above about 30,500 (114 ppm, against the
field's largest 32,767) over a frame of close to 4096 blocks. Within the supported
+-60 ppm a frame has at most 126 insertions, so there ``OVERFLOW`` comes from the block
buffer only.

Warning bits
~~~~~~~~~~~~

A warning does not end the frame.

===  ==================  ===============================================================
bit  name                set when
===  ==================  ===============================================================
0    ``DELAY_SPREAD``    channel energy outside the ``L_CIR`` cut exceeds the
                         delay-spread ratio
1    ``CFO_RANGE``       the CFO estimate exceeds ``CFO_LIMIT``
2    ``TRUNCATED``       the final GI was missed, or the frame ended before its last
                         block with error code 0. A nonzero error code does not set it
3    ``CHAIN_MISSING``   a chain did not verify before the boundary
4    ``GI_ERROR``        the mean GI error variance of a stream exceeds the predicted
                         variance times the GI ratio, over the GIs of the SNR
5    ``LONG_LSTF``       the reference chain's locked phase had its peak in three
                         consecutive periods from ``R_L - K_V + 2`` after ``START_IDX``
                         on, before a boundary, which one L-STF cannot give
===  ==================  ===============================================================

``LONG_LSTF`` is defined for every frame, whatever its error code.

Record FIFO
~~~~~~~~~~~

The record FIFO holds eight records in flops. A frame starts only when it can reserve
a slot, so no record is ever dropped. ``rec_slot_free`` is high when the slots that
are neither filled nor reserved number at least one. The front end reserves a slot
with ``frame_reserve`` when it starts a frame, and the record later fills it. A
record occupies its slot until the sink accepts its TLAST beat. When no slot is free
a verified detection does not start a frame and is counted in ``MISSED_DET``.

Register map
------------

Addresses are byte offsets on the 12-bit AXI4-Lite bus. Address bits 1:0 are ignored,
so every access reaches a whole 32-bit word. Every response is OKAY. Reads of
unmapped words return 0, and writes to unmapped or read-only words are ignored.
``wstrb`` is honoured per byte on every writable register. The control bits of CTRL,
IRQ_STATUS and IRQ_ENABLE all sit in byte 0, so a write without ``wstrb[0]`` leaves
them alone.

=============  ===============  ======  ===========================================
offset         name             access  content
=============  ===============  ======  ===========================================
0x000          ID               RO      build identification
0x004          CTRL             RW      run and commands
0x008          STATUS           RO      receiver and record FIFO state
0x00C          IRQ_STATUS       W1C     interrupt sources
0x010          IRQ_ENABLE       RW      interrupt mask
0x040 + 4k     CFG ``k``        RW      pending configuration word ``k``, k = 0..23
0x100 + 4k     CNT ``k``        RO      event counter ``k``, k = 0..23
0x200 + 4k     ACT ``k``        RO      active configuration word ``k``, k = 0..23
0x300 + 4j     FOLD ``j``       RW      pending fold-ratio word ``j``, j = 0..25
0x380 + 4j     FOLD_ACT ``j``   RO      active fold-ratio word ``j``, j = 0..25
=============  ===============  ======  ===========================================

ID (0x000)
~~~~~~~~~~

=======  ===========  ================================================
bits     field        value
=======  ===========  ================================================
31:16    MAGIC        0xA6C0
15:12    STREAMS      ``NUM_STREAMS``
11:8     CHAINS       ``NUM_CHAINS``
7:0      VERSION      0x01
=======  ===========  ================================================

The small build reads 0xA6C02201 and the large build 0xA6C04401.

CTRL (0x004)
~~~~~~~~~~~~

=====  ================  ======  =====  ===================================================
bit    field             access  reset  meaning
=====  ================  ======  =====  ===================================================
0      RUN               RW      0      frames may start while set
1      APPLY             W1      0      copy the pending set to the active set, reads 0
2      CLEAR_COUNTERS    W1      0      zero every event counter, reads 0
=====  ================  ======  =====  ===================================================

Other bits read 0.

STATUS (0x008)
~~~~~~~~~~~~~~

=======  ================  =====  =============================================================
bits     field             reset  meaning
=======  ================  =====  =============================================================
0        RUN               0      copy of CTRL.RUN
1        FRAME_ACTIVE      0      a frame is in progress in the front end
2        CFG_PENDING       0      a copy would change the active set or fold table
11:8     REC_LEVEL         0      records in the FIFO, not yet sent to the end (0 to 8)
15:12    REC_RESERVED      0      reserved slots not yet filled (0 to 8)
=======  ================  =====  =============================================================

Other bits read 0.

IRQ_STATUS (0x00C) and IRQ_ENABLE (0x010)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both registers have the same three bits and reset to 0. IRQ_STATUS bits are set by
hardware and cleared by writing 1. IRQ_ENABLE is read/write.

=====  ===========  ================================================
bit    name         set by
=====  ===========  ================================================
0      RECORD       every record pushed into the FIFO
1      ERROR        a record with a nonzero error code
2      WARNING      a record with any warning bit set
=====  ===========  ================================================

Configuration words
~~~~~~~~~~~~~~~~~~~

Pending word ``k`` is at 0x040 + 4k and is read/write. Active word ``k`` is at
0x200 + 4k and is read only. Both sets reset to the values below. Words 13 to 15 do
not exist, read 0 and ignore writes. Fixed-point fields are unsigned unless marked.
The field ranges are in ``spec.rst``, and the frame fields are clamped to them on the
copy to the active set (see Configuration sets).

====  ============  ============  ==========================================================
k     name          reset         fields
====  ============  ============  ==========================================================
0     FRAME0        0x00001776    [3:0] L-STF length log2, [7:4] STF length log2,
                                  [11:8] CEF length log2, [13:12] modulation (0 QPSK,
                                  1 16-QAM, 2 64-QAM)
1     FRAME1        0x00040E20    [7:0] ``R_L``, [15:8] ``R_S``, [23:16] ``R_X``
2     FRAME2        0x10400010    [12:0] ``N_B``, [22:16] ``L_CIR``, [29:24] ``W_P``
3     DET0          0x20001000    [15:0] low threshold, [31:16] verify threshold, UQ12.4
4     DET1          0x00400104    [3:0] ``K_V``, [9:4] ``K_P``, [31:16] peak-to-mean floor
                                  UQ12.4
5     SYNC0         0x00400100    [15:0] STF peak threshold, [31:16] CEF power ratio UQ8.8
6     CFO_LIMIT     0x00014F21    [23:0] CFO magnitude limit, 2^-24 cycle per chip
7     SCO_K         0x000300F5    [23:0] SCO = CFO x SCO_K / 2^20, in 2^-28 sample per
                                  sample
8     CE0           0x00101000    [15:0] precursor ratio ``10^(P_t/10)`` UQ8.8,
                                  [31:16] delay-spread ratio UQ8.8
9     IN0           0x10C81FFA    [3:0] DC shift, [13:4] clip level, [23:16] clip count,
                                  [31:24] dropout level
10    IN1           0x08404008    [3:0] power window log2, [15:4] power target,
                                  [23:16] dropout count, [28:24] gain hold
11    EQ0           0x04004410    [7:0] LLR scale, [11:8] ``K_G``, [15:12] phase gain,
                                  [31:16] GI error ratio UQ8.8
12    TIMING0       0x0000C0C0    [7:0] ``W1``, [15:8] ``W2``, timing-regression loop-filter
                                  weights UQ0.8 (see ``units/timing_regress.rst``)
16    GOLAY_L       0x12015303    L-STF sequence ``S_L``
17    GOLAY_S1      0x340E9CA0    STF sequence of stream 1
18    GOLAY_S2      0x491160CD    STF sequence of stream 2
19    GOLAY_S3      0x26159832    STF sequence of stream 3 (large build)
20    GOLAY_S4      0x130A0A5E    STF sequence of stream 4 (large build)
21    GOLAY_CEF     0x32132A19    CEF pair
22    GOLAY_MATE    0x33132A19    CEF mate pair
23    GOLAY_GI      0x0D00B154    guard interval sequence ``S_G``
====  ============  ============  ==========================================================

Words 16 to 23 are Golay vector words. Bits ``[3k+2:3k]`` hold the delay exponent of
stage ``k`` and bit ``24+k`` its weight bit, as defined in ``streams.rst``.

An ``S_L`` word is supported only when a frame's own STF and CEF cannot preempt it. On
a noiseless frame of each stream, built with the configured words and lengths, the
detector of ``units/detector.rst`` with the configured thresholds must find no phase
that peaks (give or take one sample) in ``K_P`` consecutive periods ending 64 samples
or more past the first CEF chip, where the sequencer accepts preemption candidates
(``units/frame_seq.rst``). Other ``S_L`` words are not supported. The default words
pass. 0x02762A19, whose first five delays are those of the default GOLAY_CEF, fails,
because it correlates with the CEF at half its peak every 64 chips, so every frame is
preempted by its own CEF.

Fold-ratio table
~~~~~~~~~~~~~~~~

The band-edge tracker reads the fold ratio ``R(k)`` of the radio's pulse from a table
of 52 UQ1.15 entries, entry ``i`` for the bins with ``|k_s| = 205 + i``
(``units/tracker.rst``). Word ``j`` holds entry ``2j`` in bits 15:0 and entry ``2j + 1``
in bits 31:16. Like the configuration, the table has a pending copy at 0x300 + 4j, which
software writes, and an active copy at 0x380 + 4j, which is read only. Both reset to the
raised cosine with an excess bandwidth of 0.2 (entry 0 is 0, entry 51 is 0x8000), which
``dv/gen/gen_fold_ratio.py`` writes into ``rtl/agc_fold_ratio.vh``. The pending table is
copied together with the configuration set (see Configuration sets). A written table
takes effect with the next APPLY or rising RUN, for the frames that start from the cycle
of that copy's ``cfg_apply`` pulse on. A frame that has started keeps the table it
started with, in every unit, to its end. A radio with a full-band pulse writes all
zeros, which turns the band-edge correction off.

Event counters
~~~~~~~~~~~~~~

Counter ``k`` is at 0x100 + 4k. Every counter is 32 bits, read only, resets to 0 and
wraps from 0xFFFFFFFF to 0. CLEAR_COUNTERS zeroes all of them. Clip and dropout
counters exist for chains below ``NUM_CHAINS`` only. The others read 0.

======  ==================  ==============================================================
k       name                counts
======  ==================  ==============================================================
0       STARTED             frames started (slot reservations)
1       COMPLETED           records with error code 0
2..9    ABORTED ``e``       records with error code ``e = k - 1`` (1 to 8)
10      FALSE_START         detection candidates released by the periodicity check
11      PREEMPT             preemptions by a new preamble
12      SLIP                resampler slips of either direction while a frame is active,
                            aborted frames included (the sum of every record's
                            ``SLIP_INS`` and ``SLIP_DEL`` below saturation)
13      MISSED_DET          verified detections that found no free record slot or terminator
                            beat
14      DROPPED_CYCLE       cycles out of reset dropped because a chain was not valid
15      WARN                records with any warning bit set
16..19  CLIP ``c``          saturation events of chain ``c = k - 16``
20..23  DROPOUT ``c``       dropout events of chain ``c = k - 20``
======  ==================  ==============================================================

Bus timing
----------

We number cycles from the cycle of a handshake. The slave holds one write and one
read, which proceed independently of each other.

A write's address and data may arrive in either order or together. AWREADY and WREADY
are high while no write is open. Each drops after its own handshake and rises again
in the cycle after the B handshake. The write takes effect at the end of the cycle
after the later of the two handshakes, and BVALID is high from that same cycle. With
both handshakes in cycle 0 and BREADY high, the write takes effect at the end of
cycle 1 and the next write can be accepted in cycle 2.

ARREADY is high while no read is open. The register is sampled in cycle 1 after the AR
handshake, RVALID is high from cycle 2, and ARREADY rises again in the cycle after the
R handshake. With RREADY high a read takes three cycles.

A read returns the written value when its AR handshake comes after the later
handshake of the write. A read accepted in the same cycle as that handshake, or
earlier, returns the old value. So any read issued after the master has seen BVALID
returns the new value.

Configuration sets
------------------

The configuration has a pending set and an active set. Software writes only the
pending set. The pending set is copied to the active set when software writes APPLY,
or when a write changes RUN from 0 to 1, and at no other time. The copy takes effect
at the end of the write's effect cycle (cycle 1 above). From cycle 2 the active
words read back the new values, and the front end sees the new set together with a
one-cycle ``cfg_apply`` pulse. A half-written Golay vector or a partly updated set
is never used, and ``STATUS.CFG_PENDING`` shows whether a copy is outstanding.

Each frame takes a snapshot of the active set and of the active fold-ratio table when it
starts and keeps both to its end, back end fields included. The frame starts in the cycle
in which the frame sequencer accepts a detector's verification (``units/frame_seq.rst``),
the cycle before its ``frame_reserve`` pulse. A frame that starts in or after the cycle of
the ``cfg_apply`` pulse uses the new set and the new table.

The snapshot does not cover IN0, IN1, DET0 and DET1. The input conditioners and the
detectors read them from the active set in every cycle, so they act from the copy on, in
a frame too. The ``LONG_LSTF`` test takes ``K_V`` from the frame's snapshot. The search
vector is loaded by the rule below.

The register block keeps the table of every started frame in a queue of eight snapshots
(``agc_fold_queue``), from the frame's start until the FFT and weight engine has issued
the frame's terminator. A frame holds a record slot over that time, so the eight record
slots bound the queue. The copy alignment of the large CEF reads the table of the frame
in the front end, which holds from its start to the next frame's start. The band-edge
unit reads the table of the frame whose blocks it serves, which the queue gives it as
that frame's blocks begin (``units/tracker.rst``). A later copy therefore reaches neither
a frame still in the back end nor one that has started in the front end.

The search correlators load a new ``S_L`` or ``N_L`` while no detection candidate is
pending, or, between frames, as soon as no detector holds a verified lock. A candidate
found with the old vector is then dropped. Noise alone keeps candidates pending much of
the time, so without the second rule the new vector could miss the next preamble. The
load flushes the detectors, which report nothing for the next 24 input beats.

The frame fields of words 0 to 2 are clamped on the copy, so the active set never holds
a value outside the ranges of ``spec.rst``. A field below its range takes the value
in the column below, a field above it the value in the column above (the ends of the
range), and every other bit is copied as written. The pending word keeps the value that software wrote, while the active word
reads back the clamped value.

==========  ============  =====  =====
field       bits          below  above
==========  ============  =====  =====
``K_L``     FRAME0 3:0    5      6
``K_S``     FRAME0 7:4    7      8
``K_C``     FRAME0 11:8   7      8
modulation  FRAME0 13:12         2
``R_L``     FRAME1 7:0    8
``R_S``     FRAME1 15:8   14
``N_B``     FRAME2 12:0   1      4096
``L_CIR``   FRAME2 22:16  1      64
``W_P``     FRAME2 29:24         32
==========  ============  =====  =====

CFG_PENDING compares the clamped pending set with the active set, and the pending fold
table with the active one. A pending word that
clamps to the active value is therefore no pending change, and CFG_PENDING is 0 after
every copy.

RUN must be set for a frame to start. Clearing RUN stops new frames and aborts a frame
in progress with ``STOPPED``. That frame still ends with its terminator beat on every
stream and its record. Clearing RUN copies nothing.

Interrupt
---------

``irq`` is the OR of IRQ_STATUS and IRQ_ENABLE taken bit by bit, and is driven from a
register. A record pushed in cycle ``t`` sets its IRQ_STATUS bits at the end of
cycle ``t``, and ``irq`` follows in cycle ``t + 1``. Software clears a bit by writing
1 to it, and writing IRQ_ENABLE masks or unmasks a source without changing IRQ_STATUS.
Both take effect at the end of the write's effect cycle.

Record timing
-------------

The front end and the equalizer talk to the record FIFO over three internal signals.
They are listed here because the record stream and the counters follow from them.

- ``rec_slot_free`` is registered and counts every reservation, push and TLAST
  acceptance up to the previous cycle.
- A ``frame_reserve`` pulse reserves one slot and counts in ``STARTED``.
- A ``rec_valid`` pulse pushes a record into a slot reserved in an earlier cycle and
  releases that reservation. Its counters and IRQ_STATUS bits update at the end of
  the same cycle.
- The first beat of a record pushed into an empty FIFO is valid two cycles after
  ``rec_valid``.

What happens when requests meet
-------------------------------

====================================  ======================================================
case                                  outcome
====================================  ======================================================
APPLY and RUN rising in one write     one copy and one ``cfg_apply`` pulse
APPLY with a frame field out of       the field is clamped in the active set, the
range                                 pending word keeps the written value
RUN written 1 while already 1         no copy
APPLY during a frame                  the frame keeps its snapshot of the set and of the
                                      fold table (exceptions under Configuration sets),
                                      and frames that start from the ``cfg_apply`` cycle
                                      on use the new ones
RUN cleared during a frame            ``run`` low from the cycle after the write takes
                                      effect, the frame aborts with ``STOPPED``, and its
                                      terminator beats and record follow
pending write and APPLY               writes are applied in order, and APPLY copies every
                                      pending write that took effect before it
W1C and a set of the same bit in one  the set wins and the bit stays set, other bits clear
cycle
IRQ_ENABLE write and a set            independent, ``irq`` follows both from the next cycle
CLEAR_COUNTERS and an event in one    the clear wins and the event is not counted, events
cycle                                 of the next cycle count from 0
counter read and an event             the read includes events up to the cycle of its AR
                                      handshake
record push and a TLAST acceptance    both happen, ``REC_LEVEL`` stays the same
in one cycle
reservation and push in one cycle     both happen, ``REC_RESERVED`` stays the same
detection with no free slot           no frame starts, ``MISSED_DET`` counts it, no record
two abort causes in one cycle         the lower error code is recorded
AXI4-Lite read and write in one       both proceed, the read returns the old value of a
cycle                                 word written in that cycle
write to a read-only or unmapped      ignored, OKAY response
word
reset during a transfer               the transfer is dropped without a response, every
                                      register, counter and record returns to reset
====================================  ======================================================

``frame_reserve`` while ``rec_slot_free`` is low, or ``rec_valid`` without an open
reservation, breaks the internal protocol, and the bound checker flags it. The register
block then drops the reservation, or keeps the record only if a slot is free.

Checks
------

The unit testbench ``dv/unit/regs`` checks the register block on its own against a
reference model written from this note. It covers every word's reset value and
access, ``wstrb``, both write orders, the copy rules, the counters with random events,
three hundred records through a stalled sink, the interrupt, both collisions with a
set or increment, a read and write in one cycle, and a reset in mid-transaction
followed by an access in the first cycle after reset. It also checks the fold-table
snapshots: a copy at the end of a frame's start cycle, which belongs to the next frame,
eight frames with tables of their own, and the band-edge table held through copies,
releases and a release and take in one cycle. It runs in both builds. The
checker ``agc_regs_chk`` is bound to the block and asserts the AXI4-Lite and
AXI4-Stream handshake rules and the FIFO and reservation invariants.
``agc_fold_queue_chk`` asserts that the snapshot queue never overflows and is never read
or released empty, and compares both table ports with a queue of its own, and
``agc_fold_order_chk`` asserts at the top level that the FFT and weight engine takes and
releases the frames in the order of their starts, each once.

Counter wrap at 2^32 is not simulated. Everything seen at the ADC and LLR ports is
checked by the top-level tests, not by this unit test.
