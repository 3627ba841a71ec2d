Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it and who read only the requirements and the plan. They worked concrete
cases through it and reported the faults they could show. A second review
of the plan added six more cases. The table keeps every finding, its
severity, the fix now in the design (or the reason for none) and the test or
run that covers it. Top-level tests are pytest nodes under ``dv/tests``, and
unit tests are named by their folder under ``dv/tests/unit`` and their
cocotb test. The last table gives the latest result of each covering test
and the make target that runs it.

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
     - ``top/test_latency.py::test_full_load_latency`` measures every data
       symbol against the bound at full load at N = 512 and CP = 64.
       ``test_smallest_prefix_latency_128`` and
       ``test_fullcount_smallest_prefix_latency`` do it with CP = N/16 on
       the widest band, at N = 128 and at every N.
       ``top/test_tracking.py::test_fullcount_latency_2048`` does it at
       N = 2048, CP = 128, W = 16 and S = 30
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
       N = 512 with CP = 32, and to N = 128 with CP = 8 after 16 and
       after one old data symbol: every data symbol within the bound.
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
     - ``unit/replay`` ``test_exact_fill`` (store exactly full, fallback when
       over); ``top/test_block_replay.py::test_r4_full_store_then_geometry``
       (that sequence at N = 512, two antennas, S = 14, then four-antenna
       128-point bursts), ``test_store_exact_fill``,
       ``test_store_one_over`` and ``test_live_burst_during_replay`` (a
       successive burst of the same set arriving during a replay);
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
       N = 128, S = 100, output held 3,000 of every 8,000 clocks: every
       record bit-exact, in order, none lost or cut).
       ``test_fullcount_r5_replay_backpressure`` repeats it with no, random
       and bursty backpressure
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
       ``reset_mid_record``. The reconfiguration tests check that their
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
       drift, unequal antenna gains: header SNR within 0.5 dB of the float
       model's ideal MRC SNR at the pilots)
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
       (the same case at the top level, every update against the model's)
       and the update monitor of every tracking test
   * - R10
     - Two clustered pilot pairs at N = 256. The per-symbol slope error
       gave 0.5 rad of ramp error at the band edge.
     - serious
     - The validator requires the pilot pairs to span at least half of the
       occupied band. Slope tracking smooths the slope over symbols and
       applies the fitted slope only while it stands out from the noise
       and a small constant bias of the channel estimate.
     - ``unit/ctrl`` ``test_validator_rules`` (clustered map rejected);
       ``top/test_top.py::test_commit_validation``; ``unit/track``
       ``slope_and_smoothing`` (no drift at 25 dB: the filtered slope's rms
       is below half the measured one);
       ``top/test_tracking_loop.py::test_pilot_span_ramp`` (two pairs at
       the minimum span: band-edge EVM with the ramp within 0.2 dB of the
       ramp undone)
   * - R11
     - A coarse start 20 samples late at N = 512 misses every symmetry centre
       of the window.
     - minor
     - The detector takes its coarse start from the correlator peak and must
       land within the window in 99.9% of bursts at target 1's conditions.
     - ``unit/detect`` ``coarse_start_error`` (coarse-start histogram over
       1,000 bursts for every W);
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
     - ``unit/eq`` ``full_load_credits`` (N = 2048, CP = 128, full load)
   * - S3
     - Over 1,023 symbols at 20 ppm the windows drift 45 samples into the
       next symbol.
     - serious
     - Every window starts four samples inside the prefix, which absorbs
       the allowed timing error. hm_track orders a one-sample shift of the
       later windows whenever the tracked drift reaches three quarters of a
       sample, and the scheduler moves data frame d + 3 and every later
       frame of the burst. The FFT section derives the supported drift, at
       least 20 ppm either way at every geometry.
     - ``unit/track`` ``shift_orders`` (N = 2048, CP = 128, 20 ppm, 1,023
       symbols); ``unit/fft`` ``test_fft_sched.py::test_sched_shift``
       (shifts both ways, under backpressure, dropped with their burst,
       reset); ``top/test_tracking_drift.py::test_window_drift_scaled``
       (N = 128, 255 symbols at 320 ppm), ``test_fullcount_window_drift_128``
       (the same over 1,023 symbols) and ``test_fullcount_window_drift_2048``
       (N = 2048, CP = 128, 20 ppm, 1,023 symbols), each with the window
       against the symbols and every record bit-exact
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
       a commit to N = 256 in the third burst: no burst stored after the
       commit, the set applied within the bound of the Control unit section
       (Activation)) and ``test_fullcount_s5_commit_under_block_traffic``
       with 16 bursts
   * - S6
     - An asynchronous presetn edge just before a commit snapshot could
       capture a mixture of written and reset shadow values.
     - serious
     - presetn is synchronized on assertion as well as release, so the
       shadow registers clear on a clock edge. The pulse must last three
       clocks.
     - ``unit/ctrl`` ``test_apb_reset_alone``; ``unit/common``
       ``test_reset_sync[1]`` (synchronized assertion); ``top/test_top.py::test_presetn_mid_traffic``. A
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
       covers its burst's mask gave the frames that the cut keeps only the
       late antennas to leave out, so they were always read. Row D22 removed
       that fallback once every frame kept its lanes, and the set is now
       passed on whole.
     - ``unit/ingress`` ``drop_sets_follow_bursts``,
       ``covered_set_passed_whole``;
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
     - ``unit/acq`` ``test_acquire`` (engine time equal to T_acq and the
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
     - Removed with row D9. Live frames have three credits of their own,
       and the round trip of 1,118 clocks is below 3T = 1,632.
     - ``unit/eq`` ``live_beside_replay``: no live credit wait at N = 128,
       CP = 8, two antennas and one beat in two

Review of the drop, ring, slot and bank changes
-----------------------------------------------

Four later changes were reviewed from the requirements and their changed
specification sections: the combining set of a frame taken at its last
sample, frames beyond a preemption cut stopped at the input ring for every
burst together with a cut for every input-ring overflow, one symbol-buffer
slot per credit with a readout order per context, and a channel-estimate
bank freed from a cut burst at the next CES1 together with the PLATEAU
rule. The RTL was read only to confirm the faults below.

These cases held: a late antenna at and inside a symbol boundary, a clip
crossing CLIP_LIMIT in a frame's last vector, back-to-back frames at the
transform, a preemption and a false candidate during a drop, a stall in a
stored live pass, a cut in a frame's last two vectors and one while the
next request is already taken, an overflow during a replay and one in the
clock of a preemption, a replay that holds both its credits when a live
CES1 is admitted, the output held off or taking one beat in two with both
contexts waiting, a replayed CES1 whose cut must stay in hm_chest's memory
until it arrives, and rst_n in the middle of each change.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - V1
     - N = 128, CP = 8, widest band, four antennas at full load,
       det_plateau = 25 and det_threshold = 0x8000, both legal. At that
       threshold the plateau of a clean burst starts when 0.55N pairs are
       coherent, not N/3, so it is 75 vectors long at the candidate vector
       against the 100 that the plateau length needs. The candidate comes
       25 vectors late, acquisition takes about 739 clocks against
       A_max = 678, and the first data symbols miss the latency bound by
       about 50 clocks. At the reset threshold and 7 dB SNR the delay is
       about 59 clocks against a margin of 39.
     - minor
     - Fixed as row D10. The PLATEAU rule now depends on det_threshold,
       and the Latency section states the 10 dB assumption.
     - the tests of row D10
   * - V2
     - N = 2048, CP = 128, S = 1,023 with the transmitter's sample clock
       20 ppm slow, so that about 44 window shifts later have landed at the
       end of the burst. burst_active falls at the unshifted end of the last
       symbol, and hm_ingress raises no drop after that, while the last
       frame reads 40 vectors more. An antenna that goes late in those
       vectors is combined as zeros at full weight in the last record, with
       no antenna-drop flag. For the same reason a preemption cut keeps a
       symbol whose shifted window reaches past the new burst's start.
     - minor
     - Not fixed yet. hm_ctrl should track symbol ends with the landed
       shift sum of the streamed burst, which hm_fft would report, so that
       burst_active falls after the last window and the cut search compares
       shifted ends.
     - none yet
   * - V3
     - N = 128, CP = 8, two antennas (mask 0x3), CLIP_LIMIT 0. Antenna 0 of
       burst b clips out in data symbol 3. Burst b + 1 starts inside b's
       data symbol 10, and antenna 1 stops after b + 1's candidate but
       before it locks. The antenna-loss cut then keeps every symbol that
       had arrived, symbols 10 and 11 included, and because the stream
       record is cut only once, b + 1's lock brings no preemption cut.
       Those two records are built from b + 1's training block and leave
       as valid. An overflow cut taken before the lock (N = 2048, output
       held) keeps a symbol past the new start in the same way.
     - serious
     - Not fixed yet. At every lock the preemption rule should also apply
       to a stream record that was cut before, with a second cut when it
       keeps fewer symbols, as is already done for an overflow that
       follows a preemption.
     - none yet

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
       stall_rejoin and stall_with_clip (every record equal to the model,
       every data symbol within 1,688 clocks), and stall_block_replay (a
       stored burst with a drop). ``top/test_drop.py::test_antenna_drop``
       clip_at_symbol_boundary and clip_at_symbol_boundary_2048 (a clip drop
       at full load at N = 128 and 2048). ``unit/chest`` ``drop_between_symbols``, ``unit/fft``
       ``sched_just_in_time``, ``replay_live_drop`` and
       ``replay_chest_early``, ``unit/replay`` ``test_frames_and_drops``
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
     - ``top/test_stall.py::test_late_antenna`` preempt_clip_not_inherited
       (the new burst within 1,688 clocks, every record equal to the
       model);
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
   * - D7
     - Back-to-back false starts and preemptions at N = 2048 while a CES1
       frame of the first cut burst is still in the transform. hm_chest
       remembered only the last four cuts with none valid per context, so
       a fifth cut within the frame's flight let the late CES1 take a bank
       that nothing released. After a switch to N = 128 many more cuts fit
       in one 2048-point flight. The next burst then waited for a bank and
       CNT_CHEST_ERRORS counted the late CES2 frames.
     - serious
     - A bank that no data frame has reached is freed by the next CES1
       frame of another burst in its context, because frames of one
       context arrive in burst order. A CES2 frame without a waiting bank
       whose burst sent the last CES1 of its context is dropped silently.
       ``error_o`` stays a counted cause, and the top-level testbench
       asserts that it never rises.
     - ``unit/chest`` ``cuts_beyond_memory``, ``cut_memory`` and
       ``banks_and_cuts``, the ``chest`` proof (``a_stale_freed``) and the
       bound assertions ``a_stale_freed`` and ``a_no_bank_error`` in every
       top-level test
   * - D8
     - Every register at its reset value at N = 128, CP = 8 and full load.
       The reset det_plateau of 32 (128 vectors) is longer than the 102
       vectors of plateau that a 128-point burst has by its candidate
       vector, so the candidate came about 26 vectors late and acquisition
       took about 744 clocks against A_max = 690.
     - serious
     - The validator rejects a set with 12 det_plateau > 2N + 51 with
       reason 19 (PLATEAU), and det_plateau resets to 16, which is legal
       at every N.
     - ``unit/ctrl`` ``test_validator_rules`` (25 and 26 at N = 128, 89
       and 90 at N = 512). A one-off run of the smallest-prefix latency
       test at N = 128, CP = 8 and full load with det_plateau 25, which is
       not kept in the repository, put the CES1 request 647 clocks after
       the last training sample against A_max = 684 and every data symbol
       within 1,620 clocks against 1,688, and a commit with 26 was
       rejected with reason 19.
   * - D9
     - With the LLR output held off, or taking one beat in two at N = 128,
       CP = 8 and two antennas, a live burst met a replay that held two
       slots. hm_eq read and freed its four slots in frame order, so live
       records, and the emit = 0 slots of a block-mode live pass, waited
       behind replay records, and a live frame could wait about 30 clocks
       for a credit that a replay frame held.
     - serious
     - hm_eq has one slot per credit (five), so live frames keep three
       credits and replay frames two. Each context has its own readout
       order, a ready live record is started ahead of a replay record, and
       a dropped or emit = 0 slot is freed at the head of its own order.
     - ``unit/eq`` ``live_beside_replay`` and ``credit_contexts``; proofs
       ``symbols`` (``a_live_first``) and ``credit``
       (``a_live_never_waits``)
   * - D10
     - A legal ``det_plateau`` at a higher legal ``det_threshold``. At
       N = 128, CP = 8, K = 108, four antennas, R = 4, ``det_plateau`` 25
       and ``det_threshold`` 0x8000, the plateau of a clean burst starts
       at k = 0.547N and has 75 vectors at the candidate vector. The
       candidate waits 25 more vectors, so A is about 739 clocks against
       A_max = 678. The reset threshold at 7 dB SNR misses by about 20
       clocks in the same way. The PLATEAU rule assumed a plateau start of
       N/3, which holds only for a clean burst at the reset threshold.
     - minor
     - The rule depends on the threshold. A 16-entry table indexed by the
       top four bits of ``det_threshold`` gives the plateau that a 10 dB
       burst has at the candidate vector for the highest threshold of each
       bin, and the validator compares 4 ``det_plateau`` with it by a
       shift. Thresholds of 0xD000 and above reject every plateau. The
       Latency section states the 10 dB assumption and what a weaker
       burst can lose.
     - ``unit/ctrl`` ``test_validator_rules`` (limit and limit + 1 at
       thresholds 0x0000, 0x4FFF, 0x5000, 0x8000 and 0xCFFF, each at
       N = 128, 512 and the build's largest N, and 0xD000 and 0xFFFF
       rejected at any plateau) and ``unit/ctrl`` ``test_plateau_model.py``
       (detector model at 10 dB, candidate delay against the acquisition
       margin at the limit). No top-level latency run at a raised
       threshold was made.
   * - D11
     - A burst preempts a fallback burst (block mode, store too small) or
       a stored live pass. The input ring stopped only frames with emit = 1
       and fallback = 0 and never in their last two vectors, so the new
       CES1 could wait up to N n_act + 2 n_act clocks longer for the rest
       of an old frame. Block mode needs 2 N n_act <= (N + CP) R, so at
       R = 4 this concerns at most two antennas, where the wait is up to
       4,100 clocks at N = 2048. The old design was not run in this case.
     - serious
     - The ring stops every live data frame beyond the kept cut while at
       least two vectors are unread, which is the most the transform's drop
       rule allows ((N - 1) n_act beats at most). hm_replay replays only up
       to the cut, so the partly written store place of a stopped stored
       frame is never read. A frame in its last vector at the cut is still
       read to its end, and row D17 cancels it in the transform.
     - ``unit/acq`` ``test_frames_beyond_cut`` (stored, fallback and
       emitting frames, the latest stop at (N - 1) n_act beats, a cut in
       the last vector), ``unit/fft`` ``transform_dropped_frames`` with a
       stop at (N - 1) n_act beats
   * - D12
     - Block-mode live pass of burst A with the LLR output held off. Burst B
       is admitted after A's last sample and replaces A as the stream
       record. A's next frame is then read after its samples were
       overwritten. The sequencer cut only the open stream record, so the
       overflow only counted, and A's record of that symbol would be built
       from zeros with no abort (found by reading the sequencer, not run at
       the top level). The same held for the kept frames of a burst
       that was already cut (preemption, timeout, antenna loss) and for an
       overflow in the clock of a preemption.
     - serious
     - The sequencer keeps the slot and the kept symbol count of every open
       burst. An overflow that no stream-record cut takes is held for one
       clock and cuts its burst with cause 2 when the frame is one that the
       burst still delivers, keeping the symbols before it. Counters,
       interrupt and the last-burst entry follow as for any cut, and hm_eq
       keeps the smaller cut, so the burst gets one abort record.
     - ``unit/ctrl`` ``test_overflow_of_other_bursts`` (older burst,
       preempted burst, burst cut by the timeout, preemption and overflow
       in one clock, collision with a replay abort)
   * - D13
     - An antenna went late, or clipped past CLIP_LIMIT, inside a data
       symbol whose frame had already been requested. The frame kept the
       antenna in its combining set with zeros, or clipped samples, at the
       weight of a healthy antenna, and its record had no antenna-drop flag
       (48 of 384 bits wrong at 35 dB). A replay combined the same set.
     - serious
     - hm_ingress gives every drop its drop vector, and hm_fft keeps the
       drops of each burst with their vectors. The transform takes a live
       frame's combining set when its last beat has entered, leaving out
       every antenna whose drop vector is at or before the frame's last
       vector. hm_replay records that set from the transform's final
       descriptor.
     - ``unit/fft`` ``transform_combining_set``; ``unit/replay``
       ``frames_and_drops``; ``unit/ingress`` ``stall_drop``,
       ``clip_drop`` and ``clip_drop_during_stall`` (drop vectors);
       ``top/test_drop.py::test_antenna_drop[late_inside_symbol_block]``
   * - D14
     - A cut that came before a preemption (antenna loss, overflow,
       timeout) kept symbols by its own rule, and the preemption that
       followed cut nothing, because the stream record was cut at most
       once. With N = 128, CP = 8, two antennas and S = 20, a burst
       starting in data symbol 10 of the one before, with the last antenna
       lost before it locked, let symbols 10 and 11 leave as valid records
       built from the new burst's training block.
     - serious
     - The stream record keeps the symbols it can still deliver. Every
       lock applies the preemption rule, also to a record cut before, and
       cuts it again with cause 1 when it keeps fewer symbols.
       CNT_DROPPED_SYMBOLS adds the difference and hm_eq keeps the smaller
       cut. A record whose replay was aborted was not cut again, which
       D20 changed.
     - ``unit/ctrl`` ``test_preemption_after_cut`` (antenna loss,
       overflow, timeout, and a preemption that keeps more)
   * - D15
     - Symbol tracking ignored the landed window shifts. With N = 2048,
       CP = 128, S = 1,023 and a transmitter clock 20 ppm slow, about 44
       shifts land, so the last data frame read 40 vectors after
       ``burst_active`` fell. A late antenna there raised no drop and the
       frame combined zeros at full weight. The preemption cut compared the
       unshifted end with the new start, so a kept symbol's window could
       reach past it.
     - minor
     - hm_ctrl adds to the stream record's end times the shift that every
       live frame request of its burst carries in ``prefix_skipped``, and
       uses the shifted ends in symbol tracking and in the cut search.
     - ``unit/ctrl`` ``test_cut_follows_window_shifts``
   * - D16
     - A burst admitted while an earlier one was active was cut at its
       admission with none valid and cause 3. With N = 128, CP = 8, two
       antennas and S = 20, antenna 0 clipped in data symbol 3 of burst b,
       b + 1 started in data symbol 10 and antenna 1 went late before
       b + 1 locked. In the clock of ``burst_valid_o`` the antenna-loss
       check of the new stream record read the earlier burst's set, which
       held b's clip drop and the late antenna 1, so both antennas looked
       lost (CNT_ABORTS 3, CNT_DROPPED_SYMBOLS 30).
     - serious
     - In the clock of ``burst_valid_o`` the stream set given to the
       sequencer is the set that the new burst starts with (the drop and
       late flags of hm_ingress), not the earlier burst's copy, which is
       loaded one clock later.
     - ``unit/ctrl`` ``test_new_burst_leaves_earlier_clip_drop``,
       ``top/test_recut.py::test_recut[preempt_after_antenna_loss]``
   * - D17
     - A training block cut halfway through its second copy by a new
       burst, with N = 512, four antennas at 30 dB and det_plateau 16. The
       cut block raised its own candidate, locked on the junction of its
       two copies with a start N/2 early, and was admitted as burst 0. The
       new burst locked, cut it with none valid and became burst 1. The
       top-level test expected no record of the cut block and only S
       records in all, so it matched the abort record to the new burst and
       stopped before that burst's last record. Every record was equal to
       the model. The Acquisition section said that a newer candidate
       always replaces the cut block's.
     - minor
     - No change to the design. The Acquisition section states the three
       outcomes of a cut training block (no candidate, a missing lock, or
       admission and a cut with none valid) and why none of its data
       records can leave once the new burst locks. The Detector section
       states how such a block forms its plateau, and the interface
       document gives the outcomes at the ports. The test takes the
       outcome from the model, waits for every record it predicts and
       compares the last-burst registers of both bursts and the burst
       counters with it.
     - ``top/test_top.py::test_training_cut_by_new_burst[16]`` (admitted
       and cut), ``[16-n128]`` (the same at N = 128 and CP = 8, where the
       new burst locks after the cut block's first data frame has been
       read) and ``[32]`` (missing lock)
   * - D18
     - The fall of ``burst_active`` ignores the window shifts of frames
       requested after the symbol count has reached S. The last frame reads
       up to four samples before the fall, so five such shifts later would
       let it read samples taken with the AGC and DC estimate running, and
       nothing bounded or checked their number.
     - minor
     - No change to the fall. The Control unit section bounds the late
       shifts by the input ring's depth and the tracking loop's shift rate
       (five need at least 977 ppm in the large build), and the assertion
       ``a_late_shift_bound`` of hm_ctrl_seq fails past four.
     - ``unit/ctrl`` ``test_cut_follows_window_shifts`` (four late shifts
       pass, and a run with five made the assertion fail), every top-level
       test
   * - D19
     - The replay context of hm_chest remembers four cuts with no valid
       symbol. A fifth cut before a replayed CES1 of the first cut burst
       would let that frame take a bank, and only the stale-bank rule
       would free it. The argument that no more than four fit in one
       frame's flight was not checked.
     - minor
     - The bound assertion ``a_replay_cut_remembered`` marks every burst
       cut with no valid symbol and fails when a replayed CES1 of a marked
       burst is not recognized as cut.
     - ``unit/chest`` ``replay_cuts_in_flight`` (four cuts, the most the
       bound allows), every top-level test for the assertion
   * - D20
     - STATUS.ANT_DROPPED lost a streamed burst's clip drop at a newer
       candidate. With antenna 0 clipped in data symbol 3 and a candidate
       in data symbol 5 that was a false alarm, STATUS read 0 while the
       burst's frames and its antenna-loss cut still left antenna 0 out.
     - minor
     - STATUS.ANT_DROPPED shows the drop flags of hm_ingress joined with
       the streamed burst's own set, the one the antenna-loss cut reads.
     - ``unit/ctrl`` ``test_status_drops_after_dropped_candidate``
   * - D21
     - A replay abort blocked every later preemption of the same stream
       record. With S = 4, an abort that kept 3 symbols and a burst that
       started inside data symbol 1 and locked after it, symbols 1 and 2
       stayed valid although they hold the new burst's training block.
     - serious
     - A replay abort lowers the stream record's k to the symbols it keeps,
       and a later preemption cuts the burst again when it keeps fewer.
       hm_eq discards the replayed records beyond the new cut that have not
       left, and the dropped-symbol counter adds only the difference.
     - ``unit/ctrl`` ``test_preemption_after_replay_abort``,
       ``test_replay_abort_then_overlap`` (a preemption that keeps more)
   * - D22
     - ``frame_drop_o`` fell back to the late antennas alone when a burst's
       drop set covered its mask. Since every frame keeps its lanes and
       the transform sets ``ant_use`` at the frame's last sample, the
       fallback changed only frames beyond the antenna-loss cut, which
       leave no record.
     - minor
     - The fallback and its assertion are removed, and the set is passed
       on whole.
     - ``unit/ctrl`` ``test_frame_drop_covers_mask``, ``top/test_drop.py``
   * - D23
     - A second cut of a burst whose abort record had entered the readout
       but not yet left hm_eq made a new pending entry in the cut table. A
       burst cut at symbol 2 and cut again at symbol 0 left two abort
       records and two ``burst_done_o`` pulses, from a live cut and from a
       replay abort alike, and also when the second cut came in the clock
       of the abort record's issue or hand-over.
     - serious
     - The cut table keeps an entry closing from its abort record's issue
       until its burst ends, and a cut of that burst is ignored. The abort
       record keeps the earlier last valid symbol, and the records up to it
       leave whole. hm_ctrl no longer counts the ignored cut (D26).
       Assertions in hm_eq_cuts allow one abort record and
       one burst end per burst id and admission.
     - ``unit/eq`` ``recut_as_abort_enters_readout``,
       ``recut_after_abort_issued``, ``recut_after_replay_abort_issued``,
       ``recut_as_abort_leaves``
   * - D24
     - A burst locks in the last vector of data frame L + 1 of a successive
       burst at N = 128, CP = 8 with four antennas at R = 4, while the
       output holds the records of symbols L - 1 and L. The input ring can
       no longer stop the frame, which kept its credit until hm_eq
       discarded it behind the two held records, so all three live credits
       stayed held and the new CES1 waited for the output. With the output
       opened 100 clocks after the cut, the CES1 read started 199 clocks
       after the cut and the first data symbol took 1,779 clocks against
       1,688.
     - serious
     - The transform keeps the tightest live cut of the last four bursts
       and cancels a live data frame beyond its cut where its output would
       start. No bin or descriptor of it leaves, and its credit goes back
       to the scheduler at most n + 6 floor((n - 1)/2) + 17 clocks after the
       cut. The credit and symbol proofs take the cancel, and a bound
       assertion checks that only frames beyond a cut are cancelled.
     - ``unit/fft`` ``sched_cut_last_vector``;
       ``top/test_drop_symbol.py::test_drop_symbol[preempt_held_in_last_vector]``
       and ``[preempt_held_in_last_vector_2048]``;
       ``[preempt_stored_in_last_vector]`` (stored live pass); the
       ``credit`` and ``symbols`` proofs
   * - D25
     - A second cut that kept fewer symbols replaced a pending entry whose
       abort record was already due, and the new entry looked only at the
       last record issued in each context. With burst 1 cut at symbol 2
       after its records 0 to 2 were issued, the abort record waiting behind
       another one, a record of burst 2 issued in the live context and a
       second cut of burst 1 at symbol 0, the abort record was never issued
       and burst 1 never closed.
     - serious
     - An entry replaced by a cut that keeps fewer symbols stays due when
       the old entry was due, because a burst issues its records in symbol
       order. The assertion ``a_owed_satisfied`` in hm_eq_cuts checks that
       every pending entry whose burst has issued a record at or beyond its
       last valid symbol is due.
     - ``unit/eq`` ``recut_fewer_after_other_record``,
       ``recut_none_after_other_record`` (a second cut with none valid)
   * - D26
     - A burst cut by an overflow at data symbol 9, whose abort record had
       entered hm_eq's readout, was cut again by a preemption that kept 5
       symbols. hm_eq ignored the second cut and closed the burst with 9
       symbols, but CNT_ABORTS counted two cuts, CNT_DROPPED_SYMBOLS added
       11 instead of 7 and LB_RESULT showed cause 1 with 5 symbols. A
       replay abort ignored in the same way counted a replay timeout.
     - minor
     - hm_eq reports a cut that changes nothing on ``cut_ignored_o`` in the
       clock after it. hm_ctrl holds the statistics of each cut for that
       clock and applies them, and BURST_ABORT, only when the report is
       low, so the pipeline never waits. The assertion
       ``a_ignored_after_counted`` in hm_ctrl_stats checks that an ignored
       cut names a closed burst or one that already holds a counted cut.
     - ``unit/ctrl`` ``test_ignored_cut_not_counted``; ``unit/eq``
       ``recut_as_abort_enters_readout``, ``recut_after_abort_issued``,
       ``recut_after_replay_abort_issued``, ``recut_as_abort_leaves``,
       ``replay_cut_then_live_cut`` (the report)
   * - D27
     - REPLAY_TIMEOUT had no lower limit. Any value below the reader's idle
       time while the replayed CES2 is estimated (532 clocks at N = 128
       with two antennas) aborted every replay after its channel-estimation
       frames, as a run at N = 128, CP = 8 and four antennas at R = 8 with
       REPLAY_TIMEOUT 476 did.
     - minor
     - hm_ctrl passes a nonzero REPLAY_TIMEOUT below (n_act + 2) N + 256 of
       the active set on as that limit, derived in the Replay section from
       the frame, transform and channel-estimate times. The register reads
       back as written, and 0 still turns the timeout off.
     - ``unit/ctrl`` ``test_replay_timeout_limit``, ``test_access_types``
   * - D28
     - The activation bound of a set with another geometry assumed one
       replay frame per symbol period. The first frames of a live burst
       hold a replay off for about three periods (1,725 clocks between two
       takes against T = 544 at N = 128, CP = 8, two antennas at R = 4), so
       each live burst admitted during a replay could push the activation
       about two periods past the bound.
     - minor
     - The bound counts three more periods for each live burst admitted
       while a replay runs, (2 + S + 3m) T (Control unit section,
       Activation). The allowance is derived from the FFT section's step
       times and measured at one geometry, not proved for all.
     - ``top/test_block_replay.py::test_s5_commit_under_block_traffic``,
       which reads the new bound

Results of the covering tests
-----------------------------

The table gives the latest recorded result of each test that covers a row
above, and the make target that selects the test today. "Passes" with no
figure is the clean-clone CI run that the README records, in which every
test of ``make test`` passed except test_pilot_span_ramp, an expected
failure. That run came before the changes of rows C2 and D7 to D13 and
of the review of the drop, ring, slot and bank changes.
Figures come from the README's Measured results and from the test plan,
which give the commit of each run. A unit test is named by its pytest node
and, in parentheses, the cocotb tests of that node that cover the row.

.. list-table::
   :header-rows: 1
   :widths: 6 36 40 18

   * - row
     - test
     - latest result
     - make target
   * - R1
     - ``top/test_latency.py::test_full_load_latency``
     - passes, worst data symbol 4,449 clocks and last 2,648 against 5,208
     - ``make test``
   * - R1
     - ``top/test_latency.py::test_smallest_prefix_latency_128``
     - passes, CES1 request 639 clocks after the last training sample
       against A_max = 678
     - ``make test``
   * - R1
     - ``top/test_latency.py::test_fullcount_smallest_prefix_latency``
     - passed at every N from 128 to 2048, worst symbol 1,616 against
       1,688 at N = 128 and 17,256 against 18,008 at N = 2048 (e57bf47)
     - ``make test-full``
   * - R1
     - ``top/test_tracking.py::test_fullcount_latency_2048``
     - passed, worst 17,100 clocks against 18,008 on the first data
       symbol, 10,042 at the end, 30 records bit-exact (e57bf47)
     - ``make test-full``
   * - R2
     - ``top/test_reconfig.py::test_r2_minimum_gap[n128_after_s16]`` and
       ``[n128_after_s1]``
     - passes
     - ``make test``
   * - R2
     - ``top/test_reconfig.py::test_r2_minimum_gap[n128_cp32_after_s16]``
       and ``[n512_after_s16]``
     - passed, worst 1,731 against 1,880 and 4,879 against 4,952
       (3994b3f, when both ran in ``make test``)
     - ``make test-full``
   * - R2
     - ``top/test_reconfig.py::test_r2_short_gap[n128_after_s16-1032]``
       and ``[n128_after_s16-0]``
     - passes
     - ``make test``
   * - R2
     - ``top/test_reconfig.py::test_r2_short_gap`` at 2,224 and 1,000
       clocks and ``[n512_after_s16-0]``
     - passed, every record correct and once, worst latency 6,019 and
       7,243 clocks, nothing received and nothing wrong with no gap to
       N = 512 (3994b3f, when they ran in ``make test``)
     - ``make test-full``
   * - R3
     - ``unit/ctrl/test_ctrl.py::test_ctrl[large]`` (``test_preemption``),
       ``unit/chest/test_chest.py::test_chest[large]``
       (``banks_and_cuts``), ``unit/eq/test_eq.py::test_eq[large]``
       (``cut_and_abort``, ``cut_after_frame_3``)
     - passes
     - ``make test``
   * - R3
     - ``top/test_reconfig.py::test_r3_preempt_after_boundary``
     - passes, CES1 6,662 clocks after the training block against
       A_max = 7,172, abort record names symbol 1, worst latency 17,495
       against 18,008
     - ``make test``
   * - R3
     - ``top/test_block_replay.py::test_preempted_block_burst``
     - passes. At bd26cd3 85 records were bit-exact and B closed by its
       abort record after symbol 3
     - ``make test``
   * - R4
     - ``unit/replay/test_replay.py::test_replay[large]``
       (``test_exact_fill``)
     - passes
     - ``make test``
   * - R4
     - ``top/test_block_replay.py::test_r4_full_store_then_geometry``
     - passes, the commit waited 17,886 clocks and applied in the clock in
       which the replay ended, 14 records bit-exact
     - ``make test``
   * - R4
     - ``top/test_block_replay.py::test_store_exact_fill`` and
       ``test_store_one_over``
     - passed, 60 and 61 records bit-exact, fallback only in the burst
       that was over (bd26cd3, when both ran in ``make test``)
     - ``make test-full``
   * - R4
     - ``top/test_block_replay.py::test_live_burst_during_replay``
     - passed, worst symbol 905 clocks against 3,160 (bd26cd3, when it ran
       in ``make test``)
     - ``make test-full``
   * - R4
     - ``top/test_block_replay.py::test_live_ahead_of_replay_128``
     - passes, every symbol of B 790 clocks after its last sample against
       2,776
     - ``make test``
   * - R4
     - ``top/test_block_replay.py::test_fullcount_live_ahead_of_replay_2048``
     - passes, every symbol of B 5,942 clocks after its last sample
       against 18,008
     - ``make test-full``
   * - R5
     - ``unit/eq/test_eq.py::test_eq[large]`` (``hold_off``),
       ``top/test_top.py::test_output_backpressure``
     - passes
     - ``make test``
   * - R5
     - ``top/test_block_replay.py::test_r5_replay_backpressure``
     - passes, 100 records bit-exact and in order, 102 replay frames,
       output held 8,982 clocks
     - ``make test``
   * - R5
     - ``top/test_block_replay.py::test_fullcount_r5_replay_backpressure``
     - passed with no, random and bursty backpressure, every record
       bit-exact (bd26cd3)
     - ``make test-full``
   * - R6
     - ``unit/ctrl/test_ctrl.py::test_ctrl[large]``
       (``test_activation_rules``, ``test_random_traffic``),
       ``top/test_reconfig.py::test_corner_cases``
     - passes
     - ``make test``
   * - R6
     - ``top/test_reconfig.py::test_target4_reconfiguration[0]``
     - passes, 8 bursts, 22 data records equal to the model with the SNR
       code exact
     - ``make test``
   * - R6
     - ``top/test_reconfig.py::test_target4_reconfiguration`` with
       ``HM_FULL=1``
     - passes: the three parts of 100 bursts (seeds 41, 42 and 43) at
       e78ae5d, with 315, 292 and 285 data records equal to the model and
       every SNR code exact, none lost or duplicated; all three again on
       this release (d558877) with the same counts
     - ``make test-full``
   * - R6
     - ``top/test_top.py::test_commit_one_cycle_before_burst``
     - passed (3e90a0a, when it ran in ``make test``)
     - ``make test-full``
   * - R7
     - ``top/test_top.py::test_rst_n_mid_traffic``,
       ``unit/demap/test_demap.py::test_demap[large]``
       (``reset_mid_record``)
     - passes
     - ``make test``
   * - R8
     - ``unit/chest/test_chest.py::test_chest[large]``
       (``noise_accuracy``)
     - passes, every antenna within 0.25 dB
     - ``make test``
   * - R8
     - ``top/test_tracking_loop.py::test_combined_snr``
     - passes, header SNR 0.32 dB above ideal MRC
     - ``make test``
   * - R9
     - ``unit/track/test_track.py::test_track`` (``period_two``)
     - passes
     - ``make test``
   * - R9
     - ``top/test_tracking_loop.py::test_update_period``
     - passes, 30 updates for 30 periods, each equal to the model's,
       settled after 3 periods as the float model
     - ``make test``
   * - R10
     - ``unit/ctrl/test_ctrl.py::test_ctrl[large]``
       (``test_validator_rules``), ``top/test_top.py::test_commit_validation``,
       ``unit/track/test_track.py::test_track`` (``slope_and_smoothing``)
     - passes
     - ``make test``
   * - R10
     - ``top/test_tracking_loop.py::test_pilot_span_ramp``
     - passes, +0.00 dB against 0.2 dB (the slope gate closed in all 40
       frames); 0.65 dB before the gate
     - ``make test``
   * - R11
     - ``unit/detect/test_detect.py::test_detect_large``
       (``coarse_start_error``)
     - passes, 1,000 of 1,000 coarse starts inside the window
     - ``make test``
   * - R11
     - ``top/test_top.py::test_target1_acquisition``
     - passes with 12 bursts in ``make test``. With 200 bursts, 0 missed
       lock and 200 were within two samples on this release
     - ``make test``, ``make test-full``
   * - S1
     - ``unit/ingress/test_ingress.py::test_ingress``
       (``dead_antenna_later_bursts``, ``rejoin_after_burst``,
       ``rejoin_skewed_stream``), ``top/test_top.py::test_stalled_antenna``,
       ``top/test_reconfig.py::test_antenna_drop[0]`` and ``[3]``,
       ``test_timeouts``
     - passes
     - ``make test``
   * - S1
     - ``top/test_reconfig.py::test_antenna_drop[1]`` and ``[2]``
     - passed (3994b3f, when they ran in ``make test``)
     - ``make test-full``
   * - S2
     - ``unit/eq/test_eq.py::test_eq[large]`` (``full_load_credits``)
     - passes, one frame every 6,049 clocks against a symbol every 8,704
     - ``make test``
   * - S3
     - ``unit/track/test_track.py::test_track`` (``shift_orders``)
     - passes, 44 orders, drift against the window within -0.12 and +0.88
       sample
     - ``make test``
   * - S3
     - ``unit/fft/test_fft_sched.py::test_sched_shift`` (large build, five
       cases), ``top/test_tracking_drift.py::test_window_drift_scaled``
     - passes
     - ``make test``
   * - S3
     - ``top/test_tracking_drift.py::test_fullcount_window_drift_128``
     - passed, 44 shifts, window within 1.00 sample, 1,023 records
       bit-exact (loop design, when the case ran in ``make test`` as
       test_window_drift_scaled)
     - ``make test-full``
   * - S3
     - ``top/test_tracking_drift.py::test_fullcount_window_drift_2048``
     - passed, 44 shifts, window within 0.98 sample, 1,023 records
       bit-exact (loop design). The rerun at e57bf47 was stopped at 108
       records with no check failed
     - ``make test-full``
   * - S4
     - ``unit/ctrl/test_ctrl.py::test_ctrl[large]`` (``test_preemption``,
       ``test_sequencer_paths``),
       ``top/test_top.py::test_training_cut_by_new_burst``
     - passes
     - ``make test``
   * - S5
     - ``top/test_block_replay.py::test_s5_commit_under_block_traffic``
     - passes, the set applied 23,648 clocks after the commit against
       37,720
     - ``make test``
   * - S5
     - ``top/test_block_replay.py::test_fullcount_s5_commit_under_block_traffic``
     - passed with the same figures (bd26cd3)
     - ``make test-full``
   * - S6
     - ``unit/ctrl/test_ctrl.py::test_ctrl[large]``
       (``test_apb_reset_alone``),
       ``unit/common/test_reset_sync.py::test_reset_sync[1]``,
       ``top/test_top.py::test_presetn_mid_traffic``
     - passes
     - ``make test``
   * - T1
     - ``unit/ingress/test_ingress.py::test_ingress``
       (``realign_leaves_healthy_untouched``, ``skewed_return_stays_late``,
       ``fixed_skew_at_slow_rate``)
     - passes
     - ``make test``
   * - T2, T3
     - ``unit/ingress/test_ingress.py::test_ctrl_drops``
       (``drop_sets_follow_bursts``, ``covered_set_passed_whole``),
       ``top/test_reconfig.py::test_timeouts``
     - passes
     - ``make test``
   * - T4
     - none
     - not run
     -
   * - T5
     - ``unit/acq/test_acq.py::test_acquire``,
       ``unit/fine/test_fine.py::test_fine[test_mse_20db]`` and
       ``[test_random_pairs]``, ``top/test_latency.py``
     - passes, fine-offset MSE 0.03 dB below the bound
     - ``make test``
   * - C1
     - ``unit/fft/test_fft_sched.py::test_sched_replay[replay_live_drop-large]``
     - passes
     - ``make test``
   * - C2
     - ``unit/eq/test_eq.py::test_eq[large]`` (``live_beside_replay``)
     - not run (no result recorded)
     - ``make test``
   * - V1
     - the tests of row D10
     - not run (no result recorded)
     - ``make test``
   * - V2, V3
     - none
     - not run
     -
   * - D1
     - ``unit/ctrl/test_ctrl.py::test_ctrl[large]``
       (``test_last_burst_after_preemption``),
       ``top/test_status.py::test_lb_result_after_preemption``
     - passes
     - ``make test``
   * - D2
     - ``unit/chest/test_chest.py::test_chest[large]`` (coherence tests),
       ``test_coherence_margins``, ``unit/ctrl/test_ctrl.py::test_ctrl[large]``
       (``test_rotation_check``), ``top/test_status.py::test_coherence_check``
     - passes
     - ``make test``
   * - D3
     - ``unit/chest/test_chest.py::test_chest[large]`` (``cut_memory``)
     - passes
     - ``make test``
   * - D4
     - ``top/test_stall.py::test_late_antenna`` (``stall_two_late``,
       ``stall_rejoin``, ``stall_with_clip``, ``stall_block_replay``),
       ``top/test_drop.py::test_antenna_drop[clip_at_symbol_boundary]``
     - passes, worst data symbol 1,610 clocks against 1,688
     - ``make test``
   * - D4
     - ``top/test_drop.py::test_antenna_drop[clip_at_symbol_boundary_2048]``
     - passes, every data symbol within 18,008
     - ``make test-full``
   * - D4
     - ``unit/chest`` (``drop_between_symbols``), ``unit/fft``
       (``sched_just_in_time``, ``replay_live_drop``,
       ``replay_chest_early``), ``unit/replay`` (``test_frames_and_drops``),
       large build
     - passes
     - ``make test``
   * - D5
     - ``top/test_stall.py::test_late_antenna[preempt_clip_not_inherited]``
     - passes, CES1 taken 45 clocks after the cut, worst data symbol 1,628
       clocks against 1,688
     - ``make test``
   * - D5
     - ``unit/fft/test_fft.py::test_transform[transform_dropped_frames-large]``
     - passes
     - ``make test``
   * - D6
     - ``unit/chest/test_chest.py::test_chest[large]``
       (``live_cut_covers_replay``)
     - passes
     - ``make test``
   * - D6
     - ``top/test_reconfig.py::test_target4_reconfiguration[2]`` with
       ``HM_FULL=1`` (seed 43)
     - passes at e78ae5d, 100 bursts and 295 records with none lost or
       duplicated, 285 data records equal to the model with every SNR code
       exact
     - ``make test-full``
   * - D7
     - ``unit/chest/test_chest.py::test_chest[large]`` (``cuts_beyond_memory``,
       ``cut_memory``, ``banks_and_cuts``), the ``chest`` proof, and the
       bound assertions in every top-level test
     - not run (no result recorded)
     - ``make test``, ``make formal``
   * - D8
     - ``unit/ctrl/test_ctrl.py::test_ctrl[large]`` (``test_validator_rules``)
     - not run (no result recorded). A one-off top-level run at
       det_plateau 25, not kept, is described in the row
     - ``make test``
   * - D9
     - ``unit/eq/test_eq.py::test_eq[large]`` (``live_beside_replay``,
       ``credit_contexts``), the ``symbols`` and ``credit`` proofs
     - not run (no result recorded)
     - ``make test``, ``make formal``
   * - D10
     - ``unit/ctrl/test_ctrl.py::test_ctrl[large]`` (``test_validator_rules``),
       ``unit/ctrl/test_plateau_model.py``
     - not run (no result recorded)
     - ``make test``
   * - D11
     - ``unit/acq/test_acq.py::test_acquire[ring]`` (``test_frames_beyond_cut``),
       ``unit/fft/test_fft.py::test_transform[transform_dropped_frames-large]``
     - not run (no result recorded)
     - ``make test``
   * - D12
     - ``unit/ctrl/test_ctrl.py::test_ctrl[large]``
       (``test_overflow_of_other_bursts``)
     - not run (no result recorded)
     - ``make test``
   * - D13
     - ``unit/fft/test_fft.py::test_transform[transform_combining_set-large]``,
       ``unit/replay/test_replay.py::test_replay[large]``
       (``test_frames_and_drops``), ``unit/ingress/test_ingress.py::test_ingress``
       (``stall_drop``, ``clip_drop``, ``clip_drop_during_stall``),
       ``top/test_drop.py::test_antenna_drop[late_inside_symbol_block]``
     - not run (no result recorded)
     - ``make test``
   * - D16
     - ``unit/ctrl/test_ctrl.py::test_ctrl[large]`` and ``[small]``
       (``test_new_burst_leaves_earlier_clip_drop``),
       ``top/test_recut.py::test_recut[preempt_after_antenna_loss]``
     - passes, the top-level case in 20 s of simulation, and the unit case
       fails on the RTL before the fix with b + 1 cut with none valid
     - ``make test``
   * - D17
     - ``top/test_top.py::test_training_cut_by_new_burst[32]``, ``[16]``
       and ``[16-n128]``
     - passes, 4, 5 and 5 records equal to the model, and the last-burst
       registers and counters equal to the model's. Before the change of
       the test, ``[16]`` failed with the abort record matched to the new
       burst and the last record not awaited
     - ``make test``
   * - D18
     - ``unit/ctrl/test_ctrl.py::test_ctrl[large]`` and ``[small]``
       (``test_cut_follows_window_shifts``)
     - passes with four late shifts, and a run with five fails on
       ``a_late_shift_bound``
     - ``make test``
   * - D19
     - ``unit/chest/test_chest.py::test_chest[large]`` and ``[small]``
       (``replay_cuts_in_flight``), ``a_replay_cut_remembered`` in the
       top-level tests of the recut, cut storm (N = 512), status, drop and
       block replay groups
     - passes, the assertion quiet in all 42 of those top-level tests
     - ``make test``
   * - D20
     - ``unit/ctrl/test_ctrl.py::test_ctrl[large]`` and ``[small]``
       (``test_status_drops_after_dropped_candidate``)
     - passes, and fails on the RTL before the fix with STATUS.ANT_DROPPED
       reading 0 at the candidate
     - ``make test``
   * - D21
     - ``unit/ctrl/test_ctrl.py::test_ctrl[large]`` and ``[small]``
       (``test_preemption_after_replay_abort``)
     - passes, and fails on the RTL before the fix with only the replay cut
       on the cut bus
     - ``make test``
   * - D22
     - ``unit/ctrl/test_ctrl.py::test_ctrl[large]`` and ``[small]``
       (``test_frame_drop_covers_mask``), ``top/test_drop.py``
     - passes, and the unit case fails on the RTL before the change with
       ``frame_drop_o`` at 0
     - ``make test``
   * - D23
     - ``unit/eq/test_eq.py::test_eq[large]`` and ``[small]``
       (``recut_as_abort_enters_readout``, ``recut_after_abort_issued``,
       ``recut_after_replay_abort_issued``, ``recut_as_abort_leaves``)
     - passes, and all four fail on the RTL before the fix with two abort
       records and two burst ends
     - ``make test``
   * - D24
     - ``unit/fft/test_fft.py::test_scheduler[sched_cut_last_vector-large]``
       and ``[sched_cut_last_vector-small]``,
       ``top/test_drop_symbol.py::test_drop_symbol[preempt_held_in_last_vector]``,
       ``[preempt_stored_in_last_vector]``, the ``credit`` and ``symbols``
       proofs
     - passes in the large build: the cut lands in the last vector of data
       frame 9 with three live credits held, the frame is cancelled 38
       clocks after the cut, the new CES1 read starts 46 clocks after it
       and the worst data symbol takes 1,626 clocks against 1,688. On the
       RTL before the fix the same test fails (199 clocks and 1,779). The
       unit nodes and both proofs pass
     - ``make test``, ``make formal``
   * - D24
     - ``top/test_drop_symbol.py::test_drop_symbol[preempt_held_in_last_vector_2048]``
     - passes: the cut lands in the last vector of data frame 7 with three
       live credits held, the frame is cancelled 54 clocks after the cut,
       the new CES1 read starts 62 clocks after it and the worst data
       symbol takes 17,154 clocks against 18,008. On the RTL before the fix
       it fails (2,062 clocks and 19,154)
     - ``make test-full``
   * - D25
     - ``unit/eq/test_eq.py::test_eq[large]`` and ``[small]``
       (``recut_fewer_after_other_record``, ``recut_none_after_other_record``)
     - passes, and ``recut_fewer_after_other_record`` hangs on the RTL
       before the fix with no abort record for the cut burst
     - ``make test``
   * - D26
     - ``unit/ctrl/test_ctrl.py::test_ctrl[large]`` and ``[small]``
       (``test_ignored_cut_not_counted``), ``unit/eq/test_eq.py::test_eq[large]``
       and ``[small]`` (the recut tests and ``replay_cut_then_live_cut``)
     - passes. With the report left unused in hm_ctrl, the ctrl case fails
       in the large build with CNT_ABORTS 2 and CNT_DROPPED_SYMBOLS 11
       against 1 and 7
     - ``make test``
   * - D27
     - ``unit/ctrl/test_ctrl.py::test_ctrl[large]`` and ``[small]``
       (``test_replay_timeout_limit``, ``test_access_types``),
       ``top/test_release.py::test_replay_timeout_beside_live``
     - passes, the unit case failing in the large build without the limit
       (1,023 passed on against 1,024). The release test still aborts beside the live burst
       at REPLAY_TIMEOUT 1,000 against a limit of 768, with idle runs of 532
       and 288 clocks before B's CES1
     - ``make test``
   * - D28
     - ``top/test_block_replay.py::test_s5_commit_under_block_traffic``
     - passes: the set applied 23,654 clocks after the commit against the
       bound of 39,640, each of the three stored replays counted with one
       live burst admitted
     - ``make test``
