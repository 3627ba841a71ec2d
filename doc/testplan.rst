Test plan
=========

The top-level tests drive ``hm_top`` through the wrapper ``dv/tb/hm_tb_top.sv``
from the specification alone. Expected values come from the NumPy model in
``dv/model/hm_model`` or from the transmitted bits, never from the design.
Every simulation starts from a random initial state with assertions on, on
fixed seeds. You run the fast set with ``make test`` and the full counts with
``HM_FULL=1``.

Testbench
---------

The testbench models the transmitter, the RF and ADCs, and the decoder.

=====================  ==========================================================================
part                   what it does
=====================  ==========================================================================
transmitter            builds bursts from a configuration dictionary that mirrors ``hm_cfg_t``
                       (training block, CES, pilots with their polarity, Gray QAM)
channel                carrier offset, AWGN, the four-tap channel with delays 0, 5, 9 and 12
                       samples, single-pole phase noise, transmitter drift after the training
                       block, sample-clock offset, clipping, ADC quantization to 12 bits
antenna drivers        one ``AxiStreamSource`` per antenna, one sample per R clocks with
                       optional jitter and stalls
LLR sink               ``AxiStreamSink`` with no, random, bursty or long hold-off backpressure
decoder                splits the LLR stream into records on ``m_llr_tuser`` and discards a
                       record cut by a header that arrives before ``tlast``
scoreboard             compares every record with the bit-exact model fed with the same ADC
                       codes (header fields and every LLR), maps each burst id to the next
                       transmitted burst that should lock, checks tag, flags, beat count,
                       unused lanes and hard decisions against the sent bits; at the end,
                       every model record and every symbol of every burst left exactly once
                       and in order
registers              ``dv/tb/hm_regs.py`` writes and commits configurations, reads the
                       last-burst registers and counters, and checks reset values
watchdog               fails a test when no input or output transfer happens for a stated
                       number of clocks (200,000 unless the test says otherwise); the
                       wrapper counts the idle clocks and the testbench reads the count
                       every 1,024 clocks
=====================  ==========================================================================

Every test drives ``rst_n`` and ``presetn`` high at time 0 and low 1 ns
later, and starts the 10 ns clock 1 ns after that. The falling edge makes
the asynchronous resets act before the first clock edge, which a reset that
is low from the random initial state would not do in simulation.

The wrapper also asserts the output handshake (data stable while
``m_llr_tready`` is low), ``m_llr_tvalid`` and every ``s_ant_tready`` low in
``rst_n``, ``pready`` low once ``presetn`` has been low for four clocks, and
``s_ant_tready`` low on the antennas that the build lacks.

Bit-exact model
---------------

``dv/model/hm_model/receiver.py`` chains the unit models in transaction order.
``run_stream`` takes the ADC codes of every antenna from reset, with the
configuration activations, and returns the records (header fields and LLR
arrays) together with each burst's values at every unit boundary: candidate,
acquisition result, fine estimate, channel estimate and noise codes, and per
symbol the combined points, the correction and the corrected points. The
model is timing-free, except where the specification makes an outcome
depend on time:

* The DC update of hm_ingress stops 29 clocks after the clock in which the
  last sample of the candidate vector leaves the conditioning pipeline. The
  detector shows the candidate 27 clocks after that sample, the sequencer
  leaves IDLE and ``burst_active`` rises one clock later, and the sample
  loaded at the next edge is the first one that skips the update. Clip
  periods start with that sample, so an antenna whose sample of that vector
  was loaded earlier starts counting one vector later.
* After an admitted burst, the DC update resumes with the sample loaded
  three clocks after the last sample of the vector that holds the burst's
  last useful sample (Control unit, Burst activity). After a candidate that
  is not admitted, it resumes two clocks after the sequencer's result, which
  the model places at the last sample of the vector in which the result
  falls.
* The detector restarts at the first vector after an activation that
  changes N, the antenna mask, the sample period, the threshold or the
  plateau length. With r the restart vector and f the latest refill of the
  raw line, the window and with it the peak quantity are valid from vector
  max(r, f + N) + N - 1. Reset and a change of N or of the mask refill the
  line, so the detector is blind up to vector f + 2N - 1 after them. A
  plateau that is under way when the window becomes valid raises no
  candidate.
* A newer candidate replaces one still in acquisition or fine estimation,
  with the result times of the acquisition and fine specifications at the
  configured sample period.
* The antennas of a frame are those whose drop vector lies after the last
  vector that the frame reads (FFT and frame scheduler section, Combining
  set). Only a frame in which every antenna would leave falls back to its
  request vector, which the scheduler's time rule gives or a test that
  reads the request clock of each frame can give instead.
* An antenna that is late (Ingress section, Join) is given to the model as
  the vectors from the first one that it misses to the one at which it is
  realigned. Its samples there are zeros that neither update the DC state
  nor count as clipped.
* Every candidate that the sequencer takes starts a burst for the drop
  rules at the first sample that it freezes, and clip counts restart there.
  A burst keeps every drop from its own start until the next burst is
  admitted or the activity ends, with the clip drops of each later
  candidate that is not admitted. A late drop is dated at the first
  substituted vector, a clip drop at the sample that crosses CLIP_LIMIT
  (Ingress section, Drop vectors).

The model does not find the realignment vector itself, and it does not
follow activations that land inside a stream or a change of antenna mask or
sample period within one stream. A test that causes one of these turns the comparison off
for its remaining records and says so in its log.

The testbench runs the model over everything sent since the last ``rst_n``
whenever it sends a block. When a record differs, the scoreboard names the
unit boundary that most likely explains it (``HM_ISOLATE=1``, the default):
it compares the header SNR, which depends only on the pilots into hm_track,
and looks at how many lanes differ and by how much. ``HM_BIT_EXACT=0``
turns the comparison off.

Model self-tests
----------------

These run in plain pytest (``dv/tests/top/test_model.py``) in a few seconds.

=========================================== ==================================================================
test                                        check
=========================================== ==================================================================
test_prbs_first_outputs                     first outputs of the sequence generator, period 127
test_training_block_symmetric               B(N-1-n) = B(n) and unit power for N = 128 to 2048
test_constellations_gray_and_unit_energy    unit mean energy, one bit between neighbouring levels
test_pilot_map_rules                        span, DC and overlap rules of the pilot map
test_float_receiver_noiseless               every modulation decodes with no bit error, exact start and offset
test_float_target1                          the float receiver meets target 1
test_float_target2                          the float fine estimate meets target 2
test_fft_model_against_numpy                FFT model SQNR against ``numpy.fft`` meets the FFT table
test_nco_error_bound                        derotator model within its stated error bound
test_nco_phase_continuous_across_update     update at the next frame start, phase continuous
test_demap_signs_match_max_log              fixed-point LLR signs match float max-log LLRs
test_record_decoder_resynchronizes          cut record discarded, header-only abort record kept
test_phase_noise_and_awgn_levels            phase-noise power and SNR as requested
test_adc_codes_and_packing                  12-bit quantization, clipping and tdata packing
test_ingress_dc_removal_and_freeze          DC state converges, a frozen stretch keeps one correction
test_ingress_power_and_agc                  full-scale tone power, every AGC rule and the code limits
test_detect_metric_against_float            M16 within 1% of full scale of 4 \|P\|^2 / E^2
test_detect_candidate_on_clean_burst        one candidate, coarse start inside the window
test_acq_transform_against_numpy            engine transform against ``numpy.fft`` within 4 LSB
test_acq_and_fine_on_clean_burst            exact start, nearest grid point, fine offset within
                                            0.01 at 0, 12.25, -63.75 and both range edges
test_chest_noise_variance_and_estimate      noise variance within 0.5 dB, CES rotation removed
test_eq_division_error_bound                division within 2 LSB and correction within 4 LSB
test_eq_weight_scale                        1/sigma^2 from the noise code within 0.1%
test_track_phase_and_snr                    common phase within 1e-3 rad, SNR code within 0.225 dB
test_track_zero_pilot_sum                   an all-zero pilot sum gives angle 0 and exactly (16384, 0)
test_detect_restart_soon_after_refill       a restart less than N vectors after a refill waits for the
                                            refilled line, and the sums restart at the restart vector
test_ingress_freeze_latency                 the first frozen sample is 29 clocks after the last sample of
                                            the candidate vector
test_ingress_release_latency                after a burst the DC update resumes 3 clocks after the last
                                            sample of its last useful vector
test_receiver_end_to_end                    two bursts give exactly their records in order, and
                                            decode without error when the DC update is held off
test_store_fit_exact_and_over               (``test_replay_model.py``) exact fill stored, 128 samples over
                                            and successive mode not stored
test_store_entry_limit_and_release          four held entries leave no free store, a release opens it
test_replay_final_word_at_live_positions    every replayed frame at its live first_time with the word of
                                            live frame L, phase 0 at CES1
test_replay_against_fallback                fallback flag in successive mode, replay decodes with no error
test_cut_stored_burst_replay                a stored burst cut after 5 symbols replays up to symbol 4 with
                                            the word of live frame 6, then its abort record
test_combining_set_at_last_sample           an antenna late 40 vectors, 1 vector and 0 vectors before the
                                            last vector of a data frame leaves that frame, which then decodes
                                            with no bit error, and one late a vector after it stays
test_clip_drop_vector                       a clip drop is dated at the sample that crosses CLIP_LIMIT and
                                            leaves the frame that reads it
test_late_before_start_leaves_every_frame   an antenna late before the candidate keeps its first substituted
                                            vector and leaves every frame and record
test_lock_guard_refuses_own_symbols         N = 128, H = 32, S = 4, four-tap channel, det_threshold and
                                            ACQ_LOCK 0x2000, seed 1498: the lock of the burst's own data
                                            symbols passes the fine estimate with more than half of the
                                            burst's acquisition metric and less than half of its detector
                                            metric, and is refused with the record open and after its close
test_lock_guard_admits_strong_burst_in_data a burst 6 dB stronger in data symbol 1 of another has over half
                                            its detector metric and cuts it to one symbol
test_lock_guard_admits_burst_after_record   a burst 31 dB weaker right after the record, det_plateau 8,
                                            locks 3 vectors early, inside the record's last symbol, with
                                            less than half its detector metric, is admitted and cuts that
                                            symbol
test_request_set_when_all_leave             a frame in which every antenna would leave keeps its request
                                            set, and the model declines a frame with none left at request
=========================================== ==================================================================

On the first configuration (N = 512, four antennas) the float receiver
measured the following. The resolution of a count of n bursts with no
failure is about 300/n percent.

===============================  =========  ==========================================================
figure                           bursts     result
===============================  =========  ==========================================================
target 1, missing lock           40 / 200   0 / 0
target 1, timing beyond 2        40 / 200   0 / 0
target 1, coarse outside window  40 / 200   0 / 0
target 2, MSE above the CRB      120 / 600  -0.41 dB (+-1.10 dB) / 0.08 dB (+-0.49 dB)
===============================  =========  ==========================================================

Unit tests
----------

The unit tests are in ``dv/tests/unit/<unit>``. Each pytest node builds
the unit, or a wrapper around it, in Verilator and runs the cocotb tests
named below against the unit's reference model. Nodes with no cocotb test
run the reference model in plain pytest. Every node below runs in ``make
test``, except the small-build runs listed under Runs moved to make
test-full.

==============================================  ======================================================================
pytest node                                     cocotb tests, or what it checks
==============================================  ======================================================================
acq/test_acq.py::test_acquire[acquisition]      test_n512_midway, test_n512_quarter_odd, test_n128_edge,
                                                test_n128_negative_edge, test_n1024, test_n2048_short,
                                                test_equal_hypotheses, test_empty_norms
acq/test_acq.py::test_acquire[ring]             test_centres, test_cut_off, test_frames, test_frames_beyond_cut,
                                                test_reset_in_traffic
acq/test_acq.py::test_acquire[full]             test_n2048, collected only with ``HM_FULL=1``
acq/test_acq_small.py::test_acquire_small       the first four acquisition cases and the ring group on the small
                                                build
acq/test_acq_lock.py::test_lock_four_tap        lock rate of the acquisition model in the four-tap channel at
                                                30 dB, N = 128 and 256 (512 only with ``HM_FULL=1``)
chest/test_chest.py::test_chest                 smoothing_spans, noise_accuracy, banks_and_cuts, reset_in_traffic,
                                                coherence_good_bursts, coherence_folded_bursts,
                                                coherence_threshold, cut_memory, live_cut_covers_replay,
                                                drop_between_symbols, cuts_beyond_memory,
                                                replay_cuts_in_flight (large and small build)
chest/test_chest.py::test_coherence_margins     the reference rule on 100 good and 100 folded bursts per case, four
                                                and two antennas
common/test_arith.py                            test_mult and test_cmult: real_products, complex_products
common/test_cordic.py::test_cordic              stream_against_model, reset_flushes_pipeline in both modes
common/test_delay.py                            test_delay and test_valid_delay: data_delay,
                                                valid_delay_with_reset
common/test_divider.py::test_divider            quotients, reset_mid_division
common/test_radix4_step.py::test_radix4_step    single_steps, chained_division, divisor_held, at ``Width`` 35 and 65
common/test_ram.py                              test_ram_sp and test_ram_1r1w: single_port, two_port
common/test_recip.py                            test_recip and test_normalize: recip_every_divisor,
                                                normalize_values, recip_reset_in_flight,
                                                normalize_reset_in_flight
common/test_reset_sync.py::test_reset_sync      assert_and_release, pulse_between_edges, with release only and
                                                with synchronized assertion
common/test_stream.py                           test_fifo and test_skid: ready_low_in_reset, full_throughput,
                                                random_traffic_with_resets
common/test_twiddle_mult.py::test_twiddle_mult  twiddle_products against the four-product formula
common/test_vector_fit.py::test_vector_fit      vector_fits, at ``InWidth`` 46 and 12
ctrl/test_ctrl.py::test_ctrl                    test_reset_values, test_access_types, test_validator_rules,
                                                test_commit_snapshot_and_busy, test_activation_rules,
                                                test_four_slots, test_sequencer_paths, test_preemption,
                                                test_aborts, test_collisions, test_apb_reset_alone,
                                                test_block_reset_alone, test_access_after_reset,
                                                test_commit_across_block_reset, test_random_traffic,
                                                test_power_and_clip_registers, test_open_burst_limit,
                                                test_drop_before_admission, test_replay_fit_and_abort,
                                                test_drop_holds_to_burst_end, test_replay_abort_then_overlap,
                                                test_drop_request_waits_over_cut, test_cut_names_slot,
                                                test_last_burst_after_preemption, test_rotation_check,
                                                test_replay_status_and_chest_errors,
                                                test_overflow_of_other_bursts, test_preemption_after_cut,
                                                test_cut_follows_window_shifts,
                                                test_new_burst_leaves_earlier_clip_drop,
                                                test_status_drops_after_dropped_candidate,
                                                test_preemption_after_replay_abort,
                                                test_frame_drop_covers_mask, test_ignored_cut_not_counted,
                                                test_replay_timeout_limit, test_weak_lock_guard (large and
                                                small build)
ctrl/test_plateau_model.py                      the PLATEAU limit against the detector model at 10 dB, at two
                                                thresholds for N = 128 and 512, and the former limit at 0x8000
                                                rejected and late
demap/test_demap.py::test_demap                 every_modulation, float_sign_and_saturation,
                                                framing_and_backpressure, full_rate, reset_mid_record
detect/test_detect.py::test_detect_large        coarse_start_error, restart_blinds_window over 1,000 bursts at
                                                N = 512, four antennas, 10 dB
detect/test_detect.py::test_detect_windows      the same run against every W from 8 to 16
detect/test_detect.py::test_detect_reset        reset_mid_plateau
detect/test_detect.py                           test_detect_candidate_window runs candidate_in_window on trains
                                                whose rising side stalls S: a narrow band (H = 32) at N = 2048 and
                                                512, bursts 0 to 64 or 0 to N vectors after the previous one at
                                                N = 2048 and 512, and at 10 dB (two 10 dB trains in
                                                ``make test-full``). Every coarse start within 7 vectors, and
                                                candidates and false alarms equal to the model's
detect/test_detect.py                           test_detect_tone_then_burst runs tone_then_burst: a CW tone of 6N
                                                vectors on four antennas at the burst level (N = 512, 10 dB), 2N
                                                of noise, then one burst. No candidate from the tone, one within
                                                7 vectors of the burst start, candidates and false alarms equal
                                                to the model's
eq/test_eq.py::test_eq                          combine_and_correct, hold_off, cut_and_abort, cut_after_frame_3,
                                                cut_during_readout, cut_truncates_record, cut_none_valid,
                                                aborts_held_output, aborts_back_to_back, open_burst_limit_aborts,
                                                live_cut_then_replay_cut, replay_cut_then_live_cut,
                                                recut_as_abort_enters_readout, recut_after_abort_issued,
                                                recut_after_replay_abort_issued, recut_as_abort_leaves,
                                                recut_fewer_after_other_record,
                                                recut_none_after_other_record, abort_slot_from_cut, bankless_frame_releases_nothing,
                                                single_antenna_release, ces_credit, full_load_credits,
                                                pilot_values, credit_contexts, live_beside_replay (large and
                                                small build)
fft/test_fft.py::test_transform                 one node per case: transform_sizes_and_antennas,
                                                transform_gaussian_and_small, transform_geometry_changes,
                                                transform_reset_mid_frame, transform_dropped_frames,
                                                transform_combining_set
fft/test_fft.py::test_scheduler                 one node per case: sched_just_in_time, sched_credits,
                                                sched_chest_wait, sched_chest_early, sched_cut,
                                                sched_cut_last_vector, sched_two_bursts, sched_lead_per_burst,
                                                sched_geometry_wait, sched_reset_mid_burst
fft/test_fft_sched.py::test_sched_shift         one node per case: shift_later_and_earlier,
                                                shift_under_backpressure, shift_dropped_with_burst,
                                                shift_reset_mid_burst, shift_near_decision
fft/test_fft_sched.py::test_sched_replay        one node per case: replay_free_slots, replay_credit,
                                                replay_bank_wait, replay_geometry, replay_withdrawn_after_cut,
                                                replay_credit_split, replay_last_credit_ces1,
                                                replay_live_full_load, replay_chest_early,
                                                replay_two_per_period, replay_live_drop, replay_live_2048
fine/test_fine.py::test_fine                    one node per case: test_mse_20db, test_edges_and_masks,
                                                test_abort, test_full_scale_2048, test_random_pairs
fine/test_fine_build.py::test_fine_build        antenna_ports: hm_fine as the top takes the build of the
                                                small and reduced defines (two antennas)
ingress/test_ingress.py::test_ingress           join_dc_power, stall_drop, rejoin_after_burst,
                                                dead_antenna_later_bursts, dead_antenna_reset_timeout_idle,
                                                dead_antenna_reset_timeout_skewed, rejoin_skewed_stream,
                                                clip_drop, agc_loop, agc_step_register, reset_mid_traffic,
                                                dc_freeze_timing, stall_cover, late_antenna_keeps_timing,
                                                second_stall_before_rejoin, clip_drop_during_stall,
                                                stall_timeout_maximum, skew_at_the_bound,
                                                realign_leaves_healthy_untouched, skewed_return_stays_late,
                                                fixed_skew_at_slow_rate
ingress/test_ingress.py::test_ctrl_drops        drop_sets_follow_bursts, covered_set_passed_whole
ingress/test_ingress.py::test_dc_residue        the DC remover costs under 0.2 dB of EVM and no bit error at
                                                N = 512, 30 dB and 64-QAM, at two offsets
test_dc_residue_detects_fast_loop               in ``ingress/test_ingress.py``, the same run with a 1,024-sample
                                                loop shows a loss above 1 dB, so the check above can fail
nco/test_nco.py::test_nco                       random_frames, landing_symbol, tone_continuity, reset_mid_frame
replay/test_replay.py::test_replay              test_exact_fill, test_frames_and_drops, test_back_to_back,
                                                test_release_timing, test_cuts, test_late_cut, test_timeout,
                                                test_reset_mid_replay, test_entries_full, test_drop_held,
                                                test_drop_while_fetching, test_random_traffic,
                                                test_random_traffic_second_seed (large and small build)
track/test_track.py::test_track                 cpe_and_snr, special_values, receiver_levels, period_two,
                                                pair_limit, slope_and_smoothing, shift_orders, both_contexts,
                                                reset_in_traffic, random_traffic
track/test_track.py::test_error_bounds          pair estimate, slope and period rates of the reference within
                                                the stated bounds against float64
==============================================  ======================================================================

Some unit tests check a stated figure of a review case:

=====================================  ===============================================================
cocotb test                            what it checks
=====================================  ===============================================================
chest coherence_good_bursts            good four-tap bursts at CP = N/16, 2% residual and 10 dB never
                                       fail the coherence check
chest coherence_folded_bursts          one-subcarrier folds at CP = N/16, N/8 and N/4 fail A + 2 clocks
                                       before the bank is ready, a folded replay is not checked
chest coherence_threshold              constructed estimates on both sides of E/4, with C real and at
                                       45 degrees
