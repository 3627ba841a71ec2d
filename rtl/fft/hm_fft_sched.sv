// FFT frame scheduler

module hm_fft_sched
  import hm_pkg::*;
#(
    parameter hm_build_t Build = HmBuildLarge,
    parameter type burst_t = hm_burst_t,
    parameter type cut_t = hm_cut_t,
    parameter type req_t = hm_frame_req_t,
    parameter type desc_t = hm_desc_t,
    parameter type shift_t = hm_window_shift_t,
    parameter int unsigned NumBanks = 2
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  hm_cfg_slots_t                                         cfg_slots_i,
    input  logic                                                  burst_valid_i,
    input  burst_t                                                burst_i,
    input  logic                                                  cut_valid_i,
    input  cut_t                                                  cut_i,
    input  logic          [  HmTimeWidth-1:0]                     now_time_i,
    input  logic          [HmMaxAntennas-1:0]                     ant_dropped_i,
    input  logic                                                  credit_i,
    input  logic                                                  credit_replay_i,
    input  logic                                                  shift_valid_i,
    input  shift_t                                                shift_i,
    input  logic          [     NumBanks-1:0]                     chest_bank_valid_i,
    input  logic          [     NumBanks-1:0]                     chest_bank_ready_i,
    input  logic          [     NumBanks-1:0][HmBurstIdWidth-1:0] chest_bank_burst_i,
    input  logic          [     NumBanks-1:0]                     chest_bank_replay_i,
    input  logic                                                  chest_bank_free_i,
    input  logic                                                  replay_offer_valid_i,
    input  req_t                                                  replay_offer_i,
    input  logic                                                  frame_done_i,
    input  logic                                                  frame_drop_i,
    input  logic                                                  frame_cancel_i,
    input  logic                                                  ces1_done_i,
    input  logic                                                  rot_valid_i,
    input  logic                                                  rot_last_i,
    input  logic                                                  desc_valid_i,
    // Only the kind and identity of a frame are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  desc_t                                                 desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                  req_valid_o,
    input  logic                                                  req_ready_i,
    output req_t                                                  req_o
);

  // One entry for every burst that the sequencer can hold open
  localparam int unsigned NumEntries = HmMaxOpenBursts;
  localparam int unsigned EntryIndexWidth = hm_clog2(NumEntries);
  localparam int unsigned EntryCountWidth = hm_clog2(NumEntries + 1);
  localparam int unsigned FrameWidth = HmSymIdxWidth + 1;
  localparam int unsigned LaneWidth = hm_clog2(HmMaxAntennas + 1);
  // One credit per symbol-buffer slot of hm_eq. The pool is the sum of both
  // limits, so neither context ever waits for a credit that the other holds.
  localparam int unsigned CreditPool = HmSymbolCredits + HmReplayCredits;
  localparam int unsigned CreditWidth = hm_clog2(CreditPool + 1);
  localparam int unsigned FlightWidth = 3;
  localparam int unsigned QuotientWidth = 20;
  localparam int unsigned LeadFraction = 8;
  localparam int unsigned DividerWidth = QuotientWidth;
  localparam logic [HmMaxAntennas-1:0] BuildAntennas =
      HmMaxAntennas'((1 << Build.num_antennas) - 1);
  localparam int unsigned SettleWidth = 3;
  localparam logic [SettleWidth-1:0] SettleClocks = SettleWidth'(4);
  localparam int unsigned ThresholdWidth = HmMaxFftLog2 + 3;
  localparam int unsigned CesFrames = 2;
  localparam int unsigned LeadProductWidth = QuotientWidth + LaneWidth;
  // hm_chest reports a bank ready N + 107 clocks after CES2's last bin and
  // hm_eq needs 16 more clocks for its weights, so the first data frame may
  // start this many clocks plus N after CES2's last beat. Its first bin then
  // trails the ready bank by about 23 clocks.
  localparam int unsigned ChestWait = 112;
  localparam int unsigned ChestWaitWidth = HmMaxFftLog2 + 2;
  localparam int unsigned ShiftDepth = 2;
  localparam int unsigned StepWidth = 3;
  localparam logic signed [StepWidth-1:0] StepLimit = 2;

  typedef struct packed {
    burst_t burst;
    logic [FrameWidth-1:0] frames;
    logic quotient_valid;
    logic [QuotientWidth-1:0] quotient;
  } entry_t;

  typedef logic [EntryIndexWidth-1:0] entry_index_t;

  entry_t entry_q[NumEntries];
  logic [NumEntries-1:0] entry_valid_q;
  entry_index_t head_q;
  logic [EntryCountWidth-1:0] entry_count_q;
  logic loaded_q;
  logic [FrameWidth-1:0] next_frame_q;
  logic [HmTimeWidth-1:0] next_first_q;
  logic [SettleWidth-1:0] settle_q;
  logic [CreditWidth-1:0] credits_q;
  logic [CreditWidth-1:0] live_held_q;
  logic [CreditWidth-1:0] replay_held_q;
  logic live_credit_ok;
  logic replay_credit_ok;
  logic [LaneWidth-1:0] live_lanes_q;
  logic [FlightWidth-1:0] flight_q;
  logic geometry_valid_q;
  logic [HmFftLog2Width-1:0] geometry_log2_q;
  logic [LaneWidth-1:0] geometry_lanes_q;
  logic req_valid_q;
  req_t req_q;

  // Window shift orders of the head burst
  logic [ShiftDepth-1:0] shift_valid_q;
  logic [ShiftDepth-1:0][FrameWidth-1:0] shift_frame_q;
  logic [ShiftDepth-1:0] shift_later_q;
  logic signed [StepWidth-1:0] step_shift_q;
  logic [FrameWidth-1:0] shift_frame;
  logic shift_take;
  logic shift_due;
  logic [ShiftDepth-1:0] shift_kept;

  entry_t head;
  // Only a few fields of a slot are read here
  /* verilator lint_off UNUSEDSIGNAL */
  hm_cfg_t head_cfg;
  hm_cfg_t divider_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic head_ready;
  logic head_done;
  logic admit;
  logic room;
  entry_index_t last;
  entry_index_t tail;
  logic last_drop;
  logic [NumEntries-1:0] cut_match;
  logic load;
  logic take;
  logic raise;
  logic cut_hit;
  logic replay_ready;
  logic replay_raise;
  logic restart;
  logic ces1_ok;
  logic ces1_done_q;
  logic [FlightWidth-1:0] ces1_flight_q;

  // Evaluation pipeline
  logic eval_valid_q;
  logic [HmMaxAntennas-1:0] eval_ant_frame_q;
  logic [HmMaxAntennas-1:0] eval_ant_use_q;
  logic [LaneWidth-1:0] eval_lanes_q;
  logic [HmTimeWidth-1:0] eval_diff_q;
  logic eval_ok_q;
  logic decide_valid_q;
  logic [HmMaxAntennas-1:0] decide_ant_frame_q;
  logic [HmMaxAntennas-1:0] decide_ant_use_q;
  logic [LaneWidth-1:0] decide_lanes_q;
  logic signed [HmTimeWidth-1:0] decide_diff_q;
  logic signed [ThresholdWidth-1:0] decide_threshold_q;
  logic decide_ok_q;
  logic [HmMaxAntennas-1:0] ant_frame;
  logic [HmMaxAntennas-1:0] ant_use;
  logic [LaneWidth-1:0] lanes;
  logic [HmMaxFftLog2:0] size;
  logic chest_ok;
  logic chest_early;
  logic chest_own;
  logic chest_other_busy;
  logic entry_ces2_q;
  logic [HmBurstIdWidth-1:0] entry_burst_q;
  logic ces2_entered;
  logic chest_armed_q;
  logic [HmBurstIdWidth-1:0] chest_burst_q;
  logic [ChestWaitWidth-1:0] chest_wait_q;
  logic geometry_ok;
  logic [LeadProductWidth-1:0] lead_product;
  logic go;

  // Divider for the start lead
  logic divider_busy;
  logic divider_done;
  logic signed [DividerWidth-1:0] divider_quotient;
  logic divider_start;
  entry_index_t divider_entry;
  entry_index_t divider_entry_q;
  logic divider_pending_q;
  logic signed [DividerWidth-1:0] dividend;
  logic [HmBurstIdWidth-1:0] divider_burst_q;

  function automatic logic [LaneWidth-1:0] count_ones(input logic [HmMaxAntennas-1:0] mask);
    logic [LaneWidth-1:0] count;
    count = '0;
    for (int unsigned a = 0; a < HmMaxAntennas; a++) begin
      count = count + LaneWidth'(mask[a]);
    end
    return count;
  endfunction

  assign head = entry_q[head_q];
  assign head_cfg = cfg_slots_i[head.burst.slot];
  assign size = (HmMaxFftLog2 + 1)'(1) << head_cfg.fft_log2;
  assign head_ready = entry_valid_q[head_q] && loaded_q;
  assign head_done = head_ready && !req_valid_q && (next_frame_q >= head.frames);

  assign load = entry_valid_q[head_q] && !loaded_q;
  assign take = req_valid_q && req_ready_i;
  assign cut_hit = cut_valid_i && !cut_i.replay;

  // Match a live cut against every entry
  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      cut_match[e] = cut_hit && entry_valid_q[e] && entry_q[e].burst.burst_id == cut_i.burst_id;
    end
  end

  // Remove a waiting burst that a cut leaves without frames
  // Only the stream burst, the newest entry, can be cut before its frames are requested. Its
  // abort record can leave while older bursts still wait, and the sequencer then frees its
  // open place, so the entry must go at once to keep a place for the next admission.
  assign last = head_q + EntryIndexWidth'(entry_count_q - 1'b1);
  assign last_drop = cut_match[last] && cut_i.none_valid && (last != head_q);

  // Admit behind the newest entry, or in place of a removed one
  assign tail = last_drop ? last : head_q + EntryIndexWidth'(entry_count_q);
  assign room = (entry_count_q != EntryCountWidth'(NumEntries)) || last_drop;
  assign admit = burst_valid_i && room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      entry_count_q <= '0;
      head_q        <= '0;
      loaded_q      <= 1'b0;
      next_frame_q  <= '0;
      next_first_q  <= '0;
      for (int unsigned e = 0; e < NumEntries; e++) begin
        entry_q[e] <= '0;
      end
    end else begin
      entry_count_q <= entry_count_q + EntryCountWidth'(admit) - EntryCountWidth'(head_done) -
          EntryCountWidth'(last_drop);

      // Retire the head
      if (head_done) begin
        entry_valid_q[head_q] <= 1'b0;
        head_q                <= head_q + 1'b1;
        loaded_q              <= 1'b0;
      end

      if (last_drop) begin
        entry_valid_q[last] <= 1'b0;
      end

      // Take a new burst
      if (admit) begin
        entry_valid_q[tail] <= 1'b1;
        entry_q[tail].burst <= burst_i;
        entry_q[tail].frames        <= FrameWidth'(cfg_slots_i[burst_i.slot].num_symbols) +
            FrameWidth'(CesFrames);
        entry_q[tail].quotient_valid <= 1'b0;
      end

      // Start the head burst at CES1
      if (load) begin
        loaded_q <= 1'b1;
        next_frame_q <= '0;
        next_first_q <= head.burst.start + HmTimeWidth'(size << 1) +
            HmTimeWidth'(head_cfg.cp_len) - HmTimeWidth'(HmWindowAdvance);
      end

      // Step to the next frame
      if (raise) begin
        next_frame_q <= next_frame_q + 1'b1;
        next_first_q <= next_first_q + HmTimeWidth'(size) + HmTimeWidth'(head_cfg.cp_len);
      end

      // Move the next window by one sample
      if (shift_due) begin
        next_first_q <= shift_later_q[0] ? next_first_q + 1'b1 : next_first_q - 1'b1;
      end

      // Limit a cut burst
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (cut_match[e] && !(admit && tail == EntryIndexWidth'(e))) begin
          if (cut_i.none_valid) begin
            entry_q[e].frames <= '0;
          end else if (FrameWidth'(cut_i.last_valid) + FrameWidth'(CesFrames + 1) <
                       entry_q[e].frames) begin
            entry_q[e].frames <= FrameWidth'(cut_i.last_valid) + FrameWidth'(CesFrames + 1);
          end
        end
      end

      // Store the lead quotient
      if (divider_done && entry_valid_q[divider_entry_q] &&
          entry_q[divider_entry_q].burst.burst_id == divider_burst_q &&
          !(last_drop && last == divider_entry_q)) begin
        entry_q[divider_entry_q].quotient_valid <= 1'b1;
        entry_q[divider_entry_q].quotient <= divider_quotient;
      end
    end
  end

  // Queue the window shift orders of the head burst
  assign shift_frame = FrameWidth'(shift_i.symbol) + FrameWidth'(CesFrames);
  assign shift_take = shift_valid_i && !shift_i.replay && head_ready &&
      (shift_i.burst_id == head.burst.burst_id) && (shift_i.symbol >= HmSymIdxWidth'(HmSymbolCredits)) &&
      (shift_frame >= next_frame_q);
  assign shift_due = head_ready && shift_valid_q[0] && (shift_frame_q[0] == next_frame_q);

  always_comb begin
    shift_kept = shift_valid_q;
    if (load) begin
      shift_kept = '0;
    end else if (shift_due) begin
      shift_kept = {1'b0, shift_valid_q[1]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_valid_q <= '0;
      shift_frame_q <= '0;
      shift_later_q <= '0;
      step_shift_q  <= '0;
    end else begin
      shift_valid_q <= shift_kept;
      if (shift_due) begin
        shift_frame_q[0] <= shift_frame_q[1];
        shift_later_q[0] <= shift_later_q[1];
      end
      if (shift_take) begin
        if (!shift_kept[0]) begin
          shift_valid_q[0] <= 1'b1;
          shift_frame_q[0] <= shift_frame;
          shift_later_q[0] <= shift_i.later;
        end else begin
          shift_valid_q[1] <= 1'b1;
          shift_frame_q[1] <= shift_frame;
          shift_later_q[1] <= shift_i.later;
        end
      end

      // Count the shift since the last request for its prefix
      if (load || raise) begin
        step_shift_q <= '0;
      end else if (shift_due) begin
        step_shift_q <= shift_later_q[0] ? step_shift_q + 1'b1 : step_shift_q - 1'b1;
      end
    end
  end

  // Divide once per burst
  assign divider_entry = (entry_valid_q[head_q] && !entry_q[head_q].quotient_valid) ?
      head_q : head_q + 1'b1;
  assign divider_cfg = cfg_slots_i[entry_q[divider_entry].burst.slot];
  assign divider_start = !divider_busy && !divider_pending_q && entry_valid_q[divider_entry] &&
      !entry_q[divider_entry].quotient_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      divider_pending_q <= 1'b0;
      divider_entry_q   <= '0;
      divider_burst_q   <= '0;
    end else if (divider_start) begin
      divider_pending_q <= 1'b1;
      divider_entry_q   <= divider_entry;
      divider_burst_q   <= entry_q[divider_entry].burst.burst_id;
    end else if (divider_done) begin
      divider_pending_q <= 1'b0;
    end
  end

  assign dividend = DividerWidth'(((DividerWidth'(1) << divider_cfg.fft_log2) - 1'b1) <<
                                 LeadFraction);

  hm_divider #(
      .Width(DividerWidth)
  ) u_divider (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(divider_start),
      .dividend_i(dividend),
      .divisor_i(DividerWidth'(divider_cfg.sample_period)),
      .busy_o(divider_busy),
      .done_o(divider_done),
      .quotient_o(divider_quotient)
  );

  // Evaluate the start conditions through registers
  // A dropped antenna keeps its lane and leaves only the combining set. The lane count then
  // stays fixed for the burst, so no frame after a drop waits for the transform to drain.
  assign ant_frame = head_cfg.ant_mask & BuildAntennas;
  assign ant_use   = ant_frame & ~ant_dropped_i;
  assign lanes     = count_ones(ant_frame);

  // Note the last beat of every live CES2 frame entering the transform
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_ces2_q  <= 1'b0;
      entry_burst_q <= '0;
    end else if (desc_valid_i) begin
      entry_ces2_q  <= desc_i.kind == HmFrameCes2 && !desc_i.replay;
      entry_burst_q <= desc_i.burst_id;
    end
  end

  assign ces2_entered = rot_valid_i && rot_last_i && entry_ces2_q;

  // Time the smoothing pass from the last beat of CES2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chest_armed_q <= 1'b0;
      chest_burst_q <= '0;
      chest_wait_q  <= '0;
    end else if (ces2_entered) begin
      chest_armed_q <= 1'b1;
      chest_burst_q <= entry_burst_q;
      chest_wait_q  <= ChestWaitWidth'(size) + ChestWaitWidth'(ChestWait);
    end else if (chest_wait_q != '0) begin
      chest_wait_q <= chest_wait_q - 1'b1;
    end
  end

  // Find the burst's bank and any older pass that could delay it
  always_comb begin
    chest_own = 1'b0;
    chest_other_busy = 1'b0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (chest_bank_valid_i[b]) begin
        if (chest_bank_burst_i[b] == head.burst.burst_id && !chest_bank_replay_i[b]) begin
          chest_own = 1'b1;
        end else if (!chest_bank_ready_i[b]) begin
          chest_other_busy = 1'b1;
        end
      end
    end
  end

  // Start early only on the antenna set of CES2, the previous live request. A
  // frame with fewer antennas leaves the transform sooner and would reach hm_eq
  // before the bank is ready. A replay frame requested since then does not count.
  assign chest_early = chest_armed_q && (chest_wait_q == '0) &&
      (chest_burst_q == head.burst.burst_id) && chest_own && !chest_other_busy &&
      (live_lanes_q == lanes);

  always_comb begin
    chest_ok = (next_frame_q != FrameWidth'(CesFrames)) || chest_early;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (chest_bank_ready_i[b] && !chest_bank_replay_i[b] &&
          chest_bank_burst_i[b] == head.burst.burst_id) begin
        chest_ok = 1'b1;
      end
    end

    // Start CES1 only into a free bank
    if (next_frame_q == '0 && !ces1_ok) begin
      chest_ok = 1'b0;
    end
  end

  // Count CES1 frames on their way to hm_chest
  assign ces1_ok = chest_bank_free_i && (ces1_flight_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ces1_done_q   <= 1'b0;
      ces1_flight_q <= '0;
    end else begin
      ces1_done_q <= ces1_done_i;
      ces1_flight_q <= ces1_flight_q + FlightWidth'(take && req_q.desc.kind == HmFrameCes1) -
          FlightWidth'(ces1_done_q);
    end
  end

  assign geometry_ok = !geometry_valid_q || (flight_q == '0) ||
      (geometry_log2_q == head_cfg.fft_log2 && geometry_lanes_q == lanes);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eval_valid_q   <= 1'b0;
      eval_ok_q      <= 1'b0;
      decide_valid_q <= 1'b0;
      decide_ok_q    <= 1'b0;
    end else begin
      eval_valid_q <= head_ready && head.quotient_valid && !head_done;
      eval_ok_q      <= chest_ok && geometry_ok && live_credit_ok && (lanes != '0) &&
          (next_frame_q < head.frames);
      decide_valid_q <= eval_valid_q;
      decide_ok_q <= eval_ok_q;
    end
  end

  // Scale the per-burst quotient by the antenna count with shifts and adds
  assign lead_product = (eval_lanes_q[0] ? LeadProductWidth'(head.quotient) : '0) +
      (eval_lanes_q[1] ? (LeadProductWidth'(head.quotient) << 1) : '0) +
      (eval_lanes_q[2] ? (LeadProductWidth'(head.quotient) << 2) : '0);

  always_ff @(posedge clk_i) begin
    eval_ant_frame_q <= ant_frame;
    eval_ant_use_q <= ant_use;
    eval_lanes_q <= lanes;
    eval_diff_q <= now_time_i - next_first_q;
    decide_ant_frame_q <= eval_ant_frame_q;
    decide_ant_use_q <= eval_ant_use_q;
    decide_lanes_q <= eval_lanes_q;
    decide_diff_q <= $signed(eval_diff_q);
    decide_threshold_q <= $signed(
        ThresholdWidth'(size - 1'b1)
    ) - $signed(
        ThresholdWidth'(lead_product >> LeadFraction)
    );
  end

  // Raise the request
  // Raise only when the source takes the request in the next clock. A request left waiting
  // behind a long ring read could not be withdrawn by a cut and would delay the next burst.
  assign go = decide_valid_q && decide_ok_q && (settle_q == '0) && !req_valid_q && req_ready_i &&
      !shift_due && !shift_valid_i && (decide_diff_q >= HmTimeWidth'(decide_threshold_q));
  assign raise = go;

  // Raise a replay frame in a free slot, live frames first
  assign restart = raise || replay_raise || take || load || head_done || admit || cut_hit ||
      shift_due;
  assign replay_raise = replay_ready && !go && !req_valid_q && req_ready_i;

  hm_fft_sched_replay #(
      .req_t         (req_t),
      .NumBanks      (NumBanks),
      .LaneWidth     (LaneWidth),
      .FlightWidth   (FlightWidth),
      .ThresholdWidth(ThresholdWidth)
  ) u_replay (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .offer_valid_i   (replay_offer_valid_i),
      .offer_i         (replay_offer_i),
      .restart_i       (restart),
      .live_alive_i    (|entry_valid_q),
      .live_valid_i    (decide_valid_q),
      .live_diff_i     (decide_diff_q),
      .live_threshold_i(decide_threshold_q),
      .live_period_i   (head_cfg.sample_period),
      .live_log2_i     (head_cfg.fft_log2),
      .live_lanes_i    (decide_lanes_q),
      .credit_ok_i     (replay_credit_ok),
      .flight_i        (flight_q),
      .geometry_valid_i(geometry_valid_q),
      .geometry_log2_i (geometry_log2_q),
      .geometry_lanes_i(geometry_lanes_q),
      .ces1_ok_i       (ces1_ok),
      .bank_valid_i    (chest_bank_valid_i),
      .bank_ready_i    (chest_bank_ready_i),
      .bank_burst_i    (chest_bank_burst_i),
      .bank_replay_i   (chest_bank_replay_i),
      .ready_o         (replay_ready)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= SettleClocks;
    end else if (restart) begin
      settle_q <= SettleClocks;
    end else if (settle_q != '0) begin
      settle_q <= settle_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q      <= 1'b0;
      req_q            <= '0;
      geometry_valid_q <= 1'b0;
      geometry_log2_q  <= '0;
      geometry_lanes_q <= '0;
      live_lanes_q     <= '0;
    end else begin
      if (take) begin
        req_valid_q <= 1'b0;
      end
      if (raise) begin
        req_valid_q <= 1'b1;
        req_q <= '0;
        req_q.replay <= 1'b0;
        req_q.first_sample <= next_first_q;
        req_q.prefix_skipped       <= (next_frame_q == '0) ?
            head_cfg.cp_len - HmCpWidth'(HmWindowAdvance) :
            head_cfg.cp_len + HmCpWidth'(step_shift_q);
        req_q.fft_log2 <= head_cfg.fft_log2;
        req_q.ant_mask <= decide_ant_frame_q;
        req_q.desc.replay <= 1'b0;
        req_q.desc.burst_id <= head.burst.burst_id;
        req_q.desc.slot <= head.burst.slot;
        req_q.desc.kind            <= (next_frame_q == '0) ? HmFrameCes1 :
            (next_frame_q == FrameWidth'(1)) ? HmFrameCes2 : HmFrameData;
        req_q.desc.symbol          <= (next_frame_q >= FrameWidth'(CesFrames)) ?
            HmSymIdxWidth'(next_frame_q - FrameWidth'(CesFrames)) : '0;
        req_q.desc.last_symbol     <= (next_frame_q ==
            FrameWidth'(head_cfg.num_symbols) + FrameWidth'(CesFrames - 1));
        req_q.desc.emit <= head.burst.emit;
        req_q.desc.fallback <= head.burst.fallback;
        req_q.desc.ant_frame <= decide_ant_frame_q;
        req_q.desc.ant_use <= decide_ant_use_q;
        req_q.desc.first_time <= next_first_q;
        req_q.desc.freq <= head.burst.freq;
        geometry_valid_q <= 1'b1;
        geometry_log2_q <= head_cfg.fft_log2;
        geometry_lanes_q <= decide_lanes_q;
        live_lanes_q <= decide_lanes_q;
      end
      if (replay_raise) begin
        req_valid_q      <= 1'b1;
        req_q            <= replay_offer_i;
        geometry_valid_q <= 1'b1;
        geometry_log2_q  <= replay_offer_i.fft_log2;
        geometry_lanes_q <= count_ones(replay_offer_i.ant_mask);
      end
    end
  end

  assign req_valid_o = req_valid_q;
  assign req_o = req_q;

  // Credits free and held by each context. A live frame that the input ring
  // stopped at a cut, or that the transform cancelled at its output, never
  // reaches hm_eq, so its credit comes back here.
  assign live_credit_ok = (credits_q != '0) && (live_held_q < CreditWidth'(HmSymbolCredits));
  assign replay_credit_ok = (credits_q != '0) && (replay_held_q < CreditWidth'(HmReplayCredits));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q     <= CreditWidth'(CreditPool);
      live_held_q   <= '0;
      replay_held_q <= '0;
      flight_q      <= '0;
    end else begin
      credits_q <= credits_q - CreditWidth'(take) + CreditWidth'(credit_i) +
          CreditWidth'(frame_drop_i) + CreditWidth'(frame_cancel_i);
      live_held_q <= live_held_q + CreditWidth'(take && !req_q.replay) -
          CreditWidth'(credit_i && !credit_replay_i) - CreditWidth'(frame_drop_i) -
          CreditWidth'(frame_cancel_i);
      replay_held_q <= replay_held_q + CreditWidth'(take && req_q.replay) -
          CreditWidth'(credit_i && credit_replay_i);
      flight_q <= flight_q + FlightWidth'(take) - FlightWidth'(frame_done_i) -
          FlightWidth'(frame_drop_i);
    end
  end

  // Wrap the entry indices as a power of two
  if (NumEntries != (1 << EntryIndexWidth)) begin : g_entry_wrap
    $error("hm_fft_sched needs a power-of-two number of entries");
  end

`ifndef SYNTHESIS
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Request taken in the clock after it is raised, when the source keeps its ready
  a_req_prompt :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      (raise || replay_raise) ##1 req_ready_i |-> take);

  // One request at a time, and a replay request is a copy of a valid offer
  a_raise_one :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      !(raise && replay_raise));
  a_replay_offer :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      replay_raise |-> replay_offer_valid_i && replay_offer_i.replay);

  // A live frame that is due is never passed over for a replay frame
  a_live_first :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      replay_raise && decide_valid_q |-> decide_diff_q < HmTimeWidth'(decide_threshold_q));

  // CES1 frames on their way to hm_chest never underflow
  a_ces1_flight :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      ces1_done_q |-> ces1_flight_q != '0);

  // Request held until taken
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      req_valid_o && !req_ready_i |=> req_valid_o && $stable(
      req_o
  ));

  // Credits never negative, every credit free or held by one context, and each
  // context within its limit
  a_credit_take :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      take |-> (req_q.replay ? replay_held_q < CreditWidth'(HmReplayCredits) :
                live_held_q < CreditWidth'(HmSymbolCredits)) && credits_q != '0);
  a_credit_return :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      credit_i |-> (credit_replay_i ? replay_held_q != '0 : live_held_q != '0));
  a_credit_sum :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      32'(credits_q) + 32'(live_held_q) + 32'(replay_held_q) == CreditPool);

  // Frames in flight never negative
  a_flight_range :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) frame_done_i |-> flight_q != '0 || take);
  // A dropped frame was live and in flight. Checked only after a reset has been
  // seen, because the transform's drop marker powers up random.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_seen_q <= 1'b1;
    end
  end

  a_drop_range :
  assert property (@(posedge clk_i) disable iff (checks_off || !reset_seen_q)
      frame_drop_i |-> live_held_q != '0 && flight_q != '0 && !(frame_done_i && flight_q == FlightWidth'(1)));

  // A cancelled frame was live and still holds its credit
  a_cancel_range :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      frame_cancel_i |-> 32'(live_held_q) >= 32'(frame_cancel_i) + 32'(frame_drop_i) +
      32'(credit_i && !credit_replay_i));

  // Every admission finds an entry, and the count follows the entries
  a_admit_room :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) burst_valid_i |-> room);
  a_entry_count :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) 32'($countones(
      entry_valid_q
  )) == 32'(entry_count_q));

  // A waiting burst cut before its first frame is the newest one
  a_cut_waiting_last :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      cut_hit && cut_i.none_valid && ((cut_match & ~(NumEntries'(1) << head_q)) != '0) |->
      cut_match[last]);

  // Shift orders arrive before their frame is requested, and the queue never overflows
  a_shift_in_time :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      shift_valid_i && !shift_i.replay && head_ready && (shift_i.burst_id == head.burst.burst_id) &&
      (shift_i.symbol >= HmSymIdxWidth'(HmSymbolCredits)) |-> shift_frame >= next_frame_q);
  a_shift_room :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) shift_take |-> !(&shift_kept));
  a_shift_step :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      shift_due |-> (step_shift_q >= -StepLimit) && (step_shift_q <= StepLimit));

  // Read position follows the frame index and the landed shifts
  logic signed [HmTimeWidth-1:0] shift_total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_total_q <= '0;
    end else if (load) begin
      shift_total_q <= '0;
    end else if (shift_due) begin
      shift_total_q <= shift_later_q[0] ? shift_total_q + 1'b1 : shift_total_q - 1'b1;
    end
  end

  a_read_position :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) head_ready && $past(
      head_ready
  ) |-> next_first_q == head.burst.start + HmTimeWidth'(size << 1) + HmTimeWidth'(head_cfg.cp_len) -
      HmTimeWidth'(HmWindowAdvance) + HmTimeWidth'(next_frame_q) *
      (HmTimeWidth'(size) + HmTimeWidth'(head_cfg.cp_len)) + shift_total_q);

  // Lead within the frame
  a_threshold_range :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      decide_valid_q |-> decide_threshold_q >= 0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
