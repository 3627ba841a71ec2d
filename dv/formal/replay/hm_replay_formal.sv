// Replay store region harness

module hm_replay_formal
  import hm_pkg::*;
  import hm_replay_pkg::*;
#(
    localparam hm_build_t Build = '{
        num_antennas: 2,
        fft_max_log2: 9,
        replay_depth: 1024,
        ring_depth: 1024
    },
    localparam int unsigned Depth = Build.replay_depth,
    localparam int unsigned AddrWidth = hm_clog2(Depth),
    localparam int unsigned TableDepth = Depth / HmReplayMinFrame,
    localparam int unsigned TableWidth = hm_clog2(TableDepth),
    localparam int unsigned NeedWidth = 32
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input hm_cfg_slots_t                          cfg_slots_i,
    input logic                                   burst_valid_i,
    input hm_burst_t                              burst_i,
    input logic                                   cut_valid_i,
    input hm_cut_t                                cut_i,
    input logic                                   written_valid_i,
    input logic          [HmReplayEntryWidth-1:0] written_entry_i,
    input logic          [   HmFrameIdxWidth-1:0] written_frame_i,
    input logic                                   recorded_valid_i,
    input logic          [HmReplayEntryWidth-1:0] recorded_entry_i,
    input logic          [   HmFrameIdxWidth-1:0] recorded_frame_i,
    input logic                                   release_i
);

  hm_replay_entries_t entries;
  logic [HmReplayEntryWidth-1:0] head;
  logic [HmReplayFreeWidth-1:0] store_free;

  hm_replay_alloc #(
      .Build(Build)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_slots_i     (cfg_slots_i),
      .burst_valid_i   (burst_valid_i),
      .burst_i         (burst_i),
      .cut_valid_i     (cut_valid_i),
      .cut_i           (cut_i),
      .written_valid_i (written_valid_i),
      .written_entry_i (written_entry_i),
      .written_frame_i (written_frame_i),
      .recorded_valid_i(recorded_valid_i),
      .recorded_entry_i(recorded_entry_i),
      .recorded_frame_i(recorded_frame_i),
      .release_i       (release_i),
      .entries_o       (entries),
      .head_o          (head),
      .store_free_o    (store_free),
      .replay_pending_o()
  );

  // Reset in the first cycle only. The flag starts from its declared value, which the solver
  // takes as the initial state.
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // Size a stored burst as the sequencer does
  hm_cfg_t admit_cfg;
  logic [NeedWidth-1:0] antennas;
  logic [NeedWidth-1:0] need;
  logic store;

  assign admit_cfg = cfg_slots_i[burst_i.slot];
  assign store = burst_valid_i && !burst_i.emit;

  always_comb begin
    antennas = '0;
    for (int a = 0; a < Build.num_antennas; a++) begin
      antennas = antennas + NeedWidth'(admit_cfg.ant_mask[a]);
    end
  end

  assign need = (antennas * (NeedWidth'(admit_cfg.num_symbols) + 2)) << admit_cfg.fft_log2;

  // Store only a legal set that fits, at most once in three clocks
  logic [1:0] recent_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      recent_q <= '0;
    end else begin
      recent_q <= {recent_q[0], store};
    end
  end

  always_comb begin
    if (rst_ni && store) begin
      assume (recent_q == '0);
      assume (antennas != '0);
      assume (admit_cfg.fft_log2 >= HmFftLog2Width'(HmMinFftLog2)
          && admit_cfg.fft_log2 <= HmFftLog2Width'(Build.fft_max_log2));
      assume (store_free != '0 && need <= NeedWidth'(store_free));
    end
  end

  // Release only the head once its live pass has ended
  always_comb begin
    if (rst_ni && release_i) begin
      assume (entries[head].state == EntryReady || entries[head].state == EntryDropped);
    end
  end

  // Circular distance between two bases
  function automatic logic [AddrWidth:0] gap(input logic [HmReplayAddrWidth-1:0] from,
                                             input logic [HmReplayAddrWidth-1:0] to);
    logic [AddrWidth-1:0] difference;
    difference = AddrWidth'(to) - AddrWidth'(from);
    return (AddrWidth + 1)'(difference);
  endfunction

  function automatic logic [TableWidth:0] table_gap(input logic [HmReplayTableWidth-1:0] from,
                                                    input logic [HmReplayTableWidth-1:0] to);
    logic [TableWidth-1:0] difference;
    difference = TableWidth'(to) - TableWidth'(from);
    return (TableWidth + 1)'(difference);
  endfunction

  // Remember the previous entries
  logic checking_q;
  hm_replay_entries_t entries_q;

  always_ff @(posedge clk_i) begin
    checking_q <= rst_ni;
    entries_q  <= entries;
  end

  for (genvar e = 0; e < HmReplayEntries; e++) begin : g_entry
    logic held;
    logic held_before;

    assign held = entries[e].state != EntryFree;
    assign held_before = entries_q[e].state != EntryFree;

    // Keep a held region in place
    a_region_stable :
    assert property (@(posedge clk_i) !checking_q || !rst_ni || !held_before || !held
        || (entries[e].base == entries_q[e].base && entries[e].size == entries_q[e].size
        && entries[e].table_base == entries_q[e].table_base
        && entries[e].frames == entries_q[e].frames));

    // Fit a region inside the store
    a_region_fits :
    assert property (@(posedge clk_i) !rst_ni || !held
        || (32'(entries[e].size) <= Depth && 32'(entries[e].frames) <= TableDepth));

    for (genvar f = e + 1; f < HmReplayEntries; f++) begin : g_other
      logic held_other;

      assign held_other = entries[f].state != EntryFree;

      // Never overlap two held regions
      a_regions_apart :
      assert property (@(posedge clk_i) !rst_ni || !held || !held_other
          || ((AddrWidth + 1)'(entries[e].size) <= gap(
          entries[e].base, entries[f].base
      ) && (AddrWidth + 1)'(entries[f].size) <= gap(
          entries[f].base, entries[e].base
      )));

      a_tables_apart :
      assert property (@(posedge clk_i) !rst_ni || !held || !held_other
          || ((TableWidth + 1)'(entries[e].frames)
          <= table_gap(
          entries[e].table_base, entries[f].table_base
      ) && (TableWidth + 1)'(entries[f].frames) <= table_gap(
          entries[f].table_base, entries[e].table_base
      )));
    end
  end

  // Ring bookkeeping the region checks rest on
  localparam int unsigned Entries = HmReplayEntries;
  localparam int unsigned SumWidth = 24;

  logic [HmReplayEntryWidth-1:0] tail;
  logic [HmReplayEntryWidth:0] count;
  logic [SumWidth-1:0] held_size;
  logic [SumWidth-1:0] held_frames;
  logic [HmReplayEntryWidth-1:0] last;

  assign tail  = u_dut.tail_q;
  assign count = u_dut.count_q;
  assign last  = tail - 1'b1;

  always_comb begin
    held_size   = '0;
    held_frames = '0;
    for (int e = 0; e < Entries; e++) begin
      if (entries[e].state != EntryFree) begin
        held_size   = held_size + SumWidth'(entries[e].size);
        held_frames = held_frames + SumWidth'(entries[e].frames);
      end
    end
  end

  a_count_range :
  assert property (@(posedge clk_i) !rst_ni || 32'(count) <= Entries);

  a_tail :
  assert property (@(posedge clk_i) !rst_ni || tail == head + HmReplayEntryWidth'(count));

  a_free_total :
  assert property (@(posedge clk_i) !rst_ni
      || held_size + SumWidth'(u_dut.free_q) == SumWidth'(Depth));

  a_table_total :
  assert property (@(posedge clk_i) !rst_ni || (held_frames << HmMinFftLog2) <= held_size);

  a_store_free :
  assert property (@(posedge clk_i) !rst_ni
      || store_free == (32'(count) == Entries ? '0 : HmReplayFreeWidth'(u_dut.free_q)));

  a_next_base :
  assert property (@(posedge clk_i) !rst_ni || count == '0
      || (u_dut.next_base_q == AddrWidth'(entries[last].base) + AddrWidth'(entries[last].size)
      && u_dut.next_table_q
      == TableWidth'(entries[last].table_base) + TableWidth'(entries[last].frames)));

  a_admit_fits :
  assert property (@(posedge clk_i) !rst_ni || !u_dut.admit_q
      || (32'(count) < Entries
      && (SumWidth'(u_dut.admit_units_q) << u_dut.admit_log2_q) <= SumWidth'(u_dut.free_q)
      && u_dut.admit_log2_q <= HmFftLog2Width'(Build.fft_max_log2)
      && u_dut.admit_log2_q >= HmFftLog2Width'(HmMinFftLog2) && u_dut.admit_antennas_q != '0
      && ((u_dut.admit_antennas_q == 3'd1
      && SumWidth'(u_dut.admit_units_q) == SumWidth'(u_dut.admit_frames_q))
      || (u_dut.admit_antennas_q == 3'd2
      && SumWidth'(u_dut.admit_units_q) == SumWidth'(u_dut.admit_frames_q) << 1))
      && u_dut.admit_frames_q >= HmFrameIdxWidth'(2)));

  a_admit_spacing :
  assert property (@(posedge clk_i) !rst_ni || !u_dut.admit_q || recent_q == 2'b01);

  for (genvar e = 0; e < Entries; e++) begin : g_ring
    logic [HmReplayEntryWidth-1:0] offset;
    logic [SumWidth-1:0] start;
    logic [SumWidth-1:0] table_start;

    assign offset = HmReplayEntryWidth'(e) - head;

    // Place each held region by the sizes ahead of it in the ring
    always_comb begin
      start = '0;
      table_start = '0;
      for (int k = 0; k < Entries; k++) begin
        if (HmReplayEntryWidth'(HmReplayEntryWidth'(k) - head) < offset
            && entries[k].state != EntryFree) begin
          start = start + SumWidth'(entries[k].size);
          table_start = table_start + SumWidth'(entries[k].frames);
        end
      end
    end

    a_start :
    assert property (@(posedge clk_i) !rst_ni || entries[e].state == EntryFree || (SumWidth'(gap(
        entries[head].base, entries[e].base
    )) == (start % SumWidth'(Depth)) && SumWidth'(table_gap(
        entries[head].table_base, entries[e].table_base
    )) == (table_start % SumWidth'(TableDepth)) && start + SumWidth'(entries[e].size) <=
        SumWidth'(Depth) && table_start + SumWidth'(entries[e].frames) <= SumWidth'(TableDepth)));

    a_held_span :
    assert property (@(posedge clk_i) !rst_ni
        || ((entries[e].state != EntryFree) == ((HmReplayEntryWidth + 1)'(offset) < count)));

    a_entry_shape :
    assert property (@(posedge clk_i) !rst_ni || entries[e].state == EntryFree
        || (entries[e].fft_log2 >= HmFftLog2Width'(HmMinFftLog2) && entries[e].antennas != '0
        && entries[e].frames >= HmFrameIdxWidth'(2)
        && (SumWidth'(entries[e].frames) << HmMinFftLog2) <= SumWidth'(entries[e].size)
        && entries[e].base < HmReplayAddrWidth'(Depth)
        && entries[e].table_base < HmReplayTableWidth'(TableDepth)));

    // Pack each held region against the next one in the ring
    a_packed :
    assert property (@(posedge clk_i) !rst_ni
        || !((HmReplayEntryWidth + 1)'(offset) + 1'b1 < count)
        || (AddrWidth'(entries[(e+1)%Entries].base)
        == AddrWidth'(entries[e].base) + AddrWidth'(entries[e].size)
        && TableWidth'(entries[(e+1)%Entries].table_base)
        == TableWidth'(entries[e].table_base) + TableWidth'(entries[e].frames)));
  end

endmodule