chest live_cut_covers_replay           a live cut with none valid drops the replayed CES frames of its
                                       burst that follow it and frees a replay bank taken before it
chest cuts_beyond_memory               late CES frames after six cuts take a bank, the next CES1 of the
                                       context frees it unless a data frame reached it, and the next
                                       burst estimates exactly, in both contexts
chest replay_cuts_in_flight            replayed CES frames after the live cut of their burst, two live
                                       cuts of later bursts and the replay abort take no bank, and the
                                       next replay and live bursts estimate exactly
ctrl test_validator_rules              PLATEAU (19) at the largest legal det_plateau and one more, at
                                       five thresholds for N = 128, 512 and the build's largest N,
                                       every plateau from 0xD000 on, lowest code wins
ctrl test_overflow_of_other_bursts     an overflow of an older burst, of a preempted burst's kept frame
                                       and of a burst cut by the timeout cuts it with cause 2, one
                                       beyond the cut is ignored, one in the clock of a preemption
                                       cuts again, and the cut goes ahead of a replay abort, with the
                                       counters and LB_RESULT
ctrl test_preemption_after_cut         a preemption after an antenna-loss, an overflow and a timeout
                                       cut cuts again with cause 1 when it keeps fewer symbols, and
                                       CNT_DROPPED_SYMBOLS adds the difference, while one that keeps
                                       more, or that locks in the clock in which the cut burst closes,
                                       does not cut
ctrl test_cut_follows_window_shifts    shift sums of +6 and -6 taken from the live frame requests move
                                       the preemption cut by one symbol, burst activity falls after the
                                       shifted end of the last symbol, and four later shifts on frames
                                       requested after the fall keep a_late_shift_bound quiet
ctrl drops after a false alarm         test_status_drops_after_dropped_candidate, STATUS.ANT_DROPPED
                                       keeps antenna 0, clipped in data symbol 3, through a candidate
                                       in data symbol 5 and its false alarm, and reads 0 after the fall
ctrl lock guard                        test_weak_lock_guard, record detector metric 0xF000 and
                                       acquisition metric 11762: detector 0x77FF in data symbol 3 and
                                       0x0100 with the cut search running are refused as missing locks
                                       with no cut or admission and MISSING_LOCK set, detector 0x2100
                                       with acquisition 9809 is refused, detector 0x7800 with
                                       acquisition 0x0100 preempts, a weak lock at 5N/2 is refused and
                                       one at 5N/2 - 1 preempts with none valid, a weak lock after the
                                       last symbol is admitted without a cut, one in the last N vectors
                                       of the last symbol preempts that symbol and one a vector earlier
                                       is refused, the closed record refuses detector 0x0100 with
                                       acquisition 9809, and a weak lock after an overflow cut or a
                                       coherence-check cut is admitted
ctrl preemption after a replay abort   test_preemption_after_replay_abort, S = 4, a replay abort that
                                       keeps 3 symbols, then a burst that started in data symbol 1
                                       locks and cuts the stored burst again to 1 symbol (CNT_ABORTS 2,
                                       CNT_DROPPED_SYMBOLS up by 3)
ctrl new burst after a clip drop       test_new_burst_leaves_earlier_clip_drop, two antennas, antenna 0
                                       clipped in data symbol 3 of b, b + 1 in data symbol 10 and
                                       antenna 1 late before the lock. The lock cuts b again to symbols
                                       0 to 9, and b + 1 is not cut (CNT_ABORTS 2)
acq test_frames_beyond_cut             stored, fallback and emitting data frames beyond a cut stop in
                                       the clock after it, the latest stop keeps (N - 1) n_act beats, a
                                       cut in the last vector reads the frame whole, and kept, CES,
                                       replay and other-burst frames run whole
eq recut after the abort record        burst cut at symbol 2, then cut at symbol 0 in the clock in
                                       which its abort record enters the readout, 30 clocks later
                                       behind a held output (live and replay abort) and in the clock in
                                       which the abort record is handed on: records 0 to 2 whole and
                                       bit-exact, one abort record naming symbol 2, one burst end, and
                                       ``cut_ignored_o`` high for exactly the clock after the second
                                       cut and low after the first
eq ignored report on a kept cut        replay_cut_then_live_cut reports the live cut that keeps more
                                       than the pending replay abort as ignored, and
                                       live_cut_then_replay_cut reports neither cut
ctrl ignored cut                       test_ignored_cut_not_counted, a preemption keeping 5 symbols
                                       after an overflow cut at 9 and a replay abort after an overflow
                                       cut at 5, both reported ignored: the cuts reach the cut bus, and
                                       CNT_ABORTS, CNT_DROPPED_SYMBOLS, CNT_REPLAY_TIMEOUTS, BURST_ABORT
                                       and LB_RESULT keep the counted cut's values. A counted cut whose
                                       report meets its burst's close in one clock shows in LB_RESULT
ctrl replay timeout limit              test_replay_timeout_limit, REPLAY_TIMEOUT at the limit, one below
                                       (raised to it), 1, 0 (off) and one above, at N = 128 with every
                                       antenna and at N = 512 with one, the register reading back as
                                       written and the limit moving with the active set
eq live_beside_replay                  N = 128, CP = 8, two antennas, output taking one beat in two:
                                       with two replay and three live records behind a held output,
                                       the live records and their credits leave ahead of the waiting
                                       replay record. Then no live frame waits for a credit beside a
                                       replay, every record is bit-exact and each burst in symbol order
fft transform_combining_set            each live frame's set taken at its last sample from the drop
                                       records (FFT section, Combining set), both builds
replay test_frames_and_drops           the time table keeps the set of the final descriptor, also for
                                       a drop inside a frame
ingress stall_drop, clip_drop          drop vectors of a late and of a clipping antenna, whole-burst
                                       drop of an antenna late at a burst start
track period_two                       M = 2 over 60 symbols: 30 updates, each at symbol d + 3
track pair_limit, shift_orders         branch choice up to 0.9 subcarrier, limited pairs, drift
                                       within a sample at 20 ppm over 1,023 symbols
track slope_and_smoothing              a window held 0.005 sample off with no drift (a constant pilot
                                       slope of about 5 LSB) at 25 dB: the slope is applied in at most
                                       3 of 60 frames
=====================================  ===============================================================

test_acquire[full] and test_lock_four_tap[9] are collected only with
``HM_FULL=1`` and carry the ``full`` mark, so ``make test-full`` runs them.

Top-level tests
---------------

Each test is a cocotb test in ``dv/tests/top/top_tests.py`` run by the pytest
node of the same name in ``dv/tests/top/test_top.py``. The last column names
the design-review finding that the test covers, where there is one.

=====================================  ===============================================================  ======
test                                   what it checks                                                   review
=====================================  ===============================================================  ======
test_smoke_burst                       one 64-QAM burst at 30 dB leaves as eight whole records
test_random_bursts_all_modulations     one (six) random burst per modulation at random offsets
test_back_to_back                      four (eight) bursts one prefix apart leave whole and in order;
                                       the first one starts 2N + 600 vectors after reset, past the
                                       detector's blind time
test_output_backpressure               one (two) burst each with random, bursty and long hold-off on    R5
                                       ``m_llr_tready``
test_rst_n_mid_traffic                 ``rst_n`` at a random beat inside a record, then an APB read     R7
                                       and the default set's stream in the first cycle after release;
                                       the burst that starts there falls in the detector's blind
                                       window and the model decides whether it is admitted; the next
                                       burst leaves whole as burst id 0 and the cut record is dropped
test_presetn_mid_traffic               ``presetn`` during a burst, records undisturbed, shadow reset,   S6
                                       APB access in the first cycle after release
test_random_initial_state              the smoke burst from three random initial states
test_register_access                   reset values, shadow read-back, PSLVERR on unmapped and
                                       misaligned addresses and on writes to read-only registers
test_register_rules                    byte strobes, reserved and write-only bits read zero, an
                                       access with PSLVERR changes nothing, a commit that waits for a
                                       streaming burst, BUSY for a second commit, a shadow write
                                       while a commit waits leaves the pending set alone
test_interrupt_and_w1c                 COMMIT_APPLIED, COMMIT_REJECTED, BURST_ADMITTED and BURST_DONE,
                                       ``irq`` against IRQ_STATUS and IRQ_ENABLE, W1C with a byte
                                       strobe low, LB_RESULT after a burst, CLEAR of the counters
test_commit_validation                 every reachable reason code with one illegal field, the old      R10
                                       set stays and the next burst runs on it
test_commit_one_cycle_before_burst     commits swept from two blocks before the candidate to just       R6
                                       after it, down to one cycle before; one tag per burst, and the
                                       old set from 64 clocks before the candidate on
test_clipping_one_antenna              full-scale clipping on antenna 1, drop flag, no bit error
test_stalled_antenna                   antenna 2 stops for good 100 vectors before two bursts; both     S1
                                       leave whole with the drop flag in every record, no bit error,
                                       every record equal to the model with antenna 2 late from that
                                       vector, and ANT_STALLED shows antenna 2
test_training_cut_by_new_burst         a training block cut halfway by a new burst at det_plateau 32    S4
                                       and 16 (N = 512), and at 16 with N = 128, CP = 8.
                                       ``[21-half]``, ``[21-end]`` and ``[21-miss]`` take N = 128,
                                       CP = 8, H = 52, the reset pilots, four antennas at R = 4 and
                                       det_plateau 21, with the cut 3 vectors after the first half of
                                       the second copy, 4 before its end and 24 before its end. The
                                       model must lock the cut block on its junction (N/2 early) in
                                       the four halfway cases, on its own start in ``[21-end]``, and
                                       not at all in ``[21-miss]``, where its coarse start is x - 2N.
                                       A locked cut block is admitted and cut with none valid. Every
                                       record, the last-burst registers of both bursts and the burst
                                       counters equal the model's, the new burst leaves whole, and
                                       each of its data symbols leaves within 2(N + CP)R + 600 clocks
                                       of its last sample (logged, not
                                       checked, in ``[16-n128]``). ``[repeat]`` sends a training block
                                       and then the same burst with the opposite sign at det_plateau
                                       8, so a candidate comes one clock before the fine estimate of
                                       the one before (``c_training_cut``). Only the last admitted
                                       burst delivers data, bit-error free and within the bound, every
                                       earlier one closes with none valid, and the counters agree
test_target1_acquisition               target 1 with 12 (200) bursts, each burst's coarse-start error   R11
                                       logged against the window, start, grid offset and frequency
                                       word of the first 3 (10) bursts equal to the model's
test_target2_fine_offset               target 2 with 24 (600) bursts, interval printed, front end of
                                       the first 3 (10) bursts equal to the model's
test_corner_offsets                    offsets midway between grid points and at N/4 - 0.5, each
                                       burst's start, grid offset and frequency word equal to the
                                       model's
test_small_build_smoke                 the smoke burst on the small build (two antennas)
=====================================  ===============================================================  ======

Counts in parentheses are those of ``HM_FULL=1``. ``make test-full`` runs
the full counts of test_target1_acquisition and test_target2_fine_offset
only. The other counts in parentheses run only when you set ``HM_FULL=1``
on a pytest command yourself. ``make test-full`` also runs
test_commit_one_cycle_before_burst and seeds 12 and 13 of
test_random_initial_state, which ``make test`` leaves out (Runs moved to
make test-full). The window advance of four
samples (S3) is exercised by every top-level test, because every record
passes through it. The window shift for larger drift is tested at the
scheduler's ports (``dv/tests/unit/fft/test_fft_sched.py``) and under
Tracking, FFT sizes and full load.

The commit sweep places each commit from the known burst timing. The
testbench notes the clock at which every sample vector is complete at the
antenna ports and takes the candidate vector from the model. The candidate
reaches hm_ctrl 35 clocks after that vector is complete: three for the
skid buffer, FIFO and head register, three for the join of four samples,
two for conditioning and the detector's 27. The first pass checks this prediction against a
back-to-back STATUS poll, and the edge that ends each commit's access phase
is measured on the APB signals.

The coarse start is not visible in a register, so target 1 takes each
burst's coarse-start error from the model's detector, run on that burst's
own stream led by 2N zero vectors. The timing error is LB_START against the
true start.

Tracking, FFT sizes and full load
---------------------------------

These cocotb tests are in ``dv/tests/top/tracking_tests.py``. The pytest
nodes in ``dv/tests/top/test_tracking.py`` run the FFT sizes, the full-load
latency and target 3, those in ``dv/tests/top/test_tracking_loop.py`` the
offset loop, the combined SNR and the slope, and those in
``dv/tests/top/test_tracking_drift.py`` the window shift. The three files
share the top-level Verilator build and run in parallel on their own
workers. Nodes named ``test_fullcount_*`` and the N = 128 and 2048
cases of target 3 are skipped in ``make test`` and run in ``make
test-full``. ``dv/tests/top/test_tracking_model.py`` holds the plain-pytest
self-tests of the tracking models and of the monitors: the landing rule,
the pair estimate and slope against their bounds, the closed loop and the
target 3 EVM of the bit-exact model against float64, a phase step and a
wrong word that the derotator monitor must flag, and late or missing
updates that the update check must flag.

===========================================  ================================================================
test in test_tracking_model.py               check
===========================================  ================================================================
test_landing_rule                            an update lands on the data frame it names, phase continuous
test_pair_estimate_within_bound              pair estimate within 2^-12 of the float ratio limited to [-1, 1]
test_measured_slope_on_a_line                a pure phase ramp gives its slope within one LSB plus the CORDIC
                                             error
test_closed_loop_converges_like_float        M = 2, 2% residual, no noise: one update per period, the word
                                             settles as in float64
test_target3_model_against_float             target 3's conditions at N = 128: the bit-exact loop within
                                             0.3 dB of the float64 EVM, two seeds
test_derotator_monitor_catches_a_phase_step  the monitor passes a continuous phase and flags a restart at 0 or
                                             a wrong word
test_update_period_check                     the check passes one update per period at d + 3 and flags a late
                                             or a missing one
===========================================  ================================================================

Every test runs two monitors of ``dv/tb/hm_monitors.py`` on the unit
boundaries inside ``hm_top``. The derotator monitor keeps its own copy of
both hm_nco contexts, fed by the frame descriptors into hm_nco and by the
frequency update stream, and applies each update at the data frame that
its ``symbol`` names. For every frame it derotates the first four vectors
and the last vector of the input beats with the phase that continuity
demands and compares them bit for bit with hm_nco's output, checks the word
in the output descriptor, and fails when a data frame overtakes a pending
update. The stream taps log the update, correction, window-shift and record
streams. After each burst the update stream must hold exactly one update per
estimation period of M symbols, with ``symbol`` = d + 3 for the period
ending at d, in the clock of the correction of d (R9).

The tests follow the closed loop when ``hm_top`` carries the
``window_shift_valid`` wire, and otherwise the open loop that the design
had before the loop was built (no update, slope 0). The bit-exact model
(``track.TrackContext``) and the float64 model (``float.Receiver`` with
``spec=True``) follow the Pilot tracker section: pair estimate, slope
filter, window shifts, and the offset loop with its branch choice and loop
gain of 1/2. Updates land three data symbols after their period in both.

=================================  ======================================================================  ======
test                               what it checks                                                          review
=================================  ======================================================================  ======
test_fft_size                      two bursts at N = 128, CP = 32, every record bit-exact with the
                                   model, phase continuity at every frame
test_fullcount_fft_size            the same for N = 128 to 2048 on the large build and 128 to 512 on the
                                   small build, each with CP = N/16 and N/4, six symbols per burst
test_fullcount_latency_2048        full load at N = 2048, CP = 128, W = 16, four antennas, S = 30: every   R1
                                   data symbol's last LLR within 2(N + CP)R + 600 clocks of its last
                                   sample, records bit-exact
test_fullcount_latency_2048_short  the same with S = 6                                                     R1
test_target3_evm                   target 3 at N = 512 (128, 512 and 2048): EVM of hm_eq's records
                                   within 0.5 dB of the float64 model
test_combined_snr                  N = 128, 30 dB, 2% drift, antenna gains 0, -3, -6 and +2 dB: mean       R8
                                   header SNR of the second half of the burst within 0.5 dB of the
                                   float model's ideal MRC SNR at the pilots
test_update_period                 N = 128, M = 2, 60 symbols, 2% drift, no noise: 30 updates, each        R9
                                   equal to the model's, and the commanded word settles within one
                                   period of the float model
test_pilot_span_ramp               N = 256, two pairs at the minimum legal span, 25 dB AWGN, no sampling   R10
                                   offset: band-edge EVM with the ramp within 0.2 dB of the ramp undone
test_window_drift_scaled           N = 128, CP = 8, one antenna, 255 symbols at 320 ppm (about 11 window   S3
                                   shifts): window within 2 samples of the symbols, records bit-exact,
                                   no bit error
test_fullcount_window_drift_128    the same over 1,023 symbols (45 samples, as many shifts as 20 ppm at    S3
                                   N = 2048)
test_fullcount_window_drift_2048   N = 2048, CP = 128, one antenna, 1,023 symbols at 20 ppm                S3
=================================  ======================================================================  ======

Results
~~~~~~~

Each figure comes from one run on a fixed seed. "main" is the design before
the residual-offset loop (commit 82c0545), and "loop" is the design with the
pilot tracker's loop, slope and window shift and the derotator's landing
rule (commits a099681 to d3c24e3, and again after merging main at 21c17f8 for
the N = 512 target 3, R8, R9, R10 and scaled S3 rows). Rows marked
e57bf47 were run again at that commit with ``HM_FULL=1``. Rows marked
"gate" were run with the slope gate of the Pilot tracker section (commit
87b4ae6). The seeds are
100 + 8 log2 N, plus 1 for CP = N/4, for the size sweep, 61 for R1,
300 + log2 N for target 3 and 111 for S3.

=============================================  ================================  ==================  ========================================================  ======
figure                                         test                              make target         result                                                    design
=============================================  ================================  ==================  ========================================================  ======
records at every size, large build             test_fullcount_fft_size           ``make test-full``  10 of 10 (N = 128 to 2048, CP = N/16 and N/4) bit-exact,    e57bf47
                                                                                                     12 records each, 2 updates, phase continuous
records at every size, small build             test_fullcount_fft_size           ``make test-full``  6 of 6 (N = 128 to 512, CP = N/16 and N/4) bit-exact,       e57bf47
                                                                                                     12 records each, 2 updates, phase continuous
records at N = 128, CP = 32, closed loop       test_fft_size                     ``make test``       8 of 8 bit-exact, 2 updates, phase continuous              loop
R1, worst data-symbol latency                  test_fullcount_latency_2048       ``make test-full``  17,100 clocks (first symbol) against 18,008; 10,042 at       e57bf47
                                                                                                     the end of the 30-symbol burst, 30 records bit-exact
target 3, N = 512                              test_target3_evm[9]               ``make test``       RTL -26.24 dB, float64 -26.21 dB, difference -0.03 dB      loop
target 3, N = 512                              test_target3_evm[9]               ``make test``       RTL -26.30 dB, float64 -26.27 dB, difference -0.03 dB      gate
target 3, N = 512, loop open                   test_target3_evm[9]               ``make test``       RTL -23.71 dB, float64 -26.21 dB, difference +2.50 dB      main
target 3, N = 128                              test_target3_evm[7]               ``make test-full``  RTL -23.39 dB, float64 -23.34 dB, difference -0.05 dB      e57bf47
                                                                                                     (one of two bursts, the other missed lock)
target 3, N = 512, two bursts                  test_target3_evm[9]               ``make test-full``  RTL -27.60 dB, float64 -27.58 dB, difference -0.02 dB      e57bf47
target 3, N = 2048, two bursts                 test_target3_evm[11]              ``make test-full``  RTL -27.41 dB, float64 -27.51 dB, difference +0.10 dB;     e57bf47
                                                                                                     120 records bit-exact, 30 updates
records at four sizes, closed loop             test_fullcount_fft_size           ``make test-full``  4 of 4 bit-exact (N = 1024, CP = 64; N = 2048, CP = 512;   loop
                                                                                                     small N = 128, CP = 8; small N = 512, CP = 128)
R8, header SNR against ideal MRC               test_combined_snr                 ``make test``       36.44 dB against 36.12 dB, +0.32 dB                        gate
R9, updates and convergence                    test_update_period                ``make test``       30 updates for 30 periods, each equal to the model's;      gate
                                                                                                     within 10% of the drift after 3 periods (float64 3);
                                                                                                     final error 2e-5 subcarrier (float64 2e-5)
R10, band-edge EVM with the ramp               test_pilot_span_ramp              ``make test``       -29.81 dB with, -30.47 dB without, +0.65 dB (bound 0.2)    loop
R10, band-edge EVM with the ramp               test_pilot_span_ramp              ``make test``       -30.46 dB with, -30.46 dB without, +0.00 dB (bound 0.2),   gate
                                                                                                     no slope applied in the 40 frames
S3, scaled, N = 128, 255 symbols, 320 ppm      test_window_drift_scaled          ``make test``       11.3 samples of drift, 11 shift orders, window within      gate
                                                                                                     0.96 sample of the symbols, 255 records bit-exact,
                                                                                                     no bit error
