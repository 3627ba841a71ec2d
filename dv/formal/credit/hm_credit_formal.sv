// Frame credit conservation harness

module hm_credit_formal
  import hm_pkg::*;
#(
    localparam hm_build_t Build = HmBuildSmall,
    localparam int unsigned NumBanks = 2,
    localparam int unsigned NumSlots = HmSymbolCredits + HmReplayCredits,
    localparam int unsigned SlotWidth = hm_clog2(NumSlots),
    localparam int unsigned TallyWidth = 5
) (
    input logic                                                     clk_i,
    input logic                                                     rst_ni,
    input hm_cfg_slots_t                                            cfg_slots_i,
    input logic                                                     burst_valid_i,
    input hm_burst_t                                                burst_i,
    input logic                                                     cut_valid_i,
    input hm_cut_t                                                  cut_i,
    input logic             [  HmTimeWidth-1:0]                     now_time_i,
    input logic             [HmMaxAntennas-1:0]                     ant_dropped_i,
    input logic                                                     shift_valid_i,
    input hm_window_shift_t                                         shift_i,
    input logic             [     NumBanks-1:0]                     chest_bank_valid_i,
    input logic             [     NumBanks-1:0]                     chest_bank_ready_i,
    input logic             [     NumBanks-1:0][HmBurstIdWidth-1:0] chest_bank_burst_i,
    input logic             [     NumBanks-1:0]                     chest_bank_replay_i,
    input logic                                                     chest_bank_free_i,
    input logic                                                     replay_offer_valid_i,
    input hm_frame_req_t                                            replay_offer_i,
    input logic                                                     frame_done_i,
    input logic                                                     frame_drop_i,
    input logic                                                     frame_cancel_i,
    input logic                                                     ces1_done_i,
    input logic                                                     rot_valid_i,
    input logic                                                     rot_last_i,
    input logic                                                     rot_desc_valid_i,
    input hm_desc_t                                                 rot_desc_i,
    input logic                                                     req_ready_i,
    input logic                                                     frame_valid_i,
    input hm_desc_t                                                 frame_desc_i,
    input logic                                                     alloc_discard_i,
    input logic                                                     alloc_no_bank_i,
    input logic                                                     ces_credit_i,
    input logic                                                     ces_credit_replay_i,
    input logic                                                     fill_done_i,
    input logic             [    SlotWidth-1:0]                     fill_slot_i,
    input logic                                                     corr_valid_i,
    input hm_track_corr_t                                           corr_i,
    input logic                                                     cut_take_i,
    input logic                                                     start_slot_i,
    input logic             [    SlotWidth-1:0]                     issue_slot_i,
    input logic             [    SlotWidth-1:0]                     tok_slot_i,
    input logic             [    SlotWidth-1:0]                     head_slot_i,
    input logic                                                     release_i,
    input logic             [    SlotWidth-1:0]                     release_slot_i
);

  logic credit;
  logic credit_replay;
  logic req_valid;
  hm_frame_req_t req;
  logic [SlotWidth-1:0] order_head;
  logic order_ready;

  hm_fft_sched #(
      .Build(Build)
  ) u_sched (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_slots_i         (cfg_slots_i),
      .burst_valid_i       (burst_valid_i),
      .burst_i             (burst_i),
      .cut_valid_i         (cut_valid_i),
      .cut_i               (cut_i),
      .now_time_i          (now_time_i),
      .ant_dropped_i       (ant_dropped_i),
      .credit_i            (credit),
      .credit_replay_i     (credit_replay),
      .shift_valid_i       (shift_valid_i),
      .shift_i             (shift_i),
      .chest_bank_valid_i  (chest_bank_valid_i),
      .chest_bank_ready_i  (chest_bank_ready_i),
      .chest_bank_burst_i  (chest_bank_burst_i),
      .chest_bank_replay_i (chest_bank_replay_i),
      .chest_bank_free_i   (chest_bank_free_i),
      .replay_offer_valid_i(replay_offer_valid_i),
      .replay_offer_i      (replay_offer_i),
      .frame_done_i        (frame_done_i),
      .frame_drop_i        (frame_drop_i),
      .frame_cancel_i      (frame_cancel_i),
      .ces1_done_i         (ces1_done_i),
      .rot_valid_i         (rot_valid_i),
      .rot_last_i          (rot_last_i),
      .desc_valid_i        (rot_desc_valid_i),
      .desc_i              (rot_desc_i),
      .req_valid_o         (req_valid),
      .req_ready_i         (req_ready_i),
      .req_o               (req)
  );

  hm_eq_slots u_slots (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_slots_i        (cfg_slots_i),
      .frame_valid_i      (frame_valid_i),
      .frame_desc_i       (frame_desc_i),
      .alloc_slot_o       (),
      .alloc_discard_i    (alloc_discard_i),
      .alloc_no_bank_i    (alloc_no_bank_i),
      .ces_credit_i       (ces_credit_i),
      .ces_credit_replay_i(ces_credit_replay_i),
      .fill_done_i        (fill_done_i),
      .fill_slot_i        (fill_slot_i),
      .write_ok_o         (),
      .discard_o          (),
      .pilot_start_o      (),
      .pilot_slot_o       (),
      .corr_valid_i       (corr_valid_i),
      .corr_i             (corr_i),
      .cut_take_i         (cut_take_i),
      .cut_i              (cut_i),
      .order_ready_o      (order_ready),
      .order_head_o       (order_head),
      .order_cfg_slot_o   (),
      .issue_slot_i       (issue_slot_i),
      .issue_cfg_slot_o   (),
      .issue_burst_o      (),
      .issue_symbol_o     (),
      .issue_replay_o     (),
      .start_slot_i       (start_slot_i),
      .tok_slot_i         (tok_slot_i),
      .tok_cpe_re_o       (),
      .tok_cpe_im_o       (),
      .tok_slope_o        (),
      .head_slot_i        (head_slot_i),
      .head_hdr_o         (),
      .head_mod_o         (),
      .head_replay_o      (),
      .head_cfg_slot_o    (),
      .head_discard_o     (),
      .release_i          (release_i),
      .release_slot_i     (release_slot_i),
      .credit_o           (credit),
      .credit_replay_o    (credit_replay)
  );

  // State codes of hm_eq_slots
  localparam logic [2:0] SlotFree = 3'd0;
  localparam logic [2:0] SlotFill = 3'd1;
  localparam logic [2:0] SlotRead = 3'd4;
  localparam logic [2:0] SlotDrop = 3'd5;

  // Reset in the first cycle only. The flag starts from its declared value, which the solver
  // takes as the initial state.
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // Frames between the scheduler and hm_eq by context, neither made nor lost on the way. A live
  // frame that the input ring stops or the transform cancels at a cut returns its credit to the
  // scheduler instead of reaching hm_eq.
  logic take;
  logic arrive_data;
  logic take_live;
  logic take_replay;
  logic arrive_live;
  logic arrive_replay;
  logic ces_live;
  logic ces_replay;
  logic [TallyWidth-1:0] transit_live_q;
  logic [TallyWidth-1:0] transit_replay_q;

  assign take = req_valid && req_ready_i;
  assign arrive_data = frame_valid_i && frame_desc_i.kind == HmFrameData;
  assign take_live = take && !req.replay;
  assign take_replay = take && req.replay;
  assign arrive_live = arrive_data && !frame_desc_i.replay;
  assign arrive_replay = arrive_data && frame_desc_i.replay;
  assign ces_live = ces_credit_i && !ces_credit_replay_i;
  assign ces_replay = ces_credit_i && ces_credit_replay_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      transit_live_q   <= '0;
      transit_replay_q <= '0;
    end else begin
      transit_live_q <= transit_live_q + TallyWidth'(take_live) - TallyWidth'(arrive_live)
          - TallyWidth'(ces_live) - TallyWidth'(frame_drop_i) - TallyWidth'(frame_cancel_i);
      transit_replay_q <= transit_replay_q + TallyWidth'(take_replay)
          - TallyWidth'(arrive_replay) - TallyWidth'(ces_replay);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (TallyWidth'(arrive_live) + TallyWidth'(ces_live) + TallyWidth'(frame_drop_i)
          + TallyWidth'(frame_cancel_i) <= transit_live_q);
      assume (TallyWidth'(arrive_replay) + TallyWidth'(ces_replay) <= transit_replay_q);
    end
  end

  // Slot states as the rest of hm_eq sees them
  logic [  NumSlots-1:0] filling;
  logic [  NumSlots-1:0] reading_q;
  logic [  NumSlots-1:0] held;
  logic [TallyWidth-1:0] held_count;
  logic [TallyWidth-1:0] held_live;
  logic [TallyWidth-1:0] held_replay;

  always_comb begin
    held_count  = '0;
    held_live   = '0;
    held_replay = '0;
    for (int s = 0; s < NumSlots; s++) begin
      filling[s] = u_slots.state_q[s] == SlotFill;
      held[s] = u_slots.state_q[s] != SlotFree;
      held_count = held_count + TallyWidth'(held[s]);
      held_live = held_live + TallyWidth'(held[s] && !u_slots.meta_q[s].replay);
      held_replay = held_replay + TallyWidth'(held[s] && u_slots.meta_q[s].replay);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reading_q <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if (start_slot_i && order_head == SlotWidth'(s)) begin
          reading_q[s] <= 1'b1;
        end else if (release_i && release_slot_i == SlotWidth'(s)) begin
          reading_q[s] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (32'(fill_slot_i) < NumSlots && 32'(release_slot_i) < NumSlots);
      assume (!fill_done_i || filling[fill_slot_i]);
      assume (!start_slot_i || order_ready);
      assume (!release_i || reading_q[release_slot_i]);
      assume (!(release_i && start_slot_i));
    end
  end

  // Offer only replay frames from the replay store
  always_comb begin
    if (rst_ni && replay_offer_valid_i) begin
      assume (replay_offer_i.replay);
    end
  end

  // Owe corrections only for frames whose pilots went out
  always_comb begin
    if (rst_ni && corr_valid_i) begin
      assume (u_slots.corr_queue_valid);
    end
  end

  // Credits held by each context, in transit, in a slot or owed back
  logic [TallyWidth-1:0] live_tally;
  logic [TallyWidth-1:0] replay_tally;
  logic [TallyWidth-1:0] sched_free;
  logic [TallyWidth-1:0] sched_live;
  logic [TallyWidth-1:0] sched_replay;

  assign live_tally   = transit_live_q + held_live + TallyWidth'(u_slots.live_credits_q);
  assign replay_tally = transit_replay_q + held_replay + TallyWidth'(u_slots.replay_credits_q);
  assign sched_free   = TallyWidth'(u_sched.credits_q);
  assign sched_live   = TallyWidth'(u_sched.live_held_q);
  assign sched_replay = TallyWidth'(u_sched.replay_held_q);

  a_credit_total :
  assert property (@(posedge clk_i) !rst_ni
      || sched_free + live_tally + replay_tally == TallyWidth'(NumSlots));

  a_live_held :
  assert property (@(posedge clk_i) !rst_ni || sched_live == live_tally);

  a_replay_held :
  assert property (@(posedge clk_i) !rst_ni || sched_replay == replay_tally);

  a_credit_range :
  assert property (@(posedge clk_i) !rst_ni || (sched_free <= TallyWidth'(NumSlots)
      && sched_live <= TallyWidth'(HmSymbolCredits) && sched_replay <= TallyWidth'(HmReplayCredits)));

  a_tally_range :
  assert property (@(posedge clk_i) !rst_ni || (live_tally <= TallyWidth'(HmSymbolCredits)
      && replay_tally <= TallyWidth'(HmReplayCredits)));

  // Bound each term, so that no sum above wraps
  a_live_terms :
  assert property (@(posedge clk_i) !rst_ni || (transit_live_q <= TallyWidth'(HmSymbolCredits)
      && TallyWidth'(u_slots.live_credits_q) <= TallyWidth'(HmSymbolCredits)));

  a_replay_terms :
  assert property (@(posedge clk_i) !rst_ni || (transit_replay_q <= TallyWidth'(HmReplayCredits)
      && TallyWidth'(u_slots.replay_credits_q) <= TallyWidth'(HmReplayCredits)));

  // Take and return credits only within each context's limit
  logic credit_room;

  assign credit_room = u_sched.credits_q != '0 && (req.replay ?
      sched_replay < TallyWidth'(HmReplayCredits) : sched_live < TallyWidth'(HmSymbolCredits));

  a_take_with_credit :
  assert property (@(posedge clk_i) !rst_ni || !take || credit_room);

  a_credit_return :
  assert property (@(posedge clk_i) !rst_ni || !credit
      || (credit_replay ? sched_replay != '0 : sched_live != '0));

  // Credit checks of the request pipeline, fresh once the settle count has run down
  a_request_credit :
  assert property (@(posedge clk_i) !rst_ni || !u_sched.req_valid_q || credit_room);

  a_eval_credit :
  assert property (@(posedge clk_i) !rst_ni || u_sched.settle_q > 3'd3 || !u_sched.eval_ok_q
      || u_sched.live_credit_ok);

  a_decide_credit :
  assert property (@(posedge clk_i) !rst_ni || u_sched.settle_q > 3'd2 || !u_sched.decide_ok_q
      || u_sched.live_credit_ok);

  // Track the slots being read as the unit does
  for (genvar s = 0; s < NumSlots; s++) begin : g_read
    a_reading :
    assert property (@(posedge clk_i) !rst_ni || reading_q[s] == (u_slots.state_q[s] == SlotRead));
  end

  // Readout orders list every held slot not yet read, once, each in its own context
  localparam int unsigned OrderDepth = NumSlots;
  localparam int unsigned OrderPtrWidth = hm_clog2(OrderDepth);

  // Step a readout-order pointer, which wraps at the depth and not at a power of two
  function automatic logic [OrderPtrWidth-1:0] order_index(input logic [OrderPtrWidth-1:0] base,
                                                           input int unsigned step);
    int unsigned sum;
    sum = 32'(base) + step;
    return OrderPtrWidth'(sum >= OrderDepth ? sum - OrderDepth : sum);
  endfunction

  logic [TallyWidth-1:0] reading_count;

  always_comb begin
    reading_count = '0;
    for (int s = 0; s < NumSlots; s++) begin
      reading_count = reading_count + TallyWidth'(reading_q[s]);
    end
  end

  a_order_count :
  assert property (@(posedge clk_i) !rst_ni || TallyWidth'(u_slots.u_live_order.count_q)
      + TallyWidth'(u_slots.u_replay_order.count_q) + reading_count == held_count);

  a_order_pointers :
  assert property (@(posedge clk_i) !rst_ni
      || (32'(u_slots.u_live_order.read_ptr_q) < OrderDepth
      && 32'(u_slots.u_live_order.count_q) <= OrderDepth
      && 32'(u_slots.u_replay_order.read_ptr_q) < OrderDepth
      && 32'(u_slots.u_replay_order.count_q) <= OrderDepth));

  a_order_write :
  assert property (@(posedge clk_i) !rst_ni || (u_slots.u_live_order.write_ptr_q == order_index(
      u_slots.u_live_order.read_ptr_q, u_slots.u_live_order.count_q
  ) && u_slots.u_replay_order.write_ptr_q == order_index(
      u_slots.u_replay_order.read_ptr_q, u_slots.u_replay_order.count_q
  )));

  for (genvar s = 0; s < NumSlots; s++) begin : g_state
    a_state_legal :
    assert property (@(posedge clk_i) !rst_ni || u_slots.state_q[s] <= SlotDrop);
  end

  logic [1:0][OrderDepth-1:0][SlotWidth-1:0] order_entry;
  logic [1:0][OrderDepth-1:0] order_used;
  logic [NumSlots-1:0] meta_replay;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      meta_replay[s] = u_slots.meta_q[s].replay;
    end
    for (int i = 0; i < OrderDepth; i++) begin
      order_entry[0][i] =
          u_slots.u_live_order.entry_q[order_index(u_slots.u_live_order.read_ptr_q, i)];
      order_entry[1][i] =
          u_slots.u_replay_order.entry_q[order_index(u_slots.u_replay_order.read_ptr_q, i)];
      order_used[0][i] = 32'(u_slots.u_live_order.count_q) > i;
      order_used[1][i] = 32'(u_slots.u_replay_order.count_q) > i;
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_context
    for (genvar i = 0; i < OrderDepth; i++) begin : g_order
      logic [SlotWidth-1:0] entry;

      assign entry = order_entry[c][i];

      a_order_entry :
      assert property (@(posedge clk_i) !rst_ni || !order_used[c][i]
          || (32'(entry) < NumSlots && held[entry] && !reading_q[entry]
          && meta_replay[entry] == 1'(c)));

      for (genvar d = 0; d <= c; d++) begin : g_other
        for (genvar j = 0; j < ((d == c) ? i : OrderDepth); j++) begin : g_once
          a_order_once :
          assert property (@(posedge clk_i) !rst_ni || !order_used[c][i] || !order_used[d][j]
              || entry != order_entry[d][j]);
        end
      end
    end
  end

  // A frame of either context below its limit always finds a free credit
  a_live_never_waits :
  assert property (@(posedge clk_i) !rst_ni || sched_live >= TallyWidth'(HmSymbolCredits)
      || u_sched.live_credit_ok);

  a_replay_never_waits :
  assert property (@(posedge clk_i) !rst_ni || sched_replay >= TallyWidth'(HmReplayCredits)
      || u_sched.replay_credit_ok);

  // Find a free slot for every data frame
  a_slot_free :
  assert property (@(posedge clk_i) !rst_ni || !arrive_data || held != '1);

endmodule
