// Detector metric
module hm_detect_metric
  import hm_pkg::*;
#(
    parameter  int unsigned SumWidth  = 29,
    parameter  int unsigned TermWidth = 18,
    parameter  type         tag_t     = logic                     [HmTimeWidth:0],
    localparam int unsigned PeakWidth = SumWidth + 2,
    localparam int unsigned NormWidth = 16,
    localparam int unsigned GateWidth = TermWidth + NormWidth + 3
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            valid_i,
    input  tag_t                            tag_i,
    input  logic signed [     SumWidth-1:0] p_re_i,
    input  logic signed [     SumWidth-1:0] p_im_i,
    input  logic        [     SumWidth-1:0] energy_i,
    input  logic signed [    TermWidth-1:0] c_re_i,
    input  logic signed [    TermWidth-1:0] c_im_i,
    input  logic        [    TermWidth-1:0] f_i,
    output logic                            valid_o,
    output tag_t                            tag_o,
    output logic        [HmMetricWidth-1:0] metric_o,
    output logic signed [    PeakWidth-1:0] peak_o,
    output logic signed [    GateWidth-1:0] gate_o
);
  localparam int unsigned NormDrop = SumWidth - NormWidth;
  localparam int unsigned ShiftWidth = hm_clog2(SumWidth + 1);
  localparam int unsigned WideWidth = SumWidth + 1;
  localparam int unsigned RecipWidth = NormWidth + 1;
  localparam int unsigned ScaledWidth = NormWidth + RecipWidth + 1;
  localparam int unsigned ScaleShift = 15;
  localparam int unsigned GainWidth = 18;
  localparam int unsigned SquareWidth = 2 * GainWidth;
  localparam int unsigned MetricSumWidth = SquareWidth + 1;
  localparam int unsigned MetricShift = 16;
  localparam int unsigned NormLatency = 2;
  localparam int unsigned RecipLatency = 10;
  localparam int unsigned MultLatency = 2;
  localparam int unsigned Latency = NormLatency + 1 + RecipLatency + 2 * MultLatency + 1;
  localparam int unsigned CordicStages = 7;
  localparam int unsigned CordicLatency = 2 * CordicStages + 2;
  localparam int unsigned CordicWidth = SumWidth + 2;
  localparam int unsigned PeakLatency = 1 + CordicLatency + 1;
  localparam int unsigned ShareShift = 12;
  localparam int unsigned ShareWidth = SumWidth + ShareShift;
  localparam int unsigned ShareLatency = 2;
  localparam int unsigned AngleWidth = 32;
  localparam int unsigned GateLatency = NormLatency + 1 + MultLatency + 1;
  localparam int unsigned LeanWidth = TermWidth + NormWidth;
  localparam int unsigned EnergyWidth = GateWidth - 1;
  localparam logic [NormWidth-1:0] NormHalf = {1'b1, {(NormWidth - 1) {1'b0}}};

  typedef logic signed [NormWidth-1:0] norm_t;
  typedef struct packed {
    norm_t re;
    norm_t im;
  } pair_t;
  typedef struct packed {
    logic signed [SumWidth-1:0]  re;
    logic signed [SumWidth-1:0]  im;
    logic signed [TermWidth-1:0] c_re;
    logic signed [TermWidth-1:0] c_im;
    logic [TermWidth-1:0]        f;
  } wide_pair_t;

  // Normalizer
  logic norm_valid;
  wide_pair_t norm_user;
  logic [SumWidth-1:0] norm_value;
  logic [ShiftWidth-1:0] norm_shift;
  logic energy_zero;
  logic signed [WideWidth-1:0] shifted_re;
  logic signed [WideWidth-1:0] shifted_im;

  logic scaled_valid_q;
  logic [NormWidth-1:0] energy_norm_q;
  pair_t corr_norm_q;

  // Reciprocal and scaling
  logic recip_valid;
  pair_t recip_user;
  logic [RecipWidth-1:0] recip;
  logic signed [ScaledWidth-1:0] scaled_re;
  logic signed [ScaledWidth-1:0] scaled_im;
  logic signed [GainWidth-1:0] gain_re;
  logic signed [GainWidth-1:0] gain_im;
  logic signed [SquareWidth-1:0] square_re;
  logic signed [SquareWidth-1:0] square_im;
  logic [MetricSumWidth-1:0] metric_sum;
  logic [MetricSumWidth-MetricShift-1:0] metric_scaled;
  logic [HmMetricWidth-1:0] metric_q;

  // Peak quantity
  logic corr_valid_q;
  logic signed [SumWidth-1:0] corr_re_q;
  logic signed [SumWidth-1:0] corr_im_q;
  logic [ShareWidth-1:0] share_major_q;
  logic [ShareWidth-1:0] share_minor_q;
  logic [SumWidth-1:0] share_q;
  logic [SumWidth-1:0] share_aligned;
  logic mag_valid;
  logic mag_user;
  logic signed [CordicWidth-1:0] mag;
  logic signed [CordicWidth-1:0] mag_y;
  logic signed [AngleWidth-1:0] mag_angle;
  logic signed [PeakWidth-1:0] peak_q;

  // Gate term
  logic signed [TermWidth-1:0] term_c_re_q;
  logic signed [TermWidth-1:0] term_c_im_q;
  logic [TermWidth-1:0] term_f_q;
  logic [NormWidth-1:0] abs_re;
  logic [NormWidth-1:0] abs_im;
  logic [NormWidth-1:0] approx;
  logic signed [LeanWidth-1:0] lean_re;
  logic signed [LeanWidth-1:0] lean_im;
  logic signed [EnergyWidth-1:0] weight;
  logic signed [GateWidth-1:0] gate_q;

  // Bring the energy to [0.5, 1)
  hm_normalize #(
      .Width(SumWidth),
      .T    (wide_pair_t)
  ) u_normalize (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (valid_i),
      .in_user_i  ({p_re_i, p_im_i, c_re_i, c_im_i, f_i}),
      .value_i    (energy_i),
      .out_valid_o(norm_valid),
      .out_user_o (norm_user),
      .norm_o     (norm_value),
      .shift_o    (norm_shift)
  );

  // Shift the correlation by the same amount
  assign energy_zero = (32'(norm_shift) == SumWidth);
  assign shifted_re  = WideWidth'(norm_user.re) <<< norm_shift;
  assign shifted_im  = WideWidth'(norm_user.im) <<< norm_shift;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scaled_valid_q <= 1'b0;
    end else begin
      scaled_valid_q <= norm_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    energy_norm_q  <= energy_zero ? NormHalf : norm_value[SumWidth-1-:NormWidth];
    corr_norm_q.re <= norm_t'(shifted_re >>> NormDrop);
    corr_norm_q.im <= norm_t'(shifted_im >>> NormDrop);
    term_c_re_q    <= norm_user.c_re;
    term_c_im_q    <= norm_user.c_im;
    term_f_q       <= norm_user.f;
  end

  // Reciprocal of the energy
  hm_recip #(
      .Width(NormWidth),
      .T    (pair_t)
  ) u_recip (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (scaled_valid_q),
      .in_user_i  (corr_norm_q),
      .d_i        (energy_norm_q),
      .out_valid_o(recip_valid),
      .out_user_o (recip_user),
      .q_o        (recip)
  );

  // Scale the correlation by the reciprocal
  hm_mult #(
      .AWidth(NormWidth),
      .BWidth(RecipWidth + 1)
  ) u_scale_re (
      .clk_i(clk_i),
      .a_i  (recip_user.re),
      .b_i  ({1'b0, recip}),
      .p_o  (scaled_re)
  );

  hm_mult #(
      .AWidth(NormWidth),
      .BWidth(RecipWidth + 1)
  ) u_scale_im (
      .clk_i(clk_i),
      .a_i  (recip_user.im),
      .b_i  ({1'b0, recip}),
      .p_o  (scaled_im)
  );

  assign gain_re = GainWidth'(scaled_re >>> ScaleShift);
  assign gain_im = GainWidth'(scaled_im >>> ScaleShift);

  // Square and saturate to Q0.16
  hm_mult #(
      .AWidth(GainWidth),
      .BWidth(GainWidth)
  ) u_square_re (
      .clk_i(clk_i),
      .a_i  (gain_re),
      .b_i  (gain_re),
      .p_o  (square_re)
  );

  hm_mult #(
      .AWidth(GainWidth),
      .BWidth(GainWidth)
  ) u_square_im (
      .clk_i(clk_i),
      .a_i  (gain_im),
      .b_i  (gain_im),
      .p_o  (square_im)
  );

  assign metric_sum = MetricSumWidth'(unsigned'(square_re)) + MetricSumWidth'(unsigned'(square_im));
  assign metric_scaled = metric_sum[MetricSumWidth-1:MetricShift];

  always_ff @(posedge clk_i) begin
    metric_q <= (metric_scaled > (MetricSumWidth - MetricShift)'({HmMetricWidth{1'b1}})) ? '1 :
        HmMetricWidth'(metric_scaled);
  end

  // Register the correlation and start the energy share
  // The share is (2951 E) >> 12, 7/16 of E times the gain of the seven CORDIC stages, with
  // 2951 = 2^11 + 2^10 - 2^7 + 2^3 - 1.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_valid_q <= 1'b0;
    end else begin
      corr_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    corr_re_q <= p_re_i;
    corr_im_q <= p_im_i;
    share_major_q <= (ShareWidth'(energy_i) << 11) + (ShareWidth'(energy_i) << 10) -
        (ShareWidth'(energy_i) << 7);
    share_minor_q <= (ShareWidth'(energy_i) << 3) - ShareWidth'(energy_i);
  end

  // Finish the share
  always_ff @(posedge clk_i) begin
    share_q <= SumWidth'((share_major_q + share_minor_q) >> ShareShift);
  end

  hm_delay #(
      .Width(SumWidth),
      .Depth(CordicLatency + 1 - ShareLatency)
  ) u_share_delay (
      .clk_i(clk_i),
      .d_i  (share_q),
      .q_o  (share_aligned)
  );

  // Take K |P| by vectoring
  hm_cordic #(
      .Width    (SumWidth),
      .Stages   (CordicStages),
      .Vectoring(1'b1),
      .T        (logic)
  ) u_magnitude (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (corr_valid_q),
      .in_user_i  (1'b0),
      .x_i        (corr_re_q),
      .y_i        (corr_im_q),
      .z_i        ('0),
      .out_valid_o(mag_valid),
      .out_user_o (mag_user),
      .x_o        (mag),
      .y_o        (mag_y),
      .z_o        (mag_angle)
  );

  // Subtract the energy share
  always_ff @(posedge clk_i) begin
    peak_q <= PeakWidth'(mag) - PeakWidth'(share_aligned);
  end

  assign peak_o = peak_q;

  // Approximate |p| by max + min/2
  assign abs_re = corr_norm_q.re[NormWidth-1] ? NormWidth'(-corr_norm_q.re) : NormWidth'(corr_norm_q.re);
  assign abs_im = corr_norm_q.im[NormWidth-1] ? NormWidth'(-corr_norm_q.im) : NormWidth'(corr_norm_q.im);
  assign approx = (abs_re >= abs_im) ? abs_re + (abs_im >> 1) : abs_im + (abs_re >> 1);

  // Project the entering pair on the normalized correlation
  hm_mult #(
      .AWidth(TermWidth),
      .BWidth(NormWidth)
  ) u_lean_re (
      .clk_i(clk_i),
      .a_i  (term_c_re_q),
      .b_i  (corr_norm_q.re),
      .p_o  (lean_re)
  );

  hm_mult #(
      .AWidth(TermWidth),
      .BWidth(NormWidth)
  ) u_lean_im (
      .clk_i(clk_i),
      .a_i  (term_c_im_q),
      .b_i  (corr_norm_q.im),
      .p_o  (lean_im)
  );

  hm_mult #(
      .AWidth(TermWidth + 1),
      .BWidth(NormWidth + 1)
  ) u_weight (
      .clk_i(clk_i),
      .a_i  ({1'b0, term_f_q}),
      .b_i  ({1'b0, approx}),
      .p_o  (weight)
  );

  // Form d = f m - 4 Re(c p*)
  always_ff @(posedge clk_i) begin
    gate_q <= GateWidth'(weight) - ((GateWidth'(lean_re) + GateWidth'(lean_im)) <<< 2);
  end

  hm_delay #(
      .Width(GateWidth),
      .Depth(Latency - GateLatency)
  ) u_gate_delay (
      .clk_i(clk_i),
      .d_i  (gate_q),
      .q_o  (gate_o)
  );

  // Carry valid and the vector tag alongside
  hm_valid_delay #(
      .Width(1),
      .Depth(Latency)
  ) u_valid_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (valid_i),
      .q_o   (valid_o)
  );

  hm_delay #(
      .Width($bits(tag_t)),
      .Depth(Latency)
  ) u_tag_delay (
      .clk_i(clk_i),
      .d_i  (tag_i),
      .q_o  (tag_o)
  );

  assign metric_o = metric_q;

  // The reciprocal valid equals the delayed valid, the dropped low bits are below the 16-bit
  // precision, and the magnitude needs only x of the CORDIC
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bits;
  assign unused_bits = ^{recip_valid, norm_value, metric_sum, mag_user, mag_y, mag_angle};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Skip the evaluation at time zero, which sees the random power-up state before the
  // testbench drives the reset
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Parameter checks
  initial begin
    assert (Latency == 18)
    else $fatal(1, "hm_detect_metric: latency out of step with the specification");
    assert (PeakLatency == Latency)
    else $fatal(1, "hm_detect_metric: peak quantity out of step with the metric");
  end

  // Both halves of a lag pair add to its energy, so 2 |c| <= f per component
  logic [TermWidth:0] pair_re;
  logic [TermWidth:0] pair_im;
  assign pair_re = (TermWidth + 1)'(term_c_re_q[TermWidth-1] ? -term_c_re_q : term_c_re_q);
  assign pair_im = (TermWidth + 1)'(term_c_im_q[TermWidth-1] ? -term_c_im_q : term_c_im_q);

  a_pair_bound :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      scaled_valid_q |-> (pair_re << 1) <= (TermWidth + 1)'(term_f_q) &&
      (pair_im << 1) <= (TermWidth + 1)'(term_f_q));

  // K |P| is never negative, which keeps L = K |P| - share inside PeakWidth
  a_magnitude_fits :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      mag_valid |-> !mag[CordicWidth-1]);

  // The share keeps every bit of (2951 E) >> 12
  a_share_fits :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      corr_valid_q |-> ((share_major_q + share_minor_q) >> ShareShift) < (ShareWidth'(1) << SumWidth));

  // The normalized correlation fits its 16 bits
  a_norm_fits :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      norm_valid |-> (shifted_re >>> NormDrop) == WideWidth'(norm_t'(shifted_re >>> NormDrop)) &&
      (shifted_im >>> NormDrop) == WideWidth'(norm_t'(shifted_im >>> NormDrop)));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
