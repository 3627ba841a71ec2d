// Cut table and abort records

module hm_eq_cuts
  import hm_pkg::*;
#(
    parameter type desc_t = hm_desc_t,
    parameter type cut_t  = hm_cut_t
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic  [   HmSlotWidth-1:0] cut_slot_i,
    // Frames entering the unit
    input  logic                       frame_valid_i,
    // Only the burst, symbol, kind and context of the descriptor are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  desc_t                      frame_desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       frame_discard_o,
    input  logic  [HmBurstIdWidth-1:0] query_burst_i,
    output logic                       query_hit_o,
    output logic                       query_none_o,
    output logic  [ HmSymIdxWidth-1:0] query_last_o,
    // Cuts from hm_ctrl
    input  logic                       cut_valid_i,
    input  cut_t                       cut_i,
    output logic                       cut_take_o,
    output logic                       cut_ignored_o,
    // Records issued and bursts finished
    input  logic                       issued_i,
    input  logic  [HmBurstIdWidth-1:0] issued_burst_i,
    input  logic  [ HmSymIdxWidth-1:0] issued_symbol_i,
    input  logic                       issued_replay_i,
    input  logic                       done_i,
    input  logic  [HmBurstIdWidth-1:0] done_burst_i,
    input  logic                       done_replay_i,
    // Abort record to issue
    input  logic                       abort_take_i,
    output logic                       abort_found_o,
    output logic  [HmBurstIdWidth-1:0] abort_burst_o,
    output logic  [ HmSymIdxWidth-1:0] abort_last_o,
    output logic                       abort_none_o,
    output logic                       abort_fallback_o,
    output logic                       abort_replay_o,
    output logic  [   HmSlotWidth-1:0] abort_cfg_slot_o
);

  // An entry is pending from its cut until its abort record is issued, and
  // only an open burst can have one, so hm_ctrl's limit on open bursts bounds
  // the pending entries. The spare entries keep finished cuts for the frames
  // of their bursts that are still in flight, at most one per credit. An
  // entry is closing from its abort record's issue until its burst is done.
  localparam int unsigned MaxPending = HmMaxOpenBursts;
  localparam int unsigned NumCuts = MaxPending + HmSymbolCredits + HmReplayCredits + 1;
  localparam int unsigned CutWidth = hm_clog2(NumCuts);

  typedef struct packed {
    logic valid;
    logic pending;
    logic closing;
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

  typedef struct packed {
    logic valid;
    logic [HmBurstIdWidth-1:0] burst_id;
  } done_t;

  cut_entry_t cut_q[NumCuts];
  logic [CutWidth-1:0] victim_q;
  seen_t seen_q[2];
  issued_t issued_q[2];
  done_t done_q[2];

  cut_entry_t cut_new;
  logic cut_closed;
  logic cut_hit;
  logic cut_keep;
  logic [CutWidth-1:0] cut_index;
  logic cut_free_found;
  logic [CutWidth-1:0] cut_free_index;
  logic cut_spare_found;
  logic [CutWidth-1:0] cut_spare_index;
  logic [CutWidth-1:0] abort_index;

  // Discard check of one entry
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic cut_drops(input cut_entry_t entry,
                                     input logic [HmBurstIdWidth-1:0] burst,
                                     input logic [HmSymIdxWidth-1:0] symbol);
    return entry.valid && entry.burst_id == burst &&
        (entry.none_valid || symbol > entry.last_valid);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Build the entry of a new cut
  always_comb begin
    cut_new = '{
        valid: 1'b1,
        pending: 1'b1,
        closing: 1'b0,
        satisfied: 1'b0,
        replay: cut_i.replay,
        burst_id: cut_i.burst_id,
        none_valid: cut_i.none_valid,
        last_valid: cut_i.none_valid ? '0 : cut_i.last_valid,
        cfg_slot: cut_slot_i,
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
    if (issued_i && issued_burst_i == cut_i.burst_id && issued_symbol_i >= cut_i.last_valid) begin
      cut_new.satisfied = 1'b1;
    end

    // Carry over the state of a satisfied entry that the cut replaces. A burst issues its records
    // in symbol order, and the last record issued in its context can already belong to another
    // burst, so without this the abort record would wait forever.
    if (cut_hit && cut_q[cut_index].pending && cut_q[cut_index].satisfied) begin
      cut_new.satisfied = 1'b1;
    end
  end

  // Ignore a cut once its burst's abort record has entered the readout or its
  // final record has left. The abort record already names its last valid
  // symbol, so a new entry would close the burst twice.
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
    for (int unsigned c = 0; c < NumCuts; c++) begin
      if (cut_q[c].valid && cut_q[c].closing && cut_q[c].burst_id == cut_i.burst_id) begin
        cut_closed = 1'b1;
      end
    end
    if (abort_take_i && abort_burst_o == cut_i.burst_id) begin
      cut_closed = 1'b1;
    end
  end

  assign cut_take_o = cut_valid_i && !cut_closed;

  // Report a cut that changes nothing that leaves, so that hm_ctrl counts only cuts that close
  // the burst. The report is registered and follows the cut by one clock.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_ignored_o <= 1'b0;
    end else begin
      cut_ignored_o <= cut_valid_i && (cut_closed || cut_keep);
    end
  end

  // Discard a frame beyond a cut in the table or in this cycle
  always_comb begin
    frame_discard_o = cut_take_o && cut_drops(cut_new, frame_desc_i.burst_id, frame_desc_i.symbol);
    for (int unsigned c = 0; c < NumCuts; c++) begin
      if (cut_drops(cut_q[c], frame_desc_i.burst_id, frame_desc_i.symbol)) begin
        frame_discard_o = 1'b1;
      end
    end
  end

  // Look up the cut of a burst for the bank release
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

  // Pick the entry for a new cut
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

  // Keep a pending cut that already keeps fewer symbols
  // A live cut and a replay abort of one stored burst can arrive in either order, and a symbol
  // that one of them removed must never come back, or the abort record would wait for it.
  assign cut_keep = cut_hit && cut_q[cut_index].pending && (cut_q[cut_index].none_valid ||
      (!cut_i.none_valid && cut_q[cut_index].last_valid <= cut_i.last_valid));

  // Replace the oldest finished entry, searching from the victim pointer
  always_comb begin
    cut_spare_found = 1'b0;
    cut_spare_index = victim_q;
    for (int offset = NumCuts - 1; offset >= 0; offset--) begin
      automatic int unsigned index = 32'(victim_q) + 32'(offset);
      if (index >= NumCuts) begin
        index = index - NumCuts;
      end
      if (!cut_q[index].pending && !cut_q[index].closing) begin
        cut_spare_found = 1'b1;
        cut_spare_index = CutWidth'(index);
      end
    end
  end

  // Find a pending abort whose last valid record has been issued
  always_comb begin
    abort_found_o = 1'b0;
    abort_index   = '0;
    for (int c = NumCuts - 1; c >= 0; c--) begin
      if (cut_q[c].valid && cut_q[c].pending && cut_q[c].satisfied) begin
        abort_found_o = 1'b1;
        abort_index   = CutWidth'(c);
      end
    end
  end

  assign abort_burst_o = cut_q[abort_index].burst_id;
  assign abort_last_o = cut_q[abort_index].last_valid;
  assign abort_none_o = cut_q[abort_index].none_valid;
  assign abort_fallback_o = cut_q[abort_index].fallback;
  assign abort_replay_o = cut_q[abort_index].replay;
  assign abort_cfg_slot_o = cut_q[abort_index].cfg_slot;

  // Table, last descriptors seen, last records issued and last bursts finished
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
          if (cut_q[c].burst_id == frame_desc_i.burst_id && !cut_q[c].pending && !cut_q[c].closing) begin
            cut_q[c].valid <= 1'b0;
          end
        end
      end

      // Mark aborts whose last valid record has been issued
      if (issued_i) begin
        for (int unsigned c = 0; c < NumCuts; c++) begin
          if (cut_q[c].valid && cut_q[c].burst_id == issued_burst_i &&
              issued_symbol_i >= cut_q[c].last_valid) begin
            cut_q[c].satisfied <= 1'b1;
          end
        end
        issued_q[issued_replay_i] <= '{
            valid: 1'b1,
            burst_id: issued_burst_i,
            symbol: issued_symbol_i
        };
      end

      if (abort_take_i) begin
        cut_q[abort_index].pending <= 1'b0;
        cut_q[abort_index].closing <= 1'b1;
      end

      if (cut_take_o && !cut_keep) begin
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
        done_q[done_replay_i] <= '{valid: 1'b1, burst_id: done_burst_i};
        for (int unsigned c = 0; c < NumCuts; c++) begin
          if (cut_q[c].burst_id == done_burst_i) begin
            cut_q[c].closing <= 1'b0;
          end
        end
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

