// Burst sequencer

module hm_ctrl_seq
  import hm_pkg::*;
  import hm_ctrl_pkg::*;
#(
    parameter hm_build_t Build = HmBuildLarge,
    parameter type cfg_t = hm_cfg_t,
    parameter type sample_t = hm_sample_t,
    parameter type candidate_t = hm_candidate_t,
    parameter type acq_t = hm_acq_result_t,
    parameter type fine_t = hm_fine_t,
    parameter type desc_t = hm_desc_t,
    parameter type burst_t = hm_burst_t,
    parameter type cut_t = hm_cut_t,
    parameter type req_t = hm_frame_req_t
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    enable_i,
    input  cfg_t          [         HmNumSlots-1:0] cfg_slots_i,
    input  logic          [        HmSlotWidth-1:0] active_slot_i,
    input  logic          [     HmTimeoutWidth-1:0] burst_timeout_i,
    input  logic                                    sample_valid_i,
    // Only some fields of the stream structs are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  sample_t                                 sample_i,
    input  logic                                    cand_valid_i,
    input  candidate_t                              cand_i,
    input  logic                                    false_alarm_i,
    input  logic                                    armed_i,
    input  logic                                    acq_valid_i,
    input  acq_t                                    acq_i,
    input  logic                                    fine_valid_i,
    input  fine_t                                   fine_i,
    input  logic                                    overflow_i,
    input  desc_t                                   overflow_desc_i,
    input  logic                                    frame_req_valid_i,
    input  logic                                    frame_req_ready_i,
    input  req_t                                    frame_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [      HmMaxAntennas-1:0] ant_dropped_i,
    input  logic          [      HmMaxAntennas-1:0] stream_dropped_i,
    input  logic                                    burst_done_i,
    input  logic          [     HmBurstIdWidth-1:0] done_burst_id_i,
    input  logic          [   HmStoreFreeWidth-1:0] store_free_i,
    input  logic                                    geometry_wait_i,
    input  logic                                    replay_abort_valid_i,
    input  logic          [     HmBurstIdWidth-1:0] replay_abort_burst_i,
    input  logic          [        HmSlotWidth-1:0] replay_abort_slot_i,
    input  logic          [      HmSymIdxWidth-1:0] replay_abort_last_i,
    input  logic                                    replay_abort_none_i,
    input  logic          [    HmSymCountWidth-1:0] replay_abort_dropped_i,
    input  logic                                    rotation_fail_valid_i,
    input  logic          [     HmBurstIdWidth-1:0] rotation_fail_burst_i,
    output logic                                    burst_valid_o,
    output burst_t                                  burst_o,
    output logic                                    cut_valid_o,
    output cut_t                                    cut_o,
    output logic          [        HmSlotWidth-1:0] cut_slot_o,
    output logic                                    burst_active_o,
    output logic                                    front_quiet_o,
    output logic                                    take_o,
    output logic                                    release_o,
    output logic          [        HmSlotWidth-1:0] release_slot_o,
    output hm_seq_state_e                           state_o,
    output logic                                    streaming_o,
    output logic signed   [      HmCoarseWidth-1:0] admit_coarse_o,
    output logic          [         HmTagWidth-1:0] admit_tag_o,
    output logic          [    HmSymCountWidth-1:0] admit_symbols_o,
    output hm_cut_cause_e                           cut_cause_o,
    output logic          [    HmSymCountWidth-1:0] cut_delivered_o,
    output logic          [    HmSymCountWidth-1:0] cut_dropped_o,
    output logic          [                    1:0] false_alarms_o,
    output logic                                    missing_lock_o,
    output logic          [$clog2(HmMaxAntennas):0] ant_rises_o
);

  localparam int unsigned SizeWidth = HmMaxFftLog2 + 4;
  localparam int unsigned OpenWidth = $clog2(HmMaxOpenBursts + 1);
  localparam int unsigned NeedWidth = HmSymCountWidth + HmMaxFftLog2 + 3;
  localparam int unsigned RiseWidth = $clog2(HmMaxAntennas) + 1;
  localparam logic [HmMaxAntennas-1:0] BuildMask = HmMaxAntennas'((1 << Build.num_antennas) - 1);

  localparam int unsigned OpenIndexWidth = $clog2(HmMaxOpenBursts);
  localparam int unsigned ShiftWidth = HmCpWidth + 1;
  localparam logic signed [ShiftWidth-1:0] ShiftLimit = 2;

  // A lock that starts 5N/2 or more after the stream record's start and has less than
  // 1/2^GuardShift of its detector metric does not cut the record
  localparam int unsigned GuardShift = 1;
  localparam int unsigned GuardWidth = HmMetricWidth + GuardShift;

  typedef logic [HmTimeWidth-1:0] time_t;
  typedef logic [HmSymCountWidth-1:0] count_t;

  // Symbols that an open burst can still deliver
  typedef struct packed {
    logic valid;
    logic [HmBurstIdWidth-1:0] burst_id;
    logic [HmSlotWidth-1:0] slot;
    count_t kept;
  } open_entry_t;

  // Front part
  hm_seq_state_e state_q;
  logic [HmSlotWidth-1:0] front_slot_q;
  time_t front_start_q;
  logic signed [HmCoarseWidth-1:0] front_coarse_q;
  logic [HmMetricWidth-1:0] front_det_metric_q;
  logic signed [HmFreqWidth-1:0] front_freq_q;
  logic [HmBurstIdWidth-1:0] next_id_q;
  logic [OpenWidth-1:0] open_count_q;

  // Stream record
  logic stream_valid_q;
  logic stream_cut_q;
  count_t stream_kept_q;
  logic [HmCpWidth-1:0] stream_prefix_q;
  logic [HmBurstIdWidth-1:0] stream_id_q;
  count_t stream_symbols_q;
  time_t stream_length_q;
  logic [HmMaxAntennas-1:0] stream_mask_q;
  logic [HmSlotWidth-1:0] stream_slot_q;
  count_t stream_count_q;
  time_t stream_end_q;
  time_t stream_guard_q;
  time_t stream_size_q;
  time_t stream_last_q;
  time_t stream_lapse_q;
  logic closed_live_q;
  logic [HmMetricWidth-1:0] stream_det_metric_q;

  // Cut search
  count_t walk_count_q;
  time_t walk_end_q;
  time_t walk_prev_q;

  // Window shifts of the stream burst
  logic shift_seen;
  logic signed [ShiftWidth-1:0] shift_step;
  logic shift_valid_q;
  time_t shift_q;
  time_t landed_shift;

  // Input activity
  time_t arrived_q;
  time_t quiet_clocks_q;
  logic [HmMaxAntennas-1:0] dropped_q;

  // Front configuration, registered because it feeds the admission adders
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_t front_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  time_t front_length_q;
  time_t front_offset_q;
  time_t front_guard_q;
  time_t front_size_q;
  time_t front_reach_q;
  logic [HmCpWidth-1:0] front_prefix_q;
  count_t front_symbols_q;
  logic [HmMaxAntennas-1:0] front_mask_q;
  logic front_block_q;
  logic [NeedWidth-1:0] front_base_q;
  logic [NeedWidth-1:0] front_need_q;
  logic [$clog2(HmMaxAntennas):0] front_lanes;
  logic fits_store;
  logic stored;
  logic [HmTagWidth-1:0] front_tag_q;

  // Registered outputs
  logic burst_valid_q;
  burst_t burst_q;
  logic cut_valid_q;
  cut_t cut_q;
  logic [HmSlotWidth-1:0] cut_slot_q;
  hm_cut_cause_e cut_cause_q;
  count_t cut_delivered_q;
  count_t cut_dropped_q;
  logic signed [HmCoarseWidth-1:0] admit_coarse_q;
  logic [HmTagWidth-1:0] admit_tag_q;
  count_t admit_symbols_q;

  logic candidate;
  logic room;
  logic live;
  logic open_record;
  logic walk_up;
  logic walk_down;
  logic walk_done;
  logic fine_ok;
  logic own_span;
  logic tail_lock;
  logic closed_guard;
  logic any_guard;
  logic weak_lock;
  logic guard;
  logic refuse;
  logic fine_lock;
  logic admit;
  logic rotation_hit;
  logic closing;
  logic preempt;
  logic overflow_hit;
  logic antennas_lost;
  logic timed_out;
  logic cut;
  logic replay_hold_q;
  logic [HmBurstIdWidth-1:0] replay_burst_q;
  logic [HmSlotWidth-1:0] replay_slot_q;
  logic [HmSymIdxWidth-1:0] replay_last_q;
  logic replay_none_q;
  count_t replay_dropped_q;
  logic replay_waiting;
  logic [HmBurstIdWidth-1:0] replay_burst;
  logic [HmSlotWidth-1:0] replay_slot;
  logic [HmSymIdxWidth-1:0] replay_last;
  logic replay_none;
  count_t replay_dropped;
  logic replay_cut;

  // Open bursts and overflows that no stream cut took
  open_entry_t [HmMaxOpenBursts-1:0] open_q;
  logic open_free_found;
  logic [OpenIndexWidth-1:0] open_free_index;
  logic overflow_taken;
  logic late_in;
  logic late_valid_q;
  logic [HmBurstIdWidth-1:0] late_burst_q;
  count_t late_delivered_q;
  logic late_found;
  count_t late_kept;
  logic [HmSlotWidth-1:0] late_slot;
  logic late_cut;
  logic late_stale;
  hm_cut_cause_e cause;
  count_t delivered;
  logic [SizeWidth-1:0] size;
  logic [SizeWidth-1:0] symbol_length;

  // Classify the inputs
  assign candidate = cand_valid_i && enable_i;
  assign open_record = stream_valid_q && !stream_cut_q;
  assign live = open_record && (stream_count_q < stream_symbols_q);
  assign room = open_count_q < OpenWidth'(HmMaxOpenBursts);

  // A lock with every open place taken is dropped like a fine estimate out of range
  assign fine_ok = (state_q == HmSeqFine) && fine_valid_i && fine_i.in_range && room;

  // Step the cut search towards the new start
  assign walk_up = (walk_count_q < stream_symbols_q) && time_before(walk_end_q, front_start_q);
  assign walk_down = (walk_count_q != '0) && !time_before(walk_prev_q, front_start_q);
  assign walk_done = !stream_valid_q || (!walk_up && !walk_down);

  // Refuse a weak lock in the own symbols of an uncut record that it would cut. The guard
  // reads registers only, so it stays off the input paths into the admission.
  assign own_span = !time_before(front_start_q, stream_guard_q);

  // Leave out a lock in the last N vectors of the last symbol, where the next burst can lock a
  // few vectors early. The window of an own-symbol lock lies inside the burst, so none starts there.
  assign tail_lock = (walk_count_q == stream_symbols_q - count_t'(1)) && !time_before(
      front_reach_q, walk_end_q
  );
  assign weak_lock = (GuardWidth'(front_det_metric_q) << GuardShift) < GuardWidth'(stream_det_metric_q);
  assign guard = stream_valid_q && !stream_cut_q && (walk_count_q < stream_kept_q) && own_span
      && !tail_lock && weak_lock;

  // A record whose last record has left still guards its own symbols for a while, because an
  // own-symbol lock of its last data symbols can finish acquisition after the close
  assign closed_guard = !stream_valid_q && closed_live_q && !stream_cut_q
      && (stream_count_q == stream_symbols_q) && own_span && time_before(
      front_reach_q, stream_last_q
  ) && weak_lock;
  assign any_guard = guard || closed_guard;
  assign refuse = (fine_ok || (state_q == HmSeqAdmit)) && walk_done && any_guard;
  assign fine_lock = fine_ok && !(walk_done && any_guard);

  // Admit on a fine lock once the cut search has settled
  assign admit = (fine_ok || (state_q == HmSeqAdmit)) && walk_done && !any_guard;

  // Collect cut causes, highest precedence first
  assign rotation_hit = rotation_fail_valid_i && open_record
      && (rotation_fail_burst_i == stream_id_q);
  // A preemption also cuts a record cut before, down to the symbols it can still deliver. The
  // record's own close in this clock wins, because hm_eq and the last-burst entry have let it go.
  assign closing = burst_done_i && (done_burst_id_i == stream_id_q);
  assign preempt = admit && stream_valid_q && !closing && (walk_count_q < stream_kept_q);
  assign overflow_hit = overflow_i && open_record && !overflow_desc_i.replay
      && (overflow_desc_i.burst_id == stream_id_q);
  assign antennas_lost = live && ((stream_dropped_i & stream_mask_q) == stream_mask_q);
  assign timed_out = live && (burst_timeout_i != '0) && (quiet_clocks_q >= burst_timeout_i);
  assign cut = rotation_hit || preempt || overflow_hit || antennas_lost || timed_out;

  always_comb begin
    cause = HmCutNone;
    delivered = stream_count_q;
    if (rotation_hit) begin
      cause = HmCutRotation;
      delivered = '0;
    end else if (preempt) begin
      cause = HmCutPreempt;
      delivered = walk_count_q;
    end else if (overflow_hit) begin
      cause = HmCutOverflow;
      delivered = (overflow_desc_i.kind == HmFrameData) ? overflow_desc_i.symbol : '0;
    end else if (antennas_lost) begin
      cause = HmCutAntennas;
    end else if (timed_out) begin
      cause = HmCutTimeout;
    end
  end

  // Front state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= HmSeqIdle;
      front_slot_q <= '0;
    end else begin
      case (state_q)
        HmSeqIdle: begin
          if (candidate) begin
            state_q <= HmSeqAcquire;
          end
        end
        HmSeqAcquire: begin
          if (candidate) begin
            state_q <= HmSeqAcquire;
          end else if (false_alarm_i) begin
            state_q <= HmSeqIdle;
          end else if (acq_valid_i) begin
            state_q <= acq_i.locked ? HmSeqFine : HmSeqIdle;
          end
        end
        HmSeqFine: begin
          if (fine_lock && !walk_done) begin
            state_q <= HmSeqAdmit;
          end else if (candidate) begin
            state_q <= HmSeqAcquire;
          end else if (fine_valid_i) begin
            state_q <= HmSeqIdle;
          end
        end
        HmSeqAdmit: begin
          if (walk_done) begin
            state_q <= HmSeqIdle;
          end
        end
        default: begin
          state_q <= HmSeqIdle;
        end
      endcase
      if (take_o) begin
        front_slot_q <= active_slot_i;
      end
    end
  end

  // Take and release slot references
  always_comb begin
    take_o = 1'b0;
    release_o = 1'b0;
    missing_lock_o = 1'b0;
    false_alarms_o = 2'(false_alarm_i);
    case (state_q)
      HmSeqIdle: begin
        take_o = candidate;
      end
      HmSeqAcquire: begin
        take_o = candidate;
        release_o = candidate || false_alarm_i || (acq_valid_i && !acq_i.locked);
        missing_lock_o = candidate || (!false_alarm_i && acq_valid_i && !acq_i.locked);
      end
      HmSeqFine: begin
        if (fine_lock) begin
          take_o = candidate && walk_done;
          false_alarms_o = 2'(false_alarm_i) + 2'(candidate && !walk_done);
        end else begin
          take_o = candidate;
          release_o = candidate || fine_valid_i;
          missing_lock_o = candidate || fine_valid_i;
        end
      end
      HmSeqAdmit: begin
        release_o = refuse;
        missing_lock_o = refuse;
        false_alarms_o = 2'(false_alarm_i) + 2'(candidate);
      end
      default: begin
      end
    endcase
  end

  assign release_slot_o = front_slot_q;

  // Keep the detector metric, the acquisition result and the fine estimate
  always_ff @(posedge clk_i) begin
    if (take_o) begin
      front_det_metric_q <= cand_i.peak_metric;
    end
    if ((state_q == HmSeqAcquire) && !candidate && !false_alarm_i && acq_valid_i) begin
      front_start_q  <= acq_i.start;
      front_coarse_q <= acq_i.coarse_offset;
    end
    if (fine_lock) begin
      front_freq_q <= fine_i.freq;
    end
  end

  // Derive the front burst's symbol geometry
  assign front_cfg = cfg_slots_i[front_slot_q];
  assign size = SizeWidth'(1) << front_cfg.fft_log2;
  assign symbol_length = size + SizeWidth'(front_cfg.cp_len);

  always_ff @(posedge clk_i) begin
    front_length_q <= HmTimeWidth'(symbol_length);
    front_prefix_q <= front_cfg.cp_len;
    front_offset_q <= HmTimeWidth'(size << 1) + HmTimeWidth'(symbol_length << 1)
        + HmTimeWidth'(symbol_length) - HmTimeWidth'(1);
    front_guard_q <= HmTimeWidth'(size << 1) + HmTimeWidth'(size >> 1);
    front_size_q <= HmTimeWidth'(size);
    front_reach_q <= front_start_q + stream_size_q;
    front_symbols_q <= front_cfg.num_symbols;
    front_mask_q <= front_cfg.ant_mask & BuildMask;
    front_block_q <= front_cfg.block_mode;
    front_tag_q <= front_cfg.tag;
    front_base_q <= NeedWidth'(front_cfg.num_symbols + count_t'(2)) << front_cfg.fft_log2;
    unique case (front_lanes)
      3'd1: front_need_q <= front_base_q;
      3'd2: front_need_q <= front_base_q << 1;
      3'd3: front_need_q <= (front_base_q << 1) + front_base_q;
      default: front_need_q <= front_base_q << 2;
    endcase
  end

  // Count the lanes of the front burst
  always_comb begin
    front_lanes = '0;
    for (int a = 0; a < HmMaxAntennas; a++) begin
      front_lanes = front_lanes + ($clog2(HmMaxAntennas) + 1)'(front_mask_q[a]);
    end
  end

  // Store a block-mode burst for replay only when it fits and no set of another geometry waits
  assign fits_store = front_need_q <= NeedWidth'(store_free_i);
  assign stored = front_block_q && fits_store && !geometry_wait_i;

  // Take the landed shifts from the live requests of the stream burst
  assign shift_seen = frame_req_valid_i && frame_req_ready_i && !frame_req_i.replay &&
      stream_valid_q && (frame_req_i.desc.burst_id == stream_id_q) &&
      (frame_req_i.desc.kind != HmFrameCes1);
  assign shift_step = $signed(
      {1'b0, frame_req_i.prefix_skipped}
  ) - $signed(
      {1'b0, stream_prefix_q}
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_valid_q <= 1'b0;
      shift_q <= '0;
    end else begin
      shift_valid_q <= shift_seen && (shift_step != '0) && !admit;
      shift_q <= time_t'(shift_step);
    end
  end

  assign landed_shift = shift_valid_q ? shift_q : '0;

  // Stream record and symbol tracking
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_valid_q <= 1'b0;
      stream_cut_q <= 1'b0;
      stream_kept_q <= '0;
      stream_prefix_q <= '0;
      stream_id_q <= '0;
      stream_symbols_q <= '0;
      stream_length_q <= '0;
      stream_mask_q <= '0;
      stream_slot_q <= '0;
      stream_count_q <= '0;
      stream_end_q <= '0;
      stream_guard_q <= '0;
      stream_size_q <= '0;
      stream_last_q <= '0;
      stream_lapse_q <= '0;
      closed_live_q <= 1'b0;
      stream_det_metric_q <= '0;
      next_id_q <= '0;
    end else begin
      if (admit) begin
        stream_valid_q <= 1'b1;
        stream_cut_q <= 1'b0;
        stream_kept_q <= front_symbols_q;
        stream_prefix_q <= front_prefix_q;
        stream_id_q <= next_id_q;
        stream_symbols_q <= front_symbols_q;
        stream_length_q <= front_length_q;
        stream_mask_q <= front_mask_q;
        stream_slot_q <= front_slot_q;
        stream_count_q <= '0;
        stream_end_q <= front_start_q + front_offset_q;
        stream_guard_q <= front_start_q + front_guard_q;
        stream_size_q <= front_size_q;
        closed_live_q <= 1'b1;
        stream_det_metric_q <= front_det_metric_q;
        next_id_q <= next_id_q + HmBurstIdWidth'(1);
      end else begin
        if (cut) begin
          stream_cut_q  <= 1'b1;
          stream_kept_q <= delivered;
        end
        if (late_cut && (late_burst_q == stream_id_q)) begin
          stream_cut_q  <= 1'b1;
          stream_kept_q <= late_delivered_q;
        end

        // A replay abort lowers the symbols that a later preemption compares against
        if (replay_cut && (replay_burst == stream_id_q)) begin
          stream_cut_q <= 1'b1;
          if (replay_none) begin
            stream_kept_q <= '0;
          end else if (count_t'(replay_last) + count_t'(1) < stream_kept_q) begin
            stream_kept_q <= count_t'(replay_last) + count_t'(1);
          end
        end

        if (burst_done_i && stream_valid_q && (done_burst_id_i == stream_id_q)) begin
          stream_valid_q <= 1'b0;
        end

        // Let the guard of a closed record lapse 4N vectors after its end
        if (!stream_valid_q && !time_before(arrived_q, stream_lapse_q)) begin
          closed_live_q <= 1'b0;
        end

        // Keep the end of the last symbol and the lapse time of a complete record
        stream_last_q  <= stream_end_q - stream_length_q;
        stream_lapse_q <= stream_end_q + (stream_size_q << 2);

        // Step the symbol count and follow the landed shifts
        if (stream_valid_q && (stream_count_q < stream_symbols_q) && !time_before(
                arrived_q, stream_end_q
            )) begin
          stream_count_q <= stream_count_q + count_t'(1);
          stream_end_q   <= stream_end_q + stream_length_q + landed_shift;
        end else begin
          stream_end_q <= stream_end_q + landed_shift;
        end
      end
    end
  end

  // Count the bursts that have not closed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_count_q <= '0;
    end else if (admit && !burst_done_i) begin
      open_count_q <= open_count_q + OpenWidth'(1);
    end else if (!admit && burst_done_i) begin
      open_count_q <= open_count_q - OpenWidth'(1);
    end
  end

  // Search for the cut point from the tracker's position
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_count_q <= '0;
      walk_end_q   <= '0;
      walk_prev_q  <= '0;
    end else if ((state_q == HmSeqAcquire) && !candidate && !false_alarm_i && acq_valid_i) begin
      walk_count_q <= stream_count_q;
      walk_end_q   <= stream_end_q + landed_shift;
      walk_prev_q  <= stream_end_q - stream_length_q + landed_shift;
    end else if (walk_up) begin
      walk_count_q <= walk_count_q + count_t'(1);
      walk_end_q   <= walk_end_q + stream_length_q + landed_shift;
      walk_prev_q  <= walk_end_q + landed_shift;
    end else if (walk_down) begin
      walk_count_q <= walk_count_q - count_t'(1);
      walk_end_q   <= walk_prev_q + landed_shift;
      walk_prev_q  <= walk_prev_q - stream_length_q + landed_shift;
    end else begin
      walk_end_q  <= walk_end_q + landed_shift;
      walk_prev_q <= walk_prev_q + landed_shift;
    end
  end

  // Track input arrival, quiet time and antenna drops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q <= '0;
      quiet_clocks_q <= '0;
      dropped_q <= '0;
    end else begin
      if (sample_valid_i && sample_i.vector_last) begin
        arrived_q <= sample_i.time_index;
      end
      if (sample_valid_i || !live) begin
        quiet_clocks_q <= '0;
      end else if (quiet_clocks_q != '1) begin
        quiet_clocks_q <= quiet_clocks_q + time_t'(1);
      end
      dropped_q <= ant_dropped_i & BuildMask;
    end
  end

  // Count rising drop flags
  always_comb begin
    ant_rises_o = '0;
    for (int a = 0; a < HmMaxAntennas; a++) begin
      ant_rises_o = ant_rises_o + RiseWidth'(ant_dropped_i[a] && BuildMask[a] && !dropped_q[a]);
    end
  end

  // Hold a replay abort for one clock when a live cut takes the cut bus
  assign replay_waiting = replay_hold_q || replay_abort_valid_i;
  assign replay_cut = replay_waiting && !cut && !late_cut;
  assign replay_burst = replay_hold_q ? replay_burst_q : replay_abort_burst_i;
  assign replay_slot = replay_hold_q ? replay_slot_q : replay_abort_slot_i;
  assign replay_last = replay_hold_q ? replay_last_q : replay_abort_last_i;
  assign replay_none = replay_hold_q ? replay_none_q : replay_abort_none_i;
  assign replay_dropped = replay_hold_q ? replay_dropped_q : replay_abort_dropped_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_hold_q <= 1'b0;
      replay_burst_q <= '0;
      replay_slot_q <= '0;
      replay_last_q <= '0;
      replay_none_q <= 1'b0;
      replay_dropped_q <= '0;
    end else if (replay_abort_valid_i && (cut || late_cut || replay_hold_q)) begin
      replay_hold_q <= 1'b1;
      replay_burst_q <= replay_abort_burst_i;
      replay_slot_q <= replay_abort_slot_i;
      replay_last_q <= replay_abort_last_i;
      replay_none_q <= replay_abort_none_i;
      replay_dropped_q <= replay_abort_dropped_i;
    end else if (replay_cut) begin
      replay_hold_q <= 1'b0;
    end
  end

  // Keep the symbol count of every open burst. Every cut lowers it, and the
  // entry leaves when hm_eq reports the burst's end.
  always_comb begin
    open_free_found = 1'b0;
    open_free_index = '0;
    for (int e = HmMaxOpenBursts - 1; e >= 0; e--) begin
      if (!open_q[e].valid) begin
        open_free_found = 1'b1;
        open_free_index = OpenIndexWidth'(e);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      for (int e = 0; e < HmMaxOpenBursts; e++) begin
        if (admit && open_free_found && (open_free_index == OpenIndexWidth'(e))) begin
          open_q[e].valid <= 1'b1;
          open_q[e].burst_id <= next_id_q;
          open_q[e].slot <= front_slot_q;
          open_q[e].kept <= front_symbols_q;
        end else if (open_q[e].valid) begin
          if (cut && (open_q[e].burst_id == stream_id_q) && (delivered < open_q[e].kept)) begin
            open_q[e].kept <= delivered;
          end
          if (late_cut && (open_q[e].burst_id == late_burst_q)) begin
            open_q[e].kept <= late_delivered_q;
          end
          if (replay_cut && (open_q[e].burst_id == replay_burst)) begin
            if (replay_none) begin
              open_q[e].kept <= '0;
            end else if (count_t'(replay_last) + count_t'(1) < open_q[e].kept) begin
              open_q[e].kept <= count_t'(replay_last) + count_t'(1);
            end
          end
          if (burst_done_i && (open_q[e].burst_id == done_burst_id_i)) begin
            open_q[e].valid <= 1'b0;
          end
        end
      end
    end
  end

  // Hold an overflow that no stream cut took this clock. It names an older
  // burst, a burst already cut, or the stream burst while a higher cause cut it.
  assign overflow_taken = overflow_hit && !rotation_hit && !preempt;
  assign late_in = overflow_i && !overflow_desc_i.replay && !overflow_taken;

  always_comb begin
    late_found = 1'b0;
    late_kept  = '0;
    late_slot  = '0;
    for (int e = 0; e < HmMaxOpenBursts; e++) begin
      if (open_q[e].valid && (open_q[e].burst_id == late_burst_q)) begin
        late_found = 1'b1;
        late_kept  = open_q[e].kept;
        late_slot  = open_q[e].slot;
      end
    end
  end

  // Cut when the overflowed frame is one the burst still delivers, else forget it
  assign late_stale = !late_found || (late_delivered_q >= late_kept);
  assign late_cut   = late_valid_q && !late_stale && !cut;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_valid_q     <= 1'b0;
      late_burst_q     <= '0;
      late_delivered_q <= '0;
    end else if (late_in) begin
      late_valid_q     <= 1'b1;
      late_burst_q     <= overflow_desc_i.burst_id;
      late_delivered_q <= (overflow_desc_i.kind == HmFrameData) ? overflow_desc_i.symbol : '0;
    end else if (late_cut || late_stale) begin
      late_valid_q <= 1'b0;
    end
  end

  // Register the admission and the cut
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_valid_q <= 1'b0;
      cut_valid_q   <= 1'b0;
    end else begin
      burst_valid_q <= admit;
      cut_valid_q   <= cut || late_cut || replay_cut;
    end
  end

  always_ff @(posedge clk_i) begin
    if (admit) begin
      burst_q.burst_id <= next_id_q;
      burst_q.slot <= front_slot_q;
      burst_q.start <= front_start_q;
      burst_q.freq <= fine_lock ? fine_i.freq : front_freq_q;
      burst_q.emit <= !stored;
      burst_q.fallback <= front_block_q && !stored;
      admit_coarse_q <= front_coarse_q;
      admit_tag_q <= front_tag_q;
      admit_symbols_q <= front_symbols_q;
    end
    if (cut) begin
      cut_q.replay <= 1'b0;
      cut_q.burst_id <= stream_id_q;
      cut_slot_q <= stream_slot_q;
      cut_q.last_valid <= (delivered == '0) ? '0 : delivered - count_t'(1);
      cut_q.none_valid <= delivered == '0;
      cut_cause_q <= cause;
      cut_delivered_q <= delivered;
      cut_dropped_q <= stream_kept_q - delivered;
    end else if (late_cut) begin
      cut_q.replay <= 1'b0;
      cut_q.burst_id <= late_burst_q;
      cut_slot_q <= late_slot;
      cut_q.last_valid <= (late_delivered_q == '0) ? '0 : late_delivered_q - count_t'(1);
      cut_q.none_valid <= late_delivered_q == '0;
      cut_cause_q <= HmCutOverflow;
      cut_delivered_q <= late_delivered_q;
      cut_dropped_q <= late_kept - late_delivered_q;
    end else if (replay_cut) begin
      cut_q.replay <= 1'b1;
      cut_q.burst_id <= replay_burst;
      cut_slot_q <= replay_slot;
      cut_q.last_valid <= replay_none ? '0 : replay_last;
      cut_q.none_valid <= replay_none;
      cut_cause_q <= HmCutReplay;
      cut_delivered_q <= replay_none ? '0 : count_t'(replay_last) + count_t'(1);
      cut_dropped_q <= replay_dropped;
    end
  end

  assign burst_valid_o = burst_valid_q;
  assign burst_o = burst_q;
  assign cut_valid_o = cut_valid_q;
  assign cut_o = cut_q;
  assign cut_slot_o = cut_slot_q;
  assign cut_cause_o = cut_cause_q;
  assign cut_delivered_o = cut_delivered_q;
  assign cut_dropped_o = cut_dropped_q;
  assign admit_coarse_o = admit_coarse_q;
  assign admit_tag_o = admit_tag_q;
  assign admit_symbols_o = admit_symbols_q;
  assign burst_active_o = (state_q != HmSeqIdle) || live;
  assign front_quiet_o = (state_q == HmSeqIdle) && !cand_valid_i && !armed_i && !live;
  assign state_o = state_q;
  assign streaming_o = live;

  // Compare two time indices across the wrap
  function automatic logic time_before(input time_t a, input time_t b);
    time_t difference;
    difference = a - b;
    return difference[HmTimeWidth-1];
  endfunction


`ifndef SYNTHESIS
  // Hold the checks off at time 0, where the random initial state can show
  // the synchronized reset released before the testbench has asserted it
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Waived because disable iff samples the asynchronous reset at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Legal front state
  a_state_legal :
  assert property (@(posedge clk_i) disable iff (checks_off) state_q inside {HmSeqIdle, HmSeqAcquire,
                                                                          HmSeqFine, HmSeqAdmit});

  // Tracker and search stay within the burst
  a_count_in_range :
  assert property (@(posedge clk_i) disable iff (checks_off)
      stream_valid_q |-> stream_count_q <= stream_symbols_q);

  a_walk_in_range :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (state_q inside {HmSeqFine, HmSeqAdmit}) && stream_valid_q
      |-> walk_count_q <= stream_symbols_q);

  // Only a preemption cuts a record twice, and every cut keeps fewer symbols than before
  a_cut_once :
  assert property (@(posedge clk_i) disable iff (checks_off) cut && !preempt |-> !stream_cut_q);

  a_cut_short :
  assert property (@(posedge clk_i) disable iff (checks_off) cut |-> delivered < stream_kept_q
      || cause == HmCutOverflow);

  a_kept_bound :
  assert property (@(posedge clk_i) disable iff (checks_off)
      stream_valid_q |-> stream_kept_q <= stream_symbols_q);

  // A request moves its window by at most two samples against the previous one
  a_shift_step :
  assert property (@(posedge clk_i) disable iff (checks_off)
      shift_seen |-> (shift_step >= -ShiftLimit) && (shift_step <= ShiftLimit));

  // Burst ids step by one
  a_id_step :
  assert property (@(posedge clk_i) disable iff (checks_off) admit |=> next_id_q == $past(
      next_id_q
  ) + HmBurstIdWidth'(1));

  // A held replay abort leaves before the next one arrives
  a_replay_hold :
  assert property (@(posedge clk_i) disable iff (checks_off)
      replay_hold_q && replay_abort_valid_i |-> !cut);

  // Open bursts stay within the limit and every close names an open one
  a_open_bound :
  assert property (@(posedge clk_i) disable iff (checks_off)
      open_count_q <= OpenWidth'(HmMaxOpenBursts));
  a_close_open :
  assert property (@(posedge clk_i) disable iff (checks_off) burst_done_i |-> open_count_q != '0);

  // Every open burst has an entry, and an overflow never waits behind another
  a_open_entry :
  assert property (@(posedge clk_i) disable iff (checks_off) admit |-> open_free_found);
  a_late_single :
  assert property (@(posedge clk_i) disable iff (checks_off) late_in |-> !late_valid_q || late_stale || late_cut);

  // Admission only from a lock
  a_admit_from_lock :
  assert property (@(posedge clk_i) disable iff (checks_off)
      admit |-> state_q inside {HmSeqFine, HmSeqAdmit});

  // A closed record refuses only locks that start inside its own symbols
  a_closed_guard_inside :
  assert property (@(posedge clk_i) disable iff (checks_off)
      refuse && closed_guard |-> !stream_valid_q && stream_count_q == stream_symbols_q);

  // A refused lock is dropped as a missing lock and cuts nothing
  a_refuse_dropped :
  assert property (@(posedge clk_i) disable iff (checks_off)
      refuse |-> !admit && !preempt && release_o && missing_lock_o);

  // A preemption of an uncut record in its own symbols has at least half of its detector metric
  a_preempt_metric :
  assert property (@(posedge clk_i) disable iff (checks_off)
      preempt && !stream_cut_q && own_span && !tail_lock
      |-> (GuardWidth'(front_det_metric_q) << GuardShift) >= GuardWidth'(stream_det_metric_q));

  // The front burst keeps the detector metric of the candidate taken for it, and an admission
  // in the clock that takes the next candidate carries the earlier one's metric
  a_front_metric_hold :
  assert property (@(posedge clk_i) disable iff (checks_off) !take_o |=> $stable(
      front_det_metric_q
  ));

  a_record_metric :
  assert property (@(posedge clk_i) disable iff (checks_off) admit |=> stream_det_metric_q == $past(
      front_det_metric_q
  ));

  // Sum the shifts that land on a burst's frames after its activity has fallen
  // Each burst is tracked in the place of its open entry. The shifts of the request taken in the clock of the last count step and of the one before it
  // are not in the end time that clock compares, so they count as late.
  localparam int unsigned LateShiftWidth = HmSymCountWidth + ShiftWidth;
  localparam logic signed [LateShiftWidth-1:0] LateShiftLimit = 4;

  logic count_complete;
  logic [OpenIndexWidth-1:0] stream_open_q;
  logic [HmMaxOpenBursts-1:0] tail_valid_q;
  logic [HmBurstIdWidth-1:0] tail_id_q[HmMaxOpenBursts];
  logic [HmCpWidth-1:0] tail_prefix_q[HmMaxOpenBursts];
  logic signed [LateShiftWidth-1:0] tail_shift_q[HmMaxOpenBursts];

  assign count_complete = stream_valid_q && !admit && (stream_count_q < stream_symbols_q)
      && !time_before(
      arrived_q, stream_end_q
  ) && (stream_count_q + count_t'(1) == stream_symbols_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_open_q <= '0;
    end else if (admit) begin
      stream_open_q <= open_free_index;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_valid_q <= '0;
      for (int e = 0; e < HmMaxOpenBursts; e++) begin
        tail_id_q[e] <= '0;
        tail_prefix_q[e] <= '0;
        tail_shift_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < HmMaxOpenBursts; e++) begin
        if (frame_req_valid_i && frame_req_ready_i && !frame_req_i.replay && tail_valid_q[e]
            && (frame_req_i.desc.burst_id == tail_id_q[e])
            && (frame_req_i.desc.kind != HmFrameCes1)) begin
          tail_shift_q[e] <=
              tail_shift_q[e] + LateShiftWidth'($signed({1'b0, frame_req_i.prefix_skipped})) -
              LateShiftWidth'($signed({1'b0, tail_prefix_q[e]}));
        end
      end
      if (count_complete) begin
        tail_valid_q[stream_open_q] <= 1'b1;
        tail_id_q[stream_open_q] <= stream_id_q;
        tail_prefix_q[stream_open_q] <= stream_prefix_q;
        tail_shift_q[stream_open_q] <= LateShiftWidth'(signed'(landed_shift))
            + (shift_seen ? LateShiftWidth'(shift_step) : '0);
      end
      for (int e = 0; e < HmMaxOpenBursts; e++) begin
        if (burst_done_i && tail_valid_q[e] && (done_burst_id_i == tail_id_q[e])) begin
          tail_valid_q[e] <= 1'b0;
        end
      end
    end
  end

  // The last frame reads 4 samples short of the fall, so at most four late shifts are safe
  for (genvar e = 0; e < HmMaxOpenBursts; e++) begin : g_late_shift
    a_late_shift_bound :
    assert property (@(posedge clk_i) disable iff (checks_off)
        tail_valid_q[e] |-> tail_shift_q[e] <= LateShiftLimit);
  end

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
