// Pilot phase slope of one frame

module hm_track_slope
  import hm_pkg::*;
  import hm_track_pkg::*;
#(
    parameter type beat_t = hm_track_beat_t
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  beat_valid_i,
    // The pair sum only enters the other estimators
    /* verilator lint_off UNUSEDSIGNAL */
    input  beat_t                                 beat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                  phase_valid_i,
    input  logic                                  phase_bank_i,
    input  logic        [                   15:0] phase_i,
    output logic                                  recip_valid_o,
    output logic        [HmTrackDivisorWidth-1:0] recip_divisor_o,
    input  logic        [  HmTrackDivisorWidth:0] recip_i,
    output logic                                  mult_valid_o,
    output logic signed [ HmTrackFactorWidth-1:0] mult_a_o,
    output logic signed [  HmTrackScaleWidth-1:0] mult_b_o,
    input  logic signed [HmTrackProductWidth-1:0] product_i,
    output logic                                  slope_valid_o,
    output logic signed [  HmTrackSlopeWidth-1:0] slope_o
);

  localparam int unsigned Pairs = HmMaxPilotPairs;
  localparam int unsigned IndexWidth = hm_clog2(Pairs);
  localparam int unsigned VectorWidth = HmTrackPartWidth + 1;
  localparam int unsigned Stages = 12;
  localparam int unsigned AngleWidth = 16;
  localparam int unsigned CenterWidth = HmTrackCenterWidth;
  localparam int unsigned SquareWidth = 2 * CenterWidth;
  localparam int unsigned CenterSumWidth = CenterWidth + IndexWidth;
  localparam int unsigned SquareSumWidth = SquareWidth + IndexWidth;
  localparam int unsigned DenWidth = 32;
  localparam int unsigned DivisorWidth = HmTrackDivisorWidth;
  localparam int unsigned ShiftWidth = hm_clog2(DenWidth + 1);
  localparam int unsigned CountWidth = HmTrackCountWidth;
  localparam int unsigned CrossWidth = CenterWidth + AngleWidth;
  localparam int unsigned CrossSumWidth = 32;
  localparam int unsigned AngleSumWidth = AngleWidth + IndexWidth + 1;
  localparam int unsigned NumWidth = 38;
  localparam int unsigned RecipWidth = DivisorWidth + 1;
  localparam int unsigned ProductWidth = NumWidth + RecipWidth + 1;
  localparam int unsigned RoundBase = 44;
  localparam int unsigned MultLatency = 2;
  localparam int unsigned RecipLatency = HmTrackRecipLatency;
  localparam logic signed [HmTrackSlopeWidth-1:0] SlopeMax = {
    1'b0, {(HmTrackSlopeWidth - 1) {1'b1}}
  };
  localparam logic signed [HmTrackSlopeWidth-1:0] SlopeMin = {
    1'b1, {(HmTrackSlopeWidth - 1) {1'b0}}
  };

  typedef struct packed {
    logic bank;
    logic last;
    logic zero;
    logic [IndexWidth-1:0] index;
    logic signed [CenterWidth-1:0] center;
  } angle_user_t;

  // Count the pairs within the frame
  logic [IndexWidth-1:0] index_q;
  logic [IndexWidth-1:0] index;

  assign index = beat_i.first ? '0 : index_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
    end else if (beat_valid_i) begin
      index_q <= index;
    end
  end

  // Sign the pair vector by the polarity
  logic vector_valid_q;
  logic signed [VectorWidth-1:0] vector_re_q;
  logic signed [VectorWidth-1:0] vector_im_q;
  logic signed [HmPhaseWidth-1:0] vector_start_q;
  angle_user_t vector_user_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vector_valid_q <= 1'b0;
    end else begin
      vector_valid_q <= beat_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    vector_re_q <= beat_i.negative ? -VectorWidth'(beat_i.delta.re) : VectorWidth'(beat_i.delta.re);
    vector_im_q <= beat_i.negative ? -VectorWidth'(beat_i.delta.im) : VectorWidth'(beat_i.delta.im);
    // Start the angle at minus the pair's ramp, which leaves the fit only the residual
    vector_start_q <= -{beat_i.ramp, (HmPhaseWidth - HmTrackRampWidth)'(0)};
    vector_user_q <= '{
        bank: beat_i.bank,
        last: beat_i.last,
        zero: beat_i.delta.re == '0 && beat_i.delta.im == '0,
        index: index,
        center: beat_i.center
    };
  end

  // Take the angle of each pair about its ramp
  logic angle_valid;
  angle_user_t angle_user;
  // Only the top bits of each angle are kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HmPhaseWidth-1:0] angle;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [VectorWidth+1:0] angle_x_unused;
  logic signed [VectorWidth+1:0] angle_y_unused;

  hm_cordic #(
      .Width    (VectorWidth),
      .Stages   (Stages),
      .Vectoring(1'b1),
      .T        (angle_user_t)
  ) u_angle (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (vector_valid_q),
      .in_user_i  (vector_user_q),
      .x_i        (vector_re_q),
      .y_i        (vector_im_q),
      .z_i        (vector_start_q),
      .out_valid_o(angle_valid),
      .out_user_o (angle_user),
      .x_o        (angle_x_unused),
      .y_o        (angle_y_unused),
      .z_o        (angle)
  );

  // Store the pairs of two frames. A frame's pass ends before the frame after next writes.
  logic [AngleWidth-1:0] angle_q[2][Pairs];
  logic zero_q[2][Pairs];
  logic signed [CenterWidth-1:0] center_q[2][Pairs];
  logic [CountWidth-1:0] count_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '{default: '0};
    end else if (angle_valid && angle_user.last) begin
      count_q[angle_user.bank] <= CountWidth'(angle_user.index) + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (angle_valid) begin
      angle_q[angle_user.bank][angle_user.index]  <= angle[HmPhaseWidth-1-:AngleWidth];
      zero_q[angle_user.bank][angle_user.index]   <= angle_user.zero;
      center_q[angle_user.bank][angle_user.index] <= angle_user.center;
    end
  end

  // Sum the pair centres
  logic signed [SquareWidth-1:0] square;
  logic square_valid;
  logic [2:0] square_flags;
  logic signed [CenterWidth-1:0] square_center;
  logic signed [CenterSumWidth-1:0] center_sum_q;
  logic [SquareSumWidth-1:0] square_sum_q;
  logic [CountWidth-1:0] sum_count_q;
  logic sums_done_q;
  logic sums_bank_q;

  hm_mult #(
      .AWidth(CenterWidth),
      .BWidth(CenterWidth)
  ) u_square (
      .clk_i(clk_i),
      .a_i  (beat_i.center),
      .b_i  (beat_i.center),
      .p_o  (square)
  );

  hm_valid_delay #(
      .Width(1),
      .Depth(MultLatency)
  ) u_square_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (beat_valid_i),
      .q_o   (square_valid)
  );

  hm_delay #(
      .Width(3 + CenterWidth),
      .Depth(MultLatency)
  ) u_square_flags (
      .clk_i(clk_i),
      .d_i  ({beat_i.first, beat_i.last, beat_i.bank, beat_i.center}),
      .q_o  ({square_flags, square_center})
  );

  always_ff @(posedge clk_i) begin
    if (square_valid) begin
      center_sum_q <= (square_flags[2] ? '0 : center_sum_q) + CenterSumWidth'(square_center);
      square_sum_q <= (square_flags[2] ? '0 : square_sum_q) + SquareSumWidth'(square);
      sum_count_q  <= (square_flags[2] ? '0 : sum_count_q) + 1'b1;
      sums_bank_q  <= square_flags[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sums_done_q <= 1'b0;
    end else begin
      sums_done_q <= square_valid && square_flags[1];
    end
  end

  // Form the denominator of the line fit, P Sxx - Sx^2
  logic signed [SquareSumWidth+CountWidth+1:0] weighted_squares;
  logic signed [2*CenterSumWidth-1:0] center_square;
  logic den_valid;
  logic den_bank;
  logic signed [CenterSumWidth-1:0] center_sum_late;
  logic den_ready_q;
  logic den_bank_q;
  logic [DenWidth-1:0] den_q;
  logic signed [CenterSumWidth-1:0] center_sum_den_q;

  hm_mult #(
      .AWidth(CountWidth + 1),
      .BWidth(SquareSumWidth + 1)
  ) u_weighted_squares (
      .clk_i(clk_i),
      .a_i  ({1'b0, sum_count_q}),
      .b_i  ({1'b0, square_sum_q}),
      .p_o  (weighted_squares)
  );

  hm_mult #(
      .AWidth(CenterSumWidth),
      .BWidth(CenterSumWidth)
  ) u_center_square (
      .clk_i(clk_i),
      .a_i  (center_sum_q),
      .b_i  (center_sum_q),
      .p_o  (center_square)
  );

  hm_valid_delay #(
      .Width(1),
      .Depth(MultLatency)
  ) u_den_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (sums_done_q),
      .q_o   (den_valid)
  );

  hm_delay #(
      .Width(1 + CenterSumWidth),
      .Depth(MultLatency)
  ) u_den_bank (
      .clk_i(clk_i),
      .d_i  ({sums_bank_q, center_sum_q}),
      .q_o  ({den_bank, center_sum_late})
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      den_ready_q <= 1'b0;
    end else begin
      den_ready_q <= den_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    den_q <= DenWidth'(weighted_squares - (SquareSumWidth + CountWidth + 2)'(center_square));
    den_bank_q <= den_bank;
    center_sum_den_q <= center_sum_late;
  end

  // Invert the denominator
  typedef struct packed {
    logic bank;
    logic signed [CenterSumWidth-1:0] center_sum;
  } den_user_t;

  logic den_norm_valid;
  den_user_t den_norm_user;
  logic [DenWidth-1:0] den_norm;
  logic [ShiftWidth-1:0] den_shift;
  logic den_recip_valid;
  den_user_t den_recip_user;
  logic [RecipWidth-1:0] den_recip;
  logic [ShiftWidth-1:0] den_shift_late;

  hm_normalize #(
      .Width(DenWidth),
      .T    (den_user_t)
  ) u_den_norm (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (den_ready_q),
      .in_user_i  ('{bank: den_bank_q, center_sum: center_sum_den_q}),
      .value_i    (den_q),
      .out_valid_o(den_norm_valid),
      .out_user_o (den_norm_user),
      .norm_o     (den_norm),
      .shift_o    (den_shift)
  );

  // Invert the denominator in the shared reciprocal. A zero denominator takes 1/2, whose result
  // is never used.
  assign recip_valid_o = den_norm_valid;
  assign recip_divisor_o = den_norm[DenWidth-1] ? den_norm[DenWidth-1-:DivisorWidth] :
      {1'b1, {(DivisorWidth - 1) {1'b0}}};

  hm_valid_delay #(
      .Width(1),
      .Depth(RecipLatency)
  ) u_den_recip_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (den_norm_valid),
      .q_o   (den_recip_valid)
  );

  // Hold the fit terms while the reciprocal runs. Only one frame is ever in the reciprocal.
  always_ff @(posedge clk_i) begin
    if (den_norm_valid) begin
      den_recip_user <= den_norm_user;
      den_shift_late <= den_shift;
    end
  end

  assign den_recip = recip_i;

  // Keep the fit terms of two frames
  logic [RecipWidth-1:0] fit_recip_q[2];
  logic [ShiftWidth-1:0] fit_shift_q[2];
  logic signed [CenterSumWidth-1:0] fit_center_sum_q[2];

  always_ff @(posedge clk_i) begin
    if (den_recip_valid) begin
      fit_recip_q[den_recip_user.bank] <= den_recip;
      fit_shift_q[den_recip_user.bank] <= den_shift_late;
      fit_center_sum_q[den_recip_user.bank] <= den_recip_user.center_sum;
    end
  end

  // Walk the stored pairs once the common phase is known
  logic pass_active_q;
  logic [IndexWidth-1:0] pass_index_q;
  logic pass_bank_q;
  logic [AngleWidth-1:0] common_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_active_q <= 1'b0;
      pass_index_q  <= '0;
      pass_bank_q   <= 1'b0;
      common_q      <= '0;
    end else if (phase_valid_i) begin
      pass_active_q <= 1'b1;
      pass_index_q  <= '0;
      pass_bank_q   <= phase_bank_i;
      common_q      <= phase_i;
    end else if (pass_active_q) begin
      pass_active_q <= pass_index_q != IndexWidth'(Pairs - 1);
      pass_index_q  <= pass_index_q + 1'b1;
    end
  end

  // Refer the phase of each pair to the common phase
  logic pair_used;
  logic read_valid_q;
  logic read_first_q;
  logic read_last_q;
  logic signed [AngleWidth-1:0] offset_q;
  logic signed [CenterWidth-1:0] read_center_q;

  assign pair_used = 32'(pass_index_q) < 32'(count_q[pass_bank_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= pass_active_q;
    end
  end

  always_ff @(posedge clk_i) begin
    read_first_q <= pass_index_q == '0;
    read_last_q <= pass_index_q == IndexWidth'(Pairs - 1);
    offset_q      <= (pair_used && !zero_q[pass_bank_q][pass_index_q]) ?
        AngleWidth'(angle_q[pass_bank_q][pass_index_q] - common_q) : '0;
    read_center_q <= pair_used ? center_q[pass_bank_q][pass_index_q] : '0;
  end

  // Sum over the pairs
  logic signed [CrossWidth-1:0] cross_term;
  logic cross_valid;
  logic cross_first;
  logic cross_last;
  logic signed [AngleWidth-1:0] cross_offset;
  logic signed [CrossSumWidth-1:0] cross_sum_q;
  logic signed [AngleSumWidth-1:0] offset_sum_q;
  logic pass_done_q;

  hm_mult #(
      .AWidth(CenterWidth),
      .BWidth(AngleWidth)
  ) u_cross (
      .clk_i(clk_i),
      .a_i  (read_center_q),
      .b_i  (offset_q),
      .p_o  (cross_term)
  );

  hm_valid_delay #(
      .Width(1),
      .Depth(MultLatency)
  ) u_cross_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (read_valid_q),
      .q_o   (cross_valid)
  );

  hm_delay #(
      .Width(2 + AngleWidth),
      .Depth(MultLatency)
  ) u_cross_flags (
      .clk_i(clk_i),
      .d_i  ({read_first_q, read_last_q, offset_q}),
      .q_o  ({cross_first, cross_last, cross_offset})
  );

  always_ff @(posedge clk_i) begin
    if (cross_valid) begin
      cross_sum_q  <= (cross_first ? '0 : cross_sum_q) + CrossSumWidth'(cross_term);
      offset_sum_q <= (cross_first ? '0 : offset_sum_q) + AngleSumWidth'(cross_offset);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_done_q <= 1'b0;
    end else begin
      pass_done_q <= cross_valid && cross_last;
    end
  end

  // Form the numerator of the line fit, P Sxd - Sx Sd
  logic signed [CountWidth+CrossSumWidth:0] weighted_cross;
  logic signed [CenterSumWidth+AngleSumWidth-1:0] center_offset;
  logic num_valid;
  logic num_ready_q;
  logic signed [NumWidth-1:0] num_q;

  hm_mult #(
      .AWidth(CountWidth + 1),
      .BWidth(CrossSumWidth)
  ) u_weighted_cross (
      .clk_i(clk_i),
      .a_i  ({1'b0, count_q[pass_bank_q]}),
      .b_i  (cross_sum_q),
      .p_o  (weighted_cross)
  );

  assign center_offset = (CenterSumWidth + AngleSumWidth)'(product_i);

  hm_valid_delay #(
      .Width(1),
      .Depth(MultLatency)
  ) u_num_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (pass_done_q),
      .q_o   (num_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      num_ready_q <= 1'b0;
    end else begin
      num_ready_q <= num_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    num_q <= NumWidth'(weighted_cross) - NumWidth'(center_offset);
  end

  // Scale the slope 8 Num / Den to 2^-18 turn per subcarrier
  logic signed [ProductWidth-1:0] product;
  logic product_valid;
  logic product_ready_q;
  logic signed [ProductWidth:0] rounded_q;
  logic [ShiftWidth-1:0] fit_shift;
  logic den_zero;
  logic signed [ProductWidth:0] shifted;
  logic slope_valid_q;
  logic signed [HmTrackSlopeWidth-1:0] slope_q;

  assign fit_shift = fit_shift_q[pass_bank_q];
  assign den_zero = fit_shift == ShiftWidth'(DenWidth);

  assign product = ProductWidth'(product_i);

  // Send Sx Sd and the slope scaling to the shared multiplier, three clocks apart
  assign mult_valid_o = pass_done_q || num_ready_q;
  assign mult_a_o = num_ready_q ? HmTrackFactorWidth'(num_q) : HmTrackFactorWidth'(offset_sum_q);
  assign mult_b_o = num_ready_q ? HmTrackScaleWidth'({1'b0, fit_recip_q[pass_bank_q]}) :
      HmTrackScaleWidth'(fit_center_sum_q[pass_bank_q]);

  hm_valid_delay #(
      .Width(1),
      .Depth(MultLatency)
  ) u_product_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (num_ready_q),
      .q_o   (product_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_ready_q <= 1'b0;
      slope_valid_q   <= 1'b0;
    end else begin
      product_ready_q <= product_valid;
      slope_valid_q   <= product_ready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    rounded_q <= (ProductWidth + 1)'(product) +
        ((ProductWidth + 1)'(1) <<< (RoundBase - 32'(fit_shift)));
  end

  assign shifted = rounded_q >>> (RoundBase + 1 - 32'(fit_shift));

  always_ff @(posedge clk_i) begin
    if (den_zero) begin
      slope_q <= '0;
    end else if (shifted > (ProductWidth + 1)'(SlopeMax)) begin
      slope_q <= SlopeMax;
    end else if (shifted < (ProductWidth + 1)'(SlopeMin)) begin
      slope_q <= SlopeMin;
    end else begin
      slope_q <= HmTrackSlopeWidth'(shifted);
    end
  end

  assign slope_valid_o = slope_valid_q;
  assign slope_o = slope_q;

`ifndef SYNTHESIS
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // One pass at a time, and never into a bank whose angles are still being written
  a_pass_alone :
  assert property (@(posedge clk_i) disable iff (checks_off)
      phase_valid_i |-> !pass_active_q && !read_valid_q && !cross_valid && !pass_done_q &&
      !num_valid && !num_ready_q && !product_valid && !product_ready_q);

  a_pass_bank_stable :
  assert property (@(posedge clk_i) disable iff (checks_off)
      pass_active_q |-> !(angle_valid && angle_user.bank == pass_bank_q));

  a_den_normalized :
  assert property (@(posedge clk_i) disable iff (checks_off)
      den_norm_valid && den_norm != '0 |-> den_norm[DenWidth-1]);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
