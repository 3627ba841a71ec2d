// Symbol-buffer slots, cuts and readout order

module hm_eq_slots
  import hm_pkg::*;
#(
    parameter  hm_build_t   Build     = HmBuildLarge,
    parameter  type         desc_t    = hm_desc_t,
    parameter  type         corr_t    = hm_track_corr_t,
    parameter  type         cut_t     = hm_cut_t,
    localparam int unsigned NumSlots  = HmSymbolCredits,
    localparam int unsigned SlotWidth = hm_clog2(NumSlots),
    localparam int unsigned KWidth    = HmBinWidth + 1,
    localparam int unsigned AddrWidth = hm_clog2(NumSlots * (2 ** Build.fft_max_log2))
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  hm_cfg_slots_t                       cfg_slots_i,
    input  logic           [   HmSlotWidth-1:0] active_slot_i,
    // Frames entering the unit
    input  logic                                frame_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  desc_t                               frame_desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           [     SlotWidth-1:0] alloc_slot_o,
    output logic                                alloc_discard_o,
    input  logic                                alloc_no_bank_i,
    input  logic           [HmBurstIdWidth-1:0] query_burst_i,
    output logic                                query_hit_o,
    output logic                                query_none_o,
    output logic           [ HmSymIdxWidth-1:0] query_last_o,
    input  logic                                ces_credit_i,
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
    input  logic                                cut_valid_i,
    input  cut_t                                cut_i,
    // Readout tokens
    output logic                                tok_valid_o,
    output logic                                tok_header_o,
    output logic                                tok_data_o,
    output logic                                tok_skip_o,
    output logic                                tok_end_o,
    output logic                                tok_abort_o,
    output logic           [     SlotWidth-1:0] tok_slot_o,
    output logic signed    [        KWidth-1:0] tok_k_o,
    output logic signed    [     HmEqWidth-1:0] tok_cpe_re_o,
    output logic signed    [     HmEqWidth-1:0] tok_cpe_im_o,
    output logic signed    [     HmEqWidth-1:0] tok_slope_o,
    output hm_rec_header_t                      tok_abort_hdr_o,
    output logic                                tok_abort_replay_o,
    output logic           [   HmSlotWidth-1:0] tok_abort_slot_o,
    output logic           [     AddrWidth-1:0] ram_raddr_o,
    input  logic                                space_i,
    input  logic                                abort_busy_i,
    // Record metadata and release
    input  logic           [     SlotWidth-1:0] head_slot_i,
    output hm_rec_header_t                      head_hdr_o,
    output hm_mod_e                             head_mod_o,
    output logic                                head_replay_o,
    output logic           [   HmSlotWidth-1:0] head_cfg_slot_o,
    output logic                                head_discard_o,
    input  logic                                release_i,
    input  logic           [     SlotWidth-1:0] release_slot_i,
    input  logic                                done_i,
    input  logic           [HmBurstIdWidth-1:0] done_burst_i,
    input  logic                                done_replay_i,
    output logic                                credit_o
);

  localparam int unsigned NMaxLog2 = Build.fft_max_log2;
  // Every pending cut belongs to a burst that still holds a reference to its
  // configuration slot, and hm_ctrl counts at most 15 such bursts per slot.
  // The spare entries keep finished cuts for frames still in flight.
  localparam int unsigned OpenPerSlot = 15;
  localparam int unsigned MaxPending = HmNumSlots * OpenPerSlot;
  localparam int unsigned NumCuts = MaxPending + NumSlots + 1;
  localparam int unsigned CutWidth = hm_clog2(NumCuts);
  localparam int unsigned CreditWidth = hm_clog2(NumSlots + 2);
  localparam int unsigned QueueDepth = NumSlots + 1;
  localparam int unsigned QueueCountWidth = hm_clog2(QueueDepth + 1);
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

  typedef enum logic [1:0] {
    IssueIdle,
    IssueBody,
    IssueEnd
  } issue_state_e;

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

  typedef struct packed {
    logic valid;
    logic pending;
    logic satisfied;
    logic replay;
    logic [HmBurstIdWidth-1:0] burst_id;
    logic none_valid;
    logic [HmSymIdxWidth-1:0] last_valid;
    logic [HmSlotWidth-1:0] cfg_slot;
    logic fallback;
  } cut_entry_t;

  typedef struct packed {
    logic valid;
    logic [HmBurstIdWidth-1:0] burst_id;
    logic [HmSlotWidth-1:0] cfg_slot;
    logic fallback;
  } seen_t;

  typedef struct packed {
    logic valid;
    logic [HmBurstIdWidth-1:0] burst_id;
    logic [HmSymIdxWidth-1:0] symbol;
  } issued_t;

  slot_state_e state_q[NumSlots];
  logic [NumSlots-1:0] discard_q;
  slot_meta_t meta_q[NumSlots];
  slot_corr_t corr_q[NumSlots];
  cut_entry_t cut_q[NumCuts];
  logic [CutWidth-1:0] victim_q;
  seen_t seen_q[2];
  issued_t issued_q[2];
  seen_t done_q[2];
  logic [CreditWidth-1:0] credits_q;

  logic alloc;
  logic [NumSlots-1:0] free;
  logic alloc_found;
  logic frame_discard;
  // Only a few fields of the descriptor, configuration and correction are used here
  /* verilator lint_off UNUSEDSIGNAL */
  hm_cfg_t alloc_cfg;
  hm_cfg_t issue_cfg;
  corr_t corr_late;
  /* verilator lint_on UNUSEDSIGNAL */

  logic order_valid;
  logic [SlotWidth-1:0] order_head;
  logic order_pop;
  logic order_ready;
  logic corr_queue_valid;
  logic [SlotWidth-1:0] corr_queue_head;
  logic corr_queue_ready;
  logic pilot_push;
  logic [QueueCountWidth-1:0] order_count;
  logic [QueueCountWidth-1:0] corr_queue_count;

  logic corr_late_valid;
  logic [SlotWidth-1:0] corr_late_slot;
  logic signed [ScaleWidth-1:0] scaled_re;
  logic signed [ScaleWidth-1:0] scaled_im;

  logic cut_hit;
  logic [CutWidth-1:0] cut_index;
  logic cut_free_found;
  logic [CutWidth-1:0] cut_free_index;
  logic cut_spare_found;
  logic [CutWidth-1:0] cut_spare_index;
  logic cut_closed;
  logic cut_take;
  cut_entry_t cut_new;

  issue_state_e issue_state_q;
  logic [SlotWidth-1:0] issue_slot_q;
  logic signed [KWidth-1:0] issue_k_q;
  logic signed [KWidth-1:0] issue_half;
  logic issue_pilot;
  logic drop_release;
  logic start_slot;
  logic start_abort;
  logic issue_data;
  logic issue_end;
  logic abort_found;
  logic [CutWidth-1:0] abort_index;

  logic tok_valid_q;
  logic tok_header_q;
  logic tok_data_q;
  logic tok_skip_q;
  logic tok_end_q;
  logic tok_abort_q;
  logic [SlotWidth-1:0] tok_slot_q;
  logic signed [KWidth-1:0] tok_k_q;
  logic [AddrWidth-1:0] raddr_q;
  hm_rec_header_t abort_hdr_q;
  logic abort_replay_q;
  logic [HmSlotWidth-1:0] abort_slot_q;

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

  // Discard check against the table and a cut in the same cycle
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic cut_drops(input cut_entry_t entry,
                                     input logic [HmBurstIdWidth-1:0] burst,
                                     input logic [HmSymIdxWidth-1:0] symbol);
    return entry.valid && entry.burst_id == burst &&
        (entry.none_valid || symbol > entry.last_valid);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    cut_new = '{
        valid: 1'b1,
        pending: 1'b1,
        satisfied: 1'b0,
        replay: cut_i.replay,
        burst_id: cut_i.burst_id,
        none_valid: cut_i.none_valid,
        last_valid: cut_i.none_valid ? '0 : cut_i.last_valid,
        cfg_slot: active_slot_i,
        fallback: 1'b0
    };
    for (int c = 1; c >= 0; c--) begin
      if (seen_q[c].valid && seen_q[c].burst_id == cut_i.burst_id) begin
        cut_new.cfg_slot = seen_q[c].cfg_slot;
        cut_new.fallback = seen_q[c].fallback;
      end
    end
    for (int unsigned c = 0; c < 2; c++) begin
      if (cut_i.none_valid || (issued_q[c].valid && issued_q[c].burst_id == cut_i.burst_id &&
                               issued_q[c].symbol >= cut_i.last_valid)) begin
        cut_new.satisfied = 1'b1;
      end
    end
    if (issue_end && meta_q[issue_slot_q].burst_id == cut_i.burst_id &&
        meta_q[issue_slot_q].symbol >= cut_i.last_valid) begin
      cut_new.satisfied = 1'b1;
    end
  end

  // Ignore a cut that comes after the burst's final record has left
  always_comb begin
    cut_closed = 1'b0;
    for (int unsigned c = 0; c < 2; c++) begin
      if (done_q[c].valid && done_q[c].burst_id == cut_i.burst_id) begin
        cut_closed = 1'b1;
      end
    end
    if (done_i && done_burst_i == cut_i.burst_id) begin
      cut_closed = 1'b1;
    end
  end

  assign cut_take = cut_valid_i && !cut_closed;

  always_comb begin
    frame_discard = cut_take && cut_drops(cut_new, frame_desc_i.burst_id, frame_desc_i.symbol);
    for (int unsigned c = 0; c < NumCuts; c++) begin
      if (cut_drops(cut_q[c], frame_desc_i.burst_id, frame_desc_i.symbol)) begin
        frame_discard = 1'b1;
      end
    end
  end

  assign alloc_discard_o = frame_discard;

  // Cut lookup for the bank release in the intake
  always_comb begin
    query_hit_o  = 1'b0;
    query_none_o = 1'b0;
    query_last_o = '0;
    for (int c = NumCuts - 1; c >= 0; c--) begin
      if (cut_q[c].valid && cut_q[c].burst_id == query_burst_i) begin
        query_hit_o  = 1'b1;
        query_none_o = cut_q[c].none_valid;
        query_last_o = cut_q[c].last_valid;
      end
    end
  end

  // Table entry for a new cut
  always_comb begin
    cut_hit = 1'b0;
    cut_index = '0;
    cut_free_found = 1'b0;
    cut_free_index = '0;
    for (int c = NumCuts - 1; c >= 0; c--) begin
      if (cut_q[c].valid && cut_q[c].burst_id == cut_i.burst_id) begin
        cut_hit   = 1'b1;
        cut_index = CutWidth'(c);
      end
      if (!cut_q[c].valid) begin
        cut_free_found = 1'b1;
        cut_free_index = CutWidth'(c);
      end
    end
    if (!cut_hit) begin
      cut_index = cut_free_found ? cut_free_index : cut_spare_index;
    end
  end

  // Replace the oldest finished entry, starting the search at the victim pointer
  always_comb begin
    cut_spare_found = 1'b0;
    cut_spare_index = victim_q;
    for (int offset = NumCuts - 1; offset >= 0; offset--) begin
      if (!cut_q[(32'(victim_q)+offset)%NumCuts].pending) begin
        cut_spare_found = 1'b1;
        cut_spare_index = CutWidth'((32'(victim_q) + offset) % NumCuts);
      end
    end
  end

  // Order of readout and of the corrections owed
  hm_fifo #(
      .T    (logic [SlotWidth-1:0]),
      .Depth(QueueDepth)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (alloc),
      .in_ready_o (order_ready),
      .in_data_i  (alloc_slot_o),
      .out_valid_o(order_valid),
      .out_ready_i(order_pop),
      .out_data_o (order_head),
      .count_o    (order_count)
  );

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

  // Readout issue
  assign issue_cfg  = cfg_slots_i[meta_q[issue_slot_q].cfg_slot];
  assign issue_half = KWidth'(issue_cfg.occ_half);

  always_comb begin
    issue_pilot = 1'b0;
    for (int unsigned p = 0; p < HmMaxPilotPairs; p++) begin
      if (p < 32'(issue_cfg.pilot_pairs) && (issue_k_q == KWidth'($signed(
              issue_cfg.pilot_bin[p]
          )) || issue_k_q == KWidth'($signed(
              issue_cfg.pilot_bin[p]
          )) + 1)) begin
        issue_pilot = 1'b1;
      end
    end
  end

  always_comb begin
    abort_found = 1'b0;
    abort_index = '0;
    for (int c = NumCuts - 1; c >= 0; c--) begin
      if (cut_q[c].valid && cut_q[c].pending && cut_q[c].satisfied) begin
        abort_found = 1'b1;
        abort_index = CutWidth'(c);
      end
    end
  end

  always_comb begin
    drop_release = 1'b0;
    start_slot = 1'b0;
    start_abort = 1'b0;
    issue_data = 1'b0;
    issue_end = 1'b0;
    unique case (issue_state_q)
      IssueIdle: begin
        if (abort_found && !abort_busy_i && !(tok_valid_q && tok_abort_q) && space_i) begin
          start_abort = 1'b1;
        end else if (order_valid && state_q[order_head] == SlotDrop) begin
          drop_release = 1'b1;
        end else if (order_valid && state_q[order_head] == SlotReady && space_i) begin
          start_slot = 1'b1;
        end
      end
      IssueBody: begin
        issue_data = space_i;
      end
      IssueEnd: begin
        issue_end = space_i;
      end
      default: begin
      end
    endcase
  end

  assign order_pop = drop_release || start_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_state_q <= IssueIdle;
      issue_slot_q  <= '0;
      issue_k_q     <= '0;
    end else begin
      unique case (issue_state_q)
        IssueIdle: begin
          if (start_slot) begin
            issue_state_q <= IssueBody;
            issue_slot_q  <= order_head;
            issue_k_q     <= -KWidth'(cfg_slots_i[meta_q[order_head].cfg_slot].occ_half);
          end
        end
        IssueBody: begin
          if (issue_data) begin
            issue_k_q <= issue_k_q + 1'b1;
            if (issue_k_q == issue_half) begin
              issue_state_q <= IssueEnd;
            end
          end
        end
        IssueEnd: begin
          if (issue_end) begin
            issue_state_q <= IssueIdle;
          end
        end
        default: begin
          issue_state_q <= IssueIdle;
        end
      endcase
    end
  end

  // Token register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tok_valid_q <= 1'b0;
    end else begin
      tok_valid_q <= start_slot || start_abort || issue_data || issue_end;
    end
  end

  always_ff @(posedge clk_i) begin
    tok_header_q <= start_slot;
    tok_data_q   <= issue_data;
    tok_skip_q   <= issue_k_q == '0 || issue_pilot;
    tok_end_q    <= issue_end;
    tok_abort_q  <= start_abort;
    tok_slot_q   <= start_slot ? order_head : issue_slot_q;
    tok_k_q      <= issue_k_q;
    raddr_q      <= {issue_slot_q, NMaxLog2'(issue_k_q) & NMaxLog2'((2 ** issue_cfg.fft_log2) - 1)};
    if (start_abort) begin
      abort_hdr_q <= '{
          burst_id: cut_q[abort_index].burst_id,
          symbol: cut_q[abort_index].last_valid,
          tag: cfg_slots_i[cut_q[abort_index].cfg_slot].tag,
          snr: '0,
          flags: '{
              first: cut_q[abort_index].none_valid,
              last: 1'b1,
              aborted: 1'b1,
              fallback: cut_q[abort_index].fallback,
              ant_drop: 1'b0
          }
      };
      abort_replay_q <= cut_q[abort_index].replay;
      abort_slot_q <= cut_q[abort_index].cfg_slot;
    end
  end

  assign tok_valid_o = tok_valid_q;
  assign tok_header_o = tok_header_q;
  assign tok_data_o = tok_data_q;
  assign tok_skip_o = tok_skip_q;
  assign tok_end_o = tok_end_q;
  assign tok_abort_o = tok_abort_q;
  assign tok_slot_o = tok_slot_q;
  assign tok_k_o = tok_k_q;
  assign tok_cpe_re_o = corr_q[tok_slot_q].cpe_re;
  assign tok_cpe_im_o = corr_q[tok_slot_q].cpe_im;
  assign tok_slope_o = corr_q[tok_slot_q].slope;
  assign tok_abort_hdr_o = abort_hdr_q;
  assign tok_abort_replay_o = abort_replay_q;
  assign tok_abort_slot_o = abort_slot_q;
  assign ram_raddr_o = raddr_q;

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
              discard_q[s] <= frame_discard || alloc_no_bank_i;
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
            if (start_slot && order_head == SlotWidth'(s)) begin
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
            if (drop_release && order_head == SlotWidth'(s)) begin
              state_q[s] <= SlotFree;
            end
          end
          default: begin
            state_q[s] <= SlotFree;
          end
        endcase

        // Discard frames beyond a cut, also a slot whose record is being read
        if (cut_take && state_q[s] != SlotFree && cut_drops(
                cut_new, meta_q[s].burst_id, meta_q[s].symbol
            )) begin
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

  // Cut table, last descriptors seen and last records issued
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumCuts; c++) begin
        cut_q[c] <= '0;
      end
      for (int unsigned c = 0; c < 2; c++) begin
        seen_q[c]   <= '0;
        issued_q[c] <= '0;
        done_q[c]   <= '0;
      end
      victim_q <= '0;
    end else begin
      // Retire an entry when its burst id comes back as a new live burst
      if (frame_valid_i && frame_desc_i.kind == HmFrameCes1 && !frame_desc_i.replay) begin
        for (int unsigned c = 0; c < NumCuts; c++) begin
          if (cut_q[c].burst_id == frame_desc_i.burst_id && !cut_q[c].pending) begin
            cut_q[c].valid <= 1'b0;
          end
        end
      end

      // Mark aborts whose last valid record has been issued
      if (issue_end) begin
        for (int unsigned c = 0; c < NumCuts; c++) begin
          if (cut_q[c].valid && cut_q[c].burst_id == meta_q[issue_slot_q].burst_id &&
              meta_q[issue_slot_q].symbol >= cut_q[c].last_valid) begin
            cut_q[c].satisfied <= 1'b1;
          end
        end
        issued_q[meta_q[issue_slot_q].replay] <= '{
            valid: 1'b1,
            burst_id: meta_q[issue_slot_q].burst_id,
            symbol: meta_q[issue_slot_q].symbol
        };
      end

      if (start_abort) begin
        cut_q[abort_index].pending <= 1'b0;
      end

      if (cut_take) begin
        cut_q[cut_index] <= cut_new;
        if (!cut_hit && !cut_free_found) begin
          victim_q <= (32'(cut_spare_index) == NumCuts - 1) ? '0 : cut_spare_index + 1'b1;
        end
      end

      // Forget a finished burst once its id is reused
      for (int unsigned c = 0; c < 2; c++) begin
        if (frame_valid_i && frame_desc_i.burst_id == done_q[c].burst_id) begin
          done_q[c].valid <= 1'b0;
        end
      end

      if (done_i) begin
        done_q[done_replay_i] <= '{
            valid: 1'b1,
            burst_id: done_burst_i,
            cfg_slot: '0,
            fallback: 1'b0
        };
      end

      if (frame_valid_i) begin
        seen_q[frame_desc_i.replay] <= '{
            valid: 1'b1,
            burst_id: frame_desc_i.burst_id,
            cfg_slot: frame_desc_i.slot,
            fallback: frame_desc_i.fallback
        };
      end
    end
  end

  // Credits, one pulse per freed slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= '0;
    end else begin
      credits_q <= credits_q + CreditWidth'(ces_credit_i) + CreditWidth'(drop_release) +
          CreditWidth'(release_i) - CreditWidth'(credits_q != '0);
    end
  end

  assign credit_o = credits_q != '0;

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
  logic [CutWidth:0] pending_count;
  always_comb begin
    pending_count = '0;
    for (int unsigned c = 0; c < NumCuts; c++) begin
      pending_count = pending_count + (CutWidth + 1)'(cut_q[c].pending);
    end
  end

  always_comb begin
    held_credits = (CreditWidth + 1)'(credits_q);
    for (int unsigned s = 0; s < NumSlots; s++) begin
      held_credits = held_credits + (CreditWidth + 1)'(state_q[s] != SlotFree);
    end
  end

  // Every data frame finds a free slot, and the queues never overflow
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      alloc |-> alloc_found && order_ready);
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
      credits_q <= CreditWidth'(NumSlots));
  a_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      32'(order_count) <= NumSlots && 32'(corr_queue_count) <= NumSlots);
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
  a_cut_pending_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      cut_take && !cut_hit && !cut_free_found |-> cut_spare_found);
  a_cut_pending_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || checks_off || $time == 0)
      32'(pending_count) <= MaxPending);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
