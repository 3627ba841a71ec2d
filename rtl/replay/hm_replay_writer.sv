// Replay store writer

module hm_replay_writer
  import hm_pkg::*;
  import hm_replay_pkg::*;
#(
    parameter  hm_build_t   Build         = HmBuildLarge,
    parameter  type         beat_t        = hm_frame_beat_t,
    parameter  type         desc_t        = hm_desc_t,
    localparam int unsigned AddrWidth     = hm_pkg::hm_clog2(Build.replay_depth),
    localparam int unsigned TableWidth    = hm_pkg::hm_clog2(Build.replay_depth / HmReplayMinFrame),
    localparam int unsigned WordWidth     = 2 * HmSampleWidth,
    localparam int unsigned TimeWordWidth = HmTimeWidth + HmMaxAntennas
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Only the placement fields of an entry are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  hm_replay_entries_t                          entries_i,
    input  logic                                        live_beat_valid_i,
    input  beat_t                                       live_beat_i,
    input  logic                                        live_desc_valid_i,
    input  desc_t                                       live_desc_i,
    input  logic                                        final_valid_i,
    input  desc_t                                       final_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                        store_wen_o,
    output logic               [         AddrWidth-1:0] store_waddr_o,
    output logic               [         WordWidth-1:0] store_wdata_o,
    output logic                                        time_wen_o,
    output logic               [        TableWidth-1:0] time_waddr_o,
    output logic               [     TimeWordWidth-1:0] time_wdata_o,
    output logic                                        freq_wen_o,
    output logic               [        TableWidth-1:0] freq_waddr_o,
    output logic               [       HmFreqWidth-1:0] freq_wdata_o,
    output logic                                        written_valid_o,
    output logic               [HmReplayEntryWidth-1:0] written_entry_o,
    output logic               [    HmBurstIdWidth-1:0] written_burst_o,
    output logic               [   HmFrameIdxWidth-1:0] written_frame_o,
    output logic                                        recorded_valid_o,
    output logic               [HmReplayEntryWidth-1:0] recorded_entry_o,
    output logic               [    HmBurstIdWidth-1:0] recorded_burst_o,
    output logic               [   HmFrameIdxWidth-1:0] recorded_frame_o
);

  localparam int unsigned CountWidth = AddrWidth;
  // Keep only the frame units that reach the store address, which wraps at the depth
  localparam int unsigned UnitsWidth = (HmReplayUnitsWidth < AddrWidth) ? HmReplayUnitsWidth : AddrWidth;

  // Lookup of the live descriptors
  logic live_hit;
  logic [HmReplayEntryWidth-1:0] live_entry;
  logic final_hit;
  logic [HmReplayEntryWidth-1:0] final_entry;

  // Lookup stage
  logic s1_valid_q;
  logic s1_first_q;
  logic s1_last_q;
  logic [WordWidth-1:0] s1_data_q;
  logic s1_hit_q;
  logic [HmReplayEntryWidth-1:0] s1_entry_q;
  logic [HmBurstIdWidth-1:0] s1_burst_q;
  logic [HmFrameIdxWidth-1:0] s1_frame_q;
  // Each stage reads a few fields of the entry
  /* verilator lint_off UNUSEDSIGNAL */
  hm_replay_entry_t s1_record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [HmReplayUnitsWidth-1:0] s1_units;

  // Size stage
  logic s2_valid_q;
  logic s2_first_q;
  logic s2_last_q;
  logic [WordWidth-1:0] s2_data_q;
  logic [CountWidth-1:0] s2_count_q;
  logic s2_hit_q;
  logic [HmReplayEntryWidth-1:0] s2_entry_q;
  logic [HmBurstIdWidth-1:0] s2_burst_q;
  logic [HmFrameIdxWidth-1:0] s2_frame_q;
  logic [UnitsWidth-1:0] s2_units_q;
  // Each stage reads a few fields of the entry
  /* verilator lint_off UNUSEDSIGNAL */
  hm_replay_entry_t s2_record;
  /* verilator lint_on UNUSEDSIGNAL */

  // Frame base stage
  logic s3_valid_q;
  logic s3_last_q;
  logic [WordWidth-1:0] s3_data_q;
  logic [CountWidth-1:0] s3_count_q;
  logic s3_hit_q;
  logic [HmReplayEntryWidth-1:0] s3_entry_q;
  logic [HmBurstIdWidth-1:0] s3_burst_q;
  logic [HmFrameIdxWidth-1:0] s3_frame_q;
  logic [AddrWidth-1:0] s3_base_q;

  // Write stage
  logic store_wen_q;
  logic [AddrWidth-1:0] store_waddr_q;
  logic [WordWidth-1:0] store_wdata_q;
  logic written_valid_q;
  logic [HmReplayEntryWidth-1:0] written_entry_q;
  logic [HmBurstIdWidth-1:0] written_burst_q;
  logic [HmFrameIdxWidth-1:0] written_frame_q;

  // Final descriptors from hm_fft
  logic final_hit_q;
  logic [HmReplayEntryWidth-1:0] final_entry_q;
  logic [HmBurstIdWidth-1:0] final_burst_q;
  logic [HmFrameIdxWidth-1:0] final_frame_q;
  logic [HmFreqWidth-1:0] final_freq_q;
  logic [TimeWordWidth-1:0] final_time_q;
  // Each stage reads a few fields of the entry
  /* verilator lint_off UNUSEDSIGNAL */
  hm_replay_entry_t final_record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic time_wen_q;
  logic [TableWidth-1:0] time_waddr_q;
  logic [TimeWordWidth-1:0] time_wdata_q;
  logic freq_wen_q;
  logic [TableWidth-1:0] freq_waddr_q;
  logic [HmFreqWidth-1:0] freq_wdata_q;
  logic recorded_valid_q;
  logic [HmReplayEntryWidth-1:0] recorded_entry_q;
  logic [HmBurstIdWidth-1:0] recorded_burst_q;
  logic [HmFrameIdxWidth-1:0] recorded_frame_q;

  // Find the entry of a live frame still in its live pass
  always_comb begin
    live_hit = 1'b0;
    live_entry = '0;
    final_hit = 1'b0;
    final_entry = '0;
    for (int unsigned e = 0; e < HmReplayEntries; e++) begin
      if (entries_i[e].state == EntryWriting && entries_i[e].burst_id == live_desc_i.burst_id) begin
        live_hit   = !live_desc_i.replay && live_desc_i.kind != HmFrameClose;
        live_entry = HmReplayEntryWidth'(e);
      end
      if (entries_i[e].state == EntryWriting && entries_i[e].burst_id == final_i.burst_id) begin
        final_hit   = !final_i.replay && final_i.kind != HmFrameClose;
        final_entry = HmReplayEntryWidth'(e);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_first_q <= 1'b0;
      s1_last_q  <= 1'b0;
      s1_hit_q   <= 1'b0;
      s1_entry_q <= '0;
      s1_burst_q <= '0;
      s1_frame_q <= '0;
    end else begin
      s1_valid_q <= live_beat_valid_i;
      s1_first_q <= live_beat_valid_i && live_beat_i.first;
      s1_last_q  <= live_beat_valid_i && live_beat_i.last;
      if (live_desc_valid_i) begin
        s1_hit_q   <= live_hit;
        s1_entry_q <= live_entry;
        s1_burst_q <= live_desc_i.burst_id;
        s1_frame_q <= hm_frame_index(live_desc_i.kind, live_desc_i.symbol);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s1_data_q <= {live_beat_i.re, live_beat_i.im};
  end

  // Multiply the frame index by the antenna count
  assign s1_record = entries_i[s1_entry_q];

  always_comb begin
    s1_units = '0;
    if (s1_record.antennas[0]) begin
      s1_units = s1_units + HmReplayUnitsWidth'(s1_frame_q);
    end
    if (s1_record.antennas[1]) begin
      s1_units = s1_units + (HmReplayUnitsWidth'(s1_frame_q) << 1);
    end
    if (s1_record.antennas[2]) begin
      s1_units = s1_units + (HmReplayUnitsWidth'(s1_frame_q) << 2);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_first_q <= 1'b0;
      s2_last_q  <= 1'b0;
      s2_count_q <= '0;
      s2_hit_q   <= 1'b0;
      s2_entry_q <= '0;
      s2_burst_q <= '0;
      s2_frame_q <= '0;
      s2_units_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_first_q <= s1_first_q;
      s2_last_q  <= s1_last_q;
      if (s1_first_q) begin
        s2_count_q <= '0;
        s2_hit_q   <= s1_hit_q;
        s2_entry_q <= s1_entry_q;
        s2_burst_q <= s1_burst_q;
        s2_frame_q <= s1_frame_q;
        s2_units_q <= UnitsWidth'(s1_units);
      end else if (s1_valid_q) begin
        s2_count_q <= s2_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s2_data_q <= s1_data_q;
  end

  // Place the frame in the entry
  assign s2_record = entries_i[s2_entry_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s3_last_q  <= 1'b0;
      s3_count_q <= '0;
      s3_hit_q   <= 1'b0;
      s3_entry_q <= '0;
      s3_burst_q <= '0;
      s3_frame_q <= '0;
      s3_base_q  <= '0;
    end else begin
      s3_valid_q <= s2_valid_q;
      s3_last_q  <= s2_last_q;
      s3_count_q <= s2_count_q;
      if (s2_first_q) begin
        s3_hit_q   <= s2_hit_q;
        s3_entry_q <= s2_entry_q;
        s3_burst_q <= s2_burst_q;
        s3_frame_q <= s2_frame_q;
        s3_base_q  <= AddrWidth'(s2_record.base) + (AddrWidth'(s2_units_q) << s2_record.fft_log2);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s3_data_q <= s2_data_q;
  end

  // Write the beat and report a finished frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_wen_q     <= 1'b0;
      store_waddr_q   <= '0;
      written_valid_q <= 1'b0;
      written_entry_q <= '0;
      written_burst_q <= '0;
      written_frame_q <= '0;
    end else begin
      store_wen_q     <= s3_valid_q && s3_hit_q;
      store_waddr_q   <= s3_base_q + s3_count_q;
      written_valid_q <= s3_valid_q && s3_last_q && s3_hit_q;
      written_entry_q <= s3_entry_q;
      written_burst_q <= s3_burst_q;
      written_frame_q <= s3_frame_q;
    end
  end

  always_ff @(posedge clk_i) begin
    store_wdata_q <= s3_data_q;
  end

  // Record the time, combining set and frequency word of each live frame
  // The set is final only once the frame's last beat has entered the transform, so both tables
  // are written from hm_fft's report of it.
  assign final_record = entries_i[final_entry_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_hit_q      <= 1'b0;
      final_entry_q    <= '0;
      final_burst_q    <= '0;
      final_frame_q    <= '0;
      final_freq_q     <= '0;
      final_time_q     <= '0;
      time_wen_q       <= 1'b0;
      time_waddr_q     <= '0;
      time_wdata_q     <= '0;
      freq_wen_q       <= 1'b0;
      freq_waddr_q     <= '0;
      freq_wdata_q     <= '0;
      recorded_valid_q <= 1'b0;
      recorded_entry_q <= '0;
      recorded_burst_q <= '0;
      recorded_frame_q <= '0;
    end else begin
      final_hit_q <= final_valid_i && final_hit;
      if (final_valid_i) begin
        final_entry_q <= final_entry;
        final_burst_q <= final_i.burst_id;
        final_frame_q <= hm_frame_index(final_i.kind, final_i.symbol);
        final_freq_q  <= final_i.freq;
        final_time_q  <= {final_i.first_time, final_i.ant_use};
      end
      time_wen_q       <= final_hit_q;
      freq_wen_q       <= final_hit_q;
      recorded_valid_q <= final_hit_q;
      if (final_hit_q) begin
        time_waddr_q     <= TableWidth'(final_record.table_base) + TableWidth'(final_frame_q);
        time_wdata_q     <= final_time_q;
        freq_waddr_q     <= TableWidth'(final_record.table_base) + TableWidth'(final_frame_q);
        freq_wdata_q     <= final_freq_q;
        recorded_entry_q <= final_entry_q;
        recorded_burst_q <= final_burst_q;
        recorded_frame_q <= final_frame_q;
      end
    end
  end

  assign store_wen_o      = store_wen_q;
  assign store_waddr_o    = store_waddr_q;
  assign store_wdata_o    = store_wdata_q;
  assign time_wen_o       = time_wen_q;
  assign time_waddr_o     = time_waddr_q;
  assign time_wdata_o     = time_wdata_q;
  assign freq_wen_o       = freq_wen_q;
  assign freq_waddr_o     = freq_waddr_q;
  assign freq_wdata_o     = freq_wdata_q;
  assign written_valid_o  = written_valid_q;
  assign written_entry_o  = written_entry_q;
  assign written_burst_o  = written_burst_q;
  assign written_frame_o  = written_frame_q;
  assign recorded_valid_o = recorded_valid_q;
  assign recorded_entry_o = recorded_entry_q;
  assign recorded_burst_o = recorded_burst_q;
  assign recorded_frame_o = recorded_frame_q;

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

  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // verilog_format: off
  // The descriptor travels beside the first beat
  a_desc_with_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      live_desc_valid_i == (live_beat_valid_i && live_beat_i.first));
  // Stored live beats come in unbroken frames. The input ring can stop a frame
  // beyond a cut, and then a clock without a beat follows its last one.
  a_beats_unbroken :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      live_beat_valid_i && !live_beat_i.last && (live_beat_i.first ? live_hit : s1_hit_q) |=>
      !(live_beat_valid_i && live_beat_i.first));
  // A stored frame stays inside its entry
  a_frame_in_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      s2_first_q && s2_hit_q |-> s2_frame_q < s2_record.frames);
  a_beats_in_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      s3_valid_q && s3_hit_q |-> 32'(s3_count_q) < 32'(entries_i[s3_entry_q].frame_size));
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
