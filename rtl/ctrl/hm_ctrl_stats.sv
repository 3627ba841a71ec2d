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
    input  logic                                                      ant_drop_i,
    input  logic                                                      ant_dropped_i,
    input  logic                                                      burst_done_i,
    input  logic          [ HmBurstIdWidth-1:0]                       done_burst_id_i,
    input  logic          [     HmSnrWidth-1:0]                       done_snr_i,
    output logic          [  HmNumCounters-1:0][  HmCounterWidth-1:0] counters_o,
    output logic          [ HmNumLastBurst-1:0][  HmCounterWidth-1:0] last_burst_o
);

  typedef logic [HmCounterWidth-1:0] counter_t;


  counter_t [HmNumCounters-1:0] counters_q;

  // Last burst fields
  logic last_valid_q;
  logic [HmBurstIdWidth-1:0] last_id_q;
  logic [HmSlotWidth-1:0] last_slot_q;
  logic [HmTagWidth-1:0] last_tag_q;
  logic [HmTimeWidth-1:0] last_start_q;
  logic signed [HmCoarseWidth-1:0] last_coarse_q;
  logic signed [HmFreqWidth-1:0] last_freq_q;
  logic [HmSymCountWidth-1:0] last_symbols_q;
  hm_cut_cause_e last_cause_q;
  logic last_fallback_q;
  logic last_ant_drop_q;
  logic last_done_q;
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

  // Last burst, an admission replaces it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_id_q <= '0;
      last_slot_q <= '0;
      last_tag_q <= '0;
      last_start_q <= '0;
      last_coarse_q <= '0;
      last_freq_q <= '0;
      last_symbols_q <= '0;
      last_cause_q <= HmCutNone;
      last_fallback_q <= 1'b0;
      last_ant_drop_q <= 1'b0;
      last_done_q <= 1'b0;
      last_snr_q <= '0;
    end else if (burst_valid_i) begin
      last_valid_q <= 1'b1;
      last_id_q <= burst_i.burst_id;
      last_slot_q <= burst_i.slot;
      last_tag_q <= admit_tag_i;
      last_start_q <= burst_i.start;
      last_coarse_q <= admit_coarse_i;
      last_freq_q <= burst_i.freq;
      last_symbols_q <= admit_symbols_i;
      last_cause_q <= HmCutNone;
      last_fallback_q <= burst_i.fallback;
      // A drop that rose before admission already leaves the antenna out of the burst's frames
      last_ant_drop_q <= ant_dropped_i;
      last_done_q <= 1'b0;
      last_snr_q <= '0;
    end else if (last_valid_q) begin
      if (cut_valid_i && (cut_i.burst_id == last_id_q)) begin
        last_symbols_q <= cut_delivered_i;
        last_cause_q   <= cut_cause_i;
      end
      if (ant_drop_i && !last_done_q) begin
        last_ant_drop_q <= 1'b1;
      end
      if (burst_done_i && (done_burst_id_i == last_id_q)) begin
        last_done_q <= 1'b1;
        last_snr_q  <= done_snr_i;
      end
    end
  end

  assign counters_o = counters_q;

  // Pack the last-burst words
  always_comb begin
    last_burst_o = '0;
    last_burst_o[0][HmBurstIdWidth-1:0] = last_id_q;
    last_burst_o[0][8+:HmSlotWidth] = last_slot_q;
    last_burst_o[0][16+:HmTagWidth] = last_tag_q;
    last_burst_o[0][31] = last_valid_q;
    last_burst_o[1][HmTimeWidth-1:0] = last_start_q;
    last_burst_o[2] = HmCounterWidth'(last_coarse_q);
    last_burst_o[3] = HmCounterWidth'(last_freq_q);
    last_burst_o[4][HmSymCountWidth-1:0] = last_symbols_q;
    last_burst_o[4][18:16] = last_cause_q;
    last_burst_o[4][19] = last_fallback_q;
    last_burst_o[4][20] = last_ant_drop_q;
    last_burst_o[4][21] = last_done_q;
    last_burst_o[4][24+:HmSnrWidth] = last_snr_q;
  end

`ifndef SYNTHESIS
  // Waived because disable iff samples the asynchronous reset at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Counters never wrap back to zero
  for (genvar c = 0; c < HmNumCounters; c++) begin : g_counter_checks
    a_saturate :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (counters_q[c] == '1) && !clear_i |=> counters_q[c] == '1);
  end

  // A cut never names a burst after the last admitted one
  a_cut_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cut_valid_i |-> last_valid_q
      || burst_valid_i);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
