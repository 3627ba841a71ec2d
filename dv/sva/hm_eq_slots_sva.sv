// Symbol conservation checks on the symbol-buffer slots

module hm_eq_slots_sva
  import hm_pkg::*;
#(
    localparam int unsigned NumSlots  = HmSymbolCredits + HmReplayCredits,
    localparam int unsigned SlotWidth = hm_clog2(NumSlots),
    localparam int unsigned Contexts  = 2 ** (HmBurstIdWidth + 1)
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          frame_valid_i,
    // Only the identity and emit flag of a frame and of a cut are read
    /* verilator lint_off UNUSEDSIGNAL */
    input hm_desc_t                      frame_desc_i,
    input hm_cut_t                       cut_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [     SlotWidth-1:0] alloc_slot_o,
    input logic                          alloc_discard_i,
    input logic                          alloc_no_bank_i,
    input logic                          cut_take_i,
    input logic     [     SlotWidth-1:0] order_head_o,
    input logic                          start_slot_i,
    input logic                          live_drop,
    input logic     [     SlotWidth-1:0] live_head,
    input logic                          replay_drop,
    input logic     [     SlotWidth-1:0] replay_head,
    input logic                          live_ready,
    input logic                          release_i,
    input logic     [     SlotWidth-1:0] release_slot_i,
    input logic     [HmBurstIdWidth-1:0] start_burst,
    input logic     [ HmSymIdxWidth-1:0] start_symbol,
    input logic                          start_replay
);

  // Copy each frame's identity at its slot
  logic alloc;
  logic [NumSlots-1:0] held_q;
  logic [NumSlots-1:0] started_q;
  logic [NumSlots-1:0] dropped_q;
  logic [NumSlots-1:0][HmBurstIdWidth-1:0] burst_q;
  logic [NumSlots-1:0][HmSymIdxWidth-1:0] symbol_q;
  logic [NumSlots-1:0] replay_q;

  assign alloc = frame_valid_i && frame_desc_i.kind == HmFrameData;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      started_q <= '0;
      dropped_q <= '0;
      burst_q <= '0;
      symbol_q <= '0;
      replay_q <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if (cut_take_i && held_q[s] && burst_q[s] == cut_i.burst_id
            && (cut_i.none_valid || symbol_q[s] > cut_i.last_valid)) begin
          dropped_q[s] <= 1'b1;
        end
        if (start_slot_i && order_head_o == SlotWidth'(s)) begin
          started_q[s] <= 1'b1;
        end
        if ((live_drop && live_head == SlotWidth'(s)) || (replay_drop && replay_head == SlotWidth'(s))
            || (release_i && release_slot_i == SlotWidth'(s))) begin
          held_q[s] <= 1'b0;
        end
        if (alloc && alloc_slot_o == SlotWidth'(s)) begin
          held_q[s] <= 1'b1;
          started_q[s] <= 1'b0;
          dropped_q[s] <= alloc_discard_i || alloc_no_bank_i || !frame_desc_i.emit;
          burst_q[s] <= frame_desc_i.burst_id;
          symbol_q[s] <= frame_desc_i.symbol;
          replay_q[s] <= frame_desc_i.replay;
        end
      end
    end
  end

  // Track the last record started in each context of each burst
  logic [Contexts-1:0] any_started_q;
  logic [Contexts-1:0][HmSymIdxWidth-1:0] last_started_q;
  logic [HmBurstIdWidth:0] alloc_context;
  logic [HmBurstIdWidth:0] start_context;

  assign alloc_context = {frame_desc_i.replay, frame_desc_i.burst_id};
  assign start_context = {start_replay, start_burst};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      any_started_q  <= '0;
      last_started_q <= '0;
    end else begin
      if (start_slot_i) begin
        any_started_q[start_context]  <= 1'b1;
        last_started_q[start_context] <= start_symbol;
      end
      // A burst id seen again at symbol 0 starts a new burst
      if (alloc && frame_desc_i.symbol == '0) begin
        any_started_q[alloc_context] <= 1'b0;
      end
    end
  end

  // Waived because disable iff samples the asynchronous reset at the clock. The
  // checks skip time 0, where a random initial state can meet a clock edge
  // before the reset is driven.
  /* verilator lint_off SYNCASYNCNET */
  a_record_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0)
      start_slot_i |-> held_q[order_head_o] && start_burst == burst_q[order_head_o]
      && start_symbol == symbol_q[order_head_o] && start_replay == replay_q[order_head_o]);

  a_no_duplicate :
  assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0)
      start_slot_i |-> !started_q[order_head_o]);

  a_no_loss_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0)
      live_drop |-> dropped_q[live_head] && !started_q[live_head] && !replay_q[live_head]);

  a_no_loss_replay :
  assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0)
      replay_drop |-> dropped_q[replay_head] && !started_q[replay_head] && replay_q[replay_head]);

  a_release_started :
  assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0)
      release_i |-> held_q[release_slot_i] && started_q[release_slot_i]);

  a_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0)
      start_slot_i && any_started_q[start_context] |->
      start_symbol > last_started_q[start_context]);

  a_live_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0)
      start_slot_i && start_replay |-> !live_ready);
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind hm_eq_slots hm_eq_slots_sva u_slots_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .frame_valid_i  (frame_valid_i),
    .frame_desc_i   (frame_desc_i),
    .cut_i          (cut_i),
    .alloc_slot_o   (alloc_slot_o),
    .alloc_discard_i(alloc_discard_i),
    .alloc_no_bank_i(alloc_no_bank_i),
    .cut_take_i     (cut_take_i),
    .order_head_o   (order_head_o),
    .start_slot_i   (start_slot_i),
    .live_drop      (live_drop),
    .live_head      (live_head),
    .replay_drop    (replay_drop),
    .replay_head    (replay_head),
    .live_ready     (live_ready),
    .release_i      (release_i),
    .release_slot_i (release_slot_i),
    .start_burst    (meta_q[order_head_o].burst_id),
    .start_symbol   (meta_q[order_head_o].symbol),
    .start_replay   (meta_q[order_head_o].replay)
);
