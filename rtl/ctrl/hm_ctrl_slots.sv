// Commit and configuration slots

module hm_ctrl_slots
  import hm_pkg::*;
  import hm_ctrl_pkg::*;
#(
    parameter hm_build_t Build = HmBuildLarge,
    parameter type cfg_t = hm_cfg_t
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                commit_i,
    input  cfg_t                                shadow_i,
    output logic                                validate_start_o,
    input  logic                                validate_done_i,
    input  hm_reason_e                          validate_reason_i,
    input  logic                                front_quiet_i,
    input  logic                                replay_pending_i,
    input  logic                                take_i,
    input  logic                                release_i,
    input  logic              [HmSlotWidth-1:0] release_slot_i,
    input  logic                                done_i,
    input  logic              [HmSlotWidth-1:0] done_slot_i,
    output cfg_t              [ HmNumSlots-1:0] cfg_slots_o,
    output logic              [HmSlotWidth-1:0] active_slot_o,
    output logic                                det_restart_o,
    output logic                                commit_busy_o,
    output logic                                commit_waiting_o,
    output logic                                geometry_wait_o,
    output hm_commit_result_e                   result_o,
    output hm_reason_e                          reason_o,
    output logic              [ HmNumSlots-1:0] slot_held_o,
    output logic                                applied_o,
    output logic              [            1:0] rejects_o
);

  localparam cfg_t SlotReset = cfg_t'(hm_shadow_cfg(hm_shadow_reset(Build.num_antennas)));
  localparam logic [HmRefWidth-1:0] RefMax = '1;

  typedef enum logic [1:0] {
    CommitIdle  = 2'd0,
    CommitCheck = 2'd1,
    CommitWait  = 2'd2
  } commit_state_e;

  commit_state_e commit_state_q;
  cfg_t pending_q;
  cfg_t [HmNumSlots-1:0] slots_q;
  logic [HmSlotWidth-1:0] active_q;
  logic [HmNumSlots-1:0][HmRefWidth-1:0] refs_q;
  hm_commit_result_e result_q;
  hm_reason_e reason_q;
  logic restart_q;

  logic accept_commit;
  logic busy_commit;
  logic check_reject;
  logic check_accept;
  logic [HmNumSlots-1:0] free;
  logic any_free;
  logic [HmSlotWidth-1:0] free_slot;
  logic same_geometry;
  logic activate;
  // Only the geometry and detection fields are compared
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_t active_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic restart_needed;

  assign active_cfg = slots_q[active_q];

  // Sort the commit request
  assign accept_commit = commit_i && (commit_state_q == CommitIdle);
  assign busy_commit = commit_i && (commit_state_q != CommitIdle);
  assign check_reject = (commit_state_q == CommitCheck) && validate_done_i
      && (validate_reason_i != HmReasonNone);
  assign check_accept = (commit_state_q == CommitCheck) && validate_done_i
      && (validate_reason_i == HmReasonNone);
  assign validate_start_o = accept_commit;

  // Pick the lowest free slot
  always_comb begin
    free_slot = '0;
    any_free  = 1'b0;
    for (int s = HmNumSlots - 1; s >= 0; s--) begin
      free[s] = (refs_q[s] == '0) && (HmSlotWidth'(s) != active_q);
      if (free[s]) begin
        free_slot = HmSlotWidth'(s);
        any_free  = 1'b1;
      end
    end
  end

  // Decide activation
  assign same_geometry = (pending_q.fft_log2 == active_cfg.fft_log2)
      && (pending_q.cp_len == active_cfg.cp_len)
      && (pending_q.sample_period == active_cfg.sample_period)
      && (pending_q.ant_mask == active_cfg.ant_mask);
  assign activate = (commit_state_q == CommitWait) && any_free && front_quiet_i
      && (!replay_pending_i || same_geometry);
  assign restart_needed = (pending_q.fft_log2 != active_cfg.fft_log2)
      || (pending_q.sample_period != active_cfg.sample_period)
      || (pending_q.ant_mask != active_cfg.ant_mask)
      || (pending_q.det_threshold != active_cfg.det_threshold)
      || (pending_q.det_plateau != active_cfg.det_plateau);

  // Commit state, result and reason
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_state_q <= CommitIdle;
      result_q <= HmResultNone;
      reason_q <= HmReasonNone;
    end else begin
      case (commit_state_q)
        CommitIdle: begin
          if (accept_commit) begin
            commit_state_q <= CommitCheck;
          end
        end
        CommitCheck: begin
          if (check_reject) begin
            commit_state_q <= CommitIdle;
          end else if (check_accept) begin
            commit_state_q <= CommitWait;
          end
        end
        CommitWait: begin
          if (activate) begin
            commit_state_q <= CommitIdle;
          end
        end
        default: begin
          commit_state_q <= CommitIdle;
        end
      endcase

      // Report the latest request, a busy rejection last
      if (check_reject) begin
        result_q <= HmResultRejected;
        reason_q <= validate_reason_i;
      end
      if (activate) begin
        result_q <= HmResultApplied;
        reason_q <= HmReasonNone;
      end
      if (busy_commit) begin
        result_q <= HmResultRejected;
        reason_q <= HmReasonBusy;
      end
    end
  end

  // Snapshot the shadow
  always_ff @(posedge clk_i) begin
    if (accept_commit) begin
      pending_q <= shadow_i;
    end
  end

  // Slots and the active index
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_q   <= {HmNumSlots{SlotReset}};
      active_q  <= '0;
      restart_q <= 1'b0;
    end else begin
      restart_q <= activate && restart_needed;
      if (activate) begin
        slots_q[free_slot] <= pending_q;
        active_q <= free_slot;
      end
    end
  end

  // Count the bursts that hold each slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refs_q <= '0;
    end else begin
      for (int s = 0; s < HmNumSlots; s++) begin
        refs_q[s] <= refs_q[s] + HmRefWidth'(take_i && (HmSlotWidth'(s) == active_q))
            - HmRefWidth'(release_i && (HmSlotWidth'(s) == release_slot_i))
            - HmRefWidth'(done_i && (HmSlotWidth'(s) == done_slot_i));
      end
    end
  end

  always_comb begin
    for (int s = 0; s < HmNumSlots; s++) begin
      slot_held_o[s] = refs_q[s] != '0;
    end
  end

  assign cfg_slots_o = slots_q;
  assign active_slot_o = active_q;
  assign det_restart_o = restart_q;
  assign commit_busy_o = commit_state_q != CommitIdle;
  assign commit_waiting_o = commit_state_q == CommitWait;
  assign geometry_wait_o = (commit_state_q == CommitWait) && !same_geometry;
  assign result_o = result_q;
  assign reason_o = reason_q;
  assign applied_o = activate;
  assign rejects_o = 2'(check_reject) + 2'(busy_commit);

`ifndef SYNTHESIS
  // Waived because disable iff samples the asynchronous reset at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Candidates never meet an activation
  a_take_not_activate :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(take_i && activate));

  for (genvar s = 0; s < HmNumSlots; s++) begin : g_slot_checks
    // Reference counts never wrap
    a_ref_no_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (refs_q[s] == '0) |-> !((release_i && (release_slot_i == s))
        || (done_i && (done_slot_i == s))) || (take_i && (active_q == s)));

    a_ref_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (refs_q[s] == RefMax) |-> !(take_i && (active_q == s)));

    // A slot that a burst holds, or the active one, never changes
    a_held_slot_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ((refs_q[s] != '0) || (active_q == s)) |=> $stable(
        slots_q[s]
    ));
  end

  // Only a validated set becomes active
  a_activate_from_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      activate |-> commit_state_q == CommitWait);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
