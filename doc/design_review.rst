Design review
=============

The plan was reviewed before design work by reviewers who took no part in it. They
worked concrete cases through it and recomputed its budgets. A second reading of the
plan against the requirements added cases R2-1 to R2-5. Each row gives the failing
case, its severity, the fix and the test or run that covers it. Test names are those
of ``dv/tests/tests.txt``. A row whose test does not exist yet says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - DR-1
     - Small build, clean 16-QAM frame of 16 blocks, sink always ready. About 3.7
       blocks sit between admission and the sink, so a two-block FIFO halves the
       back-end rate or overfills under backpressure.
     - high
     - Admission counts every admitted, undrained block. Each output FIFO holds 512
       beats, above four 64-QAM blocks (168 beats) plus a long stall. The forward FFT
       issues a block every 64 cycles (it took 65 at first, which overflowed the block
       buffer near block 178 of a long frame).
     - ``full_rate_long`` (256 blocks of 64-QAM, sink always ready) and
       ``backpressure_qam64``; assertions ``a_no_refusal`` and ``a_depth`` in the
       equalizer checker
   * - DR-2
     - Eight symbols per beat give 56 beats per 64 cycles, exactly the rate of a sink
       that accepts 87.5 % of cycles, so the backlog is a random walk.
     - high
     - 64 LLRs per beat, 42 beats per 64-QAM block, so the sink drains faster than the
       stream fills.
     - ``backpressure_qam64`` (87 % random ready, 64 blocks) in CI;
       ``backpressure_qam64_long`` (4096 blocks) in ``make measure``
   * - DR-3
     - One 64-counter bank with a recount takes 64 (small) and 256 (large) cycles
       against 30 and 50, so the large build misses 700 cycles.
     - high
     - One counter bank per CIR in parallel; stage 2 reads stage 1's counters below a
       bin edge. The denoiser takes 14 cycles.
     - ``denoise`` unit test (counted rank equals sorted rank on every CIR); first-LLR
       latency measured by every top-level case
   * - DR-4
     - The coarse correction lands inside the periods used for the fine estimate, and
       a 9 MHz residual biases the fine CFO.
     - high
     - Pipelined CORDIC, coarse load within 32 cycles of the boundary, three settling
       STF periods, fine estimate closed three periods before the CEF.
     - ``clean_qam64`` (8.3 MHz) and ``cfo_over_limit`` (11 MHz) with exact hard
       decisions; coarse-load deadline assertion in the front-end checker.
       ``sco_qam64_9mhz`` passes only against the model's own bit errors, 1.8 % (small)
       and 4.9 % (large) since the held phase (R3-1, R4-6)
   * - DR-5
     - Without a prefix and postfix the U estimate at precursor lags reads the STF
       tail, so the N delta invariant fails; copy 2 of the large CEF follows copy 1
       with the wrong sign.
     - high
     - Every CEF copy has a prefix equal to U's last segment and a postfix equal to
       V's first, both with the copy's sign.
     - ``selftest`` (noiseless N delta and zero mate terms at every lag, both
       builds), ``golay_corr`` and ``chan_est`` unit tests
   * - DR-6
     - Back-to-back frames with a long sink stall: frame k+1's weights overwrite W
       while frame k's blocks wait.
     - high
     - A new frame's CIR transforms and weight writes wait until the previous frame's
       last block has passed the apply stage; a block buffer overflow meanwhile
       aborts the new frame.
     - ``weight_hold_stall`` (one 640-cycle stall holds frame k's last blocks while
       frame k+1's CIR arrives) and ``llr_stall_back_to_back``
   * - DR-7
     - A modulation change between back-to-back frames demaps frame k's last blocks
       with frame k+1's setting; a half-written vector can be used.
     - high
     - Pending and active sets switched by APPLY or RUN rising, a per-frame snapshot,
       back-end fields carried in the frame descriptor, ``S_L`` reloaded only with no
       candidate pending.
     - ``back_to_back_mod_change``; ``golay_rewrite_mid_frame`` (``GOLAY_L``, CEF and
       mate rewritten with APPLY in frame 1's data, frame 2 sent with them); ``regs``
       unit test for the pending and active sets
   * - DR-8
     - The transmitter stops in the last block, so only the final GI is missing and
       the frame ends clean with noise LLRs.
     - medium
     - Missed GIs are counted, a missing final GI sets the truncation warning and
       TUSER, and the CEF main-tone power is checked against the STF peak.
     - ``truncated_last_block``, ``truncated_final_gi``, ``truncated_cef``
   * - DR-9
     - A slow status sink over many short frames drops records.
     - medium
     - A frame starts only after reserving a record slot; the FIFO holds eight records.
     - ``status_stall_short_frames``; ``regs`` unit test
   * - DR-10
     - The large build's second CIR round has no storage, because the 4x4 weight
       engine reads two subcarriers per cycle.
     - medium
     - The H memory holds all sixteen CIRs.
     - large-build ``clean_qpsk``, ``clean_qam16``, ``clean_qam64`` with the first-LLR
       latency; ``weights`` unit test, 4x4 case

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - R2-1
     - QAM data looks like noise to the search correlator, so a detector that just
       meets one false start per 10^7 samples aborts about one in five 4096-block
       frames through a false preemption.
     - high
     - Preemption needs its own count of ``K_P`` periods (default 16), and the frame
       continues until then.
     - ``preempt_data`` and ``preempt_cef`` (preemption after ``K_P`` periods);
       ``full_rate_long`` and ``burst_stall_qam64`` (256 blocks, no false
       preemption). Longer frames only in ``make measure``
   * - R2-2
     - A sink that stalls 128 of every 1024 cycles at 64-QAM delays admissions that
       are never recovered, so the block buffer overflows near block 112.
     - high
     - The output FIFO (512 beats) absorbs a stall of up to 428 cycles at 64-QAM on
       top of all reservations, so admission does not wait. The forward FFT also had
       to issue a block every 64 cycles, not every 65.
     - ``burst_stall_qam64`` (128 of every 1024 cycles stalled, 256 blocks)
   * - R2-3
     - An echo at +96 chips with ``N_C = 128`` and ``W_P = 32`` lies outside the
       captured lags and adds nothing to them, so the frame ends with wrong bits and
       no flag.
     - high
     - The GI error variance is compared with the variance predicted by the weight
       engine; a ratio above the register limit sets a warning.
     - ``echo_beyond_window``
   * - R2-4
     - A preamble that starts during another frame's L-STF at another chip phase is
       lost, because the detector only follows the first candidate until the boundary.
     - high
     - The scan and periodicity check keep running in the L-STF; if another phase
       verifies while the locked peak has gone, the frame restarts on it.
     - ``lstf_restart`` and ``front_end`` unit test (restart in the L-STF);
       ``strong_echo_lstf`` (an echo's L-STF peaks at another phase must not preempt)
   * - R2-5
     - With the LLR sink stalled, aborted frames keep starting and each needs a
       terminator beat, so the output FIFO eventually has no room for one.
     - medium
     - A frame starts only if it can also reserve one terminator beat in every output
       FIFO; reserved beats are excluded from the admission room.
     - ``terminator_reservation``

Findings from integration
-------------------------

The resampler, the timing regression, the correlation lengths and the record checks
were reviewed the same way once they ran at the top level. These rows are cases that
failed there.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - R3-1
     - 16-QAM frame at 8.9 MHz with its 59 ppm SCO. The cubic B-spline at one sample
       per chip has a response near half the chip rate that depends on the Farrow
       phase, and the channel is estimated at the CEF phase only. Once the phase has
       moved by about a tenth of a sample the weights no longer fit, and the model
       and the RTL both decode with about 3 % bit errors.
     - high
     - The phase is now held from the first CEF chip, slips fall between two FFT
       windows and each block's residual delay is removed as a linear phase after
       the apply array (R4-1). That removes the part that moved with the SCO, but
       not the loss itself, which R4-6 traces to the CIR cut and the denoiser.
     - ``sco_qam64_9mhz`` passes only against the model's own bit errors;
       ``sco_qam16_9mhz``, ``sco_plus60_qam64``, ``sco_minus60_qam64`` stay listed as
       known issues
   * - R3-2
     - QPSK at -5 dB: the reference chain misses its peak in the inverted L-STF
       period while another member sees it, and the frame ends with NO_BOUNDARY.
       Detection was 94.3 % (small) against 99 %.
     - high
     - A boundary is accepted in a period where any member chain had its peak.
       Detection is now 98.3 % (small) and 99.3 % (large) over 600 frames, so the
       small build still misses the target.
     - ``faded_reference_boundary``; detection run of ``make measure``
   * - R3-3
     - The stage-1 fractional timing reaches the resamplers about 45 cycles after the
       last L-STF chip, past the 32-cycle load deadline, because the regression
       closes at the boundary and answers 17 cycles later.
     - medium
     - Stage 1 is divided after every L-STF report, each chain keeps its last eight
       results, and the close picks the newest one less than half a period after
       ``p_b``, so the report set is unchanged. The load now comes 29 cycles
       (``N_L = 64``) and 31 cycles (``N_L = 32``) after the boundary beat.
     - ``a_stage1_deadline`` in the front-end checker and ``a_stage1_report_set`` in
       the regression checker, in every top-level case; ``timing_regress`` unit test
   * - R3-4
     - An L-STF cut after 640 chips and a second preamble at another phase 195 chips
       later (or 195 chips into the first): the first frame ends NO_BOUNDARY instead
       of PREEMPTED and the second frame never starts.
     - high
     - The lost-lock mark waited for a period test but was cleared again by every
       missed reference report, so a preemption report arriving one cycle after the
       reference report never counted. The mark is now cleared only when it changes,
       and the awaited test is recognized by its period number.
     - ``lstf_restart_gap``, ``lstf_restart_overlap``, ``lstf_restart_gap_short``;
       ``preempt_lstf_near``, ``preempt_lstf_overlap``, ``restart_stopped`` in the
       front-end unit test
   * - R3-5
     - Stage 1 of the timing regression took the first STF report as well, so its
       result differed from the model's.
     - medium
     - Stage 1 takes exactly the reports less than half a period after the
       boundary, first through a held report and now through the pick of R3-3.
     - ``missing_stream``, ``cfo_ambiguity_sco`` (record ``FRAC_TIMING`` against
       the model)
   * - R3-6
     - A second preamble during an L-STF with its main path one sample before the
       locked phase. It raises only the counters that the detector excludes around
       its lock, so nothing preempts, and its peaks keep the lock. Under the combined
       boundary test of R3-10 the new inverted period, seen off its main path, stays
       far below a quarter of the mean AC, so the frame ends with NO_BOUNDARY and the
       new preamble starts no frame. In the small build a chain then verifies on the
       last STF period of the new preamble, just past the quiet window, and starts a
       frame that ends with STREAM_COUNT.
     - medium
     - The exclusion stays, because it keeps a frame from preempting itself. The
       detector note and the interface specify when the frame ends with
       NO_BOUNDARY and when it takes the boundary at the locked phase. The sequencer
       sets the ``LONG_LSTF`` warning when the locked phase goes on hitting past one
       L-STF, which tells the joined frame from an L-STF cut short when the new
       preamble starts four periods or more after the old one. The case writer
       checks that the model rejects the new inversion clearly, and predicts
       ``LONG_LSTF`` for every record. The frame started in the STF is expected from
       the model (R3-17).
     - ``preempt_near_lock`` and its four-state run, ``preempt_near_lock_after``
       (both with ``LONG_LSTF`` set), ``lstf_cut_no_boundary`` (clear);
       ``joined_stream_count`` takes the boundary at the locked phase and ends with
       STREAM_COUNT
   * - R3-7
     - A transmission that stops inside its final GI (``random_long_104``, cut after
       14 chips): the missed GI's error variance entered the record SNR, so a 35 dB
       frame of 28 blocks reported about 17 dB. The last block's window holds the cut
       GI, and its first beat carries a hard-decision error in the model and the RTL
       alike.
     - medium
     - A missed final GI counts in ``MISSED_GI`` and sets TUSER and the truncation
       warning, but stays out of the SNR and the GI error test. The last block is
       still delivered with the phase and noise of the GI before it.
     - ``eq_demap`` unit test, ``final_gi_cut_qam16``, ``truncated_final_gi``
       (record SNR against the model)
   * - R3-8
     - Unknown descriptor bits were once seen after an L-STF restart in four-state
       simulation, while the top-level cases start two-state from a random state.
     - medium
     - The restart, preemption, STF and CEF cut cases run a second time from a
       four-state start. No unknown bit has been seen in them.
     - ``<case>.x`` runs of ``lstf_restart``, ``lstf_restart_gap``,
       ``lstf_restart_overlap``, ``lstf_restart_gap_short``, ``preempt_data``,
       ``preempt_cef``, ``preempt_lstf32``, ``preempt_near_lock``,
       ``missing_stream`` and ``truncated_cef``
   * - R3-9
     - A second preamble during an L-STF with its main path two samples after the
       locked phase. Its peak raises counters one to four samples past the lock, and
       only the last of them lies outside the exclusion, so the preemption is reported
       there and the new frame locks two samples late, misses its STF peaks and
       aborts with STREAM_COUNT.
     - medium
     - The first counter past the exclusion also looks two samples back, where it
       finds the main path (``units/detector.rst``).
     - ``preempt_near_lock_late`` (both builds); ``preempt_lstf_late2`` in the
       front-end unit test
   * - R3-10
     - QPSK at -5 dB after R3-2, small build, 600 frames: in six frames no member
       chain has its peak in the inverted L-STF period although the AC summed over
       the members is clearly inverted, and the frame ends with NO_BOUNDARY. In two
       more a negative test in a period where a member had its peak is taken 22 and
       26 periods early. The model of the same rule misses the same frames.
       Detection was 98.5 %.
     - high
     - The boundary test asks the combined AC to point against the running sum with
       at least a quarter of the mean AC per period, and no member peak is needed.
       The model takes the right period in 1,996 of 2,000 frames against 1,965.
       Detection over 2,000 frames is 99.35 % (small) and 99.80 % (large).
     - ``boundary_without_peak`` in the front-end unit test and as a top-level case
       of both builds, which ends with NO_BOUNDARY on the earlier rule; detection run
       of ``make measure``
   * - R3-11
     - QPSK at -5 dB, 2,000 frames: in seven frames of the small build and six of
       the large build a chain locks one or two samples beside the L-STF peak, where
       a candidate recurs through the neighbouring peak's ``hit``. Its AC is mostly
       noise, so the boundary is taken early or an STF capture misses the peak.
     - medium
     - None yet. Moving the lock to the largest of the three reported samples would
       remove it.
     - detection run of ``make measure`` (listed in the README)
   * - R3-12
     - The model's STF check set its threshold against ``N_S`` rather than
       ``N_S^2`` and averaged eleven peaks, so at ``N_S = 128`` it was 3 dB stricter
       than the estimator's test over eight captures. Low-SNR frames of the model
       could fail a check that the RTL passes.
     - low
     - The model uses the estimator's eight captures and SYNC0 scale.
     - ``missing_stream``, ``stf_cef256``; ``stream_count`` and
       ``stream_count_256`` in the front-end unit test
   * - R3-13
     - Four reads could pass the end of their vector: the sequencer's and the
       estimator's per-chain indices selected by a two-bit chain number in the small
       build, and the detector's neighbour lanes by a four-bit lane number. No
       reachable input selected past the end, but simulation would give x there and
       synthesis any value.
     - low
     - The chain's index is taken inside the chain loop, and the neighbour lanes come
       from the beat or the beat before or after. ``make elab`` fails on such a read.
     - ``make elab`` (both builds); unit tests ``front_end`` and ``detector``
       unchanged
   * - R3-14
     - The ``timing_regress`` unit bench stopped at ``a_held`` under Verilator, though
       the total held. Verilator 5.052 gives every turn of a generate loop the
       ``$past`` register of the first turn when the sampled signal is declared inside
       the loop (the wire ``total``), so chains 1 to 3 were compared with chain 0's
       previous total. A slice of a module-level signal picked by the genvar is sampled
       per turn.
     - low
     - The checker keeps the previous values in registers of its own.
     - ``timing_regress`` unit test under the simulator, and under Verilator as the
       coverage run builds it
   * - R3-15
     - A dropped input cycle that truncates a frame is not counted in
       ``DROPPED_CYCLE``. ``interface.rst`` counts every cycle with a chain not valid,
       while the frame sequencer note pulses ``ev_dropped_cycle`` only outside a frame.
       In ``dropped_cycle_count`` the counter reads 12 below the cycles seen at the
       port, one for each frame ended by a drop. A single such cycle falls inside the
       counter check's 8-cycle allowance, so the four one-drop cases pass with it.
     - medium
     - The frame sequencer counts every cycle out of reset with a chain not valid,
       including the one that ends a frame, and the front-end checker asserts it in
       every cycle.
     - ``dropped_cycle_count`` (both builds), ``front_end`` unit test
   * - R3-16
     - Ten one-block frames 300 samples apart (``status_stall_short_frames``), and a
       54 dB gain step that clips the ADC until 3,000 samples before a frame
       (``saturate_idle``, large build): record SNRs fell up to 2.7 dB below their
       bounds. The conditioner holds its DC estimate during a frame, and the held
       value keeps 1 to 4 LSB learned from the L-STF before the verification or from
       the clipped samples, while the model receiver ran on the raw samples.
     - low
     - The model receiver runs on the conditioner's output, with the estimate in its
       fixed point and held from the frame start to its end. For record 6 of the
       small build it now reads 28.0 dB against the RTL's 27.7 dB.
     - ``status_stall_short_frames``, ``saturate_idle``
   * - R3-17
     - A preamble that goes on where no expected frame covers it: in
       ``preempt_near_lock`` (small build) chain 0 verifies on the joined STF just past
       the quiet window, and in ``reset_stf`` on the rest of the STF after the reset.
       Both frames end with STREAM_COUNT, which the case writer did not expect,
       because the model had no quiet window and followed its frame through a reset.
     - medium
     - The model drops verifications inside the quiet window and starts its search
       and DC estimate afresh at a reset. Every frame that it starts on the rest of a
       joined or reset-cut preamble is expected, and it starts both frames at the
       RTL's start index and boundary. The reset of ``reset_stf`` falls before the
       boundary is taken, in the sequencer's L-STF state.
     - ``preempt_near_lock`` and its four-state run, ``reset_stf``
   * - R3-18
     - ``reset_lstf_late`` (small build): the coarse CFO of the frame found again after
       the reset was 38 units from the model's, against a tolerance of 22. The model's
       value came from the frame it had verified before the reset, summed over the
       whole L-STF.
     - low
     - The restart of R3-17. The model's frame found again after the reset gives
       19,031 against the RTL's 19,019.
     - ``reset_lstf_late``
   * - R3-19
     - Stage-1 ``FRAC_TIMING`` of the frame started on the joined STF in
       ``preempt_near_lock``: -1,308 from the RTL against 175 from the model (2^-12
       sample). The model fed stage 1 from the main tone ``K_V`` periods before the
       verification and gave a chain outside the member mask a value of its own.
     - low
     - The model takes the reports of the L-STF state only, from the period after
       the reference chain's verification, and gives 0 to a chain without a report,
       as the regression note says. It now gives -1,311. In a frame with a whole
       L-STF the dropped reports weigh 0.75^24 or less.
     - ``preempt_near_lock``, ``reset_stf``

Review of the held resampler phase
----------------------------------

Holding the Farrow phase from the CEF on changed the resampler, the frame sequencer and
the FFT and weight engine, so the change was worked through the same way before and
while it was built.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - R4-1
     - A slip on a beat boundary next to a block: with ``n_t mod 8`` not zero the
       window boundary lies inside a beat, so the duplicated or dropped sample falls
       up to seven chips inside an FFT window and breaks its cyclic prefix.
     - high
     - The slip happens inside the beat that holds a window's last chip, lanes after
       it read one sample earlier or later, and the grid comes from the channel
       estimator's ``n_t``.
     - ``derot`` unit test (held slips at every lane position, both directions);
       ``slip_grid_boundary`` with exact slip counts
   * - R4-2
     - ``n_t`` is known only after the CEF, so a slip that is due before the grid is
       loaded would land anywhere.
     - medium
     - The first grid point is block 2's window. From the CEF middle to there
       ``|r|`` stays below 0.45 sample at the largest SCO the field holds.
     - ``a_grid_early`` and ``a_drift_bound`` in the front-end checker, every
       top-level case
   * - R4-3
     - With the coarse SCO loaded wherever the read point happened to be, the model
       and the RTL started the rate 225 samples apart and FRAC_TIMING differed at
       91 ppm.
     - medium
     - The coarse SCO is a staged load for chip ``p_b + 513``.
     - ``cfo_ambiguity_sco`` (small build passes; the large build is listed because
       the model itself makes bit errors)
   * - R4-4
     - The stage-1 offset staged for ``p_b + 513`` too falls inside the first stage-2
       capture at ``N_S = 128``, which then mixes two offsets.
     - medium
     - The stage-1 offset is an immediate load again. It comes before the read point
       reaches ``p_b + 369``, ahead of every capture.
     - ``a_stage1_before_captures`` in the front-end checker, every top-level case
   * - R4-5
     - A restart, an emit and a load in one cycle: the note left open which comes
       first.
     - low
     - A cycle's loads are taken after its restart or emit, so a load in a restart
       cycle survives it.
     - ``derot`` unit test drives loads in restart cycles and in the cycle whose emit
       takes the staged loads
   * - R4-6
     - 64-QAM with a fractional delay, with or without SCO, in the full-band chip
       stream of the team's channel: the channel and interpolator together have
       tails of -20 to -40 dB on both sides of the main tap. The CIR cut starts at
       ``n_t``, which is 0 without a strong precursor, and the denoiser's rank-based
       noise level counts the dense tails as noise and zeroes them, so the model and
       the RTL decode with 0.1 to 11 % bit errors.
     - high
     - None yet. In model experiments (not make targets) a cut starting 16 lags
       before the main tap and no denoising decoded 8 blocks of 64-QAM with a
       quarter-sample delay and no SCO without error, against 564 errors as
       specified. At 60 ppm the same change kept the first seven blocks error free,
       but blocks whose residual delay passed about a quarter sample still had errors,
       because the tails then reach past the guard interval. A fixed precursor margin
       and a noise level taken outside the cut would remove most of the loss. The
       rest comes from tails that end outside the guard interval.
     - ``sco_qam16_9mhz``, ``sco_plus60_qam64``, ``sco_minus60_qam64``,
       ``selftest_sco`` (listed as known issues)
   * - R4-7
     - The input conditioner's DC removal keeps learning during a frame and takes in
       the preamble's mean (the Golay sums are not zero), which leaves about -27 dB of
       DC in the data of short frames.
     - high
     - The DC estimate subtracted from the samples is held while a frame is active,
       and a tracking copy keeps the beat power for the dropout and gain events. The
       held estimate still keeps what it learned from the L-STF before detection
       (listed in the README).
     - ``input_cond`` unit test; ``status_stall_short_frames``,
       ``cfo_ambiguity_inside`` (record SNR against the model)

Review of the pulse and the band-edge tracking
----------------------------------------------

The raised-cosine pulse, the precursor margin and the band-edge tracker change the test
channel, the channel estimator, the denoiser's inputs and the FFT and weight engine. We
worked the change through the model against concrete cases before the RTL, and the rows
give the figures the model measured.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - R5-1
     - The full-band windowed sinc of the test channel falls as ``1/n``, so at half a
       sample -19.7 dB of a path lies ahead of a 6-lag margin, and its drift cannot be
       predicted from one sampling phase. A pulse that rolls off inside the band would
       leave a spectral hole instead.
     - high
     - Every chain is rendered at continuous time through a raised cosine with
       ``beta = 0.2``, whose tail ahead of 6 lags is -43.5 dB. The full-band render
       stays as a case option (``dv/model/drift_floor.py``).
     - ``drift_qam16_9mhz``, ``selftest_drift``; ``sco_qam16_9mhz`` and the other
       full-band cases kept as known issues
   * - R5-2
     - A chain sampled at half a sample has a folded null near the Nyquist bin. With
       every chain at half a sample the model gave -16.4 dB EVM at 40 dB SNR and
       1,076 bit errors in 21,504 at 64-QAM (20 in 14,336 at 16-QAM).
     - medium
     - None at one sample per chip. A 64-QAM block with a chain within 0.05 sample of
       half a sample is compared by BER (``"exact": "floor"``). QPSK stays exact.
     - ``drift_half_sample_qpsk``, ``drift_half_sample_qam16``,
       ``drift_plus60_qam64``
   * - R5-3
     - A cut that starts at ``n_t`` drops the pulse's tail ahead of the main path,
       which holds -3 dB of it at half a sample.
     - high
     - The cut and the FFT windows start ``M_P = 6`` lags ahead of ``n_t``, the capture
       starts at ``-W_P - M_P``, and the supported span is ``L_CIR - 2 M_P = 52`` lags.
       A path past the cut raises the delay-spread warning.
     - ``spread_past_span``, ``spread_inside_cut``, ``precursor_edge``
   * - R5-4
     - At 60 ppm a block's band edge turns by up to -13.5 dB of the channel against the
       CEF's estimate. The model decoded 40 blocks of ``drift_plus60_qam64``'s
       predecessor with 11,371 bit errors in 215,040 (small build). A per-bin
       decision-directed update lags, and one learned from scratch starts too late,
       because the weights of a block can only use decisions eight blocks old.
     - high
     - The band-edge tracker predicts the edge from the pulse and one phase per chain,
       refined from the remodulated decisions (``units/tracker.rst``). The model then
       made 465 bit errors, in blocks with a chain within 0.15 sample of half a sample
       (R5-8 removed most of those).
     - ``drift_plus60_qam64``, ``drift_minus60_qam64``, ``selftest_drift`` on the model;
       in the RTL only the band-edge factor is built, with its unit test (``dv/unit/track``)
   * - R5-5
     - Large build at 60 ppm: the two CEF copies are sampled 0.077 sample apart, so
       streams 0 and 1 leak into streams 2 and 3 through the copy difference. The model
       gave -22 to -24 dB EVM from block 0 on.
     - high
     - Both copies are moved to the CEF centre's phase before they are combined
       (``units/chan_est.rst``), which gave -29 to -34 dB.
     - ``drift_plus60_qam64``, ``drift_minus60_qam64`` (large build)
   * - R5-6
     - ``half_sample_sco_qam64`` (large): record ``N_T`` -1 against the model's 0,
       because near half a sample the tap before the main tap lies at about the
       precursor ratio.
     - medium
     - Lag -1 is never flagged, as the margin keeps it in the cut anyway.
     - ``half_sample_sco_qam64``, ``drift_half_sample_qam16``
   * - R5-7
     - A block with a residual delay near zero carries almost no information on the
       chain's phase, and a normalized step amplified its noise: the model's phase
       jumped by 0.17 sample in block 31 of ``drift_qam16_9mhz``'s predecessor, and
       block 39 failed.
     - medium
     - The step's denominator adds the power of the remodulated model, which damps
       such blocks.
     - ``drift_qam16_9mhz``, ``selftest_drift``
   * - R5-8
     - The tracker's starting phase came from the held interpolator phase, which the
       fractional-timing estimate left 0.01 to 0.05 sample off at +-60 ppm. Blocks 0 to
       7 precede the first update, and near half a sample the model decoded them with
       bit errors at 16-QAM (127 in ``drift_slip_block_qam16``, small build) and 64-QAM.
     - high
     - The starting phase is corrected for the regression's pull towards the sample
       and for the SCO, with three constants fitted on a noiseless channel
       (``dv/model/start_phase.py``, at most 0.007 sample left).
     - ``drift_slip_block_qam16``, ``drift_qam16_9mhz``, ``selftest_drift``
   * - R5-9
     - The smallest tracker is the starting phase alone, without the decision update.
       With the large-CEF copy alignment the model then left 85 bit errors outside the
       floor blocks in ``drift_minus60_qam64`` and 30 in ``drift_slip_block_qam16``
       (large build), where the tracker leaves 1 and 0. The small build made none either
       way.
     - medium
     - The decision update stays in the specification. The per-block band-edge weights
       from the starting phase were built first, because they take the untracked 71,784
       and 15,044 bit errors to those figures (``units/tracker.rst``). The decision update
       is now built too, from every second block (``agc_fw_track_update`` and the
       equalizer's tracker bins).
     - ``dv/model/drift_floor.py --cases``; ``track`` and ``eq_demap`` unit tests
   * - R5-10
     - Per-block weights in the one W memory: block ``b`` reads word ``w`` 88 + ``w``
       cycles after its issue, and block ``b - 1`` read it up to 24 + ``w`` cycles after
       that issue, so weights written outside that window overwrite a word still needed.
     - high
     - Lanes 1 and 6 get a memory of their own, written 52 + ``w`` (small) or 83 + ``w``
       (large) cycles after the issue. Block 0 reads ``H_0`` of the two lanes four cycles
       after its CIR beat at the earliest.
     - ``track`` unit test (cycle of every word); ``a_start_spacing`` and
       ``a_frame_after_block`` in ``agc_fw_track_edge_chk``
   * - R5-11
     - Sharing the frame's weight cells with the band edge: the small build's cells run
       in step with the CIR engines while block 0 may already be issued, and the large
       build's cells would be busy 52 of every 64 cycles, so the next frame's weights
       and its first LLR would wait.
     - high
     - Two cells of the tracker's own, one per lane. Lanes outside the band edge get a
       factor of exactly one and match the frame's weights bit for bit.
     - ``track`` unit test (lanes outside the band edge against ``agc_fw_weights``)
   * - R5-12
     - A new frame can start while the last block of the frame before is still in the
       tracker's cells, which would give its last words the new frame's noise.
     - medium
     - The cells take the noise of a pass when its word 0 enters them.
     - ``track`` unit test (frame 2 starts 66 cycles after the last issue); a unit that
       read the frame's noise directly failed 73 lanes per build
   * - R5-13
     - The starting phase needs the held Farrow phase and the residual delay at ``T``,
       which exist only inside the front end (``agc_derot_resamp``, ``agc_frame_seq``)
       and reach the back end neither in the descriptor nor on the estimation stream.
     - high
     - The front end passes two levels, ``est_hold_phase`` (the resampler's held
       ``mu``) and ``est_hold_drift``, and the block buffer writer takes both into the
       frame table with the frame's first data beat. The descriptor is unchanged.
     - ``weights`` unit test (other beats carry random levels); the drift cases in both
       builds
   * - R5-14
     - Lanes 1 and 6 of every block are read from a band-edge W memory that the next
       block's pass rewrites while the apply array still reads the block before. A late
       or early write gives a block another block's weights, and a write and a read of
       one word in one cycle read an undefined word.
     - high
     - Word ``w`` is written ``67 + w`` (small) or ``86 + w`` (large) cycles after the
       issue and read ``88 + w`` cycles after it, and the block before reads it by
       ``24 + w`` cycles after this issue. Every issue starts a pass, so the frame's W
       memory keeps only the other six lanes.
     - ``a_edge_written``, ``a_edge_collision`` and ``a_edge_after_issue`` in
       ``agc_fft_weights_chk``; ``weights`` unit test; every top-level case
   * - R5-15
     - The starting phase leaves ``agc_fw_track_start`` two cycles after the frame
       start, and the small build may issue block 0 one cycle after the frame start, so
       a phase taken with the issue would be the last frame's.
     - high
     - The band-edge unit takes the phase with ``phase_valid`` and reads it when a
       block's pass starts, 24 cycles (small build) or 12 cycles (large build) after the
       issue. The decision update gives it 11 cycles after every issue.
     - ``track`` unit test (phase two cycles after the frame start, block 0 one cycle
       after it in the small build)
   * - R5-16
     - The next frame's CIR beats rewrite the band-edge unit's ``H_0`` memory while the
       last block of the frame before may still read it.
     - medium
     - The next frame's feed starts at least 66 cycles after the last issue, so its beat
       ``w`` is written at least ``92 + w`` cycles after that issue, and the last pass
       reads it ``29 + w`` cycles after it.
     - ``track`` unit test (frame 2 starts 66 cycles after the last issue);
       ``a_frame_after_block`` in ``agc_fw_track_edge_chk``
   * - R5-17
     - A frame whose CIR burst arrives before its first data beat would start before the
       writer has taken its held phase.
     - low
     - The sequencer then takes the levels as they are, which hold the frame's values
       because its CEF has passed.
     - ``weights`` unit test, frame 5, whose CIR burst comes 50 beats before its first
       data beat. The testbench compares the held phase and residual delay of every
       frame start with the frame's own values.
   * - R5-18
     - The factor scales ``H_0`` by up to 16 near the folded null, so the channel
       estimate's own error in the weak bins near Nyquist reaches the band-edge weights.
     - medium
     - Open. In ``drift_half_sample_qpsk`` and ``drift_half_sample_qam16`` (small build)
       the RTL's CIR differs from the model's by -40 dB of the channel, which is -19 to
       -23 dB of the bins within 11 of Nyquist. The band-edge weights then differ from
       the model's by -20 to -25 dB, and the record SNR falls 0.3 to 1 dB below its bound
       with no bit error (``dv/tests/known_issues.txt``).
     - ``drift_half_sample_qpsk``, ``drift_half_sample_qam16``
   * - R5-19
     - A case rendered with the full-band pulse (``sco_qam16_9mhz``) meets a tracker
       whose fold ratio is the raised cosine's. The factor then turns bins that hold no
       folded part, and the model alone made 527 bit errors in the small build.
     - high
     - The fold ratio belongs to the radio's pulse, so the 52 entries are a register
       table (FOLD and FOLD_ACT in ``interface.rst``) with the raised cosine as its reset
       value, copied with the configuration set and taken by the band-edge unit as a
       frame's first block enters it. A full-band radio loads all zeros, which gives
       ``q = 1``. The case writer writes that table for cases whose frames all have the
       full-band pulse, and the model uses the table written.
     - ``regs`` unit test (reset values, write and read back, byte strobes, copy on
       APPLY and on RUN rising, the ``fold_table`` output every cycle);
       ``sco_qam16_9mhz`` (small build) with the zero table; ``drift_qam16_9mhz`` and
       ``drift_plus60_qam64`` with the reset table
   * - R5-20
     - The reference chain misses one L-STF report and the estimator passes the next
       period's test with no coarse angle to wait for, so it never sends the boundary
       report. The sequencer has seen the passed test and stays in LSTF until an
       unrelated abort. The probe ``dv/formal/open/lstf_wait.sby`` reaches this on the
       estimator alone.
     - high
     - A watchdog on the estimation stream ends LSTF with NO_BOUNDARY one cycle after the
       beat at ``s + (R_L + R_X) N_L + 512``, whatever the tests and reports
       (``units/frame_seq.rst``). The margin lies past every boundary report of a working
       detector and estimator.
     - ``fs_progress`` (the bound with every input free, planted fault G10);
       ``a_lstf_deadline`` in ``agc_frame_seq_progress_chk``; ``unit-front_end`` and the
       L-STF cases of ``make test`` with records unchanged
   * - R5-21
     - ``slip_grid_boundary``, large build, with the raised-cosine pulse: chain 3's
       detector verifies frame 1 on its -8 dB precursor at lag -6, one beat before the
       other chains, and becomes the reference. The boundary, ``T`` and the CEF then lie
       6 samples ahead of the main path. The model took boundary 30988 against the
       transmitted 30994 with ``n_t = 0``, so the case writer found no frame there and the
       case stopped before the RTL ran. With the precursor on chain 0 alone the RTL ended
       the frame with NO_CEF.
     - high
     - The boundary moves to the latest member lock 2 to ``W_P`` samples after the
       reference report (``units/frame_seq.rst``). ``T``, the alignment and BOUNDARY_IDX
       follow it, while the STF captures and the stage-1 pick keep the reference report.
       The model follows the same rule and takes each chain's STF peaks at its own lock.
     - ``slip_grid_boundary`` and ``precursor_lock_chain0`` (precursor on chain 0 alone)
       in both builds; ``a_main_path`` in ``agc_frame_seq_main_chk``
   * - R5-22
     - Loss measurement at 64-QAM, +-60 ppm, both builds: the model as specified levels
       off at 4e-4 (small) and 2.7e-4 (large) at 40 dB, above the target BER of
       1.96e-4, so the loss cannot be measured. The known-channel bound, with each
       block's true folded channel and the true noise, levels off as well (4.4e-4 and
       2.3e-4), because near half a sample the folded band-edge bins pass through their
       null within one block, which one linear equalizer per block cannot follow. Of the
       estimates only the chain phase adds much (41 % and 143 % more bit errors).
     - high
     - The band-edge weights take the predicted change within the block as noise of the
       chain (drift noise, ``units/tracker.rst``), in the specification, the model and
       the RTL of both builds. In the model it brings the bound to 1.7e-4 and 1.0e-4 and
       the model to 3.4e-4 and 1.9e-4 at 40 dB, so the small build's model still levels
       off above the target. The measurement's channel is unchanged, and that miss is a
       known issue.
     - The bound and ladder steps of ``make measure`` (``dv/model/agc_bound.py``,
       ``dv/model/agc_loss.py``), figures in the test plan
   * - R5-23
     - The channel estimator's descriptor queue has four places and no backpressure. It
       holds a good frame's descriptor from the CEF start until the last beat of its
       burst, which in the large build comes after the capture, the copy alignment and the
       read-out. Once that frame's data field has been preempted, aborted frames can follow
       each other and send a descriptor each, and a fifth descriptor would have been lost
       with its record and TLAST. No job bounded how soon the detectors can start frames,
       so the room rule rested on simulation.
     - medium
     - The sequencer starts a frame only while ``ce_slot_free`` is high, which the
       estimator drives from its queue count and the descriptor of the same cycle
       (``units/chan_est.rst``). A detection that finds no place is a missed start with
       ``ev_missed_det``, as one without a record slot is.
     - ``chan_est_pace`` (room proved from the start rule, planted fault W3);
       ``fs_progress`` (the start rule, planted fault G12); ``missed_queue`` in
       ``unit-front_end``; ``a_queue_room`` in ``agc_chan_est_chk``
   * - R5-24
     - Software copies a new fold-ratio table while a frame is in its STF. The frame
       took its configuration set at its start, but the band-edge unit takes the active
       table only as the frame's block 0 enters it, and in the large build the copy
       alignment reads the active table during the CEF. The frame then runs with a
       table it did not start with, or with two, and the next frame's pulse decides its
       band edge.
     - high
     - The register block snapshots the table at every frame start with the set
       (``agc_fold_queue``, Configuration sets in ``interface.rst``). The alignment reads
       the snapshot of the frame in the front end, and the band-edge unit that of the
       frame whose blocks it serves, from a queue of eight released with the frame's
       terminator.
     - ``fold_copy_fields_qam16`` (a copy in every field, both builds; with the
       snapshot taken out on a copy of the tree, the five frames whose copy precedes
       their block 0 make 523 bit errors in the small build and 1,864 in the large
       build, in blocks that the model decodes without error); ``regs`` unit test;
       ``agc_fold_queue_chk`` and ``agc_fold_order_chk``
   * - R5-25
     - Default configuration with ``N_B`` 38, QPSK, the LLR sink stalled from the
       start, eleven clean frames 400 to 800 chips apart. The first frame has 36 blocks
       admitted, keeps its last two in the block buffer and waits at the head of the
       back end for output room. Seven more frames start on the record slots, and each
       sends its CIR burst behind it. The back end's descriptor queue had four places,
       so the fifth burst was refused. The large build then delivered 4 records and 4
       TLAST frames per stream for 8 started frames. With room for every burst, the
       third frame with a tap slot started two CIR feeds after the first frame's last
       issue and took that frame's parity in the decision update while its last blocks
       still waited for their updates (``a_parity_free``).
     - high
     - The descriptor queue has one place per frame table entry, eight, and the record
       slots bound the table (``units/fft_weights.rst``). The queue leaves out the record
       fields that the equalizer fills, which are zero until then, so the eight places
       stay in flops. The frame sequencer of the back end starts a frame only when the
       decision update holds no block of the frame two before it (``start_free``).
     - ``desc_queue_stall`` (both builds); ``fw_desc_room`` (room proved from the record
       slots, planted faults U1 to U3); ``fw_progress`` (start rule, planted fault P5);
       the queue run of the ``weights`` unit test; ``a_desc_fifo`` and ``a_desc_table``
       in ``agc_fft_weights_chk``, ``a_parity_free`` in ``agc_fw_track_update_chk``
   * - R5-26
     - Chains whose main tones lock on different samples, both builds. With every
       chain's path 10.5 samples late, a frame whose chains split between the two
       neighbours (MAIN_TONE 0 and 1 with FRAC_TIMING +0.50 and -0.50, the same timing)
       ended with NO_CEF, as did every frame with one chain's path 0.8 to 3 samples after
       the others or 1 to 3 samples before them. The resampler aligns every chain to the
       main path by whole samples and applies only the chain's own fraction, which is
       measured from its own lock, so such a chain's path lies whole lags off lag 0 of
       its CIR. The CEF power check compared ``P_ss(0)`` with a floor taken from the STF
       power at the chain's own lock.
     - high
     - The channel estimator takes each chain's own lag ``MAIN_TONE - d`` from the
       descriptor. Its main tap is the stronger of lag 0 and the own lag, for the CEF
       check, the precursor flags and the delay-spread floor, and ``n_t`` lies at or
       before every chain's own lag, so every path keeps the margin in the cut and the
       FFT window (``units/chan_est.rst``). The resampler, the record fields and the
       sequencer keep their rules, now stated in their notes. The model follows.
     - ``chain_lock_split_half``, ``chain_offset_late``, ``chain_offset_early`` in both
       builds; five frames of ``unit-chan_est`` with a chain's path alone at lags 1, -3,
       -1, -20 and past the window; ``a_timing_in_window`` in ``agc_chan_est_chk``
   * - R5-27
     - 16-QAM, 24 dB per chain, one path, the signal 6.5 dB below ``P_target`` (inside
       the gain hold): the noise variance on the CIR stream reads 0 to 24 in both
       builds against about 65 (UQ18.6), and the large build's records carry
       ``GI_ERROR`` from 3.8 to 6.5 dB below the target. The noise sum squared the taps
       after rounding to the tap LSB, and a tap's noise power is ``sigma^2 / 16`` tap
       LSB squared at ``N_C = 128`` and half that in the large capture, so most noise
       lags rounded to zero. At higher levels the rounding added 1/6 LSB squared to
       every tap instead. The MMSE regularization, block 0's noise scale and the
       ``GI_ERROR`` prediction all take this variance.
     - high
     - The noise sum keeps six sum bits below the tap LSB, each part taken at 2^-7 tap
       LSB with a centred error (``units/chan_est.rst``, Noise variance). The statistics
       block forms the extra terms beside the tap powers, so the squares are shared.
       The model already forms the variance from the unrounded CIR. The RTL's variance
       lies 0.2 to 0.5 LSB squared above the model's, which is the noise that the
       derotator's and the resampler's rounding to the ADC LSB add to the data, and
       which the model's unrounded samples lack.
     - ``chan_est`` unit test (every expected ``nvar`` within 0.1 dB of the variance
       from the unrounded sums, two frames with 0.5 and 0.7 LSB rms of noise; the old
       rounding fails it at the first noisy frame); ``level_sweep_qam16`` in both
       builds (``GI_ERROR`` clear on every frame, its noise-variance window a known
       issue)
   * - R5-28
     - Every chain's ``tvalid`` high before, during and after a reset of 3 cycles, and
       CNT 14 read in the first cycle after reset: DROPPED_CYCLE reads 1, where a reset
       must leave it at 0. ``all_valid`` includes ``tready``, which is still low in the
       last reset cycle, and the sequencer registered ``!all_valid`` at the edge that
       ends reset. The front-end checker asserted the same.
     - low
     - The front end passes ``cycle_dropped`` (``tready`` high and a chain not valid),
       and the sequencer pulses ``ev_dropped_cycle`` from it (``units/frame_seq.rst``).
       The front-end checker compares the event with ``tready`` and ``tvalid`` at the
       port (``a_dropped_cycle``).
     - ``dropped_cycle_after_reset`` (both builds); ``front_end`` unit test (reset of 3
       cycles with every ``tvalid`` high)
   * - R5-29
     - Default lengths, QPSK, ``R_L = 16``, one chain's samples zero for 80 beats from
       STF chip 1088: the dropout event ends the frame with INPUT while the fine step's
       CORDIC operation is in flight. ``fine_valid`` pulses after the clear and rewrites
       the fine CFO and SCO for a frame that has ended, and the estimator's checker
       fires. The CORDIC's kind pipe was reset by ``rst_n`` only, and every result was
       taken.
     - medium
     - A pipe beside the CORDIC marks the operations launched since the last clear, and
       only those give a coarse or fine result (``units/cfo_sco_est.rst``).
     - ``dropout_fine_in_flight`` (both builds); ``dropout_fine`` in the ``front_end``
       unit test (clear 3 cycles after the fine launch)
   * - R5-30
     - Configuration written and RUN set, then ``rst_n`` low for exactly one cycle with a
       frame in its preamble: ``a_active_on_apply`` fires, and in the large build the
       held-lock property of ``agc_detector_chk``. With the reset in the L-STF, STF or
       CEF, ``a_output_latency`` of the resampler checker and ``a_hold`` of the channel
       estimator's descriptor queue fire as well. ``disable iff`` reads the current
       ``rst_n``, which such a reset has released at the edge that samples it low, and
       ``$past`` and ``$stable`` reach back to the state before the reset.
     - low
     - Every checker is also disabled at the edge after which ``rst_n`` was sampled low,
       and every property that looks back asks for ``rst_n`` high at each edge it looks
       back to (checker rules in ``verification.rst``). The formal property modules use
       no sampled-value function, and those with a reset take ``rst_n`` as a free
       input, so their proofs cover a reset of one cycle.
     - ``reset_one_cycle`` (both builds)
   * - R5-31
     - Large build, ``N_B`` 1 or 2, a dropped input cycle or RUN cleared anywhere in the
       last block: ``a_blocks_left`` stops the run, although the frame ends with its
       record and terminator. The property bounded BLOCKS to 64 cycles after its exit
       rule, but BLOCKS also waits for the CIR feed, which runs 128 cycles in the large
       build. ``fw_progress`` proved the bound with one CIR round only.
     - low
     - The checker's bound is 64 cycles for each CIR round of the unit (``FEED_ROUNDS``).
       The proof takes the rounds as a parameter, and ``fw_progress_large`` proves the
       bound of 128 with two (``dv/formal/notes.rst``).
     - ``abort_last_block`` (both builds); ``fw_progress_large`` (planted fault P5)
   * - R5-32
     - The supply check of a unit with blocks caught the error of the grid check and
       only printed it, and the report script read neither that line nor the log. On a
       copy of the tree whose grid in ``agc_fw_cir`` missed the VDD pins of one CIR
       engine, the check failed on VDD in the log, and the unit was still routed,
       proved equal and closed, because it skips the IR drop analysis. In a unit with
       that analysis (``agc_fw_weights``) the same kind of fault surfaced only in the
       final report, after routing.
     - high
     - A failed or unrunnable check of either net stops the grid step, and the result
       of each net is written to ``2_4_supply.txt``. ``make pnr-unit`` lists the blocks
       of a unit in ``blocks.txt``, and for such a unit the report script requires a
       pass on both nets (``supply`` column) before the unit is closed.
     - ``make pnr-unit UNIT=agc_fw_cir`` and ``UNIT=agc_fw_weights``: supply ``pass``
       and closed on this tree. On the copy with the missed pins the grid step of
       ``agc_fw_cir`` fails on VDD and the row reads ``fail (VDD)``, and with no grid
       over the weight cells ``agc_fw_weights`` fails on VDD and VSS. make fails in
       both
   * - R5-33
     - ``preempt_cef_lead_counter`` (small build): a preamble right after a CEF cut at
       144 chips. The metric of its first L-STF period pairs it with the old CEF and
       gives chain 0's counter two samples after the new main path one hit more than
       those beside it, so that counter reached ``K_P`` first, and the candidate taken
       among its own sample and the two beside it missed the main path. The new frame
       locked two samples late and ended with STREAM_COUNT. With 60 seeds and the cut
       at 72, 96, 120, 144 and 171 chips, 28 of the 60 frames after the cut at 144 were
       lost so in the small build, and with the cut at 144, 24 of 60 in the large build.
       The model took its candidates as verifications over ``K_P`` periods and followed
       the same lock.
     - high
     - The candidate is the sample with the largest ``M`` in a window around ``n`` that
       reaches two samples before it, in every state (widened under R5-34 to ``n - 3``
       to ``n + 2``, ``units/detector.rst``). The model takes its candidates by
       that rule and starts the new frame on them, and a hit at a counter of the main
       path in the period before the new L-STF lets the expected start come a period
       early (``verification.rst``).
     - ``preempt_cef_lead_counter`` (both builds); the detector unit test's case with
       an extra hit two samples after the peak. After the change all 300 frames of the
       small build's sweep and the 60 of the large build's are received exactly.
   * - R5-34
     - ``preempt_frac_early``: a data cut 808 chips after the data start and a preamble
       at the next sample, with chain 0's path 0.367 sample before a sample. A frame
       started by preemption locks one sample before its main path when the reference
       path lies 0.35 to 0.4 sample before a sample. The counters of such a peak run
       from two samples before the main path to two after it. When the earliest of them
       reached ``K_P`` first, the window of ``n - 2`` to ``n + 1`` missed the main path
       and the candidate fell on the sample before it. In a sweep of 40 seeds, cut
       points and fractional delays, the case writer accepted 17, and 12 of those frames
       locked a sample early in the small build and 10 in the large build.
     - high
     - The candidate window is ``n - 3`` to ``n + 2`` (``units/detector.rst``), and the
       model takes its candidates and early periods by the same window.
     - ``preempt_frac_early`` (both builds); the detector unit test. After the change
       all 17 frames of the sweep are received exactly in both builds.