S3, scaled, N = 128, 1,023 symbols, 320 ppm    test_fullcount_window_drift_128   ``make test-full``  44.7 samples of drift, 44 shift orders, window within      gate
                                                                                                     1.00 sample of the symbols, 1,023 records bit-exact,
                                                                                                     no bit error
S3, N = 2048, 1,023 symbols, 20 ppm            test_fullcount_window_drift_2048  ``make test-full``  44.7 samples of drift, 44 shift orders, window within      loop
                                                                                                     0.98 sample of the symbols, 1,023 records bit-exact,
                                                                                                     no bit error (77 minutes)
=============================================  ================================  ==================  ========================================================  ======

The scaled S3 row was measured when test_window_drift_scaled ran 1,023
symbols. That case is now test_fullcount_window_drift_128, and
test_window_drift_scaled runs 255 symbols in ``make test``.

The S3 run at N = 2048 was started again at e57bf47 and stopped unfinished
after 1,000,000 of its about 9,000,000 clocks, with 108 of 1,023 records
received and no check failed by then. On the shared machine it advanced
500,000 clocks in about 10 minutes, so the S3 row is still from the loop
design.

Before the slope gate, the float64 model of the slope filter on the same
samples also lost 0.63 dB at the band edge in the R10 case, because the
filter converged to the constant bias that the channel estimate leaves in
the pilot slope. With the gate the slope stays 0 in that case.

