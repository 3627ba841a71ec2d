// Residual-offset loop of the live context

module hm_track_offset
  import hm_pkg::*;
  import hm_track_pkg::*;
#(
    parameter type frame_t = hm_track_frame_t,
    parameter type upd_t   = hm_nco_update_t
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  frame_valid_i,
    // The window fields of the frame belong to the slope tracking
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_t                                frame_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                  recip_valid_o,
    output logic        [HmTrackDivisorWidth-1:0] recip_divisor_o,
    input  logic        [  HmTrackDivisorWidth:0] recip_i,
    output logic                                  mult_valid_o,
    output logic signed [ HmTrackFactorWidth-1:0] mult_a_o,
    output logic signed [  HmTrackScaleWidth-1:0] mult_b_o,
    input  logic signed [HmTrackProductWidth-1:0] product_i,
    output logic                                  upd_valid_o,
    output upd_t                                  upd_o
);

  localparam int unsigned WordWidth = HmFreqWidth;
  localparam int unsigned LengthWidth = HmTrackLengthWidth;
  localparam int unsigned PeriodWidth = HmTrackPeriodWidth;
  localparam int unsigned PhaseSumWidth = 36;
  localparam int unsigned PairSumWidth = 24;
  localparam int unsigned PairCountWidth = 8;
  localparam int unsigned StepWidth = WordWidth + HmMaxFftLog2 + 1;
  localparam int unsigned DivisorWidth = HmTrackDivisorWidth;
  localparam int unsigned ShiftWidth = hm_clog2(DivisorWidth + 1);
  localparam int unsigned RecipWidth = DivisorWidth + 1;
  localparam int unsigned PhaseProductWidth = PhaseSumWidth + RecipWidth + 1;
  localparam int unsigned PairProductWidth = PairSumWidth + RecipWidth + 1;
  localparam int unsigned StepProductWidth = PeriodWidth + 1 + RecipWidth + 1;
  localparam int unsigned RateWidth = 34;
  localparam int unsigned BranchProductWidth = RateWidth + LengthWidth + 1;
  localparam int unsigned ProductWidth = HmTrackProductWidth;
  localparam int unsigned PhaseShiftBase = 32;
  localparam int unsigned PairShiftBase = 14;
  localparam int unsigned MultLatency = 2;
  localparam int unsigned NormLatency = 2;
  localparam int unsigned RecipLatency = HmTrackRecipLatency;
  localparam int unsigned EstimateStart = MultLatency + NormLatency + RecipLatency;
  localparam int unsigned PairRecipLatency = 1 + NormLatency + RecipLatency;

  // Hold the context state
  logic [PeriodWidth-1:0] position_q;
  logic signed [WordWidth-1:0] word_q;
  logic signed [WordWidth-1:0] reference_q;
  logic signed [WordWidth-1:0] previous_freq_q;
  logic [HmPhaseWidth-1:0] previous_angle_q;
  logic signed [PhaseSumWidth-1:0] phase_sum_q;
  logic signed [PairSumWidth-1:0] pair_sum_q;
  logic [PairCountWidth-1:0] pair_count_q;

  // Write back the update of a finished period
  logic signed [WordWidth-1:0] delta;
  logic estimate_ready_q;

  // Take live frames only
  logic take;
  logic first;
  logic [PeriodWidth-1:0] position;
  logic period_end;
  logic [PairCountWidth-1:0] pair_count_next;

  assign take = frame_valid_i && !frame_i.replay;
  assign position = frame_i.load ? '0 : position_q;
  assign first = position == '0;
  assign period_end = position == frame_i.period - 1'b1;
  assign pair_count_next = (first ? '0 : pair_count_q) + PairCountWidth'(frame_i.pair_count);

  // Register the frame for the difference step
  logic take_q;
  logic first_q;
  logic load_q;
  logic end_q;
  logic [HmPhaseWidth-1:0] angle_q;
  logic signed [WordWidth-1:0] freq_q;
  logic signed [WordWidth-1:0] freq_step_q;
  logic [HmFftLog2Width-1:0] fft_log2_q;
  logic [LengthWidth-1:0] length_q;
  logic [PeriodWidth-1:0] period_q;
  logic signed [HmTrackPairSumWidth-1:0] frame_pair_sum_q;
  logic [HmBurstIdWidth-1:0] burst_q;
  logic [HmSymIdxWidth-1:0] symbol_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q <= 1'b0;
    end else begin
      take_q <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      first_q <= first;
      load_q <= frame_i.load;
      end_q <= period_end;
      angle_q <= frame_i.angle;
      freq_q <= frame_i.freq;
      freq_step_q <= frame_i.freq - previous_freq_q;
      fft_log2_q <= frame_i.fft_log2;
      length_q <= frame_i.length;
      period_q <= frame_i.period;
      frame_pair_sum_q <= frame_i.pair_sum;
      burst_q <= frame_i.burst_id;
      symbol_q <= frame_i.symbol;
    end
  end

  // Take the word change across the window centre, (F_d - F_prev)(N - 1) / 2
  // The words wrap modulo 2^32, so only the low bits of these terms are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [StepWidth-1:0] step_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WordWidth-1:0] step_q;
  logic take_late_q;

  assign step_wide = ((StepWidth'(freq_step_q) <<< fft_log2_q) - StepWidth'(freq_step_q)) >>> 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_late_q <= 1'b0;
    end else begin
      take_late_q <= take_q;
    end
  end

  always_ff @(posedge clk_i) begin
    step_q <= WordWidth'(step_wide);
  end

  // Refer the previous word to the reference over one symbol period, in the shared multiplier
  logic signed [WordWidth-1:0] word_gap;
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [ProductWidth-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */

  assign word_gap = previous_freq_q - reference_q;

  // Add the residual rotation to the period sums
  logic [WordWidth-1:0] rotation;

  assign rotation = angle_q - previous_angle_q + step_q + WordWidth'(product);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q       <= '0;
      word_q           <= '0;
      reference_q      <= '0;
      previous_freq_q  <= '0;
      previous_angle_q <= '0;
      phase_sum_q      <= '0;
      pair_sum_q       <= '0;
      pair_count_q     <= '0;
    end else begin
      if (take) begin
        position_q   <= period_end ? '0 : position + 1'b1;
        pair_count_q <= pair_count_next;
      end
      if (take_late_q) begin
        previous_freq_q  <= freq_q;
        previous_angle_q <= angle_q;
        if (first_q) begin
          reference_q <= freq_q;
          phase_sum_q <= '0;
          pair_sum_q  <= PairSumWidth'(frame_pair_sum_q);
        end else begin
          phase_sum_q <= phase_sum_q + PhaseSumWidth'($signed(rotation));
          pair_sum_q  <= pair_sum_q + PairSumWidth'(frame_pair_sum_q);
        end
        if (load_q) begin
          word_q <= freq_q;
        end
      end
      if (estimate_ready_q) begin
        word_q <= word_q + delta;
      end
    end
  end

  // Invert the period's pair count and (M - 1) L, one clock each in the shared reciprocal
  // (M - 1) L stays below 2^15
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [PeriodWidth+LengthWidth+1:0] span;
  /* verilator lint_on UNUSEDSIGNAL */
  logic span_valid;
  logic divisor_valid;
  logic [DivisorWidth-1:0] divisor;
  logic norm_valid;
  logic norm_span;
  logic [DivisorWidth-1:0] divisor_norm;
  logic [ShiftWidth-1:0] divisor_shift;
  logic recip_valid;
  logic recip_span;
  logic [RecipWidth-1:0] recip;
  logic [ShiftWidth-1:0] shift_late;
  logic span_recip_valid;
  logic [RecipWidth-1:0] span_recip;
  logic [ShiftWidth-1:0] span_shift_late;

  hm_mult #(
      .AWidth(PeriodWidth + 1),
      .BWidth(LengthWidth + 1)
  ) u_span (
      .clk_i(clk_i),
      .a_i  ({1'b0, frame_i.period - 1'b1}),
      .b_i  ({1'b0, frame_i.length}),
      .p_o  (span)
  );

  hm_valid_delay #(
      .Width(1),
      .Depth(MultLatency)
  ) u_span_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (take),
      .q_o   (span_valid)
  );

  // Send the pair count one clock after the frame and the span one clock later. Requests an even
  // number of clocks apart would meet in the multiplier of the reciprocal.
  assign divisor_valid = take_q || span_valid;
  assign divisor = span_valid ? DivisorWidth'(span) : DivisorWidth'(pair_count_q);

  hm_normalize #(
      .Width(DivisorWidth),
      .T    (logic)
  ) u_norm (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (divisor_valid),
      .in_user_i  (span_valid),
      .value_i    (divisor),
      .out_valid_o(norm_valid),
      .out_user_o (norm_span),
      .norm_o     (divisor_norm),
      .shift_o    (divisor_shift)
  );

  assign recip_valid_o   = norm_valid;
  assign recip_divisor_o = divisor_norm;
  assign recip           = recip_i;

  hm_valid_delay #(
      .Width(1),
      .Depth(RecipLatency)
  ) u_recip_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (norm_valid),
      .q_o   (recip_valid)
  );

  hm_delay #(
      .Width(1),
      .Depth(RecipLatency)
  ) u_recip_span (
      .clk_i(clk_i),
      .d_i  (norm_span),
      .q_o  (recip_span)
  );

  hm_delay #(
      .Width(ShiftWidth),
      .Depth(RecipLatency)
  ) u_shift (
      .clk_i(clk_i),
      .d_i  (divisor_shift),
      .q_o  (shift_late)
  );

  assign span_recip_valid = recip_valid && recip_span;
  assign span_recip = recip;
  assign span_shift_late = shift_late;

  // Hold the pair shift until the span reciprocal follows
  logic [ShiftWidth-1:0] pair_shift_aligned;

  hm_delay #(
      .Width(ShiftWidth),
      .Depth(EstimateStart - PairRecipLatency)
  ) u_pair_align (
      .clk_i(clk_i),
      .d_i  (shift_late),
      .q_o  (pair_shift_aligned)
  );

  // Carry the period end beside the reciprocals
  logic estimate_start;
  logic estimate_end;

  assign estimate_start = span_recip_valid;

  hm_delay #(
      .Width(1),
      .Depth(EstimateStart - 1)
  ) u_end_delay (
      .clk_i(clk_i),
      .d_i  (end_q),
      .q_o  (estimate_end)
  );

  // Take the shared multiplier for each step of a frame. The held word goes in with the frame,
  // the pair sum with its reciprocal, the phase sum with the span reciprocal and the branch
  // difference once both rates are known, so no two steps meet.
  logic pair_turn;
  logic held_turn;
  logic branch_turn;
  logic signed [RateWidth-1:0] rate_gap;
  logic signed [PhaseSumWidth-1:0] factor;
  logic [RecipWidth-1:0] scale;
  logic rate_ready_q;
  logic signed [RateWidth-1:0] phase_rate_q;
  logic signed [RateWidth-1:0] pair_rate_q;

  assign held_turn = take;
  assign pair_turn = recip_valid && !recip_span;
  assign branch_turn = rate_ready_q;
  assign rate_gap = pair_rate_q - phase_rate_q;

  always_comb begin
    if (held_turn) begin
      factor = PhaseSumWidth'(word_gap);
      scale  = RecipWidth'(frame_i.length);
    end else if (pair_turn) begin
      factor = PhaseSumWidth'(pair_sum_q);
      scale  = recip;
    end else if (branch_turn) begin
      factor = PhaseSumWidth'(rate_gap);
      scale  = RecipWidth'(length_q);
    end else begin
      factor = phase_sum_q;
      scale  = span_recip;
    end
  end

  assign mult_valid_o = held_turn || pair_turn || branch_turn || span_recip_valid;
  assign mult_a_o = HmTrackFactorWidth'(factor);
  assign mult_b_o = HmTrackScaleWidth'({1'b0, scale});
  assign product = product_i;

  // Keep the pair product until the phase product follows
  logic pair_product_valid;
  logic signed [PairProductWidth-1:0] pair_product_q;

  hm_valid_delay #(
      .Width(1),
      .Depth(MultLatency)
  ) u_pair_product_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (pair_turn),
      .q_o   (pair_product_valid)
  );

  always_ff @(posedge clk_i) begin
    if (pair_product_valid) begin
      pair_product_q <= PairProductWidth'(product);
    end
  end

  // Scale both estimates to the offset per sample
  logic signed [PhaseProductWidth-1:0] phase_product;
  logic signed [PairProductWidth-1:0] pair_product;
  logic signed [StepProductWidth-1:0] branch_step_product;
  logic rate_valid;
  logic rate_end;
  logic [ShiftWidth-1:0] span_shift_rate;
  logic [ShiftWidth-1:0] pair_shift_rate;

  assign phase_product = PhaseProductWidth'(product);
  assign pair_product  = pair_product_q;

  hm_mult #(
      .AWidth(PeriodWidth + 1),
      .BWidth(RecipWidth + 1)
  ) u_branch_step (
      .clk_i(clk_i),
      .a_i  ({1'b0, period_q - 1'b1}),
      .b_i  ({1'b0, span_recip}),
      .p_o  (branch_step_product)
  );

  hm_valid_delay #(
      .Width(1),
      .Depth(MultLatency)
  ) u_rate_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (estimate_start && estimate_end),
      .q_o   (rate_valid)
  );

  hm_delay #(
      .Width(1 + 2 * ShiftWidth),
      .Depth(MultLatency)
  ) u_rate_shift (
      .clk_i(clk_i),
      .d_i  ({estimate_end, span_shift_late, pair_shift_aligned}),
      .q_o  ({rate_end, span_shift_rate, pair_shift_rate})
  );

  logic signed [RateWidth-1:0] branch_step_q;
  logic signed [PairProductWidth-1:0] pair_product_negated;

  assign pair_product_negated = -pair_product;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_ready_q <= 1'b0;
    end else begin
      rate_ready_q <= rate_valid && rate_end;
    end
  end

  always_ff @(posedge clk_i) begin
    phase_rate_q <= RateWidth'(phase_product >>> (PhaseShiftBase - 32'(span_shift_rate)));
    pair_rate_q <= RateWidth'(pair_product_negated >>>
                              (PairShiftBase + 32'(fft_log2_q) - 32'(pair_shift_rate)));
    branch_step_q <= RateWidth'(branch_step_product) <<< span_shift_rate;
  end

  // Choose the branch by the pair estimate
  logic signed [BranchProductWidth-1:0] branch_product;
  logic branch_valid;
  logic signed [BranchProductWidth-1:0] branch_rounded;
  logic signed [BranchProductWidth-1:0] branch_wide;
  logic signed [2:0] branch;
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [RateWidth-1:0] phase_rate_late;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [RateWidth-1:0] branch_step_late;

  assign branch_product = BranchProductWidth'(product);

  hm_valid_delay #(
      .Width(1),
      .Depth(MultLatency)
  ) u_branch_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (rate_ready_q),
      .q_o   (branch_valid)
  );

  hm_delay #(
      .Width(2 * RateWidth),
      .Depth(MultLatency)
  ) u_branch_delay (
      .clk_i(clk_i),
      .d_i  ({phase_rate_q, branch_step_q}),
      .q_o  ({phase_rate_late, branch_step_late})
  );

  assign branch_rounded = branch_product + (BranchProductWidth'(1) <<< (WordWidth - 1));
  assign branch_wide = branch_rounded >>> WordWidth;
  assign branch = (branch_wide > 2) ? 3'sd2 : (branch_wide < -2) ? -3'sd2 : 3'(branch_wide);

  // Form the whole-offset estimate
  logic signed [WordWidth-1:0] estimate_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [RateWidth-1:0] branch_offset;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    case (branch)
      3'sd1:   branch_offset = branch_step_late;
      3'sd2:   branch_offset = branch_step_late <<< 1;
      -3'sd1:  branch_offset = -branch_step_late;
      -3'sd2:  branch_offset = -(branch_step_late <<< 1);
      default: branch_offset = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      estimate_ready_q <= 1'b0;
    end else begin
      estimate_ready_q <= branch_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (branch_valid) begin
      estimate_q <= reference_q + WordWidth'(phase_rate_late) + WordWidth'(branch_offset);
    end
  end

  // Send the update with loop gain 1/2
  logic upd_valid_q;
  upd_t upd_q;

  assign delta = (estimate_q - word_q) >>> 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_valid_q <= 1'b0;
    end else begin
      upd_valid_q <= estimate_ready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (estimate_ready_q) begin
      upd_q <= '{
          replay: 1'b0,
          burst_id: burst_q,
          symbol: symbol_q + HmSymIdxWidth'(HmTrackLead),
          delta: delta
      };
    end
  end

  assign upd_valid_o = upd_valid_q;
  assign upd_o = upd_q;

`ifndef SYNTHESIS
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // A period's estimate ends before the next live frame arrives
  a_one_frame :
  assert property (@(posedge clk_i) disable iff (checks_off)
      take |-> !take_q && !take_late_q && !rate_valid && !rate_ready_q && !branch_valid &&
      !estimate_ready_q && !upd_valid_q);

  // The pair count and the span take the reciprocal on separate clocks
  a_mult_shared :
  assert property (@(posedge clk_i) disable iff (checks_off) $onehot0(
      {held_turn, pair_turn, branch_turn, span_recip_valid}
  ));

  a_recip_shared :
  assert property (@(posedge clk_i) disable iff (checks_off)
      take |-> !span_valid && !norm_valid && !recip_valid);

  a_period_range :
  assert property (@(posedge clk_i) disable iff (checks_off)
      take |-> frame_i.period >= 2 && frame_i.period <= 8);

  a_pair_count_range :
  assert property (@(posedge clk_i) disable iff (checks_off)
      take |-> frame_i.pair_count != '0 && frame_i.pair_count <= HmTrackCountWidth'(HmMaxPilotPairs));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
