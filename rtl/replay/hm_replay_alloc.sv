// Replay store allocation

module hm_replay_alloc
  import hm_pkg::*;
  import hm_replay_pkg::*;
#(
    parameter  hm_build_t   Build       = HmBuildLarge,
    parameter  type         burst_t     = hm_burst_t,
    parameter  type         cut_t       = hm_cut_t,
    localparam int unsigned NumAntennas = Build.num_antennas
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  hm_cfg_slots_t                               cfg_slots_i,
    input  logic                                        burst_valid_i,
    // Start time and frequency are not stored
    /* verilator lint_off UNUSEDSIGNAL */
    input  burst_t                                      burst_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                        cut_valid_i,
    input  cut_t                                        cut_i,
    input  logic                                        written_valid_i,
    input  logic               [HmReplayEntryWidth-1:0] written_entry_i,
    input  logic               [   HmFrameIdxWidth-1:0] written_frame_i,
    input  logic                                        recorded_valid_i,
    input  logic               [HmReplayEntryWidth-1:0] recorded_entry_i,
    input  logic               [   HmFrameIdxWidth-1:0] recorded_frame_i,
    input  logic                                        release_i,
    output hm_replay_entries_t                          entries_o,
    output logic               [HmReplayEntryWidth-1:0] head_o,
    output logic               [ HmReplayFreeWidth-1:0] store_free_o,
    output logic                                        replay_pending_o
);

  localparam int unsigned Depth = Build.replay_depth;
  localparam int unsigned AddrWidth = hm_pkg::hm_clog2(Depth);
  localparam int unsigned TableDepth = Depth / HmReplayMinFrame;
  localparam int unsigned TableWidth = hm_pkg::hm_clog2(TableDepth);
  localparam int unsigned CountWidth = HmReplayEntryWidth + 1;
  localparam logic [CountWidth-1:0] CountFull = CountWidth'(HmReplayEntries);
  localparam logic [HmReplaySizeWidth-1:0] DepthSize = HmReplaySizeWidth'(Depth);
  localparam logic [HmMaxAntennas-1:0] BuildAntennas = HmMaxAntennas'((1 << NumAntennas) - 1);

  hm_replay_entries_t entries_q;
  logic [HmReplayEntryWidth-1:0] head_q;
  logic [HmReplayEntryWidth-1:0] tail_q;
  logic [CountWidth-1:0] count_q;
  logic [AddrWidth-1:0] next_base_q;
  logic [TableWidth-1:0] next_table_q;
  logic [HmReplaySizeWidth-1:0] free_q;
  logic [HmReplayFreeWidth-1:0] store_free_q;
  logic pending_q;

  // Admission stage
  // Only the sizing fields of the slot are read
  /* verilator lint_off UNUSEDSIGNAL */
  hm_cfg_t admit_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [HmMaxAntennas-1:0] admit_mask;
  logic [HmAntIdxWidth:0] admit_antennas;
  logic [HmFrameIdxWidth-1:0] admit_frames;
  logic [HmReplayUnitsWidth-1:0] admit_units;
  logic admit_q;
  logic [HmBurstIdWidth-1:0] admit_burst_q;
  logic [HmSlotWidth-1:0] admit_slot_q;
  logic [HmFftLog2Width-1:0] admit_log2_q;
  logic [HmCpWidth-1:0] admit_cp_q;
  logic [HmAntIdxWidth:0] admit_antennas_q;
  logic [HmMaxAntennas-1:0] admit_mask_q;
  logic [HmFrameIdxWidth-1:0] admit_frames_q;
  logic [HmReplayUnitsWidth-1:0] admit_units_q;
  logic [HmReplaySizeWidth-1:0] admit_size;
  logic [HmReplaySizeWidth-1:0] admit_frame_size;

  // Entry updates
  logic [HmReplayEntries-1:0] cut_hit;
  logic [HmFrameIdxWidth-1:0] cut_limit;
  logic [HmReplaySizeWidth-1:0] release_size;
  logic [CountWidth-1:0] count_next;
  logic [HmReplaySizeWidth-1:0] free_next;

  // Size the admitted burst from its slot
  assign admit_cfg = cfg_slots_i[burst_i.slot];
  assign admit_mask = admit_cfg.ant_mask & BuildAntennas;
  assign admit_frames = HmFrameIdxWidth'(admit_cfg.num_symbols) + HmFrameIdxWidth'(2);

  always_comb begin
    admit_antennas = '0;
    for (int unsigned a = 0; a < HmMaxAntennas; a++) begin
      admit_antennas = admit_antennas + (HmAntIdxWidth + 1)'(admit_mask[a]);
    end
  end

  // Multiply by the antenna count (1 to 4) with two shifted terms
  always_comb begin
    admit_units = '0;
    if (admit_antennas[0]) begin
      admit_units = admit_units + HmReplayUnitsWidth'(admit_frames);
    end
    if (admit_antennas[1]) begin
      admit_units = admit_units + (HmReplayUnitsWidth'(admit_frames) << 1);
    end
    if (admit_antennas[2]) begin
      admit_units = admit_units + (HmReplayUnitsWidth'(admit_frames) << 2);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_q          <= 1'b0;
      admit_burst_q    <= '0;
      admit_slot_q     <= '0;
      admit_log2_q     <= '0;
      admit_cp_q       <= '0;
      admit_antennas_q <= '0;
      admit_mask_q     <= '0;
      admit_frames_q   <= '0;
      admit_units_q    <= '0;
    end else begin
      admit_q <= burst_valid_i && !burst_i.emit;
      if (burst_valid_i && !burst_i.emit) begin
        admit_burst_q    <= burst_i.burst_id;
        admit_slot_q     <= burst_i.slot;
        admit_log2_q     <= admit_cfg.fft_log2;
        admit_cp_q       <= admit_cfg.cp_len;
        admit_antennas_q <= admit_antennas;
        admit_mask_q     <= admit_mask;
        admit_frames_q   <= admit_frames;
        admit_units_q    <= admit_units;
      end
    end
  end

  assign admit_size       = HmReplaySizeWidth'(admit_units_q) << admit_log2_q;
  assign admit_frame_size = HmReplaySizeWidth'(admit_antennas_q) << admit_log2_q;

  // Match a live cut against the held entries
  assign cut_limit        = HmFrameIdxWidth'(cut_i.last_valid) + HmFrameIdxWidth'(2);

  always_comb begin
    for (int unsigned e = 0; e < HmReplayEntries; e++) begin
      cut_hit[e] = cut_valid_i && !cut_i.replay && entries_q[e].burst_id == cut_i.burst_id &&
          (entries_q[e].state == EntryWriting || entries_q[e].state == EntryReady);
    end
  end

  // Count entries and free samples
  assign release_size = release_i ? entries_q[head_q].size : '0;

  always_comb begin
    count_next = count_q;
    free_next  = free_q + release_size;
    if (admit_q) begin
      count_next = count_next + 1'b1;
      free_next  = free_next - admit_size;
    end
    if (release_i) begin
      count_next = count_next - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q       <= '0;
      tail_q       <= '0;
      count_q      <= '0;
      next_base_q  <= '0;
      next_table_q <= '0;
      free_q       <= DepthSize;
      store_free_q <= HmReplayFreeWidth'(Depth);
      pending_q    <= 1'b0;
    end else begin
      count_q <= count_next;
      free_q  <= free_next;
      if (count_next == CountFull) begin
        store_free_q <= '0;
      end else begin
        store_free_q <= HmReplayFreeWidth'(free_next);
      end
      if (admit_q) begin
        tail_q       <= tail_q + 1'b1;
        next_base_q  <= next_base_q + AddrWidth'(admit_size);
        next_table_q <= next_table_q + TableWidth'(admit_frames_q);
      end
      if (release_i) begin
        head_q <= head_q + 1'b1;
      end
      pending_q <= 1'b0;
      for (int unsigned e = 0; e < HmReplayEntries; e++) begin
        if (entries_q[e].state == EntryWriting || entries_q[e].state == EntryReady) begin
          pending_q <= 1'b1;
        end
      end
    end
  end

  // Update the entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_q <= '0;
    end else begin
      for (int unsigned e = 0; e < HmReplayEntries; e++) begin
        // Record frames of the live pass
        if (written_valid_i && 32'(written_entry_i) == e && entries_q[e].state == EntryWriting) begin
          entries_q[e].written <= written_frame_i + 1'b1;
        end
        if (recorded_valid_i && 32'(recorded_entry_i) == e &&
            entries_q[e].state == EntryWriting) begin
          entries_q[e].recorded <= recorded_frame_i + 1'b1;
        end

        // End the live pass once frame L and its word are in
        if (entries_q[e].state == EntryWriting && entries_q[e].written > entries_q[e].limit &&
            entries_q[e].recorded > entries_q[e].limit) begin
          entries_q[e].state <= EntryReady;
        end

        // Apply a live cut
        if (cut_hit[e]) begin
          if (cut_i.none_valid) begin
            entries_q[e].state <= EntryDropped;
          end else if (cut_limit < entries_q[e].limit) begin
            entries_q[e].limit <= cut_limit;
          end
        end

        if (release_i && 32'(head_q) == e) begin
          entries_q[e].state <= EntryFree;
        end

        // Take the admitted burst
        if (admit_q && 32'(tail_q) == e) begin
          entries_q[e].state       <= EntryWriting;
          entries_q[e].burst_id    <= admit_burst_q;
          entries_q[e].slot        <= admit_slot_q;
          entries_q[e].fft_log2    <= admit_log2_q;
          entries_q[e].cp_len      <= admit_cp_q;
          entries_q[e].antennas    <= admit_antennas_q;
          entries_q[e].ant_frame   <= admit_mask_q;
          entries_q[e].final_frame <= admit_frames_q - 1'b1;
          entries_q[e].base        <= HmReplayAddrWidth'(next_base_q);
          entries_q[e].size        <= admit_size;
          entries_q[e].frame_size  <= admit_frame_size;
          entries_q[e].table_base  <= HmReplayTableWidth'(next_table_q);
          entries_q[e].frames      <= admit_frames_q;
          entries_q[e].limit       <= admit_frames_q - 1'b1;
          entries_q[e].written     <= '0;
          entries_q[e].recorded    <= '0;
        end
      end
    end
  end

  assign entries_o        = entries_q;
  assign head_o           = head_q;
  assign store_free_o     = store_free_q;
  assign replay_pending_o = pending_q;

`ifndef SYNTHESIS
  // Enable the checks from the first edge after reset. The flag is set up by
  // its declaration because the first evaluation samples the power-up state.
  /* verilator lint_off PROCASSINIT */
  logic checks_on_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_on_q <= 1'b0;
    end else begin
      checks_on_q <= 1'b1;
    end
  end

  // Count the held entries and their samples
  logic [CountWidth-1:0] held_count;
  logic [HmReplaySizeWidth+1:0] held_size;
  logic [HmReplaySizeWidth+8:0] admit_need;

  always_comb begin
    held_count = '0;
    held_size  = '0;
    for (int unsigned e = 0; e < HmReplayEntries; e++) begin
      if (entries_q[e].state != EntryFree) begin
        held_count = held_count + 1'b1;
        held_size  = held_size + (HmReplaySizeWidth + 2)'(entries_q[e].size);
      end
    end
  end

  assign admit_need = (HmReplaySizeWidth + 9)'(admit_units) << admit_cfg.fft_log2;

  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // verilog_format: off
  // A stored burst fits the free store and a free entry
  a_admit_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      burst_valid_i && !burst_i.emit |-> store_free_q != '0 &&
      admit_need <= (HmReplaySizeWidth + 9)'(store_free_q));
  // Admissions are at least 3 clocks apart, so each one sees the last one's size
  a_admit_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      burst_valid_i && !burst_i.emit |=> !(burst_valid_i && !burst_i.emit) ##1
      !(burst_valid_i && !burst_i.emit));
  // Releases only take held entries
  a_release_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      release_i |-> count_q != '0 && entries_q[head_q].state != EntryFree);
  a_release_not_writing :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      release_i |-> entries_q[head_q].state != EntryWriting);
  // The free space and the entry count agree with the entries
  a_count_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      held_count == count_q);
  a_free_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      32'(held_size) + 32'(free_q) == Depth);
  a_free_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      32'(store_free_o) <= Depth);
  // Live frames of an entry arrive in order
  a_written_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      written_valid_i && entries_q[written_entry_i].state == EntryWriting |->
      written_frame_i >= entries_q[written_entry_i].written);
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
