// Configuration validator

module hm_ctrl_validate
  import hm_pkg::*;
  import hm_ctrl_pkg::*;
#(
    parameter hm_build_t Build = HmBuildLarge,
    parameter type cfg_t = hm_cfg_t
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       start_i,
    input  cfg_t       cfg_i,
    output logic       done_o,
    output hm_reason_e reason_o
);

  localparam int unsigned SizeWidth = 16;
  localparam int unsigned PilotWidth = HmBinWidth + 1;
  localparam int unsigned ActWidth = 3;
  localparam int unsigned FactorWidth = HmSymCountWidth + 2;
  localparam int unsigned SlotProdWidth = SizeWidth + HmPeriodWidth + 2;
  localparam int unsigned WideWidth = 40;
  localparam int unsigned Stages = 5;
  localparam int unsigned PlateauWidth = HmPlateauFractionWidth + SizeWidth + 1;
  localparam logic [HmMaxAntennas-1:0] BuildMask = HmMaxAntennas'((1 << Build.num_antennas) - 1);
  localparam logic signed [PilotWidth-1:0] PilotHigh = {1'b0, {(PilotWidth - 1) {1'b1}}};
  localparam logic signed [PilotWidth-1:0] PilotLow = {1'b1, {(PilotWidth - 1) {1'b0}}};

  typedef logic signed [PilotWidth-1:0] pilot_t;
  typedef logic [HmNumRules:1] rules_t;

  // Pipeline valid
  logic [Stages-1:0] valid_q;

  // Stage 1, the set under test. The tag is never checked.
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_t cfg_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage 2, derived values
  rules_t bad2_q;
  logic [ActWidth-1:0] active2_q;
  logic [HmHalfWidthWidth-1:0] half2_q;
  logic [HmMaxPilotPairs-1:0] use2_q;
  pilot_t [HmMaxPilotPairs-1:0] pilot2_q;
  logic [HmFftLog2Width-1:0] log2_2_q;
  logic block2_q;
  logic [FactorWidth-1:0] factor2_q;
  logic [SizeWidth-1:0] symbol2_q;
  logic [HmPeriodWidth-1:0] period2_q;

  // Stage 3, pilot geometry
  rules_t bad3_q;
  logic [ActWidth-1:0] active3_q;
  logic [HmHalfWidthWidth-1:0] half3_q;
  logic [HmFftLog2Width-1:0] log2_3_q;
  logic block3_q;
  pilot_t [3:0] group_min3_q;
  pilot_t [3:0] group_max3_q;

  // Stage 4, span and replay products
  rules_t bad4_q;
  logic [HmFftLog2Width-1:0] log2_4_q;
  logic [ActWidth-1:0] active4_q;
  logic block4_q;
  logic span_bad4_q;

  // Stage 5, result
  rules_t bad5_q;

  // Stage 1 combinational values
  logic [SizeWidth-1:0] size;
  logic [SizeWidth-1:0] half_max;
  logic [ActWidth-1:0] active;
  logic [HmPilotCountWidth-1:0] pairs;
  rules_t bad1;
  logic [HmMaxPilotPairs-1:0] in_band;
  hm_plateau_room_t plateau_entry;
  logic [PlateauWidth-1:0] plateau_need;
  logic [PlateauWidth-1:0] plateau_room;

  // Stage 2 and 3 combinational values
  logic overlap;
  pilot_t [3:0] group_min;
  pilot_t [3:0] group_max;
  pilot_t span_min;
  pilot_t span_max;
  logic signed [PilotWidth+1:0] span;

  // Replay products from the multipliers
  logic signed [FactorWidth+ActWidth+1:0] fit_product;
  logic signed [SlotProdWidth-1:0] slot_product;
  logic [WideWidth-1:0] fit_need;
  logic [WideWidth-1:0] slot_need;
  logic [WideWidth-1:0] slot_have;

  // Count active antennas
  always_comb begin
    active = '0;
    for (int a = 0; a < HmMaxAntennas; a++) begin
      active = active + ActWidth'(cfg_q.ant_mask[a]);
    end
  end

  assign size = SizeWidth'(1) << cfg_q.fft_log2;
  assign half_max = ((size << 3) - size) >> 4;
  assign pairs = cfg_q.pilot_pairs;

  // Bound the plateau by the room left at the set's threshold
  // Both sides are scaled by 1024, so the table fraction times N is a shift by fft_log2.
  assign plateau_entry = hm_plateau_room(
      cfg_q.det_threshold[HmThresholdWidth-1-:HmPlateauBinWidth]
  );
  assign plateau_need = PlateauWidth'(cfg_q.det_plateau) << (HmPlateauFractionWidth + 2);
  assign plateau_room = (PlateauWidth'(plateau_entry.fraction) << cfg_q.fft_log2) +
      (PlateauWidth'(HmPlateauMargin) << HmPlateauFractionWidth);

  // Check the scalar rules
  always_comb begin
    bad1 = '0;
    bad1[HmReasonFftSize] = (cfg_q.fft_log2 < HmFftLog2Width'(HmMinFftLog2))
        || (cfg_q.fft_log2 > HmFftLog2Width'(Build.fft_max_log2));
    bad1[HmReasonPrefix] = (SizeWidth'(cfg_q.cp_len) < (size >> 4))
        || (SizeWidth'(cfg_q.cp_len) > (size >> 2));
    bad1[HmReasonPeriod] = cfg_q.sample_period < HmPeriodWidth'(4);
    bad1[HmReasonAntMask] = (cfg_q.ant_mask == '0) || ((cfg_q.ant_mask & ~BuildMask) != '0);
    bad1[HmReasonFftSlots] = HmPeriodWidth'(active) > cfg_q.sample_period;
    bad1[HmReasonOccHalf] = (cfg_q.occ_half < (HmHalfWidthWidth'(pairs) << 1))
        || (SizeWidth'(cfg_q.occ_half) + SizeWidth'(1) > half_max);
    bad1[HmReasonPilotCount] = (pairs == '0) || (pairs > HmPilotCountWidth'(HmMaxPilotPairs));
    bad1[HmReasonModulation] = cfg_q.modulation > HmModQam256;
    bad1[HmReasonSymbols] = cfg_q.num_symbols == '0;
    bad1[HmReasonTrackPeriod] = (cfg_q.track_period < HmTrackPeriodWidth'(2))
        || (cfg_q.track_period > HmTrackPeriodWidth'(8));
    bad1[HmReasonSmoothSpan] = !cfg_q.smooth_span[0];
    bad1[HmReasonAcqWindow] = (cfg_q.acq_window < HmWindowWidth'(8))
        || (cfg_q.acq_window > HmWindowWidth'(16)) || (cfg_q.acq_window[1:0] != 2'b00);
    bad1[HmReasonPlateau] = !plateau_entry.reached || (plateau_need > plateau_room);
    bad1[HmReasonNarrowBand] = cfg_q.occ_half < HmHalfWidthWidth'(HmMinOccHalf);
  end

  // Check each pilot against the occupied band
  always_comb begin
    for (int i = 0; i < HmMaxPilotPairs; i++) begin
      automatic pilot_t bin = pilot_t'(signed'(cfg_q.pilot_bin[i]));
      automatic pilot_t half = pilot_t'(cfg_q.occ_half);
      in_band[i] = (bin >= -half) && (bin + pilot_t'(1) <= half) && (bin != pilot_t'(0))
          && (bin != pilot_t'(-1));
    end
  end

  // Stage 1, register the set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], start_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      cfg_q <= cfg_i;
    end
  end

  // Stage 2, scalar rules and pilot band check
  always_ff @(posedge clk_i) begin
    bad2_q <= bad1;
    active2_q <= active;
    half2_q <= cfg_q.occ_half;
    log2_2_q <= cfg_q.fft_log2;
    block2_q <= cfg_q.block_mode;
    factor2_q <= FactorWidth'(cfg_q.num_symbols) + FactorWidth'(2);
    symbol2_q <= size + SizeWidth'(cfg_q.cp_len);
    period2_q <= cfg_q.sample_period;
    for (int i = 0; i < HmMaxPilotPairs; i++) begin
      use2_q[i]   <= HmPilotCountWidth'(i) < pairs;
      pilot2_q[i] <= pilot_t'(signed'(cfg_q.pilot_bin[i]));
    end
    bad2_q[HmReasonPilotRange] <= |(~in_band & use_mask(pairs));
  end

  // Find overlapping pairs among the pilots in use
  always_comb begin
    overlap = 1'b0;
    for (int i = 0; i < HmMaxPilotPairs; i++) begin
      for (int j = i + 1; j < HmMaxPilotPairs; j++) begin
        automatic
        logic signed [PilotWidth:0]
        gap = (PilotWidth + 1)'(pilot2_q[i]) - (PilotWidth + 1)'(pilot2_q[j]);
        if (use2_q[i] && use2_q[j] && (gap > -2) && (gap < 2)) begin
          overlap = 1'b1;
        end
      end
    end
  end

  // Reduce the pilots in groups of four
  always_comb begin
    for (int g = 0; g < 4; g++) begin
      group_min[g] = PilotHigh;
      group_max[g] = PilotLow;
      for (int i = 4 * g; i < 4 * g + 4; i++) begin
        if (use2_q[i] && (pilot2_q[i] < group_min[g])) begin
          group_min[g] = pilot2_q[i];
        end
        if (use2_q[i] && (pilot2_q[i] > group_max[g])) begin
          group_max[g] = pilot2_q[i];
        end
      end
    end
  end

  // Stage 3, pilot overlap and group extremes
  always_ff @(posedge clk_i) begin
    bad3_q <= bad2_q;
    bad3_q[HmReasonPilotOverlap] <= overlap;
    active3_q <= active2_q;
    half3_q <= half2_q;
    log2_3_q <= log2_2_q;
    block3_q <= block2_q;
    group_min3_q <= group_min;
    group_max3_q <= group_max;
  end

  // Multiply the replay factors, two clocks from stage 2
  hm_mult #(
      .AWidth(FactorWidth + 1),
      .BWidth(ActWidth + 1)
  ) u_fit_mult (
      .clk_i(clk_i),
      .a_i  ({1'b0, factor2_q}),
      .b_i  ({1'b0, active2_q}),
      .p_o  (fit_product)
  );

  hm_mult #(
      .AWidth(SizeWidth + 1),
      .BWidth(HmPeriodWidth + 1)
  ) u_slot_mult (
      .clk_i(clk_i),
      .a_i  ({1'b0, symbol2_q}),
      .b_i  ({1'b0, period2_q}),
      .p_o  (slot_product)
  );

  // Combine the group extremes into the pilot span
  always_comb begin
    span_min = PilotHigh;
    span_max = PilotLow;
    for (int g = 0; g < 4; g++) begin
      if (group_min3_q[g] < span_min) begin
        span_min = group_min3_q[g];
      end
      if (group_max3_q[g] > span_max) begin
        span_max = group_max3_q[g];
      end
    end
    span = (PilotWidth + 2)'(span_max) + (PilotWidth + 2)'(1) - (PilotWidth + 2)'(span_min);
  end

  // Stage 4, span check
  always_ff @(posedge clk_i) begin
    bad4_q <= bad3_q;
    log2_4_q <= log2_3_q;
    active4_q <= active3_q;
    block4_q <= block3_q;
    span_bad4_q <= span < (PilotWidth + 2)'(signed'({1'b0, half3_q}));
  end

  // Compare the replay needs with the store and the symbol period
  assign fit_need  = WideWidth'(unsigned'(fit_product)) << log2_4_q;
  assign slot_need = WideWidth'(active4_q) << (log2_4_q + HmFftLog2Width'(1));
  assign slot_have = WideWidth'(unsigned'(slot_product));

  // Stage 5, all rules
  always_ff @(posedge clk_i) begin
    bad5_q <= bad4_q;
    bad5_q[HmReasonPilotSpan] <= span_bad4_q;
    bad5_q[HmReasonReplayFit] <= block4_q && (fit_need > WideWidth'(Build.replay_depth));
    bad5_q[HmReasonReplaySlot] <= block4_q && (slot_need > slot_have);
  end

  // Report the lowest failing rule
  always_comb begin
    reason_o = HmReasonNone;
    for (int r = HmNumRules; r >= 1; r--) begin
      if (bad5_q[r]) begin
        reason_o = hm_reason_e'(r);
      end
    end
  end

  assign done_o = valid_q[Stages-1];

  // Mask of the pilots in use
  function automatic logic [HmMaxPilotPairs-1:0] use_mask(
      input logic [HmPilotCountWidth-1:0] count);
    logic [HmMaxPilotPairs-1:0] mask;
    for (int i = 0; i < HmMaxPilotPairs; i++) begin
      mask[i] = HmPilotCountWidth'(i) < count;
    end
    return mask;
  endfunction

`ifndef SYNTHESIS
  // Waived because disable iff samples the asynchronous reset at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Start only when idle, so stage registers never mix two sets
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> valid_q == '0);

  // Exactly one result per start
  a_one_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> ##Stages done_o);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
