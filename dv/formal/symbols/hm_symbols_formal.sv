// Symbol conservation harness on the symbol-buffer slots

module hm_symbols_formal
  import hm_pkg::*;
#(
    localparam int unsigned NumSlots   = HmSymbolCredits + HmReplayCredits,
    localparam int unsigned SlotWidth  = hm_clog2(NumSlots),
    localparam int unsigned TallyWidth = 4
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input hm_cfg_slots_t                       cfg_slots_i,
    input logic                                frame_valid_i,
    input hm_desc_t                            frame_desc_i,
    input logic                                alloc_discard_i,
    input logic                                alloc_no_bank_i,
    input logic                                ces_credit_i,
    input logic                                ces_credit_replay_i,
    input logic                                fill_done_i,
    input logic           [     SlotWidth-1:0] fill_slot_i,
    input logic                                corr_valid_i,
    input hm_track_corr_t                      corr_i,
    input logic                                cut_take_i,
    input hm_cut_t                             cut_i,
    input logic                                start_slot_i,
    input logic           [     SlotWidth-1:0] tok_slot_i,
    input logic                                release_i,
    input logic           [     SlotWidth-1:0] release_slot_i,
    input logic           [HmBurstIdWidth-1:0] watch_burst_i,
    input logic                                watch_replay_i,
    input logic           [ HmSymIdxWidth-1:0] watch_symbol_i,
    input logic                                burst_valid_i,
    input hm_burst_t                           burst_i,
    input logic                                cut_valid_i,
    input logic                                start_i,
    input hm_desc_t                            start_desc_i
);

  logic [SlotWidth-1:0] alloc_slot;
  logic [SlotWidth-1:0] order_head;
  logic order_ready;
  logic [HmBurstIdWidth-1:0] issue_burst;
  logic [HmSymIdxWidth-1:0] issue_symbol;
  logic issue_replay;

  // The issue stage always reads the slot it was offered
  hm_eq_slots u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_slots_i        (cfg_slots_i),
      .frame_valid_i      (frame_valid_i),
      .frame_desc_i       (frame_desc_i),
      .alloc_slot_o       (alloc_slot),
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
      .issue_slot_i       (order_head),
      .issue_cfg_slot_o   (),
      .issue_burst_o      (issue_burst),
      .issue_symbol_o     (issue_symbol),
      .issue_replay_o     (issue_replay),
      .start_slot_i       (start_slot_i),
      .tok_slot_i         (tok_slot_i),
      .tok_cpe_re_o       (),
      .tok_cpe_im_o       (),
      .tok_slope_o        (),
      .head_slot_i        (order_head),
      .head_hdr_o         (),
      .head_mod_o         (),
      .head_replay_o      (),
      .head_cfg_slot_o    (),
      .head_discard_o     (),
      .release_i          (release_i),
      .release_slot_i     (release_slot_i),
      .credit_o           (),
      .credit_replay_o    ()
  );

  // The transform's cancel of frames beyond a cut, on the same cuts
  logic cancel;

  hm_fft_cancel u_cancel (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .burst_valid_i(burst_valid_i),
      .burst_i      (burst_i),
      .cut_valid_i  (cut_valid_i),
      .cut_i        (cut_i),
      .start_i      (start_i),
      .start_desc_i (start_desc_i),
      .cancel_o     (cancel)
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

  // Hold the watched frame for the whole trace
  logic [HmBurstIdWidth-1:0] watch_burst_q;
  logic watch_replay_q;
  logic [HmSymIdxWidth-1:0] watch_symbol_q;

  always_ff @(posedge clk_i) begin
    watch_burst_q  <= watch_burst_i;
    watch_replay_q <= watch_replay_i;
    watch_symbol_q <= watch_symbol_i;
  end

  always_comb begin
    if (!init_q) begin
      assume (watch_burst_i == watch_burst_q && watch_replay_i == watch_replay_q
          && watch_symbol_i == watch_symbol_q);
    end
  end

  // Slot states as the rest of hm_eq sees them
  logic alloc;
  logic [NumSlots-1:0] filling;
  logic [NumSlots-1:0] held;
  logic [NumSlots-1:0] reading_q;
  logic [TallyWidth-1:0] held_count;
  logic [TallyWidth-1:0] reading_count;

  assign alloc = frame_valid_i && frame_desc_i.kind == HmFrameData;

  always_comb begin
    held_count = '0;
    reading_count = '0;
    for (int s = 0; s < NumSlots; s++) begin
      filling[s] = u_dut.state_q[s] == SlotFill;
      held[s] = u_dut.state_q[s] != SlotFree;
      held_count = held_count + TallyWidth'(held[s]);
      reading_count = reading_count + TallyWidth'(reading_q[s]);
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

  // Keep the rest of hm_eq to its contracts, and send a frame only with a credit
  logic running_q;

  always_ff @(posedge clk_i) begin
    running_q <= rst_ni;
  end

  always_comb begin
    if (!running_q) begin
      assume (!frame_valid_i);
    end
    if (rst_ni) begin
      assume (32'(fill_slot_i) < NumSlots && 32'(release_slot_i) < NumSlots);
      assume (!fill_done_i || filling[fill_slot_i]);
      assume (!start_slot_i || order_ready);
      assume (!release_i || reading_q[release_slot_i]);
      assume (!(release_i && start_slot_i));
      assume (!alloc || held != '1);
      assume (!corr_valid_i || u_dut.corr_queue_valid);
    end
  end

  // Send the watched frame once
  logic watch_frame;
  logic watch_sent_q;

  assign watch_frame = alloc && frame_desc_i.burst_id == watch_burst_i
      && frame_desc_i.replay == watch_replay_i && frame_desc_i.symbol == watch_symbol_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watch_sent_q <= 1'b0;
    end else if (watch_frame) begin
      watch_sent_q <= 1'b1;
    end
  end

  always_comb begin
    if (watch_sent_q) begin
      assume (!watch_frame);
    end
  end

  // Send the frames of the watched burst in symbol order
  logic sent_after_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sent_after_q <= 1'b0;
    end else if (alloc && frame_desc_i.burst_id == watch_burst_i
        && frame_desc_i.replay == watch_replay_i) begin
      if (frame_desc_i.symbol > watch_symbol_i) begin
        sent_after_q <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni && alloc && frame_desc_i.burst_id == watch_burst_i
        && frame_desc_i.replay == watch_replay_i) begin
      assume (!(sent_after_q && frame_desc_i.symbol <= watch_symbol_i));
      assume (!(watch_sent_q && frame_desc_i.symbol < watch_symbol_i));
    end
  end

  // Follow the watched frame through its slot
  logic watch_held_q;
  logic [SlotWidth-1:0] watch_slot_q;
  logic watch_dropped_q;
  logic watch_record_q;
  logic watch_cut;
  logic watch_start;
  logic watch_free;
  logic record;
  logic record_watched;
  logic record_before;
  logic record_after;

  assign watch_cut = cut_take_i && cut_i.burst_id == watch_burst_i
      && (cut_i.none_valid || watch_symbol_i > cut_i.last_valid);
  assign watch_start = watch_held_q && start_slot_i && order_head == watch_slot_q;
  assign watch_free = watch_held_q
      && ((u_dut.live_drop && u_dut.live_head == watch_slot_q)
      || (u_dut.replay_drop && u_dut.replay_head == watch_slot_q)
      || (release_i && release_slot_i == watch_slot_q));
  assign record = start_slot_i;
  assign record_watched = record && issue_burst == watch_burst_i && issue_replay == watch_replay_i
      && issue_symbol == watch_symbol_i;
  assign record_before = record && issue_burst == watch_burst_i && issue_replay == watch_replay_i
      && issue_symbol < watch_symbol_i;
  assign record_after = record && issue_burst == watch_burst_i && issue_replay == watch_replay_i
      && issue_symbol > watch_symbol_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watch_held_q <= 1'b0;
      watch_slot_q <= '0;
      watch_dropped_q <= 1'b0;
      watch_record_q <= 1'b0;
    end else begin
      if (watch_frame) begin
        watch_held_q <= 1'b1;
        watch_slot_q <= alloc_slot;
        watch_dropped_q <= alloc_discard_i || alloc_no_bank_i || !frame_desc_i.emit;
      end else begin
        if (watch_cut) begin
          watch_dropped_q <= 1'b1;
        end
        if (watch_free) begin
          watch_held_q <= 1'b0;
        end
      end
      if (record_watched) begin
        watch_record_q <= 1'b1;
      end
    end
  end

  logic record_after_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      record_after_q <= 1'b0;
    end else if (record_after) begin
      record_after_q <= 1'b1;
    end
  end

  // Leave as one record at most
  a_no_duplicate :
  assert property (@(posedge clk_i) !rst_ni || !(record_watched && watch_record_q));

  // Carry the watched frame's header on its own record
  a_record_header :
  assert property (@(posedge clk_i) !rst_ni || !watch_start || record_watched);

  a_record_sent :
  assert property (@(posedge clk_i) !rst_ni || !record_watched || watch_start);

  // Free the slot only after its record, or for a frame named by a cut or never emitted
  a_no_loss :
  assert property (@(posedge clk_i) !rst_ni || !watch_free || watch_record_q || watch_start
      || watch_dropped_q);

  // Start a replay record only when no live record is ready
  a_live_first :
  assert property (@(posedge clk_i) !rst_ni || !start_slot_i || !issue_replay || !u_dut.live_ready);

  // Keep records of one burst in symbol order
  a_order_before :
  assert property (@(posedge clk_i) !rst_ni || !(record_before && watch_record_q));

  a_order_after :
  assert property (@(posedge clk_i) !rst_ni || !(record_watched && record_after_q));


  // Tightest live cut of the watched burst since its admission
  logic live_cut_seen_q;
  logic live_cut_none_q;
  logic [HmSymIdxWidth-1:0] live_cut_last_q;
  logic live_cut_seen;
  logic live_cut_none;
  logic [HmSymIdxWidth-1:0] live_cut_last;
  logic watch_admit;
  logic watch_live_cut;

  assign watch_admit = burst_valid_i && burst_i.burst_id == watch_burst_i;
  assign watch_live_cut = cut_valid_i && !cut_i.replay && cut_i.burst_id == watch_burst_i;

  always_comb begin
    live_cut_seen = watch_admit ? 1'b0 : live_cut_seen_q;
    live_cut_none = watch_admit ? 1'b0 : live_cut_none_q;
    live_cut_last = watch_admit ? '0 : live_cut_last_q;
    if (watch_live_cut) begin
      live_cut_none = cut_i.none_valid || (live_cut_seen && live_cut_none);
      if (!live_cut_seen || cut_i.last_valid < live_cut_last) begin
        live_cut_last = cut_i.last_valid;
      end
      live_cut_seen = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live_cut_seen_q <= 1'b0;
      live_cut_none_q <= 1'b0;
      live_cut_last_q <= '0;
    end else begin
      live_cut_seen_q <= live_cut_seen;
      live_cut_none_q <= live_cut_none;
      live_cut_last_q <= live_cut_last;
    end
  end

  // Cancel the watched live frame in the transform only beyond a cut of its burst
  a_cancel_beyond_cut :
  assert property (@(posedge clk_i) !rst_ni || !(cancel && !watch_replay_i
      && start_desc_i.burst_id == watch_burst_i && start_desc_i.symbol == watch_symbol_i)
      || (live_cut_seen_q && (live_cut_none_q || watch_symbol_i > live_cut_last_q)));

  // The watched burst's record in the transform is never looser than its cuts
  localparam int unsigned RecordWidth = 2;
  logic [RecordWidth-1:0] watch_record;

  assign watch_record = RecordWidth'(watch_burst_i);

  a_cancel_record :
  assert property (@(posedge clk_i) !rst_ni || !u_cancel.limit_q[watch_record].valid
      || u_cancel.limit_q[watch_record].burst_id != watch_burst_i
      || (live_cut_seen_q && (!u_cancel.limit_q[watch_record].none_valid || live_cut_none_q)
      && (u_cancel.limit_q[watch_record].none_valid || live_cut_none_q
      || live_cut_last_q <= u_cancel.limit_q[watch_record].last_valid)));

  // Slot table and readout orders behind the checks above
  localparam int unsigned OrderDepth = NumSlots;
  localparam int unsigned OrderPtrWidth = hm_clog2(OrderDepth);

  // Step a readout-order pointer, which wraps at the depth and not at a power of two
  function automatic logic [OrderPtrWidth-1:0] order_index(input logic [OrderPtrWidth-1:0] base,
                                                           input int unsigned step);
    int unsigned sum;
    sum = 32'(base) + step;
    return OrderPtrWidth'(sum >= OrderDepth ? sum - OrderDepth : sum);
  endfunction

  logic [NumSlots-1:0][HmBurstIdWidth-1:0] meta_burst;
  logic [NumSlots-1:0][HmSymIdxWidth-1:0] meta_symbol;
  logic [NumSlots-1:0] meta_replay;
  logic [NumSlots-1:0] meta_emit;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      meta_burst[s]  = u_dut.meta_q[s].burst_id;
      meta_symbol[s] = u_dut.meta_q[s].symbol;
      meta_replay[s] = u_dut.meta_q[s].replay;
      meta_emit[s]   = u_dut.meta_q[s].emit;
    end
  end

  function automatic logic is_watched(input logic [SlotWidth-1:0] slot);
    return meta_burst[slot] == watch_burst_i && meta_replay[slot] == watch_replay_i
        && meta_symbol[slot] == watch_symbol_i;
  endfunction

  function automatic logic is_before(input logic [SlotWidth-1:0] slot);
    return meta_burst[slot] == watch_burst_i && meta_replay[slot] == watch_replay_i
        && meta_symbol[slot] < watch_symbol_i;
  endfunction

  function automatic logic is_after(input logic [SlotWidth-1:0] slot);
    return meta_burst[slot] == watch_burst_i && meta_replay[slot] == watch_replay_i
        && meta_symbol[slot] > watch_symbol_i;
  endfunction

  a_alive :
  assert property (@(posedge clk_i) !running_q || !rst_ni || (u_dut.u_live_order.alive_q
      && u_dut.u_replay_order.alive_q && u_dut.u_corr_queue.alive_q));

  a_order_count :
  assert property (@(posedge clk_i) !rst_ni || TallyWidth'(u_dut.u_live_order.count_q)
      + TallyWidth'(u_dut.u_replay_order.count_q) + reading_count == held_count);

  a_order_pointers :
  assert property (@(posedge clk_i) !rst_ni
      || (32'(u_dut.u_live_order.read_ptr_q) < OrderDepth
      && 32'(u_dut.u_live_order.count_q) <= OrderDepth
      && 32'(u_dut.u_replay_order.read_ptr_q) < OrderDepth
      && 32'(u_dut.u_replay_order.count_q) <= OrderDepth));

  a_order_write :
  assert property (@(posedge clk_i) !rst_ni || (u_dut.u_live_order.write_ptr_q == order_index(
      u_dut.u_live_order.read_ptr_q, u_dut.u_live_order.count_q
  ) && u_dut.u_replay_order.write_ptr_q == order_index(
      u_dut.u_replay_order.read_ptr_q, u_dut.u_replay_order.count_q
  )));

  a_watch_slot :
  assert property (@(posedge clk_i) !rst_ni || !watch_held_q
      || (32'(watch_slot_q) < NumSlots && held[watch_slot_q] && is_watched(
      watch_slot_q
  ) && reading_q[watch_slot_q] == watch_record_q && watch_sent_q));

  a_watch_drop :
  assert property (@(posedge clk_i) !rst_ni || !watch_held_q || watch_dropped_q
      || (!u_dut.discard_q[watch_slot_q] && meta_emit[watch_slot_q]));

  a_record_done :
  assert property (@(posedge clk_i) !rst_ni || !watch_record_q || watch_sent_q);

  a_after_done :
  assert property (@(posedge clk_i) !rst_ni || !record_after_q
      || (sent_after_q && !(watch_held_q && !watch_record_q)));

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    a_state_legal :
    assert property (@(posedge clk_i) !rst_ni || u_dut.state_q[s] <= SlotDrop);

    a_reading :
    assert property (@(posedge clk_i) !rst_ni || reading_q[s] == (u_dut.state_q[s] == SlotRead));

    a_drop_cause :
    assert property (@(posedge clk_i) !rst_ni || u_dut.state_q[s] != SlotDrop
        || u_dut.discard_q[s] || !meta_emit[s]);

    a_one_copy :
    assert property (@(posedge clk_i) !rst_ni || !held[s] || !is_watched(
        SlotWidth'(s)
    ) || (watch_held_q && watch_slot_q == SlotWidth'(s)));

    a_after_sent :
    assert property (@(posedge clk_i) !rst_ni || !held[s] || !is_after(
        SlotWidth'(s)
    ) || sent_after_q);

    a_before_done :
    assert property (@(posedge clk_i) !rst_ni || !watch_record_q || !held[s] || reading_q[s]
        || !is_before(
        SlotWidth'(s)
    ));

    a_after_waits :
    assert property (@(posedge clk_i) !rst_ni || !watch_sent_q || !held[s] || !is_after(
        SlotWidth'(s)
    ) || watch_record_q || !watch_held_q || !reading_q[s]);
  end

  // Entries of both orders, each context in its own
  logic [1:0][OrderDepth-1:0][SlotWidth-1:0] order_entry;
  logic [1:0][OrderDepth-1:0] order_used;

  always_comb begin
    for (int i = 0; i < OrderDepth; i++) begin
      order_entry[0][i] = u_dut.u_live_order.entry_q[order_index(u_dut.u_live_order.read_ptr_q, i)];
      order_entry[1][i] =
          u_dut.u_replay_order.entry_q[order_index(u_dut.u_replay_order.read_ptr_q, i)];
      order_used[0][i] = 32'(u_dut.u_live_order.count_q) > i;
      order_used[1][i] = 32'(u_dut.u_replay_order.count_q) > i;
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

      for (genvar j = 0; j < i; j++) begin : g_pair
        // Keep the watched frame behind earlier symbols and ahead of later ones
        a_order_rank :
        assert property (@(posedge clk_i) !rst_ni || !order_used[c][i]
            || !((order_entry[c][j] == watch_slot_q && watch_held_q && is_before(
            entry
        )) || (entry == watch_slot_q && watch_held_q && is_after(
            order_entry[c][j]
        ))));
      end

      // List every slot once over both orders
      for (genvar d = 0; d <= c; d++) begin : g_other
        for (genvar j = 0; j < ((d == c) ? i : OrderDepth); j++) begin : g_once
          a_order_once :
          assert property (@(posedge clk_i) !rst_ni || !order_used[c][i] || !order_used[d][j]
              || entry != order_entry[d][j]);
        end
      end
    end
  end

endmodule
