// Commit atomicity harness

module hm_ctrl_formal
  import hm_pkg::*;
  import hm_ctrl_pkg::*;
#(
    localparam hm_build_t Build = HmBuildSmall,
    localparam int unsigned NumAntennas = Build.num_antennas,
    localparam int unsigned CountWidth = 4
) (
    input logic                                                    clk_i,
    input logic                                                    rst_ni,
    input logic                                                    presetn_i,
    input logic                                                    psel_i,
    input logic                                                    penable_i,
    input logic                                                    pwrite_i,
    input logic           [  HmApbAddrWidth-1:0]                   paddr_i,
    input logic           [  HmApbDataWidth-1:0]                   pwdata_i,
    input logic           [  HmApbStrbWidth-1:0]                   pstrb_i,
    input logic           [                 2:0]                   pprot_i,
    input logic                                                    sample_valid_i,
    input hm_sample_t                                              sample_i,
    input logic                                                    cand_valid_i,
    input hm_candidate_t                                           cand_i,
    input logic                                                    false_alarm_i,
    input logic                                                    armed_i,
    input logic                                                    acq_valid_i,
    input hm_acq_result_t                                          acq_i,
    input logic                                                    fine_valid_i,
    input hm_fine_t                                                fine_i,
    input logic                                                    cut_ignored_i,
    input logic                                                    burst_done_i,
    input logic           [  HmBurstIdWidth-1:0]                   done_burst_id_i,
    input logic           [     HmSlotWidth-1:0]                   done_slot_i,
    input logic           [      HmSnrWidth-1:0]                   done_snr_i,
    input logic                                                    overflow_i,
    input hm_desc_t                                                overflow_desc_i,
    input logic           [     NumAntennas-1:0]                   ant_dropped_i,
    input logic                                                    frame_req_valid_i,
    input logic                                                    frame_req_ready_i,
    input hm_frame_req_t                                           frame_req_i,
    input logic           [     NumAntennas-1:0]                   ant_stalled_i,
    input logic           [     NumAntennas-1:0]                   clip_event_i,
    input logic           [     NumAntennas-1:0][HmPowerWidth-1:0] ant_power_i,
    input logic                                                    replay_pending_i,
    input logic           [HmStoreFreeWidth-1:0]                   store_free_i,
    input logic                                                    replay_abort_valid_i,
    input logic           [  HmBurstIdWidth-1:0]                   replay_abort_burst_i,
    input logic           [     HmSlotWidth-1:0]                   replay_abort_slot_i,
    input logic           [   HmSymIdxWidth-1:0]                   replay_abort_last_i,
    input logic                                                    replay_abort_none_i,
    input logic           [ HmSymCountWidth-1:0]                   replay_abort_dropped_i,
    input logic                                                    rotation_fail_valid_i,
    input logic           [  HmBurstIdWidth-1:0]                   rotation_fail_burst_i,
    input logic                                                    chest_error_i
);

  hm_cfg_slots_t cfg_slots;
  logic [HmSlotWidth-1:0] active_slot;
  logic burst_valid;
  hm_burst_t burst;
  logic burst_active;

  hm_ctrl #(
      .Build(Build)
  ) u_dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .presetn_i             (presetn_i),
      .psel_i                (psel_i),
      .penable_i             (penable_i),
      .pwrite_i              (pwrite_i),
      .paddr_i               (paddr_i),
      .pwdata_i              (pwdata_i),
      .pstrb_i               (pstrb_i),
      .pprot_i               (pprot_i),
      .prdata_o              (),
      .pready_o              (),
      .pslverr_o             (),
      .irq_o                 (),
      .cfg_slots_o           (cfg_slots),
      .active_slot_o         (active_slot),
      .det_restart_o         (),
      .agc_enable_o          (),
      .agc_target_o          (),
      .agc_step_o            (),
      .stall_timeout_o       (),
      .clip_limit_o          (),
      .acq_lock_threshold_o  (),
      .replay_timeout_o      (),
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
      .burst_valid_o         (burst_valid),
      .burst_o               (burst),
      .cut_valid_o           (),
      .cut_o                 (),
      .cut_slot_o            (),
      .cut_ignored_i         (cut_ignored_i),
      .burst_active_o        (burst_active),
      .burst_done_i          (burst_done_i),
      .done_burst_id_i       (done_burst_id_i),
      .done_slot_i           (done_slot_i),
      .done_snr_i            (done_snr_i),
      .overflow_i            (overflow_i),
      .overflow_desc_i       (overflow_desc_i),
      .ant_dropped_i         (ant_dropped_i),
      .frame_drop_o          (),
      .frame_req_valid_i     (frame_req_valid_i),
      .frame_req_ready_i     (frame_req_ready_i),
      .frame_req_i           (frame_req_i),
      .ant_stalled_i         (ant_stalled_i),
      .clip_event_i          (clip_event_i),
      .ant_power_i           (ant_power_i),
      .replay_pending_i      (replay_pending_i),
      .store_free_i          (store_free_i),
      .replay_abort_valid_i  (replay_abort_valid_i),
      .replay_abort_burst_i  (replay_abort_burst_i),
      .replay_abort_slot_i   (replay_abort_slot_i),
      .replay_abort_last_i   (replay_abort_last_i),
      .replay_abort_none_i   (replay_abort_none_i),
      .replay_abort_dropped_i(replay_abort_dropped_i),
      .rotation_fail_valid_i (rotation_fail_valid_i),
      .rotation_fail_burst_i (rotation_fail_burst_i),
      .chest_error_i         (chest_error_i)
  );

  // State codes of the commit in hm_ctrl_slots
  localparam logic [1:0] CommitIdle = 2'd0;
  localparam logic [1:0] CommitCheck = 2'd1;
  localparam logic [1:0] CommitWait = 2'd2;
  localparam logic [1:0] CommitSpare = 2'd3;

  // Reset in the first cycle only. The flag starts from its declared value, which the solver
  // takes as the initial state.
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == init_q ? 1'b0 : 1'b1);
  end

  // Commit and candidate events inside the unit
  logic take;
  logic commit_accept;
  logic check_done;
  logic check_pass;

  assign take = u_dut.take;
  assign commit_accept = u_dut.commit && !u_dut.u_slots.commit_busy_o;
  assign check_done = u_dut.u_slots.commit_state_q == CommitCheck && u_dut.validate_done;
  assign check_pass = u_dut.validate_reason == HmReasonNone;

  // Count admitted bursts per slot until their end
  logic [HmNumSlots-1:0][CountWidth-1:0] admitted_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      admitted_q <= '0;
    end else begin
      for (int s = 0; s < HmNumSlots; s++) begin
        admitted_q[s] <= admitted_q[s]
            + CountWidth'(burst_valid && burst.slot == HmSlotWidth'(s))
            - CountWidth'(burst_done_i && done_slot_i == HmSlotWidth'(s));
      end
    end
  end

  // End only a burst that was admitted in that slot
  always_comb begin
    if (rst_ni && burst_done_i) begin
      assume (admitted_q[done_slot_i] != '0);
    end
  end

  // Remember the previous cycle
  logic checking_q;
  hm_cfg_slots_t slots_q;
  logic [HmSlotWidth-1:0] active_q;
  logic quiet_q;
  logic [HmNumSlots-1:0] held_q;
  logic reject_q;

  always_ff @(posedge clk_i) begin
    checking_q <= rst_ni;
    slots_q <= cfg_slots;
    active_q <= active_slot;
    quiet_q <= !cand_valid_i && !burst_active && !armed_i;
    for (int s = 0; s < HmNumSlots; s++) begin
      held_q[s] <= admitted_q[s] != '0;
    end
    reject_q <= check_done && !check_pass;
  end

  logic changed;
  assign changed = cfg_slots != slots_q || active_slot != active_q;

  // Track the validated set from its snapshot to its activation
  hm_cfg_t accepted_q;
  logic passed_q;

  always_ff @(posedge clk_i) begin
    if (commit_accept) begin
      accepted_q <= u_dut.shadow;
    end
    if (!rst_ni) begin
      passed_q <= 1'b0;
    end else if (check_done) begin
      passed_q <= check_pass;
    end else if (changed) begin
      passed_q <= 1'b0;
    end
  end

  logic passed_before_q;
  hm_cfg_t accepted_before_q;

  always_ff @(posedge clk_i) begin
    passed_before_q   <= passed_q;
    accepted_before_q <= accepted_q;
  end

  // Snapshot the active set at each taken candidate
  hm_cfg_t front_cfg_q;
  logic front_valid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      front_valid_q <= 1'b0;
    end else if (take) begin
      front_valid_q <= 1'b1;
      front_cfg_q   <= cfg_slots[active_slot];
    end
  end

  logic [HmSlotWidth-1:0] front_slot;
  logic front_busy;
  hm_cfg_t front_before_q;

  assign front_slot = u_dut.release_slot;
  assign front_busy = u_dut.u_seq.state_o != HmSeqIdle;

  always_ff @(posedge clk_i) begin
    front_before_q <= front_cfg_q;
  end

  // Apply a set only between bursts
  a_apply_quiet :
  assert property (@(posedge clk_i) !checking_q || !rst_ni || !changed || quiet_q);

  // Keep the slot of every burst in flight
  for (genvar s = 0; s < HmNumSlots; s++) begin : g_held
    a_held_stable :
    assert property (@(posedge clk_i) !checking_q || !rst_ni || !held_q[s]
        || cfg_slots[s] == slots_q[s]);
  end

  // Change nothing on a rejected set
  a_reject_no_change :
  assert property (@(posedge clk_i) !checking_q || !rst_ni || !reject_q || !changed);

  // Activate only a validated set, whole
  a_apply_validated :
  assert property (@(posedge clk_i) !checking_q || !rst_ni || !changed
      || (passed_before_q && cfg_slots[active_slot] == accepted_before_q));

  // Hold the front burst's set from its candidate on
  a_front_whole :
  assert property (@(posedge clk_i) !rst_ni || !front_busy
      || (front_valid_q && cfg_slots[front_slot] == front_cfg_q));

  // Give an admitted burst the set active at its candidate
  a_burst_whole :
  assert property (@(posedge clk_i) !checking_q || !rst_ni || !burst_valid
      || cfg_slots[burst.slot] == front_before_q);

  // Slot references behind the checks above
  logic [HmNumSlots-1:0][CountWidth-1:0] expected_refs;
  logic [7:0] open_expected;

  always_comb begin
    open_expected = 8'(burst_valid);
    for (int s = 0; s < HmNumSlots; s++) begin
      expected_refs[s] = admitted_q[s]
          + CountWidth'(burst_valid && burst.slot == HmSlotWidth'(s))
          + CountWidth'(front_busy && front_slot == HmSlotWidth'(s));
      open_expected = open_expected + 8'(admitted_q[s]);
    end
  end

  for (genvar s = 0; s < HmNumSlots; s++) begin : g_refs
    a_refs :
    assert property (@(posedge clk_i) !rst_ni || u_dut.u_slots.refs_q[s] == expected_refs[s]);
  end

  a_open :
  assert property (@(posedge clk_i) !rst_ni
      || (8'(u_dut.u_seq.open_count_q) == open_expected
      && open_expected <= 8'(HmMaxOpenBursts)));

  a_admit_room :
  assert property (@(posedge clk_i) !rst_ni || u_dut.u_seq.state_o != HmSeqAdmit
      || open_expected < 8'(HmMaxOpenBursts));

  a_pending :
  assert property (@(posedge clk_i) !rst_ni || u_dut.u_slots.commit_state_q == CommitIdle
      || u_dut.u_slots.pending_q == accepted_q);

  a_passed :
  assert property (@(posedge clk_i) !rst_ni
      || (passed_q == (u_dut.u_slots.commit_state_q == CommitWait)) || (passed_q && changed));

  a_state :
  assert property (@(posedge clk_i) !rst_ni || u_dut.u_slots.commit_state_q != CommitSpare);

endmodule
