// Opposite-polarity pair estimate

module hm_track_pair
  import hm_pkg::*;
  import hm_track_pkg::*;
#(
    parameter type beat_t = hm_track_beat_t
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  beat_valid_i,
    // The polarity and the pair centre do not enter this estimate
    /* verilator lint_off UNUSEDSIGNAL */
    input  beat_t                                 beat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [ 2*HmTrackPartWidth-1:0] energy_re_o,
    output logic        [ 2*HmTrackPartWidth-1:0] energy_im_o,
    output logic                                  pair_valid_o,
    output logic                                  pair_bank_o,
    output logic signed [HmTrackPairSumWidth-1:0] pair_sum_o,
    output logic        [  HmTrackCountWidth-1:0] pair_count_o
);

  localparam int unsigned PartWidth = HmTrackPartWidth;
  localparam int unsigned ProductWidth = 2 * PartWidth;
  localparam int unsigned NumeratorWidth = ProductWidth + 1;
  localparam int unsigned EnergyWidth = 33;
  localparam int unsigned DivisorWidth = 16;
  localparam int unsigned DivisorDrop = EnergyWidth - DivisorWidth;
  localparam int unsigned ShiftWidth = hm_clog2(EnergyWidth + 1);
  localparam int unsigned WideWidth = EnergyWidth + 3;
  localparam int unsigned ScaledWidth = DivisorWidth + 1;
  localparam int unsigned RecipWidth = DivisorWidth + 1;
  localparam int unsigned QuotientWidth = ScaledWidth + RecipWidth + 1;
  localparam int unsigned QuotientShift = 18;
  localparam int unsigned EstimateWidth = 16;
  localparam int unsigned MultLatency = 2;
  localparam int unsigned RecipLatency = 10;
  localparam logic signed [EstimateWidth-1:0] One = 16'sd16384;

  typedef struct packed {
    logic first;
    logic last;
    logic bank;
  } flags_t;

  typedef struct packed {
    flags_t flags;
    logic   zero;
    logic   over;
    logic   negative;
  } case_t;

  typedef struct packed {
    case_t ratio_case;
    logic signed [NumeratorWidth-1:0] numerator;
  } norm_user_t;

  // Multiply out the cross and energy terms
  logic signed [ProductWidth-1:0] product[4];
  logic product_valid;
  flags_t product_flags;

  hm_mult #(
      .AWidth(PartWidth),
      .BWidth(PartWidth)
  ) u_cross_re (
      .clk_i(clk_i),
      .a_i  (beat_i.total.re),
      .b_i  (beat_i.delta.re),
      .p_o  (product[0])
  );

  hm_mult #(
      .AWidth(PartWidth),
      .BWidth(PartWidth)
  ) u_cross_im (
      .clk_i(clk_i),
      .a_i  (beat_i.total.im),
      .b_i  (beat_i.delta.im),
      .p_o  (product[1])
  );

  hm_mult #(
      .AWidth(PartWidth),
      .BWidth(PartWidth)
  ) u_energy_re (
      .clk_i(clk_i),
      .a_i  (beat_i.delta.re),
      .b_i  (beat_i.delta.re),
      .p_o  (product[2])
  );

  hm_mult #(
      .AWidth(PartWidth),
      .BWidth(PartWidth)
  ) u_energy_im (
      .clk_i(clk_i),
      .a_i  (beat_i.delta.im),
      .b_i  (beat_i.delta.im),
      .p_o  (product[3])
  );

  hm_valid_delay #(
      .Width(1),
      .Depth(MultLatency)
  ) u_product_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (beat_valid_i),
      .q_o   (product_valid)
  );

  hm_delay #(
      .Width($bits(flags_t)),
      .Depth(MultLatency)
  ) u_product_flags (
      .clk_i(clk_i),
      .d_i  ({beat_i.first, beat_i.last, beat_i.bank}),
      .q_o  (product_flags)
  );

  // Sum the terms
  logic terms_valid_q;
  flags_t terms_flags_q;
  logic signed [NumeratorWidth-1:0] numerator_q;
  logic [EnergyWidth-1:0] energy_q;
  logic [NumeratorWidth-1:0] numerator_magnitude;
  norm_user_t norm_in;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      terms_valid_q <= 1'b0;
    end else begin
      terms_valid_q <= product_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    terms_flags_q <= product_flags;
    numerator_q <= NumeratorWidth'(product[0]) + NumeratorWidth'(product[1]);
    energy_q <= EnergyWidth'(product[2]) + EnergyWidth'(product[3]);
  end

  // Classify the ratio before the division
  assign numerator_magnitude = numerator_q < 0 ? NumeratorWidth'(-numerator_q) :
      NumeratorWidth'(numerator_q);
  assign norm_in = '{
          ratio_case: '{
              flags: terms_flags_q,
              zero: energy_q == '0,
              over: numerator_magnitude >= NumeratorWidth'(energy_q),
              negative: numerator_q < 0
          },
          numerator: numerator_q
      };

  // Normalize the energy
  logic norm_valid;
  norm_user_t norm_user;
  logic [EnergyWidth-1:0] energy_norm;
  logic [ShiftWidth-1:0] energy_shift;

  hm_normalize #(
      .Width(EnergyWidth),
      .T    (norm_user_t)
  ) u_norm (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (terms_valid_q),
      .in_user_i  (norm_in),
      .value_i    (energy_q),
      .out_valid_o(norm_valid),
      .out_user_o (norm_user),
      .norm_o     (energy_norm),
      .shift_o    (energy_shift)
  );

  // Scale the numerator by the same shift. Only a ratio below one is kept.
  logic signed [  WideWidth-1:0] numerator_wide;
  logic signed [ScaledWidth-1:0] scaled_q;

  assign numerator_wide = WideWidth'(norm_user.numerator) <<< energy_shift;

  always_ff @(posedge clk_i) begin
    scaled_q <= ScaledWidth'(numerator_wide >>> DivisorDrop);
  end

  // Invert the energy. A zero energy takes 1/2, whose result is never used.
  logic [DivisorWidth-1:0] divisor;
  logic recip_valid;
  case_t recip_case;
  logic [RecipWidth-1:0] recip;
  logic signed [ScaledWidth-1:0] scaled_late;

  assign divisor = norm_user.ratio_case.zero ? {1'b1, {(DivisorWidth - 1) {1'b0}}} :
      energy_norm[EnergyWidth-1-:DivisorWidth];

  hm_recip #(
      .Width(DivisorWidth),
      .T    (case_t)
  ) u_recip (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (norm_valid),
      .in_user_i  (norm_user.ratio_case),
      .d_i        (divisor),
      .out_valid_o(recip_valid),
      .out_user_o (recip_case),
      .q_o        (recip)
  );

  hm_delay #(
      .Width(ScaledWidth),
      .Depth(RecipLatency - 1)
  ) u_scaled_delay (
      .clk_i(clk_i),
      .d_i  (scaled_q),
      .q_o  (scaled_late)
  );

  // Divide the numerator by the energy
  logic signed [QuotientWidth-1:0] quotient;
  logic quotient_valid;
  case_t quotient_case;

  hm_mult #(
      .AWidth(ScaledWidth),
      .BWidth(RecipWidth + 1)
  ) u_ratio (
      .clk_i(clk_i),
      .a_i  (scaled_late),
      .b_i  ({1'b0, recip}),
      .p_o  (quotient)
  );

  hm_valid_delay #(
      .Width(1),
      .Depth(MultLatency)
  ) u_quotient_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (recip_valid),
      .q_o   (quotient_valid)
  );

  hm_delay #(
      .Width($bits(case_t)),
      .Depth(MultLatency)
  ) u_quotient_case (
      .clk_i(clk_i),
      .d_i  (recip_case),
      .q_o  (quotient_case)
  );

  // Limit to one and sum over the frame
  logic signed [QuotientWidth-1:0] ratio;
  logic signed [EstimateWidth-1:0] estimate;
  logic done_q;
  logic bank_q;
  logic signed [HmTrackPairSumWidth-1:0] sum_q;
  logic [HmTrackCountWidth-1:0] count_q;

  assign ratio = quotient >>> QuotientShift;

  always_comb begin
    if (quotient_case.zero) begin
      estimate = '0;
    end else if (quotient_case.over) begin
      estimate = quotient_case.negative ? -One : One;
    end else if (ratio > QuotientWidth'(One)) begin
      estimate = One;
    end else if (ratio < -QuotientWidth'(One)) begin
      estimate = -One;
    end else begin
      estimate = EstimateWidth'(ratio);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= quotient_valid && quotient_case.flags.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (quotient_valid) begin
      sum_q   <= (quotient_case.flags.first ? '0 : sum_q) + HmTrackPairSumWidth'(estimate);
      count_q <= (quotient_case.flags.first ? '0 : count_q) + 1'b1;
      bank_q  <= quotient_case.flags.bank;
    end
  end

  assign energy_re_o  = product[2];
  assign energy_im_o  = product[3];
  assign pair_valid_o = done_q;
  assign pair_bank_o  = bank_q;
  assign pair_sum_o   = sum_q;
  assign pair_count_o = count_q;

`ifndef SYNTHESIS
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  a_estimate_limited :
  assert property (@(posedge clk_i) disable iff (checks_off)
      quotient_valid |-> estimate <= One && estimate >= -One);

  // A ratio below one keeps the scaled numerator inside its width
  a_scaled_fits :
  assert property (@(posedge clk_i) disable iff (checks_off)
      quotient_valid && !quotient_case.zero && !quotient_case.over |->
      ratio <= QuotientWidth'(One) && ratio >= -QuotientWidth'(One));

  a_divisor_normalized :
  assert property (@(posedge clk_i) disable iff (checks_off)
      norm_valid && !norm_user.ratio_case.zero |-> energy_norm[EnergyWidth-1]);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