Target 3 uses the phase-noise model of "A Phase Tracking Scheme Using
Iterative Estimation of Residual Frequency Offset in OFDM Systems"
(Takayama and Saba), Section 2, equations (1) to (4), at -30 dB with the
3 dB bandwidth times sample time of its Table 1 (50 kHz times 0.1 us), one
phase-noise process shared by the antennas. That letter simulates an
11-path channel, so the tests use the four-tap delays of "Frequency Offset
Estimation With Fast Acquisition in OFDM System", Section IV, with the
project's path gains of 0, -5, -9 and -12 dB, because the letter's gains
are illegible in the available copy (see Channel profile). The 2% residual
offset is a step of the transmitter's carrier by 0.02 subcarrier after the
training block, so acquisition sees none of it. The other conditions are
64-QAM, 60 data symbols, CP = N/4, M = 4, successive mode, four antennas
and 30 dB SNR per antenna. The requirement names no SNR, and 30 dB keeps
the EVM dominated by the offset and the phase noise. The float64 model
runs on the same ADC codes and starts from the burst start and frequency
word that the design acquired (CES1's descriptor at hm_nco), so both track
from the same initial error. EVM is the error power of the records' points
(Q3.12, 1.0 = 4096, as the Equalizer section states) against the sent
points, over all data subcarriers and symbols.

Reconfiguration, drop and statistics tests
------------------------------------------

These tests are in ``dv/tests/top/reconfig_tests.py``, run by the pytest
nodes of the same name in ``dv/tests/top/test_reconfig.py``. They send the
ADC codes in chunks. Every chunk starts with all antenna sources idle and
paced in step at one sample per R clocks of the set it is sent for, so a
test can change R between bursts and place a commit or a stall at a known
sample. The scoreboard in ``dv/tb/hm_reconfig.py`` ties each burst id, in
admission order, to the next planned burst and frees the id when that
burst is complete, which lets a run pass the 8-bit wrap of the id. It checks
every record against its burst's whole set: the tag, the fallback flag
(block mode), the beat count of the set's data subcarriers, zero lanes past
the modulation, the first and last flags, the antenna-drop flag, and the
hard decisions against the sent bits. A record decoded on another set gets
about half of its decisions wrong. At the end every symbol of every burst
must have left exactly once, or, for a cut burst, every symbol up to the
last valid one, followed by one abort record that names it. Records above
the last valid symbol are counted and dropped, as the interface document
allows. A new burst id is placed by its distance from the next expected id,
because a stored burst's records leave only with its replay, after the
records of later bursts.

LB_START and the mask-change vectors are counted in time indices, which are
not the instants at the ports. A change to an antenna mask with no joined
antenna in common drops the instants that the old lanes still hold (Ingress
section, Join), so the testbench finds the instant of every vector from the
clock of its first sample on hm_ingress's output and the clock at which each
instant is complete at the ports, and logs every change of the difference.
In the first eight bursts of seed 41 the changes from mask 0x3 to 0xc, 0xc to
0x2 and 0x2 to 0x9 each dropped one instant, so the last two bursts read
LB_START 3 below their instant, which an earlier version of the test took
for a timing error.

Target 4 also compares every record bit for bit with the model run on the
record's own chunk with the chunk's whole set, since the model runs one
antenna mask and sample period per stream. Every burst is led by 2N + 200
vectors of noise, so the detector's window holds only samples of the chunk
when the training block arrives. The test follows the DC state of every
antenna from reset across all chunks. An antenna that joins or leaves the
mask starts or stops updating its DC state at the first vector that holds
the new set. The activation clock depends on the detector's ``armed``
state, which the test does not model, so the test reads that vector from
the antennas of the vectors at hm_ingress's sample output. An antenna that
enters the mask starts late and can be substituted in its first vectors,
so its DC state follows from the first vector in which it is not. An
antenna that leaves in a change to a mask with no antenna in common stops
at the last vector that held it, because the one or two instants that the
change drops are drained in the join and never reach the DC update. A set
applied after a chunk's last vector takes effect with the next chunk. Other
activations are placed from the STATUS poll that first shows the commit
applied, which is enough because they do not touch the DC state. A
block-mode burst is modelled as stored or as fallen back according to the
flag in its records, and its replayed records are compared in the same way.
Every LLR and every header field, the SNR code included, must be equal.

The test used to place a mask change from the STATUS poll as well, which
repeats about every 19 clocks, and kept the DC state of a joining or
leaving antenna as a range that it modelled from both ends. A few vectors
of a data symbol move the state by up to 0.035 LSB, and a state between
the two ends crosses a rounding step at another sample of the next training
block than either end does, which changes the acquisition inputs. In the
first eight bursts of seed 41 the SNR code of burst 6, data symbol 2
(N = 2048, 256-QAM, antennas 0 and 3 joined at the end of the chunk
before), then differed from the model by one code. The first unit boundary
that differed was hm_ingress's output, in that burst's training block,
where antenna 3's Q correction was 1 LSB and the model's 0 (model state
0.476 LSB at the low end of a range 0.035 LSB wide). With the mask change
placed at its vector every conditioned sample and every record of the
same run is equal. The 18 data records that differed in the three earlier
100-burst runs, which allowed the SNR code to differ by two codes, were not
examined one by one. With ``HM_DC_PROBE=1`` the test
also compares every conditioned sample at hm_ingress's output, and the
``burst_active_i`` value that it sampled, with the model, and logs the first
difference of each antenna and chunk.

The latency of each data symbol is the clock of its record's last beat less
the clock at which the last useful sample of the symbol was complete at the
antenna ports. The bound is 2(N + CP)R + 600 clocks, and it applies to
records of successive processing only, so the records of a replay are not
timed.

=====================================  ===============================================================  ======
test                                   what it checks                                                   review
=====================================  ===============================================================  ======
test_target4_reconfiguration           target 4 with 8 bursts, or three runs of 100 with HM_FULL=1;     R6
                                       legal and illegal sets (one in four) that change N, CP, R,
                                       the antenna mask, modulation, M, the pilot map and block mode,
                                       committed at a random cycle in the noise ahead of a burst or
                                       after a burst's candidate; a second commit while one waits
                                       (BUSY); preemptions at a random point at least three symbols
                                       before the end; every record bit-exact with the model of its
                                       chunk and set; after every step the counters, the last-burst
                                       registers, STATUS and IRQ_STATUS against the scoreboard
test_r2_minimum_gap                    full load, from N = 2048 (CP = 128) to a smaller burst whose     R2
                                       training block starts G_min of the Latency section after the
                                       old burst's last sample, rounded up to a whole vector: to
                                       N = 128 with CP = 8 after 16 and after one old data symbol,
                                       to N = 128 with CP = 32 and to N = 512 with CP = 32 after 16;
                                       every symbol within the bound, the new CES1 request logged
                                       against A_max
test_r2_short_gap                      to N = 128 with gaps of 2,224, 1,032 (the detector's window      R2
                                       valid again), 1,000 and 0 clocks and to N = 512 with no gap;
                                       at and above 2N + 1 vectors every record whole, correct and
                                       exactly once, latency reported; below it the burst may be
                                       lost, but nothing wrong may leave
test_r3_preempt_after_boundary         a full-load 2048-point burst cut 4 vectors after the end of      R3
                                       data symbol 1; the new CES1 request within 2N + 20 CP + 470
                                       clocks of its last training sample, the abort record naming
                                       symbol 1, the counters and interrupts
test_corner_cases                      two commits one cycle before a predicted candidate (the burst    R6
                                       keeps the old set), two training blocks cut off at a random
                                       point by a new burst, offsets midway between grid points and
                                       at the guaranteed edge at N = 128 and 512, placed at random
test_antenna_drop                      per antenna, five bursts: a stall in mid-burst, clipping         S1
                                       between bursts, a stall from before a burst to after it,
                                       clipping in mid-burst and a clean burst, so that every drop is
                                       followed by a burst that must combine the antenna again; the
                                       record flags, ANT_DROPPED and ANT_STALLED during and after the
                                       burst, CNT_ANT_DROPS, CNT_CLIPSi, IRQ ANT_DROP and LB_RESULT
test_timeouts                          ANT_STALLED rising the programmed stall timeout (40 and 200
                                       clocks) after an antenna stops outside a burst, and
                                       ANT_DROPPED with ANT_STALLED 100 clocks after one stops in a
                                       burst, with CNT_ANT_DROPS, IRQ ANT_DROP and LB_RESULT.ANT_DROP;
                                       the burst timeout (3,000)
                                       cutting a burst whose input stops in a prefix, with cause 4;
                                       an input stop inside a frame cut as an overflow; the loss of
                                       every antenna of a two-antenna burst (a stall and clipping),
                                       with cause 3; BURST_TIMEOUT 0 with the input paused 9,000
                                       clocks in a prefix, and the burst finishing whole
test_interrupt_causes                  all ten interrupt causes raised, with ``irq`` low while its
                                       enable is clear, high when set, low with every other enable,
                                       and low after W1C; every counter after its events, and CLEAR;
                                       latency is logged but not checked, because target 4 and R2
                                       check it
test_agc_loop                          the gain code after noise at five levels that reach every row
                                       of the AGC table, with STEP 1, 2, 4 and 3, against the model
                                       with each change limited to STEP, and no change while ENABLE
                                       is clear; ANT_POWERi and CNT_CLIPSi of every antenna after
                                       each level against the ingress model
test_partial_mask_bit_exact            one burst each on antenna 2 alone (N = 512, 256-QAM), antenna 0
                                       alone at R = 5 (N = 128, 16-QAM) and antennas 0, 1 and 3
                                       (N = 256, 64-QAM), every LLR against the bit-exact model
=====================================  ===============================================================  ======

Late antennas
~~~~~~~~~~~~~

These tests are in ``dv/tests/top/stall_tests.py``, run by the pytest node
test_late_antenna in ``dv/tests/top/test_stall.py``. They run at N = 128
with the smallest prefix (CP = 8), four antennas and R = 4, so the join has
no spare clock (stall_block_replay runs at R = 8). The source of a late antenna delivers nothing from its first
missing vector to the end of the burst's chunk, or until it comes back in
step with the others after the burst, and every record is compared with the
model run with zeros in place of that antenna's samples over those
vectors. A late antenna is always made late in the 8 vectors between two
frames, so no frame that combines it holds a substituted zero. The frames
after the drop keep the antenna's lane, which carries zeros.

At full load the frames queue behind acquisition, so a frame can be
requested long after its first useful sample. The tests therefore read the
clock at which each frame request is taken at hm_top's frame-request
handshake and give it to the model. Only live requests are read, because a
replay frame combines the set of its live frame. The model needs that clock
only for a frame in which every antenna would leave, because every other
frame takes its set at its last sample. The test places the drop 9 clocks after the
missing vector arrived at the ports (K + 3 clocks to the vector start and
two more to the drop, Ingress section) and warns when a drop lands within
4 clocks of a request. The latency of each data symbol is measured from
the arrival of its last useful sample on a healthy antenna.

=====================================  ===============================================================
test                                   what it checks
=====================================  ===============================================================
stall_two_late                         STALL_TIMEOUT 0xFFFF; antenna 1 late before data symbol 1 and
                                       antenna 2 before data symbol 3 of an 8-symbol 16-QAM burst;
                                       every record equal to the model, every data symbol within
                                       2(N + CP)R + 600 = 1,688 clocks, ``s_ant_tready`` of antennas 0
                                       and 3 never low, ANT_DROPPED 0x6 and ANT_STALLED 0 late in the
                                       burst, CNT_ANT_DROPS 2
stall_rejoin                           STALL_TIMEOUT 1,000; antenna 2 late before data symbol 2 and
                                       back in step with the others 40 vectors after the burst's last
                                       useful sample, where it is realigned; ANT_DROPPED and
                                       ANT_STALLED 0x4 late in the burst and 0 after it; the next burst
                                       is whole on every antenna with no antenna-drop flag; both
                                       bursts equal to the model, ``s_ant_tready`` of antennas 0, 1
                                       and 3 never low, CNT_ANT_DROPS 1
stall_with_clip                        CLIP_LIMIT 2; antenna 1 late before data symbol 1 and six
                                       clipped samples on antenna 3 before data symbol 3; ANT_DROPPED
                                       0xa, CNT_ANT_DROPS 2, every record equal to the model
stall_block_replay                     block mode at R = 8, the heaviest load at which a four-antenna
                                       block-mode set is accepted; antenna 1 late before data symbol 2;
                                       the burst is stored (fallback 0), every replayed record equal to
                                       the model with the antenna-drop flag from data symbol 2 on,
                                       ANT_DROPPED 0x2, CNT_ANT_DROPS 1
preempt_clip_not_inherited             CLIP_LIMIT 2; six clipped samples on antenna 3 before data
                                       symbol 1 of a burst that a second burst cuts in data symbol 3;
                                       the first burst's records and abort record equal to the model,
                                       every record of the second burst without the antenna-drop flag
                                       and equal to the model, CNT_ANT_DROPS 1, and the second burst
                                       within the latency bound although the input ring was reading a
                                       frame of the first burst beyond the cut (row D5)
=====================================  ===============================================================

Antenna drops
~~~~~~~~~~~~~

These tests are in ``dv/tests/top/drop_tests.py``, run by the pytest node
test_antenna_drop in ``dv/tests/top/test_drop.py`` on the large build. They
use the harness and port watch of the late-antenna tests, so the clock at
which each frame request is taken is given to the model. Only the first
request of a frame counts, because a replay frame is requested again with
its live first_time. A clip drop is made with CLIP_LIMIT 0, so that one
full-scale sample places it exactly.

Every record is compared with the model. Every data symbol of a
successive-mode burst must leave within 2(N + CP)R + 600 clocks of the
arrival of its last useful sample on a healthy antenna, and ``s_ant_tready``
of a healthy antenna must never fall. A data symbol whose first vector comes
after the drop must carry the antenna-drop flag, and the model decides the
symbols around the drop. Each test also reads ANT_DROPPED late in the burst, every counter,
LB_RESULT and IRQ_STATUS.

=====================================  ===============================================================
test                                   what it checks
=====================================  ===============================================================
clip_at_symbol_boundary                one clipped sample on antenna 3 at the first vector of data
                                       symbol 3, N = 128, CP = 8, four antennas at R = 4 (full load),
                                       8 symbols of 16-QAM
clip_at_symbol_boundary_2048           ``make test-full`` only; one clipped sample on antenna 2 at the
                                       first vector of data symbol 1, N = 2048, CP = 128, four
                                       antennas at R = 4 (full load), 2 data symbols
late_antenna_2048                      antenna 1 late from the first vector of data symbol 1, N = 2048,
                                       CP = 128, antennas 0 and 1 at R = 4, 2 data symbols
late_antenna_block                     antenna 1 late from the first vector of data symbol 3 of a
                                       block-mode burst, N = 128, CP = 8, two antennas; the burst is
                                       stored and replayed whole (10 replay frames, no fallback)
late_inside_symbol_block               as late_antenna_block, with antenna 1 late in the middle of data
                                       symbol 3, whose frame leaves the antenna out and is flagged
live_drop_beside_replay                block burst A (N = 128, CP = 8, four antennas, R = 8, 28
                                       symbols), then successive burst B of 12 symbols whose antenna 3
                                       is late from the first vector of CES1 while A replays. B must
                                       stay within its bound of 2,776 clocks, A's replay frames must be
                                       taken after B's first sample, and A must either replay whole
                                       (30 frames) or close by a replay timeout with cause 5 and its
                                       counters
clip_on_last_symbol                    one clipped sample on antenna 1 at the first vector of the last
                                       data symbol, otherwise as clip_at_symbol_boundary
clip_between_ces                       one clipped sample on antenna 2 at the first vector of CES2, N =
                                       128, four antennas at R = 8; CES1 must be requested before the
                                       drop and CES2 after it, so the channel estimate takes the
                                       antennas of both frames, and every data record is flagged
late_in_training                       antenna 2 late from the middle of the training block, N = 128,
                                       four antennas at R = 8; the burst locks on the others, the
                                       antenna is dropped when the burst starts and every data record
                                       is flagged
live_drop_beside_replay_2048           ``make test-full`` only. Block burst A (N = 2048, CP = 128,
                                       two antennas, R = 4, 2 symbols, a full store), then successive
                                       burst B of 4 symbols with 20 full-scale samples on antenna 1
                                       from vector 1,000 of its CES1 at the reset CLIP_LIMIT of 8, so
                                       that B is active and its CES1 frame is requested after the
                                       drop. A replay frame of A must be taken after B's last training
                                       sample and A must replay whole. B must stay within its bound of
                                       18,008 clocks, and every record of B is flagged and equal to the
                                       whole-stream model
=====================================  ===============================================================

Drops inside a frame and preemption of block-mode bursts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests are in ``dv/tests/top/drop_symbol_tests.py``, run by the pytest
node test_drop_symbol in ``dv/tests/top/test_drop_symbol.py`` on the large
build, with the harness and port watch of the antenna-drop tests. A drop
is placed against the last vector that a frame reads, 4 vectors before the
end of its symbol (FFT and frame scheduler section, Combining set). The
record of the first frame that reads the drop vector and every later record
must carry the antenna-drop flag, every record must equal the model, and at
35 dB every record, the affected one included, must decode with no bit
error. A successive-mode drop inside a frame lands in an on-time data
symbol past the acquisition backlog (symbol 28 of 30 at N = 128, 16 of 18 at
N = 2048). The test checks that the frame was requested before the drop
took effect, or after it for a drop just past the frame, so that the set
taken at the request and the set taken at the last sample differ.

Block mode needs a free FFT slot in every symbol period (validator rule
REPLAY_SLOT), so four antennas cannot run block mode at full load. The
block-mode tests at N = 128 use four antennas at R = 8, and the one at
N = 2048 uses two antennas at R = 4 with two data symbols, the only
block-mode set at that size that the store holds.

The preemption tests join a block-mode burst and a new burst of the same set
at a chosen vector, measured so that the new burst's cut reaches hm_acq at
a chosen beat of the read of the old burst's data frame. The test reads
hm_acq's frame beats, descriptors and cuts inside hm_top and fails when the
cut lands elsewhere. The vector read in the clock after the cut is found
from the beats out by then and the two reads in flight behind them (the
first beat leaves 3 clocks after its request is taken, Acquisition
section). The new burst always finds the store too full and falls back, so
it must meet the latency bound of 2(N + CP)R + 600 clocks. The test also
checks the stop rule of the input ring: a data frame beyond the cut must end
with the read issued in the clock after the cut, its last beat 3 clocks
after the cut, unless that read is in its last vector, when the frame is
read to its end and the transform must cancel it within
n + 6 floor((n - 1)/2) + 17 clocks of the cut (FFT section, Cancelled frames).

The held-output tests cut a successive burst instead. The LLR output holds
from the read of the frame of the last valid data symbol L, lets the record
of symbol L - 2 leave at a measured clock, which starts data frame L + 1
late, and opens again 100 clocks after the cut (400 at N = 2048). The cut
must land in the last vector of data frame L + 1 with all three live
credits held and the records of L - 1 and L still waiting, the transform
must cancel the frame, and every data symbol of the new burst must meet the
latency bound. The cut burst's held records are exempt from the bound.

=====================================  ===============================================================
test                                   what it checks
=====================================  ===============================================================
late_mid_symbol                        antenna 2 late 32 vectors before the last vector of the frame
                                       of data symbol 28, N = 128, CP = 8, four antennas at R = 4
                                       (full load), 30 symbols of 16-QAM; records flagged from 28
late_last_vectors                      as late_mid_symbol, late at the frame's second-last vector
late_after_window                      antenna 2 late at the first vector after the frame of data
                                       symbol 3 of 8, whose request comes after the drop behind the
                                       acquisition backlog; the frame keeps the antenna, and records
                                       are flagged from 4
late_mid_symbol_block                  antenna 1 late 32 vectors before the last vector of the frame
                                       of data symbol 3 of a stored burst, four antennas at R = 8, six
                                       symbols; the replay takes all 8 frames and combines the live
                                       sets
late_last_vector_block                 ``make test-full`` only; as late_mid_symbol_block, late at the
                                       frame's last vector
clip_mid_symbol                        20 full-scale samples on antenna 0 at CLIP_LIMIT 8, the ninth
                                       32 vectors before the last vector of the frame of data symbol
                                       28, otherwise as late_mid_symbol
late_mid_symbol_2048                   ``make test-full`` only; as late_mid_symbol at N = 2048,
                                       CP = 128, data symbol 16 of 18
late_last_vectors_2048                 ``make test-full`` only; as late_last_vectors at N = 2048,
                                       CP = 128, data symbol 16 of 18
late_mid_symbol_2048_block             ``make test-full`` only; antenna 1 late 512 vectors before the
                                       last vector of the frame of data symbol 0 of a stored burst of
                                       two symbols, N = 2048, CP = 128, two antennas at R = 4
late_last_vectors_2048_block           ``make test-full`` only; as late_mid_symbol_2048_block, late at
                                       the frame's second-last vector
preempt_fallback_at_frame_start        a stored 30-symbol burst fills the store, the next burst of the
                                       same set falls back, and a third burst cuts it while the ring
                                       reads one of the first three vectors of the frame of data
                                       symbol 3; N = 128, CP = 8, four antennas at R = 8; every record
                                       equal to the model
preempt_stored_at_frame_start          a stored 16-symbol burst cut while the ring reads one of the
                                       first three vectors of the frame of its data symbol 4; the cut
                                       burst replays up to its last valid symbol and closes with its
                                       abort record
preempt_stored_in_last_vector          as preempt_stored_at_frame_start, the ring reading the frame's
                                       last vector after the cut, so the frame is read to its end;
                                       every source holds for 4 clocks 272 vectors into the new burst
preempt_stored_in_second_last_vector   as preempt_stored_in_last_vector with a hold of 7 clocks, the
                                       ring reading the frame's second-last vector, so the frame stops
preempt_held_in_last_vector            a successive 16-symbol burst at N = 128, CP = 8, four antennas
                                       at R = 4, 16-QAM, cut 20 vectors after data symbol 8 while the
                                       output holds records 7 and 8; the cut lands in the last vector
                                       of data frame 9, every record equal to the model
preempt_held_in_last_vector_2048       ``make test-full`` only; as preempt_held_in_last_vector at
                                       N = 2048, CP = 128, ten symbols, cut after data symbol 6
=====================================  ===============================================================

Without the combining set taken at the last sample, the drop cases leave the
affected record unflagged (at N = 128, record 28 of late_mid_symbol had
header SNR 81 against the model's 113). Without the ring's stop of stored and
fallback frames, the frame beyond the cut gave all 512 beats and the new
CES1 read started 379 clocks after the cut in preempt_stored_at_frame_start
(507 in the fallback case), against 30 clocks with the stop. The latency
bound held in every preemption case at R = 8 (worst 1,007 clocks against
2,776). With both changes merged, the nine ``make test`` cases, test_drop.py and
test_stall.py passed, and the five ``make test-full`` cases passed with the
combining-set change alone.

With the output cancel, the nine cases above and preempt_held_in_last_vector
passed, and preempt_stored_in_last_vector found its frame cancelled. In
preempt_held_in_last_vector the transform cancelled data frame 9 38 clocks
after the cut, the new CES1 read started 46 clocks after it and the worst
data symbol of the new burst took 1,626 clocks against 1,688. On the RTL
before the cancel the same test failed, with the CES1 read 199 clocks after
the cut and 1,779 clocks. preempt_held_in_last_vector_2048 passed with the
cancel 54 clocks after the cut, the CES1 read 62 clocks after it and 17,154
clocks against 18,008, and failed before it (2,062 clocks and 19,154).

Preemption after an earlier cut, and activity after window shifts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests are in ``dv/tests/top/recut_tests.py``, run by the pytest node
test_recut in ``dv/tests/top/test_recut.py`` on the large build, with the
harness and port watch of the antenna-drop tests. The preemption cases use
N = 128, CP = 8, two antennas (mask 0x3) at R = 4 and 20 data symbols.
Burst b + 1 starts in the middle of data symbol 10 of burst b, so the lock
of b + 1 must keep symbols 0 to 9 of b. The output is held from 100 to 520
vectors after b + 1's start, so that b's record is still open when b + 1
locks (about 432 vectors after its start). b's abort record must name
symbol 9, LB_RESULT must show 10 symbols and cause 1 when b closes, and
CNT_ABORTS must count both cuts. The model takes the earlier cut from the
test (``Options.cuts``), because it does not time antenna losses or
timeouts, and applies the preemption rule on top of it.

==================================  ==================================================================
test                                what it checks
==================================  ==================================================================
preempt_after_antenna_loss          CLIP_LIMIT 0, one clipped sample on antenna 0 in the prefix of
                                    data symbol 3, and antenna 1 late from 300 vectors after b + 1's
                                    start, after its candidate and before its lock; the antenna-loss
                                    cut keeps 12 symbols, and every record of both bursts is equal
                                    to the model, CNT_ANT_DROPS 2
preempt_after_timeout               BURST_TIMEOUT 2,000; every source holds for 3,000 clocks before
                                    the first vector of b's data symbol 12, so the timeout cut keeps
                                    12 symbols before b + 1's candidate
late_in_shifted_window              N = 128, CP = 8, two antennas at R = 4, 255 QPSK symbols from a
                                    transmitter clock 250 ppm slow, so the last frame is moved later
                                    by several window shifts; antenna 1 late 2 vectors after the
                                    nominal end of the last data symbol, inside the moved window.
                                    Only the last record is flagged, the design's shift sum of the
                                    last frame equals the model's, CNT_ANT_DROPS 1 and LB_RESULT
                                    ANT_DROP 1
test_model_preemption_after\_       plain pytest; the model cuts b again when the earlier cut keeps
earlier_cut                         12 symbols and the preemption 10, and keeps an earlier cut of 8
test_model_cut_search_with_shifts   plain pytest; with three later shifts landed by the lock, the
                                    model's cut search drops the symbol whose moved window reaches
                                    the new burst's start. The new candidate has exactly half of the
                                    record's detector metric, and one with one less is refused
test_model_activity_end_moves       plain pytest; the model's burst activity ends at e(S - 1) + σ
==================================  ==================================================================

On the RTL that cuts a burst again at the lock and follows the landed
shifts, preempt_after_timeout and late_in_shifted_window pass (36 s and
136 s of simulation and model on a shared machine). The last frame of
late_in_shifted_window is moved 8 samples later in the design and in the
model, so the late vector lies 2 vectors before the end of its window. In
preempt_after_antenna_loss b + 1 was first cut at its admission with none
valid and cause 3, because the antenna-loss check of the new stream record
read the earlier burst's drop set for one clock (design review, D16). With
that fixed it passes as well (7 tests of test_recut.py in 161 s). On the RTL
before the cut-again change all three fail: b's abort record names data symbol 11, and the
record of the last symbol of the drift case has no antenna-drop flag.

Statistics after a second cut
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests are in ``dv/tests/top/recut_stats_tests.py``, run by the pytest
node test_recut_stats in ``dv/tests/top/test_recut_stats.py`` on the large
build, with the harness and port watch of the antenna-drop tests. Probes at
the ports of hm_eq, hm_chest and hm_replay inside ``hm_top`` time the cuts,
the records handed to hm_demap, the burst ends, the replay takes and the CES
frames, so that each test can report whether its case was reached.

The first three tests use the stream of preempt_after_timeout, so the burst
timeout cuts b to 12 symbols long before b + 1 locks, and b + 1 started
inside b's data symbol 10. They differ in where the output is held, and so
in where b's last records and its abort record are when b + 1 locks. The
abort record that leaves gives the symbols that b delivered. The model is
run with the cut that this record shows (``Options.final_vectors`` when
the lock left b alone), and LB_RESULT, read as soon as b closes,
CNT_ABORTS and CNT_DROPPED_SYMBOLS must describe the same output: one cut
with cause 4 and 12 symbols, or two cuts with cause 1 and 10 symbols. The
replay-abort tests apply the same rule with the abort's symbols and cause
5, and take the abort's symbols from the replay frames taken before it, as
the Replay section fixes them (``Options.replay_aborts``).

========================================  ====================================================================
test                                      what it checks
========================================  ====================================================================
recut_records_waiting                     output held after record 8 of b until 520 vectors after b + 1's
                                          start, so records 10 and 11 wait in their slots at the lock; b
                                          delivers 10 symbols, CNT_ABORTS 2, CNT_DROPPED_SYMBOLS 10, LB_RESULT
                                          cause 1
recut_abort_in_readout                    output closed after 62 of the 97 beats of b's record 11, so the rest
                                          fills hm_demap and hm_eq's output buffer and the abort record enters
                                          the readout at the timeout cut, before b + 1 locks; expected failure
recut_after_abort_left                    output not held, so b's abort record leaves during the stall and
                                          b + 1's lock cuts nothing; b delivers 12 symbols, CNT_ABORTS 1,
                                          CNT_DROPPED_SYMBOLS 8, LB_RESULT cause 4
preempt_after_replay_abort                stored b with mask 0x1 and 3 data symbols, REPLAY_TIMEOUT 1,500,
                                          b + 1 starting 30 vectors before the end of b's data symbol 1,
                                          output held, every source held for 5,000 clocks 40 vectors after b's
                                          last sample. b's replay takes data frames 0 and 1 and times out,
                                          then b + 1 locks and cuts b again to symbol 0: records equal to the
                                          model, CNT_ABORTS 2, CNT_DROPPED_SYMBOLS 2, CNT_REPLAY_TIMEOUTS 1,
                                          LB_RESULT cause 1
replay_abort_in_readout                   the same with an occupied half-width of 10 and two pilot pairs, so
                                          that both 17-beat records and the abort record fit after the readout
                                          and the abort record is in it when b + 1 locks; expected failure
replayed_ces1_after_cut                   N = 512, CP = 32, four antennas at R = 8, W = 8. Stored a (3
                                          symbols) holds the replay behind a held output, a set with S = 1 is
                                          committed, then stored b and b + 1 starting 20 vectors before b's
                                          last sample, which cuts b with none valid. Every source stops 6
                                          vectors before the end of b + 1's training block until b's replayed
                                          CES1 is taken, and the output opens. The CES1 frame must reach
                                          hm_chest after the cut, take no bank and raise no ``error_o``; b
                                          closes with one abort record with none valid, CNT_CHEST_ERRORS 0,
                                          and the records of a and b + 1 equal the model
test_model_preemption_after_replay_abort  plain pytest; with a replay abort that keeps 2 symbols the model
                                          cuts b again to 1 with cause 1, and one that keeps 1 stays with
                                          cause 5, in both cases replaying with the word of live frame S + 1
test_model_lock_after_final_record        plain pytest; a lock after the vector given in
                                          ``Options.final_vectors`` leaves an earlier timeout cut of 12
                                          symbols, and one before it cuts again to 10
========================================  ====================================================================

Before hm_ctrl counted only the cuts that hm_eq takes, both cases failed
on one fault, the second cut of a burst whose abort record is already in
hm_eq's readout (Equalizer section, Cuts and abort records). hm_eq ignores
the cut and the records leave whole with the earlier abort record, while
hm_ctrl counted the cut. In recut_abort_in_readout 73 of the 97 beats of
b's record 11 had been handed to hm_demap at the timeout cut (clock
12,558), b + 1 locked at 14,369 and b closed at 14,846. b delivered
symbols 0 to 11 and an abort record naming 11, equal to the model, while
LB_RESULT read 0x0021000a (10 symbols, cause 1), CNT_ABORTS 2 and
CNT_DROPPED_SYMBOLS 10 against 12 symbols, cause 4, 1 and 8. In
replay_abort_in_readout the replay aborted at clock 8,021 after data
frames 0 and 1, b + 1 locked at 11,624 and b closed at 12,102. b delivered
symbols 0 and 1 and an abort record naming 1, while LB_RESULT showed 1
symbol and cause 1, CNT_ABORTS 2 and CNT_DROPPED_SYMBOLS 2 against 2
symbols, cause 5, 1 and 1.

The other tests pass on this release. In recut_records_waiting b + 1 locked
at clock 14,377 with neither of b's records 10 and 11 at hm_demap, and b
closed at 14,911 with an abort record naming 9. In recut_after_abort_left b
closed at 12,602 and b + 1's CES1 request was taken at 14,392, with no
second cut on the cut bus. In preempt_after_replay_abort the replay aborted
at clock 8,021 keeping 2 symbols, the replay cut reached hm_eq at 8,102 and
the preemption at 11,624, and b closed at 12,167 with symbol 0 and an abort
record naming 0. In replayed_ces1_after_cut b's replayed CES1 was taken at
clock 88,219, the cut with none valid reached hm_chest at 89,608 and the
CES1 frame at 90,313, 705 clocks later. No bank was taken for b in the
replay context, ``error_o`` stayed low and ``a_replay_cut_remembered`` was
quiet, so the replayed CES1 of a burst marked as cut is reached at the top
level. Each run takes 16 to 58 CPU seconds (``build/cpu_seconds.csv``).

Register coverage
~~~~~~~~~~~~~~~~~

Each row of the register map in the interface document is checked by the
tests below. "Scoreboard" means that the value is compared with the count or
field that the scoreboard derives from the stimulus and the records.

=========================  ===================================================================================
register                   checked by
=========================  ===================================================================================
ID, BUILD                  test_register_access (constant values, PSLVERR on write)
CTRL                       ENABLE and COMMIT in every top-level test; CLEAR in test_interrupt_and_w1c and
                           test_interrupt_causes
STATUS                     COMMIT_BUSY, COMMIT_WAITING, RESULT and REASON in test_register_rules,
                           test_commit_validation and after every step of test_target4_reconfiguration (BUSY
                           from a second commit); ACTIVE_SLOT against LB_ID wherever LB_ID is checked;
                           SEQ_STATE, STREAMING, ANT_DROPPED and SLOT_HELD zero between bursts in target 4,
                           ANT_STALLED too except for an antenna that entered the mask after the chunk's last
                           vector; STREAMING's fall timed in test_timeouts; ANT_DROPPED and ANT_STALLED in
                           test_antenna_drop and test_timeouts
REPLAY_STATUS              reset value in test_register_access; STORE_FREE and REPLAY_PENDING in the replay
                           tests
IRQ_STATUS and ENABLE      every cause raised, masked and cleared in test_interrupt_causes; the exact set after
                           every target-4 step; W1C with a byte strobe low in test_interrupt_and_w1c
AGC                        TARGET, STEP and ENABLE in test_agc_loop, the code holding while ENABLE is clear
DROP                       STALL_TIMEOUT 40, 100, 200 and 256 in test_timeouts and test_antenna_drop,
                           1,000 and 0xFFFF in test_late_antenna; CLIP_LIMIT 8, and 2 in
                           test_late_antenna
BURST_TIMEOUT              3,000 and 0 (off) in test_timeouts
REPLAY_TIMEOUT             test_replay_timeout (replay tests)
ACQ_LOCK                   0xFFFF (every candidate misses lock) and 0x4000 in test_interrupt_causes
CFG_TAG to CFG_PILOTi      shadow read-back in test_register_access; every field committed and checked in
                           the records of test_target4_reconfiguration
CNT_BURSTS to CNT_REJECTS  scoreboard after every step of target 4 and after every case of the other
                           reconfiguration tests; each one after its own event in test_interrupt_causes
CNT_CLIPSi                 against the ingress model after every level of test_agc_loop; scoreboard (clipped
                           samples sent on active antennas) in every reconfiguration test
CNT_REPLAY_TIMEOUTS        test_replay_timeout; zero in every reconfiguration test
CNT_COHERENCE_FAILS        reset value in test_register_access; the failed checks in test_coherence_check
CNT_CHEST_ERRORS           reset value in test_register_access; zero after test_coherence_check
LB_ID to LB_FREQ           scoreboard after every target-4 step and in test_corner_cases, R2 and R3 (id,
                           slot, tag, start within two time indices, coarse offset within 1.5 grid points, frequency
                           within 0.1 subcarrier); equal to the model in test_target1_acquisition, read
                           once LB_ID shows VALID with the id of the burst admitted last
LB_RESULT                  symbols, CAUSE 0, 2, 3 and 4, FALLBACK, ANT_DROP, DONE and SNR after every target-4
                           step and in test_timeouts, test_antenna_drop and test_interrupt_causes; CAUSE 5 in
                           test_replay_timeout; CAUSE 1 in test_lb_result_after_preemption; CAUSE 6 in
                           test_coherence_check
ANT_POWERi                 against the ingress model after every level of test_agc_loop
=========================  ===================================================================================

Last-burst registers and coherence check
----------------------------------------

These cocotb tests are in ``dv/tests/top/status_tests.py``, run by the
pytest nodes of the same name in ``dv/tests/top/test_status.py``. The
model applies the coherence check of the channel estimator specification
when a test asks for it: a live burst whose adjacent-bin correlation C and
energy E give 4 max(\|C_re\|, \|C_im\|) + 2 min(\|C_re\|, \|C_im\|) < E is
cut with none valid before any record.

==================================  ====================================================================
test                                what it checks
==================================  ====================================================================
test_coherence_rule_boundary        the model's rule at five values of C: E equal to 4 max + 2 min
                                    passes, one more fails, E = 0 passes
test_coherence_rule_ratio           2,000 angles of C: \|C\| / E = 0.2236 always fails, 0.25 never
test_coherence_fold_in_model        N = 128, CP = N/16, H = 51, four antennas, 30 dB, flat and four-tap
                                    channel, 20 bursts each: every good burst passes, every burst
                                    folded by +1 or -1 subcarrier fails
test_lb_result_after_preemption     N = 128, CP = 16, full load, S = 20: a burst cut 4 vectors after
                                    its data symbol 5 by a newer burst. Read as soon as the abort
                                    record is out, LB_ID names the cut burst and LB_RESULT shows its
                                    kept symbols, CAUSE 1 and DONE. After the newer burst, LB_* show
                                    it with CAUSE 0, and the counters and interrupts match
test_coherence_check                N = 128, CP = N/16, four antennas, flat channel, 40 dB: five bursts
                                    whose carrier steps after the training block by +0.04, -0.03, +1.0,
                                    +0.02 and -1.0 subcarrier. The two whole-subcarrier steps leave only
                                    an abort record with none valid, the others every record, bit-exact
                                    with the model, SNR code included. LB_ID names the last
                                    burst, LB_RESULT shows CAUSE 6 with 0 symbols, and the counters show
                                    CNT_COHERENCE_FAILS 2, CNT_ABORTS 2, CNT_DROPPED_SYMBOLS 12 and
                                    CNT_CHEST_ERRORS 0, with BURST_ABORT set
==================================  ====================================================================

A fine estimate that folds by a whole subcarrier cannot be produced from
the training block alone at the ports, because acquisition would have to
pick a grid point two or more steps off. The step of 1.0 subcarrier after
the training block leaves the CES symbols shifted by one bin, as such a
fold does, which is what the check measures. The steps of +0.04 and -0.03
subcarrier lie beyond the 0.029 subcarrier that the former rotation rule
allowed at CP = N/16, so they show that good bursts at the smallest prefix
now pass.

A burst cut by the check stops streaming when the failure reaches
hm_ctrl, so ``burst_active`` falls there and the DC estimate of hm_ingress
updates again long before the burst's nominal end. The model releases the
DC state at that clock too. It is computed from the candidate through the
acquisition, fine-estimate, transform and channel-estimator latencies on an
idle transform. Two of these steps are given only roughly by the
specifications, the CES1 request after the fine estimate and the path from
hm_chest's failure pulse to the sequencer, so the model takes the 28 and 11
clocks measured in this test at N = 128 with four antennas. A cut while
other frames wait in the transform is not modelled to the clock. A model that kept the DC frozen to the nominal end gave the
next burst (+0.02 subcarrier) a frequency word 2,006 LSB off, through its
training-block pairs, and header SNR codes one off on data symbols 0 and 3.

Band edges, narrow bands and sampling drift
-------------------------------------------

These cocotb tests are in ``dv/tests/top/signal_tests.py``, run by the
pytest nodes of the same name in ``dv/tests/top/test_signal.py`` on the
large build. They need no bit-exact model. Each record's hard decisions
(the sign of every LLR) are compared with the bits that the transmitter
sent, and the errors are counted by burst, data symbol and subcarrier.
Burst ids are matched to the sent bursts in order of first appearance.
Every run has the idle watchdog of 400,000 clocks and fails after
40,000,000 clocks in any case. The nodes of the sampling-drift test marked
``full`` run only in ``make test-full``.

==================================  ====================================================================
test                                what it checks
==================================  ====================================================================
test_smoothing_band_edges           N = 128, CP = 16, H = 52, four antennas, flat channel, 0.1
                                    subcarrier offset, S = 8, two bursts 100 vectors apart per case.
                                    [qam64] and [qam256]: the reset pilots at 45 dB and spans 3, 5
                                    and 7. [edge_pilots_snr]: 64-QAM with pairs at -52, -2, 1 and 51
                                    (on the first and last occupied bins and beside DC), spans 3, 5
                                    and 7, at 45 and 36 dB. Every case has no bit error, and the mean
                                    SNR code of every burst lies within 3 dB of the SNR of one
                                    combined subcarrier of the stimulus, 10 log10(n_act N / 2H) dB
                                    above the SNR per antenna and sample
test_edge_pilots_256qam             N = 128, CP = 17, H = 36, pairs at -36 and 35, 256-QAM, span 1,
                                    flat channel, S = 8, signal 10 dB below full scale, three seeds of
                                    four bursts (six for antenna 0 without noise) at random offsets. Four antennas and antenna 0 alone,
                                    each without noise (only the ADC rounding) and at 64 dB: no bit
                                    error
test_narrow_band_bursts             N = 128, CP = 16, P = 2, QPSK, span 1, S = 6, four antennas,
                                    35 dB, reset detector and lock settings. [h4_p2] H = 4, pairs at 3
                                    and -4. [h8_p2] H = 8, pairs at 6 and -8. A set is committed over
                                    an applied one. If it is rejected, STATUS shows RESULT 2 with a
                                    reason, the active slot stays, CNT_REJECTS is 1, COMMIT_REJECTED
                                    is set and a burst of the old set leaves whole under its tag. If
                                    it is applied, ten bursts two symbol periods apart are admitted
                                    once each (CNT_BURSTS 10, ten burst ids), none is cut, each
                                    leaves symbols 0 to 5, and no bit is wrong. [h32_p2] H = 32,
                                    pairs at -32 and 31, and [h32_p4] H = 32, pairs at -32, -11, 10
                                    and 31, the narrowest band that the NARROW_BAND rule accepts,
                                    must be applied and then meet the same checks
test_sample_clock_drift             sample clocks 20 ppm apart either way, 35 dB, four antennas,
                                    span 1, CP = N/8, one burst. Map a (pairs off the centre) with
                                    16-QAM: N = 512, H = 223, pairs at -211, -162, -109 and 82, S = 24
                                    in ``make test`` and S = 40 in ``make test-full``; N = 2048,
                                    H = 895, pairs at -850, -653, -438 and 331, S = 12. Map b (two
                                    pairs at each band edge) with QPSK: N = 512, pairs at -223, -212,
                                    211 and 222, S = 90; N = 2048, pairs at -895, -850, 849 and 894,
                                    S = 24. Every symbol leaves with no bit error
==================================  ====================================================================

Burst onsets
------------

These cocotb tests are in ``dv/tests/top/burst_onset_tests.py``, run by the
pytest node test_burst_onset in ``dv/tests/top/test_burst_onset.py``. Each
case commits one set with QPSK, smooth_span 1, the reset detector settings
(det_threshold 0x4000, det_plateau 16) and ACQ_LOCK 0x4000, and sends three
bursts at 35 dB per antenna on a fixed seed, unless its row gives other
figures. The first burst has no carrier offset and the others have offsets
drawn over the guaranteed range. A case with several seeds sends one train
per seed, one after the other. Each train has the 2N + 600 noise vectors
ahead of its first burst and the 600 after its last that it has when sent
alone, and it repeats that train sample for sample. The LLR output is
always ready. The test reads LB_ID every 256 clocks and the other
last-burst registers whenever a new burst has closed, so it sees the
registers of every burst. For every sent burst it checks:

* exactly one burst id whose LB_START lies within N/2 vectors of the burst's
  start, and LB_START within two vectors of it,
* LB_RESULT with S symbols, CAUSE 0 and DONE, and the set's tag in LB_ID,
* records of data symbols 0 to S - 1 in order, with the tag and the first and
  last flags, no abort record, and hard decisions equal to the sent bits.

CNT_BURSTS must rise by the number of bursts sent, CNT_MISSING_LOCKS,
CNT_ABORTS and CNT_DROPPED_SYMBOLS must not rise, and no burst id may start
away from every sent burst. Every record and the LB_START, LB_COARSE and LB_FREQ of every
burst are then compared with the bit-exact model (``HM_BIT_EXACT=0`` turns
this comparison off).

Before it sends the stream, the test runs an older peak rule of the
detector on it in floating point. The peak is the sum of \|P\|^2 over three
vectors and a later vector takes it only when it is larger by more than
1/N. This rule is written out in the test and does not follow the Detector
section when that changes. By default the candidate settles once no vector
has taken the peak for 16 vectors, the rule of a detector that does not
wait for the apex. The cases marked gated below use the gated candidate
rule instead, with a hold of max(16, N/16) vectors and the gate sum D. The
case fails as not reached unless its rule puts the coarse start of at least
one of its bursts more than W/2 - 1 vectors from the burst start, so every
case keeps the onsets that such a detector loses. The check does not
predict what the RTL does.

==================================  ====================================================================
test_burst_onset node               case
==================================  ====================================================================
[a_n2048_h32]                       ``make test``, large build, N = 2048, CP = 256, H = 32, pairs at
                                    -32 and 31, four antennas at R = 4, S = 2, W = 16, bursts one
                                    symbol period apart
[b_n512_h50_small]                  ``make test``, small build, N = 512, CP = 64, H = 50, pairs at -50,
                                    -18, 17 and 49, antenna 0 at R = 4, S = 1, W = 16, each burst 0 to
                                    64 vectors (35 and 36 on its seed) after the last sample of the
                                    burst before
[b_n2048_h200]                      ``make test-full``, as b_n512_h50_small on the large build at
                                    N = 2048, CP = 256, H = 200, pairs at -200, -70, 69 and 199 (gaps
                                    of 47 and 61)
[b_n1024_cp183]                     ``make test-full``, N = 1024, CP = 183, H = 123, pairs at -123, -75,
                                    -27, 26, 74 and 122, antenna 0 at R = 5, S = 1, W = 8, each burst
                                    on the vector after the last sample of the burst before
[a_n1024_h32]                       ``make test-full``, as a_n2048_h32 at N = 1024, CP = 128
[a_n2048_h44]                       ``make test-full``, as a_n2048_h32 with H = 44, pairs at -44 and 43
[a_n2048_h36]                       ``make test-full``, as a_n2048_h32 with H = 36, pairs at -36 and 35
[w_n2048_h895_w8]                   ``make test-full``, as a_n2048_h32 with the widest band, H = 895,
                                    pairs at -895, -298, 298 and 894, S = 1 and W = 8, gated rule
[a_n2048_h53_cp512]                 ``make test``, as a_n2048_h32 with CP = 512, H = 53, pairs at -53
                                    and 52, S = 1, two bursts at 30 dB, gated rule
[b_n1024_cp183_trains]              ``make test-full``, as b_n1024_cp183 with trains of 14 bursts on
                                    seeds 4 and 5 (28 bursts), gated rule
==================================  ====================================================================

The figures below are from one run of each node on the RTL of commit
fe326ec (gated candidate), on two workers of a shared machine. Every
admitted burst had LB_START equal to its start, no bit error and every
record, LB_START, LB_COARSE and LB_FREQ equal to the model.

==================================  ====================================================================
test_burst_onset node               result
==================================  ====================================================================
[a_n2048_h32]                       3 of 3 bursts admitted, 6 records, 126 s
[b_n512_h50_small]                  3 of 3 bursts admitted, 3 records, 23 s
[b_n2048_h200]                      3 of 3 bursts admitted, 3 records, 86 s
[b_n1024_cp183]                     3 of 3 bursts admitted, 3 records, 57 s
[a_n1024_h32]                       3 of 3 bursts admitted, 6 records, 89 s
[a_n2048_h44]                       3 of 3 bursts admitted, 6 records, 111 s
[a_n2048_h36]                       3 of 3 bursts admitted, 6 records, 132 s
[w_n2048_h895_w8]                   expected failure (README, known issues): bursts 0 and 2 miss lock
                                    (CNT_MISSING_LOCKS 2), because the
                                    model's coarse start for them lies 4 vectors before the start,
                                    outside the window of W = 8; burst 1 is received whole, with
                                    LB_FREQ 912,551,427 against the model's 912,551,428; 114 s
==================================  ====================================================================

The gated nodes were run on the RTL of commit fff6fbe, which has the gated
candidate rule of fe326ec, and fail there as shown below. The times are
those of the simulation, with the large build already compiled. In the
model the coarse start of every burst that misses lock lies where the gated
rule puts it.

==================================  ====================================================================
test_burst_onset node               result on fff6fbe
==================================  ====================================================================
[a_n2048_h53_cp512]                 fails: both bursts miss lock (CNT_MISSING_LOCKS 2), coarse start 17
                                    vectors late; 46 s
[b_n1024_cp183_trains]              fails: bursts 11 and 17 (burst 11 of seed 4, burst 3 of seed 5)
                                    miss lock, coarse start 5 and 6 vectors early. The other 26 are
                                    received whole and equal to the model; 234 s
[w_n2048_h895_w8]                   fails (run while it was marked as an expected failure): bursts 0
                                    and 2 miss lock, coarse start 4 vectors early; 59 s
==================================  ====================================================================

The nodes below were then run on fff6fbe merged with the detector commit
77d52d9, which takes the peak from \|P\| - 7E/16 with the magnitude from a
vectoring CORDIC. All of them pass. Every burst was admitted once with
LB_START equal to its start and no bit error, and every record, LB_START,
LB_COARSE and LB_FREQ was equal to the model. The expected-failure mark of
w_n2048_h895_w8 was removed for this run. The other nodes of make test-full
were not run on it.

==================================  ====================================================================
test_burst_onset node               result on fff6fbe with 77d52d9
==================================  ====================================================================
[a_n2048_h32]                       3 of 3 bursts admitted, 6 records, 80 s
[b_n512_h50_small]                  3 of 3 bursts admitted, 3 records, 13 s
[a_n2048_h53_cp512]                 2 of 2 bursts admitted, 2 records, 46 s
[b_n1024_cp183_trains]              28 of 28 bursts admitted, 28 records, 308 s
[w_n2048_h895_w8]                   3 of 3 bursts admitted, 3 records, 83 s
==================================  ====================================================================

Narrow bands at the dispersive-channel settings
-----------------------------------------------

These cocotb tests are in ``dv/tests/top/own_symbols_tests.py``, run by the
pytest nodes of ``dv/tests/top/test_own_symbols.py``. They check the
NARROW_BAND rule of the Control unit specification (Validation) at the
detector and lock settings that the Acquisition section gives for a
dispersive channel. The set is N = 128, CP = 16, H = 32, QPSK, span 1,
S = 6, every antenna of the build, ``det_threshold`` 0x2000 and
``det_plateau`` 16, with two pilot pairs whose outer bins lie at most two
bins inside the band edges (lower pair at -32 to -30, upper pair at 29 to
31, drawn from the seed). ACQ_LOCK is written to 0x2000 after the commit.
Bursts are two symbol periods (288 vectors) apart, each with its own
offset over the guaranteed range and its own AWGN level between 25 and
60 dB, and the LLR output is always ready.

Every burst of a train and the gap before it are drawn from a generator
seeded by the seed and the burst's number. A run of bursts f to f + n - 1
therefore repeats those bursts of the 60-burst train sample for sample,
with 856 vectors of noise ahead of the first. A probe polls the last-burst
registers and CNT_BURSTS every 16 clocks and logs each admission and each
burst that closes, with its start placed against the sent bursts. A run passes only when:

* CNT_BURSTS rises by the number of bursts sent, and the records carry
  exactly that many burst ids,
* CNT_ABORTS, CNT_DROPPED_SYMBOLS, CNT_OVERFLOWS, CNT_COHERENCE_FAILS and
  CNT_CHEST_ERRORS do not rise,
* every burst closes once in the last-burst registers, with LB_START equal
  to its sent start (within 8 vectors), CAUSE 0 and 6 symbols,
* every burst id leaves symbols 0 to 5 once, in order, with no abort
  record, and every hard decision equals the sent bit.

No bit-exact model runs. CNT_FALSE_ALARMS and CNT_MISSING_LOCKS are logged
and not checked, because a candidate that is dropped before admission cuts
nothing.

=====================================  ===============================================================
test                                   what it checks
=====================================  ===============================================================
test_own_symbols_short                 one burst of a train: [large_s7_b2_1] burst 2 of seed 7 on the
                                       large build (40.6 dB, pairs at -30 and 30), [small_s4_b41_1]
                                       burst 41 of seed 4 on the small build (45.6 dB, pairs at -32
                                       and 29), and [small_s7_b2_1] burst 2 of seed 7 on the small
                                       build, whose own lock in data symbol 4 comes after its last
                                       record has left
test_own_symbols_train                 ``make test-full`` only. The whole train of 60 bursts, seeds 1,
                                       3, 4 and 7 on the large build and 2, 3, 4, 7 and 13 on the
                                       small
=====================================  ===============================================================

The short cases are the bursts of these trains whose own CES2 or data
symbols locked and were admitted a second time on the release before the
repair, and the trains hold the seeds of every such burst found in seeds 1
to 7. In seed 13 on the small build the own lock of burst 52 is admitted
after that burst has closed and is then cut by the next burst. The
antennas of the small build receive the same samples as antennas 0 and 1
of the large build on the same seed, so a seed does not give the two
builds independent noise.

Four-tap channel at N = 512
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cocotb test ``own_symbols_taps`` checks the same promise in the
four-tap channel, for which the Acquisition section (Decision) asks for
ACQ_LOCK 0x2000 or lower. The set is N = 512, CP = 64, H = 32, two pilot
pairs at -32 and 31 or four at -32, -11, 10 and 31, QPSK, span 1, S = 6,
every antenna of the build at R = 4, ``det_threshold`` 0x2000 and
``det_plateau`` 16. ACQ_LOCK (0x2000 or 0x1000) is written after the
commit. Every burst passes the four-tap channel of the Acquisition section
with Rayleigh taps drawn per antenna and burst, gets AWGN of 15 or 20 dB per
antenna and its own offset over the guaranteed range. Bursts are 1,152
vectors (two symbol periods) apart, and the LLR output is always ready.
The generator of each burst is seeded by the seed, the burst's number, the
pilot count and the SNR, so a run of some bursts repeats them sample for
sample, as above.

In this channel a burst can miss lock, lock up to 12 vectors late on a
later path, and lose bits in a fade, and the symbols of a burst that missed
lock can raise a false lock that nothing guards against. A burst whose
LB_START lies within 16 vectors of a sent start is therefore counted as
that burst, and a run passes only when:

* every such burst closes once, with CAUSE 0 and 6 symbols, and leaves
  symbols 0 to 5 once, in order, with its tag, one beat per data
  subcarrier, the first and last flags, no abort record and at most 15%
  wrong hard decisions,
* no other burst is admitted with a start between the start of such a burst
  and the end of its last data symbol,
* at least three quarters of the sent bursts are admitted at their own
  start,
* CNT_BURSTS rises by the number of bursts that close, every burst id in
  the records closes in the last-burst registers, CNT_ABORTS and
  CNT_DROPPED_SYMBOLS agree with the cut bursts there, and CNT_OVERFLOWS
  and CNT_CHEST_ERRORS do not rise.

False locks outside these spans, missing locks and false alarms are logged
and not checked. The test uses no scoreboard ranking, because a missing lock
would shift the order of the burst ids.

The seeds were picked by hand with the front end of the receiver model
(detector, acquisition and fine estimate), from seeds 1 to 30 of each
setting on the small build and 1 to 15 on the large. In every picked train at least one
burst has an own lock that the lock guard of this release admits, and every
burst that locks at its start has its fine offset within half a subcarrier
of the sent one, so that a coherence cut of a true burst cannot stand in for
the outcome checked here.

=====================================  ===============================================================
test                                   what it checks
=====================================  ===============================================================
test_own_symbols_taps_short            burst 0 of the train of seed 4 on the small build at ACQ_LOCK
                                       0x2000, 15 dB and four pairs, whose own data symbol 0 locks
                                       2,337 vectors after its start with 0.59 of its lock metric
test_own_symbols_taps_train            ``make test-full`` only. Whole trains of 20 bursts on the small
                                       build, one seed for each ACQ_LOCK, SNR and pilot count (table
                                       below), the seed of the short case among them
test_own_symbols_taps_large            ``make test-full`` only. Burst 12 of the train of seed 6 on the
                                       large build at ACQ_LOCK 0x2000, 20 dB and four pairs, whose own
                                       data symbol 1 locks 3,077 vectors after its start with 0.62 of
                                       its lock metric
=====================================  ===============================================================

The table gives, for every node of test_own_symbols, the bursts that an own lock preempted
(LB_RESULT symbols and CAUSE 1) and the own lock that was then admitted,
with the ratio of its acquisition lock metric to that of its burst in the
model. Every own lock that was admitted was then cut by the coherence check
(CAUSE 6) with none valid. The second column is the RTL whose lock guard
compares the acquisition metrics (Control unit section, Burst end and
cuts), the third the RTL whose guard compares the detector's candidate
metrics. Every burst of every train was admitted at its own start on both.
The run times are those of the passing runs, one simulation each on the
small build, or on the large build for the last row, without the build.

==========================================  ==================================================  ==========  ======
node                                        guard on the acquisition metrics                    guard on    run
                                                                                                detector    time
                                                                                                metrics
==========================================  ==================================================  ==========  ======
taps_short[small_2000_15db_p4_s4_b0_1]      burst 0 to 0 symbols by its data symbol 0 (+2,337,  passes      10 s
                                            0.59)
taps_train[small_2000_15db_p2_s12_b0_20]    burst 9 to 0 symbols by its CES2 (+1,756, 0.71)     passes      170 s
taps_train[small_2000_15db_p4_s4_b0_20]     burst 0 as in the short case, burst 17 to 1 symbol  passes      190 s
                                            by its data symbol 1 (+2,951, 0.62)
taps_train[small_2000_20db_p2_s3_b0_20]     burst 3 to 3 symbols by its data symbol 3 (+4,439,  passes      145 s
                                            0.89)
taps_train[small_2000_20db_p4_s23_b0_20]    burst 11 whole, then its data symbol 4 (+4,615,     passes      140 s
                                            0.80) admitted after its close
taps_train[small_1000_15db_p2_s13_b0_20]    burst 2 to 3 symbols by its data symbol 3 (+4,471,  passes      165 s
                                            0.60)
taps_train[small_1000_15db_p4_s5_b0_20]     burst 8 to 0 symbols by its data symbol 0 (+2,440,  passes      190 s
                                            0.54), burst 15 to 3 symbols by its data symbol 3
                                            (+4,431, 0.59)
taps_train[small_1000_20db_p2_s20_b0_20]    burst 13 to 3 symbols by its data symbol 3          passes      145 s
                                            (+4,354, 0.68), burst 15 to 2 symbols by its data
                                            symbol 2 (+3,475, 0.50)
taps_train[small_1000_20db_p4_s27_b0_20]    burst 0 to 1 symbol by its data symbol 1 (+2,898,   passes      140 s
                                            0.52)
taps_large[large_2000_20db_p4_s6_b12_1]     burst 12 to 1 symbol by its data symbol 1 (+3,077,  passes      10 s
                                            0.62)
==========================================  ==================================================  ==========  ======

Replay tests
------------

These tests are in ``dv/tests/top/replay_tests.py``, run by the pytest nodes
of the same name in ``dv/tests/top/test_block_replay.py`` on the large build.
The nodes whose names begin with test_small run the store tests on the small
build instead. The model follows a stored burst through its live pass, takes
the word that its last live frame L left hm_nco with, and replays frames 0 to L at their live
positions with that word, phase 0 at CES1, a fresh channel estimate from the
replayed CES1 and CES2, and the slope tracking of the replay context with no
offset loop. A block-mode burst is stored when (2 + S) N n_act fits the
store that the model holds free at its admission. The model cannot follow
the free FFT slots that a replay finds, so it takes a held entry as released
one frame per symbol period after its live pass. Where that matters the
tests keep the bursts far enough apart, or read the outcome from the records
and check it against the rule.

Every test that runs the model compares each record with it bit for bit
(header and LLRs) and requires every model record to leave. Besides that,
every test checks the following:

* the records of each burst leave in symbol order, each symbol once, with an
  abort record only at the end and only after the record of the symbol it
  names, and no record is cut unless the test resets the block,
* the fallback flag of every record header, and LB_RESULT (symbols, cause,
  fallback and done) of the last burst,
* CNT_BURSTS, CNT_MISSING_LOCKS, CNT_ABORTS, CNT_DROPPED_SYMBOLS,
  CNT_OVERFLOWS and CNT_REPLAY_TIMEOUTS against the plan of the test,
* the replay frames at hm_nco through the derotator monitor: every frame from
  0 to L replayed once, each at the first_time of its live frame, each with
  ``desc.freq`` of live frame L, which must equal the model's word, and no
  frame past L,
* stored bursts replay oldest first, so no record of a stored burst leaves
  before the last record of an older stored one.

The tests read the free store and the pending replay from REPLAY_STATUS.
A probe polls it all through the test, so a fall of REPLAY_PENDING is seen
up to 16 clocks late, and the polls pause while a reset is applied. On RTL
whose hm_ctrl lacks the rotation-check input that came with the register,
they read ``store_free_o`` and ``replay_pending_o`` of hm_replay instead. No
register shows replay takes, cuts or aborts, so the tests find the hm_replay
instance inside hm_top by its ports and note the clocks of those events
there. A test fails when hm_top has no such instance.

Every legal burst needs a multiple of 128 samples of store, and the
validator rejects a set that needs more than the whole store, so the
one-sample-over case at the top level is a burst that needs 128 samples
more than the store left free by a held entry. The unit test covers the
single sample.

======================================  ==================================================================  ======
test                                    what it checks                                                      review
======================================  ==================================================================  ======
test_store_exact_fill                   N = 128, CP = 16, two antennas: burst A (S = 30) stored, then
                                        burst B (S = 30) of the same geometry that needs exactly the free
                                        store; both replayed, fallback 0 everywhere, 64 replay frames
                                        taken, ``store_free_o`` down to 0 and back to 16,384 at the end
test_store_one_over                     the same with B at S = 31, 128 samples over: B in successive mode,
                                        fallback in every header of B, LB_RESULT.FALLBACK, the FALLBACK
                                        interrupt and ``irq``, 32 replay frames taken
test_small_store_exact_fill             the exact fill on the small build: N = 128, CP = 16, one antenna,
                                        A and B at S = 14 fill the 4,096-sample store, 32 replay frames
                                        taken, ``store_free_o`` down to 0 and back to 4,096
test_small_store_one_over               the same with B at S = 15, 128 samples over: fallback in every
                                        header of B, LB_RESULT.FALLBACK, the FALLBACK interrupt and
                                        ``irq``, 16 replay frames taken
test_r4_full_store_then_geometry        N = 512, two antennas, S = 14 fills the store, then a commit to     R4
                                        four-antenna 128-point successive traffic (CP = 8): the commit
                                        waits (COMMIT_WAITING), A's 16 frames are taken, and the set
                                        applies only after the last of them and after
                                        ``replay_pending_o`` falls; A's 14 records leave once and
                                        bit-exact, no replay timeout, and two 128-point bursts follow
                                        with no bit error (their latency is logged)
test_r5_replay_backpressure             N = 128, one antenna, S = 100 under output hold-off (5,000 clocks   R5
                                        on, 3,000 off): 102 replay frames, every LLR bit-exact, records
                                        in order, none lost or cut, no timeout
test_fullcount_r5_replay_backpressure   the same with random, bursty and no backpressure, one node each     R5
test_s5_commit_under_block_traffic      N = 128, CP = 32, two antennas, R = 4, S = 20, bursts 1,000 clocks  S5
                                        apart (6 bursts), a commit to N = 256 in the
                                        third burst: at least one burst stored before the commit, none
                                        stored among those that start after it, every symbol once with
                                        no bit error, and the set applies within the bound of the
                                        Control unit section (the 128-point bursts that arrive after it
                                        are not detected by the new set and are not checked).
                                        test_fullcount_s5_commit_under_block_traffic sends 16 bursts
test_live_burst_during_replay           N = 256, CP = 64, two antennas: block burst A, then a successive    R4
                                        burst B of the same geometry that arrives while A's frames are
                                        still being taken; every data symbol of B within
                                        2(N + CP)R + 600 clocks, both bursts bit-exact
test_live_ahead_of_replay_128           N = 128, CP = 8, four antennas at R = 8: block burst A with S = 30   R4
                                        fills the store exactly, then a successive burst B (S = 12) of the
                                        same geometry 60 vectors after A, with the output always ready.
                                        Every symbol of B within 2(N + CP)R + 600 clocks, all 32 replay
                                        frames taken and some of them after B's first sample, no replay
                                        timeout, every record bit-exact.
                                        test_fullcount_live_ahead_of_replay_2048 runs the same at
                                        N = 2048, CP = 128, two antennas at R = 4, A with S = 2 (the
                                        store exactly full) and B with S = 4
test_preempted_block_burst              N = 128, CP = 16, one antenna, S = 40, random output
                                        backpressure: block burst A, then burst B with 4 data symbols
                                        that burst C cuts while A replays. A is untouched, B replays up
                                        to symbol 3 (6 frames) and closes with its abort record, C is
                                        stored and replayed, CNT_ABORTS 1 and CNT_DROPPED_SYMBOLS 36
test_replay_timeout                     REPLAY_TIMEOUT = 1,500, output held from A's last sample: one
                                        abort record after the last data frame taken, LB_RESULT cause 5,
                                        CNT_REPLAY_TIMEOUTS, CNT_ABORTS, CNT_DROPPED_SYMBOLS, BURST_ABORT
                                        and ``irq``, and ``abort_valid_o`` in the clock after the
                                        1,500th idle clock that follows the last take's frame
test_rst_n_during_replay                ``rst_n`` inside a replayed record of a stored burst: no abort
                                        record and no later record of that burst, the cut record
                                        dropped, hm_replay empty after release, and a burst that needs
                                        the whole store (N = 512, two antennas, S = 14) is stored as
                                        burst 0 and replayed bit-exact
test_presetn_during_replay              ``presetn`` alone for 6 clocks inside a replayed record (N = 128,
                                        two antennas, S = 30): IRQ_ENABLE, IRQ_STATUS and the shadow at
                                        their reset values on the first reads, REPLAY_TIMEOUT and
                                        CTRL.ENABLE kept, the replay finishes with all 32 frames and 30
                                        records bit-exact, no cut or abort, BURST_DONE set with ``irq``
                                        low, then a new commit and a second stored burst replayed
                                        bit-exact with ``irq`` high on BURST_DONE
test_target3_block                      target 3 in block mode at N = 128, two antennas (``make test``),
                                        and at N = 256, one antenna (``make test-full``): records
                                        bit-exact, no update for the replay context, EVM of the
                                        replayed records within 0.5 dB of the float64 model
======================================  ==================================================================  ======

A live burst with four antennas at R = 4 can never meet a replay, because
the validator rejects a block-mode set with 2 N n_act > (N + CP) R, and a
set of another geometry is not activated while a replay is pending. The
live-ahead tests therefore take the heaviest loads that can: four antennas
at R = 8 at N = 128, and two antennas at R = 4 at N = 2048.

The activation bound of test_s5 is the one of the Control unit section
(Activation). Each burst stored before the commit ends its replay at most
(2 + S)(N + CP) R clocks after its own live pass or after the replay before
it, whichever is later, and the set must apply within one burst and its gap
after the last of these. The test adds no margin. In ``make test`` on the
large build, before the replay path was wired, the set applied 7,544 clocks
after the commit with no burst stored, which shows the front-end wait only.
The figure with the replay path wired is under Replay results.

Target 3 in block mode keeps the conditions of the successive-mode test
(2% residual offset, phase noise at -30 dB, the four-tap channel, 64-QAM,
60 data symbols, CP = N/4, M = 4, 30 dB) except the antenna count. The
REPLAY_FIT rule allows 62 N n_act samples only up to N n_act = 264, so no
larger size or antenna count can be stored with 60 symbols. The float64
model runs the successive float receiver over the live pass, takes its word
at the last data symbol, and runs again with the offset loop off and that
word, which is what block processing does.

Replay results
~~~~~~~~~~~~~~

All figures are from the large build at commit bd26cd3, each from one run
on its fixed seed, in ``make test`` unless the row says ``make test-full``.
test_store_exact_fill, test_store_one_over and test_live_burst_during_replay
ran in ``make test`` then and now run only in ``make test-full``.

========================================  ===============================================================
test                                      result
========================================  ===============================================================
test_store_exact_fill                     60 records bit-exact, 64 replay frames, ``store_free_o`` down
                                          to 0 and back to 16,384, fallback 0 everywhere
test_store_one_over                       61 records bit-exact, B with fallback 1 in every header and in
                                          LB_RESULT, FALLBACK interrupt, 32 replay frames, least free
                                          store 8,192
test_r4_full_store_then_geometry          the commit waited 17,886 clocks, A's 16th frame was taken
                                          1,028 clocks before ``replay_pending_o`` fell, and the set
                                          applied in that clock; A's 14 records bit-exact, no timeout,
                                          the 128-point bursts without bit error (worst latency 1,725
                                          clocks against 1,688, logged only, the known first-symbol case
                                          at N = 128 with a short prefix)
test_r5_replay_backpressure               100 records bit-exact and in order, none lost or cut, 102
                                          replay frames at least 129 clocks apart, output held 8,982
                                          clocks with valid high (3,000 at a stretch)
test_fullcount_r5_replay_backpressure     ``make test-full``: the same with no, random and bursty
                                          backpressure, the output held 0, 9,615 and 22,761 clocks, all
                                          100 records bit-exact each time
test_s5_commit_under_block_traffic        bursts 0 to 2 stored before the commit, burst 3 (after it) in
                                          successive mode, set applied 23,648 clocks after the commit
                                          against a bound of 37,720, 80 records with no bit error; the
                                          16-burst run of ``make test-full`` gave the same figures,
                                          because the bursts after the activation are not detected
test_live_burst_during_replay             B's worst symbol 905 clocks against 3,160, 20 of A's 22 replay
                                          frames taken after B's first sample, 40 records bit-exact
test_replay_timeout                       3 records and the abort record (last valid 2), abort in exactly
                                          the expected clock, cause 5, CNT_DROPPED_SYMBOLS 17,
                                          CNT_REPLAY_TIMEOUTS 1
test_rst_n_during_replay                  no record or abort record of the cut replay after release, one
                                          cut record dropped, ``store_free_o`` 16,384 and no offer after
                                          release, the next burst stored as burst 0 and bit-exact
test_target3_block[7]                     N = 128, two antennas, one burst: RTL -19.14 dB, float64
                                          -19.14 dB, difference -0.01 dB (bound 0.5 dB); two bursts in
                                          ``make test-full``: -22.67 dB against -22.66 dB, -0.01 dB
                                          (the same at e57bf47, 120 records bit-exact)
test_target3_block[8]                     ``make test-full``, N = 256, one antenna, two bursts: RTL
                                          -13.63 dB, float64 -13.56 dB, difference -0.07 dB (the same
                                          at e57bf47, 120 records bit-exact)
test_preempted_block_burst                85 records bit-exact, 90 replay frames, B cut at clock 35,102
                                          while A's frames were taken from 28,715 to 41,414, A untouched,
                                          B closed by its abort record after symbol 3, CNT_ABORTS 1,
                                          CNT_DROPPED_SYMBOLS 36 (it failed until hm_eq stopped
                                          releasing another burst's bank for a discarded frame)
========================================  ===============================================================

The live-ahead tests were run on the RTL of this release. At N = 128
(``make test``) every symbol of B left 790 clocks after its last sample
against 2,776, and 30 of A's 32 replay frames were taken after B's first
sample, 27 of them after its last training sample. At N = 2048 (``make test-full``) every symbol of B left
5,942 clocks after its last sample against 18,008. Only one of A's four
replay frames was taken after B's last training sample, because B's first
frame comes about 23,000 clocks after its start, so that run checks a live
burst arriving during a replay but hardly any overlap of frames.

Reconfiguration results
~~~~~~~~~~~~~~~~~~~~~~~

All figures are from the large build, on commit 76ae3a0 of the tests with
the design of main at 3994b3f. The target-4 row marked full is the sum of the
three ``HM_FULL=1`` runs (seeds 41, 42 and 43) of ``make test-full``, which
took 38 to 42 minutes each on a loaded machine. Every other row is from
``make test``. R2 at G_min to N = 512 and to N = 128 with CP = 32, R2
below G_min at 2,224 and 1,000 clocks and to N = 512, and
test_antenna_drop[1] and [2] now run only in ``make test-full``. After main moved to c21326b, the fast target-4 run, R3, the
corner cases, test_interrupt_causes, test_antenna_drop[3], test_timeouts,
test_agc_loop, R2 at G_min to N = 128 with CP = 32, R2 at a gap of 2,224
clocks, test_partial_mask_bit_exact[2] and test_full_load_latency passed
again. The rows of target 4 with the SNR code exact and the late-antenna
results under Known failing tests are from this change, on the design of
main at 01c3808, with ``HM_FULL=1`` and ``HM_TARGET4_BURSTS`` for the
shorter runs. The last 60 bursts of seeds 42 and 43 were not run with the
SNR code exact. The rows marked 52132fc are from that commit, with starts
counted in time indices. The full 300 bursts did not fit the time
available, so seeds 41 and 42 ran 50 and 70 bursts, two at a time, in 34
and 37 minutes, and seed 43 stopped at its step 5. That stop was a chest
bank held by a replayed CES1 (design review, D6). With it fixed, seed 43
ran its 100 bursts in 28 minutes, beside one other run, on the test before
the DC correction for a leaving antenna (Known failing tests).

=====================================  ==========================================================
measurement                            result
=====================================  ==========================================================
target 4, full                         300 bursts, 919 records, 0 symbols lost, 0 duplicated, no
                                       record under another set's tag or shape; worst latency
                                       1,683 clocks against 1,712 (N = 128, CP = 11, full load,
                                       data symbol 0), no symbol over the bound; 894 data records
                                       compared with the chunk model, 876 equal in every LLR and
                                       in the SNR code within 2, 18 not, with mask changes placed
                                       from the STATUS poll
target 4, fast run                     8 bursts, 23 records, all 22 data records bit-exact with the
                                       chunk model with the SNR code exact, 0 symbols lost or
                                       duplicated, worst latency 548 clocks against a bound of 2,904
target 4, 40 bursts (seed 42)          125 records, 119 data records with every LLR equal to the
                                       chunk model, 17 SNR codes within 2 of it, 4 block-mode
                                       bursts stored and replayed, 0 lost or duplicated, worst
                                       latency 426 against 1,736
target 4, seed 41, 100 bursts          mask changes placed at their vector: 321 records, all 315
                                       data records equal to the chunk model in every LLR and header
                                       field with the SNR code exact, every conditioned sample at
                                       hm_ingress's output equal to the model (``HM_DC_PROBE=1``), no
                                       burst modelled from two DC states, 0 lost or duplicated, worst
                                       latency 1,079 against 1,728
target 4, seed 42, 40 bursts           the same placement: 125 records, all 119 data records equal
                                       to the chunk model with the SNR code exact, 0 lost or
                                       duplicated, worst latency 426 against 1,736
target 4, seed 43, 40 bursts           the same placement: 120 records, all 115 data records equal
                                       to the chunk model with the SNR code exact, 10 block-mode
                                       bursts replayed, 0 lost or duplicated, worst latency 1,097
                                       against 1,744
target 4, seed 41, 50 bursts           at 52132fc: 161 records, all 157 data records equal to the
                                       chunk model with the SNR code exact, 9 block-mode bursts
                                       replayed, 4 cuts, 0 lost or duplicated, no mixed set, worst
                                       latency 916 against 1,736
target 4, seed 42, 70 bursts           at 52132fc: 215 records, 206 of 207 data records equal to
                                       the chunk model, one SNR code one above it (burst 48, LLRs
                                       equal), 0 lost or duplicated, no mixed set, worst latency
                                       1,329 against 1,840
target 4, seed 41, 8 bursts            mask changes from the STATUS poll, SNR code exact: burst 6,
                                       data symbol 2 gave SNR code 157, model 156, and the other 21
                                       data records were equal; first difference at hm_ingress's
                                       output in burst 6's training block (antenna 3, Q correction
                                       1, model 0)
target 4, seed 43, 100 bursts          with the chest bank fix: 295 records, 0 symbols lost or
                                       duplicated, no mixed set, worst latency 2,561 against 2,808;
                                       285 data records compared with the chunk model, all LLRs
                                       equal, six SNR codes one or two off (Known failing tests)
target 4, seed 42, 49 bursts           with the DC correction for a leaving antenna: 150 records,
                                       all 144 data records equal to the chunk model with the SNR
                                       code exact (burst 48 included), every conditioned sample
                                       equal to the model (``HM_DC_PROBE=1``), 0 lost or duplicated,
                                       worst latency 931 against 1,728
R2 at G_min, N = 128, CP = 32          gap 6,176 clocks (G_min 6,174), CES1 1,052 clocks after
                                       training (A_max 1,170), latencies 1,731 down to 842
                                       against 1,880
R2 at G_min, N = 512, CP = 32          gap 2,284 (G_min 2,284), CES1 1,926 (A_max 1,988),
                                       latencies 4,879 down to 3,990 against 4,952
R2 at G_min, N = 128, CP = 8           gap 6,656 (after 16 old symbols) and 14,336 (after one),
                                       every symbol within 1,688 since the acquisition path
                                       was shortened; before it the first was at 1,727
R2 below G_min, N = 128                gaps of 2,224, 1,032 and 1,000 clocks: received, every
                                       record correct and once, worst latency 6,019, 7,211 and
                                       7,243; no gap: not received, nothing wrong left
R2 below G_min, N = 512, no gap        not received, nothing wrong left
R3, cut 4 vectors after symbol 1       abort record names symbol 1, new CES1 6,662 clocks after
                                       its training (A_max 7,172), worst latency 17,495
                                       against 18,008
antenna drop, every antenna            stall and clipping in mid-burst and between bursts, each
                                       followed by a burst that combines the antenna again; flags,
                                       counters, interrupt and LB_RESULT as expected
stall timeout 40 and 200 clocks        ANT_STALLED 44 and 206 clocks after the antenna stopped
stall timeout 100 clocks in a burst    ANT_DROPPED and ANT_STALLED 106 clocks after the stop
burst timeout 3,000 clocks             cut with cause 4 after 3,008 clocks; an input stop inside
                                       a frame is cut as an overflow after 712 clocks; with 0 the
                                       burst survives a 9,000-clock pause whole
interrupt causes                       10 of 10 raised, masked and cleared; FALLBACK from a
                                       block-mode burst admitted while the store holds another
AGC, power and clip counters           gain code, ANT_POWERi and CNT_CLIPSi equal to the model
                                       after each of 21 levels, no code change with ENABLE clear
full-load latency, N = 512, CP = 64    CES1 1,926 clocks after training (A_max 2,674), worst
                                       symbol 4,449 and last 2,648 against 5,208; 4N + K + P is
                                       2,648
=====================================  ==========================================================

Top-level results
-----------------

The figures below come from the large build with the first configuration
(N = 512, CP = 64, four antennas, one QPSK data symbol per burst, bursts 400
vectors apart). The coarse start is the model's detector on each burst's own
stream, because no register shows it. The default counts run in ``make
test``. The full counts run with ``HM_FULL=1``, which is what ``make
test-full`` sets, for example ``HM_FULL=1 python3 -m pytest -s
dv/tests/top/test_top.py -k target1``. The last column gives the commit of
the RTL and testbench that produced each figure.

=================================  ======  ==================================  =======
figure                             bursts  result                              commit
=================================  ======  ==================================  =======
target 1, missing lock             24      0 of 24                             3e90a0a
target 1, timing within 2 samples  24      24 of 24, every error 0             3e90a0a
target 1, coarse outside window    24      0 of 24, every error 0              3e90a0a
target 1, missing lock             200     0 of 200                            3e90a0a
target 1, timing within 2 samples  200     200 of 200, every error 0           3e90a0a
target 1, coarse outside window    200     0 of 200, every error 0             3e90a0a
target 2, MSE above the CRB        24      +0.54 dB (95% interval +-2.46 dB)   3e90a0a
target 2, MSE above the CRB        600     +0.04 dB (95% interval +-0.49 dB)   7e72b77
=================================  ======  ==================================  =======

With no failure in n bursts, the 95% upper bound on a failure rate is about
300/n percent, so the 24-burst runs resolve 12.5% and the 200-burst run
1.5%. The default runs therefore show that the path works, and only the full
run speaks to the 1% limit of target 1. The offsets of the 200-burst run
spread from -127.9 to +127.7 subcarriers.

Each acquisition run also compares LB_START, LB_COARSE and LB_FREQ of its
first bursts (three by default, ten with ``HM_FULL=1``) with the model, and
fails when one differs. At commit 3e90a0a every compared burst of the
default target 1, target 2 and corner runs was equal to the model in all
three fields, and so were all ten compared bursts of the 200-burst target 1
run. The 600-burst target 2 run was not repeated. At commit 0e06486 it met
its target with no missing lock, but pytest reported it as failed, because
the model of that time resumed the DC update one clock too early and one
compared frequency word differed.

At commit e57bf47 the 200-burst target 1 run (seed 21) and the 600-burst
target 2 run (seed 22) were started again and stopped unfinished, because
on the shared machine they advanced about 2.2 and 3.4 bursts a minute.
Target 1 had sent 53 bursts and target 2 had sent 79, and each of them
locked with a timing error of 0. The first ten front-end results of each
run were equal to the model. A stopped run gives no figure, so the
full-count rows above are from the earlier commits.

Target 1 was then run to the end on the RTL of this release (55 minutes on
a shared machine): 0 of 200 bursts missed lock and 200 of 200 were within
two samples. Its fast run now sends 12 bursts and passes with no missing
lock and every burst within two samples. The 600-burst target 2 run
(seed 22) ran to the end again at 7e72b77 in 81 minutes: every burst locked,
the MSE was 0.04 dB above the bound (95% interval 0.49 dB), and the first ten
front-end results were equal to the model.

The corner offsets locked with the start, grid offset and frequency word of
each equal to the model's, and every estimate was within 0.002 subcarrier
of the sent offset.

==============  =========  ========
offset          estimate   locked
==============  =========  ========
+0.25           +0.250     yes
-0.25           -0.251     yes
+17.25          +17.250    yes
-63.75          -63.751    yes
+127.5          +127.500   yes
-127.5          -127.500   yes
==============  =========  ========

test_full_load_latency (``dv/tests/top/test_latency.py``) sends one
24-symbol QPSK burst at the first configuration and measures each data
symbol from its last sample at the ports to the last LLR of its record. At
commit 3e90a0a the first CES1 request came 1,926 clocks after the last
training sample (deadline 2,774), the worst symbol took 4,487 clocks and the
last one 2,639 clocks, against a bound of 5,208 clocks (two symbol durations
plus 600 clocks).

test_smallest_prefix_latency_128 and test_fullcount_smallest_prefix_latency
(``dv/tests/top/test_latency.py``) send one QPSK burst at full load (four
antennas, R = 4) with the shortest legal prefix CP = N/16 on the widest
legal band (H = 7N/16 - 1, four pilot pairs below N = 512 and eight from
it), which gives the smallest A_max of the Latency section. Every data
symbol's last LLR must leave within 2(N + CP)R + 600 clocks of its last
sample at the ports, and no bit may be in error at 30 dB. The first CES1
request is logged against A_max but not checked. The N = 128 node runs 8
symbols in ``make test``. The full-count nodes run 24 symbols at N = 128,
256, 512, 1024 and 2048 in ``make test-full``.

The table gives the full-count run at commit bd75ba8, with seeds 47 to 51
for N = 128 to 2048. In every node the worst symbol is data symbol 0.

=====  ======  ===========  =================  ============================  ==========
N      CP      A_max        CES1 request       worst symbol (bound)          result
=====  ======  ===========  =================  ============================  ==========
128    8       675          644                1,626 (1,688)                 passes
256    16      1,107        1,037              2,676 (2,776)                 passes
512    32      1,979        1,874              4,836 (4,952)                 passes
1024   64      3,707        3,535              9,122 (9,304)                 passes
2048   128     7,163        6,872              17,714 (18,008)               passes
=====  ======  ===========  =================  ============================  ==========

Runs moved to make test-full
----------------------------

Some runs of ``make test`` repeat a case that a shorter run in the same
suite already checks. They carry the ``full`` mark and run only in ``make
test-full``, with the tests below keeping their case in ``make test``. The
list is kept in ``dv/tests/conftest.py``. test_fullcount_window_drift_128
is the exception, because it skips itself in ``make test`` like every other
``test_fullcount_*`` node.

=================================================  ===================================================
run in make test-full                              case kept in make test by
=================================================  ===================================================
test_random_initial_state[12] and [13]             test_random_initial_state[11] and every other
                                                   top-level simulation, each of which starts from a
                                                   random initial state on its own seed
test_r2_short_gap[n128_after_s16-2224]             test_r2_short_gap[n128_after_s16-1032], a gap below
                                                   G_min at which reception is still promised
test_r2_short_gap[n512_after_s16-0]                test_r2_short_gap[n128_after_s16-0], no gap after
                                                   the same full-load 2048-point burst
test_store_exact_fill, test_store_one_over         test_small_store_exact_fill and
                                                   test_small_store_one_over on the small build,
                                                   test_r4_full_store_then_geometry, which fills the
                                                   large store, and the unit test test_replay[large]
small-build runs of eight unit tests               the large-build run of the same test (test_chest,
                                                   test_ctrl, test_eq, test_replay, test_transform,
                                                   test_scheduler, test_sched_replay and
                                                   test_sched_shift), together with
                                                   test_small_build_smoke, test_small_store_exact_fill
                                                   and test_small_store_one_over, which run the small
                                                   build at the top level
test_r2_minimum_gap[n512_after_s16]                test_r2_minimum_gap[n128_after_s16], the same
                                                   switch from a full-load 2048-point burst at the
                                                   minimum gap, to N = 128 with the shortest prefix,
                                                   which leaves the least latency margin
test_r2_minimum_gap[n128_cp32_after_s16]           test_r2_minimum_gap[n128_after_s16], as above
test_r2_short_gap[n128_after_s16-1000]             test_r2_short_gap[n128_after_s16-1032] and
                                                   [n128_after_s16-0], gaps on both sides of it
test_commit_one_cycle_before_burst                 test_commit_next_to_candidate, whose commits land
                                                   one clock before and in the clock of the candidate,
                                                   the commit-atomicity proof of ``make formal`` and
                                                   its bound assertion in every top-level build
test_fullcount_window_drift_128                    test_window_drift_scaled, the same drift of 320 ppm
                                                   at N = 128 over 255 symbols instead of 1,023
                                                   (about 11 window shifts)
test_live_burst_during_replay                      test_live_ahead_of_replay_128, a live burst that
                                                   arrives during a replay at N = 128 with the shortest
                                                   prefix and full load, and
                                                   test_antenna_drop[live_drop_beside_replay]
test_antenna_drop[1] and [2] of test_reconfig.py   test_antenna_drop[0] and [3], the same clip drop on
                                                   the first and the last lane
test_drop_symbol[late_last_vector_block] and the   test_drop_symbol[late_mid_symbol],
four runs at N = 2048                              [late_last_vectors] and [late_mid_symbol_block], the
                                                   same drops at N = 128
test_cut_storm[11]                                 test_cut_storm[9], the same storm of cuts with none
                                                   valid at N = 512 (its mark is in test_cut_storm.py)
test_drop_symbol, held output at N = 2048          test_drop_symbol[preempt_held_in_last_vector], the
                                                   same cut at N = 128 (its mark is in
                                                   test_drop_symbol.py)
=================================================  ===================================================

Workers and CPU time
--------------------

``make test`` and ``make mutants`` start ``JOBS`` workers. By default
``JOBS`` is the smallest of the CPUs allowed by a cgroup quota, the CPUs in
the process's affinity mask, ``nproc``, and the available memory divided by
2 GiB, because a top-level Verilator build can take a few GB. You can set it
yourself, for example ``make test JOBS=2``. Every build and every simulation
appends its wall and CPU seconds to ``build/cpu_seconds.csv``, which you can
sum to find the CPU cost of a test.

Default suite results
---------------------

The default top-level suite is ``python3 -m pytest dv/tests/top``. It holds
the model self-tests, the latency test and one simulation per top-level
test, on one Verilator build per build size. It was run serially in one
process at commit 3e90a0a on a shared 8-core machine with a load average of
8 to 12. The run took 581 s, which includes about 91 s to compile the small
build, so the suite takes about 490 s with both builds compiled. Each build
adds about 90 to 100 s of compilation at three threads. ``make test`` hands
the tests to its workers one at a time, both top-level builds first.

=====================================  ======  =======
test                                   result  seconds
=====================================  ======  =======
the 40 model self-tests                pass    10
test_full_load_latency                 pass    20
test_smoke_burst                       pass    10
test_random_bursts_all_modulations     pass    39
test_back_to_back                      pass    30
test_output_backpressure               pass    26
test_rst_n_mid_traffic                 pass    18
test_presetn_mid_traffic               pass    15
test_random_initial_state, seed 11     pass    9
test_random_initial_state, seed 12     pass    11
test_random_initial_state, seed 13     pass    11
test_register_access                   pass    1
test_register_rules                    pass    8
test_interrupt_and_w1c                 pass    5
test_commit_validation                 pass    8
test_commit_one_cycle_before_burst     pass    71
test_clipping_one_antenna              pass    8
test_stalled_antenna                   pass    17
test_training_cut_by_new_burst         pass    8
test_target1_acquisition               pass    68
test_target2_fine_offset               pass    66
test_corner_offsets                    pass    29
test_small_build_smoke                 pass    13
=====================================  ======  =======

The time of test_small_build_smoke excludes its compilation. The model
self-test test_ingress_release_latency was added after this run, and the 41
model self-tests then passed on their own in 17 s. The three acquisition
tests were run again after they were made to fail on a front-end difference,
and passed. Every record that the model predicted in these runs was equal to it
in every header field and LLR. Under the same load the 200-burst target 1
run took 12 minutes. The 600-burst target 2 run took 36 minutes at commit
0e06486.

Known failing tests
-------------------

No test is marked as an expected failure. The earlier expected failures
were fixed as follows.

* test_recut_stats[recut_abort_in_readout] and
  test_recut_stats[replay_abort_in_readout] counted, in CNT_ABORTS,
  CNT_DROPPED_SYMBOLS and LB_RESULT, a second cut that hm_eq ignores
  because the burst's abort record is already in its readout. hm_eq now
  reports the ignored cut and hm_ctrl counts only the cuts that hm_eq takes
  (Control unit section), and both tests pass.

* test_target4_reconfiguration, full-count parts 1 and 2 (seeds 42 and
  43) left header SNR codes one or two from the model, because the model
  kept the DC state of an antenna that leaves in a mask change with no
  antenna in common one sample too far. With the model corrected, all
  three parts passed at e78ae5d with every data record and SNR code equal.
* test_access_after_each_reset[71] stopped at time 0 on ``a_open_bound``
  of ``hm_ctrl_seq`` from the random initial state of seed 71. The
  assertions of the sequencer now skip time zero, and the seed passes.
* test_training_cut_by_new_burst[16] expected no record of the cut
  training block. The block is admitted and cut with none valid, as the
  model predicts (Acquisition section, Training block cut by a new burst),
  and the test now follows the model.
* test_pilot_span_ramp (R10) passes with the slope gate of the Tracking
  section.

Seed 12 of test_random_initial_state
failed until the assertions that check ports in reset waited for the third
clock edge in reset, and the release check of the reset synchronizer waited
for two edges after the reset was seen. A reset net that powers up low has no
falling edge in simulation, so its flops clear only at the first clock edge.
After those changes seed 12 passes bit-exact.

Cover points
------------

The cover points are covergroups and cover properties in
``dv/coverage/hm_top_cover.sv``, which ``dv/coverage/hm_top_cover_bind.sv``
binds into ``hm_top``. They sample the ports of ``hm_top`` and the ports of
the units inside it, and three internal signals of the control unit (the
commit pulse, the interrupt events and the replay-store need at admission).
Each covergroup bin and each cover property is one point of the report.
Verilator writes the count of every bin (cross bins included) and every cover
property into the coverage data file, and honours the ``iff`` of a
covergroup's sampling event. The report reads those counts, because
``get_coverage()`` returns 0 in Verilator.

==============================================  ================================================================
cover point                                     event
==============================================  ================================================================
``cg_burst`` FFT size, modulation, mode         every FFT size, modulation and mode of an admitted burst, and
                                                their cross (small-build sizes 128 to 512 only)
``cg_burst`` prefix                             the shortest (N/16), the longest (N/4) and a prefix between
``cg_burst`` track period                       every M from 2 to 8
``cg_burst`` fallback                           a block-mode burst that is stored and one that falls back
                                                (successive-mode bursts are not sampled)
``cg_cut``                                      every abort cause (preemption, overflow, antennas, timeout,
                                                replay)
``cg_reason``                                   every validator reason code from 0 to 17
``c_irq_*``                                     every interrupt cause of IRQ_STATUS
``c_offset_midway``                             a fine estimate within 1/8 of a grid step of the midpoint
                                                between two grid points
``c_offset_positive_edge``, ``_negative_edge``  a fine estimate within one subcarrier of either end of the range
``c_commit_before_candidate``                   a commit pulse one clock before a candidate
``c_commit_with_candidate``                     a commit pulse in the clock of a candidate
``c_training_cut``                              a candidate while the sequencer acquires or estimates the
                                                previous one
``c_store_exactly_full``, ``c_store_one_over``  a block-mode burst admitted with a need equal to the free store,
                                                and one of 128 samples more
``c_clip_one_antenna``                          a clip event on exactly one antenna during a burst
``c_drop_clip``, ``c_drop_stall``               an antenna dropped with no antenna stalled, and one dropped for a
                                                stall
``c_output_backpressure``, ``_long_stall``      ``m_llr_tready`` low with ``m_llr_tvalid`` high, and for 3,000
                                                clocks in a row
``c_rst_n_mid_traffic``, ``c_presetn_...``      each reset asserted during a burst or with output pending
``c_record_cut_by_rst_n``                       ``rst_n`` asserted between the header and ``tlast`` of a record
``c_apb_after_rst_n``, ``c_apb_after_presetn``  an APB setup phase in the first cycle with ``pready`` high after
                                                ``rst_n`` alone and after ``presetn`` alone
==============================================  ================================================================

Reason 5 (FFT_SLOTS) cannot fail, because PERIOD rejects R < 4 and no build
has more than four antennas. A need one sample above the free store cannot
occur at ``hm_top``, because every need and the free store are multiples of
128 samples, so ``c_store_one_over`` takes the smallest overshoot that can.
The control unit test checks the one-sample rule with ``store_free_i``
driven directly. A reset ends when ``pready`` rises, once the release of
the pin has been synchronized (interface document, Resets). Reason 17 cannot fail on the small build, where
two antennas always fit. A header-only abort record is not yet a cover
point. The tests that reach it log it.

Coverage
--------

You collect coverage with ``make test HM_COVERAGE=1`` and read it with
``make coverage``. With ``HM_COVERAGE=1`` every build is made with
``--coverage-line`` and ``--coverage-user`` into ``build/cov/``, the
top-level builds also take the files of ``dv/coverage/top.f``, and every
simulation writes its data file to ``build/coverage/data/``. ``make
coverage`` merges the data files with ``verilator_coverage``, runs
``dv/coverage/report.py`` and writes the report to
``build/coverage/report.txt``. It collects first when the data is missing,
unfinished or older than a file of ``rtl/`` or ``dv/``. The report script and
the exclusion list are not counted, so after editing them you only wait for
the report. CI runs ``make test HM_COVERAGE=1`` in place of the plain ``make
test`` and then ``make coverage``, so the coverage comes from the same
simulations as the test results.

The report gives the lines and branches of the shipped RTL per unit
(``rtl/<unit>/``), from the unit and the top-level tests together. A line
counts as hit when every coverage point that lists it was hit. The branches
are the arms of every ``if``, ``case`` and conditional operator. The report
fails when any of these holds:

* the lines or the branches of the whole design or of one unit are below 90%;
* a cover point is missed and has no exclusion, or a cover property or
  covergroup of ``hm_top_cover.sv`` is not in the data at all;
* the collection did not finish (no ``.complete`` marker), or a simulation
  left its ``.run`` marker and wrote no data file;
* a line of a ``lines`` exclusion was run, which shows that its reason is
  wrong;
* the first line of a ``lines`` exclusion no longer holds the text given
  for it;
* a data file or an exclusion has a line that it cannot parse.

Every exclusion is listed in ``dv/coverage/exclusions.txt`` with its reason,
and the report repeats the list. The assertion logic between ``ifndef
SYNTHESIS`` and ``endif`` is excluded in every file. The line exclusions are
default arms of state machines whose every encoding has an arm, or whose
register is reset to a member and assigned only members, and four functions
that are called only for localparams, so they have no code in the
simulation. A ``lines`` exclusion gives its span and, in braces, text of the
span's first line. Line numbers move whenever a file changes, so the report
checks that text. When it is no longer on that line, the report counts the
span as code, names the lines that hold the text now and fails, and you must
update the span.

Cover-point tests
~~~~~~~~~~~~~~~~~

The tests below in ``dv/tests/top/test_cover_cross.py`` exist to fill cover
points that the other tests leave missed. Each checks its own results as
well.

=====================================  ===============================================================
test                                   what it checks
=====================================  ===============================================================
test_cover_cross[n128_both],           one burst for every modulation and mode at one FFT size, ten
[n256_both], [n512_both],              bursts in one simulation, in an order drawn from the seed;
[n1024_both]                           random M (2 to 8) and one or two data symbols (one at
                                       N = 1024), every record bit-exact with the model
test_cover_cross[n2048_successive],    the same at N = 2048 with one data symbol, the five successive
[n2048_block]                          bursts and the five block-mode bursts in two simulations
test_access_after_each_reset[72]       an APB read and write driven by hand, with the setup phase in
                                       the first cycle with ``pready`` high after ``rst_n`` alone and
                                       after ``presetn`` alone; ID, the written register and
                                       CTRL.ENABLE read back
test_access_after_each_reset[71]       the same on seed 71 (Known failing tests gives its history)
test_pilot_count_reason                sets with no pilot pair and with 17 are rejected with reason 7
                                       (PILOT_COUNT), CNT_REJECTS counts both, and a legal set is
                                       accepted after them
test_commit_next_to_candidate          the same 128-point burst sent again with a commit of another
                                       set aimed at one clock before its candidate and then at the
                                       candidate's clock, the aim corrected from the commit and
                                       candidate pulses seen in the run before; the burst leaves on
                                       its old set every time
=====================================  ===============================================================

The cross tests keep the prefix and the antenna mask of one size fixed, so
that no commit restarts the detector, and give the three prefix bins to
different sizes (N/16 at 128 and 2048, N/4 at 256 and 1024, between at 512).
Each set is committed while the inputs are idle, so it applies at the vector
the model is given, and the next burst follows 200 vectors of noise. The
bursts use one or two antennas, because REPLAY_SLOT rejects block mode with
more antennas at R = 4. Two stored bursts always fit the store together,
because the model holds a store entry longer than the design does and both
must decide every fit alike. The model runs once over the whole stream after
the last record, which keeps its time linear in the number of bursts.
Seed 71 of test_access_after_each_reset stops at time 0, before the clock
starts, on ``a_open_bound`` of ``hm_ctrl_seq``. The random initial state of
that seed has the synchronized reset high and the open-burst count above
its limit, and the simulator evaluates the assertion at time 0.
test_commit_next_to_candidate takes its first aim from the model's
candidate vector and the 35 clocks that the commit tests assume from that
vector to the candidate. Its first commit landed 5 clocks before the
candidate instead of 1, so that figure is 4 clocks short for the default
set, and the commits of test_corner_cases and
test_commit_one_cycle_before_burst, which rely on it, did not reach the
clock before the candidate either. The next two attempts landed at -1 and 0.

Coverage results
~~~~~~~~~~~~~~~~

The figures below come from the ``make test HM_COVERAGE=1`` of one clean-clone
``bash .ci/run`` on an 8-core machine (312 passed, 35 skipped, 1 expected
failure in 23 minutes), reported by ``make coverage`` from its 217 data
files.

=======  =====================  =====================
unit     lines                  branches
=======  =====================  =====================
acq      688/706 (97.5%)        310/318 (97.5%)
chest    645/674 (95.7%)        237/256 (92.6%)
common   972/980 (99.2%)        345/349 (98.9%)
ctrl     812/833 (97.5%)        288/307 (93.8%)
demap    93/97 (95.9%)          25/27 (92.6%)
detect   248/256 (96.9%)        98/102 (96.1%)
eq       627/642 (97.7%)        274/282 (97.2%)
fft      665/673 (98.8%)        270/275 (98.2%)
fine     128/129 (99.2%)        57/58 (98.3%)
ingress  231/237 (97.5%)        116/119 (97.5%)
nco      117/117 (100.0%)       44/44 (100.0%)
replay   415/419 (99.0%)        140/144 (97.2%)
top      6/6 (100.0%)           4/4 (100.0%)
track    696/709 (98.2%)        307/315 (97.5%)
design   6,343/6,478 (97.9%)    2,515/2,600 (96.7%)
=======  =====================  =====================

124 of the 125 cover points were hit, every bin of the size, modulation and
mode cross among them. The missed one, reason 5 of ``cg_reason``, has an
exclusion with its reason. ``c_training_cut`` is hit once, by
test_training_cut_by_new_burst[repeat]. Three ``reset-lines`` spans were run
from the random state before reset (``hm_acq_engine``, ``hm_ctrl_seq`` and
``hm_replay_reader``), which the report notes.

Coverage cost
~~~~~~~~~~~~~

Every simulation and build of a coverage run appends to
``build/cpu_seconds.csv`` like a plain run. Against a plain ``make test JOBS=2``
that ran at the same time on the same machine, the 140 simulations of both
runs took 5,086 s of CPU with coverage and 4,087 s without (+24%), and the
141 builds 1,839 s and 1,427 s (+29%). Both runs shared the
machine with other work, so these ratios are rough. The cross tests add
about 750 s of CPU (39 s at N = 128 to 190 s for each half at N = 2048), and
the report about 6 s for 152 data files. The plain run's test step took 50
minutes at ``JOBS=2`` and the coverage collection 117 minutes at ``JOBS=3``,
at different times of a varying load, so their wall times do not compare. With ``make test`` at 17.5 minutes
on 8 cores, a CI run is expected to take about 5 to 7 minutes longer with
coverage, about 31 to 33 minutes in all, which was not measured. ``make
mutants`` then finds no plain top-level objects of ``make test`` in ccache,
which can lengthen it by an amount that was not measured either.

Single runs measured earlier showed little simulation cost (test_smoke_burst
on the large build took 31.4 s of CPU with coverage and 33.0 s without, the
control unit test 57.3 s against 56.5 s), while the larger comparison under
Coverage cost gives more. Most of the build cost is in compiling
``hm_tb_top``. Verilator writes functions of over 10,000 lines for it, and
GCC at ``-Os`` spends minutes on each of them. Joined into one file per
build job, which Verilator does when it is given ``--build-jobs``, the
coverage build had not finished after 100 minutes on the shared machine.
Coverage builds are therefore made with ``--output-split-cfuncs 1000`` and
``--output-groups 0``. The table gives the CPU time of one build of
``hm_tb_top`` for the large configuration (Verilator, GCC and the link, one
thread each), measured at a load average of 25 to 35.

==========================================================  ==========================================
build                                                       CPU time
==========================================================  ==========================================
without coverage, one file per module                       438 s
with coverage, one file per module                          over 1,020 s (stopped with 73 of 84 files
                                                            still to compile)
with coverage, ``--output-split-cfuncs 1000`` (as built)    405 s
==========================================================  ==========================================

The plain builds of ``make test`` join the files into one per build job.
Splitting their functions too was not tried.

Not covered yet
---------------

The following are not run, and the reason is given for each.

* Target 4 models each chunk from its own first sample, so it needs the
  lead of 2N + 200 noise vectors ahead of every burst. Bursts closer than
  that without a detector restart run only inside one chunk (preemption)
  and in the other top-level tests.
* Target 4 takes the vector at which a mask change takes effect from
  hm_ingress's output. test_mask_activation checks six mask changes
  against the Activation rules of the Control unit section, but none to a
  mask with no joined antenna in common, because the Ingress section does
  not place the instants that such a change drops to the clock.
* The late-antenna tests make an antenna late only between two frames, so
  no frame that keeps a late antenna holding zeros is compared, and the
  test, not the model, gives the vector at which a late antenna is
  realigned. A late antenna that comes back during a burst and a late
  antenna during a preemption are not run at the top level.
* Target 4 does not check that a block-mode burst that ran in successive
  mode had a reason to (no fit or a set of another geometry waiting). It
  takes the decision from the records and models the burst accordingly.
  The replay tests check the fit rule.
* The preemption of R3 runs at one phase of the symbol at N = 2048 and at
  random phases in the target-4 run. R2 runs at G_min and at gaps of 2,224,
  1,000 and 0 clocks, not as a sweep.
* No register shows replay takes, cuts or aborts, so the replay tests note
  them at hm_replay's ports inside hm_top.
* A live cut that meets a replay abort in one clock is not run at the top
  level. The control unit test covers that order.
* The AGC loop runs open: the channel model applies a fixed gain and does
  not follow ``agc_gain``.

Channel profile
---------------

The four-tap channel uses the delays of "Frequency Offset Estimation With
Fast Acquisition in OFDM System", Section IV (0, 5, 9 and 12 samples). The
letter gives the path gains in its equation (10), which is missing from the
copy available to the project. The project therefore uses its own choice of
0, -5, -9 and -12 dB, an exponential profile of -1 dB per sample of delay.
It keeps the delays of the letter and a monotonic decay, which is the usual
shape of such a profile. Its delay spread of 12 samples fits every legal
prefix from N = 256 up, but exceeds the shortest prefix at N = 128 (8
samples), so multipath tests at N = 128 use a prefix of at least 16. Each tap is drawn as a
Rayleigh gain with that mean power, and the taps are normalized to unit
total power.

Held-off output, cut storms and the plateau rule
------------------------------------------------

These cocotb tests are in ``dv/tests/top/holdoff_tests.py``,
``dv/tests/top/cut_storm_tests.py`` and ``dv/tests/top/plateau_tests.py``,
and the pytest nodes of the same names are in ``test_holdoff.py``,
``test_cut_storm.py`` and ``test_plateau.py`` beside them.

=======================================  ======================================================================
test                                     what it checks
=======================================  ======================================================================
test_live_during_replay_half_rate        the output takes one beat in two; block burst A at N = 128, CP = 8
                                         fills the store and replays while successive burst B (S = 12) of the
                                         same geometry arrives; every record bit-exact with the model, every
                                         replay frame of A taken, some after B's training block, and every
                                         symbol of B within 2(N + CP)R + 600 clocks less the beats the output
                                         refused; ``[four]`` has four antennas at R = 8 (S = 30), ``[two]`` two
                                         antennas at R = 4 (S = 62)
test_ring_overrun_block                  N = 128, CP = 16, one antenna, R = 4, block bursts of S = 30 and the
                                         output held until 2,000 clocks after the last burst's last sample,
                                         longer than the input ring covers; ``[replay]`` holds it from B's
                                         fourth data symbol while A replays and C follows B, ``[live]`` from
                                         the moment the last three records of successive burst A (S = 8)
                                         hold every live credit, with B and C behind A; every record equal
                                         to the model cut where the abort records say, and an abort only
                                         with CNT_OVERFLOWS, OVERFLOW and LB_RESULT.CAUSE 2
test_cut_storm                           CP = N/16, four antennas at R = 4: eight bursts each cut
                                         with none valid by the next one 2N + 104 vectors later, with two
                                         training blocks cut off after 1.5 N among them, then a normal burst;
                                         every abort record and record equal to the model, at least six cuts
                                         meet CES frames of their burst between request and last bin,
                                         CNT_CHEST_ERRORS 0 and no bank valid after the last record;
                                         ``[9]`` (N = 512) keeps the case in ``make test``, ``[11]``
                                         (N = 2048) runs in ``make test-full``
test_reset_detector_latency              detector fields as ``rst_n`` leaves them (det_plateau 16,
                                         det_threshold 0x4000) at N = 128, CP = 8, four antennas at R = 4:
                                         every data symbol within 2(N + CP)R + 600 clocks, records bit-exact
test_plateau_commit_rule                 at N = 128, one above the largest det_plateau of the PLATEAU rule is
                                         rejected with reason 19 (22 at the reset threshold 0x4000, 26 at
                                         0x2000), with STATUS.RESULT 2, COMMIT_REJECTED and CNT_REJECTS, and
                                         the next burst runs on the set that stayed; the largest values (21
                                         and 25) are applied and their bursts meet the latency bound
=======================================  ======================================================================

A record cannot leave faster than the output takes its beats. With the
output taking one beat in two, the latency of a live symbol is therefore
taken from its last sample to the last beat of its record, less the clocks
in between in which the output refused a beat, because each refusal holds
the whole output for one clock. The log also gives the clock at which each
header was first offered, and the delay of every live data frame's request
after the vector at which the time rule lets it start, beside the same
delay in A's live pass, which met no replay.

The overrun test does not presume either outcome. A burst that closes with
an abort record is compared with the model cut after the last valid symbol
that the record names, and a run with no abort record must give every
record of the uncut model and no overflow count.

Six cuts with none valid within one frame's flight cannot be made at the
ports. Every such cut names an admitted burst, every admission follows its
own training block of 2N vectors, and at R of at least n_act that block
lasts at least the 2 N n_act clocks that a frame takes from its request to
its last bin. The storm therefore sends its cuts back to back, one every
2N + 104 vectors, each landing while the cut burst's CES frames are in the
transform. Six cuts within one flight are driven only at the ports of
hm_chest, by its unit test cuts_beyond_memory.

Open bursts behind a held-off output
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These cocotb tests are in ``dv/tests/top/open_burst_tests.py`` and the
pytest nodes in ``test_open_burst.py``. Each takes the reset set with
S = 6, holds ``m_llr_tready`` low from the start, sends its bursts one
prefix apart at 35 dB and releases the output four input-ring depths (BUILD
field, times R clocks) after the last burst's last sample.

=======================================  ======================================================================
test                                     what it checks
=======================================  ======================================================================
test_three_bursts_held                   three bursts on each build (``[large]``, ``[small]``); no assertion
                                         fires, every admitted burst closes exactly once after the release,
                                         with all its records or with its kept records and one abort record,
                                         within 400,000 clocks and with the watchdog's idle limit of 200,000
                                         clocks; every record equals the model cut where the abort records
                                         say; CNT_BURSTS, CNT_MISSING_LOCKS 0, CNT_ABORTS, CNT_DROPPED_SYMBOLS
                                         and CNT_OVERFLOWS agree with the abort records, and LB_RESULT with
                                         the last burst to close; a later burst is then received whole
test_many_bursts_held                    the same with seven bursts on the large build, at most eight open
=======================================  ======================================================================

Held-off output results
~~~~~~~~~~~~~~~~~~~~~~~

All figures are from the large build, each from one run on its fixed seed,
in ``make test`` unless the row says ``make test-full``. The RTL is named by
commit: 8dcd7da is the RTL these tests were last run on, cec4f9b the one
before the channel-bank, plateau, symbol-buffer and input-ring changes, and
311d136 the input-ring change alone.

==========================================  ================================================================
test                                        result
==========================================  ================================================================
test_live_during_replay_half_rate[four]     8dcd7da: 42 records bit-exact, 32 replay frames, 28 of them
                                            after B's last training sample; every symbol of B 879 clocks to
                                            its last beat, of which the output refused 188, so 691 against
                                            2,776; B's frames requested at most 15 clocks after the time
                                            rule, as in A's live pass (the same on cec4f9b)
test_live_during_replay_half_rate[two]      8dcd7da: 74 records bit-exact, 64 replay frames, 60 after B's
                                            training block; worst symbol 716 clocks less refused beats
                                            against 1,688; from data symbol 1 on, B's frames requested 13
                                            clocks after the time rule, as in A's live pass (706 clocks on
                                            cec4f9b)
