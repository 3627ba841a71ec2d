// Commit atomicity checks

module hm_ctrl_sva
  import hm_pkg::*;
  import hm_ctrl_pkg::*;
#(
    localparam int unsigned CountWidth = 4
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            cand_valid_i,
    input logic                            armed_i,
    input logic                            burst_active_o,
    input hm_cfg_slots_t                   cfg_slots_o,
    input logic          [HmSlotWidth-1:0] active_slot_o,
    input logic                            burst_valid_o,
    // Only the slot of an admitted burst is read
    /* verilator lint_off UNUSEDSIGNAL */
    input hm_burst_t                       burst_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            burst_done_i,
    input logic          [HmSlotWidth-1:0] done_slot_i,
    input logic                            take,
    input logic                            commit,
    input logic                            commit_busy,
    input logic                            commit_waiting,
    input logic                            validate_done,
    input hm_reason_e                      validate_reason,
    input hm_cfg_t                         shadow,
    input hm_seq_state_e                   seq_state,
    input logic          [HmSlotWidth-1:0] front_slot
);

  // Commit events
  logic commit_accept;
  logic check_done;
  logic check_pass;

  assign commit_accept = commit && !commit_busy;
  assign check_done = commit_busy && !commit_waiting && validate_done;
  assign check_pass = validate_reason == HmReasonNone;

  // Count admitted bursts per slot until their end
  logic [HmNumSlots-1:0][CountWidth-1:0] admitted_q;
  logic [HmNumSlots-1:0] held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admitted_q <= '0;
    end else begin
      for (int s = 0; s < HmNumSlots; s++) begin
        admitted_q[s] <= admitted_q[s]
            + CountWidth'(burst_valid_o && burst_o.slot == HmSlotWidth'(s))
            - CountWidth'(burst_done_i && done_slot_i == HmSlotWidth'(s) && held[s]);
      end
    end
  end

  always_comb begin
    for (int s = 0; s < HmNumSlots; s++) begin
      held[s] = admitted_q[s] != '0;
    end
  end

  // Track the validated set from its snapshot to its activation
  hm_cfg_t accepted_q;
  logic passed_q;
  hm_cfg_slots_t slots_q;
  logic [HmSlotWidth-1:0] active_q;
  logic changed;

  always_ff @(posedge clk_i) begin
    slots_q  <= cfg_slots_o;
    active_q <= active_slot_o;
  end

  assign changed = cfg_slots_o != slots_q || active_slot_o != active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      passed_q   <= 1'b0;
    end else begin
      if (commit_accept) begin
        accepted_q <= shadow;
      end
      if (check_done) begin
        passed_q <= check_pass;
      end else if (changed) begin
        passed_q <= 1'b0;
      end
    end
  end

  // Snapshot the active set at each taken candidate
  hm_cfg_t front_cfg_q;
  logic front_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_cfg_q   <= '0;
      front_valid_q <= 1'b0;
    end else if (take) begin
      front_cfg_q   <= cfg_slots_o[active_slot_o];
      front_valid_q <= 1'b1;
    end
  end

  // Waived because disable iff samples the asynchronous reset at the clock. The
  // checks skip time 0, where a random initial state can meet a clock edge
  // before the reset is driven.
  /* verilator lint_off SYNCASYNCNET */
  a_apply_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0)
      cand_valid_i || burst_active_o || armed_i |=> $stable(
      cfg_slots_o
  ) && $stable(
      active_slot_o
  ));

  for (genvar s = 0; s < HmNumSlots; s++) begin : g_held
    a_held_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0) held[s] |=> $stable(cfg_slots_o[s]));
  end

  a_reject_no_change :
  assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0) check_done && !check_pass |=> $stable(
      cfg_slots_o
  ) && $stable(
      active_slot_o
  ));

  a_apply_validated :
  assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0) $past(
      rst_ni
  ) && changed |-> $past(
      passed_q
  ) && cfg_slots_o[active_slot_o] == $past(
      accepted_q
  ));

  a_front_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0)
      seq_state != HmSeqIdle |-> front_valid_q && cfg_slots_o[front_slot] == front_cfg_q);

  a_burst_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0)
      burst_valid_o |-> cfg_slots_o[burst_o.slot] == $past(
      front_cfg_q
  ));
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind hm_ctrl hm_ctrl_sva u_ctrl_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cand_valid_i   (cand_valid_i),
    .armed_i        (armed_i),
    .burst_active_o (burst_active_o),
    .cfg_slots_o    (cfg_slots_o),
    .active_slot_o  (active_slot_o),
    .burst_valid_o  (burst_valid_o),
    .burst_o        (burst_o),
    .burst_done_i   (burst_done_i),
    .done_slot_i    (done_slot_i),
    .take           (take),
    .commit         (commit),
    .commit_busy    (status.commit_busy),
    .commit_waiting (status.commit_waiting),
    .validate_done  (validate_done),
    .validate_reason(validate_reason),
    .shadow         (shadow),
    .seq_state      (status.seq_state),
    .front_slot     (release_slot)
);
