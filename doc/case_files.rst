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
frames.txt          one line per transmitted frame: ``first_beat last_cef_beat``
gain.txt            with ``check_gain``, one line per possible gain request: ``line chain step
                    certain``, where ``line`` is the ADC line of the window's last beat and
                    ``certain`` is 1 when the request must come
counters.txt        with ``check_counters``, one line per event counter: ``index value``,
                    ``value < 0`` skips the counter
case.json           a random case as drawn from its seed, in the form of ``cases.json``
records.txt         written by the testbench in a measuring run: one record per line, 448
                    bits in hex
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
check_gain          1: compare the gain requests with ``gain.txt``
check_counters      1: compare the event counters read at the end with ``counters.txt``
min_writes_dropped  the mid-run reset must abandon at least this many AXI4-Lite writes
reset_in_record     1: the mid-run reset must fall after the first and before the last beat
                    of a status record
measure             1: compare nothing and log the records (measuring run)
==================  ==========================================================================

The first-LLR latency in ``result.txt`` counts cycles from the ADC cycle of
``last_cef_beat`` to the first cycle in which the frame's first LLR beat of stream 0 is
presented (``tvalid`` high), whatever the sink's ``tready``.