test_ring_overrun_block[replay]             8dcd7da: no overrun, because B's live pass no longer waits
                                            behind A's replay records, 90 records equal to the uncut model,
                                            CNT_OVERFLOWS 0; 311d136: B cut after symbol 4 and C with none
                                            valid, 37 records equal to the model cut there, CNT_OVERFLOWS 2,
                                            CNT_DROPPED_SYMBOLS 55, LB_RESULT.CAUSE 2; cec4f9b: output held
                                            37,232 clocks against the 16,384 that the ring covers, B left
                                            all 30 records with no abort record, symbols 5 to 29 with SNR 0
                                            and zero LLRs
test_ring_overrun_block[live]               8dcd7da and 311d136: held 43,420 clocks, B and C cut with none
                                            valid, A's 8 records exact, CNT_OVERFLOWS 2,
                                            CNT_DROPPED_SYMBOLS 60, LB_RESULT.CAUSE 2; cec4f9b: B left 30
                                            zeroed records and no abort record
test_cut_storm[9]                           8dcd7da and cec4f9b: 8 cuts with none valid at hm_chest, 6 of
                                            them while the cut burst's CES frames were in flight, at most 1
                                            within one flight, 12 records bit-exact, CNT_CHEST_ERRORS 0, no
                                            bank valid at the end, CNT_BURSTS 9, CNT_ABORTS 8, 20 false
                                            alarms
