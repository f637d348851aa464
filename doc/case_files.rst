Test case files
===============

The reference model writes one folder per test case and the top-level testbench reads
it. Numbers in ``.txt`` files are decimal and separated by white space. Hex files hold
one value per line, most significant digit first, for ``$readmemh``.

==================  ==========================================================================
file                content
==================  ==========================================================================
meta.txt            ``key value`` lines (below)
adc.hex             one line per ADC cycle: ``{valid[NC-1:0], data[NC*160-1:0]}``, chain 0 lowest
axil.hex            one line per register write: ``{beat[31:0], addr[15:0], data[31:0]}``. The
                    write is issued when ADC cycle ``beat`` is presented, in beat order and in
                    file order within a beat; beat 0 writes happen before the ADC stream
                    starts. A write that falls due while ``rst_n`` is low is dropped
llr_s<k>.hex        expected LLR beats of stream ``k``: ``{tlast, tuser, hard[63:0]}``, where
                    ``hard[i]`` is the expected hard decision (sign bit) of slot ``i``
status.txt          one line per expected record: ``frame error det_mask boundary nt blocks
                    warn_mask warn_value cfo cfo_tol``; ``cfo_tol < 0`` skips the CFO check
slips.txt           one line per expected record: ``ins del slip_tol frac_tol f0 f1 f2 f3``, the
                    expected SLIP_INS and SLIP_DEL with their tolerance and the expected
                    FRAC_TIMING per chain (2^-12 sample, compared modulo one sample) with its
                    tolerance; a tolerance below 0 skips that check
frames.txt          one line per transmitted frame: ``first_beat last_cef_beat``
result.txt          written by the testbench: ``key value`` lines of what it measured
==================  ==========================================================================

Keys of ``meta.txt``:

==================  ==========================================================================
key                 meaning
==================  ==========================================================================
nc, ns              chains and streams of the build the case is for
beats               lines in adc.hex
axil_writes         lines in axil.hex
llr_beats_s<k>      lines in llr_s<k>.hex
records             lines in status.txt
exact               1: every LLR beat's hard decisions, TLAST and TUSER must match; 0: beat
                    structure must match and hard-decision errors are counted
max_ber_ppm         with ``exact = 0``, the highest bit error rate that passes, in parts per
                    million
ready_pct           LLR sink: probability in percent that ``tready`` is high in a cycle
stall_period        LLR sink: every ``stall_period`` cycles ``tready`` drops for
stall_len           ``stall_len`` cycles (0 for none), on top of ``ready_pct``
status_ready_pct    status sink ready probability in percent
reset_beat          ADC cycle at which ``rst_n`` is pulled low for ``reset_len`` cycles
                    (-1 for none); expected outputs then cover only what follows the reset,
                    and sample 0 after it is line ``reset_beat + reset_len + 1``
max_cycles          watchdog limit in clock cycles after the last ADC beat
seed                seed of the sinks' random ready signals
slip_edge           1: at least one slip must fall on the first or last beat of a data block
==================  ==========================================================================

The first-LLR latency in ``result.txt`` counts cycles from the ADC cycle of
``last_cef_beat`` to the first cycle in which the frame's first LLR beat of stream 0 is
presented (``tvalid`` high), whatever the sink's ``tready``.

The slip monitor in the testbench also compares each record's slip counts with the
slips that chain 0's resampler reported while that frame was active, and at the end of
the case it checks the resampler's sample balance: samples written equal samples
consumed, skipped, dropped and held, and output samples equal consumed samples plus
insertions minus deletions.

Case entries in ``dv/tests/cases/cases.json`` take a frame's SCO from its CFO through
the carrier of ``SCO_K`` and draw a fractional delay per chain within a quarter of a
sample, unless the case or the frame sets ``frac``. A case that needs ``SCO_K = 0`` or
``frac = 0`` says why in its ``note``.
