// Replay store region checks

module hm_replay_sva
  import hm_pkg::*;
  import hm_replay_pkg::*;
#(
    parameter int unsigned Depth = 4096,
    localparam int unsigned AddrWidth = hm_clog2(Depth),
    localparam int unsigned TableDepth = Depth / HmReplayMinFrame,
    localparam int unsigned TableWidth = hm_clog2(TableDepth)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input hm_replay_entries_t entries_o
);

  // Circular distance between two bases
  // A store smaller than the largest build uses only the low address bits
  /* verilator lint_off UNUSEDSIGNAL */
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
  /* verilator lint_on UNUSEDSIGNAL */

  // Waived because disable iff samples the asynchronous reset at the clock. The
  // checks skip time 0, where a random initial state can meet a clock edge
  // before the reset is driven.
  /* verilator lint_off SYNCASYNCNET */
  for (genvar e = 0; e < HmReplayEntries; e++) begin : g_entry
    logic held;

    assign held = entries_o[e].state != EntryFree;

    a_region_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0)
        held ##1 entries_o[e].state != EntryFree |-> $stable(
        entries_o[e].base
    ) && $stable(
        entries_o[e].size
    ) && $stable(
        entries_o[e].table_base
    ) && $stable(
        entries_o[e].frames
    ));

    a_region_fits :
    assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0)
        held |-> 32'(entries_o[e].size) <= Depth && 32'(entries_o[e].frames) <= TableDepth);

    for (genvar f = e + 1; f < HmReplayEntries; f++) begin : g_other
      a_regions_apart :
      assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0)
          held && entries_o[f].state != EntryFree |->
          (AddrWidth + 1)'(entries_o[e].size) <= gap(
          entries_o[e].base, entries_o[f].base
      ) && (AddrWidth + 1)'(entries_o[f].size) <= gap(
          entries_o[f].base, entries_o[e].base
      ));

      a_tables_apart :
      assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0)
          held && entries_o[f].state != EntryFree |->
          (TableWidth + 1)'(entries_o[e].frames)
          <= table_gap(
          entries_o[e].table_base, entries_o[f].table_base
      ) && (TableWidth + 1)'(entries_o[f].frames) <= table_gap(
          entries_o[f].table_base, entries_o[e].table_base
      ));
    end
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind hm_replay_alloc hm_replay_sva #(
    .Depth(Depth)
) u_replay_sva (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .entries_o(entries_o)
);
