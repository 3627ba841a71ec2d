Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it and who read only the requirements and the plan. They worked concrete
cases through it and reported the faults they could show. A second review
of the plan added six more cases. The table keeps every finding, its
severity, the fix now in the design (or the reason for none) and the test or
run that covers it. Top-level tests are pytest nodes under ``dv/tests``, and
unit tests are named by their folder under ``dv/tests/unit`` and their
cocotb test.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - Full load at N = 2048, CP = 128, W = 16. When the prefix passed
       through the derotator at one sample per clock, the backlog left by
       acquisition never shrank and every data symbol missed the latency
       bound by about 150 clocks.
     - serious
     - The frame scheduler reads only the N useful samples of each symbol.
       hm_nco keeps the phase continuous over the skipped prefix from the
       time index of each frame, and the FFT drains each frame without
       waiting for the next.
     - ``top/test_latency.py`` measures every data symbol against the bound
       at full load at N = 512 and CP = 64.
       ``top/test_tracking.py::test_fullcount_latency_2048`` does it at
       N = 2048, CP = 128, W = 16 and S = 30 in ``make test-full``: the
       first data symbol after acquisition is the worst at 17,255 clocks
       against 18,008, and the backlog shrinks by 512 clocks a symbol to
       10,029. ``top/test_latency.py::test_fullcount_smallest_prefix_latency``
       repeats it at every N with CP = N/16 on the widest band: N = 512 to
       2048 hold the bound. N = 128 and 256 missed it on the first
       symbols until the acquisition path was shortened, and N = 128 now
       holds it in ``make test`` (``test_smallest_prefix_latency_128``)
   * - R2
     - Back-to-back bursts from N = 2048 to N = 128 at full load. The old
       burst's last frame holds the FFT output for 8,192 clocks and about 200
       symbols of the new burst miss the latency bound.
     - serious
     - The FFT emits one bin per clock, so this is a physical limit. The
       specification states the minimum gap after a burst with a larger
       frame for which the latency target holds.
     - ``top/test_reconfig.py::test_r2_minimum_gap`` at G_min of the
       Latency section, from N = 2048 to N = 128 with CP = 32 and to
       N = 512 with CP = 32: every data symbol within the bound. From
       N = 2048 to N = 128 with CP = 8, after 16 and after one old data
       symbol, every data symbol is within the bound since the acquisition
       path was shortened (it missed by up to 39 clocks before).
       ``test_r2_short_gap`` at 2,224,
       1,032, 1,000 and 0 clocks to N = 128 and at 0 to N = 512: every
       record that leaves is correct and leaves once, and from 2N + 1
       vectors on the burst is received
   * - R3
     - A new burst cuts in just after a symbol boundary of a full-load
       2048-point burst. The old burst ran one more frame made of the new
       burst's samples and delayed the new burst's CES1 past its deadline.
     - serious
     - The old burst ends at its last symbol boundary before the new burst's
       start. Its later frames are discarded wherever they are, which frees
       its channel-estimate bank at once. The abort record names the last
       valid symbol.
     - ``unit/ctrl`` ``test_preemption`` (cut point from the rule);
       ``unit/chest`` ``banks_and_cuts``; ``unit/eq`` ``cut_and_abort``,
       ``cut_after_frame_3``; ``top/test_reconfig.py::test_r3_preempt_after_boundary``
       (full load, N = 2048, cut 4 vectors after a symbol boundary). Other
       phases of the symbol are cut at random in the target-4 run.
       ``top/test_block_replay.py::test_preempted_block_burst`` cuts a stored
       burst in its live pass while an older burst replays
   * - R4
     - Block burst with the replay store exactly full, then a commit to a
       set with another geometry. No free slot ever fits a replay frame and
       14 symbols never leave.
     - serious
     - A set that differs in N, CP, R or the antenna mask is not activated
       while a replay is pending, and the validator's slot check guarantees
       a replay slot in every symbol period.
     - ``unit/replay`` ``exact_fill`` (store exactly full, fallback when
       over); ``top/test_block_replay.py::test_r4_full_store_then_geometry``
       (that sequence at N = 512, two antennas, S = 14, then four-antenna
       128-point bursts, ``make test``: the commit waited 17,886 clocks,
       all 16 replay frames were taken, the set applied in the clock in
       which ``replay_pending_o`` fell, and all 14 records left once and
       bit-exact with no replay timeout), ``test_store_exact_fill``,
       ``test_store_one_over`` and ``test_live_burst_during_replay`` (a
       successive burst of the same set arriving during a replay, worst
       symbol 905 clocks against 2(N + CP)R + 600 = 3,160);
       ``test_live_ahead_of_replay_128`` and
       ``test_fullcount_live_ahead_of_replay_2048`` do it behind a replay
       that fills the store, at N = 128 with four antennas at R = 8 and at
       N = 2048 with two antennas
   * - R5
     - Replay at one antenna and N = 128. Replay frames overtake the
       natural-order readout of the symbol buffer and LLRs are silently
       corrupted.
     - serious
     - Every frame, live or replay, starts only with a credit from hm_eq's
       symbol buffer, so output backpressure reaches the input ring.
     - ``unit/eq`` ``hold_off`` (credits under output hold-off);
       ``top/test_top.py::test_output_backpressure``;
       ``top/test_block_replay.py::test_r5_replay_backpressure`` (one antenna,
       N = 128, S = 100, output held 3,000 of every 8,000 clocks, ``make
       test``: all 102
       replay frames taken, at least 129 clocks apart, the output held
       8,982 clocks with valid high, and all 100 records bit-exact, in order
       and none lost or cut). ``test_fullcount_r5_replay_backpressure`` in
       ``make test-full`` repeats it with no, random and bursty
       backpressure, every record bit-exact each time
   * - R6
     - A commit that changes only the modulation becomes active during a
       burst's second training copy. The detector restarted its sums and the
       burst vanished without a record or a count.
     - serious
     - Activation waits while a candidate exists or the detector is armed.
       The detector keeps its delay line and restarts its sums only when N,
       R, the antenna mask or a detection field changes.
     - ``unit/ctrl`` ``test_activation_rules``, ``test_random_traffic``;
       ``top/test_top.py::test_commit_one_cycle_before_burst``;
       ``top/test_reconfig.py::test_target4_reconfiguration`` (commits at
       random cycles, every record under its burst's tag) and
       ``test_corner_cases`` (a commit one cycle before a candidate)
   * - R7
     - rst_n alone inside a 400-beat record. No tlast follows and the
       decoder reads the next record as part of the cut one.
     - serious
     - The header beat is marked by tuser. A decoder that sees a header
       before tlast discards the cut record. Burst ids restart at 0.
     - ``top/test_top.py::test_rst_n_mid_traffic``; ``unit/demap``
       reset in mid-record. The reconfiguration tests check that their
       decoder never sees a cut record or a beat outside a record
   * - R8
     - Two percent residual offset at N = 128 and 30 dB. The rotation
       between the two channel-estimation symbols entered the noise variance,
       which came out 11 dB too large.
     - serious
     - hm_chest estimates and removes the common rotation between CES1 and
       CES2 before averaging and differencing, and corrects the variance for
       the lost degree of freedom.
     - ``unit/chest`` ``noise_accuracy`` (every antenna within 0.25 dB at
       30 dB and 10 dB with a 0.157 rad rotation);
       ``top/test_tracking_loop.py::test_combined_snr`` (N = 128, 30 dB, 2%
       drift, unequal antenna gains: header SNR 0.32 dB above the float
       model's ideal MRC SNR at the pilots, bound 0.5 dB)
   * - R9
     - M = 2 over 60 symbols. Updates landing two or three symbols late made
       estimation periods M + 2 symbols long.
     - serious
     - Each descriptor carries the frequency word its frame was derotated
       with, so every common-phase difference is referred to its own word
       and periods run back to back.
     - ``unit/track`` ``period_two`` (M = 2, 60 symbols, 2% residual, no
       noise: 30 updates, each at symbol d + 3, residual below 2e-4 of a
       subcarrier at the end); ``top/test_tracking_loop.py::test_update_period``
       (the same case at the top level: 30 updates, every one equal to the
       model's, settled after 3 periods as the float model) and the update
       monitor of every tracking test
   * - R10
     - Two clustered pilot pairs at N = 256. The per-symbol slope error
       gave 0.5 rad of ramp error at the band edge.
     - serious
     - The validator requires the pilot pairs to span at least half of the
       occupied band. Slope tracking smooths the slope over symbols.
     - ``unit/ctrl`` ``test_validator_rules`` (clustered map rejected);
       ``top/test_top.py::test_commit_validation``; ``unit/track``
       ``slope_and_smoothing`` (no drift at 25 dB: the filtered slope's rms
       is below half the measured one);
       ``top/test_tracking_loop.py::test_pilot_span_ramp`` (two pairs at
       the minimum span: the ramp costs 0.65 dB of band-edge EVM against
       0.2 dB, in RTL and float64 alike, a known failure)
   * - R11
     - A coarse start 20 samples late at N = 512 misses every symmetry centre
       of the window.
     - minor
     - The detector takes its coarse start from the correlator peak and must
       land within the window in 99.9% of bursts at target 1's conditions.
     - ``unit/detect`` coarse-start histogram over 1,000 bursts for every W;
       ``top/test_top.py::test_target1_acquisition``, which logs each
       coarse-start error against the window

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - An antenna that dies in mid-burst rejoins when idle, still dead, and
       the join then waits for it forever, so no later burst is detected.
     - serious
     - Stall detection and zero substitution run at all times. A stalled
       antenna rejoins only when the receiver is idle and its samples flow
       again, and every antenna FIFO is flushed at the rejoin.
     - ``unit/ingress`` ``dead_antenna_later_bursts``,
       ``rejoin_after_burst``, ``rejoin_skewed_stream``;
       ``top/test_top.py::test_stalled_antenna``;
       ``top/test_reconfig.py::test_antenna_drop`` (a stall and clipping on
       each antenna, in mid-burst and between bursts, each drop followed by
       a burst that must combine the antenna again);
       ``test_timeouts`` (stall timeout inside and outside a burst)
   * - S2
     - Two symbol-buffer credits allow one frame per 9,281 clocks at
       N = 2048, CP = 128, while a symbol arrives every 8,704 clocks.
     - serious
     - hm_eq has three symbol-buffer slots and three credits, which allow a
       frame every 3N + 43 clocks. A fourth slot was added later for replay
       frames, and live frames still hold at most three credits.
     - ``unit/eq`` ``full_load_credits`` (one frame per 6,049 clocks
       against a symbol every 8,704 at N = 2048, CP = 128)
   * - S3
     - Over 1023 symbols at 20 ppm the windows drift 45 samples into the
       next symbol.
     - serious
     - Every window starts four samples inside the prefix, which absorbs
       the allowed timing error. hm_track orders a one-sample shift of the
       later windows whenever the tracked drift reaches three quarters of a
       sample, and the scheduler moves data frame d + 3 and every later
       frame of the burst. The FFT section derives the supported drift, at
       least 20 ppm either way at every geometry.
     - ``unit/track`` ``shift_orders`` (N = 2048, CP = 128, 20 ppm, 1023
       symbols: 44 orders, drift against the window within -0.12 and +0.88
       sample); ``unit/fft`` ``test_fft_sched.py`` (shifts both ways, under
       backpressure, dropped with their burst, reset);
       ``top/test_tracking_drift.py::test_window_drift_scaled`` (N = 128,
       1,023 symbols at 320 ppm: 44 shifts, window within one sample of
       the symbols, records bit-exact) and
       ``test_fullcount_window_drift_2048`` (N = 2048, 20 ppm, ``make
       test-full``: 44 shifts, window within 0.98 sample, 1,023 records
       bit-exact, no bit error)
   * - S4
     - A false candidate in mid-burst ended a good burst before acquisition
       could reject it.
     - serious
     - The current burst keeps running while a new candidate is acquired.
       It is cut only when the new burst locks.
     - ``unit/ctrl`` ``test_preemption``, ``test_sequencer_paths``;
       ``top/test_top.py::test_training_cut_by_new_burst``
   * - S5
     - Steady block-mode traffic keeps a replay pending, so a set with
       another geometry never activates.
     - serious
     - While an accepted set waits for a replay to drain, new bursts run in
       successive mode with the fallback flag.
     - ``top/test_block_replay.py::test_s5_commit_under_block_traffic``
       (N = 128, CP = 32, two antennas, S = 20, bursts 1,000 clocks apart,
       a commit to N = 256 in the third burst): bursts 0 to 2 were stored
       before the commit and burst 3, which started after it, ran in
       successive mode. In ``make test`` the set applied 23,648 clocks after
       the commit against 37,720 clocks from the bound of the Control unit
       section (Activation), and every symbol left once with no bit error
   * - S6
     - An asynchronous presetn edge just before a commit snapshot could
       capture a mixture of written and reset shadow values.
     - serious
     - presetn is synchronized on assertion as well as release, so the
       shadow registers clear on a clock edge. The pulse must last three
       clocks.
     - ``unit/ctrl`` ``test_apb_reset_alone``; ``unit/common`` reset
       synchronizer test; ``top/test_top.py::test_presetn_mid_traffic``. A
       pulse shorter than three clocks is not tested

Review of the architecture changes
----------------------------------

Three later changes were reviewed from the requirements and their changed
specification sections alone: a shorter acquisition path, a join that never
waits for a late antenna with drops kept per burst, and separate credit
limits for live and replay frames. The credit change held in every case
worked through it (a replay holding its two credits when a live CES1 is
admitted, the last live burst still holding credits, a preemption during a
replay, the output held off until live frames hold three credits, two replay
records read ahead of a live one, a drop that gives the live frames another
geometry, and N = 2048 with CP = 128). These cases are unit tests in
``unit/fft`` (``test_fft_sched.py``: ``replay_last_credit_ces1``,
``replay_credit_split``, ``replay_two_per_period``, ``replay_live_2048`` and
``replay_chest_early``) and ``unit/eq`` (``credit_contexts``). Rows C1 and C2
are limits of the credit change that its specification now states.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - T1
     - The realignment flush drains every lane and restarts all antennas on
       the samples accepted from one clock on. With antenna 1 accepted one
       clock ahead of antenna 0 and the restart clock between them, antenna
       1 loses sample i and antenna 0 keeps it, so every later vector pairs
       i + k with i + k + 1 and neither antenna is ever late again. A fixed
       skew of 5 to 7 clocks at R = 8 makes one antenna late after every
       flush, and the repeated flushes blind the detector on every antenna.
       A flush during an arriving training block removes 8 vectors from it
       and places every window of that burst 8 samples late.
     - serious
     - No flush. A late antenna is joined again on its own, while no burst
       is active, at a vector whose earliest joined head was accepted
       within one clock of its own head. Its stale heads are dropped.
       The joined antennas never lose a sample.
     - ``unit/ingress`` ``realign_leaves_healthy_untouched``,
       ``skewed_return_stays_late``, ``fixed_skew_at_slow_rate``
   * - T2
     - While a new candidate is pending, the earlier burst takes no new drops.
       At N = 2048, CP = 128 and full load, an antenna late 100 clocks after
       the candidate stays in the frames of the earlier burst that are
       requested before the candidate is dropped as a missing lock, about
       6,400 clocks later. Those records combine zeros at full weight and
       carry no antenna-drop flag.
     - serious
     - hm_ingress reports its late antennas (``ant_late_o``), and the burst
       admitted last takes them in every clock until its activity ends,
       whether or not a candidate is pending. Only clip drops wait.
     - ``unit/ingress`` ``drop_sets_follow_bursts``
   * - T3
     - The antenna-loss cut still tests the live drop flags. With mask 0x3,
       antenna 0 clip-dropped in a burst, a candidate that clears the clip
       drop, antenna 1 dropped while it is pending and the candidate then
       missing lock, the burst's own set holds both antennas while the live
       flags hold one. No cut fires and the next frame is requested with an
       empty antenna mask, a frame without beats or descriptor.
     - serious
     - The antenna-loss cut reads the streamed burst's own set. A set that
       covers its burst's mask gives the frames that the cut keeps only the
       late antennas to leave out, so they are always read.
     - ``unit/ingress`` ``drop_sets_follow_bursts``,
       ``covered_set_keeps_clipped_antenna``;
       ``top/test_reconfig.py::test_timeouts`` (antenna loss of a
       two-antenna burst)
   * - T4
     - At N = 128, CP = 8 and K = 96 the acquisition budget (A = 640 against
       A_max = 690) assumes the candidate 16 vectors after the training
       block. With the plateau length at its reset value of 32 (128
       vectors) the plateau is only about 102 vectors long by then, so the
       candidate comes 26 vectors (104 clocks) later and A is near 744
       clocks.
     - minor
     - The Latency section states the condition 4 ``det_plateau`` <=
       2N/3 + 17 and the growth of A by R clocks per vector of delay, and
       tells you to keep ``det_plateau`` at N/8 or below where the latency
       target applies. The budget itself is unchanged.
     - Not run. The top-level latency and R2 tests use ``det_plateau`` =
       max(N/16, 8), inside the condition
   * - T5
     - The acquisition timing table and the A column of the Latency section
       were presented as measured before any test had run them.
     - minor
     - The tables now hold the values measured after the RTL change.
     - ``unit/acq`` ``acquire_case`` (engine time equal to T_acq and the
       estimate 65 clocks after the last pair in every acquisition case),
       ``unit/fine`` ``test_mse_20db`` and ``test_random_pairs``, and
       ``top/test_latency.py``
   * - T6
     - Clipped samples of a late antenna are not reported, while the
       interface says that CNT_CLIPSi counts every clipped sample that
       arrives.
     - minor
     - The interface states which samples are counted.
     - Document change
   * - C1
     - An antenna dropped on the live side while a two-antenna burst
       replays at N = 128, CP = 8. The live CES1 has another antenna count
       and waits for the replay frame to leave the transform, up to
       F_r + D_r clocks (about 8,240 at N = 2048), not the N n_act clocks
       that the specification stated.
     - minor
     - Removed with row D4. The live frames keep the dropped antenna's
       lane, so the live CES1 has the replay frame's geometry and does
       not wait for it to leave the transform.
     - ``unit/fft`` ``replay_live_drop``: CES1 157 clocks after admission,
       before the replay frame left the transform, and no late data frame
       while a replay frame held a credit
   * - C2
     - Output taking one beat in two at N = 128, CP = 8, two antennas. A
       live record read behind one replay record has a credit round trip
       of 1,118 clocks against 2T = 1,088, so an on-time live frame can
       wait about 30 clocks for a credit that a replay frame holds.
     - minor
     - None. The guarantee is stated for an output that is always ready,
       and the FFT section (Credits) gives this case. The wait is inside
       the latency slack.
     - not run

Faults found in the built design
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - D1
     - A burst preempted by a newer one never showed cause 1 in LB_RESULT,
       because the last-burst registers followed admissions and the newer
       burst was admitted in the clock of the cut.
     - minor
     - The last-burst registers show the last burst to close. hm_ctrl keeps
       the statistics of every open burst until its final or abort record
       leaves.
     - ``unit/ctrl`` ``test_last_burst_after_preemption``
   * - D2
     - An acquisition error of one subcarrier left a fine estimate that had
       folded back and was flagged in range, so the burst was decoded with
       a frequency one subcarrier off.
     - serious
     - hm_chest checks the correlation of adjacent bins of the estimate
       against a quarter of their energy, and hm_ctrl cuts a failing burst
       with none valid and cause 6 before its first record. A rotation
       limit of CP/(2N) turn was tried first and dropped good bursts at
       CP = N/16.
     - ``unit/chest`` ``coherence_good_bursts``,
       ``coherence_folded_bursts``, ``coherence_threshold``; ``unit/ctrl``
       ``test_rotation_check``; ``top/test_status.py::test_coherence_check``
       (carrier steps of a whole subcarrier after the training block, which
       the check must cut, and of a few hundredths, which it must pass)
   * - D3
     - Three bursts preempting each other within one frame's flight through
       the FFT. hm_chest remembered only the last cut with none valid, so
       the first burst's late CES2 raised ``error_o`` and a late CES1 took a
       bank that nothing released.
     - serious
     - hm_chest remembers the last four such cuts per context, and
       CNT_CHEST_ERRORS counts any pulse of ``error_o`` that remains.
     - ``unit/chest`` ``cut_memory``
   * - D4
     - An antenna goes late or clips out in a burst at N = 128, CP = 8 with
       four antennas at full load. The frames requested after the drop
       leave the antenna out, so the next frame has three antennas and
       waits for the previous four-antenna frame to leave the transform.
       The data symbols after the drop leave up to 1,896 clocks after
       their last sample against the latency bound of 1,688.
     - serious
     - Every frame of a burst keeps the lanes of the slot's antenna mask
       (descriptor field ``ant_frame``), and a drop clears the antenna from
       ``ant_use`` only. hm_chest, hm_eq and the replay time table use
       ``ant_use``, and a stored burst keeps every lane. The geometry no
       longer changes within a burst, so no frame waits for the transform.
     - ``top/test_stall.py::test_late_antenna``: stall_two_late,
       stall_rejoin and stall_with_clip pass with every record equal to
       the model and a worst latency of 1,610 clocks against 1,688, and
       stall_block_replay checks a stored burst with a drop. In
       preempt_clip_not_inherited the preempting burst still reaches
       1,954 clocks, and the same stream without clipping gives the same
       figure, so that excess is listed as a separate known issue.
       ``unit/chest`` ``drop_between_symbols``, ``unit/fft``
       ``sched_just_in_time``, ``replay_live_drop`` and
       ``replay_chest_early``, ``unit/replay`` ``frames_and_drops``
   * - D5
     - A burst at N = 128, CP = 8 with four antennas at full load preempts
       another. When the new burst locks, the input ring is reading a data
       frame of the old burst beyond the cut, and the new CES1 waits for
       the rest of that frame and for the credit it holds. In
       preempt_clip_not_inherited the cut arrives 142 clocks into such a
       frame, the CES1 request is taken 371 clocks after the cut, and the
       new burst's data symbols leave up to 1,954 clocks after their last
       sample against the latency bound of 1,688.
     - serious
     - The input ring keeps the last cut and stops a live data frame
       beyond it that still has three vectors to read, unless its burst is
       stored for replay. The transform drops a frame whose beats stop
       short with a marker that follows its last beat through the stages,
       so none of its bins leave, and the marker returns the frame's live
       credit and counts it out of the frames in flight.
     - ``top/test_stall.py::test_late_antenna`` preempt_clip_not_inherited:
       CES1 taken 45 clocks after the cut, worst latency 1,628 clocks
       against 1,688, every record equal to the model;
       ``unit/fft`` ``transform_dropped_frames``
   * - D6
     - A block-mode burst at N = 128, CP = 21 and S = 3 is preempted inside
       data symbol 0 by another stored burst. The new burst locks after the
       old one's live pass has ended and its replay has taken CES1 and CES2.
       The cut with none valid dropped the replay entry, but hm_chest
       matched it only against live banks, so the replayed CES1 took a bank
       that nothing released. Every later replay then waited for that bank
       until the replay timeout closed it with none valid.
     - serious
     - A live cut with none valid covers both contexts in hm_chest. It
       frees a replay bank of its burst and is remembered for replayed CES
       frames that arrive later.
     - ``unit/chest`` ``live_cut_covers_replay``, and
       ``top/test_reconfig.py::test_target4_reconfiguration[2]`` with
       ``HM_FULL=1`` (seed 43)
