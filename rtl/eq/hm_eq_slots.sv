// Symbol-buffer slots, corrections and credits

module hm_eq_slots
  import hm_pkg::*;
#(
    parameter  type         desc_t    = hm_desc_t,
    parameter  type         corr_t    = hm_track_corr_t,
    parameter  type         cut_t     = hm_cut_t,
    localparam int unsigned NumSlots  = HmSymbolCredits + HmReplayCredits,
    localparam int unsigned SlotWidth = hm_clog2(NumSlots)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  hm_cfg_slots_t                       cfg_slots_i,
    // Frames entering the unit
    input  logic                                frame_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  desc_t                               frame_desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           [     SlotWidth-1:0] alloc_slot_o,
    input  logic                                alloc_discard_i,
    input  logic                                alloc_no_bank_i,
    input  logic                                ces_credit_i,
    input  logic                                ces_credit_replay_i,
    // Combined frames
    input  logic                                fill_done_i,
    input  logic           [     SlotWidth-1:0] fill_slot_i,
    output logic           [      NumSlots-1:0] write_ok_o,
    output logic           [      NumSlots-1:0] discard_o,
    output logic                                pilot_start_o,
    output logic           [     SlotWidth-1:0] pilot_slot_o,
    // Corrections and cuts
    input  logic                                corr_valid_i,
    input  corr_t                               corr_i,
    input  logic                                cut_take_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  cut_t                                cut_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Readout order and issue
    output logic                                order_ready_o,
    output logic           [     SlotWidth-1:0] order_head_o,
    output logic           [   HmSlotWidth-1:0] order_cfg_slot_o,
    input  logic           [     SlotWidth-1:0] issue_slot_i,
    output logic           [   HmSlotWidth-1:0] issue_cfg_slot_o,
    output logic           [HmBurstIdWidth-1:0] issue_burst_o,
    output logic           [ HmSymIdxWidth-1:0] issue_symbol_o,
    output logic                                issue_replay_o,
    input  logic                                start_slot_i,
    input  logic           [     SlotWidth-1:0] tok_slot_i,
    output logic signed    [     HmEqWidth-1:0] tok_cpe_re_o,
    output logic signed    [     HmEqWidth-1:0] tok_cpe_im_o,
    output logic signed    [     HmEqWidth-1:0] tok_slope_o,
    // Record metadata and release
    input  logic           [     SlotWidth-1:0] head_slot_i,
    output hm_rec_header_t                      head_hdr_o,
    output hm_mod_e                             head_mod_o,
    output logic                                head_replay_o,
    output logic           [   HmSlotWidth-1:0] head_cfg_slot_o,
    output logic                                head_discard_o,
    input  logic                                release_i,
    input  logic           [     SlotWidth-1:0] release_slot_i,
    output logic                                credit_o,
    output logic                                credit_replay_o
);

  localparam int unsigned CreditWidth = hm_clog2(NumSlots + 2);
  localparam int unsigned QueueDepth = NumSlots + 1;
  localparam int unsigned QueueCountWidth = hm_clog2(QueueDepth + 1);
  localparam int unsigned OrderDepth = NumSlots;
  localparam int unsigned OrderCountWidth = hm_clog2(OrderDepth + 1);
  localparam int unsigned ScaleWidth = HmEqWidth + 16;
  localparam int unsigned CordicGainInverse = 19898;
  localparam int unsigned MultLatency = 2;

  typedef enum logic [2:0] {
    SlotFree,
    SlotFill,
    SlotWait,
    SlotReady,
    SlotRead,
    SlotDrop
  } slot_state_e;

  typedef struct packed {
    logic replay;
    logic [HmBurstIdWidth-1:0] burst_id;
    logic [HmSymIdxWidth-1:0] symbol;
    logic [HmSlotWidth-1:0] cfg_slot;
    logic last_symbol;
    logic fallback;
    logic ant_drop;
    logic emit;
  } slot_meta_t;

  typedef struct packed {
    logic signed [HmEqWidth-1:0] cpe_re;
    logic signed [HmEqWidth-1:0] cpe_im;
    logic signed [HmEqWidth-1:0] slope;
    logic [HmSnrWidth-1:0] snr;
  } slot_corr_t;

  slot_state_e state_q[NumSlots];
  logic [NumSlots-1:0] discard_q;
  slot_meta_t meta_q[NumSlots];
  slot_corr_t corr_q[NumSlots];
  logic [CreditWidth-1:0] live_credits_q;
  logic [CreditWidth-1:0] replay_credits_q;
  logic [CreditWidth-1:0] live_returns;
  logic [CreditWidth-1:0] replay_returns;

  logic alloc;
  logic [NumSlots-1:0] free;
  logic alloc_found;
  logic [NumSlots-1:0] cut_hits;
  // Only a few fields of the configuration and correction are used here
  /* verilator lint_off UNUSEDSIGNAL */
  hm_cfg_t alloc_cfg;
  corr_t corr_late;
  /* verilator lint_on UNUSEDSIGNAL */

  logic live_push;
  logic live_room;
  logic live_valid;
  logic [SlotWidth-1:0] live_head;
  logic live_ready;
  logic live_pop;
  logic live_drop;
  logic [OrderCountWidth-1:0] live_count;
  logic replay_push;
  logic replay_room;
  logic replay_valid;
  logic [SlotWidth-1:0] replay_head;
  logic replay_ready;
  logic replay_pop;
  logic replay_drop;
  logic [OrderCountWidth-1:0] replay_count;
  logic order_room;
  logic live_start;
  logic replay_start;
  logic corr_queue_valid;
  logic [SlotWidth-1:0] corr_queue_head;
  logic corr_queue_ready;
  logic pilot_push;
  logic [QueueCountWidth-1:0] corr_queue_count;

  logic corr_late_valid;
  logic [SlotWidth-1:0] corr_late_slot;
  logic signed [ScaleWidth-1:0] scaled_re;
  logic signed [ScaleWidth-1:0] scaled_im;

  // Find the lowest free slot
  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      free[s] = state_q[s] == SlotFree;
    end
    alloc_found  = 1'b0;
    alloc_slot_o = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (free[s]) begin
        alloc_found  = 1'b1;
        alloc_slot_o = SlotWidth'(s);
      end
    end
  end

  assign alloc = frame_valid_i && frame_desc_i.kind == HmFrameData;

  // Readout order of each context. A live record never queues behind a
  // replay record, so the live credits do not wait on the replay.
  assign live_push = alloc && !frame_desc_i.replay;
  assign replay_push = alloc && frame_desc_i.replay;

  hm_fifo #(
      .T    (logic [SlotWidth-1:0]),
      .Depth(OrderDepth)
  ) u_live_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (live_push),
      .in_ready_o (live_room),
      .in_data_i  (alloc_slot_o),
      .out_valid_o(live_valid),
      .out_ready_i(live_pop),
      .out_data_o (live_head),
      .count_o    (live_count)
  );

  hm_fifo #(
      .T    (logic [SlotWidth-1:0]),
      .Depth(OrderDepth)
  ) u_replay_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (replay_push),
      .in_ready_o (replay_room),
      .in_data_i  (alloc_slot_o),
      .out_valid_o(replay_valid),
      .out_ready_i(replay_pop),
      .out_data_o (replay_head),
      .count_o    (replay_count)
  );

  assign order_room = frame_desc_i.replay ? replay_room : live_room;

  assign pilot_push = fill_done_i && !discard_q[fill_slot_i] && state_q[fill_slot_i] == SlotFill;

  hm_fifo #(
      .T    (logic [SlotWidth-1:0]),
      .Depth(QueueDepth)
  ) u_corr_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (pilot_push),
      .in_ready_o (corr_queue_ready),
      .in_data_i  (fill_slot_i),
      .out_valid_o(corr_queue_valid),
      .out_ready_i(corr_valid_i),
      .out_data_o (corr_queue_head),
      .count_o    (corr_queue_count)
  );

  assign pilot_start_o = pilot_push;
  assign pilot_slot_o  = fill_slot_i;

  // Scale the common-phase phasor for the CORDIC gain
  hm_mult #(
      .AWidth(HmEqWidth),
      .BWidth(16)
  ) u_mult_cos (
      .clk_i(clk_i),
      .a_i  (corr_i.cpe_cos),
      .b_i  (16'(CordicGainInverse)),
      .p_o  (scaled_re)
  );

  hm_mult #(
      .AWidth(HmEqWidth),
      .BWidth(16)
  ) u_mult_sin (
      .clk_i(clk_i),
      .a_i  (corr_i.cpe_sin),
      .b_i  (16'(CordicGainInverse)),
      .p_o  (scaled_im)
  );

  hm_valid_delay #(
      .Width(1),
      .Depth(MultLatency)
  ) u_corr_valid_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (corr_valid_i),
      .q_o   (corr_late_valid)
  );

  hm_delay #(
      .Width(SlotWidth + $bits(corr_t)),
      .Depth(MultLatency)
  ) u_corr_delay (
      .clk_i(clk_i),
      .d_i  ({corr_queue_head, corr_i}),
      .q_o  ({corr_late_slot, corr_late})
  );

  // Free a dropped head at once, in either context
  assign live_drop = live_valid && state_q[live_head] == SlotDrop;
  assign replay_drop = replay_valid && state_q[replay_head] == SlotDrop;

  // Offer the live head first and the replay head only when no live record is ready
  assign live_ready = live_valid && state_q[live_head] == SlotReady;
  assign replay_ready = replay_valid && state_q[replay_head] == SlotReady;
  assign order_ready_o = live_ready || replay_ready;
  assign order_head_o = live_ready ? live_head : replay_head;
  assign order_cfg_slot_o = meta_q[order_head_o].cfg_slot;

  assign live_start = start_slot_i && live_ready;
  assign replay_start = start_slot_i && !live_ready;
  assign live_pop = live_drop || live_start;
  assign replay_pop = replay_drop || replay_start;

  assign issue_cfg_slot_o = meta_q[issue_slot_i].cfg_slot;
  assign issue_burst_o = meta_q[issue_slot_i].burst_id;
  assign issue_symbol_o = meta_q[issue_slot_i].symbol;
  assign issue_replay_o = meta_q[issue_slot_i].replay;

  assign tok_cpe_re_o = corr_q[tok_slot_i].cpe_re;
  assign tok_cpe_im_o = corr_q[tok_slot_i].cpe_im;
  assign tok_slope_o = corr_q[tok_slot_i].slope;

  // Slots that a cut in this cycle discards, also one whose record is being read
  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      cut_hits[s] = cut_take_i && state_q[s] != SlotFree && meta_q[s].burst_id == cut_i.burst_id &&
          (cut_i.none_valid || meta_q[s].symbol > cut_i.last_valid);
    end
  end

  // Slot states
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        state_q[s] <= SlotFree;
      end
      discard_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        unique case (state_q[s])
          SlotFree: begin
            if (alloc && alloc_slot_o == SlotWidth'(s)) begin
              state_q[s]   <= SlotFill;
              discard_q[s] <= alloc_discard_i || alloc_no_bank_i;
            end
          end
          SlotFill: begin
            if (fill_done_i && fill_slot_i == SlotWidth'(s)) begin
              state_q[s] <= discard_q[s] ? SlotDrop : SlotWait;
            end
          end
          SlotWait: begin
            if (corr_late_valid && corr_late_slot == SlotWidth'(s)) begin
              state_q[s] <= (discard_q[s] || !meta_q[s].emit) ? SlotDrop : SlotReady;
            end
          end
          SlotReady: begin
            if (start_slot_i && order_head_o == SlotWidth'(s)) begin
              state_q[s] <= SlotRead;
            end else if (discard_q[s]) begin
              state_q[s] <= SlotDrop;
            end
          end
          SlotRead: begin
            if (release_i && release_slot_i == SlotWidth'(s)) begin
              state_q[s] <= SlotFree;
            end
          end
          SlotDrop: begin
            if ((live_drop && live_head == SlotWidth'(s)) ||
                (replay_drop && replay_head == SlotWidth'(s))) begin
              state_q[s] <= SlotFree;
            end
          end
          default: begin
            state_q[s] <= SlotFree;
          end
        endcase

        if (cut_hits[s]) begin
          discard_q[s] <= 1'b1;
        end
      end
    end
  end

  // Slot metadata and corrections
  assign alloc_cfg = cfg_slots_i[frame_desc_i.slot];

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (alloc && alloc_slot_o == SlotWidth'(s)) begin
        meta_q[s] <= '{
            replay: frame_desc_i.replay,
            burst_id: frame_desc_i.burst_id,
            symbol: frame_desc_i.symbol,
            cfg_slot: frame_desc_i.slot,
            last_symbol: frame_desc_i.last_symbol,
            fallback: frame_desc_i.fallback,
            ant_drop: frame_desc_i.ant_use != alloc_cfg.ant_mask,
            emit: frame_desc_i.emit
        };
      end
      if (corr_late_valid && corr_late_slot == SlotWidth'(s)) begin
        corr_q[s] <= '{
            cpe_re: HmEqWidth'((scaled_re + ScaleWidth'(2 ** 14)) >>> 15),
            cpe_im: HmEqWidth'((scaled_im + ScaleWidth'(2 ** 14)) >>> 15),
            slope: corr_late.slope,
            snr: corr_late.snr
        };
      end
    end
  end

  // Sort the returned credits by the context of their frames
  always_comb begin
    live_returns   = '0;
    replay_returns = '0;
    if (ces_credit_i) begin
      if (ces_credit_replay_i) begin
        replay_returns = replay_returns + 1'b1;
      end else begin
        live_returns = live_returns + 1'b1;
      end
    end
    if (live_drop) begin
      live_returns = live_returns + 1'b1;
    end
    if (replay_drop) begin
      replay_returns = replay_returns + 1'b1;
    end
    if (release_i) begin
      if (meta_q[release_slot_i].replay) begin
        replay_returns = replay_returns + 1'b1;
      end else begin
        live_returns = live_returns + 1'b1;
      end
    end
  end

  // Return one credit per clock, live credits first
  assign credit_o = (live_credits_q != '0) || (replay_credits_q != '0);
  assign credit_replay_o = (live_credits_q == '0) && (replay_credits_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_credits_q   <= '0;
      replay_credits_q <= '0;
    end else begin
      live_credits_q <= live_credits_q + live_returns - CreditWidth'(live_credits_q != '0);
      replay_credits_q <= replay_credits_q + replay_returns -
          CreditWidth'(credit_o && credit_replay_o);
    end
  end

  // Write permission and record metadata
  for (genvar s = 0; s < NumSlots; s++) begin : g_write
    assign write_ok_o[s] = state_q[s] == SlotFill && !discard_q[s] && meta_q[s].emit;
    assign discard_o[s]  = discard_q[s];
  end

  always_comb begin
    head_hdr_o = '{
        burst_id: meta_q[head_slot_i].burst_id,
        symbol: meta_q[head_slot_i].symbol,
        tag: cfg_slots_i[meta_q[head_slot_i].cfg_slot].tag,
        snr: corr_q[head_slot_i].snr,
        flags: '{
            first: meta_q[head_slot_i].symbol == '0,
            last: meta_q[head_slot_i].last_symbol,
            aborted: 1'b0,
            fallback: meta_q[head_slot_i].fallback,
            ant_drop: meta_q[head_slot_i].ant_drop
        }
    };
    head_mod_o = cfg_slots_i[meta_q[head_slot_i].cfg_slot].modulation;
    head_replay_o = meta_q[head_slot_i].replay;
    head_cfg_slot_o = meta_q[head_slot_i].cfg_slot;
    head_discard_o = discard_q[head_slot_i];
  end

`ifndef SYNTHESIS
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  logic [CreditWidth:0] held_credits;
  always_comb begin
    held_credits = (CreditWidth + 1)'(live_credits_q) + (CreditWidth + 1)'(replay_credits_q);
    for (int unsigned s = 0; s < NumSlots; s++) begin
      held_credits = held_credits + (CreditWidth + 1)'(state_q[s] != SlotFree);
    end
  end

  // Every data frame finds a free slot, and the queues never overflow
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      alloc |-> alloc_found && order_room);
  a_corr_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      corr_valid_i |-> corr_queue_valid);
  a_corr_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      pilot_push |-> corr_queue_ready);
  a_corr_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      corr_valid_i && corr_queue_valid |-> corr_i.burst_id == meta_q[corr_queue_head].burst_id &&
      corr_i.symbol == meta_q[corr_queue_head].symbol);

  // Credits pending plus slots held never pass the credit count
  a_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      32'(live_credits_q) + 32'(replay_credits_q) <= NumSlots);
  a_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      32'(live_count) + 32'(replay_count) <= NumSlots && 32'(corr_queue_count) <= NumSlots);

  // Each readout order holds only slots of its own context
  a_live_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      live_valid |-> !meta_q[live_head].replay);
  a_replay_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      replay_valid |-> meta_q[replay_head].replay);

  // A record starts only when ready, and a ready live record is never passed over
  a_start_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      start_slot_i |-> state_q[order_head_o] == SlotReady);
  a_live_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      start_slot_i && meta_q[order_head_o].replay |-> !live_ready);

  a_slots_and_credits :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      32'(held_credits) <= NumSlots + 1);

  // Only a slot being read is released by the record stream
  a_release_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      release_i |-> state_q[release_slot_i] == SlotRead);
  a_fill_done_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      fill_done_i |-> state_q[fill_slot_i] == SlotFill);
  a_correction_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      corr_late_valid |-> state_q[corr_late_slot] == SlotWait);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