`ifndef SYNTHESIS
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  localparam int unsigned NumIds = 2 ** HmBurstIdWidth;

  logic [CutWidth:0] open_count;
  always_comb begin
    open_count = '0;
    for (int unsigned c = 0; c < NumCuts; c++) begin
      open_count = open_count + (CutWidth + 1)'(cut_q[c].pending || cut_q[c].closing);
    end
  end

  // Bursts that issued an abort record or closed since their id was last admitted
  logic [NumIds-1:0] aborted_q;
  logic [NumIds-1:0] closed_q;
  logic [HmBurstIdWidth-1:0] frame_far_id;
  logic [HmBurstIdWidth-1:0] cut_far_id;
  logic [HmBurstIdWidth-1:0] done_far_id;
  assign frame_far_id = frame_desc_i.burst_id ^ HmBurstIdWidth'(NumIds / 2);
  assign cut_far_id   = cut_i.burst_id ^ HmBurstIdWidth'(NumIds / 2);
  assign done_far_id  = done_burst_i ^ HmBurstIdWidth'(NumIds / 2);

  // Forget an id at its live CES1 frame, and also when the id half the range
  // away is in use, because a burst whose CES1 frame was dropped reaches the
  // unit only through its cut.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborted_q <= '0;
      closed_q  <= '0;
    end else begin
      if (frame_valid_i) begin
        aborted_q[frame_far_id] <= 1'b0;
        closed_q[frame_far_id]  <= 1'b0;
      end
      if (frame_valid_i && frame_desc_i.kind == HmFrameCes1 && !frame_desc_i.replay) begin
        aborted_q[frame_desc_i.burst_id] <= 1'b0;
        closed_q[frame_desc_i.burst_id]  <= 1'b0;
      end
      if (cut_valid_i) begin
        aborted_q[cut_far_id] <= 1'b0;
        closed_q[cut_far_id]  <= 1'b0;
      end
      if (done_i) begin
        aborted_q[done_far_id] <= 1'b0;
        closed_q[done_far_id]  <= 1'b0;
        closed_q[done_burst_i] <= 1'b1;
      end
      if (abort_take_i) begin
        aborted_q[abort_burst_o] <= 1'b1;
      end
    end
  end

  // Highest record issued per burst id since the id was last admitted
  logic [NumIds-1:0] issued_seen_q;
  logic [HmSymIdxWidth-1:0] issued_top_q[NumIds];
  logic [HmBurstIdWidth-1:0] issued_far_id;
  assign issued_far_id = issued_burst_i ^ HmBurstIdWidth'(NumIds / 2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_seen_q <= '0;
    end else begin
      if (frame_valid_i) begin
        issued_seen_q[frame_far_id] <= 1'b0;
      end
      if (frame_valid_i && frame_desc_i.kind == HmFrameCes1 && !frame_desc_i.replay) begin
        issued_seen_q[frame_desc_i.burst_id] <= 1'b0;
      end
      if (cut_valid_i) begin
        issued_seen_q[cut_far_id] <= 1'b0;
      end
      if (done_i) begin
        issued_seen_q[done_far_id] <= 1'b0;
      end
      if (issued_i) begin
        issued_seen_q[issued_far_id]  <= 1'b0;
        issued_seen_q[issued_burst_i] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issued_i && (!issued_seen_q[issued_burst_i] ||
                     issued_symbol_i > issued_top_q[issued_burst_i])) begin
      issued_top_q[issued_burst_i] <= issued_symbol_i;
    end
  end

  // Pending entries whose last valid record has been issued
  logic [NumCuts-1:0] cut_owed;
  always_comb begin
    for (int unsigned c = 0; c < NumCuts; c++) begin
      cut_owed[c] = cut_q[c].valid && cut_q[c].pending && !cut_q[c].none_valid &&
          issued_seen_q[cut_q[c].burst_id] && issued_top_q[cut_q[c].burst_id] >= cut_q[c].last_valid;
    end
  end

  // A new cut always finds an entry, and open entries stay within the open bursts
  a_cut_pending_kept :
  assert property (@(posedge clk_i) disable iff (checks_off)
      cut_take_o && !cut_hit && !cut_free_found |-> cut_spare_found);
  a_cut_pending_bound :
  assert property (@(posedge clk_i) disable iff (checks_off) 32'(open_count) <= MaxPending);
  a_abort_pending :
  assert property (@(posedge clk_i) disable iff (checks_off) abort_take_i |-> abort_found_o);

  // At most one abort record and one burst end per burst id and admission
  a_one_abort_per_burst :
  assert property (@(posedge clk_i) disable iff (checks_off) abort_take_i |-> !aborted_q[abort_burst_o]);
  a_one_done_per_burst :
  assert property (@(posedge clk_i) disable iff (checks_off) done_i |-> !closed_q[done_burst_i]);

  // An entry whose last valid record has been issued can issue its abort record
  for (genvar c = 0; c < NumCuts; c++) begin : g_owed
    a_owed_satisfied :
    assert property (@(posedge clk_i) disable iff (checks_off) cut_owed[c] |-> cut_q[c].satisfied);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