test_cut_storm[11]                          ``make test-full``, 8dcd7da, 5ae0898 and cec4f9b: the same
                                            figures with 15 false alarms, 3 to 5.4 minutes on one worker
test_reset_detector_latency                 8dcd7da: det_plateau 16 after reset, CES1 643 clocks after the
                                            last training sample against A_max = 684, worst symbol 1,616
                                            against 1,688; cec4f9b: det_plateau 32, CES1 at 763, symbol 0 at
                                            1,736
test_plateau_commit_rule                    8dcd7da: det_plateau 22 at 0x4000 and 26 at 0x2000 rejected with
                                            reason 19, STATUS 0x138 with the slot unchanged, COMMIT_REJECTED,
                                            CNT_REJECTS 1 and 2, the burst after the first rejection on the
                                            old tag; 21 at 0x4000 and 25 at 0x2000 applied, worst symbol
                                            1,616 against 1,688 in each burst
==========================================  ================================================================

No live frame waited for a replay credit in either half-rate case on
cec4f9b, so these runs did not reach the wait of about 30 clocks that the
FFT section allows at two antennas.

Release checks
--------------

These cocotb tests are in ``dv/tests/top/release_tests.py``, and the pytest
nodes of the same names are in ``test_release.py`` beside it. Every
expected value comes from the specification, the model and the stimulus.
The design is read only for events that no port shows: the first vector of
a new antenna set at hm_ingress's output, the frame requests, and the
replay takes and aborts at hm_replay's ports.

