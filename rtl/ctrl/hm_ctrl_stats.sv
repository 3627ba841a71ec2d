// Counters and last-burst statistics

module hm_ctrl_stats
  import hm_pkg::*;
  import hm_ctrl_pkg::*;
#(
    parameter type burst_t = hm_burst_t,
    parameter type cut_t   = hm_cut_t
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  logic                                                      clear_i,
    input  logic          [  HmNumCounters-1:0][HmIncrementWidth-1:0] increments_i,
    input  logic                                                      burst_valid_i,
    // Only some fields of the burst and cut structs are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  burst_t                                                    burst_i,
    input  logic signed   [  HmCoarseWidth-1:0]                       admit_coarse_i,
    input  logic          [     HmTagWidth-1:0]                       admit_tag_i,
    input  logic          [HmSymCountWidth-1:0]                       admit_symbols_i,
    input  logic                                                      cut_valid_i,
    input  cut_t                                                      cut_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hm_cut_cause_e                                             cut_cause_i,
    input  logic          [HmSymCountWidth-1:0]                       cut_delivered_i,
    input  logic                                                      cut_ignored_i,
    input  logic                                                      ant_drop_i,
    input  logic                                                      ant_dropped_i,
    input  logic                                                      burst_done_i,
    input  logic          [ HmBurstIdWidth-1:0]                       done_burst_id_i,
    input  logic          [     HmSnrWidth-1:0]                       done_snr_i,
    output logic          [  HmNumCounters-1:0][  HmCounterWidth-1:0] counters_o,
    output logic          [ HmNumLastBurst-1:0][  HmCounterWidth-1:0] last_burst_o
);

  localparam int unsigned NumEntries = HmMaxOpenBursts;
  localparam int unsigned EntryWidth = $clog2(NumEntries);

  typedef logic [HmCounterWidth-1:0] counter_t;

  // Statistics of one open burst
  typedef struct packed {
    logic valid;
    logic [HmBurstIdWidth-1:0] burst_id;
    logic [HmSlotWidth-1:0] slot;
    logic [HmTagWidth-1:0] tag;
    logic [HmTimeWidth-1:0] start;
    logic signed [HmCoarseWidth-1:0] coarse;
    logic signed [HmFreqWidth-1:0] freq;
    logic [HmSymCountWidth-1:0] symbols;
    hm_cut_cause_e cause;
    logic fallback;
    logic ant_drop;
  } entry_t;

  counter_t [HmNumCounters-1:0] counters_q;
  entry_t [NumEntries-1:0] entries_q;

  // Last closed burst
  entry_t last_q;
  logic [HmSnrWidth-1:0] last_snr_q;

  // Saturating counters. A clear and an event in one clock leave the event's increment.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counters_q <= '0;
    end else begin
      for (int c = 0; c < HmNumCounters; c++) begin
        automatic
        logic [HmCounterWidth:0]
        sum = (HmCounterWidth + 1)'(clear_i ? '0 : counters_q[c])
            + (HmCounterWidth + 1)'(increments_i[c]);
        counters_q[c] <= sum[HmCounterWidth] ? '1 : sum[HmCounterWidth-1:0];
      end
    end
  end

  // Find a free entry and the entries that a cut or a close names
  logic free_found;
  logic [EntryWidth-1:0] free_index;
  logic done_found;
  logic [EntryWidth-1:0] done_index;
  logic [NumEntries-1:0] cut_hit;
  logic [NumEntries-1:0] done_hit;

  always_comb begin
    free_found = 1'b0;
    free_index = '0;
    done_found = 1'b0;
    done_index = '0;
    for (int e = NumEntries - 1; e >= 0; e--) begin
      cut_hit[e] = cut_valid_i && entries_q[e].valid && (entries_q[e].burst_id == cut_i.burst_id);
      done_hit[e] = burst_done_i && entries_q[e].valid
          && (entries_q[e].burst_id == done_burst_id_i);
      if (!entries_q[e].valid) begin
        free_found = 1'b1;
        free_index = EntryWidth'(e);
      end
      if (done_hit[e]) begin
        done_found = 1'b1;
        done_index = EntryWidth'(e);
      end
    end
  end

  // Open an entry at admission, update it by cuts and drops, free it at the close
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_q <= '0;
    end else begin
      for (int e = 0; e < NumEntries; e++) begin
        if (burst_valid_i && free_found && (free_index == EntryWidth'(e))) begin
          entries_q[e].valid <= 1'b1;
          entries_q[e].burst_id <= burst_i.burst_id;
          entries_q[e].slot <= burst_i.slot;
          entries_q[e].tag <= admit_tag_i;
          entries_q[e].start <= burst_i.start;
          entries_q[e].coarse <= admit_coarse_i;
          entries_q[e].freq <= burst_i.freq;
          entries_q[e].symbols <= admit_symbols_i;
          entries_q[e].cause <= HmCutNone;
          entries_q[e].fallback <= burst_i.fallback;
          // A drop that rose before admission already leaves the antenna out of the burst's frames
          entries_q[e].ant_drop <= ant_dropped_i;
        end else begin
          if (cut_hit[e]) begin
            entries_q[e].symbols <= cut_delivered_i;
            entries_q[e].cause   <= cut_cause_i;
          end
          if (ant_drop_i) begin
            entries_q[e].ant_drop <= 1'b1;
          end
          if (done_hit[e]) begin
            entries_q[e].valid <= 1'b0;
          end
        end
      end
    end
  end

  // Copy the closing burst into the last-burst registers
  entry_t closing;

  always_comb begin
    closing = entries_q[done_index];
    closing.ant_drop = entries_q[done_index].ant_drop || ant_drop_i;
    if (cut_hit[done_index]) begin
      closing.symbols = cut_delivered_i;
      closing.cause   = cut_cause_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
      last_snr_q <= '0;
    end else if (done_found) begin
      last_q <= closing;
      last_snr_q <= done_snr_i;
    end
  end

  assign counters_o = counters_q;

  // Pack the last-burst words
  always_comb begin
    last_burst_o = '0;
    last_burst_o[0][HmBurstIdWidth-1:0] = last_q.burst_id;
    last_burst_o[0][8+:HmSlotWidth] = last_q.slot;
    last_burst_o[0][16+:HmTagWidth] = last_q.tag;
    last_burst_o[0][31] = last_q.valid;
    last_burst_o[1][HmTimeWidth-1:0] = last_q.start;
    last_burst_o[2] = HmCounterWidth'(last_q.coarse);
    last_burst_o[3] = HmCounterWidth'(last_q.freq);
    last_burst_o[4][HmSymCountWidth-1:0] = last_q.symbols;
    last_burst_o[4][18:16] = last_q.cause;
    last_burst_o[4][19] = last_q.fallback;
    last_burst_o[4][20] = last_q.ant_drop;
    last_burst_o[4][21] = last_q.valid;
    last_burst_o[4][24+:HmSnrWidth] = last_snr_q;
  end

`ifndef SYNTHESIS
  // Waived because disable iff samples the asynchronous reset at the clock. The
  // checks also skip time 0, where a random initial state can meet a clock edge
  // before the reset is driven.
  /* verilator lint_off SYNCASYNCNET */
  // Counters never wrap back to zero
  for (genvar c = 0; c < HmNumCounters; c++) begin : g_counter_checks
    a_saturate :
    assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0)
        (counters_q[c] == '1) && !clear_i |=> counters_q[c] == '1);
  end

  // Every admission finds a free entry under a new id, and every cut and close names an open burst
  a_entry_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0) burst_valid_i |-> free_found);

  for (genvar e = 0; e < NumEntries; e++) begin : g_entry_checks
    a_id_unique :
    assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0)
        burst_valid_i && entries_q[e].valid |-> entries_q[e].burst_id != burst_i.burst_id);
  end

  a_cut_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0) cut_valid_i |-> cut_hit != '0);

  // A cut that hm_eq ignores comes after a counted cut of its burst, or after the burst closed
  for (genvar e = 0; e < NumEntries; e++) begin : g_ignored_checks
    a_ignored_after_counted :
    assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0)
        cut_ignored_i && entries_q[e].valid && (entries_q[e].burst_id == cut_i.burst_id)
        |-> entries_q[e].cause != HmCutNone);
  end

  a_done_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0) burst_done_i |-> done_found);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
