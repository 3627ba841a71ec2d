// Control unit

module hm_ctrl
  import hm_pkg::*;
  import hm_ctrl_pkg::*;
#(
    parameter hm_build_t Build = HmBuildDefault,
    parameter type cfg_t = hm_cfg_t,
    parameter type sample_t = hm_sample_t,
    parameter type candidate_t = hm_candidate_t,
    parameter type acq_t = hm_acq_result_t,
    parameter type fine_t = hm_fine_t,
    parameter type desc_t = hm_desc_t,
    parameter type burst_t = hm_burst_t,
    parameter type cut_t = hm_cut_t,
    parameter type req_t = hm_frame_req_t,
    localparam int unsigned NumAntennas = Build.num_antennas
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                presetn_i,
    input  logic                                                psel_i,
    input  logic                                                penable_i,
    input  logic                                                pwrite_i,
    input  logic       [  HmApbAddrWidth-1:0]                   paddr_i,
    input  logic       [  HmApbDataWidth-1:0]                   pwdata_i,
    input  logic       [  HmApbStrbWidth-1:0]                   pstrb_i,
    input  logic       [                 2:0]                   pprot_i,
    output logic       [  HmApbDataWidth-1:0]                   prdata_o,
    output logic                                                pready_o,
    output logic                                                pslverr_o,
    output logic                                                irq_o,
    output cfg_t       [      HmNumSlots-1:0]                   cfg_slots_o,
    output logic       [     HmSlotWidth-1:0]                   active_slot_o,
    output logic                                                det_restart_o,
    output logic                                                agc_enable_o,
    output logic       [HmAgcTargetWidth-1:0]                   agc_target_o,
    output logic       [  HmAgcStepWidth-1:0]                   agc_step_o,
    output logic       [    HmStallWidth-1:0]                   stall_timeout_o,
    output logic       [     HmClipWidth-1:0]                   clip_limit_o,
    output logic       [     HmLockWidth-1:0]                   acq_lock_threshold_o,
    output logic       [  HmTimeoutWidth-1:0]                   replay_timeout_o,
    input  logic                                                sample_valid_i,
    input  sample_t                                             sample_i,
    input  logic                                                cand_valid_i,
    input  candidate_t                                          cand_i,
    input  logic                                                false_alarm_i,
    input  logic                                                armed_i,
    input  logic                                                acq_valid_i,
    input  acq_t                                                acq_i,
    input  logic                                                fine_valid_i,
    input  fine_t                                               fine_i,
    output logic                                                burst_valid_o,
    output burst_t                                              burst_o,
    output logic                                                cut_valid_o,
    output cut_t                                                cut_o,
    output logic       [     HmSlotWidth-1:0]                   cut_slot_o,
    input  logic                                                cut_ignored_i,
    output logic                                                burst_active_o,
    output logic                                                burst_start_o,
    input  logic                                                burst_done_i,
    input  logic       [  HmBurstIdWidth-1:0]                   done_burst_id_i,
    input  logic       [     HmSlotWidth-1:0]                   done_slot_i,
    input  logic       [      HmSnrWidth-1:0]                   done_snr_i,
    input  logic                                                overflow_i,
    input  desc_t                                               overflow_desc_i,
    input  logic       [     NumAntennas-1:0]                   ant_dropped_i,
    input  logic       [     NumAntennas-1:0]                   ant_late_i,
    output logic       [     NumAntennas-1:0]                   frame_drop_o,
    input  logic                                                frame_req_valid_i,
    input  logic                                                frame_req_ready_i,
    input  req_t                                                frame_req_i,
    input  logic       [     NumAntennas-1:0]                   ant_stalled_i,
    input  logic       [     NumAntennas-1:0]                   clip_event_i,
    input  logic       [     NumAntennas-1:0][HmPowerWidth-1:0] ant_power_i,
    input  logic                                                replay_pending_i,
    input  logic       [HmStoreFreeWidth-1:0]                   store_free_i,
    input  logic                                                replay_abort_valid_i,
    input  logic       [  HmBurstIdWidth-1:0]                   replay_abort_burst_i,
    input  logic       [     HmSlotWidth-1:0]                   replay_abort_slot_i,
    input  logic       [   HmSymIdxWidth-1:0]                   replay_abort_last_i,
    input  logic                                                replay_abort_none_i,
    input  logic       [ HmSymCountWidth-1:0]                   replay_abort_dropped_i,
    input  logic                                                rotation_fail_valid_i,
    input  logic       [  HmBurstIdWidth-1:0]                   rotation_fail_burst_i,
    input  logic                                                chest_error_i
);

  // APB reset, both edges synchronized, joined with the block reset
  logic presetn_sync;
  logic apb_rst_n;

  hm_reset_sync #(
      .SyncAssert(1'b1)
  ) u_apb_reset_sync (
      .clk_i (clk_i),
      .rst_ni(presetn_i),
      .rst_no(presetn_sync)
  );

  assign apb_rst_n = rst_ni && presetn_sync;

  // Widen the antenna flags to the package width
  logic [HmMaxAntennas-1:0] ant_dropped;
  logic [HmMaxAntennas-1:0] ant_late;
  logic [HmMaxAntennas-1:0] ant_stalled;
  logic [HmMaxAntennas-1:0] stream_drop;

  assign ant_dropped = HmMaxAntennas'(ant_dropped_i);
  assign ant_late = HmMaxAntennas'(ant_late_i);
  assign ant_stalled = HmMaxAntennas'(ant_stalled_i);

  // Register file
  cfg_t shadow;
  logic commit;
  logic clear;
  logic enable;
  hm_ctrl_settings_t settings;
  hm_ctrl_status_t status;
  logic [HmNumCounters-1:0][HmCounterWidth-1:0] counters;
  logic [HmNumLastBurst-1:0][HmCounterWidth-1:0] last_burst;
  logic [HmMaxAntennas-1:0][HmApbDataWidth-1:0] power_words;
  logic [HmIrqWidth-1:0] irq_events;

  hm_ctrl_regs #(
      .Build(Build),
      .cfg_t(cfg_t)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .apb_rst_ni      (apb_rst_n),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .shadow_o        (shadow),
      .commit_o        (commit),
      .clear_o         (clear),
      .enable_o        (enable),
      .settings_o      (settings),
      .status_i        (status),
      .store_free_i    (store_free_i),
      .replay_pending_i(replay_pending_i),
      .counters_i      (counters),
      .last_burst_i    (last_burst),
      .power_i         (power_words),
      .irq_events_i    (irq_events),
      .irq_o           (irq_o)
  );

  // Validator
  logic validate_start;
  logic validate_done;
  hm_reason_e validate_reason;

  hm_ctrl_validate #(
      .Build(Build),
      .cfg_t(cfg_t)
  ) u_validate (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (validate_start),
      .cfg_i   (shadow),
      .done_o  (validate_done),
      .reason_o(validate_reason)
  );

  // Commit and slots
  logic front_quiet;
  logic take;
  logic release_front;
  logic [HmSlotWidth-1:0] release_slot;
  logic applied;
  logic [1:0] rejects;
  logic geometry_wait;

  hm_ctrl_slots #(
      .Build(Build),
      .cfg_t(cfg_t)
  ) u_slots (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .commit_i         (commit),
      .shadow_i         (shadow),
      .validate_start_o (validate_start),
      .validate_done_i  (validate_done),
      .validate_reason_i(validate_reason),
      .front_quiet_i    (front_quiet),
      .replay_pending_i (replay_pending_i),
      .take_i           (take),
      .release_i        (release_front),
      .release_slot_i   (release_slot),
      .done_i           (burst_done_i),
      .done_slot_i      (done_slot_i),
      .cfg_slots_o      (cfg_slots_o),
      .active_slot_o    (active_slot_o),
      .det_restart_o    (det_restart_o),
      .commit_busy_o    (status.commit_busy),
      .commit_waiting_o (status.commit_waiting),
      .geometry_wait_o  (geometry_wait),
      .result_o         (status.result),
      .reason_o         (status.reason),
      .slot_held_o      (status.slot_held),
      .applied_o        (applied),
      .rejects_o        (rejects)
  );

  // Sequencer
  logic signed [HmCoarseWidth-1:0] admit_coarse;
  logic [HmTagWidth-1:0] admit_tag;
  logic [HmSymCountWidth-1:0] admit_symbols;
  hm_cut_cause_e cut_cause;
  logic [HmSymCountWidth-1:0] cut_delivered;
  logic [HmSymCountWidth-1:0] cut_dropped;
  logic [1:0] false_alarms;
  logic missing_lock;
  logic [$clog2(HmMaxAntennas):0] ant_rises;

  hm_ctrl_seq #(
      .Build(Build),
      .cfg_t(cfg_t),
      .sample_t(sample_t),
      .candidate_t(candidate_t),
      .acq_t(acq_t),
      .fine_t(fine_t),
      .desc_t(desc_t),
      .burst_t(burst_t),
      .cut_t(cut_t),
      .req_t(req_t)
  ) u_seq (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .enable_i              (enable),
      .cfg_slots_i           (cfg_slots_o),
      .active_slot_i         (active_slot_o),
      .burst_timeout_i       (settings.burst_timeout),
      .sample_valid_i        (sample_valid_i),
      .sample_i              (sample_i),
      .cand_valid_i          (cand_valid_i),
      .cand_i                (cand_i),
      .false_alarm_i         (false_alarm_i),
      .armed_i               (armed_i),
      .acq_valid_i           (acq_valid_i),
      .acq_i                 (acq_i),
      .fine_valid_i          (fine_valid_i),
      .fine_i                (fine_i),
      .overflow_i            (overflow_i),
      .overflow_desc_i       (overflow_desc_i),
      .frame_req_valid_i     (frame_req_valid_i),
      .frame_req_ready_i     (frame_req_ready_i),
      .frame_req_i           (frame_req_i),
      .ant_dropped_i         (ant_dropped),
      .stream_dropped_i      (stream_drop),
      .burst_done_i          (burst_done_i),
      .done_burst_id_i       (done_burst_id_i),
      .store_free_i          (store_free_i),
      .geometry_wait_i       (geometry_wait),
      .replay_abort_valid_i  (replay_abort_valid_i),
      .replay_abort_burst_i  (replay_abort_burst_i),
      .replay_abort_slot_i   (replay_abort_slot_i),
      .replay_abort_last_i   (replay_abort_last_i),
      .replay_abort_none_i   (replay_abort_none_i),
      .replay_abort_dropped_i(replay_abort_dropped_i),
      .rotation_fail_valid_i (rotation_fail_valid_i),
      .rotation_fail_burst_i (rotation_fail_burst_i),
      .burst_valid_o         (burst_valid_o),
      .burst_o               (burst_o),
      .cut_valid_o           (cut_valid_o),
      .cut_o                 (cut_o),
      .cut_slot_o            (cut_slot_o),
      .burst_active_o        (burst_active_o),
      .front_quiet_o         (front_quiet),
      .take_o                (take),
      .release_o             (release_front),
      .release_slot_o        (release_slot),
      .state_o               (status.seq_state),
      .streaming_o           (status.streaming),
      .admit_coarse_o        (admit_coarse),
      .admit_tag_o           (admit_tag),
      .admit_symbols_o       (admit_symbols),
      .cut_cause_o           (cut_cause),
      .cut_delivered_o       (cut_delivered),
      .cut_dropped_o         (cut_dropped),
      .false_alarms_o        (false_alarms),
      .missing_lock_o        (missing_lock),
      .ant_rises_o           (ant_rises)
  );

  // Drop set of the frames the scheduler requests
  // Antennas past the build's count are never dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HmMaxAntennas-1:0] frame_drop;
  /* verilator lint_on UNUSEDSIGNAL */

  hm_ctrl_drops #(
      .cfg_t  (cfg_t),
      .burst_t(burst_t),
      .cut_t  (cut_t),
      .req_t  (req_t)
  ) u_drops (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_slots_i    (cfg_slots_o),
      .burst_active_i (burst_active_o),
      .ant_dropped_i  (ant_dropped),
      .ant_late_i     (ant_late),
      .take_i         (take),
      .release_i      (release_front),
      .burst_valid_i  (burst_valid_o),
      .burst_i        (burst_o),
      .cut_valid_i    (cut_valid_o),
      .cut_i          (cut_o),
      .req_valid_i    (frame_req_valid_i),
      .req_ready_i    (frame_req_ready_i),
      .req_i          (frame_req_i),
      .burst_done_i   (burst_done_i),
      .done_burst_id_i(done_burst_id_i),
      .burst_start_o  (burst_start_o),
      .frame_drop_o   (frame_drop),
      .stream_drop_o  (stream_drop)
  );

  assign frame_drop_o = frame_drop[NumAntennas-1:0];

  assign status.active_slot = active_slot_o;
  // Show the drops of the streamed burst as well, which keeps its clip drops across a newer
  // candidate after hm_ingress has cleared them for that candidate
  assign status.ant_dropped = ant_dropped | stream_drop;
  assign status.ant_stalled = ant_stalled;

  // Hold each cut for one clock until hm_eq reports whether it took it
  typedef struct packed {
    cut_t cut;
    hm_cut_cause_e cause;
    logic [HmSymCountWidth-1:0] delivered;
    logic [HmSymCountWidth-1:0] dropped;
  } counted_cut_t;

  logic counted_valid_q;
  counted_cut_t counted_q;
  logic cut_counted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_valid_q <= 1'b0;
    end else begin
      counted_valid_q <= cut_valid_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cut_valid_o) begin
      counted_q.cut <= cut_o;
      counted_q.cause <= cut_cause;
      counted_q.delivered <= cut_delivered;
      counted_q.dropped <= cut_dropped;
    end
  end

  assign cut_counted = counted_valid_q && !cut_ignored_i;

  // Counter increments
  logic [HmNumCounters-1:0][HmIncrementWidth-1:0] increments;

  always_comb begin
    increments = '0;
    increments[HmCntBursts] = HmIncrementWidth'(burst_valid_o);
    increments[HmCntFalseAlarms] = HmIncrementWidth'(false_alarms);
    increments[HmCntMissingLocks] = HmIncrementWidth'(missing_lock);
    increments[HmCntAborts] = HmIncrementWidth'(cut_counted);
    increments[HmCntDroppedSymbols] = cut_counted ? HmIncrementWidth'(counted_q.dropped) : '0;
    increments[HmCntAntDrops] = HmIncrementWidth'(ant_rises);
    increments[HmCntOverflows] = HmIncrementWidth'(overflow_i);
    increments[HmCntRejects] = HmIncrementWidth'(rejects);
    for (int a = 0; a < NumAntennas; a++) begin
      increments[HmCntClips+a] = HmIncrementWidth'(clip_event_i[a]);
    end
    increments[HmCntReplayTimeouts] = HmIncrementWidth'(cut_counted && counted_q.cut.replay);
    increments[HmCntRotationFails] = HmIncrementWidth'(rotation_fail_valid_i);
    increments[HmCntChestErrors] = HmIncrementWidth'(chest_error_i);
  end

  // Read zero power past the build's antennas
  always_comb begin
    power_words = '0;
    for (int a = 0; a < NumAntennas; a++) begin
      power_words[a] = HmApbDataWidth'(ant_power_i[a]);
    end
  end

  // Statistics
  hm_ctrl_stats #(
      .burst_t(burst_t),
      .cut_t  (cut_t)
  ) u_stats (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear),
      .increments_i   (increments),
      .burst_valid_i  (burst_valid_o),
      .burst_i        (burst_o),
      .admit_coarse_i (admit_coarse),
      .admit_tag_i    (admit_tag),
      .admit_symbols_i(admit_symbols),
      .cut_valid_i    (cut_counted),
      .cut_i          (counted_q.cut),
      .cut_cause_i    (counted_q.cause),
      .cut_delivered_i(counted_q.delivered),
      .cut_ignored_i  (counted_valid_q && cut_ignored_i),
      .ant_drop_i     (ant_rises != '0),
      .ant_dropped_i  (ant_dropped != '0),
      .burst_done_i   (burst_done_i),
      .done_burst_id_i(done_burst_id_i),
      .done_snr_i     (done_snr_i),
      .counters_o     (counters),
      .last_burst_o   (last_burst)
  );

  // Interrupt events
  always_comb begin
    irq_events = '0;
    irq_events[HmIrqApplied] = applied;
    irq_events[HmIrqRejected] = rejects != '0;
    irq_events[HmIrqAdmitted] = burst_valid_o;
    irq_events[HmIrqMissingLock] = missing_lock;
    irq_events[HmIrqFalseAlarm] = false_alarms != '0;
    irq_events[HmIrqAbort] = cut_counted;
    irq_events[HmIrqAntDrop] = ant_rises != '0;
    irq_events[HmIrqOverflow] = overflow_i;
    irq_events[HmIrqFallback] = burst_valid_o && burst_o.fallback;
    irq_events[HmIrqDone] = burst_done_i;
  end

  // Front-end settings
  assign agc_enable_o = settings.agc_enable;
  assign agc_target_o = settings.agc_target;
  assign agc_step_o = settings.agc_step;
  assign stall_timeout_o = settings.stall_timeout;
  assign clip_limit_o = settings.clip_limit;
  assign acq_lock_threshold_o = settings.acq_lock_threshold;

  // Raise a short replay timeout to the limit of the active geometry
  // A stored burst always has the active set's geometry, because a set of another geometry waits
  // for the replays to end, so the active slot gives the limit of every pending replay.
  localparam int unsigned LimitWidth = HmMaxFftLog2 + 4;

  logic [HmFftLog2Width-1:0] active_log2;
  logic [HmMaxAntennas-1:0] active_mask;
  logic [$clog2(HmMaxAntennas):0] active_lanes;
  logic [LimitWidth-1:0] replay_limit_q;

  assign active_log2 = cfg_slots_o[active_slot_o].fft_log2;
  assign active_mask = cfg_slots_o[active_slot_o].ant_mask;

  always_comb begin
    active_lanes = '0;
    for (int a = 0; a < NumAntennas; a++) begin
      active_lanes = active_lanes + ($clog2(HmMaxAntennas) + 1)'(active_mask[a]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_limit_q <= '0;
    end else begin
      replay_limit_q <= (LimitWidth'(active_lanes + 2'd2) << active_log2)
          + LimitWidth'(HmReplayLimitMargin);
    end
  end

  assign replay_timeout_o = ((settings.replay_timeout != '0) &&
                             (settings.replay_timeout < HmTimeoutWidth'(replay_limit_q))) ?
      HmTimeoutWidth'(replay_limit_q) : settings.replay_timeout;

`ifndef SYNTHESIS
  // Waived because disable iff samples the asynchronous reset at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Outputs settle out of reset
  a_known_outputs :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {burst_valid_o, cut_valid_o, burst_active_o, active_slot_o, irq_o}
  ));

  // No APB transfer is accepted in reset
  a_no_ready_in_reset :
  assert property (@(posedge clk_i) !apb_rst_n |-> !pready_o);

  // Burst ends only name admitted bursts and held slots
  a_done_slot_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_done_i |-> status.slot_held[done_slot_i]);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