==========================================  ===================================================================
test                                        what it checks
==========================================  ===================================================================
test_mask_activation                        six antenna-mask changes at R = 4 and CP = N/16, each keeping a
                                            joined antenna (0x7 to 0xe at N = 128, then 0x6 and 0xf at
                                            N = 512, 0x9, 0x3 and 0x1 at N = 128): three committed inside a
                                            burst, two in noise and one while a training block arms the
                                            detector with CTRL.ENABLE clear; the first vector that hm_ingress
                                            emits with the new antennas is the one that the Activation rules
                                            give, and every record of the five bursts equals the model
                                            switched on that vector
test_raised_threshold_latency               N = 128, CP = 8, four antennas at R = 4, 10 dB on every antenna,
                                            det_threshold 0x8FFF with det_plateau 13, the largest that the
                                            PLATEAU rule accepts (F_b = 286 from the rule's formula), and 14
                                            rejected with reason 19; three bursts (30 in
                                            test_fullcount_raised_threshold_latency), every record equal to
                                            the model and every data symbol within 2(N + CP)R + 600 = 1,688
                                            clocks
test_replay_timeout_beside_live             N = 128, CP = 8, two antennas at R = 4, REPLAY_TIMEOUT 1,000:
                                            block burst A (S = 16) replays while successive burst B (S = 8) of
                                            the same geometry starts; the abort comes in the clock after the
                                            1,000th idle clock of the replay reader, after B's CES1 request;
                                            A closes with one abort record after its last data frame taken,
                                            LB_RESULT shows cause 5 until B closes, CNT_REPLAY_TIMEOUTS,
                                            CNT_ABORTS, CNT_DROPPED_SYMBOLS, BURST_ABORT and ``irq``; B leaves
                                            whole, equal to the model and within its latency bound.
                                            test_fullcount_replay_beside_live_no_timeout runs it with the
                                            timeout off and B at S = 24, and the replay must finish
test_rst_n_during_replay_then_traffic       ``rst_n`` for 8 clocks inside a replayed record (N = 128,
                                            CP = 16, two antennas, S = 12), then a write of CTRL.ENABLE with
                                            its setup phase in the first cycle with ``pready`` high, and a
                                            burst of the reset set whose first sample is offered until the
                                            ports take it; no port takes or offers a transfer in the reset,
                                            every antenna's first sample is taken in the first clock with
                                            ``s_ant_tready`` high, the burst leaves whole as burst 0 and
                                            equal to the model, LB_START equals the model's start, and the
                                            store is empty with no record of the replayed burst after it
test_rst_n_during_preemption_then_traffic   the same after ``rst_n`` three clocks after burst Y is admitted
                                            and cuts burst X to five symbols (N = 128, CP = 8, four antennas
                                            at R = 4), before X's abort record has left
==========================================  ===================================================================

test_rst_n_during_replay and test_rst_n_mid_traffic reset the block during
a replay and inside a record, but start their next access and burst a few
clocks after the release. test_access_after_each_reset makes the access in
the first cycle, with no traffic. No earlier test resets the block during
a preemption.

Activation clock
~~~~~~~~~~~~~~~~

The mask test numbers clocks by the edges at which the testbench sees the
ports take transfers. A vector whose samples are taken in clock c starts in
the join in clock c + 6 (K + 2, Ingress section), and its last sample is
loaded into ``smp_o`` at the end of clock c + 6 + n_act. A commit whose
access phase ends at edge E has its validation result at edge E + 5, so
the set can first be applied in clock E + 6. A burst stops streaming in
clock c + n_act + 9, where c is the clock of its last useful vector
(Control unit section, Burst activity). The detector's armed level is
worked out with the detector model on the samples conditioned from the DC
state that the test follows. It is high after a vector with a valid window and
M16 at or above ``det_threshold`` / 2, and the level of a vector is seen 27
clocks after its last sample reached the detector (Detector section,
Latency). The set is applied in the first clock in which every condition
holds, the active slot changes at the end of that clock, and the join uses
it from the second clock after. The first vector with the new antennas is
therefore the first whose join start is at or after the applied clock plus
two. For the commits that the armed level does not hold back, the test
checks with the same model that M16 stays below the arm level.

Each rule meets a vector start at its edge at least once. With three old
antennas the stream end gives a threshold on which a vector starts, and
with four one clock after a vector start. The two commits in noise are
placed so that a vector starts one clock before the threshold and on it,
and with two old antennas the fall of the armed level gives a threshold on
which a vector starts. An activation one clock earlier or later than the
rules give therefore moves the change by a vector in at least one step.

The replay timeout of 1,000 clocks comes from the idle runs of the replay
reader that the test logs with the timeout off. The reader idles 532
clocks while the replayed CES2 is estimated, 288 clocks in every symbol
period of the live burst, and 1,469 clocks while the live burst's first
frames catch up after its acquisition. The timeout is therefore reached
only beside the live burst, and the test fails if the abort comes before
B's CES1 request.

Release results
~~~~~~~~~~~~~~~

All figures are from the large build on the RTL of commit 7e72b77, each
from one run on its fixed seed in ``make test``. On a shared machine the
five runs took 145 CPU seconds in all (``build/cpu_seconds.csv``).

==============================================  ================================================================
test                                            result
==============================================  ================================================================
test_mask_activation                            six of six changes on the vector that the rules give; the stream
                                                end decided the three inside a burst (applied in clocks 6,234,
                                                55,773 and 79,674), with the first new vector starting on the
                                                threshold in the first and an old one starting one clock before
                                                it in the third; in noise a vector starting one clock before the
                                                threshold kept the old antennas and one on it took the new; with
                                                ENABLE clear the detector disarmed 353 vectors after the
                                                training start, the set applied in clock 96,865 and the first
                                                new vector started on the threshold; M16 at most 1,179 against
                                                the arm level of 8,192 elsewhere; 24 records equal to the model,
                                                no bit error, worst latency 4,762 clocks against 4,952 (N = 512,
                                                symbol 0)
test_raised_threshold_latency                   det_plateau 14 rejected with reason 19 and 13 applied; three of
                                                three bursts admitted by the model and the design, 24 records
                                                equal to the model, no bit error, CES1 requested 643 clocks after
                                                the last training sample against A_max = 684, worst symbol 1,616
                                                clocks against 1,688
test_fullcount_raised_threshold_latency         ``make test-full``: 30 of 30 bursts admitted, 240 records equal
                                                to the model, no bit error, CES1 requested 643 to 663 clocks
                                                after the last training sample, worst symbol 1,636 clocks against
                                                1,688 (10 minutes on a shared machine)
test_replay_timeout_beside_live                 A's fifth replay frame taken in clock 16,233, B's CES1 requested
                                                in clock 16,490, the abort in clock 17,490 as the rule gives; A
                                                left symbols 0 to 2 and its abort record (symbol 2), LB_ID
                                                0x806a0100 and LB_RESULT 0x7d250003 (3 symbols, cause 5) until B
                                                closed, CNT_DROPPED_SYMBOLS 13, CNT_REPLAY_TIMEOUTS 1, BURST_ABORT
                                                with ``irq``; B's 8 records equal to the model, worst 653 clocks
                                                against 1,688
test_fullcount_replay_beside_live_no_timeout    ``make test-full``: with the timeout off all 18 of A's replay
                                                frames taken beside B (S = 24), no abort, every record equal to
                                                the model
test_rst_n_during_replay_then_traffic           reset after 4 replayed records inside the fifth; the CTRL write
                                                and every antenna's first sample taken in the first cycle after
                                                the reset (4 clocks after the pin rose), 16 records equal to the
                                                model, LB_START 856 as the model gives, worst symbol 1,522 clocks
                                                against 1,752, store empty and one cut record dropped
test_rst_n_during_preemption_then_traffic       reset 3 clocks after Y's admission with X's five kept records out
                                                and its abort record not yet; the same first-cycle access and
                                                transfers, 16 records equal to the model, LB_START 856, worst
                                                symbol 1,518 clocks against 1,752, no record of X or Y after it
==============================================  ================================================================

The replay test also shows two limits of the Replay and FFT sections. A
REPLAY_TIMEOUT below the reader's idle time while the replayed CES2 is
estimated (532 clocks here) aborts every replay before any live frame
can hold it off. A run at N = 128, CP = 8, four antennas at R = 8 and REPLAY_TIMEOUT
476 aborted the replay with none valid after its two CES frames, while
the live burst's training block was still arriving. The interface document
gives no lower limit for the register. A live burst's first frames also
hold a replay off for about three symbol periods (1,725 clocks between two
takes against T = 544), not one frame per symbol period as the FFT section
says.
